-- Request ordering at message level

const
  NCOL: 1;
  NLANE: 3;
  NWORD: 2;
  NHOST: 2;
  NWRITE_ENTRY: 2;
  NREAD_ENTRY: 2;
  PIPE_DEPTH: 1;
  MERGE_DEPTH: 1;
  MAX_WRITES: 2;
  RESTART_LIMIT: 1;
  COPIES: 1;
  SCRUBS: 1;
  ERRORS: 1;
  STROBES: 3;
  GARBAGE: MAX_WRITES + 1;

  -- Each fault brings back one rule as it stood before a fix, so that the
  -- run script can show the counterexample that the fix removes.
  FAULT: 0;
  F_NO_COPY_BYPASS: 1;
  F_OPEN_AFTER_SELECT: 2;
  F_FILL_IGNORES_OLDER: 3;
  F_FORWARD_WITHOUT_FILL: 4;
  F_FORWARD_DROPS_POISON: 5;
  F_SCRUB_KEEPS_WRITEBACK: 6;
  F_UNPIN_REOPENS: 7;
  F_COPY_DATA_UNTAGGED: 8;
  F_FILL_NOT_ORDERED: 9;

type
  col_t: 0..NCOL-1;
  col_count_t: 0..NCOL;
  lane_t: 0..NLANE-1;
  word_t: 0..NWORD-1;
  word_option_t: 0..NWORD;
  host_t: scalarset(NHOST);
  wentry_t: scalarset(NWRITE_ENTRY);
  rentry_t: scalarset(NREAD_ENTRY);
  slot_t: 0..PIPE_DEPTH-1;
  pipe_count_t: 0..PIPE_DEPTH;
  merge_count_t: 0..MERGE_DEPTH;
  merge_slot_t: 0..MERGE_DEPTH-1;
  version_t: 0..GARBAGE;
  restart_t: 0..RESTART_LIMIT;
  write_count_t: 0..MAX_WRITES;
  write_id_t: 1..MAX_WRITES;
  pins_t: 0..NREAD_ENTRY;
  row_t: enum { SOURCE, SPARE };
  line_t: array[lane_t] of version_t;
  lanes_t: array[lane_t] of boolean;
  words_t: array[word_t] of boolean;

  -- lanes 0 and 1 form word 0, lane 2 is word 1
  strobe_t: enum { ST_FULL, ST_LANE0, ST_WORD0 };

  kind_t: enum { RQ_HOST_READ, RQ_HOST_WRITE, RQ_COPY_READ, RQ_COPY_WRITE,
                 RQ_SCRUB_READ, RQ_SCRUB_WRITE };
  request_t: record
    kind: kind_t;
    col: col_t;
    host: host_t;
    strobe: lanes_t;
    data: line_t;
    poison: words_t;
    tag: restart_t;
  end;

  status_t: enum { GO, HOLD, FULL, DROP };
  sparing_t: enum { SP_SOURCE, SP_SPARE, SP_MIRROR, SP_RESTART, SP_HOLD };

  merge_t: record
    strobe: lanes_t;
    data: line_t;
  end;

  wstate_t: enum { WE_FREE, WE_QUEUED, WE_SELECTED, WE_ISSUED };
  fill_t: enum { FILL_NONE, FILL_WAIT, FILL_BACK };
  wentry_rec_t: record
    state: wstate_t;
    open: boolean;
    row: row_t;
    col: col_t;
    data: line_t;
    poison: words_t;
    strobe: lanes_t;
    have: lanes_t;
    fill: fill_t;
    fill_data: line_t;
    fill_poison: words_t;
    merges: merge_count_t;
    merge_queue: array[merge_slot_t] of merge_t;
    pins: pins_t;
    older: array[wentry_t] of boolean;
    war: array[rentry_t] of boolean;
    fill_war: array[wentry_t] of boolean;
  end;

  rstate_t: enum { RE_FREE, RE_DRAM, RE_FORWARD, RE_DATA };
  rkind_t: enum { RD_HOST, RD_COPY, RD_SCRUB };
  rentry_rec_t: record
    state: rstate_t;
    kind: rkind_t;
    host: host_t;
    tag: restart_t;
    row: row_t;
    col: col_t;
    source: wentry_t;
    data: line_t;
    poison: words_t;
    expect: write_count_t;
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
    col: col_t;
    tag: restart_t;
    data: line_t;
    poison: words_t;
    restart_message: boolean;
    done_message: boolean;
  end;

  sparing_rec_t: record
    active: boolean;
    swapped: boolean;
    swap_pending: boolean;
    col: col_count_t;
    read_in: boolean;
    restarts: restart_t;
  end;

  sphase_t: enum { SC_IDLE, SC_READ_SENT, SC_WRITE_SEND, SC_WRITE_SENT };
  scrub_rec_t: record
    phase: sphase_t;
    col: col_t;
    dirty: boolean;
    data: line_t;
    mask: words_t;
  end;

