RTL_F ?= rtl/sqs_eru.f
COMMON_F := rtl/sqs_common.f
MODEL_F := rtl/sqs_model.f
TESTS_LIST := dv/tests.list
TARGETS_LIST := dv/targets.list
BUILD := build

SEED ?= 1
NUM_TAGS ?= 1024
NUM_IOQ ?= 64
NUM_DMA ?= 4
NUM_VF ?= 15
TEST ?=
JOBS ?= $(shell nproc)

MACROS := fakeregfile_128x64
MODEL_FILES := $(addprefix $(dir $(MODEL_F)),$(shell cat $(MODEL_F)))

include tools/flow.mk

SIZE_DEFINES = -DSQS_NUM_TAGS=$(NUM_TAGS) -DSQS_NUM_IOQ=$(NUM_IOQ) -DSQS_NUM_DMA=$(NUM_DMA) -DSQS_NUM_VF=$(NUM_VF)

# NUM_TAGS:NUM_IOQ:NUM_DMA of every shipped build
BUILD_SIZES := 1024:64:4 64:1:1 4096:128:8 64:128:8 4096:1:1 1024:64:3

# common pieces checked one top at a time: module,PARAMETER=VALUE,..
COMMON_BUILDS := \
	sqs_ram_1r1w,DEPTH=64,WIDTH=8 \
	sqs_ram_1r1w,DEPTH=50,WIDTH=8 \
	sqs_ram_1r1w,DEPTH=1024,WIDTH=10 \
	sqs_ram_1r1w,DEPTH=300,WIDTH=72 \
	sqs_ram_2w1r,DEPTH=64,WIDTH=8 \
	sqs_ram_2w1r,DEPTH=1024,WIDTH=64 \
	sqs_fifo,DEPTH=1 \
	sqs_fifo,DEPTH=5 \
	sqs_fifo,DEPTH=8 \
	sqs_rr_arb,N=1 \
	sqs_rr_arb,N=24 \
	sqs_reg_slice,WIDTH=8 \
	sqs_sync,STAGES=3,WIDTH=3

CHECKED_TOOLS = $(FLOW_TOOLS) verilator slang verible-verilog-format python3 sby eqy

VERILATOR_LINT = verilator --lint-only -Wall --quiet rtl/lint/verilator.vlt
SLANG_LINT = slang --quiet -F rtl/lint/slang.f

# synthesis of the whole block at full size on the slow corner
SYNTH_TOP ?= sqs_eru
SYNTH_F ?= $(RTL_F)
SYNTH_PARAMS ?=
SYNTH_SDC ?= syn/sqs_eru.sdc
# SYNTH_BY_UNIT=1 keeps the units apart after optimizing across them, so that
# the summary gives cells and area by unit; the timing figures come without it
SYNTH_BY_UNIT ?=
SYNTH_STAGES ?=
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
WC_LIBS = \
	$(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS = $(addprefix $(LIB_DIR)/,$(addsuffix .lib,$(MACROS)))

.PHONY: all lint test elab synth formal clean check-tools versions

all: lint test elab

# A check item is a common piece as "top,PARAM=VALUE,..." or a size set of the
# block as "TAGS:IOQ:DMA". CHECK_ITEM sets $$top, $$list and $$args from $$item,
# and CHECK_EACH runs a recipe on every item, JOBS at a time.
CHECK_ITEM = name=$$(echo $$item | tr ":,=" ___); case $$item in \
	  *:*) top=sqs_eru; name=sqs_eru_$$name; list=$(RTL_F); set -- $$(echo $$item | tr : " "); \
	    args="-DSQS_NUM_TAGS=$$1 -DSQS_NUM_IOQ=$$2 -DSQS_NUM_DMA=$$3";; \
	  *) list=$(COMMON_F); set -- $$(echo $$item | tr , " "); top=$$1; shift; \
	    args=$$(printf -- "-G%s " "$$@");; \
	esac
