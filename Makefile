# Chippewa-HBMC build and check targets
include tools/tools.mk

BUILD ?= build
TESTS ?=

.PHONY: test lint elab header-table

# Design under lint and elaboration, and the shipped builds as
# channels,SID bits,queue depth
RTL_LIST ?= rtl/chw_hbmc.f
TOP ?= chw_hbmc
LINT_WAIVERS ?= rtl/lint_waivers.vlt
SHIPPED_BUILDS ?= 4,2,64 1,0,32

test: header-table
	tools/run_tests.sh "$(wildcard dv/lists/*.list)" $(BUILD)/test $(SIM_JOBS) "$(TESTS)"

lint:
	scripts/lint.sh $(RTL_LIST) $(TOP) $(LINT_WAIVERS) $(BUILD)/lint $(SHIPPED_BUILDS)

elab:
	tools/elab.sh $(RTL_LIST) $(TOP) $(BUILD)/elab $(SHIPPED_BUILDS)

# Register table of each build, printed from the C register header
CSR_TABLE := $(BUILD)/csr/csr_table

header-table: $(BUILD)/csr/regs_large.txt $(BUILD)/csr/regs_small.txt

$(CSR_TABLE): dv/unit/csr/csr_table.c sw/chw_hbmc_regs.h
	mkdir -p $(@D)
	$(CC) -std=c99 -Wall -Wextra -Werror -O1 -o $@ $<

$(BUILD)/csr/regs_large.txt: $(CSR_TABLE)
	$(CSR_TABLE) 4 2 64 $@

$(BUILD)/csr/regs_small.txt: $(CSR_TABLE)
	$(CSR_TABLE) 1 0 32 $@

# Ordering models, outside CI
MODEL_DIR := $(BUILD)/model
MODELS := ordering_messages ordering_pipeline grant_pipeline

.PHONY: model mutants

model: $(addprefix $(MODEL_DIR)/,$(MODELS))
	@for model in $(MODELS); do \
	  timeout 300 $(MODEL_DIR)/$$model >$(MODEL_DIR)/$$model.log 2>&1; \
	  if grep -q 'No error found' $(MODEL_DIR)/$$model.log; then \
	    echo "model $$model: $$(grep 'states,' $(MODEL_DIR)/$$model.log)"; \
	  else \
	    echo "model $$model: FAILED (log $(MODEL_DIR)/$$model.log)"; exit 1; \
	  fi; \
	done

$(MODEL_DIR)/%: dv/murphi/%.m
	mkdir -p $(@D)
	rumur --deadlock-detection stuck --output $@.c $<
	$(CC) -std=c11 -O2 -mcx16 -o $@ $@.c -lpthread

# One-line faults of the units whose own tests pass
mutants: header-table
	tools/run_mutants.sh $(BUILD)/mutants $(SIM_JOBS)

# Synthesis of each shipped build at the slow corner, and of single units
comma := ,
synth_params = -G NUM_CHANNELS=$(word 1,$(subst $(comma), ,$(1))) -G SID_BITS=$(word 2,$(subst $(comma), ,$(1))) -G QUEUE_DEPTH=$(word 3,$(subst $(comma), ,$(1)))
SYNTH_UNIT_LISTS := rtl/pkg/files.f rtl/lib/files.f

.PHONY: synth synth-units

synth:
	$(foreach build,$(SHIPPED_BUILDS),tools/synth.sh $(call synth_params,$(build)) $(TOP) $(BUILD)/synth/$(TOP)_$(subst $(comma),_,$(build)) $(RTL_LIST) &&) true

