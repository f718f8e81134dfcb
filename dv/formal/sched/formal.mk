# floor of kb_sched at the proof size, bounded to the end of the first interval
SBY ?= sby
SCHED_FORMAL := $(BUILD)/formal/sched
SCHED_FORMAL_TASKS := floor0 floor1 reach0 reach1
SCHED_FORMAL_TIMEOUT ?= 900

FORMAL_TARGETS += formal-sched

.PHONY: formal-sched
formal-sched:
	@mkdir -p $(SCHED_FORMAL)
	@depth=$$(sed -n 's/^depth //p' dv/formal/sched/floor.sby); \
	test -n "$$depth" || { echo "formal-sched: no depth in floor.sby"; exit 1; }; \
	status=0; for task in $(SCHED_FORMAL_TASKS); do \
		timeout $(SCHED_FORMAL_TIMEOUT) $(SBY) -f dv/formal/sched/floor.sby -d $(SCHED_FORMAL)/$$task $$task \
			> $(SCHED_FORMAL)/$$task.log 2>&1; \
		if grep -q "DONE (PASS" $(SCHED_FORMAL)/$$task.log; then result=pass; else result=FAIL; status=1; fi; \
		echo "formal-sched $$task (bounded, depth $$depth): $$result"; \
	done; exit $$status
