# kb_supd neither loses nor duplicates a flip or a delta, bounded at the depth in supd.sby
FORMAL_TARGETS += formal-supd

.PHONY: formal-supd
formal-supd:
	@mkdir -p $(BUILD)/formal/supd
	@sby -f -d $(BUILD)/formal/supd/run dv/formal/supd/supd.sby > $(BUILD)/formal/supd/sby.log 2>&1; \
	  status=$$?; tail -4 $(BUILD)/formal/supd/sby.log; \
	  grep -q "DONE (PASS" $(BUILD)/formal/supd/sby.log || { echo "formal-supd: proof did not pass"; exit 1; }; \
	  echo "formal-supd: bounded proof, depth $$(sed -n 's/^depth //p' dv/formal/supd/supd.sby) cycles"; \
	  exit $$status
