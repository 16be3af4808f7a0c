SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS += --no-builtin-rules --no-print-directory

# SETTINGS
NPROC := $(shell nproc 2>/dev/null || echo 2)
JOBS ?= $(NPROC)
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang

BUILD := build
TOP := hx_detector
TOP_FLIST := rtl/$(TOP).f
FLISTS := $(sort $(wildcard rtl/*.f))
SHIPPED := $(patsubst rtl/%.f,%,$(FLISTS))

VLT_WAIVERS := dv/lint/verilator.vlt
# A unit bench is compiled in small files, so that the build runs in parallel and no single
# generated function (the coverage table above all) holds the compiler for minutes.
VLT_SPLIT := --output-split 1000 --output-split-cfuncs 1000
# The benches of the mutant run group their files in the same way whatever JOBS is, so that a
# mutant's copy, built with JOBS=1, takes every group its fault left alone from the cache.
VLT_UNIT_SPLIT := $(VLT_SPLIT) --output-groups 2
# Hot code is compiled at -O2 and cold code (constructors, initial blocks, the coverage set-up)
# at -O0, which gave the same logs and coverage data as -O2 and -O1 and no slower runs.
# Verilator's makefile puts -CFLAGS last on the compiler's line, where an -O would override
# these, so a bench built with them keeps -O out of its -CFLAGS.
VLT_OPT := -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 -MAKEFLAGS OPT_SLOW=-O0
# make test builds up to JOBS unit benches side by side with the top-level testbench, so the
# small benches compile two files at a time to keep the compilers within the machine's memory.
UNIT_JOBS := 2
SLANG_WAIVERS := dv/lint/slang.flags
KNOWN_ISSUES := dv/tests/known_issues.txt

# COMPILER CACHE
# Verilator's makefiles put OBJCACHE in front of every compile. Paths below the checkout are
# hashed relative to it, so the copies of the mutant run share the cache of the checkout.
CCACHE ?= $(shell command -v ccache 2>/dev/null)
ifneq ($(CCACHE),)
export OBJCACHE := $(CCACHE)
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR := $(CURDIR)
endif

# MODEL AND UNIT FRAGMENTS
# the model comes first because unit fragments name its library in their prerequisites
UNIT_TESTS :=
-include dv/model/model.mk
-include $(sort $(wildcard dv/unit/*/unit.mk))
-include $(sort $(wildcard dv/unit/*/*/unit.mk))
# the longest unit targets start first, so that the runner does not end on one of them
UNIT_FIRST := test-lvl-chain test-lvl-macro-chain test-front test-cond model-check test-qr
UNIT_TESTS := $(foreach target,$(UNIT_FIRST),$(filter $(target),$(UNIT_TESTS))) \
  $(filter-out $(UNIT_FIRST),$(UNIT_TESTS))

# TOOL-SPECIFIC TARGETS
include tools/tools.mk

.PHONY: help all flist lint lint-flist test tb-build tb-macro-build test-macro perf mutants \
  mutants-draw clean

help:
	@echo "make lint         Verilator and slang on every shipped file list"
	@echo "make test         unit tests and top-level tests, with short target measurements"
	@echo "make elab         synthesis reads the whole design and checks its structure"
	@echo "make test-macro   the top-level testbench on the PDK macro models (part of make test)"
	@echo "make perf         full-length measurements of the throughput, latency and switch targets"
	@echo "make test-sim     the top-level testbench built with the simulator"
	@echo "make synth        full-size synthesis and timing at the slow corner"
	@echo "make coverage     line and branch coverage of the top-level and unit benches"
	@echo "make formal       every proof (make -j2 formal runs two at a time)"
	@echo "make mutants      deliberate one-line faults applied to copies of the RTL"
	@echo "make flist        rewrite rtl/hx_detector.f from the sources in rtl/"

all: lint test elab

# LINT
LINT_DIR := $(BUILD)/lint
LINT_TARGETS := $(addprefix lint-,$(SHIPPED))
SLANG_FLAGS = $(shell grep -v '^\#' $(SLANG_WAIVERS) | sed 's/\#.*//')