CHECK_EACH = printf '%s\n' $(COMMON_BUILDS) $(BUILD_SIZES) | xargs -P $(JOBS) -I {} sh -c

lint:
	@test -f $(RTL_F) || { echo "lint: $(RTL_F) not found, the block cannot be linted"; exit 1; }
	@mkdir -p $(BUILD)/lint
	@$(CHECK_EACH) 'item={}; $(CHECK_ITEM); echo "lint $$top $$args"; log=$(BUILD)/lint/$$name.log; \
	  { $(VERILATOR_LINT) --top-module $$top $$args -F $$list -F $(MODEL_F) && \
	    $(SLANG_LINT) --top $$top $$args -F $$list -F $(MODEL_F); } > $$log 2>&1 \
	  || { cat $$log; echo "lint $$top $$args FAILED"; exit 1; }'

test:
	@mkdir -p $(BUILD)/test
	@SIM_RUN='$(SIM_RUN)' SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' python3 dv/run_tests.py \
	  --list $(TESTS_LIST) --out $(BUILD)/test --seed $(SEED) --jobs $(JOBS) \
	  --sizes $(NUM_TAGS) $(NUM_IOQ) $(NUM_DMA) --targets $(TARGETS_LIST) $(addprefix --test ,$(TEST))

elab:
	@test -f $(RTL_F) || { echo "elab: $(RTL_F) not found, the block cannot be checked"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@$(CHECK_EACH) 'item={}; $(CHECK_ITEM); echo "elab $$top $$args"; log=$(BUILD)/elab/$$name.log; \
	  $(ELAB_CMD) --top $$top $$args -F $$list > $$log 2>&1 || { cat $$log; echo "elab $$top $$args FAILED"; exit 1; }'

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -f $(SYNTH_F) || { echo "synth: $(SYNTH_F) not found"; exit 1; }
	@rm -rf $(BUILD)/synth
	@mkdir -p $(BUILD)/synth
	@echo "synth $(SYNTH_TOP) $(SYNTH_PARAMS)"
	@SYNTH_TOP=$(SYNTH_TOP) SYNTH_LIST=$(SYNTH_F) SYNTH_PARAMS='$(SYNTH_PARAMS)' \
	  SYNTH_DEFINES='$(patsubst -D%,%,$(SIZE_DEFINES))' SYNTH_LIBS='$(WC_LIBS) $(MACRO_LIBS)' \
	  SYNTH_SDC=$(SYNTH_SDC) SYNTH_OUT=$(BUILD)/synth SYNTH_THREADS=$(JOBS) SYNTH_STAGES=$(SYNTH_STAGES) \
	  SYNTH_BY_UNIT=$(SYNTH_BY_UNIT) \
	  $(SYNTH_CMD) > $(BUILD)/synth/synth.log 2>&1 || { tail -20 $(BUILD)/synth/synth.log; exit 1; }
	@$(SYNTH_REPORT) $(if $(SYNTH_BY_UNIT),--by-unit) $(BUILD)/synth $(MACROS)

# proofs at 4 tags, 2 queues and one engine per direction, failing on any
# result but a pass
FORMAL_OUT = $(abspath $(BUILD))/formal
FORMAL_PROOFS := sqs_tag sqs_dmq sqs_tdn sqs_fifo

formal:
	@command -v sby > /dev/null || { echo "formal: sby not found"; exit 1; }
	@rm -rf $(FORMAL_OUT)
	@mkdir -p $(FORMAL_OUT)
	@cd formal && for proof in $(FORMAL_PROOFS); do \
	  ( sby -f -j $(JOBS) --prefix $(FORMAL_OUT)/$$proof $$proof.sby > $(FORMAL_OUT)/$$proof.log 2>&1; \
	    echo $$? > $(FORMAL_OUT)/$$proof.rc ) & \
	done; wait
	@status=0; for proof in $(FORMAL_PROOFS); do \
	  grep -E "DONE|Assert failed|Unreached|failed assertion" $(FORMAL_OUT)/$$proof.log; \
	  rc=$$(cat $(FORMAL_OUT)/$$proof.rc 2> /dev/null || echo missing); \
	  if [ "$$rc" = 0 ]; then echo "formal $$proof: pass"; \
	  else echo "formal $$proof: FAIL ($$rc), see $(FORMAL_OUT)/$$proof.log"; status=1; fi; \
	done; exit $$status

check-tools:
	@for tool in $(CHECKED_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done
	@echo "found: $(CHECKED_TOOLS)"

versions:
	@$(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD)

# only the tests that measure the figures of dv/targets.list, which make test runs too
.PHONY: targets mutants

TARGET_TESTS = $(sort $(shell sed 's/\#.*//' $(TARGETS_LIST) | awk 'NF { print $$1 }'))

targets:
	@$(MAKE) --no-print-directory test TEST="$(TARGET_TESTS)"

# deliberate one-line faults of dv/mutants/mutants.tsv, each run on a copy of
# the tree; the runs of the mutants take no slot of a jobserver, so MUTANT_JOBS
# bounds them beside other targets
MUTANT_JOBS ?= $(JOBS)

mutants:
	@python3 dv/mutants/mutate.py run $(MUTANT) --seed $(SEED) --jobs $(MUTANT_JOBS)

# line and branch coverage of the RTL of both blocks and the test plan's cover
# points, measured in Verilator over the whole test list; the tests that differ
# only in their plusargs share one build, and COV_SIZES=1024:64:4 runs the tests
# of one size set only, which leaves the size bins unhit
COV_MIN ?= 90
COV_SIZES ?=
COV_SKIP ?=
COV_OUT = $(BUILD)/cov
# Verilator joins its C++ files into one group per compile job by default, so
# the build at 4,096 tags was left to a few long compiler runs. Every file is
# compiled on its own here, and at -O1, which took 19 s of CPU time on one of
# the largest files where -Os took more than 105 s. The build is given no -j:
# its make takes the compile jobs from the jobserver of the test runner.
COV_BUILD = verilator --binary --timing --assert --coverage-line --coverage-user --timescale 1ns/1ps \
	-Wno-fatal -o sim --output-groups 0 -MAKEFLAGS OPT_FAST=-O1 --Mdir {build} --top-module {top}
# builds of one top that take one more option, as TOP=OPTION
COV_BUILD_OPTIONS ?= tb_vqm=$(abspath dv/cov/tb_vqm.vlt)
COV_RUN = {build}/sim +verilator+seed+{seed} +verilator+coverage+file+coverage.dat

.PHONY: coverage

coverage:
	@rm -rf $(COV_OUT)/run
	@status=0; \
	  SIM_BUILD='$(COV_BUILD)' SIM_RUN='$(COV_RUN)' SIM_RANDOM_INIT= python3 dv/run_tests.py \
	    --list $(TESTS_LIST) --out $(COV_OUT)/run --builds $(COV_OUT)/build --seed $(SEED) --jobs $(JOBS) \
	    --timeout 1800 --sizes $(NUM_TAGS) $(NUM_IOQ) $(NUM_DMA) $(addprefix --only-sizes ,$(COV_SIZES)) \
	    $(addprefix --test ,$(TEST)) $(addprefix --skip ,$(COV_SKIP)) \
	    $(addprefix --build-option ,$(COV_BUILD_OPTIONS)) || status=1; \
	  python3 dv/coverage.py $(COV_OUT)/run --out $(COV_OUT) --rtl $(RTL_F) $(VQM_F) --waivers rtl/lint/coverage.vlt \
	    --bin-exclusions dv/cov/excluded_bins.txt --min $(COV_MIN) || status=1; \
	  exit $$status

# layout unit by unit from the netlist of synthesis, then the reports and the
# equivalence of the routed netlist with the RTL; a unit that alone passes
# 40,000 cells at the default sizes runs at the sizes given here
PNR_UNITS ?= sqs_rst sqs_csr sqs_tdn sqs_qctx sqs_evt sqs_dmq sqs_tag
PNR_SIZE_sqs_tag ?= 1024:16:4
PNR_SIZE_sqs_dmq ?= 1024:64:3
# one register-file wrapper with a register on every pin, outside PNR_UNITS
PNR_LIST_sqs_ram_tile ?= syn/tile/sqs_ram_tile.f
PNR_CORES ?= 3
PNR_SDC := syn/unit.sdc
PNR_OUT = $(abspath $(BUILD))/pnr
PNR_SIZE = $(or $(PNR_SIZE_$*),$(NUM_TAGS):$(NUM_IOQ):$(NUM_DMA))
PNR_LIST = $(or $(PNR_LIST_$*),$(RTL_F))
PNR_RESULTS = $(PNR_OUT)/$*/flow/results/asap7/$*/base

.PHONY: pnr equiv

pnr: $(addprefix pnr-,$(PNR_UNITS))

equiv: $(addprefix equiv-,$(PNR_UNITS))

pnr-%:
	@$(MAKE) --no-print-directory layout-$*
	@$(MAKE) --no-print-directory equiv-$* || true
	@python3 syn/layout_report.py $(PNR_OUT)/$* $* --size $(PNR_SIZE)

layout-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_OUT)/$*/stages
	@set -e; set -- $$(echo $(PNR_SIZE) | tr : ' '); echo "pnr $* at $(PNR_SIZE)"; \
	  $(MAKE) --no-print-directory synth SYNTH_TOP=$* SYNTH_F=$(PNR_LIST) SYNTH_SDC=$(PNR_SDC) BUILD=$(PNR_OUT)/$* SYNTH_BY_UNIT= \
	    NUM_TAGS=$$1 NUM_IOQ=$$2 NUM_DMA=$$3 JOBS=$(PNR_CORES) SYNTH_STAGES=$(PNR_OUT)/$*/stages
	@rm -rf $(PNR_OUT)/$*/flow $(PNR_OUT)/$*/equiv $(PNR_OUT)/$*/layout.seconds $(PNR_OUT)/$*/summary.*
	@mkdir -p $(PNR_RESULTS)
	@cp $(PNR_OUT)/$*/synth/$*.v $(PNR_RESULTS)/1_2_yosys.v
	@cp $(PNR_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@start=$$(date +%s); \
	  $(LAYOUT_FLOW) DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_OUT)/$*/flow DESIGN_NAME=$* \
	    SYNTH_NETLIST_FILES=$(PNR_OUT)/$*/synth/$*.v NUM_CORES=$(PNR_CORES) \
	    -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish \
	    > $(PNR_OUT)/$*/layout.log 2>&1 || { tail -20 $(PNR_OUT)/$*/layout.log; exit 1; }; \
	  echo $$(( $$(date +%s) - start )) > $(PNR_OUT)/$*/layout.seconds

equiv-%:
	@test -f $(PNR_RESULTS)/6_final.v || { echo "equiv: no routed netlist of $*"; exit 1; }
	@set -- $$(echo $(PNR_SIZE) | tr : ' '); mkdir -p $(PNR_OUT)/$*/equiv; start=$$(date +%s); \
	  EQUIV_OUT=$(PNR_OUT)/$*/equiv EQUIV_TOP=$* EQUIV_NETLIST=$(PNR_RESULTS)/6_final.v \
	  EQUIV_STAGES=$(PNR_OUT)/$*/stages EQUIV_LIST=$(PNR_LIST) EQUIV_BOX_LIST=$(MODEL_F) EQUIV_BOXES="$(MACROS)" EQUIV_LIBS="$(WC_LIBS)" \
	  EQUIV_DEFINES="SQS_NUM_TAGS=$$1 SQS_NUM_IOQ=$$2 SQS_NUM_DMA=$$3" $(EQUIV_CMD); status=$$?; \
	  echo $$status > $(PNR_OUT)/$*/equiv/status; \
	  echo $$(( $$(date +%s) - start )) > $(PNR_OUT)/$*/equiv/seconds; exit $$status

# gate-level runs of the netlist of make synth: one top-level test, and a start
# from unknown values that must leave reset with every control output known
GLS_NETLIST ?= $(BUILD)/synth/$(SYNTH_TOP).v
GLS_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*_RVT_*.v) $(PLATFORM_DIR)/verilog/stdcell/empty.v
GLS_TIMEOUT ?= 7200

