// Partner transactions

// Link rules a partner can be told to break
typedef enum int {
  BREAK_CREDIT = 0,
  BREAK_TAG_REUSE,
  BREAK_UNEXPECTED,
  BREAK_SHORT,
  BREAK_LONG,
  BREAK_REQUESTER,
  BREAK_NO_ANSWER,
  BREAK_START
} txn_break_e;

localparam int NumBreaks = 8;

// Special content of one new flit
class blm_txn_plan;
  int reads;
  bit reuse;
  bit abandon;
  bit wrong_start;
  bit short_completion;

  // Tags of the planned reads in order, drawn at random when empty
  int unsigned tags[$];
endclass

class blm_txn_engine;

  int side;
  blm_tb_cfg cfg;
  blm_txn_engine peer;
  blm_rng rng;

  // Credits this side consumes
  int unsigned consumed[3];
  int unsigned limit[3];
  bit limit_known[3];
  int unsigned overdraw_left[3];

  // Credits this side grants the far side
  int unsigned granted[3];
  int unsigned advertised[3];
  int unsigned pool[3];
  bit advertise_due[3];

  // Reads this side issued, as completions still due per tag
  int unsigned tag_due[256];
  int unsigned tag_unanswered[256];
  bit tag_abandoned[256];
  int unsigned tag_len[256];
  int unsigned tag_requester[256];
  int unsigned outstanding;
  int unsigned read_len;

  // Completions owed to the far side, kept back while hold_answers is set
  bit hold_answers;
  int unsigned owed_tag[$];
  int unsigned owed_len[$];
  int unsigned owed_requester[$];
  bit drop_tag[256];

  // Faults of the far side that this side accepts without complaint
  int unsigned idle_completion_ok[256];
  int unsigned mismatch_ok[256];

  // Rule breaks still to make, and the ones made
  int unsigned pending_break[NumBreaks];
  int unsigned breaks_made[NumBreaks];

  // Reads placed by a flit plan
  int unsigned plan_reads_left;
  bit plan_reuse;
  bit plan_abandon;
  int unsigned plan_tags[$];
  int unsigned abandoned_count;

  // New flits whose start field was broken on purpose, by absolute sequence
  bit start_broken[int];

  // Posted writes, header and data, that a test places at the start of the next flit with no carry
  int unsigned placed[$];

  // Rest of the transaction in progress
  int unsigned carry[$];

  // Inbound framing
  int unsigned inbound_data_left;

  bit generate_new;

  // First credit update of each class sent
  bit update_sent[3];

  // Totals
  int unsigned sent_count[4];
  int unsigned received_count[4];

  function new(int side, blm_tb_cfg cfg);
    this.side = side;
    this.cfg = cfg;
    rng = new(cfg.seed, $sformatf("transactions %0d", side));
    generate_new = 1;
    for (int c = 0; c < 3; c++) begin
      consumed[c] = 0;
      limit[c] = 0;
      limit_known[c] = 0;
      overdraw_left[c] = 0;
      pool[c] = cfg.initial_credit[c];
      granted[c] = pool[c];
      advertised[c] = 0;
      advertise_due[c] = 1;
    end
    foreach (tag_due[t]) begin
      tag_due[t] = 0;
      tag_unanswered[t] = 0;
      tag_abandoned[t] = 0;
      drop_tag[t] = 0;
      idle_completion_ok[t] = 0;
      mismatch_ok[t] = 0;
    end
    foreach (pending_break[k]) begin
      pending_break[k] = 0;
      breaks_made[k] = 0;
    end
    outstanding = 0;
    read_len = 0;
    inbound_data_left = 0;
  endfunction

  // Ask for rule breaks

  function void break_rule(txn_break_e rule, int unsigned times = 1);
    pending_break[rule] += times;
  endfunction

  // Let the next transactions of a class take up to `amount` credits beyond the limit
  function void overdraw(int cls, int unsigned amount);
    overdraw_left[cls] += amount;
    pending_break[BREAK_CREDIT]++;
  endfunction

  // Credits left under the known limit, negative once overdrawn
  function int room(int cls);
    return int'(shortint'(limit[cls] - consumed[cls]));
  endfunction

  function bit credit_ok(int cls, int unsigned cost);
    if (!limit_known[cls]) return 0;
    return room(cls) + int'(overdraw_left[cls]) >= int'(cost);
  endfunction

  function void take(int cls, int unsigned cost);
    int room_before = room(cls);
    int beyond;
    if (!limit_known[cls]) $error("partner %0d: %0d credits of class %0d consumed before its first update", side, cost, cls);
    if (room_before < int'(cost)) begin
      beyond = int'(cost) - (room_before > 0 ? room_before : 0);
      overdraw_left[cls] -= beyond > int'(overdraw_left[cls]) ? overdraw_left[cls] : beyond;
      breaks_made[BREAK_CREDIT]++;
      if (overdraw_left[cls] == 0 && pending_break[BREAK_CREDIT] > 0) pending_break[BREAK_CREDIT]--;
    end
    consumed[cls] += cost;
  endfunction

  function bit grant_pending();
    for (int c = 0; c < 3; c++) begin
      if (granted[c] != advertised[c]) return 1;
    end
    return 0;
  endfunction

  function bit work_pending();
    return carry.size() > 0 || owed_tag.size() > 0 || outstanding > 0 || grant_pending();
  endfunction

  // Decide whether the next flit carries payload
  function bit want_payload();
    if (carry.size() > 0) return 1;
    for (int c = 0; c < 3; c++) begin
      if (advertise_due[c]) return 1;
    end
    if (owed_tag.size() > 0 && credit_ok(CLASS_COMPLETION, 1 + owed_len[0])) return 1;
    if (generate_new && rng.range(99) < cfg.density) begin
      if (credit_ok(CLASS_POSTED, 2) || (credit_ok(CLASS_NONPOSTED, 1) && outstanding < 256)) begin
        return 1;
      end
    end

    // Send leftover credit when the link would idle, so that neither side waits for ever
    if (grant_pending()) begin
      for (int c = 0; c < 3; c++) advertise_due[c] = granted[c] != advertised[c];
      return 1;
    end
    return 0;
  endfunction

  function int unsigned random_len();
    if (rng.range(99) < cfg.long_percent) return rng.range(64, 1);
    return rng.range(cfg.max_len, 1);
  endfunction

  // Keep a tag free while a completion that no read asked for is on its way to it
  function bit tag_usable(int unsigned tag);
    return tag_due[tag] == 0 && !tag_abandoned[tag] && idle_completion_ok[tag] == 0;
  endfunction

  function int unsigned pick_free_tag();
    int unsigned tag = rng.range(255);
    for (int step = 0; step < 256; step++) begin
      if (tag_usable((tag + step) % 256)) return (tag + step) % 256;
    end
    return 256;
  endfunction

  // Pick a tag whose read the far side has not answered yet, so that the monitor has not seen
  // its completion either
  function int unsigned pick_busy_tag();
    int unsigned tag = rng.range(255);
    for (int step = 0; step < 256; step++) begin
      if (tag_unanswered[(tag+step)%256] > 0 && !tag_abandoned[(tag+step)%256]) return (tag + step) % 256;
    end
    return 256;
  endfunction

  // Issue a read, on a free tag or on a busy one when a reuse is asked for
  function bit make_read(bit reuse, bit abandon, ref int unsigned dwords[$]);
    int unsigned tag;
    int unsigned len;
    int unsigned requester;

    if (!credit_ok(CLASS_NONPOSTED, 1)) return 0;
    tag = reuse ? pick_busy_tag() : pick_free_tag();
    if (plan_tags.size() > 0) tag = plan_tags.pop_front();
    if (tag > 255) return 0;
    if (reuse) begin
      len = tag_len[tag];
      requester = tag_requester[tag];
      breaks_made[BREAK_TAG_REUSE]++;
    end else begin
      len = read_len != 0 ? read_len : random_len();
      requester = rng.range(16'hFFFF);
      tag_len[tag] = len;
      tag_requester[tag] = requester;
    end
    tag_due[tag]++;
    tag_unanswered[tag]++;
    outstanding++;
    if (abandon && peer != null) peer.drop_tag[tag] = 1;
    take(CLASS_NONPOSTED, 1);
    dwords.push_back({2'(TXN_READ), 6'(len - 1), 8'(tag), 16'(requester)});
    sent_count[TXN_READ]++;
    return 1;
  endfunction

  // Forget a read that the far side will never answer
  function void abandon(int unsigned tag);
    if (tag_due[tag] == 0) return;
    tag_due[tag]--;
    if (tag_unanswered[tag] > 0) tag_unanswered[tag]--;
    tag_abandoned[tag] = 1;
    outstanding--;
    abandoned_count++;
  endfunction

  // Answer the oldest read of the far side, breaking a rule when asked
  function bit make_completion(ref int unsigned dwords[$]);
    int unsigned len;
    int unsigned tag;
    int unsigned requester;

    // Drop reads that are never to be answered
    while (owed_tag.size() > 0 && (drop_tag[owed_tag[0]] || pending_break[BREAK_NO_ANSWER] > 0)) begin
      tag = owed_tag.pop_front();
      void'(owed_len.pop_front());
      void'(owed_requester.pop_front());
      if (drop_tag[tag]) begin
        drop_tag[tag] = 0;
      end else begin
        pending_break[BREAK_NO_ANSWER]--;
      end
      breaks_made[BREAK_NO_ANSWER]++;
      if (peer != null) peer.abandon(tag);
    end
    if (owed_tag.size() == 0 || hold_answers || !credit_ok(CLASS_COMPLETION, 1 + owed_len[0])) return 0;

    len = owed_len.pop_front();
    tag = owed_tag.pop_front();
    requester = owed_requester.pop_front();
    if (peer != null && peer.tag_unanswered[tag] > 0) peer.tag_unanswered[tag]--;
    if (pending_break[BREAK_SHORT] > 0 && len > 1) begin
      pending_break[BREAK_SHORT]--;
      breaks_made[BREAK_SHORT]++;
      len = len / 2;
      if (peer != null) peer.mismatch_ok[tag]++;
    end else if (pending_break[BREAK_LONG] > 0 && len < 64) begin
      pending_break[BREAK_LONG]--;
      breaks_made[BREAK_LONG]++;
      len = len + 1;
      if (peer != null) peer.mismatch_ok[tag]++;
    end else if (pending_break[BREAK_REQUESTER] > 0) begin
      pending_break[BREAK_REQUESTER]--;
      breaks_made[BREAK_REQUESTER]++;
      requester = requester ^ 16'(cfg.requester_flip);
      if (peer != null) peer.mismatch_ok[tag]++;
    end
    take(CLASS_COMPLETION, 1 + len);
    dwords.push_back({2'(TXN_COMPLETION), 6'(len - 1), 8'(tag), 16'(requester)});
    for (int k = 0; k < len; k++) dwords.push_back(rng.word());
    sent_count[TXN_COMPLETION]++;
    return 1;
  endfunction

  // Send a completion that no read of the far side asked for
  function bit make_unexpected(ref int unsigned dwords[$]);
    int unsigned tag = rng.range(255);
    int unsigned len = rng.range(4, 1);
    int step;

    if (peer == null || !credit_ok(CLASS_COMPLETION, 1 + len)) return 0;
    for (step = 0; step < 256; step++) begin
      if (peer.tag_usable((tag + step) % 256)) break;
    end
    if (step == 256) return 0;
    tag = (tag + step) % 256;
    pending_break[BREAK_UNEXPECTED]--;
    breaks_made[BREAK_UNEXPECTED]++;
    peer.idle_completion_ok[tag]++;
    take(CLASS_COMPLETION, 1 + len);
    dwords.push_back({2'(TXN_COMPLETION), 6'(len - 1), 8'(tag), 16'(rng.word())});
    for (int k = 0; k < len; k++) dwords.push_back(rng.word());
    sent_count[TXN_COMPLETION]++;
    return 1;
  endfunction

  // Produce the next transaction, or none
  function void next_txn(bit first, ref int unsigned dwords[$]);
    int unsigned len;
    int unsigned header;

    dwords.delete();

    // Place the reads a flit plan asks for, ahead of credit updates
    if (plan_reads_left > 0) begin
      if (make_read(plan_reuse, plan_abandon, dwords)) plan_reads_left--;
      else plan_reads_left = 0;
      return;
    end

    // Send credit updates next
    for (int c = 0; c < 3; c++) begin
      if (advertise_due[c]) begin
        if (!update_sent[c] && granted[c] != pool[c]) begin
          $error("partner %0d: first update of class %0d grants %0d, the pool is %0d", side, c, granted[c], pool[c]);
        end
        update_sent[c] = 1;
        advertise_due[c] = 0;
        advertised[c] = granted[c];
        dwords.push_back({2'(TXN_CREDIT), 2'(c), 12'(cfg.credit_reserved), 16'(granted[c])});
        sent_count[TXN_CREDIT]++;
        return;
      end
    end

    if (make_completion(dwords)) return;
    if (pending_break[BREAK_UNEXPECTED] > 0 && make_unexpected(dwords)) return;

    if (!generate_new) return;
    if (!first && rng.range(99) >= cfg.fill) return;

    // Start a new write or read
    if (rng.range(cfg.weight_write + cfg.weight_read - 1) < cfg.weight_write) begin
      len = random_len();
      if (!credit_ok(CLASS_POSTED, 1 + len)) len = 1;
      if (!credit_ok(CLASS_POSTED, 1 + len)) return;
      take(CLASS_POSTED, 1 + len);
      header = {2'(TXN_WRITE), 6'(len - 1), 8'(rng.word()), 16'(rng.word())};
      dwords.push_back(header);
      for (int k = 0; k < len; k++) dwords.push_back(rng.word());
      sent_count[TXN_WRITE]++;
    end else begin
      if (pending_break[BREAK_TAG_REUSE] > 0 && make_read(1, 0, dwords)) begin
        pending_break[BREAK_TAG_REUSE]--;
        return;
      end
      void'(make_read(0, 0, dwords));
    end
  endfunction

  // Fill the 59 payload dwords
  function void fill(ref int unsigned dwords[PayloadDwords], output logic [5:0] start, input blm_txn_plan plan = null);
    int unsigned pos = 0;
    int unsigned txn[$];
    bit first = 1;

    while (pos < PayloadDwords && carry.size() > 0) dwords[pos++] = carry.pop_front();
    start = pos < PayloadDwords ? 6'(pos) : StartNone;

    if (pos == 0 && placed.size() > 0 && credit_ok(CLASS_POSTED, placed.size())) begin
      take(CLASS_POSTED, placed.size());
      while (placed.size() > 0) begin
        if (placed[0][31:30] == TXN_WRITE) sent_count[TXN_WRITE]++;
        dwords[pos++] = placed.pop_front();
      end
    end

    if (plan != null && plan.short_completion) pending_break[BREAK_SHORT]++;
    if (plan != null && plan.reads > 0) begin
      plan_reads_left = plan.reads;
      plan_reuse = plan.reuse;
      plan_abandon = plan.abandon;
      plan_tags = plan.tags;
    end

    while (pos < PayloadDwords) begin
      next_txn(first, txn);
      if (txn.size() == 0) break;
      first = 0;
      if (cfg.nop_percent != 0 && pos + 1 < PayloadDwords && rng.range(99) < cfg.nop_percent) dwords[pos++] = NopDwordInt;
      foreach (txn[k]) begin
        if (pos < PayloadDwords) dwords[pos++] = txn[k];
        else carry.push_back(txn[k]);
      end
    end
    plan_reads_left = 0;
    plan_tags.delete();

    while (pos < PayloadDwords) dwords[pos++] = NopDwordInt;
  endfunction

  function void grant(int cls, int unsigned cost);
    granted[cls] += cost;
    if (granted[cls] - advertised[cls] >= cfg.credit_step) advertise_due[cls] = 1;
  endfunction

  // Parse an accepted payload. A start field broken on purpose is not checked.
  function void accept(const ref int unsigned dwords[PayloadDwords], input logic [5:0] start,
                       input string where, input bit start_broken = 0);
    int unsigned pos = 0;
    int unsigned header;
    int unsigned len;
    int unsigned tag;
    int unsigned take_dwords;

    // Check the start offset
    if (inbound_data_left >= PayloadDwords) begin
      if (start != StartNone && !start_broken) $error("%s: start %0d, expected %0d", where, start, StartNone);
      inbound_data_left -= PayloadDwords;
      return;
    end
    if (start != inbound_data_left && !start_broken) begin
      $error("%s: start %0d, expected %0d", where, start, inbound_data_left);
    end
    pos = inbound_data_left;
    inbound_data_left = 0;

    while (pos < PayloadDwords) begin
      header = dwords[pos++];
      if (header == NopDwordInt) continue;
      len = header[29:24] + 1;
      received_count[header[31:30]]++;
      case (header[31:30])
        TXN_WRITE: begin
          grant(CLASS_POSTED, 1 + len);
          inbound_data_left = len;
        end
        TXN_READ: begin
          grant(CLASS_NONPOSTED, 1);
          owed_tag.push_back(header[23:16]);
          owed_len.push_back(len);
          owed_requester.push_back(header[15:0]);
        end
        TXN_COMPLETION: begin
          grant(CLASS_COMPLETION, 1 + len);
          inbound_data_left = len;
          tag = header[23:16];
          if (tag_due[tag] == 0) begin
            if (idle_completion_ok[tag] > 0) idle_completion_ok[tag]--;
            else $error("%s: completion for idle tag %0d", where, tag);
          end else begin
            if (tag_len[tag] != len || tag_requester[tag] != header[15:0]) begin
              if (mismatch_ok[tag] > 0) mismatch_ok[tag]--;
              else $error("%s: completion for tag %0d does not match its read", where, tag);
            end
            tag_due[tag]--;
            outstanding--;
          end
        end
        default: begin
          if (header[29:28] != CLASS_NOP) begin
            limit[header[29:28]] = header[15:0];
            limit_known[header[29:28]] = 1;
          end
        end
      endcase
      take_dwords = inbound_data_left < PayloadDwords - pos ? inbound_data_left : PayloadDwords - pos;
      pos += take_dwords;
      inbound_data_left -= take_dwords;
    end
  endfunction

endclass
