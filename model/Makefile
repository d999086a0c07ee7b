# Protocol models

BUILD  ?= ../build/model
MODELS := ring cpl_path
LIMIT  ?= 300
RUMUR  ?= rumur
CC     ?= gcc

# Allocate the seen set once, because growing it stalls every thread
RUMUR_FLAGS := --pack-state off --set-capacity 2000000000
CFLAGS      := -O2 -mcx16

.PHONY: all mutants clean
.PRECIOUS: $(BUILD)/%.c $(BUILD)/%

all: $(addprefix $(BUILD)/,$(addsuffix .pass,$(MODELS)))
	@echo "model: all models passed"

$(BUILD)/%.c: %.m
	@mkdir -p $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# Run one model, fail on any error, missed cover or time-out
$(BUILD)/%.pass: $(BUILD)/%
	@rm -f $@
	@echo "model: checking $* (limit $(LIMIT) s)"
	@start=$$(date +%s); \
	timeout $(LIMIT) $< > $(BUILD)/$*.log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	grep -A2 "State Space Explored" $(BUILD)/$*.log | tail -1 | sed 's/^[[:space:]]*/model: $*: /'; \
	grep "cover \"" $(BUILD)/$*.log | sed 's/^[[:space:]]*/model: $*: /'; \
	echo "model: $*: $$seconds s"; \
	if [ $$status -eq 124 ]; then echo "model: $* ran out of time"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(BUILD)/$*.log; then \
		grep -B2 -A2 -i "error\|deadlock" $(BUILD)/$*.log | grep -v "thread" | head -20; \
		echo "model: $* FAILED, trace in $(BUILD)/$*.log"; exit 1; fi; \
	touch $@

# Seeded faults in the completion path model, each of which must be found.
# One per line, separated by @: name, sed edit and a phrase the verifier must print.
define MUTANT_TABLE
fence_early@s/count_diff(ack_count, fence_queue\[0\].fence)/count_diff((ack_count + 1) % COUNT_MOD, fence_queue[0].fence)/@fence compare disagrees
release_early@s/count_diff(ack_count, fence_queue\[0\].fence)/count_diff((ack_count + 1) % COUNT_MOD, fence_queue[0].fence)/;s/assert released = (fence_queue\[0\].before = 0)/assert true | (fence_queue[0].before = 0)/@released before every data write
done_bypass@s/bypass_go := done_take \& skid_count = 0 \& !port_take \& out_free;/bypass_go := done_take \& out_free;/@done forwarded before the AW
status_error_dropped@s/creq_dte := error_bit\[win_tag\];/creq_dte := false;/@status differs
event_at_post@s/irq_evt_valid := cq_aw_take;/irq_evt_valid := creq_ready;/@followed by a message
message_unprompted@s/if pending_old then irq := I_READ; endif;/irq := I_READ;/@MSI-X message AW with no entry
free_before_w@s/head_pop := (cq_aw_done | cq_aw_take) \& (cq_w_done | cq_w_take);/head_pop := cq_aw_done | cq_aw_take;/@deadlock
write_limit@s/aw_open := !aw_reg_valid \& order_count < MAX_WRITES \& pending_count < MAX_WRITES;/aw_open := !aw_reg_valid;/@write queue overflow
burst_wait@s/then burst_ok := m2h_aw0;/then burst_ok := m2h_aw0 \& (geo[m2h_tag] != G_SPLIT | m2h_aw1);/;s/G_SPLIT \& !m2h_aw1);/G_SPLIT \& !m2h_aw1 \& m2h_burst = 1);/@deadlock
compare_bit@s/COUNT_HALF  : 2;/COUNT_HALF  : 3;/@counter wrap
endef
export MUTANT_TABLE

mutants:
	@mkdir -p $(BUILD)
	@printf '%s\n' "$$MUTANT_TABLE" > $(BUILD)/mutants.txt; failed=0; \
	while IFS='@' read -r name edit expect; do \
		echo "mutant $$name: checking"; \
		sed "$$edit" cpl_path.m > $(BUILD)/mutant_$$name.m || { failed=1; continue; }; \
		if cmp -s cpl_path.m $(BUILD)/mutant_$$name.m; then \
			echo "mutant $$name: edit did not apply"; failed=1; continue; fi; \
		$(RUMUR) $(RUMUR_FLAGS) --output $(BUILD)/mutant_$$name.c $(BUILD)/mutant_$$name.m \
			|| { failed=1; continue; }; \
		$(CC) $(CFLAGS) -o $(BUILD)/mutant_$$name $(BUILD)/mutant_$$name.c -lpthread \
			|| { failed=1; continue; }; \
		timeout $(LIMIT) $(BUILD)/mutant_$$name > $(BUILD)/mutant_$$name.log 2>&1 < /dev/null; \
		if grep -q "$$expect" $(BUILD)/mutant_$$name.log && \
		   ! grep -q "No error found" $(BUILD)/mutant_$$name.log; then \
			echo "mutant $$name: found ($$expect)"; \
		else echo "mutant $$name: NOT found"; failed=1; fi; \
	done < $(BUILD)/mutants.txt; \
	if [ $$failed -ne 0 ]; then echo "model: mutants FAILED"; exit 1; fi; \
	echo "model: every mutant found"

clean:
	rm -rf $(BUILD)
