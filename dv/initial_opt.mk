# Optimisation of a testbench's initial process
#
# Verilator inlines every task that the initial block calls into one coroutine, which lands
# in <class>___024root__0.cpp. For the top-level testbench that function has over 200,000
# lines, and g++ -O1 spends more than 15 minutes on it where -O0 takes under a minute. The
# file is compiled at INITIAL_OPT without the precompiled header, which was built at the
# level of the other files.
$(TOP_CLASS)___024root__0.o: override OPT_FAST = $(INITIAL_OPT)
$(TOP_CLASS)___024root__0.o: override VK_PCH_I_FAST = -include $(TOP_CLASS)__pch.h