var
  pipe: array[slot_t] of request_t;
  pipe_count: pipe_count_t;
  wq: array[wentry_t] of wentry_rec_t;
  rq: array[rentry_t] of rentry_rec_t;
  dram: array[row_t] of array[col_t] of dram_line_t;
  host: array[host_t] of hstate_t;
  copy: copy_rec_t;
  sparing: sparing_rec_t;
  scrub: scrub_rec_t;

  -- write history in enqueue order, and versions an error destroyed
  history: array[write_id_t] of lanes_t;
  writes: write_count_t;
  enqueued: write_count_t;
  lost: array[col_t] of array[lane_t] of array[version_t] of boolean;
  errors_left: 0..ERRORS;
  scrubs_left: 0..SCRUBS;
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

function strobe_enabled(s: strobe_t): boolean;
begin
  switch s
  case ST_FULL:  return true;
  case ST_LANE0: return STROBES >= 2;
  case ST_WORD0: return STROBES >= 3;
  end;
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

function any_word(p: words_t): boolean;
begin
  return exists w: word_t do p[w] end;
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

function ref(): line_t;
begin
  return ref_after(enqueued);
end;

-- Address map

function host_row(): row_t;
begin
  if sparing.swapped then return SPARE; else return SOURCE; end;
end;

function sparing_action(c: col_t): sparing_t;
begin
  if sparing.swapped then return SP_SPARE; end;
  if !sparing.active then return SP_SOURCE; end;
  if c < sparing.col then return SP_MIRROR; end;
  if c = sparing.col then
    if sparing.restarts = RESTART_LIMIT then return SP_HOLD; end;
    if sparing.read_in then return SP_RESTART; end;
  end;
  return SP_SOURCE;
end;

-- Poison bookkeeping

procedure mark_lost(c: col_t; d: line_t; w: word_t);
begin
  for l: lane_t do
    if word_of(l) = w & d[l] != GARBAGE then
      lost[c][l][d[l]] := true;
    end;
  end;
end;

-- An uncorrectable error destroys the stored word for good.
procedure strike(r: row_t; c: col_t; w: word_t);
begin
  mark_lost(c, dram[r][c].data, w);
  for l: lane_t do
    if word_of(l) = w then dram[r][c].data[l] := GARBAGE; end;
  end;
  dram[r][c].poison[w] := true;
  errors_left := errors_left - 1;
end;

-- A poisoned word may stand in for data only if a version it should
-- hold is lost. An unpoisoned word must hold exactly the expected data.
procedure check_line(c: col_t; d: line_t; p: words_t; k: write_count_t);
var e: line_t;
begin
  e := ref_after(k);
  for w: word_t do
    if p[w] then
      assert (exists l: lane_t do word_of(l) = w & lost[c][l][e[l]] end)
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

-- Write queue helpers

function same_line(e: wentry_t; r: row_t; c: col_t): boolean;
begin
  return wq[e].state != WE_FREE & wq[e].row = r & wq[e].col = c;
end;

function unissued(e: wentry_t): boolean;
begin
  return wq[e].state = WE_QUEUED | wq[e].state = WE_SELECTED;
end;

function open_entry_exists(r: row_t; c: col_t): boolean;
begin
  return exists e: wentry_t do same_line(e, r, c) & wq[e].open end;
end;

function unissued_entry_exists(r: row_t; c: col_t): boolean;
begin
  return exists e: wentry_t do same_line(e, r, c) & unissued(e) end;
end;

function free_entries(): 0..NWRITE_ENTRY;
var n: 0..NWRITE_ENTRY;
begin
  n := 0;
  for e: wentry_t do
    if wq[e].state = WE_FREE then n := n + 1; end;
  end;
  return n;
end;

function free_read_entry(): boolean;
begin
  return exists r: rentry_t do rq[r].state = RE_FREE end;
end;

-- A write merges into the open entry of its line, else takes a new one.
function needs_entry(r: row_t; c: col_t): boolean;
begin
  return !open_entry_exists(r, c);
end;

