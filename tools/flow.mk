# Tool commands for the simulator, synthesis, layout and equivalence steps.
# The project Makefile includes this file and calls only the variables below.

POPPY    ?= poppy
GATESYN  ?= gatesyn
LAYPNR   ?= laypnr
EQCHECK  ?= eqcheck

# Simulation: $(call sim_run,FILELIST,TOP,SEED,PLUSARGS,LOG)
sim_run = $(POPPY) sim -f $(1) --top $(2) --seed $(3) --threads 1 \
  --two-state=random:$(3) --two-state-module hs_llc $(4) > $(5) 2>&1

# Unit testbenches start from random register contents too
unit_run = $(POPPY) sim -f $(1) --top $(2) --seed $(3) --threads 1 \
  -initreg random:$(3) $(4) > $(5) 2>&1

# Elaboration check: no latch, loop, undriven or multiply driven net
elab_run = $(GATESYN) lint --top $(2) --rules chip --no-latches \
  --clock clk_i --reset rst_ni --lists $(3)/ -f $(1) > $(3)/elab.log 2>&1

# Synthesis at the slow corner: $(call synth_run,FILELIST,TOP,DIR,DEFINES).
# SYNTH_SEED draws the gates in another order on the same text. The port
# share is only ever set by the unit rule, never taken from the caller's
# environment, so two runs of one text give the same netlist.
SYNTH_SEED ?= 0
unexport HS_PORT_SHARE

synth_run = mkdir -p $(3) && TMPDIR=/tmp $(GATESYN) tools/synth.tcl $(2) $(1) $(3) $(4) \
  -threads 2 -seed $(SYNTH_SEED) > $(3)/synth.log 2>&1
