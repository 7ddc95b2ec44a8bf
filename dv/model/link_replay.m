-- Link replay and monitor rules

const
  SEQ_SPACE: 16;
  HALF_SPACE: 8;
  FIRST_SEQ: 14;
  FLITS: 5;
  TX_WINDOW: 3;
  RX_HOLD: 1;
  FWD_DEPTH: 3;
  REV_DEPTH: 2;
  ERRORS: 3;
  EARLY_TIMEOUTS: 2;
  OUTAGES: 0;
  SHORT_OUTAGE_FLITS: 5;
  TABLE_ENTRIES: 4;
  NAK_SERIALS: 5;
  SLACK_MAX: 15;

  -- Rule selection. The adopted rules are the defaults, and the Makefile flips
  -- these to replay each rejected rule and expects the named check to fail.
  GOBACK_OPEN_UNTIL_NEW: true;
  GOBACK_MERGE: true;
  GOBACK_SUPERSEDES_SEL: false;
  FAR_ACK_CLAMP: true;

  -- Cover rule 0 ends a NAK's cover at a first copy that shows one missed
  -- flit (two after a go-back NAK) that was not new, or at a replay ahead of a
  -- go-back NAK's flit. Rule 1 ends a selective NAK's cover at any bad flit
  -- and a go-back NAK's cover at a replay ahead of E.
  COVER_RULE: 0;

  -- A copy of the NAKed flit that passed the monitor before the NAK but
  -- reaches the receiver after it can fill the hole unseen. Drops under such
  -- a NAK are checked only when this is set, and then the check fails.
  CHECK_CROSSED_NAK: false;

  -- Outage rule 0 places E from the far ACK after a long outage, rule 1 seeds
  -- E from the first good flit after a long outage, rule 2 after every outage.
  OUTAGE_RULE: 0;

type
  seq_t: 0..SEQ_SPACE - 1;
  count_t: 0..FLITS;
  id_t: 0..FLITS - 1;
  serial_t: 0..NAK_SERIALS - 1;
  slack_t: 0..SLACK_MAX;
  index_t: 0..TABLE_ENTRIES - 1;

  cause_t: enum { CAUSE_NEW, CAUSE_SEL, CAUSE_GOBACK, CAUSE_TIMEOUT };
  nak_t: enum { NAK_NONE, NAK_SEL, NAK_GOBACK };
  damage_t: enum { CLEAN, FIRST_SEGMENT, TAP_ONLY, SECOND_SEGMENT };
  rx_mode_t: enum { RX_NORMAL, RX_HOLDING, RX_GOBACK };
  class_t: enum { CLASS_SEL, CLASS_GOBACK, CLASS_TIMEOUT };
  reason_t: enum { GAP_ACCEPTED, GAP_OVERFLOW };

  fwd_flit_t: record
    id: id_t;
    replay: boolean;
    cause: cause_t;
    serial: serial_t;
    bad_at_rx: boolean;
  end;

  rev_flit_t: record
    accepted: count_t;
    nak: nak_t;
    serial: serial_t;
    bad_at_tx: boolean;
  end;

  tx_t: record
    next: count_t;
    acked: count_t;
    sel_valid: boolean;
    sel_id: id_t;
    sel_serial: serial_t;
    train_valid: boolean;
    train_next: count_t;
    train_cause: cause_t;
    train_serial: serial_t;
    early_left: 0..EARLY_TIMEOUTS;
  end;

  rx_t: record
    expected: count_t;
    mode: rx_mode_t;
    held: 0..RX_HOLD;
    nak_out: nak_t;
    nak_serial: serial_t;
    ack_dirty: boolean;
    hole_serial: serial_t;
    hole_first: serial_t;
  end;

  entry_t: record
    valid: boolean;
    seq: seq_t;
    signature: id_t;
  end;

  sel_record_t: record
    valid: boolean;
    seq: seq_t;
    serial: serial_t;
  end;

  goback_record_t: record
    valid: boolean;
    seq: seq_t;
    last: seq_t;
    serial: serial_t;
    answered: boolean;
  end;

  monitor_t: record
    blind: boolean;
    reseed: boolean;
    hidden: count_t;
    outages_left: 0..OUTAGES;
    hi: seq_t;
    slack: slack_t;
    table: array [index_t] of entry_t;
    sel: sel_record_t;
    goback: goback_record_t;
    far_ack: seq_t;
    e: seq_t;
    held: array [seq_t] of id_t;
    nak_kind: nak_t;
    nak_seq: seq_t;
    nak_end: seq_t;
    nak_cover: boolean;
    nak_crossed: boolean;
    out_pos: count_t;
  end;

