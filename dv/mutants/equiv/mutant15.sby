[options]
mode prove
depth 8

[engines]
smtbmc boolector

[script]
read_slang --unroll-limit=1000000 -I . --top mutant15 kmc_csr_apb.v kmc_csr_apb_mutant.v mutant15.sv
prep -top mutant15

[files]
src/kmc_defs.vh
src/kmc_csr_apb.v
src/kmc_csr_apb_mutant.v
src/mutant15.sv
src/power_up.svh
src/same_state.svh
