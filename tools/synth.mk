# Synthesis with gatesyn and layout with laypnr under the OpenROAD flow scripts

GATESYN ?= gatesyn
LAYPNR ?= laypnr
SYN_CONFIG := $(CURDIR)/syn/config.mk
SYN_BUILD := $(BUILD)/syn
SYN_THREADS ?= $(shell nproc)
SYN_UNITS := ctx dma host sq sched txb rxp mpt rxo loss tmr obs
SYN_PRESENT := $(foreach unit,$(SYN_UNITS),$(if $(wildcard rtl/$(unit)/$(unit).f),$(unit)))
SYN_MISSING := $(filter-out $(SYN_PRESENT),$(SYN_UNITS))

# Common library blocks at the sizes the units use: name, top, parameters, reset ("-" for none)
SYN_COMMON := \
  crc32_64:vdl_crc32_64:-:rst_n \
  find_next_1024:vdl_find_next:N=1024,IDX_W=10:- \
  pri_enc_1024:vdl_pri_enc:N=1024,IDX_W=10:- \
  rr_arb_8:vdl_rr_arb:N=8:rst_n \
  fifo_64x8:vdl_fifo:WIDTH=64,DEPTH=8,ADDR_W=3:rst_n \
  fifo_ram_512x128:vdl_fifo_ram:WIDTH=512,DEPTH=128,ADDR_W=7:rst_n \
  skid_512:vdl_skid:WIDTH=512:rst_n \
  ram_1p_64x1024:vdl_ram_1p:WIDTH=64,DEPTH=1024,ADDR_W=10:-

# Settings of the flow for the platform, read once from syn/config.mk, and the macro views
SYN_FLOW_VARS := WC_LIB_FILES TECH_LEF SC_LEF ADDITIONAL_LEFS DONT_USE_CELLS PLATFORM_DIR VDL_MACROS
SYN_MACRO_VIEWS := $(abspath $(SYN_BUILD)/macros)

$(SYN_BUILD)/flow.vars: syn/config.mk syn/macro_views.py
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(@D)
	for name in $(SYN_FLOW_VARS); do \
	  value=$$($(MAKE) --no-print-directory -s -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(SYN_CONFIG) VDL_MACRO_VIEWS=$(SYN_MACRO_VIEWS) print-$$name \
	    | sed -n "s/^$$name: //p"); \
	  test -n "$$value" || { echo "the flow gives no $$name"; exit 1; }; \
	  echo "$$name='$$value'"; \
	done > $@.partial
	rm -rf $(SYN_MACRO_VIEWS)
	. $@.partial && python3 syn/macro_views.py "$$PLATFORM_DIR/lef" $(SYN_MACRO_VIEWS) $$VDL_MACROS
	mv $@.partial $@

# One block: name, top, parameters, file lists, reset inputs, further sources
syn_field = $(filter-out -,$(subst $(comma), ,$(word $(2),$(subst :, ,$(1)))))
syn_words = $(shell cat $(1)) +incdir+rtl/include $(2)
comma := ,

define syn_block
$(SYN_BUILD)/$(1)/report.txt: $(filter %.v,$(call syn_words,$(4),$(6))) $(4) tools/synth.tcl syn/constraints.sdc $(SYN_BUILD)/flow.vars
	mkdir -p $(SYN_BUILD)/$(1)
	rm -f $$@
	. $(SYN_BUILD)/flow.vars && $(GATESYN) tools/synth.tcl -top $(2) -name $(1) \
	  -out $(SYN_BUILD)/$(1) -libs "$$$$WC_LIB_FILES" \
	  -lefs "$$$$TECH_LEF $$$$SC_LEF $$$$ADDITIONAL_LEFS" -dont_use "$$$$DONT_USE_CELLS" \
	  -sdc syn/constraints.sdc -threads $(SYN_THREADS) $(foreach reset,$(5),-reset $(reset)) \
	  $(foreach parameter,$(3),-param $(parameter)) -- $(call syn_words,$(4),$(6)) \
	  > $(SYN_BUILD)/$(1)/synth.log 2>&1 || { tail -n 20 $(SYN_BUILD)/$(1)/synth.log; exit 1; }
	@grep -E '^Note: \[FLOW-04[02]\]' $(SYN_BUILD)/$(1)/synth.log
	@! grep -E '^Warning: \[SDC-' $(SYN_BUILD)/$(1)/synth.log || { rm -f $$@; exit 1; }
	@margin=$$$$(sed -n 's/.*a build for speed would have some \(-\{0,1\}[0-9]*\) ps to spare.*/\1 ps/p' \
	  $(SYN_BUILD)/$(1)/synth.log); echo "speed build margin $$$${margin:-not given}" >> $$@
endef

$(foreach unit,$(SYN_PRESENT),$(eval $(call syn_block,$(unit),vdl_$(unit),,rtl/common.f \
  rtl/$(unit)/$(unit).f,rst_n $(if $(filter obs,$(unit)),trst_n),)))
