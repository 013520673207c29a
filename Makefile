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
SIM_CACHE_DIR ?= build/cache/sim
NPROC        := $(shell nproc)
ALL_TESTS    := $(shell awk '!/^[[:space:]]*(\#|$$)/ { print $$1 }' $(TESTS_LIST))
T            ?=
# The longest simulations start first and the short unit tests last, so the run ends on a short tail.
FIRST_TESTS  := top_perf_conv_mode_w top_perf_feed top_perf_conv top_random_ring_s1 top_random_ring_s2 \
                top_random_ring_s3 top_perf_conv_half_zero top_pool_types top_pool_int16 top_pool_int8 \
                top_pool_int4 top_modes_precision_w top_spec_pool_w top_spec_pool_a top_spec_pool_auto \
                top_spec_relu_w top_spec_relu_a top_spec_relu_auto top_spec_cycles top_random_init \
                top_modes_monitor top_spec_errors top_err_residue top_modes_precision_auto top_err_scrub_ded \
                top_regs_reset
OTHER_TESTS  := $(filter-out $(FIRST_TESTS),$(ALL_TESTS))
SELECTED     := $(if $(T),$(T),$(foreach name,$(FIRST_TESTS),$(filter $(name),$(ALL_TESTS))) \
                  $(filter top_%,$(OTHER_TESTS)) $(filter-out top_%,$(OTHER_TESTS)))

.PHONY: all lint lint-benches lint-verilator lint-slang lint-tables lint-format test test-run model-check elab synth tools clean FORCE

all: lint test elab

# Every tool must be on PATH, because a check that cannot run is a failure.
tools:
	@for tool in $(TOOLS); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH"; exit 1; }; \
	done

# LINT
# The parts run in a sub-make of their own, so that under make -j3 lint test elab the tests and the
# elaboration start at once beside them instead of waiting for free job slots.
LINT_PARTS := lint-benches lint-verilator lint-slang lint-tables lint-format

lint: tools
	@$(MAKE) --no-print-directory -k -j$(NPROC) $(LINT_PARTS)

lint-verilator: tools
	@mkdir -p build/lint
	$(LINT) $(LINT_OPTS) rtl/lint/jnp.vlt $(addprefix -f ,$(LINT_FILES)) --top-module $(LINT_TOP) \
	  2>&1 | tee build/lint/verilator.log

lint-slang: tools
	@mkdir -p build/lint
	$(SLANG) $(SLANG_OPTS) -f rtl/lint/slang.f $(addprefix -f ,$(LINT_FILES)) --top $(LINT_TOP) \
	  2>&1 | tee build/lint/slang.log

# Every RTL and testbench file must be as the formatter writes it with the committed flags. The SECDED
# package is left as its generator writes it, which lint-tables checks.
FORMAT_FILES := $(filter-out rtl/common/jnp_secded_pkg.sv,$(sort $(shell find rtl dv formal -name '*.sv' -o -name '*.svh')))

lint-format: tools
	@status=0; \
	for file in $(FORMAT_FILES); do \
	  $(FORMAT) $(FORMAT_OPTS) --verify $$file > /dev/null 2>&1 || { echo "error: $$file is not formatted"; status=1; }; \
	done; \
	exit $$status

# The generated SECDED tables must match their generator.
lint-tables:
	python3 rtl/common/jnp_secded_pkg.py --check

# BENCH LINT
# Verilator reads every bench top of the tests, tb_top with one instance as well, and the gate-level
# benches over the RTL, with the options of its simulation and coverage builds. A warning that those
# builds accept passes here too. A bench passes only when Verilator exits with 0 and logs no error,
# and the longest benches start first.
LINT_BENCH_DIR     := build/lint/bench
LINT_BENCH_TIMEOUT ?= 1800
LINT_BENCH_FIRST   := tb_top tb_top.one tb_ports tb_gate tb_pe_array
LINT_BENCH_LIST_tb_gate := dv/gate/tb_gate_rtl.f
LINT_BENCHES := $(sort tb_gate $(shell awk '!/^[[:space:]]*(\#|$$)/ { print $$3; \
                  if (/[[:space:]]\+one_instance([[:space:]]|$$)/) print $$3 ".one" }' $(TESTS_LIST)))