lint: lint-flist $(LINT_TARGETS)
	@echo "lint: $(words $(SHIPPED)) shipped builds clean ($(SHIPPED))"

# every hx_ source must be in the top file list, and every listed file must exist
lint-flist:
	@status=0; \
	for file in $$(ls rtl/hx_*.sv rtl/hx_lib/*.sv); do \
	  grep -qx "$$file" $(TOP_FLIST) || { echo "lint: $$file is missing from $(TOP_FLIST)"; status=1; }; \
	done; \
	for file in $$(grep -v '^\s*\(#\|//\|$$\)' $(TOP_FLIST)); do \
	  test -f "$$file" || { echo "lint: $(TOP_FLIST) lists $$file, which does not exist"; status=1; }; \
	done; \
	exit $$status

# rewrite the top file list: packages first, then the wrappers, the units and the top
flist:
	@{ echo rtl/hx_pkg.sv; \
	  ls rtl/hx_*_pkg.sv 2>/dev/null || true; \
	  ls rtl/hx_lib/*.sv; \
	  ls rtl/hx_*.sv | grep -v -e '_pkg\.sv$$' -e '^rtl/hx_pkg\.sv$$' -e '^rtl/$(TOP)\.sv$$'; \
	  echo rtl/$(TOP).sv; } > $(TOP_FLIST)
	@echo "flist: $$(wc -l < $(TOP_FLIST)) files in $(TOP_FLIST)"

$(LINT_TARGETS): lint-%: rtl/%.f $(VLT_WAIVERS) $(SLANG_WAIVERS)
	@mkdir -p $(LINT_DIR)
	@echo "lint: $* (Verilator)"
	@$(VERILATOR) --lint-only -Wall --assert --top-module $* $(VLT_WAIVERS) -f rtl/$*.f \
	  > $(LINT_DIR)/$*.verilator.log 2>&1 || { cat $(LINT_DIR)/$*.verilator.log; exit 1; }
	@echo "lint: $* (slang)"
	@$(SLANG) --top $* $(SLANG_FLAGS) -f rtl/$*.f \
	  > $(LINT_DIR)/$*.slang.log 2>&1 || { cat $(LINT_DIR)/$*.slang.log; exit 1; }
	@grep -q "0 errors, 0 warnings" $(LINT_DIR)/$*.slang.log || { cat $(LINT_DIR)/$*.slang.log; exit 1; }

# TOP-LEVEL TESTBENCH
TB_DIR := $(BUILD)/tb
TB_OBJ := $(TB_DIR)/obj
TB_BIN := $(TB_OBJ)/V$(TOP)
TB_SRCS := $(sort $(wildcard dv/tb/*.cpp))
MODEL_SRCS ?= $(filter-out %_main.cpp %_test.cpp,$(sort $(wildcard dv/model/*.cpp)))
TB_INCLUDES := -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model -I$(CURDIR)/sw
TB_CXXFLAGS := -std=c++17 $(TB_INCLUDES)
TB_CFLAGS := -O2 $(TB_CXXFLAGS)

# options shared by every simulator build of the top-level testbench; the output is split
# finely so that the C++ compile of the design spreads over every core
TB_VFLAGS := --cc --exe --build --assert -Wall -O2 \
  --x-assign unique --x-initial unique \
  --output-split 3000 --output-split-cfuncs 3000 \
  --top-module $(TOP) -CFLAGS "$(TB_CFLAGS)" \
  $(VLT_WAIVERS) -f $(TOP_FLIST)
# Verilator's own builds take their -O levels from VLT_OPT rather than from -CFLAGS
TB_VLT_FLAGS := $(subst -CFLAGS "$(TB_CFLAGS)",-CFLAGS "$(TB_CXXFLAGS)",$(TB_VFLAGS)) $(VLT_OPT)

tb-build:
	@mkdir -p $(TB_DIR)
	$(VERILATOR) $(TB_VLT_FLAGS) --Mdir $(TB_OBJ) -j $(JOBS) \
	  $(addprefix $(CURDIR)/,$(TB_SRCS) $(MODEL_SRCS)) > $(TB_DIR)/build.log 2>&1 \
	  || { tail -n 60 $(TB_DIR)/build.log; exit 1; }

RUNNER := $(PYTHON) dv/tb/run_tests.py --jobs $(JOBS) --known $(KNOWN_ISSUES)

# The runner builds both testbenches beside the unit targets, runs the suite as soon as the
# first is built, and starts the shards of the macro selection once both are.
test:
	$(RUNNER) --out $(TB_DIR)/test \
	  --units "$(UNIT_TESTS)" --make "$(MAKE)" \
	  --build "$(MAKE) tb-build" --build "$(MAKE) tb-macro-build" \
	  --after-build "$(TB_MACRO_SHARDS)" \
	  --bin $(TB_BIN) --suite dv/tb/suite.txt \
	  --cover dv/tb/cover_points.txt

perf:
	$(RUNNER) --out $(TB_DIR)/perf \
	  --build "$(MAKE) tb-build" --bin $(TB_BIN) --suite dv/tb/perf.txt

# TOP-LEVEL TESTBENCH ON THE MACRO MODELS
# The same harness built with the macro guard, so the RAM wrappers instantiate our models of
# the PDK macros, which return random bits wherever a macro leaves its read data undefined.
# make test runs a selection of the suite on it, in shards.
TB_MACRO_DIR := $(BUILD)/tb-macro
TB_MACRO_OBJ := $(TB_MACRO_DIR)/obj
TB_MACRO_BIN := $(TB_MACRO_OBJ)/V$(TOP)
MACRO_FLIST := dv/macros/macros.f
MACRO_SUITE := dv/tb/suite_macro.txt
MACRO_SHARDS := 3
TB_MACRO_SHARDS := $(addprefix test-macro-,$(shell seq $(MACRO_SHARDS)))

.PHONY: $(TB_MACRO_SHARDS)

tb-macro-build:
	@mkdir -p $(TB_MACRO_DIR)
	$(VERILATOR) $(TB_VLT_FLAGS) -DHX_ASAP7_MACROS -f $(MACRO_FLIST) --Mdir $(TB_MACRO_OBJ) -j $(JOBS) \
	  $(addprefix $(CURDIR)/,$(TB_SRCS) $(MODEL_SRCS)) > $(TB_MACRO_DIR)/build.log 2>&1 \
	  || { tail -n 60 $(TB_MACRO_DIR)/build.log; exit 1; }

test-macro:
	$(RUNNER) --out $(TB_MACRO_DIR)/test \
	  --build "$(MAKE) tb-macro-build" --bin $(TB_MACRO_BIN) --suite $(MACRO_SUITE)

# Shard K runs every MACRO_SHARDS-th run of the expanded selection from the K-th, one at a
# time, on the build that is there (it is built only if missing).
$(TB_MACRO_BIN):
	$(MAKE) tb-macro-build

$(TB_MACRO_SHARDS): test-macro-%: $(TB_MACRO_BIN)
	$(PYTHON) dv/tb/run_tests.py --jobs 1 --known $(KNOWN_ISSUES) --out $(TB_MACRO_DIR)/test-$* \
	  --bin $(TB_MACRO_BIN) --suite $(MACRO_SUITE) --shard $*/$(MACRO_SHARDS)

# COVERAGE AND PROOFS
# both fragments read the testbench settings above
-include dv/coverage/coverage.mk
-include dv/formal/formal.mk

# MUTANTS
mutants:
	JOBS=$(JOBS) bash dv/mutants/run.sh

mutants-draw:
	bash dv/mutants/draw.sh

# HOUSEKEEPING
clean:
	rm -rf $(LINT_DIR) $(TB_DIR) $(TB_MACRO_DIR) $(BUILD)/elab $(BUILD)/mutants
