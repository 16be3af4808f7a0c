LVL_DIR := dv/unit/lvl
LVL_BUILD := $(BUILD)/unit/lvl
LVL_RTL := rtl/hx_pkg.sv rtl/hx_lib/hx_clkgate.sv rtl/hx_lib/hx_rf_1r1w.sv rtl/hx_lvl_pkg.sv \
  rtl/hx_lvl_param.sv rtl/hx_lvl_prior.sv rtl/hx_lvl_free.sv rtl/hx_lvl_fc.sv rtl/hx_lvl_bank.sv rtl/hx_lvl_out.sv rtl/hx_kctl.sv rtl/hx_lvl.sv \
  rtl/hx_tree.sv
LVL_CPP := $(CURDIR)/$(LVL_DIR)/tb_lvl.cpp $(CURDIR)/$(LVL_DIR)/tree_ref.cpp
LVL_MODEL := $(CURDIR)/$(MODEL_BUILD)/libhx_model.a
LVL_CFLAGS := -std=c++20 -I$(CURDIR)/$(LVL_DIR) -I$(CURDIR)/dv/model
# The testbench drives the clock-gate latch model, which Verilator reports as a latch.
LVL_VFLAGS := --cc --exe --build --assert -Wall -Wno-LATCH -O2 $(VLT_UNIT_SPLIT) $(VLT_OPT) -j $(JOBS) $(VLT_WAIVERS) \
  -LDFLAGS $(LVL_MODEL)
# engine positions with a bench of their own: a member's second level, a mid-chain position, the leaf
LVL_POSITIONS := 1 6 15
LVL_SEEDS := 1 2 3

.PHONY: test-lvl test-lvl-chain $(addprefix test-lvl-engine-,$(LVL_POSITIONS))

# make test runs each bench as a target of its own, so that the runner spreads them
UNIT_TESTS += $(addprefix test-lvl-engine-,$(LVL_POSITIONS)) test-lvl-chain \
  test-lvl-macro-engine test-lvl-macro-chain

$(LVL_BUILD)/chain/Vhx_tree: $(LVL_RTL) $(LVL_DIR)/tb_lvl.cpp $(LVL_DIR)/tree_ref.cpp $(LVL_DIR)/tree_ref.h \
    $(MODEL_BUILD)/libhx_model.a
	@mkdir -p $(@D)
	$(VERILATOR) $(LVL_VFLAGS) -CFLAGS "$(LVL_CFLAGS)" --Mdir $(@D) --top-module hx_tree \
	  $(LVL_RTL) $(LVL_CPP) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(LVL_BUILD)/engine%/Vhx_lvl: $(LVL_RTL) $(LVL_DIR)/tb_lvl.cpp $(LVL_DIR)/tree_ref.cpp $(LVL_DIR)/tree_ref.h \
    $(MODEL_BUILD)/libhx_model.a
	@mkdir -p $(@D)
	$(VERILATOR) $(LVL_VFLAGS) -CFLAGS "$(LVL_CFLAGS) -DHX_TB_ENGINE -DHX_POSITION=$*" \
	  -GPosition=$* --Mdir $(@D) --top-module hx_lvl \
	  $(LVL_RTL) $(LVL_CPP) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# random runs, resets in mid-traffic, K fields of 0 and above 16, a sweep of fixed K from 1
# to 16 with priors on every bundle, then the K = 10 latency and interval contract at 8x8 and
# with 4x4 bundles, without priors and with priors on every bundle, and last, with test_en
# held high, a random run and the 8x8 contract with priors on every bundle and a reset run
test-lvl-chain: $(LVL_BUILD)/chain/Vhx_tree
	@for seed in $(LVL_SEEDS); do $(LVL_BUILD)/chain/Vhx_tree +seed=$$seed || exit 1; done
	$(LVL_BUILD)/chain/Vhx_tree +seed=4 +reset
	$(LVL_BUILD)/chain/Vhx_tree +seed=6 +kclamp
	$(LVL_BUILD)/chain/Vhx_tree +seed=5 +phases=2 +ksweep +prior
	$(LVL_BUILD)/chain/Vhx_tree +seed=1 +perf=8 +phases=2 +bundles=200
	$(LVL_BUILD)/chain/Vhx_tree +seed=1 +perf=4 +phases=2 +bundles=200
	$(LVL_BUILD)/chain/Vhx_tree +seed=1 +perf=8 +phases=2 +bundles=200 +prior
	$(LVL_BUILD)/chain/Vhx_tree +seed=1 +perf=4 +phases=2 +bundles=200 +prior
	$(LVL_BUILD)/chain/Vhx_tree +seed=7 +prior +test_en
	$(LVL_BUILD)/chain/Vhx_tree +seed=1 +perf=8 +phases=2 +bundles=200 +prior +test_en
	$(LVL_BUILD)/chain/Vhx_tree +seed=8 +reset +test_en

