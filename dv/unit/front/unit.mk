# Front end, configuration sets and register block, tested together.
FRONT_DIR := $(BUILD)/unit/front
FRONT_SRCS := rtl/hx_pkg.sv rtl/hx_lib/hx_fifo.sv rtl/hx_lib/hx_rf_1r1w.sv \
  rtl/hx_lib/hx_sram_sp.sv rtl/hx_front_rawbuf.sv rtl/hx_front.sv rtl/hx_cfg.sv \
  rtl/hx_regs.sv dv/unit/front/tb_front.sv
FRONT_CPP := dv/unit/front/tb_front_model.cpp dv/model/hx_front.cpp
FRONT_SEED ?= 20261220

.PHONY: test-front
UNIT_TESTS += test-front

test-front:
	@mkdir -p $(FRONT_DIR)
	$(VERILATOR) --binary --timing --assert -O2 $(VLT_UNIT_SPLIT) $(VLT_OPT) -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model" \
	  --top-module tb_front $(CURDIR)/dv/lint/verilator.vlt --Mdir $(FRONT_DIR)/obj -j $(JOBS) \
	  $(addprefix $(CURDIR)/,$(FRONT_SRCS) $(FRONT_CPP)) > $(FRONT_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(FRONT_DIR)/build.log; exit 1; }
	$(FRONT_DIR)/obj/Vtb_front +seed=$(FRONT_SEED) > $(FRONT_DIR)/run.log 2>&1 \
	  || { tail -n 40 $(FRONT_DIR)/run.log; exit 1; }
	@grep -q '^PASS' $(FRONT_DIR)/run.log || { tail -n 40 $(FRONT_DIR)/run.log; exit 1; }
	@grep '^PASS' $(FRONT_DIR)/run.log
