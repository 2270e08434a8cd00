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
# The lanes and combiners are synthesized once each as well, because the SystemVerilog
# front end gives every instance its own module. Synthesizing the whole engine in one
# run needs more memory than the machine has next to the layouts.
# Their 384 instances would add about 3.4 million cells to the linked netlist, more than
# the timer fits in memory next to the layouts, so they are linked as Liberty timing
# models extracted from their netlists, and their inner paths are timed on one instance.
SYN_MATH_UNITS = mxu_lane mxu_combine
# so are the unpack and pack conversions, which are linked as netlists
SYN_CONV_UNITS = mxu_unpack_conv mxu_pack_conv
SYN_TOP_UNITS = mxu_csr mxu_cmd mxu_dma mxu_spad mxu_unpack mxu_srcrf mxu_seq mxu_math_array \
  mxu_acc mxu_pack
SYN_BUILDS = $(SYN_MATH_UNITS) $(SYN_CONV_UNITS) $(SYN_TOP_UNITS) mxu_top
SYN_NETLISTS = $(foreach unit,$(SYN_TOP_UNITS) $(SYN_CONV_UNITS) mxu_top,$(call orfs_results,$(SYN_WORK),$(unit))/1_2_yosys.v)
SYN_MODEL_DIR = $(SYN_WORK)/models
STA_MODEL_RUN = OPENROAD_EXE=$$(command -v sta) RUN_SCRIPT=$(MXU_SYN_DIR)/timing_model.tcl \
  RUN_LOG_NAME_STEM=mxu_model run
SYN_JOBS ?= 3

# one unit alone: make synth-unit UNIT=mxu_cmd UNIT_PARAMS='ROWS 8'
UNIT ?= mxu_cmd
UNIT_PARAMS ?=
UNIT_WORK = $(abspath $(BUILD))/syn-unit
SPACE := $(subst ,, )
UNIT_BUILD = $(UNIT)$(if $(UNIT_PARAMS),_$(subst $(SPACE),_,$(UNIT_PARAMS)))

.PHONY: synth synth-timing synth-unit synth-unit-path synth-math pnr gls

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
	@rm -f $(SYN_WORK)/summary.txt $(SYN_MODEL_DIR)/*
	@for unit in $(SYN_MATH_UNITS); do \
	  $(ORFS) WORK_HOME=$(SYN_WORK) MXU_UNIT=$$unit MXU_PARAMS= MXU_BUILD=$$unit \
	    MXU_NETLISTS=$(call orfs_results,$(SYN_WORK),$$unit)/1_2_yosys.v \
	    MXU_MODEL_DIR=$(SYN_MODEL_DIR) $(STA_MODEL_RUN) > $(SYN_WORK)/$$unit.model.log 2>&1; \
	  test -f $(SYN_MODEL_DIR)/$$unit.figures || { tail -20 $(SYN_WORK)/$$unit.model.log; exit 1; }; \
	done
	@$(ORFS) WORK_HOME=$(SYN_WORK) MXU_UNIT=mxu_top MXU_PARAMS= MXU_BUILD=mxu_top \
	  MXU_NETLISTS='$(SYN_NETLISTS)' MXU_MODELS='$(SYN_MATH_UNITS)' MXU_MODEL_DIR=$(SYN_MODEL_DIR) \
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
	  MXU_NETLISTS=$(call orfs_results,$(UNIT_WORK),$(UNIT_BUILD))/1_2_yosys.v MXU_MODELS= \
	  MXU_SUMMARY=$(UNIT_WORK)/$(UNIT_BUILD).summary $(STA_RUN) \
	  > $(UNIT_WORK)/$(UNIT_BUILD).timing.log 2>&1
	@grep -q "^report complete" $(UNIT_WORK)/$(UNIT_BUILD).summary 2>/dev/null \
	  || { tail -20 $(UNIT_WORK)/$(UNIT_BUILD).timing.log; exit 1; }
	@cat $(UNIT_WORK)/$(UNIT_BUILD).summary

# the worst setup path at WC from each start point to a set of end points, on the netlist
# of synth-unit: make synth-unit-path UNIT=mxu_cmd UNIT_PARAMS='ROWS 8'
#   PATH_FROM='eng_cmd_ready_i*' PATH_TO='u_pool/free_head_q*/D'
synth-unit-path:
	$(FLOW_CHECK)
	@test -n "$(PATH_FROM)" -a -n "$(PATH_TO)" || { echo "PATH_FROM and PATH_TO must name the points"; exit 1; }
	@test -f $(call orfs_results,$(UNIT_WORK),$(UNIT_BUILD))/1_2_yosys.v \
	  || { echo "no netlist of $(UNIT_BUILD), run synth-unit first"; exit 1; }
	@rm -f $(UNIT_WORK)/$(UNIT_BUILD).path
	@$(ORFS) WORK_HOME=$(UNIT_WORK) MXU_UNIT=$(UNIT) MXU_PARAMS='$(UNIT_PARAMS)' \
	  MXU_BUILD=$(UNIT_BUILD) \
	  MXU_NETLISTS=$(call orfs_results,$(UNIT_WORK),$(UNIT_BUILD))/1_2_yosys.v \
	  MXU_PATH_FROM='$(PATH_FROM)' MXU_PATH_TO='$(PATH_TO)' MXU_SUMMARY=$(UNIT_WORK)/$(UNIT_BUILD).path \
	  OPENROAD_EXE=$$(command -v sta) RUN_SCRIPT=$(MXU_SYN_DIR)/path_report.tcl RUN_LOG_NAME_STEM=mxu_path run \
	  > $(UNIT_WORK)/$(UNIT_BUILD).path.log 2>&1 || { tail -20 $(UNIT_WORK)/$(UNIT_BUILD).path.log; exit 1; }
	@grep -q "^report complete" $(UNIT_WORK)/$(UNIT_BUILD).path 2>/dev/null \
	  || { tail -20 $(UNIT_WORK)/$(UNIT_BUILD).path.log; exit 1; }
	@cat $(UNIT_WORK)/$(UNIT_BUILD).path

