-- H2M credits, chunk starts and held Write dones

const
  NUM_WRITES : 3;
  MAX_CHUNKS : 2;
  ROOM       : 2;
  MAX_READS  : 2;

type
  write_id     : scalarset(NUM_WRITES);
  chunk_count  : 0..MAX_CHUNKS;
  chunk_index  : 0..MAX_CHUNKS-1;
  chunk_size   : 1..MAX_CHUNKS;
  read_count   : 0..MAX_READS;
  read_size    : 1..MAX_READS;
  queue_index  : 0..MAX_READS-1;
  credit_count : 0..ROOM;
  write_state  : enum { W_FREE, W_OFFERED, W_ACTIVE };
  -- C_STOP: controller reset until the clear; C_CLEARED: until the enable
  ctl_state    : enum { C_RUN, C_STOP, C_CLEARED };
  -- F_DROP: abort request seen, tags not yet dropped
  ftl_state    : enum { F_RUN, F_DROP, F_ACKED };
  -- ghost: a chunk started before a controller reset, and then before the FTL
  -- dropped its tags
  chunk_age    : enum { A_NEW, A_STOPPED, A_DROPPED };

  write_record : record
    state   : write_state;
    chunks  : chunk_size;
    pending : boolean;
    started : chunk_count;
    left    : chunk_count;
  end;

  -- One started chunk, from its first AR until its last beat leaves
  chunk_record : record
    write  : write_id;
    index  : chunk_index;
    reads  : read_size;
    issued : read_count;
    sent   : read_count;
    age    : chunk_age;
  end;

var
  -- block: controller, credit counter, Writes and H2M
  ctl          : ctl_state;
  abort_req    : boolean;
  credit       : credit_count;
  writes       : array [write_id] of write_record;
  walk_valid   : boolean;
  walk_write   : write_id;
  walk_next    : chunk_index;
  plan_valid   : boolean;
  plan_write   : write_id;
  plan_index   : chunk_index;
  plan_reads   : read_size;
  plan_asked   : boolean;
  queue        : array [queue_index] of chunk_record;
  queue_count  : read_count;

  -- FTL: buffer slots, tags and the done port
  ftl          : ftl_state;
  abort_ack    : boolean;
  reserved     : 0..2*ROOM;
  filling      : boolean;
  fill_keep    : boolean;
  stored       : credit_count;
  at_ftl       : array [write_id] of boolean;
  ftl_chunks   : array [write_id] of chunk_size;
  ftl_next     : array [write_id] of chunk_count;
  done_given   : array [write_id] of boolean;
  done_valid   : boolean;
  done_write   : write_id;

  -- ghost
  draining     : boolean;

procedure clear_write(w : write_id);
begin
  writes[w].state := W_FREE;
  undefine writes[w].chunks;
  undefine writes[w].pending;
  undefine writes[w].started;
  undefine writes[w].left;
end;

procedure clear_walk();
begin
  walk_valid := false;
  undefine walk_write;
  undefine walk_next;
end;

procedure clear_plan();
begin
  plan_valid := false;
  undefine plan_write;
  undefine plan_index;
  undefine plan_reads;
  undefine plan_asked;
end;

procedure drop_tag(w : write_id);
begin
  at_ftl[w] := false;
  undefine ftl_chunks[w];
  undefine ftl_next[w];
  undefine done_given[w];
end;

procedure clear_done();
begin
  done_valid := false;
  undefine done_write;
end;

procedure reset_block();
begin
  ctl := C_RUN;
  abort_req := false;
  credit := 0;
  for w : write_id do clear_write(w); endfor;
  clear_walk();
  clear_plan();
  undefine queue;
  queue_count := 0;
end;

procedure reset_ftl();
begin
  ftl := F_RUN;
  abort_ack := false;
  reserved := 0;
  filling := false;
  undefine fill_keep;
  stored := 0;
  for w : write_id do drop_tag(w); endfor;
  clear_done();
end;

startstate
begin
  reset_block();
  reset_ftl();
  draining := false;
end;

-- Helpers

