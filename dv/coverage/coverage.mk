# LINE AND BRANCH COVERAGE
COV_DIR := $(BUILD)/coverage
COV_OBJ := $(COV_DIR)/obj
COV_BIN := $(COV_OBJ)/V$(TOP)
COV_DATA := $(COV_DIR)/data
COV_SUITE := $(COV_DIR)/suite.txt
COV_FLAGS := --coverage-line --coverage-user
# sub-makes read the same makefile, which includes this fragment
COV_MAKE := $(MAKE) -f $(firstword $(MAKEFILE_LIST))
COV_LINE_MIN ?= 90
COV_BRANCH_MIN ?= 90

COV_UNITS := cov-unit-qr cov-unit-cond cov-unit-llr cov-unit-ctx cov-unit-qual

.PHONY: coverage coverage-build $(COV_UNITS)

# At the testbench's split the coverage set-up comes out as a few very long functions, each of
# which held the compiler for minutes, so this build takes the finer split of the unit benches.
coverage-build:
	@mkdir -p $(COV_DIR)
	$(VERILATOR) $(TB_VLT_FLAGS) $(COV_FLAGS) $(VLT_SPLIT) --Mdir $(COV_OBJ) -j $(JOBS) \
	  $(addprefix $(CURDIR)/,$(TB_SRCS) $(MODEL_SRCS)) > $(COV_DIR)/build.log 2>&1 \
	  || { tail -n 60 $(COV_DIR)/build.log; exit 1; }

# UNIT BENCHES
# Each bench is rebuilt with the coverage options from the sources and C++ files its own
# fragment lists, and runs in its own folder, where it writes coverage.dat.
COV_UNIT_DIR := $(COV_DIR)/unit
COV_UNIT_VFLAGS = --cc --exe --build --assert -Wall -O2 $(COV_FLAGS) $(VLT_SPLIT) $(VLT_OPT) -j $(JOBS)

cov-unit-qr:
	@rm -rf $(COV_UNIT_DIR)/qr && mkdir -p $(COV_UNIT_DIR)/qr
	$(VERILATOR) $(COV_UNIT_VFLAGS) --x-assign unique --x-initial unique \
	  -CFLAGS "-std=c++20 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/$(QR_DIR)" \
	  --Mdir $(COV_UNIT_DIR)/qr/obj --top-module hx_qr -o Vhx_qr $(CURDIR)/$(QR_DIR)/lint.vlt \
	  $(QR_RTL) $(QR_CPP) > $(COV_UNIT_DIR)/qr/build.log 2>&1
	cd $(COV_UNIT_DIR)/qr && for seed in $(QR_SEEDS); do mkdir -p $$seed && (cd $$seed && \
	  ../obj/Vhx_qr +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed) || exit 1; done

cov-unit-cond:
	@rm -rf $(COV_UNIT_DIR)/cond && mkdir -p $(COV_UNIT_DIR)/cond
	$(VERILATOR) $(COV_UNIT_VFLAGS) --x-assign unique --x-initial unique -CFLAGS "$(COND_CFLAGS)" \
	  --Mdir $(COV_UNIT_DIR)/cond/obj --top-module hx_cond $(VLT_WAIVERS) $(COND_RTL) $(COND_CPP) \
	  > $(COV_UNIT_DIR)/cond/build.log 2>&1
	$(COV_UNIT_DIR)/cond/obj/Vhx_cond +seed=1 +jobs=600 +accuracy=500 +verilator+rand+reset+2 \
	  +verilator+seed+1 +coverage=$(COV_UNIT_DIR)/cond/coverage.dat

cov-unit-llr:
	@rm -rf $(COV_UNIT_DIR)/llr && mkdir -p $(COV_UNIT_DIR)/llr
	$(VERILATOR) $(COV_UNIT_VFLAGS) -CFLAGS "$(LLR_UNIT_CFLAGS)" --top-module tb_llr_top \
	  --Mdir $(COV_UNIT_DIR)/llr/obj -o Vtb_llr_top $(VLT_WAIVERS) $(LLR_UNIT_RTL) \
	  $(addprefix $(CURDIR)/,$(LLR_UNIT_CPP)) > $(COV_UNIT_DIR)/llr/build.log 2>&1
	cd $(COV_UNIT_DIR)/llr && obj/Vtb_llr_top

cov-unit-ctx:
	@rm -rf $(COV_UNIT_DIR)/ctx && mkdir -p $(COV_UNIT_DIR)/ctx
	$(VERILATOR) $(COV_UNIT_VFLAGS) -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model" \
	  --x-assign unique --x-initial unique --top-module tb_ctx_rot --Mdir $(COV_UNIT_DIR)/ctx/obj \
	  -o Vtb_ctx_rot $(VLT_WAIVERS) $(addprefix $(CURDIR)/,$(CTX_UNIT_RTL)) $(CTX_UNIT_CPP) \
	  > $(COV_UNIT_DIR)/ctx/build.log 2>&1
	cd $(COV_UNIT_DIR)/ctx && obj/Vtb_ctx_rot --seed $(CTX_UNIT_SEED) +verilator+seed+$(CTX_UNIT_SEED) \
	  +verilator+rand+reset+2

cov-unit-qual: $(MODEL_BUILD)/libhx_model.a
	@rm -rf $(COV_UNIT_DIR)/qual && mkdir -p $(COV_UNIT_DIR)/qual
	$(VERILATOR) $(COV_UNIT_VFLAGS) --x-assign unique --x-initial unique -CFLAGS "$(QUAL_PORT_CFLAGS)" \
	  -LDFLAGS $(QUAL_PORT_MODEL) --top-module tb_qual_unit_top --Mdir $(COV_UNIT_DIR)/qual/obj \
	  -o Vtb_qual_unit_top $(VLT_WAIVERS) $(QUAL_PORT_RTL) $(CURDIR)/$(QUAL_PORT_CPP) \
	  > $(COV_UNIT_DIR)/qual/build.log 2>&1
	cd $(COV_UNIT_DIR)/qual && for seed in $(QUAL_PORT_SEEDS); do mkdir -p $$seed && (cd $$seed && \
	  ../obj/Vtb_qual_unit_top +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2) || exit 1; done

# the top-level suite and the coverage suite, every run writing its own data file
$(COV_SUITE): dv/tb/suite.txt dv/coverage/suite_cov.txt
	@mkdir -p $(@D)
	@cat $^ | sed -e 's/#.*//' -e '/^[[:space:]]*$$/d' \
	  -e 's|$$| +coverage_dir=$(CURDIR)/$(COV_DATA)|' > $@

coverage: $(COV_SUITE)
	@rm -rf $(COV_DATA) $(COV_DIR)/top $(COV_DIR)/units $(COV_UNIT_DIR) $(COV_DIR)/cover.txt
	@mkdir -p $(COV_DATA)
	$(RUNNER) --out $(COV_DIR) --units "$(COV_UNITS)" --make "$(COV_MAKE)" \
	  --build "$(COV_MAKE) coverage-build" --bin $(COV_BIN) --suite $(COV_SUITE) \
	  --cover dv/tb/cover_points.txt
	$(PYTHON) dv/coverage/coverage_check.py --data $(COV_DATA) \
	  $(foreach unit,$(COV_UNITS),--data $(COV_UNIT_DIR)/$(unit:cov-unit-%=%)) --out $(COV_DIR) \
	  --exclude dv/coverage/exclusions.txt --cover-points dv/tb/cover_points.txt \
	  --cover-counts $(COV_DIR)/cover.txt --line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN)
