UNIT_TESTS += unit_dp

DP_SOURCES := rtl/kmc_ecc_enc.v rtl/kmc_ecc_dec.v rtl/kmc_dp_ecc.v rtl/kmc_dp_rmw.v rtl/kmc_dp.v rtl/kmc_ram_1r1w.v dv/checkers/kmc_dp_chk.sv dv/unit/dp/tb_kmc_dp.sv

unit_dp:
	@mkdir -p $(BUILD)/dp
	@rm -f $(BUILD)/dp/tb_kmc_dp
	-@$(VERILATOR) $(SIMFLAGS) --timescale 1ns/1ps --top-module tb_kmc_dp -Mdir $(BUILD)/dp \
	  -o tb_kmc_dp $(DP_SOURCES) > $(BUILD)/dp/build.log 2>&1
	$(call run_test,unit_dp,$(BUILD)/dp/tb_kmc_dp +verilator+rand+reset+2 +verilator+seed+11 +seed=11)
