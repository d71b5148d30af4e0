UNIT_TESTS += regs_header
.PHONY: regs_header

REGS_SOURCES := dv/unit/regs/regs_header.c dv/model/txn.c dv/tb/kmc_axi_master.sv \
                dv/tb/kmc_apb_driver.sv dv/tb/kmc_firmware.sv dv/unit/regs/tb_regs_header.sv

$(BUILD)/regs/Vtb_regs_header: $(REGS_SOURCES) sw/kmc_regs.h rtl/kmc_defs.vh dv/tb/kmc_apb_master_ports.svh
	@mkdir -p $(BUILD)/regs
	$(VERILATOR) $(SIMFLAGS) --top-module tb_regs_header -Mdir $(BUILD)/regs \
	  -CFLAGS -I$(CURDIR)/sw -CFLAGS -I$(CURDIR)/dv/model $(REGS_SOURCES)

regs_header: $(BUILD)/regs/Vtb_regs_header
	$(call run_test,regs_header,$<)
