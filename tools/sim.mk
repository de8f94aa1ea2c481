# simulator of the test cases: poppy in its verilate mode, which takes the
# Verilator options and C++ harnesses of the Makefile

POPPY ?= poppy

# poppy compiles a build on every core of its affinity mask unless -j is
# given, and it does not take job slots from make, so each build keeps to
# the one slot that make gave it
SIMULATOR ?= $(POPPY) verilate -j 1

# builds and cases that poppy failed at, run by Verilator instead; the reasons
# and log excerpts are in README.rst
VERILATOR_BUILDS :=
VERILATOR_CASES :=
