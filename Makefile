include tools/tools.mk
include pnr/units.mk

BUILD := build

# Every Python run of a make call, the mutants' own included, shares one
# bytecode folder, so that cocotb, pyuvm and the models are compiled once.
export PYTHONPYCACHEPREFIX ?= $(abspath $(BUILD))/pycache
unexport PYTHONDONTWRITEBYTECODE

TOP := kpf_rx_framer
RTL_LIST := rtl/$(TOP).f
TX_TOP := kpf_tx_framer
TX_LIST := rtl/$(TX_TOP).f
PCD_TOP := kpf_pc_decoder
PCD_LIST := rtl/$(PCD_TOP).f
ODM_TOP := kpf_odu_demapper
ODM_LIST := rtl/$(ODM_TOP).f
ODM_PRESENT := $(wildcard $(ODM_LIST))
SHIPPED_LISTS := $(RTL_LIST) $(TX_LIST) $(PCD_LIST) $(ODM_PRESENT)
RTL_DIR := rtl
INCLUDE_DIRS := $(RTL_DIR)
RESETS := rst_ni preset_ni
SYNTH_DEFINES := KPF_RAM_MACROS
SDC := syn/kpf_framer.sdc
SYNTH_UNITS := csr=u_csr.* cfg_sync=u_cfg_sync.* reset_sync=u_rst_*.* am_lock=g_lane*.u_am_lock.* \
	lane_deskew=u_lane_deskew.* lane_xbar=u_lane_xbar.* dec_port=u_dec_port.* \
	deinterleave=g_slot*.u_deinterleave.* oh_extract=g_slot*.u_oh_extract.* inst_align=u_inst_align.*
VERILATOR_WAIVERS := lint/verilator.vlt
VERILATOR_WAIVERS_$(TX_TOP) := $(VERILATOR_WAIVERS) lint/verilator_tx.vlt
VERILATOR_WAIVERS_$(PCD_TOP) := $(VERILATOR_WAIVERS) lint/verilator_pcd.vlt
VERILATOR_WAIVERS_$(ODM_TOP) := $(VERILATOR_WAIVERS) lint/verilator_odm.vlt
SLANG_WAIVERS := lint/slang.waivers
KNOWN_FAILURES := dv/known_failures.txt
MODEL_TESTS := dv/tests/unit_model
DV_PATH := dv/model dv/env

