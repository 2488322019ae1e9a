# Coverage build levels

# Compile the design at DESIGN_LEVEL, which is -O0 unless the test names
# another, because the compiler's time dominates
OPT_FAST = $(DESIGN_LEVEL)
OPT_SLOW = -O0

# Optimize the runtime and the C and C++ models. They are small, every run
# spends part of its time in them, and the cache compiles the runtime once for
# all builds.
OPT_GLOBAL = -O2
$(addsuffix .o,$(VM_USER_CLASSES)): OPT_FAST = -O2
