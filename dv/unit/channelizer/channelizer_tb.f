+incdir+rtl
rtl/ctr_pkg.sv
rtl/ctr_mult.sv
rtl/ctr_ram_1r1w.sv
rtl/ctr_sine_table.sv
rtl/ctr_chan_gain_table.sv
rtl/ctr_chan_fir_taps.sv
rtl/ctr_chan_nco.sv
rtl/ctr_chan_mixer.sv
rtl/ctr_chan_cic.sv
rtl/ctr_chan_fir.sv
rtl/ctr_chan_lane.sv
rtl/ctr_channelizer.sv
rtl/ctr_ingest.sv
dv/unit/channelizer/ctr_channelizer_tb.sv
