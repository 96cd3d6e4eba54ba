# Read by the Verilator build of each testbench, next to the generated makefile

# Verilator inlines module tasks at every call, so the stimulus process of a testbench can become
# one C++ function of several megabytes, which takes the compiler many minutes at -O2. Verilator
# splits all other code into much smaller files, so a file over COV_LARGE_SIZE holds little but
# that function, and we compile it at COV_LARGE_OPT. The precompiled headers were built at the
# usual level, so such a file includes the plain header instead.
COV_LARGE_OBJS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '$(VM_PREFIX)_*.cpp' -size +$(COV_LARGE_SIZE)))

$(COV_LARGE_OBJS): CPPFLAGS += $(COV_LARGE_OPT)
$(COV_LARGE_OBJS): VK_PCH_I_FAST = -include $(VM_PREFIX)__pch.h
$(COV_LARGE_OBJS): VK_PCH_I_SLOW = -include $(VM_PREFIX)__pch.h
