# SIMULATION
SIM        := poppy
SIM_OPTS   :=
# make test runs one simulation a core, so each one runs on a single thread. The simulator's own threads
# took 1.6 to 2.5 times the CPU time of one and saved no wall time, even on an idle machine.
# On a machine loaded far beyond its cores, poppy often gave up a long run after an internal fault and
# started it again from the first cycle. --repeat kept it from doing so, but doubled the CPU time of
# the vpu test, so it is left off.
SIM_THREADS := --threads 1 --build-threads 1
# A run ends at its 50th error. A planted fault that breaks a check in every PE and every cycle
# once wrote a 7.5 GB log before the cycle watchdog ended the run.
SIM_LIMITS := --stop-after-errors 50
# Unit benches are built once into this folder and shared by their tests. Poppy keeps no build of a
# design with DPI-C code, so tb_top is still built by every test.
SIM_CACHE   = --cache $(SIM_CACHE_DIR)
# A test line with +random_init starts every instance of jnp_top from random two-state flop and memory values.
SIM_RANDOM_INIT := --two-state=random:7 --two-state-module jnp_top
# A test line with +one_instance builds tb_top without the second jnp_top.
SIM_ONE_INSTANCE := -GINSTANCES=1
# The simulator compiles C sources named in a file list with these flags.
SIM_ENV    := CFLAGS=-O2 CXXFLAGS=-O2 LDFLAGS=
# The reference model is compiled once into a shared library, which the simulator loads for every
# top-level test. It takes the path without the .so suffix. The DPI header comes with Verilator.
SIM_DPI_LIB := -sv_lib
SIM_DPI_INCLUDE = $(shell $(LINT) --getenv VERILATOR_ROOT)/include/vltstd

# LINT
# Verilator looks for an include only in the folders it is given, unlike the other tools.
VERILATOR_INCLUDES := -Irtl/common
LINT       := verilator
LINT_OPTS  := --lint-only -Wall --quiet-stats $(VERILATOR_INCLUDES)
SLANG      := slang
SLANG_OPTS := -q -Werror
FORMAT     := verible-verilog-format
FORMAT_OPTS := --flagfile=rtl/lint/verible.flags

# SYNTHESIS ELABORATION
ELAB       := gatesyn
ELAB_OPTS  := lint --rules chip --no-latches --ours tools/macro_stubs.sv --empty-blackboxes

# SYNTHESIS
SYNTH      := gatesyn
include tools/synth.mk

# LAYOUT AND EQUIVALENCE
LAYPNR     := laypnr
EQCHECK    := eqcheck
include tools/pnr.mk

# VERILATOR SIMULATION
# make test SIM=verilator builds one binary per test top and runs the tests on it. A +random_init
# line adds VERILATOR_RANDOM_INIT at run time, which randomizes every variable without an
# initializer, the testbench included.
VERILATOR          := verilator
# The testbench library marks its most used tasks no_inline_task, and those read testbench state, which
# Verilator reports as IMPURE. Split output keeps the model's functions short, so that they compile fast
# with optimization and in parallel. The top-level testbench serves backdoor calls from a process, and
# a test that flips every accumulator word in one cycle takes some 33,000 active-region passes in that
# time step, above the default convergence limit of 10,000.
# The options that decide what Verilator accepts are kept apart from the output options, so that make
# lint reads the benches exactly as the builds do.
VERILATOR_READ_OPTS := --timing --assert --x-initial unique --timescale 1ns/1ps --converge-limit 200000 \
                      -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE $(VERILATOR_INCLUDES)
VERILATOR_OPTS     := --cc --exe --main --output-split 20000 --output-split-cfuncs 2000 $(VERILATOR_READ_OPTS)
# The two-instance build of tb_top compiles 378 MB of C++ in 625 files. Its largest job, the main test
# process, takes 1.5 GB, so three jobs stay well inside the memory of a shared machine.
VERILATOR_JOBS     := 2
VERILATOR_JOBS_tb_top := 3
# Model code is compiled with VERILATOR_OPT and the code that runs once at start with
# VERILATOR_OPT_SLOW. Testbench processes with timing controls become C++ coroutines, whose
# largest function in tb_top is about 170,000 lines. They take little of the run time and longest
# to compile, so every file that holds one is compiled with VERILATOR_OPT_PROCESS.
VERILATOR_OPT      := -O1
VERILATOR_OPT_SLOW := -O0
VERILATOR_OPT_PROCESS := -O0
VERILATOR_RANDOM_INIT := +verilator+rand+reset+2
VERILATOR_ONE_INSTANCE := -GINSTANCES=1
VERILATOR_COVERAGE_OPTS := --coverage-line --coverage-user
VERILATOR_COVERAGE := verilator_coverage
# make lint reads every bench with the options of both builds and writes no C++. Even so, Verilator
# 5.052 runs every pass up to the code emitter, so tb_top takes about 4 minutes of CPU and 2.2 GB.
VERILATOR_LINT_OPTS := --lint-only $(VERILATOR_READ_OPTS) $(VERILATOR_COVERAGE_OPTS)
# The top-level tests run at 110 to 520 cycles per CPU second on the one-instance coverage build, far
# slower than in the simulator. top_perf_conv took 520 s of CPU and 1,694 s of wall time on a loaded
# machine, past the 900 s limit that suits the simulator.
ifeq ($(SIM),$(VERILATOR))
TEST_TIMEOUT ?= 7200
endif

# EQUIVALENCE
# The mutant flow runs eqy only for the rows of dv/mutants/proofs.tsv, and checks for it then.
EQY        := eqy

# Every tool the flow calls, checked before a run
TOOLS      := $(SIM) $(LINT) $(SLANG) $(FORMAT) $(ELAB) python3 timeout nproc awk

# FORMAL
# make formal checks for these itself, because only it needs them.
SBY        := sby
