UNIT_TESTS += arb_full arb_single
.PHONY: arb_full arb_single

ARB_SOURCES := rtl/kmc_arb.v dv/checkers/kmc_arb_chk.sv dv/unit/arb/tb_kmc_arb.sv

$(BUILD)/arb/full/Vtb_kmc_arb: $(ARB_SOURCES) rtl/kmc_defs.vh dv/tb/kmc_check.svh
	@mkdir -p $(BUILD)/arb/full
	$(VERILATOR) $(SIMFLAGS) --unroll-count 4 --top-module tb_kmc_arb -Mdir $(BUILD)/arb/full \
	  -GNUM_PORTS=4 -GNUM_CHANNELS=2 $(ARB_SOURCES)

$(BUILD)/arb/single/Vtb_kmc_arb: $(ARB_SOURCES) rtl/kmc_defs.vh dv/tb/kmc_check.svh
	@mkdir -p $(BUILD)/arb/single
	$(VERILATOR) $(SIMFLAGS) --unroll-count 4 --top-module tb_kmc_arb -Mdir $(BUILD)/arb/single \
	  -GNUM_PORTS=1 -GNUM_CHANNELS=1 $(ARB_SOURCES)

arb_full: $(BUILD)/arb/full/Vtb_kmc_arb
	$(call run_test,arb_full,$< +verilator+rand+reset+2 +verilator+seed+31 +seed=31)

arb_single: $(BUILD)/arb/single/Vtb_kmc_arb
	$(call run_test,arb_single,$< +verilator+rand+reset+2 +verilator+seed+32 +seed=32)
