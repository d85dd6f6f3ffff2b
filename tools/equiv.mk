# Equivalence of the synthesized and routed netlists with eqcheck, outside CI

EQUIV_BUILD := $(BUILD)/equiv
EQCHECK ?= eqcheck
EQUIV_SYN_THREADS ?= 3
EQUIV_THREADS ?= 2
EQUIV_BUDGET ?= 1800
EQUIV_ENV = BUILD=$(BUILD) GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) EQUIV_SYN_THREADS=$(EQUIV_SYN_THREADS) \
  EQUIV_THREADS=$(EQUIV_THREADS) EQUIV_BUDGET=$(EQUIV_BUDGET)

# One block: name, top, parameters, file lists, reset inputs, clocks
define equiv_block
$(EQUIV_BUILD)/$(1)/result.txt: $(filter %.v,$(call syn_words,$(4),)) $(4) tools/synth.tcl tools/equiv_synth.tcl \
  tools/equiv_block.sh syn/constraints.sdc $(SYN_BUILD)/flow.vars
	mkdir -p $(EQUIV_BUILD)
	$(EQUIV_ENV) bash tools/equiv_block.sh $(1) $(2) $(if $(strip $(3)),$(strip $(3)),-) $(if $(strip $(5)),$(subst $(space),$(comma),$(strip $(5))),-) \
	  $(subst $(space),$(comma),$(strip $(6))) synth -- $(call syn_words,$(4),)
endef
space := $(subst ,, )

$(foreach unit,$(SYN_PRESENT),$(eval $(call equiv_block,$(unit),vdl_$(unit),,rtl/common.f rtl/$(unit)/$(unit).f, \
  rst_n $(if $(filter obs,$(unit)),trst_n),clk $(if $(filter obs,$(unit)),tck))))
$(foreach block,$(SYN_COMMON),$(eval $(call equiv_block,common/$(call syn_field,$(block),1), \
  $(call syn_field,$(block),2),$(subst $(space),$(comma),$(strip $(call syn_field,$(block),3))),rtl/common.f, \
  $(call syn_field,$(block),4),clk)))

# The routed netlist of the block that make pnr lays out, against the same reference
EQUIV_ROUTED := $(PNR_WORK)/results/asap7/$(PNR_NICKNAME)/base/6_final.v
EQUIV_ROUTED_TOP = $(word 2,$(subst :, ,$(filter $(notdir $(PNR_BLOCK)):%,$(SYN_COMMON))))

$(EQUIV_ROUTED):
	$(MAKE) --no-print-directory -j1 pnr SYN_THREADS=$(EQUIV_THREADS)

$(EQUIV_BUILD)/$(PNR_BLOCK)-routed/result.txt: $(EQUIV_BUILD)/$(PNR_BLOCK)/result.txt $(EQUIV_ROUTED)
	$(EQUIV_ENV) bash tools/equiv_block.sh $(PNR_BLOCK)-routed $(EQUIV_ROUTED_TOP) - - clk $(EQUIV_ROUTED) --

EQUIV_RESULTS := $(foreach block,$(SYN_COMMON),$(EQUIV_BUILD)/common/$(call syn_field,$(block),1)/result.txt) \
  $(EQUIV_BUILD)/$(PNR_BLOCK)-routed/result.txt $(foreach unit,$(SYN_PRESENT),$(EQUIV_BUILD)/$(unit)/result.txt)
