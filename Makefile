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


.PHONY: ci all lint test test-seed2 test-sweep coverage elab model formal synth area clean golden-check mutants mutants-ci FORCE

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
UNIT_TESTS := unit:trv_ord_tb:1 unit:trv_ord_tb_e4:1 unit:trv_tlrx_tb:1 unit:trv_obreq_tb:1
UNIT_BINS  := $(BUILD)/unit/trv_ord_tb/Vsim $(BUILD)/unit/trv_ord_tb_e4/Vsim $(BUILD)/unit/trv_tlrx_tb/Vsim \
              $(BUILD)/unit/trv_obreq_tb/Vsim
UNIT_CHK   := dv/checkers/trv_fifo_chk.sv dv/checkers/trv_fifo_bind.sv \
              dv/checkers/trv_ram_1r1w_chk.sv dv/checkers/trv_ram_1r1w_bind.sv
BLOCKS     := rtl/trv_ram_1r1w.v rtl/trv_fifo.v rtl/trv_rr_arb.v rtl/trv_first_set.v

ORD_SRC    := $(BLOCKS) rtl/trv_ord_epoch.v rtl/trv_ord_tx_queue.v rtl/trv_ord_tx.v rtl/trv_ord_peer.v \
              rtl/trv_ord_rx.v rtl/trv_ord.v dv/checkers/trv_ord_chk.sv dv/checkers/trv_ord_tx_chk.sv \
              dv/checkers/trv_ord_tx_queue_chk.sv dv/checkers/trv_ord_tx_queue_bind.sv \
              dv/checkers/trv_ord_rx_chk.sv dv/checkers/trv_ord_peer_chk.sv dv/checkers/trv_ord_bind.sv \
              $(UNIT_CHK) dv/unit/trv_ord_tb.sv
TLRX_SRC   := $(BLOCKS) rtl/trv_tlrx_pbuf.v rtl/trv_tlrx_decode.v rtl/trv_tlrx.v \
              dv/checkers/trv_tlrx_chk.sv dv/checkers/trv_tlrx_bind.sv $(UNIT_CHK) dv/unit/trv_tlrx_tb.sv
# Smaller tag tables for the proofs, for example +define+TRV_TAG_IDX_W=2
OBREQ_DEFINES ?=
OBREQ_SRC  := $(BLOCKS) $(sort $(wildcard rtl/trv_obreq_*.v)) rtl/trv_obreq.v \
              dv/checkers/trv_obreq_chk.sv dv/checkers/trv_obreq_bind.sv $(UNIT_CHK) dv/unit/trv_obreq_tb.sv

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
# A unit run depends on the unit's own files and the shared ones, so that a
# change in one unit leaves the netlists of the others standing
SYN_RTL     := $(shell sed -n 's|^\$${TRV_RTL}|rtl|p' $(RTL_F))
SYN_SHARED  := rtl/trv_ram_1r1w.v rtl/trv_fifo.v rtl/trv_rr_arb.v rtl/trv_first_set.v $(wildcard rtl/*.vh)
syn_unit     = $(if $(filter trv_tlrx_port%,$1),trv_tlrx,$1)
syn_sources  = $(if $(filter trv_top,$1),$(SYN_RTL) $(RTL_F),$(filter rtl/$(call syn_unit,$1).v rtl/$(call syn_unit,$1)_%,$(SYN_RTL)))
SYN_FLOW    := TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
               WORK_HOME=$(SYN_BUILD) NUM_CORES=$(JOBS)

# Each run starts from a clean folder, so that no netlist of older RTL is
# linked into the block
.SECONDEXPANSION:
$(SYN_RESULTS)/%/base/1_2_yosys.v: $$(call syn_sources,$$*) $(SYN_SHARED) syn/config.mk syn/constraint.sdc
	rm -rf $(SYN_RESULTS)/$* $(SYN_BUILD)/logs/asap7/$* $(SYN_BUILD)/reports/asap7/$*
	mkdir -p $(SYN_BUILD)
	$(SYN_FLOW) TRV_RUN=$* $@ > $(SYN_BUILD)/$*.synth.log 2>&1

$(SYN_BUILD)/block.v: $(SYN_RUNS:%=$(SYN_RESULTS)/%/base/1_2_yosys.v) syn/link.tcl
	cd $(SYN_BUILD) && SYN_RESULTS=$(SYN_RESULTS) TMPDIR=/tmp \
	  yosys -q -l link.log -c $(CURDIR)/syn/link.tcl

$(SYN_BUILD)/timing.txt: $(SYN_BUILD)/block.v syn/sta.tcl
	$(SYN_FLOW) TRV_RUN=trv_top run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=block_sta \
	  OPENROAD_EXE=$$(command -v sta) TRV_BLOCK_DIR=$(SYN_BUILD) > $(SYN_BUILD)/sta.log 2>&1

# Every run is tried even when another fails, and the report then fails on
# what is missing
synth:
	-$(MAKE) -k -j$(SYN_JOBS) $(SYN_BUILD)/timing.txt
	python3 syn/report.py $(SYN_BUILD) $(SYN_RUNS)

# Generic gate and flip-flop counts of one unit per module, in a few minutes
AREA_UNIT ?= trv_ord

area:
	mkdir -p $(BUILD)/area
	TRV_UNIT=$(AREA_UNIT) AREA_OUT=$(BUILD)/area/$(AREA_UNIT).stat FLOW_HOME=$(FLOW_HOME) \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/area/$(AREA_UNIT).log -c syn/area.tcl
	@awk '/=== design hierarchy ===/ { total = 1 } total && $$NF == "cells" { print "area: $(AREA_UNIT) " $$1 " cells"; exit }' \
	  $(BUILD)/area/$(AREA_UNIT).stat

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
