[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
# miter: read_slang --unroll-limit=1000000 -I . --top mutant10 kmc_sched_pick.v kmc_sched_select.v kmc_sched_entry.v kmc_sched_summary.v kmc_sched_refresh.v kmc_sched_close.v kmc_sched_bypass.v kmc_sched_queue.v kmc_sched_row.v kmc_sched_order.v kmc_sched_direction.v kmc_sched.v kmc_sched_mutant.v mutant10.sv
read_rtlil shared.il
prep -top mutant10

[files]
src/shared.il
