# Liathach-ALCT build targets. Tool commands live in tools/flow.mk.

include tools/flow.mk

BUILD ?= build
JOBS ?= $(shell nproc)
BUILDS := rtl/lia_alct.f rtl/lia_alct_s2.f
CLCT_BUILDS := rtl/lia_clct.f rtl/lia_clct_c2.f
CORR_BUILDS := rtl/lia_corr.f
TB_FILELISTS := --filelist tb_alct=dv/tb_alct.f --filelist tb_pattern=dv/tb_pattern.f \
	--filelist tb_match=dv/tb_match.f --filelist tb_crc=dv/tb_match.f \
	--filelist tb_clct=dv/tb_clct.f --filelist tb_clct_input=dv/clct/tb_clct_input.f \
	--filelist tb_clct_pattern=dv/clct/tb_clct_pattern.f \
	--filelist tb_clct_ghost_sort=dv/clct/tb_clct_ghost_sort.f \
	--filelist tb_clct_ref_selftest=dv/clct/model/tb_clct_ref_selftest.f \
	--filelist tb_corr=dv/tb_corr.f --filelist tb_corr_input=dv/corr/tb_corr_input.f \
	--filelist tb_corr_match=dv/corr/tb_corr_match.f --filelist tb_chamber=dv/tb_chamber.f
TB_DUTS := --dut tb_alct=lia_alct --dut tb_pattern=lia_pattern --dut tb_match=lia_match --dut tb_crc=tb_crc \
	--dut tb_clct=lia_clct --dut tb_clct_input=lia_clct_input --dut tb_clct_pattern=lia_clct_pattern \
	--dut tb_clct_ghost_sort=lia_clct_ghost_sort --dut tb_clct_ref_selftest=tb_clct_ref_selftest \
	--dut tb_corr=lia_corr --dut tb_corr_input=lia_corr_input --dut tb_corr_match=lia_corr_match \
	--dut tb_chamber=lia_tb_chamber_blocks
# each block's RTL file list, over which make coverage reports it, and the prefix of its mutant units
TB_BLOCKS := --block anode=rtl/lia_alct.f: --block cathode=rtl/lia_clct.f:clct_ --block correlator=rtl/lia_corr.f:corr_
ONLY ?=
# regular expression on the ids of the mutant rows that make mutants runs
ROWS ?=
TEST_ARGS = --build $(BUILD)/test --jobs $(JOBS) $(TB_FILELISTS) $(TB_DUTS)
LINT_TARGETS := lint-verilator-alct lint-verilator-clct lint-verilator-corr lint-slang-alct lint-slang-clct \
	lint-slang-corr
ELAB_TARGETS := elab-alct elab-clct elab-corr

.PHONY: all lint lint-verilator lint-slang test elab targets clean
.PHONY: lint-alct lint-clct lint-verilator-alct lint-verilator-clct lint-slang-alct lint-slang-clct
.PHONY: elab-alct elab-clct test-clct test-corr test-chamber
.PHONY: lint-corr lint-verilator-corr lint-slang-corr elab-corr

all: lint test elab

lint: $(LINT_TARGETS)

lint-verilator: lint-verilator-alct lint-verilator-clct lint-verilator-corr

lint-slang: lint-slang-alct lint-slang-clct lint-slang-corr

lint-alct: lint-verilator-alct lint-slang-alct

lint-clct: lint-verilator-clct lint-slang-clct

lint-corr: lint-verilator-corr lint-slang-corr

lint-verilator-alct:
	@for f in $(BUILDS); do \
	  echo "verilator -Wall $$f"; \
	  verilator --lint-only -Wall rtl/lia_lint.vlt -F $$f --top-module lia_alct || exit 1; \
	done

lint-verilator-clct:
	@for f in $(CLCT_BUILDS); do \
	  echo "verilator -Wall $$f"; \
	  verilator --lint-only -Wall rtl/lia_clct_lint.vlt -F $$f --top-module lia_clct || exit 1; \
	done

lint-verilator-corr:
	@for f in $(CORR_BUILDS); do \
	  echo "verilator -Wall $$f"; \
	  verilator --lint-only -Wall rtl/lia_corr_lint.vlt -F $$f --top-module lia_corr || exit 1; \
	done

lint-slang-alct:
	@for f in $(BUILDS); do \
	  echo "slang $$f"; \
	  slang --top lia_alct -Wextra -Werror -F $$f || exit 1; \
	done

lint-slang-clct:
	@for f in $(CLCT_BUILDS); do \
	  echo "slang $$f"; \
	  slang --top lia_clct -Wextra -Werror -F $$f || exit 1; \
	done

lint-slang-corr:
	@for f in $(CORR_BUILDS); do \
	  echo "slang $$f"; \
	  slang --top lia_corr -Wextra -Werror -F $$f || exit 1; \
	done

test:
	LIA_SIM_TEMPLATE='$(SIM_TEMPLATE)' python3 dv/run_tests.py $(TEST_ARGS) --only '$(ONLY)'

