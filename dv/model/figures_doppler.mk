# =============================================================================
# figures_doppler.mk : measured figures of Doppler ensembles
# =============================================================================

.PHONY: doppler

# =============================================================================
# Runs of the build loops
# =============================================================================
# Each run expands to shell commands for the loop variable build of the
# latency and line-rate recipes, and sets status to 1 when its simulation
# fails or one of its figures is missing.

# Doppler lines under stalls and register traffic: member spacing, every
# firing against the timing counts and the Doppler latency
LATENCY_DOPPLER_RUN = \
  ( $(call RUN_FIGURE,latency_doppler,$$build,) ) || { echo "latency Doppler $$build: failed"; status=1; }; \
  grep -h "^tb_top latency_doppler" $(FIGURE_DIR)/latency_doppler/$$build/run.log; \
  $(call FIGURE_CHECK_RUN,latency_doppler)

# Best rate of a Doppler line of 8 members at its shortest never-late PRI
LINE_RATE_DOPPLER_RUN = \
  ( $(call RUN_FIGURE,line_rate_doppler,$$build,) ) || { echo "line-rate Doppler $$build: failed"; status=1; }; \
  grep -h "^tb_top line_rate_doppler" $(FIGURE_DIR)/line_rate_doppler/$$build/run.log; \
  $(call FIGURE_CHECK_RUN,line_rate_doppler)

# =============================================================================
# Doppler figures
# =============================================================================

# Velocity error over a sweep past aliasing, clutter rejection of each wall
# filter still and with probe motion, and R0 and R1 against the float model.
# The requirements set no figure for them, so the target fails only when a
# run fails, the float model disagrees or a figure is missing.
doppler:
	@mkdir -p $(FIGURE_DIR)
	@status=0; \
	for build in $(BUILDS); do \
	  start=$$(date +%s); \
	  ( $(call RUN_FIGURE,doppler,$$build,+capture_dir=.) ) || { echo "doppler $$build: simulation failed"; status=1; }; \
	  echo "doppler $$build: simulation $$(( $$(date +%s) - start )) s"; \
	  python3 $(ALB_ROOT)/dv/model/doppler.py report $(FIGURE_DIR)/doppler/$$build || status=1; \
	  $(call FIGURE_CHECK_RUN,doppler) \
	done; \
	exit $$status
