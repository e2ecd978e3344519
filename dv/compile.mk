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

# Name the model class for the main program alone
# Verilator passes -CFLAGS to every compile, so a define given there would
# make the runtime objects differ between testbenches and miss the cache.
sim_main.o: private CPPFLAGS += -DRBH_MODEL=$(VM_PREFIX)

# Checksum the precompiled headers for ccache
# gcc writes a different header file in every build, so every object that
# includes it would miss the cache. With CCACHE_PCH_EXTSUM set, ccache
# hashes the .sum file beside the header instead, which holds the sum of the
# preprocessed header and its options.
ifneq ($(OBJCACHE),)
%.gch.sum: %.gch
	{ echo "$@ $(OPT_FAST) $(OPT_SLOW)"; $(CXX) $(CXXFLAGS) $(filter-out -MMD,$(CPPFLAGS)) -E -x c++-header $(VK_PCH_H) -o -; } | md5sum > $@

$(VK_OBJS_FAST): $(VK_PCH_H).fast.gch.sum
$(VK_OBJS_SLOW) $(PROCESS_OBJS): $(VK_PCH_H).slow.gch.sum
endif

# Take the level of the model files from RBH_OPT_FAST when it is given
ifneq ($(RBH_OPT_FAST),)
OPT_FAST = $(RBH_OPT_FAST)
endif
