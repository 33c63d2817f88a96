# =============================================================================
# Makefile : lint, elaboration check, tests, mutants and synthesis
# =============================================================================

ALB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export ALB_ROOT

include $(ALB_ROOT)/tools/tools.mk

SHELL := bash

# =============================================================================
# Settings
# =============================================================================

BUILD_DIR       ?= $(ALB_ROOT)/build
BUILDS          ?= large small
SIMS            ?= sim verilator
TESTS           ?=
SEED            ?= 1
JOBS            ?= $(shell nproc)
LONG            ?= 0
TEST_TIMEOUT    ?= 600
COMPILE_TIMEOUT ?= 3000
VL_BUILD_JOBS   ?= 2
KNOWN_FAILURES  ?= $(ALB_ROOT)/dv/known_failures.txt

export KNOWN_FAILURES TEST_TIMEOUT PDK_ROOT

TEST_DIR  := $(BUILD_DIR)/test
TOP_LIST  := $(ALB_ROOT)/dv/tests/top_tests.txt
RUNNER    := $(ALB_ROOT)/dv/testrun.sh
VERILATOR := verilator
SLANG     := slang

# Light C++ optimization keeps the top-level testbench build to minutes
VL_OPT    := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

build_param = $(if $(filter small,$(1)),1,0)
slang_param = alb_pkg::BUILD_$(if $(filter small,$(1)),SMALL,LARGE)

.PHONY: all lint elab test test-jobs sim-elab mutants synth versions check-tools clean FORCE \
  delay-accuracy accuracy latency line-rate figures

all: lint elab test

# =============================================================================
# Lint
# =============================================================================

LINT_VERILATOR := $(VERILATOR) --lint-only -Wall $(ALB_ROOT)/lint/waivers.vlt
LINT_SLANG     := $(SLANG) -q -Werror -f $(ALB_ROOT)/lint/slang.f

lint:
	@status=0; \
	$(foreach b,$(BUILDS), \
	  echo "lint verilator $(b)"; \
	  $(LINT_VERILATOR) -f $(ALB_ROOT)/rtl/alb.f --top-module alb_top \
	    -GBUILD=$(call build_param,$(b)) || status=1; \
	  echo "lint slang $(b)"; \
	  $(LINT_SLANG) -f $(ALB_ROOT)/rtl/alb.f --top alb_top \
	    -GBUILD=$(call slang_param,$(b)) || status=1;) \
	if (( status )); then echo "lint: FAIL"; else echo "lint: clean"; fi; \
	exit $$status

# =============================================================================
# Elaboration check
# =============================================================================

elab:
	@mkdir -p $(BUILD_DIR)/elab
	@status=0; \
	for build in $(BUILDS); do \
	  $(call ELAB_CHECK,$$build,$(BUILD_DIR)/elab/$$build.log) || status=1; \
	done; \
	exit $$status

# =============================================================================
# Tests
# =============================================================================

