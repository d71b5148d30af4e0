UNIT_TESTS += unit_ref

REF_SOURCES := rtl/kmc_ref.v dv/checkers/kmc_ref_chk.sv dv/formal/kmc_ref_prop.sv dv/unit/ref/tb_kmc_ref.sv

unit_ref:
	@mkdir -p $(BUILD)/ref
	@rm -f $(BUILD)/ref/tb_kmc_ref
	-@$(VERILATOR) $(SIMFLAGS) --timescale 1ns/1ps --top-module tb_kmc_ref -Mdir $(BUILD)/ref \
	  -o tb_kmc_ref $(REF_SOURCES) > $(BUILD)/ref/build.log 2>&1
	$(call run_test,unit_ref,$(BUILD)/ref/tb_kmc_ref +verilator+rand+reset+2 +verilator+seed+5 +seed=5)
