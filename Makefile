SHELL := bash
PYTHON ?= python3
JOBS ?= $(shell n=$$(nproc); echo $$((n < 2 ? n : 2)))
TOP ?= gpf_top

.PHONY: help lint test coverage elab mutants synth pnr gls formal clean

help:
	@echo "make lint     Verilator -Wall and slang on rtl/gpf.f and rtl/gpf_syn.f, Verible format of rtl/ and dv/"
	@echo "make test     cocotb tests in dv/ on Verilator (JOBS=$(JOBS) pytest workers, PYTEST_ARGS=...)"
	@echo "make coverage the same tests on coverage models, then line, branch and cover-point coverage"
	@echo "make elab     Yosys check of $(TOP) for latches, loops and driver faults (TOP=unit)"
	@echo "make mutants  one-line RTL faults of dv/mutants/mutants.tsv, each against its test"
	@echo "make synth    ORFS synthesis of $(TOP) on ASAP7 with OpenSTA timing (TOP=unit)"
	@echo "make pnr      ORFS layout of one unit to detailed route in build/pnr_<unit>, timed at WC and BC (BLOCK=unit)"
	@echo "             GPF_PNR_STEP=report times and reads a routed work folder again, GPF_PNR_DIR=folder"
	@echo "make gls      stream test and reset check on the synthesized gpf_top of make synth in Icarus"
	@echo "make formal   SymbiYosys proofs in formal/"
	@echo "make clean    remove build/"

lint:
	scripts/lint.sh

test:
	$(PYTHON) -m pytest dv -n $(JOBS) $(PYTEST_ARGS)

# Stale data of an earlier run would count, so it goes first. The report is
# written even when a test fails, and the test result decides first.
coverage:
	rm -rf "$${GPF_BUILD_DIR:-build}/coverage/dat"
	GPF_COVERAGE=1 $(PYTHON) -m pytest dv -n $(JOBS) $(PYTEST_ARGS); status=$$?; \
	$(PYTHON) scripts/coverage.py || status=$$((status ? status : 1)); \
	exit $$status

elab:
	scripts/elab.sh $(TOP)

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS)

synth:
	scripts/synth.sh $(TOP)

pnr:
	scripts/pnr.sh $(BLOCK)

gls:
	scripts/gls.sh

formal:
	JOBS=$(JOBS) scripts/formal.sh

clean:
	rm -rf build
