# Optimization of the largest generated files

# Verilator inlines module tasks into the process that calls them, so the
# host software of the testbenches sits in class methods, which stay functions
# of their own. A file above LARGE_FILE_KB that still holds the coroutine of
# an initial process is compiled at OPT_LARGE, because optimizing a coroutine
# of that size takes most of a build while the simulation spends its time in
# the RTL. A large file of RTL processes holds no coroutine and stays at
# OPT_FAST.
LARGE_FILE_KB ?= 4096
OPT_LARGE ?= -O0

LARGE_CPPS := $(shell find . -maxdepth 1 -name '*.cpp' -size +$(LARGE_FILE_KB)k \
                -exec grep -l '^VlCoroutine .*_eval_initial__' {} +)
LARGE_OBJS := $(patsubst %.cpp,%.o,$(LARGE_CPPS))
$(LARGE_OBJS): OPT_FAST = $(OPT_LARGE)

# The precompiled header was built at OPT_FAST, so these files read the header itself
$(LARGE_OBJS): VK_PCH_I_FAST =

# The RTL is compiled at -O1 rather than Verilator's default -Os. In the
# reduced build with coverage that took 25% less compile time and simulated
# at the same speed.
OPT_FAST = -O1