# a black box has no size figure for the flow's choice of modules to flatten, so a
# build with black boxes keeps every module
synth-mxu_top: SYN_ARGS = SYNTH_BLACKBOXES='$(SYN_TOP_UNITS)' SYNTH_MINIMUM_KEEP_SIZE=
synth-mxu_math_array: SYN_ARGS = SYNTH_BLACKBOXES='$(SYN_MATH_UNITS)' SYNTH_MINIMUM_KEEP_SIZE=
synth-mxu_unpack: SYN_ARGS = SYNTH_BLACKBOXES=mxu_unpack_conv SYNTH_MINIMUM_KEEP_SIZE=
synth-mxu_pack: SYN_ARGS = SYNTH_BLACKBOXES=mxu_pack_conv SYNTH_MINIMUM_KEEP_SIZE=

synth-mxu_%:
	@echo "synthesizing mxu_$*"
	@$(ORFS) WORK_HOME=$(SYN_WORK) MXU_UNIT=mxu_$* MXU_PARAMS= $(SYN_ARGS) MXU_BUILD=mxu_$* \
	  $(call orfs_results,$(SYN_WORK),mxu_$*)/1_2_yosys.v > $(SYN_WORK)/mxu_$*.log 2>&1 \
	  || { tail -20 $(SYN_WORK)/mxu_$*.log; exit 1; }

synth-math:
	sh $(MXU_SYN_DIR)/math/synth_math.sh $(abspath $(BUILD))/synth-math

# layout builds: name, unit, top parameters, flow settings of the build
define pnr_build
PNR_BUILDS += $(1)
PNR_UNIT.$(1) := $(2)
PNR_PARAMS.$(1) := $(3)
PNR_FLOW.$(1) := $(4)
endef

