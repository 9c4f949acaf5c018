export DESIGN_NAME     = cml_mc
export DESIGN_NICKNAME = cml_mc
export PLATFORM        = asap7

CML_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)

# LAYOUT UNIT
# The controller is too large to place whole, so make pnr lays out each kind of
# unit that cml_mc instantiates on its own, named by CML_UNIT. A unit that
# cml_mc instantiates once per subchannel is laid out once, with SUBCH_ID 0.
CML_UNIT  ?=
CML_UNITS  = cml_mc_host cml_mc_rdq cml_mc_wrq cml_mc_sched cml_mc_dfi cml_mc_csr \
             cml_mc_scrub cml_mc_clear_merge
ifneq ($(CML_UNIT),)
  ifeq ($(filter $(CML_UNIT),$(CML_UNITS)),)
    $(error CML_UNIT must be one of $(CML_UNITS))
  endif
  export DESIGN_NAME     = $(CML_UNIT)
  export DESIGN_NICKNAME = $(CML_UNIT)_layout
endif

# SOURCES
export VERILOG_FILES = $(addprefix $(CML_ROOT)/,$(shell grep -v '^[-+]' $(CML_ROOT)/rtl/cml_mc.f))
export SDC_FILE      = $(CML_ROOT)/syn/mc/constraints.sdc

# SYNTHESIS
# Every unit keeps its hierarchy so that area can be read per instance.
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

export ADDITIONAL_LEFS  = $(foreach macro,$(CML_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(CML_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# FLOORPLAN
export CORE_UTILIZATION = 40

# UNIT SETTINGS
# The same rules as the slice's units (syn/config.mk), with the port budgets
# and each unit's own settings in syn/mc/units.
ifneq ($(CML_UNIT),)
  CML_PIN_TRACKS = 1
  include $(CML_ROOT)/syn/mc/units/$(CML_UNIT).mk
  export PLACE_DENSITY_LB_ADDON = 0.20
  export PLACE_PINS_ARGS        = -min_distance $(CML_PIN_TRACKS) -min_distance_in_tracks
  export PRE_IO_PLACEMENT_TCL   = $(CML_ROOT)/syn/io_pins.tcl
  export CML_PORT_BUDGET        = $(CML_ROOT)/syn/mc/units/$(CML_UNIT)_ports.tcl
  # Port delays referenced to a register clock pin after clock tree
  # synthesis, with the tree's timing repair run after them (syn/post_cts.tcl)
  export SKIP_CTS_REPAIR_TIMING = 1
  export POST_CTS_TCL           = $(CML_ROOT)/syn/post_cts.tcl
  export PRE_GLOBAL_ROUTE_TCL   = $(CML_ROOT)/syn/buffer_limit.tcl
  # Hold and setup repair margins of the slice's units, for the same reasons
  # (syn/config.mk). Every check still times against the real clock.
  export HOLD_SLACK_MARGIN      = 20
  export SETUP_SLACK_MARGIN     = 100
endif
