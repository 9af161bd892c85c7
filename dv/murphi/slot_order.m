const
  NUM_SLOTS: 2;
  NUM_PLANES: 2;
  NUM_TAGS: 3;
  DOPPLER_TAGS: 1;
  ANGLE_TAGS: 2;
  SNAPSHOT_PIECES: 2;  -- every snapshot straddles a 4 KiB boundary, a piece per tag
  QUEUE_DEPTH: 4;  -- writes in flight per AWID
  MAX_WRITES: 6;  -- writes in flight in all, the port limit scaled down

type
  slot_t: scalarset(NUM_SLOTS);
  plane_t: 0..NUM_PLANES-1;
  tag_t: scalarset(NUM_TAGS);
  write_id_t: 0..2;  -- AWID equals the write client index
  position_t: 0..NUM_SLOTS;
  plane_count_t: 0..NUM_PLANES;

  stage_t: enum {EMPTY, CUBE, DOPPLER};
  value_t: record
    frame: boolean;  -- generation of the slot that wrote it
    stage: stage_t;
  end;

  slot_state_t: enum {FREE, FRONT, BACK};
  slot_rec_t: record
    state: slot_state_t;
    frame: boolean;  -- toggles each time the slot is taken
    aborted: boolean;
    cube_writes: 0..NUM_PLANES;  -- cube writes awaiting B
  end;

  plane_state_t: enum {P_WAIT, P_READING, P_FILLED, P_WRITING, P_DONE};
  detect_t: enum {D_UNKNOWN, D_NONE, D_YES};

  read_client_t: enum {RD_DOPPLER, RD_ANGLE};
  read_rec_t: record
    busy: boolean;
    client: read_client_t;
    slot: slot_t;
    plane: plane_t;
    frame: boolean;
    sampled: boolean;
    value: value_t;
  end;

  write_kind_t: enum {W_CUBE, W_PLANE, W_POWER, W_RECORD, W_HEADER};
  write_rec_t: record
    kind: write_kind_t;
    slot: slot_t;
    plane: plane_t;
    frame: boolean;
    applied: boolean;
  end;

  write_queue_t: record
    count: 0..QUEUE_DEPTH;
    entry: array [0..QUEUE_DEPTH-1] of write_rec_t;
  end;

var
  -- SEQUENCER
  slot: array [slot_t] of slot_rec_t;
  back_queue: array [0..NUM_SLOTS-1] of slot_t;  -- BACK slots in frame order
  back_count: position_t;

  -- CUBE WRITER
  cube_busy: boolean;
  cube_slot: slot_t;
  cube_plane: plane_count_t;

  -- DOPPLER
  doppler_pos: position_t;
  doppler_fill: plane_count_t;
  plane: array [slot_t] of array [plane_t] of plane_state_t;
  plane_writes: array [slot_t] of array [plane_t] of 0..2;
  detect: array [slot_t] of array [plane_t] of detect_t;

  -- ANGLE
  angle_pos: position_t;
  angle_plane: plane_count_t;
  angle_pieces: 0..SNAPSHOT_PIECES;

  -- POINT-CLOUD WRITER
  records_ready: array [slot_t] of plane_count_t;
  records_issued: plane_count_t;
  header_issued: boolean;
  ring_records: plane_count_t;  -- records in the ring not yet covered by a header

  -- MEMORY
  cube: array [slot_t] of array [plane_t] of value_t;
  read: array [tag_t] of read_rec_t;
  write_queue: array [write_id_t] of write_queue_t;

-- HELPERS
function tags_used(client: read_client_t): 0..NUM_TAGS;
var n: 0..NUM_TAGS;
begin
  n := 0;
  for t: tag_t do
    if read[t].busy & read[t].client = client then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function doppler_complete(s: slot_t): boolean;
begin
  return forall p: plane_t do plane[s][p] = P_DONE end;
end;

function written(s: slot_t; p: plane_t): boolean;
begin
  return plane[s][p] = P_WRITING | plane[s][p] = P_DONE;
