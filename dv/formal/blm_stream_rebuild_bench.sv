// Stream rebuilder under its upstream stimulus

module blm_stream_rebuild_bench
  import blm_pkg::*;
  import blm_fv_pkg::*;
#(
    parameter dir_t Dir = 1'b0,
    parameter bit RateLimit = 1'b0
) (
    input  logic    clk,
    input  logic    rst_n,
    input  choice_t choose,
    input  watch_t  watch,
    output logic    flush,
    output stream_t rebuild_host_stream
);

  logic                       beat_valid;
  dir_t                       beat_dir;
  beat_idx_t                  beat_idx;
  logic                       beat_good_payload;
  seq_t                       beat_seq;
  beat_t                      crc_down_beat;
  track_flit_t                track_flit;
  track_flit_t                track_flit_timed;
  ts_t                        track_age;
  ack_t                       track_ack;
  ack_t                       track_ack_timed;
  logic          [NumDir-1:0] track_rebuild_known;
  seq_t          [NumDir-1:0] track_rebuild_highest;
  logic          [NumDir-1:0] track_rebuild_place;
  logic          [NumDir-1:0] track_rebuild_far;
  logic          [       1:0] track_rebuild_extra;
  ts_t                        now_q;
  ts_t                        now_before_q;
  rebuild_stat_t              rebuild_regs_stat;
  event_t                     rebuild_event;
  ts_t                        rebuild_frame_bound;

  assign flush = choose.flush;

  blm_stream_rebuild_stim #(
      .RateLimit(RateLimit)
  ) u_stim (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (flush),
      .choose               (choose),
      .beat_valid           (beat_valid),
      .beat_dir             (beat_dir),
      .beat_idx             (beat_idx),
      .beat_good_payload    (beat_good_payload),
      .beat_seq             (beat_seq),
      .track_flit           (track_flit),
      .track_ack            (track_ack),
      .track_rebuild_known  (track_rebuild_known),
      .track_rebuild_highest(track_rebuild_highest),
      .track_rebuild_place  (track_rebuild_place),
      .track_rebuild_far    (track_rebuild_far),
      .track_rebuild_extra  (track_rebuild_extra)
  );

  // Give every good copy of the watched sequence the watched byte
  always_comb begin
    crc_down_beat = '0;
    crc_down_beat.valid = beat_valid;
    crc_down_beat.dir = beat_dir;
    crc_down_beat.idx = beat_idx;
    crc_down_beat.data = choose.data;
    if (watch.valid && beat_dir == Dir && beat_idx == watch.idx && beat_good_payload &&
        beat_seq == watch.seq) begin
      crc_down_beat.data[8*watch.byte_index+:8] = watch.value;
    end
  end

  // Count the timestamp, and keep the count of the cycle before as the top level does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      now_before_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      now_before_q <= now_q;
    end
  end

  // Date each record and its ack 19 cycles back, as the top level's pipeline does. Arrival times
  // must rise in flit order, as they do at the top.
  assign track_age = TsW'(19);

  always_comb begin
    track_flit_timed = track_flit;
    track_flit_timed.ts = (now_q > track_age) ? now_q - track_age : '0;
    track_ack_timed = track_ack;
    track_ack_timed.ts = track_flit_timed.ts;
  end

  blm_stream_rebuild #(
      .Dir(Dir)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (flush),
      .cfg                  ('0),
      .now                  (now_q),
      .now_before           (now_before_q),
      .crc_down_beat        (crc_down_beat),
      .track_flit           (track_flit_timed),
      .track_ack            (track_ack_timed),
      .track_rebuild_known  (track_rebuild_known),
      .track_rebuild_highest(track_rebuild_highest),
      .track_rebuild_place  (track_rebuild_place),
      .track_rebuild_far    (track_rebuild_far),
      .track_rebuild_extra  (track_rebuild_extra),
      .frame_rebuild_ready  (!choose.pause),
      .rebuild_host_stream  (rebuild_host_stream),
      .rebuild_regs_stat    (rebuild_regs_stat),
      .rebuild_event        (rebuild_event),
      .rebuild_frame_bound  (rebuild_frame_bound)
  );

endmodule
