# read with the generated makefile of a Verilator model, in its object folder

# The testbench's timed processes become coroutines, which no split option divides. The main
# thread of tb_top is one of about 170,000 lines, alone in its file, and g++ took 8 to 15 minutes
# on it at -Os but under a minute at -O0. Such large coroutine files are compiled at -O0, and they
# include the plain header, because g++ refuses a precompiled header made at another level.
COROUTINE_DEFINITION := ^VlCoroutine .*) {$$
COROUTINE_OBJS := $(patsubst ./%.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +4M \
	-exec grep -l '$(COROUTINE_DEFINITION)' {} + 2>/dev/null))

# private keeps the precompiled header, a prerequisite, at the level of the other files
$(COROUTINE_OBJS): private OPT_FAST := -O0
$(COROUTINE_OBJS): private VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H)