function merge_room(r: row_t; c: col_t): boolean;
begin
  return forall e: wentry_t do
    (same_line(e, r, c) & wq[e].open) -> wq[e].merges < MERGE_DEPTH
  end;
end;

function complete(e: wentry_t): boolean;
begin
  return all_lanes(wq[e].have) & wq[e].merges = 0 & wq[e].fill = FILL_NONE;
end;

function partial_word_missing(e: wentry_t): boolean;
begin
  return exists w: word_t do
    word_touched(wq[e].strobe, w) & !word_covered(wq[e].have, w)
  end;
end;

function candidate(e: wentry_t): boolean;
begin
  return wq[e].state = WE_QUEUED & wq[e].merges = 0 & wq[e].fill = FILL_NONE
    & !partial_word_missing(e)
    & !(exists o: wentry_t do wq[e].older[o] end)
    & !(exists r: rentry_t do wq[e].war[r] end)
    & !(exists o: wentry_t do wq[e].fill_war[o] end);
end;

procedure free_write_entry(e: wentry_t);
begin
  for o: wentry_t do
    if o != e & wq[o].state != WE_FREE then
      wq[o].older[e] := false;
      assert !wq[o].fill_war[e] "write entry freed with its fill read pending";
    end;
  end;
  for r: rentry_t do
    if rq[r].state = RE_FORWARD then
      assert rq[r].source != e "write entry freed under a pending forward";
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

procedure enqueue_write(r: row_t; c: col_t; s: lanes_t; d: line_t; p: words_t);
var found: boolean;
begin
  found := false;
  for e: wentry_t do
    if !found & same_line(e, r, c) & wq[e].open then
      found := true;
      assert wq[e].merges < MERGE_DEPTH "merge queue overflow";
      wq[e].merge_queue[wq[e].merges].strobe := s;
      wq[e].merge_queue[wq[e].merges].data := d;
      wq[e].merges := wq[e].merges + 1;
      assert !any_word(p) "poisoned data merged into an open entry";
    end;
  end;
  for e: wentry_t do
    if !found & wq[e].state = WE_FREE then
      found := true;
      wq[e].state := WE_QUEUED;
      wq[e].open := true;
      wq[e].row := r;
      wq[e].col := c;
      for l: lane_t do
        if s[l] then wq[e].data[l] := d[l]; else undefine wq[e].data[l]; end;
      end;
      wq[e].poison := p;
      wq[e].strobe := s;
      wq[e].have := s;
      wq[e].merges := 0;
      wq[e].pins := 0;
      for o: wentry_t do
        wq[e].older[o] := o != e & same_line(o, r, c) & unissued(o);
      end;
      for q: rentry_t do
        wq[e].war[q] := rq[q].state = RE_DRAM & rq[q].row = r & rq[q].col = c;
      end;
      for o: wentry_t do
        wq[e].fill_war[o] := o != e & same_line(o, r, c) & wq[o].fill = FILL_WAIT
          & FAULT != F_FILL_NOT_ORDERED;
      end;
      if partial_word_missing(e) then
        wq[e].fill := FILL_WAIT;
      else
        wq[e].fill := FILL_NONE;
      end;
    end;
  end;
  assert found "write enqueued with no room";
end;

function free_read_slot(): rentry_t;
var f: rentry_t;
begin
  undefine f;
  for q: rentry_t do
    if isundefined(f) & rq[q].state = RE_FREE then f := q; end;
  end;
  assert !isundefined(f) "read enqueued with no room";
  return f;
end;

function newest_unissued(e: wentry_t; r: row_t; c: col_t): boolean;
begin
  return same_line(e, r, c) & unissued(e)
    & !(exists n: wentry_t do n != e & same_line(n, r, c) & unissued(n)
          & wq[n].older[e] end);
end;

-- Enqueue a read, forwarding from the newest unissued write entry of its line.
procedure enqueue_read(q: rentry_t; k: rkind_t; r: row_t; c: col_t);
begin
  rq[q].kind := k;
  rq[q].row := r;
  rq[q].col := c;
  rq[q].expect := enqueued;
  rq[q].state := RE_DRAM;
  for e: wentry_t do
    if newest_unissued(e, r, c) then
      rq[q].state := RE_FORWARD;
      rq[q].source := e;
      wq[e].pins := wq[e].pins + 1;
      wq[e].open := false;
      if FAULT != F_FORWARD_WITHOUT_FILL then request_fill(e); end;
    end;
  end;
end;

-- Request pipeline

