GATESYN ?= gatesyn
POPPY ?= poppy
FLOW_HOME ?= /opt/orfs/flow
ASAP7 := $(FLOW_HOME)/platforms/asap7

# ASAP7 macros the RAM wrappers map to; our own simulation models stand as black boxes
ASAP7_MACROS := fakeram7_256x256 fakeram7_64x256 fakeregfile_32x46 fakeregfile_64x64 \
  fakeregfile_128x64
ASAP7_MACRO_MODELS := $(addprefix dv/macros/,macro_model_pkg.sv fakeram7_core.sv \
  fakeregfile_core.sv $(addsuffix .sv,$(ASAP7_MACROS)))
ASAP7_MACRO_LIBS := $(addprefix $(ASAP7)/lib/NLDM/,$(addsuffix .lib,$(ASAP7_MACROS)))
ASAP7_SLOW_LIBS := $(addprefix $(ASAP7)/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)

.PHONY: elab synth test-sim

# ELABORATION CHECK
# gatesyn lint with the chip rules refuses latches, combinational loops and undriven or
# multiply driven nets. The clock gate is a black box because its behavioural model is a latch.
ELAB_DIR := $(BUILD)/elab
ELAB_FLAGS := --top $(TOP) --rules chip --no-latches \
  --blackbox hx_clkgate $(addprefix --blackbox ,$(ASAP7_MACROS)) \
  $(addprefix --ours ,$(ASAP7_MACRO_MODELS)) --empty-blackboxes \
  -D HX_ASAP7_MACROS --lists $(ELAB_DIR)/$(TOP).

elab:
	@mkdir -p $(ELAB_DIR)
	@rm -f $(ELAB_DIR)/$(TOP).run.json
	@for model in $(ASAP7_MACRO_MODELS); do \
	  test -f $$model || { echo "elab: macro model $$model is missing"; exit 1; }; done
	@status=0; \
	$(GATESYN) --run-record $(ELAB_DIR)/$(TOP).run.json lint $(ELAB_FLAGS) -f $(TOP_FLIST) \
	  > $(ELAB_DIR)/$(TOP).log 2>&1 || status=$$?; \
	cat $(ELAB_DIR)/$(TOP).log; \
	$(PYTHON) tools/check_record.py $(ELAB_DIR)/$(TOP).run.json $$status

# FULL-SIZE SYNTHESIS AT THE SLOW CORNER (outside CI)
# synth_top.tcl runs the synthesis of the command line's settings, with the don't-use list of
# the unit layouts, and writes, beside the netlist and the cell counts, the estimate behind
# FLOW-040 with the latest paths of every kind (hx_detector.estimate.txt). The estimate is the
# figure of the run, and the target fails on any of its paths below zero and on any
# constraint that synthesis could not apply (SDC-002). The run record passes a run that
# missed the clock, because the netlist was written. report_checks times before any
# buffering, so its endpoint list (hx_detector.ends.txt) is only a guide.
SYNTH_DIR := $(BUILD)/synth
SYNTH_SDC ?= syn/$(TOP).sdc

synth:
	@mkdir -p $(SYNTH_DIR)
	@test -f $(SYNTH_SDC) || { echo "synth: constraints $(SYNTH_SDC) are missing"; exit 1; }
	@rm -f $(SYNTH_DIR)/$(TOP).run.json $(SYNTH_DIR)/$(TOP).estimate.txt
	@status=0; \
	$(GATESYN) --run-record $(SYNTH_DIR)/$(TOP).run.json tools/synth_top.tcl $(TOP) $(SYNTH_DIR) \
	  $(SYNTH_SDC) $(TOP_FLIST) $(JOBS) $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS) \
	  > $(SYNTH_DIR)/$(TOP).log 2>&1 || status=$$?; \
	tail -n 40 $(SYNTH_DIR)/$(TOP).log; \
	! grep "SDC-002" $(SYNTH_DIR)/$(TOP).log \
	  || { echo "synth: synthesis could not apply every constraint of $(SYNTH_SDC)"; exit 1; }; \
	$(PYTHON) tools/check_record.py $(SYNTH_DIR)/$(TOP).run.json $$status
	@grep -q "FLOW-040" $(SYNTH_DIR)/$(TOP).log && test -s $(SYNTH_DIR)/$(TOP).estimate.txt \
	  || { echo "synth: no estimate in $(SYNTH_DIR)"; exit 1; }
	@$(PYTHON) tools/estimate_slack.py $(SYNTH_DIR)/$(TOP).estimate.txt

