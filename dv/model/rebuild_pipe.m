-- Matcher and rebuilder pipeline

const
  SEQ_SPACE: 16;
  HALF_SPACE: 8;
  RX_HOLD: 1;
  TX_WINDOW: 3;
  BEATS: 2;
  SLOTS: 5;
  BANKS: 3;
  TABLE_ENTRIES: 4;
  FLITS: 5;
  NAKS: 1;
  PAUSES: 1;
  GARBAGE: SEQ_SPACE;

  -- Rule selection. The adopted rules are the defaults, and the Makefile flips
  -- these to replay each rejected rule and expects the named check to fail.
  WRITE_SPAN: 3;
  RETEST_WINDOW: true;
  RETEST_DUPLICATE: true;
  ACK_GAP_WAITS: true;
  PAUSE_RESERVE: 2;
  TABLE_BYPASS: true;

type
  seq_t: 0..SEQ_SPACE - 1;
  content_t: 0..SEQ_SPACE;
  slot_t: 0..SLOTS - 1;
  beat_t: 0..BEATS - 1;
  index_t: 0..TABLE_ENTRIES - 1;
  pipe_t: 0..1;
  age_t: 0..7;

  status_t: enum { GOOD, CRC_BAD, FEC_BAD };
  slot_state_t: enum { FREE, PENDING, BOUND, RELEASING };
  map_kind_t: enum { EMPTY, HELD, GAP };
  nak_t: enum { NAK_NONE, NAK_SEL, NAK_GOBACK };

  entry_t: record
    valid: boolean;
    seq: seq_t;
    signature: seq_t;
  end;

  flit_t: record
    valid: boolean;
    age: 0..3;
    seq: seq_t;
    status: status_t;
    written: boolean;
    slot: slot_t;
    entry: entry_t;
  end;

  slot_rec_t: record
    state: slot_state_t;
    owner: pipe_t;
    seq: seq_t;
    rows: array [beat_t] of content_t;
  end;

  map_rec_t: record
    kind: map_kind_t;
    slot: slot_t;
  end;

  release_t: record
    active: boolean;
    slot: slot_t;
    beat: beat_t;
  end;

  write_buffer_t: record
    valid: boolean;
    index: index_t;
    value: entry_t;
  end;

var
  pipe: array [pipe_t] of flit_t;
  slots: array [slot_t] of slot_rec_t;
  map: array [seq_t] of map_rec_t;
  release: release_t;
  e_rel: seq_t;
  far_ack: seq_t;
  nak_kind: nak_t;
  nak_seq: seq_t;
  table: array [index_t] of entry_t;
  write_buffer: write_buffer_t;
  reference: array [index_t] of entry_t;

  -- Environment
  tx_next: seq_t;
  rx_ack: seq_t;
  flits_left: 0..FLITS;
  naks_left: 0..NAKS;
  pauses_left: 0..PAUSES;
  since_last: age_t;
  since_prev: age_t;

-- Sequence arithmetic

function dist(target: seq_t; base: seq_t): seq_t;
begin
  return (target + SEQ_SPACE - base) % SEQ_SPACE;
end;

function at_or_after(s: seq_t; base: seq_t): boolean;
begin
  return dist(s, base) < HALF_SPACE;
end;

function next_seq(s: seq_t): seq_t;
begin
  return (s + 1) % SEQ_SPACE;
end;

function prev_seq(s: seq_t): seq_t;
begin
  return (s + SEQ_SPACE - 1) % SEQ_SPACE;
end;

-- Rebuilder state views

function e_commit(): seq_t;
var
  e: seq_t;
begin
  -- First position from the release pointer that is neither held nor gapped
  e := e_rel;
  while map[e].kind != EMPTY do
    e := next_seq(e);
  end;
  return e;
end;

function free_slots(): 0..SLOTS;
var
  count: 0..SLOTS;
begin
  count := 0;
  for s: slot_t do
    if slots[s].state = FREE then
      count := count + 1;
    end;
  end;
  return count;
end;

function bank_of(s: slot_t; b: beat_t): 0..BANKS - 1;
begin
  return (s * BEATS + b) % BANKS;
end;

function in_flight_good(s: seq_t): boolean;
begin
  return exists k: pipe_t do pipe[k].valid & pipe[k].seq = s & pipe[k].status = GOOD endexists;
end;

function in_flight_named(s: seq_t): boolean;
begin
  return exists k: pipe_t do pipe[k].valid & pipe[k].seq = s endexists;
end;

function nak_covers(e: seq_t): boolean;
begin
  return (nak_kind = NAK_SEL & nak_seq = e)
       | (nak_kind = NAK_GOBACK & at_or_after(e, nak_seq));
