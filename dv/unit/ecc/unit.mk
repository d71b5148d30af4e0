UNIT_TESTS += unit_ecc_code
.PHONY: unit_ecc_code

ECC_CODE_SOURCES := rtl/kmc_ecc_enc.v rtl/kmc_ecc_dec.v dv/unit/ecc/tb_kmc_ecc_code.sv

unit_ecc_code: dv/model/kmc_secded.c dv/model/kmc_secded.h
	@mkdir -p $(BUILD)/ecc_code
	@rm -f $(BUILD)/ecc_code/tb_kmc_ecc_code
	-@$(VERILATOR) $(SIMFLAGS) --timescale 1ns/1ps --top-module tb_kmc_ecc_code -Mdir $(BUILD)/ecc_code \
	  -o tb_kmc_ecc_code $(ECC_CODE_SOURCES) $(CURDIR)/dv/model/kmc_secded.c \
	  > $(BUILD)/ecc_code/build.log 2>&1
	$(call run_test,unit_ecc_code,$(BUILD)/ecc_code/tb_kmc_ecc_code +verilator+rand+reset+2 +verilator+seed+31 +seed=31)
