BUILD ?= build

MODEL_DIR := $(BUILD)/model-murphi
MODEL_TIMEOUT ?= 300
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
RUMUR_FLAGS := --deadlock-detection stuck --counterexample-trace diff

MODEL_NAMES := kb_tag kb_supd_pipe

# plan variants: the fixes turned off, each with the property it breaks
MODEL_PLAN := kb_tag-change kb_supd_pipe-change kb_supd_pipe-forward
MODEL_PLAN_kb_tag-change := kb_tag:FIX_CHANGE:flipped without an error
MODEL_PLAN_kb_supd_pipe-change := kb_supd_pipe:FIX_CHANGE:flipped without an error
MODEL_PLAN_kb_supd_pipe-forward := kb_supd_pipe:FIX_FORWARD:pipeline loses no delta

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

# single thread, so that the traces are the shortest ones
model-plan: | $(MODEL_DIR)
	@status=0; \
	for variant in $(MODEL_PLAN); do \
	  case $$variant in \
	    kb_tag-change) spec="$(MODEL_PLAN_kb_tag-change)" ;; \
	    kb_supd_pipe-change) spec="$(MODEL_PLAN_kb_supd_pipe-change)" ;; \
	    kb_supd_pipe-forward) spec="$(MODEL_PLAN_kb_supd_pipe-forward)" ;; \
	  esac; \
	  source=$${spec%%:*}; rest=$${spec#*:}; flag=$${rest%%:*}; expect=$${rest#*:}; \
	  out=$(MODEL_DIR)/plan-$$variant; \
	  sed "s/$$flag : true;/$$flag : false;/" model/$$source.m >$$out.m && \
	  $(RUMUR) --quiet --threads 1 $(RUMUR_FLAGS) --output $$out.c $$out.m && \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $$out $$out.c -lpthread && \
	  sh model/run_model.sh $$out $$out.log $(MODEL_TIMEOUT) "$$expect" || status=1; \
	done; \
	exit $$status
