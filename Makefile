# Arberth-ME build, lint, test and flow entry points

VERILATOR ?= /usr/local/bin/verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
BUILD ?= build
VENV ?= .venv
TOP ?= ame_top
JOBS ?= auto
FLOW_HOME ?= /opt/orfs/flow
BUILDS ?= $(wildcard rtl/ame_default.f rtl/ame_reduced.f)
MACRO_MODELS := $(sort $(wildcard rtl/fakeram/fakeram7_*.sv))
MACRO_NAMES := $(basename $(notdir $(MACRO_MODELS)))

export TMPDIR := /tmp

.PHONY: venv lint test coverage elab unit-params mutants synth synth-unit synth-glue pnr pnr-report \
  timing-model model-commit sta-top netlist-reset netlist-test formal clean

venv: $(VENV)/.installed

$(VENV)/.installed: dv/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VENV)/bin/pip install --upgrade pip
	$(VENV)/bin/pip install -r dv/requirements.txt
	touch $@

# Each build list is linted as simulated and with the macro branch of the
# RAM wrapper.
lint:
	@test -n "$(BUILDS)" || { echo "lint: no build list in rtl/"; exit 1; }
	@set -e; for list in $(BUILDS); do \
	  echo "lint $$list"; \
	  $(VERILATOR) --lint-only -Wall -Irtl -f $$list --top-module $(TOP); \
	  $(VERILATOR) --lint-only -Wall -Irtl -DAME_SYNTH_MACROS -f $$list $(MACRO_MODELS) \
	    --top-module $(TOP); \
	  $(SLANG) -Werror -Irtl -f $$list --top $(TOP); \
	  $(SLANG) -Werror -Irtl -DAME_SYNTH_MACROS -DSYNTHESIS -f $$list $(MACRO_MODELS) --top $(TOP); \
	done

# The suite runs once, on coverage builds, and gives both the verdict of make
# test and the data of make coverage. The data is marked complete only when
# pytest ran to the end, so make coverage refuses an interrupted run's data.
# The coverage builds waive UNOPTFLAT, so both tops are also converted plain,
# which fails on it as the plain builds do. COVERAGE=0 runs the plain builds
# and leaves no data.
COVERAGE ?= 1
COVERAGE_DATA = $(BUILD)/coverage/data

test: venv
	rm -rf $(COVERAGE_DATA)
	@mkdir -p $(BUILD)/plain
	@set -e; if [ "$(COVERAGE)" != 0 ]; then for list in $(BUILDS); do \
	  echo "plain conversion of $$list"; \
	  $(VERILATOR) --cc --assert --x-initial unique --x-assign unique -O3 -Irtl -f $$list \
	    formal/ame_book_list_check.sv formal/ame_book_list_bind.sv --top-module $(TOP) \
	    -Mdir $(BUILD)/plain/$$(basename $$list .f) > /dev/null; \
	done; fi
	@status=0; AME_COVERAGE=$(COVERAGE) AME_BUILD=$(abspath $(BUILD)) \
	  $(VENV)/bin/pytest -n $(JOBS) --dist loadgroup -p no:cacheprovider dv || status=$$?; \
	if [ "$(COVERAGE)" != 0 ] && [ $$status -le 1 ]; then \
	  mkdir -p $(COVERAGE_DATA) && echo "pytest exit $$status" > $(COVERAGE_DATA)/complete; \
	fi; \
	exit $$status

coverage: venv
	AME_BUILD=$(abspath $(BUILD)) $(VENV)/bin/python dv/coverage_report.py --min 90