function reads_in_use() : 0..2*MAX_READS;
var n : 0..2*MAX_READS;
begin
  n := 0;
  for i : queue_index do
    if i < queue_count then n := n + queue[i].reads - queue[i].sent; endif;
  endfor;
  return n;
end;

function all_issued() : boolean;
begin
  for i : queue_index do
    if i < queue_count then
      if queue[i].issued < queue[i].reads then return false; endif;
    endif;
  endfor;
  return true;
end;

-- Chunks started whose first beat the FTL has not yet accepted
function unsent_chunks() : read_count;
var n : read_count;
begin
  n := 0;
  for i : queue_index do
    if i < queue_count then
      if queue[i].sent = 0 then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function queued_chunks(w : write_id) : read_count;
var n : read_count;
begin
  n := 0;
  for i : queue_index do
    if i < queue_count then
      if queue[i].write = w then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function room_used() : 0..3*ROOM+1;
begin
  return reserved + stored + (filling ? 1 : 0);
end;

function command_offered() : boolean;
begin
  return exists w : write_id do writes[w].state = W_OFFERED end;
end;

-- h2m_open: from the media command transfer until the last chunk left
function write_open(w : write_id) : boolean;
begin
  return writes[w].state = W_ACTIVE & writes[w].left < writes[w].chunks;
end;

-- The block holds the offered done
function done_held() : boolean;
begin
  return done_valid & ctl = C_RUN & write_open(done_write);
end;

procedure pop_chunk();
begin
  for i : queue_index do
    if i + 1 < queue_count then queue[i] := queue[i + 1]; endif;
  endfor;
  undefine queue[queue_count - 1];
  queue_count := queue_count - 1;
end;

-- Block and host

ruleset w : write_id; n : chunk_size do
  rule "block offers a Write media command"
    writes[w].state = W_FREE & ctl = C_RUN & !draining
  ==>
  begin
    writes[w].state := W_OFFERED;
    writes[w].chunks := n;
  end;
endruleset;

-- H2M picks the Write whose done it holds ahead of every other pending Write
ruleset w : write_id do
  rule "H2M picks a pending Write"
    !walk_valid & ctl = C_RUN & writes[w].state = W_ACTIVE & writes[w].pending
  ==>
  var pick : write_id;
  begin
    pick := w;
    if done_held() then
      if writes[done_write].pending then pick := done_write; endif;
      assert !writes[done_write].pending | pick = done_write "held Write passed over";
    endif;
    writes[pick].pending := false;
    walk_valid := true;
    walk_write := pick;
    walk_next := 0;
  end;
endruleset;

ruleset r : read_size do
  rule "walker resolves the next chunk"
    walk_valid & !plan_valid
  ==>
  begin
    plan_valid := true;
    plan_write := walk_write;
    plan_index := walk_next;
    plan_reads := r;
    plan_asked := false;
    if walk_next + 1 = writes[walk_write].chunks then
      clear_walk();
    else
      walk_next := walk_next + 1;
    endif;
  end;
endruleset;

-- H2M asks for a chunk's first read only with a credit in hand
rule "H2M requests the first read of a chunk"
  plan_valid & !plan_asked & credit > 0 & ctl = C_RUN & all_issued() &
  reads_in_use() + plan_reads <= MAX_READS
==>
begin
  plan_asked := true;
end;

-- The chunk starts and uses its credit when its first read is accepted. A controller
-- reset withdraws a request not yet accepted, and the clear drops it.
rule "host accepts the first read of a chunk"
  plan_valid & plan_asked & ctl = C_RUN
==>
begin
  credit := credit - 1;
  queue[queue_count].write := plan_write;
  queue[queue_count].index := plan_index;
  queue[queue_count].reads := plan_reads;
  queue[queue_count].issued := 1;
  queue[queue_count].sent := 0;
  queue[queue_count].age := A_NEW;
  queue_count := queue_count + 1;
  writes[plan_write].started := writes[plan_write].started + 1;
  clear_plan();
end;

rule "host accepts the second read of a chunk"
  queue_count > 0 & ctl = C_RUN & !all_issued()
