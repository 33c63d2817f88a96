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
SEEDS           ?= 11 23 37
SEED_TESTS      ?= rf_single_zone multi_zone stall_traffic long_stall_drop iq_lines coded_random invert_random \
                   encoder_errors dither_commit doppler_random sta_random compound_random bmode_random \
                   mode_mix_random
SEED_SIM        ?= sim
JOBS            ?= $(shell nproc)

# A long top-level test runs for about ten minutes in Verilator, so LONG
# raises the time limit of every run
LONG            ?= 0
TEST_TIMEOUT    ?= $(if $(filter 1,$(LONG)),1800,600)
COMPILE_TIMEOUT ?= 4800
VL_DIR          ?= $(BUILD_DIR)/verilator
KNOWN_FAILURES  ?= $(ALB_ROOT)/dv/known_failures.txt

export KNOWN_FAILURES TEST_TIMEOUT PDK_ROOT

TEST_DIR  := $(BUILD_DIR)/test
TOP_LIST  := $(ALB_ROOT)/dv/tests/top_tests.txt
RUNNER    := $(ALB_ROOT)/dv/testrun.sh
VERILATOR := verilator
SLANG     := slang

# Random initial state in Verilator. Its seed 0 asks for a fresh seed on every
# run, so SEED 0 is mapped to the largest seed it takes.
vl_seed    = $(if $(filter 0,$(1)),2147483647,$(1))
vl_random  = +verilator+rand+reset+2 +verilator+seed+$(call vl_seed,$(1))

# Design under test of each testbench, which the simulator starts from a
# random two-state value drawn from the seed
DUT_tb_top     := alb_top
DUT_tb_apod    := alb_apod_sum
DUT_tb_blend   := alb_zone_blend alb_iq_demod
DUT_tb_bmode   := alb_bmode alb_bmode_lane
DUT_tb_comp    := alb_pulse_comp
DUT_tb_delay   := alb_delay_mem
DUT_tb_doppler := alb_doppler alb_doppler_state alb_doppler_wall alb_doppler_acc alb_doppler_norm \
                  alb_doppler_out alb_compound alb_compound_cordic alb_compound_flush alb_ram_2p
DUT_tb_fir     := alb_fir_bank
DUT_tb_focus   := alb_focus_law
DUT_tb_ingest  := alb_adc_ingest
DUT_tb_iq      := alb_iq_demod
DUT_tb_packer  := alb_line_packer
DUT_tb_ram     := alb_ram_1p alb_ram_2p
DUT_tb_regfile := alb_regfile
DUT_tb_scan    := alb_scan_seq
DUT_tb_tx      := alb_tx_gen

# The model self-test runs no design, so no instance starts at random
DUT_tb_model_selftest := none

DUT_MODULES := $(filter-out none,$(sort $(foreach v,$(filter DUT_tb_%,$(.VARIABLES)),$($(v)))))

build_param = $(if $(filter small,$(1)),1,0)
slang_param = alb_pkg::BUILD_$(if $(filter small,$(1)),SMALL,LARGE)

.PHONY: all lint elab test test-jobs check-dut sim-elab mutants mutant-proofs synth versions release-compare \
  check-tools clean FORCE delay-accuracy accuracy latency line-rate sidelobes figures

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