LINT_BENCH_ORDER := $(filter $(LINT_BENCHES),$(LINT_BENCH_FIRST)) $(filter-out $(LINT_BENCH_FIRST),$(LINT_BENCHES))

lint-benches: tools
	@test -s $(TESTS_LIST) || { echo "error: no test list $(TESTS_LIST)"; exit 1; }
	@mkdir -p $(LINT_BENCH_DIR)
	@rm -f $(LINT_BENCH_DIR)/*.rc $(LINT_BENCH_DIR)/*.seconds
	@$(MAKE) --no-print-directory -k -j$(NPROC) $(addprefix $(LINT_BENCH_DIR)/,$(addsuffix .rc,$(LINT_BENCH_ORDER)))
	@status=0; \
	for bench in $(LINT_BENCH_ORDER); do \
	  rc=$$(cat $(LINT_BENCH_DIR)/$$bench.rc 2> /dev/null); seconds=$$(cat $(LINT_BENCH_DIR)/$$bench.seconds 2> /dev/null); \
	  if [ "$$rc" = 0 ]; then verdict=PASS; else verdict=FAIL; status=1; fi; \
	  printf '%-4s %-20s %5s s\n' $$verdict $$bench "$${seconds:-?}"; \
	  [ $$verdict = PASS ] || grep -m 5 '^%Error' $(LINT_BENCH_DIR)/$$bench.log 2> /dev/null | sed 's/^/     /'; \
	done; \
	exit $$status

# The recipe never fails, so every bench is read, and lint-benches judges the exit codes.
$(LINT_BENCH_DIR)/%.rc: FORCE
	@mkdir -p $(@D)
	@top=$(basename $*); \
	lists=$(or $(LINT_BENCH_LIST_$(basename $*)),$$(awk -v top=$$top '!/^[[:space:]]*#/ && $$3 == top { print $$2 }' $(TESTS_LIST) | sort -u)); \
	start=$$(date +%s); \
	if [ $$(wc -w <<< "$$lists") -ne 1 ]; then \
	  echo "%Error: top $$top must have exactly one file list" > $(LINT_BENCH_DIR)/$*.log; \
	  rc=1; \
	elif [ ! -f "$$lists" ]; then \
	  echo "%Error: no file list $$lists" > $(LINT_BENCH_DIR)/$*.log; \
	  rc=1; \
	else \
	  timeout $(LINT_BENCH_TIMEOUT) $(VERILATOR) $(VERILATOR_LINT_OPTS) \
	    $(if $(filter .one,$(suffix $*)),$(VERILATOR_ONE_INSTANCE)) \
	    -f $$lists --top-module $$top > $(LINT_BENCH_DIR)/$*.log 2>&1; \
	  rc=$$?; \
	  [ $$rc -ne 0 ] || ! grep -q '^%Error' $(LINT_BENCH_DIR)/$*.log || rc=1; \
	fi; \
	echo $$(( $$(date +%s) - start )) > $(LINT_BENCH_DIR)/$*.seconds; \
	echo $$rc > $@; \
	echo "lint $* exit $$rc, $$(cat $(LINT_BENCH_DIR)/$*.seconds) s"

# SYNTHESIS ELABORATION
elab: tools
	@mkdir -p build/elab
	$(ELAB) $(ELAB_OPTS) --top $(ELAB_TOP) $(addprefix -f ,$(ELAB_FILES)) 2>&1 | tee build/elab/elab.log

# SYNTHESIS
# Not run in CI. It fails on negative setup slack as well as on a report it cannot read.
synth: tools
	$(SYNTH_RECIPE)

# LAYOUT
# Not run in CI. The block is far past the size that the router takes whole, so every unit of jnp_top is
# laid out alone, and the PE array holds the layout of jnp_pe as a block, which therefore comes first.
# Each unit must route with no DRC violation, meet setup and hold at both corners and be proved equal to
# its RTL.
# PNR_UNITS can name some of them for a partial run, which judges only those.
PNR_ALL_UNITS := jnp_recoder jnp_regs jnp_monitor jnp_seq jnp_cmd jnp_pe jnp_pe_array jnp_dma jnp_vpu jnp_dist \
                 jnp_spad jnp_acc
PNR_UNITS ?= $(PNR_ALL_UNITS)

.PHONY: pnr gates

pnr: tools
	$(PNR_RECIPE)

# The netlist of make synth runs tb_gate, which resets the block from unknown state, requires every control
# output to be known from the first reset edge on and checks the register file, and then tb_ports, which
# runs the convolution job of top_ports_conv and compares it with the reference model, and runs it again
# after a job failed on a load and on a store error. Not run in CI.
gates: tools
	$(GATES_RECIPE)

# SIMULATION TESTS
# The model check of a full run is one more job beside the simulations. The test recipes never fail, so a
# failed sub-make means a failed model check, which fails the target after the summary.
test: tools
	@for name in $(SELECTED); do \
	  grep -q "^[[:space:]]*$$name[[:space:]]" $(TESTS_LIST) || { echo "error: no test $$name in $(TESTS_LIST)"; exit 1; }; \
	done
	@mkdir -p $(TEST_DIR)
	@rm -f $(foreach name,$(SELECTED),$(TEST_DIR)/$(name).log $(TEST_DIR)/$(name).rc $(TEST_DIR)/$(name).ms \
	  $(TEST_DIR)/$(name).cpu)
	@start=$$(date +%s%N); \
	$(MAKE) --no-print-directory -k -j$(NPROC) test-run $(if $(T),,model-check); \
	status=$$?; \
	cat $(foreach name,$(SELECTED),$(TEST_DIR)/$(name).cpu) 2> /dev/null | \
	  awk '{ total += $$1 } END { if (NR) printf "simulator CPU time %.0f s in %d tests\n", total, NR }'; \
	python3 tools/test_summary.py --tests $(TESTS_LIST) --xfail $(TEST_XFAIL) --dir $(TEST_DIR) \
	  --start-ns $$start $(SELECTED) && exit $$status

# The reference model against NumPy and onnxruntime, run with the whole suite.
model-check:
	@mkdir -p build
	python3 dv/python/check_model.py > build/model_check.log 2>&1 || { tail -20 build/model_check.log; exit 1; }
	@tail -2 build/model_check.log

test-run: $(foreach name,$(SELECTED),$(TEST_DIR)/$(name).log)

# User and system seconds of the recipe's children, from the second line of the shell's times. The
# builtin is written to a file, because in a pipe it would run in a subshell that has no children.
CPU_SECONDS := NR == 2 { split($$1, user_time, /[ms]/); split($$2, system_time, /[ms]/); \
                         printf "%.1f\n", 60 * user_time[1] + user_time[2] + 60 * system_time[1] + system_time[2] }

# REFERENCE MODEL
# Built once for the simulator, which would otherwise compile it again for every top-level test.
MODEL_SOURCES := dv/model/jnp_model.c dv/model/jnp_model_dpi.c
MODEL_LIB     := build/model/libjnp_model.so
MODEL_CFLAGS  := -std=c99 -O2 -fPIC -shared

$(MODEL_LIB): $(MODEL_SOURCES) dv/model/jnp_model.h
	@mkdir -p $(@D)
	$(CC) $(MODEL_CFLAGS) -I$(SIM_DPI_INCLUDE) -o $@ $(MODEL_SOURCES)

# The recipe never fails, so every test runs. The summary judges the log and the exit code. A file list
# that names every model source at its own level runs without them and loads the model library instead.
ifneq ($(SIM),$(VERILATOR))
TEST_XFAIL := $(XFAIL_LIST)
MODEL_MATCH := $(addprefix -e ,$(MODEL_SOURCES))

# Only the tests that load the model library wait for it, so a run of unit tests never compiles it.
MODEL_TESTS := $(shell awk -v sources='$(MODEL_SOURCES)' 'BEGIN { count = split(sources, wanted) } \
                 !/^[[:space:]]*(\#|$$)/ { \
                   if (!($$2 in found)) { \
                     found[$$2] = 0; \
                     while ((getline line < $$2) > 0) for (i = 1; i <= count; i++) if (line == wanted[i]) found[$$2]++; \
                     close($$2) \
                   } \
                   if (found[$$2] == count) print $$1 \
                 }' $(TESTS_LIST))

$(addprefix $(TEST_DIR)/,$(addsuffix .log,$(MODEL_TESTS))): $(MODEL_LIB)

$(TEST_DIR)/%.log: FORCE
	@set -- $$(awk -v name='$*' '$$1 == name' $(TESTS_LIST)); \
	list=$$2; top=$$3; shift 3; \
	echo "run $*"; \
	start=$$(date +%s%N); \
	extra=; case " $$* " in *" +random_init "*) extra="$(SIM_RANDOM_INIT)";; esac; \
	case " $$* " in *" +one_instance "*) extra="$$extra $(SIM_ONE_INSTANCE)";; esac; \
	if [ "$$(grep -c -x -F $(MODEL_MATCH) $$list)" = $(words $(MODEL_SOURCES)) ]; then \
	  grep -v -x -F $(MODEL_MATCH) $$list > $(TEST_DIR)/$*.f; \
	  list=$(TEST_DIR)/$*.f; \
	  extra="$$extra $(SIM_DPI_LIB) $(basename $(MODEL_LIB))"; \
	fi; \
	$(SIM_ENV) timeout $(TEST_TIMEOUT) $(SIM) sim $(SIM_THREADS) $(SIM_LIMITS) $(SIM_CACHE) $(SIM_OPTS) $$extra -f $$list --top $$top --seed $(TEST_SEED) "$$@" \
	  > $@ 2>&1; \
	echo $$? > $(TEST_DIR)/$*.rc; \
	echo $$(( ($$(date +%s%N) - start) / 1000000 )) > $(TEST_DIR)/$*.ms; \
	times > $(TEST_DIR)/$*.times; \
	awk '$(CPU_SECONDS)' $(TEST_DIR)/$*.times > $(TEST_DIR)/$*.cpu; \
	rm -f $(TEST_DIR)/$*.times
else
# VERILATOR
# Each top is built once into VERILATOR_DIR and every test of that top runs on its binary. A
# failed build is written into the log of each of its tests. Verilator's known failures add to
# the common ones, and a common known failure that passes here fails the run as in the
# simulator. The +one_instance lines of a top share a second build, in <top>.one, with
# VERILATOR_ONE_INSTANCE.
VERILATOR_DIR ?= build/verilator/sim
VERILATOR_XFAIL := dv/xfail_verilator.list
TEST_XFAIL := $(TEST_DIR)/xfail.list
TEST_TOPS := $(shell awk '!/^[[:space:]]*(\#|$$)/ { print $$1 ":" $$3 (/[[:space:]]\+one_instance([[:space:]]|$$)/ ? ".one" : "") }' \
               $(TESTS_LIST))

$(foreach pair,$(TEST_TOPS),$(eval \
  $(TEST_DIR)/$(word 1,$(subst :, ,$(pair))).log: $(VERILATOR_DIR)/$(word 2,$(subst :, ,$(pair)))/build.rc))

test-run: $(TEST_XFAIL)

$(TEST_XFAIL): FORCE
	@awk 1 $(XFAIL_LIST) $(VERILATOR_XFAIL) > $@

# RUNTIME LIBRARY
# Every top links the same objects of Verilator's runtime library, which took 25 s of CPU to compile
# in each build. They are compiled once here, from a module translated with the options of the tops
# (its delay turns on timing, as in the tops), and copied into each top after its translation, so
# that its makefile finds them up to date. A top whose build has other features or flags, or a
# failed runtime build, leaves the top to compile its own.
VERILATOR_RUNTIME := $(VERILATOR_DIR)/runtime
VERILATOR_FEATURES = grep -hE '^(VM_[A-Z0-9_]+ = |  -D)' $(1) | grep -vE '^VM_(PREFIX|MODPREFIX|PARALLEL_BUILDS) '

$(VERILATOR_RUNTIME)/build.rc: FORCE
	@mkdir -p $(@D)
	@echo "module jnp_runtime; initial #1 $$finish; endmodule" > $(@D)/jnp_runtime.sv; \
	$(VERILATOR) $(VERILATOR_OPTS) $(if $(COVERAGE),$(VERILATOR_COVERAGE_OPTS)) \
	  $(@D)/jnp_runtime.sv --top-module jnp_runtime -Mdir $(@D) > $(@D)/build.log 2>&1 && \
	{ echo "include Vjnp_runtime.mk"; \
	  echo "OPT_GLOBAL = $(VERILATOR_OPT)"; \
	  echo "runtime: \$$(VK_GLOBAL_OBJS)"; } > $(@D)/build.mk && \
	MAKEFLAGS= $(MAKE) -C $(@D) -f build.mk -j $(VERILATOR_JOBS) runtime >> $(@D)/build.log 2>&1; \
	echo $$? > $@

# The model is translated first and then compiled by its own makefile, through build.mk, which
# sets the optimization of each file. The coroutine files compile without the precompiled header,
# which holds the flags of the other files.
$(VERILATOR_DIR)/%/build.rc: $(VERILATOR_RUNTIME)/build.rc FORCE
	@mkdir -p $(@D)
	@top=$(basename $*); \
	lists=$$(awk -v top=$$top '!/^[[:space:]]*#/ && $$3 == top { print $$2 }' $(TESTS_LIST) | sort -u); \
	echo "build $*"; \
	if [ $$(wc -w <<< "$$lists") -ne 1 ]; then \
	  echo "error: top $$top must have exactly one file list in $(TESTS_LIST)" > $(@D)/build.log; \
	  echo 1 > $@; \
	else \
	  rm -f $(@D)/V$$top; \
	  $(VERILATOR) $(VERILATOR_OPTS) $(if $(COVERAGE),$(VERILATOR_COVERAGE_OPTS)) \
	    $(if $(filter .one,$(suffix $*)),$(VERILATOR_ONE_INSTANCE)) \
	    -f $$lists --top-module $$top -Mdir $(@D) > $(@D)/build.log 2>&1 && \
	  { echo "include V$$top.mk"; \
	    echo "OPT_FAST = $(VERILATOR_OPT)"; \
	    echo "OPT_GLOBAL = $(VERILATOR_OPT)"; \
	    echo "OPT_SLOW = $(VERILATOR_OPT_SLOW)"; \
	    for file in $$(grep -l co_await $(@D)/*.cpp | grep -v __Slow); do \
	      object=$$(basename $$file .cpp).o; \
	      echo "$$object: OPT_FAST = $(VERILATOR_OPT_PROCESS)"; \
	      echo "$$object: VK_PCH_I_FAST = -include V$${top}__pch.h"; \
	    done; } > $(@D)/build.mk && \
	  if [ "$$(cat $(VERILATOR_RUNTIME)/build.rc)" = 0 ] && \
	     cmp -s <($(call VERILATOR_FEATURES,$(VERILATOR_RUNTIME)/Vjnp_runtime.mk $(VERILATOR_RUNTIME)/Vjnp_runtime_classes.mk)) \
	       <($(call VERILATOR_FEATURES,$(@D)/V$$top.mk $(@D)/V$${top}_classes.mk)); then \
	    cp $(VERILATOR_RUNTIME)/*.o $(@D)/; \
	  fi && \
	  MAKEFLAGS= $(MAKE) -C $(@D) -f build.mk -j $(or $(VERILATOR_JOBS_$(basename $*)),$(VERILATOR_JOBS)) V$$top \
	    >> $(@D)/build.log 2>&1; \
	  echo $$? > $@; \
	fi

$(TEST_DIR)/%.log: FORCE
	@set -- $$(awk -v name='$*' '$$1 == name' $(TESTS_LIST)); \
	top=$$3; shift 3; \
	echo "run $*"; \
	start=$$(date +%s%N); \
	extra=; case " $$* " in *" +random_init "*) extra="$(VERILATOR_RANDOM_INIT)";; esac; \
	build=$$top; case " $$* " in *" +one_instance "*) build=$$top.one;; esac; \
	if [ "$$(cat $(VERILATOR_DIR)/$$build/build.rc)" = 0 ]; then \
	  timeout $(TEST_TIMEOUT) $(VERILATOR_DIR)/$$build/V$$top +verilator+seed+$(TEST_SEED) $$extra \
	    $(if $(COVERAGE),+verilator+coverage+file+$(TEST_DIR)/$*.dat) "$$@" > $@ 2>&1; \
	  echo $$? > $(TEST_DIR)/$*.rc; \
	else \
	  echo "error: the build of $$build failed, see $(VERILATOR_DIR)/$$build/build.log" > $@; \
	  echo 1 > $(TEST_DIR)/$*.rc; \
	fi; \
	echo $$(( ($$(date +%s%N) - start) / 1000000 )) > $(TEST_DIR)/$*.ms; \
	times > $(TEST_DIR)/$*.times; \
	awk '$(CPU_SECONDS)' $(TEST_DIR)/$*.times > $(TEST_DIR)/$*.cpu; \
	rm -f $(TEST_DIR)/$*.times
endif

FORCE:

# COVERAGE
# Line and branch coverage under Verilator, of COVERAGE_TESTS or of the tests in T. The unit
# benches fit the CI budget and the top-level tests do not, so coverage-full adds them outside CI.
# The target fails below COVERAGE_MINIMUM percent of the lines or branches left after the
# exclusions, on a cover point that no test hit, and on an exclusion that matches nothing. A test
# that fails is named in the test summary, and a test that wrote no coverage data fails the target.
COVERAGE_DIR := build/verilator/coverage
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.list
COVERAGE_MINIMUM := 90
COVERAGE_TESTS ?= $(filter-out top_%,$(ALL_TESTS))
COVERAGE_SELECTED := $(if $(T),$(T),$(COVERAGE_TESTS))

.PHONY: coverage coverage-full

coverage: tools
	@command -v $(VERILATOR_COVERAGE) > /dev/null || { echo "error: $(VERILATOR_COVERAGE) is not on PATH"; exit 1; }
	@rm -f $(COVERAGE_DIR)/test/*.dat $(COVERAGE_DIR)/merged.dat
	@$(MAKE) --no-print-directory test SIM=$(VERILATOR) COVERAGE=1 T="$(COVERAGE_SELECTED)" \
	  TEST_DIR=$(COVERAGE_DIR)/test VERILATOR_DIR=$(COVERAGE_DIR); \
	status=$$?; \
	dats=$$(ls $(COVERAGE_DIR)/test/*.dat 2> /dev/null); \
	if [ -n "$$dats" ]; then $(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $$dats; fi; \
	python3 tools/coverage_summary.py --merged $(COVERAGE_DIR)/merged.dat --dir $(COVERAGE_DIR)/test \
	  --xfail $(XFAIL_LIST) --xfail dv/xfail_verilator.list --exclusions $(COVERAGE_EXCLUSIONS) \
	  --minimum $(COVERAGE_MINIMUM) $(COVERAGE_SELECTED) || exit 1; \
	exit $$status

coverage-full:
	@$(MAKE) --no-print-directory coverage COVERAGE_TESTS="$(ALL_TESTS)"

clean:
	rm -rf build/test build/lint build/elab build/verilator build/formal build/model $(SIM_CACHE_DIR)

# MUTANTS
# Runs the rows of the units in MUTANT_UNITS, or every row when it is not set.
.PHONY: mutants

mutants: tools
	EQY=$(EQY) dv/mutants/run.sh

# FORMAL
# Every task of every job in formal/ runs under a wall-clock limit beside the job's own timeout. A
# task passes only when SymbiYosys reports PASS. A task listed in formal/xfail.list must end in FAIL
# with a counterexample, and it is then a known failure. The DMA job reads the package with two
# bursts in flight each way, written to build/formal/small by the rule below.
FORMAL_TOOLS   := $(SBY) yosys yosys-abc yosys-smtbmc yices-smt2 timeout awk
FORMAL_DIR     := build/formal
FORMAL_XFAIL   := formal/xfail.list
FORMAL_TIMEOUT ?= 2100
FORMAL_JOBS    := $(basename $(notdir $(wildcard formal/*.sby)))
# SymbiYosys is asked for the tasks only where a formal target needs them, because the question cost
# about a second of CPU at every start of make, which the mutant table pays for every test it runs.
FORMAL_TASKS    = $(foreach job,$(FORMAL_JOBS),$(addprefix $(job).,$(shell $(SBY) --dumptasks formal/$(job).sby)))
# The longest tasks start first, so that the run does not end on one of them alone.
FORMAL_FIRST   := jnp_spad_arb.client jnp_dma.drain jnp_drain.seq jnp_cmd.bound jnp_dma.reads
FORMAL_ORDER    = $(filter $(FORMAL_TASKS),$(FORMAL_FIRST)) $(filter-out $(FORMAL_FIRST),$(FORMAL_TASKS))

.PHONY: formal formal-tools

formal-tools:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not on PATH"; exit 1; }; \
	done

formal: formal-tools $(FORMAL_DIR)/small/jnp_pkg.sv
	@[ -n "$(FORMAL_TASKS)" ] || { echo "error: no formal task found"; exit 1; }
	@rm -f $(FORMAL_DIR)/*.result
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(NPROC) $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_ORDER))); \
	status=0; passed=0; failed=0; known=; \
	for task in $(FORMAL_TASKS); do \
	  set -- $$(cat $(FORMAL_DIR)/$$task.result 2> /dev/null) ERROR 0; \
	  result=$$1; seconds=$$2; \
	  listed=$$(awk -v name=$$task '$$1 == name' $(FORMAL_XFAIL)); \
	  if [ "$$result" = PASS ] && [ -z "$$listed" ]; then verdict=PASS; passed=$$((passed + 1)); \
	  elif [ "$$result" = FAIL ] && [ -n "$$listed" ]; then verdict=XFAIL; known="$$known $$task"; \
	  elif [ "$$result" = PASS ]; then verdict=XPASS; failed=$$((failed + 1)); \
	  else verdict=$$result; failed=$$((failed + 1)); fi; \
	  printf '%-7s %-28s %5d s\n' $$verdict $$task $$seconds; \
	  [ "$$result" = FAIL ] && grep -h 'summary:   failed assertion' $(FORMAL_DIR)/$$task/logfile.txt | \
	    sed 's/.*summary: */        /'; \
	  [ "$$verdict" = PASS ] || [ "$$verdict" = XFAIL ] || status=1; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	echo "known failures:$${known:- none}; wall time $$(( $$(date +%s) - start )) s"; \
	exit $$status

