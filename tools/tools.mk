# house tool commands; the rest of the build names only make variables

SIM := poppy sim
SIM_CACHE = $(BUILD)/sim/cache

# A run passes only when its log holds the pass line $(2) and no failure, error or fatal line, a
# design assertion's included, because the exit status of the simulator is lost in the pipe.
SIM_JUDGE = grep -q -E '$(2)' $(1) && ! grep -q -E '^(FAIL|ERROR|Error|%Error|FATAL|Fatal)|: FAIL' $(1) \
	|| { echo "FAIL: $(1) has a failure or error line, or no pass line" >&2; exit 1; }
SIM_PASS_LINE = ^((tb_[a-z_]+: )?PASS|TEST PASSED)

# $(1) unit (top or a unit name), $(2) test, $(3) seed; START gives the random start state (the seed if unset)
define SIM_RUN
	@mkdir -p $(BUILD)/sim
	if [ "$(1)" = "top" ]; then \
	  $(SIM) --cache $(SIM_CACHE) -F $(RTL_F) -F dv/tb/tb.f dv/model/sht_model.c --top tb_top \
	    --seed $(3) $(if $(FOUR_STATE),,--two-state=random:$(or $(START),$(3)) --two-state-module $(TOP)) \
	    +TEST=$(2) +SEED=$(3) $(SIM_ARGS); \
	else \
	  $(SIM) --cache $(SIM_CACHE) -F dv/unit/$(1)/unit.f --top tb_$(1) --seed $(3) \
	    $(if $(FOUR_STATE),,--two-state=random:$(or $(START),$(3)) --two-state-module sht_$(1)) \
	    +TEST=$(2) +SEED=$(3) $(SIM_ARGS); \
	fi 2>&1 | tee $(BUILD)/sim/$(1)_$(2)_$(3)$(SIM_TAG).log
	@$(call SIM_JUDGE,$(BUILD)/sim/$(1)_$(2)_$(3)$(SIM_TAG).log,$(SIM_PASS_LINE))
endef

# formal harness in simulation: $(1) harness (formal/<name>.f, top tb_<name>_fv), $(2) design
# module started from a random state, $(3) seed, $(4) cycles
define FORMAL_SIM_RUN
	$(SIM) --cache $(SIM_CACHE) -F formal/$(1).f --top tb_$(1)_fv --seed $(3) \
	  --two-state=random:$(3) --two-state-module $(2) +SEED=$(3) +CYCLES=$(4) \
	  2>&1 | tee $(BUILD)/formal/sim_$(1)_$(3).log
	@$(call SIM_JUDGE,$(BUILD)/formal/sim_$(1)_$(3).log,^tb_$(1)_fv: [0-9]+ cycles)
endef

ELAB_RUN = gatesyn lint --top $(TOP) --rules chip --no-latches \
	$(addprefix --ours rtl/ram/model/,$(shell cat $(MACRO_F))) -F $(RTL_F) \
	2>&1 | tee $(BUILD)/elab/lint.log

# The run passes only when its layout estimate (note FLOW-040) meets the clock of the constraints;
# a miss, or a log without that note, fails.
SYNTH_RUN = RESET_UNBUFFERED=1 TMPDIR=/tmp gatesyn tools/synth.tcl $(TOP) $(BUILD)/synth \
	2>&1 | tee $(BUILD)/synth/synth.log; \
	grep -E '\[FLOW-040\].* is met with [0-9.]+ ps to spare' $(BUILD)/synth/synth.log \
	|| { echo "FAIL: the synthesis estimate misses the clock, or has no FLOW-040 line:" >&2; \
	grep 'FLOW-040' $(BUILD)/synth/synth.log >&2 || true; exit 1; }

SIM_ELAB = poppy elab

.PHONY: tools-check
tools-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done

# compile only, to tell a build error from a failing test
.PHONY: sim-elab
sim-elab:
	@mkdir -p $(BUILD)/sim
	if [ "$(UNIT)" = "top" ]; then \
	  $(SIM_ELAB) -F $(RTL_F) -F dv/tb/tb.f --top tb_top; \
	else \
	  $(SIM_ELAB) -F dv/unit/$(UNIT)/unit.f --top tb_$(UNIT); \
	fi > $(BUILD)/sim/elab_$(UNIT).log 2>&1

# gate-level runs of the synthesized netlist in four states, with the platform's cell models and
# the macros' own models; $(1) run name, $(2) bench sources, top and plusargs
GATE_NETLIST = $(BUILD)/synth/$(TOP).v
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
GATE_PKGS = rtl/common/sht_pkg.sv $(filter-out rtl/common/sht_pkg.sv,$(wildcard rtl/*/sht_*_pkg.sv))

define GATE_RUN
	@mkdir -p $(BUILD)/gate
	@test -f $(GATE_NETLIST) || { echo "missing netlist $(GATE_NETLIST): run make synth" >&2; exit 1; }
	@test -n "$(GATE_CELLS)" || { echo "missing cell models under FLOW_HOME=$(FLOW_HOME)" >&2; exit 1; }
	$(SIM) --cache $(BUILD)/gate/cache -nospecify $(GATE_CELLS) -F $(MACRO_F) $(GATE_PKGS) \
	  $(GATE_NETLIST) $(2) 2>&1 | tee $(BUILD)/gate/$(1).log
	@$(call SIM_JUDGE,$(BUILD)/gate/$(1).log,^PASS)
endef
