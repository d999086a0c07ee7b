# Rottnest-NVMe build targets

include tools/tools.mk

BUILD    ?= build
RTL_LIST := rtl/rnv.f
TOP      := rnv_top
JOBS     ?= $(shell nproc)
PYTHON   ?= python3
TEST_LISTS := dv/tests/unit_list.txt dv/tests/test_list.txt
CHECKERS := $(sort $(wildcard dv/checkers/*.sv))

# FTL companion block
FTL_RTL_LIST   := rtl/ftl/rnv_ftl.f
FTL_TOP        := rnv_ftl_top
FTL_TEST_LISTS := dv/ftl/unit_list.txt dv/ftl/test_list.txt
FTL_KNOWN      := doc/ftl/known_issues.rst
FTL_CHECKERS   := $(sort $(wildcard dv/ftl/checkers/*.sv))

# The FTL's slang waivers are those of Rottnest-NVMe: ports kept for the interface
# but read only by bound checkers, outputs of shared blocks a unit leaves unused,
# and warnings inside the checkers, which are testbench code

# slang waivers: ports kept for the interface but read only by bound checkers
# (m_axi_bid, list_r_last) or not needed by one unit (sq_cqid_flat in the
# completion engine); outputs of shared blocks that a unit leaves unused (FIFO
# ready and count, one-hot arbiter grant), each also named in a Verilator
# UNUSEDSIGNAL waiver at its declaration; warnings inside the checkers, which are
# testbench code and are compiled by the simulator with every test
SLANG_WAIVERS := -f syn/slang_waivers.f

export TMPDIR := /tmp


.PHONY: all check lint lint-verilator lint-slang test unit elab model formal coverage mutants synth pnr clean
.PHONY: ftl-check ftl-lint ftl-elab ftl-test ftl-synth

all: check

# Everything CI runs, as the README's test command, for both blocks
check: lint elab formal mutants coverage test ftl-check

# Checks of the FTL companion block
ftl-check: ftl-lint ftl-elab ftl-test

# Lint every shipped build
lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: Verilator -Wall, behavioural memories"
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module $(TOP) -f $(RTL_LIST) syn/lint_waivers.vlt
	@echo "lint: Verilator -Wall, memory macros"
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module $(TOP) -DRNV_MACROS -f $(RTL_LIST) -f dv/models/macros.f syn/lint_waivers.vlt
	@echo "lint: Verilator clean"

# slang reads the bound checkers too, which use the nets kept for them
lint-slang:
	@echo "lint: slang, behavioural memories, with the bound checkers"
	slang --top $(TOP) -Weverything -Werror --error-limit 50 -f $(RTL_LIST) $(CHECKERS) $(SLANG_WAIVERS)
	@echo "lint: slang, memory macros, with the bound checkers"
	slang --top $(TOP) -Weverything -Werror --error-limit 50 -DRNV_MACROS -f $(RTL_LIST) -f dv/models/macros.f $(CHECKERS) $(SLANG_WAIVERS)
	@echo "lint: slang clean"

# Self-checking unit and top-level tests
test:
	SIM_TEMPLATE='$(SIM_TEMPLATE)' SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' $(PYTHON) dv/run_tests.py --build $(BUILD)/test --jobs $(JOBS) $(TEST_LISTS)

unit:
	SIM_TEMPLATE='$(SIM_TEMPLATE)' SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' $(PYTHON) dv/run_tests.py --build $(BUILD)/unit --jobs $(JOBS) dv/tests/unit_list.txt

# Structural check: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB_CMD) -f $(RTL_LIST) > $(BUILD)/elab/elab.log 2>&1; status=$$?; cat $(BUILD)/elab/elab.log; \
	if [ $$status -ne 0 ]; then echo "elab: refused (exit $$status)"; exit 1; fi; echo "elab: clean"

# Protocol models, outside CI
model:
	$(MAKE) -C model

# Proofs of the completion invariants
formal:
	$(MAKE) -C formal

# Line, branch and cover-point coverage under Verilator
coverage:
	$(PYTHON) dv/coverage.py --build $(BUILD)/coverage --jobs $(JOBS)

mutants:
	SIM_TEMPLATE='$(SIM_MUTANT_TEMPLATE)' SIM_BUILD_TEMPLATE='$(SIM_BUILD_TEMPLATE)' $(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS)

synth:
	$(MAKE) -C syn synth

# FTL lint, with the bound checkers in the slang run
ftl-lint:
	@echo "ftl-lint: Verilator -Wall, behavioural memories"
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module $(FTL_TOP) -f $(FTL_RTL_LIST) syn/ftl/lint_waivers.vlt
	@echo "ftl-lint: Verilator -Wall, memory macros"
	verilator --lint-only -Wall -Wno-DECLFILENAME --top-module $(FTL_TOP) -DRNV_MACROS -f $(FTL_RTL_LIST) -f dv/models/macros.f syn/ftl/lint_waivers.vlt
	@echo "ftl-lint: slang, behavioural memories, with the bound checkers"
	slang --top $(FTL_TOP) -Weverything -Werror --error-limit 50 -f $(FTL_RTL_LIST) $(FTL_CHECKERS) -f syn/ftl/slang_waivers.f
	@echo "ftl-lint: slang, memory macros, with the bound checkers"
	slang --top $(FTL_TOP) -Weverything -Werror --error-limit 50 -DRNV_MACROS -f $(FTL_RTL_LIST) -f dv/models/macros.f $(FTL_CHECKERS) -f syn/ftl/slang_waivers.f
	@echo "ftl-lint: clean"

# FTL structural check
ftl-elab:
	@mkdir -p $(BUILD)/ftl-elab
	$(ELAB_FTL_CMD) -f $(FTL_RTL_LIST) > $(BUILD)/ftl-elab/elab.log 2>&1; status=$$?; cat $(BUILD)/ftl-elab/elab.log; \
	if [ $$status -ne 0 ]; then echo "ftl-elab: refused (exit $$status)"; exit 1; fi; echo "ftl-elab: clean"

# FTL unit and top-level tests
ftl-test:
	SIM_TEMPLATE='$(SIM_TEMPLATE)' SIM_RANDOM_INIT='$(SIM_RANDOM_INIT_FTL)' $(PYTHON) dv/run_tests.py --build $(BUILD)/ftl-test --jobs $(JOBS) --known $(FTL_KNOWN) $(FTL_TEST_LISTS)

# FTL synthesis and timing in the reference configuration
ftl-synth:
	$(MAKE) -C syn/ftl synth

pnr:
	$(MAKE) -C syn pnr

clean:
	rm -rf $(BUILD)
