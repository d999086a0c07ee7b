-- Completion path, cycle by cycle

const
  NUM_TAGS    : 2;
  FENCE_DEPTH : 2;
  MAX_WRITES  : 2;
  SKID_DEPTH  : 2;
  ENTRY_DEPTH : 2;
  COUNT_MOD   : 4;
  COUNT_HALF  : 2;
  POST_RSP    : 1;
  POST_LAST   : 2;

type
  tag_id      : scalarset(NUM_TAGS);
  count_value : 0..COUNT_MOD-1;
  write_count : 0..MAX_WRITES;
  burst_count : 0..2;
  source      : enum { SRC_M2H, SRC_CQ, SRC_MSG };
  cmd_kind    : enum { K_NONE, K_READ, K_FW };
  -- one burst of two beats, or two bursts of one beat split at a host page
  geometry    : enum { G_LONG, G_SPLIT };
  life_state  : enum { L_FREE, L_EXEC, L_OFFER, L_REQ, L_CREQ, L_ENTRY, L_AW, L_WRITTEN };
  m2h_state   : enum { M_IDLE, M_STREAM, M_DROP };
  store_op    : enum { OP_NONE, OP_POST };
  irq_state   : enum { I_IDLE, I_READ, I_SEND };

  beat_record : record
    tag   : tag_id;
    last  : boolean;
    drop  : boolean;   -- first beat of a packet whose tag was not at the FTL
    stray : boolean;   -- ghost: the FTL sent it for a tag it does not hold
  end;

  fence_record : record
    tag    : tag_id;
    fence  : count_value;
    before : write_count;   -- ghost: writes issued before the done and not yet acknowledged
  end;

  write_record : record
    src : source;
    tag : tag_id;
  end;

  entry_record : record
    tag : tag_id;
    fw  : boolean;
  end;

var
  -- commands, as the rest of the controller and the models see them
  kind          : array [tag_id] of cmd_kind;
  geo           : array [tag_id] of geometry;
  sent          : array [tag_id] of burst_count;
  life          : array [tag_id] of life_state;
  aw_done_count : array [tag_id] of burst_count;
  ack_done_count: array [tag_id] of burst_count;
  data_failed   : array [tag_id] of boolean;

  -- FTL and firmware outputs, held until taken
  ftl_beat_valid: boolean;
  ftl_beat      : beat_record;
  ftl_open      : boolean;
  ftl_open_tag  : tag_id;
  ftl_done_valid: boolean;
  ftl_done_tag  : tag_id;
  fw_post_valid : boolean;
  fw_post_tag   : tag_id;

  -- PRP walker: one list pool slot and its owner, and the slot flag of each tag
  pool_busy     : boolean;
  pool_tag      : tag_id;
  in_pool       : array [tag_id] of boolean;

  -- M2H tags at the FTL, port packet, input skid, packet walk and done path
  at_ftl        : array [tag_id] of boolean;
  port_open     : boolean;
  port_tag      : tag_id;
  skid          : array [0..SKID_DEPTH-1] of beat_record;
  skid_count    : 0..SKID_DEPTH;
  m2h           : m2h_state;
  m2h_tag       : tag_id;
  m2h_aw0       : boolean;
  m2h_aw1       : boolean;
  m2h_burst     : 0..1;
  m2h_beat      : 0..1;
  m2h_finished  : boolean;
  m2h_w_valid   : boolean;
  m2h_w_last    : boolean;
  done_pass     : boolean;
  held_valid    : boolean;
  held_tag      : tag_id;
  held_left     : 0..SKID_DEPTH+1;
  done_valid    : boolean;
  done_out      : fence_record;

  -- write unit and host
  aw_reg_valid  : boolean;
  write_pointer : 0..2;
  order_queue   : array [0..MAX_WRITES-1] of source;
  order_count   : write_count;
  pending_queue : array [0..MAX_WRITES-1] of write_record;
  pending_count : write_count;
  issue_count   : count_value;
  ack_count     : count_value;
  wr_err_valid  : boolean;
  wr_err_tag    : tag_id;
  host_aw       : write_count;
  host_w        : write_count;

  -- tracker completion requests
  error_bit     : array [tag_id] of boolean;
  fence_queue   : array [0..FENCE_DEPTH-1] of fence_record;
  fence_count   : 0..FENCE_DEPTH;
  fw_hold_valid : boolean;
  fw_hold_tag   : tag_id;
  creq_pointer  : 0..2;
  win_valid     : boolean;
  win_data      : boolean;
  win_tag       : tag_id;
  win_fw        : boolean;
  creq_valid    : boolean;
  creq_tag      : tag_id;
  creq_dte      : boolean;
  creq_fw       : boolean;

  -- queue context store
  store_pick    : store_op;
  store_busy    : store_op;
  store_step    : 0..POST_LAST;

  -- completion engine
  post_wait     : boolean;
  entry_queue   : array [0..ENTRY_DEPTH-1] of entry_record;
  entry_count   : 0..ENTRY_DEPTH;
  cq_aw_done    : boolean;
  cq_w_done     : boolean;
  irq_evt_valid : boolean;
  tag_free_valid: boolean;
  tag_free_tag  : tag_id;

  -- interrupt unit
  irq_pending   : boolean;
  irq           : irq_state;
  msg_aw_done   : boolean;
  msg_w_done    : boolean;

  -- ghost: a CQ entry AW was accepted after the last message AW
  entry_unreported : boolean;

  -- ghost: no new commands start, so every busy tag must finish
  draining      : boolean;