$(eval $(call pnr_build,mxu_csr_r2,mxu_csr,ROWS 2))
# A pushed command word runs from its input port through one buffer into the write data of
# a pool macro, against the macros' 50 ps hold time. With the flow's 10 ps repair margin the
# routed wires left -8.2 ps at BC on a seed bit, so the hold repair of this build keeps 30 ps.
$(eval $(call pnr_build,mxu_cmd_r2,mxu_cmd,ROWS 2,HOLD_SLACK_MARGIN=30))
$(eval $(call pnr_build,mxu_seq_r2,mxu_seq,ROWS 2))
$(eval $(call pnr_build,mxu_dma,mxu_dma,))
# The accumulator's macro pins sit on one side edge and rows are cut 2 um around a
# macro, so with a 2 um halo the channels had no rows and clock leaf buffers landed across
# the macros. A free ring takes its 3,100 ports, which overflowed the global router beside
# the macros. One of the flow's dummy clock loads could not be legalized. With the
# platform's 25% layer derating, 15 tracks beside one macro column stayed over capacity
# and the incremental route after repair did not finish, so the derating is 15%. The
# clocks keep the platform's layers from M4 up. Routed from M2, the leaf wires made the
# macros' clock about 180 ps later than the registers' at BC after global routing, and
# hold failed at 1,126 macro write data pins by up to 104 ps.
$(eval $(call pnr_build,mxu_acc_r2,mxu_acc,ROWS 2,\
  MACRO_PLACE_HALO='3 2' CORE_MARGIN=5 \
  CTS_ARGS='-sink_clustering_enable -repair_clock_nets -dont_use_dummy_load' \
  FASTROUTE_TCL=$(MXU_SYN_DIR)/fastroute.tcl ROUTING_LAYER_ADJUSTMENT=0.15))