function copy_request(): request_t;
var q: request_t;
begin
  undefine q;
  q.col := copy.col;
  q.tag := copy.tag;
  if copy.phase = CP_READ_SEND then
    q.kind := RQ_COPY_READ;
  else
    q.kind := RQ_COPY_WRITE;
    q.data := copy.data;
    q.poison := copy.poison;
    for l: lane_t do q.strobe[l] := true; end;
  end;
  return q;
end;

function copy_tag_current(q: request_t): boolean;
begin
  return q.col = sparing.col & q.tag = sparing.restarts;
end;

function status(q: request_t): status_t;
var a: sparing_t;
begin
  switch q.kind
  case RQ_HOST_READ, RQ_COPY_READ, RQ_SCRUB_READ:
    if free_read_entry() then return GO; else return FULL; end;
  case RQ_HOST_WRITE:
    a := sparing_action(q.col);
    if a = SP_HOLD then return HOLD; end;
    if a = SP_MIRROR then
      if !merge_room(SOURCE, q.col) | !merge_room(SPARE, q.col) then return FULL; end;
      if (needs_entry(SOURCE, q.col) & needs_entry(SPARE, q.col) & free_entries() < 2)
         | ((needs_entry(SOURCE, q.col) | needs_entry(SPARE, q.col)) & free_entries() < 1) then
        return FULL;
      end;
      return GO;
    end;
    if !merge_room(host_row(), q.col) then return FULL; end;
    if needs_entry(host_row(), q.col) & free_entries() < 1 then return FULL; end;
    return GO;
  case RQ_COPY_WRITE:
    if !copy_tag_current(q) then return DROP; end;
    if needs_entry(SPARE, q.col) & free_entries() < 1 then return FULL; end;
    return GO;
  case RQ_SCRUB_WRITE:
    if sparing.active | scrub.dirty then return DROP; end;
    if !merge_room(host_row(), q.col) then return FULL; end;
    if needs_entry(host_row(), q.col) & free_entries() < 1 then return FULL; end;
    return GO;
  end;
end;

procedure mark_dirty(c: col_t);
begin
  if scrub.phase != SC_IDLE & scrub.col = c then scrub.dirty := true; end;
end;

procedure process(q: request_t);
var a: sparing_t; slot: rentry_t; expect: line_t;
begin
  switch q.kind
  case RQ_HOST_READ:
    slot := free_read_slot();
    enqueue_read(slot, RD_HOST, host_row(), q.col);
    rq[slot].host := q.host;

  case RQ_HOST_WRITE:
    a := sparing_action(q.col);
    switch a
    case SP_MIRROR:
      enqueue_write(SPARE, q.col, q.strobe, q.data, no_words());
      enqueue_write(SOURCE, q.col, q.strobe, q.data, no_words());
    case SP_RESTART:
      enqueue_write(SOURCE, q.col, q.strobe, q.data, no_words());
      assert !copy.restart_message "restart sent twice";
      sparing.restarts := sparing.restarts + 1;
      sparing.read_in := false;
      copy.restart_message := true;
    case SP_SOURCE:
      enqueue_write(SOURCE, q.col, q.strobe, q.data, no_words());
    case SP_SPARE:
      enqueue_write(SPARE, q.col, q.strobe, q.data, no_words());
    else
      error "held write processed";
    end;
    enqueued := enqueued + 1;
    mark_dirty(q.col);

  case RQ_COPY_READ:
    assert q.col = sparing.col & q.tag = sparing.restarts "stale copy read reached the sparing stage";
    sparing.read_in := true;
    slot := free_read_slot();
    enqueue_read(slot, RD_COPY, SOURCE, q.col);
    rq[slot].tag := q.tag;

  case RQ_COPY_WRITE:
    if copy_tag_current(q) then
      assert sparing.read_in "copy write without its copy read";
      check_line(q.col, q.data, q.poison, enqueued);
      enqueue_write(SPARE, q.col, q.strobe, q.data, q.poison);
      sparing.col := sparing.col + 1;
      sparing.read_in := false;
      sparing.restarts := 0;
      if sparing.col = NCOL then sparing.swap_pending := true; end;
      assert !copy.done_message "column done sent twice";
      copy.done_message := true;
    end;

  case RQ_SCRUB_READ:
    scrub.dirty := false;
    if unissued_entry_exists(host_row(), q.col) then
      scrub.phase := SC_IDLE;
      undefine scrub.col;
    else
      enqueue_read(free_read_slot(), RD_SCRUB, host_row(), q.col);
    end;

  case RQ_SCRUB_WRITE:
    assert scrub.phase = SC_WRITE_SENT "unexpected scrub write-back";
    if !sparing.active & (!scrub.dirty | FAULT = F_SCRUB_KEEPS_WRITEBACK) then
      expect := ref();
      for l: lane_t do
        if q.strobe[l] then
          assert q.data[l] = expect[l] "scrub write-back carries stale data";
        end;
      end;
      enqueue_write(host_row(), q.col, q.strobe, q.data, no_words());
    end;
    scrub.phase := SC_IDLE;
    undefine scrub.col;
    undefine scrub.data;
    undefine scrub.mask;
    scrub.dirty := false;
  end;
