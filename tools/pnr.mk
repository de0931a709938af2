# layout of one unit: gatesyn from the flow's variables, the stock flow on laypnr, and eqcheck of the
# routed netlist against gatesyn's reference of the same sources and parameters

PNR_WORK = $(abspath $(BUILD)/pnr)
PNR_CORES ?= 4
PNR_CONFIG = $(abspath syn/config.mk)
PNR_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_EQ_LIBS = $(wildcard $(foreach kind,AO INVBUF OA SIMPLE,$(PNR_LIB_DIR)/asap7sc7p5t_$(kind)_RVT_SS_nldm_*.lib.gz)) \
	$(PNR_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(addprefix $(PNR_LIB_DIR)/,fakeram7_256x256.lib fakeram7_2048x39.lib fakeregfile_128x64.lib)

# $(1) unit; the flow's make with this unit's variables, and the port clock following the tree
PNR_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	WORK_HOME=$(PNR_WORK) UNIT=$(1) NUM_CORES=$(PNR_CORES) POST_FLOORPLAN_TCL=$(abspath tools/pnr_hooks.tcl)

# $(1) unit: synthesis, reference, layout up to the final report (no GDS merge), report of both
# corners, equivalence
define PNR_UNIT_RUN
	rm -rf $(PNR_WORK)/$(1) $(foreach kind,logs objects reports results,$(PNR_WORK)/$(kind)/asap7/$(1))
	mkdir -p $(PNR_WORK)/$(1)/eq/in
	RESET_UNBUFFERED=1 $(call PNR_FLOW,$(1)) YOSYS_EXE=gatesyn SYNTH_GATESYN_STAGES=$(PNR_WORK)/$(1)/eq/in/st \
	  RUN_YOSYS_ARGS="--orfs -o $(PNR_WORK)/$(1)/netlist.v" run-yosys > $(PNR_WORK)/$(1)/synth.log 2>&1
	$(call PNR_FLOW,$(1)) YOSYS_EXE=gatesyn RUN_YOSYS_ARGS="--orfs -ref $(PNR_WORK)/$(1)/eq/in/ref.v" \
	  run-yosys > $(PNR_WORK)/$(1)/ref.log 2>&1
	$(call PNR_FLOW,$(1)) OPENROAD_EXE=$$(command -v laypnr) SYNTH_NETLIST_FILES=$(PNR_WORK)/$(1)/netlist.v \
	  $(PNR_WORK)/logs/asap7/$(1)/base/6_report.log $(PNR_WORK)/results/asap7/$(1)/base/6_final.sdc \
	  > $(PNR_WORK)/$(1)/flow.log 2>&1 || echo "layout failed, see $(PNR_WORK)/$(1)/flow.log" >&2
	$(call PNR_FLOW,$(1)) OPENROAD_EXE=$$(command -v laypnr) RUN_SCRIPT=$(abspath syn/corners.tcl) \
	  PNR_REPORT_HOOK=$(abspath tools/pnr_report_hook.tcl) \
	  RUN_LOG_NAME_STEM=corners run > $(PNR_WORK)/$(1)/corners.log 2>&1 || echo "no corner report" >&2
	cp $(PNR_WORK)/results/asap7/$(1)/base/6_final.v $(PNR_WORK)/$(1)/eq/in/final.v
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/final.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: 'sht_$(1)'"; \
	  echo "verilog_design2_top: 'sht_$(1)'"; \
	  echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(PNR_EQ_LIBS),'$(lib)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  echo "hints: ['in/st']"; \
	  echo "budget_wall_s: 1800"; \
	  echo "report_json: 'report.json'"; \
	} > $(PNR_WORK)/$(1)/eq/job.yaml
	cd $(PNR_WORK)/$(1)/eq && { status=0; eqcheck --config job.yaml > eq.log 2>&1 || status=$$?; \
	  echo "$$status" > exit_code; }
endef
comma := ,

.PHONY: tools-check-pnr
tools-check-pnr:
	@for tool in gatesyn laypnr eqcheck; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done
	@test -f $(FLOW_HOME)/Makefile || { echo "missing flow: FLOW_HOME=$(FLOW_HOME)" >&2; exit 1; }
