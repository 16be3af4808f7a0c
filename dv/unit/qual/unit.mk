QUAL_UNIT_DIR := dv/unit/qual
QUAL_UNIT_BUILD := $(BUILD)/unit/qual
QUAL_UNIT_RTL := rtl/hx_pkg.sv rtl/hx_qual_tables_pkg.sv rtl/hx_qr_mul.sv rtl/hx_qual_log2.sv \
  rtl/hx_qual_code.sv $(QUAL_UNIT_DIR)/tb_qual_top.sv
QUAL_UNIT_CPP := $(QUAL_UNIT_DIR)/tb_qual.cpp
QUAL_UNIT_CFLAGS := -std=c++17 -I$(CURDIR)/dv/tb
QUAL_UNIT_SEED ?= 1

.PHONY: test-qual

UNIT_TESTS += test-qual

$(QUAL_UNIT_BUILD)/Vtb_qual_top: $(QUAL_UNIT_RTL) $(QUAL_UNIT_CPP) dv/tb/tb_rng.h dv/lint/verilator.vlt
	@mkdir -p $(QUAL_UNIT_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall -O2 $(VLT_UNIT_SPLIT) $(VLT_OPT) -j $(UNIT_JOBS) \
	  -CFLAGS "$(QUAL_UNIT_CFLAGS)" --x-assign unique --x-initial unique \
	  --top-module tb_qual_top --Mdir $(QUAL_UNIT_BUILD) -o Vtb_qual_top \
	  $(VLT_WAIVERS) $(QUAL_UNIT_RTL) $(CURDIR)/$(QUAL_UNIT_CPP) \
	  > $(QUAL_UNIT_BUILD)/build.log 2>&1 || { tail -n 40 $(QUAL_UNIT_BUILD)/build.log; exit 1; }

test-qual: $(QUAL_UNIT_BUILD)/Vtb_qual_top
	$(QUAL_UNIT_BUILD)/Vtb_qual_top +seed=$(QUAL_UNIT_SEED) +verilator+seed+$(QUAL_UNIT_SEED) \
	  +verilator+rand+reset+2
