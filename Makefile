BUILD_DIR ?= build
PYTHON ?= python3
JOBS ?= $(shell nproc)
HUB_F := rtl/hhb_hub.f
SOFT_F := rtl/hhb_soft.f
MODELS := $(sort $(wildcard dv/models/*.v))
VERILATOR_LINT := verilator --lint-only -Wall --top-module hhb_top -Irtl

.PHONY: all lint elab test measure fer formal mutants coverage regress synth ports pnr gls clean

all: lint elab test

lint:
	$(VERILATOR_LINT) -GBUILD=1 -f $(HUB_F) $(MODELS)
	$(VERILATOR_LINT) -GBUILD=0 -f $(SOFT_F) $(MODELS)
	slang --top hhb_top -GBUILD=1 -f $(HUB_F) $(MODELS)
	slang --top hhb_top -GBUILD=0 -f $(SOFT_F) $(MODELS)

elab:
	mkdir -p $(BUILD_DIR)/elab
	yosys -q -c syn/elab.tcl -- 1 $(HUB_F) $(BUILD_DIR)/elab > $(BUILD_DIR)/elab/hub.log
	yosys -q -c syn/elab.tcl -- 0 $(SOFT_F) $(BUILD_DIR)/elab > $(BUILD_DIR)/elab/soft.log
	@echo "elab: hub and soft builds clean"

test:
	$(PYTHON) dv/tests/check_tables.py
	$(PYTHON) dv/tests/check_regs.py
	$(PYTHON) dv/tests/check_stores.py
	$(PYTHON) dv/tests/check_frontend_response.py
	$(PYTHON) dv/tests/check_ldpc_ref.py
	$(PYTHON) syn/pnr/figures_test.py
	$(PYTHON) dv/tests/unit_front.py --build-dir $(BUILD_DIR)/front
	$(PYTHON) dv/tests/unit_dil.py --build-dir $(BUILD_DIR)/dil
	$(PYTHON) dv/tests/run.py --jobs $(JOBS) --build-dir $(BUILD_DIR)/test
	$(PYTHON) dv/tests/measure_timing.py --add 0.02 0.5 --build-dir $(BUILD_DIR)/front
	$(PYTHON) dv/tests/fer.py --decoder-only --bursts 200 --build-dir $(BUILD_DIR)/fer_short

# hub build on the slow corner at 80 MHz, outside the per-landing CI
# SYNTH_TOP=<unit> synthesizes one unit on its own into synth_<unit>
SYNTH_TOP ?= hhb_top
SYNTH_DIR := $(BUILD_DIR)/synth$(if $(filter-out hhb_top,$(SYNTH_TOP)),_$(SYNTH_TOP))

synth:
	mkdir -p $(SYNTH_DIR)
	yosys -c syn/synth.tcl -- 1 $(HUB_F) $(SYNTH_DIR) $(SYNTH_TOP) > $(SYNTH_DIR)/yosys.log 2>&1 \
	  || { grep -m 5 ERROR $(SYNTH_DIR)/yosys.log; echo "synth: yosys failed, see $(SYNTH_DIR)/yosys.log"; exit 1; }
	SYNTH_DIR=$(SYNTH_DIR) SYNTH_TOP=$(SYNTH_TOP) openroad -no_splash -exit syn/sta.tcl > $(SYNTH_DIR)/sta.log 2>&1 \
	  || { tail -5 $(SYNTH_DIR)/sta.log; echo "synth: timing failed, see $(SYNTH_DIR)/sta.log"; exit 1; }
	$(PYTHON) syn/summary.py $(SYNTH_DIR) $(SYNTH_TOP)

# every path without a register from an input port to an output port of the
# netlist that make synth SYNTH_TOP=<unit> has written
ports:
	SYNTH_DIR=$(SYNTH_DIR) SYNTH_TOP=$(SYNTH_TOP) openroad -no_splash -exit syn/ports.tcl > $(SYNTH_DIR)/ports.log 2>&1 \
	  || { tail -5 $(SYNTH_DIR)/ports.log; echo "ports: failed, see $(SYNTH_DIR)/ports.log"; exit 1; }
	grep -q '^paths [0-9]' $(SYNTH_DIR)/ports.txt || { echo "ports: no path count in $(SYNTH_DIR)/ports.txt"; exit 1; }
	grep '^ports:' $(SYNTH_DIR)/ports.log

# layout of the hardened blocks by the OpenROAD flow, with the abstract of each
# for its parent and the netlist of each in a testbench, outside the per-landing
# CI. BLOCK=<name> lays out one block, from its children's earlier runs; without
# BLOCK every block of blocks.txt is laid out, children before their parents,
# PNR_JOBS at a time, and every gate is checked before the target fails.
PNR_RUNS ?= $(abspath $(BUILD_DIR))/pnr
PNR_CORES ?= 4
PNR_JOBS ?= 2
PNR_BLOCKS := $(shell awk '$$1 !~ /^\#/ {print $$1}' syn/pnr/blocks.txt)
PNR_PARENTS := $(filter $(PNR_BLOCKS),$(shell awk '$$1 !~ /^\#/ {print $$1}' syn/pnr/children.txt))
pnr_children = $(shell awk -v block=$(1) '$$1 == block {$$1 = ""; print}' syn/pnr/children.txt)
PNR_CHILDREN := $(foreach parent,$(PNR_PARENTS),$(call pnr_children,$(parent)))
PNR_ORDER := $(PNR_CHILDREN) $(filter-out $(PNR_CHILDREN) $(PNR_PARENTS),$(PNR_BLOCKS)) $(PNR_PARENTS)

ifeq ($(origin BLOCK),undefined)
pnr:
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) PNR_ALL=1 PNR_RUNS=$(PNR_RUNS) \
	  $(addprefix pnr-gate-,$(PNR_ORDER)); status=$$?; \
	  $(PYTHON) syn/pnr/figures.py $(addprefix $(PNR_RUNS)/,$(PNR_ORDER)) || status=1; \
	  echo "pnr: runs in $(PNR_RUNS), GDS in <run>/results/ihp-sg13g2/<block>/base/6_final.gds"; \
	  exit $$status
else
pnr: pnr-gate-$(BLOCK)
endif

# a parent waits for its children only when every block is laid out
ifdef PNR_ALL
$(foreach parent,$(PNR_PARENTS),$(eval pnr-flow-$(parent): $(addprefix pnr-flow-,$(call pnr_children,$(parent)))))
endif

pnr-flow-%:
	mkdir -p $(PNR_RUNS)/$*
	cd $(PNR_RUNS)/$* && env -u MAKEFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) BLOCK=$* PNR_RUNS=$(abspath $(PNR_RUNS)) \
	  NUM_CORES=$(PNR_CORES) finish generate_abstract > flow.log 2>&1 \
	  || { tail -5 $(PNR_RUNS)/$*/flow.log; echo "pnr: flow of $* failed, see $(PNR_RUNS)/$*/flow.log"; exit 1; }

pnr-gate-%: pnr-flow-%
	$(PYTHON) syn/pnr/drc.py $(PNR_RUNS)/$* --cores $(PNR_CORES); drc=$$?; \
	  $(PYTHON) syn/pnr/figures.py $(PNR_RUNS)/$*; figures=$$?; \
	  $(PYTHON) syn/pnr/gls.py --block $* --run $(PNR_RUNS)/$* --build-dir $(abspath $(BUILD_DIR))/gls_$*; gls=$$?; \
	  exit $$((drc || figures || gls))

gls:
	$(PYTHON) syn/pnr/gls.py --block $(BLOCK) --run $(PNR_RUNS)/$(BLOCK) --build-dir $(BUILD_DIR)/gls_$(BLOCK)

measure:
	$(PYTHON) dv/tests/unit_front.py --measure control --bnts 0.01 --bursts 4 --amplitude 32
	$(PYTHON) dv/tests/unit_front.py --measure control --bnts 0.01 --bursts 4 --amplitude 600
	$(PYTHON) dv/tests/unit_front.py --measure control --evm-only --bursts 40 --rates 20 10 7 5 2.5 1.25 0.625 0.47 0.3125
	$(PYTHON) dv/tests/unit_front.py --measure control --evm-only --bursts 40 --codewords 1 --uw-length 64 \
	  --rates 20 10 7 5 2.5 1.25 0.625 0.47 0.3125
	$(PYTHON) dv/tests/unit_front.py --measure-acq timing --bursts 640 --build-dir $(BUILD_DIR)/measure_acq
	$(PYTHON) dv/tests/unit_front.py --measure-acq detection --esn0 3 --bursts 40 --build-dir $(BUILD_DIR)/measure_acq
	$(PYTHON) dv/tests/unit_front.py --measure-acq frequency --bursts 40 --build-dir $(BUILD_DIR)/measure_acq
	$(PYTHON) dv/tests/unit_front.py --measure-acq threshold --bursts 40 --build-dir $(BUILD_DIR)/measure_acq
	$(PYTHON) dv/tests/unit_front.py --measure-acq band --bursts 40 --build-dir $(BUILD_DIR)/measure_acq
	$(PYTHON) dv/tests/measure_timing.py --bnts 0.002 0.01 0.02 --damping 0.5 0.707 1.0 --evm-bursts 0 \
	  --jobs $(JOBS) --build-dir $(BUILD_DIR)/measure_grid
	$(PYTHON) dv/tests/measure_pll.py

fer:
	$(PYTHON) dv/tests/fer.py --build-dir $(BUILD_DIR)/fer
	$(PYTHON) dv/tests/fer.py --decoder-only --build-dir $(BUILD_DIR)/fer_decoder

coverage:
	$(PYTHON) dv/tests/coverage_report.py --build-dir $(BUILD_DIR) --out $(BUILD_DIR)/coverage

# every case in every build and simulator it lists, then coverage over those runs
# the bench builds of make test are shared, and Verilator skips those whose sources are unchanged
regress:
	$(PYTHON) dv/tests/check_tables.py
	$(PYTHON) dv/tests/check_regs.py
	$(PYTHON) dv/tests/check_stores.py
	$(PYTHON) dv/tests/check_frontend_response.py
	$(PYTHON) dv/tests/check_ldpc_ref.py --all
	$(PYTHON) syn/pnr/figures_test.py
	$(PYTHON) dv/tests/unit_front.py --all --build-dir $(BUILD_DIR)/front
	$(PYTHON) dv/tests/unit_dil.py --all --build-dir $(BUILD_DIR)/dil
	$(PYTHON) dv/tests/run.py --all --jobs $(JOBS) --build-dir $(BUILD_DIR)/test
	$(PYTHON) dv/tests/coverage_report.py --all --build-dir $(BUILD_DIR) --out $(BUILD_DIR)/coverage_regress

clean:
	rm -rf $(BUILD_DIR)

FORMAL_JOBS := hhb_queue hhb_dil_addr hhb_ldpc:prove hhb_ldpc:cover

FORMAL_DIR = $(abspath $(BUILD_DIR))/formal

formal:
	mkdir -p $(FORMAL_DIR)
	cd dv/formal && for job in $(FORMAL_JOBS); do \
	  name=$${job%%:*}; task=$$(echo $$job | sed -n 's/.*://p'); dir=$$(echo $$job | tr ':' '_'); \
	  sby -f -d $(FORMAL_DIR)/$$dir $$name.sby $$task > $(FORMAL_DIR)/$$dir.log 2>&1; \
	  grep -E "DONE \(PASS" $(FORMAL_DIR)/$$dir.log > /dev/null \
	    || { echo "formal: $$job did not pass, see $(FORMAL_DIR)/$$dir.log"; exit 1; }; \
	  echo "formal: $$job passed"; \
	done

# every row of the mutant table unless units are named
MUTANT_UNITS ?=
MUTANT_JOBS ?= $(JOBS)

mutants:
	$(PYTHON) dv/mutants/run.py --units "$(MUTANT_UNITS)" --jobs $(MUTANT_JOBS) --build-dir $(BUILD_DIR)/mutants
