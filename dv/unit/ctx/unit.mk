CTX_UNIT_DIR := dv/unit/ctx
CTX_UNIT_BUILD := $(BUILD)/unit/ctx
CTX_UNIT_RTL := rtl/hx_pkg.sv $(sort $(wildcard rtl/hx_lib/*.sv)) \
  rtl/hx_ctx.sv rtl/hx_rot_row.sv rtl/hx_rot_prior.sv rtl/hx_rot_seed.sv \
  rtl/hx_rot_recip.sv rtl/hx_rot.sv $(CTX_UNIT_DIR)/tb_ctx_rot.sv
CTX_UNIT_MODEL := $(addprefix dv/model/,hx_pack.cpp hx_ctx.cpp hx_rot.cpp hx_prior.cpp)
CTX_UNIT_CPP := $(CURDIR)/$(CTX_UNIT_DIR)/ctx_rot_main.cpp $(addprefix $(CURDIR)/,$(CTX_UNIT_MODEL))
CTX_UNIT_SEED ?= 1

.PHONY: test-ctx test-ctx-tail

UNIT_TESTS += test-ctx test-ctx-tail

# test-ctx-tail builds a copy of its own, because the runner builds unit targets side by side
CTX_TAIL_BUILD := $(BUILD)/unit/ctx-tail

$(CTX_UNIT_BUILD)/Vtb_ctx_rot $(CTX_TAIL_BUILD)/Vtb_ctx_rot: %/Vtb_ctx_rot: $(CTX_UNIT_RTL) \
    $(CTX_UNIT_DIR)/ctx_rot_main.cpp $(CTX_UNIT_MODEL) dv/model/hx_model.h dv/model/hx_arith.h
	@mkdir -p $*
	$(VERILATOR) --cc --exe --build --assert -Wall -O2 $(VLT_UNIT_SPLIT) $(VLT_OPT) -j $(UNIT_JOBS) \
	  -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model" \
	  --x-assign unique --x-initial unique \
	  --Mdir $* --top-module tb_ctx_rot -o Vtb_ctx_rot $(VLT_WAIVERS) \
	  $(addprefix $(CURDIR)/,$(CTX_UNIT_RTL)) $(CTX_UNIT_CPP) \
	  > $*/build.log 2>&1 || { tail -n 40 $*/build.log; exit 1; }

test-ctx: $(CTX_UNIT_BUILD)/Vtb_ctx_rot
	$(CTX_UNIT_BUILD)/Vtb_ctx_rot --seed $(CTX_UNIT_SEED) +verilator+seed+$(CTX_UNIT_SEED) \
	  +verilator+rand+reset+2

# the bundle interval at a job change after a one-row bundle
test-ctx-tail: $(CTX_TAIL_BUILD)/Vtb_ctx_rot
	$(CTX_TAIL_BUILD)/Vtb_ctx_rot --seed $(CTX_UNIT_SEED) --test tail_switch +verilator+seed+$(CTX_UNIT_SEED) \
	  +verilator+rand+reset+2