end;

procedure pipe_push(q: request_t);
begin
  pipe[pipe_count] := q;
  pipe_count := pipe_count + 1;
end;

procedure pipe_remove(i: slot_t);
begin
  for j: slot_t do
    if j >= i & j < pipe_count - 1 then pipe[j] := pipe[j + 1]; end;
  end;
  pipe_count := pipe_count - 1;
  undefine pipe[pipe_count];
end;

function head_held(): boolean;
begin
  return pipe_count > 0 & status(pipe[0]) = HOLD;
end;

function is_copy(q: request_t): boolean;
begin
  return q.kind = RQ_COPY_READ | q.kind = RQ_COPY_WRITE;
end;

function copy_in_pipe(): boolean;
begin
  return exists i: slot_t do i < pipe_count & is_copy(pipe[i]) end;
end;

function copy_bypass(): boolean;
begin
  return FAULT != F_NO_COPY_BYPASS;
end;

procedure copy_sent();
begin
  if copy.phase = CP_READ_SEND then
    copy.phase := CP_READ_WAIT;
  else
    copy.phase := CP_WRITE_SENT;
  end;
end;

-- Quiescence

function quiescent(): boolean;
begin
  return pipe_count = 0
    & (forall e: wentry_t do wq[e].state = WE_FREE end)
    & (forall r: rentry_t do rq[r].state = RE_FREE end)
    & (forall h: host_t do host[h] = H_IDLE end)
    & (copy.phase = CP_IDLE | copy.phase = CP_DONE)
    & !copy.restart_message & !copy.done_message
    & !sparing.swap_pending
    & scrub.phase = SC_IDLE;
end;

startstate "reset"
begin
  undefine pipe;
  pipe_count := 0;
  for e: wentry_t do undefine wq[e]; wq[e].state := WE_FREE; end;
  for r: rentry_t do undefine rq[r]; rq[r].state := RE_FREE; end;
  for rw: row_t do
    for c: col_t do
      for l: lane_t do dram[rw][c].data[l] := 0; end;
      dram[rw][c].poison := no_words();
    end;
  end;
  for h: host_t do host[h] := H_IDLE; end;
  undefine copy;
  copy.phase := CP_IDLE;
  copy.restart_message := false;
  copy.done_message := false;
  undefine sparing;
  sparing.active := false;
  sparing.swapped := false;
  sparing.swap_pending := false;
  sparing.read_in := false;
  sparing.restarts := 0;
  sparing.col := 0;
  undefine scrub;
  scrub.phase := SC_IDLE;
  scrub.dirty := false;
  for c: col_t do
    for l: lane_t do
      for v: version_t do lost[c][l][v] := false; end;
    end;
  end;
  undefine history;
  writes := 0;
  enqueued := 0;
  errors_left := ERRORS;
  scrubs_left := SCRUBS;
  copies_left := COPIES;
end;

-- Host agents

ruleset h: host_t; c: col_t do
  rule "host read"
    host[h] = H_IDLE & pipe_count < PIPE_DEPTH
  ==>
  var q: request_t;
  begin
    undefine q;
    q.kind := RQ_HOST_READ;
    q.col := c;
    q.host := h;
    pipe_push(q);
    host[h] := H_READ;
  end;
end;

ruleset c: col_t; s: strobe_t do
  rule "host write"
    writes < MAX_WRITES & pipe_count < PIPE_DEPTH & strobe_enabled(s)
  ==>
  var q: request_t;
  begin
    undefine q;
    writes := writes + 1;
    q.kind := RQ_HOST_WRITE;
    q.col := c;
    q.strobe := strobe_lanes(s);
    history[writes] := q.strobe;
    for l: lane_t do
      if q.strobe[l] then q.data[l] := writes; else undefine q.data[l]; end;
    end;
    pipe_push(q);
  end;
