UNIT_TESTS += csr_full csr_single
.PHONY: csr_full csr_single

CSR_SOURCES := rtl/kmc_csr_counters.v rtl/kmc_csr_apb.v rtl/kmc_csr_shadow.v rtl/kmc_csr_log.v \
               rtl/kmc_csr_irq.v rtl/kmc_csr.v dv/checkers/kmc_csr_chk.sv dv/unit/csr/tb_kmc_csr.sv

$(BUILD)/csr/full/Vtb_kmc_csr: $(CSR_SOURCES) rtl/kmc_defs.vh rtl/kmc_csr_merge.vh dv/tb/kmc_unit_bookkeeping.svh
	@mkdir -p $(BUILD)/csr/full
	$(VERILATOR) $(SIMFLAGS) --top-module tb_kmc_csr -Mdir $(BUILD)/csr/full \
	  -GNUM_PORTS=4 -GNUM_CHANNELS=2 -GECC_PRESENT=1 $(CSR_SOURCES)

$(BUILD)/csr/single/Vtb_kmc_csr: $(CSR_SOURCES) rtl/kmc_defs.vh rtl/kmc_csr_merge.vh dv/tb/kmc_unit_bookkeeping.svh
	@mkdir -p $(BUILD)/csr/single
	$(VERILATOR) $(SIMFLAGS) --top-module tb_kmc_csr -Mdir $(BUILD)/csr/single \
	  -GNUM_PORTS=1 -GNUM_CHANNELS=1 -GECC_PRESENT=0 $(CSR_SOURCES)

csr_full: $(BUILD)/csr/full/Vtb_kmc_csr
	$(call run_test,csr_full,$< +verilator+rand+reset+2 +verilator+seed+11 +seed=11)

csr_single: $(BUILD)/csr/single/Vtb_kmc_csr
	$(call run_test,csr_single,$< +verilator+rand+reset+2 +verilator+seed+12 +seed=12)
