# ============================================================================
# formal.mk : SymbiYosys proofs at reduced sizes
# ============================================================================

FORMAL_DIR     := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BUILD          ?= build
FORMAL_OUT      = $(abspath $(BUILD))/formal
FORMAL_TIMEOUT ?= 600
FORMAL_JOBS    ?= $(shell nproc)

# Proofs as <sby file>:<task>, longest first
FORMAL_PROOFS  := trv_ord:order_cpl trv_ord:order_write trv_ord:order_late trv_ord:order_read \
                  trv_ord:cover_late trv_ord:counts trv_ord:progress trv_ord:cover trv_obreq:tags \
                  trv_obreq:cover trv_regs:commit trv_regs:cover

.PHONY: formal

# Every proof runs even when another fails. A proof passes only when
# SymbiYosys reports PASS, so FAIL, ERROR, UNKNOWN and a time-out fail it.
formal:
	@rm -rf $(FORMAL_OUT)
	@mkdir -p $(FORMAL_OUT)
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs, $(FORMAL_JOBS) at a time, limit $(FORMAL_TIMEOUT) s each"
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -I{} \
	  bash $(FORMAL_DIR)/run_proof.sh $(abspath $(FORMAL_DIR)) $(FORMAL_OUT) $(FORMAL_TIMEOUT) {} || true
	@failed=""; \
	for proof in $(FORMAL_PROOFS); do \
	  name=$$(echo $$proof | tr : _); \
	  if [ -f $(FORMAL_OUT)/$$name.result ]; then cat $(FORMAL_OUT)/$$name.result; \
	  else echo "formal $$name: no result"; fi; \
	  grep -q "^formal $$name  *PASS " $(FORMAL_OUT)/$$name.result 2>/dev/null || failed="$$failed $$name"; \
	done; \
	if [ -n "$$failed" ]; then echo "formal: FAILED:$$failed, logs in $(FORMAL_OUT)"; exit 1; fi; \
	echo "formal: all proofs passed"