end;

-- watermark of slot s has reached plane p
function watermark_passed(s: slot_t; p: plane_t): boolean;
begin
  return forall q: plane_t do q > p | plane[s][q] = P_DONE end;
end;

-- room for n more writes on AWID id
function write_room(id: write_id_t; n: 0..2): boolean;
var total: 0..3 * QUEUE_DEPTH;
begin
  total := 0;
  for i: write_id_t do
    total := total + write_queue[i].count;
  endfor;
  return write_queue[id].count + n <= QUEUE_DEPTH & total + n <= MAX_WRITES;
end;

procedure issue_read(t: tag_t; client: read_client_t; s: slot_t; p: plane_t);
begin
  assert !read[t].busy "tag already outstanding";
  read[t].busy := true;
  read[t].client := client;
  read[t].slot := s;
  read[t].plane := p;
  read[t].frame := slot[s].frame;
  read[t].sampled := false;
  undefine read[t].value;
end;

procedure issue_write(id: write_id_t; kind: write_kind_t; s: slot_t; p: plane_t);
var n: 0..QUEUE_DEPTH;
begin
  n := write_queue[id].count;
  assert n < QUEUE_DEPTH "write queue overflow";
  write_queue[id].entry[n].kind := kind;
  write_queue[id].entry[n].slot := s;
  write_queue[id].entry[n].plane := p;
  write_queue[id].entry[n].frame := slot[s].frame;
  write_queue[id].entry[n].applied := false;
  write_queue[id].count := n + 1;
end;

procedure release_slot(s: slot_t);
begin
  slot[s].state := FREE;
  slot[s].aborted := false;
  for p: plane_t do
    undefine plane[s][p];
    undefine plane_writes[s][p];
    undefine detect[s][p];
  endfor;
  undefine records_ready[s];
end;

procedure pop_back_queue();
begin
  for i := 0 to NUM_SLOTS - 2 do
    if i + 1 < back_count then
      back_queue[i] := back_queue[i + 1];
    else
      undefine back_queue[i];
    endif;
  endfor;
  undefine back_queue[NUM_SLOTS - 1];
  back_count := back_count - 1;
  doppler_pos := doppler_pos - 1;
  angle_pos := angle_pos - 1;
end;

-- B RESPONSES AT THE CLIENTS
procedure deliver_b(id: write_id_t; w: write_rec_t);
var s: slot_t;
begin
  s := w.slot;
  switch id
  case 0:
    if slot[s].state != FRONT | slot[s].frame != w.frame | slot[s].cube_writes = 0 then
      error "cube writer B for a slot it does not hold";
    endif;
    slot[s].cube_writes := slot[s].cube_writes - 1;
  case 1:
    if slot[s].state != BACK | slot[s].frame != w.frame | plane[s][w.plane] != P_WRITING then
      error "Doppler B for a plane not being written";
    endif;
    plane_writes[s][w.plane] := plane_writes[s][w.plane] - 1;
    if plane_writes[s][w.plane] = 0 then
      plane[s][w.plane] := P_DONE;
      undefine plane_writes[s][w.plane];
    endif;
  case 2:
    if back_count = 0 | back_queue[0] != s | slot[s].state != BACK then
      error "point-cloud B out of frame order";
    endif;
    if w.kind = W_HEADER then
      -- frame done, slot returns to FREE
      if !doppler_complete(s) | angle_pos = 0 then
        error "header B before the frame was complete";
      endif;
      for p: plane_t do
        if cube[s][p].frame != w.frame | cube[s][p].stage != DOPPLER then
          error "frame done while its Doppler output is not in memory";
        endif;
      endfor;
      header_issued := false;
      records_issued := 0;
      pop_back_queue();
      release_slot(s);
    endif;
  endswitch;
end;

