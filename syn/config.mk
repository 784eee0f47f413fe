# ============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# ============================================================================

# TRV_UNIT picks the top module, so each unit gets its own flow folder
TRV_UNIT                   ?= trv_top
export PLATFORM             = asap7
export DESIGN_NAME          = $(TRV_UNIT)
export DESIGN_NICKNAME      = $(TRV_UNIT)

# Sources
export TRV_ROOT            ?= $(abspath $(dir $(DESIGN_CONFIG))/..)
export VERILOG_FILES        = $(shell sed -n 's|^\$${TRV_RTL}|$(TRV_ROOT)/rtl|p' $(TRV_ROOT)/rtl/trv_top.f)
export VERILOG_INCLUDE_DIRS = $(TRV_ROOT)/rtl
export VERILOG_DEFINES      = -DTRV_ASAP7_MACROS
export SDC_FILE             = $(TRV_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE       =
export SYNTH_MEMORY_MAX_BITS = 4096

# trv_top keeps its unit hierarchy, because a flat top does not map in ABC
# within hours
TRV_HIER                   ?= $(if $(filter trv_top,$(TRV_UNIT)),1,0)
export SYNTH_HIERARCHICAL   = $(TRV_HIER)

# Register file macros behind trv_ram_1r1w
export ADDITIONAL_LEFS      = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS      = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO     = 2 2
export GDS_ALLOW_EMPTY      = fake.*

# Corners
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION     = 40
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        = 0.45
