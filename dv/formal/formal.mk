# ============================================================================
# formal.mk : SymbiYosys proofs at reduced sizes
# ============================================================================

FORMAL_DIR     := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BUILD          ?= build
FORMAL_OUT      = $(abspath $(BUILD))/formal
FORMAL_TIMEOUT ?= 600
SBY            ?= sby

# Proofs as <sby file>:<task>
FORMAL_PROOFS  := trv_ord:order trv_ord:progress trv_ord:counts trv_obreq:tags trv_obreq:cover \
                  trv_regs:commit

.PHONY: formal

# Every proof runs even when an earlier one fails. A proof passes only when
# SymbiYosys reports PASS; FAIL, ERROR, UNKNOWN and a timeout all fail it.
formal:
	@mkdir -p $(FORMAL_OUT)
	@failed=""; \
	for proof in $(FORMAL_PROOFS); do \
	  file=$${proof%%:*}; task=$${proof##*:}; dir=$(FORMAL_OUT)/$${file}_$$task; \
	  start=$$(date +%s); \
	  ( cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$dir $$file.sby $$task ) \
	    > $(FORMAL_OUT)/$${file}_$$task.log 2>&1; \
	  rc=$$?; status=$$(cat $$dir/status 2>/dev/null | cut -d' ' -f1); \
	  [ $$rc -eq 124 ] && status=TIMEOUT; \
	  printf 'formal %-24s %-8s %4d s\n' $${file}_$$task "$${status:-ERROR}" $$(( $$(date +%s) - start )); \
	  if [ $$rc -ne 0 ] || [ "$$status" != PASS ]; then \
	    grep -m3 -E 'failed assertion|ERROR' $(FORMAL_OUT)/$${file}_$$task.log; \
	    failed="$$failed $${file}_$$task"; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "formal: FAILED:$$failed, logs in $(FORMAL_OUT)"; exit 1; fi; \
	echo "formal: all proofs passed"
