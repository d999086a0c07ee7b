# Synthesis and layout of Rottnest-NVMe

ROOT := $(abspath ..)
include $(ROOT)/tools/tools.mk

PYTHON     ?= python3
BUILD      := $(ROOT)/build/syn
SYN_OUT    := $(BUILD)/synth
PNR_WORK   := $(BUILD)/pnr
GLS_OUT    := $(BUILD)/netlist
CONFIG     := $(CURDIR)/config.mk
JOBS       ?= $(shell nproc)

export TMPDIR := /tmp

# Stock flow location
ifeq ($(strip $(FLOW_HOME)),)
$(error FLOW_HOME must name the flow folder of OpenROAD-flow-scripts)
endif
PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7

# Read a setting as the layout sees it
setting = $(shell $(MAKE) --no-print-directory -s -f $(CURDIR)/platform.mk DESIGN_CONFIG=$(CONFIG) PLATFORM_DIR=$(PLATFORM_DIR) print-$(1))

.PHONY: synth report pnr pnr-report wiring netlist-check clean

# Full design at the slow corner, macros last
synth:
	rm -rf $(SYN_OUT)
	@mkdir -p $(SYN_OUT)
	@echo "synth: full design, slow corner, memory macros"
	SYNTH_TOP=rnv_top \
	SYNTH_ROOT=$(ROOT) \
	SYNTH_FILELIST=$(ROOT)/rtl/rnv.f \
	SYNTH_DEFINES=RNV_MACROS \
	SYNTH_SDC=$(CURDIR)/constraints.sdc \
	SYNTH_LIBS="$(call setting,WC_LIB_FILES)" \
	SYNTH_DONT_USE="$(call setting,DONT_USE_CELLS)" \
	SYNTH_THREADS=$(JOBS) \
	$(SYNTH_TOOL) $(ROOT)/$(SYNTH_SCRIPT) $(SYN_OUT) > $(SYN_OUT)/synth.log 2>&1 \
	  || { tail -20 $(SYN_OUT)/synth.log; echo "synth: failed, see $(SYN_OUT)/synth.log"; exit 1; }
	$(PYTHON) $(CURDIR)/report.py synth $(SYN_OUT)

report:
	$(PYTHON) $(CURDIR)/report.py synth $(SYN_OUT)

# Stock flow from the synthesized netlist to GDS
pnr: $(SYN_OUT)/synth.v
	rm -rf $(PNR_WORK)
	@mkdir -p $(PNR_WORK)
	@echo "pnr: stock flow on the full netlist, log in $(PNR_WORK)/flow.log"
	$(MAKE) -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CONFIG) WORK_HOME=$(PNR_WORK) SYN_OUT=$(SYN_OUT) \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(JOBS) > $(PNR_WORK)/flow.log 2>&1 \
	  || { tail -30 $(PNR_WORK)/flow.log; echo "pnr: flow stopped, see $(PNR_WORK)/flow.log"; \
	       $(PYTHON) $(CURDIR)/report.py layout $(PNR_WORK); exit 1; }
	$(MAKE) --no-print-directory wiring
	$(PYTHON) $(CURDIR)/report.py layout $(PNR_WORK)

# Opens and dead ends in the routed layout
wiring:
	@echo "pnr: wiring check of the final layout"
	cd $(PNR_WORK) && RESULTS_DIR=$(PNR_WORK)/results/asap7/rnv/base PLATFORM_DIR=$(PLATFORM_DIR) \
	  ADDITIONAL_LEFS="$(call setting,ADDITIONAL_LEFS)" \
	  $(PNR_EXE) -exit $(ROOT)/$(PNR_CHECK_SCRIPT) > $(PNR_WORK)/wiring.log 2>&1 \
	  || { tail -20 $(PNR_WORK)/wiring.log; echo "pnr: wiring check did not run"; exit 1; }

pnr-report:
	$(PYTHON) $(CURDIR)/report.py layout $(PNR_WORK)

$(SYN_OUT)/synth.v:
	$(MAKE) synth

# Synthesized netlist from unknown state through reset
netlist-check: $(SYN_OUT)/synth.v
	@mkdir -p $(GLS_OUT)
	@echo "netlist: reset from unknown state"
	cd $(ROOT) && $(SIM_NETLIST_CMD) $(SIM_NETLIST_FLAGS) +incdir+rtl/include \
	  $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v \
	  $(PLATFORM_DIR)/verilog/stdcell/empty.v \
	  -f dv/models/macros.f $(SYN_OUT)/synth.v \
	  dv/netlist/tb_netlist_reset.sv --top tb_netlist_reset \
	  > $(GLS_OUT)/sim.log 2>&1; status=$$?; cat $(GLS_OUT)/sim.log; \
	  if [ $$status -ne 0 ]; then echo "netlist: failed"; exit 1; fi

clean:
	rm -rf $(BUILD)
