# =============================================================================
# tools.mk : commands of the team's simulator and implementation tools
# =============================================================================

# =============================================================================
# Simulator
# =============================================================================

# $(call SIM_RUN,files,top,build,seed,plusargs)
SIM_RUN = poppy sim -f $(1) --top $(2) -GBUILD=$(3) +seed=$(4) $(5) $(call SIM_RANDOM_START,$(2),$(4))

# Every instance of the modules in DUT_<top> starts from random two-state
# values drawn from the seed. The simulator silently ignores a module name it
# does not find, so a testbench without such a list stops the run.
# $(call SIM_RANDOM_START,top,seed)
SIM_RANDOM_START = $(if $(strip $(DUT_$(1))), \
  --two-state=random:$(2) $(foreach module,$(DUT_$(1)),--two-state-module $(module)), \
  $(error no design under test listed for $(1)))

# $(call SIM_ELAB,files,top,build)
SIM_ELAB = poppy elab -f $(1) --top $(2) -GBUILD=$(3)

# =============================================================================
# Elaboration check
# =============================================================================

# $(call ELAB_CHECK,build,log)
ELAB_CHECK = $(ALB_ROOT)/tools/elab.sh $(1) $(2)

# =============================================================================
# Synthesis
# =============================================================================

# $(call SYNTH_RUN,build,out dir)
SYNTH_RUN = gatesyn $(ALB_ROOT)/tools/synth.tcl $(1) $(2)

# =============================================================================
# Versions
# =============================================================================

TOOL_VERSIONS = gatesyn --version; laypnr --version; poppy --version; eqcheck --version
TOOL_COMMANDS = gatesyn laypnr poppy eqcheck
