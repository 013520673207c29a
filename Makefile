SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := all

include tools/tools.mk

# DESIGN
TOP          ?= jnp_top
RTL_FILES    ?= rtl/jnp.f
LINT_TOP     ?= $(TOP)
LINT_FILES   ?= $(RTL_FILES) rtl/common/macros_sim.f rtl/sva.f
ELAB_TOP     ?= $(TOP)
ELAB_FILES   ?= $(RTL_FILES)

# TESTS
TESTS_LIST   := dv/tests.list
XFAIL_LIST   := dv/xfail.list
TEST_DIR     := build/test
TEST_SEED    := 1
TEST_TIMEOUT ?= 900
NPROC        := $(shell nproc)
ALL_TESTS    := $(shell awk '!/^[[:space:]]*(\#|$$)/ { print $$1 }' $(TESTS_LIST))
T            ?=
SELECTED     := $(if $(T),$(T),$(ALL_TESTS))

.PHONY: all lint lint-verilator lint-slang lint-tables test test-run model-check elab tools clean FORCE

all: lint test elab

# Every tool must be on PATH, because a check that cannot run is a failure.
tools:
	@for tool in $(TOOLS); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH"; exit 1; }; \
	done

# LINT
lint: lint-verilator lint-slang lint-tables

lint-verilator: tools
	@mkdir -p build/lint
	$(LINT) $(LINT_OPTS) rtl/lint/jnp.vlt $(addprefix -f ,$(LINT_FILES)) --top-module $(LINT_TOP) \
	  2>&1 | tee build/lint/verilator.log

lint-slang: tools
	@mkdir -p build/lint
	$(SLANG) $(SLANG_OPTS) -f rtl/lint/slang.f $(addprefix -f ,$(LINT_FILES)) --top $(LINT_TOP) \
	  2>&1 | tee build/lint/slang.log

# The generated SECDED tables must match their generator.
lint-tables:
	python3 rtl/common/jnp_secded_pkg.py --check

# SYNTHESIS ELABORATION
elab: tools
	@mkdir -p build/elab
	$(ELAB) $(ELAB_OPTS) --top $(ELAB_TOP) $(addprefix -f ,$(ELAB_FILES)) 2>&1 | tee build/elab/elab.log

# SIMULATION TESTS
test: tools $(if $(T),,model-check)
	@for name in $(SELECTED); do \
	  grep -q "^[[:space:]]*$$name[[:space:]]" $(TESTS_LIST) || { echo "error: no test $$name in $(TESTS_LIST)"; exit 1; }; \
	done
	@mkdir -p $(TEST_DIR)
	@rm -f $(foreach name,$(SELECTED),$(TEST_DIR)/$(name).log $(TEST_DIR)/$(name).rc $(TEST_DIR)/$(name).ms)
	@start=$$(date +%s%N); \
	$(MAKE) --no-print-directory -j$(NPROC) test-run; \
	python3 tools/test_summary.py --tests $(TESTS_LIST) --xfail $(XFAIL_LIST) --dir $(TEST_DIR) \
	  --start-ns $$start $(SELECTED)

# The reference model against NumPy and onnxruntime, run with the whole suite.
model-check:
	@mkdir -p build
	python3 dv/python/check_model.py > build/model_check.log 2>&1 || { tail -20 build/model_check.log; exit 1; }
	@tail -2 build/model_check.log

test-run: $(foreach name,$(SELECTED),$(TEST_DIR)/$(name).log)

# The recipe never fails, so every test runs. The summary judges the log and the exit code.
$(TEST_DIR)/%.log: FORCE
	@set -- $$(awk -v name='$*' '$$1 == name' $(TESTS_LIST)); \
	list=$$2; top=$$3; shift 3; \
	echo "run $*"; \
	start=$$(date +%s%N); \
	extra=; case " $$* " in *" +random_init "*) extra="$(SIM_RANDOM_INIT)";; esac; \
	$(SIM_ENV) timeout $(TEST_TIMEOUT) $(SIM) sim $(SIM_OPTS) $$extra -f $$list --top $$top --seed $(TEST_SEED) "$$@" \
	  > $@ 2>&1; \
	echo $$? > $(TEST_DIR)/$*.rc; \
	echo $$(( ($$(date +%s%N) - start) / 1000000 )) > $(TEST_DIR)/$*.ms

FORCE:

clean:
	rm -rf build/test build/lint build/elab

# MUTANTS
# Runs the rows of the units in MUTANT_UNITS, or every row when it is not set.
.PHONY: mutants

mutants: tools
	dv/mutants/run.sh
