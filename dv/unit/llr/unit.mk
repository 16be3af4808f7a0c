LLR_UNIT_DIR := dv/unit/llr
LLR_UNIT_BUILD := build/unit/llr
LLR_UNIT_RTL := rtl/hx_pkg.sv rtl/hx_lib/hx_fifo.sv rtl/hx_lib/hx_rf_1r1w.sv rtl/hx_llr_slot.sv rtl/hx_llr_hard.sv \
  rtl/hx_llr_prior.sv rtl/hx_llr_extrinsic.sv rtl/hx_llr_emit.sv rtl/hx_llr.sv \
  rtl/hx_out.sv $(LLR_UNIT_DIR)/tb_llr_top.sv
LLR_UNIT_CPP := $(LLR_UNIT_DIR)/tb_llr.cpp $(sort $(wildcard dv/model/hx_*.cpp))
LLR_UNIT_CFLAGS := -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb

.PHONY: test-llr

UNIT_TESTS += test-llr

$(LLR_UNIT_BUILD)/Vtb_llr_top: $(LLR_UNIT_RTL) $(LLR_UNIT_CPP) dv/model/hx_model.h dv/lint/verilator.vlt
	@mkdir -p $(LLR_UNIT_BUILD)
	verilator --cc --exe --build --assert -Wall -O2 $(VLT_UNIT_SPLIT) $(VLT_OPT) -j $(UNIT_JOBS) -CFLAGS "$(LLR_UNIT_CFLAGS)" \
	  --top-module tb_llr_top --Mdir $(LLR_UNIT_BUILD) -o Vtb_llr_top \
	  dv/lint/verilator.vlt $(LLR_UNIT_RTL) $(addprefix $(CURDIR)/,$(LLR_UNIT_CPP)) \
	  > $(LLR_UNIT_BUILD)/build.log 2>&1 || { tail -n 40 $(LLR_UNIT_BUILD)/build.log; exit 1; }

test-llr: $(LLR_UNIT_BUILD)/Vtb_llr_top
	$(LLR_UNIT_BUILD)/Vtb_llr_top
