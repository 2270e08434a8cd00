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

.PHONY: all venv lint elab test formal coverage mutants synth synth-math pnr ci clean

all: lint elab test

venv: $(VENV)/.done

$(VENV)/.done: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --disable-pip-version-check -r dv/requirements.txt
	touch $@

lint:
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
	$(PY) -m pytest -q -p no:cacheprovider dv/tests

formal:
	bash formal/run.sh

clean:
	rm -rf $(BUILD)
