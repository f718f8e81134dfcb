# floor of kb_sched at the proof size by k-induction, with a steady and a moving window, and covers of the first interval
SBY ?= sby
SCHED_FORMAL := $(BUILD)/formal/sched
SCHED_FORMAL_TASKS := floor0 floor1 leave0 leave1 reach0 reach1
SCHED_FORMAL_TIMEOUT ?= 900

FORMAL_TARGETS += formal-sched

.PHONY: formal-sched
formal-sched:
	@mkdir -p $(SCHED_FORMAL)
	@prove=$$(sed -n 's/^prove: depth //p' dv/formal/sched/floor.sby); \
	reach=$$(sed -n 's/^reach: depth //p' dv/formal/sched/floor.sby); \
	test -n "$$prove" -a -n "$$reach" || { echo "formal-sched: no depth in floor.sby"; exit 1; }; \
	status=0; for task in $(SCHED_FORMAL_TASKS); do \
		case $$task in floor* | leave*) kind="k-induction, depth $$prove";; *) kind="cover, depth $$reach";; esac; \
		timeout $(SCHED_FORMAL_TIMEOUT) $(SBY) -f dv/formal/sched/floor.sby -d $(SCHED_FORMAL)/$$task $$task \
			> $(SCHED_FORMAL)/$$task.log 2>&1; \
		if grep -q "DONE (PASS" $(SCHED_FORMAL)/$$task.log; then result=pass; else result=FAIL; status=1; fi; \
		echo "formal-sched $$task ($$kind): $$result"; \
	done; exit $$status
