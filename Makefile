# Linarite-DBA build targets

PYTHON ?= python3
TESTS ?=
UNIT ?=
HIER ?=
JOBS ?= $(shell nproc)
COVERAGE ?=
COVERAGE_BUILD ?= build/coverage

ifneq ($(filter-out 0 1,$(COVERAGE)),)
$(error COVERAGE must be 1, 0 or empty)
endif

# Coverage images live in their own folder, apart from the normal ones
ifeq ($(COVERAGE),1)
TEST_BUILD ?= $(COVERAGE_BUILD)/test
else
TEST_BUILD ?= build/test
endif

export TMPDIR := /tmp

.PHONY: all ci lint elab test coverage longrun mutants formal formal-long synth unit-timing pnr clean

all: lint elab test

ci:
	bash .ci/run

lint:
	bash scripts/lint.sh

elab:
	bash scripts/elab.sh

test:
	$(PYTHON) scripts/run_tests.py --jobs $(JOBS) --build $(TEST_BUILD) $(if $(TESTS),--tests '$(TESTS)') $(if $(UNIT),--unit '$(UNIT)') $(if $(filter 1,$(COVERAGE)),--coverage)

coverage:
	$(PYTHON) scripts/coverage_report.py --data $(COVERAGE_BUILD)/test --out $(COVERAGE_BUILD)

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

unit-timing:
	$(if $(UNIT),,$(error unit-timing needs UNIT=lr_<unit>))
	LR_HIER=$(if $(filter 1,$(HIER)),1,0) bash scripts/unit_timing.sh $(UNIT)

pnr:
	bash scripts/pnr.sh

clean:
	rm -rf build
