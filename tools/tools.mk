# ============================================================================
# tools.mk : commands of the simulator, synthesis and equivalence tools
# ============================================================================

# Simulation: $(call sim_run,FILELIST,TOP,SEED,PLUSARGS)
sim_run = poppy sim -f $(1) --top $(2) --seed $(3) $(4)

# Simulation from a random two-state start: $(call sim_run_random,FILELIST,TOP,SEED,DUT,PLUSARGS)
sim_run_random = poppy sim -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(4) $(5)

# Elaboration check: no latch, loop, undriven or multiply driven net
elab_run = gatesyn lint --top $(2) --rules chip --no-latches -f $(1)

# Synthesis at the slow corner: $(call synth_run,FILELIST,TOP,OUTDIR)
synth_run = gatesyn tools/synth.tcl $(1) $(2) $(3)
