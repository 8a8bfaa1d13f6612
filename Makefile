# Bizerte-ERC build

.PHONY: all lint test elab model mutants h3 clean synth cases formal coverage

include tools/tools.mk

BUILD ?= build
TESTS ?=
PYTHON ?= python3
CORES := $(shell nproc)
# Shipped builds: the cache's tops, the pooling engine's tops and the Adagrad engine's top
VARIANTS := train infer pool_train pool_infer ada

# Modules linted and elaborated on their own until the tops close over them
UNIT_TOPS := $(shell sed -e 's/\#.*//' rtl/standalone.txt)

all: lint test elab

include tools/synth.mk
include tools/pnr.mk

# Full-size synthesis and timing of SYNTH_TOP, outside CI
synth: synth-one

# Verilator -Wall and slang over every shipped build and standalone unit
lint:
	@echo "lint: verilator and slang"
	@set -e; for variant in $(VARIANTS); do \
	  if [ -f rtl/bzt_$${variant}_top.sv ]; then \
	    echo "lint: bzt_$${variant}_top"; \
	    verilator --lint-only -Wall -Irtl rtl/lint.vlt -f rtl/bzt_$${variant}.f --top-module bzt_$${variant}_top; \
	    slang -q -Irtl -f rtl/bzt_$${variant}.f --top bzt_$${variant}_top; \
	  fi; \
	done
	@set -e; for unit in $(UNIT_TOPS); do \
	  echo "lint: $$unit"; \
	  verilator --lint-only -Wall -Irtl rtl/lint.vlt -f rtl/bzt_train.f --top-module $$unit; \
	  slang -q -Irtl -f rtl/bzt_train.f --top $$unit; \
	done
	@echo "lint: clean"

# Self-checking unit and top-level tests, one run a core. CI sets
# TEST_ARGS=--leave-coverage-runs, because make coverage runs those seeds.
TEST_JOBS ?= $(CORES)
TEST_ARGS ?=
TEST_ENV = SIM_CMD="$(SIM_CMD)" SIM_RUN_OPT="$(SIM_RUN_OPT)" SIM_SEED_OPT="$(SIM_SEED_OPT)" \
	SIM_TOP_OPT="$(SIM_TOP_OPT)" SIM_RANDOM_STATE_OPT="$(SIM_RANDOM_STATE_OPT)" SIM_CACHE_OPT="$(SIM_CACHE_OPT)"

test:
	@$(TEST_ENV) $(PYTHON) dv/run_tests.py --jobs $(TEST_JOBS) $(TEST_ARGS) --build $(BUILD)/test $(TESTS)

# Deliberate one-line faults of the units listed, each against its own test
MUTANT_UNITS ?= $(shell sed -e 's/\#.*//' dv/mutant_units.txt)
MUTANT_JOBS ?= $(CORES)

mutants:
	@SIM_CMD="$(SIM_CMD) $(SIM_RUN_OPT)" ELAB_SIM_CMD="$(ELAB_SIM_CMD)" SIM_SEED_OPT="$(SIM_SEED_OPT)" \
	  SIM_TOP_OPT="$(SIM_TOP_OPT)" $(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) \
	  --build $(BUILD)/mutants $(MUTANT_UNITS)

# Elaboration of every shipped build with the synthesis reader
elab:
	@set -e; for variant in $(VARIANTS); do \
	  if [ -f rtl/bzt_$${variant}_top.sv ]; then \
	    echo "elab: bzt_$${variant}_top"; \
	    $(ELAB_CMD) --top bzt_$${variant}_top -Irtl $$(sed -e 's/\#.*//' -e '/^-/d' rtl/bzt_$${variant}.f); \
	  fi; \
	done
	@set -e; for unit in $(UNIT_TOPS); do \
	  echo "elab: $$unit"; \
	  $(ELAB_CMD) --top $$unit -Irtl $$(sed -e 's/\#.*//' -e '/^-/d' rtl/bzt_train.f); \
	done
	@echo "elab: clean"

