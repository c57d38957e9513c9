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
