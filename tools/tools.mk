# =============================================================================
# tools.mk : commands of the team's simulator and implementation tools
# =============================================================================

# =============================================================================
# Simulator
# =============================================================================

# $(call SIM_RUN,files,top,build,seed,plusargs)
SIM_RUN = poppy sim -f $(1) --top $(2) -GBUILD=$(3) +seed=$(4) $(5)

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
