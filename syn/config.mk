# Pigeonhole-FH ORFS configuration

PFH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Select build and design
BUILD ?= large
UNIT  ?= pfh_top

export PLATFORM    = asap7
export DESIGN_NICKNAME = $(UNIT)_$(BUILD)

# Units with interface ports are synthesized through their flat-port wrapper
ifeq ($(UNIT),pfh_top)
export DESIGN_NAME = pfh_top
else
export DESIGN_NAME = $(UNIT)_wrap
endif

# Read sources from the shipped file list
PFH_SOURCES := $(shell grep -v '^\s*-' $(PFH_ROOT)/rtl/pfh.f)
export VERILOG_FILES = $(addprefix $(PFH_ROOT)/,$(PFH_SOURCES)) \
                       $(wildcard $(PFH_ROOT)/syn/wrappers/$(DESIGN_NAME).sv)
export VERILOG_TOP_PARAMS = $(shell sed -n 's/^-G\([A-Za-z_]*\)=\(.*\)$$/\1 \2/p' $(PFH_ROOT)/rtl/pfh_$(BUILD).f)
export SDC_FILE = $(PFH_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Add RAM macros
PFH_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 \
             fakeram7_256x32 fakeram_256x128 fakeram_256x64 fakeram_512x8 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(PFH_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PFH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Set slow and fast corners
export CORNER  = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Size the floorplan
# Give the feed flush a fixed die, because its few cells at the usual utilization would
# make a die too small for its 238 ports
# Give the tracker's order part a fixed die too, because its 3,201 ports need more
# than twice the 1,428 pin positions of the die that its cells make
ifeq ($(UNIT),pfh_feed_flush)
export DIE_AREA  = 0 0 30 30
export CORE_AREA = 2.16 2.16 27.84 27.84
else ifeq ($(UNIT),pfh_seq_order)
export DIE_AREA  = 0 0 80 80
export CORE_AREA = 2.16 2.16 77.84 77.84
else
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
endif
export PLACE_DENSITY ?= 0.55

# Repair hold at clock tree synthesis and global routing without the flow's buffer cap
export PRE_CTS_TCL = $(PFH_ROOT)/syn/repair_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PFH_ROOT)/syn/repair_hold.tcl

# Leave rows between the RAM macros of the store's link, free list and bank
# parts. With the 2 um halo their macros abut, and buffers that clock tree
# synthesis or the resizer places between them find no row nearby.
ifneq ($(filter $(UNIT),pfh_store_links pfh_store_free_list pfh_store_banks),)
export CORE_UTILIZATION = 30
export MACRO_PLACE_HALO = 4 4
endif

# Keep large modules of the top apart, because ABC stalls on the whole top flattened
ifeq ($(UNIT),pfh_top)
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 2000
endif

# Map each unit once, although the front end names every instance as its own module
export SYNTH_CANONICALIZE_TCL = $(PFH_ROOT)/syn/merge_modules.tcl
