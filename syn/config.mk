# ============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# ============================================================================

# TRV_RUN names the run and its flow folder. A receive unit is run once per
# port, because PORT_ID changes its decode logic. A run listed in the layout
# run table takes its module, parameters and defines from its row.
TRV_RUN                    ?= trv_top
TRV_ROOT                   ?= $(abspath $(dir $(DESIGN_CONFIG))/..)
TRV_RUN_ROW                := $(shell awk '$$1 == "$(TRV_RUN)"' $(TRV_ROOT)/syn/pnr_runs.txt)
TRV_RUN_PARAMS              = $(subst =, ,$(subst $(COMMA), ,$(filter-out -,$(word 3,$(TRV_RUN_ROW)))))
TRV_RUN_DEFINES             = $(addprefix -D,$(subst $(COMMA), ,$(filter-out -,$(word 4,$(TRV_RUN_ROW)))))
TRV_PORT                    = $(patsubst trv_tlrx_port%,%,$(filter trv_tlrx_port%,$(TRV_RUN)))
TRV_UNIT                    = $(if $(TRV_RUN_ROW),$(word 2,$(TRV_RUN_ROW)),$(if $(TRV_PORT),trv_tlrx,$(TRV_RUN)))
COMMA                      := ,
export PLATFORM             = asap7
export DESIGN_NAME          = $(TRV_UNIT)
export DESIGN_NICKNAME      = $(TRV_RUN)
export VERILOG_TOP_PARAMS   = $(if $(TRV_RUN_ROW),$(TRV_RUN_PARAMS),$(if $(TRV_PORT),PORT_ID $(TRV_PORT)))

