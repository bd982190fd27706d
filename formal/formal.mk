# included from the top Makefile, which provides BUILD and SIM_TEMPLATE

# longest first, so that make -j does not start the slowest proof last
FORMAL_PROOFS := lia_corr_match_shared lia_corr_match_alct_wide lia_corr_match_alct lia_tap \
	lia_clct_input lia_derand_queue_cover lia_clct_drift lia_derand_queue lia_fast_strobe \
	lia_readout_link lia_tmr_reg lia_clct_triad lia_corr_match_counts_wide lia_corr_merge \
	lia_corr_match_clct lia_corr_match_counts lia_tap_upset
FORMAL_BUILD = $(abspath $(BUILD))/formal
FORMAL_SEED ?= 1
FORMAL_SIM = $(subst {filelist},formal/lia_formal_tb.f,$(subst {top},lia_formal_tb,$(subst \
	{seed},$(FORMAL_SEED),$(subst {dut},lia_derand_queue,$(subst {args},+incdir+rtl,$(subst \
	{work},$(FORMAL_BUILD)/sim.work,$(SIM_TEMPLATE)))))))

FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_PROOFS)) formal-sim

.PHONY: formal formal-sim $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(FORMAL_TARGETS)
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs passed, harness simulation passed"

# A proof passes only when the solver reports PASS; a failure, an error or an undecided proof
# leaves another status and stops the build.
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@echo "proof $*"
	@cd formal && sby -f -d $(FORMAL_BUILD)/$* $*.sby > $(FORMAL_BUILD)/$*.log 2>&1; \
	  status=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$*/status 2>/dev/null); \
	  if [ "$$status" != PASS ]; then \
	    grep -E 'summary|DONE|ERROR' $(FORMAL_BUILD)/$*.log | tail -20; \
	    echo "proof $* did not pass: $${status:-no status}"; exit 1; \
	  fi
	@grep 'summary: ' $(FORMAL_BUILD)/$*.log | grep -E 'successful|returned' | sed 's/^.*summary: /  /'
	@grep 'Reached cover statement' $(FORMAL_BUILD)/$*.log | sed 's/^.*Reached/  reached/; s/ (.*$$//' || true

formal-sim:
	@mkdir -p $(FORMAL_BUILD)
	@echo "harness simulation, seed $(FORMAL_SEED)"
	@$(FORMAL_SIM) > $(FORMAL_BUILD)/sim.log 2>&1 || { tail -20 $(FORMAL_BUILD)/sim.log; exit 1; }
	@grep 'random cycles' $(FORMAL_BUILD)/sim.log || { echo "harness simulation did not finish"; exit 1; }