# A crash, a missing status or the wall-clock limit gives ERROR or TIMEOUT, never a pass.
$(FORMAL_DIR)/%.result: FORCE
	@mkdir -p $(FORMAL_DIR)
	@job=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); \
	echo "prove $*"; \
	start=$$(date +%s); \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$* formal/$$job.sby $$task > $(FORMAL_DIR)/$*.log 2>&1; \
	rc=$$?; \
	result=$$(awk 'NR == 1 { print $$1 }' $(FORMAL_DIR)/$*/status 2> /dev/null); \
	[ $$rc -eq 124 ] && result=TIMEOUT; \
	echo "$${result:-ERROR} $$(( $$(date +%s) - start ))" > $@

# The package with two read and two write bursts in flight. The rule fails when either size is
# not found, so that the proof never runs at the full size by accident.
$(FORMAL_DIR)/small/jnp_pkg.sv: rtl/common/jnp_pkg.sv
	@mkdir -p $(@D)
	sed -e 's/DMA_RD_BURSTS = 24;/DMA_RD_BURSTS = 2;/' -e 's/DMA_WR_BURSTS = 16;/DMA_WR_BURSTS = 2;/' $< > $@.tmp
	@grep -q 'DMA_RD_BURSTS = 2;' $@.tmp && grep -q 'DMA_WR_BURSTS = 2;' $@.tmp || \
	  { echo "error: burst counts not found in $<"; rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@
