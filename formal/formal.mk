# Formal proofs, run by SymbiYosys outside CI. Each target fails unless its proof passes.
include formal/dump_queue/dump_queue.mk
include formal/rings/rings.mk
include formal/equiv/equiv.mk

.PHONY: formal formal-context formal-sched

formal: formal-dump-queue formal-context formal-sched formal-rings formal-equiv

formal-context:
	@$(MAKE) --no-print-directory -f formal/context/Makefile OUT=$(BUILD)/formal/context

formal-sched:
	@$(MAKE) --no-print-directory -f formal/sched/Makefile OUT=$(BUILD)/formal/sched
