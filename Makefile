# Ogive-VFU build and check targets. Run from the repository root.
#   make lint    Verilator -Wall and slang per configuration, Verible format check
#   make test    every self-checking unit and top-level test (CI mode), the
#                suites side by side on the machine's cores (TEST_JOBS=N sets
#                the number of job slots)
#   make elab    Yosys elaboration check per configuration
#   make formal  SymbiYosys proofs of the small control blocks
#   make coverage   line and branch coverage of rtl/ and the test plan's cover
#                points from the top-level CI-mode tests on coverage builds
#                (dv/coverage/report.py; figures in build/coverage/)
#   make mutants the one-line RTL faults of dv/mutants/mutants.tsv, each in a
#                copy under build/mutants/ against its test
#   make -j4 lint test elab formal   the CI targets side by side (what CI
#                runs); each target's output is printed in one piece when it ends
#   make test-long   the same tests with their full iteration counts and seeds
#   make synth   ASAP7 synthesis of the main configuration unit by unit, the
#                units side by side (OGV_SYNTH_JOBS, default 3), and timing of
#                the whole design from the units' netlists (syn/run_units.sh)
#   make feedthrough   every unit's combinational input-to-output paths
#                and the whole top's port-to-port paths against the
#                feed-through tables, both configurations
#                (syn/feedthrough.sh; synthesizes the units; outside CI)
#   make pnr     ASAP7 place and route of the safety-monitor configuration
#                (syn/run_pnr.sh; outside CI): the unit-by-unit synthesis,
#                the gate-level netlist test on its linked netlists, then
#                each unit laid out from its netlist (past 40,000 cells)
#   make gls     gate-level netlist test of the safety-monitor configuration in
#                Icarus, on the glue's netlist linked with every unit's
#                netlist of the unit-by-unit synthesis (make pnr, or
#                bash syn/run_units.sh safety netlists); syn/run_gls.sh
#                --flat runs it on the flat netlist of syn/run_synth.sh
#                safety, --rtl on the RTL
PYTHON ?= python3
TEST_JOBS ?=
# with -j, the output of each target stays together
MAKEFLAGS += --output-sync=target

.PHONY: all ci lint test test-long elab formal coverage mutants synth feedthrough pnr gls clean
all: ci
ci: lint test elab formal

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

# the report runs also after failed tests (its figures are still written);
# either failure fails the target
coverage:
	$(PYTHON) dv/run_tests.py --coverage $(if $(TEST_JOBS),--jobs $(TEST_JOBS)); \
	  tests=$$?; $(PYTHON) dv/coverage/report.py && exit $$tests

mutants:
	$(PYTHON) dv/mutants/run_mutants.py

synth:
	bash syn/run_synth.sh edge

feedthrough:
	bash syn/feedthrough.sh edge safety

pnr:
	bash syn/run_pnr.sh safety

gls:
	PYTHON=$(PYTHON) bash syn/run_gls.sh safety

clean:
	rm -rf build