end;

-- Slot handling

procedure free_slot(s: slot_t);
begin
  undefine slots[s];
  slots[s].state := FREE;
end;

procedure write_row(which: pipe_t; b: beat_t);
var
  s: slot_t;
begin
  s := pipe[which].slot;
  assert slots[s].state = PENDING & slots[s].owner = which "write into a slot this flit does not own";
  if pipe[which].status = GOOD then
    slots[s].rows[b] := pipe[which].seq;
  else
    slots[s].rows[b] := GARBAGE;
  end;
end;

-- Commit at the verdict

procedure gap_at(e: seq_t);
begin
  assert map[e].kind = EMPTY "gap marked over a held position";
  map[e].kind := GAP;
  undefine map[e].slot;
end;

procedure commit(which: pipe_t);
var
  s: seq_t;
  e: seq_t;
  store: boolean;
begin
  s := pipe[which].seq;
  store := false;

  if pipe[which].status = GOOD then
    e := e_commit();
    if (RETEST_WINDOW & !at_or_after(s, e)) | ((RETEST_DUPLICATE | !pipe[which].written) & map[s].kind != EMPTY) then
      store := false;
    elsif !RETEST_WINDOW & pipe[which].written then
      -- Bind what beat 0 accepted without looking at the window again
      store := true;
    elsif dist(s, e) <= RX_HOLD then
      store := true;
    elsif nak_covers(e) then
      store := false;
    else
      while dist(s, e) > RX_HOLD do
        gap_at(e);
        e := e_commit();
      end;
      store := true;
    end;
  end;

  if store then
    assert pipe[which].written "flit the rules store was never written (lost)";
    assert map[s].kind = EMPTY "second copy bound to a held sequence";
    map[s].kind := HELD;
    map[s].slot := pipe[which].slot;
    slots[pipe[which].slot].state := BOUND;
    slots[pipe[which].slot].seq := s;
    undefine slots[pipe[which].slot].owner;
  elsif pipe[which].written then
    free_slot(pipe[which].slot);
  end;
end;

-- Matcher table

procedure table_value(index: index_t; var value: entry_t);
begin
  value := table[index];
  if TABLE_BYPASS & write_buffer.valid & write_buffer.index = index then
    value := write_buffer.value;
  end;
end;

procedure decide(which: pipe_t);
var
  index: index_t;
  seen: entry_t;
  ref: entry_t;
  recorded: boolean;
begin
  index := pipe[which].seq % TABLE_ENTRIES;
  seen := pipe[which].entry;
  ref := reference[index];

  -- The pipelined view must classify exactly as the table in arrival order
  if pipe[which].status = GOOD then
    recorded := ref.valid & ref.seq = pipe[which].seq;
    assert recorded = (seen.valid & seen.seq = pipe[which].seq) "matcher read a stale table entry";
    if recorded then
      assert seen.signature = ref.signature "matcher compared against a stale signature";
      assert ref.signature = pipe[which].seq "false replay content mismatch";
    else
      ref.valid := true;
      ref.seq := pipe[which].seq;
      ref.signature := pipe[which].seq;
      reference[index] := ref;
      assert !write_buffer.valid "matcher write buffer overflow";
      write_buffer.valid := true;
      write_buffer.index := index;
      write_buffer.value := ref;

      -- Forward the write to younger flits that already read this entry
      for k: pipe_t do
        if TABLE_BYPASS & k != which & pipe[k].valid & pipe[k].seq % TABLE_ENTRIES = index then
          pipe[k].entry := ref;
        end;
      end;
    end;
  end;
end;

-- One clock cycle

procedure clock_cycle(arrive: boolean; seq: seq_t; status: status_t; ack: boolean; nak: nak_t; pause: boolean);
var
  written_banks: array [0..BANKS - 1] of boolean;
  e: seq_t;
  read_port_busy: boolean;
  which: pipe_t;
  slot: slot_t;
  found: boolean;
  stalled: boolean;
