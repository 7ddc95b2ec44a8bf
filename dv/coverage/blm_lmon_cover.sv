// Link monitor cover points

// The monitor reads a few fields of wide records
/* verilator lint_off UNUSEDSIGNAL */

module blm_lmon_cover
  import blm_pkg::*;
(
    input logic                     clk,
    input logic                     rst_sync_n,
    input crc_stat_t   [NumDir-1:0] crc_regs_stat,
    input track_flit_t              track_flit,
    input ack_t                     track_ack,
    input replay_t     [NumDir-1:0] match_host_replay,
    input stream_t     [NumDir-1:0] rebuild_host_stream
);

  int unsigned status_hits[NumDir][5];
  int unsigned symbol_hits[4];
  int unsigned class_hits[5];
  int unsigned seed_hits;
  int unsigned nak_hits[3];
  int unsigned gap_hits[4];
  int unsigned wrap_in_goback;
  logic [NumDir-1:0] goback_last_q;

  initial begin
    status_hits = '{default: 0};
    symbol_hits = '{default: 0};
    class_hits = '{default: 0};
    seed_hits = 0;
    nak_hits = '{default: 0};
    gap_hits = '{default: 0};
    wrap_in_goback = 0;
    goback_last_q = '0;
  end

  // Count flit verdicts and corrected symbols
  always @(posedge clk) begin
    if (rst_sync_n) begin
      for (int d = 0; d < NumDir; d++) begin
        logic [4:0] status;
        status = {crc_regs_stat[d].crc_error, crc_regs_stat[d].miscorrected,
                  crc_regs_stat[d].uncorrectable, crc_regs_stat[d].corrected,
                  crc_regs_stat[d].clean};
        for (int s = 0; s < 5; s++) begin
          if (status[s]) status_hits[d][s]++;
        end
        if (status != '0) symbol_hits[crc_regs_stat[d].symbols]++;
      end
    end
  end

  // Count tracker classes and NAK kinds
  always @(posedge clk) begin
    if (rst_sync_n) begin
      if (track_flit.valid && track_flit.seq_class <= SEQ_RSVD) class_hits[track_flit.seq_class]++;
      if (track_flit.valid && track_flit.seed) seed_hits++;
      if (track_ack.valid && track_ack.nak != NAK_RSVD) nak_hits[track_ack.nak]++;
    end
  end

  // Count gap markers and go-back trains across the wrap
  always @(posedge clk) begin
    if (rst_sync_n) begin
      for (int d = 0; d < NumDir; d++) begin
        if (rebuild_host_stream[d].valid && rebuild_host_stream[d].kind == STREAM_GAP &&
            rebuild_host_stream[d].idx == '0) begin
          gap_hits[rebuild_host_stream[d].reason]++;
        end
        if (match_host_replay[d].valid) begin
          if (match_host_replay[d].replay_class == REPLAY_GOBACK) begin
            if (goback_last_q[d] && match_host_replay[d].seq == '0) wrap_in_goback++;
            goback_last_q[d] <= match_host_replay[d].seq == seq_t'(SeqSpace - 1);
          end else begin
            goback_last_q[d] <= 1'b0;
          end
        end
      end
    end else begin
      goback_last_q <= '0;
    end
  end

  // Print the bins
  final begin
    string status_names[5] = '{"clean", "corrected", "uncorrectable", "miscorrected", "crc_error"};
    string class_names[5] = '{"bad", "idle", "new", "repeat", "reserved"};
    string nak_names[3] = '{"none", "selective", "goback"};
    string gap_names[4] = '{"none", "lost", "overflow", "realign"};
    for (int d = 0; d < NumDir; d++) begin
      for (int s = 0; s < 5; s++) begin
        $display("cover flit_status dir%0d_%s %0d", d, status_names[s], status_hits[d][s]);
      end
    end
    for (int n = 0; n < 4; n++) begin
      $display("cover symbols_corrected %0d %0d", n, symbol_hits[n]);
    end
    for (int c = 0; c < 5; c++) begin
      $display("cover tracker_class %s %0d", class_names[c], class_hits[c]);
    end
    $display("cover tracker_class seed %0d", seed_hits);
    for (int k = 0; k < 3; k++) begin
      $display("cover nak_kind %s %0d", nak_names[k], nak_hits[k]);
    end
    for (int g = 1; g < 4; g++) begin
      $display("cover gap_reason %s %0d", gap_names[g], gap_hits[g]);
    end
    $display("cover sequence_wrap inside_goback %0d", wrap_in_goback);
  end

endmodule

bind blm_lmon blm_lmon_cover u_lmon_cover (.*);
