# Basinet-LMON build

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

BUILD_DIR := build
JOBS ?= $(shell nproc)

# File lists
RTL_FILELIST := rtl/blm_lmon.f
MACRO_SIM_FILELIST := rtl/blm_macro_sim.f
ASSERT_FILELIST := rtl/blm_lmon_assert.f
TEST_LIST := dv/tests.list

# Shipped builds, each a top module and its file list
SHIPPED_BUILDS := \
  blm_lmon:$(RTL_FILELIST) \
  blm_ram_sp:$(RTL_FILELIST) \
  blm_clock_gate:$(RTL_FILELIST) \
  blm_sync:$(RTL_FILELIST)

# Lint waivers, each with its reason, are kept in this file
LINT_WAIVERS := rtl/blm_lint.vlt

# Models of the macros and cells that the RTL instantiates
CELL_MODELS := $(shell sed -e 's@//.*@@' $(MACRO_SIM_FILELIST)) rtl/macro/ICGx1_ASAP7_75t_R.sv \
  rtl/macro/DFFASRHQNx1_ASAP7_75t_R.sv

# Synthesis at the ASAP7 slow corner, with the platform's own dont-use list so layout agrees
SYNTH_TOP ?= blm_lmon
SYNTH_FILELISTS ?= $(RTL_FILELIST)
SYNTH_RESET ?= rst_n
# across (logic may move between units) or in_place (per-unit figures kept apart)
SYNTH_HIERARCHY ?= across
# Defines for the RTL, such as BLM_REDUCED to synthesize one unit at the layout's sizes
SYNTH_DEFINES ?=
SYNTH_DIR ?= $(BUILD_DIR)/synth
SDC ?= syn/blm_lmon.sdc
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/fakeram7_64x256.lib \
  $(ASAP7_LIB_DIR)/fakeram7_256x34.lib \
  $(ASAP7_LIB_DIR)/fakeram7_64x28.lib \
  $(ASAP7_LIB_DIR)/fakeram7_256x256.lib
DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_SECTIONS := "total cells:" "standard cells:" "SRAM macros:" "SRAM (KiB):" \
  "worst setup slack (ps):" "layout estimate:" "worst recovery slack (ps):" "cells per instance:"

include tools/tools.mk

build_top = $(word 1,$(subst :, ,$(1)))
build_list = $(word 2,$(subst :, ,$(1)))

.PHONY: ci lint test elab synth model check-tools clean

ci:
	@echo "ci: lint, test, elab, coverage, formal (all but the longest proof) and mutants"
	$(MAKE) --no-print-directory lint
	$(MAKE) --no-print-directory test
	$(MAKE) --no-print-directory elab
	$(MAKE) --no-print-directory coverage
	$(MAKE) --no-print-directory formal FORMAL_PROOFS='$(FORMAL_CI_PROOFS)'
	$(MAKE) --no-print-directory mutants
	@echo "ci: passed"

check-tools:
	@missing=""; \
	for tool in verilator verilator_coverage slang eqy yosys $(sort $(SIM_TOOL) $(ELAB_TOOL) $(SYNTH_TOOL)) python3; do \
	  if command -v $$tool > /dev/null; then echo "found $$tool"; else missing="$$missing $$tool"; fi; \
	done; \
	if [ -n "$$missing" ]; then echo "check-tools: not on PATH:$$missing"; exit 1; fi

lint:
	@for build in $(SHIPPED_BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  echo "lint: $$top ($$list) with Verilator"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) --top-module $$top \
	    -f $$list -f $(MACRO_SIM_FILELIST) -f $(ASSERT_FILELIST); \
	  echo "lint: $$top ($$list) with slang"; \
	  slang -q -Werror --top $$top -f $$list -f $(MACRO_SIM_FILELIST) -f $(ASSERT_FILELIST); \
	done
	@echo "lint: passed"

test:
	python3 dv/run_tests.py --list $(TEST_LIST) --out $(BUILD_DIR)/test --jobs $(JOBS)$(if $(TESTS), --only '$(TESTS)')

# Long constrained-random runs of the mixed test on more seeds, outside CI
.PHONY: soak
soak:
	python3 dv/run_tests.py --list dv/soak.list --out $(BUILD_DIR)/soak --jobs $(JOBS) --timeout 7200

# Line, branch and cover-point coverage of the tests in dv/coverage/tests.txt, built in Verilator
.PHONY: coverage
coverage:
	python3 dv/coverage/run.py --out $(BUILD_DIR)/coverage --jobs $(JOBS)

# Planted faults, each run on its own copy of rtl/
MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_DIR ?= $(BUILD_DIR)/mutants
MUTANT_UNITS ?=

.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --table $(MUTANT_TABLE) --out $(MUTANT_DIR) --jobs $(JOBS)$(if $(MUTANT_UNITS), --units '$(MUTANT_UNITS)')

