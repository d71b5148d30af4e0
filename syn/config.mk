export PLATFORM            = asap7
export DESIGN_NAME        ?= kmc_bank
export DESIGN_NICKNAME     = $(DESIGN_NAME)
export VERILOG_FILES       = $(if $(KMC_FILES),$(KMC_FILES),$(shell sed -n "s|^rtl/|$(KMC_ROOT)/rtl/|p" $(KMC_ROOT)/rtl/kmc_full.f))
export VERILOG_INCLUDE_DIRS = $(KMC_ROOT)/rtl
export SDC_FILE            = $(KMC_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_SLANG_ARGS    = --unroll-limit=1000000
export ADDER_MAP_FILE      =
export SYNTH_HIERARCHICAL  = 1

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

export CORE_UTILIZATION    = 50
export PLACE_DENSITY       = 0.60
