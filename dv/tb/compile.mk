# Optimization of the largest generated files

# Verilator inlines every task of the host software into its initial process,
# which comes out as one coroutine of over 100,000 lines in a file of its own.
# Optimizing it takes most of the build, while the simulation spends its time
# in the RTL, so files above LARGE_FILE_KB that hold such a coroutine are
# compiled at OPT_LARGE. A large file of RTL processes holds no coroutine and
# stays at OPT_FAST, because the simulation spends its time there.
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
