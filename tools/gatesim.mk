# Gate-level run of one top-level test in Poppy with the ASAP7 cell models and
# no timing, started from X. A bound checker asserts that every control output
# is known after reset.
#   make gatesim                          hub_smoke on the hub netlist of make synth
#   make gatesim GATESIM_UNITS='fdb psfp' the RTL hub with the netlists of these
#                                         units, each synthesized alone at full size

GATESIM_DIR     ?= $(BUILD)/gatesim
GATESIM_NETLIST ?= $(SYNTH_DIR)/$(TOP)/$(TOP).v
GATESIM_UNITS   ?=
GATESIM_TEST    ?= smoke
GATESIM_SEED    ?= 1
# Extra simulator options, such as --threads 2 for the whole hub netlist
GATESIM_FLAGS   ?=
GATESIM_CELLS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
                   $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATESIM_UNIT_DIR = $(GATESIM_DIR)/units

.PHONY: gatesim

gatesim: tool-check
	@test -n "$$FLOW_HOME" || { echo "gatesim: FLOW_HOME must name the OpenROAD flow"; exit 1; }
	mkdir -p $(GATESIM_DIR)
ifeq ($(strip $(GATESIM_UNITS)),)
	@test -s $(GATESIM_NETLIST) || { echo "gatesim: no netlist $(GATESIM_NETLIST); run make synth"; exit 1; }
	{ echo $(CURDIR)/rtl/common/ptl_pkg.sv; echo $(abspath $(GATESIM_NETLIST)); } > $(GATESIM_DIR)/design.f
else
	for unit in $(GATESIM_UNITS); do \
	  test -s $(GATESIM_UNIT_DIR)/$$unit/ptl_$$unit.v || \
	  NUM_CORES=2 $(SYNTH) $(SYNTH_TCL) ptl_$$unit $(RTL_F) $(SYNTH_SDC) $(GATESIM_UNIT_DIR)/$$unit \
	    > $(GATESIM_UNIT_DIR)/$$unit.log 2>&1 || { tail -20 $(GATESIM_UNIT_DIR)/$$unit.log; exit 1; }; \
	done
	{ echo -F $(CURDIR)/rtl/common/common.f; \
	  grep -vE '^\s*-F' $(RTL_F) | grep -vE '/($(subst $(pnr_space),|,$(strip $(GATESIM_UNITS:%=ptl_%.sv))))$$' | \
	    sed 's#^#$(CURDIR)/rtl/#'; \
	  for unit in $(GATESIM_UNITS); do echo $(abspath $(GATESIM_UNIT_DIR))/$$unit/ptl_$$unit.v; done; \
	} > $(GATESIM_DIR)/design.f
endif
	{ cat $(GATESIM_DIR)/design.f; \
	  for cell in $(GATESIM_CELLS); do echo $$cell; done; \
	  echo -F $(CURDIR)/syn/models/models.f; \
	  echo +incdir+$(CURDIR)/dv/top; \
	  echo +define+PTL_GATE_LEVEL; \
	  grep -vE '^\s*(-F|\+incdir)' dv/top/tb.f | sed 's#^#$(CURDIR)/dv/top/#'; \
	  echo $(CURDIR)/dv/checkers/ptl_hub_known_chk.sv; \
	  echo $(CURDIR)/dv/checkers/ptl_hub_known_bind.sv; } > $(GATESIM_DIR)/gate.f
	cd $(GATESIM_DIR) && $(SIM) $(SIM_FLAGS) $(GATESIM_FLAGS) -nospecify -F gate.f --top tb_hub \
	  --seed $(GATESIM_SEED) +test=$(GATESIM_TEST) > run.log 2>&1; \
	  rc=$$?; tail -5 run.log; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS" run.log && \
	     ! grep -qE "^(FAIL|ERROR)|Error:|Assertion failed" run.log; then \
	    echo "PASS gatesim $(GATESIM_TEST)"; \
	  else echo "FAIL gatesim $(GATESIM_TEST) (exit $$rc, log $(GATESIM_DIR)/run.log)"; exit 1; fi
