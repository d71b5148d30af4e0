[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
read_slang --unroll-limit=1000000 -I . --top mutant6 kmc_bank_slots.v kmc_bank_slots_mutant.v mutant6.sv
prep -top mutant6

[files]
src/kmc_defs.vh
src/kmc_bank_slots.v
src/kmc_bank_slots_mutant.v
src/mutant6.sv
src/power_up.svh
src/same_state.svh