$(foreach block,$(SYN_COMMON),$(eval $(call syn_block,common/$(call syn_field,$(block),1), \
  $(call syn_field,$(block),2),$(call syn_field,$(block),3),rtl/common.f, \
  $(call syn_field,$(block),4),)))
# vdl_sq is far past 40,000 cells, so its parts are also built on their own for layout
SYN_SQ_PARTS := main fetch prep rdjob issue cmpl retx
$(foreach part,$(SYN_SQ_PARTS),$(eval $(call syn_block,sq/$(part),vdl_sq_$(part),,rtl/common.f \
  rtl/sq/sq.f,rst_n,)))
$(eval $(call syn_block,top,vdl_top,,rtl/common.f $(foreach unit,$(SYN_UNITS),rtl/$(unit)/$(unit).f), \
  rst_n trst_n,rtl/vdl_top.v))

SYN_COMMON_REPORTS := $(foreach block,$(SYN_COMMON),$(SYN_BUILD)/common/$(call syn_field,$(block),1)/report.txt)
SYN_REPORTS := $(foreach unit,$(SYN_PRESENT),$(SYN_BUILD)/$(unit)/report.txt) $(SYN_BUILD)/common/report.txt

$(SYN_BUILD)/common/report.txt: $(SYN_COMMON_REPORTS)
	cat $^ > $@

.PHONY: synth synth-units synth-top

# Every unit on its own, then the whole vdl_top at full size
synth: synth-units synth-top
	@for report in $(SYN_REPORTS) $(SYN_BUILD)/top/report.txt; do \
	  awk '/^block /{block=$$2} /^worst setup slack/{print block, $$4, $$5}' $$report; \
	done | tee $(SYN_BUILD)/summary.txt

synth-units: $(SYN_REPORTS)

synth-top: $(if $(SYN_MISSING),,$(SYN_BUILD)/top/report.txt)
	@test -z "$(SYN_MISSING)" || { echo "vdl_top needs file lists for: $(SYN_MISSING)"; exit 1; }

# Layout of one synthesized block, from its netlist, then the sign-off checks at both corners
PNR_BLOCK ?= common/crc32_64
PNR_WORK := $(abspath $(SYN_BUILD)/pnr)
PNR_NICKNAME := $(subst /,_,$(PNR_BLOCK))
PNR_REPORTS := $(PNR_WORK)/reports/asap7/$(PNR_NICKNAME)/base
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) \
  DESIGN_NICKNAME=$(PNR_NICKNAME) WORK_HOME=$(PNR_WORK) NUM_CORES=$(SYN_THREADS) \
  VDL_MACRO_VIEWS=$(SYN_MACRO_VIEWS) OPENROAD_EXE=$$(command -v $(LAYPNR)) SYNTH_NETLIST_FILES=$(abspath $(SYN_BUILD)/$(PNR_BLOCK)/netlist.v)

.PHONY: pnr
pnr: $(SYN_BUILD)/$(PNR_BLOCK)/report.txt
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@command -v $(LAYPNR) > /dev/null || { echo "$(LAYPNR) is not installed"; exit 1; }
	rm -rf $(foreach stage,logs objects reports results,$(PNR_WORK)/$(stage)/asap7/$(PNR_NICKNAME))
	mkdir -p $(PNR_WORK)
	top=$$(sed -n 's/^block .* (top \(.*\))$$/\1/p' $<); test -n "$$top" || exit 1; \
	$(PNR_FLOW) DESIGN_NAME=$$top finish > $(PNR_WORK)/$(PNR_NICKNAME).log 2>&1; flow=$$?; \
	$(PNR_FLOW) DESIGN_NAME=$$top RUN_SCRIPT=$(CURDIR)/tools/pnr_check.tcl \
	  RUN_LOG_NAME_STEM=pnr_check run > /dev/null 2>&1; \
	cat $(PNR_REPORTS)/pnr_check.txt || exit 1; \
	test $$flow -eq 0 || { echo "the flow stopped, see $(PNR_WORK)/$(PNR_NICKNAME).log"; exit 1; }
	@test "$$(tail -n 1 $(PNR_REPORTS)/pnr_check.txt)" = pass

# Table of the layout checks, for the blocks in syn/README.rst
PNR_BLOCKS ?= \
  common/crc32_64 common/rr_arb_8 common/fifo_64x8 common/skid_512 \
  common/find_next_1024 common/ram_1p_64x1024 common/fifo_ram_512x128 loss \
  txb ctx dma tmr \
  obs rxp host common/pri_enc_1024 \
  rxo sq/fetch sq/main sq/rdjob \
  sq/prep sq/issue sq/cmpl sq/retx \
  sched mpt

.PHONY: pnr-summary
pnr-summary:
	@tools/pnr_summary.sh $(SYN_BUILD) $(PNR_BLOCKS)
