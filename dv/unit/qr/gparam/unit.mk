GPARAM_DIR := dv/unit/qr/gparam
GPARAM_BUILD := build/unit/qr/gparam
GPARAM_RTL := $(addprefix rtl/,hx_pkg.sv hx_qr_pkg.sv hx_qr_tables.sv hx_qr_mul.sv hx_qr_rsqrt.sv \
  hx_qr_gparam_mul.sv hx_qr_gparam_norm.sv hx_qr_gparam_node.sv hx_qr_gparam_coef.sv hx_qr_gparam.sv)
GPARAM_BIN := $(GPARAM_BUILD)/obj/Vhx_qr_gparam
GPARAM_SEEDS ?= 1 2 3

# the bench checks the latencies of the package, so it takes them from there
GPARAM_NODE_LATENCY := $(shell sed -n 's/.*NodeLatency = \([0-9][0-9]*\);.*/\1/p' rtl/hx_qr_pkg.sv)
GPARAM_COEF_LATENCY := $(shell sed -n 's/.*CoefLatency = \([0-9][0-9]*\);.*/\1/p' rtl/hx_qr_pkg.sv)
GPARAM_CFLAGS := -std=c++20 -I$(CURDIR)/dv/tb \
  -DNODE_LATENCY=$(GPARAM_NODE_LATENCY) -DCOEF_LATENCY=$(GPARAM_COEF_LATENCY)

.PHONY: test-qr-gparam lint-qr-gparam

UNIT_TESTS += test-qr-gparam

$(GPARAM_BIN): $(GPARAM_RTL) $(GPARAM_DIR)/tb_gparam.cpp $(GPARAM_DIR)/lint.vlt dv/tb/tb_rng.h
	@test -n "$(GPARAM_NODE_LATENCY)" -a -n "$(GPARAM_COEF_LATENCY)" \
	  || { echo "test-qr-gparam: latencies not found in rtl/hx_qr_pkg.sv"; exit 1; }
	@mkdir -p $(GPARAM_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall -O2 $(VLT_OPT) --x-assign unique --x-initial unique \
	  -CFLAGS "$(GPARAM_CFLAGS)" --Mdir $(GPARAM_BUILD)/obj --top-module hx_qr_gparam \
	  -j $(or $(JOBS),2) $(GPARAM_DIR)/lint.vlt $(GPARAM_RTL) $(CURDIR)/$(GPARAM_DIR)/tb_gparam.cpp \
	  > $(GPARAM_BUILD)/build.log 2>&1 || { tail -n 40 $(GPARAM_BUILD)/build.log; exit 1; }

test-qr-gparam: $(GPARAM_BIN)
	@for seed in $(GPARAM_SEEDS); do \
	  $(GPARAM_BIN) +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; done

lint-qr-gparam:
	$(VERILATOR) --lint-only -Wall --assert --top-module hx_qr_gparam $(GPARAM_DIR)/lint.vlt $(GPARAM_RTL)
	$(SLANG) --top hx_qr_gparam $(SLANG_FLAGS) $(GPARAM_RTL)
