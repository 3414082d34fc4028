BUILD_DIR ?= build
PYTHON ?= python3
HUB_F := rtl/hhb_hub.f
SOFT_F := rtl/hhb_soft.f
MODELS := $(sort $(wildcard dv/models/*.v))
VERILATOR_LINT := verilator --lint-only -Wall --top-module hhb_top -Irtl

.PHONY: all lint elab test measure fer formal mutants synth clean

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
	$(PYTHON) dv/tests/check_frontend_response.py
	$(PYTHON) dv/tests/unit_front.py --build-dir $(BUILD_DIR)/front
	$(PYTHON) dv/tests/run.py --build-dir $(BUILD_DIR)/test

# hub build on the slow corner at 80 MHz, outside the per-landing CI
synth:
	mkdir -p $(BUILD_DIR)/synth
	yosys -c syn/synth.tcl -- 1 $(HUB_F) $(BUILD_DIR)/synth > $(BUILD_DIR)/synth/yosys.log 2>&1 \
	  || { grep -m 5 ERROR $(BUILD_DIR)/synth/yosys.log; echo "synth: yosys failed, see $(BUILD_DIR)/synth/yosys.log"; exit 1; }
	SYNTH_DIR=$(BUILD_DIR)/synth openroad -no_splash -exit syn/sta.tcl > $(BUILD_DIR)/synth/sta.log 2>&1 \
	  || { tail -5 $(BUILD_DIR)/synth/sta.log; echo "synth: timing failed, see $(BUILD_DIR)/synth/sta.log"; exit 1; }
	$(PYTHON) syn/summary.py $(BUILD_DIR)/synth

measure:
	$(PYTHON) dv/tests/unit_front.py --measure control --bnts 0.005 --bursts 4 --amplitude 32
	$(PYTHON) dv/tests/unit_front.py --measure control --bnts 0.005 --bursts 4 --amplitude 600

fer:
	$(PYTHON) dv/tests/fer.py --build-dir $(BUILD_DIR)/fer

clean:
	rm -rf $(BUILD_DIR)

FORMAL_JOBS := hhb_queue hhb_dil_addr hhb_ldpc:prove hhb_ldpc:cover

formal:
	mkdir -p $(BUILD_DIR)/formal
	cd dv/formal && for job in $(FORMAL_JOBS); do \
	  name=$${job%%:*}; task=$$(echo $$job | sed -n 's/.*://p'); dir=$$(echo $$job | tr ':' '_'); \
	  sby -f -d ../../$(BUILD_DIR)/formal/$$dir $$name.sby $$task > ../../$(BUILD_DIR)/formal/$$dir.log 2>&1; \
	  grep -E "DONE \(PASS" ../../$(BUILD_DIR)/formal/$$dir.log > /dev/null \
	    || { echo "formal: $$job did not pass, see $(BUILD_DIR)/formal/$$dir.log"; exit 1; }; \
	  echo "formal: $$job passed"; \
	done

# units whose own tests pass, so their rows of the mutant table run
MUTANT_UNITS ?= ldpc

mutants:
	$(PYTHON) dv/mutants/run.py --units $(MUTANT_UNITS) --build-dir $(BUILD_DIR)/mutants