var
  tx: tx_t;
  rx: rx_t;
  mon: monitor_t;
  fwd_q: array [0..FWD_DEPTH - 1] of fwd_flit_t;
  fwd_count: 0..FWD_DEPTH;
  rev_q: array [0..REV_DEPTH - 1] of rev_flit_t;
  rev_count: 0..REV_DEPTH;
  errors_left: 0..ERRORS;
  nak_shadowed: array [serial_t] of boolean;
  nak_seen: array [serial_t] of boolean;
  tap_accepted: count_t;
  cover_dropped: array [id_t] of boolean;

-- Sequence arithmetic

function seq_of(id: count_t): seq_t;
begin
  return (FIRST_SEQ + id) % SEQ_SPACE;
end;

function ack_seq_of(accepted: count_t): seq_t;
begin
  return (FIRST_SEQ + accepted + SEQ_SPACE - 1) % SEQ_SPACE;
end;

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

-- Ghost NAK serials, reused once nothing refers to them

function serial_in_use(k: serial_t): boolean;
begin
  if (tx.sel_valid & tx.sel_serial = k)
     | (tx.train_valid & tx.train_cause != CAUSE_TIMEOUT & tx.train_serial = k)
     | (rx.nak_out != NAK_NONE & rx.nak_serial = k)
     | (!isundefined(rx.hole_serial) & rx.hole_serial = k)
     | (!isundefined(rx.hole_first) & rx.hole_first = k)
     | (mon.sel.valid & mon.sel.serial = k)
     | (mon.goback.valid & mon.goback.serial = k) then
    return true;
  end;
  for i := 0 to FWD_DEPTH - 1 do
    if i < fwd_count then
      if (fwd_q[i].cause = CAUSE_SEL | fwd_q[i].cause = CAUSE_GOBACK) & fwd_q[i].serial = k then
        return true;
      end;
    end;
  end;
  for i := 0 to REV_DEPTH - 1 do
    if i < rev_count then
      if rev_q[i].nak != NAK_NONE & rev_q[i].serial = k then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure recycle_serials();
begin
  for k: serial_t do
    if !serial_in_use(k) then
      nak_shadowed[k] := false;
      nak_seen[k] := false;
    end;
  end;
end;

function free_serial(): serial_t;
begin
  for k: serial_t do
    if !serial_in_use(k) then
      return k;
    end;
  end;
  error "model ran out of NAK serials";
  return 0;
end;

-- Transmitter

function tx_has_flit(): boolean;
begin
  return tx.sel_valid
       | tx.train_valid
       | (tx.next < FLITS & tx.next - tx.acked < TX_WINDOW);
end;

procedure tx_end_train();
begin
  tx.train_valid := false;
  undefine tx.train_next;
  undefine tx.train_cause;
  undefine tx.train_serial;
end;

procedure tx_take_flit(var f: fwd_flit_t);
begin
  undefine f;
  if tx.sel_valid then
    f.id := tx.sel_id;
    f.replay := true;
    f.cause := CAUSE_SEL;
    f.serial := tx.sel_serial;
    tx.sel_valid := false;
    undefine tx.sel_id;
    undefine tx.sel_serial;
  elsif tx.train_valid then
    f.id := tx.train_next;
    f.replay := true;
    f.cause := tx.train_cause;
    if tx.train_cause != CAUSE_TIMEOUT then
      f.serial := tx.train_serial;
    end;
    tx.train_next := tx.train_next + 1;
    if tx.train_next = tx.next then
      tx_end_train();
    end;
  else
    f.id := tx.next;
    f.replay := false;
    f.cause := CAUSE_NEW;
    tx.next := tx.next + 1;
  end;
end;


procedure tx_take_control(r: rev_flit_t);
var
  moved: seq_t;
  named: count_t;
