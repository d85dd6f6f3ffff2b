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

# Routed netlists of make pnr, each against the reference and hints of its synthesized block.
# A block without a routed netlist is laid out first, outside the jobserver. A layout that misses
# its timing checks still gives a netlist to prove.
EQUIV_ROUTED_BLOCKS ?= $(PNR_BLOCKS)
equiv_routed_netlist = $(PNR_WORK)/results/asap7/$(subst /,_,$(1))/base/6_final.v
equiv_routed_top = $(if $(filter common/%,$(1)),$(call syn_field,$(filter $(notdir $(1)):%,$(SYN_COMMON)),2), \
  vdl_$(subst /,_,$(1)))
equiv_routed_clocks = $(if $(filter common/%,$(1)),clk,$(call equiv_unit_clocks,$(firstword $(subst /, ,$(1)))))

define equiv_routed
$(call equiv_routed_netlist,$(1)):
	$(MAKE) --no-print-directory -j1 pnr PNR_BLOCK=$(1) SYN_THREADS=$(EQUIV_THREADS) || test -f $$@

$(EQUIV_BUILD)/$(1)-routed/result.txt: $(EQUIV_BUILD)/$(1)/result.txt $(call equiv_routed_netlist,$(1))
	$(EQUIV_ENV) bash tools/equiv_block.sh $(1)-routed $(strip $(call equiv_routed_top,$(1))) - - \
	  $(call equiv_list,$(call equiv_routed_clocks,$(1))) - $(call equiv_routed_netlist,$(1)) --
endef
$(foreach block,$(EQUIV_ROUTED_BLOCKS),$(eval $(call equiv_routed,$(block))))
EQUIV_ROUTED_RESULTS := $(foreach block,$(EQUIV_ROUTED_BLOCKS),$(EQUIV_BUILD)/$(block)-routed/result.txt)

EQUIV_RESULTS := $(foreach block,$(SYN_COMMON),$(EQUIV_BUILD)/common/$(call syn_field,$(block),1)/result.txt) \
  $(EQUIV_ROUTED_RESULTS) $(foreach unit,$(SYN_PRESENT),$(call equiv_unit_results,$(unit)))

# The routed netlists alone, such as make equiv-routed EQUIV_ROUTED_BLOCKS=sq/fetch
.PHONY: equiv-routed
equiv-routed: $(EQUIV_ROUTED_RESULTS)
	@cat $^ > $(EQUIV_BUILD)/routed.txt
	@cat $(EQUIV_BUILD)/routed.txt
	@awk '$$2 == "proved" { proved++ } $$2 != "proved" { failed++ } \
	  END { printf "%d proved, %d failed\n", proved, failed; exit failed > 0 }' $(EQUIV_BUILD)/routed.txt

# One unit alone, such as make equiv-sq. A unit proved in parts also gets its whole netlist, the
# top with each box filled by the netlist that was proved for it.
.PHONY: $(addprefix equiv-,$(SYN_PRESENT))
$(foreach unit,$(SYN_PRESENT),$(eval equiv-$(unit): $(call equiv_unit_results,$(unit)) ; \
  @cat $$^; ! grep -qv '^[^ ]* proved ' $$^ $(if $(EQUIV_PARTS_$(unit)),&& cat $$(^:result.txt=syn/netlist.v) \
  > $(EQUIV_BUILD)/$(unit)/netlist.v)))
