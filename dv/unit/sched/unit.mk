UNIT_TESTS += sched_unit

# Seeds at which both queues fill with capped entries under the MR4 write stream
SCHED_CAP_SEEDS := 4 7 16 23 24 37 39
UNIT_TESTS += $(addprefix sched_unit_,$(SCHED_CAP_SEEDS))

SCHED_UNIT_SRC := rtl/kmc_bank_timer.v rtl/kmc_bank_tset.v rtl/kmc_bank_state.v rtl/kmc_bank_rank.v \
  rtl/kmc_bank_slots.v rtl/kmc_bank.v rtl/kmc_sched_pick.v rtl/kmc_sched_select.v rtl/kmc_sched_entry.v \
  rtl/kmc_sched_summary.v rtl/kmc_sched_refresh.v rtl/kmc_sched_close.v rtl/kmc_sched_bypass.v rtl/kmc_sched_queue.v \
  rtl/kmc_sched_row.v rtl/kmc_sched_order.v rtl/kmc_sched_direction.v rtl/kmc_sched.v dv/checkers/kmc_bank_chk.sv \
  dv/checkers/kmc_sched_chk.sv dv/formal/kmc_bank_prop.sv dv/formal/kmc_sched_prop.sv dv/unit/sched/tb_kmc_sched.sv

$(BUILD)/sched/Vtb_kmc_sched: $(SCHED_UNIT_SRC) dv/unit/sched/kmc_queue_model.svh dv/unit/bank/kmc_proto_ref.svh \
  dv/unit/bank/kmc_pick_rules.svh dv/unit/bank/kmc_timing_set.svh dv/tb/kmc_bank_outputs.svh dv/tb/kmc_sched_outputs.svh \
  dv/tb/kmc_bank_pick_flags.svh dv/unit/bank/kmc_bank_tb_base.svh
	@mkdir -p $(BUILD)/sched
	$(VERILATOR) $(SIMFLAGS) -CFLAGS -O1 --output-split 20000 -Idv/unit/bank -Idv/unit/sched --Mdir $(BUILD)/sched --top-module tb_kmc_sched \
	  -o Vtb_kmc_sched $(SCHED_UNIT_SRC) > $(BUILD)/sched/build.log 2>&1 || (tail -40 $(BUILD)/sched/build.log; false)

.PHONY: sched_unit
sched_unit: $(BUILD)/sched/Vtb_kmc_sched
	$(call run_test,sched_unit,$(BUILD)/sched/Vtb_kmc_sched +verilator+rand+reset+2 +seed=11)

.PHONY: $(addprefix sched_unit_,$(SCHED_CAP_SEEDS))
$(addprefix sched_unit_,$(SCHED_CAP_SEEDS)): sched_unit_%: $(BUILD)/sched/Vtb_kmc_sched
	$(call run_test,sched_unit_$*,$(BUILD)/sched/Vtb_kmc_sched +verilator+rand+reset+2 +seed=$*)
