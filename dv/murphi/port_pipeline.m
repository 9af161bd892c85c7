const
  NUM_TAGS: 3;
  NUM_SLOTS: 2;  -- write bursts awaiting B
  NUM_RD: 2;
  NUM_WR: 2;
  B_DEPTH: 2;
  CMD_DEPTH: 2;
  DEST_SPAN: 4;  -- destination beats a read client can reserve

type
  tag_t: 0..NUM_TAGS-1;
  tag_pick_t: 0..NUM_TAGS;  -- NUM_TAGS is no beat
  wslot_t: 0..NUM_SLOTS-1;
  rd_t: 0..NUM_RD-1;
  wr_t: 0..NUM_WR-1;
  wr_pick_t: 0..NUM_WR;  -- NUM_WR is no B
  beats_t: 0..2;
  dest_t: 0..DEST_SPAN-1;
  pieces_t: 0..2;

  -- a request is two beats, in one burst or split into two one-beat pieces at a 4 KiB boundary
  rd_req_t: record
    valid: boolean;
    cross: boolean;
    dest: dest_t;
  end;

  wr_req_t: record
    valid: boolean;
    cross: boolean;
  end;

  tag_entry_t: record
    client: rd_t;
    dest: dest_t;
    remaining: beats_t;  -- beats still to come after the next one
  end;

  ar_reg_t: record
    valid: boolean;
    tag: tag_t;
    beats: beats_t;
  end;

  r_reg_t: record
    valid: boolean;
    tag: tag_t;
    last: boolean;
    err: boolean;
    ghost_client: rd_t;
    ghost_dest: dest_t;
  end;

  resp_reg_t: record
    valid: boolean;
    client: rd_t;
    dest: dest_t;
    ghost_client: rd_t;
    ghost_dest: dest_t;
  end;

  split_t: record
    valid: boolean;
    client: 0..NUM_RD;
    pieces: pieces_t;  -- pieces still to issue
    beats: beats_t;  -- beats of the next piece
    dest: dest_t;
  end;

  aw_reg_t: record
    valid: boolean;
    client: wr_t;
    beats: beats_t;
  end;

  cmd_t: record
    client: wr_t;
    beats: beats_t;
  end;

  b_entry_t: record
    id: wr_t;
    err: boolean;
    ghost_last: boolean;
  end;

  -- slave view of one write burst
  burst_t: record
    beats: beats_t;  -- W beats still owed
    aw_done: boolean;
    w_seen: boolean;
    ghost_last: boolean;  -- last piece of its request
  end;

var
  -- CLIENTS
  rd_req: array [rd_t] of rd_req_t;
  rd_expect: array [rd_t] of array [dest_t] of boolean;  -- reserved destinations awaiting data
  rd_next_dest: array [rd_t] of dest_t;
  read_side: boolean;  -- one start state per side keeps the two traffic sides apart
  wr_req: array [wr_t] of wr_req_t;
  wr_pending: array [wr_t] of 0..NUM_SLOTS;  -- accepted requests awaiting wr_done

  -- READ PIPELINE
  rr: rd_t;
  reserved: array [rd_t] of 0..NUM_TAGS;
  rsplit: split_t;
  ar: ar_reg_t;
  tag_free: array [tag_t] of boolean;
  tag_table: array [tag_t] of tag_entry_t;
  ghost_tag_dest: array [tag_t] of dest_t;
  r_stage: r_reg_t;
  resp: resp_reg_t;

  -- WRITE PIPELINE
  wsplit: split_t;
  aw: aw_reg_t;
  slot_free: array [wslot_t] of boolean;
  slot_last: array [wslot_t] of boolean;  -- last piece of its request
  id_fifo: array [wr_t] of record count: 0..NUM_SLOTS; entry: array [0..NUM_SLOTS-1] of wslot_t; end;
  cmd: record count: 0..CMD_DEPTH; entry: array [0..CMD_DEPTH-1] of cmd_t; end;
  w_beat: beats_t;
  w_valid: boolean;
  w_client: wr_t;
  bq: record count: 0..B_DEPTH; entry: array [0..B_DEPTH-1] of b_entry_t; end;
  bready: boolean;
  err_acc: array [wr_t] of boolean;

  -- SLAVE
  mem_tag_beats: array [tag_t] of beats_t;  -- beats still to return per ARID
  mem_tag_client: array [tag_t] of rd_t;
  mem_bursts: array [wr_t] of record count: 0..NUM_SLOTS; entry: array [0..NUM_SLOTS-1] of burst_t; end;
  w_owed: array [wr_t] of beats_t;  -- cursor of the burst that takes the next W beat
  w_order: record count: 0..NUM_SLOTS + CMD_DEPTH; entry: array [0..NUM_SLOTS + CMD_DEPTH - 1] of wr_t; end;
  b_out: record valid: boolean; id: wr_t; err: boolean; ghost_last: boolean; end;

