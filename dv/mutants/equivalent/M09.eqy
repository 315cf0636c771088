# Buffer pool client loop, fault M09
# Equivalent: the extra pass writes in_use_q[NUM_CLIENTS], which is outside the array, so the write is dropped.

[gold]
read_slang -D SYNTHESIS +incdir+gold gold/ctr_pkg.sv gold/ctr_bufpool.sv --top ctr_bufpool
prep -top ctr_bufpool

[gate]
read_slang -D SYNTHESIS +incdir+gate gate/ctr_pkg.sv gate/ctr_bufpool.sv --top ctr_bufpool
prep -top ctr_bufpool

[strategy sat]
use sat
depth 2
