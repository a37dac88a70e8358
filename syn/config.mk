export PLATFORM            = asap7
export DESIGN_NAME         = vgv_top
export DESIGN_NICKNAME     = vgv_top

export SYNTH_HDL_FRONTEND  = slang
export VERILOG_FILES       = $(addprefix $(VGV_ROOT)/,$(shell grep -v '^\#' $(VGV_ROOT)/rtl/vgv.f))
export SDC_FILE            = $(VGV_ROOT)/syn/constraints.sdc
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 1
export ADDER_MAP_FILE      =

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION    = 45
export PLACE_DENSITY       = 0.55