# TIMING REPORTS OF ONE UNIT (outside CI)
# unit_paths.tcl synthesizes a unit with the settings of pnr_unit.sh and writes the estimate,
# the latest endpoints and, for each pair of start and end patterns in UNIT_PATHS, the latest
# path between them into build/paths/UNIT/. PATHS_SEED draws the cells in another order; 0 is
# the draw of pnr_unit.sh.
UNIT_PATHS ?=
PATHS_SEED ?= 0
PATHS_DIR := $(BUILD)/paths

paths-hx_%:
	@mkdir -p $(PATHS_DIR)/hx_$*
	@rm -f $(PATHS_DIR)/hx_$*/hx_$*.run.json
	@set -f; status=0; \
	PNR_PARAMS="$(PNR_PARAMS)" $(GATESYN) --run-record $(PATHS_DIR)/hx_$*/hx_$*.run.json \
	  tools/unit_paths.tcl hx_$* \
	  $(PATHS_DIR)/hx_$* pnr/hx_unit.sdc $(TOP_FLIST) $(PNR_CORES) $(PATHS_SEED) \
	  $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS) -- $(UNIT_PATHS) > $(PATHS_DIR)/hx_$*/hx_$*.log 2>&1 \
	  || status=$$?; \
	grep -E 'FLOW-04[0-6]' $(PATHS_DIR)/hx_$*/hx_$*.log || true; \
	$(PYTHON) tools/check_record.py $(PATHS_DIR)/hx_$*/hx_$*.run.json $$status

# TOP-LEVEL TESTBENCH IN THE SIMULATOR
# poppy verilate takes the Verilator options and the same C++ harness.
POPPY_DIR := $(BUILD)/tb/poppy
POPPY_BIN := $(POPPY_DIR)/V$(TOP)

test-sim:
	@mkdir -p $(POPPY_DIR)
	$(POPPY) verilate $(TB_VFLAGS) --Mdir $(POPPY_DIR) -j $(JOBS) \
	  $(addprefix $(CURDIR)/,$(TB_SRCS) $(MODEL_SRCS)) > $(POPPY_DIR)/build.log 2>&1 \
	  || { tail -n 60 $(POPPY_DIR)/build.log; exit 1; }
	$(RUNNER) --out $(POPPY_DIR)/run --bin $(POPPY_BIN) --suite dv/tb/suite.txt \
	  --cover dv/tb/cover_points.txt

# FORMAL HARNESSES IN THE SIMULATOR
# poppy sim runs each harness of dv/formal/ with its concurrent assertions, in four states,
# on the stimulus and reset of formal-sim. A failed assertion is reported as an ERROR line
# and the run carries on to the harness's closing line, so a run passes only on exit 0, no
# ERROR line and that closing line. make formal runs these with the proofs. The
# unit list and file lists come from dv/formal/formal.mk, which is read after this file, so
# the units are named in the recipe rather than as prerequisites.
.PHONY: formal-sim-4state
formal-sim-4state:
	@for unit in $(FORMAL_UNITS); do $(MAKE) formal-sim-4state-$$unit || exit 1; done
	@echo "formal-sim-4state: every harness ran clean ($(FORMAL_UNITS))"

formal-sim-4state-%:
	@rm -rf $(FORMAL_DIR)/sim4/$*
	@mkdir -p $(FORMAL_DIR)/sim4/$*
	@cd $(FORMAL_DIR)/sim4/$* && $(POPPY) sim -D HX_FV_HARNESS=$*_fv \
	  -D HX_FV_STIM_WIDTH=$(FORMAL_STIM_$*) \
	  $(addprefix $(CURDIR)/,rtl/hx_pkg.sv $(FORMAL_SIM_$*) $(FORMAL_SRC)/$*_fv.sv \
	  $(FORMAL_SRC)/hx_fv_tb.sv) --top hx_fv_tb --seed $(FORMAL_SIM_SEED) \
	  +cycles=$(FORMAL_SIM_CYCLES) +seed=$(FORMAL_SIM_SEED) > run.log 2>&1 \
	  || { tail -n 20 run.log; exit 1; }
	@! grep -q '^ERROR' $(FORMAL_DIR)/sim4/$*/run.log \
	  && grep -q 'no assertion failed' $(FORMAL_DIR)/sim4/$*/run.log \
	  || { tail -n 20 $(FORMAL_DIR)/sim4/$*/run.log; exit 1; }
	@echo "formal-sim-4state: $* $$(grep 'no assertion failed' $(FORMAL_DIR)/sim4/$*/run.log)"

