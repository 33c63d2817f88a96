# =============================================================================
# figures_sta.mk : measured figures of synthetic transmit aperture lines
# =============================================================================

.PHONY: sta

# =============================================================================
# Runs of the build loops
# =============================================================================
# Each run expands to shell commands for the loop variable build of the
# accuracy, latency and line-rate recipes, and sets status to 1 when its
# simulation fails or one of its figures is missing.

# STA lines of every ring and of sparse masks against the float model
ACCURACY_STA_RUN = \
  start=$$(date +%s); \
  ( $(call RUN_FIGURE,accuracy_sta,$$build,+capture_dir=. +accuracy_full=1) ) || \
    { echo "accuracy STA $$build: simulation failed"; status=1; }; \
  echo "accuracy STA $$build: simulation $$(( $$(date +%s) - start )) s"; \
  python3 $(ALB_ROOT)/dv/model/float_das.py $(FIGURE_DIR)/accuracy_sta/$$build || status=1; \
  $(call FIGURE_CHECK_RUN,accuracy_sta)

# STA lines under stalls and register traffic: every firing, the firing
# spacing and the first record beat against plain lines
LATENCY_STA_RUN = \
  ( $(call RUN_FIGURE,latency_sta,$$build,) ) || { echo "latency STA $$build: failed"; status=1; }; \
  grep -h "^tb_top latency_sta" $(FIGURE_DIR)/latency_sta/$$build/run.log; \
  $(call FIGURE_CHECK_RUN,latency_sta)

# Best rate of a 4,096-sample STA line from every ring
LINE_RATE_STA_RUN = \
  ( $(call RUN_FIGURE,line_rate_sta,$$build,) ) || { echo "line-rate STA $$build: failed"; status=1; }; \
  grep -h "^tb_top line_rate_sta" $(FIGURE_DIR)/line_rate_sta/$$build/run.log; \
  $(call FIGURE_CHECK_RUN,line_rate_sta)

# =============================================================================
# STA figures
# =============================================================================

# Lateral width and peak sidelobe of point targets over depth for STA, one
# zone and four zones, and the loss of the STA peak with probe motion during
# the line. The requirements set no figure for them, so the target fails only
# when a run fails, the float model disagrees or a figure is missing.
sta:
	@mkdir -p $(FIGURE_DIR)
	@status=0; \
	for build in $(BUILDS); do \
	  start=$$(date +%s); \
	  ( $(call RUN_FIGURE,sta_figures,$$build,+capture_dir=.) ) || { echo "sta $$build: simulation failed"; status=1; }; \
	  echo "sta $$build: simulation $$(( $$(date +%s) - start )) s"; \
	  python3 $(ALB_ROOT)/dv/model/sta_figures.py report $(FIGURE_DIR)/sta_figures/$$build || status=1; \
	  $(call FIGURE_CHECK_RUN,sta_figures) \
	done; \
	exit $$status
