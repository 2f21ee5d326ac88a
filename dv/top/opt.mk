# Top-level testbench optimization by file

# dv/top/run.sh reads this after the Verilator makefile, through -MAKEFLAGS, and sets AQ_OPT
AQ_OPT ?= -O0
OPT_FAST = $(AQ_OPT)
OPT_GLOBAL = $(AQ_OPT)
OPT_SLOW = -O0
AQ_TOP_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# Find the test sequences
# They run once per test and take well under 1 % of the run time, yet they hold the biggest C++
# files, which alone would take longer to optimize than the rest of the build.
AQ_SEQUENCE_CPP := $(filter-out %Slow.cpp,$(wildcard $(VM_PREFIX)_*.cpp))
AQ_SEQUENCE_OBJS := $(patsubst %.cpp,%.o,$(shell awk -f $(AQ_TOP_DIR)sequence_files.awk $(AQ_SEQUENCE_CPP)))

# Compile them like the constructors, without optimization and with the matching header
$(AQ_SEQUENCE_OBJS): $(VK_PCH_H).slow.gch
$(AQ_SEQUENCE_OBJS): private OPT_FAST = $(OPT_SLOW)
$(AQ_SEQUENCE_OBJS): private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)

aq-opt-report:
	@echo "C++ at $(AQ_OPT), test sequences at $(OPT_SLOW): $(AQ_SEQUENCE_OBJS)"
