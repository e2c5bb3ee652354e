HFH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
HFH_BUILD ?= reduced
HFH_TOP ?= hfh_top

export DESIGN_NAME = $(HFH_TOP)
export DESIGN_NICKNAME = $(HFH_TOP)_$(HFH_BUILD)
export PLATFORM = asap7

# SOURCES
# The top's own list comes last, when it exists, so that a single unit can also be laid out.
HFH_LISTS := rtl/hfh_lib.f $(sort $(patsubst $(HFH_ROOT)/%,%,$(wildcard $(HFH_ROOT)/rtl/hfh_*/hfh_*.f))) \
  $(if $(wildcard $(HFH_ROOT)/rtl/hfh_top.f),rtl/hfh_top.f)
HFH_SOURCES := $(filter %.sv %.v,$(shell cd $(HFH_ROOT) && cat $(HFH_LISTS)))
export VERILOG_FILES = $(addprefix $(HFH_ROOT)/,$(HFH_SOURCES))
ifeq ($(HFH_BUILD),reduced)
export VERILOG_DEFINES = -D HFH_REDUCED
endif
export SDC_FILE = $(HFH_ROOT)/syn/$(if $(filter hfh_top,$(HFH_TOP)),constraints.sdc,unit.sdc)

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# The full build is mapped module by module. Flat, ABC did not finish the whole block in 80 minutes.
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

# The SDC sets its periods through variables, which the flow cannot read back for ABC.
export ABC_CLOCK_PERIOD_IN_PS = 1666

# MACROS
HFH_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram_256x128 fakeram_256x64 \
  fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(HFH_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HFH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# Some blocks of hfh_arb, and hfh_sym, hfh_csr and hfh_split, have two to three thousand ports for
# their cells, so their dies are sized for the pins and the routing at the edges. hfh_gap, hfh_book
# and the hfh_arb engine and buffer get room for the hold buffers on their wide inputs.
HFH_UTILIZATION := hfh_arb_replay:12 hfh_arb_port:18 hfh_arb_merge:20 hfh_arb_buffer:15 hfh_arb_engine:15 \
  hfh_sym:20 hfh_csr:20 hfh_split:22 hfh_gap:15 hfh_book:18
export CORE_UTILIZATION = $(or $(patsubst $(HFH_TOP):%,%,$(filter $(HFH_TOP):%,$(HFH_UTILIZATION))),25)
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export PDN_TCL = $(HFH_ROOT)/syn/pdn.tcl

# TIMING REPAIR
# Hold is repaired to a margin, because the router's detours can still take a few picoseconds.
export HOLD_SLACK_MARGIN = 20
export PRE_CTS_TCL = $(HFH_ROOT)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(HFH_ROOT)/syn/repair.tcl
