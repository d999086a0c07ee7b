-- Host and controller ring protocol with CQ credit at claim

const
  CQ_SIZE   : 4;
  SQ_SIZE   : 3;
  NUM_SQ    : 2;
  NUM_TAGS  : 4;
  NUM_CID   : 2;
  MAX_READS : 2;
  MAX_CLAIM : 2;

type
  cq_index   : 0..CQ_SIZE-1;
  sq_index   : 0..SQ_SIZE-1;
  sq_id      : scalarset(NUM_SQ);
  tag_id     : scalarset(NUM_TAGS);
  wq_index   : 0..NUM_TAGS-1;
  cid_id     : 0..NUM_CID-1;
  tag_count  : 0..NUM_TAGS;
  slot_count : 0..CQ_SIZE;
  read_index : 0..MAX_READS-1;
  read_count : 0..MAX_READS;
  claim_size : 1..MAX_CLAIM;
  claim_index: 0..MAX_CLAIM-1;
  -- FETCHED: read issued; QUEUED: in the dispatch queue; RELEASED: left it
  tag_state  : enum { FREE, FETCHED, QUEUED, RELEASED };

  entry : record
    p    : boolean;
    sq   : sq_id;
    cid  : cid_id;
    sqhd : sq_index;
  end;

  tag_record : record
    state : tag_state;
    sq    : sq_id;
    slot  : sq_index;
    cid   : cid_id;
    -- ghost: a consume covering the entry was performed
    covered : boolean;
  end;

  read_record : record
    sq       : sq_id;
    size     : claim_size;
    returned : boolean;
    tag      : array [claim_index] of tag_id;
  end;

  cq_write : record
    slot  : cq_index;
    value : entry;
  end;

var
  -- host side
  h_sq_tail    : array [sq_id] of sq_index;
  h_sq_rung    : array [sq_id] of sq_index;
  h_sq_head    : array [sq_id] of sq_index;
  sq_mem       : array [sq_id] of array [sq_index] of cid_id;
  sq_used      : array [sq_id] of array [sq_index] of boolean;
  h_out        : array [sq_id] of array [cid_id] of boolean;
  h_covered    : array [sq_id] of array [cid_id] of boolean;
  h_cq_head    : cq_index;
  h_cq_rung    : cq_index;
  h_cq_phase   : boolean;
  h_owned      : array [cq_index] of boolean;
  h_next_p     : array [cq_index] of boolean;
  cq_mem       : array [cq_index] of entry;
  cq_mem_valid : array [cq_index] of boolean;
  h_unread     : array [cq_index] of boolean;

  -- doorbells on their way to the context store
  sq_db_pend   : array [sq_id] of boolean;
  sq_db_val    : array [sq_id] of sq_index;
  cq_db_pend   : boolean;
  cq_db_val    : cq_index;

  -- context store
  c_sq_tail    : array [sq_id] of sq_index;
  c_sq_fetch   : array [sq_id] of sq_index;
  c_sq_head    : array [sq_id] of sq_index;
  c_cq_tail    : cq_index;
  c_cq_head    : cq_index;
  c_cq_phase   : boolean;
  c_inflight   : slot_count;
  c_blocked    : boolean;

  -- fetch: open reads in issue order, each until its consume is performed
  reads        : array [read_index] of read_record;
  read_open    : read_count;
  c_fatal      : boolean;

  -- tracker: tags, dispatch queue in fetch order and release count
  c_sq_out     : array [sq_id] of tag_count;
  tags         : array [tag_id] of tag_record;
  dq           : array [wq_index] of tag_id;
  dq_count     : tag_count;
  release      : tag_count;

  -- CQ entry writes in flight, in issue order
  wq           : array [wq_index] of cq_write;
  wq_count     : tag_count;

function sq_dist(from_index : sq_index; to_index : sq_index) : sq_index;
begin
  return (to_index + SQ_SIZE - from_index) % SQ_SIZE;
