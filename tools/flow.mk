# recipes that run the simulator (poppy), synthesis and its lint (gatesyn),
# the router (laypnr) and the equivalence checker (eqcheck)

FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_NAMES := $(basename $(notdir $(MACRO_MODELS)))
# the first library sets the time unit, so the macros come last
MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(MACRO_NAMES)))
DONT_USE := '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'

SYNTH_TOP ?= $(TOP)
SYNTH_LIST ?= $(TOP_LIST)
SYNTH_PARAMS ?=
SYNTH_DIR := $(BUILD)/synth
# places where a power-up value may reach a decision (SV-295) and is known to be harmless
POWER_UP_WAIVERS := tools/power_up_waivers.txt

# macro models are trusted and kept as black boxes
GATESYN_LINT := gatesyn lint --rules chip --no-latches \
	$(foreach name,$(MACRO_NAMES),--ours rtl/macros/$(name).sv --blackbox $(name))

test:
	python3 tools/run_tests.py --testlist $(TESTLIST) --known-failures $(KNOWN_FAILURES) \
		--build $(BUILD)/tests --jobs $(JOBS) $(if $(filter 1,$(COVERAGE)),--coverage)

elab: elab-units elab-top

define RAM_ELAB
elab-units: elab-$(1)
.PHONY: elab-$(1)
elab-$(1):
	tools/elab_check.sh $(BUILD)/elab/$(1).log $(GATESYN_LINT) --top $(call ram_module,$(1)) \
		-G DEPTH=$(call ram_depth,$(1)) -G WIDTH=$(call ram_width,$(1)) rtl/kntb_ram_macro_pkg.sv \
		rtl/$(call ram_module,$(1)).sv
endef
$(foreach config,$(RAM_CONFIGS),$(eval $(call RAM_ELAB,$(config))))

elab-units: elab-kntb_reset_sync
.PHONY: elab-kntb_reset_sync
elab-kntb_reset_sync:
	tools/elab_check.sh $(BUILD)/elab/kntb_reset_sync.log $(GATESYN_LINT) --top kntb_reset_sync \
		rtl/kntb_reset_sync.sv

# the statistics unit also alone, as lint checks it
elab-units: elab-kntb_stats
.PHONY: elab-kntb_stats
elab-kntb_stats:
	tools/elab_check.sh $(BUILD)/elab/kntb_stats.log $(GATESYN_LINT) --top kntb_stats \
		rtl/kntb_pkg.sv rtl/kntb_stats.sv

# the lint does not follow power-up values, so the design is also read as synthesis reads it
elab-top:
	@$(call require,$(TOP_LIST),so the shipped build cannot be elaborated)
	tools/elab_check.sh $(BUILD)/elab/$(TOP).log $(GATESYN_LINT) --top $(TOP) -f $(TOP_LIST)
	gatesyn tools/synth.tcl -top $(TOP) -list $(TOP_LIST) -sdc syn/kntb.sdc -out $(BUILD)/elab \
		-stop_after flat $(addprefix -lib ,$(SLOW_LIBS) $(MACRO_LIBS)) > $(BUILD)/elab/$(TOP).read.log 2>&1
	tools/power_up_check.sh $(BUILD)/elab/$(TOP).read.log $(POWER_UP_WAIVERS)

# the log goes through tee, so pipefail carries the tool's exit status
synth:
	@$(call require,$(SYNTH_LIST),so synthesis is not built yet)
	mkdir -p $(SYNTH_DIR)
	gatesyn tools/synth.tcl -top $(SYNTH_TOP) -list $(SYNTH_LIST) -sdc syn/kntb.sdc -out $(SYNTH_DIR) \
		-threads $(JOBS) $(addprefix -param ,$(SYNTH_PARAMS)) $(addprefix -dont_use ,$(DONT_USE)) \
		$(addprefix -lib ,$(SLOW_LIBS) $(MACRO_LIBS)) 2>&1 | tee $(SYNTH_DIR)/$(SYNTH_TOP).log
	tools/synth_check.sh $(SYNTH_DIR)/$(SYNTH_TOP).log
	tools/power_up_check.sh $(SYNTH_DIR)/$(SYNTH_TOP).log $(POWER_UP_WAIVERS)

# a top-level test on the netlist of make synth, four-state from the start, with the cell models
GATE_TEST ?= smoke
.PHONY: gate
gate:
	@$(call require,$(SYNTH_DIR)/$(TOP).v,so make synth must run first)
	CELL_MODELS="$(CELL_MODELS)" tools/synth_gate.sh $(SYNTH_DIR)/$(TOP).v $(GATE_TEST) 1 $(BUILD)/gate

include syn/units.mk
PNR_DIR := $(BUILD)/pnr
NUM_CORES ?= 2
# 1 keeps each unit's netlist and finished flow stages, so only removed stages and the checks run again
PNR_RESUME ?= 0
PNR_HEADER := unit cells area_um2 util wc_setup wc_hold bc_setup bc_hold unrouted drc equivalence gate wall result
# laypnr's tree may skew by 10% of the period, which the port budget cannot absorb
PNR_CTS_ARGS := -sink_clustering_enable -repair_clock_nets -max_skew 40
CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# one unit at a time, every unit gets its row, and any failed row fails the target
pnr:
	@$(call require,$(SYNTH_LIST),so there is nothing to lay out)
	mkdir -p $(PNR_DIR)
	export SYNTH_LIST=$(SYNTH_LIST) SDC=syn/kntb.sdc CONFIG=$(CURDIR)/syn/config.mk FLOW_HOME=$(FLOW_HOME) \
	  NUM_CORES=$(NUM_CORES) DONT_USE="$(subst ',,$(DONT_USE))" CELL_MODELS="$(CELL_MODELS)" \
	  CTS_ARGS="$(PNR_CTS_ARGS)" PNR_RESUME=$(PNR_RESUME); \
	status=0; \
	$(foreach unit,$(PNR_UNITS),tools/pnr_unit.sh $(unit) $(PNR_DIR)/$(unit) "$($(unit)_PARAMS)" \
	  "$(SLOW_LIBS) $(MACRO_LIBS)" "$($(unit)_GATE_TEST)" || status=1;) \
	{ echo "$(PNR_HEADER)"; for unit in $(PNR_UNITS); do \
	    cat $(PNR_DIR)/$$unit/row.txt 2>/dev/null || echo "$$unit no result FAIL"; done; } \
	  | column -t | tee $(PNR_DIR)/table.txt; \
	exit $$status
