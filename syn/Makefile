# Synthesis and layout of Rottnest-NVMe

ROOT := $(abspath ..)
include $(ROOT)/tools/tools.mk

PYTHON     ?= python3
BUILD      := $(ROOT)/build/syn
SYN_OUT    := $(BUILD)/synth
PNR_WORK   := $(BUILD)/pnr
GLS_OUT    := $(BUILD)/netlist
PNR_FINAL  := $(PNR_WORK)/results/asap7/rnv/base/6_final.v
EQUIV_SYNTH_OUT := $(BUILD)/equiv-synth
EQUIV_ROUTE_OUT := $(BUILD)/equiv-route
TEST_OUT   := $(BUILD)/netlist-test
EQUIV_BUDGET_S ?= 1800
NETLIST_TEST ?= four_slot
CONFIG     := $(CURDIR)/config.mk
JOBS       ?= $(shell nproc)
EQUIV_SCRIPT := tools/equiv.sh

export TMPDIR := /tmp

# Stock flow location
ifeq ($(strip $(FLOW_HOME)),)
$(error FLOW_HOME must name the flow folder of OpenROAD-flow-scripts)
endif
PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7

# Read a setting as the layout sees it
setting = $(shell $(MAKE) --no-print-directory -s -f $(CURDIR)/platform.mk DESIGN_CONFIG=$(CONFIG) PLATFORM_DIR=$(PLATFORM_DIR) print-$(1))

.PHONY: synth report pnr pnr-report hold-buffers port-timing wiring netlist-check equiv-synth equiv-route netlist-test clean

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

# Run a report script on the final layout at both corners: script, log name, what it is
define layout_report
	cd $(PNR_WORK) && RESULTS_DIR=$(PNR_WORK)/results/asap7/rnv/base PLATFORM_DIR=$(PLATFORM_DIR) \
	  ADDITIONAL_LEFS="$(call setting,ADDITIONAL_LEFS)" \
	  WC_LIB_FILES="$(call setting,WC_LIB_FILES)" BC_LIB_FILES="$(call setting,BC_LIB_FILES)" \
	  $(PNR_EXE) -exit $(CURDIR)/$(1) > $(PNR_WORK)/$(2) 2>&1 \
	  || { tail -20 $(PNR_WORK)/$(2); echo "pnr: $(3) did not run"; exit 1; }
	cat $(PNR_WORK)/$(2)
endef

# Hold buffers of the routed layout by the kind of path they serve
hold-buffers:
	@echo "pnr: hold buffers of the final layout by path"
	$(call layout_report,hold_buffers.tcl,hold_buffers.log,hold buffer report)

# Tree latency and the worst port paths of the routed layout
port-timing:
	@echo "pnr: clock tree latency and port paths of the final layout"
	$(call layout_report,port_timing.tcl,port_timing.log,port timing report)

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

# Settings shared by both equivalence checks
EQUIV_ENV = TMPDIR=/tmp \
	EQUIV_ROOT=$(ROOT) \
	EQUIV_TOP=rnv_top \
	EQUIV_FILELIST=rtl/rnv.f \
	EQUIV_DEFINES=RNV_MACROS \
	EQUIV_LIBS="$(call setting,WC_LIB_FILES)" \
	EQUIV_BUDGET_S=$(EQUIV_BUDGET_S) \
	SYNTH_TOOL="$(SYNTH_TOOL)" \
	EQUIV_TOOL="$(EQUIV_TOOL)"

# Synthesized netlist against the RTL
equiv-synth: $(SYN_OUT)/synth.v
	@echo "equiv: synthesized netlist against the RTL, work in $(EQUIV_SYNTH_OUT)"
	$(EQUIV_ENV) \
	EQUIV_NETLIST=$(SYN_OUT)/synth.v \
	EQUIV_HINTS=$(SYN_OUT)/stages \
	$(ROOT)/$(EQUIV_SCRIPT) $(EQUIV_SYNTH_OUT)

# Routed netlist against the RTL
equiv-route: $(PNR_FINAL)
	@echo "equiv: routed netlist against the RTL, work in $(EQUIV_ROUTE_OUT)"
	$(EQUIV_ENV) \
	EQUIV_NETLIST=$(PNR_FINAL) \
	EQUIV_HINTS="$(SYN_OUT)/stages" \
	$(ROOT)/$(EQUIV_SCRIPT) $(EQUIV_ROUTE_OUT)

$(PNR_FINAL):
	$(MAKE) pnr

# One top-level test on the synthesized netlist, with the port checker alone
netlist-test: $(SYN_OUT)/synth.v
	@mkdir -p $(TEST_OUT)
	@echo "netlist: top-level test $(NETLIST_TEST) on the synthesized netlist"
	cd $(ROOT) && { \
	  grep '^+incdir' dv/tb/tb.f; \
	  ls $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v $(PLATFORM_DIR)/verilog/stdcell/empty.v; \
	  echo "-f dv/models/macros.f"; \
	  echo "$(SYN_OUT)/synth.v"; \
	  grep -v -e '^+incdir' -e '^-f rtl/rnv.f$$' -e '^dv/checkers/' dv/tb/tb.f; \
	  grep '^dv/checkers/rnv_top_checker.sv$$' dv/tb/tb.f; \
	} > $(TEST_OUT)/tb.f
	cd $(ROOT) && $(SIM_NETLIST_CMD) $(SIM_NETLIST_FLAGS) -f $(TEST_OUT)/tb.f --top tb_top \
	  +TEST=$(NETLIST_TEST) > $(TEST_OUT)/sim.log 2>&1; status=$$?; tail -12 $(TEST_OUT)/sim.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^[1-9][0-9]* passed, 0 failed$$' $(TEST_OUT)/sim.log; then \
	    echo "netlist: test $(NETLIST_TEST) failed, see $(TEST_OUT)/sim.log"; exit 1; fi
	@echo "netlist: test $(NETLIST_TEST) passed"

clean:
	rm -rf $(BUILD)
