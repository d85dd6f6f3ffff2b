# OpenROAD flow settings for one vidalia-rdma block on ASAP7

VDL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
VDL_UNITS = ctx dma host sq sched txb rxp mpt rxo loss tmr obs

# The block is vdl_top or a single unit, such as vdl_dma
export PLATFORM = asap7
export DESIGN_NAME ?= vdl_dma
export DESIGN_NICKNAME ?= $(patsubst vdl_%,%,$(DESIGN_NAME))

# Sources, from the file lists
ifeq ($(DESIGN_NAME),vdl_top)
  VDL_LISTS = $(VDL_ROOT)/rtl/common.f $(foreach unit,$(VDL_UNITS),$(VDL_ROOT)/rtl/$(unit)/$(unit).f)
  VDL_TOP_FILE = rtl/vdl_top.v
else
  VDL_LISTS = $(VDL_ROOT)/rtl/common.f $(wildcard $(VDL_ROOT)/rtl/$(DESIGN_NICKNAME)/$(DESIGN_NICKNAME).f)
  VDL_TOP_FILE =
endif
VDL_WORDS := $(shell cat $(VDL_LISTS) 2>/dev/null)
export VERILOG_FILES = $(addprefix $(VDL_ROOT)/,$(filter %.v,$(VDL_WORDS)) $(VDL_TOP_FILE))
export VERILOG_INCLUDE_DIRS = $(addprefix $(VDL_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(VDL_WORDS))) rtl/include)
export VERILOG_DEFINES = -DVDL_RAM_MACROS
export SDC_FILE = $(VDL_ROOT)/syn/constraints.sdc

# Corners: the slow corner times setup, both are checked after routing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros that the wrappers in rtl/common can place
VDL_MACROS = \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
  fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39

# The platform's views end the M4 supply straps as little as 24 nm from the pin column,
# where the router cannot land a wire without a spacing fault. macro_views.py writes
# copies with the straps pulled back into the build folder, and the layout reads those.
VDL_MACRO_VIEWS ?= $(VDL_ROOT)/build/syn/macros
export ADDITIONAL_LEFS = $(foreach macro,$(VDL_MACROS),$(VDL_MACRO_VIEWS)/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(VDL_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# The parts of vdl_sq are laid out on their own, with a further hold repair after the clock tree
ifneq ($(filter vdl_sq_%,$(DESIGN_NAME)),)
  export POST_CTS_TCL = $(VDL_ROOT)/syn/part_hold.tcl
endif

# vdl_mpt, whose 620 um die puts its flops 800 ps behind the clock port, and the blocks laid
# out after it time their ports from the clock at one of their own flops (see constraints.sdc).
# The blocks laid out before keep their port delays from the edge, as their figures were taken.
VDL_PORT_REFERENCE_BLOCKS = vdl_mpt vdl_sched vdl_sq_prep vdl_sq_issue vdl_sq_cmpl vdl_sq_retx \
  vdl_rxo
ifneq ($(filter $(VDL_PORT_REFERENCE_BLOCKS),$(DESIGN_NAME)),)
  export VDL_PORT_REFERENCE = 1
endif

# The reorder buffer of vdl_dma takes its write data one gate from a flop, and against the
# macro's 50 ps hold time such paths ended 0.6 ps short at BC after routing. Hold repair
# therefore aims 20 ps past zero there.
ifeq ($(DESIGN_NAME),vdl_dma)
  export HOLD_SLACK_MARGIN = 20
endif

# Floorplan and placement
export CORE_UTILIZATION ?= 40

# vdl_pri_enc alone has 1,035 ports around 166 um2 of logic. At 40 percent its die edge is
# 89 um and the pins need 99 um, so it is placed at 25 percent, which gives about 110 um.
ifeq ($(DESIGN_NAME),vdl_pri_enc)
  export CORE_UTILIZATION = 25
endif
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