$(addprefix test-lvl-engine-,$(LVL_POSITIONS)): test-lvl-engine-%: $(LVL_BUILD)/engine%/Vhx_lvl
	@for seed in $(LVL_SEEDS); do $(LVL_BUILD)/engine$*/Vhx_lvl +seed=$$seed +phases=12 || exit 1; done
	$(LVL_BUILD)/engine$*/Vhx_lvl +seed=4 +phases=12 +reset
	$(LVL_BUILD)/engine$*/Vhx_lvl +seed=5 +phases=12 +kclamp
	$(LVL_BUILD)/engine$*/Vhx_lvl +seed=6 +phases=12 +prior +test_en

# The chain goes first. It holds every engine position, so a fault in the mutant run usually
# fails it, and make stops there rather than after the engine benches.
test-lvl: test-lvl-chain $(addprefix test-lvl-engine-,$(LVL_POSITIONS))

# MACRO BUILD
# The parent and passenger arrays as register-file macros, whose models return random bits
# for a read that the macro leaves undefined
LVL_MACRO_BUILD := $(BUILD)/unit/lvl-macro
LVL_MACRO_RTL := $(shell cat dv/macros/macros.f) $(LVL_RTL)
LVL_MACRO_POSITION := 6

.PHONY: test-lvl-macro test-lvl-macro-chain test-lvl-macro-engine

$(LVL_MACRO_BUILD)/chain/Vhx_tree: $(LVL_MACRO_RTL) $(LVL_DIR)/tb_lvl.cpp $(LVL_DIR)/tree_ref.cpp \
    $(LVL_DIR)/tree_ref.h $(MODEL_BUILD)/libhx_model.a
	@mkdir -p $(@D)
	$(VERILATOR) $(LVL_VFLAGS) -DHX_ASAP7_MACROS -CFLAGS "$(LVL_CFLAGS)" --Mdir $(@D) \
	  --top-module hx_tree $(LVL_MACRO_RTL) $(LVL_CPP) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

$(LVL_MACRO_BUILD)/engine/Vhx_lvl: $(LVL_MACRO_RTL) $(LVL_DIR)/tb_lvl.cpp $(LVL_DIR)/tree_ref.cpp \
    $(LVL_DIR)/tree_ref.h $(MODEL_BUILD)/libhx_model.a
	@mkdir -p $(@D)
	$(VERILATOR) $(LVL_VFLAGS) -DHX_ASAP7_MACROS \
	  -CFLAGS "$(LVL_CFLAGS) -DHX_TB_ENGINE -DHX_POSITION=$(LVL_MACRO_POSITION)" \
	  -GPosition=$(LVL_MACRO_POSITION) --Mdir $(@D) --top-module hx_lvl \
	  $(LVL_MACRO_RTL) $(LVL_CPP) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# one random run, one reset run and the 8x8 contract run of the chain, and one engine
test-lvl-macro-chain: $(LVL_MACRO_BUILD)/chain/Vhx_tree
	$(LVL_MACRO_BUILD)/chain/Vhx_tree +seed=1
	$(LVL_MACRO_BUILD)/chain/Vhx_tree +seed=4 +reset
	$(LVL_MACRO_BUILD)/chain/Vhx_tree +seed=1 +perf=8 +phases=2 +bundles=200

test-lvl-macro-engine: $(LVL_MACRO_BUILD)/engine/Vhx_lvl
	$(LVL_MACRO_BUILD)/engine/Vhx_lvl +seed=1 +phases=12

test-lvl-macro: test-lvl-macro-engine test-lvl-macro-chain