==>
begin
  queue[queue_count - 1].issued := queue[queue_count - 1].issued + 1;
end;

-- The data of the next read of the oldest chunk leaves on m_axis_h2m, read data in
-- order, or filler for a read the controller reset stopped. The FTL takes every beat.
rule "H2M sends the next read of the oldest chunk"
  queue_count > 0 & (queue[0].sent < queue[0].issued | ctl = C_STOP)
==>
var w : write_id;
begin
  w := queue[0].write;

  -- Check the first beat
  if queue[0].sent = 0 then
    assert reserved > 0 "packet arrives with no credit outstanding";
    reserved := reserved - 1;
    filling := true;
    if ftl = F_RUN & at_ftl[w] then
      assert queue[0].age != A_DROPPED
        "packet started before the controller reset taken as data of a new Write";
      assert queue[0].index = ftl_next[w] "chunk arrives out of order";
      assert queue[0].index < ftl_chunks[w] "chunk outside its command";
      ftl_next[w] := ftl_next[w] + 1;
      fill_keep := true;
    else
      assert ftl != F_RUN | queue[0].age = A_DROPPED "packet for a Write the FTL does not hold";
      fill_keep := false;
    endif;
  endif;

  -- End the packet after its last read
  queue[0].sent := queue[0].sent + 1;
  if queue[0].sent = queue[0].reads then
    if fill_keep then stored := stored + 1; endif;
    filling := false;
    undefine fill_keep;
    writes[w].left := writes[w].left + 1;
    pop_chunk();
  endif;
end;

-- The block takes a done unless it holds it for an open Write. In a controller reset
-- every done is taken and discarded.
rule "block takes the done"
  done_valid & !done_held()
==>
var w : write_id;
begin
  w := done_write;
  if ctl = C_RUN then
    assert writes[w].state = W_ACTIVE "done for a Write not at the FTL";
    assert writes[w].left = writes[w].chunks "done completes a Write before its last chunk left";
    clear_write(w);
  endif;
  drop_tag(w);
  clear_done();
end;

-- The FTL sees media_abort_req in the cycle it rises with ctl_stop, so every done the
-- reset takes is taken with the request high
rule "host clears CC.EN"
  ctl = C_RUN & !draining
==>
begin
  ctl := C_STOP;
  abort_req := true;
  ftl := F_DROP;
  for i : queue_index do
    if i < queue_count then queue[i].age := A_STOPPED; endif;
  endfor;
end;

-- The reset ends once the FTL acknowledged and every started chunk has left
rule "block ends the controller reset"
  ctl = C_STOP & abort_ack & queue_count = 0
==>
begin
  assert credit = reserved "credit counts differ after a controller reset";
  assert !command_offered() "clear withdraws an offered media command";
  for w : write_id do clear_write(w); endfor;
  clear_walk();
  clear_plan();
  abort_req := false;
  ctl := C_CLEARED;
end;

-- The enable takes far longer than the one cycle in which a done offered during the
-- reset is taken
rule "host sets CC.EN"
  ctl = C_CLEARED & !abort_ack & !done_valid
==>
begin
  ctl := C_RUN;
end;

rule "rst"
  !draining
==>
begin
  reset_block();
  reset_ftl();
end;

-- FTL

ruleset w : write_id do
  rule "FTL takes a media command"
    writes[w].state = W_OFFERED
  ==>
  begin
    writes[w].state := W_ACTIVE;
    writes[w].pending := true;
    writes[w].started := 0;
    writes[w].left := 0;
    if ftl = F_RUN then
      at_ftl[w] := true;
      ftl_chunks[w] := writes[w].chunks;
      ftl_next[w] := 0;
      done_given[w] := false;
    endif;
  end;

  -- Early, with any status, or after the last chunk arrived
  rule "FTL offers a Write done"
    at_ftl[w] & !done_valid & !done_given[w]
  ==>
  begin
    done_valid := true;
    done_write := w;
    done_given[w] := true;
  end;
endruleset;

rule "FTL grants a credit"
  room_used() < ROOM
