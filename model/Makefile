# Protocol models

BUILD  ?= ../build/model
MODELS := ring cpl_path h2m_credit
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

# Seeded faults, each of which must be found. One per line, separated by @: name,
# model, sed edit and a phrase the verifier must print.
define MUTANT_TABLE
fence_early@cpl_path@s/count_diff(ack_count, fence_queue\[0\].fence)/count_diff((ack_count + 1) % COUNT_MOD, fence_queue[0].fence)/@fence compare disagrees
release_early@cpl_path@s/count_diff(ack_count, fence_queue\[0\].fence)/count_diff((ack_count + 1) % COUNT_MOD, fence_queue[0].fence)/;s/assert released = (fence_queue\[0\].before = 0)/assert true | (fence_queue[0].before = 0)/@released before every data write
done_bypass@cpl_path@s/bypass_go := done_accept \& skid_count = 0 \& !port_take \& out_free;/bypass_go := done_accept \& out_free;/@done forwarded before the AW
status_error_dropped@cpl_path@s/creq_dte := error_bit\[win_tag\];/creq_dte := false;/@status differs
event_at_post@cpl_path@s/irq_evt_valid := cq_aw_take;/irq_evt_valid := creq_ready;/@followed by a message\|MSI-X message AW with no entry
message_unprompted@cpl_path@s/if pending_old then irq := I_READ; endif;/irq := I_READ;/@MSI-X message AW with no entry
free_before_w@cpl_path@s/head_pop := (cq_aw_done | cq_aw_take) \& (cq_w_done | cq_w_take);/head_pop := cq_aw_done | cq_aw_take;/@deadlock
write_limit@cpl_path@s/aw_open := !aw_reg_valid \& order_count < MAX_WRITES \& pending_count < MAX_WRITES;/aw_open := !aw_reg_valid;/@write queue overflow
burst_wait@cpl_path@s/then burst_ok := m2h_aw0;/then burst_ok := m2h_aw0 \& (geo[m2h_tag] != G_SPLIT | m2h_aw1);/;s/G_SPLIT \& !m2h_aw1);/G_SPLIT \& !m2h_aw1 \& m2h_burst = 1);/@deadlock
compare_bit@cpl_path@s/COUNT_HALF  : 2;/COUNT_HALF  : 3;/@counter wrap
packet_check_off@cpl_path@s/new_drop := !at_ftl\[ftl_beat.tag\];/new_drop := false;/@not at the FTL resolved for a host write
done_check_off@cpl_path@s/if done_take then done_accept := at_ftl\[ftl_done_tag\]; endif;/done_accept := done_take;/@done accepted for a command that is not waiting
ftl_bit_kept@cpl_path@/        at_ftl\[t\] := false;/d@done accepted for a command that is not waiting\|not at the FTL resolved for a host write
check_at_skid@cpl_path@s/      if skid\[0\].drop then/      if !at_ftl[t] then/@not at the FTL resolved for a host write
done_in_packet@cpl_path@/if port_open then done_pass := port_tag != ftl_done_tag; endif;/d@done forwarded before the AW\|before every data write of its
hold_on_walk@cpl_path@s/      if port_open then done_pass := port_tag != ftl_done_tag; endif;/      if m2h != M_IDLE then done_pass := m2h_tag != ftl_done_tag; endif;/@done forwarded before the AW\|before every data write of its
drop_sets_error@cpl_path@s/skid\[skid_count\].drop := new_drop;/skid[skid_count].drop := new_drop; if new_drop then error_bit[ftl_beat.tag] := true; endif;/@status differs\|error bit not final
slot_free_at_done@cpl_path@s/slot_free := free_in;/slot_free := done_accept;/;s/if slot_free then slot_tag := free_tag; endif;/if slot_free then slot_tag := ftl_done_tag; endif;/@list slot its tag does not own
release_at_return@ring@s/  release := release + reads\[0\].size;//;s/  reads\[i\].returned := true;/  reads[i].returned := true; release := release + reads[i].size;/@before the consume that covers it
release_after_fatal@ring@s/dq_count > 0 \& release > 0 \& !c_fatal/dq_count > 0 \& release > 0/@before the consume that covers it\|SQHD does not cover
credit_at_packet@h2m_credit@s/^  credit := credit - 1;//;s/^    reserved := reserved - 1;/    reserved := reserved - 1;\n    credit := credit - 1;/@credit counts agree\|no credit outstanding
clear_keeps_room@h2m_credit@s/^  abort_ack := true;/  abort_ack := true;\n  reserved := 0;/@credit counts agree
rst_block_only@h2m_credit@/^rule "rst"/,/^end;/{/reset_ftl();/d}@credit counts agree
clear_before_sent@h2m_credit@s/ctl = C_STOP \& abort_ack \& queue_count = 0/ctl = C_STOP \& abort_ack/@credit counts differ after a controller reset
done_not_held@h2m_credit@s/^  done_valid \& !done_held()/  done_valid/@before its last chunk left
held_passed_over@h2m_credit@/if writes\[done_write\].pending then pick := done_write; endif;/d@held Write passed over
ftl_waits_for_done@h2m_credit@s/^  queue_count > 0 \& (queue/  queue_count > 0 \& !done_valid \& (queue/@deadlock
no_filler@h2m_credit@s/queue\[0\].sent < queue\[0\].issued | ctl = C_STOP/queue[0].sent < queue[0].issued/@deadlock
grant_past_room@h2m_credit@s/^  room_used() < ROOM/  room_used() <= ROOM/@within the FTL's room\|credit counter overflows
ack_with_command@h2m_credit@s/ftl = F_DROP \& !command_offered()/ftl = F_DROP/@withdraws an offered media command
credit_at_request@h2m_credit@s/^  credit := credit - 1;//;s/^  plan_asked := true;/  plan_asked := true;\n  credit := credit - 1;/@credit counts
grant_waits_for_done@h2m_credit@s/^  room_used() < ROOM/  room_used() < ROOM \& !done_valid/@deadlock
enable_with_done@h2m_credit@s/ctl = C_CLEARED \& !abort_ack \& !done_valid/ctl = C_CLEARED \& !abort_ack/@done for a Write not at the FTL\|before its last chunk left
endef
export MUTANT_TABLE

# Run only the faults whose name matches ONLY, when it is given
ONLY ?= .

mutants:
	@mkdir -p $(BUILD)
	@printf '%s\n' "$$MUTANT_TABLE" | grep -E "^($(ONLY))" > $(BUILD)/mutants.txt || \
		{ echo "model: no seeded fault matches '$(ONLY)'"; exit 1; }; failed=0; \
	while IFS='@' read -r name model edit expect; do \
		echo "mutant $$name ($$model): checking"; \
		sed "$$edit" $$model.m > $(BUILD)/mutant_$$name.m || { failed=1; continue; }; \
		if cmp -s $$model.m $(BUILD)/mutant_$$name.m; then \
			echo "mutant $$name: edit did not apply"; failed=1; continue; fi; \
		$(RUMUR) $(RUMUR_FLAGS) --output $(BUILD)/mutant_$$name.c $(BUILD)/mutant_$$name.m \
			|| { failed=1; continue; }; \
		$(CC) $(CFLAGS) -o $(BUILD)/mutant_$$name $(BUILD)/mutant_$$name.c -lpthread \
			|| { failed=1; continue; }; \
		start=$$(date +%s); \
		timeout $(LIMIT) $(BUILD)/mutant_$$name > $(BUILD)/mutant_$$name.log 2>&1 < /dev/null; \
		seconds=$$(( $$(date +%s) - start )); \
		if grep -q "$$expect" $(BUILD)/mutant_$$name.log && \
		   ! grep -q "No error found" $(BUILD)/mutant_$$name.log; then \
			echo "mutant $$name: found ($$expect) in $$seconds s"; \
		else echo "mutant $$name: NOT found"; failed=1; fi; \
	done < $(BUILD)/mutants.txt; \
	if [ $$failed -ne 0 ]; then echo "model: mutants FAILED"; exit 1; fi; \
	echo "model: every mutant found"

clean:
	rm -rf $(BUILD)