.PHONY: gls

gls:
	@test -f $(GLS_NETLIST) || { echo "gls: $(GLS_NETLIST) not found, run make synth first"; exit 1; }
	@newer=$$(find rtl -name '*.sv' -newer $(GLS_NETLIST) | head -1); \
	  test -z "$$newer" || { echo "gls: $$newer is newer than $(GLS_NETLIST), run make synth first"; exit 1; }
	@test -n "$(wildcard $(PLATFORM_DIR)/verilog/stdcell/*_RVT_*.v)" || { echo "gls: no cell models"; exit 1; }
	@mkdir -p $(BUILD)/gls
	@printf '%s\n' $(abspath $(GLS_MODELS) $(GLS_NETLIST)) $(abspath rtl/model/fakeregfile_128x64.sv) \
	  > $(BUILD)/gls/netlist.f
	@printf '%s\n' \
	  "gls_traffic tb $(BUILD)/gls/netlist.f,dv/tb/tb_core.f +TEST=traffic" \
	  "gls_reset_x tb_gls_reset $(BUILD)/gls/netlist.f,rtl/sqs_pkg.sv,dv/gls/tb_gls_reset.sv" \
	  > $(BUILD)/gls/gls.list
	@SIM_RUN='$(SIM_RUN) $(SIM_GATE_OPTIONS)' python3 dv/run_tests.py --list $(BUILD)/gls/gls.list \
	  --out $(BUILD)/gls --seed $(SEED) --jobs $(JOBS) --timeout $(GLS_TIMEOUT) \
	  --sizes $(NUM_TAGS) $(NUM_IOQ) $(NUM_DMA) $(addprefix --test ,$(TEST))

