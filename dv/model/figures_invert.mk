# =============================================================================
# figures_invert.mk : measured figures of inverted pairs and harmonic imaging
# =============================================================================

FIGURE_CHECK  := python3 $(ALB_ROOT)/dv/model/figure_check.py
HARMONIC_BANK := $(ALB_ROOT)/dv/tests/cases/fir_harmonic_band.hex

.PHONY: harmonic

# =============================================================================
# Runs of the build loops
# =============================================================================
# Each run expands to shell commands for the loop variable build of the
# accuracy, latency, line-rate and sidelobes recipes. It sets status to 1
# when its simulation fails or one of its figures is missing.

# $(call FIGURE_CHECK_RUN,run) checks the figures of one run's log
FIGURE_CHECK_RUN = $(FIGURE_CHECK) $(1) $$build $(FIGURE_DIR)/$(1)/$$build/run.log || status=1;

# Inverted lines in the harmonic band against the float model
ACCURACY_INVERT_RUN = \
  start=$$(date +%s); \
  ( $(call RUN_FIGURE,accuracy_invert,$$build,+capture_dir=. +accuracy_full=1) ) || \
    { echo "accuracy inverted $$build: simulation failed"; status=1; }; \
  echo "accuracy inverted $$build: simulation $$(( $$(date +%s) - start )) s"; \
  python3 $(ALB_ROOT)/dv/model/float_das.py $(FIGURE_DIR)/accuracy_invert/$$build || status=1; \
  $(call FIGURE_CHECK_RUN,accuracy_invert)

# Coded and paired lines, those near full scale included
ACCURACY_CODED_CHECK = $(call FIGURE_CHECK_RUN,accuracy_coded)

# Transmit and output latency with inverted zones, and the gap between shots
LATENCY_INVERT_RUN = \
  ( $(call RUN_FIGURE,latency_invert,$$build,) ) || { echo "latency inverted $$build: failed"; status=1; }; \
  grep -h "^tb_top latency_invert" $(FIGURE_DIR)/latency_invert/$$build/run.log; \
  $(call FIGURE_CHECK_RUN,latency_invert)

# Best rate of a plain inverted 4,096-sample line
LINE_RATE_INVERT_RUN = \
  ( $(call RUN_FIGURE,line_rate_invert,$$build,) ) || { echo "line-rate inverted $$build: failed"; status=1; }; \
  grep -h "^tb_top line_rate_invert" $(FIGURE_DIR)/line_rate_invert/$$build/run.log; \
  $(call FIGURE_CHECK_RUN,line_rate_invert)

# Point-target figures of the transmitted chips
SIDELOBES_CHECK = $(call FIGURE_CHECK_RUN,sidelobes)

# =============================================================================
# Harmonic figures
# =============================================================================

# Fundamental cancellation and harmonic peak of a point target, still and with
# motion between the shots, and the harmonic-band bank's error. The
# requirements set no figure for them, so the target fails only when a run
# fails or a figure is missing.
harmonic:
	@mkdir -p $(FIGURE_DIR)
	@status=0; \
	python3 $(ALB_ROOT)/dv/model/harmonic_bank.py check $(HARMONIC_BANK) > $(FIGURE_DIR)/harmonic_bank.txt || status=1; \
	python3 $(ALB_ROOT)/dv/model/harmonic_bank.py report $(HARMONIC_BANK) >> $(FIGURE_DIR)/harmonic_bank.txt || status=1; \
	cat $(FIGURE_DIR)/harmonic_bank.txt; \
	$(FIGURE_CHECK) harmonic_bank all $(FIGURE_DIR)/harmonic_bank.txt || status=1; \
	for build in $(BUILDS); do \
	  ( $(call RUN_FIGURE,harmonic,$$build,+capture_dir=.) ) || { echo "harmonic $$build: simulation failed"; status=1; }; \
	  python3 $(ALB_ROOT)/dv/model/harmonic.py report $(FIGURE_DIR)/harmonic/$$build || status=1; \
	  $(call FIGURE_CHECK_RUN,harmonic) \
	done; \
	exit $$status
