RTL_F      := rtl/hl_mimo.f
SIM_F      := rtl/hl_mimo_sim.f
BUILD      := build
JOBS       ?= $(shell nproc)
ONLY       ?=
COVERAGE   ?=
PRUNE      ?=
FORMAL_JOBS ?= 2
export TMPDIR ?= /tmp


.PHONY: all lint test elab check clean mutants study formal coverage

all: lint test elab

check: lint test elab

# LINT
# Every shipped build is linted: full size, full size with 256-tone banks and
# the reduced layout build.
REDUCED_V := -GMAX_STREAMS=2 -GMAX_RX=2 -GK_MAX=4 -GBANK_TONES=256
REDUCED_S := -G MAX_STREAMS=2 -G MAX_RX=2 -G K_MAX=4 -G BANK_TONES=256
lint:
	verilator --lint-only -Wall -Irtl/include -f $(SIM_F) syn/lint_waivers.vlt --top-module hl_mimo
	verilator --lint-only -Wall -Irtl/include -f $(SIM_F) syn/lint_waivers.vlt --top-module hl_mimo -GBANK_TONES=256
	verilator --lint-only -Wall -Irtl/include -f $(SIM_F) syn/lint_waivers.vlt --top-module hl_mimo $(REDUCED_V)
	slang --quiet -Irtl/include -f $(SIM_F) --top hl_mimo
	slang --quiet -Irtl/include -f $(SIM_F) --top hl_mimo -G BANK_TONES=256
	slang --quiet -Irtl/include -f $(SIM_F) --top hl_mimo $(REDUCED_S)
	@echo "lint: clean"

# TESTS
# make test COVERAGE=1 also keeps the coverage data that make coverage reports,
# and PRUNE=1 keeps only the simulator of each build until its tests have run.
test:
	python3 scripts/run_tests.py --jobs $(JOBS) $(if $(ONLY),--only '$(ONLY)') $(if $(filter-out 0,$(COVERAGE)),--coverage) $(if $(filter-out 0,$(PRUNE)),--prune)

# ELABORATION
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl
	@echo "elab: clean"

clean:
	rm -rf $(BUILD)

# MUTANTS
# Every row of dv/mutants.tsv is a deliberate test bug, applied to a copy of the tree.
# A waived row runs its eqy proofs of dv/eqy instead of its test. ONLY selects rows by id.
mutants:
	python3 scripts/mutants.py run --jobs $(JOBS) $(if $(ONLY),--only '$(ONLY)') $(if $(filter-out 0,$(COVERAGE)),--coverage)

# FLOAT STUDY OF THE K-BEST SEARCH
# Runs for about a minute on two processes; not part of CI.
study:
	cd dv/py && python3 kbest_study.py --vectors 12000 --processes 2

# FORMAL
formal:
	python3 dv/formal/run.py --jobs $(FORMAL_JOBS)

# COVERAGE
# Reports the data of the last make test COVERAGE=1; fails when it is missing or stale.
coverage:
	python3 scripts/coverage.py $(if $(ONLY),--only '$(ONLY)')

# SYNTHESIS AND LAYOUT
# Targets synth, synth-unit and pnr run the OpenROAD flow scripts; not part of CI.
include syn/synth.mk

# GATE LEVEL
# make gls runs the reduced netlist in simulation; not part of CI.
include syn/gls.mk
