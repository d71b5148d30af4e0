export PLATFORM            = asap7
export DESIGN_NAME        ?= kmc_full
export DESIGN_NICKNAME     = $(DESIGN_NAME)
export KMC_FILE_LIST      ?= kmc_full.f

# The macro models (rtl/fake*.v) are for simulation only, so the flow reads
# the macros from their Liberty views as black boxes.
export VERILOG_FILES       = $(shell sed -n "s|^rtl/|$(KMC_ROOT)/rtl/|p" $(KMC_ROOT)/rtl/$(KMC_FILE_LIST) | grep -v "/rtl/fake")
export VERILOG_INCLUDE_DIRS = $(KMC_ROOT)/rtl
export SDC_FILE            = $(KMC_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_SLANG_ARGS    = --unroll-limit=1000000
export ADDER_MAP_FILE      =
export SYNTH_HIERARCHICAL  = 1

# SINGLE BUILD
# A unit of the single build whose parameters differ from the full build's
# is laid out again with its own values (make pnr BLOCK=single).
KMC_SINGLE_PARAMS_kmc_axi_port   = NUM_CHANNELS 1 ECC_PRESENT 0
KMC_SINGLE_PARAMS_kmc_arb        = NUM_PORTS 1 NUM_CHANNELS 1
KMC_SINGLE_PARAMS_kmc_dp_read    = NUM_PORTS 1
KMC_SINGLE_PARAMS_kmc_init       = NUM_CHANNELS 1
KMC_SINGLE_PARAMS_kmc_csr        = NUM_PORTS 1 NUM_CHANNELS 1 ECC_PRESENT 0
KMC_SINGLE_PARAMS_kmc_pwr        = NUM_CHANNELS 1
KMC_SINGLE_PARAMS_kmc_cmdq_count = ECC_PRESENT 0
ifeq ($(KMC_BLOCK),single)
export VERILOG_TOP_PARAMS  = $(KMC_SINGLE_PARAMS_$(DESIGN_NAME))
endif

# RAM MACROS
KMC_MACROS                 = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS     = $(foreach macro,$(KMC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(KMC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# CORNERS
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

export CORE_UTILIZATION    = 50
export PLACE_DENSITY       = 0.60

# A unit alone brings every internal bus out as pins, far more than its
# core perimeter holds at the default spacing of two tracks, so pins are
# placed one track apart.
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks

# CLOCK TREE INSERTION
# Port delays are taken against a virtual clock whose source latency is the
# insertion delay of the unit's own clock tree (syn/constraint.sdc). This
# assumes that the clock tree of the whole build balances every sink, so the
# flops of a neighbouring unit see the same latency as our own. The figures
# are the middle of the WC range that the unit's last layout measured. A
# unit without a layout keeps 130 ps.
KMC_CLOCK_INSERTION_kmc_pwr  = 111
KMC_CLOCK_INSERTION_kmc_arb  = 149
KMC_CLOCK_INSERTION_kmc_init = 216
KMC_CLOCK_INSERTION_kmc_bank = 283
KMC_CLOCK_INSERTION_kmc_cmdq_count = 70
KMC_CLOCK_INSERTION_kmc_cmdq_hazard = 117
KMC_CLOCK_INSERTION_kmc_cmdq_issue = 97
KMC_CLOCK_INSERTION_kmc_axi_port = 310
KMC_CLOCK_INSERTION_kmc_axi_port_split = 119
export KMC_CLOCK_INSERTION ?= $(or $(KMC_CLOCK_INSERTION_$(DESIGN_NAME)),130)

# HOLD AT THE PORTS
# Every output changes no earlier than this after the clock edge, and every
# input assumes as much of its driver (syn/constraint.sdc). Clock to Q of an
# ASAP7 flop at BC is about 30 ps, so a flop output meets it unbuffered.
export KMC_PORT_HOLD       = 20

# Reset timing and the port hold reference change at clock tree synthesis
export PRE_CTS_TCL         = $(KMC_ROOT)/syn/cts.tcl
export POST_FLOORPLAN_TCL  = $(KMC_ROOT)/syn/floorplan_hold.tcl

# PER-UNIT FLOORPLANS
# kmc_bank has 2,513 pins. Packed one track apart they crowded one stretch
# of the edge and global routing overflowed beside them at 50%. Three tracks
# apart they need about 360 um of the 48 nm M4 and M5 tracks, and a core at
# 35% has about 410 um of edge, so the pins reach every side.
ifeq ($(DESIGN_NAME),kmc_bank)
export CORE_UTILIZATION    = 35
export PLACE_PINS_ARGS     = -min_distance 3 -min_distance_in_tracks
endif

# The CAMs and the age matrix of kmc_cmdq bring their entry fields out as
# pins, so they take the same three-track spacing. kmc_cmdq_rd_cam has 3,337
# pins, which need about 480 um of edge, and 3,840 um2 of cells at 20% give
# about 550 um. kmc_cmdq_wr_cam has 2,528 pins, about 365 um, and 5,770 um2
# at 45% give about 450 um. kmc_cmdq_age has 4,434 pins, nearly all of them
# the age matrix, about 640 um, and 3,540 um2 at 10% give about 750 um.
ifeq ($(DESIGN_NAME),kmc_cmdq_rd_cam)
export CORE_UTILIZATION    = 20
export PLACE_PINS_ARGS     = -min_distance 3 -min_distance_in_tracks
endif
ifeq ($(DESIGN_NAME),kmc_cmdq_wr_cam)
export CORE_UTILIZATION    = 45
export PLACE_PINS_ARGS     = -min_distance 3 -min_distance_in_tracks
endif
ifeq ($(DESIGN_NAME),kmc_cmdq_age)
export CORE_UTILIZATION    = 10
export PLACE_PINS_ARGS     = -min_distance 3 -min_distance_in_tracks
endif

# kmc_cmdq_hazard has 1,326 pins and only 163 um2 of cells, so its core is
# sized by its edge. The pins need about 190 um, and a core at 5% has about
# 230 um.
ifeq ($(DESIGN_NAME),kmc_cmdq_hazard)
export CORE_UTILIZATION    = 5
export PLACE_PINS_ARGS     = -min_distance 3 -min_distance_in_tracks
endif

# kmc_cmdq_hit alone is the 64-entry row compare, with 1,628 pins and
# 336 um2 of cells. The pins need about 235 um, and a core at 7% has about
# 275 um.
ifeq ($(DESIGN_NAME),kmc_cmdq_hit)
export CORE_UTILIZATION    = 7
export PLACE_PINS_ARGS     = -min_distance 3 -min_distance_in_tracks
endif

# The single build's kmc_pwr routed with two metal spacing faults between
# clk and the pins one track beside it on the core edge, so its pins keep
# the flow's default spacing of two tracks.
ifeq ($(KMC_BLOCK)-$(DESIGN_NAME),single-kmc_pwr)
export PLACE_PINS_ARGS     = -min_distance 2 -min_distance_in_tracks
endif

# HOLD BUFFER LIMIT
# These units load register-file write pins straight from their inputs, and
# the macros sit at the far end of a clock tree of up to 260 ps, deeper than
# the insertion delay of the port budget. Hold repair may therefore add more
# buffers than the flow's default limit, see syn/repair_limit.tcl.
ifneq ($(filter $(DESIGN_NAME),kmc_axi_port_rob kmc_dp_write kmc_ecc),)
export KMC_REPAIR_LIMIT     = 1
export PRE_GLOBAL_ROUTE_TCL = $(KMC_ROOT)/syn/repair_limit.tcl
endif
