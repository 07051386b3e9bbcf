# Synthesis at the ASAP7 slow corner, with the RAM wrappers mapped to macros.
#   make synth                  whole hub, full size
#   make synth-unit UNIT=eqm    one unit (ptl_eqm), from the file list that names it
# Results land in $(SYNTH_DIR)/<name>: netlist, results.txt, paths.txt, clocks.txt,
# ends.txt, estimate.txt, cells.txt and the run log.

SYNTH_DIR    ?= $(BUILD)/synth
SYNTH_SDC    ?= syn/ptl_hub.sdc
SYNTH_TCL    := tools/synth.tcl
SYNTH_PARAMS ?=
UNIT_LISTS   := $(wildcard rtl/core/*.f rtl/port/*.f)

# Units kept as modules in the hub netlist, for the figures per unit
SYNTH_UNITS ?= ptl_link ptl_xgmac ptl_host ptl_port_xing ptl_port_events ptl_ingress \
               ptl_parser ptl_fdb ptl_psfp ptl_frer ptl_frer_count ptl_admit ptl_bufmgr \
               ptl_eqm ptl_credit ptl_sched ptl_egress ptl_count_sampler ptl_stats ptl_irq \
               ptl_regs ptl_timebase ptl_rst_sync
# keep: each place of a unit is built where it stands. keep_ports: each unit is
# built once for each set of parameters, as the netlist simulation of the
# whole hub uses it.
SYNTH_KEEP   ?= keep

.PHONY: synth synth-unit

synth: tool-check
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME must name the OpenROAD flow"; exit 1; }
	mkdir -p $(SYNTH_DIR)/$(TOP)
	$(SYNTH) $(SYNTH_TCL) $(TOP) $(RTL_F) $(SYNTH_SDC) $(SYNTH_DIR)/$(TOP) $(SYNTH_PARAMS) \
	  $(foreach unit,$(SYNTH_UNITS),-$(SYNTH_KEEP) $(unit)) \
	  > $(SYNTH_DIR)/$(TOP)/synth.log 2>&1 || { tail -40 $(SYNTH_DIR)/$(TOP)/synth.log; exit 1; }
	@grep -E "FLOW-04[0-2]" $(SYNTH_DIR)/$(TOP)/synth.log
	@cat $(SYNTH_DIR)/$(TOP)/results.txt

synth-unit: tool-check
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT=name, such as UNIT=eqm"; exit 1; }
	@test -n "$$FLOW_HOME" || { echo "synth-unit: FLOW_HOME must name the OpenROAD flow"; exit 1; }
	@list=$$(grep -lx "ptl_$(UNIT).sv" $(UNIT_LISTS) | head -1); \
	  test -n "$$list" || { echo "synth-unit: no file list names ptl_$(UNIT).sv"; exit 1; }; \
	  mkdir -p $(SYNTH_DIR)/$(UNIT); \
	  printf -- '-F %s\n-F %s\n' $(CURDIR)/rtl/common/common.f $(CURDIR)/$$list \
	    > $(SYNTH_DIR)/$(UNIT)/files.f
	$(SYNTH) $(SYNTH_TCL) ptl_$(UNIT) $(SYNTH_DIR)/$(UNIT)/files.f $(SYNTH_SDC) \
	  $(SYNTH_DIR)/$(UNIT) $(SYNTH_PARAMS) \
	  > $(SYNTH_DIR)/$(UNIT)/synth.log 2>&1 || { tail -40 $(SYNTH_DIR)/$(UNIT)/synth.log; exit 1; }
	@grep -E "FLOW-04[0-2]" $(SYNTH_DIR)/$(UNIT)/synth.log
	@cat $(SYNTH_DIR)/$(UNIT)/results.txt
