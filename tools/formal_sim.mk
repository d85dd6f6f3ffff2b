# Concurrent forms of the formal properties, run in poppy under random stimulus

POPPY ?= poppy
FORMAL_SIM_SEEDS ?= 1 2 3

.PHONY: formal-sim

formal-sim:
	POPPY="$(POPPY)" BUILD="$(BUILD)" bash tools/formal_sim.sh $(FORMAL_SIM_SEEDS)
