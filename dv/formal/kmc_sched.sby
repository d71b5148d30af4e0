[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 16
cover: mode cover
cover: vcd off
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. --top kmc_sched_formal kmc_defs.vh kmc_bank_timer.v kmc_bank_tset.v kmc_bank_state.v kmc_bank_rank.v kmc_bank_slots.v kmc_bank.v kmc_sched_pick.v kmc_sched_select.v kmc_sched_entry.v kmc_sched_summary.v kmc_sched_refresh.v kmc_sched_close.v kmc_sched_bypass.v kmc_sched_queue.v kmc_sched_row.v kmc_sched_order.v kmc_sched_direction.v kmc_sched.v kmc_bank_prop.sv kmc_sched_prop.sv kmc_sched_chk.sv kmc_sched_formal.sv
prep -top kmc_sched_formal

[files]
rtl/kmc_defs.vh
rtl/kmc_bank_timer.v
rtl/kmc_bank_tset.v
rtl/kmc_bank_state.v
rtl/kmc_bank_rank.v
rtl/kmc_bank_slots.v
rtl/kmc_bank.v
rtl/kmc_sched_pick.v
rtl/kmc_sched_select.v
rtl/kmc_sched_entry.v
rtl/kmc_sched_summary.v
rtl/kmc_sched_refresh.v
rtl/kmc_sched_close.v
rtl/kmc_sched_bypass.v
rtl/kmc_sched_queue.v
rtl/kmc_sched_row.v
rtl/kmc_sched_order.v
rtl/kmc_sched_direction.v
rtl/kmc_sched.v
dv/formal/kmc_bank_prop.sv
dv/formal/kmc_sched_prop.sv
dv/checkers/kmc_sched_chk.sv
dv/tb/kmc_bank_outputs.svh
dv/tb/kmc_sched_outputs.svh
dv/formal/kmc_timing_rules.svh
dv/formal/kmc_sched_formal.sv
