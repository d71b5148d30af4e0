[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
read_slang --unroll-limit=1000000 -I . --top mutant65 kmc_cmdq_count.v kmc_cmdq_count_mutant.v mutant65.sv
prep -top mutant65

[files]
src/kmc_defs.vh
src/kmc_cmdq_count.v
src/kmc_cmdq_count_mutant.v
src/mutant65.sv
src/power_up.svh
src/same_state.svh
