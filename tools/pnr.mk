# LAYOUT
# The stock flow of $(FLOW_HOME) runs on laypnr from the synthesized netlist.
# The netlist and constraints are put in place as the flow's synthesis
# results, and make is told not to rebuild them, so the flow starts at the
# floorplan. Variables of the calling make are not passed on.
LAYOUT_TOOL := $(shell command -v laypnr)
PNR_CORES ?= 4

# layout: design config, unit, top, netlist, constraints, work folder
define layout
mkdir -p $(6)/results/asap7/$(2)/base
cp $(4) $(6)/results/asap7/$(2)/base/1_2_yosys.v
cp $(5) $(6)/results/asap7/$(2)/base/1_2_yosys.sdc
MAKEFLAGS= MAKELEVEL= make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
	FLOW_HOME=$(FLOW_HOME) WORK_HOME=$(abspath $(6)) OPENROAD_EXE=$(LAYOUT_TOOL) NUM_CORES=$(PNR_CORES) \
	PNR_UNIT=$(2) PNR_TOP=$(3) SYNTH_NETLIST_FILES=$(abspath $(4)) \
	-o $(abspath $(6))/results/asap7/$(2)/base/1_2_yosys.v -o $(abspath $(6))/results/asap7/$(2)/base/1_2_yosys.sdc \
	finish > $(6)/flow.log 2>&1 || { tail -40 $(6)/flow.log; exit 1; }
endef

# EQUIVALENCE
# eqcheck runs in the folder of the check with its inputs one folder below,
# because it refuses inputs in its working folder and paths through links.
# Where the reference holds values that the RTL leaves open (an x, an
# undriven net or a case without default), they are taken as don't care, as
# the reference's findings ask, and golden_x names the choice.
EQUIVALENCE_WALL ?= 3600

# equivalence: synthesis folder (reference.v, reference.found, stages), routed netlist, top,
# check folder. The exit code is left in the check folder as exit_code.
define equivalence
rm -rf $(4) && mkdir -p $(4)/in
cp $(1)/reference.v $(1)/reference.v.boxes $(4)/in/
cp $(2) $(4)/in/routed.v
cp -r $(1)/stages $(4)/in/stages
if grep -q -E '^(x|undriven|full_case|parallel_case) ' $(1)/reference.found; then \
	echo dont_care > $(4)/golden_x; else echo free > $(4)/golden_x; fi
printf '%s\n' \
	"input_paths:" \
	"  - ['in/reference.v', 'in/reference.v.boxes']" \
	"  - ['in/routed.v', 'in/reference.v.boxes']" \
	"verilog_design1_top: '$(3)'" \
	"verilog_design2_top: '$(3)'" \
	"liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(ASAP7_LIBS) $(MACRO_LIBS),'$(lib)'))]" \
	"mode: replace" \
	"golden_x: $$(cat $(4)/golden_x)" \
	"coarse_cells: true" \
	"clock: ['clk_i']" \
	"hints: ['in/stages']" \
	"budget_wall_s: $(EQUIVALENCE_WALL)" \
	"threads: $(PNR_CORES)" \
	"report_json: report.json" \
	"log_file: eqcheck.log" > $(4)/job.yaml
cd $(4) && { eqcheck --config job.yaml > run.log 2>&1; echo $$? > exit_code; }
tail -1 $(4)/run.log
endef
