# OpenROAD flow targets of the block: synth, synth-math, pnr, pnr-<build> and gls.
# Works included from the top Makefile or alone (make -f syn/flow.mk pnr).
MXU_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
MXU_REPO_DIR := $(abspath $(MXU_SYN_DIR)/..)
BUILD ?= build
NUM_CORES ?= 4
# FLOW_HOME must name the OpenROAD flow scripts' flow folder
FLOW_CHECK = @test -d "$(FLOW_HOME)/platforms/asap7" \
  || { echo "FLOW_HOME does not name the OpenROAD flow folder"; exit 1; }

SYN_WORK = $(abspath $(BUILD))/syn
PNR_WORK = $(abspath $(BUILD))/pnr
GLS_WORK = $(abspath $(BUILD))/gls
ORFS = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(MXU_SYN_DIR)/config.mk NUM_CORES=$(NUM_CORES)
# the synthesis report runs in OpenSTA through the flow's run target
STA_RUN = OPENROAD_EXE=$$(command -v sta) RUN_SCRIPT=$(MXU_SYN_DIR)/synth_report.tcl \
  RUN_LOG_NAME_STEM=mxu_timing run
orfs_results = $(1)/results/asap7/$(2)/base

# full engine: each unit of mxu_top is synthesized once, alone, with the parameters
# mxu_top gives it at ROWS = 8 (its defaults), and the netlists are linked for timing.
# The lanes and combiners are synthesized once each as well and linked into the math
# array, because the SystemVerilog front end gives every instance its own module.
# Synthesizing the whole engine in one run needs more memory than the machine has
# next to the layouts.
SYN_MATH_UNITS = mxu_lane mxu_combine
SYN_TOP_UNITS = mxu_csr mxu_cmd mxu_dma mxu_spad mxu_unpack mxu_srcrf mxu_seq mxu_math_array \
  mxu_acc mxu_pack
SYN_BUILDS = $(SYN_MATH_UNITS) $(SYN_TOP_UNITS) mxu_top
SYN_NETLISTS = $(foreach unit,$(SYN_BUILDS),$(call orfs_results,$(SYN_WORK),$(unit))/1_2_yosys.v)
SYN_JOBS ?= 3

# one unit alone: make synth-unit UNIT=mxu_cmd UNIT_PARAMS='ROWS 8'
UNIT ?= mxu_cmd
UNIT_PARAMS ?=
UNIT_WORK = $(abspath $(BUILD))/syn-unit
SPACE := $(subst ,, )
UNIT_BUILD = $(UNIT)$(if $(UNIT_PARAMS),_$(subst $(SPACE),_,$(UNIT_PARAMS)))

.PHONY: synth synth-timing synth-unit synth-math pnr gls

synth:
	$(FLOW_CHECK)
	@mkdir -p $(SYN_WORK)
	@$(MAKE) --no-print-directory -f $(MXU_SYN_DIR)/flow.mk -j$(SYN_JOBS) BUILD=$(abspath $(BUILD)) \
	  $(addprefix synth-,$(SYN_BUILDS))
	@$(MAKE) --no-print-directory -f $(MXU_SYN_DIR)/flow.mk BUILD=$(abspath $(BUILD)) synth-timing

# the report ends with a fixed line, and a summary without it fails the target
synth-timing:
	$(FLOW_CHECK)
	@echo "timing the engine"
	@mkdir -p $(SYN_WORK)
	@rm -f $(SYN_WORK)/summary.txt
	@$(ORFS) WORK_HOME=$(SYN_WORK) MXU_UNIT=mxu_top MXU_PARAMS= MXU_BUILD=mxu_top \
	  MXU_NETLISTS='$(SYN_NETLISTS)' MXU_REPEATED='$(SYN_MATH_UNITS)' \
	  MXU_SUMMARY=$(SYN_WORK)/summary.txt $(STA_RUN) > $(SYN_WORK)/timing.log 2>&1
	@grep -q "^report complete" $(SYN_WORK)/summary.txt 2>/dev/null \
	  || { tail -20 $(SYN_WORK)/timing.log; exit 1; }
	@cat $(SYN_WORK)/summary.txt

synth-unit:
	$(FLOW_CHECK)
	@mkdir -p $(UNIT_WORK)
	@echo "synthesizing $(UNIT) $(UNIT_PARAMS)"
	@rm -f $(UNIT_WORK)/$(UNIT_BUILD).summary
	@$(ORFS) WORK_HOME=$(UNIT_WORK) MXU_UNIT=$(UNIT) MXU_PARAMS='$(UNIT_PARAMS)' \
	  MXU_BUILD=$(UNIT_BUILD) $(call orfs_results,$(UNIT_WORK),$(UNIT_BUILD))/1_2_yosys.v \
	  > $(UNIT_WORK)/$(UNIT_BUILD).log 2>&1 || { tail -20 $(UNIT_WORK)/$(UNIT_BUILD).log; exit 1; }
	@$(ORFS) WORK_HOME=$(UNIT_WORK) MXU_UNIT=$(UNIT) MXU_PARAMS='$(UNIT_PARAMS)' \
	  MXU_BUILD=$(UNIT_BUILD) \
	  MXU_NETLISTS=$(call orfs_results,$(UNIT_WORK),$(UNIT_BUILD))/1_2_yosys.v MXU_REPEATED= \
	  MXU_SUMMARY=$(UNIT_WORK)/$(UNIT_BUILD).summary $(STA_RUN) \
	  > $(UNIT_WORK)/$(UNIT_BUILD).timing.log 2>&1
	@grep -q "^report complete" $(UNIT_WORK)/$(UNIT_BUILD).summary 2>/dev/null \
	  || { tail -20 $(UNIT_WORK)/$(UNIT_BUILD).timing.log; exit 1; }
	@cat $(UNIT_WORK)/$(UNIT_BUILD).summary

