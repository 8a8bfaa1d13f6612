# Bizerte-ERC build

.PHONY: all lint test elab model mutants h3 clean synth cases formal coverage

include tools/tools.mk

BUILD ?= build
TESTS ?=
VARIANTS := train infer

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

# Self-checking unit and top-level tests
test:
	@SIM_CMD="$(SIM_CMD)" SIM_SEED_OPT="$(SIM_SEED_OPT)" SIM_TOP_OPT="$(SIM_TOP_OPT)" \
	  SIM_RANDOM_STATE_OPT="$(SIM_RANDOM_STATE_OPT)" \
	  python3 dv/run_tests.py --build $(BUILD)/test $(TESTS)

# Deliberate one-line faults of the units listed, each against its own test
MUTANT_UNITS ?= $(shell sed -e 's/\#.*//' dv/mutant_units.txt)

mutants:
	@SIM_CMD="$(SIM_CMD)" ELAB_SIM_CMD="$(ELAB_SIM_CMD)" SIM_SEED_OPT="$(SIM_SEED_OPT)" \
	  SIM_TOP_OPT="$(SIM_TOP_OPT)" python3 scripts/mutants.py run $(MUTANT_UNITS)

# Elaboration of both variants with the synthesis reader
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

# SymbiYosys proofs of the MSHR, write-back and tag rules and the retirement
# bounds, jobs in parallel
FORMAL_JOBS ?= wbuf:bound mshr:bound tagpipe:prove mshr:prove wbuf:prove mshr:check \
	tagpipe:cover mshr:cover wbuf:cover
FORMAL_PARALLEL ?= 8

formal:
	@TMPDIR=/tmp python3 scripts/formal.py --build $(BUILD)/formal --jobs $(FORMAL_PARALLEL) \
	  --timeout 1200 $(FORMAL_JOBS)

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

# Regenerate the trace and rounding files into the build folder and compare
cases:
	@python3 dv/gen/gen_traces.py $(BUILD)/cases
	@diff -r $(BUILD)/cases dv/tests/cases
	@echo "cases: generated files match dv/tests/cases"

# Regenerate the H3 matrices
h3:
	python3 scripts/gen_h3.py rtl/bzt_h3.svh

clean:
	rm -rf $(BUILD)

# Verilator: the same tests, built and run under Verilator, one build folder each
VERILATE_JOBS ?= 4

.PHONY: verilate
verilate:
	@python3 dv/run_tests.py --verilator --jobs $(VERILATE_JOBS) --build $(BUILD)/verilate $(TESTS)

# Line, branch and cover-point coverage under Verilator: every test on its
# first seed, at full size where a test runs at both sizes (COVERAGE_ARGS=--all
# runs every entry and seed). At most three builds of three compiler processes
# run at a time, to stay within the memory of a 24 GiB machine.
COVERAGE_JOBS ?= 3
COVERAGE_THREADS ?= 3
COVERAGE_RUNS ?= 3
COVERAGE_ARGS ?=

coverage:
	@python3 dv/coverage.py --jobs $(COVERAGE_JOBS) --threads $(COVERAGE_THREADS) --runs $(COVERAGE_RUNS) \
	  $(COVERAGE_ARGS) --build $(BUILD)/coverage $(TESTS)
