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
VL_DIR          ?= $(BUILD_DIR)/verilator
VL_OPT          ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VL_XFLAGS       ?= --x-assign unique --x-initial unique
COMPILE_TIMEOUT ?= 4800
TEST_TIMEOUT    ?= 600
KNOWN_FAILURES  ?= $(ALB_ROOT)/dv/known_failures.txt
TOP_LIST        ?= $(ALB_ROOT)/dv/tests/top_tests.txt
RUNNER          ?= $(ALB_ROOT)/dv/testrun.sh

# The runs go through a make of this file alone, which takes these from the
# environment
export ALB_ROOT BUILD_DIR BUILDS SEED VERILATOR VL_DIR VL_OPT VL_XFLAGS COMPILE_TIMEOUT
export TEST_TIMEOUT KNOWN_FAILURES TOP_LIST RUNNER PDK_ROOT

COV_DIR        ?= $(BUILD_DIR)/coverage
COV_RUNS       ?= $(COV_DIR)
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

# Runs as <build>/<kind>/<name>
COV_UNIT_RUNS := $(foreach b,$(BUILDS),$(foreach u,$(COV_UNITS),$(b)/unit/$(u)))
COV_TOP_RUNS  := $(foreach e,$(COV_TOP_ENTRIES),$(word 2,$(subst @, ,$(e)))/$(word 1,$(subst @, ,$(e))))
COV_RESULTS   := $(addprefix $(COV_DIR)/,$(addsuffix .result,$(COV_UNIT_RUNS) $(COV_TOP_RUNS)))

# The top-level builds are the longest, so they start first
COV_TOP_BUILDS := $(sort $(foreach r,$(COV_TOP_RUNS),$(VL_DIR)/$(firstword $(subst /, ,$(r)))/top/obj.done))

# Parts of the stem <build>/<kind>/<name> inside a recipe
cov_build = $(word 1,$(subst /, ,$*))
cov_kind  = $(word 2,$(subst /, ,$*))
cov_name  = $(word 3,$(subst /, ,$*))
cov_param = $(if $(filter small,$(cov_build)),1,0)
cov_files = $(if $(filter unit,$(cov_kind)),$(ALB_ROOT)/dv/unit/$(cov_name)/files.f,$(ALB_ROOT)/dv/tb/files.f)
cov_top   = $(if $(filter unit,$(cov_kind)),tb_$(cov_name),tb_top)
cov_obj   = $(VL_DIR)/$(cov_build)/$(if $(filter unit,$(cov_kind)),unit/$(cov_name),top)/obj
cov_args  = $(if $(filter top,$(cov_kind)),+TEST=$(cov_name))

$(foreach r,$(COV_UNIT_RUNS),$(eval $(COV_DIR)/$(r).result: $(VL_DIR)/$(r)/obj.done))
$(foreach r,$(COV_TOP_RUNS),$(eval $(COV_DIR)/$(r).result: $(VL_DIR)/$(firstword $(subst /, ,$(r)))/top/obj.done))

.PHONY: coverage coverage-jobs coverage-report FORCE

# COV_RUNS names another folder of the same runs, laid out as
# <build>/<kind>/<name>, to measure without running them again. The test
# target leaves its Verilator runs in that form.
coverage:
	@rm -rf $(COV_DIR)
	@mkdir -p $(COV_DIR)
ifeq ($(COV_RUNS),$(COV_DIR))
	@$(MAKE) --no-print-directory -f $(COVERAGE_MK) -j$(JOBS) COV_DIR=$(COV_DIR) coverage-jobs
else
	@echo "coverage: runs of $(COV_RUNS)"
endif
	@$(MAKE) --no-print-directory -f $(COVERAGE_MK) COV_DIR=$(COV_DIR) COV_RUNS=$(COV_RUNS) coverage-report

coverage-jobs: $(COV_TOP_BUILDS) $(COV_RESULTS)

