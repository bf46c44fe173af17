# Formal proofs. make formal runs every proof in turn and fails unless each one passes.
include formal/dump_queue/dump_queue.mk
include formal/rings/rings.mk
include formal/equiv/equiv.mk

FORMAL_PROOFS := formal-context formal-dump-queue formal-sched formal-rings formal-equiv

.PHONY: formal formal-context formal-sched

formal:
	@formal/run_all.sh $(BUILD)/formal/logs $(FORMAL_PROOFS)

formal-context:
	@$(MAKE) --no-print-directory -f formal/context/Makefile OUT=$(BUILD)/formal/context

formal-sched:
	@$(MAKE) --no-print-directory -f formal/sched/Makefile OUT=$(BUILD)/formal/sched
