# Bandon-FBC build, test and sign-off targets

SHELL := /bin/bash
export TMPDIR := /tmp
export PYTHONDONTWRITEBYTECODE := 1

BUILD ?= build
JOBS ?= 4
CORES := $(shell nproc)
RTL_F := rtl/bdn_fbc.f
CHECK_F := rtl/bdn_fbc_check.f

# The jobserver is a pipe, which the runners inherit through the + on their
# recipes. A fifo in /tmp would be deleted when make exits, under runners and
# builds that still need it. Note that the + also runs them under make -n.
MAKEFLAGS += --jobserver-style=pipe

.PHONY: ci ci-checks coverage-build lint test elab mutants mutants-ci coverage formal formal-ci model synth budgets pnr netlist-test perf campaign tune clean

# What CI runs on every landing. The coverage run is the test run of make
# test in a coverage build, so the tests run once. The testbench's coverage
# build, the longest step before the top-level tests, runs beside lint and
# elaboration. Then the proofs, the coverage run and the mutants run side by
# side. Every proof, test, mutant and compiler takes a slot of one jobserver
# per step, with one slot per core. The three runners of the second step only
# wait, so that step has three slots more. Each target's output is printed
# whole when it ends.
ci:
	+$(MAKE) --no-print-directory -j$(CORES) -Otarget lint elab coverage-build
	+$(MAKE) --no-print-directory -j$$(($(CORES) + 3)) -Otarget ci-checks

ci-checks: formal-ci coverage mutants-ci

lint:
	verilator --lint-only -Wall --top-module bdn_fbc rtl/lint.vlt -f $(RTL_F)
	verilator --lint-only -Wall --top-module bdn_fbc rtl/lint.vlt -f $(RTL_F) -f $(CHECK_F)
	verilator --lint-only -Wall --top-module bdn_fbc rtl/lint.vlt -DBDN_FAKERAM -f syn/macros.f -f $(RTL_F)
	slang -Werror --top bdn_fbc -f $(RTL_F)
	slang -Werror --top bdn_fbc -f $(RTL_F) -f $(CHECK_F)
	slang -Werror --top bdn_fbc -DBDN_FAKERAM -f syn/macros.f -f $(RTL_F)

test:
	+bash dv/scripts/run_tests.sh ci

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

mutants-ci:
	+bash dv/mutants/run.sh ci

mutants:
	+bash dv/mutants/run.sh all

coverage:
	+bash dv/scripts/run_tests.sh coverage

coverage-build:
	+bash dv/scripts/coverage.sh build

formal:
	+bash dv/formal/run.sh

formal-ci:
	+FORMAL_SET=ci bash dv/formal/run.sh

model:
	bash dv/formal/murphi/run.sh

synth:
	bash syn/synth.sh

# Port budgets of the layout pieces from the netlist of make synth UNIT=bdn_fbc
budgets:
	bash syn/budgets.sh

pnr:
	bash syn/pnr.sh

# Reset check and one top-level test on the block's netlist from make synth.
# NETLIST names another netlist file.
NETLIST_TEST ?= smoke_nv12

netlist-test:
	@status=0; \
	NETLIST=$(NETLIST) bash dv/netlist/run.sh bdn_fbc synth || status=1; \
	NETLIST=$(NETLIST) bash dv/netlist/run_block.sh $(NETLIST_TEST) || status=1; \
	exit $$status

perf:
	+bash dv/scripts/run_tests.sh perf

campaign:
	+bash dv/scripts/run_tests.sh campaign

tune:
	python3 dv/model/tune.py

clean:
	rm -rf $(BUILD) dv/build