-- Command geometry

function beats_of(t : tag_id) : burst_count;
begin
  return 2;
end;

function bursts_of(t : tag_id) : burst_count;
begin
  if kind[t] != K_READ then return 0; endif;
  if geo[t] = G_SPLIT then return 2; endif;
  return 1;
end;

function burst_beats(t : tag_id; b : 0..1) : burst_count;
begin
  if geo[t] = G_LONG then return 2; endif;
  return 1;
end;

-- Pick the lowest request at or above the pointer, else the lowest
function rr_pick(r0 : boolean; r1 : boolean; r2 : boolean; p : 0..2) : 0..3;
var r : array [0..2] of boolean;
begin
  r[0] := r0;
  r[1] := r1;
  r[2] := r2;
  for i : 0..2 do
    if i >= p & r[i] then return i; endif;
  endfor;
  for i : 0..2 do
    if r[i] then return i; endif;
  endfor;
  return 3;
end;

function count_diff(a : count_value; b : count_value) : count_value;
begin
  return (a + COUNT_MOD - b) % COUNT_MOD;
end;

procedure clear_tag(t : tag_id);
begin
  kind[t] := K_NONE;
  undefine geo[t];
  sent[t] := 0;
  life[t] := L_FREE;
  aw_done_count[t] := 0;
  ack_done_count[t] := 0;
  data_failed[t] := false;
  error_bit[t] := false;
  in_pool[t] := false;
end;


startstate
begin
  for t : tag_id do
    clear_tag(t);
    at_ftl[t] := false;
  endfor;

  ftl_beat_valid := false;
  undefine ftl_beat;
  ftl_open := false;
  undefine ftl_open_tag;
  ftl_done_valid := false;
  undefine ftl_done_tag;
  fw_post_valid := false;
  undefine fw_post_tag;

  pool_busy := false;
  undefine pool_tag;
  port_open := false;
  undefine port_tag;
  undefine skid;
  skid_count := 0;
  m2h := M_IDLE;
  undefine m2h_tag;
  m2h_aw0 := false;
  m2h_aw1 := false;
  m2h_burst := 0;
  m2h_beat := 0;
  m2h_finished := false;
  m2h_w_valid := false;
  m2h_w_last := false;
  done_pass := false;
  held_valid := false;
  undefine held_tag;
  held_left := 0;
  done_valid := false;
  undefine done_out;

  aw_reg_valid := false;
  write_pointer := 0;
  undefine order_queue;
  order_count := 0;
  undefine pending_queue;
  pending_count := 0;
  issue_count := 0;
  ack_count := 0;
  wr_err_valid := false;
  undefine wr_err_tag;
  host_aw := 0;
  host_w := 0;

  undefine fence_queue;
  fence_count := 0;
  fw_hold_valid := false;
  undefine fw_hold_tag;
  creq_pointer := 0;
  win_valid := false;
  win_data := false;
  undefine win_tag;
  win_fw := false;
  creq_valid := false;
  undefine creq_tag;
  creq_dte := false;
  creq_fw := false;

  store_pick := OP_NONE;
  store_busy := OP_NONE;
  store_step := 0;

  post_wait := false;
  undefine entry_queue;
  entry_count := 0;
  cq_aw_done := false;
  cq_w_done := false;
  irq_evt_valid := false;
  tag_free_valid := false;
  undefine tag_free_tag;

  irq_pending := false;
  irq := I_IDLE;
  msg_aw_done := false;
  msg_w_done := false;

  entry_unreported := false;
  draining := false;
end;


-- One clock edge
-- The host inputs of the cycle are the parameters: AW ready, W ready and a B response
-- (0 none, 1 OKAY, 2 SLVERR). The host answers in order, once both the AW and the last
-- W beat of the oldest write arrived, and fails only data writes, because a failed CQ
-- or MSI-X write is fatal.

function host_can_answer(bresp : 0..2) : boolean;
begin
  if bresp = 0 then return true; endif;
  if host_aw = 0 | host_w = 0 | pending_count = 0 then return false; endif;
  return bresp = 1 | pending_queue[0].src = SRC_M2H;
end;

