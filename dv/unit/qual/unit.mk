QUAL_UNIT_DIR := dv/unit/qual
QUAL_UNIT_BUILD := $(BUILD)/unit/qual
QUAL_UNIT_RTL := rtl/hx_pkg.sv rtl/hx_qual_tables_pkg.sv rtl/hx_qr_mul.sv rtl/hx_qual_log2.sv \
  rtl/hx_qual_code.sv $(QUAL_UNIT_DIR)/tb_qual_top.sv
QUAL_UNIT_CPP := $(QUAL_UNIT_DIR)/tb_qual.cpp
QUAL_UNIT_CFLAGS := -std=c++17 -I$(CURDIR)/dv/tb
QUAL_UNIT_SEED ?= 1

# the whole unit at its ports, against the model
QUAL_PORT_BUILD := $(BUILD)/unit/qual-port
QUAL_PORT_RTL := rtl/hx_pkg.sv rtl/hx_qual_tables_pkg.sv $(sort $(wildcard rtl/hx_lib/*.sv)) rtl/hx_qr_mul.sv \
  $(filter-out rtl/hx_qual_tables_pkg.sv,$(sort $(wildcard rtl/hx_qual*.sv))) $(QUAL_UNIT_DIR)/tb_qual_unit_top.sv
QUAL_PORT_CPP := $(QUAL_UNIT_DIR)/tb_qual_unit.cpp
QUAL_PORT_MODEL := $(CURDIR)/$(MODEL_BUILD)/libhx_model.a
QUAL_PORT_CFLAGS := -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb
QUAL_PORT_SEEDS ?= 1 2

.PHONY: test-qual test-qual-code test-qual-port

UNIT_TESTS += test-qual

$(QUAL_UNIT_BUILD)/Vtb_qual_top: $(QUAL_UNIT_RTL) $(QUAL_UNIT_CPP) dv/tb/tb_rng.h dv/lint/verilator.vlt
	@mkdir -p $(QUAL_UNIT_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall -O2 $(VLT_UNIT_SPLIT) $(VLT_OPT) -j $(UNIT_JOBS) \
	  -CFLAGS "$(QUAL_UNIT_CFLAGS)" --x-assign unique --x-initial unique \
	  --top-module tb_qual_top --Mdir $(QUAL_UNIT_BUILD) -o Vtb_qual_top \
	  $(VLT_WAIVERS) $(QUAL_UNIT_RTL) $(CURDIR)/$(QUAL_UNIT_CPP) \
	  > $(QUAL_UNIT_BUILD)/build.log 2>&1 || { tail -n 40 $(QUAL_UNIT_BUILD)/build.log; exit 1; }

$(QUAL_PORT_BUILD)/Vtb_qual_unit_top: $(QUAL_PORT_RTL) $(QUAL_PORT_CPP) dv/tb/tb_rng.h dv/model/hx_model.h \
    dv/lint/verilator.vlt $(MODEL_BUILD)/libhx_model.a
	@mkdir -p $(QUAL_PORT_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall -O2 $(VLT_UNIT_SPLIT) $(VLT_OPT) -j $(UNIT_JOBS) \
	  -CFLAGS "$(QUAL_PORT_CFLAGS)" -LDFLAGS $(QUAL_PORT_MODEL) --x-assign unique --x-initial unique \
	  --top-module tb_qual_unit_top --Mdir $(QUAL_PORT_BUILD) -o Vtb_qual_unit_top \
	  $(VLT_WAIVERS) $(QUAL_PORT_RTL) $(CURDIR)/$(QUAL_PORT_CPP) \
	  > $(QUAL_PORT_BUILD)/build.log 2>&1 || { tail -n 40 $(QUAL_PORT_BUILD)/build.log; exit 1; }

test-qual-code: $(QUAL_UNIT_BUILD)/Vtb_qual_top
	$(QUAL_UNIT_BUILD)/Vtb_qual_top +seed=$(QUAL_UNIT_SEED) +verilator+seed+$(QUAL_UNIT_SEED) \
	  +verilator+rand+reset+2

test-qual-port: $(QUAL_PORT_BUILD)/Vtb_qual_unit_top
	@for seed in $(QUAL_PORT_SEEDS); do \
	  $(QUAL_PORT_BUILD)/Vtb_qual_unit_top +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    || exit 1; \
	done

# both benches run, and the target fails afterwards if either failed
test-qual: $(QUAL_UNIT_BUILD)/Vtb_qual_top $(QUAL_PORT_BUILD)/Vtb_qual_unit_top
	@status=0; \
	$(MAKE) test-qual-code || status=1; \
	$(MAKE) test-qual-port || status=1; \
	exit $$status
