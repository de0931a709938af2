# layout of one unit of the block on ASAP7, UNIT=<name> builds sht_<name>
UNIT ?= deq
SYN_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

export PLATFORM = asap7
export DESIGN_NAME = sht_$(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# source list, with the -F lines of the file lists followed
rtl_files = $(foreach word,$(shell sed -e '/^[[:space:]]*\(\/\/\|#\|$$\)/d' -e 's|^-F[[:space:]]*|@|' $(1)),$(if \
  $(filter @%,$(word)),$(call rtl_files,$(dir $(1))$(patsubst @%,%,$(word))),$(abspath $(dir $(1))$(word))))
export VERILOG_FILES = $(call rtl_files,$(RTL_DIR)/sht.f)
export SDC_FILE = $(abspath $(SYN_DIR)/sht.sdc)

# parameters: the values the top sets where they differ from a unit's defaults, and the units that
# are built smaller than at the top, as their parameters allow
UNIT_PARAMS_mcast = QID_COPIES=4
UNIT_PARAMS_regs = NUM_INIT_UNITS=4
UNIT_PARAMS_qm = QUEUE_COUNT=1024
UNIT_PARAMS_cellbuf = NUM_BANKS=8 BANK_ROWS=512
UNIT_PARAMS_dram_blk = CACHE_ENTRIES=256
export VERILOG_TOP_PARAMS = $(subst =, ,$(UNIT_PARAMS_$(UNIT)))

# corners: slow for setup, fast for hold
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(addprefix $(PLATFORM_DIR)/lef/,fakeram7_256x256.lef fakeram7_2048x39.lef \
  fakeregfile_128x64.lef)
export ADDITIONAL_LIBS = $(addprefix $(PLATFORM_DIR)/lib/NLDM/,fakeram7_256x256.lib fakeram7_2048x39.lib \
  fakeregfile_128x64.lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# the macros have no layers of their own in the platform's GDS
export GDS_ALLOW_EMPTY = fake.*

# floorplan
export CORE_UTILIZATION = $(or $(CORE_UTILIZATION_$(UNIT)),45)
export CORE_ASPECT_RATIO = $(or $(CORE_ASPECT_RATIO_$(UNIT)),1)
export PLACE_DENSITY_LB_ADDON = 0.10
export MACRO_PLACE_HALO = 2 2
export TNS_END_PERCENT = 100

# Units whose macros stand in columns, each facing a channel of cells on its left. A core can be
# made taller than wide so that fewer columns hold every macro. No port is placed on the right edge,
# which the last column takes.
MACRO_COLUMN_UNITS = dram_blk mcast_count stats ingress dram_arb admit regs refill qm cellbuf sched spill
CORE_ASPECT_RATIO_dram_blk = 1.4
CORE_ASPECT_RATIO_mcast_count = 1.3
CORE_UTILIZATION_mcast_count = 35
CORE_ASPECT_RATIO_stats = 1.15
CORE_UTILIZATION_stats = 35
CORE_UTILIZATION_ingress = 35
CORE_UTILIZATION_admit = 35
CORE_UTILIZATION_regs = 35
# The register block's ports stay off the left edge, which its column of 256 x 256 macros walls off
# from the cells, and fill the top and bottom edges at one per track.
PLACE_PINS_ARGS_regs = -exclude left:* -min_distance 1 -min_distance_in_tracks
# The write enables of the register block's table macros come from registers beside them, and one
# ended at -1.0 ps of hold at BC after routing, so hold is repaired with a margin in this unit.
HOLD_SLACK_MARGIN_regs = 20
# Its thousands of outputs take the hold repair's default budget of buffers, so a second hold pass
# with a larger budget follows the repair after the clock tree and after global routing, and setup
# repair follows the latter.
POST_CTS_TCL_regs = $(abspath syn/hold_repair.tcl)
POST_GLOBAL_ROUTE_TCL_regs = $(abspath syn/hold_repair_grt.tcl)
ifdef HOLD_SLACK_MARGIN_$(UNIT)
export HOLD_SLACK_MARGIN = $(HOLD_SLACK_MARGIN_$(UNIT))
endif
CORE_UTILIZATION_refill = 35
# The write data of refill's rest RAM comes from a register beside its register-file macro, and
# one bit ended at -0.5 ps of hold at BC after routing, so hold is repaired with a margin here.
HOLD_SLACK_MARGIN_refill = 20
# Padding refill's 2,048 work and pending outputs would use up the hold repair's buffers and leave
# the rest RAM's macro inputs short, so its repair leaves output hold to the corner report.
PRE_CTS_TCL_refill = $(abspath syn/port_hold.tcl)
ifdef PRE_CTS_TCL_$(UNIT)
export PRE_CTS_TCL = $(PRE_CTS_TCL_$(UNIT))
endif
ifdef POST_CTS_TCL_$(UNIT)
export POST_CTS_TCL = $(POST_CTS_TCL_$(UNIT))
endif
ifdef POST_GLOBAL_ROUTE_TCL_$(UNIT)
export POST_GLOBAL_ROUTE_TCL = $(POST_GLOBAL_ROUTE_TCL_$(UNIT))
endif
# The queue manager at 65,536 descriptors holds 1,207 register-file macros in 44 columns, in a
# core about a millimetre wide. At 55% the columns would leave channels of 6.6 um, too narrow for
# their pin escapes.
CORE_UTILIZATION_qm = 35

# The cell buffer's macros stand in rows instead, with eight 256 x 256 macros to a row. Its ports
# take the top and bottom edges, so that its read data gathers from the rows on M5 and M7.
MACRO_ROWS_cellbuf = 16
CORE_UTILIZATION_cellbuf = 40.4
CORE_ASPECT_RATIO_cellbuf = 1.625
PLACE_PINS_ARGS_cellbuf = -exclude left:*

# The spill engine's 1,024-bit queue vectors cross its macro columns, which pass horizontal wires
# on M6 alone. At 45% the global route kept 15,962 tracks of horizontal overflow over the middle
# columns, most of it on the abandon-pending input and the write data, so the core is larger and
# its ports keep off the left edge, filling the top and bottom at one per track.
CORE_UTILIZATION_spill = 35
# One register-to-register bit ended at -0.8 ps of hold at BC after routing, so hold is repaired
# with a margin here.
HOLD_SLACK_MARGIN_spill = 20
PLACE_PINS_ARGS_spill = -exclude left:* -min_distance 1 -min_distance_in_tracks

# The DRAM arbiter has 7,823 port bits, for the two 512-bit AXI data paths, so its core is sized
# by its perimeter: ports take every track of three edges.
CORE_UTILIZATION_dram_arb = 18
PLACE_PINS_ARGS_dram_arb = -min_distance 1 -min_distance_in_tracks
# The scheduler has 7,770 port bits, placed at one per track. Its 1,024 queues' flop state
# left 447 router DRC violations at 45% utilization, so its core is sized at 35%. Its deficit
# macro's write address missed BC hold by 1.1 ps after hold repair, which gets a margin.
PLACE_PINS_ARGS_sched = -min_distance 1 -min_distance_in_tracks
CORE_UTILIZATION_sched = 35
HOLD_SLACK_MARGIN_sched = 20
ifneq ($(HOLD_SLACK_MARGIN_$(UNIT)),)
export HOLD_SLACK_MARGIN = $(HOLD_SLACK_MARGIN_$(UNIT))
endif
ifneq ($(filter $(UNIT),$(MACRO_COLUMN_UNITS)),)
export MACRO_PLACEMENT_TCL = $(abspath $(SYN_DIR)/macro_columns.tcl)
export MACRO_ROWS = $(MACRO_ROWS_$(UNIT))
export PLACE_PINS_ARGS = -exclude right:* $(PLACE_PINS_ARGS_$(UNIT))
endif