# the cathode block alone: its top-level, unit and model tests from the common list
test-clct:
	mkdir -p $(BUILD)/test-clct
	grep -E '^tb_clct' dv/tests/tests.lst > $(BUILD)/test-clct/tests.lst
	LIA_SIM_TEMPLATE='$(SIM_TEMPLATE)' python3 dv/run_tests.py --build $(BUILD)/test-clct \
	  --list $(BUILD)/test-clct/tests.lst --jobs $(JOBS) $(TB_FILELISTS) $(TB_DUTS) --only '$(ONLY)'

# the correlator alone: its top-level tests from the common list
test-corr:
	mkdir -p $(BUILD)/test-corr
	grep -E '^tb_corr' dv/tests/tests.lst > $(BUILD)/test-corr/tests.lst
	LIA_SIM_TEMPLATE='$(SIM_TEMPLATE)' python3 dv/run_tests.py --build $(BUILD)/test-corr \
	  --list $(BUILD)/test-corr/tests.lst --jobs $(JOBS) $(TB_FILELISTS) $(TB_DUTS) --only '$(ONLY)'

# the three blocks on one chip: the chamber tests from the common list
test-chamber:
	mkdir -p $(BUILD)/test-chamber
	grep -E '^tb_chamber' dv/tests/tests.lst > $(BUILD)/test-chamber/tests.lst
	LIA_SIM_TEMPLATE='$(SIM_TEMPLATE)' python3 dv/run_tests.py --build $(BUILD)/test-chamber \
	  --list $(BUILD)/test-chamber/tests.lst --jobs $(JOBS) $(TB_FILELISTS) $(TB_DUTS) --only '$(ONLY)'

targets:
	LIA_SIM_TEMPLATE='$(SIM_TEMPLATE)' python3 dv/run_tests.py --build $(BUILD)/targets \
	  --list dv/tests/targets.lst --jobs $(JOBS) $(TB_FILELISTS) $(TB_DUTS) --timeout 3600 --only '$(ONLY)'

elab: $(ELAB_TARGETS)

elab-alct:
	@for f in $(BUILDS); do \
	  echo "elaboration check $$f"; \
	  $(ELAB) --top lia_alct -F $$f || exit 1; \
	done

elab-clct:
	@for f in $(CLCT_BUILDS); do \
	  echo "elaboration check $$f"; \
	  $(ELAB) --top lia_clct -F $$f || exit 1; \
	done

elab-corr:
	@for f in $(CORR_BUILDS); do \
	  echo "elaboration check $$f"; \
	  $(ELAB) --top lia_corr -F $$f || exit 1; \
	done

clean:
	rm -rf $(BUILD)

# full-size synthesis and timing at the slow corner, every block
.PHONY: synth synth-alct synth-clct synth-corr
synth: synth-alct synth-clct synth-corr

synth-alct:
	mkdir -p $(BUILD)/synth
	$(call synth_run,$(abspath $(BUILD))/synth,7) > $(BUILD)/synth.log 2>&1 || { tail -40 $(BUILD)/synth.log; exit 1; }
	@cat $(BUILD)/synth/results.txt

synth-clct:
	mkdir -p $(BUILD)/synth-clct
	$(call synth_run,$(abspath $(BUILD))/synth-clct,7,lia_clct,rtl/lia_clct.f,LIA_NUM_CFEBS) \
	  > $(BUILD)/synth-clct.log 2>&1 || { tail -40 $(BUILD)/synth-clct.log; exit 1; }
	@cat $(BUILD)/synth-clct/results.txt

# the correlator has no size define, its key ranges are top parameters left at their defaults,
# so the size define passed here is the default one and unused
synth-corr:
	mkdir -p $(BUILD)/synth-corr
	$(call synth_run,$(abspath $(BUILD))/synth-corr,7,lia_corr,rtl/lia_corr.f) \
	  > $(BUILD)/synth-corr.log 2>&1 || { tail -40 $(BUILD)/synth-corr.log; exit 1; }
	@cat $(BUILD)/synth-corr/results.txt

include formal/formal.mk
include dv/coverage/coverage.mk
include dv/mutants/equivalence/equivalence.mk
include tools/pnr.mk

# deliberate test bugs of dv/mutants/mutants.tsv, each in a copy of the RTL
MUTANT_ARGS = --build $(abspath $(BUILD))/mutants --jobs $(JOBS) $(TB_FILELISTS) $(TB_DUTS) $(TB_BLOCKS) \
	--reference $(abspath $(BUILD))/test/times.tsv --write-order $(abspath $(BUILD))/mutants/kill_order.tsv

.PHONY: mutants
mutants:
	LIA_SIM_TEMPLATE='$(SIM_TEMPLATE)' python3 dv/mutants/run.py $(MUTANT_ARGS) --rows '$(ROWS)'

# Every CI target in one pool of JOBS processes, the longest jobs first. The killing runs of the mutants
# are checked against the results of make test once it is done.
.PHONY: ci
ci:
	@LIA_SIM_TEMPLATE='$(SIM_TEMPLATE)' python3 dv/ci.py --build $(BUILD)/ci --jobs $(JOBS) \
	  --commands 'lint=$(LINT_TARGETS)' --commands 'elab=$(ELAB_TARGETS)' \
	  --commands 'formal=$(FORMAL_TARGETS)' --commands 'mutant-proofs=$(MUTANT_PROOF_TARGETS)' \
	  --test '$(TEST_ARGS)' --coverage '$(COVERAGE_ARGS)' --mutants '$(MUTANT_ARGS)'
