# ============================================================================
# parent.mk : macros of a parent run
# ============================================================================

# Macro views
# Each macro run leaves its abstract and its timing models in its own results
# folder, with the macro named after the run (<run>_macro).
TRV_MACRO_VIEWS             = $(foreach run,$(TRV_RUN_MACROS),$(WORK_HOME)/results/asap7/$(run)/base/macro)
TRV_MACRO_WC_LIBS           = $(addsuffix _WC.lib,$(TRV_MACRO_VIEWS))
TRV_MACRO_BC_LIBS           = $(addsuffix _BC.lib,$(TRV_MACRO_VIEWS))
export ADDITIONAL_LEFS     += $(addsuffix .lef,$(TRV_MACRO_VIEWS))

# Instances bound to their macros in synthesis
export TRV_RUN_MACROS
export SYNTH_BLACKBOXES     = $(sort $(foreach run,$(TRV_RUN_MACROS),\
                                $(shell awk '$$1 == "$(run)" { print $$2 }' $(TRV_ROOT)/syn/pnr_runs.txt)))
export SYNTH_CANONICALIZE_TCL = $(TRV_ROOT)/syn/macro_cells.tcl

# The merged layout keeps the macros as empty cells, as the flow's own
# hierarchical designs do, because only their abstracts are read.
export GDS_ALLOW_EMPTY      = fake.*|$(subst $(SPACE),|,$(strip $(TRV_RUN_MACROS:%=%_macro)))
SPACE                      := $(subst ,, )

# Floorplan
# Every macro has pins on all four edges, a few per micrometre, and the wires
# from its M4 pins leave it on M4 to M7 beside it. With a 2 um halo at 40 %
# utilization the parent's global placement did not reach its routability
# target, so the halo is 10 um, and the die is made larger to fit it.
export MACRO_PLACE_HALO     = 10 10
export CORE_UTILIZATION     = $(or $(patsubst $(TRV_RUN):%,%,$(filter $(TRV_RUN):%,$(TRV_PARENT_BOUND))),30)

# The macro placer put the two write masters of trv_dmaw in one column
# against the west edge, and global routing overflowed over the macros and
# beside them, where only M6 and M7 or a 12 um strip were left for the wires
# of their shared pb_rd_data pins. They are placed side by side instead, on
# a die large enough for a 70 um channel between them and 35 um beside them.
TRV_PARENT_BOUND            = trv_dmaw:21
export MACRO_PLACEMENT_TCL  = $(if $(filter trv_dmaw,$(TRV_RUN)),$(TRV_ROOT)/syn/dmaw_macros.tcl)

# Power grid with M6 straps over the macros
export PDN_TCL              = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
