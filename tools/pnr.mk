# =============================================================================
# pnr.mk : unit layout and equivalence sign-off targets
# =============================================================================

.PHONY: pnr equiv drc-lvs pnr-runs equiv-runs

PNR_DIR    ?= $(BUILD_DIR)/pnr
PNR_BUILDS ?= large small
PNR_JOBS   ?= 1

# Unit instances of alb_top, each laid out on its own
PNR_UNITS ?= \
  alb_tx_gen \
  alb_adc_ingest \
  alb_delay_mem \
  alb_fir_bank \
  alb_apod_sum \
  alb_pulse_comp \
  alb_zone_blend \
  alb_iq_demod \
  alb_doppler \
  alb_bmode \
  alb_line_packer \
  alb_regfile \
  alb_scan_seq \
  alb_focus_law

# Runs of the kit's DRC and LVS, one unit without macros and one with
DRC_LVS_RUNS ?= small/alb_tx_gen small/alb_delay_mem
DRC_JOBS     ?= 1
DRC_EXTRA    ?= 1

# =============================================================================
# Run sizes
# =============================================================================

# Rings of the units that are too large for one run. Units up to about
# 160,000 cells are laid out whole. The large focus law keeps five rings,
# the fewest at which it still has both root pipelines of the full build.
PNR_RINGS.large.alb_fir_bank := 1
PNR_RINGS.large.alb_focus_law := 5

pnr_rings = $(or $(PNR_RINGS.$(1).$(2)),$(if $(filter small,$(1)),5,8))
pnr_spc   = $(if $(filter small,$(1)),2,4)

PNR_RUNS := $(foreach b,$(PNR_BUILDS),$(foreach u,$(PNR_UNITS),$(b)/$(u)))

run_build = $(word 1,$(subst /, ,$(1)))
run_unit  = $(word 2,$(subst /, ,$(1)))
run_args  = $(call run_unit,$(1)) $(call pnr_rings,$(call run_build,$(1)),$(call run_unit,$(1))) \
  $(call pnr_spc,$(call run_build,$(1))) $(PNR_DIR)/$(1)

PNR_UNIT  = $(ALB_ROOT)/tools/pnr_unit.sh
PNR_CHECK = python3 $(ALB_ROOT)/tools/pnr_check.py
DRC_LVS   = DRC_JOBS=$(DRC_JOBS) DRC_EXTRA=$(DRC_EXTRA) python3 $(ALB_ROOT)/syn/pnr/drc_lvs.py

# =============================================================================
# Targets
# =============================================================================

pnr:
	@mkdir -p $(PNR_DIR)
	@$(MAKE) --no-print-directory -j$(PNR_JOBS) pnr-runs
	@$(PNR_CHECK) layout $(PNR_DIR) $(PNR_RUNS)

equiv:
	@$(MAKE) --no-print-directory -j$(PNR_JOBS) equiv-runs
	@$(PNR_CHECK) equiv $(PNR_DIR) $(PNR_RUNS)

# The kit's decks run one unit at a time on laid-out runs of make pnr, and
# take their cores from DRC_JOBS
drc-lvs:
	@status=0; \
	for run in $(DRC_LVS_RUNS); do \
	  echo "drc-lvs $$run"; \
	  $(MAKE) --no-print-directory netlist-run/$$run && \
	    $(DRC_LVS) $$(basename $$run) $(PNR_DIR)/$$run || status=1; \
	done; \
	exit $$status

pnr-runs: $(addprefix pnr-run/,$(PNR_RUNS))
equiv-runs: $(addprefix equiv-run/,$(PNR_RUNS))

# A failed run leaves its reports incomplete, and the check then fails it
pnr-run/%:
	@mkdir -p $(PNR_DIR)/$*
	@echo "pnr $*"
	@( $(PNR_UNIT) synth $(call run_args,$*) && $(PNR_UNIT) layout $(call run_args,$*) ) \
	  || echo "pnr $*: run failed"

netlist-run/%:
	@$(PNR_UNIT) netlist $(call run_args,$*)

equiv-run/%:
	@echo "equiv $*"
	@$(PNR_UNIT) equiv $(call run_args,$*) || echo "equiv $*: exit $$?"