end;

-- Request pipeline

rule "enqueue head"
  pipe_count > 0 & (status(pipe[0]) = GO | status(pipe[0]) = DROP)
==>
begin
  process(pipe[0]);
  pipe_remove(0);
end;

rule "copy request enters around a held write"
  copy_bypass() & head_held() & !copy_in_pipe()
  & (copy.phase = CP_READ_SEND | copy.phase = CP_WRITE_SEND)
  & (status(copy_request()) = GO | status(copy_request()) = DROP)
==>
begin
  process(copy_request());
  copy_sent();
end;

-- Copy engine

rule "copy start"
  copy.phase = CP_IDLE & copies_left > 0
==>
begin
  copies_left := 0;
  copy.phase := CP_READ_SEND;
  copy.col := 0;
  copy.tag := 0;
  sparing.active := true;
  sparing.col := 0;
  sparing.restarts := 0;
  sparing.read_in := false;
end;

rule "copy request enters pipeline"
  (copy.phase = CP_READ_SEND | copy.phase = CP_WRITE_SEND)
  & pipe_count < PIPE_DEPTH
==>
begin
  pipe_push(copy_request());
  copy_sent();
end;

rule "copy receives restart"
  copy.restart_message
==>
begin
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

rule "copy receives column done"
  copy.done_message
==>
begin
  if copy.phase != CP_WRITE_SENT then
    error "column done in a copy phase that does not expect it";
  end;
  undefine copy.data;
  undefine copy.poison;
  copy.done_message := false;
  if copy.col = NCOL - 1 then
    copy.phase := CP_DONE;
    undefine copy.col;
    undefine copy.tag;
  else
    copy.col := copy.col + 1;
    copy.tag := 0;
    copy.phase := CP_READ_SEND;
  end;
end;

rule "swap"
  sparing.swap_pending
==>
begin
  sparing.swapped := true;
  sparing.active := false;
  sparing.swap_pending := false;
  sparing.read_in := false;
  sparing.restarts := 0;
  sparing.col := 0;
end;

-- Scrubber

ruleset c: col_t do
  rule "scrub read"
    scrub.phase = SC_IDLE & scrubs_left > 0 & pipe_count < PIPE_DEPTH
  ==>
  var q: request_t;
  begin
    undefine q;
    q.kind := RQ_SCRUB_READ;
    q.col := c;
    pipe_push(q);
    scrub.phase := SC_READ_SENT;
    scrubs_left := 0;
    scrub.col := c;
    scrub.dirty := false;
  end;
end;

rule "scrub write-back enters pipeline"
  scrub.phase = SC_WRITE_SEND & pipe_count < PIPE_DEPTH
==>
var q: request_t;
begin
  undefine q;
  q.kind := RQ_SCRUB_WRITE;
  q.col := scrub.col;
  for l: lane_t do
    q.strobe[l] := scrub.mask[word_of(l)];
    if q.strobe[l] then q.data[l] := scrub.data[l]; else undefine q.data[l]; end;
  end;
  pipe_push(q);
  scrub.phase := SC_WRITE_SENT;
end;

-- Write queue

ruleset e: wentry_t do
  rule "merge"
    wq[e].state != WE_FREE & wq[e].merges > 0
  ==>
  var m: merge_t;
  begin
    m := wq[e].merge_queue[0];
    for l: lane_t do
      if m.strobe[l] then
        wq[e].data[l] := m.data[l];
        wq[e].have[l] := true;
        wq[e].strobe[l] := true;
      end;
    end;
    for w: word_t do
      if word_covered(m.strobe, w) then
        wq[e].poison[w] := false;
      elsif word_touched(m.strobe, w) & wq[e].poison[w] then
        mark_lost(wq[e].col, wq[e].data, w);
      end;
    end;
    for j: merge_slot_t do
      if j < wq[e].merges - 1 then wq[e].merge_queue[j] := wq[e].merge_queue[j + 1]; end;
    end;
    wq[e].merges := wq[e].merges - 1;
    undefine wq[e].merge_queue[wq[e].merges];
    if wq[e].state = WE_ISSUED then
      error "merge into an issued entry";
    end;
    if partial_word_missing(e) then request_fill(e); end;
  end;
end;

-- A fill takes the bytes of the newest older unissued entry once that entry
-- is complete, or reads DRAM when no older entry is left.
function fill_older(e: wentry_t): boolean;
begin
  return FAULT != F_FILL_IGNORES_OLDER & exists o: wentry_t do wq[e].older[o] end;