# Test entries as kind/name@build, filtered by TESTS. The random top-level
# tests run again on each of SEEDS in SEED_SIM, as kind/name-seedN@build.
UNITS        := $(sort $(notdir $(patsubst %/,%,$(wildcard $(ALB_ROOT)/dv/unit/*/))))
UNIT_ENTRIES := $(foreach u,$(UNITS),$(foreach b,$(BUILDS),unit/$(u)@$(b)))
TOP_ENTRIES  := $(shell $(RUNNER) list $(TOP_LIST) "$(BUILDS)" $(LONG))
ENTRIES      := $(UNIT_ENTRIES) $(TOP_ENTRIES)
SEED_ENTRIES := $(foreach e,$(filter $(foreach t,$(SEED_TESTS),top/$(t)@%),$(TOP_ENTRIES)),\
  $(foreach s,$(SEEDS),$(subst @,-seed$(s)@,$(e))))

entry_test = $(firstword $(subst @, ,$(1)))
base_test  = $(firstword $(subst -seed, ,$(1)))
ifneq ($(strip $(TESTS)),)
  ENTRIES      := $(foreach e,$(ENTRIES),$(if $(filter $(call entry_test,$(e)),$(TESTS)),$(e)))
  SEED_ENTRIES := $(foreach e,$(SEED_ENTRIES),\
    $(if $(filter $(call entry_test,$(e)) $(call base_test,$(call entry_test,$(e))),$(TESTS)),$(e)))
endif

# Jobs as sim/build/kind/name
entry_job = $(1)/$(word 2,$(subst @, ,$(2)))/$(word 1,$(subst @, ,$(2)))
JOBS_LIST := $(foreach s,$(SIMS),$(foreach e,$(ENTRIES),$(call entry_job,$(s),$(e)))) \
  $(if $(filter $(SEED_SIM),$(SIMS)),$(foreach e,$(SEED_ENTRIES),$(call entry_job,$(SEED_SIM),$(e))))
RESULTS   := $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(JOBS_LIST)))

job_word  = $(word $(2),$(subst /, ,$(1)))
job_files = $(if $(filter unit,$(1)),$(ALB_ROOT)/dv/unit/$(2)/files.f,$(ALB_ROOT)/dv/tb/files.f)
job_top   = $(if $(filter unit,$(1)),tb_$(2),tb_top)
job_test  = $(firstword $(subst -seed, ,$(1)))
job_seed  = $(or $(word 2,$(subst -seed, ,$(1))),$(SEED))
job_args  = $(if $(filter top,$(1)),+TEST=$(call job_test,$(2)))
vl_dir    = $(VL_DIR)/$(2)/$(if $(filter unit,$(3)),unit/$(4),top)
vl_prereq = $(if $(filter verilator,$(call job_word,$(1),1)),$(call vl_dir,,$(call job_word,$(1),2),$(call job_word,$(1),3),$(call job_word,$(1),4))/obj.done)

test: check-dut
	@rm -rf $(TEST_DIR)
	@mkdir -p $(TEST_DIR)
	@$(MAKE) --no-print-directory -j$(JOBS) test-jobs
	@$(RUNNER) summary $(TEST_DIR)

# A module name the simulator does not find would start nothing at random
check-dut:
	@status=0; \
	for module in $(DUT_MODULES); do \
	  grep -rqE "^module $$module\b" $(ALB_ROOT)/rtl || { echo "no module $$module in rtl"; status=1; }; \
	done; \
	exit $$status

# The top-level builds are the longest, so they start first. Verilator builds
# are shared with the coverage target, and each run also writes the coverage
# data of its own.
VL_TOP_BUILDS := $(if $(filter verilator,$(SIMS)),$(sort $(foreach e,$(filter top/%,$(ENTRIES)),\
  $(VL_DIR)/$(word 2,$(subst @, ,$(e)))/top/obj.done)))

test-jobs: $(VL_TOP_BUILDS) $(RESULTS)

.SECONDEXPANSION:

# One simulation, never cached
$(TEST_DIR)/%.result: FORCE $$(call vl_prereq,$$*)
	@$(eval sim   := $(call job_word,$*,1))
	@$(eval build := $(call job_word,$*,2))
	@$(eval kind  := $(call job_word,$*,3))
	@$(eval name  := $(call job_word,$*,4))
	@$(eval top   := $(call job_top,$(kind),$(name)))
	@$(eval seed  := $(call job_seed,$(name)))
	@mkdir -p $(TEST_DIR)/$*
	@cd $(TEST_DIR)/$* && $(RUNNER) run $@ $(kind)/$(name) $(build) $(sim) $(top) -- \
	  $(if $(filter verilator,$(sim)), \
	    $(call vl_dir,,$(build),$(kind),$(name))/obj/V$(top) +seed=$(seed) $(call vl_random,$(seed)) \
	      $(call job_args,$(kind),$(name)) +verilator+coverage+file+coverage.dat, \
	    $(call SIM_RUN,$(call job_files,$(kind),$(name)),$(top),$(call build_param,$(build)),$(seed),$(call job_args,$(kind),$(name))))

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

# RF error against the float delay-and-sum model, random geometries, tones up to 0.3 fs,
# then coded and paired lines against the float model with compression, inverted
# lines, STA lines and compound lines
accuracy:
	@status=0; \
	for build in $(BUILDS); do \
	  start=$$(date +%s); \
	  ( $(call RUN_FIGURE,accuracy,$$build,+capture_dir=. +accuracy_full=1) ) || { echo "accuracy $$build: simulation failed"; status=1; }; \
	  echo "accuracy $$build: simulation $$(( $$(date +%s) - start )) s"; \
	  python3 $(ALB_ROOT)/dv/model/float_das.py $(FIGURE_DIR)/accuracy/$$build || status=1; \
	  start=$$(date +%s); \
	  ( $(call RUN_FIGURE,accuracy_coded,$$build,+capture_dir=. +accuracy_full=1) ) || { echo "accuracy coded $$build: simulation failed"; status=1; }; \
	  echo "accuracy coded $$build: simulation $$(( $$(date +%s) - start )) s"; \
	  python3 $(ALB_ROOT)/dv/model/float_das.py $(FIGURE_DIR)/accuracy_coded/$$build || status=1; \
	  $(ACCURACY_CODED_CHECK) \
	  $(ACCURACY_INVERT_RUN) \
	  $(ACCURACY_STA_RUN) \
	  $(ACCURACY_COMPOUND_RUN) \
	done; \
	exit $$status

# Transmit latency over 10,000 lines with stalls and register traffic, then the
# transmit and output latencies of 10,000 lines with coded and uncoded last zones,
# the firing times of inverted, Doppler, STA and compound lines, and B-mode lines
# among the other kinds
latency:
	@status=0; \
	for build in $(BUILDS); do \
	  ( $(call RUN_FIGURE,latency_long,$$build,) ) || { echo "latency $$build: failed"; status=1; }; \
	  grep -h "^tb_top latency" $(FIGURE_DIR)/latency_long/$$build/run.log; \
	  ( $(call RUN_FIGURE,latency_coded,$$build,) ) || { echo "latency coded $$build: failed"; status=1; }; \
	  grep -h "^tb_top latency_coded" $(FIGURE_DIR)/latency_coded/$$build/run.log; \
	  $(LATENCY_INVERT_RUN) \
	  $(LATENCY_DOPPLER_RUN) \
	  $(LATENCY_STA_RUN) \
	  $(LATENCY_COMPOUND_RUN) \
	  $(LATENCY_BMODE_RUN) \
	done; \
	exit $$status

# 32 kHz line rate with 4,096-sample lines and 60% random ready, single firing,
# then the best rates of coded, inverted, Doppler, STA and compound lines, and
# B-mode lines at 32 kHz
line-rate:
	@status=0; \
	for build in $(BUILDS); do \
	  ( $(call RUN_FIGURE,line_rate,$$build,) ) || { echo "line-rate $$build: failed"; status=1; }; \
	  grep -h "^tb_top line_rate" $(FIGURE_DIR)/line_rate/$$build/run.log; \
	  ( $(call RUN_FIGURE,line_rate_coded,$$build,) ) || { echo "line-rate coded $$build: failed"; status=1; }; \
	  grep -h "^tb_top line_rate_coded" $(FIGURE_DIR)/line_rate_coded/$$build/run.log; \
	  $(LINE_RATE_INVERT_RUN) \
	  $(LINE_RATE_DOPPLER_RUN) \
	  $(LINE_RATE_STA_RUN) \
	  $(LINE_RATE_COMPOUND_RUN) \
	  $(LINE_RATE_BMODE_RUN) \
	done; \
	exit $$status

# Point-target peak and sidelobes of Barker-13 and Golay-16 pair lines, at a
# short and at the longest chip. The requirements set no numeric target for
# them, so the target passes when the runs complete and the figures parse.
sidelobes:
	@status=0; \
	for build in $(BUILDS); do \
	  ( $(call RUN_FIGURE,sidelobes,$$build,+capture_dir=.) ) || { echo "sidelobes $$build: simulation failed"; status=1; }; \
	  python3 $(ALB_ROOT)/dv/model/sidelobes.py $(FIGURE_DIR)/sidelobes/$$build || status=1; \
	  $(SIDELOBES_CHECK) \
	done; \
	exit $$status

# Verdict of one figure against the real geometry in run.log
# $(call GEOMETRY_VERDICT,figure,name)
GEOMETRY_VERDICT = \
  case "$$(grep -hE '^focus accuracy $(1) (LARGE|SMALL):' run.log)" in \
    *", met") ;; \
    *", missed") echo "delay-accuracy $$build: $(2) misses the target"; status=1 ;; \
    *) echo "delay-accuracy $$build: no $(2)"; status=1 ;; \
  esac;

# Applied delay against the exact law over random legal geometries, then
# receive and STA delays against the real geometry of random curved arrays
delay-accuracy:
	@status=0; \
	for build in $(BUILDS); do \
	  mkdir -p $(FIGURE_DIR)/focus/$$build && cd $(FIGURE_DIR)/focus/$$build && \
	  timeout 1200 $(call SIM_RUN,$(ALB_ROOT)/dv/unit/focus/files.f,tb_focus,$$($(shell_param)),$(SEED),+real_geometry) \
	    > run.log 2>&1 || { echo "delay-accuracy $$build: simulation failed"; status=1; }; \
	  grep -h "^focus accuracy" run.log || { echo "delay-accuracy $$build: no figure"; status=1; }; \
	  $(call GEOMETRY_VERDICT,geometry,real-geometry receive figure) \
	  $(call GEOMETRY_VERDICT,geometry sta,real-geometry STA figure) \
	done; \
	exit $$status

figures: delay-accuracy accuracy latency line-rate sidelobes harmonic doppler sta compound bmode

# Outputs of the older release against this one, same tests and seeds. Every
# record of release 1.6 passes the 16 stages of the B-mode detector, so each
# stream beat is 16 cycles later than in release 1.5.
OLD_RELEASE   ?= 2373ab8
STREAM_OFFSET ?= 16

release-compare:
	python3 $(ALB_ROOT)/dv/compare_release.py --old $(OLD_RELEASE) \
	  --build-dir $(BUILD_DIR)/release-compare --builds "$(BUILDS)" --jobs $(JOBS) \
	  --stream-offset $(STREAM_OFFSET)

# =============================================================================
# Mutants
# =============================================================================

MUTANT_TABLE  ?= $(ALB_ROOT)/dv/mutants/mutants.tsv
MUTANT_RUN    := $(ALB_ROOT)/dv/mutants/run.py
MUTANT_PROOFS := $(BUILD_DIR)/mutant_proofs
EQY_DIR       := $(ALB_ROOT)/dv/mutants/eqy

mutants:
	@status=0; \
	python3 $(MUTANT_RUN) --table $(MUTANT_TABLE) --jobs $(JOBS) --out $(BUILD_DIR)/mutants || status=1; \
	$(MAKE) --no-print-directory mutant-proofs || status=1; \
	exit $$status

# Equivalence proofs behind the waivers, each on a copy with the row's fault
mutant-proofs:
	@rm -rf $(MUTANT_PROOFS)
	@mkdir -p $(MUTANT_PROOFS)/11 $(MUTANT_PROOFS)/27 $(MUTANT_PROOFS)/62 $(MUTANT_PROOFS)/64 $(MUTANT_PROOFS)/83 \
	  $(MUTANT_PROOFS)/101
	@status=0; \
	python3 $(MUTANT_RUN) --table $(MUTANT_TABLE) --plant 11 --out $(MUTANT_PROOFS)/11 && \
	  sed 's#build/mutants_eqy/11/#$(MUTANT_PROOFS)/11/#' $(EQY_DIR)/11.eqy > $(MUTANT_PROOFS)/11/11.eqy && \
	  ( cd $(ALB_ROOT) && eqy -f -j 2 -d $(MUTANT_PROOFS)/11/work $(MUTANT_PROOFS)/11/11.eqy ) \
	    > $(MUTANT_PROOFS)/11.log 2>&1 || status=1; \
	echo "mutant 11: $$(grep -h 'DONE' $(MUTANT_PROOFS)/11.log | tail -n 1)"; \
	python3 $(MUTANT_RUN) --table $(MUTANT_TABLE) --plant 27 --out $(MUTANT_PROOFS)/27/planted && \
	  sed 's/^module alb_scan_walk\b/module alb_scan_walk_mutant/' $(MUTANT_PROOFS)/27/planted/alb_scan_walk.sv \
	    > $(MUTANT_PROOFS)/27/alb_scan_walk_mutant.sv && \
	  cp $(ALB_ROOT)/rtl/include/alb_assert.svh $(ALB_ROOT)/rtl/pkg/alb_pkg.sv \
	    $(ALB_ROOT)/rtl/scan/alb_scan_walk.sv $(EQY_DIR)/27.sby $(EQY_DIR)/27_miter.sv $(MUTANT_PROOFS)/27 && \
	  ( cd $(MUTANT_PROOFS)/27 && sby -f 27.sby ) > $(MUTANT_PROOFS)/27.log 2>&1 || status=1; \
	echo "mutant 27: $$(grep -h 'DONE' $(MUTANT_PROOFS)/27.log | tr '\n' ' ')"; \
	mkdir -p $(MUTANT_PROOFS)/62/planted $(MUTANT_PROOFS)/64; \
	python3 $(MUTANT_RUN) --table $(MUTANT_TABLE) --plant 62 --out $(MUTANT_PROOFS)/62/planted && \
	  cp $(ALB_ROOT)/rtl/include/alb_assert.svh $(ALB_ROOT)/rtl/pkg/alb_pkg.sv \
	    $(addprefix $(ALB_ROOT)/rtl/iq/alb_iq_,table_pkg.sv pkg.sv mixer.sv fir.sv decim.sv demod.sv) \
	    $(EQY_DIR)/62.sby $(EQY_DIR)/62_check.sv $(MUTANT_PROOFS)/62 && \
	  ( cd $(MUTANT_PROOFS)/62 && sby -f 62.sby ) > $(MUTANT_PROOFS)/62.log 2>&1 || status=1; \
	echo "mutant 62: $$(grep -h 'DONE' $(MUTANT_PROOFS)/62.log | tr '\n' ' ')"; \
	python3 $(MUTANT_RUN) --table $(MUTANT_TABLE) --plant 64 --out $(MUTANT_PROOFS)/64 && \
	  sed 's#build/mutants_eqy/64/#$(MUTANT_PROOFS)/64/#' $(EQY_DIR)/64.eqy > $(MUTANT_PROOFS)/64/64.eqy && \
	  ( cd $(ALB_ROOT) && eqy -f -j 2 -d $(MUTANT_PROOFS)/64/work $(MUTANT_PROOFS)/64/64.eqy ) \
	    > $(MUTANT_PROOFS)/64.log 2>&1 || status=1; \
	echo "mutant 64: $$(grep -h 'DONE' $(MUTANT_PROOFS)/64.log | tail -n 1)"; \
	python3 $(MUTANT_RUN) --table $(MUTANT_TABLE) --plant 83 --out $(MUTANT_PROOFS)/83 && \
	  sed 's#build/mutants_eqy/83/#$(MUTANT_PROOFS)/83/#' $(EQY_DIR)/83.eqy > $(MUTANT_PROOFS)/83/83.eqy && \
	  ( cd $(ALB_ROOT) && eqy -f -j 2 -d $(MUTANT_PROOFS)/83/work $(MUTANT_PROOFS)/83/83.eqy ) \
	    > $(MUTANT_PROOFS)/83.log 2>&1 || status=1; \
	echo "mutant 83: $$(grep -h 'DONE' $(MUTANT_PROOFS)/83.log | tail -n 1)"; \
	python3 $(MUTANT_RUN) --table $(MUTANT_TABLE) --plant 101 --out $(MUTANT_PROOFS)/101 && \
	  sed 's#build/mutants_eqy/101/#$(MUTANT_PROOFS)/101/#' $(EQY_DIR)/101.eqy > $(MUTANT_PROOFS)/101/101.eqy && \
	  ( cd $(ALB_ROOT) && eqy -f -j 2 -d $(MUTANT_PROOFS)/101/work $(MUTANT_PROOFS)/101/101.eqy ) \
	    > $(MUTANT_PROOFS)/101.log 2>&1 || status=1; \
	echo "mutant 101: $$(grep -h 'DONE' $(MUTANT_PROOFS)/101.log | tail -n 1)"; \
	exit $$status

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
	  slack=$$(awk '/^worst slack/ {print $$3}' $(BUILD_DIR)/synth/$$build/slack.rpt 2>/dev/null); \
	  if [ -z "$$slack" ]; then \
	    echo "synth $$build: FAIL, no worst slack in the report"; status=1; \
	  elif awk -v slack="$$slack" 'BEGIN { exit !(slack < 0) }'; then \
	    echo "synth $$build: FAIL, negative setup slack $$slack ns"; status=1; \
	  fi; \
	done; \
	exit $$status

# =============================================================================
# Housekeeping
# =============================================================================

check-tools:
	@status=0; \
	for tool in $(VERILATOR) $(SLANG) verible-verilog-format sby eqy yices $(TOOL_COMMANDS); do \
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
include $(ALB_ROOT)/tools/pnr.mk
include $(ALB_ROOT)/tools/gls.mk
include $(ALB_ROOT)/dv/model/figures_invert.mk
include $(ALB_ROOT)/dv/model/figures_doppler.mk
include $(ALB_ROOT)/dv/model/figures_sta.mk
include $(ALB_ROOT)/dv/model/figures_compound.mk
include $(ALB_ROOT)/dv/model/figures_bmode.mk
