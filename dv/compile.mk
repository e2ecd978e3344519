# Compile levels of the Verilated testbenches

# Find the test-program files
# gcc spends up to a quarter of an hour at -Os on a coroutine with a few
# hundred suspension points, and a test program does little work per cycle.
# Files with more than PROCESS_AWAITS co_await points are compiled like the
# slow files, without optimization.
PROCESS_AWAITS ?= 128
PROCESS_SOURCES := $(addsuffix .cpp,$(VM_CLASSES_FAST))
PROCESS_OBJS := $(if $(PROCESS_SOURCES),$(addsuffix .o,$(shell awk -v limit=$(PROCESS_AWAITS) \
  '/co_await/ { count[FILENAME]++ } \
   END { for (name in count) if (count[name] > limit) { sub(/\.cpp$$/, "", name); print name } }' \
  $(PROCESS_SOURCES))))

# Use the slow level and header for them
# Keep the assignments private, because the fast header is also a
# prerequisite of these objects and would otherwise be built at their level.
$(PROCESS_OBJS): private OPT_FAST = $(OPT_SLOW)
$(PROCESS_OBJS): private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(PROCESS_OBJS): $(VK_PCH_H).slow.gch