# Elaboration fails on any latch, logic loop, undriven or multiply driven net,
# and on a layout unit built with other parameters than the default build
# gives it (make unit-params)
elab: unit-params
	@test -n "$(BUILDS)" || { echo "elab: no build list in rtl/"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@set -e; for list in $(BUILDS); do \
	  name=$$(basename $$list .f); \
	  echo "elab $$list"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$name.log -p \
	    "read_slang -DSYNTHESIS -Irtl -f $$list --top $(TOP) --keep-hierarchy; \
	     hierarchy -check -top $(TOP); proc; \
	     select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; \
	     check -assert; write_json $(BUILD)/elab/$$name.json"; \
	  $(PYTHON) syn/elab_check.py $(BUILD)/elab/$$name.json; \
	  echo "elab $$list with macros"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$name-macros.log -p \
	    "read_slang -DSYNTHESIS -DAME_SYNTH_MACROS -Irtl -f $$list $(MACRO_MODELS) \
	       $(addprefix --blackboxed-module ,$(MACRO_NAMES)) --top $(TOP) --keep-hierarchy; \
	     hierarchy -check -top $(TOP); proc; \
	     select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; \
	     check -assert; write_json $(BUILD)/elab/$$name-macros.json"; \
	  $(PYTHON) syn/elab_check.py $(BUILD)/elab/$$name-macros.json; \
	done

# Every layout unit of syn/config.mk, and AME_UNIT if named, is elaborated
# alone with its defaults and AME_PARAMS_<unit>, as the flow builds it, and its
# parameters compared with those of every instance of it in the default build.
# make synth-unit, pnr and sta-top run this first.
unit-params:
	$(PYTHON) syn/unit_params.py --slang $(SLANG) --config syn/config.mk --file-list rtl/ame_default.f \
	  --include rtl --top $(TOP) --macros $(MACRO_MODELS) $(if $(AME_UNIT),--unit $(AME_UNIT))

mutants: venv
	MUTANT_OUT=$(abspath $(BUILD))/mutants PYTEST=$(abspath $(VENV))/bin/pytest bash dv/mutants/run.sh

# Each build list is synthesized in its own flow variant, the default one in
# the flow's own base variant so that make pnr continues from it. The flow is
# run with -j1 because its netlist and SDC share one rule without being
# grouped, and a parallel make then runs the whole synthesis twice.
SYNTH_LISTS := $(basename $(notdir $(BUILDS)))
SYNTH_TARGETS := $(addprefix synth-,$(SYNTH_LISTS))
SYNTH_RESULTS = $(CURDIR)/$(BUILD)/orfs/results/asap7/arberth_me
SYNTH_REPORTS = $(CURDIR)/$(BUILD)/orfs/reports/asap7/arberth_me
synth_variant = $(if $(filter ame_default,$(1)),base,$(patsubst ame_%,%,$(1)))

.PHONY: $(SYNTH_TARGETS)

synth: $(SYNTH_TARGETS)
	ODB=$(SYNTH_RESULTS)/base/1_synth.odb SDC=$(CURDIR)/syn/constraint.sdc \
	  REPORT=$(CURDIR)/$(BUILD)/synth_timing.rpt FLOW_HOME=$(FLOW_HOME) \
	  openroad -exit -no_init syn/synth_timing.tcl
	@for list in $(SYNTH_LISTS); do \
	  echo "== $$list"; cat $(BUILD)/synth/$$list-cells.txt $(BUILD)/synth/$$list-storage.txt; \
	done
	@echo "== units of ame_default"; cat $(BUILD)/synth/ame_default-units.txt
	@sed -n 1,2p $(BUILD)/synth_timing.rpt

$(SYNTH_TARGETS): synth-%:
	@mkdir -p $(BUILD)/synth
	$(MAKE) -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD)/orfs FLOW_VARIANT=$(call synth_variant,$*) \
	  AME_FILE_LIST=$(CURDIR)/rtl/$*.f synth
	$(PYTHON) syn/storage_report.py --file-list rtl/$*.f --json $(BUILD)/storage/$*.json \
	  > $(BUILD)/synth/$*-storage.txt
	$(PYTHON) syn/cell_report.py $(SYNTH_REPORTS)/$(call synth_variant,$*)/synth_stat.txt \
	  > $(BUILD)/synth/$*-cells.txt
	$(PYTHON) syn/cell_report.py --units $(SYNTH_REPORTS)/$(call synth_variant,$*)/synth_stat.txt \
	  > $(BUILD)/synth/$*-units.txt
	$(PYTHON) syn/cell_report.py --markdown $(SYNTH_REPORTS)/$(call synth_variant,$*)/synth_stat.txt \
	  > $(BUILD)/synth/$*-units.md

# One layout unit through the flow's synthesis step, in the variant that make
# pnr continues from, with its cells and its setup timing at the unit's ports
synth-unit: unit-params
	@test -n "$(AME_UNIT)" || { echo "synth-unit: name the unit with AME_UNIT="; exit 1; }
	$(MAKE) -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD)/orfs FLOW_VARIANT=$(AME_UNIT) AME_UNIT=$(AME_UNIT) synth
	@mkdir -p $(BUILD)/synth
	$(PYTHON) syn/cell_report.py --top $(AME_UNIT) $(SYNTH_REPORTS)/$(AME_UNIT)/synth_stat.txt \
	  > $(BUILD)/synth/unit-$(AME_UNIT)-cells.txt
	ODB=$(SYNTH_RESULTS)/$(AME_UNIT)/1_synth.odb SDC=$(CURDIR)/syn/constraint.sdc \
	  REPORT=$(CURDIR)/$(BUILD)/synth/unit-$(AME_UNIT)-timing.rpt FLOW_HOME=$(FLOW_HOME) \
	  openroad -exit -no_init syn/synth_timing.tcl
	@cat $(BUILD)/synth/unit-$(AME_UNIT)-cells.txt
	@sed -n 1,2p $(BUILD)/synth/unit-$(AME_UNIT)-timing.rpt

