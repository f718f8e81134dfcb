BUILD ?= build

MODEL_DIR := $(BUILD)/model-murphi
MODEL_TIMEOUT ?= 300
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_THREADS ?= 2
RUMUR_FLAGS := --threads $(MODEL_THREADS) --deadlock-detection stuck \
  --counterexample-trace diff

MODEL_NAMES := kb_tag kb_supd_pipe
MODEL_PLAN := model/plan.txt

.PHONY: model model-plan
.PRECIOUS: $(MODEL_DIR)/%.c

$(MODEL_DIR):
	mkdir -p $@

$(MODEL_DIR)/%.c: model/%.m | $(MODEL_DIR)
	$(RUMUR) --quiet $(RUMUR_FLAGS) --output $@ $<

$(MODEL_DIR)/%: $(MODEL_DIR)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

model: $(addprefix $(MODEL_DIR)/,$(MODEL_NAMES))
	@status=0; \
	for name in $(MODEL_NAMES); do \
	  sh model/run_model.sh $(MODEL_DIR)/$$name $(MODEL_DIR)/$$name.log \
	    $(MODEL_TIMEOUT) || status=1; \
	done; \
	exit $$status

# each planted fault is applied to a copy in the build directory
model-plan: | $(MODEL_DIR)
	@grep -v '^#' $(MODEL_PLAN) | { \
	  status=0; \
	  while IFS='|' read -r name source expr expect; do \
	    out=$(MODEL_DIR)/plan-$$name; \
	    sed "$$expr" model/$$source.m >$$out.m; \
	    if cmp -s $$out.m model/$$source.m; then \
	      echo "plan-$$name: FAIL, the fault does not apply"; status=1; continue; \
	    fi; \
	    $(RUMUR) --quiet $(RUMUR_FLAGS) --output $$out.c $$out.m && \
	    $(MODEL_CC) $(MODEL_CFLAGS) -o $$out $$out.c -lpthread && \
	    sh model/run_model.sh $$out $$out.log $(MODEL_TIMEOUT) "$$expect" || status=1; \
	  done; \
	  exit $$status; \
	}
