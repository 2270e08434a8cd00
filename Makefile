# Sombor-MXU build and check targets
SHELL := /bin/bash
BUILD ?= build
VENV ?= $(BUILD)/venv
PY := $(VENV)/bin/python
TOP := mxu_top
FILELIST := rtl/mxu.f
# shipped builds: the full engine and the layout build
LINT_ROWS ?= 8 2
export TMPDIR ?= /tmp

.PHONY: all venv lint elab test formal coverage coverage-tests coverage-report mutants ci clean

all: lint elab test

venv: $(VENV)/.done

$(VENV)/.done: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --disable-pip-version-check -r dv/requirements.txt
	touch $@

# every hand-written SystemVerilog file must be formatted with rtl/lint/verible.flags
SV_SOURCES = $(shell find rtl formal syn dv/tests -name '*.sv' -o -name '*.svh' | sort)

lint:
	@echo "verible-verilog-format --verify"
	@status=0; for file in $(SV_SOURCES); do \
	  verible-verilog-format --flagfile=rtl/lint/verible.flags --verify $$file >/dev/null 2>&1 \
	    || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status
	@set -e; for rows in $(LINT_ROWS); do \
	  echo "verilator -Wall ROWS=$$rows"; \
	  verilator --lint-only -Wall rtl/lint/waivers.vlt -f $(FILELIST) --top-module $(TOP) -GROWS=$$rows; \
	  echo "slang ROWS=$$rows"; \
	  slang -q -f $(FILELIST) --top $(TOP) -G ROWS=$$rows -Weverything -Wno-unused-but-set-variable; \
	done

elab:
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -p "read_slang -f $(FILELIST) --top $(TOP) -G ROWS=8; \
	  hierarchy -check -top $(TOP); proc; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; \
	  check -assert"

test: venv
	MXU_BUILD_DIR=$(abspath $(BUILD)) $(PY) -m pytest -q -p no:cacheprovider dv/tests

formal:
	MXU_FORMAL_DIR=$(abspath $(BUILD))/formal bash formal/run.sh

# the tests again, built with line, branch and cover point coverage, then the merged report,
# which fails below the 90% line and branch target and on a cover point never hit
coverage: coverage-tests
	$(MAKE) coverage-report

coverage-tests: venv
	rm -f $(BUILD)/coverage/*.dat
	MXU_COVERAGE=1 MXU_BUILD_DIR=$(abspath $(BUILD)) $(PY) -m pytest -q -p no:cacheprovider dv/tests

coverage-report: venv
	MXU_BUILD_DIR=$(abspath $(BUILD)) $(PY) dv/coverage_report.py

# the rows of dv/mutants/mutants.tsv whose units have passing tests of their own
MUTANT_UNITS ?= cmd spad math
MUTANT_JOBS ?= 4
mutants: venv
	$(PY) dv/mutants/run.py --work $(abspath $(BUILD))/mutants --jobs $(MUTANT_JOBS) --units $(MUTANT_UNITS)

# lint, elab, formal and the coverage run of the tests are independent, so CI runs them side by side
ci:
	$(MAKE) -j4 --output-sync=target lint elab formal coverage-tests
	$(MAKE) coverage-report
	$(MAKE) mutants

include syn/flow.mk

clean:
	rm -rf $(BUILD)
