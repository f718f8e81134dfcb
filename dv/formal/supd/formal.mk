# kb_supd neither loses nor duplicates a flip or a delta: the parts of an apply path proved
# alone, each assuming only what the proofs of its drivers assert, and the whole path proved
# from the parts
SBY ?= sby
SUPD_FORMAL := $(BUILD)/formal/supd
SUPD_FORMAL_TASKS := apply judge flip carrier room lanebank flipbank glue backlog
SUPD_FORMAL_TIMEOUT ?= 900

FORMAL_TARGETS += formal-supd

.PHONY: formal-supd
formal-supd:
	@mkdir -p $(SUPD_FORMAL)
	@status=0; for task in $(SUPD_FORMAL_TASKS); do \
		timeout $(SUPD_FORMAL_TIMEOUT) $(SBY) -f dv/formal/supd/supd.sby -d $(SUPD_FORMAL)/$$task $$task \
			> $(SUPD_FORMAL)/$$task.log 2>&1; \
		if grep -q "DONE (PASS" $(SUPD_FORMAL)/$$task.log; then result=pass; else result=FAIL; status=1; fi; \
		echo "formal-supd $$task (unbounded proof): $$result"; \
	done; exit $$status
