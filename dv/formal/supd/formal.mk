# kb_supd neither loses nor duplicates a flip or a delta: its parts proved alone, the unit
# bounded at the depth in supd.sby, and a cover of full write and result queues within that depth
SBY ?= sby
SUPD_FORMAL := $(BUILD)/formal/supd
SUPD_FORMAL_TASKS := apply judge lanequeue flipqueue unit reach
SUPD_FORMAL_TIMEOUT ?= 900

FORMAL_TARGETS += formal-supd

.PHONY: formal-supd
formal-supd:
	@mkdir -p $(SUPD_FORMAL)
	@depth=$$(sed -n 's/^unit: depth //p' dv/formal/supd/supd.sby); \
	reach=$$(sed -n 's/^reach: depth //p' dv/formal/supd/supd.sby); \
	test -n "$$depth" -a -n "$$reach" || { echo "formal-supd: no depth in supd.sby"; exit 1; }; \
	status=0; for task in $(SUPD_FORMAL_TASKS); do \
		case $$task in unit) kind="bounded proof, depth $$depth";; reach) kind="cover, depth $$reach";; \
			*) kind="unbounded proof";; esac; \
		timeout $(SUPD_FORMAL_TIMEOUT) $(SBY) -f dv/formal/supd/supd.sby -d $(SUPD_FORMAL)/$$task $$task \
			> $(SUPD_FORMAL)/$$task.log 2>&1; \
		if grep -q "DONE (PASS" $(SUPD_FORMAL)/$$task.log; then result=pass; else result=FAIL; status=1; fi; \
		echo "formal-supd $$task ($$kind): $$result"; \
	done; exit $$status
