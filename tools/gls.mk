# =============================================================================
# gls.mk : gate-level simulation of the synthesized netlist
# =============================================================================

GLS_DIR           := $(BUILD_DIR)/gls
GLS_TESTS         ?= rf_single_zone
GLS_TIMEOUT       ?= 1800
GLS_RESET_TIMEOUT ?= 600

# Sources of the netlist, which is synthesized again when one is newer
GLS_SOURCES := $(wildcard $(ALB_ROOT)/rtl/*.sv $(ALB_ROOT)/rtl/*.f $(ALB_ROOT)/rtl/*/*.sv \
  $(ALB_ROOT)/rtl/*/*.svh $(ALB_ROOT)/rtl/*/*.f) $(ALB_ROOT)/syn/alb.sdc $(ALB_ROOT)/tools/synth.tcl

GLS_NETLISTS := $(foreach b,$(BUILDS),$(BUILD_DIR)/synth/$(b)/alb_top.v)

.PHONY: gls gls-reset

$(BUILD_DIR)/synth/%/alb_top.v: $(GLS_SOURCES)
	@$(MAKE) --no-print-directory -f $(ALB_ROOT)/Makefile synth BUILDS=$* BUILD_DIR=$(BUILD_DIR)

# =============================================================================
# Top-level tests on the netlist
# =============================================================================

gls: $(GLS_NETLISTS)
	@status=0; \
	for build in $(BUILDS); do \
	  for test in $(GLS_TESTS); do \
	    GLS_TIMEOUT=$(GLS_TIMEOUT) SEED=$(SEED) $(ALB_ROOT)/tools/gls.sh top $$build \
	      $(BUILD_DIR)/synth/$$build/alb_top.v $(GLS_DIR)/$$build/$$test $$test || status=1; \
	  done; \
	done; \
	exit $$status

# =============================================================================
# Control outputs after reset from X
# =============================================================================

gls-reset: $(GLS_NETLISTS)
	@status=0; \
	for build in $(BUILDS); do \
	  GLS_TIMEOUT=$(GLS_RESET_TIMEOUT) $(ALB_ROOT)/tools/gls.sh reset $$build \
	    $(BUILD_DIR)/synth/$$build/alb_top.v $(GLS_DIR)/$$build/reset || status=1; \
	done; \
	exit $$status
