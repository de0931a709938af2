# Shehnai-TM build and test entry points
SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
TEST ?=
SEED ?= 1
UNIT ?= top

RTL_F := rtl/sht.f
MACRO_F := rtl/ram/model/macros.f
TOP := sht_top

include tools/tools.mk
include tools/pnr.mk
-include models/model.mk

.PHONY: all lint lint-verilator lint-slang test elab synth coverage formal formal-proof formal-sim mutants model pnr pnr-unit pnr-recheck pnr-recheck-unit gate-smoke gate-xcheck clean

all: lint test elab

# lint: the simulation view (assertions in) and the synthesis view (macros in)
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) lint/waivers.vlt -F $(RTL_F)
	verilator --lint-only -Wall -DSYNTHESIS --top-module $(TOP) lint/waivers.vlt -F $(MACRO_F) -F $(RTL_F)

lint-slang:
	slang --quiet --top $(TOP) -F $(RTL_F)
	slang --quiet --top $(TOP) -DSYNTHESIS -F $(MACRO_F) -F $(RTL_F)

# one test with TEST= (UNIT=top or a unit name), else the regression list
test:
ifeq ($(TEST),)
	scripts/regress.sh
else
	@mkdir -p $(BUILD)/sim
	$(call SIM_RUN,$(UNIT),$(TEST),$(SEED))
endif

elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB_RUN)

synth:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_RUN)

mutants:
	scripts/mutants.sh run

# proofs at small sizes, then the same properties in simulation; reach must
# fail, which shows that the depth of the bounded proof holds a whole migration
FORMAL_PROOFS := cellfree:prove qm_order:bmc qm_order:reach
FORMAL_JOBS ?= 2
FORMAL_CYCLES ?= 20000

formal: formal-proof formal-sim

# the proofs run FORMAL_JOBS at a time, each with its own directory and log
formal-proof:
	@mkdir -p $(BUILD)/formal
	status=0; running=0; \
	for proof in $(FORMAL_PROOFS); do \
	  name=$${proof%%:*}; task=$${proof#*:}; \
	  if [ $$running -ge $(FORMAL_JOBS) ]; then wait -n || status=1; running=$$((running - 1)); fi; \
	  TMPDIR=/tmp sby -f -d $(BUILD)/formal/$${name}_$$task formal/$$name.sby $$task \
	    > $(BUILD)/formal/$${name}_$$task.log 2>&1 & running=$$((running + 1)); \
	done; \
	while [ $$running -gt 0 ]; do wait -n || status=1; running=$$((running - 1)); done; \
	for proof in $(FORMAL_PROOFS); do \
	  grep -h 'summary: \(engine\|failed\|Elapsed clock\)\|DONE' \
	    $(BUILD)/formal/$${proof%%:*}_$${proof#*:}.log || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "make formal: a proof failed or was not decided" >&2; fi; \
	exit $$status

formal-sim:
	@mkdir -p $(BUILD)/formal
	$(call FORMAL_SIM_RUN,cellfree,sht_cellfree,$(SEED),$(FORMAL_CYCLES))
	$(call FORMAL_SIM_RUN,qm,sht_qm,$(SEED),$(FORMAL_CYCLES))

# line and branch coverage of rtl/ under Verilator, JOBS at a time
coverage:
	scripts/coverage.sh

# layout unit by unit, then the check of every unit's reports; PNR_UNITS=deq runs one
PNR_UNITS ?= mcast dram_blk stats ingress deq dram_arb admit qm cellbuf regs refill spill sched mcast_count

pnr: tools-check-pnr
	status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || status=1; \
	done; \
	scripts/pnr_check.py $(BUILD)/pnr $(PNR_UNITS) | tee $(BUILD)/pnr/check.txt || status=1; \
	exit $$status

pnr-unit:
	$(call PNR_UNIT_RUN,$(PNR_UNIT))

# layouts of an earlier make pnr in $(BUILD)/pnr read again against the present sources, with the
# constraints of that run: the corner report, equivalence of the routed netlist, and the check
pnr-recheck: tools-check-pnr
	status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-recheck-unit PNR_UNIT=$$unit || status=1; \
	done; \
	scripts/pnr_check.py $(BUILD)/pnr $(PNR_UNITS) | tee $(BUILD)/pnr/check.txt || status=1; \
	exit $$status

pnr-recheck-unit:
	$(call PNR_UNIT_RECHECK,$(PNR_UNIT))

# the synthesized netlist of make synth: one top-level test, and the control outputs known from the
# first cycle after a reset that starts from unknown values
gate-smoke:
	$(call GATE_RUN,smoke,-F dv/tb/tb.f dv/model/sht_model.c --top tb_top --seed 1 +TEST=smoke +SEED=1)

gate-xcheck:
	$(call GATE_RUN,xcheck,dv/gate/tb_gate_xcheck.sv --top tb_gate_xcheck --seed 1)

ifeq ($(wildcard models/model.mk),)
model:
	@echo "make model: models/model.mk is missing" >&2
	@false
endif

clean:
	rm -rf $(BUILD)
