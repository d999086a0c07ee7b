# Commands of the team's simulator, synthesis, router and equivalence tools.
# The project Makefile includes this file and uses only the variables below.

# Simulator: {filelist} {top} {seed} {plusargs} {build} are filled in by dv/run_tests.py
SIM_TEMPLATE ?= poppy sim -f {filelist} --top {top} --seed {seed} --cache {build}/cache {plusargs}
SIM_BUILD_TEMPLATE ?= poppy elab -f {filelist} --top {top}
# Mutant runs end at the 100th error: a killed row has failed by then, and a fault that
# fires an assertion every cycle would otherwise write gigabytes of log
SIM_MUTANT_TEMPLATE ?= $(SIM_TEMPLATE) --stop-after-errors 100
SIM_RANDOM_INIT ?= --two-state=random:{seed} --two-state-module rnv_top
SIM_RANDOM_INIT_FTL ?= --two-state=random:{seed} --two-state-module rnv_ftl_top
SIM_NETLIST_FLAGS ?= -nospecify

# Structural check of the whole design
ELAB_CMD ?= gatesyn lint --top rnv_top --rules chip --no-latches --portable
ELAB_FTL_CMD ?= gatesyn lint --top rnv_ftl_top --rules chip --no-latches --portable

# Synthesis, timing and flop count
SYNTH_TOOL ?= gatesyn
SYNTH_SCRIPT ?= tools/synth.tcl

# Place and route under the stock flow, and equivalence
PNR_EXE ?= /usr/local/bin/laypnr
EQUIV_TOOL ?= eqcheck

# Gate-level run of the synthesized netlist
SIM_NETLIST_CMD ?= poppy sim --seed 1

# Wiring check of the routed layout, run by the router
PNR_CHECK_SCRIPT ?= tools/layout_check.tcl