procedure clock(aw_ready : boolean; w_ready : boolean; bresp : 0..2);
  var
    m2h_aw_valid : boolean;
    cq_aw_valid  : boolean;
    msg_aw_valid : boolean;
    aw_open      : boolean;
    aw_grant     : 0..3;
    aw_load      : boolean;
    aw_source    : source;
    m2h_aw_take  : boolean;
    cq_aw_take   : boolean;
    msg_aw_take  : boolean;
    w_head       : source;
    w_offer      : boolean;
    w_last       : boolean;
    w_take       : boolean;
    m2h_w_take   : boolean;
    cq_w_take    : boolean;
    msg_w_take   : boolean;
    b_take       : boolean;
    b_write      : write_record;
    port_take    : boolean;
    burst_ok     : boolean;
    burst_end    : boolean;
    emit         : boolean;
    was_finished : boolean;
    done_take    : boolean;
    done_accept  : boolean;
    new_drop     : boolean;
    discard      : boolean;
    discard_last : boolean;
    leave        : boolean;
    slot_free    : boolean;
    slot_tag     : tag_id;
    fence_take   : boolean;
    out_free     : boolean;
    bypass_go    : boolean;
    hold_new     : boolean;
    held_go      : boolean;
    go_tag       : tag_id;
    go_before    : write_count;
    go_fence     : count_value;
    held_count   : 0..SKID_DEPTH+1;
    pending_old  : boolean;
    posted       : entry_record;
    done_old     : fence_record;
    released     : boolean;
    creq_grant   : 0..3;
    win_open     : boolean;
    win_load     : boolean;
    win_new_tag  : tag_id;
    out_open     : boolean;
    table_read   : boolean;
    fw_accept    : boolean;
    post_valid   : boolean;
    post_start   : boolean;
    post_rsp     : boolean;
    creq_ready   : boolean;
    store_free   : boolean;
    store_grant  : boolean;
    head_pop     : boolean;
    head         : entry_record;
    evt_in       : boolean;
    free_in      : boolean;
    free_tag     : tag_id;
    t            : tag_id;
  begin
    ----------------------------------------------------------------------------
    -- Sample the cycle

    -- Pick a whole write round robin
    m2h_aw_valid := false;
    if m2h = M_STREAM then
      m2h_aw_valid := !m2h_aw0 | (geo[m2h_tag] = G_SPLIT & !m2h_aw1);
    endif;
    cq_aw_valid := entry_count > 0 & !cq_aw_done;
    msg_aw_valid := irq = I_SEND & !msg_aw_done;
    aw_open := !aw_reg_valid & order_count < MAX_WRITES & pending_count < MAX_WRITES;
    aw_grant := rr_pick(m2h_aw_valid, cq_aw_valid, msg_aw_valid, write_pointer);
    aw_load := aw_open & aw_grant != 3;
    m2h_aw_take := aw_load & aw_grant = 0;
    cq_aw_take := aw_load & aw_grant = 1;
    msg_aw_take := aw_load & aw_grant = 2;
    if aw_grant = 0 then aw_source := SRC_M2H;
    elsif aw_grant = 1 then aw_source := SRC_CQ;
    else aw_source := SRC_MSG;
    endif;

    -- Take W beats in AW order
    w_offer := false;
    w_last := true;
    w_head := SRC_M2H;
    if order_count > 0 then
      w_head := order_queue[0];
      if w_head = SRC_M2H then
        w_offer := m2h_w_valid;
        w_last := m2h_w_last;
      elsif w_head = SRC_CQ then
        w_offer := entry_count > 0 & !cq_w_done;
      else
        w_offer := irq = I_SEND & !msg_w_done;
      endif;
    endif;
    w_take := w_offer & w_ready;
    m2h_w_take := w_take & w_head = SRC_M2H;
    cq_w_take := w_take & w_head = SRC_CQ;
    msg_w_take := w_take & w_head = SRC_MSG;

    -- Take a B response
    b_take := bresp != 0;
    if b_take then
      assert pending_count > 0 "B response with no write outstanding";
      b_write := pending_queue[0];
    endif;

    -- Drop a packet whose first beat names a tag not at the FTL. The check is made at
    -- the port, so that a packet taken before its tag's media command transfer is
    -- dropped even when the transfer comes while the packet waits in the skid buffer.
    port_take := ftl_beat_valid & skid_count < SKID_DEPTH;
    new_drop := false;
    if port_take & !port_open then
      new_drop := !at_ftl[ftl_beat.tag];
    endif;

    -- Walk the M2H packet
    emit := false;
    burst_end := false;
    was_finished := m2h_finished;
    if m2h = M_STREAM then
      if m2h_burst = 0 then burst_ok := m2h_aw0; else burst_ok := m2h_aw1; endif;
      emit := !m2h_finished & burst_ok & (!m2h_w_valid | m2h_w_take) & skid_count > 0;
      if emit then
        assert skid[0].tag = m2h_tag "beat of another tag inside a packet";
        burst_end := m2h_beat + 1 = burst_beats(m2h_tag, m2h_burst);
        assert skid[0].last = (burst_end & (m2h_burst = 1 | geo[m2h_tag] != G_SPLIT))
          "packet end differs from the resolved length";
        assert !skid[0].stray "beat of a packet naming a tag not at the FTL written to the host";
      endif;
    endif;

    -- Discard a dropped packet a beat a cycle
    discard := m2h = M_DROP & skid_count > 0;
    discard_last := false;
    if discard then
      assert skid[0].tag = m2h_tag "beat of another tag inside a dropped packet";
      discard_last := skid[0].last;
    endif;
    leave := emit | discard;

    -- Forward a done once every beat taken before it is behind an issued AW
    done_take := ftl_done_valid & !held_valid & done_pass;
    done_accept := false;
    if done_take then done_accept := at_ftl[ftl_done_tag]; endif;
    fence_take := done_valid & fence_count < FENCE_DEPTH;
    if done_valid then done_old := done_out; endif;
    out_free := !done_valid | fence_take;
    bypass_go := done_accept & skid_count = 0 & !port_take & out_free;
    hold_new := done_accept & !bypass_go;
    held_go := held_valid & held_left = 0 & out_free;
    if bypass_go then go_tag := ftl_done_tag; endif;
    if held_go then go_tag := held_tag; endif;
    if bypass_go | held_go then
      assert aw_done_count[go_tag] = bursts_of(go_tag)
        "done forwarded before the AW of every data burst of its tag";
      go_before := count_diff(issue_count, ack_count);
    endif;
    go_fence := issue_count;
    held_count := skid_count + (port_take ? 1 : 0) - (leave ? 1 : 0);

    -- Release the fence head and pick a request source round robin
    released := false;
    if fence_count > 0 then
      released := count_diff(ack_count, fence_queue[0].fence) < COUNT_HALF;
      assert released = (fence_queue[0].before = 0)
        "fence compare disagrees with the writes still outstanding (counter wrap)";
    endif;
    -- PRP rejections are not generated, so their request is low
    creq_grant := rr_pick(released, fw_hold_valid, false, creq_pointer);
    win_open := !win_valid | win_data;
    win_load := win_open & creq_grant != 3;
    if creq_grant = 0 then win_new_tag := fence_queue[0].tag;
    elsif creq_grant = 1 then win_new_tag := fw_hold_tag;
    endif;
    fw_accept := fw_post_valid & !fw_hold_valid;

    -- Run the store port and the post handshake
    post_valid := creq_valid & !post_wait & entry_count < ENTRY_DEPTH;
    post_start := store_pick = OP_POST;
    if post_start then
      assert post_valid "post request withdrawn before the store took it";
    endif;
    post_rsp := store_busy = OP_POST & store_step = POST_RSP;
    if post_rsp then
      assert post_wait "post response with no post open";
    endif;
    creq_ready := post_rsp & post_wait;
    if creq_ready then
      posted.tag := creq_tag;
      posted.fw := creq_fw;
    endif;
    out_open := !creq_valid | creq_ready;
    table_read := win_valid & !win_data & out_open;
    store_free := (store_busy = OP_NONE & store_pick = OP_NONE) |
                  (store_busy = OP_POST & store_step = POST_LAST);
    store_grant := store_free & post_valid;

    -- Retire the head entry once AW and W were both taken
    head_pop := false;
    if entry_count > 0 then
      head := entry_queue[0];
      head_pop := (cq_aw_done | cq_aw_take) & (cq_w_done | cq_w_take);
    endif;

    evt_in := irq_evt_valid;
    pending_old := irq_pending;
    free_in := tag_free_valid;
    if free_in then free_tag := tag_free_tag; endif;

    -- Free the list slot with the tag release
    slot_free := free_in;
    if slot_free then slot_tag := free_tag; endif;

    ----------------------------------------------------------------------------
    -- Check the writes and releases of the cycle

    if cq_aw_take then
      assert life[head.tag] = L_ENTRY "CQ entry AW for a tag not posted, or twice";
      assert ack_done_count[head.tag] = bursts_of(head.tag)
        "CQ entry AW before every data write of its command was acknowledged";
      life[head.tag] := L_AW;
    endif;

    if msg_aw_take then
      assert entry_unreported "MSI-X message AW with no entry AW before it";
    endif;

    if m2h_aw_take then
      assert aw_done_count[m2h_tag] < bursts_of(m2h_tag) "data AW beyond the resolved bursts";
      if in_pool[m2h_tag] then
        assert pool_busy & pool_tag = m2h_tag "burst address from a list slot its tag does not own";
      endif;
    endif;

    if win_load & creq_grant = 0 then
      t := win_new_tag;
      assert life[t] = L_REQ "fence release for a tag without a media done";
      assert ack_done_count[t] = bursts_of(t)
        "completion released before every data write of its tag was acknowledged";
      assert (error_bit[t] | (wr_err_valid & wr_err_tag = t)) = data_failed[t]
        "error bit not final when the completion request is released";
    endif;

    ----------------------------------------------------------------------------
    -- Host memory

    if aw_reg_valid & aw_ready then host_aw := host_aw + 1; endif;
    if w_take & w_last then host_w := host_w + 1; endif;
    if b_take then
      host_aw := host_aw - 1;
      host_w := host_w - 1;
    endif;

    ----------------------------------------------------------------------------
    -- Write unit

    -- Retire the oldest write on its response
    if b_take then
      for i : 0..MAX_WRITES-1 do
        if i + 1 < pending_count then
          pending_queue[i] := pending_queue[i + 1];
        else
          undefine pending_queue[i];
        endif;
      endfor;
      pending_count := pending_count - 1;
      ack_count := (ack_count + 1) % COUNT_MOD;
      if b_write.src = SRC_M2H then
        t := b_write.tag;
        assert life[t] = L_EXEC | life[t] = L_OFFER | life[t] = L_REQ
          "data write response for a tag with no data outstanding";
        ack_done_count[t] := ack_done_count[t] + 1;
        if bresp = 2 then data_failed[t] := true; endif;
      endif;
    endif;

    -- Mark the tag in the cycle the count shows the response
    if wr_err_valid then
      error_bit[wr_err_tag] := true;
    endif;
    wr_err_valid := bresp = 2;
    if bresp = 2 then
      wr_err_tag := b_write.tag;
    else
      undefine wr_err_tag;
    endif;

    -- Retire the W order entry with the last beat
    if w_take & w_last then
      for i : 0..MAX_WRITES-1 do
        if i + 1 < order_count then
          order_queue[i] := order_queue[i + 1];
        else
          undefine order_queue[i];
        endif;
      endfor;
      order_count := order_count - 1;
    endif;

    -- Accept a write
    if aw_load then
      assert order_count < MAX_WRITES & pending_count < MAX_WRITES "write queue overflow";
      order_queue[order_count] := aw_source;
      order_count := order_count + 1;
      pending_queue[pending_count].src := aw_source;
      if m2h_aw_take then
        pending_queue[pending_count].tag := m2h_tag;
        aw_done_count[m2h_tag] := aw_done_count[m2h_tag] + 1;
      else
        undefine pending_queue[pending_count].tag;
      endif;
      pending_count := pending_count + 1;
      issue_count := (issue_count + 1) % COUNT_MOD;
      write_pointer := (aw_grant + 1) % 3;
      aw_reg_valid := true;
    elsif aw_ready then
      aw_reg_valid := false;
    endif;
    assert count_diff(issue_count, ack_count) <= MAX_WRITES
      "more writes outstanding than the limit";

    ----------------------------------------------------------------------------
    -- M2H

    -- Step the packet
    if m2h = M_STREAM then
      if m2h_aw_take then
        if m2h_aw0 then m2h_aw1 := true; else m2h_aw0 := true; endif;
      endif;
      if emit then
        if burst_end then
          if m2h_burst = 0 & geo[m2h_tag] = G_SPLIT then
            m2h_burst := 1;
            m2h_beat := 0;
          else
            m2h_finished := true;
          endif;
        else
          m2h_beat := m2h_beat + 1;
        endif;
      endif;
      if was_finished then
        m2h := M_IDLE;
        undefine m2h_tag;
        m2h_aw0 := false;
        m2h_aw1 := false;
        m2h_burst := 0;
        m2h_beat := 0;
        m2h_finished := false;
      endif;
    elsif m2h = M_DROP then
      if discard_last then
        m2h := M_IDLE;
        undefine m2h_tag;
      endif;
    elsif skid_count > 0 then
      t := skid[0].tag;
      m2h_tag := t;
      if skid[0].drop then
        m2h := M_DROP;
      else
        assert !skid[0].stray "packet naming a tag not at the FTL resolved for a host write";
        assert kind[t] = K_READ & (life[t] = L_EXEC | life[t] = L_OFFER | life[t] = L_REQ)
          "stream beat for a tag that is not a Read in progress";
        m2h := M_STREAM;
      endif;
    endif;

    -- Load the W register
    if emit then
      m2h_w_valid := true;
      m2h_w_last := burst_end;
    elsif m2h_w_take then
      m2h_w_valid := false;
      m2h_w_last := false;
    endif;

    -- Move beats through the input skid
    if leave then
      for i : 0..SKID_DEPTH-1 do
        if i + 1 < skid_count then
          skid[i] := skid[i + 1];
        else
          undefine skid[i];
        endif;
      endfor;
      skid_count := skid_count - 1;
    endif;
    if port_take then
      skid[skid_count] := ftl_beat;
      skid[skid_count].drop := new_drop;
      skid_count := skid_count + 1;
      if ftl_beat.last then
        port_open := false;
        undefine port_tag;
      elsif !port_open then
        port_open := true;
        port_tag := ftl_beat.tag;
      endif;
      ftl_beat_valid := false;
      undefine ftl_beat;
    endif;

    -- Hold a done whose beats are not yet covered
    if hold_new then
      held_valid := true;
      held_tag := ftl_done_tag;
      held_left := held_count;
    elsif held_go then
      held_valid := false;
      undefine held_tag;
      held_left := 0;
    elsif held_valid & held_left > 0 & leave then
      held_left := held_left - 1;
    endif;

    -- Take the done from the FTL; ready follows valid by a cycle and stays low while a
    -- packet of the offered tag is in progress at the port
    done_pass := false;
    if ftl_done_valid & !done_take then
      done_pass := true;
      if port_open then done_pass := port_tag != ftl_done_tag; endif;
    endif;
    if done_take then
      t := ftl_done_tag;
      if done_accept then
        assert kind[t] = K_READ & life[t] = L_OFFER
          "media done accepted for a command that is not waiting for one";
        life[t] := L_REQ;
        at_ftl[t] := false;
      else
        assert !(kind[t] = K_READ & life[t] = L_OFFER) "media done of a command at the FTL dropped";
      endif;
      ftl_done_valid := false;
      undefine ftl_done_tag;
    endif;

    -- Load the done output with the issue count as fence
    if bypass_go | held_go then
      done_valid := true;
      done_out.tag := go_tag;
      done_out.fence := go_fence;
      done_out.before := go_before;
    elsif fence_take then
      done_valid := false;
      undefine done_out;
    endif;
    if done_valid & b_take & done_out.before > 0 then
      done_out.before := done_out.before - 1;
    endif;

    ----------------------------------------------------------------------------
    -- Tracker

    -- Pop the released head, then push the new done
    if win_load & creq_grant = 0 then
      for i : 0..FENCE_DEPTH-1 do
        if i + 1 < fence_count then
          fence_queue[i] := fence_queue[i + 1];
        else
          undefine fence_queue[i];
        endif;
      endfor;
      fence_count := fence_count - 1;
    endif;
    if fence_take then
      assert fence_count < FENCE_DEPTH "fence FIFO overflow";
      fence_queue[fence_count] := done_old;
      fence_count := fence_count + 1;
    endif;
    if b_take then
      for i : 0..FENCE_DEPTH-1 do
        if i < fence_count then
          if fence_queue[i].before > 0 then
            fence_queue[i].before := fence_queue[i].before - 1;
          endif;
        endif;
      endfor;
    endif;

    -- Hold one firmware post
    if fw_accept then
      assert life[fw_post_tag] = L_OFFER "firmware post for a tag not at firmware";
      life[fw_post_tag] := L_REQ;
      fw_hold_valid := true;
      fw_hold_tag := fw_post_tag;
      fw_post_valid := false;
      undefine fw_post_tag;
    elsif win_load & creq_grant = 1 then
      fw_hold_valid := false;
      undefine fw_hold_tag;
    endif;

    -- Present the request with the status sampled after the table read
    if win_data then
      assert life[win_tag] = L_REQ "completion request for a tag already requested";
      life[win_tag] := L_CREQ;
      creq_valid := true;
      creq_tag := win_tag;
      creq_dte := error_bit[win_tag];
      creq_fw := win_fw;
      assert creq_dte = data_failed[win_tag]
        "status differs from Data Transfer Error exactly when a data write failed";
    elsif creq_ready then
      creq_valid := false;
      undefine creq_tag;
      creq_dte := false;
      creq_fw := false;
    endif;

    -- Move the winner into the table read stage
    if win_open then
      win_valid := creq_grant != 3;
      if win_load then
        win_tag := win_new_tag;
        win_fw := creq_grant = 1;
        creq_pointer := (creq_grant + 1) % 3;
      else
        undefine win_tag;
        win_fw := false;
      endif;
    endif;
    win_data := table_read;

    ----------------------------------------------------------------------------
    -- Store

    if store_pick != OP_NONE then
      store_busy := store_pick;
      store_step := 1;
      store_pick := OP_NONE;
    elsif store_busy != OP_NONE then
      if store_free then
        store_busy := OP_NONE;
        store_step := 0;
      else
        store_step := store_step + 1;
      endif;
    endif;
    if store_grant then
      store_pick := OP_POST;
    endif;

    ----------------------------------------------------------------------------
    -- Completion engine

    if creq_ready then
      post_wait := false;
    elsif post_start then
      post_wait := true;
    endif;

    -- Queue the posted entry behind the one being written
    if head_pop then
      for i : 0..ENTRY_DEPTH-1 do
        if i + 1 < entry_count then
          entry_queue[i] := entry_queue[i + 1];
        else
          undefine entry_queue[i];
        endif;
      endfor;
      entry_count := entry_count - 1;
      assert life[head.tag] = L_AW "entry retired before its AW";
      life[head.tag] := L_WRITTEN;
    endif;
    if creq_ready then
      assert entry_count < ENTRY_DEPTH "entry queue overflow";
      assert life[posted.tag] = L_CREQ "post response for a tag not requested";
      life[posted.tag] := L_ENTRY;
      entry_queue[entry_count] := posted;
      entry_count := entry_count + 1;
    endif;

    cq_aw_done := !head_pop & (cq_aw_done | cq_aw_take);
    cq_w_done := !head_pop & (cq_w_done | cq_w_take);
    irq_evt_valid := cq_aw_take;
    tag_free_valid := head_pop;
    if head_pop then
      tag_free_tag := head.tag;
    else
      undefine tag_free_tag;
    endif;

    ----------------------------------------------------------------------------
    -- Interrupt unit

    -- Clear pending when the message AW is taken, even against an event that cycle
    if msg_aw_take then
      irq_pending := false;
    elsif evt_in then
      irq_pending := true;
    endif;

    if irq = I_IDLE then
      if pending_old then irq := I_READ; endif;
    elsif irq = I_READ then
      irq := I_SEND;
      msg_aw_done := false;
      msg_w_done := false;
    else
      if (msg_aw_done | msg_aw_take) & (msg_w_done | msg_w_take) then
        irq := I_IDLE;
        msg_aw_done := false;
        msg_w_done := false;
      else
        msg_aw_done := msg_aw_done | msg_aw_take;
        msg_w_done := msg_w_done | msg_w_take;
      endif;
    endif;

    if cq_aw_take then entry_unreported := true; endif;
    if msg_aw_take then entry_unreported := false; endif;

    ----------------------------------------------------------------------------
    -- Free the tag released last cycle

    if slot_free then
      if pool_busy & pool_tag = slot_tag then
        pool_busy := false;
        undefine pool_tag;
      endif;
    endif;
    if free_in then
      assert life[free_tag] = L_WRITTEN "tag freed twice, or before its entry was written";
      clear_tag(free_tag);
    endif;
  end;