# Sources
export TRV_ROOT
export VERILOG_FILES        = $(shell sed -n 's|^\$${TRV_RTL}|$(TRV_ROOT)/rtl|p' $(TRV_ROOT)/rtl/trv_top.f)
export VERILOG_INCLUDE_DIRS = $(TRV_ROOT)/rtl
export VERILOG_DEFINES      = -DTRV_ASAP7_MACROS $(TRV_RUN_DEFINES)
export SDC_FILE             = $(TRV_ROOT)/syn/constraint.sdc
# Parasitics, and the analysis type that the written constraints lose
export LAYER_PARASITICS_FILE = $(TRV_ROOT)/syn/layout_rc.tcl
# Buffer limit and repeated calls of the timing repair
export PRE_CTS_TCL          = $(TRV_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(TRV_ROOT)/syn/hold_repair.tcl
# The last hold repair is that of global routing, so the repair aims 40 ps
# above zero for the parasitics extracted after detailed routing. These
# took up to about 42 ps off the worst hold slack of a run.
export HOLD_SLACK_MARGIN    = 40

# Cells
# The platform leaves out every cell of the thin xp sizes. The hold
# buffers HB1xp67 to HB4xp67 are among them, and HB4xp67 gives the hold
# repair about three times the delay of a BUFx2 at the fast corner and a
# light load, for 1.4 times its area, so that a port held against the port
# clock takes a third of the buffers. Every other cell that the platform
# leaves out stays out. The platform's configuration, read after this
# file, sets the list without override, so this setting takes it.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp2_ASAP7* *xp25_ASAP7* *xp33_ASAP7* *xp5_ASAP7* *xp75_ASAP7* \
                                 INVxp67_ASAP7* NAND2xp67_ASAP7* NOR2xp67_ASAP7* AOI31xp67_ASAP7* OAI31xp67_ASAP7* \
                                 SDF* ICG*
# Port buffers stay BUFx2, which the flow's port buffering would otherwise
# give up for a hold buffer
export BUFFER_PORTS_ARGS    = -buffer_cell BUFx2_ASAP7_75t_R

# Synthesis
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE       =
export SYNTH_MEMORY_MAX_BITS = 4096

# A unit keeps its sub-modules, so that area is reported per sub-module.
# trv_top is synthesized with its units as black boxes, and the unit netlists
# are linked under it for timing.
TRV_BLOCK_UNITS             = trv_tlrx trv_ord trv_dmaw trv_dmar trv_obreq trv_fc trv_ctn trv_regs
export SYNTH_HIERARCHICAL   = $(if $(filter trv_top,$(TRV_UNIT)),0,1)
export SYNTH_BLACKBOXES     = $(if $(filter trv_top,$(TRV_UNIT)),$(TRV_BLOCK_UNITS))

# Register file macros behind trv_ram_1r1w
TRV_RAM_LIBS                = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export ADDITIONAL_LEFS      = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS      = $(TRV_RAM_LIBS) $(TRV_MACRO_WC_LIBS)
export MACRO_PLACE_HALO     = 2 2
export GDS_ALLOW_EMPTY      = fake.*

# Corners
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(TRV_RAM_LIBS) $(TRV_MACRO_WC_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(TRV_RAM_LIBS) $(TRV_MACRO_BC_LIBS)

# Hierarchical runs
# A parent run names the runs that it takes as macros in the last column of
# its row. A macro run keeps M6 and M7 free for the parent's wiring and
# power straps, as in the flow's own hierarchical designs, and its power grid
# ends in M5 stripes that the parent's M6 straps connect to. Synthesis of
# the block (TRV_BLOCK_SYNTH) builds every unit whole, parents included.
TRV_RUN_MACROS              = $(if $(TRV_BLOCK_SYNTH),,$(subst $(COMMA), ,$(filter-out -,$(word 6,$(TRV_RUN_ROW)))))
TRV_MACRO_RUNS             := $(shell awk '!/^\#/ && NF == 6 && $$6 != "-" { gsub(",", " ", $$6); print $$6 }' \
                                $(TRV_ROOT)/syn/pnr_runs.txt)
ifneq ($(filter $(TRV_RUN),$(TRV_MACRO_RUNS)),)
export PDN_TCL              = $(TRV_ROOT)/syn/pdn_macro.tcl
export MAX_ROUTING_LAYER    = M5
endif

# Floorplan
export CORE_UTILIZATION     = $(or $(patsubst $(TRV_RUN):%,%,$(filter $(TRV_RUN):%,$(TRV_PIN_BOUND) $(TRV_HOLD_BOUND) $(TRV_ROUTE_BOUND))),40)
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        = 0.45

# Runs with many port bits for their cells get a lower utilization, and so
# a larger die. The pin placer has about ten slots a micrometre of die edge
# on M4 and M5, and each of these runs needs a quarter more slots than port
# bits, which 40 % utilization does not give.
#
# The receive unit has slots enough at 40 %, but the wires from its 512-bit
# data input pins and the buffers behind them overflow the global router
# next to that edge, so it is placed at 30 %. The write master overflowed
# M2 and M4 in the same way at 30 %, next to the edge of its wr_desc pins,
# where the hold buffers of those inputs are placed, so it is placed at 25 %.
TRV_PIN_BOUND               = trv_obreq_decode_read:15 trv_obreq_decode_write:15 trv_obreq_rresp:6 \
                              trv_dmar_issue:20 $(addsuffix :24,$(addprefix trv_dmar_cpl_port,0 1 2 3)) \
                              trv_dmaw_master:25 \
                              $(addsuffix :30,$(addprefix trv_tlrx_port,0 1 2 3))

# The smallest runs hold their ports against the port clock with more
# buffers than they have cells, and at 40 % the detailed placement after
# the hold repair of global routing finds no room for them.
TRV_HOLD_BOUND              = trv_ctn:10 trv_obreq_bresp:15 trv_fc:20

# The completion pool, routed to M5 as a macro run, overflowed M2 and M3
# around its eight register file macros in global routing at 40 %
TRV_ROUTE_BOUND             = trv_obreq_pool:30

# Receive unit placement
# The macro placer packs the packet buffer macros in two blocks whose
# channels have signal pins on both sides, so their placement is given
# instead. The rotation of the receive data fills M2 and M3 above its
# cells, so these runs spread their cells to a lower density. The write
# master, which routes on M2 to M5 only, is spread in the same way to leave
# room for its hold buffers.
TRV_SPREAD_RUNS             = $(addprefix trv_tlrx_port,0 1 2 3) trv_dmaw_master
export MACRO_PLACEMENT_TCL  = $(if $(TRV_PORT),$(TRV_ROOT)/syn/tlrx_macros.tcl)
export PLACE_DENSITY       := $(if $(filter $(TRV_RUN),$(TRV_SPREAD_RUNS)),0.35,$(PLACE_DENSITY))

# Settings of a parent run, which come last
ifneq ($(TRV_RUN_MACROS),)
include $(TRV_ROOT)/syn/parent.mk
endif