begin
  -- Advance the acknowledged point from the sequence number alone
  moved := dist(ack_seq_of(r.accepted), ack_seq_of(tx.acked));
  assert moved < HALF_SPACE "transmitter saw an ACK move backwards";
  assert moved <= tx.next - tx.acked "ACK of a flit the transmitter never sent";
  tx.acked := tx.acked + moved;
  assert tx.acked = r.accepted "transmitter decoded the ACK wrongly";

  -- Drop resends the far end no longer needs
  if tx.sel_valid & tx.sel_id < tx.acked then
    tx.sel_valid := false;
    undefine tx.sel_id;
    undefine tx.sel_serial;
  end;
  if tx.train_valid & tx.train_next < tx.acked then
    tx.train_next := tx.acked;
    if tx.train_next >= tx.next then
      tx_end_train();
    end;
  end;

  -- Act on the NAK, which always names ack + 1
  if r.nak != NAK_NONE then
    named := r.accepted;
    assert named < tx.next "NAK of a flit the transmitter never sent";
    if r.nak = NAK_SEL then
      assert !tx.sel_valid "second selective NAK before the first was answered";
      tx.sel_valid := true;
      tx.sel_id := named;
      tx.sel_serial := r.serial;
    else
      tx_end_train();
      tx.train_valid := true;
      tx.train_next := named;
      tx.train_cause := CAUSE_GOBACK;
      tx.train_serial := r.serial;
    end;
  end;
end;

-- Receiver

procedure rx_make_nak(kind: nak_t);
begin
  if rx.nak_out = NAK_NONE then
    rx.nak_serial := free_serial();
    nak_seen[rx.nak_serial] := false;
    nak_shadowed[rx.nak_serial] := false;
  end;
  rx.nak_out := kind;
  if !isundefined(rx.hole_serial) & rx.hole_serial != rx.nak_serial then
    rx.hole_first := rx.hole_serial;
  end;
  rx.hole_serial := rx.nak_serial;
end;

procedure rx_take_flit(f: fwd_flit_t);
var
  ahead: seq_t;
  id: id_t;
begin
  id := f.id;
  -- Place the flit from its sequence number alone
  ahead := dist(seq_of(id), seq_of(rx.expected));
  if ahead >= HALF_SPACE then
    assert id < rx.expected "receiver took a new flit for a duplicate";
    return;
  end;
  assert id = rx.expected + ahead "receiver placed a flit wrongly";

  -- Accept in order and release what is held
  if ahead = 0 then
    -- A hole filled by a copy that is not the NAK's own answer hides that answer
    if !isundefined(rx.hole_serial) then
      if f.cause = CAUSE_NEW | f.cause = CAUSE_TIMEOUT then
        nak_shadowed[rx.hole_serial] := true;
        if !isundefined(rx.hole_first) then
          nak_shadowed[rx.hole_first] := true;
        end;
      elsif f.serial != rx.hole_serial & (isundefined(rx.hole_first) | f.serial != rx.hole_first) then
        nak_shadowed[rx.hole_serial] := true;
      end;
      undefine rx.hole_serial;
      undefine rx.hole_first;
    end;

    rx.expected := rx.expected + 1 + rx.held;
    rx.held := 0;
    rx.mode := RX_NORMAL;
    rx.ack_dirty := true;

    -- Withdraw a NAK that has not left yet, since its flit is here
    if rx.nak_out != NAK_NONE then
      rx.nak_out := NAK_NONE;
      undefine rx.nak_serial;
    end;
    return;
  end;

  -- Hold behind one missing flit, or fall back to go-back
  switch rx.mode
  case RX_NORMAL:
    if ahead = 1 & RX_HOLD > 0 then
      rx.mode := RX_HOLDING;
      rx.held := 1;
      rx_make_nak(NAK_SEL);
    else
      rx.mode := RX_GOBACK;
      rx_make_nak(NAK_GOBACK);
    end;
  case RX_HOLDING:
    if ahead = rx.held + 1 & rx.held < RX_HOLD then
      rx.held := rx.held + 1;
    elsif ahead > rx.held then
      rx.mode := RX_GOBACK;
      rx.held := 0;
      rx_make_nak(NAK_GOBACK);
    end;
  else
    -- In go-back the receiver waits for the missing flit
  endswitch;
