BLOCK ?= hhb_out

PNR_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(abspath $(PNR_DIR)/../..)
BLOCK_TABLES := $(PNR_DIR)/blocks.txt $(PNR_DIR)/check_blocks.txt
block_row = $(shell awk -v block=$(1) '$$1 == block' $(BLOCK_TABLES))
BLOCK_ROW := $(call block_row,$(BLOCK))
ifeq ($(words $(BLOCK_ROW)),0)
  $(error block $(BLOCK) is not listed in $(BLOCK_TABLES))
endif

export DESIGN_NAME = $(word 2,$(BLOCK_ROW))
export DESIGN_NICKNAME = $(BLOCK)
export PLATFORM = ihp-sg13g2
export PNR_BLOCK = $(BLOCK)
comma := ,
export PNR_CHIP_PORTS = $(subst $(comma), ,$(filter-out -,$(word 6,$(BLOCK_ROW))))

# sources and hub build
export VERILOG_FILES := $(addprefix $(REPO_DIR)/,$(filter-out +%,$(shell cat $(REPO_DIR)/rtl/hhb_hub.f)))
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl $(REPO_DIR)/rtl/gen
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# the flow's mapping buffers every net for an assumed load, which doubles the
# cell count of the large blocks; floorplanning removes those buffers and the
# placement-aware repairs buffer again
export REMOVE_ABC_BUFFERS = 1
# constant tables (the sine tables of hhb_trk_pll, 7,680 bits each) are read-only
# memories that synthesis turns into logic; writable stores over 4,096 bits are
# refused by make synth
export SYNTH_MEMORY_MAX_BITS = 8192
export SDC_FILE = $(PNR_DIR)/block.sdc

# die, with the core 20 um inside for the power ring
DIE_WIDTH := $(word 3,$(BLOCK_ROW))
DIE_HEIGHT := $(word 4,$(BLOCK_ROW))
export DIE_AREA = 0 0 $(DIE_WIDTH) $(DIE_HEIGHT)
export CORE_AREA := 20 20 $(shell echo $$(($(DIE_WIDTH) - 20))) $(shell echo $$(($(DIE_HEIGHT) - 20)))

# macros
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
export PNR_MACROS = $(subst $(comma), ,$(filter-out -,$(word 5,$(BLOCK_ROW))))
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export MACRO_PLACE_HALO = 20 20
export MACRO_PLACEMENT_TCL = $(PNR_DIR)/macros.tcl
export PNR_MACRO_PLACEMENT = $(word 7,$(BLOCK_ROW))
# improve_placement stops with bad_optional_access on turned fixed macros,
# whose outline it takes before the turn, so blocks with turned macros skip it
ifeq ($(PNR_MACRO_PLACEMENT),bands)
  export ENABLE_DPO = 0
endif

# hardened children, from the abstracts of their own runs in PNR_RUNS
CHILDREN := $(shell awk -v block=$(BLOCK) '$$1 == block {$$1 = ""; print}' $(PNR_DIR)/children.txt)
PARENTS := $(shell awk -v block=$(BLOCK) '{for (i = 2; i <= NF; i++) if ($$i == block) print $$1}' $(PNR_DIR)/children.txt)
ifneq ($(CHILDREN),)
  ifneq ($(PARENTS),)
    $(error block $(BLOCK) has children and is itself a child of $(PARENTS), which the power grid does not support)
  endif
  ifeq ($(PNR_RUNS),)
    $(error PNR_RUNS is not set, so the runs of the children $(CHILDREN) cannot be found)
  endif
endif
child_module = $(word 2,$(call block_row,$(1)))
child_results = $(PNR_RUNS)/$(1)/results/$(PLATFORM)/$(1)/base
child_views = $(addprefix $(call child_results,$(1))/,$(addprefix $(call child_module,$(1)),.lef _slow.lib _fast.lib) 6_final.gds)
$(foreach child,$(CHILDREN),$(if $(call child_module,$(child)),,$(error child $(child) of $(BLOCK) is not listed in $(BLOCK_TABLES))))
$(foreach child,$(CHILDREN),$(if $(wildcard $(PNR_RUNS)/$(child)),,$(error child $(child) of $(BLOCK) has no run in $(PNR_RUNS))))
$(foreach view,$(foreach child,$(CHILDREN),$(call child_views,$(child))),$(if $(wildcard $(view)),,$(error child view $(view) is missing, run make pnr BLOCK=<child> first)))

# simple variables only, because make 4.4 expands every exported variable
# for each $(shell) call, and a shell call inside one of them recurses
CHILD_MODULES := $(foreach child,$(CHILDREN),$(call child_module,$(child)))
CHILD_LEFS := $(foreach child,$(CHILDREN),$(call child_results,$(child))/$(call child_module,$(child)).lef)
CHILD_GDS := $(foreach child,$(CHILDREN),$(call child_results,$(child))/6_final.gds)
CHILD_SLOW_LIBS := $(foreach child,$(CHILDREN),$(call child_results,$(child))/$(call child_module,$(child))_slow.lib)
CHILD_FAST_LIBS := $(foreach child,$(CHILDREN),$(call child_results,$(child))/$(call child_module,$(child))_fast.lib)
export PNR_CHILD_MODULES := $(CHILD_MODULES)
export PNR_IS_CHILD := $(if $(PARENTS),1,0)
export SYNTH_BLACKBOXES := $(CHILD_MODULES)
# a parent's instance of a child sets the child's parameters, which the black
# box from the child's model does not have, so slang drops the overrides. The
# child was laid out with its defaults, and the child's netlist run fails on an
# instance whose parameters differ from them.
ifneq ($(CHILDREN),)
  export SYNTH_SLANG_ARGS = -Wno-undefined-param-override
endif
# the liberty model is the black box, because slang gives the instance of a
# black box from source the module's local parameters, which the model lacks
CHILD_SOURCES := $(foreach module,$(CHILD_MODULES),$(REPO_DIR)/rtl/$(module).v)
$(foreach source,$(CHILD_SOURCES),$(if $(filter $(source),$(VERILOG_FILES)),,$(error child source $(source) is not in the hub's file list)))
export VERILOG_FILES := $(filter-out $(CHILD_SOURCES),$(VERILOG_FILES))
export ADDITIONAL_LEFS += $(CHILD_LEFS)
export ADDITIONAL_GDS += $(CHILD_GDS)
export ADDITIONAL_SLOW_LIBS += $(CHILD_SLOW_LIBS)
export ADDITIONAL_FAST_LIBS += $(CHILD_FAST_LIBS)
# the abstract has no typical model, and synthesis reads this one only for the
# pins and area of the black box
export ADDITIONAL_TYP_LIBS += $(CHILD_SLOW_LIBS)

export PDN_TCL = $(PNR_DIR)/pdn.tcl
# metal fill of the project, which must override the platform's setting. A
# child's fill leaves out TopMetal2, where its parent's stripes cross it.
ifneq ($(PARENTS),)
  override export FILL_CONFIG = $(PNR_DIR)/fill_child.json
else
  override export FILL_CONFIG = $(PNR_DIR)/fill.json
endif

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
