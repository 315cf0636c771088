# Cetara-NAV reference model
