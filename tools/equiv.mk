# Equivalence of the synthesized and routed netlists with eqcheck, outside CI

EQUIV_BUILD := $(BUILD)/equiv
EQCHECK ?= eqcheck
EQUIV_SYN_THREADS ?= 3
EQUIV_THREADS ?= 2
EQUIV_BUDGET ?= 1800
EQUIV_CHECK_SLOTS ?= 1
EQUIV_ENV = BUILD=$(BUILD) GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) EQUIV_SYN_THREADS=$(EQUIV_SYN_THREADS) \
  EQUIV_THREADS=$(EQUIV_THREADS) EQUIV_BUDGET=$(EQUIV_BUDGET) EQUIV_CHECK_SLOTS=$(EQUIV_CHECK_SLOTS)

# Units proved in parts: the top module with these children as boxes, then each child alone.
# vdl_sq whole leaves most of its compare points open at the budget.
EQUIV_PARTS_sq := main fetch prep rdjob issue cmpl retx
EQUIV_WHOLE := $(foreach unit,$(SYN_PRESENT),$(if $(EQUIV_PARTS_$(unit)),,$(unit)))
EQUIV_SPLIT := $(filter-out $(EQUIV_WHOLE),$(SYN_PRESENT))

# One block: name, top, parameters, file lists, reset inputs, clocks, boxes
define equiv_block
$(EQUIV_BUILD)/$(1)/result.txt: $(filter %.v,$(call syn_words,$(4),)) $(4) tools/synth.tcl tools/equiv_synth.tcl \
  tools/equiv_block.sh syn/constraints.sdc $(SYN_BUILD)/flow.vars
	mkdir -p $(EQUIV_BUILD)
	$(EQUIV_ENV) bash tools/equiv_block.sh $(1) $(2) $(call equiv_list,$(3)) $(call equiv_list,$(5)) \
	  $(call equiv_list,$(6)) $(call equiv_list,$(7)) synth -- $(call syn_words,$(4),)
endef
space := $(subst ,, )
equiv_list = $(if $(strip $(1)),$(subst $(space),$(comma),$(strip $(1))),-)
equiv_unit_resets = rst_n $(if $(filter obs,$(1)),trst_n)
equiv_unit_clocks = clk $(if $(filter obs,$(1)),tck)

$(foreach unit,$(EQUIV_WHOLE),$(eval $(call equiv_block,$(unit),vdl_$(unit),,rtl/common.f rtl/$(unit)/$(unit).f, \
  $(call equiv_unit_resets,$(unit)),$(call equiv_unit_clocks,$(unit)),)))
$(foreach unit,$(EQUIV_SPLIT),$(eval $(call equiv_block,$(unit)/top,vdl_$(unit),,rtl/common.f rtl/$(unit)/$(unit).f, \
  $(call equiv_unit_resets,$(unit)),$(call equiv_unit_clocks,$(unit)), \
  $(foreach part,$(EQUIV_PARTS_$(unit)),vdl_$(unit)_$(part)))))
$(foreach unit,$(EQUIV_SPLIT),$(foreach part,$(EQUIV_PARTS_$(unit)),$(eval $(call equiv_block,$(unit)/$(part), \
  vdl_$(unit)_$(part),,rtl/common.f rtl/$(unit)/$(unit).f,$(call equiv_unit_resets,$(unit)), \
  $(call equiv_unit_clocks,$(unit)),))))
$(foreach block,$(SYN_COMMON),$(eval $(call equiv_block,common/$(call syn_field,$(block),1), \
  $(call syn_field,$(block),2),$(call syn_field,$(block),3),rtl/common.f, \
  $(call syn_field,$(block),4),clk,)))

# Results of one unit, for make equiv-<unit>
equiv_unit_results = $(if $(EQUIV_PARTS_$(1)),$(foreach part,top $(EQUIV_PARTS_$(1)),$(EQUIV_BUILD)/$(1)/$(part)/result.txt), \
  $(EQUIV_BUILD)/$(1)/result.txt)

# The routed netlist of the block that make pnr lays out, against the same reference
EQUIV_ROUTED := $(PNR_WORK)/results/asap7/$(PNR_NICKNAME)/base/6_final.v
EQUIV_ROUTED_TOP = $(word 2,$(subst :, ,$(filter $(notdir $(PNR_BLOCK)):%,$(SYN_COMMON))))

$(EQUIV_ROUTED):
	$(MAKE) --no-print-directory -j1 pnr SYN_THREADS=$(EQUIV_THREADS)

$(EQUIV_BUILD)/$(PNR_BLOCK)-routed/result.txt: $(EQUIV_BUILD)/$(PNR_BLOCK)/result.txt $(EQUIV_ROUTED)
	$(EQUIV_ENV) bash tools/equiv_block.sh $(PNR_BLOCK)-routed $(EQUIV_ROUTED_TOP) - - clk - $(EQUIV_ROUTED) --

EQUIV_RESULTS := $(foreach block,$(SYN_COMMON),$(EQUIV_BUILD)/common/$(call syn_field,$(block),1)/result.txt) \
  $(EQUIV_BUILD)/$(PNR_BLOCK)-routed/result.txt $(foreach unit,$(SYN_PRESENT),$(call equiv_unit_results,$(unit)))

# One unit alone, such as make equiv-sq. A unit proved in parts also gets its whole netlist, the
# top with each box filled by the netlist that was proved for it.
.PHONY: $(addprefix equiv-,$(SYN_PRESENT))
$(foreach unit,$(SYN_PRESENT),$(eval equiv-$(unit): $(call equiv_unit_results,$(unit)) ; \
  @cat $$^; ! grep -qv '^[^ ]* proved ' $$^ $(if $(EQUIV_PARTS_$(unit)),&& cat $$(^:result.txt=syn/netlist.v) \
  > $(EQUIV_BUILD)/$(unit)/netlist.v)))
