# the anode is laid out with two slices and the cathode with two CFEBs, the
# correlator whole, because it has no size define
PNR_BLOCKS := alct clct corr

PNR_TOP_alct := lia_alct
PNR_SIZE_DEFINE_alct := LIA_NUM_SLICES
PNR_SIZE_alct := 2
PNR_FILELIST_alct := rtl/lia_alct.f
PNR_CONFIG_alct := syn/config.mk
PNR_MACROS_alct := fakeram7_2048x39 fakeram7_256x34 fakeram7_256x32
PNR_FOLDER_alct := pnr
PNR_TESTBENCH_alct := tb_netlist
PNR_MODELS_alct := rtl/macros/*.sv

PNR_TOP_clct := lia_clct
PNR_SIZE_DEFINE_clct := LIA_NUM_CFEBS
PNR_SIZE_clct := 2
PNR_FILELIST_clct := rtl/lia_clct.f
PNR_CONFIG_clct := syn/lia_clct_config.mk
PNR_MACROS_clct :=
PNR_FOLDER_clct := pnr-clct
PNR_TESTBENCH_clct := tb_netlist_clct
PNR_MODELS_clct :=

PNR_TOP_corr := lia_corr
PNR_SIZE_DEFINE_corr :=
PNR_SIZE_corr :=
PNR_FILELIST_corr := rtl/lia_corr.f
PNR_CONFIG_corr := syn/lia_corr_config.mk
PNR_MACROS_corr :=
PNR_FOLDER_corr := pnr-corr
PNR_TESTBENCH_corr := tb_netlist_corr
PNR_MODELS_corr :=

# folders and files of block $(1)
pnr_dir = $(abspath $(BUILD))/$(PNR_FOLDER_$(1))
pnr_netlist = $(call pnr_dir,$(1))/synth/$(PNR_TOP_$(1)).v
pnr_results = $(call pnr_dir,$(1))/layout/results/asap7/$(PNR_TOP_$(1))/base
pnr_reports = $(call pnr_dir,$(1))/layout/reports/asap7/$(PNR_TOP_$(1))/base
pnr_logs = $(call pnr_dir,$(1))/layout/logs/asap7/$(PNR_TOP_$(1))/base

PNR_LAYOUT_EXE = $(shell command -v $(LAYOUT))
pnr_flow = $(MAKE) -C $(call pnr_dir,$(1))/layout -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG_$(1)) WORK_HOME=$(call pnr_dir,$(1))/layout \
	OPENROAD_EXE=$(PNR_LAYOUT_EXE) SYNTH_NETLIST_FILES=$(call pnr_netlist,$(1)) \
	NUM_CORES=$(JOBS)

PNR_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_CELL_LIBS = $(addprefix $(PNR_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)
pnr_libs = $(PNR_CELL_LIBS) $(foreach macro,$(PNR_MACROS_$(1)),$(PNR_LIB_DIR)/$(macro).lib)
pnr_lefs = $(FLOW_HOME)/platforms/asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef \
	$(foreach macro,$(PNR_MACROS_$(1)),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
pnr_sources = $(addprefix rtl/,$(filter-out +%,$(shell cat $(PNR_FILELIST_$(1))))) \
	$(if $(PNR_MACROS_$(1)),rtl/lia_ram_macro.sv)
PNR_CELL_MODELS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

define pnr_synth_steps
	mkdir -p $(call pnr_dir,$(1))/synth
	$(call synth_run,$(call pnr_dir,$(1))/synth,$(PNR_SIZE_$(1)),$(PNR_TOP_$(1)),$(PNR_FILELIST_$(1)),$(PNR_SIZE_DEFINE_$(1))) \
	  > $(call pnr_dir,$(1))/synth.log 2>&1 || { tail -40 $(call pnr_dir,$(1))/synth.log; exit 1; }
	@cat $(call pnr_dir,$(1))/synth/results.txt
endef

# without laypnr the flow would fall back to openroad
define pnr_layout_steps
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -x "$(PNR_LAYOUT_EXE)" || { echo "pnr: $(LAYOUT) not found"; exit 1; }
	rm -rf $(call pnr_dir,$(1))/layout
	mkdir -p $(call pnr_dir,$(1))/layout
	$(call pnr_flow,$(1)) > $(call pnr_dir,$(1))/layout.log 2>&1 || { tail -40 $(call pnr_dir,$(1))/layout.log; exit 1; }
endef

# fails on a router violation, an unrouted net, a negative slack at either
# corner or a port or endpoint without constraint
define pnr_summary_steps
	@grep -h "^Total " $(call pnr_dir,$(1))/layout.log | tail -1
	python3 tools/pnr_summary.py $(call pnr_logs,$(1)) $(call pnr_reports,$(1)) $(call pnr_results,$(1))
endef

# the checker refuses inputs in its working folder and paths through links, so
# it runs in a real folder with its inputs one folder below. Registers pair
# freely, so the layout summary counts the copies of the triplicated bits.
define equiv_run
	rm -rf $(call pnr_dir,$(1))/equiv-$(2)
	mkdir -p $(call pnr_dir,$(1))/equiv-$(2)/in
	cp $(3) $(call pnr_dir,$(1))/equiv-$(2)/in/net.v
	cp -r $(call pnr_dir,$(1))/synth/stages $(call pnr_dir,$(1))/equiv-$(2)/in/stages
	$(SYNTH) ref --top $(PNR_TOP_$(1)) $(addprefix --lib ,$(call pnr_libs,$(1))) -I rtl -D LIA_ASAP7_MACROS=1 \
	  $(if $(PNR_SIZE_DEFINE_$(1)),-D $(PNR_SIZE_DEFINE_$(1))=$(PNR_SIZE_$(1))) -o $(call pnr_dir,$(1))/equiv-$(2)/in/ref.v \
	  --findings $(call pnr_dir,$(1))/equiv-$(2)/in/findings.txt $(call pnr_sources,$(1)) \
	  > $(call pnr_dir,$(1))/equiv-$(2)/ref.log 2>&1
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(PNR_TOP_$(1))'"; \
	  echo "verilog_design2_top: '$(PNR_TOP_$(1))'"; \
	  echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(call pnr_libs,$(1)),'$(lib)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: dont_care"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; \
	  echo "budget_wall_s: 1800"; } > $(call pnr_dir,$(1))/equiv-$(2)/job.yaml
	cd $(call pnr_dir,$(1))/equiv-$(2) && $(EQUIV) --config job.yaml > run.log 2>&1 \
	  || { tail -5 run.log; echo "equivalence of the $(1) $(2) netlist not proved"; exit 1; }
	@grep -h "Verdict" $(call pnr_dir,$(1))/equiv-$(2)/run.log | tail -1
endef

comma := ,

# synthesized netlist from unknown state, with the kit's cell models and the
# project's macro models
define netlist_steps
	mkdir -p $(call pnr_dir,$(1))/netlist
	$(SIM_NETLIST) $(addprefix -v ,$(wildcard $(PNR_CELL_MODELS)/*RVT*.v) $(PNR_CELL_MODELS)/empty.v) \
	  $(PNR_MODELS_$(1)) $(call pnr_netlist,$(1)) dv/netlist/$(PNR_TESTBENCH_$(1)).sv \
	  --top $(PNR_TESTBENCH_$(1)) --seed 1 \
	  > $(call pnr_dir,$(1))/netlist/sim.log 2>&1 || { tail -20 $(call pnr_dir,$(1))/netlist/sim.log; exit 1; }
	@grep -h "PASS\|lct \|upset" $(call pnr_dir,$(1))/netlist/sim.log
endef

define pnr_block_rules
.PHONY: pnr-$(1) pnr-synth-$(1) pnr-layout-$(1) pnr-summary-$(1) pnr-hold-$(1)
.PHONY: pnr-equiv-$(1) pnr-equiv-synth-$(1) pnr-equiv-routed-$(1) netlist-$(1)

pnr-$(1):
	$$(call pnr_synth_steps,$(1))
	$$(call pnr_layout_steps,$(1))
	$$(call pnr_summary_steps,$(1))

pnr-synth-$(1):
	$$(call pnr_synth_steps,$(1))

pnr-layout-$(1):
	$$(call pnr_layout_steps,$(1))
	$$(call pnr_summary_steps,$(1))

pnr-summary-$(1):
	$$(call pnr_summary_steps,$(1))

# hold buffers of the routed netlist by the registers and ports they serve
pnr-hold-$(1):
	python3 tools/hold_buffers.py $$(call pnr_results,$(1))/6_final.v $$(call pnr_lefs,$(1))

pnr-equiv-$(1): pnr-equiv-synth-$(1) pnr-equiv-routed-$(1)

pnr-equiv-synth-$(1):
	$$(call equiv_run,$(1),synth,$$(call pnr_netlist,$(1)))

pnr-equiv-routed-$(1):
	$$(call equiv_run,$(1),routed,$$(call pnr_results,$(1))/6_final.v)

netlist-$(1):
	$$(call netlist_steps,$(1))
endef

$(foreach block,$(PNR_BLOCKS),$(eval $(call pnr_block_rules,$(block))))

.PHONY: pnr pnr-synth pnr-layout pnr-summary pnr-hold pnr-equiv pnr-equiv-synth pnr-equiv-routed netlist
pnr: $(addprefix pnr-,$(PNR_BLOCKS))
pnr-synth: $(addprefix pnr-synth-,$(PNR_BLOCKS))
pnr-layout: $(addprefix pnr-layout-,$(PNR_BLOCKS))
pnr-summary: $(addprefix pnr-summary-,$(PNR_BLOCKS))
pnr-hold: $(addprefix pnr-hold-,$(PNR_BLOCKS))
pnr-equiv: $(addprefix pnr-equiv-,$(PNR_BLOCKS))
pnr-equiv-synth: $(addprefix pnr-equiv-synth-,$(PNR_BLOCKS))
pnr-equiv-routed: $(addprefix pnr-equiv-routed-,$(PNR_BLOCKS))
netlist: $(addprefix netlist-,$(PNR_BLOCKS))

SIM_NETLIST := poppy sim -nospecify --timescale 1ns/1ps
