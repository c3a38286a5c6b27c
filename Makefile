# Ogive-VFU build and check targets. Run from the repository root.
#   make lint    Verilator -Wall and slang per configuration, Verible format check
#   make test    every self-checking unit and top-level test (CI mode), the
#                suites side by side on the machine's cores (TEST_JOBS=N sets
#                the number of job slots)
#   make elab    Yosys elaboration check per configuration
#   make -j3 lint test elab   the three CI targets side by side (what CI runs);
#                each target's output is printed in one piece when it ends
#   make formal  SymbiYosys proofs of the small control blocks
#   make test-long   the same tests with their full iteration counts and seeds
#   make synth   ASAP7 synthesis and timing of the main configuration
#   make pnr     ASAP7 place and route of the safety-monitor configuration
#                (unit by unit past 40,000 cells; outside CI), with the
#                gate-level netlist test after the synthesis
#   make gls     gate-level netlist test of the safety-monitor configuration in
#                Icarus, on the netlist of syn/run_synth.sh safety or make pnr
PYTHON ?= python3
TEST_JOBS ?=
# with -j, the output of each target stays together
MAKEFLAGS += --output-sync=target

.PHONY: all ci lint test test-long elab formal synth pnr gls clean
all: ci
ci: lint test elab

lint:
	bash lint/run_lint.sh

test:
	$(PYTHON) dv/run_tests.py $(if $(TEST_JOBS),--jobs $(TEST_JOBS))

test-long:
	$(PYTHON) dv/run_tests.py --full $(if $(TEST_JOBS),--jobs $(TEST_JOBS))

elab:
	bash lint/run_elab.sh

formal:
	bash dv/formal/run_formal.sh

synth:
	bash syn/run_synth.sh edge

pnr:
	bash syn/run_pnr.sh safety

gls:
	PYTHON=$(PYTHON) bash syn/run_gls.sh safety

clean:
	rm -rf build