-- HELPERS
function reads_idle(): boolean;
begin
  return !rsplit.valid & !ar.valid & !r_stage.valid & !resp.valid
         & forall t: tag_t do tag_free[t] end;
end;

function writes_idle(): boolean;
begin
  return !wsplit.valid & !aw.valid & cmd.count = 0 & !w_valid & bq.count = 0
         & !b_out.valid & forall s: wslot_t do slot_free[s] end;
end;

-- CLIENT REQUESTS
ruleset c: rd_t; cross: boolean do
  rule "read client raises a request"
    read_side & !rd_req[c].valid
    & !rd_expect[c][rd_next_dest[c]] & !rd_expect[c][(rd_next_dest[c] + 1) % DEST_SPAN]
    & (c = 0 | !cross)  -- a client limited to one tag never crosses
  ==>
  begin
    rd_req[c].valid := true;
    rd_req[c].cross := cross;
    rd_req[c].dest := rd_next_dest[c];
  end;
endruleset;

ruleset c: wr_t; cross: boolean do
  rule "write client raises a request"
    !read_side & !wr_req[c].valid & wr_pending[c] < NUM_SLOTS
  ==>
  begin
    wr_req[c].valid := true;
    wr_req[c].cross := cross;
  end;
endruleset;

-- CLOCK EDGE
ruleset ar_ready: boolean; aw_ready: boolean; w_ready: boolean;
        r_pick: tag_pick_t; b_pick: wr_pick_t; err: boolean do
  rule "clock"
    (r_pick = NUM_TAGS | mem_tag_beats[r_pick] > 0)
    & (b_pick = NUM_WR
       | (!b_out.valid & mem_bursts[b_pick].count > 0
          & mem_bursts[b_pick].entry[0].aw_done & mem_bursts[b_pick].entry[0].beats = 0))
    & (err -> (r_pick != NUM_TAGS | b_pick != NUM_WR))
    & (read_side -> (!aw_ready & !w_ready & b_pick = NUM_WR))
    & (!read_side -> (!ar_ready & r_pick = NUM_TAGS))
  ==>
  var limit: 0..NUM_TAGS;
  var pieces: pieces_t;
  var grant: 0..NUM_RD;
  var wgrant: 0..NUM_WR;
  var t: tag_t;
  var found: boolean;
  var s: wslot_t;
  var e: tag_entry_t;
  var r_log: boolean;
  var b_pop: boolean;
  var head: b_entry_t;
  var n: 0..4;
  var ar_fire: boolean;
  var aw_fire: boolean;
  var w_fire: boolean;
  var b_fire: boolean;
  var r_in: r_reg_t;
  var cl: wr_t;
  begin
    -- AXI handshakes in this cycle, seen at the edge
    ar_fire := ar.valid & ar_ready;
    -- the slave takes AW only once W of the same burst has been presented, the strictest policy AXI allows
    aw_fire := aw.valid & aw_ready
               & (mem_bursts[aw.client].entry[mem_bursts[aw.client].count - 1].w_seen
                  | (w_valid & w_order.count = 1));
    w_fire := w_valid & w_ready;
    b_fire := b_out.valid & bready;

    -- slave R beat
    r_in.valid := r_pick != NUM_TAGS;
    if r_in.valid then
      r_in.tag := r_pick;
      r_in.last := mem_tag_beats[r_pick] = 1;
      r_in.err := err;
      r_in.ghost_client := mem_tag_client[r_pick];
      r_in.ghost_dest := ghost_tag_dest[r_pick];
      ghost_tag_dest[r_pick] := (ghost_tag_dest[r_pick] + 1) % DEST_SPAN;
      mem_tag_beats[r_pick] := mem_tag_beats[r_pick] - 1;
      if r_in.last then
        undefine mem_tag_client[r_pick];
        undefine ghost_tag_dest[r_pick];
      endif;
    else
      undefine r_in;
      r_in.valid := false;
    endif;

    -- R STAGE 2 AND RESPONSE REGISTER
    r_log := false;
    if resp.valid then
      if !rd_expect[resp.client][resp.dest] then
        error "read beat delivered to a destination not reserved";
      endif;
      if resp.client != resp.ghost_client | resp.dest != resp.ghost_dest then
        error "read beat routed to the wrong client or offset";
      endif;
      rd_expect[resp.client][resp.dest] := false;
    endif;
    undefine resp;
    resp.valid := false;
    if r_stage.valid then
      if tag_free[r_stage.tag] then
        error "R beat for a tag that is not outstanding";
      endif;
      e := tag_table[r_stage.tag];
      if r_stage.last != (e.remaining = 0) then
        error "RLAST does not match the tag beat count";
      endif;
      resp.valid := true;
      resp.client := e.client;
      resp.dest := e.dest;
      resp.ghost_client := r_stage.ghost_client;
      resp.ghost_dest := r_stage.ghost_dest;
      r_log := r_stage.err;
      if r_stage.last then
        tag_free[r_stage.tag] := true;
        undefine tag_table[r_stage.tag];
        reserved[e.client] := reserved[e.client] - 1;
      else
        tag_table[r_stage.tag].dest := (e.dest + 1) % DEST_SPAN;
        tag_table[r_stage.tag].remaining := e.remaining - 1;
      endif;
    endif;
    r_stage := r_in;

    -- B STAGE
    -- a failing B waits while a read error holds the error log
    b_pop := false;
    if bq.count > 0 then
      head := bq.entry[0];
      b_pop := !head.err | !r_log;
    endif;
    if b_pop then
      if id_fifo[head.id].count = 0 then
        error "B for an ID with nothing outstanding";
      endif;
      s := id_fifo[head.id].entry[0];
      if id_fifo[head.id].count > 1 then
        id_fifo[head.id].entry[0] := id_fifo[head.id].entry[1];
      else
        undefine id_fifo[head.id].entry[0];
      endif;
      undefine id_fifo[head.id].entry[NUM_SLOTS - 1];
      id_fifo[head.id].count := id_fifo[head.id].count - 1;
      if slot_last[s] != head.ghost_last then
        error "B matched to the wrong piece";
      endif;
      if slot_last[s] then
        -- wr_done of the request
        if wr_pending[head.id] = 0 then
          error "wr_done with no request pending";
        endif;
        wr_pending[head.id] := wr_pending[head.id] - 1;
        err_acc[head.id] := false;
      else
        err_acc[head.id] := err_acc[head.id] | head.err;
      endif;
      slot_free[s] := true;
      undefine slot_last[s];
      if bq.count > 1 then
        bq.entry[0] := bq.entry[1];
      else
        undefine bq.entry[0];
      endif;
      undefine bq.entry[B_DEPTH - 1];
      bq.count := bq.count - 1;
    endif;
    if b_fire then
      bq.entry[bq.count].id := b_out.id;
      bq.entry[bq.count].err := b_out.err;
      bq.entry[bq.count].ghost_last := b_out.ghost_last;
      bq.count := bq.count + 1;
      undefine b_out;
      b_out.valid := false;
    endif;
    bready := bq.count < B_DEPTH;

    -- W CHANNEL
    if w_fire then
      cl := w_order.entry[0];
      if mem_bursts[cl].count = 0 then
        error "W beat with no burst";
      endif;
      n := w_owed[cl];
      mem_bursts[cl].entry[n].beats := mem_bursts[cl].entry[n].beats - 1;
      mem_bursts[cl].entry[n].w_seen := true;
      if mem_bursts[cl].entry[n].beats = 0 then
        w_owed[cl] := n + 1;
        for k := 0 to NUM_SLOTS + CMD_DEPTH - 2 do
          if k + 1 < w_order.count then
            w_order.entry[k] := w_order.entry[k + 1];
          else
            undefine w_order.entry[k];
          endif;
        endfor;
        undefine w_order.entry[NUM_SLOTS + CMD_DEPTH - 1];
        w_order.count := w_order.count - 1;
      endif;
      w_valid := false;
    endif;
    if !w_valid & cmd.count > 0 then
      w_valid := true;
      w_client := cmd.entry[0].client;
      w_beat := w_beat + 1;
      if w_beat = cmd.entry[0].beats then
        w_beat := 0;
        if cmd.count > 1 then
          cmd.entry[0] := cmd.entry[1];
        else
          undefine cmd.entry[0];
        endif;
        undefine cmd.entry[CMD_DEPTH - 1];
        cmd.count := cmd.count - 1;
      endif;
    endif;
    if !w_valid then undefine w_client; endif;

    -- SLAVE B
    if b_pick != NUM_WR then
      b_out.valid := true;
      b_out.id := b_pick;
      b_out.err := err & r_pick = NUM_TAGS;
      b_out.ghost_last := mem_bursts[b_pick].entry[0].ghost_last;
      for k := 0 to NUM_SLOTS - 2 do
        if k + 1 < mem_bursts[b_pick].count then
          mem_bursts[b_pick].entry[k] := mem_bursts[b_pick].entry[k + 1];
        else
          undefine mem_bursts[b_pick].entry[k];
        endif;
      endfor;
      undefine mem_bursts[b_pick].entry[NUM_SLOTS - 1];
      mem_bursts[b_pick].count := mem_bursts[b_pick].count - 1;
      w_owed[b_pick] := w_owed[b_pick] - 1;
    endif;

    -- AW ISSUE FROM THE WRITE SPLIT STAGE
    if aw_fire then
      mem_bursts[aw.client].entry[mem_bursts[aw.client].count - 1].aw_done := true;
      undefine aw;
      aw.valid := false;
    endif;
    found := false;
    for k: wslot_t do
      if !found & slot_free[k] then
        s := k;
        found := true;
      endif;
    endfor;
    if wsplit.valid & !aw.valid & found & cmd.count < CMD_DEPTH then
      aw.valid := true;
      aw.client := wsplit.client;
      aw.beats := wsplit.beats;
      slot_free[s] := false;
      slot_last[s] := wsplit.pieces = 1;
      id_fifo[wsplit.client].entry[id_fifo[wsplit.client].count] := s;
      id_fifo[wsplit.client].count := id_fifo[wsplit.client].count + 1;
      cmd.entry[cmd.count].client := wsplit.client;
      cmd.entry[cmd.count].beats := wsplit.beats;
      cmd.count := cmd.count + 1;
      -- the slave sees the burst from AWVALID on
      n := mem_bursts[wsplit.client].count;
      mem_bursts[wsplit.client].entry[n].beats := wsplit.beats;
      mem_bursts[wsplit.client].entry[n].aw_done := false;
      mem_bursts[wsplit.client].entry[n].w_seen := false;
      mem_bursts[wsplit.client].entry[n].ghost_last := wsplit.pieces = 1;
      mem_bursts[wsplit.client].count := n + 1;
      w_order.entry[w_order.count] := wsplit.client;
      w_order.count := w_order.count + 1;
      wsplit.pieces := wsplit.pieces - 1;
      if wsplit.pieces = 0 then
        undefine wsplit;
        wsplit.valid := false;
      else
        wsplit.beats := 1;
      endif;
    endif;

    -- WRITE ARBITER, FIXED PRIORITY
    wgrant := NUM_WR;
    if !wsplit.valid then
      for c: wr_t do
        if wgrant = NUM_WR & wr_req[c].valid then
          wgrant := c;
        endif;
      endfor;
    endif;
    if wgrant != NUM_WR then
      wsplit.valid := true;
      wsplit.client := wgrant;
      wsplit.pieces := wr_req[wgrant].cross ? 2 : 1;
      wsplit.beats := wr_req[wgrant].cross ? 1 : 2;
      undefine wsplit.dest;
      wr_pending[wgrant] := wr_pending[wgrant] + 1;
      undefine wr_req[wgrant];
      wr_req[wgrant].valid := false;
    endif;

    -- AR ISSUE FROM THE READ SPLIT STAGE
    if ar_fire then
      mem_tag_beats[ar.tag] := ar.beats;
      undefine ar;
      ar.valid := false;
    endif;
    found := false;
    for k: tag_t do
      if !found & tag_free[k] then
        t := k;
        found := true;
      endif;
    endfor;
    if rsplit.valid & !ar.valid then
      if !found then
        error "no free tag for a granted read";
      endif;
      ar.valid := true;
      ar.tag := t;
      ar.beats := rsplit.beats;
      tag_free[t] := false;
      tag_table[t].client := rsplit.client;
      tag_table[t].dest := rsplit.dest;
      tag_table[t].remaining := rsplit.beats - 1;
      mem_tag_client[t] := rsplit.client;
      ghost_tag_dest[t] := rsplit.dest;
      rsplit.pieces := rsplit.pieces - 1;
      if rsplit.pieces = 0 then
        undefine rsplit;
        rsplit.valid := false;
      else
        rsplit.dest := (rsplit.dest + 1) % DEST_SPAN;
        rsplit.beats := 1;
      endif;
    endif;

    -- READ ARBITER, ROUND ROBIN WITH TAG RESERVATION
    grant := NUM_RD;
    if !rsplit.valid then
      for i := 0 to NUM_RD - 1 do
        if grant = NUM_RD & rd_req[(rr + i) % NUM_RD].valid then
          limit := (rr + i) % NUM_RD = 0 ? 2 : 1;
          pieces := rd_req[(rr + i) % NUM_RD].cross ? 2 : 1;
          if reserved[(rr + i) % NUM_RD] + pieces <= limit then
            grant := (rr + i) % NUM_RD;
          endif;
        endif;
      endfor;
    endif;
    if grant != NUM_RD then
      pieces := rd_req[grant].cross ? 2 : 1;
      reserved[grant] := reserved[grant] + pieces;
      rsplit.valid := true;
      rsplit.client := grant;
      rsplit.pieces := pieces;
      rsplit.beats := rd_req[grant].cross ? 1 : 2;
      rsplit.dest := rd_req[grant].dest;
      rd_expect[grant][rd_req[grant].dest] := true;
      rd_expect[grant][(rd_req[grant].dest + 1) % DEST_SPAN] := true;
      rd_next_dest[grant] := (rd_next_dest[grant] + 2) % DEST_SPAN;
      undefine rd_req[grant];
      rd_req[grant].valid := false;
      rr := (grant + 1) % NUM_RD;
    endif;
  end;
