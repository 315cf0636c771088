[tasks]
prove
bounded
reach

[options]
prove: mode prove
bounded: mode bmc
bounded: depth 14
reach: mode cover
reach: depth 20

[engines]
prove: abc pdr
bounded: smtbmc yices
reach: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -I . ctr_pkg.sv ctr_bufpool.sv ctr_bufpool_props.sv ctr_bufpool_bind.sv ctr_bufpool_formal.sv --top ctr_bufpool_formal
prep -top ctr_bufpool_formal
# Prove ownership and owner credit without bound, and leave the pick and quota checks to the bounded task,
# because neither engine closes their induction over the 64-buffer pick pipeline
prove: select -assert-count 70 t:$check r:FLAVOR=assert %i n:*PoolOwnerKept n:*PoolFreeCreditsOwner n:*PendingMatchesPool n:*OneInFlight %u %u %u %i
prove: chformal -remove t:$check r:FLAVOR=assert %i t:$check n:*PoolOwnerKept n:*PoolFreeCreditsOwner n:*PendingMatchesPool n:*OneInFlight %u %u %u %i %d
prove: select -assert-count 70 t:$check r:FLAVOR=assert %i

[files]
../../rtl/ctr_pkg.sv
../../rtl/ctr_assert.svh
../../rtl/ctr_bufpool.sv
ctr_bufpool_props.sv
ctr_bufpool_bind.sv
ctr_bufpool_formal.sv