end;

function cq_dist(from_index : cq_index; to_index : cq_index) : cq_index;
begin
  return (to_index + CQ_SIZE - from_index) % CQ_SIZE;
end;

function owned_count() : slot_count;
var n : slot_count;
begin
  n := 0;
  for s : cq_index do
    if h_owned[s] then n := n + 1; endif;
  endfor;
  return n;
end;

function cq_credit() : slot_count;
begin
  return CQ_SIZE - 1 - cq_dist(c_cq_head, c_cq_tail) - c_inflight;
end;

function free_tags() : tag_count;
var n : tag_count;
begin
  n := 0;
  for t : tag_id do
    if tags[t].state = FREE then n := n + 1; endif;
  endfor;
  return n;
end;

procedure clear_tag(t : tag_id);
begin
  tags[t].state := FREE;
  undefine tags[t].sq;
  undefine tags[t].slot;
  undefine tags[t].cid;
  undefine tags[t].covered;
end;

procedure drop_read(i : read_index);
begin
  for j : read_index do
    if j >= i & j + 1 < read_open then
      reads[j] := reads[j + 1];
    endif;
  endfor;
  undefine reads[read_open - 1];
  read_open := read_open - 1;
end;

procedure queue_tag(t : tag_id);
begin
  tags[t].state := QUEUED;
  dq[dq_count] := t;
  dq_count := dq_count + 1;
end;

procedure reset_all();
begin
  for q : sq_id do
    h_sq_tail[q] := 0;
    h_sq_rung[q] := 0;
    h_sq_head[q] := 0;
    for i : sq_index do
      undefine sq_mem[q][i];
      sq_used[q][i] := false;
    endfor;
    for c : cid_id do
      h_out[q][c] := false;
      h_covered[q][c] := false;
    endfor;
    sq_db_pend[q] := false;
    undefine sq_db_val[q];
    c_sq_tail[q] := 0;
    c_sq_fetch[q] := 0;
    c_sq_head[q] := 0;
    c_sq_out[q] := 0;
  endfor;
  h_cq_head := 0;
  h_cq_rung := 0;
  h_cq_phase := true;
  for s : cq_index do
    h_owned[s] := false;
    h_next_p[s] := true;
    undefine cq_mem[s];
    cq_mem_valid[s] := false;
    h_unread[s] := false;
  endfor;
  cq_db_pend := false;
  undefine cq_db_val;
  c_cq_tail := 0;
  c_cq_head := 0;
  c_cq_phase := true;
  c_inflight := 0;
  c_blocked := false;
  undefine reads;
  read_open := 0;
  c_fatal := false;
  for t : tag_id do
    clear_tag(t);
  endfor;
  undefine dq;
  dq_count := 0;
  release := 0;
  undefine wq;
  wq_count := 0;
end;

startstate
begin
  reset_all();
end;

function free_cid(q : sq_id) : 0..NUM_CID;
begin
  for c : cid_id do
    if !h_out[q][c] then return c; endif;
  endfor;
  return NUM_CID;
end;

-- Host writes an SQ entry with a free CID when its own view of the SQ has room
ruleset q : sq_id do
  rule "host submits"
    (h_sq_tail[q] + 1) % SQ_SIZE != h_sq_head[q] & free_cid(q) < NUM_CID
  ==>
  var c : cid_id;
  begin
    c := free_cid(q);
    assert !sq_used[q][h_sq_tail[q]] "host overwrites an SQ entry not yet consumed";
    sq_mem[q][h_sq_tail[q]] := c;
    sq_used[q][h_sq_tail[q]] := true;
    h_out[q][c] := true;
    h_covered[q][c] := false;
    h_sq_tail[q] := (h_sq_tail[q] + 1) % SQ_SIZE;
  end;

  rule "host rings SQ tail doorbell"
    h_sq_rung[q] != h_sq_tail[q]
  ==>
  begin
    sq_db_pend[q] := true;
    sq_db_val[q] := h_sq_tail[q];
    h_sq_rung[q] := h_sq_tail[q];
  end;

  rule "store applies SQ tail doorbell"
    sq_db_pend[q]
  ==>
  begin
    assert sq_dist(c_sq_tail[q], sq_db_val[q])
             <= sq_dist(c_sq_tail[q], (c_sq_head[q] + SQ_SIZE - 1) % SQ_SIZE)
      "SQ tail doorbell passes the head";
    c_sq_tail[q] := sq_db_val[q];
    sq_db_pend[q] := false;
    undefine sq_db_val[q];
  end;
