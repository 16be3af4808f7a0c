GATESYN ?= gatesyn
POPPY ?= poppy
FLOW_HOME ?= /opt/orfs/flow
ASAP7 := $(FLOW_HOME)/platforms/asap7

# ASAP7 macros the RAM wrapper can map to; their Verilog models stand as black boxes
ASAP7_MACROS := fakeram7_256x256 fakeram7_64x256
ASAP7_MACRO_MODELS := $(ASAP7)/verilog/fakeram7_256x256.v $(ASAP7)/verilog/fakeram7_64x256.sv
ASAP7_MACRO_LIBS := $(addprefix $(ASAP7)/lib/NLDM/,$(addsuffix .lib,$(ASAP7_MACROS)))
ASAP7_SLOW_LIBS := $(addprefix $(ASAP7)/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)

.PHONY: elab synth test-poppy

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
SYNTH_DIR := $(BUILD)/synth
SYNTH_SDC ?= syn/$(TOP).sdc

synth:
	@mkdir -p $(SYNTH_DIR)
	@test -f $(SYNTH_SDC) || { echo "synth: constraints $(SYNTH_SDC) are missing"; exit 1; }
	@rm -f $(SYNTH_DIR)/$(TOP).run.json
	@status=0; \
	$(GATESYN) --run-record $(SYNTH_DIR)/$(TOP).run.json --top $(TOP) \
	  $(addprefix --lib ,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) \
	  --sdc $(SYNTH_SDC) --same-polarity --threads $(JOBS) \
	  --stat $(SYNTH_DIR)/$(TOP).stat.txt -o $(SYNTH_DIR)/$(TOP).v \
	  -D HX_ASAP7_MACROS -D HX_ASAP7_CELLS -f $(TOP_FLIST) \
	  > $(SYNTH_DIR)/$(TOP).log 2>&1 || status=$$?; \
	tail -n 40 $(SYNTH_DIR)/$(TOP).log; \
	$(PYTHON) tools/check_record.py $(SYNTH_DIR)/$(TOP).run.json $$status

# TOP-LEVEL TESTBENCH IN POPPY
# poppy verilate takes the Verilator options and the same C++ harness.
POPPY_DIR := $(BUILD)/tb/poppy
POPPY_BIN := $(POPPY_DIR)/V$(TOP)

test-poppy:
	@mkdir -p $(POPPY_DIR)
	$(POPPY) verilate $(TB_VFLAGS) --Mdir $(POPPY_DIR) -j $(JOBS) \
	  $(addprefix $(CURDIR)/,$(TB_SRCS) $(MODEL_SRCS)) > $(POPPY_DIR)/build.log 2>&1 \
	  || { tail -n 60 $(POPPY_DIR)/build.log; exit 1; }
	$(RUNNER) --out $(POPPY_DIR)/run --bin $(POPPY_BIN) --suite dv/tb/suite.txt \
	  --cover dv/tb/cover_points.txt
