# OpenROAD flow configuration, one file for both tops
export TOP           ?= rbh_top_st
export UNIT          ?=
export REPO_ROOT     ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
ifeq ($(UNIT),)
export DESIGN_NAME    = $(TOP)
else
export DESIGN_NAME    = $(UNIT)
endif
export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM       = asap7

export VERILOG_FILES  = $(addprefix $(REPO_ROOT)/,$(shell cat $(REPO_ROOT)/rtl/$(TOP).f))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl/include
export VERILOG_DEFINES = -DRBH_SYNTH_MACROS
export SDC_FILE       = $(REPO_ROOT)/syn/constraints.sdc

# Cache size: full for the shipped build, small for layout runs
export SIZE          ?= full
ifeq ($(SIZE),small)
export VERILOG_TOP_PARAMS = SETS 2 WAYS 2 MSHRS 2 WBUF 4 SIG_BITS 16
else ifneq ($(SIZE),full)
$(error SIZE must be full or small)
endif

# Unit layout: the unit is the design, read from the file list of its top.
# Units with NUM_HARTS take the hart count of the top. The arrays are laid out
# as two units. The data bank rbh_arrays_bank is laid out at full size, with
# the RAMs of its eight ways, and has no hart count, so one run serves both
# tops. The tags, line state and grants of rbh_arrays_tag keep 128 sets so
# that their RAMs stay macros, and lose ways instead. The signature is laid
# out at a quarter of its bits. Both are over 40,000 cells at full size. The
# MSHR unit, with its entries, wake-up, refill buffers and allocation, is
# laid out whole at 2 of its 16 entries, the size of the formal proofs. At 16
# it is about 100,000 cells, and the detailed route of 4 entries did not
# finish within the time one run can have.
HARTS_rbh_top_st   = 1
HARTS_rbh_top_smt2 = 2
HART_UNITS   = rbh_arrays_tag rbh_ldpipe rbh_stpipe rbh_st_smb rbh_mshr \
               rbh_mshr_entry rbh_mshr_wake rbh_mshr_rfb rbh_mshr_alloc \
               rbh_wbuf rbh_snoop rbh_victim rbh_csr
UNIT_PARAMS_rbh_arrays_tag = SETS 128 WAYS 2
UNIT_PARAMS_rbh_mshr   = MSHRS 2
UNIT_PARAMS_rbh_sig    = SIG_BITS 1024 STORE_QUERY $(if $(filter rbh_top_smt2,$(TOP)),1,0)
ifneq ($(UNIT),)
ifneq ($(SIZE),full)
$(error UNIT takes its own sizes, leave SIZE at full)
endif
export VERILOG_TOP_PARAMS = $(strip \
  $(if $(filter $(UNIT),$(HART_UNITS)),NUM_HARTS $(HARTS_$(TOP))) $(UNIT_PARAMS_$(UNIT)))
endif

# Front end and synthesis options
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS     = -noabc
export ADDER_MAP_FILE :=

# Corners and SRAM macros
export CORNER         = WC
export CORNERS        = WC BC
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export WC_LIB_FILES   = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES   = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
# rbh_coh has 1,659 ports, which do not fit on the perimeter of a die at 35 %,
# so its die is made larger.
UTILIZATION_rbh_coh = 25
ifeq ($(filter $(UNIT),rbh_arrays_bank rbh_arrays_tag),)
export CORE_UTILIZATION = $(or $(UTILIZATION_$(UNIT)),35)
export PLACE_DENSITY  = 0.55
endif

# Floorplan of the arrays
# syn/arrays_floorplan.tcl places the RAMs in columns with every pin edge on
# an open channel, because detailed routing did not converge with the RAMs
# where the macro placer put them. Rows keep 4.32 um clear of each RAM. The
# bank's die is as high as a column of four data RAMs with room above and
# below for its ports, and as wide as two columns and a channel of 48.5 um
# for the steering logic and the RAM pins. The tag unit's die is square and
# as high as its column of three tag RAMs with about 6 um to spare, which
# leaves roughly a third of it to cells.
ifneq ($(filter $(UNIT),rbh_arrays_bank rbh_arrays_tag),)
export MACRO_PLACEMENT_TCL = $(REPO_ROOT)/syn/arrays_floorplan.tcl
export MACRO_ROWS_HALO_X = 4.32
export MACRO_ROWS_HALO_Y = 2.16
endif
ifeq ($(UNIT),rbh_arrays_bank)
export DIE_AREA       = 0 0 90.72 120.96
export CORE_AREA      = 2.16 2.16 88.56 118.8
export PLACE_DENSITY  = 0.55
endif
ifeq ($(UNIT),rbh_arrays_tag)
export DIE_AREA       = 0 0 151.2 151.2
export CORE_AREA      = 2.16 2.16 149.04 149.04
export PLACE_DENSITY  = 0.55
endif

# Repair hold to 5 ps above zero after clock tree synthesis and global
# routing. The extracted parasitics after detailed routing differ from the
# estimates, and rbh_csr once ended at -0.5 ps of hold slack at BC when
# repaired to zero. A margin of 20 ps put a buffer on every wide input of
# rbh_coh and rbh_csr and stopped at the resizer's buffer limit.
export HOLD_SLACK_MARGIN = 5

# Repair hold of the array units to 15 ps. Their write data runs from the
# ports straight into the data pins of the macros, and with the 5 ps margin
# it ended 2.4 ps (tags) and 5.2 ps (data bank) short at BC after detailed
# routing.
ifneq ($(filter $(UNIT),rbh_arrays_bank rbh_arrays_tag),)
export HOLD_SLACK_MARGIN = 15
endif

# Repair setup of the MSHR unit to 260 ps above zero after clock tree
# synthesis and global routing. Its park acknowledgments and eviction strobes
# run from the line inputs straight to outputs, with about 990 ps for their
# logic, and they ended placement with about 255 ps of slack, against the
# 260 ps that the full-top timing keeps as room for wire delay.
ifeq ($(UNIT),rbh_mshr)
export SETUP_SLACK_MARGIN = 260
endif

# Keep the large units as their own modules so that ABC maps them one at a time
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000

# Map with the ABC area script. On rbh_top_st it halves the Yosys run time
# (14 instead of 27 CPU minutes) and still meets the clock before placement.
export ABC_AREA = 1