end;

function rx_has_flit(): boolean;
begin
  return rx.nak_out != NAK_NONE
       | rx.ack_dirty
       | (rev_count = 0
          & (tx.acked != rx.expected
             | (!mon.blind & (mon.reseed | tap_accepted != rx.expected))));
end;

-- Monitor output stream

procedure emit_data(id: id_t);
begin
  assert id = mon.out_pos "monitor delivered a flit out of order or twice";
  mon.out_pos := mon.out_pos + 1;
end;

procedure emit_gap(reason: reason_t; cause_id: count_t);
begin
  assert mon.out_pos < FLITS "monitor declared a gap past the end of the stream";
  assert seq_of(mon.out_pos) = mon.e "gap marker names the wrong sequence";
  switch reason
  case GAP_ACCEPTED:
    assert rx.expected > mon.out_pos "gap says accepted, but the far end has not accepted the flit";
    assert !cover_dropped[mon.out_pos] "lost gap for a first copy that a NAK dropped and that was never sent again";
  case GAP_OVERFLOW:
    assert cause_id > mon.out_pos + RX_HOLD "hold-overflow gap for a flit that fits the window";
  endswitch;
  mon.out_pos := mon.out_pos + 1;
end;

-- Rebuilder

function nak_covers_e(): boolean;
begin
  return mon.nak_kind != NAK_NONE & mon.nak_cover
         & ((mon.nak_kind = NAK_SEL & mon.nak_seq = mon.e)
            | (mon.nak_kind = NAK_GOBACK & at_or_after(mon.e, mon.nak_seq)));
end;

-- End the NAK's cover once the far receiver may have taken E or the train
procedure end_cover(s: seq_t; replay: boolean; is_new: boolean);
begin
  if mon.nak_kind = NAK_NONE then
    return;
  end;
  if COVER_RULE = 0 then
    if (is_new & !replay & mon.nak_kind = NAK_SEL & mon.slack >= dist(s, mon.hi))
       | (is_new & !replay & mon.nak_kind = NAK_GOBACK & mon.slack > dist(s, mon.hi))
       | (mon.nak_kind = NAK_GOBACK & replay & dist(s, mon.nak_seq) != 0
          & at_or_after(s, mon.nak_seq)) then
      mon.nak_cover := false;
    end;
  elsif mon.nak_kind = NAK_GOBACK & replay & dist(s, mon.e) != 0 & at_or_after(s, mon.e) then
    mon.nak_cover := false;
  end;
end;

procedure advance_e();
begin
  -- Keep the far ACK no older than E - 1, so it never ages into an alias
  if FAR_ACK_CLAMP & mon.far_ack = prev_seq(mon.e) then
    mon.far_ack := mon.e;
  end;
  mon.e := next_seq(mon.e);
end;

procedure rebuild_settle();
var
  busy: boolean;
begin
  busy := true;
  while busy do
    if !isundefined(mon.held[mon.e]) then
      emit_data(mon.held[mon.e]);
      undefine mon.held[mon.e];
      advance_e();
    elsif at_or_after(mon.far_ack, mon.e) then
      emit_gap(GAP_ACCEPTED, 0);
      advance_e();
    else
      busy := false;
    end;
  end;
end;

procedure rebuild_flit(s: seq_t; id: id_t; replay: boolean);
begin
  if !at_or_after(s, mon.e) then
    return;
  end;
  if !isundefined(mon.held[s]) then
    return;
  end;

  -- Beyond the window, where a pending NAK drops only a first copy
  if dist(s, mon.e) > RX_HOLD then
    if nak_covers_e() & !replay then
      cover_dropped[id] := CHECK_CROSSED_NAK | !mon.nak_crossed;
      return;
    end;
    while dist(s, mon.e) > RX_HOLD do
      if !isundefined(mon.held[mon.e]) then
        emit_data(mon.held[mon.e]);
        undefine mon.held[mon.e];
      else
        emit_gap(GAP_OVERFLOW, id);
      end;
      advance_e();
    end;
  end;

  mon.held[s] := id;
  rebuild_settle();
end;

-- Matcher

procedure classify_replay(f: fwd_flit_t; s: seq_t);
var
  class: class_t;
  crossed: boolean;
