# Ogive-VFU build and check targets. Run from the repository root.
#   make lint    Verilator -Wall and slang per configuration, Verible format check
#   make test    every self-checking unit and top-level test (CI mode)
#   make elab    Yosys elaboration check per configuration
#   make formal  SymbiYosys proofs of the small control blocks
#   make test-long   the same tests with their full iteration counts and seeds
#   make synth   ASAP7 synthesis and timing of the main configuration
#   make pnr     ASAP7 place and route of the safety-monitor configuration
#                (unit by unit past 40,000 cells; outside CI)
PYTHON ?= python3

.PHONY: all ci lint test test-long elab formal synth pnr clean
all: ci
ci: lint test elab

lint:
	bash lint/run_lint.sh

test:
	$(PYTHON) dv/run_tests.py

test-long:
	$(PYTHON) dv/run_tests.py --full

elab:
	bash lint/run_elab.sh

formal:
	bash dv/formal/run_formal.sh

synth:
	bash syn/run_synth.sh edge

pnr:
	bash syn/run_pnr.sh safety

clean:
	rm -rf build
