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
VERILATOR  := verilator
VFLAGS     := -Wno-fatal -Irtl -Idv/tb -O2 --x-assign unique --x-initial unique
TB_BIN     := $(BUILD)/tb/Vtb

# Compiler cache shared by the testbench and mutant builds
export OBJCACHE        := ccache
export CCACHE_DIR      ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR  ?= $(CURDIR)

# Top-level tests, each run on its fixed seed
TESTS      := $(shell sed -e 's/\#.*//' -e '/^ *$$/d' dv/tests/tests.txt 2>/dev/null)


.PHONY: ci all lint test elab model synth pnr clean golden-check mutants mutants-ci FORCE

all: lint test elab

# The continuous integration command
ci: lint elab test mutants-ci

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint/verilator.vlt -f $(RTL_F) --top-module trv_top
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint/verilator.vlt -f $(RTL_F) --top-module trv_top -GNUM_PORTS=2
	slang --quiet -Irtl -f $(RTL_F) --top trv_top
	slang --quiet -Irtl -f $(RTL_F) --top trv_top -G NUM_PORTS=2

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
$(TB_BIN): FORCE
	mkdir -p $(BUILD)/tb
	@echo "verilator: building the testbench, log in $(BUILD)/tb/build.log"
	@$(VERILATOR) --binary --timing --assert $(VFLAGS) -j $(JOBS) --Mdir $(BUILD)/tb/obj \
	  --top-module trv_tb_top -f $(RTL_F) -f $(TB_F) $(CHECKERS) -o ../Vtb \
	  >$(BUILD)/tb/build.log 2>&1 || { grep -E '%Error|error:' $(BUILD)/tb/build.log | head -40; exit 1; }

test: $(TB_BIN) golden-check
	@bash dv/scripts/run_tests.sh $(TB_BIN) $(BUILD)/tests $(TESTS)

golden-check:
	@bash dv/scripts/golden_check.sh $(BUILD)/golden

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# ----------------------------------------------------------------------------
# Synthesis and timing (outside CI)
# ----------------------------------------------------------------------------
FLOW_HOME  ?= /opt/orfs/flow
SYN_BUILD  := $(abspath $(BUILD))/syn

synth:
	mkdir -p $(SYN_BUILD)
	cd $(SYN_BUILD) && TMPDIR=/tmp TRV_ROOT=$(CURDIR) $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_BUILD) NUM_CORES=$(JOBS) synth
	cd $(SYN_BUILD) && TMPDIR=/tmp TRV_ROOT=$(CURDIR) $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_BUILD) NUM_CORES=$(JOBS) floorplan
	bash syn/report.sh $(SYN_BUILD)

# ----------------------------------------------------------------------------
# Mutants (deliberate test bugs applied to copies of the RTL)
# ----------------------------------------------------------------------------
ALL_UNITS    := trv_tlrx trv_ord trv_dmaw trv_dmar trv_obreq trv_fc trv_ctn trv_regs
MUTANT_UNITS ?=

mutants-ci:
	@if [ -z "$(strip $(MUTANT_UNITS))" ]; then \
	  echo "mutants: no unit has passing tests of its own yet, none run"; \
	else \
	  BUILD=$(BUILD) bash dv/mutants/run.sh $(MUTANT_UNITS); \
	fi

mutants:
	BUILD=$(BUILD) bash dv/mutants/run.sh $(ALL_UNITS)

# ----------------------------------------------------------------------------
# Protocol models
# ----------------------------------------------------------------------------
-include dv/murphi/model.mk

clean:
	rm -rf $(BUILD)

FORCE:
