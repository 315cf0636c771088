# Reservation wait counter, fault M21
# Equivalent: verify_wait_q feeds only the wait-bound assertion, which synthesis leaves out, so the counter has no load.

[gold]
read_slang -D SYNTHESIS +incdir+gold gold/ctr_pkg.sv gold/ctr_sched_reserve.sv --top ctr_sched_reserve
prep -top ctr_sched_reserve

[gate]
read_slang -D SYNTHESIS +incdir+gate gate/ctr_pkg.sv gate/ctr_sched_reserve.sv --top ctr_sched_reserve
prep -top ctr_sched_reserve

[strategy sat]
use sat
depth 2
