# Compiler settings of the Verilator builds of dv/dv.mk and dv/closure.mk, which
# Verilator's own make reads after its rules

# Verilator's defaults are -Os for the model and its run-time library. The model at
# -O2 runs the tests a tenth to a fifth faster. At -O3 the library's assertion-control
# query, which the model's assertions call many times a clock, is inlined and unrolled
# and costs about half as many instructions.
OPT_FAST = -O2
OPT_GLOBAL = -O3

# The first model file holds the test sequence, one coroutine of some 160,000 lines in
# the single-instance testbench, which the compiler takes 15 minutes over at -O2. At -O1
# it takes less than half that, and the code it makes runs no more instructions. The
# precompiled header of the other files is refused at another level, so this file reads
# the headers itself.
$(VM_PREFIX)___024root__0.o: OPT_FAST = -O1
$(VM_PREFIX)___024root__0.o: VK_PCH_I_FAST =
