# Proofs and their Verilator runs. Included by the top Makefile.

BUILD ?= build
VERILATOR ?= verilator
VLT_WAIVERS ?= dv/lint/verilator.vlt
JOBS ?= 2
SBY ?= sby

FORMAL_DIR := $(BUILD)/formal
FORMAL_SRC := dv/formal
FORMAL_UNITS := hx_cfg hx_front_rawbuf hx_out hx_ctx
FORMAL_PROOFS := hx_fifo hx_cfg hx_front_rawbuf hx_front_rawbuf_order hx_out hx_ctx
FORMAL_SIM_CYCLES ?= 20000
FORMAL_SIM_SEED ?= 1

# The raw vector buffer is proved with RawDepth = 8 (hx_front_rawbuf.sby) and with
# RawDepth = 4 (hx_front_rawbuf_order.sby), where the bounded task wraps the pointers.
# Each package copy differs from rtl/hx_pkg.sv in that one value only.

# stimulus width of each harness; a stale value fails the build on a width warning
FORMAL_STIM_hx_cfg := 62
FORMAL_STIM_hx_front_rawbuf := 271
FORMAL_STIM_hx_out := 870
FORMAL_STIM_hx_ctx := 76

# files read by each simulator run, after rtl/hx_pkg.sv
FORMAL_SIM_hx_cfg := rtl/hx_cfg.sv
FORMAL_SIM_hx_front_rawbuf := rtl/hx_lib/hx_sram_sp.sv rtl/hx_lib/hx_rf_1r1w.sv \
  rtl/hx_lib/hx_fifo.sv rtl/hx_front_rawbuf.sv
FORMAL_SIM_hx_out := rtl/hx_lib/hx_fifo.sv rtl/hx_out.sv
FORMAL_SIM_hx_ctx := rtl/hx_lib/hx_sram_sp.sv rtl/hx_lib/hx_fifo.sv rtl/hx_ctx.sv

.PHONY: formal formal-sim $(addprefix formal-,$(FORMAL_PROOFS)) $(addprefix formal-sim-,$(FORMAL_UNITS))

formal: $(addprefix formal-,$(FORMAL_PROOFS)) formal-sim-4state
	@echo "formal: every proof passed ($(FORMAL_PROOFS)), and every harness ran clean in four states"

$(FORMAL_DIR)/raw%/hx_pkg.sv: rtl/hx_pkg.sv $(FORMAL_SRC)/formal.mk
	@mkdir -p $(@D)
	@sed 's/\(localparam int unsigned RawDepth = \)[0-9]*;/\1$*;/' $< > $@
	@grep -q 'RawDepth = $*;' $@ || { echo "formal: RawDepth not found in $<"; rm -f $@; exit 1; }

formal-hx_front_rawbuf: $(FORMAL_DIR)/raw8/hx_pkg.sv
formal-hx_front_rawbuf_order: $(FORMAL_DIR)/raw4/hx_pkg.sv

# sby exits non-zero unless every task of the file passes; a time-out is a failure
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@echo "formal: $*"
	@cd $(FORMAL_SRC) && $(SBY) -f $*.sby --prefix $(CURDIR)/$(FORMAL_DIR)/$* \
	  > $(CURDIR)/$(FORMAL_DIR)/$*.log 2>&1 \
	  || { grep -E 'summary|DONE|ERROR|failed' $(CURDIR)/$(FORMAL_DIR)/$*.log | tail -n 20; exit 1; }
	@grep -E 'DONE \(' $(FORMAL_DIR)/$*.log | sed 's/^SBY [0-9:]* /formal: /'

formal-sim: $(addprefix formal-sim-,$(FORMAL_UNITS))
	@echo "formal-sim: every harness ran clean ($(FORMAL_UNITS))"

$(addprefix formal-sim-,$(FORMAL_UNITS)): formal-sim-%:
	@mkdir -p $(FORMAL_DIR)/sim/$*
	@$(VERILATOR) --binary --timing --assert -Wall -O2 -CFLAGS -O2 -j $(JOBS) \
	  --top-module hx_fv_tb -DHX_FV_HARNESS=$*_fv -DHX_FV_STIM_WIDTH=$(FORMAL_STIM_$*) \
	  --Mdir $(FORMAL_DIR)/sim/$* $(VLT_WAIVERS) rtl/hx_pkg.sv $(FORMAL_SIM_$*) \
	  $(FORMAL_SRC)/$*_fv.sv $(FORMAL_SRC)/hx_fv_tb.sv > $(FORMAL_DIR)/sim/$*/build.log 2>&1 \
	  || { tail -n 40 $(FORMAL_DIR)/sim/$*/build.log; exit 1; }
	@$(FORMAL_DIR)/sim/$*/Vhx_fv_tb +cycles=$(FORMAL_SIM_CYCLES) +seed=$(FORMAL_SIM_SEED) \
	  > $(FORMAL_DIR)/sim/$*/run.log 2>&1 || { tail -n 20 $(FORMAL_DIR)/sim/$*/run.log; exit 1; }
	@grep -q 'no assertion failed' $(FORMAL_DIR)/sim/$*/run.log \
	  || { tail -n 20 $(FORMAL_DIR)/sim/$*/run.log; exit 1; }
	@echo "formal-sim: $* $$(grep 'no assertion failed' $(FORMAL_DIR)/sim/$*/run.log)"
