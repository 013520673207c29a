# SIMULATION
SIM        := poppy
SIM_OPTS   :=
# make test runs one simulation a core, so each one runs on a single thread. The simulator's own threads
# took 1.6 to 2.5 times the CPU time of one and saved no wall time, even on an idle machine.
# On a machine loaded far beyond its cores, poppy often gave up a long run after an internal fault and
# started it again from the first cycle. --repeat kept it from doing so, but doubled the CPU time of
# the vpu test, so it is left off.
SIM_THREADS := --threads 1 --build-threads 1
# Unit benches are built once into this folder and shared by their tests. Poppy keeps no build of a
# design with DPI-C code, so tb_top is still built by every test.
SIM_CACHE   = --cache $(SIM_CACHE_DIR)
# A test line with +random_init starts every instance of jnp_top from random two-state flop and memory values.
SIM_RANDOM_INIT := --two-state=random:7 --two-state-module jnp_top
# A test line with +one_instance builds tb_top without the second jnp_top.
SIM_ONE_INSTANCE := -GINSTANCES=1
# The simulator compiles C sources named in a file list with these flags.
SIM_ENV    := CFLAGS=-O2 CXXFLAGS=-O2 LDFLAGS=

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
# Verilator reports as IMPURE.
VERILATOR_OPTS     := --binary --timing --assert --x-initial unique --timescale 1ns/1ps \
                      -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE $(VERILATOR_INCLUDES)
VERILATOR_JOBS     := 3
VERILATOR_CFLAGS   := -O1
# tb_top holds 128 PE models as separate C++ (about 280 MB in all), and -O1 compiles it about 40% slower.
VERILATOR_CFLAGS_tb_top := -O0
VERILATOR_RANDOM_INIT := +verilator+rand+reset+2
VERILATOR_COVERAGE_OPTS := --coverage-line --coverage-user
VERILATOR_COVERAGE := verilator_coverage

# EQUIVALENCE
# The mutant flow runs eqy only for the rows of dv/mutants/proofs.tsv, and checks for it then.
EQY        := eqy

# Every tool the flow calls, checked before a run
TOOLS      := $(SIM) $(LINT) $(SLANG) $(FORMAT) $(ELAB) python3 timeout nproc awk

# FORMAL
# make formal checks for these itself, because only it needs them.
SBY        := sby
