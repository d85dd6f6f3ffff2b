# Gate-level runs of the synthesized vdl_top with poppy, outside CI

POPPY ?= poppy
GLS_BUILD := $(BUILD)/gls
GLS_NETLIST := $(SYN_BUILD)/top/netlist.v
GLS_TESTS ?= write_basic write_both read_send_basic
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

# Each test of GLS_TESTS with side a as the netlist and side b as RTL, all of them run
# whatever the first gives
gls-test: $(GLS_BUILD)/tb/vdl_tb
	@failed=0; for name in $(GLS_TESTS); do \
	  $(GLS_ENV) bash tools/gls.sh test $$name || failed=1; \
	done; exit $$failed
