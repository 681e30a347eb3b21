-- Request pipeline and queues, cycle by cycle

const
  NLANE: 3;
  NWORD: 2;
  NHOST: 2;
  NWRITE_ENTRY: 2;
  NREAD_ENTRY: 2;
  MAX_WRITES: 2;
  RESTART_LIMIT: 1;
  SWAP_DELAY: 1;
  COPIES: 1;
  ERRORS: 1;
  STROBES: 2;
  GARBAGE: MAX_WRITES + 1;

  -- Each fault brings back one rule as it stood before a fix, so that the
  -- run script can show the counterexample that the fix removes.
  FAULT: 0;
  F_NO_COPY_BYPASS: 1;
  F_MERGE_INTO_SELECTED: 2;
  F_NO_HOLDING_RESERVE: 3;
  F_WRITE_DURING_RMW: 4;
  F_SWAP_AT_SEND: 5;

type
  lane_t: 0..NLANE-1;
  word_t: 0..NWORD-1;
  word_option_t: 0..NWORD;
  host_t: 0..NHOST-1;
  wentry_t: 0..NWRITE_ENTRY-1;
  rentry_t: 0..NREAD_ENTRY-1;
  version_t: 0..GARBAGE;
  restart_t: 0..RESTART_LIMIT;
  pins_t: 0..NREAD_ENTRY;
  write_count_t: 0..MAX_WRITES;
  write_id_t: 1..MAX_WRITES;
  row_t: enum { SOURCE, SPARE };
  line_t: array[lane_t] of version_t;
  lanes_t: array[lane_t] of boolean;
  words_t: array[word_t] of boolean;

  -- lanes 0 and 1 form word 0, lane 2 is word 1
  strobe_t: enum { ST_FULL, ST_LANE0, ST_WORD0 };

  -- one arrival at the input arbiter per cycle
  arrival_t: 0..NHOST + 4;

  -- one column command or write selection per cycle
  pick_t: 0..NREAD_ENTRY + 2 * NWRITE_ENTRY;

  kind_t: enum { RQ_HOST_READ, RQ_HOST_WRITE, RQ_COPY_READ, RQ_COPY_WRITE };
  request_t: record
    kind: kind_t;
    host: host_t;
    strobe: lanes_t;
    data: line_t;
    poison: words_t;
    tag: restart_t;
    row: row_t;
    half: boolean;
  end;

  stage_t: record
    valid: boolean;
    req: request_t;
  end;

  sparing_t: enum { SP_SOURCE, SP_SPARE, SP_MIRROR, SP_RESTART, SP_HOLD };

  wstate_t: enum { WE_FREE, WE_QUEUED, WE_SELECTED, WE_ISSUED };
  fill_t: enum { FILL_NONE, FILL_WAIT, FILL_READ, FILL_HELD, FILL_MERGE };
  wentry_rec_t: record
    state: wstate_t;
    open: boolean;
    row: row_t;
    data: line_t;
    poison: words_t;
    strobe: lanes_t;
    have: lanes_t;
    fill: fill_t;
    fill_data: line_t;
    fill_poison: words_t;
    merge: boolean;
    merge_strobe: lanes_t;
    merge_data: line_t;
    pins: pins_t;
    older: array[wentry_t] of boolean;
    war: array[rentry_t] of boolean;
    fill_war: array[wentry_t] of boolean;
  end;

  rstate_t: enum { RE_FREE, RE_DRAM, RE_FORWARD, RE_FLIGHT, RE_DATA };
  rkind_t: enum { RD_HOST, RD_COPY };
  rentry_rec_t: record
    state: rstate_t;
    kind: rkind_t;
    host: host_t;
    tag: restart_t;
    row: row_t;
    source: wentry_t;
    data: line_t;
    poison: words_t;
    expect: write_count_t;
  end;

  -- read-modify-write of a buffer line, between its read and its write-back
  rmw_rec_t: record
    valid: boolean;
    entry: wentry_t;
    fill: boolean;
    words: words_t;
    lanes: lanes_t;
    data: line_t;
    poison: words_t;
  end;

  holding_rec_t: record
    reserved: boolean;
    full: boolean;
    entry: wentry_t;
    data: line_t;
    poison: words_t;
  end;

  dram_line_t: record
    data: line_t;
    poison: words_t;
  end;

  hstate_t: enum { H_IDLE, H_READ };

  cphase_t: enum { CP_IDLE, CP_READ_SEND, CP_READ_WAIT, CP_WRITE_SEND,
                   CP_WRITE_SENT, CP_DONE };
  copy_rec_t: record
    phase: cphase_t;
    tag: restart_t;
    data: line_t;
    poison: words_t;
    restart_message: boolean;
    done_message: boolean;
  end;

  sparing_rec_t: record
    active: boolean;
    copied: boolean;
    swapped: boolean;
    swap_count: 0..SWAP_DELAY + 1;
    read_in: boolean;
    restarts: restart_t;
  end;