endruleset;

-- Claim takes tags and CQ credit for up to MAX_CLAIM entries in one read, or blocks
-- the CQ. The grant never crosses the ring end.
ruleset q : sq_id; n : claim_size do
  rule "fetch claims entries and issues the read"
    !c_fatal & !c_blocked & read_open < MAX_READS & free_tags() >= n &
    sq_dist(c_sq_fetch[q], c_sq_tail[q]) >= n & c_sq_fetch[q] + n <= SQ_SIZE &
    cq_credit() >= n
  ==>
  var k : 0..MAX_CLAIM;
  begin
    undefine reads[read_open];
    reads[read_open].sq := q;
    reads[read_open].size := n;
    reads[read_open].returned := false;
    k := 0;
    for t : tag_id do
      if k < n & tags[t].state = FREE then
        assert sq_used[q][c_sq_fetch[q]] "fetch reads an entry the host did not submit";
        tags[t].state := FETCHED;
        tags[t].sq := q;
        tags[t].slot := c_sq_fetch[q];
        tags[t].cid := sq_mem[q][c_sq_fetch[q]];
        tags[t].covered := false;
        reads[read_open].tag[k] := t;
        c_sq_fetch[q] := (c_sq_fetch[q] + 1) % SQ_SIZE;
        k := k + 1;
      endif;
    endfor;
    read_open := read_open + 1;
    c_sq_out[q] := c_sq_out[q] + n;
    c_inflight := c_inflight + n;
  end;
endruleset;

ruleset q : sq_id do
  rule "claim finds no CQ credit"
    !c_fatal & !c_blocked & c_sq_fetch[q] != c_sq_tail[q] & cq_credit() = 0
  ==>
  begin
    c_blocked := true;
  end;
endruleset;

function first_unreturned() : read_count;
begin
  for i : read_index do
    if i < read_open then
      if !reads[i].returned then return i; endif;
    endif;
  endfor;
  return MAX_READS;
end;

-- Reads return in issue order; every entry enters the dispatch queue
rule "fetch read returns"
  first_unreturned() < MAX_READS
==>
var i : read_index;
begin
  i := first_unreturned();
  for k : claim_index do
    if k < reads[i].size then queue_tag(reads[i].tag[k]); endif;
  endfor;
  reads[i].returned := true;
end;

-- A read error drops the entry it hits and every later entry of the read. The entries
-- before it were already delivered and stay queued, but no consume covers them. Fetch
-- stops for good, and the host must reset the controller.
ruleset e : claim_index do
  rule "fetch read returns with an error"
    first_unreturned() < MAX_READS & e < reads[first_unreturned()].size
  ==>
  var i : read_index;
      q : sq_id;
  begin
    i := first_unreturned();
    q := reads[i].sq;
    for k : claim_index do
      if k < reads[i].size then
        if k < e then
          queue_tag(reads[i].tag[k]);
        else
          clear_tag(reads[i].tag[k]);
          c_sq_out[q] := c_sq_out[q] - 1;
        endif;
      endif;
    endfor;
    drop_read(i);
    c_fatal := true;
  end;
endruleset;

-- The store performs the oldest consume, and its cons_done adds to the release count
rule "store performs a consume"
  read_open > 0 & reads[0].returned
