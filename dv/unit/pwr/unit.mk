UNIT_TESTS += pwr_unit pwr_unit_single
.PHONY: pwr_unit pwr_unit_single

PWR_SOURCES := rtl/kmc_pwr_channel.v rtl/kmc_pwr.v dv/checkers/kmc_pwr_chk.sv \
               dv/checkers/kmc_pwr_channel_chk.sv dv/formal/kmc_pwr_channel_prop.sv dv/unit/pwr/tb_kmc_pwr.sv

$(BUILD)/pwr/full/Vtb_kmc_pwr: $(PWR_SOURCES) rtl/kmc_defs.vh dv/tb/kmc_check.svh
	@mkdir -p $(BUILD)/pwr/full
	$(VERILATOR) $(SIMFLAGS) --top-module tb_kmc_pwr -Mdir $(BUILD)/pwr/full \
	  -GNUM_CHANNELS=2 $(PWR_SOURCES) > $(BUILD)/pwr/full.log 2>&1 || (tail -40 $(BUILD)/pwr/full.log; false)

$(BUILD)/pwr/single/Vtb_kmc_pwr: $(PWR_SOURCES) rtl/kmc_defs.vh dv/tb/kmc_check.svh
	@mkdir -p $(BUILD)/pwr/single
	$(VERILATOR) $(SIMFLAGS) --top-module tb_kmc_pwr -Mdir $(BUILD)/pwr/single \
	  -GNUM_CHANNELS=1 $(PWR_SOURCES) > $(BUILD)/pwr/single.log 2>&1 || (tail -40 $(BUILD)/pwr/single.log; false)

pwr_unit: $(BUILD)/pwr/full/Vtb_kmc_pwr
	$(call run_test,pwr_unit,$< +verilator+rand+reset+2 +verilator+seed+31 +seed=31)

pwr_unit_single: $(BUILD)/pwr/single/Vtb_kmc_pwr
	$(call run_test,pwr_unit_single,$< +verilator+rand+reset+2 +verilator+seed+32 +seed=32)