var
  map_stage: stage_t;
  mirror_pending: boolean;
  enq_stage: stage_t;
  wq: array[wentry_t] of wentry_rec_t;
  rq: array[rentry_t] of rentry_rec_t;
  rmw: rmw_rec_t;
  holding: holding_rec_t;
  write_command: boolean;
  write_command_entry: wentry_t;
  dram: array[row_t] of dram_line_t;
  host: array[host_t] of hstate_t;
  copy: copy_rec_t;
  sparing: sparing_rec_t;

  -- write history in enqueue order, and versions an error destroyed
  history: array[write_id_t] of lanes_t;
  writes: write_count_t;
  enqueued: write_count_t;
  lost: array[lane_t] of array[version_t] of boolean;
  errors_left: 0..ERRORS;
  copies_left: 0..COPIES;

-- Lane and word helpers

function word_of(l: lane_t): word_t;
begin
  if l = 2 then return 1; else return 0; end;
end;

function strobe_lanes(s: strobe_t): lanes_t;
var r: lanes_t;
begin
  for l: lane_t do r[l] := false; end;
  switch s
  case ST_FULL:  for l: lane_t do r[l] := true; end;
  case ST_WORD0: r[0] := true; r[1] := true;
  case ST_LANE0: r[0] := true;
  end;
  return r;
end;

function word_covered(s: lanes_t; w: word_t): boolean;
begin
  return forall l: lane_t do word_of(l) = w -> s[l] end;
end;

function word_touched(s: lanes_t; w: word_t): boolean;
begin
  return exists l: lane_t do word_of(l) = w & s[l] end;
end;

function all_lanes(s: lanes_t): boolean;
begin
  return forall l: lane_t do s[l] end;
end;

function no_words(): words_t;
var r: words_t;
begin
  for w: word_t do r[w] := false; end;
  return r;
end;

-- Reference memory after the first k writes in enqueue order

function ref_after(k: write_count_t): line_t;
var r: line_t;
begin
  for l: lane_t do
    r[l] := 0;
    for i: write_id_t do
      if i <= k & history[i][l] then r[l] := i; end;
    end;
  end;
  return r;
end;

procedure mark_lost(d: line_t; w: word_t);
begin
  for l: lane_t do
    if word_of(l) = w & d[l] != GARBAGE then lost[l][d[l]] := true; end;
  end;
end;

procedure strike(r: row_t; w: word_t);
begin
  mark_lost(dram[r].data, w);
  for l: lane_t do
    if word_of(l) = w then dram[r].data[l] := GARBAGE; end;
  end;
  dram[r].poison[w] := true;
  errors_left := errors_left - 1;
end;

procedure check_line(d: line_t; p: words_t; k: write_count_t);
var e: line_t;
begin
  e := ref_after(k);
  for w: word_t do
    if p[w] then
      assert (exists l: lane_t do word_of(l) = w & lost[l][e[l]] end)
        "poison on data that was never lost";
    else
      for l: lane_t do
        if word_of(l) = w then
          assert d[l] = e[l] "read returned data other than the enqueue-order value";
        end;
      end;
    end;
  end;
end;

-- Address map and sparing stage

function host_row(): row_t;
begin
  if sparing.swapped then return SPARE; else return SOURCE; end;
end;

function sparing_action(): sparing_t;
begin
  if sparing.swapped then return SP_SPARE; end;
  if !sparing.active then return SP_SOURCE; end;
  if sparing.copied then return SP_MIRROR; end;
  if sparing.restarts = RESTART_LIMIT then return SP_HOLD; end;
  if sparing.read_in then return SP_RESTART; end;
  return SP_SOURCE;
end;

function map_held(): boolean;
begin
  return map_stage.valid & map_stage.req.kind = RQ_HOST_WRITE
    & !mirror_pending & sparing_action() = SP_HOLD;
end;

function copy_tag_current(t: restart_t): boolean;
begin
  return sparing.active & !sparing.copied & t = sparing.restarts;
end;

-- Write queue helpers

function unissued(e: wentry_t): boolean;
begin
  return wq[e].state = WE_QUEUED | wq[e].state = WE_SELECTED;
end;

function line_unissued(e: wentry_t; r: row_t): boolean;
begin
  return unissued(e) & wq[e].row = r;
end;

function complete(e: wentry_t): boolean;
begin
  return all_lanes(wq[e].have) & !wq[e].merge & wq[e].fill = FILL_NONE
    & !(rmw.valid & rmw.entry = e);
end;

function partial_word_missing(e: wentry_t): boolean;
begin
  return exists w: word_t do
    word_touched(wq[e].strobe, w) & !word_covered(wq[e].have, w)
  end;
end;

function complete_for_issue(e: wentry_t): boolean;
begin
  return !wq[e].merge & wq[e].fill = FILL_NONE & !partial_word_missing(e)
    & !(rmw.valid & rmw.entry = e);
end;

function candidate(e: wentry_t): boolean;
begin
  return wq[e].state = WE_QUEUED & complete_for_issue(e)
    & !(exists o: wentry_t do wq[e].older[o] end)
    & !(exists r: rentry_t do wq[e].war[r] end)
    & !(exists o: wentry_t do wq[e].fill_war[o] end);
end;

function newest_older(e: wentry_t): wentry_t;
begin
  for o: wentry_t do
    if wq[e].older[o] & !(exists m: wentry_t do wq[e].older[m] & wq[m].older[o] end) then
      return o;
    end;
  end;
  error "no older entry";
end;

function has_older(e: wentry_t): boolean;
begin
  return exists o: wentry_t do wq[e].older[o] end;
end;

procedure free_write_entry(e: wentry_t);
begin
  for o: wentry_t do
    if o != e & wq[o].state != WE_FREE then
      wq[o].older[e] := false;
      assert !wq[o].fill_war[e] "write entry freed with its fill read pending";
    end;
  end;
  undefine wq[e];
  wq[e].state := WE_FREE;
end;

procedure request_fill(e: wentry_t);
begin
  if wq[e].fill = FILL_NONE & !all_lanes(wq[e].have) then
    wq[e].fill := FILL_WAIT;
  end;
end;

procedure fill_issued(e: wentry_t);
begin
  for n: wentry_t do
    if wq[n].state != WE_FREE then wq[n].fill_war[e] := false; end;
  end;
end;

function has_free_write(): boolean;
begin
  return exists e: wentry_t do wq[e].state = WE_FREE end;
end;

function free_write_slot(): wentry_t;
begin
  for e: wentry_t do
    if wq[e].state = WE_FREE then return e; end;
  end;
  error "no free write entry";
end;

function has_free_read(): boolean;
begin
  return exists q: rentry_t do rq[q].state = RE_FREE end;
end;

function free_read_slot(): rentry_t;
begin
  for q: rentry_t do
    if rq[q].state = RE_FREE then return q; end;
  end;
  error "no free read entry";
end;

function is_open(e: wentry_t; r: row_t): boolean;
begin
  return wq[e].state != WE_FREE & wq[e].open & wq[e].row = r;
end;

function has_open(r: row_t): boolean;
begin
  return exists e: wentry_t do is_open(e, r) end;
end;

function open_entry(r: row_t): wentry_t;
begin
  for e: wentry_t do
    if is_open(e, r) then return e; end;
  end;
  error "no open entry";
end;

-- Quiescence

function quiescent(): boolean;
begin
  return !map_stage.valid & !enq_stage.valid & !write_command & !rmw.valid
    & !holding.reserved
    & (forall e: wentry_t do wq[e].state = WE_FREE end)
    & (forall r: rentry_t do rq[r].state = RE_FREE end)
    & (forall h: host_t do host[h] = H_IDLE end)
    & (copy.phase = CP_IDLE | copy.phase = CP_DONE)
    & !copy.restart_message & !copy.done_message
    & sparing.swap_count = 0;
end;

function memory_matches(): boolean;
var e: line_t;
begin
  e := ref_after(enqueued);
  return forall w: word_t do
    dram[host_row()].poison[w]
      | (forall l: lane_t do word_of(l) = w -> dram[host_row()].data[l] = e[l] end)
  end;
end;

-- Per-cycle steps

-- Return read data to its requester, one cycle after it is ready.
procedure return_read(r: rentry_t);
begin
  check_line(rq[r].data, rq[r].poison, rq[r].expect);
  switch rq[r].kind
  case RD_HOST:
    if host[rq[r].host] != H_READ then
      error "read data to a host that has no read outstanding";
    end;
    host[rq[r].host] := H_IDLE;
  case RD_COPY:
    if copy.phase = CP_READ_WAIT & rq[r].tag = copy.tag then
      copy.data := rq[r].data;
      copy.poison := rq[r].poison;
      copy.phase := CP_WRITE_SEND;
    elsif copy.phase = CP_IDLE then
      error "copy data with no copy running";
    end;
  end;
  undefine rq[r];
  rq[r].state := RE_FREE;
