# Liathach-ALCT build targets. Tool commands live in tools/flow.mk.

include tools/flow.mk

BUILD ?= build
JOBS ?= $(shell nproc)
BUILDS := rtl/lia_alct.f rtl/lia_alct_s2.f
TB_FILELISTS := --filelist tb_alct=dv/tb_alct.f --filelist tb_pattern=dv/tb_pattern.f \
	--filelist tb_match=dv/tb_match.f --filelist tb_crc=dv/tb_match.f
TB_DUTS := --dut tb_alct=lia_alct --dut tb_pattern=lia_pattern --dut tb_match=lia_match --dut tb_crc=tb_crc
ONLY ?=

.PHONY: all lint lint-verilator lint-slang test elab targets clean

all: lint test elab

lint: lint-verilator lint-slang

lint-verilator:
	@for f in $(BUILDS); do \
	  echo "verilator -Wall $$f"; \
	  verilator --lint-only -Wall rtl/lia_lint.vlt -F $$f --top-module lia_alct || exit 1; \
	done

lint-slang:
	@for f in $(BUILDS); do \
	  echo "slang $$f"; \
	  slang --top lia_alct -Wextra -Werror -F $$f || exit 1; \
	done

test:
	LIA_SIM_TEMPLATE='$(SIM_TEMPLATE)' python3 dv/run_tests.py --build $(BUILD)/test \
	  --jobs $(JOBS) $(TB_FILELISTS) $(TB_DUTS) --only '$(ONLY)'

targets:
	LIA_SIM_TEMPLATE='$(SIM_TEMPLATE)' python3 dv/run_tests.py --build $(BUILD)/targets \
	  --list dv/tests/targets.lst --jobs $(JOBS) $(TB_FILELISTS) $(TB_DUTS) --timeout 3600

elab:
	@for f in $(BUILDS); do \
	  echo "elaboration check $$f"; \
	  $(ELAB) --top lia_alct -F $$f || exit 1; \
	done

clean:
	rm -rf $(BUILD)

# full-size synthesis and timing at the slow corner
.PHONY: synth
synth:
	mkdir -p $(BUILD)/synth
	$(call synth_run,$(abspath $(BUILD))/synth,7) > $(BUILD)/synth.log 2>&1 || { tail -40 $(BUILD)/synth.log; exit 1; }
	@cat $(BUILD)/synth/results.txt

include formal/formal.mk
include dv/coverage/coverage.mk
include dv/mutants/equivalence/equivalence.mk
include tools/pnr.mk

# deliberate test bugs of dv/mutants/mutants.tsv, each in a copy of the RTL
.PHONY: mutants
mutants:
	LIA_SIM_TEMPLATE='$(SIM_TEMPLATE)' python3 dv/mutants/run.py --build $(abspath $(BUILD))/mutants \
	  --jobs $(JOBS) $(TB_FILELISTS) $(TB_DUTS)
