# Tracking bank start channel default, fault M26
# Expected equivalent: the default only holds while no start is requested, and then the chosen channel is not loaded into the skid register, whose enable is the take of an input.
# Not yet proved: the partition step over about 50,000 entities had not finished after 20 minutes.

# Cut out every unchanged block as shared ports, so that only the bank's own logic is compared
[gold]
read_slang -D SYNTHESIS +incdir+gold gold/ctr_pkg.sv gold/ctr_track_pkg.sv gold/ctr_mult.sv gold/ctr_track_div.sv gold/ctr_ram_1r1w.sv gold/ctr_fifo.sv gold/ctr_track_sum.sv gold/ctr_track_add.sv gold/ctr_track_update.sv gold/ctr_track_prop.sv gold/ctr_track.sv --top ctr_track --keep-hierarchy
prep -top ctr_track
blackbox ctr_track_update* ctr_track_prop* ctr_track_div* ctr_ram_1r1w* ctr_fifo*
flatten
expose -evert ctr_track/t:ctr_*
opt_clean

[gate]
read_slang -D SYNTHESIS +incdir+gate gate/ctr_pkg.sv gate/ctr_track_pkg.sv gate/ctr_mult.sv gate/ctr_track_div.sv gate/ctr_ram_1r1w.sv gate/ctr_fifo.sv gate/ctr_track_sum.sv gate/ctr_track_add.sv gate/ctr_track_update.sv gate/ctr_track_prop.sv gate/ctr_track.sv --top ctr_track --keep-hierarchy
prep -top ctr_track
blackbox ctr_track_update* ctr_track_prop* ctr_track_div* ctr_ram_1r1w* ctr_fifo*
flatten
expose -evert ctr_track/t:ctr_*
opt_clean

# Leave the wide token nets unmatched, so that the flops and ports cut the partitions
[match *]
gold-nomatch *select_token*
gate-nomatch *select_token*
gold-nomatch *skid_token*
gate-nomatch *skid_token*
gold-nomatch *pipe_token*
gate-nomatch *pipe_token*
gold-nomatch *record_d*
gate-nomatch *record_d*
gold-nomatch *exit_window*
gate-nomatch *exit_window*
gold-nomatch *state_wdata*
gate-nomatch *state_wdata*
gold-nomatch *_pad*
gate-nomatch *_pad*

[strategy sat]
use sat
depth 2
