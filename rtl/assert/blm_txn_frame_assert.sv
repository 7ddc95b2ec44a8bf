// Transaction framer checks

// Checkers look at a few fields of wide records and sample the reset in their disable condition
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module blm_txn_frame_assert
  import blm_pkg::*;
#(
    parameter blm_pkg::dir_t Dir = 1'b0
) (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input stream_t           rebuild_frame_stream,
    input logic              check_frame_take,
    input logic              frame_rebuild_ready,
    input frame_beat_t       frame_check_beat,
    input logic              frame_check_evict,
    input logic              skid_any,
    input logic              skid_full,
    input logic              s1_valid_q,
    input logic              s1_free,
    input logic              s2_valid_q,
    input logic              s2_new_q,
    input frame_stat_t       frame_regs_stat,
    input event_t            frame_event,
    input logic        [6:0] remain_q,
    input logic              mismatch,
    input logic              s1_first
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic      between_q;
  beat_idx_t next_idx_q;
  logic      beat_in;
  logic      marker_in;
  logic      flush_q;
  logic      flush_qq;
  logic      live_q;
  logic      live_qq;
  logic      quiet;

  assign beat_in   = rebuild_frame_stream.valid && rebuild_frame_stream.kind == STREAM_FLIT;
  assign marker_in = rebuild_frame_stream.valid && rebuild_frame_stream.kind == STREAM_GAP;

  // Follow the beat order the rebuilder promises
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      between_q  <= 1'b1;
      next_idx_q <= '0;
    end else if (flush) begin
      between_q  <= 1'b1;
      next_idx_q <= '0;
    end else if (beat_in) begin
      between_q  <= rebuild_frame_stream.idx == 2'(BeatsPerFlit - 1);
      next_idx_q <= rebuild_frame_stream.idx + 1'b1;
    end
  end

  a_beat_order :
  assert property (beat_in && !flush |-> rebuild_frame_stream.idx == (between_q ? '0 : next_idx_q));
  a_marker_between :
  assert property (marker_in && !flush |-> between_q);

  // A beat or marker that finds the first stage free and the output leaving is shown two cycles
  // later unless a flush meets it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q  <= 1'b0;
      flush_qq <= 1'b0;
      live_q   <= 1'b0;
      live_qq  <= 1'b0;
    end else begin
      flush_q  <= flush;
      flush_qq <= flush_q;
      live_q   <= 1'b1;
      live_qq  <= live_q;
    end
  end

  assign quiet = !flush && !flush_q && !flush_qq && live_qq;

  a_two_cycles :
  assert property (quiet && $past(
      rebuild_frame_stream.valid && !skid_any && s1_free, 2
  ) && $past(
      !s2_valid_q || check_frame_take
  ) |-> frame_check_beat.valid && s2_new_q && frame_check_beat.seq == $past(
      rebuild_frame_stream.seq, 2
  ) && frame_check_beat.ts == $past(
      rebuild_frame_stream.ts, 2
  ) && frame_check_beat.flit_end == $past(
      beat_in && rebuild_frame_stream.idx == 2'(BeatsPerFlit - 1), 2
  ));
  a_gap_marker :
  assert property (quiet && s2_new_q && $past(
      marker_in && !skid_any && s1_free, 2
  ) |-> frame_check_beat.gap);

  // Hold the output until it is taken or evicted
  a_held :
  assert property (frame_check_beat.valid && !check_frame_take && !frame_check_evict ##1 !flush |->
                   frame_check_beat === $past(frame_check_beat) && !s2_new_q);

  // Evict only a full framer, and only when the stream brings another beat
  a_evict_full :
  assert property (frame_check_evict |-> frame_check_beat.valid && s1_valid_q && skid_full &&
                   rebuild_frame_stream.valid);
  a_skid_behind_stages :
  assert property (skid_any |-> s1_valid_q && s2_valid_q);

  // Evict only behind a beat that came without the ready, in this cycle or the one before
  a_evict_unready :
  assert property (frame_check_evict |-> !$past(frame_rebuild_ready) || !$past(
      frame_rebuild_ready, 2
  ));

  // Headers leave only with a framed beat
  a_headers_framed :
  assert property (frame_check_beat.hdr_valid != '0 |-> frame_check_beat.valid &&
                   !frame_check_beat.gap);

  // A framing error is shown with its flit's last beat when that is first presented
  a_event_flit_end :
  assert property (frame_event.valid |-> frame_check_beat.flit_end && s2_new_q &&
                   frame_event.code == EV_FRAMING_ERROR && frame_event.dir == Dir &&
                   frame_event.seq == frame_check_beat.seq &&
                   frame_event.ts == frame_check_beat.ts && frame_event.count == 8'd1);

  // Counts follow what left a cycle earlier
  a_stat_headers :
  assert property ($past(
      rst_n
  ) |-> frame_regs_stat.headers == 5'($past(
      s2_new_q
  ) ? $countones(
      $past(frame_check_beat.hdr_valid)
  ) : 0));
  a_stat_error :
  assert property ($past(rst_n) |-> frame_regs_stat.framing_error == $past(frame_event.valid));
  a_stat_exclusive :
  assert property (!(frame_regs_stat.headers != '0 && frame_regs_stat.skipped != '0));

  // The carried position never passes the longest transaction
  a_remain_bound :
  assert property (remain_q <= 7'd64);

  c_mismatch :
  cover property (mismatch);
  c_skipped :
  cover property (frame_regs_stat.skipped != '0);
  c_full_beat :
  cover property (frame_check_beat.hdr_valid == '1);
  c_evict :
  cover property (frame_check_evict);
  c_held :
  cover property (frame_check_beat.valid && !check_frame_take);
  c_back_to_back :
  cover property (beat_in && rebuild_frame_stream.idx == '0 && $past(
      beat_in && rebuild_frame_stream.idx == 2'(BeatsPerFlit - 1)
  ));

endmodule

bind blm_txn_frame blm_txn_frame_assert #(.Dir(Dir)) u_txn_frame_assert (.*);