# a black box has no size figure for the flow's choice of modules to flatten, so a
# build with black boxes keeps every module
synth-mxu_top: SYN_ARGS = SYNTH_BLACKBOXES='$(SYN_TOP_UNITS)' SYNTH_MINIMUM_KEEP_SIZE=
synth-mxu_math_array: SYN_ARGS = SYNTH_BLACKBOXES='$(SYN_MATH_UNITS)' SYNTH_MINIMUM_KEEP_SIZE=

synth-mxu_%:
	@echo "synthesizing mxu_$*"
	@$(ORFS) WORK_HOME=$(SYN_WORK) MXU_UNIT=mxu_$* MXU_PARAMS= $(SYN_ARGS) MXU_BUILD=mxu_$* \
	  $(call orfs_results,$(SYN_WORK),mxu_$*)/1_2_yosys.v > $(SYN_WORK)/mxu_$*.log 2>&1 \
	  || { tail -20 $(SYN_WORK)/mxu_$*.log; exit 1; }

synth-math:
	sh $(MXU_SYN_DIR)/math/synth_math.sh $(abspath $(BUILD))/synth-math

# layout builds: name, unit, top parameters
define pnr_build
PNR_BUILDS += $(1)
PNR_UNIT.$(1) := $(2)
PNR_PARAMS.$(1) := $(3)
endef

$(eval $(call pnr_build,mxu_csr_r2,mxu_csr,ROWS 2))
$(eval $(call pnr_build,mxu_cmd_r2,mxu_cmd,ROWS 2))
$(eval $(call pnr_build,mxu_seq_r2,mxu_seq,ROWS 2))
$(eval $(call pnr_build,mxu_dma,mxu_dma,))
$(eval $(call pnr_build,mxu_acc_r2,mxu_acc,ROWS 2))
$(eval $(call pnr_build,mxu_unpack_r2,mxu_unpack,ROWS 2))
$(eval $(call pnr_build,mxu_pack_r2,mxu_pack,ROWS 2))
$(eval $(call pnr_build,mxu_lane,mxu_lane,))
$(eval $(call pnr_build,mxu_combine,mxu_combine,))

pnr:
	@mkdir -p $(PNR_WORK); status=0; \
	for build in $(PNR_BUILDS); do \
	  $(MAKE) --no-print-directory -f $(MXU_SYN_DIR)/flow.mk BUILD=$(abspath $(BUILD)) \
	    NUM_CORES=$(NUM_CORES) pnr-$$build || status=1; \
	done; \
	cat $(foreach build,$(PNR_BUILDS),$(PNR_WORK)/$(build).summary) 2>/dev/null; \
	exit $$status

pnr-%:
	$(FLOW_CHECK)
	@mkdir -p $(PNR_WORK); rm -f $(PNR_WORK)/$*.summary
	@echo "layout of $* ($(PNR_UNIT.$*) $(PNR_PARAMS.$*))"
	@test -n "$(PNR_UNIT.$*)" || { echo "no layout build named $*"; exit 1; }
	@$(ORFS) WORK_HOME=$(PNR_WORK) MXU_UNIT=$(PNR_UNIT.$*) MXU_PARAMS='$(PNR_PARAMS.$*)' \
	  MXU_BUILD=$* finish > $(PNR_WORK)/$*.log 2>&1 || { tail -20 $(PNR_WORK)/$*.log; exit 1; }
	@$(ORFS) WORK_HOME=$(PNR_WORK) MXU_UNIT=$(PNR_UNIT.$*) MXU_PARAMS='$(PNR_PARAMS.$*)' \
	  MXU_BUILD=$* MXU_SUMMARY=$(PNR_WORK)/$*.summary RUN_SCRIPT=$(MXU_SYN_DIR)/pnr_report.tcl \
	  RUN_LOG_NAME_STEM=mxu_signoff run > $(PNR_WORK)/$*.signoff.log 2>&1 \
	  || { tail -20 $(PNR_WORK)/$*.signoff.log; exit 1; }
	@grep -q "result pass" $(PNR_WORK)/$*.summary

# gate-level reset check of the synthesized command unit
GLS_BUILD = mxu_cmd_r2
GLS_NETLIST = $(call orfs_results,$(PNR_WORK),$(GLS_BUILD))/1_2_yosys.v
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gls:
	$(FLOW_CHECK)
	@mkdir -p $(GLS_WORK) $(PNR_WORK)
	@$(ORFS) WORK_HOME=$(PNR_WORK) MXU_UNIT=$(PNR_UNIT.$(GLS_BUILD)) \
	  MXU_PARAMS='$(PNR_PARAMS.$(GLS_BUILD))' MXU_BUILD=$(GLS_BUILD) $(GLS_NETLIST) \
	  > $(GLS_WORK)/synth.log 2>&1 || { tail -20 $(GLS_WORK)/synth.log; exit 1; }
	iverilog -g2012 -gno-specify -o $(GLS_WORK)/mxu_cmd_gls.vvp -s mxu_cmd_gls_tb \
	  $(MXU_REPO_DIR)/rtl/pkg/mxu_pkg.sv $(MXU_SYN_DIR)/gls/mxu_cmd_gls_tb.sv \
	  $(GLS_NETLIST) $(MXU_SYN_DIR)/macros/*.sv $(GLS_CELLS)
	vvp -n $(GLS_WORK)/mxu_cmd_gls.vvp | tee $(GLS_WORK)/mxu_cmd_gls.log
	@grep -q "^PASS" $(GLS_WORK)/mxu_cmd_gls.log
