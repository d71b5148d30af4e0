[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
read_slang --unroll-limit=1000000 -I . --top mutant14 kmc_arb.v kmc_arb_mutant.v mutant14.sv
prep -top mutant14

[files]
src/kmc_defs.vh
src/kmc_arb.v
src/kmc_arb_mutant.v
src/mutant14.sv
src/power_up.svh
src/same_state.svh
