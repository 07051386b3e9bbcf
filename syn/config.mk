# OpenROAD flow on ASAP7 for the hub or one of its units.
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk PTL_BLOCK=ptl_bufmgr PTL_REDUCED=1

PTL_ROOT    := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
PTL_BLOCK   ?= ptl_hub
PTL_REDUCED ?= 0

# Reduced sizes and top modules of the blocks
include $(PTL_ROOT)/syn/blocks.mk

export PLATFORM        = asap7
export DESIGN_NAME     = $(or $(PTL_TOP_$(PTL_BLOCK)),$(PTL_BLOCK))
export DESIGN_NICKNAME = $(PTL_BLOCK)$(if $(filter 1,$(PTL_REDUCED)),_reduced)

# Sources, packages first
PTL_PACKAGES = $(PTL_ROOT)/rtl/common/ptl_pkg.sv \
               $(PTL_ROOT)/rtl/core/ptl_bufmgr_pkg.sv \
               $(PTL_ROOT)/rtl/core/ptl_fdb_pkg.sv
export VERILOG_FILES = $(PTL_PACKAGES) \
    $(filter-out $(PTL_PACKAGES),$(sort $(wildcard $(PTL_ROOT)/rtl/common/*.sv \
        $(PTL_ROOT)/rtl/core/*.sv $(PTL_ROOT)/rtl/port/*.sv)) $(PTL_ROOT)/rtl/ptl_hub.sv)
export VERILOG_DEFINES = -D PTL_PDK_MACROS
export SDC_FILE        = $(PTL_ROOT)/syn/ptl_hub.sdc

# RAM macros the wrappers can choose
PTL_RAM_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_256x34 \
                 fakeram7_256x32 fakeram7_128x64 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21
PTL_RF_MACROS  = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

# The fakeregfile abstracts leave a 0.1 um strip of M4 open inside the pin
# edge. The router drops pin wires there, and they clash with the macro's M4
# power rails (3,372 violations on a block with 24 of them), so we use copies
# whose M4 obstruction covers the whole macro, as that of the fakeram7 macros
# does. The copies are written at run time under WORK_HOME.
PTL_PLATFORM := $(abspath $(dir $(firstword $(MAKEFILE_LIST))))/platforms/asap7
PTL_LEF_DIR  := $(abspath $(or $(WORK_HOME),.))/objects/asap7/$(DESIGN_NICKNAME)/lef
PTL_LEF_FIX   = awk '/^ *SIZE /{size=$$2} /^ *OBS/{obs=1} obs && /LAYER M4/{m4=1; print; next} \
                m4 && /RECT/{$$2=0; $$4=size; print "    " $$0; m4=0; next} {print}'
$(shell mkdir -p $(PTL_LEF_DIR))
$(foreach macro,$(PTL_RF_MACROS),\
  $(shell $(PTL_LEF_FIX) $(PTL_PLATFORM)/lef/$(macro).lef > $(PTL_LEF_DIR)/$(macro).lef))

export ADDITIONAL_LEFS = $(foreach macro,$(PTL_RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef) \
                         $(foreach macro,$(PTL_RF_MACROS),$(PTL_LEF_DIR)/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PTL_RAM_MACROS) $(PTL_RF_MACROS),\
                           $(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Slow corner for setup, fast corner for hold. The macro libraries have one
# corner only, so both corners take them.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and macros
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.50
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Sign-off figures for syn/check_layout.py
export POST_FINAL_REPORT_TCL = $(PTL_ROOT)/syn/signoff.tcl

# A block proved in parts keeps them as modules through the layout, so that
# each part of the routed netlist can be proved against its own RTL. Its
# floorplan keeps the logic behind part pins that nothing reads.
ifneq ($(PTL_SPLIT_$(PTL_BLOCK)),)
export OPENROAD_HIERARCHICAL = 1
export PRE_FLOORPLAN_TCL     = $(PTL_ROOT)/syn/keep_part_logic.tcl
endif

# Pins and reduced sizes for layout runs
ifneq ($(PTL_PINS_$(PTL_BLOCK)),)
export PLACE_PINS_ARGS = $(PTL_PINS_$(PTL_BLOCK))
endif
ifeq ($(PTL_REDUCED),1)
export VERILOG_TOP_PARAMS = $(subst =, ,$(PTL_SIZE_$(PTL_BLOCK)))
endif
