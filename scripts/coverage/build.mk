# Coverage build levels

# Compile the design without optimization, because the compiler's time
# dominates
OPT_FAST = -O0
OPT_SLOW = -O0

# Optimize the runtime and the C and C++ models. They are small and every run
# spends part of its time in them, and the cache compiles the runtime once for
# every build.
OPT_GLOBAL = -O2
$(addsuffix .o,$(VM_USER_CLASSES)): OPT_FAST = -O2
