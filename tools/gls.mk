# Gate-level runs of the synthesized vdl_top with poppy, outside CI

POPPY ?= poppy
GLS_BUILD := $(BUILD)/gls
GLS_NETLIST := $(SYN_BUILD)/top/netlist.v
GLS_TEST ?= write_basic
GLS_ENV = BUILD=$(BUILD) POPPY=$(POPPY) GLS_JOBS=$(GLS_JOBS)
GLS_JOBS ?= 2

$(GLS_NETLIST): $(SYN_BUILD)/top/report.txt

GLS_HARNESS := $(wildcard dv/tb/*.cpp dv/tb/*.h dv/model/*.cpp dv/model/*.h sw/include/*.h)

$(GLS_BUILD)/tb/vdl_tb: $(GLS_NETLIST) dv/tb/vdl_tb_top.sv $(GLS_HARNESS) $(wildcard syn/models/*.v) \
  $(wildcard rtl/*.v rtl/*/*.v) tools/gls.sh
	$(GLS_ENV) bash tools/gls.sh build $(GLS_NETLIST)

.PHONY: gls-reset gls-test

# Four-state run from X through reset and the init sweep
gls-reset: $(GLS_NETLIST)
	$(GLS_ENV) bash tools/gls.sh reset $(GLS_NETLIST)

# One top-level test with side a as the netlist and side b as RTL
gls-test: $(GLS_BUILD)/tb/vdl_tb
	$(GLS_ENV) bash tools/gls.sh test $$(awk -v name=$(GLS_TEST) '$$1 == name' dv/tests/tests.txt)
