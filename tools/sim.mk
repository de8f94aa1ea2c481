# simulator of the test cases: poppy in its verilate mode, which takes the
# Verilator options and C++ harnesses of the Makefile

POPPY ?= poppy
SIMULATOR ?= $(POPPY) verilate

# builds and cases that poppy failed at, run by Verilator instead; the reasons
# and log excerpts are in README.rst
VERILATOR_BUILDS :=
VERILATOR_CASES :=
