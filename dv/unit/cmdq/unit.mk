UNIT_TESTS += cmdq_full cmdq_single
.PHONY: cmdq_full cmdq_single

CMDQ_SOURCES := rtl/kmc_cmdq_hit.v rtl/kmc_cmdq_age.v rtl/kmc_cmdq_rd_cam.v rtl/kmc_cmdq_wr_cam.v rtl/kmc_cmdq_count.v rtl/kmc_cmdq_hazard.v rtl/kmc_cmdq_issue.v rtl/kmc_cmdq.v dv/checkers/kmc_cmdq_chk.sv dv/unit/cmdq/tb_kmc_cmdq.sv

# Loops over the 64 entries are kept rolled, which cuts the C++ build from
# minutes to about one.
$(BUILD)/cmdq/full/Vtb_kmc_cmdq: $(CMDQ_SOURCES) rtl/kmc_defs.vh dv/tb/kmc_check.svh
	@mkdir -p $(BUILD)/cmdq/full
	$(VERILATOR) $(SIMFLAGS) --unroll-count 4 --top-module tb_kmc_cmdq -Mdir $(BUILD)/cmdq/full \
	  -GECC_PRESENT=1 $(CMDQ_SOURCES)

$(BUILD)/cmdq/single/Vtb_kmc_cmdq: $(CMDQ_SOURCES) rtl/kmc_defs.vh dv/tb/kmc_check.svh
	@mkdir -p $(BUILD)/cmdq/single
	$(VERILATOR) $(SIMFLAGS) --unroll-count 4 --top-module tb_kmc_cmdq -Mdir $(BUILD)/cmdq/single \
	  -GECC_PRESENT=0 $(CMDQ_SOURCES)

cmdq_full: $(BUILD)/cmdq/full/Vtb_kmc_cmdq
	$(call run_test,cmdq_full,$< +verilator+rand+reset+2 +verilator+seed+21 +seed=21)

cmdq_single: $(BUILD)/cmdq/single/Vtb_kmc_cmdq
	$(call run_test,cmdq_single,$< +verilator+rand+reset+2 +verilator+seed+22 +seed=22)

# The full build again with ecc_on tied high, so the testbench plays kmc_ecc
UNIT_TESTS += cmdq_full_ecc
.PHONY: cmdq_full_ecc

cmdq_full_ecc: $(BUILD)/cmdq/full/Vtb_kmc_cmdq
	$(call run_test,cmdq_full_ecc,$< +verilator+rand+reset+2 +verilator+seed+23 +seed=23 +ecc_on)
