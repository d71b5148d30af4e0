AXI_PORT_SOURCES := rtl/kmc_ram_1r1w.v rtl/kmc_map.v rtl/kmc_fifo_ptr.v rtl/kmc_axi_port_fifo.v \
                    rtl/kmc_axi_port_split.v rtl/kmc_axi_port_rob.v rtl/kmc_axi_port_wbuf.v \
                    rtl/kmc_axi_port.v dv/checkers/kmc_axi_port_chk.sv dv/checkers/kmc_fifo_chk.sv \
                    dv/unit/axi_port/tb_axi_port.sv

UNIT_TESTS += axi_port_full axi_port_single

$(BUILD)/axi_port/full/Vtb_axi_port: $(AXI_PORT_SOURCES) dv/tb/kmc_axi_port_dut.svh
	@mkdir -p $(@D)
	$(VERILATOR) $(SIMFLAGS) --timescale 1ns/1ps --top-module tb_axi_port \
	  -GNUM_CHANNELS=2 -GECC_PRESENT=1 --Mdir $(@D) -o Vtb_axi_port $(AXI_PORT_SOURCES)

$(BUILD)/axi_port/single/Vtb_axi_port: $(AXI_PORT_SOURCES) dv/tb/kmc_axi_port_dut.svh
	@mkdir -p $(@D)
	$(VERILATOR) $(SIMFLAGS) --timescale 1ns/1ps --top-module tb_axi_port \
	  -GNUM_CHANNELS=1 -GECC_PRESENT=0 --Mdir $(@D) -o Vtb_axi_port $(AXI_PORT_SOURCES)

.PHONY: axi_port_full axi_port_single
axi_port_full: $(BUILD)/axi_port/full/Vtb_axi_port
	$(call run_test,axi_port_full,$< +seed=1 +verilator+rand+reset+2 +verilator+seed+1)

axi_port_single: $(BUILD)/axi_port/single/Vtb_axi_port
	$(call run_test,axi_port_single,$< +seed=2 +verilator+rand+reset+2 +verilator+seed+2)