-- Environment: new commands, FTL and firmware
-- An input event is applied after the clock edge, so it sees which of its held outputs
-- were taken and offers the next one for the following cycle. A Read starts with its
-- media command transfer, which sets the tag at the FTL from the next cycle on.

const
  EV_READ_LONG  : 0;
  EV_READ_SPLIT : 1;
  EV_FW_CMD     : 2;
  EV_PACKET     : 3;
  EV_DONE       : 4;
  EV_FW_POST    : 5;

type
  tag_event : EV_READ_LONG..EV_FW_POST;

-- The FTL holds a Read from its media command transfer until its done is accepted
function held_by_ftl(t : tag_id) : boolean;
begin
  return kind[t] = K_READ & (life[t] = L_EXEC | life[t] = L_OFFER);
end;

-- A dropped packet naming the tag still waits in the skid buffer
function stray_waits(t : tag_id) : boolean;
begin
  for i : 0..SKID_DEPTH-1 do
    if i < skid_count then
      if skid[i].stray & skid[i].tag = t then return true; endif;
    endif;
  endfor;
  return false;
end;

-- A cheap test on the state before the edge, so that most rules are off. While
-- draining, the only command that starts is a Read sent to the FTL on a free tag
-- that a dropped packet named, while that packet still waits in the skid buffer.
function event_possible(e : tag_event; t : tag_id) : boolean;
begin
  if e <= EV_READ_SPLIT then return life[t] = L_FREE & (!draining | stray_waits(t)); endif;
  if e = EV_FW_CMD then return life[t] = L_FREE & !draining; endif;
  if e = EV_PACKET then return kind[t] = K_READ & life[t] = L_EXEC & sent[t] = 0; endif;
  if e = EV_DONE then return kind[t] = K_READ & life[t] = L_EXEC; endif;
  return kind[t] = K_FW & life[t] = L_EXEC;
