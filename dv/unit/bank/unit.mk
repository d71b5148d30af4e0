UNIT_TESTS += bank_unit

BANK_RTL := rtl/kmc_bank_timer.v rtl/kmc_bank_tset.v rtl/kmc_bank_state.v rtl/kmc_bank_rank.v \
            rtl/kmc_bank_slots.v rtl/kmc_bank.v
BANK_SHARED := dv/tb/kmc_bank_outputs.svh dv/tb/kmc_bank_pick_flags.svh dv/unit/bank/kmc_bank_tb_base.svh \
  dv/unit/bank/kmc_bank_pick_inputs.svh

$(BUILD)/bank/Vtb_kmc_bank: $(BANK_RTL) dv/checkers/kmc_bank_chk.sv \
  dv/formal/kmc_bank_prop.sv dv/unit/bank/tb_kmc_bank.sv dv/unit/bank/kmc_proto_ref.svh dv/unit/bank/kmc_timing_set.svh \
  $(BANK_SHARED)
	@mkdir -p $(BUILD)/bank
	$(VERILATOR) $(SIMFLAGS) -CFLAGS -O1 --output-split 20000 -Idv/unit/bank --Mdir $(BUILD)/bank --top-module tb_kmc_bank \
	  -o Vtb_kmc_bank $(BANK_RTL) dv/checkers/kmc_bank_chk.sv \
	  dv/formal/kmc_bank_prop.sv dv/unit/bank/tb_kmc_bank.sv > $(BUILD)/bank/build.log 2>&1 || (tail -40 $(BUILD)/bank/build.log; false)

.PHONY: bank_unit
bank_unit: $(BUILD)/bank/Vtb_kmc_bank
	$(call run_test,bank_unit,$(BUILD)/bank/Vtb_kmc_bank +verilator+rand+reset+2 +seed=7)

UNIT_TESTS += bank_rrd_unit

$(BUILD)/bank_rrd/Vtb_kmc_bank_rrd: $(BANK_RTL) dv/checkers/kmc_bank_chk.sv dv/formal/kmc_bank_prop.sv \
  dv/unit/bank/tb_kmc_bank_rrd.sv dv/unit/bank/kmc_proto_ref.svh $(BANK_SHARED)
	@mkdir -p $(@D)
	$(VERILATOR) $(SIMFLAGS) -CFLAGS -O1 -Idv/unit/bank --Mdir $(@D) --top-module tb_kmc_bank_rrd \
	  -o Vtb_kmc_bank_rrd $(BANK_RTL) dv/checkers/kmc_bank_chk.sv dv/formal/kmc_bank_prop.sv \
	  dv/unit/bank/tb_kmc_bank_rrd.sv > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; false)

.PHONY: bank_rrd_unit
bank_rrd_unit: $(BUILD)/bank_rrd/Vtb_kmc_bank_rrd
	$(call run_test,bank_rrd_unit,$< +verilator+rand+reset+2 +seed=11)