end;

procedure deliver_copy_messages();
begin
  if copy.restart_message then
    switch copy.phase
    case CP_READ_WAIT, CP_WRITE_SEND, CP_WRITE_SENT:
      copy.phase := CP_READ_SEND;
      copy.tag := copy.tag + 1;
      undefine copy.data;
      undefine copy.poison;
    else
      error "restart in a copy phase that does not expect it";
    end;
    copy.restart_message := false;
  end;
  if copy.done_message then
    if copy.phase != CP_WRITE_SENT then
      error "column done in a copy phase that does not expect it";
    end;
    copy.phase := CP_DONE;
    undefine copy.data;
    undefine copy.poison;
    undefine copy.tag;
    copy.done_message := false;
  end;
end;

-- Issue the write command of the entry selected last cycle.
procedure issue_write(e: wentry_t);
begin
  assert wq[e].state = WE_SELECTED "write command for an entry not selected";
  assert !has_older(e) "write issued ahead of an older write to its line";
  for w: word_t do
    if word_touched(wq[e].strobe, w) then
      assert word_covered(wq[e].have, w) "write issued with a partial word";
      for l: lane_t do
        if word_of(l) = w then dram[wq[e].row].data[l] := wq[e].data[l]; end;
      end;
      dram[wq[e].row].poison[w] := wq[e].poison[w];
    end;
  end;
  for o: wentry_t do
    if o != e & wq[o].state != WE_FREE then wq[o].older[e] := false; end;
  end;
  wq[e].state := WE_ISSUED;
  if wq[e].pins = 0 & wq[e].fill = FILL_NONE then free_write_entry(e); end;
end;

-- Write back the read-modify-write started last cycle.
procedure rmw_write_back();
var e: wentry_t;
begin
  e := rmw.entry;
  assert wq[e].state != WE_FREE "read-modify-write into a free entry";
  for l: lane_t do
    if rmw.lanes[l] then
      wq[e].data[l] := rmw.data[l];
      wq[e].have[l] := true;
    end;
  end;
  for w: word_t do
    if rmw.words[w] then wq[e].poison[w] := rmw.poison[w]; end;
  end;
  if rmw.fill then
    wq[e].fill := FILL_NONE;
    for w: word_t do
      if rmw.words[w] & rmw.poison[w] then mark_lost(wq[e].data, w); end;
    end;
    undefine holding;
    holding.reserved := false;
    holding.full := false;
    if wq[e].state = WE_ISSUED & wq[e].pins = 0 then free_write_entry(e); end;
  else
    for l: lane_t do
      if wq[e].merge_strobe[l] then wq[e].strobe[l] := true; end;
    end;
    wq[e].merge := false;
    undefine wq[e].merge_strobe;
    undefine wq[e].merge_data;
    if partial_word_missing(e) then request_fill(e); end;
  end;
  undefine rmw;
  rmw.valid := false;
end;

-- Start a merge read-modify-write: read the entry, lay the new bytes over it.
procedure start_merge(e: wentry_t);
begin
  rmw.valid := true;
  rmw.entry := e;
  rmw.fill := false;
  for w: word_t do
    rmw.words[w] := word_touched(wq[e].merge_strobe, w);
    if word_covered(wq[e].merge_strobe, w) then
      rmw.poison[w] := false;
    else
      rmw.poison[w] := wq[e].poison[w];
    end;
  end;
  for l: lane_t do
    rmw.lanes[l] := rmw.words[word_of(l)] & (wq[e].merge_strobe[l] | wq[e].have[l]);
    if wq[e].merge_strobe[l] then
      rmw.data[l] := wq[e].merge_data[l];
      -- bytes merged into a poisoned word stay poisoned
      if rmw.poison[word_of(l)] then lost[l][rmw.data[l]] := true; end;
    elsif rmw.lanes[l] then
      rmw.data[l] := wq[e].data[l];
    else
      undefine rmw.data[l];
    end;
  end;
end;

-- Start a fill read-modify-write: stored bytes go under the missing lanes.
procedure start_fill(e: wentry_t);
begin
  rmw.valid := true;
  rmw.entry := e;
  rmw.fill := true;
  for w: word_t do
    rmw.words[w] := !word_covered(wq[e].have, w);
    rmw.poison[w] := wq[e].poison[w] | (rmw.words[w] & holding.poison[w]);
  end;
  for l: lane_t do
    rmw.lanes[l] := rmw.words[word_of(l)];
    if rmw.words[word_of(l)] then
      if wq[e].have[l] then
        rmw.data[l] := wq[e].data[l];
      else
        rmw.data[l] := holding.data[l];
      end;
    else
      undefine rmw.data[l];
    end;
  end;
