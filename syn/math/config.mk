export PLATFORM           = asap7
export DESIGN_NAME       ?= mxu_combine
export DESIGN_NICKNAME    = math_$(DESIGN_NAME)
export VERILOG_FILES      = $(addprefix $(REPO_ROOT)/,rtl/pkg/mxu_pkg.sv rtl/common/mxu_sr_gen.sv \
  $(shell grep -v '^[-+]' $(REPO_ROOT)/rtl/math/math.f | grep -v mxu_pkg))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl/common
export SDC_FILE           = $(REPO_ROOT)/syn/math/math.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export CORNER             = WC
export ADDER_MAP_FILE    :=
