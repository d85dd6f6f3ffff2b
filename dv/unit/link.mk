# One more testbench linked against a model that Verilator has already built. Read after the
# model's own makefile, in its folder:
#   make -C OBJ -f Vdut.mk -f link.mk BENCH=tb_x SOURCE=/abs/tb_x.cpp MAIN=tb_first tb_x
# MAIN is the testbench of the first build, whose object is left out of the link.

$(BENCH).o: $(SOURCE)
	$(OBJCACHE) $(CXX) $(OPT_FAST) $(CXXFLAGS) $(CPPFLAGS) $(BENCH_CPPFLAGS) -c -o $@ $<

$(BENCH): $(BENCH).o $(filter-out $(MAIN).o,$(VK_USER_OBJS)) $(VK_GLOBAL_OBJS) $(VM_PREFIX)__ALL.a
	$(LINK) $(LDFLAGS) $^ $(BENCH_LIBS) $(LOADLIBES) $(LDLIBS) $(LIBS) -o $@
