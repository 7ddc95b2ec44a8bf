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
    input logic              rst_local_n,
    input logic              flush,
    input stream_t           rebuild_frame_stream,
    input ts_t               rebuild_frame_bound,
    input logic              check_frame_take,
    input logic              frame_rebuild_ready,
    input frame_beat_t       frame_check_beat,
    input logic              frame_check_evict,
    input order_t            frame_check_bound,
    input logic        [2:0] held_q,
    input logic              show_new,
    input frame_stat_t       frame_regs_stat,
    input event_t            frame_event,
    input logic        [6:0] remain_q,
    input logic              mismatch,
    input logic              item_first
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_local_n);

  logic      between_q;
  beat_idx_t next_idx_q;
  logic      beat_in;
  logic      marker_in;
  logic      flush_q;
  logic      live_q;
  logic      quiet;
  order_t    bound_max_q;
  logic      bound_seen_q;
  logic      bound_rises;

  assign beat_in   = rebuild_frame_stream.valid && rebuild_frame_stream.kind == STREAM_FLIT;
  assign marker_in = rebuild_frame_stream.valid && rebuild_frame_stream.kind == STREAM_GAP;

  // Follow the beat order the rebuilder promises
  always_ff @(posedge clk or negedge rst_local_n) begin
    if (!rst_local_n) begin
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

  // Trust the rebuilder's bound for what it shows in the same cycle
  a_stream_bound :
  assert property (rebuild_frame_stream.valid && !flush |-> $signed(
      rebuild_frame_stream.ot[OrderW-1:0] - rebuild_frame_bound[OrderW-1:0]
  ) >= 0);

  // An item that finds the framer empty, or its output leaving, is shown in the next cycle
  always_ff @(posedge clk or negedge rst_local_n) begin
    if (!rst_local_n) begin
      flush_q <= 1'b0;
      live_q  <= 1'b0;
    end else begin
      flush_q <= flush;
      live_q  <= 1'b1;
    end
  end

  assign quiet = !flush && !flush_q && live_q;

  a_one_cycle :
  assert property (quiet && $past(
      rebuild_frame_stream.valid && (held_q == '0 || (held_q == 3'd1 && check_frame_take))
  ) |-> frame_check_beat.valid && show_new && frame_check_beat.seq == $past(
      rebuild_frame_stream.seq
  ) && frame_check_beat.ts == $past(
      rebuild_frame_stream.ts
  ) && frame_check_beat.ot == $past(
      rebuild_frame_stream.ot[OrderW-1:0]
  ) && frame_check_beat.flit_end == $past(
      beat_in && rebuild_frame_stream.idx == 2'(BeatsPerFlit - 1)
  ));
  a_gap_marker :
  assert property (quiet && $past(marker_in && held_q == '0) |-> frame_check_beat.gap);

  // Hold the output until it is taken or evicted
  a_held :
  assert property (frame_check_beat.valid && !check_frame_take && !frame_check_evict ##1 !flush |->
                   frame_check_beat === $past(
      frame_check_beat
  ) && !show_new);

  // Never hold more than the three places
  a_places :
  assert property (held_q <= 3'd3);

  // Evict only a full framer, and only when the stream brings another item
  a_evict_full :
  assert property (frame_check_evict |-> frame_check_beat.valid && held_q == 3'd3 &&
                   rebuild_frame_stream.valid);

  // Evict only behind an item that came without the ready, in this cycle or the one before
  a_evict_unready :
  assert property (frame_check_evict |-> !$past(
      frame_rebuild_ready
  ) || !$past(
      frame_rebuild_ready, 2
  ));

  // Track the highest bound shown since reset or the last flush, in modular order
  assign bound_rises = !bound_seen_q || $signed(frame_check_bound - bound_max_q) > 0;

  always_ff @(posedge clk or negedge rst_local_n) begin
    if (!rst_local_n) begin
      bound_max_q  <= '0;
      bound_seen_q <= 1'b0;
    end else if (flush) begin
      bound_max_q  <= '0;
      bound_seen_q <= 1'b0;
    end else if (bound_rises) begin
      bound_max_q  <= frame_check_bound;
      bound_seen_q <= 1'b1;
    end
  end

  // Every item that reaches the output lies at or above every bound shown before it
  a_bound_holds :
  assert property (show_new && bound_seen_q |-> $signed(frame_check_beat.ot - bound_max_q) >= 0);

  // The bound is the rebuilder's own while nothing waits behind the output
  a_bound_empty :
  assert property (held_q <= 3'd1 |-> frame_check_bound == rebuild_frame_bound[OrderW-1:0]);

  // Headers leave only with a framed beat
  a_headers_framed :
  assert property (frame_check_beat.hdr_valid != '0 |-> frame_check_beat.valid &&
                   !frame_check_beat.gap);

  // A framing error is shown with its flit's last beat when that is first presented
  a_event_flit_end :
  assert property (frame_event.valid |-> frame_check_beat.flit_end && show_new &&
                   frame_event.code == EV_FRAMING_ERROR && frame_event.dir == Dir &&
                   frame_event.seq == frame_check_beat.seq &&
                   frame_event.ts == frame_check_beat.ts && frame_event.count == 8'd1);

  // Counts follow what was first shown a cycle earlier
  a_stat_headers :
  assert property ($past(
      rst_local_n
  ) |-> frame_regs_stat.headers == 5'($past(
      show_new
  ) ? $countones(
      $past(frame_check_beat.hdr_valid)
  ) : 0));
  a_stat_error :
  assert property ($past(
      rst_local_n
  ) |-> frame_regs_stat.framing_error == $past(
      frame_event.valid
  ));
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
  c_three_held :
  cover property (held_q == 3'd3);
  c_bound_behind :
  cover property (held_q >= 3'd2 && frame_check_bound != rebuild_frame_bound[OrderW-1:0]);
  c_back_to_back :
  cover property (beat_in && rebuild_frame_stream.idx == '0 && $past(
      beat_in && rebuild_frame_stream.idx == 2'(BeatsPerFlit - 1)
  ));

endmodule

bind blm_txn_frame blm_txn_frame_assert #(.Dir(Dir)) u_txn_frame_assert (.*);
