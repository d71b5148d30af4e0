[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 12
cover: mode cover
cover: vcd off
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DKMC_COLUMN_PROOF -DKMC_RANK_PROOF -I. --top kmc_bank_formal kmc_defs.vh kmc_bank_timer.v kmc_bank_tset.v kmc_bank_state.v kmc_bank_rank.v kmc_bank_slots.v kmc_bank.v kmc_bank_prop.sv kmc_bank_formal.sv
prep -top kmc_bank_formal

[files]
rtl/kmc_defs.vh
rtl/kmc_bank_timer.v
rtl/kmc_bank_tset.v
rtl/kmc_bank_state.v
rtl/kmc_bank_rank.v
rtl/kmc_bank_slots.v
rtl/kmc_bank.v
dv/formal/kmc_bank_prop.sv
dv/tb/kmc_bank_outputs.svh
dv/tb/kmc_bank_pick_flags.svh
dv/formal/kmc_timing_rules.svh
dv/formal/kmc_bank_formal.sv
