PNR_SLICES := 2
PNR_DIR = $(abspath $(BUILD))/pnr
PNR_NETLIST = $(PNR_DIR)/synth/lia_alct.v
PNR_RESULTS = $(PNR_DIR)/layout/results/asap7/lia_alct/base
PNR_REPORTS = $(PNR_DIR)/layout/reports/asap7/lia_alct/base
PNR_LOGS = $(PNR_DIR)/layout/logs/asap7/lia_alct/base
PNR_LAYOUT_EXE = $(shell command -v $(LAYOUT))
PNR_FLOW = $(MAKE) -C $(PNR_DIR)/layout -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR)/layout \
	OPENROAD_EXE=$(PNR_LAYOUT_EXE) SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
	NUM_CORES=$(JOBS)

PNR_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_LIBS = $(addprefix $(PNR_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	fakeram7_2048x39.lib fakeram7_256x34.lib fakeram7_256x32.lib)
PNR_SOURCES = $(addprefix rtl/,$(filter-out +%,$(shell cat rtl/lia_alct.f)) lia_ram_macro.sv)
PNR_CELL_MODELS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

.PHONY: pnr pnr-synth pnr-layout pnr-summary pnr-hold pnr-equiv pnr-equiv-synth pnr-equiv-routed netlist

define pnr_synth_steps
	mkdir -p $(PNR_DIR)/synth
	$(call synth_run,$(PNR_DIR)/synth,$(PNR_SLICES)) > $(PNR_DIR)/synth.log 2>&1 || { tail -40 $(PNR_DIR)/synth.log; exit 1; }
	@cat $(PNR_DIR)/synth/results.txt
endef

# without laypnr the flow would fall back to openroad
define pnr_layout_steps
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -x "$(PNR_LAYOUT_EXE)" || { echo "pnr: $(LAYOUT) not found"; exit 1; }
	rm -rf $(PNR_DIR)/layout
	mkdir -p $(PNR_DIR)/layout
	$(PNR_FLOW) > $(PNR_DIR)/layout.log 2>&1 || { tail -40 $(PNR_DIR)/layout.log; exit 1; }
endef

# fails on a router violation, an unrouted net, a negative slack at either
# corner or a port or endpoint without constraint
define pnr_summary_steps
	@grep -h "^Total " $(PNR_DIR)/layout.log | tail -1
	python3 tools/pnr_summary.py $(PNR_LOGS) $(PNR_REPORTS) $(PNR_RESULTS)
endef

pnr:
	$(pnr_synth_steps)
	$(pnr_layout_steps)
	$(pnr_summary_steps)

pnr-synth:
	$(pnr_synth_steps)

pnr-layout:
	$(pnr_layout_steps)
	$(pnr_summary_steps)

pnr-summary:
	$(pnr_summary_steps)

# hold buffers of the routed netlist by the registers and ports they serve
PNR_LEFS = $(FLOW_HOME)/platforms/asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef \
	$(addprefix $(FLOW_HOME)/platforms/asap7/lef/,fakeram7_2048x39.lef fakeram7_256x34.lef fakeram7_256x32.lef)

pnr-hold:
	python3 tools/hold_buffers.py $(PNR_RESULTS)/6_final.v $(PNR_LEFS)

# the checker refuses inputs in its working folder and paths through links, so
# it runs in a real folder with its inputs one folder below.
define equiv_run
	rm -rf $(PNR_DIR)/equiv-$(1)
	mkdir -p $(PNR_DIR)/equiv-$(1)/in
	cp $(2) $(PNR_DIR)/equiv-$(1)/in/net.v
	cp -r $(PNR_DIR)/synth/stages $(PNR_DIR)/equiv-$(1)/in/stages
	$(SYNTH) ref --top lia_alct $(addprefix --lib ,$(PNR_LIBS)) -I rtl -D LIA_ASAP7_MACROS=1 \
	  -D LIA_NUM_SLICES=$(PNR_SLICES) -o $(PNR_DIR)/equiv-$(1)/in/ref.v \
	  --findings $(PNR_DIR)/equiv-$(1)/in/findings.txt $(PNR_SOURCES) > $(PNR_DIR)/equiv-$(1)/ref.log 2>&1
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: 'lia_alct'"; \
	  echo "verilog_design2_top: 'lia_alct'"; \
	  echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(PNR_LIBS),'$(lib)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: dont_care"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; \
	  echo "budget_wall_s: 1800"; } > $(PNR_DIR)/equiv-$(1)/job.yaml
	cd $(PNR_DIR)/equiv-$(1) && $(EQUIV) --config job.yaml > run.log 2>&1 \
	  || { tail -5 run.log; echo "equivalence of the $(1) netlist not proved"; exit 1; }
	@grep -h "Verdict" $(PNR_DIR)/equiv-$(1)/run.log | tail -1
endef

comma := ,

pnr-equiv: pnr-equiv-synth pnr-equiv-routed

pnr-equiv-synth:
	$(call equiv_run,synth,$(PNR_NETLIST))

pnr-equiv-routed:
	$(call equiv_run,routed,$(PNR_RESULTS)/6_final.v)

# synthesized netlist from unknown state, with the kit's cell models and the
# project's macro models
netlist:
	mkdir -p $(PNR_DIR)/netlist
	$(SIM_NETLIST) $(addprefix -v ,$(wildcard $(PNR_CELL_MODELS)/*RVT*.v) $(PNR_CELL_MODELS)/empty.v) \
	  rtl/macros/*.sv $(PNR_NETLIST) dv/netlist/tb_netlist.sv --top tb_netlist --seed 1 \
	  > $(PNR_DIR)/netlist/sim.log 2>&1 || { tail -20 $(PNR_DIR)/netlist/sim.log; exit 1; }
	@grep -h "PASS\|lct \|upset" $(PNR_DIR)/netlist/sim.log

SIM_NETLIST := poppy sim -nospecify --timescale 1ns/1ps
