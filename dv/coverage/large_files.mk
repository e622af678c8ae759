# Sources over 4 MB hold a testbench's test coroutine, which runs once per test, and gcc
# takes far longer on it than on the rest of the model, so it gets the options of
# LARGE_OPT. It reads the plain header, because the precompiled one was made with other options.
large := $(shell find . -maxdepth 1 -name '*.cpp' -size +4M)
$(large:./%.cpp=%.o): override OPT_FAST = $(LARGE_OPT)
$(large:./%.cpp=%.o): override OPT_SLOW = $(LARGE_OPT)
$(large:./%.cpp=%.o): override VK_PCH_I_FAST = -include $(VK_PCH_H)
$(large:./%.cpp=%.o): override VK_PCH_I_SLOW = -include $(VK_PCH_H)
