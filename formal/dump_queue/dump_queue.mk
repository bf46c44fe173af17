# Dump queue check. Run from the repository root with make -f formal/dump_queue/dump_queue.mk,
# or include it in another makefile.
BUILD ?= build

.PHONY: formal-dump-queue

formal-dump-queue:
	@formal/dump_queue/run.sh $(abspath $(BUILD))/formal/dump_queue
