UNIT_TESTS += unit_ram_1r1w
.PHONY: unit_ram_1r1w

RAM_SOURCES := rtl/fakeregfile_32x46.v rtl/fakeregfile_64x64.v rtl/fakeregfile_128x64.v rtl/kmc_ram_1r1w.v \
               dv/unit/ram/tb_kmc_ram_1r1w.sv

unit_ram_1r1w:
	@mkdir -p $(BUILD)/ram
	@rm -f $(BUILD)/ram/tb_kmc_ram_1r1w
	-@$(VERILATOR) $(SIMFLAGS) --timescale 1ns/1ps --top-module tb_kmc_ram_1r1w -Mdir $(BUILD)/ram \
	  -o tb_kmc_ram_1r1w $(RAM_SOURCES) > $(BUILD)/ram/build.log 2>&1
	$(call run_test,unit_ram_1r1w,$(BUILD)/ram/tb_kmc_ram_1r1w +verilator+rand+reset+2 +verilator+seed+41 +seed=41)
