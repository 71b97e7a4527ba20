# Optimization of the coverage build's objects

# The test dispatch and the drivers of the bench become coroutines of about
# 100,000 lines in files of several megabytes, which the C++ compiler takes
# most of the run to optimize. Build such files without optimization, and so
# without the precompiled header of the optimized files, and the design as usual.
COV_LARGE_OBJS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +5M))
$(COV_LARGE_OBJS): OPT_FAST := -O0
$(COV_LARGE_OBJS): VK_PCH_I_FAST :=
