# Sources over 8 MB hold the testbench's test coroutine, which runs once per test.
# At -O2 gcc takes far longer on it, so it keeps the options of the unit builds. It
# reads the plain header, because the precompiled one was made with other options.
large := $(shell find . -maxdepth 1 -name '*.cpp' -size +8M)
$(large:./%.cpp=%.o): override OPT_FAST = -O1 -fno-inline -fno-tree-pta
$(large:./%.cpp=%.o): override VK_PCH_I_FAST = -include $(VK_PCH_H)