begin
  class := CLASS_TIMEOUT;
  crossed := false;
  if mon.sel.valid & mon.sel.seq = s then
    class := CLASS_SEL;
    if f.cause != CAUSE_SEL | f.serial != mon.sel.serial then
      nak_shadowed[mon.sel.serial] := true;
      crossed := true;
    end;
    mon.sel.valid := false;
    undefine mon.sel.seq;
    undefine mon.sel.serial;
  elsif mon.goback.valid & at_or_after(s, mon.goback.seq) then
    class := CLASS_GOBACK;
    if !mon.goback.answered & at_or_after(s, mon.goback.last) then
      if f.cause != CAUSE_GOBACK | f.serial != mon.goback.serial then
        nak_shadowed[mon.goback.serial] := true;
      end;
      mon.goback.answered := true;
    end;
    if !GOBACK_OPEN_UNTIL_NEW then
      undefine mon.goback;
      mon.goback.valid := false;
    end;
  end;

  -- The answer to a NAK the monitor saw pairs with that kind of NAK
  if f.cause = CAUSE_SEL | f.cause = CAUSE_GOBACK then
    if nak_seen[f.serial] & !nak_shadowed[f.serial] then
      assert class != CLASS_TIMEOUT "replay answering a seen NAK was classified as a timeout replay";
      assert crossed | (f.cause = CAUSE_SEL) = (class = CLASS_SEL) "replay paired with the wrong kind of NAK";
    end;
  end;
end;

procedure match_flit(f: fwd_flit_t; s: seq_t; is_new: boolean);
var
  index: index_t;
  recorded: boolean;
begin
  index := s % TABLE_ENTRIES;
  recorded := mon.table[index].valid & mon.table[index].seq = s;

  if f.replay | (recorded & !is_new) then
    if recorded then
      assert mon.table[index].signature = f.id "false replay content mismatch";
    else
      mon.table[index].valid := true;
      mon.table[index].seq := s;
      mon.table[index].signature := f.id;
    end;
    classify_replay(f, s);
  else
    assert is_new "unflagged flit that is neither new nor recorded";
    mon.table[index].valid := true;
    mon.table[index].seq := s;
    mon.table[index].signature := f.id;

    -- A new flit ends every go-back train already under way
    if mon.goback.valid & mon.goback.answered then
      undefine mon.goback;
      mon.goback.valid := false;
    end;
  end;
end;

-- Monitor taps

procedure monitor_clear_entries();
begin
  for i: index_t do
    undefine mon.table[i];
    mon.table[i].valid := false;
  end;
end;

procedure monitor_seed_from_flit(s: seq_t; id: id_t);
begin
  -- One marker covers whatever lies between the old and the new pointer
  if at_or_after(s, mon.e) then
    if id > mon.out_pos then
      mon.out_pos := id;
    end;
  end;
  for q: seq_t do
    undefine mon.held[q];
  end;
  mon.e := s;
  mon.far_ack := prev_seq(s);
  mon.hi := (s + SEQ_SPACE - 1) % SEQ_SPACE;
  mon.slack := 0;
  mon.reseed := false;
end;

procedure monitor_forward(f: fwd_flit_t; good: boolean);
var
  s: seq_t;
  is_new: boolean;
begin
  if !good then
    if mon.slack < SLACK_MAX then
      mon.slack := mon.slack + 1;
    end;
    if COVER_RULE = 1 & mon.nak_kind = NAK_SEL then
      mon.nak_cover := false;
    end;
    return;
  end;
  s := seq_of(f.id);

  if mon.reseed then
    if OUTAGE_RULE = 0 then
      return;
    end;
    monitor_seed_from_flit(s, f.id);
  end;

  is_new := dist(s, mon.hi) != 0 & at_or_after(s, mon.hi);
  end_cover(s, f.replay, is_new);
  match_flit(f, s, is_new);
  -- Only a new flit proves that nothing later has been sent
  if is_new then
    if f.replay then
      if mon.slack > dist(s, mon.hi) then
        mon.slack := mon.slack - dist(s, mon.hi);
      else
        mon.slack := 0;
      end;
    else
      mon.slack := 0;
    end;
    mon.hi := s;
  end;
  rebuild_flit(s, f.id, f.replay);
end;

