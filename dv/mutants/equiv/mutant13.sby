[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
read_slang --unroll-limit=1000000 -I . --top mutant13 kmc_cmdq_age.v kmc_cmdq.v kmc_cmdq_mutant.v mutant13.sv
prep -top mutant13

[files]
src/kmc_defs.vh
src/kmc_cmdq_age.v
src/kmc_cmdq.v
src/kmc_cmdq_mutant.v
src/mutant13.sv
src/power_up.svh
src/same_state.svh