synth-units:
	tools/synth.sh -G QUEUE_DEPTH=64 -G SID_BITS=2 chw_axi_port $(BUILD)/synth/chw_axi_port $(SYNTH_UNIT_LISTS) rtl/axi/files.f
	tools/synth.sh -G SID_BITS=2 chw_rdp $(BUILD)/synth/chw_rdp $(SYNTH_UNIT_LISTS) rtl/lib/files_rs.f rtl/dp/files.f
	tools/synth.sh chw_wdp $(BUILD)/synth/chw_wdp $(SYNTH_UNIT_LISTS) rtl/lib/files_rs.f rtl/dp/files.f
	tools/synth.sh -G SID_BITS=2 chw_refresh $(BUILD)/synth/chw_refresh $(SYNTH_UNIT_LISTS) rtl/refresh/files.f
	tools/synth.sh -G NUM_CHANNELS=4 -G SID_BITS=2 -G QUEUE_DEPTH=64 chw_csr $(BUILD)/synth/chw_csr $(SYNTH_UNIT_LISTS) rtl/cfg/files_csr.f
	tools/synth.sh -G NUM_CHANNELS=4 chw_recfg $(BUILD)/synth/chw_recfg $(SYNTH_UNIT_LISTS) rtl/cfg/files_recfg.f
	tools/synth.sh -G SID_BITS=2 chw_train $(BUILD)/synth/chw_train $(SYNTH_UNIT_LISTS) rtl/lib/files_rs.f rtl/dp/files.f rtl/train/files.f
	tools/synth.sh -G QUEUE_DEPTH=64 -G SID_BITS=2 chw_txq $(BUILD)/synth/chw_txq $(SYNTH_UNIT_LISTS) rtl/lib/files_age.f rtl/txq/files.f
	tools/synth.sh -G SID_BITS=2 chw_slot_pack $(BUILD)/synth/chw_slot_pack $(SYNTH_UNIT_LISTS) rtl/cmd/files.f

# SymbiYosys proofs at small sizes
FORMAL_JOBS ?= 4

.PHONY: formal
formal:
	scripts/formal.sh $(BUILD)/formal $(FORMAL_JOBS)

# Line and branch coverage of rtl/ under Verilator over the coverage list
# (dv/coverage/tests.txt), and the cover points of the last make test
COVERAGE_JOBS ?= $(SIM_JOBS)

.PHONY: coverage
coverage: header-table
	scripts/coverage.sh $(BUILD)/coverage $(COVERAGE_JOBS) "$(TESTS)" $(BUILD)/test

# Layout of the units of the small build, each at the small build's
# parameters and again at the large build's where those differ, with the
# equivalence check of each routed netlist; then the gate-level tests of the
# whole small build. Outside CI.
PNR_UNITS ?= chw_refresh chw_recfg chw_csr chw_pwr chw_wdp chw_rdp chw_slot_pack chw_train chw_txq chw_axi_port
SMALL_BUILD := 1,0,32
LARGE_BUILD := 4,2,64

pnr_lists_chw_refresh := rtl/refresh/files.f
pnr_lists_chw_recfg := rtl/cfg/files_recfg.f
pnr_lists_chw_csr := rtl/cfg/files_csr.f
pnr_lists_chw_pwr := rtl/pwr/files.f
pnr_lists_chw_wdp := rtl/lib/files_rs.f rtl/dp/files.f
pnr_lists_chw_rdp := rtl/lib/files_rs.f rtl/dp/files.f
pnr_lists_chw_slot_pack := rtl/cmd/files.f
pnr_lists_chw_train := rtl/lib/files_rs.f rtl/dp/files.f rtl/train/files.f
pnr_lists_chw_txq := rtl/lib/files_age.f rtl/txq/files.f
pnr_lists_chw_axi_port := rtl/axi/files.f

pnr_params_chw_refresh := -G SID_BITS=0
pnr_params_chw_recfg := -G NUM_CHANNELS=1
pnr_params_chw_csr := $(call synth_params,$(SMALL_BUILD))
pnr_params_chw_rdp := -G SID_BITS=0
pnr_params_chw_slot_pack := -G SID_BITS=0
pnr_params_chw_train := -G SID_BITS=0
pnr_params_chw_txq := -G QUEUE_DEPTH=32 -G SID_BITS=0
pnr_params_chw_axi_port := -G QUEUE_DEPTH=32 -G SID_BITS=0

# The same units at the large build's parameters, where these differ from
# the small build's (chw_pwr and chw_wdp take none of them)
PNR_LARGE_UNITS ?= chw_txq chw_slot_pack chw_refresh chw_axi_port chw_rdp chw_train chw_csr chw_recfg

pnr_large_params_chw_refresh := -G SID_BITS=2
pnr_large_params_chw_recfg := -G NUM_CHANNELS=4
pnr_large_params_chw_csr := $(call synth_params,$(LARGE_BUILD))
pnr_large_params_chw_rdp := -G SID_BITS=2
pnr_large_params_chw_slot_pack := -G SID_BITS=2
pnr_large_params_chw_train := -G SID_BITS=2
pnr_large_params_chw_txq := -G QUEUE_DEPTH=64 -G SID_BITS=2
pnr_large_params_chw_axi_port := -G QUEUE_DEPTH=64 -G SID_BITS=2