end;

function newest_older(e: wentry_t): wentry_t;
var n: wentry_t;
begin
  undefine n;
  for o: wentry_t do
    if wq[e].older[o] & !(exists m: wentry_t do wq[e].older[m] & wq[m].older[o] end) then
      n := o;
    end;
  end;
  return n;
end;

procedure fill_issued(e: wentry_t);
begin
  for n: wentry_t do
    if wq[n].state != WE_FREE then wq[n].fill_war[e] := false; end;
  end;
end;

ruleset e: wentry_t; u: word_option_t do
  rule "fill read from DRAM"
    wq[e].state != WE_FREE & wq[e].fill = FILL_WAIT & !fill_older(e)
    & (u = NWORD | (errors_left > 0 & !dram[wq[e].row][wq[e].col].poison[u]))
  ==>
  begin
    if u != NWORD then strike(wq[e].row, wq[e].col, u); end;
    wq[e].fill_data := dram[wq[e].row][wq[e].col].data;
    wq[e].fill_poison := dram[wq[e].row][wq[e].col].poison;
    wq[e].fill := FILL_BACK;
    fill_issued(e);
  end;
end;

ruleset e: wentry_t do
  rule "fill from older entry"
    wq[e].state != WE_FREE & wq[e].fill = FILL_WAIT & fill_older(e)
    & complete(newest_older(e))
  ==>
  var o: wentry_t;
  begin
    o := newest_older(e);
    wq[e].fill_data := wq[o].data;
    wq[e].fill_poison := wq[o].poison;
    wq[e].fill := FILL_BACK;
    fill_issued(e);
  end;
end;

ruleset e: wentry_t do
  rule "fill return"
    wq[e].state != WE_FREE & wq[e].fill = FILL_BACK
  ==>
  begin
    for w: word_t do
      if !word_covered(wq[e].have, w) then
        for l: lane_t do
          if word_of(l) = w & !wq[e].have[l] then
            wq[e].data[l] := wq[e].fill_data[l];
            wq[e].have[l] := true;
          end;
        end;
        if wq[e].fill_poison[w] then
          wq[e].poison[w] := true;
          mark_lost(wq[e].col, wq[e].data, w);
        end;
      end;
    end;
    undefine wq[e].fill_data;
    undefine wq[e].fill_poison;
    wq[e].fill := FILL_NONE;
  end;
end;

ruleset e: wentry_t do
  rule "select write"
    candidate(e)
  ==>
  begin
    wq[e].state := WE_SELECTED;
    if FAULT != F_OPEN_AFTER_SELECT then wq[e].open := false; end;
  end;
end;

ruleset e: wentry_t do
  rule "issue write"
    wq[e].state = WE_SELECTED
  ==>
  begin
    assert !(exists o: wentry_t do o != e & same_line(o, wq[e].row, wq[e].col)
               & unissued(o) & wq[e].older[o] end)
      "write issued ahead of an older write to its line";
    for w: word_t do
      if word_touched(wq[e].strobe, w) then
        assert word_covered(wq[e].have, w) "write issued with a partial word";
        for l: lane_t do
          if word_of(l) = w then dram[wq[e].row][wq[e].col].data[l] := wq[e].data[l]; end;
        end;
        dram[wq[e].row][wq[e].col].poison[w] := wq[e].poison[w];
      end;
    end;
    for o: wentry_t do
      if o != e & wq[o].state != WE_FREE then wq[o].older[e] := false; end;
    end;
    wq[e].state := WE_ISSUED;
    wq[e].open := false;
    if wq[e].pins = 0 & wq[e].merges = 0 then free_write_entry(e); end;
  end;
end;

-- Read queue

ruleset r: rentry_t do
  rule "issue read"
    rq[r].state = RE_DRAM
  ==>
  begin
    rq[r].data := dram[rq[r].row][rq[r].col].data;
    rq[r].poison := dram[rq[r].row][rq[r].col].poison;
    rq[r].state := RE_DATA;
    for e: wentry_t do
      if wq[e].state != WE_FREE then wq[e].war[r] := false; end;
    end;
  end;
end;

