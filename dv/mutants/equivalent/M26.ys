# Tracking bank start channel default, fault M26
# The default of start_channel holds only while no start is requested. Then
# take_start is low, so take_channel reaches the skid register only when
# nothing is taken, and the skid register loads only on a take or a
# recirculation. The bank is compared with its update, propagation, divider,
# RAM and FIFO blocks cut out as shared ports. start_channel and
# take_channel are left unmatched, because they do differ while nothing is
# taken.

read_slang -D SYNTHESIS +incdir+gold gold/ctr_pkg.sv gold/ctr_track_pkg.sv gold/ctr_mult.sv gold/ctr_track_div.sv gold/ctr_ram_1r1w.sv gold/ctr_fifo.sv gold/ctr_track_sum.sv gold/ctr_track_add.sv gold/ctr_track_update.sv gold/ctr_track_prop.sv gold/ctr_track.sv --top ctr_track --keep-hierarchy
hierarchy -top ctr_track
blackbox ctr_track_update* ctr_track_prop* ctr_track_div* ctr_ram_1r1w* ctr_fifo*
proc
flatten
expose -evert ctr_track/t:ctr_*
opt_clean
rename ctr_track gold
design -stash gold

read_slang -D SYNTHESIS +incdir+gate gate/ctr_pkg.sv gate/ctr_track_pkg.sv gate/ctr_mult.sv gate/ctr_track_div.sv gate/ctr_ram_1r1w.sv gate/ctr_fifo.sv gate/ctr_track_sum.sv gate/ctr_track_add.sv gate/ctr_track_update.sv gate/ctr_track_prop.sv gate/ctr_track.sv --top ctr_track --keep-hierarchy
hierarchy -top ctr_track
blackbox ctr_track_update* ctr_track_prop* ctr_track_div* ctr_ram_1r1w* ctr_fifo*
proc
flatten
expose -evert ctr_track/t:ctr_*
opt_clean
cd ctr_track
rename start_channel start_channel_faulty
rename take_channel take_channel_faulty
cd ..
rename ctr_track gate
design -stash gate

# Prove every matched signal and output equal
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
equiv_simple
equiv_induct -seq 2
equiv_status -assert