end;

function event_allowed(e : tag_event; t : tag_id) : boolean;
begin
  if !event_possible(e, t) then return false; endif;
  switch e
    case EV_PACKET:
      return !ftl_open & !ftl_beat_valid;
    case EV_DONE:
      -- a Read ends only after the last beat of its packet was accepted
      return !ftl_done_valid & sent[t] = beats_of(t) & !(ftl_open & ftl_open_tag = t) &
             !(ftl_beat_valid & ftl_beat.tag = t);
    case EV_FW_POST:
      return !fw_post_valid;
  endswitch;
  return true;
end;

procedure offer_beat(t : tag_id; last : boolean; stray : boolean);
begin
  ftl_beat_valid := true;
  ftl_beat.tag := t;
  ftl_beat.last := last;
  undefine ftl_beat.drop;
  ftl_beat.stray := stray;
  ftl_open := !last;
  if last then
    undefine ftl_open_tag;
  else
    ftl_open_tag := t;
  endif;
end;

procedure apply_event(e : tag_event; t : tag_id);
begin
  switch e
    case EV_READ_LONG, EV_READ_SPLIT:
      kind[t] := K_READ;
      if e = EV_READ_LONG then geo[t] := G_LONG; else geo[t] := G_SPLIT; endif;
      if e = EV_READ_SPLIT & !pool_busy then
        pool_busy := true;
        pool_tag := t;
        in_pool[t] := true;
      endif;
      error_bit[t] := false;
      at_ftl[t] := true;
      life[t] := L_EXEC;
    case EV_FW_CMD:
      kind[t] := K_FW;
      error_bit[t] := false;
      life[t] := L_EXEC;
    case EV_PACKET:
      sent[t] := 1;
      offer_beat(t, beats_of(t) = 1, false);
    case EV_DONE:
      ftl_done_valid := true;
      ftl_done_tag := t;
      life[t] := L_OFFER;
    case EV_FW_POST:
      fw_post_valid := true;
      fw_post_tag := t;
      life[t] := L_OFFER;
  endswitch;
