# Proofs of the completion invariants

BUILD ?= ../build/formal
SBY   ?= sby
HEADER := ../rtl/include/rnv_defs.vh

export TMPDIR := /tmp

PROOFS := cpl_response cpl_reach cpl_safety qctx_safety

.PHONY: all proofs clean header $(PROOFS)

# Run two proofs at a time, which keeps the whole set within ten minutes
all:
	@$(MAKE) --no-print-directory -j2 proofs
	@echo "formal: all proofs passed"

proofs: $(PROOFS)

# Check that the reduced sizes can be set from the command line
header:
	@for name in RNV_NUM_Q RNV_ADDR_W RNV_PAGE_W; do \
	    if ! grep -q "ifndef $$name" $(HEADER); then \
	        echo "formal: $$name in the shared header has no ifndef guard, so the store proof cannot reduce it"; \
	        exit 1; \
	    fi; \
	done

# Run one task of a proof and pass only on PASS
define run_task
	@mkdir -p $(BUILD)
	@echo "formal: $(1) $(2) started"
	@start=$$(date +%s); \
	$(SBY) -f $(1).sby -d $(BUILD)/$(1)_$(2) $(2) > $(BUILD)/$(1)_$(2).log 2>&1; status=$$?; \
	grep -E "summary: (engine|  (failed|reached|unreached))|successful proof|DONE" $(BUILD)/$(1)_$(2).log; \
	echo "formal: $(1) $(2) finished in $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then echo "formal: $(1) $(2) FAILED, see $(BUILD)/$(1)_$(2).log"; exit 1; fi
endef

# Search for one trace through every corner case, which must end in the
# assertion that is false once all of them were reached
define run_reach
	@mkdir -p $(BUILD)
	@echo "formal: $(1) reach started"
	@start=$$(date +%s); \
	$(SBY) -f $(1).sby -d $(BUILD)/$(1)_reach reach > $(BUILD)/$(1)_reach.log 2>&1; \
	echo "formal: $(1) reach finished in $$(( $$(date +%s) - start )) s"; \
	python3 reach_result.py $(BUILD)/$(1)_reach.log $(BUILD)/$(1)_reach/model/design_aiger.ywa r_all_reached
endef

cpl_safety:
	$(call run_task,cpl,safety)

cpl_response:
	$(call run_task,cpl,response)

cpl_reach:
	$(call run_reach,cpl)

qctx_safety: header
	$(call run_task,qctx,safety)

clean:
	rm -rf $(BUILD)
