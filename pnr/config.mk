# Layout of one unit of hx_detector on ASAP7. The unit is named by DESIGN_NAME and its
# netlist comes from synthesis through SYNTH_NETLIST_FILES.

export PLATFORM = asap7
export DESIGN_NAME ?= hx_regs
export DESIGN_NICKNAME = $(DESIGN_NAME)

PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export SDC_FILE = $(PNR_DIR)hx_unit.sdc
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export POST_FINAL_REPORT_TCL = $(PNR_DIR)unit_report.tcl

# CORNERS
export CORNER = WC
export CORNERS = WC BC

# MACROS
# The context store and the raw vector buffer hold one-port macros, and the rotation unit
# and the level engines 1R1W register files.
RAM_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_32x46 fakeregfile_64x64 \
  fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# CLOCK TREE
# The ports are referenced to the earliest and latest clock pins of the unit's own tree.
# Without a skew limit the tree left the macro clocks at depth 3 and the registers at depth
# 6 to 13, 150 to 350 ps apart at WC, and every port path paid that spread. The tree is
# therefore built to a skew limit.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 60

# TIMING REPAIR
# Hold is repaired with a margin, because routing moves the figures of placement.
export HOLD_SLACK_MARGIN = 20

# The ports are referenced to the clock tree after CTS. The flow's own repair after CTS
# would run before that, so it is skipped and the hook moves the ports and then runs the
# same repair.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(PNR_DIR)hold_repair.tcl

# The control unit of the level engines has over a thousand port bits and few cells, so
# its die is sized for the pins.
ifeq ($(DESIGN_NAME),hx_kctl)
export CORE_UTILIZATION = 10
endif

# The QR unit left global routing congested at the default settings, so it is spread
# over a larger core. It is synthesized in parts, and the layout keeps that hierarchy so
# that the routed netlist can be proved against the netlists of the parts.
ifeq ($(DESIGN_NAME),hx_qr)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50
export SYNTH_HIERARCHICAL = 1
export OPENROAD_HIERARCHICAL = 1
endif

# The level engine keeps its arrays in register-file macros, so it has half the cells of
# the flop build on a core to match, while its 1,264 input bits still need hold buffers.
# At 40% those buffers packed the rows, and hold repair after global routing kept moving
# cells off setup-critical paths, so the engine is spread over a larger core.
ifeq ($(DESIGN_NAME),hx_lvl)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50
endif

# The condition-number estimator is synthesized as its three estimate units and the rest,
# each alone, and laid out with that hierarchy. Its 11,273 pins did not fit round the die of
# 40% utilization, so the core is made a little larger. At the default density, hold
# buffers on the paths from order_valid_i into the slot register's load enable left setup
# 17.8 ps short at the slow corner, and the lower density gives them room.
ifeq ($(DESIGN_NAME),hx_cond)
export SYNTH_HIERARCHICAL = 1
export OPENROAD_HIERARCHICAL = 1
export CORE_UTILIZATION = 38
export PLACE_DENSITY = 0.50
endif

# The register outputs of the context store (bcast_o) are captured by the late latency of
# the port clock, which comes from the slow corner, and launched by the fast tree. Between
# global routing and the routed design they lost up to 27 ps of hold at BC, more than the
# margin of 20 ps, so this unit is repaired with a larger one.
ifeq ($(DESIGN_NAME),hx_ctx)
export HOLD_SLACK_MARGIN = 40
endif

# The rotation unit's register outputs (root_rec_o, root_pri_o) are launched by the fast tree
# and captured at the late latency of the port clock. With the margin of 20 ps they missed
# hold at BC by up to 5.1 ps, so this unit is repaired with the margin of the context store.
ifeq ($(DESIGN_NAME),hx_rot)
export HOLD_SLACK_MARGIN = 40
endif

# The LLR generator's register outputs (llr_o) missed hold at BC by up to 12 ps with the
# margin of 20 ps, in the same way as those of the rotation unit, so it gets the larger margin.
ifeq ($(DESIGN_NAME),hx_llr)
export HOLD_SLACK_MARGIN = 40
endif
