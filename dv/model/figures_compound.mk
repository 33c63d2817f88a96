# =============================================================================
# figures_compound.mk : measured figures of compound lines
# =============================================================================

.PHONY: compound

# =============================================================================
# Runs of the build loops
# =============================================================================
# Each run expands to shell commands for the loop variable build of the
# accuracy, latency and line-rate recipes, and sets status to 1 when its
# simulation fails or one of its figures is missing.

# Full-scale compound lines with axial motion against the float model
ACCURACY_COMPOUND_RUN = \
  start=$$(date +%s); \
  ( $(call RUN_FIGURE,accuracy_compound,$$build,+capture_dir=. +accuracy_full=1) ) || \
    { echo "accuracy compound $$build: simulation failed"; status=1; }; \
  echo "accuracy compound $$build: simulation $$(( $$(date +%s) - start )) s"; \
  python3 $(ALB_ROOT)/dv/model/float_das.py $(FIGURE_DIR)/accuracy_compound/$$build || status=1; \
  $(call FIGURE_CHECK_RUN,accuracy_compound)

# Compound lines under stalls and register traffic: every look against the
# timing counts, the first record beat after P + 64 and line done
LATENCY_COMPOUND_RUN = \
  ( $(call RUN_FIGURE,latency_compound,$$build,) ) || { echo "latency compound $$build: failed"; status=1; }; \
  grep -h "^tb_top latency_compound" $(FIGURE_DIR)/latency_compound/$$build/run.log; \
  $(call FIGURE_CHECK_RUN,latency_compound)

# Best rate of a compound line of 4 and of 16 looks at the shortest never-late T
LINE_RATE_COMPOUND_RUN = \
  ( $(call RUN_FIGURE,line_rate_compound,$$build,) ) || { echo "line-rate compound $$build: failed"; status=1; }; \
  grep -h "^tb_top line_rate_compound" $(FIGURE_DIR)/line_rate_compound/$$build/run.log; \
  $(call FIGURE_CHECK_RUN,line_rate_compound)

# =============================================================================
# Compound figures
# =============================================================================

# Coherent gain against the ideal M with axial motion, rotation on and off,
# the envelope walks at which the target's peak and the output energy lose
# 1 dB, the phase estimate against the true displacement, the SNR gain on
# noise and the loss with lateral probe motion.
# The requirements set no figure for them, so the target fails only when a run
# fails, the float model disagrees or a figure is missing.
compound:
	@mkdir -p $(FIGURE_DIR)
	@status=0; \
	for build in $(BUILDS); do \
	  start=$$(date +%s); \
	  ( $(call RUN_FIGURE,compound,$$build,+capture_dir=.) ) || { echo "compound $$build: simulation failed"; status=1; }; \
	  echo "compound $$build: simulation $$(( $$(date +%s) - start )) s"; \
	  python3 $(ALB_ROOT)/dv/model/compound.py report $(FIGURE_DIR)/compound/$$build || status=1; \
	  $(call FIGURE_CHECK_RUN,compound) \
	done; \
	exit $$status
