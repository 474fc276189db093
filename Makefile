# Linarite-DBA build targets

PYTHON ?= python3
TESTS ?=
UNIT ?=
JOBS ?= $(shell nproc)
TEST_BUILD ?= build/test

export TMPDIR := /tmp

.PHONY: all ci lint elab test longrun mutants formal formal-long synth pnr clean

all: lint elab test

ci:
	bash .ci/run

lint:
	bash scripts/lint.sh

elab:
	bash scripts/elab.sh

test:
	$(PYTHON) scripts/run_tests.py --jobs $(JOBS) --build $(TEST_BUILD) $(if $(TESTS),--tests '$(TESTS)') $(if $(UNIT),--unit '$(UNIT)')

longrun:
	$(PYTHON) scripts/run_tests.py --jobs $(JOBS) --table dv/top/long.tsv

mutants:
	$(PYTHON) scripts/mutants_run.py --jobs $(JOBS)

formal:
	$(PYTHON) scripts/run_formal.py --jobs $(JOBS)

formal-long:
	$(PYTHON) scripts/run_formal.py --jobs $(JOBS) --long

synth:
	bash scripts/synth.sh synth

pnr:
	bash scripts/pnr.sh

clean:
	rm -rf build