-- R DATA AT THE CLIENTS
procedure deliver_r(r: read_rec_t);
var s: slot_t;
var p: plane_t;
begin
  s := r.slot;
  p := r.plane;
  if slot[s].state != BACK | slot[s].frame != r.frame then
    error "read data for a slot that is not BACK";
  endif;
  switch r.client
  case RD_DOPPLER:
    if plane[s][p] != P_READING then
      error "fill data for a plane not being read";
    endif;
    if r.value.stage != CUBE | r.value.frame != r.frame then
      error "fill read stale cube data";
    endif;
    plane[s][p] := P_FILLED;
  case RD_ANGLE:
    if angle_pos >= back_count | back_queue[angle_pos] != s
       | angle_plane != p | angle_pieces = 0 then
      error "snapshot data not expected";
    endif;
    if r.value.stage != DOPPLER | r.value.frame != r.frame then
      error "snapshot read stale Doppler data";
    endif;
    angle_pieces := angle_pieces - 1;
    if angle_pieces = 0 then
      undefine detect[s][p];
      records_ready[s] := records_ready[s] + 1;
      angle_plane := angle_plane + 1;
    endif;
  endswitch;
end;

-- FRAME START
ruleset s: slot_t do
  rule "frame marker takes a free slot"
    !cube_busy & slot[s].state = FREE
  ==>
  begin
    slot[s].state := FRONT;
    slot[s].frame := !slot[s].frame;
    slot[s].aborted := false;
    slot[s].cube_writes := 0;
    cube_busy := true;
    cube_slot := s;
    cube_plane := 0;
  end;
endruleset;

-- CUBE WRITER
rule "cube write"
  cube_busy & cube_plane < NUM_PLANES & write_room(0, 1)
==>
begin
  issue_write(0, W_CUBE, cube_slot, cube_plane);
  slot[cube_slot].cube_writes := slot[cube_slot].cube_writes + 1;
  cube_plane := cube_plane + 1;
  if cube_plane = NUM_PLANES then
    cube_busy := false;
    undefine cube_slot;
    undefine cube_plane;
  endif;
end;

rule "frame aborted while writing"
  cube_busy
==>
begin
  slot[cube_slot].aborted := true;
  cube_busy := false;
  undefine cube_slot;
  undefine cube_plane;
end;

-- SLOT HANDOFF AFTER THE LAST CUBE B
ruleset s: slot_t do
  rule "FRONT to BACK or FREE"
    slot[s].state = FRONT & slot[s].cube_writes = 0 & !(cube_busy & cube_slot = s)
  ==>
  begin
    if slot[s].aborted then
      release_slot(s);
    else
      slot[s].state := BACK;
      back_queue[back_count] := s;
      back_count := back_count + 1;
      for p: plane_t do
        plane[s][p] := P_WAIT;
        undefine plane_writes[s][p];
        detect[s][p] := D_UNKNOWN;
      endfor;
      records_ready[s] := 0;
    endif;
  end;
endruleset;

-- DOPPLER ENGINE
ruleset t: tag_t do
  rule "Doppler fill"
    doppler_pos < back_count & doppler_fill < NUM_PLANES
    & tags_used(RD_DOPPLER) < DOPPLER_TAGS & !read[t].busy
  ==>
  begin
    issue_read(t, RD_DOPPLER, back_queue[doppler_pos], doppler_fill);
    plane[back_queue[doppler_pos]][doppler_fill] := P_READING;
    doppler_fill := doppler_fill + 1;
  end;
endruleset;

ruleset p: plane_t; hit: boolean do
  rule "Doppler compute and write-back"
    doppler_pos < back_count
    & plane[back_queue[doppler_pos]][p] = P_FILLED
    & (p = 0 | written(back_queue[doppler_pos], p - 1))
    & write_room(1, 2)
  ==>
  var s: slot_t;
  begin
    s := back_queue[doppler_pos];
    issue_write(1, W_PLANE, s, p);
    issue_write(1, W_POWER, s, p);
    plane[s][p] := P_WRITING;
    plane_writes[s][p] := 2;
    detect[s][p] := hit ? D_YES : D_NONE;
  end;
