# Claim ownership proof

ASSIGN_FORMAL_DIR := $(BUILD)/formal/assign
ASSIGN_FORMAL_TASKS ?= prove cover
SBY ?= sby

.PHONY: formal-assign

# Run the tasks side by side, then judge each from its own log
formal-assign:
	@mkdir -p $(ASSIGN_FORMAL_DIR)
	@for task in $(ASSIGN_FORMAL_TASKS); do \
	  log=$(abspath $(ASSIGN_FORMAL_DIR))/$$task.log; \
	  echo "formal-assign: sby task $$task started"; \
	  ( cd dv/formal/assign && TMPDIR=/tmp $(SBY) -f -d $(abspath $(ASSIGN_FORMAL_DIR))/$$task \
	    apv_assign.sby $$task ) > $$log 2>&1 & \
	done; \
	wait; \
	status=0; \
	for task in $(ASSIGN_FORMAL_TASKS); do \
	  log=$(abspath $(ASSIGN_FORMAL_DIR))/$$task.log; \
	  echo "formal-assign: sby task $$task"; \
	  grep -E "summary: +(engine|failed|reached|Elapsed clock)|DONE" $$log | sed 's/^SBY *[0-9:]* *//'; \
	  if ! grep -q "DONE (PASS" $$log; then \
	    echo "formal-assign: $$task FAILED, see $$log"; status=1; \
	  fi; \
	done; \
	exit $$status
