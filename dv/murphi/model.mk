# ============================================================================
# model.mk : Murphi models of the inbound ordering protocol
# ============================================================================

MURPHI_DIR    := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BUILD         ?= build
MODEL_OUT     := $(BUILD)/murphi
MODEL_TIMEOUT ?= 300
RUMUR         ?= rumur
MODEL_CC      ?= gcc

.PHONY: model model-cex

# $(1): model source, $(2): output name, $(3): "pass" or "fail" expected
define run_model
	@mkdir -p $(MODEL_OUT)
	$(RUMUR) --deadlock-detection stuck $(1) --output $(MODEL_OUT)/$(2).c
	$(MODEL_CC) -O2 -mcx16 -o $(MODEL_OUT)/$(2) $(MODEL_OUT)/$(2).c -lpthread
	@echo "model $(2): running (limit $(MODEL_TIMEOUT) s)"
	@rc=0; timeout $(MODEL_TIMEOUT) $(MODEL_OUT)/$(2) > $(MODEL_OUT)/$(2).log 2>&1 || rc=$$?; \
	grep -A3 '^State Space Explored' $(MODEL_OUT)/$(2).log | grep states || true; \
	grep 'cover "' $(MODEL_OUT)/$(2).log || true; \
	if [ $$rc -eq 124 ]; then echo "model $(2): FAILED, did not finish"; exit 1; fi; \
	if [ "$(3)" = pass ]; then \
	  if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(MODEL_OUT)/$(2).log; then \
	    grep -m5 -i 'error\|failed' $(MODEL_OUT)/$(2).log; \
	    echo "model $(2): FAILED, see $(MODEL_OUT)/$(2).log"; exit 1; fi; \
	  echo "model $(2): passed"; \
	else \
	  if ! grep -q 'error(s) found' $(MODEL_OUT)/$(2).log; then \
	    echo "model $(2): FAILED, the counterexample was not found"; exit 1; fi; \
	  grep -m1 -i 'failed' $(MODEL_OUT)/$(2).log; \
	  echo "model $(2): counterexample reproduced, trace in $(MODEL_OUT)/$(2).log"; \
	fi
endef

model:
	$(call run_model,$(MURPHI_DIR)/trv_ord_msg.m,trv_ord_msg,pass)
	$(call run_model,$(MURPHI_DIR)/trv_ord_pipe.m,trv_ord_pipe,pass)

PLAN := s/^  PLAN_RULE : false;/  PLAN_RULE : true;/

model-cex:
	@mkdir -p $(MODEL_OUT)
	sed '$(PLAN)' $(MURPHI_DIR)/trv_ord_msg.m > $(MODEL_OUT)/trv_ord_msg_plan.m
	$(call run_model,$(MODEL_OUT)/trv_ord_msg_plan.m,trv_ord_msg_plan,fail)
	sed -e '$(PLAN)' -e 's/^  SCENARIO : 0;/  SCENARIO : 1;/' $(MURPHI_DIR)/trv_ord_msg.m > $(MODEL_OUT)/trv_ord_msg_plan_s1.m
	$(call run_model,$(MODEL_OUT)/trv_ord_msg_plan_s1.m,trv_ord_msg_plan_s1,fail)
	sed -e '$(PLAN)' -e 's/^  SCENARIO : 0;/  SCENARIO : 2;/' $(MURPHI_DIR)/trv_ord_msg.m > $(MODEL_OUT)/trv_ord_msg_plan_s2.m
	$(call run_model,$(MODEL_OUT)/trv_ord_msg_plan_s2.m,trv_ord_msg_plan_s2,fail)
	sed '$(PLAN)' $(MURPHI_DIR)/trv_ord_pipe.m > $(MODEL_OUT)/trv_ord_pipe_plan.m
	$(call run_model,$(MODEL_OUT)/trv_ord_pipe_plan.m,trv_ord_pipe_plan,fail)
