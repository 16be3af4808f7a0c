MODEL_DIR := dv/model
MODEL_BUILD := build/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror -I$(MODEL_DIR)
MODEL_SRCS := $(wildcard $(MODEL_DIR)/hx_*.cpp)
MODEL_HDRS := $(MODEL_DIR)/hx_model.h
MODEL_PYTHON ?= python3

# Package constants that the probe does not read are not a fault of the probe.
MODEL_VLT_WAIVERS := -Wno-UNUSEDPARAM

.PHONY: model-check model-check-k16 prior-check model-cases ber kappa qual-accuracy model-lib \
  prior-saturation

UNIT_TESTS += model-check model-check-k16

# Unit targets run as parallel make calls that can rebuild the same files, so
# every output is written under a private name and renamed into place.
$(MODEL_BUILD)/libhx_model.a: $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	objs=$$(mktemp -d $(MODEL_BUILD)/obj.XXXXXX); \
	for src in $(MODEL_SRCS); do \
	  $(MODEL_CXX) $(MODEL_CXXFLAGS) -fPIC -c $$src -o $$objs/$$(basename $$src .cpp).o || { rm -rf $$objs; exit 1; }; \
	done; \
	ar rcs $$objs/lib.a $$objs/*.o && mv -f $$objs/lib.a $@; \
	status=$$?; rm -rf $$objs; exit $$status

$(MODEL_BUILD)/%: $(MODEL_DIR)/test/%.cpp $(MODEL_DIR)/test/check.h $(MODEL_BUILD)/libhx_model.a
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $< $(MODEL_BUILD)/libhx_model.a -o $@.$$$$ && mv -f $@.$$$$ $@

$(MODEL_BUILD)/prior_test: $(MODEL_DIR)/test/bundle_gen.h

# The second tree reference of the level engine bench, against the model
$(MODEL_BUILD)/tree_ref_check: $(MODEL_DIR)/test/tree_ref_check.cpp $(MODEL_DIR)/test/check.h \
    $(MODEL_DIR)/test/bundle_gen.h dv/unit/lvl/tree_ref.cpp dv/unit/lvl/tree_ref.h $(MODEL_BUILD)/libhx_model.a
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -Idv/unit/lvl $< dv/unit/lvl/tree_ref.cpp $(MODEL_BUILD)/libhx_model.a -o $@.$$$$ && \
	  mv -f $@.$$$$ $@

$(MODEL_BUILD)/hx_model_cli: $(MODEL_DIR)/test/hx_model_cli.cpp $(MODEL_BUILD)/libhx_model.a
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $< $(MODEL_BUILD)/libhx_model.a -o $@.$$$$ && mv -f $@.$$$$ $@

$(MODEL_BUILD)/probe/pack_probe: $(MODEL_DIR)/test/hx_pack_probe.sv $(MODEL_DIR)/test/pack_probe_main.cpp \
    $(MODEL_DIR)/hx_pack.cpp $(MODEL_HDRS) rtl/hx_pkg.sv
	verilator --cc --exe --build --assert -Wall $(MODEL_VLT_WAIVERS) -O2 -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/$(MODEL_DIR)" \
	  --Mdir $(MODEL_BUILD)/probe --top-module hx_pack_probe -o pack_probe \
	  rtl/hx_pkg.sv $(MODEL_DIR)/test/hx_pack_probe.sv $(CURDIR)/$(MODEL_DIR)/test/pack_probe_main.cpp \
	  $(CURDIR)/$(MODEL_DIR)/hx_pack.cpp

model-lib: $(MODEL_BUILD)/libhx_model.a

MODEL_RUN_PY = HX_MODEL_CLI=$(MODEL_BUILD)/hx_model_cli $(MODEL_PYTHON)

# Every step runs and the target fails afterwards if any step failed.
model-check: $(MODEL_BUILD)/pack_selftest $(MODEL_BUILD)/probe/pack_probe $(MODEL_BUILD)/detector_test $(MODEL_BUILD)/tree_test \
    $(MODEL_BUILD)/prior_test $(MODEL_BUILD)/tree_ref_check $(MODEL_BUILD)/qual_test $(MODEL_BUILD)/hx_model_cli
	@status=0; \
	$(MODEL_BUILD)/pack_selftest || status=1; \
	$(MODEL_BUILD)/probe/pack_probe || status=1; \
	$(MODEL_BUILD)/detector_test || status=1; \
	$(MODEL_BUILD)/tree_test || status=1; \
	$(MODEL_BUILD)/prior_test || status=1; \
	$(MODEL_BUILD)/tree_ref_check || status=1; \
	$(MODEL_BUILD)/qual_test || status=1; \
	$(MODEL_RUN_PY) dv/scripts/model_check.py || status=1; \
	$(MODEL_RUN_PY) dv/scripts/prior_check.py || status=1; \
	$(MODEL_RUN_PY) dv/tests/cases/gen_cases.py --check || status=1; \
	exit $$status

# The block's K cap against exhaustive ML, on the inputs of the full-K check
model-check-k16: $(MODEL_BUILD)/hx_model_cli
	$(MODEL_RUN_PY) dv/scripts/model_check.py --only ml-k16

# Prior jobs against exhaustive max-log, and all-zero priors with either
# output; also a step of model-check
prior-check: $(MODEL_BUILD)/hx_model_cli
	$(MODEL_RUN_PY) dv/scripts/prior_check.py

# Expected m_axis beats of every directed case file
MODEL_CASES := $(wildcard dv/tests/cases/*.txt)

model-cases: $(MODEL_BUILD)/hx_model_cli
	@mkdir -p $(MODEL_BUILD)/cases
	@for case in $(MODEL_CASES); do \
	  out=$(MODEL_BUILD)/cases/$$(basename $$case .txt).out; \
	  $(MODEL_BUILD)/hx_model_cli case $$case > $$out || exit 1; \
	  echo "model-cases: $$out"; \
	done

kappa: $(MODEL_BUILD)/hx_model_cli
	$(MODEL_RUN_PY) dv/scripts/kappa.py

BER_WORKERS ?= $(shell nproc 2>/dev/null || echo 2)

ber: $(MODEL_BUILD)/hx_model_cli
	$(MODEL_RUN_PY) dv/scripts/ber.py --workers $(BER_WORKERS)

# How often the prior-mode search saturates at the points of make ber and below
prior-saturation: $(MODEL_BUILD)/hx_model_cli
	$(MODEL_RUN_PY) dv/scripts/prior_saturation.py --workers $(BER_WORKERS)

qual-accuracy: $(MODEL_BUILD)/hx_model_cli
	$(MODEL_RUN_PY) dv/scripts/qual_accuracy.py --workers 2