# SymbiYosys proofs of the MSHR, write-back and tag rules, the retirement
# bounds, the pooling engine's reorder ring and gradient buffer rules, and the
# Adagrad engine's state step, with and without faults in the store, and
# response credit rules, one job a core. Jobs start longest first, so that
# the long bounded checks do not end the run alone on a machine with few
# cores.
FORMAL_JOBS ?= ada_state:faults mshr:check wbuf:bound ada_state:prove ada_state:cover \
	wbuf:reach ada_credit:saturate wbuf:cover pool_rob:prove mshr:cover tagpipe:cover \
	wbuf:prove tagpipe:prove mshr:reach mshr:prove pool_grad:prove ada_credit:cover \
	pool_grad:cover mshr:bound pool_rob:cover ada_credit:prove mshr:lookup \
	mshr:lookupcover
FORMAL_PARALLEL ?= $(CORES)
FORMAL_TIMEOUT ?= 1200

formal:
	@TMPDIR=/tmp $(PYTHON) scripts/formal.py --build $(BUILD)/formal --jobs $(FORMAL_PARALLEL) \
	  --timeout $(FORMAL_TIMEOUT) $(FORMAL_JOBS)

# Murphi models of the row-state protocol and the slot pipeline, outside CI
model:
	@mkdir -p $(BUILD)/model
	@set -e; for model in model/*.m; do \
	  name=$$(basename $$model .m); \
	  echo "model: $$name"; \
	  rumur --output $(BUILD)/model/$$name.c $$model; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  $(BUILD)/model/$$name; \
	done
	@echo "model: all passed"

# Regenerate the trace, rounding, pooling and Adagrad case files into the build folder
# and compare. Each generator takes the output folder as its argument.
CASE_GENERATORS := dv/gen/gen_traces.py dv/pool/gen/gen_pool_cases.py dv/pool/gen/gen_pool_sys.py \
	dv/ada/gen/gen_ada_cases.py dv/ada/gen/gen_ada_zipf.py dv/ada/gen/gen_ada_sys.py

cases:
	@rm -rf $(BUILD)/cases
	@set -e; for generator in $(CASE_GENERATORS); do \
	  $(PYTHON) $$generator $(BUILD)/cases; \
	done
	@diff -r $(BUILD)/cases dv/tests/cases
	@echo "cases: generated files match dv/tests/cases"

# Regenerate the H3 matrices
h3:
	$(PYTHON) scripts/gen_h3.py rtl/bzt_h3.svh

clean:
	rm -rf $(BUILD)

# Verilator: the same tests, built and run under Verilator, with one build for
# the harness tests of each file list
VERILATE_JOBS ?= 4

.PHONY: verilate
verilate:
	@$(PYTHON) dv/run_tests.py --verilator --jobs $(VERILATE_JOBS) --timeout 7200 --build $(BUILD)/verilate $(TESTS)

# Line, branch and cover-point coverage under Verilator: the runs listed in
# dv/coverage_runs.txt. COVERAGE_ARGS=--candidates runs every test on its
# first seed, from whose data COVERAGE_ARGS=--select writes that list again,
# and COVERAGE_ARGS=--all runs every entry and seed. The harness tests of one
# file list share one build. Builds, compiler processes and runs at a time
# follow the cores unless set here.
COVERAGE_JOBS ?= 0
COVERAGE_THREADS ?= 0
COVERAGE_RUNS ?= 0
COVERAGE_ARGS ?=

coverage:
	@$(PYTHON) dv/coverage.py --jobs $(COVERAGE_JOBS) --threads $(COVERAGE_THREADS) --runs $(COVERAGE_RUNS) \
	  --times $(BUILD)/test/times.txt $(COVERAGE_ARGS) --build $(BUILD)/coverage $(TESTS)
