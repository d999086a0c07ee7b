# Synthesis of the Rottnest FTL

ROOT := $(abspath ../..)
include $(ROOT)/tools/tools.mk

PYTHON  ?= python3
BUILD   := $(ROOT)/build/syn-ftl
SYN_OUT := $(BUILD)/synth
CONFIG  := $(CURDIR)/config.mk
JOBS    ?= $(shell nproc)

# Flip-flop budget and the macros of the reference configuration
FLOP_BUDGET := 12000
MACROS      := fakeram7_256x256=17,fakeregfile_128x64=12,fakeram_256x64=5

export TMPDIR := /tmp

ifeq ($(strip $(FLOW_HOME)),)
$(error FLOW_HOME must name the flow folder of OpenROAD-flow-scripts)
endif
PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7

setting = $(shell $(MAKE) --no-print-directory -s -f $(ROOT)/syn/platform.mk DESIGN_CONFIG=$(CONFIG) PLATFORM_DIR=$(PLATFORM_DIR) print-$(1))

.PHONY: synth report clean

# Reference configuration at the slow corner, macros last
synth:
	rm -rf $(SYN_OUT)
	@mkdir -p $(SYN_OUT)
	@echo "ftl-synth: reference configuration, slow corner, memory macros"
	SYNTH_TOP=rnv_ftl_top \
	SYNTH_ROOT=$(ROOT) \
	SYNTH_FILELIST=$(ROOT)/rtl/ftl/rnv_ftl.f \
	SYNTH_DEFINES=RNV_MACROS \
	SYNTH_SDC=$(ROOT)/syn/constraints.sdc \
	SYNTH_LIBS="$(call setting,WC_LIB_FILES)" \
	SYNTH_DONT_USE="$(call setting,DONT_USE_CELLS)" \
	SYNTH_THREADS=$(JOBS) \
	$(SYNTH_TOOL) $(ROOT)/$(SYNTH_SCRIPT) $(SYN_OUT) > $(SYN_OUT)/synth.log 2>&1 \
	  || { tail -20 $(SYN_OUT)/synth.log; echo "ftl-synth: failed, see $(SYN_OUT)/synth.log"; exit 1; }
	$(PYTHON) $(ROOT)/syn/report.py synth $(SYN_OUT) --budget $(FLOP_BUDGET) --macros $(MACROS)

report:
	$(PYTHON) $(ROOT)/syn/report.py synth $(SYN_OUT) --budget $(FLOP_BUDGET) --macros $(MACROS)

clean:
	rm -rf $(BUILD)