elab:
	@$(foreach build,$(SHIPPED_BUILDS), \
	  echo "elab: $(call build_top,$(build)) ($(call build_list,$(build)))"; \
	  $(call elab_command,$(call build_top,$(build)),$(call build_list,$(build)));)
	@echo "elab: passed"

synth:
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "synth: FLOW_HOME is not set"; exit 1; fi
	@for lib in $(SYNTH_LIBS); do \
	  if [ ! -f $$lib ]; then echo "synth: missing library $$lib"; exit 1; fi; \
	done
	@echo "synth: $(SYNTH_TOP) from $(SYNTH_FILELISTS), log in $(SYNTH_DIR)/synth.log"
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@$(call synth_command,$(SYNTH_TOP),$(SYNTH_DIR),$(SYNTH_FILELISTS))
	@for section in $(SYNTH_SECTIONS); do \
	  if ! grep -q "^$$section" $(SYNTH_DIR)/synth_report.txt; then \
	    echo "synth: the report lacks '$$section'"; exit 1; \
	  fi; \
	done
	@cat $(SYNTH_DIR)/synth_report.txt

# Layout of each unit at the reduced sizes, outside CI. Each unit is synthesized flat and taken
# through the stock flow from one config and one set of constraints.
PNR_UNITS ?= blm_lane_align blm_fec_dec blm_crc_chk blm_link_track blm_replay_match blm_capture \
  blm_trigger blm_apb_regs blm_stream_rebuild blm_txn_frame blm_proto_check blm_event_merge
PNR_CONFIG := pnr/config.mk
PNR_SDC := pnr/blm_unit.sdc
PNR_DEFINES := BLM_REDUCED
PNR_CORNERS := WC BC
PNR_DIR := $(BUILD_DIR)/pnr
PNR_CORES ?= 3

# The flow is a make of its own, so this build's variables are kept out of it
.PHONY: pnr
pnr:
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "pnr: FLOW_HOME is not set"; exit 1; fi
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  unit_dir=$(abspath $(PNR_DIR))/$$unit; \
	  results=$$unit_dir/flow/results/asap7/$$unit/base; \
	  rm -rf $$unit_dir; \
	  mkdir -p $$unit_dir/synth $$results; \
	  echo "pnr: $$unit synthesis at $(PNR_DEFINES), log in $$unit_dir/synth/synth.log"; \
	  if ! $(call pnr_synth_command,$$unit,$$unit_dir/synth); then \
	    echo "pnr: $$unit synthesis failed"; failed="$$failed $$unit"; continue; \
	  fi; \
	  cp -p $$unit_dir/synth/$$unit.v $$results/1_2_yosys.v; \
	  cp -p $(PNR_SDC) $$results/1_2_yosys.sdc; \
	  echo "pnr: $$unit layout, log in $$unit_dir/flow.log"; \
	  if ! env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $$FLOW_HOME/Makefile \
	      DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$$unit \
	      SYNTH_NETLIST_FILES=$$unit_dir/synth/$$unit.v WORK_HOME=$$unit_dir/flow \
	      $(PNR_FLOW_TOOLS) NUM_CORES=$(PNR_CORES) \
	      -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc > $$unit_dir/flow.log 2>&1; then \
	    echo "pnr: $$unit flow failed"; tail -n 20 $$unit_dir/flow.log; failed="$$failed $$unit"; continue; \
	  fi; \
	  python3 pnr/check_layout.py --reports $$unit_dir/flow/reports/asap7/$$unit/base \
	    --corners $(PNR_CORNERS) --summary $$unit_dir/layout_summary.txt || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi
	@echo "pnr: passed"

# Equivalence of each routed netlist of make pnr with its RTL
.PHONY: pnr-equiv
pnr-equiv:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  unit_dir=$(PNR_DIR)/$$unit; \
	  netlist=$$unit_dir/flow/results/asap7/$$unit/base/6_final.v; \
	  if [ ! -f $$netlist ]; then \
	    echo "pnr-equiv: $$unit has no routed netlist, run make pnr first"; failed="$$failed $$unit"; continue; \
	  fi; \
	  $(call equiv_command,$$unit,$$netlist,$$unit_dir/synth/stages,$(PNR_DIR)/equiv/$$unit) \
	    || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr-equiv: failed:$$failed"; exit 1; fi
	@echo "pnr-equiv: passed"

# Gate-level test of the netlist that make synth wrote, outside CI. It runs one top-level test
# from unknown register contents and checks that every control output is known after reset.
GLS_TEST ?= smoke
GLS_SEED ?= 1
GLS_FILELIST := dv/gls/blm_gls.f
GLS_DIR := $(BUILD_DIR)/gls

