# SIMULATION
SIM        := poppy
SIM_OPTS   :=
# A test line with +random_init starts every instance of jnp_top from random two-state flop and memory values.
SIM_RANDOM_INIT := --two-state=random:7 --two-state-module jnp_top
# The simulator compiles C sources named in a file list with these flags.
SIM_ENV    := CFLAGS=-O2 CXXFLAGS=-O2 LDFLAGS=

# LINT
LINT       := verilator
LINT_OPTS  := --lint-only -Wall --quiet-stats
SLANG      := slang
SLANG_OPTS := -q -Werror

# SYNTHESIS ELABORATION
ELAB       := gatesyn
ELAB_OPTS  := lint --rules chip --no-latches --ours tools/macro_stubs.sv --empty-blackboxes

# Every tool the flow calls, checked before a run
TOOLS      := $(SIM) $(LINT) $(SLANG) $(ELAB) python3 timeout nproc awk