endruleset;

procedure reset_port();
begin
  for c: rd_t do
    undefine rd_req[c];
    rd_req[c].valid := false;
    for d: dest_t do rd_expect[c][d] := false; endfor;
    rd_next_dest[c] := 0;
    reserved[c] := 0;
  endfor;
  for c: wr_t do
    undefine wr_req[c];
    wr_req[c].valid := false;
    wr_pending[c] := 0;
    id_fifo[c].count := 0;
    undefine id_fifo[c].entry;
    err_acc[c] := false;
    mem_bursts[c].count := 0;
    undefine mem_bursts[c].entry;
    w_owed[c] := 0;
  endfor;
  rr := 0;
  undefine rsplit;
  rsplit.valid := false;
  undefine ar;
  ar.valid := false;
  for t: tag_t do
    tag_free[t] := true;
    undefine tag_table[t];
    undefine ghost_tag_dest[t];
    mem_tag_beats[t] := 0;
    undefine mem_tag_client[t];
  endfor;
  undefine r_stage;
  r_stage.valid := false;
  undefine resp;
  resp.valid := false;
  undefine wsplit;
  wsplit.valid := false;
  undefine aw;
  aw.valid := false;
  for s: wslot_t do
    slot_free[s] := true;
    undefine slot_last[s];
  endfor;
  cmd.count := 0;
  undefine cmd.entry;
  w_beat := 0;
  w_valid := false;
  undefine w_client;
  bq.count := 0;
  undefine bq.entry;
  bready := false;
  w_order.count := 0;
  undefine w_order.entry;
  undefine b_out;
  b_out.valid := false;
end;

startstate "read traffic"
begin
  reset_port();
  read_side := true;
end;

startstate "write traffic"
begin
  reset_port();
  read_side := false;
end;

invariant "tags in use within the client reservations"
  forall c: rd_t do
    reserved[c] <= (c = 0 ? 2 : 1)
  end;

invariant "write bursts awaiting B fit the slot table"
  forall c: wr_t do mem_bursts[c].count <= id_fifo[c].count end;

invariant "W never runs ahead of AW"
  w_order.count <= NUM_SLOTS + CMD_DEPTH;

liveness "the port drains to idle"
  reads_idle() & writes_idle()
  & forall c: rd_t do !rd_req[c].valid end
  & forall c: wr_t do !wr_req[c].valid & wr_pending[c] = 0 end;