end;

-- Enqueue stage

function writes_entry_blocked(e: wentry_t): boolean;
begin
  if FAULT = F_WRITE_DURING_RMW then return wq[e].merge; end;
  return wq[e].merge | (rmw.valid & rmw.entry = e);
end;

-- Put a write into the queue. Fully strobed words are written at once, and
-- partly strobed words of an open entry are left to a merge
-- read-modify-write. Sets done when the write left the stage.
procedure enqueue_write(q: request_t; port_busy: boolean; var done: boolean);
var e: wentry_t; n: wentry_t;
begin
  done := false;
  if has_open(q.row) then
    e := open_entry(q.row);
    if port_busy | writes_entry_blocked(e) then return; end;
    assert q.kind != RQ_COPY_WRITE "copy write merged into an open entry";
    for w: word_t do
      if word_covered(q.strobe, w) then
        for l: lane_t do
          if word_of(l) = w then
            wq[e].data[l] := q.data[l];
            wq[e].have[l] := true;
            wq[e].strobe[l] := true;
          end;
        end;
        wq[e].poison[w] := false;
      end;
    end;
    if exists w: word_t do word_touched(q.strobe, w) & !word_covered(q.strobe, w) end then
      wq[e].merge := true;
      for l: lane_t do
        wq[e].merge_strobe[l] := q.strobe[l] & !word_covered(q.strobe, word_of(l));
        if wq[e].merge_strobe[l] then
          wq[e].merge_data[l] := q.data[l];
        else
          undefine wq[e].merge_data[l];
        end;
      end;
    end;
    done := true;
    return;
  end;

  if port_busy | !has_free_write() then return; end;
  n := free_write_slot();
  wq[n].state := WE_QUEUED;
  wq[n].open := true;
  wq[n].row := q.row;
  for l: lane_t do
    if q.strobe[l] then wq[n].data[l] := q.data[l]; else undefine wq[n].data[l]; end;
  end;
  if q.kind = RQ_COPY_WRITE then
    wq[n].poison := q.poison;
  else
    wq[n].poison := no_words();
  end;
  wq[n].strobe := q.strobe;
  wq[n].have := q.strobe;
  wq[n].merge := false;
  wq[n].pins := 0;
  for o: wentry_t do
    wq[n].older[o] := o != n & line_unissued(o, q.row);
    wq[n].fill_war[o] := o != n & wq[o].state != WE_FREE & wq[o].row = q.row
      & wq[o].fill = FILL_WAIT;
  end;
  for r: rentry_t do
    wq[n].war[r] := rq[r].state = RE_DRAM & rq[r].row = q.row;
  end;
  if partial_word_missing(n) then wq[n].fill := FILL_WAIT; else wq[n].fill := FILL_NONE; end;
  done := true;
end;

-- Put a read into the queue, forwarding from the newest unissued write
-- entry of its line.
procedure enqueue_read(q: request_t; k: rkind_t; var done: boolean);
var r: rentry_t;
begin
  done := false;
  if !has_free_read() then return; end;
  r := free_read_slot();
  rq[r].kind := k;
  if k = RD_HOST then rq[r].host := q.host; end;
  if k = RD_COPY then rq[r].tag := q.tag; end;
  rq[r].row := q.row;
  rq[r].expect := enqueued;
  rq[r].state := RE_DRAM;
  for e: wentry_t do
    if line_unissued(e, q.row)
       & !(exists n: wentry_t do n != e & line_unissued(n, q.row) & wq[n].older[e] end) then
      rq[r].state := RE_FORWARD;
      rq[r].source := e;
      wq[e].pins := wq[e].pins + 1;
      wq[e].open := false;
      request_fill(e);
    end;
  end;
  done := true;
end;

