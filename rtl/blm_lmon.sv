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

  // Event sources in merger order
  localparam int unsigned EventSources = 6;
  localparam int unsigned SrcAlign = 0;
  localparam int unsigned SrcCrc = 2;
  localparam int unsigned SrcTrack = 3;
  localparam int unsigned SrcRebuild = 4;
  localparam logic [EventSources-1:0] TimeoutSources = '0;

  logic                              rst_sync_n;
  ts_t                               now_q;
  cfg_link_t                         regs_all_cfg;
  logic                              regs_all_flush;
  logic                              check_rebuild_pause;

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

  stream_t        [      NumDir-1:0] rebuild_host_stream;
  rebuild_stat_t  [      NumDir-1:0] rebuild_regs_stat;
  event_t         [      NumDir-1:0] rebuild_event;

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
      .clk  (clk),
      .rst_n(rst_sync_n),
      .count(now_q)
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
        .now              (now_q),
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
      .now                  (now_q),
      .crc_down_verdict     (crc_down_verdict),
      .align_track_status   (align_regs_status),
      .track_flit           (track_flit),
      .track_ack            (track_ack),
      .track_regs_stat      (track_regs_stat),
      .track_event          (track_event),
      .track_rebuild_known  (track_rebuild_known),
      .track_rebuild_highest(track_rebuild_highest)
  );

  // Tie off the release pause until the protocol checker exists
  assign check_rebuild_pause = 1'b0;

  // Rebuild each direction's stream
  for (genvar d = 0; d < NumDir; d++) begin : g_rebuild
    blm_stream_rebuild #(
        .Dir(dir_t'(d))
    ) u_stream_rebuild (
        .clk                  (clk),
        .rst_n                (rst_sync_n),
        .flush                (regs_all_flush),
        .cfg                  (regs_all_cfg),
        .now                  (now_q),
        .crc_down_beat        (crc_down_beat),
        .track_flit           (track_flit),
        .track_ack            (track_ack),
        .track_rebuild_known  (track_rebuild_known),
        .track_rebuild_highest(track_rebuild_highest),
        .check_rebuild_pause  (check_rebuild_pause),
        .rebuild_host_stream  (rebuild_host_stream[d]),
        .rebuild_regs_stat    (rebuild_regs_stat[d]),
        .rebuild_event        (rebuild_event[d])
    );
  end

  assign lmon_host_stream = rebuild_host_stream;

  // Merge the unit events
  for (genvar d = 0; d < NumDir; d++) begin : g_event_dir
    assign unit_merge_event[SrcAlign+d]   = align_event[d];
    assign unit_merge_event[SrcRebuild+d] = rebuild_event[d];
  end
  assign unit_merge_event[SrcCrc]   = crc_event;
  assign unit_merge_event[SrcTrack] = track_event;

  blm_event_merge #(
      .Sources      (EventSources),
      .TimeoutSource(TimeoutSources)
  ) u_event_merge (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .flush           (regs_all_flush),
      .unit_merge_event(unit_merge_event),
      .merge_host_event(merge_host_event),
      .merge_regs_lost (merge_regs_lost)
  );

  assign lmon_host_event = merge_host_event;

  // Connect the register file
  blm_apb_regs #(
      .Sources(EventSources)
  ) u_apb_regs (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .now              (now_q),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .regs_all_cfg     (regs_all_cfg),
      .regs_all_flush   (regs_all_flush),
      .regs_host_irq    (lmon_host_irq),
      .align_regs_status(align_regs_status),
      .align_regs_stat  (align_regs_stat),
      .crc_regs_stat    (crc_regs_stat),
      .track_regs_stat  (track_regs_stat),
      .rebuild_regs_stat(rebuild_regs_stat),
      .merge_regs_event (merge_host_event),
      .merge_regs_lost  (merge_regs_lost)
  );

  // Hold the replay records and the trigger idle until their units exist
  assign lmon_host_replay  = '0;
  assign lmon_host_trigger = 1'b0;

endmodule
