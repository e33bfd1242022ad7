# Extra rules for the generated Makefile of a testbench build, read inside its -Mdir

# Files that hold nothing but initial-block coroutines of the testbench
define COLD_FILES
/^VlCoroutine [A-Za-z0-9_]*___eval_initial__.*\) \{$$/ { initial[FILENAME] = 1; next }
/^[A-Za-z].*\) \{$$/ { other[FILENAME] = 1 }
END { for (file in initial) if (!other[file]) { sub(/\.cpp$$/, ".o", file); print file } }
endef
TB_COLD := $(shell awk '$(COLD_FILES)' $(VM_PREFIX)_*.cpp)

# Every test task is inlined into these coroutines, one of them some 90,000 lines long in the
# top-level testbench, and gcc takes minutes to optimise them. They are compiled like the cold
# code instead, with its precompiled header, because the simulation time is spent in the
# design's functions.
$(TB_COLD): override OPT_FAST := $(OPT_SLOW)
$(TB_COLD): override VK_PCH_I_FAST := $(VK_PCH_I_SLOW)
$(TB_COLD): $(VK_PCH_H).slow.gch
