// Replay matcher

module blm_replay_match
  import blm_pkg::*;
#(
    parameter dir_t Dir = 1'b0,
    localparam int unsigned IndexW = $clog2(ReplayEntries),
    localparam int unsigned UpperW = SeqW - IndexW,
    localparam int unsigned EntryW = SignatureW + UpperW
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        flush,
    input  cfg_check_t  cfg_check,
    input  ts_t         now,
    input  ts_t         now_before,
    input  beat_t       crc_down_beat,
    input  track_flit_t track_flit,
    input  ack_t        track_ack,
    input  logic        track_match_known,
    output replay_t     match_host_replay,
    output flit_rec_t   match_rec,
    output match_stat_t match_regs_stat,
    output event_t      match_event,
    output event_t      match_timer_event
);

  localparam int unsigned TimerW = $bits(cfg_check.nak_timeout);
  localparam int unsigned UnseenW = SeqW - 1;
  localparam logic [UnseenW-1:0] UnseenLimit = UnseenW'(SeqSpace / 4);

  // The timer is loaded a cycle after its NAK and counts down to the cycle before the report, so
  // the load takes two more cycles off the time left.
  localparam logic [TimerW-1:0] LoadLag = TimerW'(2);

  typedef logic [IndexW-1:0] index_t;

  typedef struct packed {
    logic [UpperW-1:0] upper;
    signature_t        signature;
  } entry_t;

  // Sequence order
  function automatic logic not_behind(input seq_t a, input seq_t b);
    seq_t distance;
    distance = seq_diff(a, b);
    return !distance[SeqW-1];
  endfunction

  function automatic logic ahead(input seq_t a, input seq_t b);
    seq_t distance;
    distance = seq_diff(a, b);
    return (distance != '0) && !distance[SeqW-1];
  endfunction

  // Table read at beat 0
  logic                              beat_first;
  link_hdr_t                         beat_hdr;
  index_t                            read_index;
  logic                              read_valid_q;
  entry_t                            ram_rdata;

  // Read results waiting for their verdict
  entry_t        [              1:0] capture_entry_q;
  logic          [              1:0] capture_count_q;
  logic                              capture_head_q;
  logic                              capture_tail;
  entry_t                            capture_oldest;

  // Write buffer, also the last write for forwarding
  logic                              write_pending_q;
  logic                              write_known_q;
  index_t                            write_index_q;
  entry_t                            write_entry_q;
  logic                              ram_write;
  logic                              ram_ce;
  index_t                            ram_addr;

  // Entry state
  logic          [ReplayEntries-1:0] entry_valid_q;
  logic                              known_q;
  logic                              state_lost;

  // Verdict of this direction
  logic                              flit_here;
  logic                              flit_payload;
  seq_t                              flit_seq;
  index_t                            flit_index;
  entry_t                            flit_entry;
  logic                              flit_recorded;
  logic                              flit_replay;
  logic                              flit_content_ok;
  logic                              flit_mismatch;
  logic                              flit_unsent;
  logic                              flit_outage;

  // Selective NAK
  logic                              sel_pending_q;
  seq_t                              sel_seq_q;
  ts_t                               sel_ts_q;
  logic                              sel_running_q;
  logic          [       TimerW-1:0] sel_remaining_q;

  // Go-back record
  logic                              goback_open_q;
  seq_t                              goback_start_q;
  ts_t                               goback_start_ts_q;
  seq_t                              goback_latest_q;
  logic                              goback_answered_q;
  logic                              goback_train_q;
  logic                              goback_seen_q;
  seq_t                              goback_end_q;
  logic                              goback_end_known_q;
  logic                              goback_acked_q;
  logic                              goback_running_q;
  logic          [       TimerW-1:0] goback_remaining_q;

  // Timeout group
  logic                              group_open_q;
  seq_t                              group_first_q;
  seq_t                              group_last_q;
  ts_t                               group_ts_q;

  // Last flit of this direction sent for the first time, and the last good payload flit
  seq_t                              last_new_q;
  logic                              last_new_valid_q;
  seq_t                              last_payload_q;
  logic                              last_payload_valid_q;
  logic                              flit_restart;

  // Flits of this direction since the other direction was last seen
  logic          [      UnseenW-1:0] unseen_flits_q;

  // Acknowledgement and the timer load a cycle later
  logic                              ack_here;
  seq_t                              ack_seq;
  logic                              load_sel_q;
  logic                              load_goback_q;
  logic          [       TimerW-1:0] ack_lag_q;
  seq_t                              nak_seq;
  logic          [         TimerW:0] load_diff;
  logic          [       TimerW-1:0] load_value;

  // Pairing of the flit
  logic                              sel_hit;
  logic                              goback_hit;
  logic                              goback_latest_hit;
  logic                              group_continues;
  replay_class_e                     pair_class;
  seq_t                              pair_seq;
  ts_t                               pair_ts;
  rec_class_e                        rec_class;

  // Timer expiry
  logic                              sel_passed;
  logic                              goback_passed;
  logic                              goback_end_passed;
  logic                              goback_closes;
  logic                              sel_stop;
  logic                              goback_stop;
  logic                              sel_expires;
  logic                              goback_expires;
  logic                              goback_due;
  logic                              goback_held;
  logic                              goback_held_q;

  // Next state
  logic                              sel_pending_d;
  logic                              sel_running_d;
  logic          [       TimerW-1:0] sel_remaining_d;
  logic                              goback_open_d;
  logic                              goback_answered_d;
  logic                              goback_train_d;
  logic                              goback_seen_d;
  seq_t                              goback_end_d;
  logic                              goback_end_known_d;
  logic                              goback_acked_d;
  logic                              goback_running_d;
  logic          [       TimerW-1:0] goback_remaining_d;
  logic                              group_open_d;
  logic          [              1:0] unseen_retired;

  // Outputs
  logic                              rec_valid_q;
  rec_class_e                        rec_class_q;
  replay_class_e                     rec_replay_class_q;
  flit_status_e                      rec_status_q;
  signature_t                        rec_signature_q;
  link_hdr_t                         rec_hdr_n_q;
  link_hdr_t                         rec_hdr_q;
  ts_t                               rec_ts_n_q;
  ts_t                               rec_ts_q;
  logic                              replay_valid_q;
  logic                              replay_content_ok_q;
  seq_t                              replay_nak_seq_n_q;
  seq_t                              replay_nak_seq_q;
  ts_t                               replay_pair_ts_n_q;
  ts_t                               replay_pair_ts_q;
  logic                              event_valid_q;
  event_code_e                       event_code_q;
  logic                              timer_valid_q;
  seq_t                              timer_seq_q;
  logic                              timer_late_q;
  match_stat_t                       stat_d;
  match_stat_t                       stat_q;
  logic                              unseen_carry_q;

  // Issue the table read with beat 0 of this direction
  assign beat_first = crc_down_beat.valid && (crc_down_beat.dir == Dir) &&
      (crc_down_beat.idx == '0);
  assign beat_hdr = hdr_from_beat(crc_down_beat.data);
  assign read_index = beat_hdr.seq[IndexW-1:0];

  // A read takes the port and the write waits in the buffer
  assign ram_write = write_pending_q && !beat_first;
  assign ram_ce = beat_first || write_pending_q;
  assign ram_addr = beat_first ? read_index : write_index_q;

  blm_ram_sp #(
      .DEPTH(ReplayEntries),
      .WIDTH(EntryW)
  ) u_table (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(write_entry_q),
      .rdata(ram_rdata)
  );

  // Keep each read result until its verdict
  assign capture_tail   = capture_head_q ^ capture_count_q[0];
  assign capture_oldest = capture_entry_q[capture_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      capture_count_q <= '0;
      capture_head_q <= 1'b0;
    end else if (flush) begin
      read_valid_q <= 1'b0;
      capture_count_q <= '0;
      capture_head_q <= 1'b0;
    end else begin
      read_valid_q <= beat_first;
      capture_count_q <= capture_count_q + {1'b0, read_valid_q} - {1'b0, flit_here};
      if (flit_here) begin
        capture_head_q <= ~capture_head_q;
      end
    end
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_capture
    logic   capture_clk;
    entry_t entry_q;

    blm_clock_gate u_capture_gate (
        .clk    (clk),
        .en     (read_valid_q && (capture_tail == 1'(slot))),
        .test_en(1'b0),
        .gclk   (capture_clk)
    );

    always_ff @(posedge capture_clk) begin
      entry_q <= ram_rdata;
    end

    assign capture_entry_q[slot] = entry_q;
  end

  // Decode the verdict of this direction
  assign flit_here = track_flit.valid && (track_flit.dir == Dir);
  assign flit_payload = track_flit.seq_class inside {SEQ_NEW, SEQ_REPEAT};
  assign flit_seq = track_flit.hdr.seq[SeqW-1:0];
  assign flit_index = flit_seq[IndexW-1:0];

  // Take the last write when it went to this index, since the read may have come before it
  assign flit_entry = (write_known_q && write_index_q == flit_index) ? write_entry_q :
      capture_oldest;

  // A new flit may find an entry from a full sequence space earlier, so only repeats look it up.
  // The entries clear when the tracker loses the state, and a flit in that same cycle already
  // finds them empty.
  assign flit_recorded = entry_valid_q[flit_index] && !state_lost &&
      (flit_entry.upper == flit_seq[SeqW-1:IndexW]) && (track_flit.seq_class == SEQ_REPEAT);
  assign flit_replay = flit_payload && (track_flit.hdr.replay || flit_recorded);
  assign flit_content_ok = !flit_recorded || (flit_entry.signature == track_flit.signature);
  assign flit_mismatch = flit_replay && !flit_content_ok;
  assign flit_unsent = flit_replay && track_flit.unsent;

  // Retire the NAKs when the other direction has been unseen for too long
  assign flit_outage = flit_here && (unseen_flits_q == UnseenLimit);

  // Pair the replay
  assign sel_hit = sel_pending_q && !flit_outage && (flit_seq == sel_seq_q);
  assign goback_hit = goback_open_q && !flit_outage && not_behind(flit_seq, goback_start_q);
  assign goback_latest_hit = goback_hit && not_behind(flit_seq, goback_latest_q);
  assign group_continues = group_open_q && ahead(flit_seq, group_last_q);

  always_comb begin
    pair_class = REPLAY_TIMEOUT;
    pair_seq   = flit_seq;
    pair_ts    = track_flit.ts;
    if (sel_hit) begin
      pair_class = REPLAY_SELECTIVE;
      pair_seq   = sel_seq_q;
      pair_ts    = sel_ts_q;
    end else if (goback_hit) begin
      pair_class = REPLAY_GOBACK;
      pair_seq   = goback_start_q;
      pair_ts    = goback_start_ts_q;
    end else if (group_continues) begin
      pair_seq = group_first_q;
      pair_ts  = group_ts_q;
    end
  end

  always_comb begin
    unique case (track_flit.seq_class)
      SEQ_BAD:  rec_class = REC_BAD;
      SEQ_IDLE: rec_class = REC_IDLE;
      SEQ_RSVD: rec_class = REC_RESERVED;
      default: begin
        if (!flit_replay) begin
          rec_class = REC_NEW;
        end else if (flit_recorded) begin
          rec_class = REC_DUPLICATE;
        end else begin
          rec_class = REC_REPLAY;
        end
      end
    endcase
  end

  // Take the acknowledgement at once and its age for the timer load in the next cycle
  assign ack_here = track_ack.valid && (track_ack.dir == Dir);
  assign ack_seq  = track_ack.ack;
  assign nak_seq  = track_ack.ack + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_sel_q <= 1'b0;
      load_goback_q <= 1'b0;
    end else if (flush) begin
      load_sel_q <= 1'b0;
      load_goback_q <= 1'b0;
    end else begin
      load_sel_q <= ack_here && track_ack.nak == NAK_SELECTIVE;
      load_goback_q <= ack_here && track_ack.nak == NAK_GOBACK;
    end
  end

  logic ack_clk;

  blm_clock_gate u_ack_gate (
      .clk    (clk),
      .en     (ack_here),
      .test_en(1'b0),
      .gclk   (ack_clk)
  );

  always_ff @(posedge ack_clk) begin
    ack_lag_q <= now[TimerW-1:0] - track_ack.ts[TimerW-1:0] + LoadLag;
  end

  // Load the remaining cycles up to the NAK's arrival time plus the timeout, at least one
  assign load_diff = {1'b0, cfg_check.nak_timeout} - {1'b0, ack_lag_q};
  assign load_value = (load_diff[TimerW] || load_diff[TimerW-1:0] == '0) ? TimerW'(1) :
      load_diff[TimerW-1:0];

  // Find what the acknowledgement passes
  assign sel_passed = ack_here && sel_pending_q && not_behind(ack_seq, sel_seq_q);
  assign goback_passed = ack_here && goback_open_q && not_behind(ack_seq, goback_latest_q);
  assign goback_end_passed = ack_here && goback_open_q && goback_end_known_q &&
      not_behind(ack_seq, goback_end_q);

  // A replay that is not ahead of the flit before it starts a replay train
  assign flit_restart = flit_replay && last_payload_valid_q && !ahead(flit_seq, last_payload_q);

  // An answer alone does not close a go-back record. A selective copy of the NAKed flit can draw
  // the far end's ack before the go-back train has left the transmitter, and the tail of an older
  // train can pass the latest NAKed sequence before the train for that NAK begins.
  assign goback_closes = flit_here && flit_payload && !track_flit.hdr.replay && goback_open_q &&
      ((goback_answered_q && goback_seen_q) || goback_acked_q);

  // A replay or acknowledgement that stops a timer wins over its expiry in the same cycle
  assign sel_stop = (flit_here && flit_replay && sel_hit) || flit_outage || sel_passed;
  assign goback_stop = (flit_here && flit_replay && !sel_hit && goback_latest_hit) || flit_outage ||
      goback_passed;
  assign sel_expires = sel_running_q && (sel_remaining_q == TimerW'(1)) && !sel_stop;

  // Both timers may run out together, and the go-back one then waits a cycle
  assign goback_due = goback_running_q && (goback_remaining_q == TimerW'(1)) && !goback_stop;
  assign goback_expires = goback_due && !sel_expires;
  assign goback_held = goback_due && sel_expires;

  // Update the NAK records, the timeout group and the timers
  always_comb begin
    sel_pending_d = sel_pending_q;
    sel_running_d = sel_running_q;
    sel_remaining_d = sel_remaining_q;
    goback_open_d = goback_open_q;
    goback_answered_d = goback_answered_q;
    goback_train_d = goback_train_q;
    goback_seen_d = goback_seen_q;
    goback_end_d = goback_end_q;
    goback_end_known_d = goback_end_known_q;
    goback_acked_d = goback_acked_q;
    goback_running_d = goback_running_q;
    goback_remaining_d = goback_remaining_q;
    group_open_d = group_open_q;
    unseen_retired = '0;

    // Count down the timers
    if (sel_running_q && sel_remaining_q != TimerW'(1)) begin
      sel_remaining_d = sel_remaining_q - 1'b1;
    end
    if (goback_running_q && goback_remaining_q != TimerW'(1)) begin
      goback_remaining_d = goback_remaining_q - 1'b1;
    end
    if (sel_expires) begin
      sel_running_d = 1'b0;
    end
    if (goback_expires) begin
      goback_running_d = 1'b0;
    end

    // Retire both records after an outage of the other direction
    if (flit_outage) begin
      unseen_retired[0] = sel_pending_q && sel_running_q;
      unseen_retired[1] = goback_open_q && goback_running_q;
      sel_pending_d = 1'b0;
      sel_running_d = 1'b0;
      goback_open_d = 1'b0;
      goback_running_d = 1'b0;
    end

    // Pair a replay of this direction
    if (flit_here && flit_payload) begin
      if (flit_replay && sel_hit) begin
        sel_pending_d = 1'b0;
        sel_running_d = 1'b0;
      end else if (flit_replay && goback_latest_hit) begin
        goback_answered_d = 1'b1;
        goback_running_d  = 1'b0;
      end
      if (flit_restart) begin
        goback_train_d = 1'b1;
      end
      // A copy of the latest NAKed flit alone may be a selective copy whose NAK went unseen
      if (flit_replay && !sel_hit && goback_hit && (goback_train_q || flit_restart) &&
          ahead(flit_seq, goback_latest_q)) begin
        goback_seen_d = 1'b1;
      end

      if (flit_replay && !sel_hit && !goback_hit) begin
        group_open_d = 1'b1;
      end else begin
        group_open_d = 1'b0;
      end

      // Close the go-back record
      if (goback_closes) begin
        goback_open_d = 1'b0;
      end

      // Take an unknown end of the train from the first new flit after the NAK
      if (!flit_replay && goback_open_q && !goback_end_known_q) begin
        goback_end_d = flit_seq;
        goback_end_known_d = 1'b1;
      end
    end

    if (ack_here) begin
      // Retire what the acknowledgement passes
      if (sel_passed) begin
        unseen_retired[0] = sel_running_q;
        sel_pending_d = 1'b0;
        sel_running_d = 1'b0;
      end
      if (goback_passed && !goback_answered_q) begin
        unseen_retired[1] = goback_running_q;
        goback_answered_d = 1'b1;
        goback_running_d  = 1'b0;
      end
      if (goback_end_passed) begin
        goback_acked_d = 1'b1;
      end

      // Record a new NAK
      unique case (track_ack.nak)
        NAK_SELECTIVE: begin
          sel_pending_d   = 1'b1;
          sel_running_d   = 1'b1;
          sel_remaining_d = '1;
        end
        NAK_GOBACK: begin
          // A selective NAK for the same flit stays, and its copy pairs with it
          if (sel_seq_q != nak_seq) begin
            sel_pending_d = 1'b0;
            sel_running_d = 1'b0;
          end
          goback_open_d = 1'b1;
          // The end is unknown while no new flit has reached its verdict since reset or a flush
          goback_end_d = ahead(last_new_q, nak_seq) ? last_new_q : nak_seq;
          goback_end_known_d = last_new_valid_q;
          goback_answered_d = 1'b0;
          goback_train_d = 1'b0;
          goback_seen_d = 1'b0;
          goback_acked_d = 1'b0;
          goback_running_d = 1'b1;
          goback_remaining_d = '1;
        end
        default: begin
        end
      endcase
    end

    // Load the timer of the NAK taken in the previous cycle
    if (load_sel_q && sel_running_q) begin
      sel_remaining_d = load_value;
    end
    if (load_goback_q && goback_running_q) begin
      goback_remaining_d = load_value;
    end
  end

  // NAK records and timers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_pending_q <= 1'b0;
      sel_running_q <= 1'b0;
      goback_open_q <= 1'b0;
      goback_answered_q <= 1'b0;
      goback_train_q <= 1'b0;
      goback_seen_q <= 1'b0;
      goback_acked_q <= 1'b0;
      goback_end_known_q <= 1'b0;
      goback_running_q <= 1'b0;
      group_open_q <= 1'b0;
    end else if (flush) begin
      sel_pending_q <= 1'b0;
      sel_running_q <= 1'b0;
      goback_open_q <= 1'b0;
      goback_answered_q <= 1'b0;
      goback_train_q <= 1'b0;
      goback_seen_q <= 1'b0;
      goback_acked_q <= 1'b0;
      goback_end_known_q <= 1'b0;
      goback_running_q <= 1'b0;
      group_open_q <= 1'b0;
    end else begin
      sel_pending_q <= sel_pending_d;
      sel_running_q <= sel_running_d;
      goback_open_q <= goback_open_d;
      goback_answered_q <= goback_answered_d;
      goback_train_q <= goback_train_d;
      goback_seen_q <= goback_seen_d;
      goback_acked_q <= goback_acked_d;
      goback_end_known_q <= goback_end_known_d;
      goback_running_q <= goback_running_d;
      group_open_q <= group_open_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_remaining_q <= '0;
      goback_end_q <= '0;
      goback_remaining_q <= '0;
    end else begin
      sel_remaining_q <= sel_remaining_d;
      goback_end_q <= goback_end_d;
      goback_remaining_q <= goback_remaining_d;
    end
  end

  // Store the NAK records and the timeout group through clock gates, which also open during reset
  // so that the records take their reset values without a reset edge
  logic sel_take;
  logic goback_take;
  logic goback_start_take;
  logic group_take;
  logic sel_clk;
  logic goback_clk;
  logic goback_start_clk;
  logic group_clk;

  assign sel_take = ack_here && track_ack.nak == NAK_SELECTIVE;
  assign goback_take = ack_here && track_ack.nak == NAK_GOBACK;
  assign goback_start_take = goback_take && !goback_open_q;
  assign group_take = flit_here && flit_payload && flit_replay && !sel_hit && !goback_hit;

  blm_clock_gate u_sel_gate (
      .clk    (clk),
      .en     (sel_take || !rst_n),
      .test_en(1'b0),
      .gclk   (sel_clk)
  );

  blm_clock_gate u_goback_gate (
      .clk    (clk),
      .en     (goback_take || !rst_n),
      .test_en(1'b0),
      .gclk   (goback_clk)
  );

  blm_clock_gate u_goback_start_gate (
      .clk    (clk),
      .en     (goback_start_take || !rst_n),
      .test_en(1'b0),
      .gclk   (goback_start_clk)
  );

  blm_clock_gate u_group_gate (
      .clk    (clk),
      .en     (group_take || !rst_n),
      .test_en(1'b0),
      .gclk   (group_clk)
  );

  always_ff @(posedge sel_clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_seq_q <= '0;
      sel_ts_q  <= '0;
    end else begin
      sel_seq_q <= nak_seq;
      sel_ts_q  <= track_ack.ts;
    end
  end

  always_ff @(posedge goback_clk or negedge rst_n) begin
    if (!rst_n) begin
      goback_latest_q <= '0;
    end else begin
      goback_latest_q <= nak_seq;
    end
  end

  always_ff @(posedge goback_start_clk or negedge rst_n) begin
    if (!rst_n) begin
      goback_start_q    <= '0;
      goback_start_ts_q <= '0;
    end else begin
      goback_start_q    <= nak_seq;
      goback_start_ts_q <= track_ack.ts;
    end
  end

  always_ff @(posedge group_clk or negedge rst_n) begin
    if (!rst_n) begin
      group_first_q <= '0;
      group_last_q  <= '0;
      group_ts_q    <= '0;
    end else begin
      group_first_q <= pair_seq;
      group_last_q  <= flit_seq;
      group_ts_q    <= pair_ts;
    end
  end

  // Follow the last flit sent for the first time, the end of a go-back train
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_new_q <= '0;
      last_new_valid_q <= 1'b0;
      last_payload_q <= '0;
      last_payload_valid_q <= 1'b0;
    end else if (flush) begin
      last_new_q <= '0;
      last_new_valid_q <= 1'b0;
      last_payload_q <= '0;
      last_payload_valid_q <= 1'b0;
    end else if (flit_here && flit_payload) begin
      last_payload_q <= flit_seq;
      last_payload_valid_q <= 1'b1;
      if (!flit_replay) begin
        last_new_q <= flit_seq;
        last_new_valid_q <= 1'b1;
      end
    end
  end

  // Watch the tracker's state of this direction
  assign state_lost = known_q && !track_match_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= 1'b0;
    end else if (flush) begin
      known_q <= 1'b0;
    end else begin
      known_q <= track_match_known;
    end
  end

  // Count this direction's flits while the other direction shows no good flit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unseen_flits_q <= '0;
    end else if (flush) begin
      unseen_flits_q <= '0;
    end else if (ack_here) begin
      unseen_flits_q <= '0;
    end else if (flit_outage) begin
      unseen_flits_q <= '0;
    end else if (flit_here) begin
      unseen_flits_q <= unseen_flits_q + 1'b1;
    end
  end

  // Write every good payload flit back. Losing the tracker's state clears the entries, because a
  // full sequence space may pass unseen before the state is placed again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q   <= '0;
      write_pending_q <= 1'b0;
      write_known_q   <= 1'b0;
    end else if (flush) begin
      entry_valid_q   <= '0;
      write_pending_q <= 1'b0;
      write_known_q   <= 1'b0;
    end else begin
      if (ram_write) begin
        write_pending_q <= 1'b0;
      end
      if (state_lost) begin
        entry_valid_q <= '0;
      end
      if (flit_here && flit_payload) begin
        entry_valid_q[flit_index] <= 1'b1;
        write_pending_q <= 1'b1;
        write_known_q <= 1'b1;
      end
    end
  end

  logic write_clk;

  blm_clock_gate u_write_gate (
      .clk    (clk),
      .en     (flit_here && flit_payload),
      .test_en(1'b0),
      .gclk   (write_clk)
  );

  always_ff @(posedge write_clk) begin
    write_index_q <= flit_index;
    write_entry_q <= '{upper: flit_seq[SeqW-1:IndexW], signature: track_flit.signature};
  end

  // Flit record, replay record and flit event, zero between pulses because the top ORs both
  // directions. The wide fields are kept as their complement, so that the outputs take the flops'
  // inverted outputs with no inverter per bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      rec_class_q <= REC_NEW;
      rec_replay_class_q <= REPLAY_SELECTIVE;
      rec_status_q <= FLIT_CLEAN;
      rec_signature_q <= '0;
      rec_hdr_n_q <= '1;
      rec_ts_n_q <= '1;
      replay_valid_q <= 1'b0;
      replay_content_ok_q <= 1'b0;
      replay_nak_seq_n_q <= '1;
      replay_pair_ts_n_q <= '1;
      event_valid_q <= 1'b0;
    end else if (flush || !flit_here) begin
      rec_valid_q <= 1'b0;
      rec_class_q <= REC_NEW;
      rec_replay_class_q <= REPLAY_SELECTIVE;
      rec_status_q <= FLIT_CLEAN;
      rec_signature_q <= '0;
      rec_hdr_n_q <= '1;
      rec_ts_n_q <= '1;
      replay_valid_q <= 1'b0;
      replay_content_ok_q <= 1'b0;
      replay_nak_seq_n_q <= '1;
      replay_pair_ts_n_q <= '1;
      event_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= 1'b1;
      rec_class_q <= rec_class;
      rec_replay_class_q <= flit_replay ? pair_class : REPLAY_NONE;
      rec_status_q <= track_flit.status;
      rec_signature_q <= track_flit.signature;
      rec_hdr_n_q <= ~track_flit.hdr;
      rec_ts_n_q <= ~track_flit.ts;
      replay_valid_q <= flit_replay;
      replay_content_ok_q <= flit_replay && flit_content_ok;
      replay_nak_seq_n_q <= flit_replay ? ~pair_seq : '1;
      replay_pair_ts_n_q <= flit_replay ? ~pair_ts : '1;
      event_valid_q <= cfg_check.seq_en && (flit_mismatch || flit_unsent);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_code_q <= EV_NONE;
    end else if (flit_here) begin
      event_code_q <= flit_mismatch ? EV_REPLAY_MISMATCH : EV_REPLAY_UNSENT;
    end
  end

  // Timer event, shown in the cycle the timeout is reached. A go-back expiry that waited behind
  // the selective one takes the time of the cycle before, which is the selective report's ts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      goback_held_q <= 1'b0;
      timer_valid_q <= 1'b0;
      timer_late_q  <= 1'b0;
      timer_seq_q   <= '0;
    end else if (flush) begin
      goback_held_q <= 1'b0;
      timer_valid_q <= 1'b0;
      timer_late_q  <= 1'b0;
    end else begin
      goback_held_q <= goback_held;
      timer_valid_q <= (sel_expires || goback_expires) && cfg_check.seq_en;
      timer_late_q  <= goback_expires && goback_held_q;
      if (sel_expires) begin
        timer_seq_q <= sel_seq_q;
      end else if (goback_expires) begin
        timer_seq_q <= goback_latest_q;
      end
    end
  end

  // Collect the increments, carrying the second of two retirements in one cycle
  always_comb begin
    stat_d = '0;
    if (flit_here) begin
      stat_d.selective = flit_replay && pair_class == REPLAY_SELECTIVE;
      stat_d.goback = flit_replay && pair_class == REPLAY_GOBACK;
      stat_d.timeout = flit_replay && pair_class == REPLAY_TIMEOUT;
      stat_d.mismatch = flit_mismatch;
      stat_d.unsent = flit_unsent;
    end
    stat_d.nak_no_replay = sel_expires || goback_expires;
    stat_d.nak_unseen = (unseen_retired != '0) || unseen_carry_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_q <= '0;
      unseen_carry_q <= 1'b0;
    end else if (flush) begin
      stat_q <= '0;
      unseen_carry_q <= 1'b0;
    end else begin
      stat_q <= stat_d;
      unseen_carry_q <= (unseen_retired == 2'b11) || (unseen_carry_q && unseen_retired != '0);
    end
  end

  // Drive the records
  assign rec_hdr_q = ~rec_hdr_n_q;
  assign rec_ts_q = ~rec_ts_n_q;
  assign replay_nak_seq_q = ~replay_nak_seq_n_q;
  assign replay_pair_ts_q = ~replay_pair_ts_n_q;

  assign match_rec = '{
          valid: rec_valid_q,
          dir: Dir & rec_valid_q,
          rec_class: rec_class_q,
          replay_class: rec_replay_class_q,
          status: rec_status_q,
          signature: rec_signature_q,
          hdr: rec_hdr_q,
          ts: rec_ts_q
      };

  assign match_host_replay = '{
          valid: replay_valid_q,
          dir: Dir & replay_valid_q,
          seq: replay_valid_q ? rec_hdr_q.seq[SeqW-1:0] : '0,
          replay_class: replay_valid_q ? rec_replay_class_q : REPLAY_SELECTIVE,
          content_ok: replay_content_ok_q,
          nak_seq: replay_nak_seq_q,
          pair_ts: replay_pair_ts_q
      };

  assign match_event = '{
          valid: event_valid_q,
          code: event_code_q,
          dir: Dir,
          seq: rec_hdr_q.seq[SeqW-1:0],
          count: 8'd1,
          ts: rec_ts_q
      };

  assign match_timer_event = '{
          valid: timer_valid_q,
          code: EV_NAK_NO_REPLAY,
          dir: Dir,
          seq: timer_seq_q,
          count: 8'd1,
          ts: timer_late_q ? now_before : now
      };

  assign match_regs_stat = stat_q;

  // The seed flag, the checker's enables and the upper bits of wide fields are not used here
  logic unused_inputs;
  assign unused_inputs = ^{track_flit.seed, cfg_check.cpl_tick, cfg_check.credit_en,
                           cfg_check.tag_en, crc_down_beat.data[BeatW-1:HdrW], beat_hdr,
                           track_flit.hdr.seq, track_ack.ts[TsW-1:TimerW], now[TsW-1:TimerW]};

endmodule