begin
  for b: 0..BANKS - 1 do
    written_banks[b] := false;
  end;
  read_port_busy := false;
  which := 0;

  -- Decide and commit the flits at their verdict
  for k: pipe_t do
    if pipe[k].valid & pipe[k].age = 3 then
      decide(k);
      commit(k);
      undefine pipe[k];
      pipe[k].valid := false;
    end;
  end;

  -- Declare a gap once the far end has passed E
  e := e_commit();
  if at_or_after(far_ack, e) & map[e].kind = EMPTY then
    if !ACK_GAP_WAITS | !in_flight_named(e) then
      assert !in_flight_good(e) "gap declared for a good flit still in the pipeline";
      gap_at(e);
    end;
  end;

  -- Write beat 1 of the flit that arrived last cycle
  for k: pipe_t do
    if pipe[k].valid & pipe[k].age = 0 & pipe[k].written then
      write_row(k, 1);
      written_banks[bank_of(pipe[k].slot, 1)] := true;
    end;
  end;

  if arrive then
    which := 0;
    if pipe[0].valid then
      which := 1;
    end;
    assert !pipe[which].valid "no pipeline entry free for a new flit";
    undefine pipe[which];
    pipe[which].valid := true;
    pipe[which].age := 0;
    pipe[which].seq := seq;
    pipe[which].status := status;
    pipe[which].written := false;

    -- Header check at beat 0 decides whether the flit is written at all
    if status != FEC_BAD & at_or_after(seq, e_rel) & dist(seq, e_rel) <= WRITE_SPAN & map[seq].kind = EMPTY then
      found := false;
      for s: slot_t do
        if !found & slots[s].state = FREE then
          found := true;
          slot := s;
        end;
      end;
      if found then
        pipe[which].written := true;
        pipe[which].slot := slot;
        undefine slots[slot];
        slots[slot].state := PENDING;
        slots[slot].owner := which;
        write_row(which, 0);
        written_banks[bank_of(slot, 0)] := true;
      end;
    end;

    -- Read the matcher entry, with the pending write forwarded
    read_port_busy := true;
    table_value(seq % TABLE_ENTRIES, pipe[which].entry);
  end;

  -- Release one beat unless a write holds the bank or the checker pauses it
  if !release.active then
    if map[e_rel].kind = GAP then
      undefine map[e_rel];
      map[e_rel].kind := EMPTY;
      if far_ack = prev_seq(e_rel) then
        far_ack := e_rel;
      end;
      e_rel := next_seq(e_rel);
    elsif map[e_rel].kind = HELD then
      release.active := true;
      release.slot := map[e_rel].slot;
      release.beat := 0;
      slots[release.slot].state := RELEASING;
    end;
  end;
  if release.active then
    stalled := written_banks[bank_of(release.slot, release.beat)];
    if pause & free_slots() > PAUSE_RESERVE then
      stalled := true;
    end;
    if !stalled then
      assert slots[release.slot].rows[release.beat] = slots[release.slot].seq "released slot does not hold what was committed";
      assert slots[release.slot].seq = e_rel "released slot is bound to another sequence";
      if release.beat = BEATS - 1 then
        free_slot(release.slot);
        undefine map[e_rel];
        map[e_rel].kind := EMPTY;
        if far_ack = prev_seq(e_rel) then
          far_ack := e_rel;
        end;
        e_rel := next_seq(e_rel);
        undefine release;
        release.active := false;
      else
        release.beat := release.beat + 1;
      end;
    end;
  end;

  -- Retire the buffered matcher write when the port is free
  if write_buffer.valid & !read_port_busy then
    table[write_buffer.index] := write_buffer.value;
    undefine write_buffer;
    write_buffer.valid := false;
  end;

  -- Age the flits in the pipeline
  for k: pipe_t do
    if pipe[k].valid & !(arrive & k = which) then
      pipe[k].age := pipe[k].age + 1;
    end;
  end;

  -- Take the far end's ACK and NAK for the next cycle
  if ack then
    rx_ack := next_seq(rx_ack);
    if at_or_after(rx_ack, prev_seq(e_rel)) then
      far_ack := rx_ack;
    end;
  end;
  if nak_kind != NAK_NONE & at_or_after(rx_ack, nak_seq) then
    nak_kind := NAK_NONE;
    undefine nak_seq;
  end;
  if nak != NAK_NONE then
    nak_kind := nak;
    nak_seq := next_seq(rx_ack);
  end;
end;

-- Environment and clock

function oldest_unacked(): seq_t;
begin
  return next_seq(rx_ack);
end;

function settled(): boolean;
begin
  -- Nothing more can arrive, be acknowledged or move at the release pointer
  return flits_left = 0
       & tx_next = oldest_unacked()
       & !pipe[0].valid & !pipe[1].valid
       & !release.active
       & !write_buffer.valid
       & map[e_rel].kind = EMPTY
       & !at_or_after(far_ack, e_rel);
end;