procedure monitor_seed_from_ack(r: rev_flit_t);
var
  ack: seq_t;
  start: seq_t;
begin
  ack := ack_seq_of(r.accepted);
  start := next_seq(ack);
  if at_or_after(start, mon.e) & start != mon.e then
    -- One marker for the unknown interval, and nothing held inside it survives
    assert r.accepted >= mon.out_pos "reseed moved the stream backwards";
    mon.out_pos := r.accepted;
    while mon.e != start do
      undefine mon.held[mon.e];
      mon.e := next_seq(mon.e);
    end;
  end;
  -- Up to a transmitter window of flits may have gone by unseen
  if at_or_after(ack, mon.hi) then
    mon.hi := ack;
  end;
  mon.slack := TX_WINDOW;
  mon.reseed := false;
end;

procedure monitor_reverse(r: rev_flit_t);
var
  ack: seq_t;
  named: seq_t;
  ahead: seq_t;
begin
  ack := ack_seq_of(r.accepted);
  tap_accepted := r.accepted;
  if mon.reseed then
    if OUTAGE_RULE != 0 then
      return;
    end;
    monitor_seed_from_ack(r);
  end;

  -- Check the ACK against what the tracker could have missed
  if !mon.reseed then
    ahead := dist(ack, mon.hi);
    if ahead != 0 & ahead < HALF_SPACE then
      assert ahead <= mon.slack "false ACK of an unsent flit";
    end;
  end;
  if !FAR_ACK_CLAMP | at_or_after(ack, prev_seq(mon.e)) then
    mon.far_ack := ack;
  end;

  -- Retire or answer NAKs the ACK has passed
  if mon.sel.valid & at_or_after(ack, mon.sel.seq) then
    undefine mon.sel;
    mon.sel.valid := false;
  end;
  if mon.goback.valid & at_or_after(ack, mon.goback.last) then
    if GOBACK_OPEN_UNTIL_NEW then
      mon.goback.answered := true;
    else
      undefine mon.goback;
      mon.goback.valid := false;
    end;
  end;
  if mon.nak_kind != NAK_NONE & at_or_after(ack, mon.nak_end) then
    mon.nak_kind := NAK_NONE;
    undefine mon.nak_seq;
    undefine mon.nak_end;
    undefine mon.nak_cover;
    undefine mon.nak_crossed;
  end;

  -- Record a new NAK, which names ack + 1
  if r.nak != NAK_NONE then
    named := next_seq(ack);
    nak_seen[r.serial] := true;
    if r.nak = NAK_SEL then
      assert !mon.sel.valid "second selective NAK while one is pending";
      mon.sel.valid := true;
      mon.sel.seq := named;
      mon.sel.serial := r.serial;
    else
      if mon.sel.valid then
        assert at_or_after(named, mon.sel.seq) "go-back NAK names a flit before a pending selective NAK";
      end;
      if GOBACK_SUPERSEDES_SEL & mon.sel.valid & mon.sel.seq = named then
        undefine mon.sel;
        mon.sel.valid := false;
      end;
      if GOBACK_MERGE & mon.goback.valid then
        -- Keep the older start, since its train may not have begun yet
        mon.goback.last := named;
        mon.goback.serial := r.serial;
        mon.goback.answered := false;
      else
        mon.goback.valid := true;
        mon.goback.seq := named;
        mon.goback.last := named;
        mon.goback.serial := r.serial;
        mon.goback.answered := false;
      end;
    end;
    mon.nak_kind := r.nak;
    mon.nak_seq := named;
    mon.nak_cover := true;

    -- Note a copy of the NAKed flit already past the monitor
    mon.nak_crossed := false;
    for i := 0 to FWD_DEPTH - 1 do
      if i < fwd_count then
        if fwd_q[i].id = r.accepted then
          mon.nak_crossed := true;
        end;
      end;
    end;

    -- A go-back NAK stays pending until the ACK passes the highest flit seen
    if r.nak = NAK_GOBACK & at_or_after(mon.hi, named) then
      mon.nak_end := mon.hi;
    else
      mon.nak_end := named;
    end;
  end;

  rebuild_settle();
end;

-- Queues

procedure fwd_push(f: fwd_flit_t);
begin
  fwd_q[fwd_count] := f;
  fwd_count := fwd_count + 1;
