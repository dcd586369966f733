# Simulator builds

# The builds whose tests run long are compiled with SIM_OPT. Their generated functions are split
# at 3,000 statements, because the compiler takes far longer on one very large function (the
# top level has one of over 60,000 lines) than on the same code in pieces.
SIM_OPT ?= -Os
SIM_FAST = -MAKEFLAGS OPT_FAST=$(SIM_OPT) --output-split-cfuncs 3000

