[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
read_slang --unroll-limit=1000000 -I . --top mutant10 kmc_sched.v kmc_sched_mutant.v mutant10.sv
prep -top mutant10

[files]
src/kmc_defs.vh
src/kmc_sched.v
src/kmc_sched_mutant.v
src/mutant10.sv
src/power_up.svh
src/same_state.svh
