// Partner transactions

class blm_txn_engine;

  int side;
  blm_tb_cfg cfg;

  // Credits this side consumes
  int unsigned consumed[3];
  int unsigned limit[3];
  bit limit_known[3];

  // Credits this side grants the far side
  int unsigned granted[3];
  int unsigned advertised[3];
  bit advertise_due[3];

  // Reads this side issued
  bit tag_busy[256];
  int unsigned tag_len[256];
  int unsigned tag_requester[256];
  int unsigned outstanding;

  // Completions owed to the far side
  int unsigned owed_tag[$];
  int unsigned owed_len[$];
  int unsigned owed_requester[$];

  // Rest of the transaction in progress
  int unsigned carry[$];

  // Inbound framing
  int unsigned inbound_data_left;

  bit generate_new;

  // Totals
  int unsigned sent_count[4];
  int unsigned received_count[4];

  function new(int side, blm_tb_cfg cfg);
    this.side = side;
    this.cfg = cfg;
    generate_new = 1;
    for (int c = 0; c < 3; c++) begin
      consumed[c] = 0;
      limit[c] = 0;
      limit_known[c] = 0;
      granted[c] = cfg.initial_credit[c];
      advertised[c] = 0;
      advertise_due[c] = 1;
    end
    foreach (tag_busy[t]) tag_busy[t] = 0;
    outstanding = 0;
    inbound_data_left = 0;
  endfunction

  function bit credit_ok(int cls, int unsigned cost);
    int unsigned room;
    if (!limit_known[cls]) return 0;
    room = (limit[cls] - consumed[cls]) & 16'hFFFF;
    return room < 32768 && room >= cost;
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
    if (generate_new && $urandom_range(99) < cfg.density) begin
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
    if ($urandom_range(99) < cfg.long_percent) return $urandom_range(64, 1);
    return $urandom_range(cfg.max_len, 1);
  endfunction

  function int unsigned pick_free_tag();
    int unsigned tag = $urandom_range(255);
    for (int step = 0; step < 256; step++) begin
      if (!tag_busy[(tag+step)%256]) return (tag + step) % 256;
    end
    return 256;
  endfunction

  // Produce the next transaction, or none
  function void next_txn(bit first, ref int unsigned dwords[$]);
    int unsigned len;
    int unsigned tag;
    int unsigned requester;
    int unsigned header;

    dwords.delete();

    // Send credit updates first
    for (int c = 0; c < 3; c++) begin
      if (advertise_due[c]) begin
        advertise_due[c] = 0;
        advertised[c] = granted[c];
        dwords.push_back({2'(TXN_CREDIT), 2'(c), 12'd0, 16'(granted[c])});
        sent_count[TXN_CREDIT]++;
        return;
      end
    end

    // Answer the far side's reads
    if (owed_tag.size() > 0 && credit_ok(CLASS_COMPLETION, 1 + owed_len[0])) begin
      len = owed_len.pop_front();
      tag = owed_tag.pop_front();
      requester = owed_requester.pop_front();
      consumed[CLASS_COMPLETION] += 1 + len;
      dwords.push_back({2'(TXN_COMPLETION), 6'(len - 1), 8'(tag), 16'(requester)});
      for (int k = 0; k < len; k++) dwords.push_back($urandom());
      sent_count[TXN_COMPLETION]++;
      return;
    end

    if (!generate_new) return;
    if (!first && $urandom_range(99) >= cfg.fill) return;

    // Start a new write or read
    if ($urandom_range(cfg.weight_write + cfg.weight_read - 1) < cfg.weight_write) begin
      len = random_len();
      if (!credit_ok(CLASS_POSTED, 1 + len)) len = 1;
      if (!credit_ok(CLASS_POSTED, 1 + len)) return;
      consumed[CLASS_POSTED] += 1 + len;
      header = {2'(TXN_WRITE), 6'(len - 1), 8'($urandom()), 16'($urandom())};
      dwords.push_back(header);
      for (int k = 0; k < len; k++) dwords.push_back($urandom());
      sent_count[TXN_WRITE]++;
    end else begin
      if (!credit_ok(CLASS_NONPOSTED, 1)) return;
      tag = pick_free_tag();
      if (tag > 255) return;
      len = random_len();
      requester = $urandom_range(16'hFFFF);
      tag_busy[tag] = 1;
      tag_len[tag] = len;
      tag_requester[tag] = requester;
      outstanding++;
      consumed[CLASS_NONPOSTED] += 1;
      dwords.push_back({2'(TXN_READ), 6'(len - 1), 8'(tag), 16'(requester)});
      sent_count[TXN_READ]++;
    end
  endfunction

  // Fill the 59 payload dwords
  function void fill(ref int unsigned dwords[PayloadDwords], output logic [5:0] start);
    int unsigned pos = 0;
    int unsigned txn[$];
    bit first = 1;

    while (pos < PayloadDwords && carry.size() > 0) dwords[pos++] = carry.pop_front();
    start = pos < PayloadDwords ? 6'(pos) : StartNone;

    while (pos < PayloadDwords) begin
      next_txn(first, txn);
      if (txn.size() == 0) break;
      first = 0;
      foreach (txn[k]) begin
        if (pos < PayloadDwords) dwords[pos++] = txn[k];
        else carry.push_back(txn[k]);
      end
    end

    while (pos < PayloadDwords) dwords[pos++] = NopDwordInt;
  endfunction

  function void grant(int cls, int unsigned cost);
    granted[cls] += cost;
    if (granted[cls] - advertised[cls] >= cfg.credit_step) advertise_due[cls] = 1;
  endfunction

  // Parse an accepted payload
  function void accept(const ref int unsigned dwords[PayloadDwords], input logic [5:0] start,
                       input string where);
    int unsigned pos = 0;
    int unsigned header;
    int unsigned len;
    int unsigned tag;
    int unsigned take;

    // Check the start offset
    if (inbound_data_left >= PayloadDwords) begin
      if (start != StartNone) $error("%s: start %0d, expected %0d", where, start, StartNone);
      inbound_data_left -= PayloadDwords;
      return;
    end
    if (start != inbound_data_left) begin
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
          if (!tag_busy[tag]) begin
            $error("%s: completion for idle tag %0d", where, tag);
          end else begin
            if (tag_len[tag] != len || tag_requester[tag] != header[15:0]) begin
              $error("%s: completion for tag %0d does not match its read", where, tag);
            end
            tag_busy[tag] = 0;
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
      take = inbound_data_left < PayloadDwords - pos ? inbound_data_left : PayloadDwords - pos;
      pos += take;
      inbound_data_left -= take;
    end
  endfunction

endclass
