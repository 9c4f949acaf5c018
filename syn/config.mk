export DESIGN_NAME = cml_llc
export PLATFORM    = asap7

CML_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# BUILD SIZE
# full is the 2 MiB slice for make synth, layout the 256 KiB slice for make pnr.
# The layout build is too large to place whole, so CML_UNIT picks one of the
# units that cml_llc instantiates and lays it out on its own.
CML_SIZE  ?= full
CML_UNIT  ?=
CML_UNITS  = cml_req_in cml_tag_pipe cml_mshr cml_data cml_wbq cml_csr cml_blp
ifeq ($(CML_SIZE),layout)
  export DESIGN_NICKNAME = cml_llc_layout
  export VERILOG_DEFINES = -D CML_LAYOUT_BUILD
  ifneq ($(CML_UNIT),)
    ifeq ($(filter $(CML_UNIT),$(CML_UNITS)),)
      $(error CML_UNIT must be one of $(CML_UNITS))
    endif
    export DESIGN_NAME     = $(CML_UNIT)
    export DESIGN_NICKNAME = $(CML_UNIT)_layout
  endif
else ifeq ($(CML_SIZE),full)
  export DESIGN_NICKNAME = cml_llc_full
  ifneq ($(CML_UNIT),)
    $(error CML_UNIT is for the layout build only)
  endif
else
  $(error CML_SIZE must be full or layout)
endif

# SOURCES
export VERILOG_FILES = $(addprefix $(CML_ROOT)/,$(shell grep -v '^[-+]' $(CML_ROOT)/rtl/cml_llc.f))
export SDC_FILE      = $(CML_ROOT)/syn/constraints.sdc

# SYNTHESIS
# Every module keeps its hierarchy so that area can be read per instance.
export SYNTH_HDL_FRONTEND      = slang
export SYNTH_ARGS              = -noabc
export ADDER_MAP_FILE         :=
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM MACROS
# The tile kinds that cml_sram_1p can pick from
CML_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
             fakeram7_256x34 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 fakeram_32x46

CML_MACRO_LIBS = $(foreach macro,$(CML_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS  = $(foreach macro,$(CML_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(CML_MACRO_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# UNIT SETTINGS
# Pins may sit on every track unless a unit says otherwise, because most
# units have over 1,000 port bits on a core of about 100 um a side. Each unit
# sets its utilization and anything else of its own in syn/units, so that a
# change there leaves the other units' results current.
ifneq ($(CML_UNIT),)
  CML_PIN_TRACKS = 1
  include $(CML_ROOT)/syn/units/$(CML_UNIT).mk
  export PLACE_DENSITY_LB_ADDON = 0.20
  export PLACE_PINS_ARGS        = -min_distance $(CML_PIN_TRACKS) -min_distance_in_tracks
  export PRE_IO_PLACEMENT_TCL   = $(CML_ROOT)/syn/io_pins.tcl
  export CML_PORT_BUDGET        = $(CML_ROOT)/syn/units/$(CML_UNIT)_ports.tcl
  # Port delays referenced to a register clock pin after clock tree
  # synthesis, with the tree's timing repair run after them (see
  # syn/constraints.sdc and syn/post_cts.tcl).
  export SKIP_CTS_REPAIR_TIMING = 1
  export POST_CTS_TCL           = $(CML_ROOT)/syn/post_cts.tcl
  export PRE_GLOBAL_ROUTE_TCL   = $(CML_ROOT)/syn/buffer_limit.tcl
  # Hold repair leaves 20 ps, because the routed tree with extracted parasitics
  # comes out faster than the placement estimate that repair works from.
  export HOLD_SLACK_MARGIN      = 20
  # Setup repair aims at 100 ps of slack, not at zero, because detailed
  # routing made paths that global route left just met up to 88 ps slower
  # (cml_data, from -1.7 ps after global route to -89.6 ps at sign-off).
  # The flow does not repair after detailed route. The margin only asks
  # more of the repair; every check still times against the real clock.
  export SETUP_SLACK_MARGIN     = 100
endif

# ASSEMBLY
# CML_ASSEMBLY=1 lays out the 256 KiB slice from the seven laid-out units
# with the settings of syn/assembly.mk, which the units' results do not
# depend on.
export CML_ASSEMBLY ?= 0
ifeq ($(CML_ASSEMBLY),1)
  include $(CML_ROOT)/syn/assembly.mk
endif