==>
var q : sq_id;
begin
  q := reads[0].sq;
  c_sq_head[q] := (c_sq_head[q] + reads[0].size) % SQ_SIZE;
  release := release + reads[0].size;
  for k : claim_index do
    if k < reads[0].size then tags[reads[0].tag[k]].covered := true; endif;
  endfor;
  drop_read(0);
end;

-- The queue head leaves only against the release count, and then whatever the PRP
-- walker or the mailbox is doing. A fetch error stops the queue.
rule "dispatch queue head leaves"
  dq_count > 0 & release > 0 & !c_fatal
==>
var t : tag_id;
begin
  t := dq[0];
  assert tags[t].state = QUEUED "dispatch queue holds a tag that is not queued";
  assert tags[t].covered "entry leaves the dispatch queue before the consume that covers it";
  tags[t].state := RELEASED;
  for i : wq_index do
    if i + 1 < dq_count then dq[i] := dq[i + 1]; endif;
  endfor;
  undefine dq[dq_count - 1];
  dq_count := dq_count - 1;
  release := release - 1;
end;

-- Media and firmware finish released commands in any order
ruleset t : tag_id do
  rule "completion engine posts"
    tags[t].state = RELEASED & wq_count < NUM_TAGS
  ==>
  var q : sq_id;
  begin
    q := tags[t].sq;
    assert (c_cq_tail + 1) % CQ_SIZE != c_cq_head "post finds the CQ full";
    assert tags[t].covered "post before the consume that covers the command";
    wq[wq_count].slot := c_cq_tail;
    wq[wq_count].value.p := c_cq_phase;
    wq[wq_count].value.sq := q;
    wq[wq_count].value.cid := tags[t].cid;
    wq[wq_count].value.sqhd := c_sq_head[q];
    wq_count := wq_count + 1;
    c_cq_tail := (c_cq_tail + 1) % CQ_SIZE;
    if c_cq_tail = 0 then c_cq_phase := !c_cq_phase; endif;
    c_inflight := c_inflight - 1;
    c_sq_out[q] := c_sq_out[q] - 1;
    clear_tag(t);
  end;
endruleset;

-- The oldest CQ write reaches host memory
rule "CQ entry write lands"
  wq_count > 0
==>
var s : cq_index;
begin
  s := wq[0].slot;
  assert !h_owned[s] "CQ write to a slot the host has not released";
  assert owned_count() < CQ_SIZE - 1 "CQ write fills the ring";
  assert wq[0].value.p = h_next_p[s] "phase tag differs from the pass parity";
  h_next_p[s] := !h_next_p[s];
  cq_mem[s] := wq[0].value;
  cq_mem_valid[s] := true;
  h_unread[s] := true;
  h_owned[s] := true;
  for i : 0..NUM_TAGS-2 do
    wq[i] := wq[i + 1];
  endfor;
  undefine wq[NUM_TAGS-1];
  wq_count := wq_count - 1;
end;

-- Host consumes strictly by phase
rule "host consumes a completion"
  cq_mem_valid[h_cq_head] & cq_mem[h_cq_head].p = h_cq_phase
==>
var e : entry;
begin
  e := cq_mem[h_cq_head];
  assert h_owned[h_cq_head] "host finds a new phase in a slot it released";
  assert h_out[e.sq][e.cid] "completion for a command that is not outstanding";
  assert sq_dist(h_sq_head[e.sq], e.sqhd) <= sq_dist(h_sq_head[e.sq], h_sq_tail[e.sq])
    "SQHD moves past the host's tail";
  while h_sq_head[e.sq] != e.sqhd do
    h_covered[e.sq][sq_mem[e.sq][h_sq_head[e.sq]]] := true;
    sq_used[e.sq][h_sq_head[e.sq]] := false;
    undefine sq_mem[e.sq][h_sq_head[e.sq]];
    h_sq_head[e.sq] := (h_sq_head[e.sq] + 1) % SQ_SIZE;
  endwhile;
  assert h_covered[e.sq][e.cid] "SQHD does not cover the completed command";
  h_out[e.sq][e.cid] := false;
  h_covered[e.sq][e.cid] := false;
  h_unread[h_cq_head] := false;
  undefine cq_mem[h_cq_head].sq;
  undefine cq_mem[h_cq_head].cid;
  undefine cq_mem[h_cq_head].sqhd;
  h_cq_head := (h_cq_head + 1) % CQ_SIZE;
  if h_cq_head = 0 then h_cq_phase := !h_cq_phase; endif;
