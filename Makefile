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

.PHONY: all venv lint lint-format lint-unpack-layout lint-fwd-sel-layout elab test tests formal coverage coverage-tests coverage-report mutants ci clean

all: lint elab test

venv: $(VENV)/.done

$(VENV)/.done: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --disable-pip-version-check -r dv/requirements.txt
	touch $@

# every hand-written SystemVerilog file must be formatted with rtl/lint/verible.flags
SV_SOURCES = $(shell find rtl formal syn dv/tests -name '*.sv' -o -name '*.svh' | sort)

# the format check and each tool at each size run side by side under make -j
lint: lint-format $(foreach rows,$(LINT_ROWS),lint-verilator-$(rows) lint-slang-$(rows)) lint-unpack-layout \
  lint-fwd-sel-layout

lint-format:
	@echo "verible-verilog-format --verify"
	@status=0; for file in $(SV_SOURCES); do \
	  verible-verilog-format --flagfile=rtl/lint/verible.flags --verify $$file >/dev/null 2>&1 \
	    || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

lint-verilator-%:
	@echo "verilator -Wall ROWS=$*"
	@verilator --lint-only -Wall rtl/lint/waivers.vlt -f $(FILELIST) --top-module $(TOP) -GROWS=$*

lint-slang-%:
	@echo "slang ROWS=$*"
	@slang -q -f $(FILELIST) --top $(TOP) -G ROWS=$* -Weverything -Wno-unused-but-set-variable

# the unpack unit at the sizes of its layout build, which mxu_top never builds, with its
# one write port per unpacker and with the eight that the engine testbench gives it at
# these sizes; alone it leaves most of the package unused
UNPACK_LINT_FILES = +incdir+rtl/common rtl/pkg/mxu_pkg.sv -f rtl/unpack/unpack.f
lint-unpack-layout:
	@for ports in 1 8; do \
	  echo "verilator -Wall and slang mxu_unpack ROWS=2 WR_ROWS=1 WR_PORTS=$$ports BUF_BEATS=2"; \
	  verilator --lint-only -Wall rtl/lint/waivers.vlt rtl/lint/unit.vlt $(UNPACK_LINT_FILES) \
	    --top-module mxu_unpack -GROWS=2 -GWR_ROWS=1 -GWR_PORTS=$$ports -GBUF_BEATS=2 || exit 1; \
	  slang -q $(UNPACK_LINT_FILES) --top mxu_unpack -G ROWS=2 -G WR_ROWS=1 -G WR_PORTS=$$ports \
	    -G BUF_BEATS=2 -Weverything -Wno-unused-but-set-variable -Wno-unused-package-parameter \
	    -Wno-unused-package-typedef || exit 1; \
	done

# the Dst select in the wrapper of its layout build
FWD_SEL_LINT_FILES = +incdir+rtl/common rtl/pkg/mxu_pkg.sv rtl/math/mxu_math_pkg.sv \
  rtl/math/mxu_fwd_sel.sv syn/layout/mxu_fwd_sel_row.sv
lint-fwd-sel-layout:
	@echo "verilator -Wall and slang mxu_fwd_sel_row"
	@verilator --lint-only -Wall rtl/lint/waivers.vlt rtl/lint/unit.vlt $(FWD_SEL_LINT_FILES) \
	  --top-module mxu_fwd_sel_row
	@slang -q $(FWD_SEL_LINT_FILES) --top mxu_fwd_sel_row -Weverything -Wno-unused-but-set-variable \
	  -Wno-unused-package-parameter -Wno-unused-package-typedef \
	  -Wno-unused-package-subroutine

elab:
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -p "read_slang -f $(FILELIST) --top $(TOP) -G ROWS=8; \
	  hierarchy -check -top $(TOP); proc; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; \
	  check -assert"

# cores this make may use, fewer than the machine's under taskset
NPROC := $(shell nproc)

# every simulated test in a pytest process of its own, one per core, each testbench's
# first test alone so that it builds the models that the others share
test: venv
	MXU_BUILD_DIR=$(abspath $(BUILD)) $(PY) dv/mxu_runner.py --jobs $(NPROC) dv/tests

formal:
	MXU_FORMAL_DIR=$(abspath $(BUILD))/formal bash formal/run.sh

# the tests again, built with line, branch and cover point coverage, then the merged report,
# which fails below the 90% line and branch target and on a cover point never hit
coverage: coverage-tests
	$(MAKE) coverage-report

coverage-tests: venv
	rm -f $(BUILD)/coverage/*.dat
	MXU_COVERAGE=1 MXU_BUILD_DIR=$(abspath $(BUILD)) $(PY) dv/mxu_runner.py --jobs $(NPROC) \
	  --times $(BUILD)/test-times.txt dv/tests

coverage-report: venv
	MXU_BUILD_DIR=$(abspath $(BUILD)) $(PY) dv/coverage_report.py

# every row of dv/mutants/mutants.tsv against its own test, the top-level rows on the
# ROWS = 2 build of the top testbench
# a row that survives fails the target, as does a row that cannot run
# three jobs, or one per core on a smaller machine
MUTANT_JOBS ?= $(shell n=$$(nproc); echo $$((n < 3 ? n : 3)))
# the largest process of a job is Verilator, about 0.5 GB for the top level at ROWS = 2, or a
# proof of an equivalent row, under 0.8 GB, so make ci runs one job per core
MUTANT_ARGS ?=
mutants: venv
	nice $(PY) dv/mutants/run.py --work $(abspath $(BUILD))/mutants --jobs $(MUTANT_JOBS) \
	  --env MXU_TOP_ROWS=2 $(MUTANT_ARGS)

# the CI stages are independent, so they run side by side, and each one's wall-clock and
# processor seconds go to build/ci-times.txt
# formal and mutants, which have the longer time budget, run at a lower priority
# the tests stage ends with the coverage report, which fails below the target or on a
# cover point never hit, so that the report overlaps the longer stages
CI_STAGES := lint elab formal tests mutants
CI_LOW_PRIORITY := formal mutants
# one job slot per stage and one per core, which the model builds of all stages share
CI_JOBS := $(shell echo $$(($(NPROC) + $(words $(CI_STAGES)))))
ci: venv
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/ci-times.txt
	@status=0; $(MAKE) -k -j$(CI_JOBS) --output-sync=target MUTANT_JOBS=$(NPROC) \
	  $(addprefix ci-,$(CI_STAGES)) || status=1; \
	  cat $(BUILD)/ci-times.txt; exit $$status

# the coverage run of every test and its report
tests: coverage

ci-%:
	@TIMEFORMAT="$* %0R s wall, %0U s user, %0S s system"; \
	  { time $(if $(filter $*,$(CI_LOW_PRIORITY)),nice -n 10) $(MAKE) --no-print-directory $* 2>&3; } \
	  3>&2 2>>$(BUILD)/ci-times.txt

include syn/flow.mk

clean:
	rm -rf $(BUILD)