# PLACE AND ROUTE OF EACH UNIT (outside CI)
# pnr_unit.sh synthesizes one unit, lays it out with the flow under pnr/config.mk, reads
# its sign-off figures and proves the routed netlist equal to the RTL. The design is far
# past the size the flow takes whole, so the runs named here are taken one by one. A run is
# a unit, or a unit and parameters of its top as UNIT:NAME=VALUE[,NAME=VALUE..], and each
# run keeps its own folder, build/pnr/UNIT.NAME-VALUE.. (build/pnr/hx_lvl.Position-1). The
# K controller is signed off inside the level engine's layouts, which hold it, because its
# paths run between registers of the engine (doc/signoff.rst).
# The level engine takes three layouts. Engine 0 keeps its two-word arrays in flops, and
# engines 1 to 15 keep theirs in register-file macros. With the position the parent array
# narrows from nine macro tiles to three and the passenger array widens from five to six.
# Engine 15 also has no next level, so it drops the next residual and the store of the
# priors that it would pass on. Positions 2 to 14 differ from 1 and 15 only in these widths.
PNR_RUNS ?= hx_regs hx_cfg hx_out hx_ctx hx_front hx_rot hx_llr hx_qual \
  hx_lvl:Position=0 hx_lvl:Position=1 hx_lvl:Position=15 hx_cond hx_qr
# the unit and the parameter words of a run word in $run
PNR_RUN_WORDS = unit=$${run%%:*}; params=$$(echo "$$run" | sed -n 's/^[^:]*://p' | tr , ' ')
PNR_CORES ?= 4
LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_SYNTH_FLAGS :=
PNR_MODULES :=
PNR_EQUIV_BUDGET := 1800
PNR_EQUIV_THREADS ?= 1
# parameters of the unit's top for synthesis and the equivalence reference, as NAME=VALUE
# words, which also name the run's folder (make pnr-hx_lvl PNR_PARAMS=Position=1)
PNR_PARAMS ?=
PNR_ENV = PNR_CORES=$(PNR_CORES) FLOW_HOME=$(FLOW_HOME) GATESYN=$(GATESYN) \
  LAYPNR=$(LAYPNR) EQCHECK=$(EQCHECK) PYTHON=$(PYTHON) PNR_SYNTH_FLAGS="$(PNR_SYNTH_FLAGS)" \
  PNR_MODULES="$(PNR_MODULES)" PNR_EQUIV_BUDGET=$(PNR_EQUIV_BUDGET) \
  PNR_EQUIV_THREADS=$(PNR_EQUIV_THREADS) PNR_PARAMS="$(PNR_PARAMS)"

# The K controller laid out alone missed setup from its inputs to its outputs with the
# default build, so it is built for speed when it is run on its own.
pnr-hx_kctl: PNR_SYNTH_FLAGS := --goal speed --effort 3

# The equivalence check of the condition-number estimator gave no answer on the flat routed
# netlist. Its estimate units are synthesized alone, and the rest with them as black boxes.
# Each part's netlist is proved against its RTL, and the routed netlist against the
# synthesized netlists as one design. --block keeps the registers that synthesis would join
# (the two triangles of the Hermitian matrix hold equal words), so that every register of the
# RTL has its partner. The proofs of the parts run on one thread each, so each gets an hour.
pnr-hx_cond pnr-layout-hx_cond pnr-equiv-hx_cond: PNR_MODULES := hx_cond_power hx_cond_chol hx_cond_kappa
pnr-hx_cond pnr-layout-hx_cond pnr-equiv-hx_cond: PNR_EQUIV_BUDGET := 3600
pnr-hx_cond pnr-layout-hx_cond: PNR_SYNTH_FLAGS := --block

# The routed netlist of the QR unit, flat, gave no answer within the budget either, so it is
# proved in parts in the same way. The parts are the Gram stage, the ordering engine and its
# Schur complement unit, the Givens array and its parameter and rotation units, each with
# the others as black boxes, and the rest of hx_qr. Every part is a module instantiated once
# and without parameters: a box with parameters is written with them, which the layout may
# refuse, and the multipliers and reciprocal square roots come with several sets of them.
# The result assembly has no clock, so it stays with the rest.
QR_PARTS := hx_qr_gram hx_qr_factor hx_qr_schur hx_qr_givens hx_qr_gparam hx_qr_grot
pnr-hx_qr pnr-layout-hx_qr pnr-equiv-hx_qr: PNR_MODULES := $(QR_PARTS)
pnr-hx_qr pnr-layout-hx_qr pnr-equiv-hx_qr: PNR_EQUIV_BUDGET := 3600

.PHONY: pnr pnr-gls

