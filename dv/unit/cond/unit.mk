COND_DIR := dv/unit/cond
COND_BUILD := build/unit/cond
COND_RTL := rtl/hx_pkg.sv rtl/hx_cond_pkg.sv rtl/hx_cond_seed.sv rtl/hx_cond_rsqrt.sv \
  rtl/hx_cond_power.sv rtl/hx_cond_chol.sv rtl/hx_cond_kappa.sv rtl/hx_cond.sv
COND_MODEL := $(filter-out %_main.cpp %_test.cpp,$(sort $(wildcard dv/model/hx_*.cpp)))
COND_CPP := $(CURDIR)/$(COND_DIR)/tb_cond.cpp $(CURDIR)/$(COND_DIR)/cond_ref.cpp \
  $(addprefix $(CURDIR)/,$(COND_MODEL))
COND_CFLAGS := -std=c++20 -I$(CURDIR)/$(COND_DIR) -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb \
  -I/usr/include/eigen3
COND_BIN := $(COND_BUILD)/obj/Vhx_cond

.PHONY: test-cond kappa-rtl

UNIT_TESTS += test-cond

$(COND_BIN): $(COND_RTL) $(COND_DIR)/tb_cond.cpp $(COND_DIR)/cond_ref.cpp $(COND_DIR)/cond_ref.h \
    $(COND_MODEL) dv/model/hx_model.h dv/model/hx_arith.h
	@mkdir -p $(COND_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall -O2 $(VLT_UNIT_SPLIT) $(VLT_OPT) --x-assign unique --x-initial unique \
	  -CFLAGS "$(COND_CFLAGS)" --Mdir $(COND_BUILD)/obj --top-module hx_cond -j $(or $(JOBS),2) \
	  dv/lint/verilator.vlt $(COND_RTL) $(COND_CPP) > $(COND_BUILD)/build.log 2>&1 \
	  || { tail -n 40 $(COND_BUILD)/build.log; exit 1; }

test-cond: $(COND_BIN)
	$(COND_BIN) +seed=1 +jobs=600 +accuracy=500 +verilator+rand+reset+2 +verilator+seed+1

# estimate accuracy over 10,000 8x8 Rayleigh channels
kappa-rtl: $(COND_BIN)
	$(COND_BIN) +seed=2 +jobs=0 +accuracy=10000 +verilator+rand+reset+2 +verilator+seed+2
