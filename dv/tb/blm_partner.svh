// Link partner

typedef enum int {
  RX_NORMAL = 0,
  RX_HOLD,
  RX_GOBACK
} rx_state_e;

class blm_replay_entry;
  int abs_seq;
  replay_cause_e cause;
  int nak_seq;
  longint nak_ts;
  bit nak_seen;
endclass

class blm_partner;

  int side;
  blm_tb_cfg cfg;
  blm_ref_code_pkg::blm_ref_code code;
  blm_txn_engine txn;

  // Transmitter
  int tx_next_abs;
  int tx_acked_abs;
  int tx_count;
  int new_payload_count;
  int unsigned sent_dwords[int][PayloadDwords];
  logic [5:0] sent_start[int];
  blm_txn_plan plans[int];
  int copies[int];
  blm_replay_entry replay_queue[$];
  longint last_ack_move;
  int timer_replays;
  int nak_replays;

  // Receiver
  int rx_expected_abs;
  rx_state_e rx_state;
  blm_flit_rec held[int];
  int held_last_abs;
  bit nak_pending;
  bit awaiting_goback;
  int goback_target_abs;
  nak_kind_e nak_kind;
  int nak_target_abs;
  int naks_sent[3];

  // Flits the receiver accepted, by absolute sequence
  blm_flit_rec accepted[int];
  longint accept_ts[int];
  int accepted_count;

  // Forged ACK offset for the next flit
  int forge_ack_ahead;

  function new(int side, blm_tb_cfg cfg, blm_ref_code_pkg::blm_ref_code code);
    this.side = side;
    this.cfg = cfg;
    this.code = code;
    txn = new(side, cfg);
    tx_next_abs = cfg.start_seq[side];
    tx_acked_abs = tx_next_abs - 1;
    rx_expected_abs = cfg.start_seq[1-side];
    rx_state = RX_NORMAL;
    last_ack_move = 0;
    forge_ack_ahead = 0;
  endfunction

  function int unacked();
    return tx_next_abs - tx_acked_abs - 1;
  endfunction

  // Give a later new flit special content
  function blm_txn_plan plan_flit(int abs_seq);
    if (!plans.exists(abs_seq)) plans[abs_seq] = new();
    return plans[abs_seq];
  endfunction

  function bit idle_link();
    return unacked() == 0 && replay_queue.size() == 0 && !txn.work_pending();
  endfunction

  // Fill in the ACK and any NAK not yet sent
  function void ack_fields(ref link_hdr_t hdr);
    hdr.ack = WireSeqW'(rx_expected_abs - 1);
    hdr.nak = NAK_NONE;
    if (nak_pending && nak_target_abs == rx_expected_abs) begin
      hdr.nak = nak_kind;
      naks_sent[nak_kind]++;
    end
    nak_pending = 0;
  endfunction

  function blm_ref_code_pkg::flit_t make_flit(link_hdr_t hdr, const ref int unsigned dwords[PayloadDwords]);
    blm_ref_code_pkg::flit_t flit = '0;
    code.set_header(flit, hdr);
    for (int k = 0; k < PayloadDwords; k++) begin
      for (int b = 0; b < 4; b++) begin
        flit[8*(PayloadFirst+4*k+b)+:8] = dwords[k][31-8*b-:8];
      end
    end
    return code.seal(flit);
  endfunction

  // Build the next flit
  function blm_flit_rec build(longint now);
    blm_flit_rec rec = new();
    blm_replay_entry entry;
    int unsigned dwords[PayloadDwords];
    logic [5:0] start;
    blm_txn_plan plan;
    bit planned_break;

    rec.dir = side;
    rec.tx_index = tx_count++;
    rec.cause = CAUSE_NEW;
    rec.hdr = '0;

    // Skip replays acknowledged meanwhile
    while (replay_queue.size() > 0 && replay_queue[0].abs_seq <= tx_acked_abs) begin
      void'(replay_queue.pop_front());
    end

    if (replay_queue.size() > 0) begin
      entry = replay_queue.pop_front();
      rec.payload = 1;
      rec.abs_seq = entry.abs_seq;
      rec.cause = entry.cause;
      rec.cause_ts = entry.nak_ts;
      rec.hdr.replay = 1'b1;
      dwords = sent_dwords[entry.abs_seq];
      start = sent_start[entry.abs_seq];
    end else if (unacked() < 256 && txn.want_payload()) begin
      rec.payload = 1;
      rec.abs_seq = tx_next_abs;
      plan = plans.exists(tx_next_abs) ? plans[tx_next_abs] : null;
      planned_break = plan != null && plan.wrong_start;
      txn.fill(dwords, start, plan);

      // Claim that the whole payload continues an earlier transaction
      if (start != StartNone && (planned_break || txn.pending_break[BREAK_START] > 0)) begin
        if (!planned_break) txn.pending_break[BREAK_START]--;
        txn.breaks_made[BREAK_START]++;
        txn.start_broken[tx_next_abs] = 1;
        start = StartNone;
      end
      sent_dwords[tx_next_abs] = dwords;
      sent_start[tx_next_abs] = start;
      copies[tx_next_abs] = 0;
      tx_next_abs++;
      if (unacked() == 1) last_ack_move = now;
      new_payload_count++;
      if (new_payload_count >= cfg.new_flits) txn.generate_new = 0;
    end else begin
      rec.payload = 0;
      rec.abs_seq = tx_next_abs;
      for (int k = 0; k < PayloadDwords; k++) dwords[k] = NopDwordInt;
      start = 0;
    end

    rec.hdr.ftype = rec.payload ? FTYPE_PAYLOAD : FTYPE_IDLE;
    rec.hdr.seq = WireSeqW'(rec.abs_seq);
    rec.hdr.start = start;
    ack_fields(rec.hdr);
    if (forge_ack_ahead > 0) begin
      rec.hdr.ack = WireSeqW'(rec.hdr.ack + forge_ack_ahead);
      rec.hdr.nak = NAK_NONE;
      rec.forged_ack = 1;
      forge_ack_ahead = 0;
    end
    rec.sent = make_flit(rec.hdr, dwords);
    return rec;
  endfunction

  // Run the replay timer
  function void tick(longint now);
    blm_replay_entry entry;
    if (unacked() == 0 || replay_queue.size() > 0) begin
      if (unacked() == 0) last_ack_move = now;
      return;
    end
    if (now - last_ack_move < cfg.replay_timer) return;
    for (int abs_seq = tx_acked_abs + 1; abs_seq < tx_next_abs; abs_seq++) begin
      entry = new();
      entry.abs_seq = abs_seq;
      entry.cause = CAUSE_TIMER;
      replay_queue.push_back(entry);
    end
    timer_replays++;
    last_ack_move = now;
    if (cfg.verbose) $display("[%0d] partner %0d: replay timer, resend from abs %0d", now, side, tx_acked_abs + 1);
  endfunction

  // Take the ACK and NAK of a good flit from the far side
  function void take_ack(blm_flit_rec rec, longint now);
    int delta;
    int nak_abs;
    blm_replay_entry entry;

    if (rec.forged_ack) return;
    delta = seq_dist(rec.hdr.ack, tx_acked_abs);
    if (delta >= 1 && delta <= 511) begin
      if (tx_acked_abs + delta >= tx_next_abs) begin
        $error("partner %0d: ack %0d of an unsent flit", side, rec.hdr.ack);
        return;
      end
      tx_acked_abs += delta;
      last_ack_move = now;
    end

    if (rec.hdr.nak == NAK_NONE) return;
    nak_abs = tx_acked_abs + 1;
    if (WireSeqW'(nak_abs) != WireSeqW'(rec.hdr.ack + 1) || nak_abs >= tx_next_abs) return;
    nak_replays++;

    if (rec.hdr.nak == NAK_GOBACK) replay_queue.delete();
    for (int abs_seq = nak_abs; abs_seq < tx_next_abs; abs_seq++) begin
      if (rec.hdr.nak == NAK_SELECTIVE && abs_seq != nak_abs) break;
      if (rec.hdr.nak == NAK_SELECTIVE) begin
        foreach (replay_queue[q]) if (replay_queue[q].abs_seq == abs_seq) return;
      end
      entry = new();
      entry.abs_seq = abs_seq;
      entry.cause = rec.hdr.nak == NAK_SELECTIVE ? CAUSE_SELECTIVE : CAUSE_GOBACK;
      entry.nak_seq = rec.hdr.ack + 1;
      entry.nak_ts = rec.arrival_ts;
      entry.nak_seen = rec.tap_good;
      replay_queue.push_back(entry);
    end
  endfunction

  function void send_nak(nak_kind_e kind, longint now);
    nak_pending = 1;
    nak_kind = kind;
    nak_target_abs = rx_expected_abs;
    if (kind == NAK_GOBACK) begin
      awaiting_goback = 1;
      goback_target_abs = rx_expected_abs;
    end
    if (cfg.verbose) begin
      $display("[%0d] partner %0d: %s NAK for abs %0d", now, side,
               pick(kind == NAK_SELECTIVE, "selective", "go-back"), rx_expected_abs);
    end
  endfunction

  function void accept_flit(blm_flit_rec rec, longint now);
    int unsigned dwords[PayloadDwords];
    for (int k = 0; k < PayloadDwords; k++) begin
      for (int b = 0; b < 4; b++) begin
        dwords[k][31-8*b-:8] = rec.sent[8*(PayloadFirst+4*k+b)+:8];
      end
    end
    accepted[rec.abs_seq] = rec;
    accept_ts[rec.abs_seq] = now;
    accepted_count++;
    txn.accept(dwords, rec.hdr.start, $sformatf("partner %0d rx abs %0d", side, rec.abs_seq),
               txn.peer != null && txn.peer.start_broken.exists(rec.abs_seq));
    rx_expected_abs++;
  endfunction

  // Receive a flit from the far side
  function void receive(blm_flit_rec rec, longint now);
    int offset;

    if (!rec.far_good) return;
    take_ack(rec, now);
    if (!rec.payload) return;

    offset = seq_dist(rec.hdr.seq, rx_expected_abs);
    if (offset >= 512) return;

    // Drop older flits still in flight after a go-back NAK without sending another NAK, because
    // the go-back replay will bring them again.
    if (awaiting_goback && rec.hdr.replay && rx_expected_abs + offset > goback_target_abs) awaiting_goback = 0;
    if (awaiting_goback && offset > 0) return;

    case (rx_state)
      RX_NORMAL: begin
        if (offset == 0) begin
          accept_flit(rec, now);
        end else if (offset == 1) begin
          send_nak(NAK_SELECTIVE, now);
          held.delete();
          held[rx_expected_abs+1] = rec;
          held_last_abs = rx_expected_abs + 1;
          rx_state = RX_HOLD;
        end else begin
          send_nak(NAK_GOBACK, now);
          rx_state = RX_GOBACK;
        end
      end
      RX_HOLD: begin
        if (offset == 0) begin
          accept_flit(rec, now);
          while (held.exists(rx_expected_abs)) begin
            accept_flit(held[rx_expected_abs], now);
          end
          held.delete();
          rx_state = RX_NORMAL;
        end else if (rx_expected_abs + offset <= held_last_abs) begin
          return;
        end else if (rx_expected_abs + offset == held_last_abs + 1 && held.num() < 32) begin
          held[held_last_abs+1] = rec;
          held_last_abs++;
        end else begin
          send_nak(NAK_GOBACK, now);
          held.delete();
          rx_state = RX_GOBACK;
        end
      end
      default: begin
        if (offset == 0) begin
          accept_flit(rec, now);
          rx_state = RX_NORMAL;
        end
      end
    endcase
  endfunction

endclass
