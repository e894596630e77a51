# Optimisation of a testbench's initial process
#
# Verilator inlines every task that the initial block calls into one coroutine, apart from
# those marked no_inline_task. For the top-level testbench that function had over 200,000
# lines, on which g++ -O1 spent more than 15 minutes where -O0 took under a minute, and it
# still has about 80,000. The file that holds it is the largest of the generated root
# files, and which one it is moves with the design, so it is found by size. It is compiled
# at INITIAL_OPT without the precompiled header, which was built at the level of the other
# files.
INITIAL_SOURCE := $(firstword $(shell ls -S $(TOP_CLASS)___024root__[0-9]*.cpp 2> /dev/null))
INITIAL_OBJECT := $(INITIAL_SOURCE:.cpp=.o)
$(INITIAL_OBJECT): override OPT_FAST = $(INITIAL_OPT)
$(INITIAL_OBJECT): override VK_PCH_I_FAST = -include $(TOP_CLASS)__pch.h