end;

procedure next_beat();
var t : tag_id;
begin
  t := ftl_open_tag;
  sent[t] := sent[t] + 1;
  offer_beat(t, sent[t] = beats_of(t), false);
end;

-- Clock edges with the inputs of the cycle
-- Host inputs: one ready for AW and W, and a B response (0 none, 1 OKAY, 2 SLVERR). At
-- most one FTL, firmware or command event joins a cycle.

ruleset bus_ready : boolean; bresp : 0..2 do
  rule "clock"
    host_can_answer(bresp)
  ==>
  begin
    clock(bus_ready, bus_ready, bresp);
  end;

  rule "clock, FTL sends the next beat"
    host_can_answer(bresp) & ftl_open
  ==>
  begin
    clock(bus_ready, bus_ready, bresp);
    if ftl_open & !ftl_beat_valid then next_beat(); endif;
  end;

  ruleset e : tag_event; t : tag_id do
    rule "clock with an event"
      host_can_answer(bresp) & event_possible(e, t)
    ==>
    begin
      clock(bus_ready, bus_ready, bresp);
      if event_allowed(e, t) then apply_event(e, t); endif;
    end;
  endruleset;
endruleset;

-- Drain from any state
-- While draining, no command starts. A tag that can never finish then leaves a state in
-- which no rule changes anything, which the stuttering deadlock check reports. The drain
-- ends only once every tag is free and the path is empty, so an idle path is no deadlock.
-- A drain may begin with one FTL fault: a packet or a done naming a tag that the FTL
-- does not hold, or the done of a Read whose packet is in progress at the port. Every
-- drained state is also reached without draining, so this tries each fault in every
-- state, and the deadlock check still sees a finite drain.