endruleset;

rule "Doppler moves to the next frame"
  doppler_pos < back_count
  & forall p: plane_t do written(back_queue[doppler_pos], p) end
==>
begin
  doppler_pos := doppler_pos + 1;
  doppler_fill := 0;
end;

-- ANGLE ENGINE
rule "angle skips a plane without detection"
  angle_pos < back_count & angle_plane < NUM_PLANES & angle_pieces = 0
  & detect[back_queue[angle_pos]][angle_plane] = D_NONE
==>
begin
  undefine detect[back_queue[angle_pos]][angle_plane];
  angle_plane := angle_plane + 1;
end;

ruleset first: tag_t; second: tag_t do
  rule "angle gathers a snapshot in two pieces"
    angle_pos < back_count & angle_plane < NUM_PLANES & angle_pieces = 0
    & detect[back_queue[angle_pos]][angle_plane] = D_YES
    & watermark_passed(back_queue[angle_pos], angle_plane)
    & tags_used(RD_ANGLE) + SNAPSHOT_PIECES <= ANGLE_TAGS
    & first != second & !read[first].busy & !read[second].busy
  ==>
  begin
    issue_read(first, RD_ANGLE, back_queue[angle_pos], angle_plane);
    issue_read(second, RD_ANGLE, back_queue[angle_pos], angle_plane);
    angle_pieces := SNAPSHOT_PIECES;
  end;
endruleset;

rule "angle finishes a frame"
  angle_pos < back_count & angle_plane = NUM_PLANES
==>
begin
  angle_pos := angle_pos + 1;
  angle_plane := 0;
end;

-- POINT-CLOUD WRITER
rule "record write"
  back_count > 0 & records_ready[back_queue[0]] > 0 & write_room(2, 1)
==>
begin
  issue_write(2, W_RECORD, back_queue[0], 0);
  records_ready[back_queue[0]] := records_ready[back_queue[0]] - 1;
  records_issued := records_issued + 1;
end;

rule "header write"
  back_count > 0 & doppler_pos > 0 & angle_pos > 0 & !header_issued
  & records_ready[back_queue[0]] = 0 & doppler_complete(back_queue[0])
  & write_room(2, 1)
==>
begin
  issue_write(2, W_HEADER, back_queue[0], 0);
  header_issued := true;
end;

-- MEMORY
ruleset t: tag_t do
  rule "memory samples a read"
    read[t].busy & !read[t].sampled
  ==>
  begin
    read[t].value := cube[read[t].slot][read[t].plane];
    read[t].sampled := true;
  end;

  rule "memory returns a read"
    read[t].busy & read[t].sampled
  ==>
  var r: read_rec_t;
  begin
    r := read[t];
    read[t].busy := false;
    undefine read[t].client;
    undefine read[t].slot;
    undefine read[t].plane;
    undefine read[t].frame;
    undefine read[t].sampled;
    undefine read[t].value;
    deliver_r(r);
  end;
endruleset;

