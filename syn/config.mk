# VGV_UNIT selects the design: vgv_top for make synth, or one unit for make pnr.
VGV_UNIT                  ?= vgv_top

export PLATFORM            = asap7
export DESIGN_NAME         = $(VGV_UNIT)
export DESIGN_NICKNAME     = $(VGV_UNIT)

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_SLANG_ARGS    = --allow-toplevel-iface-ports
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

# The flow repairs hold at the WC corner, where hold is easiest to meet, and
# left -1.1 ps at BC on vgv_phm. A margin of 20 ps makes the repair cover the
# BC corner, whose hold paths run about 20 ps faster.
export HOLD_SLACK_MARGIN   = 20

# The gate unit has 2,428 pins on about 7,000 cells, so its die is set by the
# pin positions on its edge rather than by its cells.
ifeq ($(VGV_UNIT),vgv_gate)
export CORE_UTILIZATION    = 20
endif

# The telemetry unit has 2,878 pins, which need a die edge of about 276 um.
ifeq ($(VGV_UNIT),vgv_tlm)
export CORE_UTILIZATION    = 30
endif

# The transient engine has 2,222 pins on a small core, so its die is set by a
# perimeter of about 220 um rather than by its cells.
ifeq ($(VGV_UNIT),vgv_atr)
export CORE_UTILIZATION    = 6
endif

# The protection unit has 2,862 pins, which need a die perimeter of about 275 um.
ifeq ($(VGV_UNIT),vgv_prot)
export CORE_UTILIZATION    = 33
endif

# The front end has 3,230 pins, which need a die perimeter of about 310 um.
ifeq ($(VGV_UNIT),vgv_afe)
export CORE_UTILIZATION    = 35
endif

# The reference unit has 2,820 pins, which need a die perimeter of about 271 um.
ifeq ($(VGV_UNIT),vgv_ref)
export CORE_UTILIZATION    = 30
endif