rule "start draining"
  !draining
==>
begin
  draining := true;
end;

ruleset t : tag_id do
  rule "start draining after a packet naming a tag not at the FTL"
    !draining & !held_by_ftl(t) & !ftl_open & !ftl_beat_valid
  ==>
  begin
    draining := true;
    offer_beat(t, true, true);
  end;

  rule "start draining after a done naming a tag not at the FTL"
    !draining & !held_by_ftl(t) & !ftl_done_valid
  ==>
  begin
    draining := true;
    ftl_done_valid := true;
    ftl_done_tag := t;
  end;

  rule "start draining after a done during its own packet"
    !draining & kind[t] = K_READ & life[t] = L_EXEC & !ftl_done_valid &
    port_open & port_tag = t
  ==>
  begin
    draining := true;
    ftl_done_valid := true;
    ftl_done_tag := t;
    life[t] := L_OFFER;
  end;
endruleset;

rule "stop draining"
  draining &
  (forall t : tag_id do life[t] = L_FREE end) &
  !tag_free_valid & pending_count = 0 & !aw_reg_valid & host_aw = 0 & host_w = 0 &
  irq = I_IDLE & !irq_pending & !irq_evt_valid & !ftl_beat_valid & skid_count = 0 &
  m2h = M_IDLE & !ftl_done_valid