end;

-- Host releases consumed slots, several at once
rule "host rings CQ head doorbell"
  h_cq_rung != h_cq_head
==>
begin
  while h_cq_rung != h_cq_head do
    h_owned[h_cq_rung] := false;
    h_cq_rung := (h_cq_rung + 1) % CQ_SIZE;
  endwhile;
  cq_db_pend := true;
  cq_db_val := h_cq_head;
end;

rule "store applies CQ head doorbell"
  cq_db_pend
==>
begin
  assert cq_dist(c_cq_head, cq_db_val) <= cq_dist(c_cq_head, c_cq_tail)
    "CQ head doorbell releases a slot never posted";
  c_cq_head := cq_db_val;
  c_blocked := false;
  cq_db_pend := false;
  undefine cq_db_val;
end;

-- After a fatal error the host clears CC.EN, which empties every queue and tag
rule "host resets the controller after a fatal error"
  c_fatal
==>
begin
  reset_all();
end;

-- Nothing lost or duplicated: every outstanding command is in exactly one place
function out_count(q : sq_id) : 0..NUM_CID;
var n : 0..NUM_CID;
begin
  n := 0;
  for i : cid_id do
    if h_out[q][i] then n := n + 1; endif;
  endfor;
  return n;
end;

function written_count(q : sq_id) : 0..CQ_SIZE+NUM_TAGS;
var n : 0..CQ_SIZE+NUM_TAGS;
begin
  n := 0;
  for i : wq_index do
    if i < wq_count then
      if wq[i].value.sq = q then n := n + 1; endif;
    endif;
  endfor;
  for s : cq_index do
    if h_unread[s] then
      if cq_mem[s].sq = q then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function busy_tags() : tag_count;
var n : tag_count;
begin
  n := 0;
  for t : tag_id do
    if tags[t].state != FREE then n := n + 1; endif;
  endfor;
  return n;
end;

function queued_tags() : tag_count;
var n : tag_count;
begin
  n := 0;
  for t : tag_id do
    if tags[t].state = QUEUED then n := n + 1; endif;
  endfor;
  return n;
end;

invariant "every outstanding command is in exactly one place"
  !c_fatal ->
  forall q : sq_id do
    out_count(q) = sq_dist(c_sq_fetch[q], h_sq_tail[q]) + c_sq_out[q] + written_count(q)
  end;

invariant "promised slots never exceed free slots"
  c_inflight <= CQ_SIZE - 1 - cq_dist(c_cq_head, c_cq_tail);

function claimed() : 0..NUM_SQ*NUM_TAGS;
var n : 0..NUM_SQ*NUM_TAGS;
begin
  n := 0;
  for q : sq_id do n := n + c_sq_out[q]; endfor;
  return n;
end;

invariant "claimed commands match the tags in use"
  claimed() = busy_tags();

invariant "the dispatch queue holds exactly the queued tags"
  dq_count = queued_tags() & release <= dq_count;

-- Situations the run must reach

cover "an entry waits in the dispatch queue for its consume"
  exists t : tag_id do tags[t].state = QUEUED & !tags[t].covered end;

cover "released entries wait behind one no consume covers"
  dq_count > 1 & release > 0 & !tags[dq[0]].covered;

cover "two reads open with the older one returned"
  read_open = MAX_READS & reads[0].returned;

cover "claim blocked by CQ credit"
  c_blocked;
