# ============================================================================
# tools.mk : commands of the simulator, synthesis and equivalence tools
# ============================================================================

# Simulation: $(call sim_run,FILELIST,TOP,SEED,PLUSARGS)
sim_run = poppy sim -f $(1) --top $(2) --seed $(3) $(4)

# Simulation from a random two-state start: $(call sim_run_random,FILELIST,TOP,SEED,DUT,PLUSARGS)
sim_run_random = poppy sim -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(4) $(5)

# Elaboration check: no latch, loop, undriven or multiply driven net
elab_run = gatesyn lint --top $(2) --rules chip --no-latches -f $(1)

# Synthesis at the slow corner: $(call synth_run,FILELIST,TOP,OUTDIR,PARAMETERS)
synth_run = gatesyn tools/synth.tcl $(1) $(2) $(3) $(4)

# Layout under the stock flow: $(call pnr_run,CONFIG,UNIT,NETLIST,RUNDIR)
pnr_run = $(MAKE) --no-print-directory -C $(4) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
  DESIGN_NAME=$(2) THM_NETLIST=$(abspath $(3)) WORK_HOME=$(abspath $(4)) \
  OPENROAD_EXE=$(shell command -v laypnr)

# Equivalence of a routed netlist: $(call eq_run,SYNTHDIR,NETLIST,TOP,RUNDIR)
eq_run = tools/equiv.sh $(1) $(2) $(3) $(4)

# Netlist simulation without timing, missing modules from a library folder:
# $(call gates_run,FILELIST,FILES,LIBRARY,TOP,SEED,PLUSARGS)
gates_run = poppy sim -nospecify -f $(1) $(2) -y $(3) +libext+.v+.sv --top $(4) --seed $(5) $(6)
