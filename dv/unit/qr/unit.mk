QR_DIR := dv/unit/qr
QR_BUILD := build/unit/qr
QR_RTL := $(addprefix $(CURDIR)/rtl/,hx_pkg.sv hx_qr_pkg.sv hx_qr_tables.sv hx_qr_mul.sv hx_qr_rsqrt.sv \
  hx_qr_gram.sv hx_qr_schur.sv hx_qr_factor.sv hx_qr_gparam_mul.sv hx_qr_gparam_norm.sv \
  hx_qr_gparam_node.sv hx_qr_gparam_coef.sv hx_qr_gparam.sv hx_qr_grot_scale.sv hx_qr_grot.sv \
  hx_qr_givens.sv hx_qr_out.sv hx_qr.sv)
QR_CPP := $(addprefix $(CURDIR)/,$(QR_DIR)/tb_qr.cpp $(QR_DIR)/qr_ref.cpp $(wildcard dv/model/hx_*.cpp))
QR_SEEDS ?= 1 2

.PHONY: test-qr lint-qr

UNIT_TESTS += test-qr

$(QR_BUILD)/Vhx_qr: $(QR_RTL) $(QR_CPP) $(QR_DIR)/qr_ref.h $(QR_DIR)/lint.vlt $(wildcard dv/model/hx_*.h) \
    dv/tb/tb_rng.h
	@mkdir -p $(QR_BUILD)
	$(VERILATOR) --cc --exe --build --assert -Wall -O2 $(VLT_UNIT_SPLIT) $(VLT_OPT) -j $(UNIT_JOBS) \
	  --x-assign unique --x-initial unique -CFLAGS "-std=c++20 \
	  -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/$(QR_DIR)" \
	  --Mdir $(QR_BUILD) --top-module hx_qr -o Vhx_qr $(CURDIR)/$(QR_DIR)/lint.vlt $(QR_RTL) $(QR_CPP)

test-qr: $(QR_BUILD)/Vhx_qr
	@for seed in $(QR_SEEDS); do \
	  $(QR_BUILD)/Vhx_qr +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; done

lint-qr:
	verilator --lint-only -Wall --assert --top-module hx_qr $(CURDIR)/$(QR_DIR)/lint.vlt $(QR_RTL)
	slang --top hx_qr $(QR_RTL)
