# =============================================================================
# figures_bmode.mk : measured figures of B-mode lines
# =============================================================================

.PHONY: bmode

# =============================================================================
# Runs of the build loops
# =============================================================================
# Each run expands to shell commands for the loop variable build of the
# latency and line-rate recipes, and sets status to 1 when its simulation
# fails or one of its figures is missing.

# B-mode lines among RF, IQ, Doppler and compound lines, with commits that
# toggle BMODE between lines: every count against the timing table
LATENCY_BMODE_RUN = \
  ( $(call RUN_FIGURE,latency_bmode,$$build,) ) || { echo "latency B-mode $$build: failed"; status=1; }; \
  grep -h "^tb_top latency_bmode" $(FIGURE_DIR)/latency_bmode/$$build/run.log; \
  $(call FIGURE_CHECK_RUN,latency_bmode)

# B-mode lines of 4,096 samples at D = 2 at 32 kHz with 60% random ready, and
# the IQ line of the same set
LINE_RATE_BMODE_RUN = \
  ( $(call RUN_FIGURE,line_rate_bmode,$$build,) ) || { echo "line-rate B-mode $$build: failed"; status=1; }; \
  grep -h "^tb_top line_rate_bmode" $(FIGURE_DIR)/line_rate_bmode/$$build/run.log; \
  $(call FIGURE_CHECK_RUN,line_rate_bmode)

# =============================================================================
# B-mode figures
# =============================================================================

# The error of lambda over every power from 1 to 2^35, then for each build
# the bytes of B-mode lines against the float mapping of the pairs of the
# same lines fired without the flag, over random A, F and gain tables, the
# bytes of tone lines against the float delay-and-sum chain and the record
# sizes. The target fails when a run fails, a figure is missing or a byte is
# more than one LSB from the float mapping of its own pair.
bmode:
	@mkdir -p $(FIGURE_DIR)
	@status=0; \
	python3 $(ALB_ROOT)/dv/model/bmode.py logarithm > $(FIGURE_DIR)/bmode_logarithm.txt || status=1; \
	cat $(FIGURE_DIR)/bmode_logarithm.txt; \
	$(FIGURE_CHECK) bmode_logarithm all $(FIGURE_DIR)/bmode_logarithm.txt || status=1; \
	for build in $(BUILDS); do \
	  start=$$(date +%s); \
	  ( $(call RUN_FIGURE,bmode,$$build,+capture_dir=.) ) || { echo "bmode $$build: simulation failed"; status=1; }; \
	  echo "bmode $$build: simulation $$(( $$(date +%s) - start )) s"; \
	  python3 $(ALB_ROOT)/dv/model/bmode.py report $(FIGURE_DIR)/bmode/$$build || status=1; \
	  $(call FIGURE_CHECK_RUN,bmode) \
	done; \
	exit $$status
