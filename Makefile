# ============================================================================
# Makefile : lint, test, elab, model and flow targets
# ============================================================================

BUILD      ?= build
TRV_RTL    := rtl
export TRV_RTL
SEED       ?= 1
JOBS       ?= $(shell nproc)

RTL_F      := rtl/trv_top.f
TB_F       := dv/tb/trv_tb.f
CHECKERS   := $(sort $(wildcard dv/checkers/*_chk.sv)) $(sort $(wildcard dv/checkers/*_bind.sv))
# The testbench build counts lines and branches of the design and the test
# plan cover points, so its runs serve both test and coverage
COVER      := dv/checkers/trv_cov.vlt dv/checkers/trv_cov.sv
COV_FLAGS  := --coverage-line --coverage-user
VERILATOR  := verilator
# Output is left ungrouped, so that a mutant copy recompiles only the files
# holding the mutated logic and takes the rest from the compiler cache
VFLAGS     := -Wno-fatal -Irtl -Idv/tb -O2 --x-assign unique --x-initial unique --output-split 20000 \
              --output-split-cfuncs 2000 --output-groups 0
TB_BIN     := $(BUILD)/tb/Vtb

# Compiler cache shared by the testbench and mutant builds
export OBJCACHE        := ccache
export CCACHE_DIR      ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR  ?= $(CURDIR)

# Top-level tests, each run on its fixed seed
TESTS      := $(shell sed -e 's/\#.*//' -e '/^ *$$/d' dv/tests/tests.txt 2>/dev/null)


.PHONY: ci all lint test test-seed2 test-sweep coverage elab model formal synth area unit-sta pnr pnr-insertion clean golden-check mutants mutants-ci gls gls-reset gls-netlist FORCE

all: lint test elab

# The continuous integration command
ci: lint elab test formal mutants-ci coverage

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint/verilator.vlt -f $(RTL_F) --top-module trv_top
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint/verilator.vlt -f $(RTL_F) --top-module trv_top -GNUM_PORTS=2
	slang --quiet -Irtl -f $(RTL_F) --top trv_top
	slang --quiet -Irtl -f $(RTL_F) --top trv_top -G NUM_PORTS=2

# ----------------------------------------------------------------------------
# Unit testbenches of the hardest units
# ----------------------------------------------------------------------------
UNIT_TESTS := unit:trv_ord_tb:1 unit:trv_ord_tb_e4:1 unit:trv_tlrx_tb:1 unit:trv_obreq_tb:1 \
              unit:trv_obreq_tb_p2:1 unit:trv_obreq_tb_edge:1
UNIT_BINS  := $(BUILD)/unit/trv_ord_tb/Vsim $(BUILD)/unit/trv_ord_tb_e4/Vsim $(BUILD)/unit/trv_tlrx_tb/Vsim \
              $(BUILD)/unit/trv_obreq_tb/Vsim $(BUILD)/unit/trv_obreq_tb_p2/Vsim \
              $(BUILD)/unit/trv_obreq_tb_edge/Vsim
UNIT_CHK   := dv/checkers/trv_fifo_chk.sv dv/checkers/trv_fifo_bind.sv \
              dv/checkers/trv_ram_1r1w_chk.sv dv/checkers/trv_ram_1r1w_bind.sv
BLOCKS     := rtl/trv_ram_1r1w.v rtl/trv_fifo.v rtl/trv_rr_arb.v rtl/trv_first_set.v

ORD_SRC    := $(BLOCKS) rtl/trv_ord_epoch.v rtl/trv_ord_tx_queue.v rtl/trv_ord_tx.v rtl/trv_ord_peer.v \
              rtl/trv_ord_rx.v rtl/trv_ord.v dv/checkers/trv_ord_chk.sv dv/checkers/trv_ord_tx_chk.sv \
              dv/checkers/trv_ord_tx_queue_chk.sv dv/checkers/trv_ord_tx_queue_bind.sv \
              dv/checkers/trv_ord_rx_chk.sv dv/checkers/trv_ord_peer_chk.sv dv/checkers/trv_ord_bind.sv \
              $(UNIT_CHK) dv/unit/trv_ord_tb.sv
TLRX_SRC   := $(BLOCKS) rtl/trv_tlrx_pbuf.v rtl/trv_tlrx_decode.v rtl/trv_tlrx.v \
              dv/checkers/trv_tlrx_chk.sv dv/checkers/trv_tlrx_bind.sv dv/checkers/trv_tlrx_decode_chk.sv \
              dv/checkers/trv_tlrx_decode_bind.sv $(UNIT_CHK) dv/unit/trv_tlrx_tb.sv
# Smaller tag tables for the proofs, for example +define+TRV_TAG_IDX_W=2
OBREQ_DEFINES ?=
OBREQ_SRC  := $(BLOCKS) $(sort $(wildcard rtl/trv_obreq_*.v)) rtl/trv_obreq.v \
              dv/checkers/trv_obreq_chk.sv dv/checkers/trv_obreq_bind.sv dv/checkers/trv_obreq_decode_chk.sv \
              dv/checkers/trv_obreq_decode_bind.sv $(UNIT_CHK) dv/unit/trv_obreq_tb.sv

# ----------------------------------------------------------------------------
# Top-level testbench
# ----------------------------------------------------------------------------
$(TB_BIN): FORCE
	mkdir -p $(BUILD)/tb
	@echo "verilator: building the testbench, log in $(BUILD)/tb/build.log"
	@$(VERILATOR) --binary --timing --assert $(VFLAGS) $(COV_FLAGS) -j $(JOBS) --Mdir $(BUILD)/tb/obj \
	  --top-module trv_tb_top -f $(RTL_F) -f $(TB_F) $(COVER) $(CHECKERS) -o ../Vtb \
	  >$(BUILD)/tb/build.log 2>&1 || { grep -E '%Error|error:' $(BUILD)/tb/build.log | head -40; exit 1; }

test: $(TB_BIN) $(UNIT_BINS) golden-check
	@bash dv/scripts/run_tests.sh $(BUILD) $(UNIT_TESTS) $(TESTS)

# Every top-level test once more, its seed and random initial state moved by
# SEED2_OFFSET, outside CI
SEED2_OFFSET ?= 1000
TESTS_SEED2  := $(shell sed -e 's/\#.*//' -e '/^ *$$/d' dv/tests/tests.txt 2>/dev/null | \
                  awk -F: -v offset=$(SEED2_OFFSET) '{print $$1 ":" $$2 + offset}')

test-seed2: $(TB_BIN)
	@bash dv/scripts/run_tests.sh $(BUILD) $(TESTS_SEED2)

# Seed sweep outside CI, one NAME:FIRST-LAST range of seeds a line
TESTS_SWEEP  := $(shell sed -e 's/\#.*//' -e '/^ *$$/d' dv/tests/sweep.txt 2>/dev/null | \
                  awk -F: '{n = split($$2, range, "-"); for (s = range[1]; s <= range[n]; s++) print $$1 ":" s}')

test-sweep: $(TB_BIN)
	@bash dv/scripts/run_tests.sh $(BUILD) $(TESTS_SWEEP)

$(BUILD)/unit/trv_ord_tb/Vsim: FORCE
	@mkdir -p $(@D)
	@echo "verilator: building trv_ord_tb, log in $(@D)/build.log"
	@$(VERILATOR) --binary --timing --assert -Wall -Irtl -j $(JOBS) --top-module trv_ord_tb \
	  --Mdir $(@D)/obj -o ../Vsim $(ORD_SRC) >$(@D)/build.log 2>&1 || { grep -E '%Error|%Warning|error:' $(@D)/build.log | head -40; exit 1; }

# The ordering bench again with the 4-epoch ring of the formal proofs
$(BUILD)/unit/trv_ord_tb_e4/Vsim: FORCE
	@mkdir -p $(@D)
	@echo "verilator: building trv_ord_tb at 4 epochs, log in $(@D)/build.log"
	@$(VERILATOR) --binary --timing --assert -Wall -Irtl -j $(JOBS) --top-module trv_ord_tb \
	  +define+TRV_EPOCH_W=2 --Mdir $(@D)/obj -o ../Vsim $(ORD_SRC) >$(@D)/build.log 2>&1 || { grep -E '%Error|%Warning|error:' $(@D)/build.log | head -40; exit 1; }

$(BUILD)/unit/trv_tlrx_tb/Vsim: FORCE
	@mkdir -p $(@D)
	@echo "verilator: building trv_tlrx_tb, log in $(@D)/build.log"
	@$(VERILATOR) --binary --timing --assert -Wall -Irtl -j $(JOBS) --top-module trv_tlrx_tb \
	  --Mdir $(@D)/obj -o ../Vsim $(TLRX_SRC) >$(@D)/build.log 2>&1 || { grep -E '%Error|%Warning|error:' $(@D)/build.log | head -40; exit 1; }

$(BUILD)/unit/trv_obreq_tb/Vsim: FORCE
	@mkdir -p $(@D)
	@echo "verilator: building trv_obreq_tb, log in $(@D)/build.log"
	@$(VERILATOR) --binary --timing --assert -Wall -Irtl -j $(JOBS) --top-module trv_obreq_tb \
	  $(OBREQ_DEFINES) --Mdir $(@D)/obj -o ../Vsim $(OBREQ_SRC) >$(@D)/build.log 2>&1 || { grep -E '%Error|%Warning|error:' $(@D)/build.log | head -40; exit 1; }

# The outbound request bench again with two ports, on its cases for ports 0 and 1
$(BUILD)/unit/trv_obreq_tb_p2/Vsim: FORCE
	@mkdir -p $(@D)
	@echo "verilator: building trv_obreq_tb at 2 ports, log in $(@D)/build.log"
	@$(VERILATOR) --binary --timing --assert -Wall -Irtl -j $(JOBS) --top-module trv_obreq_tb \
	  +define+TRV_TB_PORTS=2 $(OBREQ_DEFINES) --Mdir $(@D)/obj -o ../Vsim $(OBREQ_SRC) >$(@D)/build.log 2>&1 || { grep -E '%Error|%Warning|error:' $(@D)/build.log | head -40; exit 1; }

# The outbound request bench on its flush cases at the edge of the R channel
$(BUILD)/unit/trv_obreq_tb_edge/Vsim: FORCE
	@mkdir -p $(@D)
	@echo "verilator: building trv_obreq_tb on its edge cases, log in $(@D)/build.log"
	@$(VERILATOR) --binary --timing --assert -Wall -Irtl -j $(JOBS) --top-module trv_obreq_tb \
	  +define+TRV_TB_EDGE $(OBREQ_DEFINES) --Mdir $(@D)/obj -o ../Vsim $(OBREQ_SRC) >$(@D)/build.log 2>&1 || { grep -E '%Error|%Warning|error:' $(@D)/build.log | head -40; exit 1; }

golden-check:
	@bash dv/scripts/golden_check.sh $(BUILD)/golden

# ----------------------------------------------------------------------------
# Coverage of rtl/ from the runs of make test
# ----------------------------------------------------------------------------
COV_EXCLUDE := dv/tests/coverage_exclusions.tsv

coverage: test
	python3 dv/scripts/coverage.py $(BUILD) $(COV_EXCLUDE) $(TESTS)

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# ----------------------------------------------------------------------------
# Synthesis and timing (outside CI)
# ----------------------------------------------------------------------------
FLOW_HOME   ?= /opt/orfs/flow
SYN_BUILD   := $(abspath $(BUILD))/syn
SYN_RESULTS := $(SYN_BUILD)/results/asap7
SYN_JOBS    ?= 1
SYN_PORTS   := 0 1 2 3
# Longest runs first, so that runs side by side finish together
SYN_RUNS    ?= trv_ord trv_obreq trv_dmar trv_dmaw trv_regs $(SYN_PORTS:%=trv_tlrx_port%) \
               trv_fc trv_ctn trv_top
# A unit run depends on the files of its module and the modules below it, and
# on the shared ones, so that a change in one unit leaves the netlists of the
# others standing
SYN_RTL     := $(shell sed -n 's|^\$${TRV_RTL}|rtl|p' $(RTL_F))
SYN_SHARED  := rtl/trv_ram_1r1w.v rtl/trv_fifo.v rtl/trv_rr_arb.v rtl/trv_first_set.v $(wildcard rtl/*.vh)
syn_unit     = $(if $(filter trv_tlrx_port%,$1),trv_tlrx,$1)
hier_sources = $(shell python3 syn/run_sources.py rtl $1)
syn_sources  = $(if $(filter trv_top,$1),$(SYN_RTL) $(RTL_F),$(call hier_sources,$(call syn_unit,$1)))
SYN_FLOW    := TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
               WORK_HOME=$(SYN_BUILD) NUM_CORES=$(JOBS) TRV_BLOCK_SYNTH=1

# Each run starts from a clean folder, so that no netlist of older RTL is
# linked into the block
.SECONDEXPANSION:
$(SYN_RESULTS)/%/base/1_2_yosys.v: $$(call syn_sources,$$*) $(SYN_SHARED) syn/run_sources.py syn/config.mk syn/constraint.sdc
	rm -rf $(SYN_RESULTS)/$* $(SYN_BUILD)/logs/asap7/$* $(SYN_BUILD)/reports/asap7/$*
	mkdir -p $(SYN_BUILD)
	$(SYN_FLOW) TRV_RUN=$* $@ > $(SYN_BUILD)/$*.synth.log 2>&1

$(SYN_BUILD)/block.v: $(SYN_RUNS:%=$(SYN_RESULTS)/%/base/1_2_yosys.v) syn/link.tcl
	cd $(SYN_BUILD) && SYN_RESULTS=$(SYN_RESULTS) TMPDIR=/tmp \
	  yosys -q -l link.log -c $(CURDIR)/syn/link.tcl

$(SYN_BUILD)/timing.txt: $(SYN_BUILD)/block.v syn/sta.tcl
	$(SYN_FLOW) TRV_RUN=trv_top run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=block_sta \
	  OPENROAD_EXE=$$(command -v sta) TRV_BLOCK_DIR=$(SYN_BUILD) TRV_PRELAYOUT=1 > $(SYN_BUILD)/sta.log 2>&1

# Every run is tried even when another fails, and the report then fails on
# what is missing
synth:
	-$(MAKE) -k -j$(SYN_JOBS) $(SYN_BUILD)/timing.txt
	python3 syn/report.py $(SYN_BUILD) $(SYN_RUNS)

# Setup timing of one unit netlist alone, with the block's port delays on the
# unit's own ports
STA_RUN     ?= trv_obreq
STA_NETLIST ?= $(SYN_RESULTS)/$(STA_RUN)/base/1_2_yosys.v

unit-sta:
	mkdir -p $(SYN_BUILD)
	$(SYN_FLOW) TRV_RUN=$(STA_RUN) run RUN_SCRIPT=$(CURDIR)/syn/unit_sta.tcl RUN_LOG_NAME_STEM=unit_sta \
	  OPENROAD_EXE=$$(command -v sta) TRV_NETLIST=$(abspath $(STA_NETLIST)) TRV_PRELAYOUT=1 \
	  TRV_UNIT_REPORT=$(SYN_BUILD)/$(STA_RUN).sta.txt > $(SYN_BUILD)/$(STA_RUN).sta.log 2>&1
	@grep -q '^end$$' $(SYN_BUILD)/$(STA_RUN).sta.txt
	@sed -n '1,2p' $(SYN_BUILD)/$(STA_RUN).sta.txt

# ----------------------------------------------------------------------------
# Layout, run by run (outside CI)
# ----------------------------------------------------------------------------
PNR_BUILD   := $(abspath $(BUILD))/pnr
PNR_RESULTS := $(PNR_BUILD)/results/asap7
PNR_TABLE   := syn/pnr_runs.txt
PNR_RUNS    ?= $(shell awk '!/^\#/ && NF { print $$1 }' $(PNR_TABLE))
# A run depends on the files of its module and the modules below it, and on
# the shared ones, so that a change in one unit leaves the layouts of the
# others standing
pnr_module   = $(shell awk '$$1 == "$1" { print $$2 }' $(PNR_TABLE))
pnr_sources  = $(call hier_sources,$(call pnr_module,$1)) syn/run_sources.py
PNR_FLOW    := TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
               WORK_HOME=$(PNR_BUILD) NUM_CORES=$(JOBS)
# A run of 60,000 cells takes about 18 GB, so a larger one is not started
# on the build machine and fails instead
PNR_MAX_CELLS ?= 60000
pnr_cells    = $(shell awk '$$1 == "$1" { print $$5 }' $(PNR_TABLE))

# Macros of a parent run
pnr_macros   = $(subst $(COMMA), ,$(filter-out -,$(shell awk '$$1 == "$1" { print $$6 }' $(PNR_TABLE))))
pnr_views    = $(foreach run,$(call pnr_macros,$1),$(PNR_RESULTS)/$(run)/base/macro.lef)
pnr_parent   = $(if $(call pnr_macros,$1),syn/parent.mk syn/macro_cells.tcl syn/dmaw_macros.tcl syn/macro_grid.tcl)
COMMA       := ,

# A run's row, without its cell count, is kept in a file that changes only
# with the row, so that editing one row leaves the other runs standing
.PRECIOUS: $(PNR_BUILD)/rows/%.row
$(PNR_BUILD)/rows/%.row: FORCE
	@mkdir -p $(@D)
	@row="$$(awk '$$1 == "$*" { print $$2, $$3, $$4, $$6 }' $(PNR_TABLE))"; \
	  [ -n "$$row" ] || { echo "pnr: $* is not in $(PNR_TABLE)"; exit 1; }; \
	  [ "$$(cat $@ 2>/dev/null)" = "$$row" ] || echo "$$row" > $@

# Each run starts from a clean folder, so that no step of older RTL is
# reused. A parent run also waits for the macro views of its macro runs.
$(PNR_RESULTS)/%/base/6_final.gds: $$(call pnr_sources,$$*) $(SYN_SHARED) syn/config.mk syn/constraint.sdc syn/layout_rc.tcl syn/hold_repair.tcl \
                                   syn/pdn_macro.tcl $(PNR_BUILD)/rows/%.row $$(call pnr_views,$$*) $$(call pnr_parent,$$*)
	@cells=$(call pnr_cells,$*); [ "$$cells" -le $(PNR_MAX_CELLS) ] 2>/dev/null || \
	  { echo "pnr: $*: $$cells cells in the run table, above PNR_MAX_CELLS ($(PNR_MAX_CELLS)) or unknown, not started"; exit 1; }
	rm -rf $(PNR_RESULTS)/$* $(PNR_BUILD)/logs/asap7/$* $(PNR_BUILD)/reports/asap7/$* $(PNR_BUILD)/objects/asap7/$*
	mkdir -p $(PNR_BUILD)
	$(PNR_FLOW) TRV_RUN=$* > $(PNR_BUILD)/$*.log 2>&1

# The flow writes the abstract and the timing model of each corner under the
# module's name. They are copied with the macro renamed after the run
# (<run>_macro), so that instances of one module with different parameters
# find their own macro, and so that the parent's synthesis reads the module's
# instances as black boxes with parameters before it binds them to the
# macro. Each library is named after its corner. The abstract is written
# last, so that it stands for all three views.
PNR_MACRO_RUNS := $(shell awk '!/^\#/ && NF == 6 && $$6 != "-" { gsub(",", " ", $$6); print $$6 }' $(PNR_TABLE) | tr ' ' '\n' | sort -u)

$(PNR_MACRO_RUNS:%=$(PNR_RESULTS)/%/base/macro.lef): $(PNR_RESULTS)/%/base/macro.lef: $(PNR_RESULTS)/%/base/6_final.gds
	$(PNR_FLOW) TRV_RUN=$* generate_abstract > $(PNR_BUILD)/$*.abstract.log 2>&1
	@module=$(call pnr_module,$*); cd $(@D) && \
	  sed 's/\<'"$$module"'\>/$*_macro/g' $$module.lef > macro.lef.new && \
	  for corner in WC BC; do \
	    sed 's/\<'"$$module"'\>/$*_macro/g; 1s/^library ($*_macro)/library ($*_'"$$corner"')/' \
	      $${module}_$$corner.lib > macro_$$corner.lib || exit 1; \
	  done; \
	  mv macro.lef.new macro.lef

# One run at a time, because a run of 40,000 cells takes most of the
# machine's memory. Macro runs go first, and every run is tried even when
# another fails. The report then fails on what is missing, and it covers
# the macro runs of every parent selected.
pnr:
	-$(MAKE) -k -j1 $(PNR_RUNS:%=$(PNR_RESULTS)/%/base/6_final.gds)
	python3 syn/pnr_report.py $(PNR_BUILD) $(PNR_TABLE) $(PNR_RUNS)

# Smallest and largest clock insertion delay of each run's clock tree at
# WC and BC, from its 4_cts.odb, for the port clock of the constraint file
pnr-insertion:
	@for run in $(PNR_RUNS); do \
	  test -s $(PNR_RESULTS)/$$run/base/4_cts.odb || { echo "pnr-insertion: $$run has no clock tree"; exit 1; }; \
	  $(PNR_FLOW) TRV_RUN=$$run run RUN_SCRIPT=$(CURDIR)/syn/insertion.tcl RUN_LOG_NAME_STEM=insertion \
	    TRV_INSERTION_REPORT=$(PNR_BUILD)/$$run.insertion.txt > $(PNR_BUILD)/$$run.insertion.log 2>&1 || \
	    { echo "pnr-insertion: $$run failed, log in $(PNR_BUILD)/$$run.insertion.log"; exit 1; }; \
	done
	@echo "Run                      Corner  Early (ps)  Late (ps)"
	@for run in $(PNR_RUNS); do \
	  awk '{ printf "%-24s %-7s %10s %10s\n", $$1, $$2, $$3, $$4 }' $(PNR_BUILD)/$$run.insertion.txt; \
	done

# Generic gate and flip-flop counts of one unit per module, in a few minutes
AREA_UNIT ?= trv_ord

area:
	mkdir -p $(BUILD)/area
	TRV_UNIT=$(AREA_UNIT) AREA_OUT=$(BUILD)/area/$(AREA_UNIT).stat FLOW_HOME=$(FLOW_HOME) \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/area/$(AREA_UNIT).log -c syn/area.tcl
	@awk '/=== design hierarchy ===/ { total = 1 } total && $$NF == "cells" { print "area: $(AREA_UNIT) " $$1 " cells"; exit }' \
	  $(BUILD)/area/$(AREA_UNIT).stat

# ----------------------------------------------------------------------------
# Gate-level simulation of the stitched netlist (outside CI)
# ----------------------------------------------------------------------------
GLS_NETLIST      ?= $(SYN_BUILD)/block.v
GLS_TESTS        ?= bringup:1 main_mix:1
GLS_RESET_CYCLES ?= 8
GLS_AFTER_CYCLES ?= 200
# Address space limit of every gate-level build and run, 12 GiB
GLS_VMEM_KB      ?= 12582912
GLS_BUILD        := $(BUILD)/gls
GLS_SPLIT        := $(GLS_BUILD)/split
GLS_INLINED      := $(GLS_BUILD)/inlined
GLS_LIB          := $(abspath $(GLS_BUILD))/lib
GLS_MACRO        := dv/gls/fakeregfile_128x64.v
ASAP7_DIR        := $(FLOW_HOME)/platforms/asap7
GLS_LIBS         := $(addprefix $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
                    INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
                    SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
GLS_MODELS       := $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v))
GLS_TIME         := /usr/bin/time -v -o
# Units taken from their RTL instead of the netlist, for a partial run
GLS_RTL_UNITS    ?=
GLS_DROP         := $(foreach unit,$(GLS_RTL_UNITS),$(if $(filter trv_tlrx,$(unit)),$(SYN_PORTS:%=trv_tlrx_port%),$(unit)))
GLS_RTL          := $(if $(GLS_RTL_UNITS),-DTRV_ASAP7_MACROS rtl/trv_ram_1r1w.v rtl/trv_fifo.v rtl/trv_rr_arb.v \
                    rtl/trv_first_set.v $(sort $(filter-out $(SYN_SHARED),$(foreach unit,$(GLS_RTL_UNITS),$(call syn_sources,$(unit))))))
GLS_STITCHED     := $(if $(GLS_RTL_UNITS),$(GLS_BUILD)/partial.v,$(GLS_NETLIST))
GLS_DUT          := $(GLS_STITCHED) $(GLS_RTL)
# Modules of the split netlist, which make gls hands to its second stage
GLS_MODULES      ?=
GLS_UNITS        := $(filter-out trv_top,$(GLS_MODULES))
GLS_TB_DUT       := $(GLS_INLINED)/trv_top.v $(GLS_RTL) \
                    $(foreach unit,$(GLS_UNITS),$(GLS_LIB)/$(unit)/$(unit).sv $(GLS_LIB)/$(unit)/lib$(unit).a)
# The netlist's C++ is compiled at -O1 rather than the default -Os, to
# shorten the build. Output files are not grouped, because a group of a
# large unit would take gigabytes in one compiler.
GLS_VFLAGS       := -Wno-fatal -Wno-lint -Wno-style -Irtl -Idv/tb -O2 --x-assign unique --x-initial unique \
                    --output-split 20000 --output-split-cfuncs 2000 --output-groups 0 \
                    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1"
gls_usage         = awk '/Elapsed \(wall clock\)/ { wall = $$NF } /Maximum resident/ { peak = $$NF } \
                    END { printf "gls: %s took %s wall, %.2f GB peak\n", "$1", wall, peak / 1048576 }' $2

.PHONY: gls-split gls-build
.PRECIOUS: $(GLS_INLINED)/%.v $(GLS_LIB)/%.done

gls-netlist:
	@for file in $(GLS_NETLIST); do \
	  test -s $$file || { echo "gls: netlist $$file not found"; exit 1; }; \
	done
	@if [ -n "$(GLS_RTL_UNITS)" ]; then \
	  mkdir -p $(GLS_BUILD) && awk -v drop="$(GLS_DROP)" -f dv/gls/trv_gls_partial.awk $(GLS_NETLIST) \
	    >$(GLS_BUILD)/partial.v && echo "gls: $(GLS_RTL_UNITS) taken from RTL"; \
	fi

# One file per module. A file is replaced only when its text changed, so
# that the inlined module and library of an unchanged unit are kept.
gls-split: gls-netlist
	@rm -rf $(GLS_SPLIT)/new && mkdir -p $(GLS_SPLIT)/new
	@awk -v dir=$(GLS_SPLIT)/new -f dv/gls/trv_gls_split.awk $(GLS_STITCHED) >$(GLS_BUILD)/modules.txt
	@for module in $$(cat $(GLS_BUILD)/modules.txt); do \
	  cmp -s $(GLS_SPLIT)/new/$$module.v $(GLS_SPLIT)/$$module.v || mv $(GLS_SPLIT)/new/$$module.v $(GLS_SPLIT)/$$module.v; \
	done
	@rm -rf $(GLS_SPLIT)/new
	@grep -qx trv_top $(GLS_BUILD)/modules.txt || { echo "gls: the netlist has no module trv_top"; exit 1; }

# Cell functions from the Liberty files, because Verilator does not take the
# UDP tables of the platform's cell models
$(GLS_BUILD)/cells.v: $(GLS_LIBS)
	mkdir -p $(GLS_BUILD)
	TMPDIR=/tmp yosys -q -l $(GLS_BUILD)/cells.log \
	  -p "$(foreach lib,$(GLS_LIBS),read_liberty -ignore_miss_func $(lib);) write_verilog -noattr $@"

# Each module with its cells replaced by their functions and flattened,
# because Verilator builds a flat module of expressions far faster than one
# of cell instances. Macro models and the units under trv_top stay
# instances.
$(GLS_INLINED)/%.v: $(GLS_SPLIT)/%.v $(GLS_BUILD)/cells.v $(GLS_MACRO)
	@mkdir -p $(@D)
	@ulimit -v $(GLS_VMEM_KB) && $(GLS_TIME) $(@D)/$*.time \
	  env TMPDIR=/tmp yosys -q -l $(@D)/$*.log \
	  -p "read_verilog -lib $(GLS_MACRO); read_verilog $(GLS_BUILD)/cells.v $<; \
	      hierarchy -top $*; proc; flatten -noscopeinfo; opt_clean -purge; write_verilog -noattr $@.new" \
	  || { $(call gls_usage,$* cell inlining,$(@D)/$*.time); exit 1; }
	@mv $@.new $@
	@$(call gls_usage,$* cell inlining,$(@D)/$*.time)

# Each unit is verilated and compiled alone into a library, so that a build
# needs the memory of one unit and not of the block
$(GLS_LIB)/%.done: $(GLS_INLINED)/%.v $(GLS_MACRO)
	@rm -rf $(GLS_LIB)/$* $@ && mkdir -p $(GLS_LIB)/$*
	@echo "verilator: building the library of $*, log in $(GLS_LIB)/$*.log"
	@ulimit -v $(GLS_VMEM_KB) && $(GLS_TIME) $(GLS_LIB)/$*.time \
	  $(VERILATOR) --cc --build --lib-create $* $(GLS_VFLAGS) -j $(JOBS) --Mdir $(GLS_LIB)/$* --top-module $* \
	  $(GLS_MACRO) $< >$(GLS_LIB)/$*.log 2>&1 \
	  || { grep -E '%Error|error:' $(GLS_LIB)/$*.log | head -40; $(call gls_usage,$* library build,$(GLS_LIB)/$*.time); exit 1; }
	@$(call gls_usage,$* library build,$(GLS_LIB)/$*.time)
	@touch $@

# The units are built one at a time to keep the memory of one
gls: gls-split $(GLS_BUILD)/cells.v
	@$(MAKE) --no-print-directory -j1 gls-build GLS_MODULES="$$(cat $(GLS_BUILD)/modules.txt)"

# The top-level testbench on the netlist, without the bound checkers
gls-build: $(GLS_UNITS:%=$(GLS_LIB)/%.done) $(GLS_INLINED)/trv_top.v
	mkdir -p $(GLS_BUILD)/tb $(GLS_BUILD)/tests
	@echo "verilator: building the testbench on $(GLS_INLINED)/trv_top.v and the unit libraries, log in $(GLS_BUILD)/tb/build.log"
	@ulimit -v $(GLS_VMEM_KB) && $(GLS_TIME) $(GLS_BUILD)/tb/build.time \
	  $(VERILATOR) --binary --timing --assert $(GLS_VFLAGS) -j $(JOBS) --Mdir $(GLS_BUILD)/tb/obj --top-module trv_tb_top \
	  $(GLS_MACRO) $(GLS_TB_DUT) -f $(TB_F) -o ../Vtb \
	  >$(GLS_BUILD)/tb/build.log 2>&1 || { grep -E '%Error|error:' $(GLS_BUILD)/tb/build.log | head -40; exit 1; }
	@$(call gls_usage,testbench build,$(GLS_BUILD)/tb/build.time)
	@cd $(GLS_BUILD)/tests && status=0; for entry in $(GLS_TESTS); do \
	  name=$${entry%%:*}; seed=$${entry##*:}; \
	  ( ulimit -v $(GLS_VMEM_KB) && $(GLS_TIME) $$name.time ../tb/Vtb +TEST=$$name +SEED=$$seed \
	    +verilator+rand+reset+2 +verilator+seed+$$seed >$${name}_$$seed.log 2>&1 ); \
	  grep -E '^(FIGURE|TEST)' $${name}_$$seed.log; \
	  awk '/Elapsed \(wall clock\)/ { wall = $$NF } /Maximum resident/ { peak = $$NF } \
	    END { printf "gls: %s took %s wall, %.2f GB peak\n", "'$$entry'", wall, peak / 1048576 }' $$name.time; \
	  grep -q "^TEST $$name PASSED" $${name}_$$seed.log || { echo "gls: $$entry failed on the netlist"; status=1; }; \
	done; exit $$status

# The netlist from X in Icarus with the platform's cell models
gls-reset: gls-netlist
	@test -n "$(GLS_MODELS)" || { echo "gls-reset: no cell models under $(ASAP7_DIR)/verilog/stdcell"; exit 1; }
	mkdir -p $(GLS_BUILD)/reset
	@echo "iverilog: compiling $(GLS_DUT), log in $(GLS_BUILD)/reset/compile.log"
	@ulimit -v $(GLS_VMEM_KB) && $(GLS_TIME) $(GLS_BUILD)/reset/compile.time \
	  iverilog -g2005 -Irtl -s trv_gls_reset_tb -o $(GLS_BUILD)/reset/reset.vvp \
	  $(GLS_MODELS) $(GLS_MACRO) $(GLS_DUT) dv/gls/trv_gls_reset_tb.v \
	  >$(GLS_BUILD)/reset/compile.log 2>&1 || { grep -v 'sorry:' $(GLS_BUILD)/reset/compile.log | head -40; \
	  $(call gls_usage,Icarus compile,$(GLS_BUILD)/reset/compile.time); exit 1; }
	@$(call gls_usage,Icarus compile,$(GLS_BUILD)/reset/compile.time)
	@ulimit -v $(GLS_VMEM_KB) && $(GLS_TIME) $(GLS_BUILD)/reset/run.time \
	  vvp -n $(GLS_BUILD)/reset/reset.vvp +RESET_CYCLES=$(GLS_RESET_CYCLES) +AFTER_CYCLES=$(GLS_AFTER_CYCLES) \
	  >$(GLS_BUILD)/reset/run.log 2>&1; grep '^gls-reset' $(GLS_BUILD)/reset/run.log | head -60
	@$(call gls_usage,reset run,$(GLS_BUILD)/reset/run.time)
	@grep -q '^gls-reset: PASSED' $(GLS_BUILD)/reset/run.log

# ----------------------------------------------------------------------------
# Mutants (deliberate test bugs applied to copies of the RTL)
# ----------------------------------------------------------------------------
ALL_UNITS    := trv_tlrx trv_ord trv_dmaw trv_dmar trv_obreq trv_fc trv_ctn trv_regs
# Units whose mutants run in CI
MUTANT_UNITS ?= $(ALL_UNITS)

mutants-ci:
	BUILD=$(BUILD) bash dv/mutants/run.sh $(MUTANT_UNITS)

mutants:
	BUILD=$(BUILD) bash dv/mutants/run.sh $(ALL_UNITS)

# Equivalence proofs of the waived survivors by eqy, outside CI. Each mutant is
# applied to a copy (gate/) beside a clean copy (gold/), and a proof passes
# only when eqy reports PASS, so FAIL, UNKNOWN, ERROR or a time-out fail it.
MUTANT_PROOFS  := M15 M32
MUTANT_EQY      = $(abspath $(BUILD))/mutants/eqy
EQY_TIMEOUT    ?= 1800
EQY_JOBS       ?= 2

.PHONY: mutants-eqy

mutants-eqy:
	@rm -rf $(MUTANT_EQY)
	@failed=""; \
	for id in $(MUTANT_PROOFS); do \
	  dir=$(MUTANT_EQY)/$$id; \
	  mkdir -p $$dir; \
	  cp -r rtl $$dir/gold; \
	  cp -r rtl $$dir/gate; \
	  row=$$(awk -F'\t' -v id=$$id '$$1 == id' dv/mutants/mutants.tsv); \
	  file=$$(printf '%s\n' "$$row" | cut -f3); \
	  line=$$(printf '%s\n' "$$row" | cut -f4); \
	  old=$$(printf '%s\n' "$$row" | cut -f7); \
	  new=$$(printf '%s\n' "$$row" | cut -f8); \
	  if ! python3 dv/mutants/apply.py "$$dir/gate/$${file#rtl/}" "$$line" "$$old" "$$new"; then \
	    echo "mutants-eqy $$id: line not found"; failed="$$failed $$id"; continue; \
	  fi; \
	  start=$$(date +%s); \
	  (cd $$dir && timeout $(EQY_TIMEOUT) eqy -j $(EQY_JOBS) -f -d run $(CURDIR)/dv/mutants/$$id.eqy) >$$dir/eqy.log 2>&1; \
	  status=NONE; \
	  for result in PASS FAIL UNKNOWN ERROR TIMEOUT; do [ -f $$dir/run/$$result ] && status=$$result; done; \
	  echo "mutants-eqy $$id $$status $$(( $$(date +%s) - start )) s, log in $$dir/eqy.log"; \
	  [ "$$status" = PASS ] || failed="$$failed $$id"; \
	done; \
	if [ -n "$$failed" ]; then echo "mutants-eqy: FAILED:$$failed"; exit 1; fi; \
	echo "mutants-eqy: all proofs passed"

# ----------------------------------------------------------------------------
# Protocol models
# ----------------------------------------------------------------------------
-include dv/murphi/model.mk

# ----------------------------------------------------------------------------
# Formal proofs at reduced sizes
# ----------------------------------------------------------------------------
-include dv/formal/formal.mk

clean:
	rm -rf $(BUILD)

FORCE:
