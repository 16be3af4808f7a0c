# Reset synchronizer, with rst_ni moved between clock edges in and out of test mode.
RST_UNIT_DIR := dv/unit/rst
RST_UNIT_BUILD := $(BUILD)/unit/rst
RST_UNIT_SRCS := rtl/hx_lib/hx_rst_sync.sv $(RST_UNIT_DIR)/tb_rst.sv
RST_UNIT_SEEDS ?= 1 2 3 4
RST_NO_BYPASS := reset did not follow rst_ni

.PHONY: test-rst

UNIT_TESTS += test-rst

$(RST_UNIT_BUILD)/Vtb_rst: $(RST_UNIT_SRCS) $(VLT_WAIVERS)
	@mkdir -p $(RST_UNIT_BUILD)
	$(VERILATOR) --binary --timing --assert -O2 --x-assign unique --x-initial unique \
	  --top-module tb_rst $(VLT_WAIVERS) --Mdir $(RST_UNIT_BUILD) -j $(UNIT_JOBS) \
	  $(RST_UNIT_SRCS) > $(RST_UNIT_BUILD)/build.log 2>&1 \
	  || { tail -n 40 $(RST_UNIT_BUILD)/build.log; exit 1; }

# Every seed must pass, and a wrapper without the test-mode select must be refused.
test-rst: $(RST_UNIT_BUILD)/Vtb_rst
	@status=0; \
	for seed in $(RST_UNIT_SEEDS); do \
	  log=$(RST_UNIT_BUILD)/seed$$seed.log; \
	  if $(RST_UNIT_BUILD)/Vtb_rst +verilator+seed+$$seed +verilator+rand+reset+2 \
	      > $$log 2>&1 && grep -q '^PASS' $$log; then \
	    echo "test-rst: seed $$seed passed"; \
	  else \
	    tail -n 20 $$log; echo "test-rst: seed $$seed FAILED"; status=1; \
	  fi; \
	done; \
	log=$(RST_UNIT_BUILD)/no_bypass.log; \
	if ! $(RST_UNIT_BUILD)/Vtb_rst +no_bypass +verilator+seed+1 +verilator+rand+reset+2 \
	    > $$log 2>&1 && grep -q '$(RST_NO_BYPASS)' $$log && ! grep -q '^PASS' $$log; then \
	  echo "test-rst: wrapper without the test-mode select refused"; \
	else \
	  tail -n 20 $$log; echo "test-rst: wrapper without the test-mode select NOT refused"; status=1; \
	fi; \
	exit $$status