# the SR-IOV queue manager alone, at NUM_TAGS:NUM_IOQ:NUM_VF of every shipped build
VQM_F := rtl/sqs_vqm.f
VQM_SIZES := 1024:64:15 64:1:1 4096:128:63
SPLIT_VQM_SIZE = set -- $$(echo $$size | tr : ' '); \
	defines="-DSQS_NUM_TAGS=$$1 -DSQS_NUM_IOQ=$$2 -DSQS_NUM_VF=$$3"

.PHONY: lint-vqm elab-vqm

lint: lint-vqm
elab: elab-vqm

lint-vqm:
	@test -f $(VQM_F) || { echo "lint: $(VQM_F) not found"; exit 1; }
	@set -e; for size in $(VQM_SIZES); do \
	  $(SPLIT_VQM_SIZE); echo "lint sqs_vqm $$size"; \
	  $(VERILATOR_LINT) --top-module sqs_vqm $$defines -F $(VQM_F) -F $(MODEL_F); \
	  $(SLANG_LINT) --top sqs_vqm $$defines -F $(VQM_F) -F $(MODEL_F); \
	done

elab-vqm:
	@test -f $(VQM_F) || { echo "elab: $(VQM_F) not found"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@set -e; for size in $(VQM_SIZES); do \
	  $(SPLIT_VQM_SIZE); echo "elab sqs_vqm $$size"; \
	  $(ELAB_CMD) --top sqs_vqm $$defines -F $(VQM_F) > $(BUILD)/elab/sqs_vqm_$$size.log 2>&1 \
	    || { cat $(BUILD)/elab/sqs_vqm_$$size.log; exit 1; }; \
	done