# Merge all runs and each build's runs, annotate and check the figures. Only
# the listed runs give data, and a missing one fails the target.
coverage-report:
	@rm -f $(COV_DIR)/data.list $(COV_DIR)/missing.list; touch $(COV_DIR)/data.list $(COV_DIR)/missing.list; \
	for run in $(COV_UNIT_RUNS) $(COV_TOP_RUNS); do \
	  if [ ! -f $(COV_RUNS)/$$run.result ]; then echo "coverage: no run $$run"; echo $$run >> $(COV_DIR)/missing.list; \
	  elif [ -f $(COV_RUNS)/$$run/coverage.dat ]; then echo $(COV_RUNS)/$$run/coverage.dat >> $(COV_DIR)/data.list; fi; \
	done
	@if [ -s $(COV_DIR)/data.list ]; then \
	  $(VL_COVERAGE) --write $(COV_DIR)/merged.dat $$(cat $(COV_DIR)/data.list) && \
	  $(VL_COVERAGE) --annotate $(COV_DIR)/annotate --annotate-points $(COV_DIR)/merged.dat \
	    > $(COV_DIR)/annotate.log; \
	fi
	@$(foreach b,$(BUILDS),\
	  rm -f $(COV_DIR)/merged_$(b).dat; files=$$(grep '^$(COV_RUNS)/$(b)/' $(COV_DIR)/data.list); \
	  if [ -n "$$files" ]; then $(VL_COVERAGE) --write $(COV_DIR)/merged_$(b).dat $$files; fi;)
	@python3 $(COV_REPORT) --root $(ALB_ROOT) --runs $(COV_RUNS) \
	  --data $(COV_DIR)/merged.dat $(foreach b,$(BUILDS),--build-data $(b)=$(COV_DIR)/merged_$(b).dat) \
	  --exclusions $(COV_EXCLUSIONS) --waivers $(COV_WAIVERS) --min $(COV_MIN) \
	  --expect $(words $(COV_RESULTS)) --out $(COV_DIR)/report.txt
	@if [ -s $(COV_DIR)/missing.list ]; then echo "coverage: FAIL ($$(wc -l < $(COV_DIR)/missing.list) runs missing)"; exit 1; fi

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

# One Verilator build per testbench and build, shared with the test target.
# It is checked on every call, and Verilator leaves a build whose sources and
# options have not changed as it is. The lock keeps two makes out of one
# folder. A failed build still leaves obj.done but no binary, and its runs
# then fail as unable to run.
#
# Verilator skips its lifetime optimizations, which took five sixths of its
# time over the top-level testbench and changed its C++ by under one percent.
# The C++ files are compiled one by one under the calling make's job slots.
# Files that hold coroutines (the initial blocks and tasks that wait) take the
# flags of the slow files, because gcc needs about ten minutes at -O1 over the
# coroutine of one top-level test and one minute at -O0.
$(VL_DIR)/%/obj.done: FORCE
	@mkdir -p $(@D)
	@cd $(@D) && { \
	  flock 9; \
	  timeout $(COMPILE_TIMEOUT) $(VERILATOR) --cc --exe --main --timing --assert -Wno-fatal \
	    $(VL_XFLAGS) $(COV_FLAGS) -fno-life -fno-life-post --output-groups 0 -f $(cov_files) \
	    --top-module $(cov_top) -GBUILD=$(cov_param) --Mdir obj > compile.log 2>&1 && { \
	    coroutines=$$(grep -l '^VlCoroutine .*) {$$' obj/*.cpp | sed 's|^obj/||; s|\.cpp$$|.o|' | tr '\n' ' '); \
	    timeout $(COMPILE_TIMEOUT) $(MAKE) --no-print-directory -C obj -f V$(cov_top).mk $(VL_OPT) \
	      --eval="COROUTINE_OBJS := $$coroutines" \
	      --eval='$$(COROUTINE_OBJS): private override OPT_FAST = $$(OPT_SLOW)' \
	      --eval='$$(COROUTINE_OBJS): private VK_PCH_I_FAST = $$(VK_PCH_I_SLOW)' \
	      --eval='$$(COROUTINE_OBJS): V$(cov_top)__pch.h.slow.gch' \
	      default >> compile.log 2>&1; \
	  } || { echo "compile failed" >> compile.log; rm -f obj/V$(cov_top); }; \
	} 9> obj.lock
	@touch $@

FORCE:
