# TOP-LEVEL TESTBENCH
TB_SOURCES := dv/model/txn.c dv/model/petri.c dv/model/kmc_secded.c \
              dv/tb/kmc_axi_master.sv dv/tb/kmc_apb_driver.sv dv/tb/kmc_firmware.sv \
              dv/tb/kmc_phy_model.sv $(sort $(wildcard dv/checkers/*.sv)) dv/tb/tb_top.sv
TB_SOURCES += $(sort $(wildcard dv/formal/kmc_*_prop.sv))
TB_DEPENDS := $(TB_SOURCES) dv/tb/kmc_tests.sv dv/tb/kmc_tests_refresh.sv dv/tb/kmc_refresh_age.svh dv/tb/kmc_tests_pwr.sv \
              dv/tb/kmc_tests_csr.sv dv/tb/kmc_tests_ecc.sv dv/tb/kmc_tests_reset.sv dv/model/txn.h dv/model/petri.h \
              dv/model/kmc_secded.h rtl/kmc_defs.vh dv/cover/kmc_cover.vlt
# The ECC datapath and its cover points exist in the full build only
COVER_FULL   := $(sort $(wildcard dv/cover/*.sv))
COVER_SINGLE := $(filter-out dv/cover/kmc_dp_ecc_cover.sv,$(COVER_FULL))
# Verilator joins its output into as many C++ files as build jobs, and one
# compile of a very large file costs far more than several of a fraction of
# its size, so the number of files is fixed here whatever the job count.
TB_GROUPS  ?= 16
TB_OPT     ?= $(SIM_OPT)
TB_FLAGS   := $(SIMFLAGS) -j $(JOBS) --output-groups $(TB_GROUPS) -MAKEFLAGS OPT_FAST=$(TB_OPT) --timescale 1ns/1ps -Idv/model --top-module tb_top
TB_FULL    := $(BUILD)/tb_full/Vtb_top
TB_SINGLE  := $(BUILD)/tb_single/Vtb_top
TB_RUN     := +verilator+rand+reset+2 +verilator+quiet

rtl_list = $(wildcard $(shell grep -v '^+' rtl/kmc_$(1).f))

$(TB_FULL): $(TB_DEPENDS) $(COVER_FULL) $(call rtl_list,full) rtl/kmc_full.f dv/tb/kmc_dut.sv dv/tb/kmc_dut_macros.svh
	@mkdir -p $(BUILD)/tb_full
	$(VERILATOR) $(TB_FLAGS) -GNUM_PORTS=4 -GNUM_CHANNELS=2 -GECC_PRESENT=1 \
	  -Mdir $(BUILD)/tb_full -o Vtb_top -f rtl/kmc_full.f dv/tb/kmc_dut.sv $(TB_SOURCES) $(COVER_FULL)

$(TB_SINGLE): $(TB_DEPENDS) $(COVER_SINGLE) $(call rtl_list,single) rtl/kmc_single.f dv/tb/kmc_dut.sv dv/tb/kmc_dut_macros.svh
	@mkdir -p $(BUILD)/tb_single
	$(VERILATOR) $(TB_FLAGS) -GNUM_PORTS=1 -GNUM_CHANNELS=1 -GECC_PRESENT=0 +define+KMC_DUT_SINGLE \
	  -Mdir $(BUILD)/tb_single -o Vtb_top -f rtl/kmc_single.f dv/tb/kmc_dut.sv $(TB_SOURCES) $(COVER_SINGLE)

# TESTS
TOP_TESTS += top_bursts top_bursts_single top_split_id top_same_line top_same_line_single
TOP_TESTS += top_dr1 top_dr2 top_dr3 top_dr4 top_dr5 top_dr7_pb top_dr7_p2b top_dr8 top_dr14
TOP_TESTS += top_decerr top_decerr_single top_refresh_ab top_refresh_pb top_refresh_p2b
TOP_TESTS += top_urgent_ranks top_mr4_bound top_ref_overrun
TOP_TESTS += top_qos_live top_reset top_reset_single top_ecc_random
TOP_TESTS += top_commit_live top_irq
TOP_TESTS += top_latency top_latency_ecc top_latency_single
TOP_TESTS += top_perf_seq top_perf_random top_perf_mix top_perf_seq_ab top_perf_random_ab top_perf_mix_ab
TOP_TESTS += top_switch_live top_switch_live_single top_switch_ref_postponed top_sr_exit_switch
TOP_TESTS += top_train_in_pd top_switch_in_train top_train_in_switch top_switch_pd_sr top_switch_twice
TOP_TESTS += top_switch_reset top_switch_reset_single top_switch_cost top_latency_pd top_dr15 top_sr3

.PHONY: $(filter top_%,$(TOP_TESTS))

top_bursts: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=bursts +seed=101 +verilator+seed+101 $(TB_RUN))
top_bursts_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=bursts +seed=102 +verilator+seed+102 $(TB_RUN))
top_split_id: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=split_id +seed=103 +verilator+seed+103 $(TB_RUN))
top_same_line: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=same_line +seed=104 +verilator+seed+104 $(TB_RUN))
top_same_line_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=same_line +seed=105 +verilator+seed+105 $(TB_RUN))
top_dr1: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=dr1 +seed=111 +verilator+seed+111 $(TB_RUN))
top_dr2: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=dr2 +seed=112 +verilator+seed+112 $(TB_RUN))
top_dr3: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=dr3 +seed=113 +verilator+seed+113 $(TB_RUN))
top_dr4: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=dr4 +seed=114 +verilator+seed+114 $(TB_RUN))
top_dr5: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=dr5 +seed=115 +verilator+seed+115 $(TB_RUN))
top_dr7_pb: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=dr7_pb +seed=117 +verilator+seed+117 $(TB_RUN))
top_dr7_p2b: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=dr7_p2b +seed=118 +verilator+seed+118 $(TB_RUN))
top_dr8: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=dr8 +seed=119 +verilator+seed+119 $(TB_RUN))
top_dr14: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=dr14 +seed=120 +verilator+seed+120 $(TB_RUN))
top_decerr: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=decerr +seed=121 +verilator+seed+121 $(TB_RUN))
top_decerr_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=decerr +seed=122 +verilator+seed+122 $(TB_RUN))
top_refresh_ab: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=refresh_ab +seed=131 +verilator+seed+131 $(TB_RUN))
top_refresh_pb: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=refresh_pb +seed=132 +verilator+seed+132 $(TB_RUN))
top_refresh_p2b: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=refresh_p2b +seed=133 +verilator+seed+133 $(TB_RUN))
top_urgent_ranks: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=urgent_ranks +seed=134 +verilator+seed+134 $(TB_RUN))
top_mr4_bound: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=mr4_bound +seed=135 +verilator+seed+135 $(TB_RUN))
top_ref_overrun: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=ref_overrun +seed=136 +verilator+seed+136 $(TB_RUN))
top_qos_live: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=qos_live +seed=141 +verilator+seed+141 $(TB_RUN))
top_commit_live: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=commit_live +seed=142 +verilator+seed+142 $(TB_RUN))
top_irq: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=irq +seed=143 +verilator+seed+143 $(TB_RUN))
top_reset: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=reset +seed=151 +verilator+seed+151 $(TB_RUN))
top_reset_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=reset +seed=152 +verilator+seed+152 $(TB_RUN))
top_ecc_random: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=ecc_random +seed=161 +verilator+seed+161 $(TB_RUN))
top_latency: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=latency +seed=171 +verilator+seed+171 $(TB_RUN))
top_latency_ecc: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=latency_ecc +seed=172 +verilator+seed+172 $(TB_RUN))
top_latency_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=latency +seed=173 +verilator+seed+173 $(TB_RUN))
top_perf_seq: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=perf_seq +seed=181 +verilator+seed+181 $(TB_RUN))
top_perf_random: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=perf_random +seed=182 +verilator+seed+182 $(TB_RUN))
top_perf_mix: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=perf_mix +seed=183 +verilator+seed+183 $(TB_RUN))
top_perf_seq_ab: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=perf_seq_ab +seed=184 +verilator+seed+184 $(TB_RUN))
top_perf_random_ab: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=perf_random_ab +seed=185 +verilator+seed+185 $(TB_RUN))
top_perf_mix_ab: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=perf_mix_ab +seed=186 +verilator+seed+186 $(TB_RUN))

# POWER-DOWN, SELF-REFRESH, TRAINING AND FREQUENCY SWITCH
top_switch_live: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=switch_live +seed=201 +verilator+seed+201 $(TB_RUN))
top_switch_live_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=switch_live +seed=202 +verilator+seed+202 $(TB_RUN))
top_switch_ref_postponed: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=switch_ref_postponed +seed=203 +verilator+seed+203 +max_cycles=200000 $(TB_RUN))
top_sr_exit_switch: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=sr_exit_switch +seed=204 +verilator+seed+204 $(TB_RUN))
top_train_in_pd: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=train_in_pd +seed=205 +verilator+seed+205 $(TB_RUN))
top_switch_in_train: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=switch_in_train +seed=206 +verilator+seed+206 $(TB_RUN))
top_train_in_switch: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=train_in_switch +seed=207 +verilator+seed+207 $(TB_RUN))
top_switch_pd_sr: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=switch_pd_sr +seed=208 +verilator+seed+208 $(TB_RUN))
top_switch_twice: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=switch_twice +seed=209 +verilator+seed+209 $(TB_RUN))
top_switch_reset: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=switch_reset +seed=210 +verilator+seed+210 $(TB_RUN))
top_switch_reset_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=switch_reset +seed=211 +verilator+seed+211 $(TB_RUN))
top_switch_cost: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=switch_cost +seed=212 +verilator+seed+212 $(TB_RUN))
top_latency_pd: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=latency_pd +seed=213 +verilator+seed+213 $(TB_RUN))
top_dr15: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=dr15 +seed=214 +verilator+seed+214 $(TB_RUN))
top_sr3: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=sr3 +seed=215 +verilator+seed+215 $(TB_RUN))
# SEC-DED MODEL
UNIT_TESTS += model_secded

.PHONY: model_secded

model_secded: dv/model/kmc_secded.c dv/model/kmc_secded.h dv/model/kmc_secded_test.c
	@mkdir -p $(BUILD)/secded
	$(CC) -O2 -std=c99 -Wall -Wextra -Werror -Idv/model -o $(BUILD)/secded/kmc_secded_test \
	  dv/model/kmc_secded_test.c dv/model/kmc_secded.c
	$(call run_test,model_secded,$(BUILD)/secded/kmc_secded_test)

# INLINE ECC AT THE TOP LEVEL
TOP_TESTS += top_ecc_errors top_ecc_rmw_double top_dr9 top_dr10 top_sr1 top_dr11 top_sr2 top_sr4
TOP_TESTS += top_sr5 top_sr6
TOP_TESTS += top_perf_seq_ecc top_perf_random_ecc top_perf_mix_ecc

.PHONY: top_ecc_errors top_ecc_rmw_double top_dr9 top_dr10 top_sr1 top_dr11 top_sr2 top_sr4 top_sr5 top_sr6
.PHONY: top_perf_seq_ecc top_perf_random_ecc top_perf_mix_ecc

top_ecc_errors: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=ecc_errors +seed=191 +verilator+seed+191 $(TB_RUN))
top_ecc_rmw_double: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=ecc_rmw_double +seed=192 +verilator+seed+192 $(TB_RUN))
top_dr9: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=dr9 +seed=193 +verilator+seed+193 $(TB_RUN))
top_dr10: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=dr10 +seed=194 +verilator+seed+194 $(TB_RUN))
top_sr1: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=sr1 +seed=204 +verilator+seed+204 $(TB_RUN))
top_dr11: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=dr11 +seed=196 +verilator+seed+196 $(TB_RUN))
top_sr2: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=sr2 +seed=197 +verilator+seed+197 $(TB_RUN))
top_sr4: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=sr4 +seed=198 +verilator+seed+198 $(TB_RUN))
top_sr5: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=sr5 +seed=199 +verilator+seed+199 $(TB_RUN))
top_sr6: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=sr6 +seed=200 +verilator+seed+200 $(TB_RUN))
top_perf_seq_ecc: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=perf_seq_ecc +seed=187 +verilator+seed+187 $(TB_RUN))
top_perf_random_ecc: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=perf_random_ecc +seed=188 +verilator+seed+188 $(TB_RUN))
top_perf_mix_ecc: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=perf_mix_ecc +seed=189 +verilator+seed+189 $(TB_RUN))

# RESET ALONE IN EACH MODE
TOP_TESTS += top_reset_traffic top_reset_switch top_reset_train top_reset_sr
TOP_TESTS += top_reset_traffic_single top_reset_switch_single top_reset_train_single top_reset_sr_single
TOP_TESTS += top_reset_first top_reset_first_single

.PHONY: top_reset_traffic top_reset_switch top_reset_train top_reset_sr
.PHONY: top_reset_traffic_single top_reset_switch_single top_reset_train_single top_reset_sr_single
.PHONY: top_reset_first top_reset_first_single

top_reset_traffic: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=reset_traffic +seed=221 +verilator+seed+221 $(TB_RUN))
top_reset_switch: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=reset_switch +seed=222 +verilator+seed+222 $(TB_RUN))
top_reset_train: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=reset_train +seed=223 +verilator+seed+223 $(TB_RUN))
top_reset_sr: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=reset_sr +seed=224 +verilator+seed+224 $(TB_RUN))
top_reset_traffic_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=reset_traffic +seed=225 +verilator+seed+225 $(TB_RUN))
top_reset_switch_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=reset_switch +seed=226 +verilator+seed+226 $(TB_RUN))
top_reset_train_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=reset_train +seed=227 +verilator+seed+227 $(TB_RUN))
top_reset_sr_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=reset_sr +seed=228 +verilator+seed+228 $(TB_RUN))
top_reset_first: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=reset_first +seed=229 +verilator+seed+229 $(TB_RUN))
top_reset_first_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=reset_first +seed=230 +verilator+seed+230 $(TB_RUN))

# TRACE OF REQUIREMENTS AND REVIEW ROWS
TOP_TESTS += top_trace_faw top_trace_faw_single top_trace_pbr2act top_trace_ecc_cache
TOP_TESTS += top_trace_switch_mrw top_trace_switch_mrw_single

.PHONY: top_trace_faw top_trace_faw_single top_trace_pbr2act top_trace_ecc_cache
.PHONY: top_trace_switch_mrw top_trace_switch_mrw_single

$(TB_FULL) $(TB_SINGLE): dv/tb/kmc_tests_trace.sv

top_trace_faw: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=trace_faw +seed=241 +verilator+seed+241 $(TB_RUN))
top_trace_faw_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=trace_faw +seed=242 +verilator+seed+242 $(TB_RUN))
top_trace_pbr2act: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=trace_pbr2act +seed=243 +verilator+seed+243 $(TB_RUN))
top_trace_ecc_cache: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=trace_ecc_cache +seed=244 +verilator+seed+244 $(TB_RUN))
top_trace_switch_mrw: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=trace_switch_mrw +seed=245 +verilator+seed+245 $(TB_RUN))
top_trace_switch_mrw_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=trace_switch_mrw +seed=246 +verilator+seed+246 $(TB_RUN))

# SHORT LOAD, ALSO REPLAYED ON GATES BY make gls
TOP_TESTS += top_gls_single

.PHONY: top_gls_single

GLS_RUN := +test=gls_mix +seed=251 +verilator+seed+251 $(TB_RUN)

top_gls_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) $(GLS_RUN))

# SINGLE BUILD, FOR ITS COVER POINTS
# Register, training, refresh and switch tests that otherwise run on the
# full build only. top_irq checks the ECC interrupts and top_ref_overrun
# compares two channels at different refresh rates, so neither runs here.
COVER_SINGLE_TESTS := commit_live switch_pd_sr train_in_switch switch_in_train sr_exit_switch \
                      switch_twice refresh_p2b mr4_bound refresh_ab train_in_pd
TOP_TESTS += $(addprefix top_,$(addsuffix _single,$(COVER_SINGLE_TESTS)))

.PHONY: $(addprefix top_,$(addsuffix _single,$(COVER_SINGLE_TESTS)))

$(addprefix top_,$(addsuffix _single,$(COVER_SINGLE_TESTS))): top_%_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=$* +seed=301 +verilator+seed+301 $(TB_RUN))

# REFUSED REGISTER ACCESSES
TOP_TESTS += top_apb_errors top_apb_errors_single

.PHONY: top_apb_errors top_apb_errors_single

$(TB_FULL) $(TB_SINGLE): dv/tb/kmc_tests_cover.sv

top_apb_errors: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=apb_errors +seed=311 +verilator+seed+311 $(TB_RUN))
top_apb_errors_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=apb_errors +seed=312 +verilator+seed+312 $(TB_RUN))

# SET 1 REFRESH AND TRAINING CORNERS
TOP_TESTS += top_set1_refresh top_set1_refresh_single top_train_idle top_train_idle_single
TOP_TESTS += top_train_timeout_single

.PHONY: top_set1_refresh top_set1_refresh_single top_train_idle top_train_idle_single
.PHONY: top_train_timeout_single

top_set1_refresh: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=set1_refresh +seed=321 +verilator+seed+321 +switch_cost_limit=600 $(TB_RUN))
top_set1_refresh_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=set1_refresh +seed=322 +verilator+seed+322 +switch_cost_limit=600 $(TB_RUN))
top_train_idle: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=train_idle +seed=323 +verilator+seed+323 $(TB_RUN))
top_train_idle_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=train_idle +seed=324 +verilator+seed+324 $(TB_RUN))
top_train_timeout_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=train_timeout +seed=325 +verilator+seed+325 $(TB_RUN))

# LIVE CHANGES AND REVIEW ROWS
TOP_TESTS += top_live_changes top_live_changes_2 top_live_changes_single top_live_cap_zero
TOP_TESTS += top_live_changes_271 top_live_changes_1009 top_switch_debt top_switch_debt_single
TOP_TESTS += top_live_rate_limit_single
TOP_TESTS += top_live_changes_1104_single top_live_changes_1133_single top_live_changes_1134_single
TOP_TESTS += top_er1 top_er2 top_er2_2 top_ref_ranks_same_cycle

.PHONY: top_live_changes top_live_changes_2 top_live_changes_single top_live_cap_zero
.PHONY: top_live_changes_271 top_live_changes_1009 top_switch_debt top_switch_debt_single
.PHONY: top_live_rate_limit_single
.PHONY: top_live_changes_1104_single top_live_changes_1133_single top_live_changes_1134_single
.PHONY: top_er1 top_er2 top_er2_2 top_ref_ranks_same_cycle

$(TB_FULL) $(TB_SINGLE): dv/tb/kmc_tests_live.sv dv/tb/kmc_tests_review.sv

top_live_changes: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=live_changes +seed=261 +verilator+seed+261 $(TB_RUN))
top_live_changes_2: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=live_changes +seed=273 +verilator+seed+273 $(TB_RUN))
top_live_changes_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=live_changes +seed=262 +verilator+seed+262 $(TB_RUN))
top_live_changes_271: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=live_changes +seed=271 +verilator+seed+271 +switch_cost_limit=600 $(TB_RUN))
top_live_changes_1009: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=live_changes +seed=1009 +verilator+seed+1009 +switch_cost_limit=600 $(TB_RUN))
top_live_changes_1104_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=live_changes +seed=1104 +verilator+seed+1104 +switch_cost_limit=600 $(TB_RUN))
top_live_changes_1133_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=live_changes +seed=1133 +verilator+seed+1133 +switch_cost_limit=600 $(TB_RUN))
top_live_changes_1134_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=live_changes +seed=1134 +verilator+seed+1134 +switch_cost_limit=600 $(TB_RUN))
top_switch_debt: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=switch_debt +seed=291 +verilator+seed+291 $(TB_RUN))
top_switch_debt_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=switch_debt +seed=292 +verilator+seed+292 $(TB_RUN))
top_live_cap_zero: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=live_cap_zero +seed=266 +verilator+seed+266 $(TB_RUN))
top_live_rate_limit_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=live_rate_limit +seed=268 +verilator+seed+268 $(TB_RUN))
top_er1: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=er1 +seed=263 +verilator+seed+263 $(TB_RUN))
top_er2: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=er2 +seed=264 +verilator+seed+264 $(TB_RUN))
top_er2_2: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=er2 +seed=364 +verilator+seed+364 $(TB_RUN))
top_ref_ranks_same_cycle: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=ref_ranks_same_cycle +seed=265 +verilator+seed+265 $(TB_RUN))

# AIMED RACES AND PICK HAZARDS
TOP_TESTS += top_sr1_aimed top_sr6_interval top_pick_hazards top_pick_hazards_2
TOP_TESTS += top_pick_hazards_single top_pick_hazards_single_2

.PHONY: top_sr1_aimed top_sr6_interval top_pick_hazards top_pick_hazards_2
.PHONY: top_pick_hazards_single top_pick_hazards_single_2

$(TB_FULL) $(TB_SINGLE): dv/tb/kmc_tests_aimed.sv

top_sr1_aimed: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=sr1_aimed +seed=281 +verilator+seed+281 $(TB_RUN))
top_sr6_interval: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=sr6_interval +seed=282 +verilator+seed+282 $(TB_RUN))
top_pick_hazards: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=pick_hazards +seed=283 +verilator+seed+283 $(TB_RUN))
top_pick_hazards_2: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=pick_hazards +seed=284 +verilator+seed+284 $(TB_RUN))
top_pick_hazards_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=pick_hazards +seed=285 +verilator+seed+285 $(TB_RUN))
top_pick_hazards_single_2: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=pick_hazards +seed=286 +verilator+seed+286 $(TB_RUN))

# LONG TESTS
# These run in make perf, outside continuous integration. Every requirement,
# corner case and review row that one of them checks also has a test that
# stays in make test.
PERF_TESTS += top_perf_seq_ab top_perf_random_ab top_perf_mix_ab
PERF_TESTS += top_perf_seq_ecc top_perf_random_ecc top_perf_mix_ecc
PERF_TESTS += top_sr5 top_sr6 top_dr9 top_ecc_errors top_urgent_ranks top_refresh_pb top_refresh_p2b

# RUN ORDER
# make starts the prerequisites of test in the order given, so the longest
# tests come first and the two job slots of a two-core run end close
# together. The order follows the run times of the last CI run.
TOP_FIRST := top_sr5 top_dr9 top_ecc_errors top_dr10 top_sr1
TOP_FIRST += top_perf_random_ecc top_perf_seq_ecc top_perf_mix_ecc top_perf_random_ab top_perf_random
TOP_FIRST += top_perf_seq top_perf_mix_ab top_perf_mix top_perf_seq_ab top_refresh_ab top_urgent_ranks
TOP_FIRST += top_dr7_pb top_dr7_p2b top_sr3 top_refresh_pb top_switch_live top_refresh_p2b top_dr8
TOP_FIRST += top_qos_live top_sr6 top_mr4_bound top_sr4 top_dr5 top_ref_overrun top_reset_first
TOP_FIRST += top_ecc_rmw_double top_reset_traffic top_switch_live_single top_trace_pbr2act

# REVIEW CASES OF THE STABLE UNITS
UNIT_TESTS += unit_dp_long_rl

.PHONY: unit_dp_long_rl

DP_LONG_RL_SOURCES := rtl/kmc_ecc_enc.v rtl/kmc_ecc_dec.v rtl/kmc_dp_ecc.v rtl/kmc_dp_rmw.v \
                      rtl/kmc_dp_write.v rtl/kmc_dp_read.v rtl/kmc_dp.v rtl/kmc_ram_1r1w.v \
                      rtl/kmc_fifo_ptr.v dv/checkers/kmc_fifo_chk.sv dv/unit/dp/tb_kmc_dp_rl.sv

$(BUILD)/dp_long_rl/tb_kmc_dp_long_rl: $(DP_LONG_RL_SOURCES) dv/unit/dp/kmc_dp_tb.svh
	@mkdir -p $(@D)
	$(VERILATOR) $(SIMFLAGS) --timescale 1ns/1ps --top-module tb_kmc_dp_rl -Idv/unit/dp -Mdir $(@D) \
	  -GREADS=70 -GREAD_LATENCY=150 -GLATENCY_SPREAD=0 -GMIN_IN_FLIGHT=70 -GPATTERN_BYTE=90 \
	  -o tb_kmc_dp_long_rl $(DP_LONG_RL_SOURCES)

unit_dp_long_rl: $(BUILD)/dp_long_rl/tb_kmc_dp_long_rl
	$(call run_test,$@,$< +verilator+rand+reset+2 +verilator+seed+31)

UNIT_TESTS += axi_port_decerr_count

.PHONY: axi_port_decerr_count

AXI_PORT_DECERR_SOURCES := rtl/kmc_ram_1r1w.v rtl/kmc_map.v rtl/kmc_fifo_ptr.v rtl/kmc_axi_port_fifo.v \
                           rtl/kmc_axi_port_split.v rtl/kmc_axi_port_rob.v rtl/kmc_axi_port_wbuf.v \
                           rtl/kmc_axi_port.v rtl/kmc_csr_counters.v dv/checkers/kmc_fifo_chk.sv \
                           dv/unit/axi_port/tb_axi_port_decerr_count.sv

$(BUILD)/axi_port_decerr/tb_axi_port_decerr_count: $(AXI_PORT_DECERR_SOURCES) dv/tb/kmc_axi_port_dut.svh
	@mkdir -p $(@D)
	$(VERILATOR) $(SIMFLAGS) --timescale 1ns/1ps --top-module tb_axi_port_decerr_count -Mdir $(@D) \
	  -o tb_axi_port_decerr_count $(AXI_PORT_DECERR_SOURCES)

axi_port_decerr_count: $(BUILD)/axi_port_decerr/tb_axi_port_decerr_count
	$(call run_test,$@,$< +verilator+rand+reset+2 +verilator+seed+32)

UNIT_TESTS += csr_store_race

.PHONY: csr_store_race

CSR_STORE_RACE_SOURCES := rtl/kmc_csr_counters.v rtl/kmc_csr_apb.v rtl/kmc_csr_shadow.v \
                          rtl/kmc_csr_log.v rtl/kmc_csr_irq.v rtl/kmc_csr.v rtl/kmc_init.v \
                          dv/unit/csr/tb_kmc_csr_store_race.sv

$(BUILD)/csr_store_race/tb_kmc_csr_store_race: $(CSR_STORE_RACE_SOURCES) rtl/kmc_defs.vh
	@mkdir -p $(@D)
	$(VERILATOR) $(SIMFLAGS) --timescale 1ns/1ps --top-module tb_kmc_csr_store_race -Mdir $(@D) \
	  -o tb_kmc_csr_store_race $(CSR_STORE_RACE_SOURCES)

csr_store_race: $(BUILD)/csr_store_race/tb_kmc_csr_store_race
	$(call run_test,$@,$< +verilator+rand+reset+2 +verilator+seed+33)

# READS FORWARDED FROM POISONED WRITES
TOP_TESTS += top_forward_poison top_forward_poison_2

.PHONY: top_forward_poison top_forward_poison_2

$(TB_FULL) $(TB_SINGLE): dv/tb/kmc_tests_poison.sv

top_forward_poison: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=forward_poison +seed=341 +verilator+seed+341 $(TB_RUN))
top_forward_poison_2: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=forward_poison +seed=342 +verilator+seed+342 $(TB_RUN))

# CASES FOUND BY VERIFICATION
TOP_TESTS += top_found_livelock top_found_uc_power top_found_uc_power_single top_found_uc_call
TOP_TESTS += top_found_uc_call_single top_found_pd_data top_found_pd_data_single top_found_wrap
TOP_TESTS += top_found_wrap_lines top_found_wrap_lines_single top_found_wrap_order
TOP_TESTS += top_found_switch_status top_found_scrub_init top_found_switch_tset top_found_switch_tset_single
TOP_TESTS += top_found_livelock_long
PERF_TESTS += top_found_livelock_long

.PHONY: top_found_livelock top_found_uc_power top_found_uc_power_single top_found_uc_call
.PHONY: top_found_uc_call_single top_found_pd_data top_found_pd_data_single top_found_wrap
.PHONY: top_found_wrap_lines top_found_wrap_lines_single top_found_wrap_order
.PHONY: top_found_switch_status top_found_scrub_init top_found_switch_tset top_found_switch_tset_single
.PHONY: top_found_livelock_long

$(TB_FULL) $(TB_SINGLE): dv/tb/kmc_tests_found.sv

top_found_livelock: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=found_livelock +seed=351 +verilator+seed+351 $(TB_RUN))
top_found_livelock_long: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=found_livelock +scale=6 +seed=1003 +verilator+seed+1003 $(TB_RUN))
top_found_uc_power: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=found_uc_power +seed=352 +verilator+seed+352 $(TB_RUN))
top_found_uc_power_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=found_uc_power +seed=353 +verilator+seed+353 $(TB_RUN))
top_found_uc_call: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=found_uc_call +seed=354 +verilator+seed+354 $(TB_RUN))
top_found_uc_call_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=found_uc_call +seed=355 +verilator+seed+355 $(TB_RUN))
top_found_pd_data: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=found_pd_data +seed=356 +verilator+seed+356 $(TB_RUN))
top_found_pd_data_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=found_pd_data +seed=357 +verilator+seed+357 $(TB_RUN))
top_found_wrap: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=found_wrap +seed=358 +verilator+seed+358 $(TB_RUN))
top_found_wrap_lines: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=found_wrap_lines +seed=360 +verilator+seed+360 $(TB_RUN))
top_found_wrap_lines_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=found_wrap_lines +seed=361 +verilator+seed+361 $(TB_RUN))
top_found_wrap_order: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=found_wrap_order +seed=362 +verilator+seed+362 $(TB_RUN))
top_found_switch_status: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=found_switch_status +seed=359 +verilator+seed+359 $(TB_RUN))
top_found_scrub_init: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=found_scrub_init +seed=360 +verilator+seed+360 $(TB_RUN))
top_found_switch_tset: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=found_switch_tset +seed=360 +verilator+seed+360 $(TB_RUN))
top_found_switch_tset_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=found_switch_tset +seed=361 +verilator+seed+361 $(TB_RUN))

# REFRESH ACROSS A SWITCH
TOP_TESTS += top_refresh_switch_first top_refresh_switch_early_pb top_refresh_switch_hits_single
TOP_TESTS += top_refresh_switch_ab_pb_single top_refresh_switch_ab_late top_refresh_switch_sre

.PHONY: top_refresh_switch_first top_refresh_switch_early_pb top_refresh_switch_hits_single
.PHONY: top_refresh_switch_ab_pb_single top_refresh_switch_ab_late top_refresh_switch_sre

$(TB_FULL) $(TB_SINGLE): dv/tb/kmc_tests_refresh_switch.sv

top_refresh_switch_first: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=refresh_switch_first +seed=411 +verilator+seed+411 $(TB_RUN))
top_refresh_switch_early_pb: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=refresh_switch_early_pb +seed=412 +verilator+seed+412 $(TB_RUN))
top_refresh_switch_hits_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=refresh_switch_hits +seed=413 +verilator+seed+413 $(TB_RUN))
top_refresh_switch_ab_pb_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=refresh_switch_ab_pb +seed=414 +verilator+seed+414 $(TB_RUN))
top_refresh_switch_ab_late: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=refresh_switch_ab_late +seed=415 +verilator+seed+415 $(TB_RUN))
top_refresh_switch_sre: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=refresh_switch_sre +seed=602 +verilator+seed+602 $(TB_RUN))

# URGENT REFRESH UNDER LONG ROUTINES
TOP_TESTS += top_switch_long_routine top_switch_long_routine_single top_train_long_routine

.PHONY: top_switch_long_routine top_switch_long_routine_single top_train_long_routine

$(TB_FULL) $(TB_SINGLE): dv/tb/kmc_tests_refresh_routine.sv

top_switch_long_routine: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=switch_long_routine +seed=431 +verilator+seed+431 $(TB_RUN))
top_switch_long_routine_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=switch_long_routine +seed=432 +verilator+seed+432 $(TB_RUN))
top_train_long_routine: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=train_long_routine +seed=433 +verilator+seed+433 $(TB_RUN))

# COMMIT OF A LOWER P DURING A SWITCH
TOP_TESTS += top_switch_commit_p top_switch_commit_p_single

.PHONY: top_switch_commit_p top_switch_commit_p_single

$(TB_FULL) $(TB_SINGLE): dv/tb/kmc_tests_refresh_commit.sv

top_switch_commit_p: $(TB_FULL)
	$(call run_test,$@,$(TB_FULL) +test=switch_commit_p +lowered_p=1 +commit_at=refresh +from_set=0 +seed=421 +verilator+seed+421 $(TB_RUN))
top_switch_commit_p_single: $(TB_SINGLE)
	$(call run_test,$@,$(TB_SINGLE) +test=switch_commit_p +lowered_p=2 +commit_at=close +from_set=1 +seed=422 +verilator+seed+422 $(TB_RUN))