end;

procedure fwd_pop(var f: fwd_flit_t);
begin
  f := fwd_q[0];
  for i := 0 to FWD_DEPTH - 2 do
    fwd_q[i] := fwd_q[i + 1];
  end;
  undefine fwd_q[FWD_DEPTH - 1];
  fwd_count := fwd_count - 1;
end;

procedure rev_push(r: rev_flit_t);
begin
  rev_q[rev_count] := r;
  rev_count := rev_count + 1;
end;

procedure rev_pop(var r: rev_flit_t);
begin
  r := rev_q[0];
  for i := 0 to REV_DEPTH - 2 do
    rev_q[i] := rev_q[i + 1];
  end;
  undefine rev_q[REV_DEPTH - 1];
  rev_count := rev_count - 1;
end;

function quiet(): boolean;
begin
  return fwd_count = 0 & rev_count = 0 & !rx_has_flit() & !tx.sel_valid & !tx.train_valid;
end;

function finished(): boolean;
begin
  return tx.acked = FLITS & quiet() & !mon.blind;
end;

-- Rules

ruleset damage: damage_t do
  rule "transmitter sends a flit"
    tx_has_flit() & fwd_count < FWD_DEPTH & (damage = CLEAN | errors_left > 0)
  ==>
  var
    f: fwd_flit_t;
  begin
    tx_take_flit(f);
    if f.replay then
      cover_dropped[f.id] := false;
    end;
    if damage != CLEAN then
      errors_left := errors_left - 1;
    end;
    f.bad_at_rx := damage = FIRST_SEGMENT | damage = SECOND_SEGMENT;
    if mon.blind then
      if mon.hidden < FLITS then
        mon.hidden := mon.hidden + 1;
      end;
    else
      monitor_forward(f, damage = CLEAN | damage = SECOND_SEGMENT);
    end;
    fwd_push(f);
    recycle_serials();
  end;

  rule "receiver sends control"
    rx_has_flit() & rev_count < REV_DEPTH & (damage = CLEAN | errors_left > 0)
  ==>
  var
    r: rev_flit_t;
  begin
    undefine r;
    r.accepted := rx.expected;
    r.nak := rx.nak_out;
    if rx.nak_out != NAK_NONE then
      r.serial := rx.nak_serial;
    end;
    rx.nak_out := NAK_NONE;
    undefine rx.nak_serial;
    rx.ack_dirty := false;
    if damage != CLEAN then
      errors_left := errors_left - 1;
    end;
    r.bad_at_tx := damage = FIRST_SEGMENT | damage = SECOND_SEGMENT;
    if !mon.blind & (damage = CLEAN | damage = SECOND_SEGMENT) then
      monitor_reverse(r);
    end;
    rev_push(r);
    recycle_serials();
  end;
end;

rule "receiver takes a flit"
  fwd_count > 0
==>
var
  f: fwd_flit_t;
begin
  fwd_pop(f);
  if !f.bad_at_rx then
    rx_take_flit(f);
  end;
  recycle_serials();
end;

rule "transmitter takes control"
  rev_count > 0
==>
var
  r: rev_flit_t;
begin
  rev_pop(r);
  if !r.bad_at_tx then
    tx_take_control(r);
  end;
  recycle_serials();
end;

ruleset early: boolean do
  rule "replay timer expires"
    tx.acked < tx.next
    & (early -> tx.early_left > 0 & !quiet())
    & (!early -> quiet())
  ==>
  begin
    if early then
      tx.early_left := tx.early_left - 1;
    end;
    tx_end_train();
    tx.train_valid := true;
    tx.train_next := tx.acked;
    tx.train_cause := CAUSE_TIMEOUT;
    recycle_serials();
  end;
end;

ruleset retrain: boolean do
  rule "monitor loses alignment"
    !mon.blind & mon.outages_left > 0
  ==>
  begin
    mon.outages_left := mon.outages_left - 1;
    mon.blind := true;
    mon.hidden := 0;

    -- A retrain loses every flit on the wire
    if retrain then
      for i: 0..FWD_DEPTH - 1 do
        undefine fwd_q[i];
      end;
      fwd_count := 0;
      for i: 0..REV_DEPTH - 1 do
        undefine rev_q[i];
      end;
      rev_count := 0;
    end;

    -- Rule 2 drops sequence state at every loss of alignment
    if OUTAGE_RULE = 2 then
      rebuild_settle();
      monitor_clear_entries();
    end;
    recycle_serials();
  end;
