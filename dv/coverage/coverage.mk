# =============================================================================
# coverage.mk : line, branch and cover point coverage
# =============================================================================

COVERAGE_MK   := $(abspath $(lastword $(MAKEFILE_LIST)))
COVERAGE_HOME := $(patsubst %/,%,$(dir $(COVERAGE_MK)))

# =============================================================================
# Settings
# =============================================================================

# Defaults for a run of this file alone
ALB_ROOT        ?= $(abspath $(COVERAGE_HOME)/../..)
BUILD_DIR       ?= $(ALB_ROOT)/build
BUILDS          ?= large small
SEED            ?= 1
JOBS            ?= $(shell nproc)
VERILATOR       ?= verilator
VL_BUILD_JOBS   ?= 2
VL_OPT          ?= -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
VL_XFLAGS       ?= --x-assign unique --x-initial unique
COMPILE_TIMEOUT ?= 4800
TEST_TIMEOUT    ?= 600
KNOWN_FAILURES  ?= $(ALB_ROOT)/dv/known_failures.txt
TOP_LIST        ?= $(ALB_ROOT)/dv/tests/top_tests.txt
RUNNER          ?= $(ALB_ROOT)/dv/testrun.sh

# The runs go through a make of this file alone, which takes these from the
# environment
export ALB_ROOT BUILD_DIR BUILDS SEED VERILATOR VL_BUILD_JOBS VL_OPT VL_XFLAGS COMPILE_TIMEOUT
export TEST_TIMEOUT KNOWN_FAILURES TOP_LIST RUNNER PDK_ROOT

COV_DIR        ?= $(BUILD_DIR)/coverage
COV_MIN        ?= 90
COV_EXCLUSIONS ?= $(COVERAGE_HOME)/exclusions.txt
COV_WAIVERS    ?= $(COVERAGE_HOME)/cover_waivers.txt
COV_REPORT     := $(COVERAGE_HOME)/coverage_report.py
VL_COVERAGE    ?= verilator_coverage

# Line and branch points, and the cover properties of the RTL and testbenches
COV_FLAGS := --coverage-line --coverage-user

# Random initial state as in the test target, with SEED 0 mapped to the
# largest seed Verilator takes
vl_seed   ?= $(if $(filter 0,$(1)),2147483647,$(1))
vl_random ?= +verilator+rand+reset+2 +verilator+seed+$(call vl_seed,$(1))

# =============================================================================
# Runs
# =============================================================================

