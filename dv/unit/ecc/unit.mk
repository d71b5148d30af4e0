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

UNIT_TESTS += unit_ecc_cache
.PHONY: unit_ecc_cache

ECC_RTL_SOURCES   := rtl/fakeregfile_64x64.v rtl/kmc_ram_1r1w.v rtl/kmc_fifo_ptr.v rtl/kmc_ecc_scrub.v \
                     rtl/kmc_ecc_intq.v rtl/kmc_ecc_store.v rtl/kmc_ecc.v
ECC_CACHE_SOURCES := $(ECC_RTL_SOURCES) dv/checkers/kmc_fifo_chk.sv dv/checkers/kmc_ecc_chk.sv \
                     dv/unit/ecc/tb_kmc_ecc_cache.sv

unit_ecc_cache: dv/model/kmc_secded.c dv/model/kmc_secded.h
	@mkdir -p $(BUILD)/ecc_cache
	@rm -f $(BUILD)/ecc_cache/tb_kmc_ecc_cache
	-@$(VERILATOR) $(SIMFLAGS) --timescale 1ns/1ps --top-module tb_kmc_ecc_cache -Idv/unit/ecc -Mdir $(BUILD)/ecc_cache \
	  -o tb_kmc_ecc_cache $(ECC_CACHE_SOURCES) $(CURDIR)/dv/model/kmc_secded.c \
	  > $(BUILD)/ecc_cache/build.log 2>&1
	$(call run_test,unit_ecc_cache,$(BUILD)/ecc_cache/tb_kmc_ecc_cache +verilator+rand+reset+2 +verilator+seed+32 +seed=32)

UNIT_TESTS += unit_ecc_scrub
.PHONY: unit_ecc_scrub

ECC_SCRUB_SOURCES := $(ECC_RTL_SOURCES) dv/checkers/kmc_fifo_chk.sv dv/checkers/kmc_ecc_chk.sv \
                     dv/unit/ecc/tb_kmc_ecc_scrub.sv

unit_ecc_scrub:
	@mkdir -p $(BUILD)/ecc_scrub
	@rm -f $(BUILD)/ecc_scrub/tb_kmc_ecc_scrub
	-@$(VERILATOR) $(SIMFLAGS) --timescale 1ns/1ps --top-module tb_kmc_ecc_scrub -Idv/unit/ecc -Mdir $(BUILD)/ecc_scrub \
	  -o tb_kmc_ecc_scrub $(ECC_SCRUB_SOURCES) > $(BUILD)/ecc_scrub/build.log 2>&1
	$(call run_test,unit_ecc_scrub,$(BUILD)/ecc_scrub/tb_kmc_ecc_scrub +verilator+rand+reset+2 +verilator+seed+33 +seed=33)
