# Commands of the team's simulation, synthesis and equivalence tools.
# The Makefile includes this file and uses only the variables below.

# Compile-and-run of a file list; exits non-zero on $error or a failed assertion
SIM        := poppy sim --stop-after-errors 20
# Verilator-style build of the testbench into a model that runs many cases
VERILATE  := poppy verilate

# Random two-state start of every register of the design under test
SIM_RANDOM  = --two-state=random:$(1) --two-state-module tad_top

# Elaboration check: no latch, combinational loop, undriven or multiply driven net.
# The RAM macro models are read as trusted cells, so only their pins count.
ELAB_LINT  := gatesyn lint --rules chip --no-latches --portable

# Version lines for tools/README.rst
TOOL_VERSIONS := poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# Equivalence proof of a mutant row: the unit and its mutant copy synthesized alike, compared from reset
MUTANT_EQUIV = $(PYTHON) tools/mutant_equiv.py
