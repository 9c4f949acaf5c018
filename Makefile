SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
JOBS ?= $(shell nproc)
# Each build is a file list and its top module: the slice at both sizes and the memory
# controller
BUILDS := rtl/cml_llc.f:cml_llc rtl/cml_llc_layout.f:cml_llc rtl/cml_mc.f:cml_mc

# C++ COMPILER CACHE
# Every Verilator build compiles the same runtime library, so ccache is used where it is
# installed. The cache lives in the build folder and goes with make clean.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR := $(abspath $(BUILD))/ccache
endif

.PHONY: all lint test elab coverage formal mutants bank_full model synth mc_synth pnr mc_pnr pnr_budgets \
	mc_pnr_budgets pnr_status netlist clean

all: lint test elab

# LINT
# Every build is linted even when an earlier one fails, and any warning fails.
lint:
	@failed=0; \
	for build in $(BUILDS); do \
	  list=$${build%%:*}; top=$${build##*:}; \
	  echo "lint: verilator -Wall $$list"; \
	  verilator --lint-only -Wall --top-module $$top rtl/lint.vlt -f $$list || failed=1; \
	  echo "lint: slang $$list"; \
	  slang -Werror -q --top $$top -f $$list || failed=1; \
	done; \
	if [ $$failed -ne 0 ]; then echo "lint FAIL"; exit 1; fi; \
	echo "lint PASS"

# TESTS
test:
	python3 scripts/run_tests.py --jobs $(JOBS) --build $(BUILD)/test

# ELABORATION CHECKS
elab:
	@failed=0; \
	for build in $(BUILDS); do \
	  list=$${build%%:*}; top=$${build##*:}; \
	  out=$(BUILD)/elab/$$(basename $$list .f); \
	  mkdir -p $$out; \
	  ELAB_LIST=$$list ELAB_TOP=$$top ELAB_OUT=$$out yosys -q -l $$out/yosys.log -c scripts/elab.tcl \
	    || failed=1; \
	done; \
	exit $$failed

# MUTANTS
# Each row of the mutant table is applied to its own copy of rtl/ and run against its test.
# A baseline reuses the binary of make test when no source changed since that build.
mutants:
	python3 scripts/mutants_run.py --jobs $(JOBS) --build $(BUILD)/mutants --reuse $(BUILD)/test

# FORMAL PROOFS
# Every task of every dv/formal/*.sby, run in parallel, each within its own time limit.
formal:
	FORMAL_BUILD=$(BUILD)/formal FORMAL_JOBS=$(JOBS) bash scripts/formal.sh

# BANK PARALLELISM FIGURE OF THE 2 MIB BUILD
# With every victim checked the 2 MiB run takes over 15 minutes, so it stays out of the
# per-landing test target and gets a longer wall-clock limit.
bank_full:
	python3 scripts/run_tests.py --jobs $(JOBS) --build $(BUILD)/bank_full --kinds bank-full --timeout 3600

# BANK FIGURE AGAINST THE PEER WRITE RATE
# Fixed peer rates and the search for the highest rate with no full controller queue take
# ten to twenty simulations, so this stays out of CI.
.PHONY: bank_rates
bank_rates:
	python3 scripts/bank_rates.py --jobs $(JOBS) --build $(BUILD)/bank_rates

# COVERAGE
coverage:
	python3 scripts/coverage.py --jobs $(JOBS) --build $(BUILD)/coverage

# PROTOCOL MODELS
model:
	bash dv/model/run.sh

# SYNTHESIS OF EVERY BLOCK
# The 2 MiB slice and the memory controller. Both run even when the first fails.
synth:
	@failed=0; \
	bash scripts/synth.sh $(BUILD)/synth || failed=1; \
	bash scripts/mc_synth.sh $(BUILD)/mc_synth || failed=1; \
	if [ $$failed -ne 0 ]; then echo "synth FAIL"; exit 1; fi; \
	echo "synth PASS"

# SYNTHESIS OF THE MEMORY CONTROLLER
mc_synth:
	bash scripts/mc_synth.sh $(BUILD)/mc_synth

# LAYOUT OF EVERY BLOCK, UNIT BY UNIT
# The 256 KiB slice with its assembly, then the memory controller's units.
# UNITS names the units to lay out, of either block. Without it every unit
# that has no passing row for its present sources in its block's results
# file (syn/pnr_results.tsv, syn/mc/pnr_results.tsv) is laid out.
UNITS ?=
pnr:
	@failed=0; \
	UNITS="$(UNITS)" bash scripts/pnr.sh $(BUILD)/pnr slice || failed=1; \
	UNITS="$(UNITS)" bash scripts/pnr.sh $(BUILD)/mc_pnr mc || failed=1; \
	exit $$failed

# LAYOUT OF THE MEMORY CONTROLLER ALONE
mc_pnr:
	UNITS="$(UNITS)" bash scripts/pnr.sh $(BUILD)/mc_pnr mc

# PORT BUDGETS BETWEEN UNITS
# Synthesizes each unit of the 256 KiB build and writes the maximum port delays of
# syn/units/*_ports.tcl, which every layout of a unit reads. mc_pnr_budgets does
# the same for the memory controller's units in syn/mc/units, PNR_BUDGET_JOBS
# units at a time.
pnr_budgets:
	bash scripts/pnr_budgets.sh $(BUILD)/pnr_budgets slice

mc_pnr_budgets:
	bash scripts/pnr_budgets.sh $(BUILD)/mc_pnr_budgets mc

# STATE OF THE COMMITTED LAYOUT RESULTS
pnr_status:
	@failed=0; \
	python3 scripts/pnr_report.py status . || failed=1; \
	python3 scripts/pnr_report.py --block mc status . || failed=1; \
	exit $$failed

# GATE-LEVEL TESTS OF THE 256 KIB BUILD AND THE MEMORY CONTROLLER
# The controller's netlist is the one of make mc_synth, made first when it is missing or
# stale. Its synthesis alone takes about an hour, so this stays out of CI.
netlist:
	bash scripts/netlist.sh $(BUILD)/netlist $(BUILD)/mc_synth

clean:
	rm -rf $(BUILD)