# TESTS
# Top-level modules run on the shipped file list, those named test_tx_* on the
# transmitter's, those named test_pcd_* on the decoder's and those named
# test_odm_* on the demapper's. A unit testbench is a folder dv/unit/NAME with
# one file list named after its top module and its own test_*.py modules, and
# those named pcd_* belong to the decoder and odm_* to the demapper. The
# loopback testbench in dv/loopback holds both framers, and the testbench in
# dv/rx_odm the receiver with the demapper on its block port.
TOP_MODULES := $(filter-out test_tx_% test_pcd_% test_odm_%,$(sort $(basename $(notdir $(wildcard dv/tests/test_*.py)))))
TX_MODULES := $(sort $(basename $(notdir $(wildcard dv/tests/test_tx_*.py))))
PCD_MODULES := $(sort $(basename $(notdir $(wildcard dv/tests/test_pcd_*.py))))
ODM_MODULES := $(if $(ODM_PRESENT),$(sort $(basename $(notdir $(wildcard dv/tests/test_odm_*.py)))))
LOOPBACK_LIST := dv/loopback/kpf_loopback_tb.f
LOOPBACK_MODULES := $(sort $(basename $(notdir $(wildcard dv/loopback/test_*.py))))
tx_runs = $(addprefix tx/,$(TX_MODULES)) $(addprefix loopback/,$(LOOPBACK_MODULES))
tx_random_start = $(if $(wildcard dv/tests/test_tx_resets.py),$(BUILD)/test/tx_random_start/test_tx_resets/results.xml)
UNITS := $(sort $(patsubst dv/unit/%/,%,$(dir $(wildcard dv/unit/*/*.f))))
unit_list = $(firstword $(wildcard dv/unit/$(1)/*.f))
unit_top = $(basename $(notdir $(call unit_list,$(1))))
unit_modules = $(sort $(basename $(notdir $(wildcard dv/unit/$(1)/test_*.py))))
unit_runs = $(foreach unit,$(1),$(addprefix unit/$(unit)/,$(call unit_modules,$(unit))))
PCD_UNITS := $(filter pcd_%,$(UNITS))
ODM_UNITS := $(filter odm_%,$(UNITS))
BLOCK_UNITS := $(PCD_UNITS) $(ODM_UNITS)
module_runs = $(addprefix top/,$(TOP_MODULES)) $(call unit_runs,$(UNITS))
pcd_top_runs = $(addprefix pcd/,$(PCD_LONG_MODULES) $(filter-out $(PCD_LONG_MODULES),$(PCD_MODULES)))
pcd_random_start = $(if $(wildcard dv/tests/test_pcd_resets.py),$(BUILD)/test/pcd_random_start/test_pcd_resets/results.xml)
RX_ODM_LIST := dv/rx_odm/kpf_rx_odm_tb.f
RX_ODM_MODULES := $(if $(ODM_PRESENT),$(sort $(basename $(notdir $(wildcard dv/rx_odm/test_*.py)))))
odm_top_runs = $(addprefix odm/,$(ODM_MODULES)) $(addprefix rx_odm/,$(RX_ODM_MODULES))
odm_random_start = $(if $(filter test_odm_resets,$(ODM_MODULES)),$(BUILD)/test/odm_random_start/test_odm_resets/results.xml)

# The two longest modules are named first, so that make -j starts them early.
PCD_LONG_MODULES := $(filter test_pcd_rate test_pcd_burst,$(PCD_MODULES))

# A file list names the RTL as rtl/FILE. With RTL_DIR set to another folder,
# such as a changed copy, a simulation reads the RTL from there through a
# rewritten list in its output folder.
sim_list = $(if $(filter rtl,$(RTL_DIR)),$(1),$(2)/sources.f)
define write_sim_list
$(if $(filter rtl,$(RTL_DIR)),true,mkdir -p $(2) && sed 's|^rtl/|$(RTL_DIR)/|' $(1) > $(2)/sources.f)
endef

RTL_SOURCES := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f)
VERILATOR_BUILD := $(BUILD)/test-verilator$(if $(LINE_COVERAGE),-coverage)

.PHONY: all lint format-check elab test test-tx test-pcd test-odm test-model perf test-verilator test-verilator-tx \
	test-verilator-pcd test-verilator-odm coverage coverage-check formal synth pnr gate gate-rtl mutants clean FORCE
.DELETE_ON_ERROR:

all: lint test elab

# LINT
define lint_one
$(call verilator_lint,$(1),$(basename $(notdir $(1))),$(INCLUDE_DIRS),$(or $(VERILATOR_WAIVERS_$(basename $(notdir $(1)))),$(VERILATOR_WAIVERS)))
$(call slang_lint,$(1),$(basename $(notdir $(1))),$(INCLUDE_DIRS),$(SLANG_WAIVERS),$(BUILD)/lint/$(basename $(notdir $(1))))

endef

# Every SystemVerilog file must match the formatter's output
FORMAT_SOURCES := $(sort $(wildcard rtl/*.sv rtl/*.svh formal/*.sv dv/unit/*/*.sv dv/gate/*.sv dv/loopback/*.sv \
	dv/rx_odm/*.sv))

lint: format-check
	$(call check_waivers,$(VERILATOR_WAIVERS) lint/verilator_tx.vlt lint/verilator_pcd.vlt lint/verilator_odm.vlt $(SLANG_WAIVERS))
	$(foreach list,$(SHIPPED_LISTS),$(call lint_one,$(list)))

format-check:
	@mkdir -p $(BUILD)/format
	@status=0; for file in $(FORMAT_SOURCES); do \
		verible-verilog-format "$$file" > $(BUILD)/format/formatted.sv || exit 1; \
		diff -u "$$file" $(BUILD)/format/formatted.sv || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "error: files differ from verible-verilog-format output"; fi; \
	exit $$status

# ELABORATION
elab:
	$(call elab_check,$(RTL_LIST),$(TOP),$(BUILD)/elab,$(SYNTH_DEFINES))
	$(call elab_check,$(TX_LIST),$(TX_TOP),$(BUILD)/elab-tx,)
	$(call elab_check,$(PCD_LIST),$(PCD_TOP),$(BUILD)/elab-pcd,)
	$(if $(ODM_PRESENT),$(call elab_check,$(ODM_LIST),$(ODM_TOP),$(BUILD)/elab-odm,))

# SIMULATION
# The decoder's modules come first, because they are the longest.
test: $(foreach run,$(pcd_top_runs) $(odm_top_runs) $(module_runs) $(tx_runs),$(BUILD)/test/$(run)/results.xml) \
	$(BUILD)/test/random_start/test_resets/results.xml $(tx_random_start) $(pcd_random_start) $(odm_random_start) \
	$(BUILD)/model/results.xml
	@$(PYTHON) tools/test_summary.py --known $(KNOWN_FAILURES) --save $(BUILD)/test/summary.txt $^

# The transmitter's modules alone
test-tx: $(foreach run,$(tx_runs),$(BUILD)/test/$(run)/results.xml) $(tx_random_start)
	@$(PYTHON) tools/test_summary.py --known $(KNOWN_FAILURES) --save $(BUILD)/test/summary-tx.txt $^

# The decoder's top-level modules and unit testbenches alone
test-pcd: $(foreach run,$(pcd_top_runs) $(call unit_runs,$(PCD_UNITS)),$(BUILD)/test/$(run)/results.xml) $(pcd_random_start)
	@$(PYTHON) tools/test_summary.py --known $(KNOWN_FAILURES) --save $(BUILD)/test/summary-pcd.txt $^

# The demapper's top-level modules and unit testbenches alone
test-odm: $(foreach run,$(odm_top_runs) $(call unit_runs,$(ODM_UNITS)),$(BUILD)/test/$(run)/results.xml) $(odm_random_start)
	@$(PYTHON) tools/test_summary.py --known $(KNOWN_FAILURES) --save $(BUILD)/test/summary-odm.txt $^

test-model: $(BUILD)/model/results.xml
	@$(PYTHON) tools/test_summary.py --known $(KNOWN_FAILURES) $^

$(BUILD)/model/results.xml: FORCE
	@$(PYTHON) tools/run_pytest.py --out $(@D) $(MODEL_TESTS)

$(BUILD)/test/top/%/results.xml: FORCE
	@$(call write_sim_list,$(RTL_LIST),$(@D))
	@$(call run_cocotb,$(call sim_list,$(RTL_LIST),$(@D)),$(TOP),$*,$(@D),dv/tests $(DV_PATH),,$(INCLUDE_DIRS))

$(BUILD)/test/unit/%/results.xml: FORCE
	@$(call write_sim_list,$(call unit_list,$(*D)),$(@D))
	@$(call run_cocotb,$(call sim_list,$(call unit_list,$(*D)),$(@D)),$(call unit_top,$(*D)),$(*F),$(@D),dv/unit/$(*D) $(DV_PATH),$(*D)/,$(INCLUDE_DIRS) dv/unit/$(*D))

$(BUILD)/test/tx/%/results.xml: FORCE
	@$(call write_sim_list,$(TX_LIST),$(@D))
	@$(call run_cocotb,$(call sim_list,$(TX_LIST),$(@D)),$(TX_TOP),$*,$(@D),dv/tests $(DV_PATH),tx/,$(INCLUDE_DIRS))

$(BUILD)/test/loopback/%/results.xml: FORCE
	@$(call write_sim_list,$(LOOPBACK_LIST),$(@D))
	@$(call run_cocotb,$(call sim_list,$(LOOPBACK_LIST),$(@D)),kpf_loopback_tb,$*,$(@D),dv/loopback $(DV_PATH),loopback/,$(INCLUDE_DIRS) dv/loopback)

# The receiver's test module imports the loopback's APB and decoder helpers.
$(BUILD)/test/rx_odm/%/results.xml: FORCE
	@$(call write_sim_list,$(RX_ODM_LIST),$(@D))
	@$(call run_cocotb,$(call sim_list,$(RX_ODM_LIST),$(@D)),kpf_rx_odm_tb,$*,$(@D),dv/rx_odm dv/loopback $(DV_PATH),rx_odm/,$(INCLUDE_DIRS) dv/rx_odm)

# The decoder's top-level modules share one compiled top. Each run brings it
# up to date under a lock before it starts, which is quick when the sources
# have not changed, so that two runs never compile it side by side. It is no
# prerequisite, because make -j starts a target whose prerequisite is still
# being built only after every other one, and these modules are the longest.
PCD_SIM := $(BUILD)/test/pcd/compiled
pcd_sim_list = $(call sim_list,$(PCD_LIST),$(PCD_SIM))
shared_top = mkdir -p $(1) && flock $(1)/lock $(MAKE) -s --no-print-directory $(1)/done

$(PCD_SIM)/done: FORCE
	@$(call write_sim_list,$(PCD_LIST),$(@D))
	@$(call compile_shared,$(pcd_sim_list),$(PCD_TOP),$(@D),$(INCLUDE_DIRS))
	@touch $@

$(BUILD)/test/pcd/%/results.xml: private SIM_ARGS += $(call shared_compile_args,$(PCD_SIM))
$(BUILD)/test/pcd/%/results.xml: FORCE
	@$(call shared_top,$(PCD_SIM))
	@$(call run_cocotb,$(pcd_sim_list),$(PCD_TOP),$*,$(@D),dv/tests $(DV_PATH),pcd/,$(INCLUDE_DIRS))

# The demapper's top-level modules share one compiled top the same way.
ODM_SIM := $(BUILD)/test/odm/compiled
odm_sim_list = $(call sim_list,$(ODM_LIST),$(ODM_SIM))

$(ODM_SIM)/done: FORCE
	@$(call write_sim_list,$(ODM_LIST),$(@D))
	@$(call compile_shared,$(odm_sim_list),$(ODM_TOP),$(@D),$(INCLUDE_DIRS))
	@touch $@

$(BUILD)/test/odm/%/results.xml: private SIM_ARGS += $(call shared_compile_args,$(ODM_SIM))
$(BUILD)/test/odm/%/results.xml: FORCE
	@$(call shared_top,$(ODM_SIM))
	@$(call run_cocotb,$(odm_sim_list),$(ODM_TOP),$*,$(@D),dv/tests $(DV_PATH),odm/,$(INCLUDE_DIRS))

# Every unit starts from random two-state values. The reset synchronizers
# stay four-state, because one that starts random can release its internal
# reset before it has sampled the reset input, and the assertions would then
# check state that was never reset.
RANDOM_START_UNITS := kpf_csr kpf_cfg_sync kpf_am_lock kpf_lane_deskew kpf_lane_xbar \
	kpf_dec_port kpf_deinterleave kpf_oh_extract kpf_inst_align

$(BUILD)/test/random_start/%/results.xml: export COCOTB_TEST_FILTER = RandomInitialState
$(BUILD)/test/random_start/%/results.xml: SIM_ARGS += $(call random_start_args,$(RANDOM_START_UNITS))
$(BUILD)/test/random_start/%/results.xml: FORCE
	@$(call write_sim_list,$(RTL_LIST),$(@D))
	@$(call run_cocotb,$(call sim_list,$(RTL_LIST),$(@D)),$(TOP),$*,$(@D),dv/tests $(DV_PATH),random_start/,$(INCLUDE_DIRS))

TX_RANDOM_START_UNITS := kpf_tx_csr kpf_tx_cfg_sync kpf_tx_timer kpf_tx_blk_source kpf_tx_fifo \
	kpf_tx_oh_build kpf_tx_gearbox kpf_tx_lane_mux kpf_tx_marker

$(BUILD)/test/tx_random_start/%/results.xml: export COCOTB_TEST_FILTER = RandomInitialState
$(BUILD)/test/tx_random_start/%/results.xml: SIM_ARGS += $(call random_start_args,$(TX_RANDOM_START_UNITS))
$(BUILD)/test/tx_random_start/%/results.xml: FORCE
	@$(call write_sim_list,$(TX_LIST),$(@D))
	@$(call run_cocotb,$(call sim_list,$(TX_LIST),$(@D)),$(TX_TOP),$*,$(@D),dv/tests $(DV_PATH),tx_random_start/,$(INCLUDE_DIRS))

PCD_RANDOM_START_UNITS := kpf_pcd_csr kpf_pcd_in kpf_pcd_sched kpf_pcd_array kpf_pcd_siso kpf_pcd_out

$(BUILD)/test/pcd_random_start/%/results.xml: export COCOTB_TEST_FILTER = RandomInitialState
$(BUILD)/test/pcd_random_start/%/results.xml: SIM_ARGS += $(call random_start_args,$(PCD_RANDOM_START_UNITS))
$(BUILD)/test/pcd_random_start/%/results.xml: FORCE
	@$(call write_sim_list,$(PCD_LIST),$(@D))
	@$(call run_cocotb,$(call sim_list,$(PCD_LIST),$(@D)),$(PCD_TOP),$*,$(@D),dv/tests $(DV_PATH),pcd_random_start/,$(INCLUDE_DIRS))

ODM_RANDOM_START_UNITS := kpf_odm_csr kpf_odm_frame kpf_odm_map kpf_odm_jc kpf_odm_gmp kpf_odm_out

$(BUILD)/test/odm_random_start/%/results.xml: export COCOTB_TEST_FILTER = RandomInitialState
$(BUILD)/test/odm_random_start/%/results.xml: SIM_ARGS += $(call random_start_args,$(ODM_RANDOM_START_UNITS))
$(BUILD)/test/odm_random_start/%/results.xml: FORCE
	@$(call write_sim_list,$(ODM_LIST),$(@D))
	@$(call run_cocotb,$(call sim_list,$(ODM_LIST),$(@D)),$(ODM_TOP),$*,$(@D),dv/tests $(DV_PATH),odm_random_start/,$(INCLUDE_DIRS))

# Verilator runs the same modules for coverage, less the decoder's and the demapper's
test-verilator: $(foreach run,$(filter-out $(call unit_runs,$(BLOCK_UNITS)),$(module_runs)),$(VERILATOR_BUILD)/$(run)/results.xml)
	@$(PYTHON) tools/test_summary.py --known $(KNOWN_FAILURES) --save $(VERILATOR_BUILD)/summary.txt $^

$(VERILATOR_BUILD)/model/top/$(TOP): $(RTL_SOURCES)
	$(call build_verilator,$(RTL_LIST),$(TOP),$(@D),$(INCLUDE_DIRS))

$(VERILATOR_BUILD)/top/%/results.xml: $(VERILATOR_BUILD)/model/top/$(TOP) FORCE
	@$(call run_cocotb_verilator,$(VERILATOR_BUILD)/model/top,$(TOP),$*,$(@D),dv/tests $(DV_PATH),,$(if $(LINE_COVERAGE),kpf_env.cover_hook))

define unit_rules
$(VERILATOR_BUILD)/model/unit/$(1)/$(call unit_top,$(1)): $(RTL_SOURCES) $(wildcard dv/unit/$(1)/*.sv dv/unit/$(1)/*.f)
	$$(call build_verilator,$(call unit_list,$(1)),$(call unit_top,$(1)),$$(@D),$(INCLUDE_DIRS) dv/unit/$(1))

$(VERILATOR_BUILD)/unit/$(1)/%/results.xml: $(VERILATOR_BUILD)/model/unit/$(1)/$(call unit_top,$(1)) FORCE
	@$$(call run_cocotb_verilator,$(VERILATOR_BUILD)/model/unit/$(1),$(call unit_top,$(1)),$$*,$$(@D),dv/unit/$(1) $(DV_PATH),$(1)/)
endef
$(foreach unit,$(UNITS),$(eval $(call unit_rules,$(unit))))

# The transmitter's modules on a model of their own
test-verilator-tx: $(foreach module,$(TX_MODULES),$(VERILATOR_BUILD)/tx/$(module)/results.xml)
	@$(PYTHON) tools/test_summary.py --known $(KNOWN_FAILURES) --save $(VERILATOR_BUILD)/summary-tx.txt $^

$(VERILATOR_BUILD)/model/tx/$(TX_TOP): $(RTL_SOURCES)
	$(call build_verilator,$(TX_LIST),$(TX_TOP),$(@D),$(INCLUDE_DIRS))

$(VERILATOR_BUILD)/tx/%/results.xml: $(VERILATOR_BUILD)/model/tx/$(TX_TOP) FORCE
	@$(call run_cocotb_verilator,$(VERILATOR_BUILD)/model/tx,$(TX_TOP),$*,$(@D),dv/tests $(DV_PATH),tx/,$(if $(LINE_COVERAGE),kpf_tx_env.cover_hook))

# The decoder's modules on a model of their own at the shipped size, and its
# unit testbenches
pcd_cover_hook = $(if $(LINE_COVERAGE),kpf_pcd_env.cover_hook)

test-verilator-pcd: $(foreach run,$(pcd_top_runs) $(call unit_runs,$(PCD_UNITS)),$(VERILATOR_BUILD)/$(run)/results.xml)
	@$(PYTHON) tools/test_summary.py --known $(KNOWN_FAILURES) --save $(VERILATOR_BUILD)/summary-pcd.txt $^

$(VERILATOR_BUILD)/model/pcd/$(PCD_TOP): $(RTL_SOURCES)
	$(call build_verilator,$(PCD_LIST),$(PCD_TOP),$(@D),$(INCLUDE_DIRS))

$(VERILATOR_BUILD)/pcd/%/results.xml: $(VERILATOR_BUILD)/model/pcd/$(PCD_TOP) FORCE
	@$(call run_cocotb_verilator,$(VERILATOR_BUILD)/model/pcd,$(PCD_TOP),$*,$(@D),dv/tests $(DV_PATH),pcd/,$(pcd_cover_hook))

# The demapper's the same way
odm_cover_hook = $(if $(LINE_COVERAGE),kpf_odm_env.cover_hook)

# The receiver-with-demapper testbench runs on the simulator only.
test-verilator-odm: $(foreach run,$(filter-out rx_odm/%,$(odm_top_runs)) $(call unit_runs,$(ODM_UNITS)),$(VERILATOR_BUILD)/$(run)/results.xml)
	@$(PYTHON) tools/test_summary.py --known $(KNOWN_FAILURES) --save $(VERILATOR_BUILD)/summary-odm.txt $^

$(VERILATOR_BUILD)/model/odm/$(ODM_TOP): $(RTL_SOURCES)
	$(call build_verilator,$(ODM_LIST),$(ODM_TOP),$(@D),$(INCLUDE_DIRS))

$(VERILATOR_BUILD)/odm/%/results.xml: $(VERILATOR_BUILD)/model/odm/$(ODM_TOP) FORCE
	@$(call run_cocotb_verilator,$(VERILATOR_BUILD)/model/odm,$(ODM_TOP),$*,$(@D),dv/tests $(DV_PATH),odm/,$(odm_cover_hook))

# Each block is reported from its own runs, so that the shared files count
# only where that block simulates them. The reports are written even when a
# test fails, so that its holes can be read, and the target still fails.
COVERAGE_RUNS := $(BUILD)/test-verilator-coverage
COVERAGE_GOALS := test-verilator-pcd $(if $(ODM_PRESENT),test-verilator-odm) test-verilator test-verilator-tx

coverage:
	@mkdir -p $(COVERAGE_RUNS) && rm -f $(COVERAGE_RUNS)/tests.failed
	$(MAKE) -k LINE_COVERAGE=1 $(COVERAGE_GOALS) || touch $(COVERAGE_RUNS)/tests.failed
	$(call coverage_report,$(BUILD)/coverage,$$(find $(COVERAGE_RUNS)/top $(COVERAGE_RUNS)/unit -name coverage.dat \
		$(foreach unit,$(BLOCK_UNITS),-not -path '$(COVERAGE_RUNS)/unit/$(unit)/*')))
	$(call coverage_report,$(BUILD)/coverage-tx,$$(find $(COVERAGE_RUNS)/tx -name coverage.dat))
	$(call coverage_report,$(BUILD)/coverage-pcd,$$(find $(COVERAGE_RUNS)/pcd \
		$(addprefix $(COVERAGE_RUNS)/unit/,$(PCD_UNITS)) -name coverage.dat))
	$(if $(ODM_PRESENT),$(call coverage_report,$(BUILD)/coverage-odm,$$(find $(COVERAGE_RUNS)/odm \
		$(addprefix $(COVERAGE_RUNS)/unit/,$(ODM_UNITS)) -name coverage.dat)))
	@if [ -e $(COVERAGE_RUNS)/tests.failed ]; then \
		echo "error: tests failed under Verilator, see the summaries in $(COVERAGE_RUNS)"; \
		exit 1; fi

# Line and branch figures after the exclusions, and the cover points of the test plan, for each block.
# Named with coverage, the check waits for it, so that make -j cannot read the data of the last run.
coverage-check: $(filter coverage,$(MAKECMDGOALS))
	@status=0; \
	echo "RECEIVER"; \
	$(PYTHON) dv/coverage/check.py $(BUILD)/coverage/coverage.info || status=1; \
	$(PYTHON) dv/coverage/cover_report.py $(COVERAGE_RUNS)/top $(COVERAGE_RUNS)/unit || status=1; \
	echo "TRANSMITTER"; \
	$(PYTHON) dv/coverage/check.py $(BUILD)/coverage-tx/coverage.info --list $(TX_LIST) \
		--exclusions dv/coverage/tx_exclusions.txt || status=1; \
	$(PYTHON) dv/coverage/cover_report.py $(COVERAGE_RUNS)/tx --block tx \
		--exclusions dv/coverage/tx_cover_exclusions.txt || status=1; \
	echo "DECODER"; \
	$(PYTHON) dv/coverage/check.py $(BUILD)/coverage-pcd/coverage.info --list $(PCD_LIST) \
		--exclusions dv/coverage/pcd_exclusions.txt || status=1; \
	$(PYTHON) dv/coverage/cover_report.py $(COVERAGE_RUNS)/pcd --block pcd \
		--exclusions dv/coverage/pcd_cover_exclusions.txt || status=1; \
	$(if $(ODM_PRESENT),echo "DEMAPPER"; \
	$(PYTHON) dv/coverage/check.py $(BUILD)/coverage-odm/coverage.info --list $(ODM_LIST) \
		--exclusions dv/coverage/odm_exclusions.txt || status=1; \
	$(PYTHON) dv/coverage/cover_report.py $(COVERAGE_RUNS)/odm --block odm \
		--exclusions dv/coverage/odm_cover_exclusions.txt || status=1;) \
	exit $$status

# PROOFS
# Proofs run beside the other jobs of make -j, in its job slots. The limit
# holds for every proof, in place of the timeout of its .sby file. The
# longest, the lane deskew's alignment proof, took 6 to 8 minutes on one core
# of a busy machine.
FORMAL_TIMEOUT ?= 1800
FORMAL_JOBS ?= 2

formal:
	$(PYTHON) formal/run_formal.py --out $(BUILD)/formal --timeout $(FORMAL_TIMEOUT) --jobs $(FORMAL_JOBS)

# SYNTHESIS
synth:
	$(call synthesize,$(RTL_LIST),$(TOP),$(SDC),$(BUILD)/synth,$(INCLUDE_DIRS),$(RESETS),$(SYNTH_DEFINES),$(SYNTH_UNITS))
	$(PYTHON) syn/report.py $(BUILD)/synth/summary.json

TX_SDC := $(SDC)
TX_SYNTH_UNITS := csr=u_csr.* cfg_sync=u_cfg_sync.* reset_sync=u_rst_*.* timer=g_slice*.u_timer.* \
	blk_source=g_slice*.u_blk_source.* gearbox=g_slice*.u_gearbox.* lane_mux=u_lane_mux.* \
	marker=g_lane*.u_marker.*

.PHONY: synth-tx
synth-tx:
	$(call synthesize,$(TX_LIST),$(TX_TOP),$(TX_SDC),$(BUILD)/synth-tx,$(INCLUDE_DIRS),$(RESETS),,$(TX_SYNTH_UNITS))
	$(PYTHON) syn/report.py $(BUILD)/synth-tx/summary.json

# The decoder is synthesized whole at full size, in 10 to 20 minutes and
# 9 GB on three threads. A unit is timed at the registers its paths end on,
# so the lines from the arrays count with the SISOs. The register count is
# printed beside the plan's figure, which is no limit.
PCD_SDC := $(SDC)
PCD_SYNTH_PARAMETERS := CODE_R=7
PCD_PLAN_REGISTERS := 800000
PCD_SYNTH_UNITS := csr=u_csr.* reset_sync=u_rst_*.* in=u_in.* sched=u_sched.* array=g_array*.u_array.* \
	siso=g_siso*.u_siso.* out=u_out.*

.PHONY: synth-pcd
synth-pcd:
	$(call synthesize,$(PCD_LIST),$(PCD_TOP),$(PCD_SDC),$(BUILD)/synth-pcd,$(INCLUDE_DIRS),$(RESETS),,$(PCD_SYNTH_UNITS),$(PCD_SYNTH_PARAMETERS))
	$(PYTHON) syn/report.py --units '$(PCD_SYNTH_UNITS)' --plan-registers $(PCD_PLAN_REGISTERS) $(BUILD)/synth-pcd/summary.json

# The demapper is synthesized whole at full size.
ODM_SDC := $(SDC)
ODM_PLAN_REGISTERS := 20000
ODM_SYNTH_UNITS := frame=u_frame.* map=u_map.* jc=u_jc.* gmp=u_gmp.* out=u_out.* csr=u_csr.* reset_sync=u_rst_*.*

.PHONY: synth-odm
synth-odm:
	$(call synthesize,$(ODM_LIST),$(ODM_TOP),$(ODM_SDC),$(BUILD)/synth-odm,$(INCLUDE_DIRS),$(RESETS),,$(ODM_SYNTH_UNITS))
	$(PYTHON) syn/report.py --units '$(ODM_SYNTH_UNITS)' --plan-registers $(ODM_PLAN_REGISTERS) $(BUILD)/synth-odm/summary.json

# LAYOUT
# Every unit of PNR_UNITS (receiver), PNR_TX_UNITS (transmitter),
# PNR_PCD_UNITS (decoder) or PNR_ODM_UNITS (demapper) is synthesized alone with its inner stages, laid
# out, and its routed netlist is proved equal to its RTL. A unit takes the
# file list, constraints and defines of its block. make -k goes on with the
# other units when one fails, and the summary names what failed. Each step
# writes its run time in seconds beside its results.
PNR_BUILD := $(BUILD)/pnr
PNR_CONFIG := pnr/config.mk
PNR_LIST_rx := $(RTL_LIST)
PNR_LIST_tx := $(TX_LIST)
PNR_LIST_pcd := $(PCD_LIST)
PNR_LIST_odm := $(ODM_LIST)
PNR_SDC_rx := $(SDC)
PNR_SDC_tx := $(TX_SDC)
PNR_SDC_pcd := $(SDC)
PNR_SDC_odm := $(ODM_SDC)
PNR_DEFINES_rx := $(SYNTH_DEFINES)
PNR_DEFINES_tx :=
PNR_DEFINES_pcd :=
PNR_DEFINES_odm :=
pnr_list = $(PNR_LIST_$(call pnr_block,$(1)))
pnr_sdc = $(PNR_SDC_$(call pnr_block,$(1)))
pnr_defines = $(PNR_DEFINES_$(call pnr_block,$(1)))
pnr_flow_results = $(PNR_BUILD)/$(1)/flow/results/asap7/$(1)/base
pnr_flow_reports = $(PNR_BUILD)/$(1)/flow/reports/asap7/$(1)/base
start_clock = @mkdir -p $(dir $(1)) && date +%s > $(1).start
stop_clock = @echo $$(( $$(date +%s) - $$(cat $(1).start) )) > $(1).seconds

# The gate-level runs of make gate and make gate-tx belong to the release
# check too. PNR_GATE=0 leaves them out, for a quick look at a few units.
PNR_GATE ?= 1
pnr_gate_results = $(foreach module,$(GATE_MODULES),$(BUILD)/gate/netlist/$(module)/results.xml)
pnr_tx_gate_results = $(foreach module,$(GATE_TX_MODULES),$(BUILD)/gate-tx/netlist/$(module)/results.xml)

.PHONY: pnr-tx pnr-pcd pnr-odm
pnr:
	@$(MAKE) --no-print-directory -k $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit)/equivalence.done) \
		$(if $(filter 1,$(PNR_GATE)),$(pnr_gate_results)) || true
	$(PYTHON) pnr/report.py --build $(PNR_BUILD) $(PNR_UNITS)
	$(if $(filter 1,$(PNR_GATE)),@$(PYTHON) tools/test_summary.py $(pnr_gate_results))

pnr-tx:
	@$(MAKE) --no-print-directory -k $(foreach unit,$(PNR_TX_UNITS),$(PNR_BUILD)/$(unit)/equivalence.done) \
		$(if $(filter 1,$(PNR_GATE)),$(pnr_tx_gate_results)) || true
	$(PYTHON) pnr/report.py --build $(PNR_BUILD) $(PNR_TX_UNITS)
	$(if $(filter 1,$(PNR_GATE)),@$(PYTHON) tools/test_summary.py $(pnr_tx_gate_results))

# The decoder units run at r = 5 (PNR_PARAMETERS_pcd_* in pnr/units.mk), and
# so do the decoder's gate-level runs of make gate-pcd.
pnr_pcd_gate_results = $(foreach module,$(GATE_PCD_MODULES),$(BUILD)/gate-pcd/netlist/$(module)/results.xml)

pnr-pcd:
	@$(MAKE) --no-print-directory -k $(foreach unit,$(PNR_PCD_UNITS),$(PNR_BUILD)/$(unit)/equivalence.done) \
		$(if $(filter 1,$(PNR_GATE)),$(pnr_pcd_gate_results)) || true
	$(PYTHON) pnr/report.py --build $(PNR_BUILD) $(PNR_PCD_UNITS)
	$(if $(filter 1,$(PNR_GATE)),@$(PYTHON) tools/test_summary.py $(pnr_pcd_gate_results))

# The demapper's units and its gate-level runs of make gate-odm
pnr_odm_gate_results = $(foreach module,$(GATE_ODM_MODULES),$(BUILD)/gate-odm/netlist/$(module)/results.xml)

pnr-odm:
	@$(MAKE) --no-print-directory -k $(foreach unit,$(PNR_ODM_UNITS),$(PNR_BUILD)/$(unit)/equivalence.done) \
		$(if $(filter 1,$(PNR_GATE)),$(pnr_odm_gate_results)) || true
	$(PYTHON) pnr/report.py --build $(PNR_BUILD) $(PNR_ODM_UNITS)
	$(if $(filter 1,$(PNR_GATE)),@$(PYTHON) tools/test_summary.py $(pnr_odm_gate_results))

# The constraints of a unit's own block are a prerequisite of its synthesis.
.SECONDEXPANSION:
$(PNR_BUILD)/%/synth.done: $(RTL_SOURCES) $$(call pnr_sdc,$$*) pnr/units.mk
	@rm -rf $(PNR_BUILD)/$*
	$(call start_clock,$(PNR_BUILD)/$*/synth)
	@echo '$(or $(PNR_PARAMETERS_$*),full)' > $(PNR_BUILD)/$*/size
	$(call synthesize,$(call pnr_list,$*),$(call pnr_top,$*),$(call pnr_sdc,$*),$(PNR_BUILD)/$*/synth,$(INCLUDE_DIRS),rst_ni,$(call pnr_defines,$*),,$(PNR_PARAMETERS_$*),$(PNR_BUILD)/$*/synth/stages)
	$(call stop_clock,$(PNR_BUILD)/$*/synth)
	@touch $@

$(PNR_BUILD)/%/layout.done: $(PNR_BUILD)/%/synth.done $(PNR_CONFIG) $(wildcard pnr/*.tcl)
	@rm -rf $(PNR_BUILD)/$*/flow $(PNR_BUILD)/$*/equivalence $(PNR_BUILD)/$*/layout.seconds $(PNR_BUILD)/$*/equivalence.seconds
	$(call start_clock,$(PNR_BUILD)/$*/layout)
	$(call layout,$(PNR_CONFIG),$*,$(call pnr_top,$*),$(PNR_BUILD)/$*/synth/$(call pnr_top,$*).v,$(call pnr_sdc,$*),$(PNR_BUILD)/$*/flow)
	$(call stop_clock,$(PNR_BUILD)/$*/layout)
	@touch $@

# Only exit code 0 of the check passes. The time is kept for any outcome.
$(PNR_BUILD)/%/equivalence.done: $(PNR_BUILD)/%/layout.done
	@rm -f $(PNR_BUILD)/$*/equivalence.seconds
	$(call start_clock,$(PNR_BUILD)/$*/equivalence)
	$(call equivalence,$(PNR_BUILD)/$*/synth,$(call pnr_flow_results,$*)/6_final.v,$(call pnr_top,$*),$(PNR_BUILD)/$*/equivalence)
	$(call stop_clock,$(PNR_BUILD)/$*/equivalence)
	@test "$$(cat $(PNR_BUILD)/$*/equivalence/exit_code)" = 0
	@touch $@

.PRECIOUS: $(PNR_BUILD)/%/synth.done $(PNR_BUILD)/%/layout.done

# GATE LEVEL
# The synthesized netlist runs one top-level test and the reset check from
# unknown state, with the kit's cell models and our model of the RAM macro.
# make gate-rtl runs the same two on the RTL built with the macros, so that a
# failure can be charged to the netlist or to the design.
GATE_NETLIST := $(BUILD)/synth/$(TOP).v
GATE_TIMEOUT ?= 10800
GATE_THREADS ?= 2
GATE_CELLS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
	$(PLATFORM_DIR)/verilog/stdcell/empty.v
GATE_MODELS := dv/gate/fakeregfile_128x64.sv
GATE_MODULES := test_bringup_100g test_reset_x
GATE_PATH_test_bringup_100g := dv/tests $(DV_PATH)
GATE_PATH_test_reset_x := dv/gate dv/model

$(GATE_NETLIST): $(RTL_SOURCES) $(SDC) tools/synth.tcl
	$(MAKE) synth

gate: $(foreach module,$(GATE_MODULES),$(BUILD)/gate/netlist/$(module)/results.xml)
	@$(PYTHON) tools/test_summary.py --save $(BUILD)/gate/netlist/summary.txt $^

gate-rtl: $(foreach module,$(GATE_MODULES),$(BUILD)/gate/rtl/$(module)/results.xml)
	@$(PYTHON) tools/test_summary.py --save $(BUILD)/gate/rtl/summary.txt $^

# The cell models set a timescale of 10 ps precision that would carry over
# to the files after them, which cannot time a 2222 ps clock. They go last.
$(BUILD)/gate/netlist/sources.f: $(GATE_NETLIST) FORCE
	@mkdir -p $(@D)
	@printf '%s\n' $(GATE_MODELS) $(GATE_NETLIST) $(GATE_CELLS) > $@

$(BUILD)/gate/rtl/sources.f: $(RTL_LIST) FORCE
	@mkdir -p $(@D)
	@printf '%s\n' $(GATE_MODELS) > $@
	@sed 's|^rtl/|$(RTL_DIR)/|' $(RTL_LIST) >> $@

# Only the bring-up at m = 4 runs from its module.
$(BUILD)/gate/%/test_bringup_100g/results.xml: export COCOTB_TEST_FILTER = ^test_bringup_100g\.BringupM4$$
$(BUILD)/gate/netlist/%/results.xml: SIM_ARGS += $(GATE_SIM_ARGS)
$(BUILD)/gate/netlist/%/results.xml: SIM_TIMEOUT = $(GATE_TIMEOUT)
$(BUILD)/gate/netlist/%/results.xml: SIM_THREADS = $(GATE_THREADS)
$(BUILD)/gate/rtl/%/results.xml: SIM_ARGS += $(call sim_defines,$(SYNTH_DEFINES))

$(BUILD)/gate/netlist/%/results.xml: $(BUILD)/gate/netlist/sources.f FORCE
	@$(call run_cocotb,$<,$(TOP),$*,$(@D),$(GATE_PATH_$*),gate/)

$(BUILD)/gate/rtl/%/results.xml: $(BUILD)/gate/rtl/sources.f FORCE
	@$(call run_cocotb,$<,$(TOP),$*,$(@D),$(GATE_PATH_$*),gate-rtl/,$(INCLUDE_DIRS))

# TRANSMITTER
# The transmitter's netlist runs one top-level test and its own reset check
# from unknown state the same way. It has no RAM macros, so no model of them
# is read. make gate-tx-rtl runs the same two on the RTL.
GATE_TX_NETLIST := $(BUILD)/synth-tx/$(TX_TOP).v
GATE_TX_MODULES := test_tx_latency test_tx_reset_x
GATE_PATH_test_tx_latency := dv/tests $(DV_PATH)
GATE_PATH_test_tx_reset_x := dv/gate

.PHONY: gate-tx gate-tx-rtl

$(GATE_TX_NETLIST): $(RTL_SOURCES) $(TX_SDC) tools/synth.tcl
	$(MAKE) synth-tx

gate-tx: $(foreach module,$(GATE_TX_MODULES),$(BUILD)/gate-tx/netlist/$(module)/results.xml)
	@$(PYTHON) tools/test_summary.py --save $(BUILD)/gate-tx/netlist/summary.txt $^

gate-tx-rtl: $(foreach module,$(GATE_TX_MODULES),$(BUILD)/gate-tx/rtl/$(module)/results.xml)
	@$(PYTHON) tools/test_summary.py --save $(BUILD)/gate-tx/rtl/summary.txt $^

$(BUILD)/gate-tx/netlist/sources.f: $(GATE_TX_NETLIST) FORCE
	@mkdir -p $(@D)
	@printf '%s\n' $(GATE_TX_NETLIST) $(GATE_CELLS) > $@

# Only the single 100G group runs from its module.
$(BUILD)/gate-tx/%/test_tx_latency/results.xml: export COCOTB_TEST_FILTER = ^test_tx_latency\.Latency100G$$
$(BUILD)/gate-tx/netlist/%/results.xml: SIM_ARGS += $(GATE_SIM_ARGS)
$(BUILD)/gate-tx/netlist/%/results.xml: SIM_TIMEOUT = $(GATE_TIMEOUT)
$(BUILD)/gate-tx/netlist/%/results.xml: SIM_THREADS = $(GATE_THREADS)

$(BUILD)/gate-tx/netlist/%/results.xml: $(BUILD)/gate-tx/netlist/sources.f FORCE
	@$(call run_cocotb,$<,$(TX_TOP),$*,$(@D),$(GATE_PATH_$*),gate-tx/)

$(BUILD)/gate-tx/rtl/%/results.xml: $(TX_LIST) FORCE
	@$(call write_sim_list,$(TX_LIST),$(@D))
	@$(call run_cocotb,$(call sim_list,$(TX_LIST),$(@D)),$(TX_TOP),$*,$(@D),$(GATE_PATH_$*),gate-tx-rtl/,$(INCLUDE_DIRS))

# DECODER
# The decoder is synthesized and simulated at r = 5, because at full size
# its netlist needs more memory than the machine has and its reset check
# more than two hours. The netlist runs one top-level test and its own reset
# check from unknown state, and make gate-pcd-rtl runs the same two on the
# RTL with the same top parameter.
GATE_PCD_PARAMETERS := CODE_R=5
GATE_PCD_SYNTH := $(BUILD)/synth-pcd-r5
GATE_PCD_NETLIST := $(GATE_PCD_SYNTH)/$(PCD_TOP).v
GATE_PCD_MODULES := test_pcd_corners test_pcd_reset_x
GATE_PATH_test_pcd_corners := dv/tests $(DV_PATH)
GATE_PATH_test_pcd_reset_x := dv/gate dv/model

.PHONY: gate-pcd gate-pcd-rtl

$(GATE_PCD_NETLIST): $(RTL_SOURCES) $(SDC) tools/synth.tcl
	$(call synthesize,$(PCD_LIST),$(PCD_TOP),$(SDC),$(GATE_PCD_SYNTH),$(INCLUDE_DIRS),$(RESETS),,,$(GATE_PCD_PARAMETERS))
	$(PYTHON) syn/report.py $(GATE_PCD_SYNTH)/summary.json

gate-pcd: $(foreach module,$(GATE_PCD_MODULES),$(BUILD)/gate-pcd/netlist/$(module)/results.xml)
	@$(PYTHON) tools/test_summary.py --save $(BUILD)/gate-pcd/netlist/summary.txt $^

gate-pcd-rtl: $(foreach module,$(GATE_PCD_MODULES),$(BUILD)/gate-pcd/rtl/$(module)/results.xml)
	@$(PYTHON) tools/test_summary.py --save $(BUILD)/gate-pcd/rtl/summary.txt $^

$(BUILD)/gate-pcd/netlist/sources.f: $(GATE_PCD_NETLIST) FORCE
	@mkdir -p $(@D)
	@printf '%s\n' $(GATE_PCD_NETLIST) $(GATE_CELLS) > $@

# Only the corner test with one and two wrong bits a row runs from its module.
$(BUILD)/gate-pcd/%/test_pcd_corners/results.xml: export COCOTB_TEST_FILTER = ^test_pcd_corners\.SingleAndDoubleErrors$$
$(BUILD)/gate-pcd/netlist/%/results.xml: SIM_ARGS += $(GATE_SIM_ARGS)
$(BUILD)/gate-pcd/netlist/%/results.xml: SIM_TIMEOUT = $(GATE_TIMEOUT)
$(BUILD)/gate-pcd/netlist/%/results.xml: SIM_THREADS = $(GATE_THREADS)
$(BUILD)/gate-pcd/rtl/%/results.xml: SIM_ARGS += $(call sim_parameters,$(GATE_PCD_PARAMETERS))

$(BUILD)/gate-pcd/netlist/%/results.xml: $(BUILD)/gate-pcd/netlist/sources.f FORCE
	@$(call run_cocotb,$<,$(PCD_TOP),$*,$(@D),$(GATE_PATH_$*),gate-pcd/)

$(BUILD)/gate-pcd/rtl/%/results.xml: $(PCD_LIST) FORCE
	@$(call write_sim_list,$(PCD_LIST),$(@D))
	@$(call run_cocotb,$(call sim_list,$(PCD_LIST),$(@D)),$(PCD_TOP),$*,$(@D),$(GATE_PATH_$*),gate-pcd-rtl/,$(INCLUDE_DIRS))

# DEMAPPER
# The demapper's netlist of make synth-odm, at full size, runs one top-level
# test and its own reset check from unknown state, and make gate-odm-rtl runs
# the same two on the RTL.
GATE_ODM_NETLIST := $(BUILD)/synth-odm/$(ODM_TOP).v
GATE_ODM_MODULES := test_odm_full_load test_odm_reset_x
GATE_PATH_test_odm_full_load := dv/tests $(DV_PATH)
GATE_PATH_test_odm_reset_x := dv/gate dv/model

.PHONY: gate-odm gate-odm-rtl

$(GATE_ODM_NETLIST): $(RTL_SOURCES) $(ODM_SDC) tools/synth.tcl
	$(MAKE) synth-odm

gate-odm: $(foreach module,$(GATE_ODM_MODULES),$(BUILD)/gate-odm/netlist/$(module)/results.xml)
	@$(PYTHON) tools/test_summary.py --save $(BUILD)/gate-odm/netlist/summary.txt $^

gate-odm-rtl: $(foreach module,$(GATE_ODM_MODULES),$(BUILD)/gate-odm/rtl/$(module)/results.xml)
	@$(PYTHON) tools/test_summary.py --save $(BUILD)/gate-odm/rtl/summary.txt $^

$(BUILD)/gate-odm/netlist/sources.f: $(GATE_ODM_NETLIST) FORCE
	@mkdir -p $(@D)
	@printf '%s\n' $(GATE_ODM_NETLIST) $(GATE_CELLS) > $@

# Only the full load of every port runs from its module. It is the shortest
# test with traffic on every port, and the bring-up from every start frame
# would take about three hours on the netlist.
$(BUILD)/gate-odm/%/test_odm_full_load/results.xml: export COCOTB_TEST_FILTER = ^test_odm_full_load\.FullLoadEveryCycle$$
$(BUILD)/gate-odm/netlist/%/results.xml: SIM_ARGS += $(GATE_SIM_ARGS)
$(BUILD)/gate-odm/netlist/%/results.xml: SIM_TIMEOUT = $(GATE_TIMEOUT)
$(BUILD)/gate-odm/netlist/%/results.xml: SIM_THREADS = $(GATE_THREADS)

$(BUILD)/gate-odm/netlist/%/results.xml: $(BUILD)/gate-odm/netlist/sources.f FORCE
	@$(call run_cocotb,$<,$(ODM_TOP),$*,$(@D),$(GATE_PATH_$*),gate-odm/)

$(BUILD)/gate-odm/rtl/%/results.xml: $(ODM_LIST) FORCE
	@$(call write_sim_list,$(ODM_LIST),$(@D))
	@$(call run_cocotb,$(call sim_list,$(ODM_LIST),$(@D)),$(ODM_TOP),$*,$(@D),$(GATE_PATH_$*),gate-odm-rtl/,$(INCLUDE_DIRS))

# CODING PERFORMANCE
# The decoder's bit-exact model against its floating-point reference, on the
# model alone and outside CI. It takes 5 to 8 minutes on 4 processes.
perf:
	$(PYTHON) dv/perf/pcd_perf.py

# MUTANTS
# The deliberate test bugs of mutants/table.csv, each run on its own copy of
# the RTL. The make test results of the modules the table names give each
# test's baseline, so those modules run first and only once beside make test.
MUTANT_JOBS ?= 3
mutant_results = $(if $(filter mutants,$(MAKECMDGOALS)),$(foreach run,$(shell $(PYTHON) mutants/run.py --runs), \
	$(BUILD)/test/$(run)/results.xml))

mutants: $(mutant_results)
	$(PYTHON) mutants/run.py --out $(BUILD)/mutants --results $(BUILD)/test --seed $(SEED) --jobs $(MUTANT_JOBS) \
		--make "$(MAKE)"

clean:
	rm -rf $(BUILD)

FORCE:
