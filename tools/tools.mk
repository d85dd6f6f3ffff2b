# Targets that call the team's synthesis tool

GATESYN ?= gatesyn

.PHONY: elab

# Reads the whole design and refuses latches, loops, undriven and multiply driven nets
elab:
	mkdir -p $(BUILD)/elab
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches -f $(RTL_FILES) > $(BUILD)/elab/lint.log 2>&1; \
	  status=$$?; cat $(BUILD)/elab/lint.log; exit $$status
