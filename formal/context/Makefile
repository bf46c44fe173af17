# Channel isolation proof of the context store. Run from the repository root:
#   make -f formal/context/Makefile OUT=build/formal/context
OUT ?= build/formal/context
SBY ?= sby

.PHONY: formal-context

formal-context:
	@rm -rf $(OUT); mkdir -p $(OUT)
	@cd formal/context && $(SBY) -f -d $(abspath $(OUT))/prove context.sby prove > $(abspath $(OUT))/sby.log 2>&1 || true
	@cp $(OUT)/prove/status $(OUT)/status 2>/dev/null || echo 'FAIL no status' > $(OUT)/status
	@cat $(OUT)/status
	@grep -q '^PASS' $(OUT)/status
