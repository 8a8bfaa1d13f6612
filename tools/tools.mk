# Tool commands for the Makefile

# Simulator: compile and run one test, exit status 1 on $error or a failed assertion
SIM_CMD ?= poppy sim
SIM_SEED_OPT ?= --seed
SIM_TOP_OPT ?= --top

# Simulator: options of each test run. The runs fill the cores one a core, so
# each simulates and builds on one thread, which took 16 to 20 percent less
# CPU time than the default threads on two idle cores.
SIM_RUN_OPT ?= --threads 1 --build-threads 1

# Simulator: folder where the runs of one design share its compile, {dir}
# filled in by the test runner. The simulator keeps no compile of a design
# that loads C code or starts from a random two-state register state, so only
# the unit tests without C code reuse one.
SIM_CACHE_OPT ?= --cache {dir}

# Simulator: start the block from a random two-state register state, {seed} and {module}
# are filled in per run by the test runner
SIM_RANDOM_STATE_OPT ?= --two-state=random:{seed} --two-state-module {module}

# Elaboration check: latches, loops, undriven and multiply driven nets are refused
ELAB_CMD ?= gatesyn lint --rules chip --no-latches --threads 4

# Synthesis and layout, outside CI
SYNTH_CMD ?= gatesyn
PNR_EXE ?= /usr/local/bin/laypnr
EQUIV_CMD ?= eqcheck

# Simulator elaboration only, to tell a fault that does not build from a kill
ELAB_SIM_CMD ?= poppy elab
