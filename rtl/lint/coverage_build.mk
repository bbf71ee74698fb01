# Extra rules for the coverage build of the top level, read by Verilator's make
# after its own makefile. A fast-path file above 4 MB holds the testbench's
# inlined test tasks, which the optimizer takes far too long over, so such a
# file is compiled like the slow-path files, without optimization and with
# their precompiled header.
COVERAGE_LARGE_OBJS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' ! -name '*__Slow*' -size +4M))

$(COVERAGE_LARGE_OBJS): override OPT_FAST = $(OPT_SLOW)
$(COVERAGE_LARGE_OBJS): override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(COVERAGE_LARGE_OBJS): $(VK_PCH_H).slow.gch
