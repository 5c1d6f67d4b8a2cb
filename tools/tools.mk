# ============================================================================
# tools.mk : commands of the simulator, synthesis and equivalence tools
# ============================================================================

# Simulation: $(call sim_run,FILELIST,TOP,SEED,PLUSARGS)
sim_run = poppy sim -f $(1) --top $(2) --seed $(3) $(4)

# Simulation from a random two-state start: $(call sim_run_random,FILELIST,TOP,SEED,DUT,PLUSARGS)
sim_run_random = poppy sim -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(4) $(5)

# Elaboration check: no latch, loop, undriven or multiply driven net, no text
# that simulators read otherwise, and no index that can pass the end of its
# array. The index warnings fail the check: a constant index past the end, a
# write index wider than its array, a read that can pass the end, and other
# values left free. $(call elab_run,FILELIST,TOP)
ELAB_LOG   = $(BUILD)/elab.log
ELAB_FATAL = SV-250|SV-254|SV-276|SV-277

ELAB_CMD   = gatesyn lint --top $(2) --rules chip --no-latches --no-guesses -f $(1)

elab_run = @mkdir -p $(BUILD); echo "$(ELAB_CMD)"; \
  $(ELAB_CMD) > $(ELAB_LOG) 2>&1; \
  status=$$?; cat $(ELAB_LOG); \
  if grep -Eq '^Warning: \[($(ELAB_FATAL))\]' $(ELAB_LOG); then \
    echo "elaboration failed: index warnings above, see $(ELAB_LOG)"; exit 1; \
  fi; \
  exit $$status

# Synthesis at the slow corner: $(call synth_run,FILELIST,TOP,OUTDIR)
synth_run = gatesyn tools/synth.tcl $(1) $(2) $(3)