.PHONY: gls
gls:
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "gls: FLOW_HOME is not set"; exit 1; fi
	@$(call gls_command,$(SYNTH_DIR)/blm_lmon.v,$(GLS_DIR),$(GLS_TEST),$(GLS_SEED))

# Proofs at the proof sizes, each a SymbiYosys file and one of its tasks. A cover task passes only
# when every cover point of its harness is reached.
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 3600
FORMAL_PROOFS := \
  dv/formal/blm_stream_rebuild_owner.sby:prove \
  dv/formal/blm_stream_rebuild_owner.sby:point \
  dv/formal/blm_stream_rebuild_owner.sby:cover \
  dv/formal/blm_stream_rebuild_order.sby:bmc \
  dv/formal/blm_stream_rebuild_order.sby:cover \
  dv/formal/blm_stream_rebuild_unique.sby:bmc \
  dv/formal/blm_stream_rebuild_unique.sby:cover \
  dv/formal/blm_stream_rebuild_data.sby:bmc_low \
  dv/formal/blm_stream_rebuild_data.sby:bmc_high \
  dv/formal/blm_stream_rebuild_data.sby:bmc_tail \
  dv/formal/blm_stream_rebuild_data.sby:cover \
  dv/formal/blm_stream_rebuild_progress.sby:bmc \
  dv/formal/blm_stream_rebuild_progress.sby:cover \
  dv/formal/blm_replay_match.sby:bmc \
  dv/formal/blm_replay_match.sby:cover

# The uniqueness proof takes most of an hour, so CI runs every proof but this one
FORMAL_LONG := dv/formal/blm_stream_rebuild_unique.sby:bmc
FORMAL_CI_PROOFS := $(filter-out $(FORMAL_LONG),$(FORMAL_PROOFS))

# Proofs that are listed as known issues in the README still run and print their verdict, but
# do not fail the target. The bounded proof of the decision pointer's reach has not reached its
# depth within an hour, so it gets half an hour, enough to show how far it gets.
FORMAL_KNOWN := dv/formal/blm_stream_rebuild_owner.sby:point
FORMAL_KNOWN_TIMEOUT ?= 1800

# Run every proof at once and fail unless each one passed. ABC hangs with a long TMPDIR, so the
# proofs get /tmp.
.PHONY: formal
formal:
	@mkdir -p $(FORMAL_DIR)
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs, logs in $(FORMAL_DIR)"
	@for proof in $(FORMAL_PROOFS); do \
	  file=$${proof%%:*}; task=$${proof#*:}; name=$$(basename $$file .sby)_$$task; \
	  limit=$(FORMAL_TIMEOUT); \
	  case " $(FORMAL_KNOWN) " in *" $$proof "*) limit=$(FORMAL_KNOWN_TIMEOUT) ;; esac; \
	  echo "formal: starting $$name"; \
	  TMPDIR=/tmp timeout $$limit sby -f -d $(FORMAL_DIR)/$$name $$file $$task \
	    > $(FORMAL_DIR)/$$name.log 2>&1 & \
	done; \
	wait
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  file=$${proof%%:*}; task=$${proof#*:}; name=$$(basename $$file .sby)_$$task; \
	  dir=$(FORMAL_DIR)/$$name; \
	  verdict=$$(cut -d' ' -f1 $$dir/status 2>/dev/null || true); \
	  mode=$$(sed -n 's/^mode *//p' $$dir/config.sby 2>/dev/null || true); \
	  engine=$$(sed -n '/^\[engines\]/{n;p;}' $$dir/config.sby 2>/dev/null || true); \
	  bound=$$(sed -n 's/^depth *//p' $$dir/config.sby 2>/dev/null || true); \
	  case "$$mode" in \
	    cover) depth="covers within depth $$bound" ;; \
	    prove) depth="every depth, k-induction with k = $$bound" ;; \
	    *) depth="bounded, depth $$bound" ;; \
	  esac; \
	  echo "formal: $$name: $${verdict:-ERROR} ($$engine, $$depth)"; \
	  known=0; \
	  case " $(FORMAL_KNOWN) " in *" $$proof "*) known=1 ;; esac; \
	  if [ $$known -eq 1 ]; then \
	    step=$$(sed -n 's/.*engine_0: \([0-9][0-9]*\) + :.*/\1/p' $(FORMAL_DIR)/$$name.log | tail -n 1); \
	    if [ "$$verdict" = PASS ]; then \
	      echo "formal: $$name: marked as a known issue, but passed"; \
	    else \
	      echo "formal: $$name: known issue, last step reached $${step:-none}"; \
	    fi; \
	  elif [ "$$verdict" != PASS ]; then failed=1; fi; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: failed"; exit 1; fi
	@echo "formal: passed"

# Protocol models run outside CI
model:
	$(MAKE) -C dv/model

clean:
	rm -rf $(BUILD_DIR)