# Test entries as kind/name@build, filtered by TESTS
UNITS        := $(sort $(notdir $(patsubst %/,%,$(wildcard $(ALB_ROOT)/dv/unit/*/))))
UNIT_ENTRIES := $(foreach u,$(UNITS),$(foreach b,$(BUILDS),unit/$(u)@$(b)))
TOP_ENTRIES  := $(shell $(RUNNER) list $(TOP_LIST) "$(BUILDS)" $(LONG))
ENTRIES      := $(UNIT_ENTRIES) $(TOP_ENTRIES)
ifneq ($(strip $(TESTS)),)
  ENTRIES := $(foreach e,$(ENTRIES),$(if $(filter $(firstword $(subst @, ,$(e))),$(TESTS)),$(e)))
endif

# Jobs as sim/build/kind/name
JOBS_LIST := $(foreach s,$(SIMS),$(foreach e,$(ENTRIES),\
  $(s)/$(word 2,$(subst @, ,$(e)))/$(word 1,$(subst @, ,$(e)))))
RESULTS   := $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(JOBS_LIST)))

job_word  = $(word $(2),$(subst /, ,$(1)))
job_files = $(if $(filter unit,$(1)),$(ALB_ROOT)/dv/unit/$(2)/files.f,$(ALB_ROOT)/dv/tb/files.f)
job_top   = $(if $(filter unit,$(1)),tb_$(2),tb_top)
job_args  = $(if $(filter top,$(1)),+TEST=$(2))
vl_dir    = $(TEST_DIR)/verilator/$(2)/$(if $(filter unit,$(3)),unit/$(4),top)
vl_prereq = $(if $(filter verilator,$(call job_word,$(1),1)),$(call vl_dir,,$(call job_word,$(1),2),$(call job_word,$(1),3),$(call job_word,$(1),4))/obj.done)

test:
	@rm -rf $(TEST_DIR)
	@mkdir -p $(TEST_DIR)
	@$(MAKE) --no-print-directory -j$(JOBS) test-jobs
	@$(RUNNER) summary $(TEST_DIR)

# The top-level builds are the longest, so they start first
VL_TOP_BUILDS := $(if $(filter verilator,$(SIMS)),$(sort $(foreach e,$(filter top/%,$(ENTRIES)),\
  $(TEST_DIR)/verilator/$(word 2,$(subst @, ,$(e)))/top/obj.done)))

test-jobs: $(VL_TOP_BUILDS) $(RESULTS)

.SECONDEXPANSION:

# One simulation, never cached
$(TEST_DIR)/%.result: FORCE $$(call vl_prereq,$$*)
	@$(eval sim   := $(call job_word,$*,1))
	@$(eval build := $(call job_word,$*,2))
	@$(eval kind  := $(call job_word,$*,3))
	@$(eval name  := $(call job_word,$*,4))
	@$(eval top   := $(call job_top,$(kind),$(name)))
	@mkdir -p $(TEST_DIR)/$*
	@cd $(TEST_DIR)/$* && $(RUNNER) run $@ $(kind)/$(name) $(build) $(sim) $(top) -- \
	  $(if $(filter verilator,$(sim)), \
	    $(call vl_dir,,$(build),$(kind),$(name))/obj/V$(top) +seed=$(SEED) $(call job_args,$(kind),$(name)), \
	    $(call SIM_RUN,$(call job_files,$(kind),$(name)),$(top),$(call build_param,$(build)),$(SEED),$(call job_args,$(kind),$(name))))

# Verilator build, one per testbench and build
$(TEST_DIR)/verilator/%/obj.done:
	@$(eval build := $(call job_word,$*,1))
	@$(eval kind  := $(call job_word,$*,2))
	@$(eval name  := $(call job_word,$*,3))
	@mkdir -p $(@D)
	@cd $(@D) && timeout $(COMPILE_TIMEOUT) $(VERILATOR) --binary --timing --assert -Wno-fatal \
	  -j $(VL_BUILD_JOBS) $(VL_OPT) -f $(call job_files,$(kind),$(name)) \
	  --top-module $(call job_top,$(kind),$(name)) -GBUILD=$(call build_param,$(build)) \
	  --Mdir obj > compile.log 2>&1 || echo "compile failed" >> compile.log
	@touch $@

# Elaboration of the selected testbenches in the simulator
sim-elab:
	@status=0; \
	$(foreach e,$(ENTRIES),\
	  $(eval kind  := $(call job_word,$(firstword $(subst @, ,$(e))),1)) \
	  $(eval name  := $(call job_word,$(firstword $(subst @, ,$(e))),2)) \
	  $(eval build := $(word 2,$(subst @, ,$(e)))) \
	  $(call SIM_ELAB,$(call job_files,$(kind),$(name)),$(call job_top,$(kind),$(name)),$(call build_param,$(build))) \
	    || status=1;) \
	exit $$status

FORCE:

# =============================================================================
# Measured targets
# =============================================================================

FIGURE_DIR := $(BUILD_DIR)/figures

# Build parameter of the shell loop variable build
shell_param = [ "$$build" = small ] && echo 1 || echo 0

# $(call RUN_FIGURE,test,build,extra plusargs)
RUN_FIGURE = rm -rf $(FIGURE_DIR)/$(1)/$(2) && mkdir -p $(FIGURE_DIR)/$(1)/$(2) && cd $(FIGURE_DIR)/$(1)/$(2) && \
  timeout 3000 $(call SIM_RUN,$(ALB_ROOT)/dv/tb/files.f,tb_top,$$($(shell_param)),$(SEED),+TEST=$(1) $(3)) \
  > run.log 2>&1 && grep -E "^tb_top $(1) $(2): [0-9]+ passed, 0 failed" run.log > /dev/null

# RF error against the float delay-and-sum model, tones up to 0.3 fs
accuracy:
	@status=0; \
	for build in $(BUILDS); do \
	  ( $(call RUN_FIGURE,accuracy,$$build,+capture_dir=.) ) || { echo "accuracy $$build: simulation failed"; status=1; }; \
	  python3 $(ALB_ROOT)/dv/model/float_das.py $(FIGURE_DIR)/accuracy/$$build || status=1; \
	done; \
	exit $$status

# Transmit latency over 10,000 lines with stalls and register traffic
latency:
	@status=0; \
	for build in $(BUILDS); do \
	  ( $(call RUN_FIGURE,latency_long,$$build,) ) || { echo "latency $$build: failed"; status=1; }; \
	  grep -h "^tb_top latency" $(FIGURE_DIR)/latency_long/$$build/run.log; \
	done; \
	exit $$status

# 32 kHz line rate with 4,096-sample lines and 60% random ready
line-rate:
	@status=0; \
	for build in $(BUILDS); do \
	  ( $(call RUN_FIGURE,line_rate,$$build,) ) || { echo "line-rate $$build: failed"; status=1; }; \
	  grep -h "^tb_top line_rate" $(FIGURE_DIR)/line_rate/$$build/run.log; \
	done; \
	exit $$status

# Applied delay against the exact law over random legal geometries
delay-accuracy:
	@status=0; \
	for build in $(BUILDS); do \
	  mkdir -p $(FIGURE_DIR)/focus/$$build && cd $(FIGURE_DIR)/focus/$$build && \
	  timeout 1200 $(call SIM_RUN,$(ALB_ROOT)/dv/unit/focus/files.f,tb_focus,$$($(shell_param)),$(SEED),) \
	    > run.log 2>&1 || status=1; \
	  grep -h "^focus accuracy" run.log || { echo "delay-accuracy $$build: no figure"; status=1; }; \
	done; \
	exit $$status

figures: delay-accuracy accuracy latency line-rate

# =============================================================================
# Mutants
# =============================================================================

MUTANT_TABLE ?= $(ALB_ROOT)/dv/mutants/mutants.tsv

mutants:
	@python3 $(ALB_ROOT)/dv/mutants/run.py --table $(MUTANT_TABLE) --jobs $(JOBS) \
	  --out $(BUILD_DIR)/mutants

# =============================================================================
# Synthesis
# =============================================================================

synth:
	@status=0; \
	for build in $(BUILDS); do \
	  mkdir -p $(BUILD_DIR)/synth/$$build; \
	  $(call SYNTH_RUN,$$build,$(BUILD_DIR)/synth/$$build) || status=1; \
	  echo "synth $$build:"; \
	  cat $(BUILD_DIR)/synth/$$build/area.rpt $(BUILD_DIR)/synth/$$build/slack.rpt 2>/dev/null; \
	done; \
	exit $$status

# =============================================================================
# Housekeeping
# =============================================================================

check-tools:
	@status=0; \
	for tool in $(VERILATOR) $(SLANG) verible-verilog-format $(TOOL_COMMANDS); do \
	  if ! command -v $$tool > /dev/null; then echo "missing tool: $$tool"; status=1; fi; \
	done; \
	if [ ! -d "$(PDK_ROOT)/ihp-sg13g2" ]; then echo "PDK_ROOT does not hold ihp-sg13g2"; status=1; fi; \
	exit $$status

versions:
	@$(VERILATOR) --version; $(SLANG) --version; verible-verilog-format --version | head -1
	@$(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD_DIR)

include $(ALB_ROOT)/dv/formal/formal.mk
include $(ALB_ROOT)/dv/coverage/coverage.mk