# The logic placed directly in a unit that is laid out as its parts, with
# those parts as black boxes (AME_PARTS_<unit> in syn/config.mk). Only the
# netlist is made, because the flow's database step cannot read it.
synth-glue:
	@test -n "$(AME_UNIT)" || { echo "synth-glue: name the unit with AME_UNIT="; exit 1; }
	$(MAKE) -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD)/orfs FLOW_VARIANT=$(AME_UNIT)_glue AME_UNIT=$(AME_UNIT) \
	  AME_GLUE=1 $(SYNTH_RESULTS)/$(AME_UNIT)_glue/1_2_yosys.v
	@mkdir -p $(BUILD)/synth
	$(PYTHON) syn/cell_report.py --top $(AME_UNIT) $(SYNTH_REPORTS)/$(AME_UNIT)_glue/synth_stat.txt \
	  > $(BUILD)/synth/glue-$(AME_UNIT)-cells.txt
	@cat $(BUILD)/synth/glue-$(AME_UNIT)-cells.txt

# Layout runs unit by unit, each unit in its own flow variant named after it.
# AME_UNIT picks one unit, otherwise every unit listed in syn/config.mk runs
# in turn, and the target fails at the end if any of them failed. The stamp
# of the tree's inputs to the unit goes into its results folder first
# (syn/model_stamp.py), for make model-commit.
AME_UNIT ?=
PNR_UNITS = $(or $(AME_UNIT),$(shell $(MAKE) -s --no-print-directory -f syn/config.mk \
  --eval 'pnr-units: ; @echo $$(AME_PNR_UNITS)' pnr-units))

pnr: unit-params
	@failed=""; for unit in $(PNR_UNITS); do \
	  echo "pnr $$unit"; \
	  $(PYTHON) syn/model_stamp.py --flow $(FLOW_HOME) --out $(SYNTH_RESULTS)/$$unit/stamp $$unit && \
	  $(MAKE) -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	    WORK_HOME=$(CURDIR)/$(BUILD)/orfs FLOW_VARIANT=$$unit AME_UNIT=$$unit \
	    || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "pnr failed:$$failed"; exit 1; }

pnr-report:
	$(PYTHON) syn/pnr_report.py --work $(BUILD)/orfs $(PNR_UNITS)

# Timing models and the timing of the whole block from them, outside CI.
# PNR_WORK lists the flow work folders that hold layouts, and a unit's layout
# is taken from the first that has it. Models are always written to this
# build's own results folder of the unit, so another clone's work folder is
# only read. The flow's run target pipes OpenROAD through tee, which hides its
# exit status, so the old models are removed first and the final ls fails if
# no new ones were written. The database the models came from is written
# beside them (source), which make sta-top compares with the layout it takes.
PNR_WORK ?= $(BUILD)/orfs
MODEL_HOME = $(abspath $(BUILD))/orfs/results/asap7/arberth_me
STA_WIRE_MARGIN ?= 100
ALL_PNR_UNITS = $(shell $(MAKE) -s --no-print-directory -f syn/config.mk \
  --eval 'pnr-units: ; @echo $$(AME_PNR_UNITS)' pnr-units)
flow_variable = $(shell $(MAKE) -s --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk print-$(1) | sed 's/^$(1): //')

