# Channel isolation proof of the context store. Run from the repository root:
#   make -f formal/context/Makefile OUT=build/formal/context
OUT ?= build/formal/context
SBY ?= sby

.PHONY: formal-context

# The cover shows that a touched channel's state can change, so the proof is not vacuous. A task
# passes only on a PASS status.
formal-context:
	@rm -rf $(OUT); mkdir -p $(OUT)
	@status=0; \
	for task in prove cover; do \
	  (cd formal/context && $(SBY) -f -d $(abspath $(OUT))/$$task context.sby $$task > $(abspath $(OUT))/$$task.log 2>&1); \
	  result=$$(cat $(OUT)/$$task/status 2>/dev/null || echo "ERROR no status"); \
	  echo "context $$task: $$result"; \
	  [ "$${result%% *}" = PASS ] || status=1; \
	done; \
	exit $$status
