UNIT_TESTS += init_full init_single
.PHONY: init_full init_single

INIT_SOURCES := rtl/kmc_init.v dv/checkers/kmc_init_chk.sv dv/unit/init/tb_kmc_init.sv

$(BUILD)/init/full/Vtb_kmc_init: $(INIT_SOURCES) rtl/kmc_defs.vh dv/tb/kmc_unit_bookkeeping.svh
	@mkdir -p $(BUILD)/init/full
	$(VERILATOR) $(SIMFLAGS) --top-module tb_kmc_init -Mdir $(BUILD)/init/full \
	  -GNUM_CHANNELS=2 $(INIT_SOURCES)

$(BUILD)/init/single/Vtb_kmc_init: $(INIT_SOURCES) rtl/kmc_defs.vh dv/tb/kmc_unit_bookkeeping.svh
	@mkdir -p $(BUILD)/init/single
	$(VERILATOR) $(SIMFLAGS) --top-module tb_kmc_init -Mdir $(BUILD)/init/single \
	  -GNUM_CHANNELS=1 $(INIT_SOURCES)

init_full: $(BUILD)/init/full/Vtb_kmc_init
	$(call run_test,init_full,$< +verilator+rand+reset+2 +verilator+seed+21 +seed=21)

init_single: $(BUILD)/init/single/Vtb_kmc_init
	$(call run_test,init_single,$< +verilator+rand+reset+2 +verilator+seed+22 +seed=22)