procedure enqueue(port_busy: boolean; var done: boolean);
var q: request_t; e: line_t;
begin
  q := enq_stage.req;
  done := false;
  switch q.kind
  case RQ_HOST_READ:
    enqueue_read(q, RD_HOST, done);
  case RQ_COPY_READ:
    enqueue_read(q, RD_COPY, done);
  case RQ_HOST_WRITE:
    enqueue_write(q, port_busy, done);
    if done then
      -- The spare half of a mirror write goes first and alone counts as
      -- the enqueue of the host write.
      if !q.half then enqueued := enqueued + 1; end;
    end;
  case RQ_COPY_WRITE:
    e := ref_after(enqueued);
    check_line(q.data, q.poison, enqueued);
    enqueue_write(q, port_busy, done);
    if done & FAULT != F_SWAP_AT_SEND then
      sparing.swap_count := SWAP_DELAY + 1;
    end;
  end;
  if done then
    undefine enq_stage;
    enq_stage.valid := false;
  end;
end;

-- Sparing stage: map the request, apply the copy window, and pass it on.
procedure sparing_pass(var q: request_t; var pass: boolean; var stay: boolean);
var a: sparing_t;
begin
  pass := true;
  stay := false;
  switch q.kind
  case RQ_HOST_READ:
    q.row := host_row();
  case RQ_HOST_WRITE:
    a := sparing_action();
    q.half := mirror_pending;
    if mirror_pending then
      q.row := SOURCE;
    else
      switch a
      case SP_HOLD:
        pass := false;
        stay := true;
      case SP_MIRROR:
        q.row := SPARE;
        stay := true;
      case SP_RESTART:
        q.row := SOURCE;
        sparing.restarts := sparing.restarts + 1;
        sparing.read_in := false;
        assert !copy.restart_message "restart sent twice";
        copy.restart_message := true;
      case SP_SOURCE:
        q.row := SOURCE;
      case SP_SPARE:
        q.row := SPARE;
      end;
    end;
  case RQ_COPY_READ:
    assert copy_tag_current(q.tag) "stale copy read reached the sparing stage";
    sparing.read_in := true;
    q.row := SOURCE;
  case RQ_COPY_WRITE:
    if copy_tag_current(q.tag) then
      assert sparing.read_in "copy write without its copy read";
      sparing.copied := true;
      sparing.read_in := false;
      assert !copy.done_message "column done sent twice";
      copy.done_message := true;
      q.row := SPARE;
    else
      pass := false;
    end;
  end;
end;

-- Offer from the copy engine or a host at the input arbiter
function offer_valid(a: arrival_t): boolean;
begin
  if a = 0 then return true; end;
  if a <= NHOST then return host[a - 1] = H_IDLE; end;
  if a <= NHOST + 3 then return writes < MAX_WRITES & a - NHOST <= STROBES; end;
  return copy.phase = CP_READ_SEND | copy.phase = CP_WRITE_SEND;
end;

function offer(a: arrival_t): request_t;
var q: request_t; s: strobe_t;
begin
  undefine q;
  if a <= NHOST then
    q.kind := RQ_HOST_READ;
    q.host := a - 1;
  elsif a <= NHOST + 3 then
    q.kind := RQ_HOST_WRITE;
    if a = NHOST + 1 then s := ST_FULL;
    elsif a = NHOST + 2 then s := ST_LANE0;
    else s := ST_WORD0;
    end;
    q.strobe := strobe_lanes(s);
    for l: lane_t do
      if q.strobe[l] then q.data[l] := writes + 1; else undefine q.data[l]; end;
    end;
  else
    q.tag := copy.tag;
    if copy.phase = CP_READ_SEND then
      q.kind := RQ_COPY_READ;
    else
      q.kind := RQ_COPY_WRITE;
      q.data := copy.data;
      q.poison := copy.poison;
      for l: lane_t do q.strobe[l] := true; end;
    end;
  end;
  return q;
end;

procedure accept_offer(a: arrival_t; q: request_t);
begin
  if a <= NHOST then
    host[a - 1] := H_READ;
  elsif a <= NHOST + 3 then
    writes := writes + 1;
    history[writes] := q.strobe;
  else
    if copy.phase = CP_READ_SEND then
      copy.phase := CP_READ_WAIT;
    else
      copy.phase := CP_WRITE_SENT;
      if FAULT = F_SWAP_AT_SEND then sparing.swapped := true; end;
    end;
  end;
end;

-- Scheduler pick: a read command, a fill read, or a write selection. Errors
-- are injected into fill reads only.
function pick_valid(p: pick_t; u: word_option_t): boolean;
var e: wentry_t; r: rentry_t;
begin
  if p = 0 then return u = NWORD; end;
  if write_command then return false; end;
  if p <= NREAD_ENTRY then
    r := p - 1;
    return rq[r].state = RE_DRAM & u = NWORD;
  end;
  if p <= NREAD_ENTRY + NWRITE_ENTRY then
    e := p - NREAD_ENTRY - 1;
    return wq[e].state != WE_FREE & wq[e].fill = FILL_WAIT & !has_older(e)
      & (!holding.reserved | FAULT = F_NO_HOLDING_RESERVE)
      & (u = NWORD | (errors_left > 0 & !dram[wq[e].row].poison[u]));
  end;
  e := p - NREAD_ENTRY - NWRITE_ENTRY - 1;
  return u = NWORD & candidate(e);
