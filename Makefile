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

# Top-level tests, each run on its fixed seed
TESTS      := $(shell sed -e 's/\#.*//' -e '/^ *$$/d' dv/tests/tests.txt 2>/dev/null)


.PHONY: ci all lint test elab model synth pnr clean golden-check FORCE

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
	$(VERILATOR) --binary --timing --assert $(VFLAGS) -j $(JOBS) --Mdir $(BUILD)/tb/obj \
	  --top-module trv_tb_top -f $(RTL_F) -f $(TB_F) $(CHECKERS) -o ../Vtb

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
# Protocol models
# ----------------------------------------------------------------------------
-include dv/murphi/model.mk

clean:
	rm -rf $(BUILD)

FORCE:
