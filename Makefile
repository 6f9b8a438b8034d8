SHELL := /bin/bash
export TMPDIR ?= /tmp

VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
YOSYS ?= yosys
PYTHON ?= python3

DESIGN_LIST := rtl/khb.f
CHECKER_LIST := rtl/khb_checkers.f
FORMAT_FLAGS := rtl/lint/verible.flags
TOP := khb_top
BUILD_DIR ?= build
JOBS ?= $(shell nproc)

# default build and the build with triplication and scrubber left out
VARIANTS := default lite
PARAMS_default := -GTRIPLICATE=1 -GSCRUBBER=1
PARAMS_lite := -GTRIPLICATE=0 -GSCRUBBER=0
SLANG_PARAMS_default := -G TRIPLICATE=1 -G SCRUBBER=1
SLANG_PARAMS_lite := -G TRIPLICATE=0 -G SCRUBBER=0

# cluster compressor, a block of its own with one build option
CLUSTER_TOP := khb_cluster_top
CLUSTER_LIST := rtl/khb_cluster.f
CLUSTER_CHECKER_LIST := rtl/khb_cluster_checkers.f
CLUSTER_WAIVERS := rtl/lint/khb_cluster_waivers.vlt
CLUSTER_PARAMS_default := -GTRIPLICATE=1
CLUSTER_PARAMS_lite := -GTRIPLICATE=0
SLANG_CLUSTER_PARAMS_default := -G TRIPLICATE=1
SLANG_CLUSTER_PARAMS_lite := -G TRIPLICATE=0

.PHONY: all lint lint-format elab test coverage coverage-report mutants clean $(addprefix lint-,$(VARIANTS)) \
	$(addprefix elab-,$(VARIANTS)) $(addprefix lint-cluster-,$(VARIANTS)) $(addprefix elab-cluster-,$(VARIANTS))

all: lint elab test

lint: lint-format $(addprefix lint-,$(VARIANTS)) $(addprefix lint-cluster-,$(VARIANTS))

# every source under rtl/ must be exactly what verible-verilog-format makes of it
lint-format:
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "lint-format: $(VERIBLE_FORMAT) not found"; exit 1; }
	@test -f $(FORMAT_FLAGS) || { echo "lint-format: $(FORMAT_FLAGS) not found"; exit 1; }
	@files=$$(find rtl -name '*.sv' -o -name '*.svh' | sort); \
	test -n "$$files" || { echo "lint-format: no SystemVerilog file under rtl/"; exit 1; }; \
	status=0; \
	for file in $$files; do \
		$(VERIBLE_FORMAT) --flagfile=$(FORMAT_FLAGS) --verify $$file || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "lint-format: the files above differ from their formatted text"; exit 1; fi; \
	echo "lint-format: $$(echo $$files | wc -w) files formatted"

$(addprefix lint-,$(VARIANTS)): lint-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(PARAMS_$*) rtl/lint/khb_waivers.vlt \
		-f $(DESIGN_LIST) -f $(CHECKER_LIST)
	$(SLANG) --quiet --top $(TOP) $(SLANG_PARAMS_$*) -f $(DESIGN_LIST) -f $(CHECKER_LIST)

$(addprefix lint-cluster-,$(VARIANTS)): lint-cluster-%:
	$(VERILATOR) --lint-only -Wall --top-module $(CLUSTER_TOP) $(CLUSTER_PARAMS_$*) $(CLUSTER_WAIVERS) \
		-f $(CLUSTER_LIST) -f $(CLUSTER_CHECKER_LIST)
	$(SLANG) --quiet --top $(CLUSTER_TOP) $(SLANG_CLUSTER_PARAMS_$*) -f $(CLUSTER_LIST) -f $(CLUSTER_CHECKER_LIST)

elab: $(addprefix elab-,$(VARIANTS)) $(addprefix elab-cluster-,$(VARIANTS))

$(addprefix elab-,$(VARIANTS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -p "read_slang --top $(TOP) $(SLANG_PARAMS_$*) -f $(DESIGN_LIST); \
		hierarchy -check -top $(TOP); proc; flatten; opt_clean; check -assert; \
		select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; stat -top $(TOP)" > /dev/null
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

$(addprefix elab-cluster-,$(VARIANTS)): elab-cluster-%:
	@mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/cluster-$*.log -p "read_slang --top $(CLUSTER_TOP) \
		$(SLANG_CLUSTER_PARAMS_$*) -f $(CLUSTER_LIST); hierarchy -check -top $(CLUSTER_TOP); proc; flatten; \
		opt_clean; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; \
		stat -top $(CLUSTER_TOP)" > /dev/null
	@echo "elab cluster-$*: no latch, loop, undriven or multiply driven net"

# the suite runs instrumented by default, which costs little because the testbench dominates the run time
COVERAGE ?= 1
COVERAGE_DIR := $(BUILD_DIR)/coverage

test:
	rm -rf $(COVERAGE_DIR)/data
	KHB_COVERAGE=$(COVERAGE) KHB_BUILD_DIR=$(abspath $(BUILD_DIR)) $(PYTHON) -m pytest -n $(JOBS) --dist loadfile \
		-rfEx --junitxml=$(BUILD_DIR)/test-results.xml dv

# line, branch and cover-point coverage of an instrumented run of the whole test suite
coverage:
	$(MAKE) test COVERAGE=1 || { $(MAKE) coverage-report; exit 1; }
	$(MAKE) coverage-report

# one report for each block, from the data of its own runs
coverage-report:
	@mkdir -p $(COVERAGE_DIR)
	@status=0; set -o pipefail; \
	$(PYTHON) dv/coverage/report.py --block hit_buffer --data $(COVERAGE_DIR)/data \
		--uncovered $(COVERAGE_DIR)/uncovered.txt | tee $(COVERAGE_DIR)/report.txt || status=1; \
	$(PYTHON) dv/coverage/report.py --block cluster --data $(COVERAGE_DIR)/data \
		--uncovered $(COVERAGE_DIR)/cluster_uncovered.txt | tee $(COVERAGE_DIR)/cluster_report.txt || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)

mutants:
	$(PYTHON) dv/mutants/run.py --units "$$(paste -sd, dv/mutants/units.txt)" --jobs $(JOBS)

# synthesis to the asap7 slow corner, three-copy check, and timing of the default build
# the flow folder of OpenROAD-flow-scripts comes from the environment
FLOW_HOME ?=
STA ?= sta
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_DFF_LIB := $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYN_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz) \
	$(SYN_DFF_LIB)
SYN_MACRO_LIBS := $(ASAP7_LIB_DIR)/fakeram_256x64.lib $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib
COPIES_default := 3
COPIES_lite := 1

.PHONY: synth timing $(addprefix synth-,$(VARIANTS))

synth: $(addprefix synth-,$(VARIANTS))

$(addprefix synth-,$(VARIANTS)): synth-%:
	@mkdir -p $(BUILD_DIR)/synth/$*
	KHB_SYN_OUT=$(BUILD_DIR)/synth/$* KHB_SYN_PARAMS="$(SLANG_PARAMS_$*)" KHB_CELL_LIBS="$(SYN_CELL_LIBS)" \
		KHB_MACRO_LIBS="$(SYN_MACRO_LIBS)" KHB_DFF_LIB=$(SYN_DFF_LIB) \
		$(YOSYS) -q -l $(BUILD_DIR)/synth/$*/yosys.log -c syn/khb_synth.tcl > /dev/null
	$(PYTHON) syn/cell_report.py --stat $(BUILD_DIR)/synth/$*/stat.json --liberty $(SYN_DFF_LIB) \
		--output $(BUILD_DIR)/synth/$*/cells.txt
	$(PYTHON) syn/tmr_check.py --registers $(BUILD_DIR)/synth/$*/tmr_modules.json \
		--netlist $(BUILD_DIR)/synth/$*/khb_top.v --liberty $(SYN_DFF_LIB) --copies $(COPIES_$*)

timing: synth-default
	KHB_STA_NETLIST=$(BUILD_DIR)/synth/default/khb_top.v KHB_STA_LIBS="$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)" \
		KHB_STA_SDC=syn/khb.sdc KHB_STA_REPORT=$(BUILD_DIR)/synth/default/timing.txt \
		$(STA) -no_splash -exit syn/khb_sta.tcl > $(BUILD_DIR)/synth/default/sta.log 2>&1 \
		|| { tail -n 5 $(BUILD_DIR)/synth/default/sta.log; exit 1; }
	@sed -n '/^setup at/,$$p' $(BUILD_DIR)/synth/default/sta.log

# the cluster compressor through the same scripts, with its own top and file list
CLUSTER_SYN_DIR = $(BUILD_DIR)/synth/cluster-$*

.PHONY: synth-cluster timing-cluster $(addprefix synth-cluster-,$(VARIANTS))

synth-cluster: $(addprefix synth-cluster-,$(VARIANTS))

$(addprefix synth-cluster-,$(VARIANTS)): synth-cluster-%:
	@mkdir -p $(CLUSTER_SYN_DIR)
	KHB_SYN_TOP=$(CLUSTER_TOP) KHB_SYN_LIST=$(CLUSTER_LIST) KHB_SYN_OUT=$(CLUSTER_SYN_DIR) \
		KHB_SYN_PARAMS="$(SLANG_CLUSTER_PARAMS_$*)" KHB_CELL_LIBS="$(SYN_CELL_LIBS)" \
		KHB_MACRO_LIBS="$(SYN_MACRO_LIBS)" KHB_DFF_LIB=$(SYN_DFF_LIB) \
		$(YOSYS) -q -l $(CLUSTER_SYN_DIR)/yosys.log -c syn/khb_synth.tcl > /dev/null
	$(PYTHON) syn/cell_report.py --top $(CLUSTER_TOP) --stat $(CLUSTER_SYN_DIR)/stat.json \
		--liberty $(SYN_DFF_LIB) --output $(CLUSTER_SYN_DIR)/cells.txt
	$(PYTHON) syn/tmr_check.py --top $(CLUSTER_TOP) --registers $(CLUSTER_SYN_DIR)/tmr_modules.json \
		--netlist $(CLUSTER_SYN_DIR)/$(CLUSTER_TOP).v --liberty $(SYN_DFF_LIB) --copies $(COPIES_$*)

timing-cluster: synth-cluster-default
	KHB_STA_TOP=$(CLUSTER_TOP) KHB_STA_NETLIST=$(BUILD_DIR)/synth/cluster-default/$(CLUSTER_TOP).v \
		KHB_STA_LIBS="$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)" KHB_STA_SDC=syn/khb.sdc \
		KHB_STA_REPORT=$(BUILD_DIR)/synth/cluster-default/timing.txt \
		$(STA) -no_splash -exit syn/khb_sta.tcl > $(BUILD_DIR)/synth/cluster-default/sta.log 2>&1 \
		|| { tail -n 5 $(BUILD_DIR)/synth/cluster-default/sta.log; exit 1; }
	@sed -n '/^setup at/,$$p' $(BUILD_DIR)/synth/cluster-default/sta.log

# proof harness at 2 banks of 16 entries, selected by KHB_PROOF_SIZE in khb_pkg
FORMAL_HARNESS := dv/formal/khb_proof_harness.sv
FORMAL_TOP := khb_proof_harness
# a prove task runs its base case and induction step as two solver processes
FORMAL_JOBS ?= 1

# the bounded run of every entry fact takes about ten minutes, so it has its own target outside ci
FORMAL_ENTRY_TASKS := entry_ghost_bmc
FORMAL_TASKS := $(filter-out $(FORMAL_ENTRY_TASKS),$(sort $(basename $(notdir $(wildcard dv/formal/*.sby)))))

.PHONY: formal formal-entry formal-elab
formal:
	$(PYTHON) dv/formal/run.py --build $(BUILD_DIR)/formal --jobs $(FORMAL_JOBS) $(FORMAL_TASKS)

formal-entry:
	$(PYTHON) dv/formal/run.py --build $(BUILD_DIR)/formal --jobs $(FORMAL_JOBS) $(FORMAL_ENTRY_TASKS)

formal-elab:
	@mkdir -p $(BUILD_DIR)/formal
	$(YOSYS) -q -l $(BUILD_DIR)/formal/elab.log -p "read_slang -D KHB_PROOF_SIZE --top $(FORMAL_TOP) \
		-f $(DESIGN_LIST) $(FORMAL_HARNESS); hierarchy -check -top $(FORMAL_TOP); proc; flatten; check -assert" \
		> /dev/null
	@echo "formal-elab: $(FORMAL_TOP) builds at the proof size"

# netlists of both builds from X in Icarus with the ASAP7 cell models and the project's macro models
CELL_MODEL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_RUN = $(PYTHON) dv/gate/run.py --variant $* --netlist $(BUILD_DIR)/synth/$*/khb_top.v \
	--cell-models $(CELL_MODEL_DIR) --build-dir $(BUILD_DIR)/gate/$*

.PHONY: gate gate-sim $(addprefix gate-,$(VARIANTS)) $(addprefix gate-sim-,$(VARIANTS))

gate: $(addprefix gate-,$(VARIANTS))

gate-sim: $(addprefix gate-sim-,$(VARIANTS))

$(addprefix gate-,$(VARIANTS)): gate-%: synth-%
	$(GATE_RUN)

$(addprefix gate-sim-,$(VARIANTS)): gate-sim-%:
	$(GATE_RUN)

# compressor netlists, with further cocotb cases given as module:test in GATE_CLUSTER_TESTS
GATE_CLUSTER_TESTS ?=
GATE_CLUSTER_RUN = $(PYTHON) dv/cluster/gate/run.py --variant $* \
	--netlist $(BUILD_DIR)/synth/cluster-$*/$(CLUSTER_TOP).v --cell-models $(CELL_MODEL_DIR) \
	--build-dir $(BUILD_DIR)/gate/cluster-$* $(addprefix --test ,$(GATE_CLUSTER_TESTS))

.PHONY: gate-cluster gate-sim-cluster $(addprefix gate-cluster-,$(VARIANTS)) $(addprefix gate-sim-cluster-,$(VARIANTS))

gate-cluster: $(addprefix gate-cluster-,$(VARIANTS))

gate-sim-cluster: $(addprefix gate-sim-cluster-,$(VARIANTS))

$(addprefix gate-cluster-,$(VARIANTS)): gate-cluster-%: synth-cluster-%
	$(GATE_CLUSTER_RUN)

$(addprefix gate-sim-cluster-,$(VARIANTS)): gate-sim-cluster-%:
	$(GATE_CLUSTER_RUN)

# layout of one unit at a time with the openroad flow, outside ci
PNR_UNITS := timebase output service release bank index admission ingress regs scrubber matcher
# the whole cluster compressor is one more unit, run only when named in UNITS
PNR_CLUSTER := cluster
UNITS ?= $(PNR_UNITS)
PNR_CORES ?= 4
PNR_DIR := $(BUILD_DIR)/pnr

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS) $(PNR_CLUSTER))

pnr:
	@status=0; \
	for unit in $(UNITS); do \
		$(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(PYTHON) syn/pnr/pnr_report.py --work $(PNR_DIR) $(UNITS) || status=1; \
	exit $$status

pnr-report:
	$(PYTHON) syn/pnr/pnr_report.py --work $(PNR_DIR) $(UNITS)

# Every run starts from an empty folder, so a report left by an earlier run can never stand in
# for a stage that failed.
$(addprefix pnr-,$(PNR_UNITS) $(PNR_CLUSTER)): pnr-%:
	rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr/config.mk) KHB_UNIT=$* \
		WORK_HOME=$(abspath $(PNR_DIR)/$*) NUM_CORES=$(PNR_CORES) > $(PNR_DIR)/$*/flow.log 2>&1 \
		|| { tail -n 20 $(PNR_DIR)/$*/flow.log; exit 1; }

# The whole block flat through global routing, outside ci, to time the paths that cross units. A
# shorter run stops at PNR_TOP_STAGE (place or cts) and is timed on placement parasitics.
PNR_TOP_STAGE ?= grt
PNR_TOP_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr/config.mk) KHB_UNIT=top \
	WORK_HOME=$(abspath $(PNR_DIR)/top) NUM_CORES=$(PNR_CORES)

.PHONY: pnr-top pnr-top-report

pnr-top: flow-home
	rm -rf $(PNR_DIR)/top
	@mkdir -p $(PNR_DIR)/top
	$(PNR_TOP_FLOW) $(PNR_TOP_STAGE) > $(PNR_DIR)/top/flow.log 2>&1 || { tail -n 20 $(PNR_DIR)/top/flow.log; exit 1; }
	@if [ "$(PNR_TOP_STAGE)" != grt ]; then \
		$(PNR_TOP_FLOW) run RUN_SCRIPT=$(abspath syn/pnr/khb_top_slack.tcl) RUN_LOG_NAME_STEM=top_slack \
			KHB_TOP_STAGE=$(PNR_TOP_STAGE) > $(PNR_DIR)/top/slack.log 2>&1 \
			|| { tail -n 20 $(PNR_DIR)/top/slack.log; exit 1; }; \
	fi
	$(PYTHON) syn/pnr/pnr_report.py --work $(PNR_DIR) --top top

pnr-top-report:
	$(PYTHON) syn/pnr/pnr_report.py --work $(PNR_DIR) --top top

.PHONY: flow-home
flow-home:
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "set FLOW_HOME to the flow folder of OpenROAD-flow-scripts"; exit 1; }

$(addprefix synth-,$(VARIANTS)) $(addprefix gate-sim-,$(VARIANTS)) $(addprefix pnr-,$(PNR_UNITS)): flow-home
$(addprefix synth-cluster-,$(VARIANTS)) $(addprefix gate-sim-cluster-,$(VARIANTS)) pnr-$(PNR_CLUSTER): flow-home