end;

startstate "reset"
begin
  undefine map_stage;
  map_stage.valid := false;
  mirror_pending := false;
  undefine enq_stage;
  enq_stage.valid := false;
  for e: wentry_t do undefine wq[e]; wq[e].state := WE_FREE; end;
  for r: rentry_t do undefine rq[r]; rq[r].state := RE_FREE; end;
  undefine rmw;
  rmw.valid := false;
  undefine holding;
  holding.reserved := false;
  holding.full := false;
  write_command := false;
  undefine write_command_entry;
  for rw: row_t do
    for l: lane_t do dram[rw].data[l] := 0; end;
    dram[rw].poison := no_words();
  end;
  for h: host_t do host[h] := H_IDLE; end;
  undefine copy;
  copy.phase := CP_IDLE;
  copy.restart_message := false;
  copy.done_message := false;
  sparing.active := false;
  sparing.copied := false;
  sparing.swapped := false;
  sparing.swap_count := 0;
  sparing.read_in := false;
  sparing.restarts := 0;
  undefine history;
  writes := 0;
  enqueued := 0;
  for l: lane_t do
    for v: version_t do lost[l][v] := false; end;
  end;
  errors_left := ERRORS;
  copies_left := COPIES;
end;

-- One controller cycle

ruleset a: arrival_t; p: pick_t; u: word_option_t do
  rule "cycle"
    offer_valid(a) & pick_valid(p, u)
    & (a = 0 | !map_stage.valid | !map_held() | a = NHOST + 4)
  ==>
  var port_busy: boolean; done: boolean; pass: boolean; stay: boolean;
      q: request_t; e: wentry_t; r: rentry_t; enq_free: boolean; map_free: boolean;
      port_b: boolean;
  begin
    -- return read data and deliver copy messages
    for x: rentry_t do
      if rq[x].state = RE_DATA then return_read(x); end;
    end;
    deliver_copy_messages();

    -- data of last cycle's read commands arrives
    for x: rentry_t do
      if rq[x].state = RE_FLIGHT then rq[x].state := RE_DATA; end;
    end;
    for x: wentry_t do
      if wq[x].state != WE_FREE & wq[x].fill = FILL_READ then
        if holding.full then error "fill data returned with no holding line"; end;
        wq[x].fill := FILL_HELD;
        holding.reserved := true;
        holding.full := true;
        holding.entry := x;
        holding.data := wq[x].fill_data;
        holding.poison := wq[x].fill_poison;
        undefine wq[x].fill_data;
        undefine wq[x].fill_poison;
      end;
    end;

    -- issue the write selected last cycle
    if write_command then
      issue_write(write_command_entry);
      write_command := false;
      undefine write_command_entry;
    end;

    -- write back last cycle's read-modify-write
    port_busy := rmw.valid;
    if rmw.valid then rmw_write_back(); end;

    -- scheduler
    if p > 0 & p <= NREAD_ENTRY then
      r := p - 1;
      rq[r].data := dram[rq[r].row].data;
      rq[r].poison := dram[rq[r].row].poison;
      rq[r].state := RE_FLIGHT;
      for x: wentry_t do
        if wq[x].state != WE_FREE then wq[x].war[r] := false; end;
      end;
    elsif p > NREAD_ENTRY & p <= NREAD_ENTRY + NWRITE_ENTRY then
      e := p - NREAD_ENTRY - 1;
      if u != NWORD then strike(wq[e].row, u); end;
      holding.reserved := true;
      wq[e].fill_data := dram[wq[e].row].data;
      wq[e].fill_poison := dram[wq[e].row].poison;
      wq[e].fill := FILL_READ;
      fill_issued(e);
    elsif p > NREAD_ENTRY + NWRITE_ENTRY then
      e := p - NREAD_ENTRY - NWRITE_ENTRY - 1;
      wq[e].state := WE_SELECTED;
      wq[e].open := FAULT = F_MERGE_INTO_SELECTED;
      write_command := true;
      write_command_entry := e;
    end;

    -- second read port: read-modify-write, fill from an older entry, forward
    port_b := false;
    for x: wentry_t do
      if !port_b & wq[x].state != WE_FREE & wq[x].fill = FILL_HELD
         & !rmw.valid & !wq[x].merge then
        start_fill(x);
        wq[x].fill := FILL_MERGE;
        port_b := true;
      end;
    end;
    for x: wentry_t do
      if !port_b & wq[x].state != WE_FREE & wq[x].merge & !rmw.valid then
        start_merge(x);
        port_b := true;
      end;
    end;
    for x: wentry_t do
      if !port_b & wq[x].state != WE_FREE & wq[x].fill = FILL_WAIT & has_older(x)
         & !holding.reserved then
        e := newest_older(x);
        if complete(e) then
          holding.reserved := true;
          holding.full := true;
          holding.entry := x;
          holding.data := wq[e].data;
          holding.poison := wq[e].poison;
          wq[x].fill := FILL_HELD;
          fill_issued(x);
          port_b := true;
        end;
      end;
    end;
    for x: rentry_t do
      if !port_b & rq[x].state = RE_FORWARD then
        e := rq[x].source;
        if complete(e) then
          rq[x].data := wq[e].data;
          rq[x].poison := wq[e].poison;
          rq[x].state := RE_DATA;
          undefine rq[x].source;
          wq[e].pins := wq[e].pins - 1;
          if wq[e].pins = 0 & wq[e].state = WE_ISSUED & wq[e].fill = FILL_NONE then
            free_write_entry(e);
          end;
          port_b := true;
        end;
      end;
    end;

    -- enqueue stage
    enq_free := !enq_stage.valid;
    if enq_stage.valid then
      enqueue(port_busy, done);
      enq_free := done;
      if FAULT = F_MERGE_INTO_SELECTED then
        for x: wentry_t do
          if wq[x].state = WE_SELECTED then wq[x].open := false; end;
        end;
      end;
    end;

    -- sparing stage
    map_free := !map_stage.valid;
    if map_stage.valid & enq_free then
      q := map_stage.req;
      sparing_pass(q, pass, stay);
      if pass then
        enq_stage.valid := true;
        enq_stage.req := q;
        enq_free := false;
      end;
      if stay then
        mirror_pending := pass;
      else
        mirror_pending := false;
        undefine map_stage;
        map_stage.valid := false;
        map_free := true;
      end;
    end;

    -- input arbiter, with copy requests going around a held write
    if a > 0 then
      q := offer(a);
      if map_free then
        accept_offer(a, q);
        map_stage.valid := true;
        map_stage.req := q;
      elsif a = NHOST + 4 & FAULT != F_NO_COPY_BYPASS & map_held() & enq_free then
        accept_offer(a, q);
        sparing_pass(q, pass, stay);
        if pass then
          enq_stage.valid := true;
          enq_stage.req := q;
        end;
      end;
    end;

    -- table entry turns to the spare row one cycle after the last copy write
    if sparing.swap_count > 0 then
      sparing.swap_count := sparing.swap_count - 1;
      if sparing.swap_count = 0 then
        sparing.swapped := true;
        sparing.active := false;
        sparing.copied := false;
        sparing.read_in := false;
        sparing.restarts := 0;
      end;
    end;
  end;