pnr:
	@status=0; \
	for run in $(PNR_RUNS); do \
	  $(PNR_RUN_WORDS); \
	  $(MAKE) pnr-$$unit PNR_PARAMS="$$params" || status=1; done; \
	$(MAKE) pnr-gls || status=1; \
	if $(MAKE) synth; then \
	  $(MAKE) pnr-gls-top || status=1; \
	  $(MAKE) gls-top-test || status=1; \
	else status=1; fi; \
	echo "pnr: summary"; \
	for run in $(PNR_RUNS); do \
	  $(PNR_RUN_WORDS); \
	  PYTHON=$(PYTHON) PNR_PARAMS="$$params" bash tools/pnr_unit.sh $$unit summary || status=1; \
	done; \
	exit $$status

pnr-hx_%:
	@$(PNR_ENV) bash tools/pnr_unit.sh hx_$*

# the equivalence check again, on the synthesis and layout that pnr-UNIT left in its folder
pnr-equiv-hx_%:
	@$(PNR_ENV) bash tools/pnr_unit.sh hx_$* equiv

# synthesis and layout alone, so that slow proofs of the parts can run beside the layout;
# pnr-equiv-UNIT then runs both steps of the equivalence check
pnr-layout-hx_%:
	@$(PNR_ENV) bash tools/pnr_unit.sh hx_$* layout

# GATE-LEVEL TEST OF THE REGISTER BLOCK NETLIST (outside CI)
# The synthesized netlist runs with the kit's cell models, timing off, from unknown
# register values, through reset and a directed APB sequence.
GLS_DIR := $(CURDIR)/$(BUILD)/pnr/synth
GLS_CELLS := $(ASAP7)/verilog/stdcell
GLS_MODELS := $(addprefix $(GLS_CELLS)/, \
  asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)

pnr-gls:
	@for model in $(GLS_MODELS); do \
	  test -f $$model || { echo "pnr-gls: cell model $$model is missing"; exit 1; }; done
	@$(PNR_ENV) bash tools/pnr_unit.sh hx_regs synth
	@status=0; \
	mkdir -p $(GLS_DIR)/gls; \
	cd $(GLS_DIR)/gls && $(POPPY) sim $(CURDIR)/rtl/hx_pkg.sv \
	  $(GLS_DIR)/hx_regs/synth/hx_regs.v $(GLS_MODELS) $(CURDIR)/pnr/gls/tb_regs_gate.sv \
	  --top tb_regs_gate -nospecify --seed 1 > sim.log 2>&1 || status=$$?; \
	cat $(GLS_DIR)/gls/sim.log; \
	test $$status -eq 0 && grep -q "^tb_regs_gate: pass" $(GLS_DIR)/gls/sim.log

# GATE-LEVEL TEST OF THE DETECTOR NETLIST (outside CI)
# The netlist of make synth runs with the cell and macro models, timing off, from unknown
# state, through reset and register reads of both the register block and the sets.
GLS_TOP_NETLIST ?= $(SYNTH_DIR)/$(TOP).v
GLS_TOP_DIR := $(CURDIR)/$(BUILD)/pnr/gls_top
# The macros run on our own models, because the platform's Verilog ORs each write into
# the old word.
GLS_MACRO_MODELS := $(addprefix $(CURDIR)/,$(ASAP7_MACRO_MODELS))
GLS_TOP_SOURCES = $(TOP_FLIST) $(shell grep -v '^\s*\(\#\|//\|$$\)' $(TOP_FLIST))

.PHONY: pnr-gls-top
pnr-gls-top:
	@for file in $(GLS_MODELS) $(GLS_MACRO_MODELS) $(GLS_TOP_NETLIST); do \
	  test -f $$file || { echo "pnr-gls-top: $$file is missing (make synth writes the netlist)"; \
	  exit 1; }; done
	@stale=$$(find $(GLS_TOP_SOURCES) -newer $(GLS_TOP_NETLIST) -print -quit); test -z "$$stale" || \
	  { echo "pnr-gls-top: $(GLS_TOP_NETLIST) is older than $$stale (run make synth)"; exit 1; }
	@status=0; \
	mkdir -p $(GLS_TOP_DIR); \
	cd $(GLS_TOP_DIR) && $(POPPY) sim $(CURDIR)/rtl/hx_pkg.sv $(abspath $(GLS_TOP_NETLIST)) \
	  $(GLS_MODELS) $(GLS_MACRO_MODELS) $(CURDIR)/pnr/gls/tb_top_gate.sv \
	  --top tb_top_gate -nospecify --seed 1 > sim.log 2>&1 || status=$$?; \
	cat $(GLS_TOP_DIR)/sim.log; \
	test $$status -eq 0 && grep -q "^tb_top_gate: pass" $(GLS_TOP_DIR)/sim.log

