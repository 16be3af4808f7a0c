# Register-file wrapper against a plain array, in the flop build and on the macro models.
RF_UNIT_DIR := dv/unit/rf
RF_UNIT_BUILD := $(BUILD)/unit/rf
RF_UNIT_SRCS := rtl/hx_pkg.sv rtl/hx_lvl_pkg.sv rtl/hx_lib/hx_rf_1r1w.sv \
  $(RF_UNIT_DIR)/tb_rf_port.sv $(RF_UNIT_DIR)/tb_rf.sv
RF_UNIT_MACROS := $(shell cat dv/macros/macros.f 2>/dev/null)
RF_UNIT_SEEDS ?= 1 2 3 4
RF_UNIT_BUILDS := flop macro
RF_UNIT_FLAGS_flop :=
RF_UNIT_FLAGS_macro := -DHX_ASAP7_MACROS $(RF_UNIT_MACROS)
RF_COLLISION := read and write of one address in one cycle

.PHONY: test-rf

UNIT_TESTS += test-rf

$(RF_UNIT_BUILD)/%/Vtb_rf: $(RF_UNIT_SRCS) $(RF_UNIT_MACROS) dv/macros/macros.f
	@mkdir -p $(RF_UNIT_BUILD)/$*
	$(VERILATOR) --binary --timing --assert -O2 --x-assign unique --x-initial unique \
	  --top-module tb_rf $(VLT_WAIVERS) --Mdir $(RF_UNIT_BUILD)/$* -j $(JOBS) \
	  $(RF_UNIT_FLAGS_$*) $(RF_UNIT_SRCS) > $(RF_UNIT_BUILD)/$*/build.log 2>&1 \
	  || { tail -n 40 $(RF_UNIT_BUILD)/$*/build.log; exit 1; }

# Every seed must pass, and a planted collision must stop the run with the wrapper's message.
test-rf: $(foreach build,$(RF_UNIT_BUILDS),$(RF_UNIT_BUILD)/$(build)/Vtb_rf)
	@status=0; \
	for build in $(RF_UNIT_BUILDS); do \
	  for seed in $(RF_UNIT_SEEDS); do \
	    log=$(RF_UNIT_BUILD)/$$build/seed$$seed.log; \
	    if $(RF_UNIT_BUILD)/$$build/Vtb_rf +verilator+seed+$$seed +verilator+rand+reset+2 \
	        > $$log 2>&1 && grep -q '^PASS' $$log; then \
	      echo "test-rf: $$build seed $$seed passed"; \
	    else \
	      tail -n 20 $$log; echo "test-rf: $$build seed $$seed FAILED"; status=1; \
	    fi; \
	  done; \
	  log=$(RF_UNIT_BUILD)/$$build/collide.log; \
	  if ! $(RF_UNIT_BUILD)/$$build/Vtb_rf +collide +verilator+seed+1 +verilator+rand+reset+2 \
	      > $$log 2>&1 && grep -q '$(RF_COLLISION)' $$log && ! grep -q '^PASS' $$log; then \
	    echo "test-rf: $$build planted collision refused by the assertion"; \
	  else \
	    tail -n 20 $$log; echo "test-rf: $$build planted collision NOT refused"; status=1; \
	  fi; \
	done; \
	exit $$status