ruleset offset: 0..TX_WINDOW; status: status_t; ack: boolean; nak: nak_t; pause: boolean do
  rule "clock with a flit"
    flits_left > 0
    & since_last >= BEATS & since_prev >= 3 * BEATS
    & (offset = TX_WINDOW -> dist(tx_next, oldest_unacked()) < TX_WINDOW)
    & (offset < TX_WINDOW -> offset < dist(tx_next, oldest_unacked()))
    & (ack -> dist(tx_next, oldest_unacked()) > 0)
    & (nak != NAK_NONE -> naks_left > 0 & nak_kind = NAK_NONE & dist(tx_next, oldest_unacked()) > 0)
    & (pause -> pauses_left > 0)
  ==>
  var
    seq: seq_t;
  begin
    -- A new flit takes the next sequence, a replay any unacknowledged one
    if offset = TX_WINDOW then
      seq := tx_next;
      tx_next := next_seq(tx_next);
    else
      seq := (oldest_unacked() + offset) % SEQ_SPACE;
    end;
    flits_left := flits_left - 1;
    if nak != NAK_NONE then
      naks_left := naks_left - 1;
    end;
    if pause then
      pauses_left := pauses_left - 1;
    end;
    clock_cycle(true, seq, status, ack, nak, pause);
    since_prev := since_last + 1;
    since_last := 1;
    if since_prev > 6 then
      since_prev := 6;
    end;
  end;
end;

ruleset ack: boolean; nak: nak_t; pause: boolean do
  rule "clock without a flit"
    !settled()
    & (ack -> dist(tx_next, oldest_unacked()) > 0)
    & (nak != NAK_NONE -> naks_left > 0 & nak_kind = NAK_NONE & dist(tx_next, oldest_unacked()) > 0)
    & (pause -> pauses_left > 0)
  ==>
  begin
    if nak != NAK_NONE then
      naks_left := naks_left - 1;
    end;
    if pause then
      pauses_left := pauses_left - 1;
    end;
    clock_cycle(false, 0, GOOD, ack, nak, pause);
    if since_last < 6 then
      since_last := since_last + 1;
    end;
    if since_prev < 6 then
      since_prev := since_prev + 1;
    end;
  end;
end;

rule "pipeline drained"
  settled() & forall q: seq_t do map[q].kind = EMPTY endforall
==>
begin
end;

startstate
begin
  for k: pipe_t do
    undefine pipe[k];
    pipe[k].valid := false;
  end;
  for s: slot_t do
    undefine slots[s];
    slots[s].state := FREE;
  end;
  for q: seq_t do
    undefine map[q];
    map[q].kind := EMPTY;
  end;
  undefine release;
  release.active := false;
  e_rel := 0;
  far_ack := SEQ_SPACE - 1;
  nak_kind := NAK_NONE;
  undefine nak_seq;
  for i: index_t do
    undefine table[i];
    table[i].valid := false;
    undefine reference[i];
    reference[i].valid := false;
  end;
  undefine write_buffer;
  write_buffer.valid := false;

  tx_next := 0;
  rx_ack := SEQ_SPACE - 1;
  flits_left := FLITS;
  naks_left := NAKS;
  pauses_left := PAUSES;
  since_last := 6;
  since_prev := 6;
end;

-- Checks

invariant "far ACK kept within the window"
  at_or_after(far_ack, prev_seq(e_rel));

invariant "every slot is free, pending, held or releasing exactly once"
  forall s: slot_t do
    (slots[s].state = PENDING -> exists k: pipe_t do pipe[k].valid & pipe[k].written & pipe[k].slot = s endexists)
    & (slots[s].state = BOUND -> map[slots[s].seq].kind = HELD & map[slots[s].seq].slot = s)
    & (slots[s].state = RELEASING -> release.active & release.slot = s)
  endforall;

invariant "map entries point at held slots"
  forall q: seq_t do
    map[q].kind = HELD -> (slots[map[q].slot].state = BOUND | slots[map[q].slot].state = RELEASING) & slots[map[q].slot].seq = q
  endforall;

invariant "held flits stay ahead of the release pointer"
  forall q: seq_t do
    map[q].kind != EMPTY -> at_or_after(q, e_rel)
  endforall;

-- Reachability of the cases the rules exist for

cover "new flit arrives while a held run is still releasing"
  release.active & dist(e_commit(), e_rel) > RX_HOLD
  & exists k: pipe_t do pipe[k].valid & pipe[k].age = 0 & pipe[k].written endexists;

cover "two copies of one sequence in the pipeline"
  pipe[0].valid & pipe[1].valid & pipe[0].seq = pipe[1].seq;

cover "release overlaps a flit being written"
  release.active
  & exists k: pipe_t do pipe[k].valid & pipe[k].written & pipe[k].age <= 1 endexists;

cover "matcher write waits in the buffer"
  write_buffer.valid;

cover "gap marker waits at the release pointer"
  map[e_rel].kind = GAP;
