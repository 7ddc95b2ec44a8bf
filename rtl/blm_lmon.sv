// Basinet-LMON link monitor

module blm_lmon
  import blm_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic    [NumDir-1:0]           pcs_lmon_valid,
    input  logic    [NumDir-1:0]           pcs_lmon_os,
    input  logic    [NumDir-1:0]           pcs_lmon_sod,
    input  logic    [NumDir-1:0][PcsW-1:0] pcs_lmon_data,
    input  logic    [NumDir-1:0][     1:0] pcs_lmon_width,
    input  logic    [NumDir-1:0]           pcs_lmon_reverse,
    input  logic    [NumDir-1:0][     1:0] pcs_lmon_rate,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic    [      11:0]           paddr,
    input  logic    [      31:0]           pwdata,
    input  logic    [       3:0]           pstrb,
    input  logic    [       2:0]           pprot,
    output logic    [      31:0]           prdata,
    output logic                           pready,
    output logic                           pslverr,
    output logic                           lmon_host_irq,
    output stream_t [NumDir-1:0]           lmon_host_stream,
    output event_t                         lmon_host_event,
    output replay_t                        lmon_host_replay,
    output logic                           lmon_host_trigger
);

  // Event sources in merger order, timers last
  localparam int unsigned EventSources = 16;
  localparam int unsigned SrcAlign = 0;
  localparam int unsigned SrcCrc = 2;
  localparam int unsigned SrcTrack = 3;
  localparam int unsigned SrcRebuild = 4;
  localparam int unsigned SrcMatch = 6;
  localparam int unsigned SrcFrame = 8;
  localparam int unsigned SrcCheck = 10;
  localparam int unsigned SrcTrigger = 12;
  localparam int unsigned SrcMatchTimer = 13;
  localparam int unsigned SrcCheckTimer = 15;
  localparam logic [EventSources-1:0] TimeoutSources = 16'hE000;

  // Queues with merge logic. The CRC checker, tracker, matchers and framers need none, because
  // they present at most one event per flit. The trigger presents one EV_TRIGGER each time it
  // fires, so ARM writes less than four cycles apart can repeat it within one flit time. Its
  // queue has no merge logic either, and a repeat takes its own entry or is lost.
  localparam logic [EventSources-1:0] MergeSources = 16'hEC33;

  logic                              rst_sync_n;
  ts_t                               now_q;
  ts_t                               now_before_q;
  cfg_link_t                         regs_all_cfg;
  cfg_check_t                        regs_all_cfg_check;
  logic                              regs_all_flush;

  pcs_beat_t      [      NumDir-1:0] pcs_align_beat;
  mode_t          [      NumDir-1:0] pcs_align_mode;
  align_verdict_t [      NumDir-1:0] crc_align_verdict;
  logic           [      NumDir-1:0] align_fec_ready;
  beat_data_t     [      NumDir-1:0] align_fec_data;
  ts_t            [      NumDir-1:0] align_fec_ts;
  logic           [      NumDir-1:0] fec_align_pop;
  align_status_t  [      NumDir-1:0] align_regs_status;
  align_stat_t    [      NumDir-1:0] align_regs_stat;
  event_t         [      NumDir-1:0] align_event;

  beat_t                             fec_crc_beat;
  fec_info_t                         fec_crc_info;
  beat_t                             crc_down_beat;
  verdict_t                          crc_down_verdict;
  crc_stat_t      [      NumDir-1:0] crc_regs_stat;
  event_t                            crc_event;

  track_flit_t                       track_flit;
  ack_t                              track_ack;
  track_stat_t    [      NumDir-1:0] track_regs_stat;
  event_t                            track_event;
  logic           [      NumDir-1:0] track_rebuild_known;
  seq_t           [      NumDir-1:0] track_rebuild_highest;
  logic           [      NumDir-1:0] track_rebuild_place;
  logic           [      NumDir-1:0] track_rebuild_far;
  logic           [             1:0] track_rebuild_extra;

  replay_t        [      NumDir-1:0] match_host_replay;
  flit_rec_t      [      NumDir-1:0] match_rec;
  match_stat_t    [      NumDir-1:0] match_regs_stat;
  event_t         [      NumDir-1:0] match_event;
  event_t         [      NumDir-1:0] match_timer_event;

  stream_t        [      NumDir-1:0] rebuild_host_stream;
  rebuild_stat_t  [      NumDir-1:0] rebuild_regs_stat;
  event_t         [      NumDir-1:0] rebuild_event;
  ts_t            [      NumDir-1:0] rebuild_frame_bound;
  order_t         [      NumDir-1:0] frame_check_bound;

  frame_beat_t    [      NumDir-1:0] frame_check_beat;
  logic           [      NumDir-1:0] frame_check_evict;
  logic           [      NumDir-1:0] frame_rebuild_ready;
  frame_stat_t    [      NumDir-1:0] frame_regs_stat;
  event_t         [      NumDir-1:0] frame_event;

  logic           [      NumDir-1:0] check_frame_take;
  txn_slots_t     [      NumDir-1:0] check_trig_txn;
  check_stat_t    [      NumDir-1:0] check_regs_stat;
  event_t         [      NumDir-1:0] check_event;
  event_t                            check_timer_event;

  reg_req_t                          regs_trig_req;
  reg_rsp_t                          trig_regs_rsp;
  logic                              trig_host_trigger;
  event_t                            trig_event;
  filter_cfg_t                       trig_cap_filter;

  reg_req_t                          regs_cap_req;
  reg_rsp_t                          cap_regs_rsp;
  logic                              cap_regs_stopped;

  event_t         [EventSources-1:0] unit_merge_event;
  event_t                            merge_host_event;
  logic           [EventSources-1:0] merge_regs_lost;

  // Synchronize the reset release
  blm_sync #(
      .STAGES(2)
  ) u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Count the timestamp, which a flush leaves running
  blm_timestamp u_timestamp (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .count       (now_q),
      .count_before(now_before_q)
  );

  // Align each direction
  for (genvar d = 0; d < NumDir; d++) begin : g_dir
    assign pcs_align_beat[d] = '{
            valid: pcs_lmon_valid[d],
            os: pcs_lmon_os[d],
            sod: pcs_lmon_sod[d],
            data: pcs_lmon_data[d]
        };
    assign pcs_align_mode[d] = '{
            width: width_e'(pcs_lmon_width[d]),
            reverse: pcs_lmon_reverse[d],
            rate: rate_e'(pcs_lmon_rate[d])
        };

    blm_lane_align #(
        .Dir(dir_t'(d))
    ) u_lane_align (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .flush            (regs_all_flush),
        .cfg              (regs_all_cfg),
        .now_before       (now_before_q),
        .pcs_align_beat   (pcs_align_beat[d]),
        .pcs_align_mode   (pcs_align_mode[d]),
        .crc_align_verdict(crc_align_verdict[d]),
        .align_fec_ready  (align_fec_ready[d]),
        .align_fec_data   (align_fec_data[d]),
        .align_fec_ts     (align_fec_ts[d]),
        .fec_align_pop    (fec_align_pop[d]),
        .align_regs_status(align_regs_status[d]),
        .align_regs_stat  (align_regs_stat[d]),
        .align_event      (align_event[d])
    );
  end

  // Decode and check the shared flit stream
  blm_fec_dec u_fec_dec (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .flush          (regs_all_flush),
      .align_fec_ready(align_fec_ready),
      .align_fec_data (align_fec_data),
      .align_fec_ts   (align_fec_ts),
      .fec_align_pop  (fec_align_pop),
      .fec_crc_beat   (fec_crc_beat),
      .fec_crc_info   (fec_crc_info)
  );

  blm_crc_chk u_crc_chk (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .flush            (regs_all_flush),
      .fec_crc_beat     (fec_crc_beat),
      .fec_crc_info     (fec_crc_info),
      .crc_down_beat    (crc_down_beat),
      .crc_down_verdict (crc_down_verdict),
      .crc_align_verdict(crc_align_verdict),
      .crc_regs_stat    (crc_regs_stat),
      .crc_event        (crc_event)
  );

  // Track sequence numbers
  blm_link_track u_link_track (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .flush                (regs_all_flush),
      .cfg                  (regs_all_cfg),
      .cfg_check            (regs_all_cfg_check),
      .now                  (now_q),
      .crc_down_verdict     (crc_down_verdict),
      .align_track_status   (align_regs_status),
      .pcs_track_data       (pcs_lmon_valid & ~pcs_lmon_os),
      .track_flit           (track_flit),
      .track_ack            (track_ack),
      .track_regs_stat      (track_regs_stat),
      .track_event          (track_event),
      .track_rebuild_known  (track_rebuild_known),
      .track_rebuild_highest(track_rebuild_highest),
      .track_rebuild_place  (track_rebuild_place),
      .track_rebuild_far    (track_rebuild_far),
      .track_rebuild_extra  (track_rebuild_extra)
  );

  // Match replays and rebuild each direction's stream
  for (genvar d = 0; d < NumDir; d++) begin : g_rebuild
    blm_replay_match #(
        .Dir(dir_t'(d))
    ) u_replay_match (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .flush            (regs_all_flush),
        .cfg_check        (regs_all_cfg_check),
        .now              (now_q),
        .now_before       (now_before_q),
        .crc_down_beat    (crc_down_beat),
        .track_flit       (track_flit),
        .track_ack        (track_ack),
        .track_match_known(track_rebuild_known[d]),
        .match_host_replay(match_host_replay[d]),
        .match_rec        (match_rec[d]),
        .match_regs_stat  (match_regs_stat[d]),
        .match_event      (match_event[d]),
        .match_timer_event(match_timer_event[d])
    );

    blm_stream_rebuild #(
        .Dir(dir_t'(d))
    ) u_stream_rebuild (
        .clk                  (clk),
        .rst_n                (rst_sync_n),
        .flush                (regs_all_flush),
        .cfg                  (regs_all_cfg),
        .now                  (now_q),
        .now_before           (now_before_q),
        .crc_down_beat        (crc_down_beat),
        .track_flit           (track_flit),
        .track_ack            (track_ack),
        .track_rebuild_known  (track_rebuild_known),
        .track_rebuild_highest(track_rebuild_highest),
        .track_rebuild_place  (track_rebuild_place),
        .track_rebuild_far    (track_rebuild_far),
        .track_rebuild_extra  (track_rebuild_extra),
        .frame_rebuild_ready  (frame_rebuild_ready[d]),
        .rebuild_host_stream  (rebuild_host_stream[d]),
        .rebuild_regs_stat    (rebuild_regs_stat[d]),
        .rebuild_event        (rebuild_event[d]),
        .rebuild_frame_bound  (rebuild_frame_bound[d])
    );

    blm_txn_frame #(
        .Dir(dir_t'(d))
    ) u_txn_frame (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .flush               (regs_all_flush),
        .rebuild_frame_stream(rebuild_host_stream[d]),
        .rebuild_frame_bound (rebuild_frame_bound[d]),
        .check_frame_take    (check_frame_take[d]),
        .frame_rebuild_ready (frame_rebuild_ready[d]),
        .frame_check_beat    (frame_check_beat[d]),
        .frame_check_evict   (frame_check_evict[d]),
        .frame_check_bound   (frame_check_bound[d]),
        .frame_regs_stat     (frame_regs_stat[d]),
        .frame_event         (frame_event[d])
    );
  end

  assign lmon_host_stream = rebuild_host_stream;

  // Merge the replay records, which the shared pipeline never presents for both directions at once
  always_comb begin
    lmon_host_replay = '0;
    for (int d = 0; d < NumDir; d++) begin
      if (match_host_replay[d].valid) begin
        lmon_host_replay = match_host_replay[d];
      end
    end
  end

  // Check the transactions of both directions
  blm_proto_check u_proto_check (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .flush              (regs_all_flush),
      .cfg_check          (regs_all_cfg_check),
      .now                (now_q),
      .frame_check_beat   (frame_check_beat),
      .frame_check_evict  (frame_check_evict),
      .frame_check_bound  (frame_check_bound),
      .check_frame_take   (check_frame_take),
      .check_trig_txn     (check_trig_txn),
      .check_regs_stat    (check_regs_stat),
      .check_event        (check_event),
      .check_timer_event  (check_timer_event)
  );

  // Trigger on records, transactions and events
  blm_trigger u_trigger (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .flush            (regs_all_flush),
      .now              (now_q),
      .regs_trig_req    (regs_trig_req),
      .trig_regs_rsp    (trig_regs_rsp),
      .match_rec        (match_rec),
      .check_trig_txn   (check_trig_txn),
      .merge_trig_event (merge_host_event),
      .trig_host_trigger(trig_host_trigger),
      .trig_event       (trig_event),
      .trig_cap_filter  (trig_cap_filter)
  );

  assign lmon_host_trigger = trig_host_trigger;

  // Capture the observed flits
  blm_capture u_capture (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .flush           (regs_all_flush),
      .now             (now_q),
      .regs_cap_req    (regs_cap_req),
      .cap_regs_rsp    (cap_regs_rsp),
      .crc_down_beat   (crc_down_beat),
      .match_rec       (match_rec),
      .trig_cap_fire   (trig_host_trigger),
      .trig_cap_filter (trig_cap_filter),
      .cap_regs_stopped(cap_regs_stopped)
  );

  // Merge the unit events
  for (genvar d = 0; d < NumDir; d++) begin : g_event_dir
    assign unit_merge_event[SrcAlign+d]      = align_event[d];
    assign unit_merge_event[SrcRebuild+d]    = rebuild_event[d];
    assign unit_merge_event[SrcMatch+d]      = match_event[d];
    assign unit_merge_event[SrcFrame+d]      = frame_event[d];
    assign unit_merge_event[SrcCheck+d]      = check_event[d];
    assign unit_merge_event[SrcMatchTimer+d] = match_timer_event[d];
  end
  assign unit_merge_event[SrcCrc]        = crc_event;
  assign unit_merge_event[SrcTrack]      = track_event;
  assign unit_merge_event[SrcTrigger]    = trig_event;
  assign unit_merge_event[SrcCheckTimer] = check_timer_event;

  blm_event_merge #(
      .Sources      (EventSources),
      .TimeoutSource(TimeoutSources),
      .SourceMerge  (MergeSources),
      .SourceDepth  ('{1, 1, 1, 2, 2, 2, 2, 2, 1, 1, 4, 4, 1, 1, 1, 4}),
      .SourceCodeMask('{
          6'h03, 6'h03, 6'h03, 6'h0C, 6'h03, 6'h03, 6'h01, 6'h01,
          6'h00, 6'h00, 6'h07, 6'h07, 6'h00, 6'h00, 6'h00, 6'h00
      }),
      .SourceCodeBase('{
          6'h00, 6'h00, 6'h04, 6'h03, 6'h10, 6'h10, 6'h08, 6'h08,
          6'h18, 6'h18, 6'h18, 6'h18, 6'h20, 6'h0A, 6'h0A, 6'h1D
      }),
      .SourceDirFixed(16'h7FF3),
      .SourceDir    (16'h4AA2),
      .SourceShortTs(16'h10FF)
  ) u_event_merge (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .flush           (regs_all_flush),
      .now             (now_q),
      .unit_merge_event(unit_merge_event),
      .merge_host_event(merge_host_event),
      .merge_regs_lost (merge_regs_lost)
  );

  assign lmon_host_event = merge_host_event;

  // Connect the register file
  blm_apb_regs #(
      .Sources(EventSources)
  ) u_apb_regs (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .now               (now_q),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .regs_all_cfg      (regs_all_cfg),
      .regs_all_cfg_check(regs_all_cfg_check),
      .regs_all_flush    (regs_all_flush),
      .regs_host_irq     (lmon_host_irq),
      .regs_trig_req     (regs_trig_req),
      .trig_regs_rsp     (trig_regs_rsp),
      .regs_cap_req      (regs_cap_req),
      .cap_regs_rsp      (cap_regs_rsp),
      .trig_regs_fired   (trig_host_trigger),
      .cap_regs_stopped  (cap_regs_stopped),
      .align_regs_status (align_regs_status),
      .align_regs_stat   (align_regs_stat),
      .crc_regs_stat     (crc_regs_stat),
      .track_regs_stat   (track_regs_stat),
      .rebuild_regs_stat (rebuild_regs_stat),
      .match_regs_stat   (match_regs_stat),
      .frame_regs_stat   (frame_regs_stat),
      .check_regs_stat   (check_regs_stat),
      .merge_regs_event  (merge_host_event),
      .merge_regs_lost   (merge_regs_lost)
  );

endmodule
