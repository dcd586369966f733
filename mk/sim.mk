# Simulator builds

# The builds whose tests run long are compiled with SIM_OPT. The top level compiled with -O1
# ran its tests in 55% of the time that it took with -Os, and compiled faster too. The
# generated functions are split at 3,000 statements, because the compiler takes far longer on
# one very large function (the top level has one of over 60,000 lines) than on the same code
# in pieces.
SIM_OPT ?= -O1
SIM_SPLIT := --output-split-cfuncs 3000
SIM_FAST = -MAKEFLAGS OPT_FAST=$(SIM_OPT) $(SIM_SPLIT)

# MUTANT COPIES
# A mutant's test mostly stops at its first failure, so the build is most of its time. The
# copies are compiled without optimization, and every generated file is compiled on its own,
# so that the object cache serves the files that a mutant leaves unchanged (nearly all of
# them) from the first mutant of the same test.
mutants: export SIM_OPT := -O0
mutants: SIM_VERILATOR += --output-groups 0
