export DESIGN_NAME = cml_llc
export PLATFORM    = asap7

CML_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# BUILD SIZE
# full is the 2 MiB slice for make synth, layout the 256 KiB slice for make pnr.
CML_SIZE ?= full
ifeq ($(CML_SIZE),layout)
  export DESIGN_NICKNAME = cml_llc_layout
  export VERILOG_DEFINES = -D CML_LAYOUT_BUILD
else ifeq ($(CML_SIZE),full)
  export DESIGN_NICKNAME = cml_llc_full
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

export ADDITIONAL_LEFS  = $(foreach macro,$(CML_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(CML_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