==>
begin
  reserved := reserved + 1;
  assert credit < ROOM "credit counter overflows";
  credit := credit + 1;
end;

rule "FTL frees a slot"
  stored > 0
==>
begin
  stored := stored - 1;
end;

-- A media command still offered is taken and dropped first. A packet in progress on
-- m_axis_h2m goes on, and credits stay as they are.
rule "FTL drops every tag"
  ftl = F_DROP & !command_offered()
==>
begin
  for w : write_id do drop_tag(w); endfor;
  for i : queue_index do
    if i < queue_count then queue[i].age := A_DROPPED; endif;
  endfor;
  abort_ack := true;
  ftl := F_ACKED;
end;

rule "FTL lowers the acknowledge"
  ftl = F_ACKED & !abort_req
==>
begin
  abort_ack := false;
  ftl := F_RUN;
end;

-- Drain
-- While draining, no Write is offered and no reset starts. A Write whose data or done
-- can never leave then leaves a state in which no rule changes anything, which the
-- stuttering deadlock check reports, and the liveness check asks that every drain can
-- still end from every state.

rule "start draining"
  !draining
==>
begin
  draining := true;
end;

rule "stop draining"
  draining & ctl = C_RUN & ftl = F_RUN & !done_valid & queue_count = 0 &
  (forall w : write_id do writes[w].state = W_FREE end)
==>
begin
  draining := false;
end;

liveness "every drain can end"
  !draining;

-- Properties over every reachable state

invariant "credit counts agree"
  credit + unsent_chunks() = reserved;

invariant "credits outstanding within the FTL's room"
  room_used() <= ROOM;

invariant "started chunks are in the queue until they leave"
  forall w : write_id do
    writes[w].state = W_ACTIVE -> writes[w].started - writes[w].left = queued_chunks(w)
  end;

invariant "read records within the queue"
  reads_in_use() <= MAX_READS;

invariant "one packet in progress at the FTL"
  filling = (queue_count > 0 & queue[0].sent > 0);

-- Situations the run must reach

cover "done held while its Write has chunks to send"
  done_held();

cover "held Write picked while another Write is pending"
  done_held() & walk_valid & walk_write = done_write & walk_next = 0 &
  exists w : write_id do writes[w].state = W_ACTIVE & writes[w].pending end;

cover "held Write picked past a pending Write with a third Write's chunk in the plan"
  done_held() & walk_valid & walk_write = done_write & walk_next = 0 &
  plan_valid & plan_write != done_write &
  exists w : write_id do w != plan_write & writes[w].state = W_ACTIVE & writes[w].pending end;

cover "early done offered before any chunk left"
  done_valid & ctl = C_RUN & writes[done_write].state = W_ACTIVE & writes[done_write].left = 0;

cover "resolved chunk waits for a credit"
  plan_valid & credit = 0 & ctl = C_RUN & all_issued() & reads_in_use() + plan_reads <= MAX_READS;

cover "every slot reserved"
  reserved = ROOM;

cover "read records all in use"
  reads_in_use() = MAX_READS;

cover "chunks of two Writes started"
  queue_count = 2 & queue[0].write != queue[1].write;

cover "stopped read to be sent as filler"
  ctl = C_STOP & queue_count > 0 & queue[0].sent = queue[0].issued &
  queue[0].issued < queue[0].reads;

cover "packet in progress when the FTL sees the abort"
  ftl = F_DROP & filling;

cover "FTL acknowledges with a packet in progress"
  ftl = F_ACKED & filling;

cover "read request withdrawn by a controller reset"
  plan_valid & plan_asked & ctl = C_STOP;

cover "chunk arrives after the FTL dropped its tags"
  filling & queue[0].age = A_DROPPED;

cover "done offered during a controller reset"
  done_valid & ctl = C_STOP;

cover "media command taken during the abort"
  ftl != F_RUN & exists w : write_id do writes[w].state = W_ACTIVE & !at_ftl[w] & writes[w].pending end;

cover "credits held across the end of a controller reset"
  ctl = C_CLEARED & credit > 0;