ruleset id: write_id_t do
  rule "memory applies the oldest pending write of an ID"
    exists k: 0..QUEUE_DEPTH-1 do
      k < write_queue[id].count & !write_queue[id].entry[k].applied
    end
  ==>
  var k: 0..QUEUE_DEPTH;
  var w: write_rec_t;
  begin
    k := 0;
    while write_queue[id].entry[k].applied do
      k := k + 1;
    endwhile;
    w := write_queue[id].entry[k];
    switch w.kind
    case W_CUBE:
      cube[w.slot][w.plane].frame := w.frame;
      cube[w.slot][w.plane].stage := CUBE;
    case W_PLANE:
      cube[w.slot][w.plane].frame := w.frame;
      cube[w.slot][w.plane].stage := DOPPLER;
    case W_POWER:
    case W_RECORD:
      ring_records := ring_records + 1;
    case W_HEADER:
      if ring_records != records_issued then
        error "header landed before the records of its frame";
      endif;
      if back_count = 0 | back_queue[0] != w.slot | slot[w.slot].frame != w.frame then
        error "header out of frame order";
      endif;
      ring_records := 0;
    endswitch;
    write_queue[id].entry[k].applied := true;
  end;

  rule "memory returns the oldest B of an ID"
    write_queue[id].count > 0 & write_queue[id].entry[0].applied
  ==>
  var w: write_rec_t;
  var n: 0..QUEUE_DEPTH;
  begin
    w := write_queue[id].entry[0];
    n := write_queue[id].count;
    for k := 0 to QUEUE_DEPTH - 2 do
      if k + 1 < n then
        write_queue[id].entry[k] := write_queue[id].entry[k + 1];
      else
        undefine write_queue[id].entry[k];
      endif;
    endfor;
    undefine write_queue[id].entry[QUEUE_DEPTH - 1];
    write_queue[id].count := n - 1;
    deliver_b(id, w);
  end;
endruleset;

startstate
begin
  for s: slot_t do
    slot[s].state := FREE;
    slot[s].frame := false;
    slot[s].aborted := false;
    slot[s].cube_writes := 0;
    for p: plane_t do
      cube[s][p].frame := false;
      cube[s][p].stage := EMPTY;
      undefine plane[s][p];
      undefine plane_writes[s][p];
      undefine detect[s][p];
    endfor;
    undefine records_ready[s];
  endfor;
  for i := 0 to NUM_SLOTS - 1 do
    undefine back_queue[i];
  endfor;
  back_count := 0;
  cube_busy := false;
  undefine cube_slot;
  undefine cube_plane;
  doppler_pos := 0;
  doppler_fill := 0;
  angle_pos := 0;
  angle_plane := 0;
  angle_pieces := 0;
  records_issued := 0;
  header_issued := false;
  ring_records := 0;
  for t: tag_t do
    read[t].busy := false;
    undefine read[t].client;
    undefine read[t].slot;
    undefine read[t].plane;
    undefine read[t].frame;
    undefine read[t].sampled;
    undefine read[t].value;
  endfor;
  for id: write_id_t do
    write_queue[id].count := 0;
    for k := 0 to QUEUE_DEPTH - 1 do
      undefine write_queue[id].entry[k];
    endfor;
  endfor;
end;

-- OWNERSHIP
invariant "cube writes go only to a FRONT slot of their own frame"
  forall k: 0..QUEUE_DEPTH-1 do
    k >= write_queue[0].count
    | (slot[write_queue[0].entry[k].slot].state = FRONT
       & slot[write_queue[0].entry[k].slot].frame = write_queue[0].entry[k].frame)
  end;

invariant "Doppler writes go only to a BACK slot of their own frame"
  forall k: 0..QUEUE_DEPTH-1 do
    k >= write_queue[1].count
    | (slot[write_queue[1].entry[k].slot].state = BACK
       & slot[write_queue[1].entry[k].slot].frame = write_queue[1].entry[k].frame)
  end;

invariant "reads go only to a BACK slot of their own frame"
  forall t: tag_t do
    !read[t].busy
    | (slot[read[t].slot].state = BACK & slot[read[t].slot].frame = read[t].frame)
  end;

invariant "a FREE slot has nothing outstanding"
  forall s: slot_t do
    slot[s].state != FREE
    | (slot[s].cube_writes = 0
       & forall t: tag_t do !read[t].busy | read[t].slot != s end)
  end;

invariant "read tags within their client limits"
  tags_used(RD_DOPPLER) <= DOPPLER_TAGS & tags_used(RD_ANGLE) <= ANGLE_TAGS;

-- PROGRESS
liveness "every frame in flight can drain to idle"
  back_count = 0 & !cube_busy
  & forall s: slot_t do slot[s].state = FREE end
  & forall id: write_id_t do write_queue[id].count = 0 end
  & forall t: tag_t do !read[t].busy end;