timing-model:
	@test -n "$(AME_UNIT)" || { echo "timing-model: name the unit with AME_UNIT="; exit 1; }
	@results=$$(for work in $(PNR_WORK); do \
	  test -f $$work/results/asap7/arberth_me/$(AME_UNIT)/6_final.odb && \
	    { realpath $$work/results/asap7/arberth_me/$(AME_UNIT); break; }; \
	done); \
	test -n "$$results" || { echo "timing-model: no layout of $(AME_UNIT) in $(PNR_WORK)"; exit 1; }; \
	echo "timing-model $(AME_UNIT) from $$results"; \
	rm -f $(MODEL_HOME)/$(AME_UNIT)/$(AME_UNIT)_WC.lib $(MODEL_HOME)/$(AME_UNIT)/$(AME_UNIT)_BC.lib \
	  $(MODEL_HOME)/$(AME_UNIT)/source; \
	UNIT_ODB=$$results/6_final.odb UNIT_SDC=$$results/6_final.sdc UNIT_SPEF=$$results/6_final.spef \
	MODEL_DIR=$(MODEL_HOME)/$(AME_UNIT) $(MAKE) -j1 -C $(FLOW_HOME) \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(BUILD))/orfs \
	  FLOW_VARIANT=$(AME_UNIT) AME_UNIT=$(AME_UNIT) \
	  RUN_SCRIPT=$(CURDIR)/syn/timing_model.tcl RUN_LOG_NAME_STEM=timing_model run; \
	ls $(MODEL_HOME)/$(AME_UNIT)/$(AME_UNIT)_WC.lib $(MODEL_HOME)/$(AME_UNIT)/$(AME_UNIT)_BC.lib && \
	  echo $$results/6_final.odb > $(MODEL_HOME)/$(AME_UNIT)/source

# The models of a signed-off layout, compressed, and the stamp recorded at
# its start go into syn/models, from which make sta-top times a unit that has
# no layout here. A layout made before make pnr recorded stamps is stamped
# for the tree named by MODEL_TREE, which must be the one it was made from.
model-commit:
	@test -n "$(AME_UNIT)" || { echo "model-commit: name the unit with AME_UNIT="; exit 1; }
	$(PYTHON) syn/model_stamp.py --flow $(FLOW_HOME) --commit syn/models --work $(PNR_WORK) \
	  --models $(MODEL_HOME) $(if $(MODEL_TREE),--tree $(MODEL_TREE)) $(AME_UNIT)

sta-top: unit-params
	$(MAKE) synth-glue AME_UNIT=ame_top
	@echo "sta-top with the flow's WC and BC libraries"
	@STA_WC_LIBS="$(call flow_variable,WC_LIB_FILES)" STA_BC_LIBS="$(call flow_variable,BC_LIB_FILES)" \
	  $(PYTHON) syn/sta_top.py --netlist $(SYNTH_RESULTS)/ame_top_glue/1_2_yosys.v \
	  --sdc syn/constraint.sdc --work $(PNR_WORK) --models $(MODEL_HOME) --committed syn/models \
	  --flow $(FLOW_HOME) --margin $(STA_WIRE_MARGIN) --out $(BUILD)/sta_top $(ALL_PNR_UNITS)

# Gate-level checks of the default netlist from make synth, outside CI
NETLIST ?= $(SYNTH_RESULTS)/base/1_2_yosys.v
CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
NETLIST_MESSAGES ?= 20
NETLIST_SIM ?= icarus
# The random test starts the flip-flops without an asynchronous reset from
# seeded random values (dv/netlist/random_start.py), NETLIST_START=unknown
# leaves them unknown. The reset check always starts from unknown.
NETLIST_START ?= random

netlist-reset:
	@test -f $(NETLIST) || { echo "netlist-reset: no netlist at $(NETLIST), run make synth"; exit 1; }
	@mkdir -p $(BUILD)/netlist
	iverilog -g2012 -s tb_reset -o $(BUILD)/netlist/reset.vvp dv/netlist/tb_reset.sv \
	  $(NETLIST) $(CELL_MODELS) $(MACRO_MODELS)
	@vvp -n $(BUILD)/netlist/reset.vvp > $(BUILD)/netlist/reset.log; status=$$?; \
	  grep "^netlist reset" $(BUILD)/netlist/reset.log; \
	  test $$status -eq 0 && grep -q "^netlist reset: pass" $(BUILD)/netlist/reset.log

netlist-test: venv
	@test -f $(NETLIST) || { echo "netlist-test: no netlist at $(NETLIST), run make synth"; exit 1; }
	AME_BUILD=$(abspath $(BUILD)) FLOW_HOME=$(FLOW_HOME) $(VENV)/bin/python dv/netlist/run_netlist.py \
	  --simulator $(NETLIST_SIM) --messages $(NETLIST_MESSAGES) \
	  $(if $(filter unknown,$(NETLIST_START)),--unknown-start) $(NETLIST)

# Bounded proofs at small sizes; the depths are in the .sby files
FORMAL_JOBS := $(basename $(notdir $(wildcard formal/*.sby)))

formal: $(addprefix formal-,$(FORMAL_JOBS))

formal-%:
	@mkdir -p $(BUILD)/formal
	cd formal && sby -f --prefix $(abspath $(BUILD))/formal/$* $*.sby

clean:
	rm -rf $(BUILD)