end;

ruleset long: boolean do
  rule "monitor reacquires"
    mon.blind & (mon.hidden > SHORT_OUTAGE_FLITS -> long)
  ==>
  begin
    mon.blind := false;
    undefine mon.hidden;
    if OUTAGE_RULE = 2 | long then
      monitor_clear_entries();
      mon.reseed := true;
    else
      if mon.slack + SHORT_OUTAGE_FLITS <= SLACK_MAX then
        mon.slack := mon.slack + SHORT_OUTAGE_FLITS;
      end;
    end;
  end;
end;

rule "link idle after the run"
  finished()
==>
begin
end;

startstate
begin
  undefine tx;
  tx.next := 0;
  tx.acked := 0;
  tx.sel_valid := false;
  tx.train_valid := false;
  tx.early_left := EARLY_TIMEOUTS;

  undefine rx;
  rx.expected := 0;
  rx.mode := RX_NORMAL;
  rx.held := 0;
  rx.nak_out := NAK_NONE;
  rx.ack_dirty := false;

  -- The monitor starts in step with the link
  undefine mon;
  mon.blind := false;
  mon.reseed := false;
  mon.outages_left := OUTAGES;
  mon.hi := ack_seq_of(0);
  mon.slack := 0;
  for i: index_t do
    mon.table[i].valid := false;
  end;
  mon.sel.valid := false;
  mon.goback.valid := false;
  mon.far_ack := ack_seq_of(0);
  mon.e := seq_of(0);
  mon.nak_kind := NAK_NONE;
  mon.out_pos := 0;
  tap_accepted := 0;
  for i: id_t do
    cover_dropped[i] := false;
  end;

  undefine fwd_q;
  fwd_count := 0;
  undefine rev_q;
  rev_count := 0;
  errors_left := ERRORS;
  for k: serial_t do
    nak_shadowed[k] := false;
    nak_seen[k] := false;
  end;
end;

-- Checks

invariant "delivery pointer matches the stream position"
  mon.blind | mon.reseed | mon.e = seq_of(mon.out_pos);

invariant "far ACK kept within the window"
  !FAR_ACK_CLAMP | mon.blind | mon.reseed | at_or_after(mon.far_ack, prev_seq(mon.e));

invariant "monitor never runs ahead of the transmitter"
  mon.out_pos <= tx.next;

invariant "receiver holds at most its limit"
  rx.held <= RX_HOLD & (rx.mode = RX_HOLDING -> rx.held > 0);

invariant "stream complete at the end of the run"
  finished() -> mon.out_pos = FLITS & rx.expected = FLITS;

invariant "no NAK left unanswered at the end of the run"
  finished() -> !mon.sel.valid & (mon.goback.valid -> mon.goback.answered);

-- Reachability of the cases the rules exist for

cover "selective NAK pending at the monitor"
  mon.sel.valid;

cover "go-back NAK recorded while a selective NAK is pending"
  mon.sel.valid & mon.goback.valid & mon.sel.seq = mon.goback.seq;

cover "selective NAK across the sequence wrap"
  mon.sel.valid & mon.sel.seq = SEQ_SPACE - 1 & !isundefined(mon.held[0]);

cover "go-back train under way"
  mon.goback.valid & mon.goback.answered;

cover "monitor holds a flit"
  exists s: seq_t do !isundefined(mon.held[s]) endexists;

cover "far end holding behind a selective NAK"
  rx.mode = RX_HOLDING;

cover "far end fell back to go-back"
  rx.mode = RX_GOBACK;

cover "timeout train under way"
  tx.train_valid & tx.train_cause = CAUSE_TIMEOUT;

cover "monitor waits to reseed"
  OUTAGES = 0 | mon.reseed;

cover "NAK still pending after its cover ended"
  mon.nak_kind != NAK_NONE & !mon.nak_cover;

cover "first copy dropped under a NAK's cover"
  exists i: id_t do cover_dropped[i] endexists;
