# Verilated model build additions

# Compile the testbench's initial-block coroutines at the slow-code level. Verilator puts every
# task that an initial block calls into one coroutine of up to 100,000 lines, which GCC takes
# minutes to compile at -O1 and which runs only a few times per test. Each such object takes the
# slow precompiled header, whose flags match. This file is read after the model's own makefile.
TB_INITIAL_OBJS := $(patsubst %.cpp,%.o,$(shell grep -l '^VlCoroutine .*___eval_initial__' \
                     $(addsuffix .cpp,$(VM_CLASSES_FAST)) /dev/null))

$(TB_INITIAL_OBJS): override OPT_FAST := $(OPT_SLOW)
$(TB_INITIAL_OBJS): override VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(TB_INITIAL_OBJS): $(VK_PCH_H).slow.gch

# Compile the model as two files when the build sets OBM_TWO_FILES and VM_PARALLEL_BUILDS=0, the
# per-cycle code at OPT_FAST and the rest with the initial-block coroutines at OPT_SLOW. The
# recipe of the model's one file is replaced here to leave out the second file's sources, and
# the second object joins the model's archive.
ifeq ($(OBM_TWO_FILES),1)
OBM_SLOW_SRCS := $(addsuffix .cpp,$(VM_SLOW)) $(TB_INITIAL_OBJS:.o=.cpp)

$(VM_PREFIX)__ALL.cpp:
	$(VERILATOR_INCLUDER) -DVL_INCLUDE_OPT=include $(filter-out $(OBM_SLOW_SRCS),$^) > $@

$(VM_PREFIX)__Slow_ALL.cpp: $(OBM_SLOW_SRCS)
	$(VERILATOR_INCLUDER) -DVL_INCLUDE_OPT=include $^ > $@

$(VM_PREFIX)__Slow_ALL.o: $(VM_PREFIX)__Slow_ALL.cpp
	$(OBJCACHE) $(CXX) $(OPT_SLOW) $(CXXFLAGS) $(CPPFLAGS) -c -o $@ $<

$(VM_PREFIX)__ALL.a: $(VM_PREFIX)__Slow_ALL.o
endif