# the packer by parts, each a module taken whole, since mxu_pack only connects them and its
# 64 conversion lanes, which are laid out once as mxu_pack_conv below
# The control has 4,042 ports and the write queue 4,700, more than the edges of their dies
# at 40% utilization have places for two tracks apart (about 3,200 and 4,000), so their
# dies are larger and their pins one track apart. The clock pin is placed apart, because
# with a pin one track from it on each side the control's router left two spacing
# violations against the clock net.
$(eval $(call pnr_build,mxu_pack_ctrl_r2,mxu_pack_ctrl,ROWS 2,\
  CORE_UTILIZATION=30 PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks' \
  PRE_IO_PLACEMENT_TCL=$(MXU_SYN_DIR)/clock_pin.tcl))
$(eval $(call pnr_build,mxu_pack_ring_r2,mxu_pack_ring,ROWS 2))
$(eval $(call pnr_build,mxu_pack_wq,mxu_pack_wq,,\
  CORE_UTILIZATION=30 PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks' \
  PRE_IO_PLACEMENT_TCL=$(MXU_SYN_DIR)/clock_pin.tcl))
$(eval $(call pnr_build,mxu_lane,mxu_lane,))
$(eval $(call pnr_build,mxu_combine,mxu_combine,))
# one conversion lane of the packer, the way the lanes of the math array are laid out
$(eval $(call pnr_build,mxu_pack_conv,mxu_pack_conv,))
# the Dst select of one row of the math array, in a wrapper that gives it the array's row
# type, because the flow cannot set a type parameter
$(eval $(call pnr_build,mxu_fwd_sel_row,mxu_fwd_sel_row,))
# the unpack unit (one write row, two buffered beats) and the operand file (one A tile,
# narrow elements), see doc/physical.rst
# The unpack unit has 3,526 ports. Its 4,166 um2 of cells at the flow's 40% utilization
# give a core 102 um wide, whose edges have room for 4,252 pins two tracks (96 nm) apart,
# so the build keeps the flow's settings.
$(eval $(call pnr_build,mxu_unpack_r2_w1_b2,mxu_unpack,ROWS 2 WR_ROWS 1 BUF_BEATS 2))
# The operand file's 11,108 ports need about 14,000 pin slots one track apart, and the
# edge of a die at 15% utilization gives that.
$(eval $(call pnr_build,mxu_srcrf_r2_a1_e4,mxu_srcrf,ROWS 2 A_TILE_COUNT 1 ELEMENT_W 4,\
  CORE_UTILIZATION=15 PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks'))
# the scratchpad by parts, each a module taken whole, since mxu_spad only connects them
# Two banks are the fewest that mxu_spad allows, and they keep the bank decode, an arbiter
# and request multiplexer per bank and the bank select of every read return, and 256 rows
# are one macro per bank. Every port keeps its full width. The 3,145 ports of
# mxu_spad_access fit the edge of its die at 40% utilization (about 3,900 places two
# tracks apart). The read returns are split into the unpacker slots and the pack and dma
# slots (FIRST_SLOT and SLOTS in the slot order of mxu_spad_pkg). Their 2,358 and 2,620
# ports would fill about 90% of the 2,700 and 2,900 places two tracks apart, so their pins
# are one track apart.
# The bank registers drive the macros' write data with about 57 ps of delay at BC against
# the macros' 50 ps hold time, and with the flow's 10 ps repair margin the routed wires left
# -2.6 ps, so the hold repair of this build keeps 30 ps.
$(eval $(call pnr_build,mxu_spad_access_b2_d256,mxu_spad_access,BANKS 2 ROWS_PER_BANK 256,\
  HOLD_SLACK_MARGIN=30))
$(eval $(call pnr_build,mxu_spad_return_b2_unpack,mxu_spad_return,BANKS 2 FIRST_SLOT 0 SLOTS 16,\
  PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks'))
$(eval $(call pnr_build,mxu_spad_return_b2_write,mxu_spad_return,BANKS 2 FIRST_SLOT 16 SLOTS 18,\
  PLACE_PINS_ARGS='-min_distance 1 -min_distance_in_tracks'))

# every build runs even after one fails, and the failed builds are named at the end
pnr:
	@mkdir -p $(PNR_WORK); failed=; \
	for build in $(PNR_BUILDS); do \
	  $(MAKE) --no-print-directory -f $(MXU_SYN_DIR)/flow.mk BUILD=$(abspath $(BUILD)) \
	    NUM_CORES=$(NUM_CORES) pnr-$$build || failed="$$failed $$build"; \
	done; \
	cat $(foreach build,$(PNR_BUILDS),$(PNR_WORK)/$(build).summary) 2>/dev/null; \
	test -z "$$failed" || { echo "failed layouts:$$failed"; exit 1; }

pnr-%:
	$(FLOW_CHECK)
	@mkdir -p $(PNR_WORK); rm -f $(PNR_WORK)/$*.summary
	@echo "layout of $* ($(PNR_UNIT.$*) $(PNR_PARAMS.$*)) $(PNR_FLOW.$*)"
	@test -n "$(PNR_UNIT.$*)" || { echo "no layout build named $*"; exit 1; }
	@$(ORFS) WORK_HOME=$(PNR_WORK) MXU_UNIT=$(PNR_UNIT.$*) MXU_PARAMS='$(PNR_PARAMS.$*)' \
	  $(PNR_FLOW.$*) MXU_BUILD=$* finish > $(PNR_WORK)/$*.log 2>&1 || { tail -20 $(PNR_WORK)/$*.log; exit 1; }
	@$(ORFS) WORK_HOME=$(PNR_WORK) MXU_UNIT=$(PNR_UNIT.$*) MXU_PARAMS='$(PNR_PARAMS.$*)' \
	  $(PNR_FLOW.$*) MXU_BUILD=$* MXU_SUMMARY=$(PNR_WORK)/$*.summary RUN_SCRIPT=$(MXU_SYN_DIR)/pnr_report.tcl \
	  RUN_LOG_NAME_STEM=mxu_signoff run > $(PNR_WORK)/$*.signoff.log 2>&1 \
	  || { tail -20 $(PNR_WORK)/$*.signoff.log; exit 1; }
	@grep -q "result pass" $(PNR_WORK)/$*.summary

# gate-level checks: every laid-out unit leaves reset with its control outputs known
# (port/N checks the valid flag, the top bit, of each of N elements, and input=value holds
# an input at that value instead of zero), and the netlist of each unit of mxu_top at two
# rows runs one GEMM in place of its RTL
GLS_OUTPUTS.mxu_csr := pready_o pslverr_o run_o push_valid_o sem_req_valid_o irq_o \
  queues_empty_i=1 axi_idle_i=1 pool_free_i=64 queue_room_i=0x3060c1830 sem_max_i=0xffffffff
GLS_OUTPUTS.mxu_cmd := push_ack_o push_refused_o sem_ack_o sem_refused_o queues_empty_o \
  pool_free_o queue_count_o eng_cmd_valid_o eng_cmd_start_o eng_sem_wait_o eng_done_ready_o done_valid_o
GLS_OUTPUTS.mxu_seq := cmd_ready_o done_valid_o busy_o srf_rd_en_o srf_release_o issue_o/1 perf_o
GLS_OUTPUTS.mxu_dma := cmd_ready_o done_valid_o busy_o spad_valid_o spad_we_o axi_awvalid_o \
  axi_wvalid_o axi_bready_o axi_arvalid_o axi_rready_o err_o/1 axi_idle_o
GLS_OUTPUTS.mxu_acc := pack_rd_gnt_o pack_rvalid_o
GLS_OUTPUTS.mxu_unpack := cmd_ready_o done_valid_o busy_o spad_valid_o srf_wr_o/2 srf_step_done_o evt_o
GLS_OUTPUTS.mxu_pack_ctrl := cmd_ready_o done_valid_o busy_o acc_rd_o/1 lane_valid_o stage_valid_o
GLS_OUTPUTS.mxu_pack_ring := land_ptr_o
GLS_OUTPUTS.mxu_pack_wq := pipe_en_o last_done_o sat_o spad_valid_o spad_we_o
GLS_OUTPUTS.mxu_lane := valid_o
GLS_OUTPUTS.mxu_combine := valid_o
GLS_OUTPUTS.mxu_pack_conv := sat_o
GLS_OUTPUTS.mxu_fwd_sel_row := ram_rd_o self_o dist_o
GLS_OUTPUTS.mxu_srcrf := a_free_o b_free_o rd_ready_o
# mxu_spad_access keeps its state only in the arbiters' pointers, so slots 0 and 8 (the first
# of each unpacker) are held valid on bank 0, where the grant follows the pointer.
GLS_OUTPUTS.mxu_spad_access := slot_valid_i=0x101 slot_gnt_o conflict_o
GLS_OUTPUTS.mxu_spad_return := rvalid_o

# a unit with a register file then reads every register over APB, on the synthesized
# netlist and on the front end's netlist after proc, in which a bit that the front end left
# undefined is still X (the inputs above hold the command unit's reset state)
GLS_REGISTERS.mxu_csr := $(MXU_SYN_DIR)/gls/csr_registers.txt

GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_PYTHON ?= $(abspath $(BUILD))/venv/bin/python

.PHONY: gls-units
gls:
	@status=0; \
	for build in $(PNR_BUILDS); do \
	  $(MAKE) --no-print-directory -f $(MXU_SYN_DIR)/flow.mk BUILD=$(abspath $(BUILD)) \
	    gls-$$build || status=1; \
	done; \
	$(MAKE) --no-print-directory -f $(MXU_SYN_DIR)/flow.mk BUILD=$(abspath $(BUILD)) gls-units || status=1; \
	exit $$status

# the synthesized netlist of a layout build, shared with its layout
gls-synth-%:
	$(FLOW_CHECK)
	@test -n "$(PNR_UNIT.$*)" || { echo "no layout build named $*"; exit 1; }
	@mkdir -p $(GLS_WORK) $(PNR_WORK)
	@$(ORFS) WORK_HOME=$(PNR_WORK) MXU_UNIT=$(PNR_UNIT.$*) MXU_PARAMS='$(PNR_PARAMS.$*)' MXU_BUILD=$* \
	  $(call orfs_results,$(PNR_WORK),$*)/1_2_yosys.v > $(GLS_WORK)/$*.synth.log 2>&1 \
	  || { tail -20 $(GLS_WORK)/$*.synth.log; exit 1; }

gls_registers = $(GLS_REGISTERS.$(PNR_UNIT.$(1)))

gls-%:
	@$(MAKE) --no-print-directory -f $(MXU_SYN_DIR)/flow.mk BUILD=$(abspath $(BUILD)) gls-synth-$*
	python3 $(MXU_SYN_DIR)/gls/reset_tb.py $(call orfs_results,$(PNR_WORK),$*)/1_2_yosys.v \
	  $(PNR_UNIT.$*) $(if $(call gls_registers,$*),--registers=$(call gls_registers,$*)) \
	  $(GLS_OUTPUTS.$(PNR_UNIT.$*)) > $(GLS_WORK)/$*_tb.sv
	iverilog -g2012 -gno-specify -o $(GLS_WORK)/$*.vvp -s $(PNR_UNIT.$*)_gls_tb $(GLS_WORK)/$*_tb.sv \
	  $(call orfs_results,$(PNR_WORK),$*)/1_2_yosys.v $(MXU_SYN_DIR)/macros/*.sv $(GLS_CELLS) \
	  > $(GLS_WORK)/$*.iverilog.log 2>&1 || { tail -20 $(GLS_WORK)/$*.iverilog.log; exit 1; }
	vvp -n $(GLS_WORK)/$*.vvp > $(GLS_WORK)/$*.gls.log 2>&1; tail -3 $(GLS_WORK)/$*.gls.log
	@grep -q "^PASS" $(GLS_WORK)/$*.gls.log
	$(if $(call gls_registers,$*),@$(MAKE) --no-print-directory -f $(MXU_SYN_DIR)/flow.mk \
	  BUILD=$(abspath $(BUILD)) gls-frontend-$*)

# the same testbench on the front end's netlist, with $bwmux cells, which Icarus lacks, in gates
gls-frontend-%:
	yosys -q -p "read_rtlil $(call orfs_results,$(PNR_WORK),$*)/1_1_yosys_canonicalize.rtlil; \
	  proc; flatten; opt_clean; techmap t:\$$bwmux; write_verilog -noattr $(GLS_WORK)/$*_frontend.v" \
	  > $(GLS_WORK)/$*.frontend.log 2>&1 || { tail -20 $(GLS_WORK)/$*.frontend.log; exit 1; }
	iverilog -g2012 -o $(GLS_WORK)/$*_frontend.vvp -s $(PNR_UNIT.$*)_gls_tb $(GLS_WORK)/$*_tb.sv \
	  $(GLS_WORK)/$*_frontend.v $(MXU_SYN_DIR)/macros/*.sv \
	  > $(GLS_WORK)/$*.frontend.iverilog.log 2>&1 || { tail -20 $(GLS_WORK)/$*.frontend.iverilog.log; exit 1; }
	vvp -n $(GLS_WORK)/$*_frontend.vvp > $(GLS_WORK)/$*.frontend.gls.log 2>&1; \
	  tail -3 $(GLS_WORK)/$*.frontend.gls.log
	@grep -q "^PASS" $(GLS_WORK)/$*.frontend.gls.log

# netlists of the gate-level units that no layout build gives at the sizes of mxu_top at two
# rows: name, unit, top parameters, black boxes
# A module repeated inside a unit is a black box there and synthesized once on its own,
# because the front end gives every instance its own module.
define gls_part
GLS_PARTS += $(1)
GLS_UNIT.$(1) := $(2)
GLS_PARAMS.$(1) := $(3)
GLS_BLACKBOXES.$(1) := $(4)
endef

$(eval $(call gls_part,mxu_math_array_r2,mxu_math_array,ROWS 2,$(SYN_MATH_UNITS)))
$(eval $(call gls_part,mxu_unpack_r2_bb,mxu_unpack,ROWS 2,mxu_unpack_conv))
$(eval $(call gls_part,mxu_unpack_conv,mxu_unpack_conv,,))
$(eval $(call gls_part,mxu_pack_conv,mxu_pack_conv,,))
$(eval $(call gls_part,mxu_srcrf_r2_bb,mxu_srcrf,ROWS 2,mxu_srcrf_bank))
$(eval $(call gls_part,mxu_srcrf_bank_r2,mxu_srcrf_bank,ROWS 2,))
$(eval $(call gls_part,mxu_spad_bb,mxu_spad,,mxu_spad_bank mxu_spad_read_return))
$(eval $(call gls_part,mxu_spad_bank,mxu_spad_bank,,))
$(eval $(call gls_part,mxu_spad_read_return,mxu_spad_read_return,,))

gls-part-%:
	$(FLOW_CHECK)
	@test -n "$(GLS_UNIT.$*)" || { echo "no gate-level part named $*"; exit 1; }
	@mkdir -p $(GLS_WORK)
	@echo "synthesizing $*"
	@$(ORFS) WORK_HOME=$(GLS_WORK) MXU_UNIT=$(GLS_UNIT.$*) MXU_PARAMS='$(GLS_PARAMS.$*)' MXU_BUILD=$* \
	  $(if $(GLS_BLACKBOXES.$*),SYNTH_BLACKBOXES='$(GLS_BLACKBOXES.$*)' SYNTH_MINIMUM_KEEP_SIZE=) \
	  $(call orfs_results,$(GLS_WORK),$*)/1_2_yosys.v > $(GLS_WORK)/$*.synth.log 2>&1 \
	  || { tail -20 $(GLS_WORK)/$*.synth.log; exit 1; }

# a netlist comes from the layout build of its name, or else from the part
gls_netlist = $(call orfs_results,$(if $(PNR_UNIT.$(1)),$(PNR_WORK),$(GLS_WORK)),$(1))/1_2_yosys.v
gls_module = $(if $(PNR_UNIT.$(1)),$(PNR_UNIT.$(1)),$(GLS_UNIT.$(1)))
gls_params = $(if $(PNR_UNIT.$(1)),$(PNR_PARAMS.$(1)),$(GLS_PARAMS.$(1)))

gls-netlist-%:
	@$(MAKE) --no-print-directory -f $(MXU_SYN_DIR)/flow.mk BUILD=$(abspath $(BUILD)) \
	  $(if $(PNR_UNIT.$*),gls-synth-$*,gls-part-$*)

# gate-level units: name, netlists
define gls_unit
GLS_UNITS += $(1)
GLS_BUILDS.$(1) := $(2)
endef

$(eval $(call gls_unit,csr,mxu_csr_r2))
$(eval $(call gls_unit,cmd,mxu_cmd_r2))
$(eval $(call gls_unit,dma,mxu_dma))
$(eval $(call gls_unit,spad,mxu_spad_bb mxu_spad_bank mxu_spad_read_return))
$(eval $(call gls_unit,unpack,mxu_unpack_r2_bb mxu_unpack_conv))
$(eval $(call gls_unit,srcrf,mxu_srcrf_r2_bb mxu_srcrf_bank_r2))
$(eval $(call gls_unit,seq,mxu_seq_r2))
$(eval $(call gls_unit,math_array,mxu_math_array_r2))
$(eval $(call gls_unit,lanes,mxu_lane mxu_combine))
$(eval $(call gls_unit,acc,mxu_acc_r2))
$(eval $(call gls_unit,pack,mxu_pack_ctrl_r2 mxu_pack_ring_r2 mxu_pack_wq mxu_pack_conv))

# a run that has not finished by then, or that needs more memory (KB), fails, and the
# operand file's netlist alone takes about 23 minutes to build
GLS_UNIT_TIMEOUT ?= 2400
GLS_UNIT_MEMORY ?= 6000000
GLS_BUILD_JOBS ?= 2

gls-units:
	@status=0; \
	for unit in $(GLS_UNITS); do \
	  $(MAKE) --no-print-directory -f $(MXU_SYN_DIR)/flow.mk BUILD=$(abspath $(BUILD)) \
	    gls-unit-$$unit || { echo "FAIL gate-level unit $$unit"; status=1; }; \
	done; \
	exit $$status

# the netlists replace the RTL of their modules in the top-level testbench at two rows
gls-unit-%:
	@test -n "$(GLS_BUILDS.$*)" || { echo "no gate-level unit named $*"; exit 1; }
	@mkdir -p $(GLS_WORK)
	@for build in $(GLS_BUILDS.$*); do \
	  $(MAKE) --no-print-directory -f $(MXU_SYN_DIR)/flow.mk BUILD=$(abspath $(BUILD)) \
	    gls-netlist-$$build || exit 1; \
	done
	python3 $(MXU_SYN_DIR)/gls/param_check.py --rows 2 \
	  $(foreach build,$(GLS_BUILDS.$*),--netlist $(call gls_netlist,$(build))) \
	  $(foreach build,$(GLS_BUILDS.$*),'$(call gls_module,$(build)):$(call gls_params,$(build))')
	ulimit -v $(GLS_UNIT_MEMORY); MXU_BUILD_DIR=$(abspath $(BUILD)) MXU_BUILD_JOBS=$(GLS_BUILD_JOBS) MXU_GLS_UNIT=$* \
	  MXU_GLS_NETLISTS='$(foreach build,$(GLS_BUILDS.$*),$(call gls_netlist,$(build)))' \
	  timeout -k 30 $(GLS_UNIT_TIMEOUT) $(GLS_PYTHON) -m pytest -q -s -p no:cacheprovider \
	  $(MXU_SYN_DIR)/gls/test_gls_top.py \
	  || { status=$$?; test $$status -ne 124 || echo "gate-level unit $* stopped after $(GLS_UNIT_TIMEOUT) s"; \
	    exit $$status; }
