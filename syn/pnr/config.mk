BLOCK ?= hhb_out

PNR_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(abspath $(PNR_DIR)/../..)
BLOCK_ROW := $(shell awk -v block=$(BLOCK) '$$1 == block' $(PNR_DIR)/blocks.txt)
ifeq ($(words $(BLOCK_ROW)),0)
  $(error block $(BLOCK) is not listed in $(PNR_DIR)/blocks.txt)
endif

export DESIGN_NAME = $(word 2,$(BLOCK_ROW))
export DESIGN_NICKNAME = $(BLOCK)
export PLATFORM = ihp-sg13g2
export PNR_BLOCK = $(BLOCK)
comma := ,
export PNR_CHIP_PORTS = $(subst $(comma), ,$(filter-out -,$(word 6,$(BLOCK_ROW))))

# sources and hub build
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(filter-out +%,$(shell cat $(REPO_DIR)/rtl/hhb_hub.f)))
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl $(REPO_DIR)/rtl/gen
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# constant tables (the sine tables of hhb_trk_pll, 7,680 bits each) are read-only
# memories that synthesis turns into logic; writable stores over 4,096 bits are
# refused by make synth
export SYNTH_MEMORY_MAX_BITS = 8192
export SDC_FILE = $(PNR_DIR)/block.sdc

# die, with the core 20 um inside for the power ring
DIE_WIDTH := $(word 3,$(BLOCK_ROW))
DIE_HEIGHT := $(word 4,$(BLOCK_ROW))
export DIE_AREA = 0 0 $(DIE_WIDTH) $(DIE_HEIGHT)
export CORE_AREA = 20 20 $(shell echo $$(($(DIE_WIDTH) - 20))) $(shell echo $$(($(DIE_HEIGHT) - 20)))

# macros
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
export PNR_MACROS = $(subst $(comma), ,$(filter-out -,$(word 5,$(BLOCK_ROW))))
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(PNR_DIR)/pdn.tcl

# pins
export IO_CONSTRAINTS = $(PNR_DIR)/io.tcl

# corners and repair
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100
export PLACE_DENSITY = 0.60
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/corners.tcl

# fill cells only, because the decap cells break rule M1.b
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1
