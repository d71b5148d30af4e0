UNIT_TESTS += unit_dp

DP_SOURCES := rtl/kmc_ecc_enc.v rtl/kmc_ecc_dec.v rtl/kmc_fifo_ptr.v rtl/kmc_dp_ecc.v rtl/kmc_dp_rmw.v rtl/kmc_dp.v \
              rtl/kmc_ram_1r1w.v dv/checkers/kmc_dp_chk.sv dv/checkers/kmc_fifo_chk.sv dv/unit/dp/tb_kmc_dp.sv

unit_dp:
	@mkdir -p $(BUILD)/dp
	@rm -f $(BUILD)/dp/tb_kmc_dp
	-@$(VERILATOR) $(SIMFLAGS) --timescale 1ns/1ps --top-module tb_kmc_dp -Idv/unit/dp -Mdir $(BUILD)/dp \
	  -o tb_kmc_dp $(DP_SOURCES) > $(BUILD)/dp/build.log 2>&1
	$(call run_test,unit_dp,$(BUILD)/dp/tb_kmc_dp +verilator+rand+reset+2 +verilator+seed+11 +seed=11)

UNIT_TESTS += unit_dp_rl_bound

DP_RL_BOUND_SOURCES := rtl/kmc_ecc_enc.v rtl/kmc_ecc_dec.v rtl/kmc_fifo_ptr.v rtl/kmc_dp_ecc.v rtl/kmc_dp_rmw.v \
                       rtl/kmc_dp_write.v rtl/kmc_dp_read.v rtl/kmc_dp.v rtl/kmc_ram_1r1w.v \
                       rtl/fakeregfile_128x64.v dv/checkers/kmc_dp_chk.sv dv/checkers/kmc_fifo_chk.sv \
                       dv/unit/dp/tb_kmc_dp_rl.sv

.PHONY: unit_dp_rl_bound

$(BUILD)/dp_rl_bound/tb_kmc_dp_rl_bound: $(DP_RL_BOUND_SOURCES) dv/unit/dp/kmc_dp_tb.svh
	@mkdir -p $(@D)
	$(VERILATOR) $(SIMFLAGS) --timescale 1ns/1ps --top-module tb_kmc_dp_rl -Idv/unit/dp -Mdir $(@D) \
	  -o tb_kmc_dp_rl_bound $(DP_RL_BOUND_SOURCES)

unit_dp_rl_bound: $(BUILD)/dp_rl_bound/tb_kmc_dp_rl_bound
	$(call run_test,$@,$< +verilator+rand+reset+2 +verilator+seed+33)

UNIT_TESTS += unit_dp_ecc_log

DP_ECC_LOG_SOURCES := rtl/kmc_ecc_enc.v rtl/kmc_ecc_dec.v rtl/kmc_fifo_ptr.v rtl/kmc_dp_ecc.v rtl/kmc_dp_rmw.v \
                      rtl/kmc_dp_write.v rtl/kmc_dp_read.v rtl/kmc_dp.v rtl/kmc_ram_1r1w.v \
                      rtl/fakeregfile_128x64.v dv/checkers/kmc_dp_chk.sv dv/checkers/kmc_fifo_chk.sv \
                      dv/unit/dp/tb_kmc_dp_ecc_log.sv

.PHONY: unit_dp_ecc_log

$(BUILD)/dp_ecc_log/tb_kmc_dp_ecc_log: $(DP_ECC_LOG_SOURCES) rtl/kmc_defs.vh dv/model/kmc_secded.c \
                                       dv/model/kmc_secded.h dv/unit/dp/kmc_dp_tb.svh \
                                       dv/tb/kmc_check.svh
	@mkdir -p $(@D)
	$(VERILATOR) $(SIMFLAGS) --timescale 1ns/1ps --top-module tb_kmc_dp_ecc_log -Idv/unit/dp -Mdir $(@D) \
	  -o tb_kmc_dp_ecc_log $(DP_ECC_LOG_SOURCES) $(CURDIR)/dv/model/kmc_secded.c

unit_dp_ecc_log: $(BUILD)/dp_ecc_log/tb_kmc_dp_ecc_log
	$(call run_test,$@,$< +verilator+rand+reset+2 +verilator+seed+34 +seed=34)
