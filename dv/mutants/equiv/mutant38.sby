[options]
mode prove
depth 1

[engines]
smtbmc boolector

[script]
read_slang --unroll-limit=1000000 -I . --top mutant38 kmc_bank_slots.v kmc_bank_slots_mutant.v mutant38.sv
prep -top mutant38

[files]
src/kmc_defs.vh
src/kmc_bank_slots.v
src/kmc_bank_slots_mutant.v
src/mutant38.sv
src/power_up.svh
src/same_state.svh
