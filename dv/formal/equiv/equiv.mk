# Test-off equivalence of the scan-wrapped demonstrator partition

EQY ?= eqy
EQUIV_DIR := dv/formal/equiv
EQUIV_BUILD := $(BUILD)/equiv
EQUIV_JOBS ?= $(JOBS)

.PHONY: equiv

# eqy exits 0 only when every partition is proved, and the log must also end in PASS
equiv:
	@mkdir -p $(EQUIV_BUILD)
	@$(EQY) -f -j $(EQUIV_JOBS) -d $(EQUIV_BUILD)/partition $(EQUIV_DIR)/partition.eqy \
	  > $(EQUIV_BUILD)/partition.log 2>&1; rc=$$?; \
	  proved=$$(grep -c "Successfully proved equivalence of partition" $(EQUIV_BUILD)/partition.log); \
	  grep -E "ERROR|Failed to prove|DONE" $(EQUIV_BUILD)/partition.log | sed 's/^.*\] //'; \
	  if [ $$rc -eq 0 ] && grep -q "DONE (PASS" $(EQUIV_BUILD)/partition.log; then \
	    echo "equiv passed ($$proved partitions proved)"; \
	  else echo "equiv FAILED, see $(EQUIV_BUILD)/partition.log"; exit 1; fi
