# Concurrent forms of the formal properties, run in poppy under random stimulus

POPPY ?= poppy
FORMAL_SIM_SEEDS ?= 1 2 3
FORMAL_SIM_JOBS ?= 2

.PHONY: formal-sim

formal-sim:
	POPPY="$(POPPY)" BUILD="$(BUILD)" FORMAL_SIM_JOBS="$(FORMAL_SIM_JOBS)" \
		bash tools/formal_sim.sh $(FORMAL_SIM_SEEDS)
