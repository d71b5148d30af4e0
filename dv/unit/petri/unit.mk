UNIT_TESTS += petri-selftest phy-model-test

PETRI_BUILD := $(BUILD)/petri
PETRI_VLTSTD := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd
PETRI_SOURCES := dv/model/petri.c dv/model/petri.h

.PHONY: petri-selftest phy-model-test

petri-selftest: $(PETRI_SOURCES) dv/model/petri_test.c
	@mkdir -p $(PETRI_BUILD)
	$(CC) -O2 -std=c99 -Wall -Wextra -Werror -I$(PETRI_VLTSTD) -Idv/model \
	  -o $(PETRI_BUILD)/petri_test dv/model/petri_test.c dv/model/petri.c
	$(call run_test,petri-selftest,$(PETRI_BUILD)/petri_test)

phy-model-test: $(PETRI_SOURCES) dv/tb/kmc_phy_model.sv dv/checkers/kmc_protocol_chk.sv \
                dv/unit/petri/kmc_phy_model_tb.sv
	@mkdir -p $(PETRI_BUILD)
	$(VERILATOR) $(SIMFLAGS) --timescale 1ns/1ps --top-module kmc_phy_model_tb \
	  --Mdir $(PETRI_BUILD)/phy_model -o kmc_phy_model_tb -CFLAGS -I$(CURDIR)/dv/model \
	  dv/tb/kmc_phy_model.sv dv/checkers/kmc_protocol_chk.sv dv/unit/petri/kmc_phy_model_tb.sv \
	  $(CURDIR)/dv/model/petri.c > $(PETRI_BUILD)/phy_model_build.log 2>&1 \
	  || (tail -40 $(PETRI_BUILD)/phy_model_build.log; false)
	$(call run_test,phy-model-test,$(PETRI_BUILD)/phy_model/kmc_phy_model_tb +verilator+rand+reset+2 +verilator+seed+7)