end;

rule "copy start"
  copy.phase = CP_IDLE & copies_left > 0
==>
begin
  copies_left := 0;
  copy.phase := CP_READ_SEND;
  copy.tag := 0;
  sparing.active := true;
  sparing.copied := false;
  sparing.restarts := 0;
  sparing.read_in := false;
end;

-- Ownership and poison invariants

invariant "one open write entry per line"
  forall x: wentry_t do forall y: wentry_t do
    (x != y & wq[x].state != WE_FREE & wq[y].state != WE_FREE
     & wq[x].open & wq[y].open) -> wq[x].row != wq[y].row
  end end;

invariant "no garbage behind a clean DRAM word"
  forall rw: row_t do forall l: lane_t do
    dram[rw].data[l] = GARBAGE -> dram[rw].poison[word_of(l)]
  end end;

invariant "no garbage behind a clean queued word"
  forall x: wentry_t do forall l: lane_t do
    (wq[x].state != WE_FREE & wq[x].have[l]) ->
      (wq[x].data[l] = GARBAGE -> wq[x].poison[word_of(l)])
  end end;

invariant "no garbage behind a clean read word"
  forall x: rentry_t do forall l: lane_t do
    (rq[x].state = RE_DATA | rq[x].state = RE_FLIGHT) ->
      (rq[x].data[l] = GARBAGE -> rq[x].poison[word_of(l)])
  end end;

invariant "memory matches enqueue order when idle"
  quiescent() -> memory_matches();

liveness "every request completes"
  quiescent();
