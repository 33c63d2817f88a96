# =============================================================================
# formal.mk : property proofs and their simulation runs
# =============================================================================

FORMAL_DIR    := $(ALB_ROOT)/dv/formal
FORMAL_OUT    ?= $(BUILD_DIR)/formal
FORMAL_PROOFS ?= fifo packer scan commit
FORMAL_JOBS   ?= 2

# Unit testbench that hosts the bound properties of each proof
FORMAL_HOST_fifo   := packer
FORMAL_HOST_packer := packer
FORMAL_HOST_scan   := scan
FORMAL_HOST_commit := regfile

.PHONY: formal formal-sim

# Every task of every proof runs in turn, and an undecided task fails like a
# counterexample. TMPDIR is kept short because abc can hang on a long one.
formal:
	@mkdir -p $(FORMAL_OUT)
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  echo "formal $$proof"; \
	  ( cd $(FORMAL_DIR)/$$proof && ALB_ROOT=$(ALB_ROOT) TMPDIR=/tmp sby -f -j $(FORMAL_JOBS) --sequential \
	      --prefix $(FORMAL_OUT)/$$proof $$proof.sby ) > $(FORMAL_OUT)/$$proof.log 2>&1 \
	    || status=1; \
	  grep -h "DONE" $(FORMAL_OUT)/$$proof.log; \
	done; \
	if (( status )); then echo "formal: FAIL"; else echo "formal: pass"; fi; \
	exit $$status

# The same properties as concurrent assertions, bound into the unit testbenches
formal_param = $(if $(filter small,$(1)),1,0)

formal-sim:
	@status=0; \
	$(foreach proof,$(FORMAL_PROOFS),$(foreach build,$(BUILDS), \
	  dir=$(FORMAL_OUT)/sim/$(proof)/$(build); \
	  mkdir -p $$dir; \
	  ( cd $$dir && ALB_ROOT=$(ALB_ROOT) $(call SIM_RUN,$(FORMAL_DIR)/$(proof)/sim.f,tb_$(FORMAL_HOST_$(proof)),$(call formal_param,$(build)),$(SEED)) ) \
	    > $$dir/sim.log 2>&1 || status=1; \
	  echo "formal-sim $(proof) $(build): $$(tail -n 1 $$dir/sim.log)";)) \
	exit $$status