ruleset r: rentry_t do
  rule "forward"
    rq[r].state = RE_FORWARD & complete(rq[r].source)
  ==>
  var s: wentry_t;
  begin
    s := rq[r].source;
    if wq[s].state = WE_FREE | wq[s].pins = 0 then
      error "forward from an entry that is not pinned";
    end;
    rq[r].data := wq[s].data;
    rq[r].poison := wq[s].poison;
    if FAULT = F_FORWARD_DROPS_POISON then rq[r].poison := no_words(); end;
    rq[r].state := RE_DATA;
    undefine rq[r].source;
    wq[s].pins := wq[s].pins - 1;
    if wq[s].pins = 0 then
      if wq[s].state = WE_ISSUED then
        free_write_entry(s);
      elsif FAULT = F_UNPIN_REOPENS & wq[s].state = WE_QUEUED then
        wq[s].open := true;
      end;
    end;
  end;
end;

ruleset r: rentry_t do
  rule "read data to host"
    rq[r].state = RE_DATA & rq[r].kind = RD_HOST
  ==>
  begin
    if host[rq[r].host] != H_READ then
      error "read data to a host that has no read outstanding";
    end;
    check_line(rq[r].col, rq[r].data, rq[r].poison, rq[r].expect);
    host[rq[r].host] := H_IDLE;
    undefine rq[r];
    rq[r].state := RE_FREE;
  end;
end;

ruleset r: rentry_t do
  rule "read data to copy engine"
    rq[r].state = RE_DATA & rq[r].kind = RD_COPY
  ==>
  begin
    check_line(rq[r].col, rq[r].data, rq[r].poison, rq[r].expect);
    if copy.phase = CP_READ_WAIT & rq[r].col = copy.col
       & (rq[r].tag = copy.tag | FAULT = F_COPY_DATA_UNTAGGED) then
      copy.data := rq[r].data;
      copy.poison := rq[r].poison;
      copy.phase := CP_WRITE_SEND;
    elsif copy.phase = CP_IDLE then
      error "copy data with no copy running";
    end;
    undefine rq[r];
    rq[r].state := RE_FREE;
  end;
end;

ruleset r: rentry_t; ce: word_option_t do
  rule "read data to scrubber"
    rq[r].state = RE_DATA & rq[r].kind = RD_SCRUB
    & (ce = NWORD | !rq[r].poison[ce])
  ==>
  begin
    if scrub.phase != SC_READ_SENT then
      error "scrub data with no scrub read outstanding";
    end;
    check_line(rq[r].col, rq[r].data, rq[r].poison, rq[r].expect);
    if ce = NWORD then
      scrub.phase := SC_IDLE;
      undefine scrub.col;
      scrub.dirty := false;
    else
      scrub.phase := SC_WRITE_SEND;
      scrub.data := rq[r].data;
      scrub.mask := no_words();
      scrub.mask[ce] := true;
    end;
    undefine rq[r];
    rq[r].state := RE_FREE;
  end;
end;

-- Ownership and poison invariants

invariant "one open write entry per line"
  forall a: wentry_t do forall b: wentry_t do
    (a != b & wq[a].state != WE_FREE & wq[b].state != WE_FREE
     & wq[a].open & wq[b].open)
    -> !(wq[a].row = wq[b].row & wq[a].col = wq[b].col)
  end end;

invariant "one write of a line in issue"
  forall a: wentry_t do forall b: wentry_t do
    (a != b & wq[a].state = WE_SELECTED & wq[b].state = WE_SELECTED)
    -> !(wq[a].row = wq[b].row & wq[a].col = wq[b].col)
  end end;

invariant "no garbage behind a clean DRAM word"
  forall rw: row_t do forall c: col_t do forall l: lane_t do
    dram[rw][c].data[l] = GARBAGE -> dram[rw][c].poison[word_of(l)]
  end end end;

invariant "no garbage behind a clean queued word"
  forall e: wentry_t do forall l: lane_t do
    (wq[e].state != WE_FREE & wq[e].have[l]) ->
      (wq[e].data[l] = GARBAGE -> wq[e].poison[word_of(l)])
  end end;

invariant "no garbage behind a clean read word"
  forall r: rentry_t do forall l: lane_t do
    rq[r].state = RE_DATA -> (rq[r].data[l] = GARBAGE -> rq[r].poison[word_of(l)])
  end end;

-- Every write lands, in enqueue order, in the row that the map selects.
function memory_matches(): boolean;
var e: line_t;
begin
  e := ref();
  return forall c: col_t do forall w: word_t do
    dram[host_row()][c].poison[w]
      | (forall l: lane_t do word_of(l) = w -> dram[host_row()][c].data[l] = e[l] end)
  end end;
end;

invariant "memory matches enqueue order when idle"
  quiescent() -> memory_matches();

liveness "every request completes"
  quiescent();