# Every unit testbench, and the top-level tests without the tag long
COV_UNITS       := $(sort $(notdir $(patsubst %/,%,$(wildcard $(ALB_ROOT)/dv/unit/*/))))
COV_TOP_ENTRIES := $(shell $(RUNNER) list $(TOP_LIST) "$(BUILDS)" 0)

# Results as <build>/<kind>/<name>.result
COV_UNIT_RESULTS := $(foreach b,$(BUILDS),$(foreach u,$(COV_UNITS),$(COV_DIR)/$(b)/unit/$(u).result))
COV_TOP_RESULTS  := $(foreach e,$(COV_TOP_ENTRIES),\
  $(COV_DIR)/$(word 2,$(subst @, ,$(e)))/$(word 1,$(subst @, ,$(e))).result)
COV_RESULTS      := $(COV_UNIT_RESULTS) $(COV_TOP_RESULTS)

# The top-level builds are the longest, so they start first
COV_TOP_BUILDS := $(sort $(foreach r,$(COV_TOP_RESULTS),$(dir $(r))obj.done))

# Parts of the stem <build>/<kind>/<name> inside a recipe
cov_build = $(word 1,$(subst /, ,$*))
cov_kind  = $(word 2,$(subst /, ,$*))
cov_name  = $(word 3,$(subst /, ,$*))
cov_param = $(if $(filter small,$(cov_build)),1,0)
cov_files = $(if $(filter unit,$(cov_kind)),$(ALB_ROOT)/dv/unit/$(cov_name)/files.f,$(ALB_ROOT)/dv/tb/files.f)
cov_top   = $(if $(filter unit,$(cov_kind)),tb_$(cov_name),tb_top)
cov_obj   = $(COV_DIR)/$(cov_build)/$(if $(filter unit,$(cov_kind)),unit/$(cov_name),top)/obj
cov_args  = $(if $(filter top,$(cov_kind)),+TEST=$(cov_name))

$(foreach r,$(COV_UNIT_RESULTS),$(eval $(r): $(basename $(r))/obj.done))
$(foreach r,$(COV_TOP_RESULTS),$(eval $(r): $(dir $(r))obj.done))

.PHONY: coverage coverage-jobs coverage-report

coverage:
	@rm -rf $(COV_DIR)
	@mkdir -p $(COV_DIR)
	@$(MAKE) --no-print-directory -f $(COVERAGE_MK) -j$(JOBS) COV_DIR=$(COV_DIR) coverage-jobs
	@$(MAKE) --no-print-directory -f $(COVERAGE_MK) COV_DIR=$(COV_DIR) coverage-report

coverage-jobs: $(COV_TOP_BUILDS) $(COV_RESULTS)

# Merge all runs and each build's runs, annotate and check the figures
coverage-report:
	@find $(COV_DIR) -name coverage.dat | sort > $(COV_DIR)/data.list
	@if [ -s $(COV_DIR)/data.list ]; then \
	  $(VL_COVERAGE) --write $(COV_DIR)/merged.dat $$(cat $(COV_DIR)/data.list) && \
	  $(VL_COVERAGE) --annotate $(COV_DIR)/annotate --annotate-points $(COV_DIR)/merged.dat \
	    > $(COV_DIR)/annotate.log; \
	fi
	@$(foreach b,$(BUILDS),\
	  rm -f $(COV_DIR)/merged_$(b).dat; files=$$(grep '^$(COV_DIR)/$(b)/' $(COV_DIR)/data.list); \
	  if [ -n "$$files" ]; then $(VL_COVERAGE) --write $(COV_DIR)/merged_$(b).dat $$files; fi;)
	@python3 $(COV_REPORT) --root $(ALB_ROOT) --runs $(COV_DIR) \
	  --data $(COV_DIR)/merged.dat $(foreach b,$(BUILDS),--build-data $(b)=$(COV_DIR)/merged_$(b).dat) \
	  --exclusions $(COV_EXCLUSIONS) --waivers $(COV_WAIVERS) --min $(COV_MIN) \
	  --expect $(words $(COV_RESULTS)) --out $(COV_DIR)/report.txt

# =============================================================================
# Build and run
# =============================================================================

# One run, judged by its summary line as in the test target
$(COV_DIR)/%.result:
	@mkdir -p $(COV_DIR)/$*
	@rm -f $(COV_DIR)/$*/coverage.dat
	@cd $(COV_DIR)/$* && $(RUNNER) run $@ $(cov_kind)/$(cov_name) $(cov_build) verilator $(cov_top) -- \
	  $(cov_obj)/V$(cov_top) +seed=$(SEED) $(call vl_random,$(SEED)) $(cov_args) \
	  +verilator+coverage+file+coverage.dat

# One Verilator build per testbench and build. A failed build still leaves
# obj.done, and its runs then fail as unable to run.
$(COV_DIR)/%/obj.done:
	@mkdir -p $(@D)
	@cd $(@D) && timeout $(COMPILE_TIMEOUT) $(VERILATOR) --binary --timing --assert -Wno-fatal \
	  $(VL_XFLAGS) $(COV_FLAGS) -j $(VL_BUILD_JOBS) $(VL_OPT) -f $(cov_files) --top-module $(cov_top) \
	  -GBUILD=$(cov_param) --Mdir obj > compile.log 2>&1 || echo "compile failed" >> compile.log
	@touch $@