# chw_csr has 5,478 ports at four channels, more than the edge of a core at
# the common utilization can take, so its die is drawn at 20%
pnr_large_settings_chw_csr := CORE_UTILIZATION=20

# The equivalence check of chw_slot_pack at two SID bits can need about an
# hour on four threads: synthesis removes about 6,800 of its register bits as
# constants or twins, and the checker takes long to relate the rest
pnr_large_equiv_chw_slot_pack := EQUIV_BUDGET_S=5400 EQUIV_THREADS=4

pnr_unit_args = $(pnr_params_$(1)) $(1) $(BUILD)/pnr/$(1) $(SYNTH_UNIT_LISTS) $(pnr_lists_$(1))
pnr_large_args = $(pnr_large_params_$(1)) $(1) $(BUILD)/pnr/$(1)_large $(SYNTH_UNIT_LISTS) $(pnr_lists_$(1))

.PHONY: pnr pnr-units pnr-large pnr-small-build gatelevel

pnr: pnr-units pnr-large gatelevel

pnr-units:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	scripts/layout_report.py $(addprefix $(BUILD)/pnr/,$(PNR_UNITS)) || status=1; \
	exit $$status

pnr-large:
	@status=0; \
	for unit in $(PNR_LARGE_UNITS); do \
	  $(MAKE) --no-print-directory pnr-large-$$unit || status=1; \
	done; \
	scripts/layout_report.py $(addsuffix _large,$(addprefix $(BUILD)/pnr/,$(PNR_LARGE_UNITS))) || status=1; \
	exit $$status

pnr-large-%:
	$(pnr_large_settings_$*) tools/pnr.sh $(call pnr_large_args,$*)
	$(pnr_large_equiv_$*) tools/equiv.sh $(call pnr_large_args,$*)
	scripts/layout_report.py $(BUILD)/pnr/$*_large

pnr-%:
	tools/pnr.sh $(call pnr_unit_args,$*)
	tools/equiv.sh $(call pnr_unit_args,$*)
	scripts/layout_report.py $(BUILD)/pnr/$*

equiv-large-%:
	$(pnr_large_equiv_$*) tools/equiv.sh $(call pnr_large_args,$*)

equiv-%:
	tools/equiv.sh $(call pnr_unit_args,$*)

# The whole small build in one layout, so that the crossings between units
# are timed together. At 460,000 cells the first try spent 16 of its 38
# minutes in timing-driven global placement, so this run places for wire
# length and routability only and leaves the timing to the repairs after
# placement and the clock tree. The stage reports, the last-gasp repair and
# the repair after global routing each time the whole design again, and are
# skipped as well. The sign-off report at the end is taken in full.
pnr_small_build_settings := GPL_TIMING_DRIVEN=0 SKIP_REPORT_METRICS=1 SKIP_LAST_GASP=1 SKIP_INCREMENTAL_REPAIR=1

# In the whole small build the reset synchronizer's register drives every
# clear, and the checker pairs a register that drives clears only with its
# glitch check off. Its hints hold every stage of synthesis, and at this size
# those do not fit in memory together, so the check keeps three of them.
pnr_small_build_equiv := EQUIV_GLITCH_CHECK=off EQUIV_STAGES=few EQUIV_MEMORY_GB=6 EQUIV_BUDGET_S=3600

pnr-small-build:
	$(pnr_small_build_settings) tools/pnr.sh $(call synth_params,$(SMALL_BUILD)) $(TOP) $(BUILD)/pnr/$(TOP)_small $(RTL_LIST)
	$(pnr_small_build_equiv) tools/equiv.sh $(call synth_params,$(SMALL_BUILD)) $(TOP) $(BUILD)/pnr/$(TOP)_small $(RTL_LIST)
	scripts/layout_report.py $(BUILD)/pnr/$(TOP)_small

# One top-level test of the synthesized small build, and its reset from X
GATELEVEL_TEST ?= random

gatelevel: header-table
	tools/gatelevel.sh $(call synth_params,$(SMALL_BUILD)) $(BUILD)/gatelevel $(GATELEVEL_TEST)