==>
begin
  draining := false;
end;

-- Properties over every reachable state

invariant "an entry AW is always followed by a message"
  entry_unreported -> (irq_evt_valid | irq_pending);

invariant "at most one completion request in the request register"
  forall t : tag_id do
    life[t] = L_CREQ -> (creq_valid & creq_tag = t)
  end;

invariant "outstanding writes match the write unit queues"
  count_diff(issue_count, ack_count) = pending_count;

-- Situations the run must reach

cover "a done held behind beats without an issued AW"
  held_valid & held_left > 0;

cover "fence FIFO full"
  fence_count = FENCE_DEPTH;

cover "fence head waiting for acknowledgements"
  fence_count > 0 & fence_queue[0].before > 0;

cover "fence head waiting across the counter wrap"
  fence_count > 0 & fence_queue[0].before > 0 & fence_queue[0].fence < ack_count;

cover "data error reported in the cycle its fence is reached"
  wr_err_valid & fence_count > 0 & fence_queue[0].before = 0 & fence_queue[0].tag = wr_err_tag;

cover "completion request with Data Transfer Error"
  creq_valid & creq_dte;

cover "fence release meets a firmware post"
  fence_count > 0 & fence_queue[0].before = 0 & fw_hold_valid;

cover "write limit reached"
  pending_count = MAX_WRITES;

cover "entry queue full"
  entry_count = ENTRY_DEPTH;

cover "message offered while an entry waits for the bus"
  irq = I_SEND & entry_count > 0;

cover "second data burst waiting for its AW"
  m2h = M_STREAM & m2h_aw0 & !m2h_aw1 & m2h_burst = 1;

cover "packet naming a tag not at the FTL dropped"
  m2h = M_DROP;

cover "done naming a tag not at the FTL offered"
  ftl_done_valid & !held_by_ftl(ftl_done_tag);

cover "done offered while a packet of its tag is in progress"
  ftl_done_valid & port_open & port_tag = ftl_done_tag & held_by_ftl(ftl_done_tag);

cover "burst address from the list slot still to issue after the done was accepted"
  m2h = M_STREAM & in_pool[m2h_tag] & life[m2h_tag] = L_REQ & !m2h_aw1;

cover "list slot in use"
  pool_busy;

cover "dropped packet waiting while its tag is at the FTL again"
  exists i : 0..SKID_DEPTH-1 do i < skid_count & skid[i].drop & at_ftl[skid[i].tag] end;