# TOP-LEVEL TESTBENCH ON THE DETECTOR NETLIST (outside CI)
# poppy verilate builds the C++ harness of make test on the netlist of make synth, with the
# cell and macro models, and the runner checks every LLR against the C++ model. The build
# is two-state, so each run starts from random register and macro contents, and the start
# from X is left to pnr-gls-top.
GLS_TEST_DIR := $(BUILD)/pnr/gls_test
GLS_TEST_OBJ := $(GLS_TEST_DIR)/obj
GLS_TEST_SUITE := pnr/gls/suite.txt
# A run of the netlist holds 8 to 11 GB, so the runs go one at a time; three side by side
# ran the machine out of memory.
GLS_TEST_JOBS ?= 1
# The build does not fit a 23.5 GiB machine without swap, and no build option changes that.
# Its peak is in the poppy verilate process itself, which writes the netlist's machine code
# without a C++ compile, so --output-split and OPT_* do not reach it. On the detector netlist
# of f6fe64b its elaboration and planning, which come before any code is made, held 13.8 GiB
# after 65 s, and the build was stopped at 17.4 GiB when the machine ran short. Unit netlists
# peaked at 1.7 to 1.9 times their planned size, so the whole build needs about 24 to 26 GiB.
# -j, --verilate-jobs, --output-split, -O2, -O3 and every -fno- option moved the unit peaks
# by under 5%, and -O1 raised them by a quarter. -O0, and the slower program that poppy builds
# when its memory estimate exceeds what it sees available, plan the same way and lowered the
# unit peaks by 7% to 22%, but ran hx_cond 15 times slower. The harness and model compiles
# start when elaboration ends and take up to 216 MiB each, so they run two at a time to stay
# small beside the heavy steps.
# On the netlist of 7d908b2 (3,116,290 cells) and an otherwise idle machine, poppy found the
# 24,103 MB of the machine too little for the fast build and built the slower program by
# itself, so the target gets that program here without any option. That build was stopped at
# 22.5 GiB after 51 s under ulimit -m, and at 21.3 GiB after 58 s with -O0, both times still
# rising when the machine had less than 1.5 GB left. Neither fits, so no option is set.
GLS_TEST_BUILD_JOBS ?= 2
# A test on the netlist runs far slower than on the RTL, so it gets its own wall-clock limit.
# shapes seed 1 took 595 s on the netlist of 6640b23 and ran past 600 s twice on 046d021, each
# on a machine shared with other runs, so the limit is twice what it took.
GLS_TEST_TIMEOUT ?= 1200
GLS_TEST_VFLAGS = --cc --exe --build --x-assign unique --x-initial unique \
  --top-module $(TOP) -CFLAGS "$(TB_CFLAGS)"

.PHONY: gls-top-test
gls-top-test:
	@for file in $(GLS_MODELS) $(GLS_MACRO_MODELS) $(GLS_TOP_NETLIST) $(GLS_TEST_SUITE); do \
	  test -f $$file || { echo "gls-top-test: $$file is missing (make synth writes the netlist)"; \
	  exit 1; }; done
	@stale=$$(find $(GLS_TOP_SOURCES) -newer $(GLS_TOP_NETLIST) -print -quit); test -z "$$stale" || \
	  { echo "gls-top-test: $(GLS_TOP_NETLIST) is older than $$stale (run make synth)"; exit 1; }
	@rm -rf $(GLS_TEST_DIR)
	@mkdir -p $(GLS_TEST_DIR)
	$(POPPY) verilate $(GLS_TEST_VFLAGS) --Mdir $(GLS_TEST_OBJ) -j $(GLS_TEST_BUILD_JOBS) \
	  $(abspath $(GLS_TOP_NETLIST)) $(GLS_MODELS) $(GLS_MACRO_MODELS) \
	  $(addprefix $(CURDIR)/,$(TB_SRCS) $(MODEL_SRCS)) > $(GLS_TEST_DIR)/build.log 2>&1 \
	  || { tail -n 60 $(GLS_TEST_DIR)/build.log; exit 1; }
	@! grep -m 1 'stepped down' $(GLS_TEST_DIR)/build.log || \
	  echo "gls-top-test: the build is the slower program, which ran hx_cond 15 times slower"
	$(PYTHON) dv/tb/run_tests.py --jobs $(GLS_TEST_JOBS) --out $(GLS_TEST_DIR)/run \
	  --bin $(GLS_TEST_OBJ)/V$(TOP) --suite $(GLS_TEST_SUITE) --test-timeout $(GLS_TEST_TIMEOUT)
