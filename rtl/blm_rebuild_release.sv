// Hold buffer release and stream output

module blm_rebuild_release
  import blm_pkg::*;
#(
    localparam int unsigned SlotGroups = HoldSlots / HoldBanks,
    localparam int unsigned GroupW = (SlotGroups > 1) ? $clog2(SlotGroups) : 1,
    localparam int unsigned SlotW = GroupW + 3,
    localparam int unsigned MapEntries = RebuildTags,
    localparam int unsigned TagW = $clog2(MapEntries),
    localparam int unsigned RunW = SeqW + 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input ts_t now,
    input beat_t crc_down_beat,
    input track_flit_t track_flit,
    input logic rebuild_release_go,
    input logic rebuild_release_port_busy,
    input logic rebuild_release_find_hit,
    input logic [SlotW-1:0] rebuild_release_port_slot,
    input seq_t rebuild_release_expect,
    input logic rebuild_release_seeded,
    input logic rebuild_release_scan_active,
    input logic rebuild_release_realign_pending,
    input logic rebuild_release_seed,
    input logic rebuild_release_realign,
    input logic rebuild_release_scan_step,
    input logic rebuild_release_write,
    input logic [SlotW-1:0] rebuild_release_write_slot,
    input logic rebuild_release_record_here,
    input logic rebuild_release_gap_emit,
    input logic rebuild_release_emit_run,
    input seq_t rebuild_release_run_start,
    input seq_t rebuild_release_run_length,
    input gap_reason_e rebuild_release_run_reason,
    input seq_t rebuild_release_realign_seq,
    input order_t rebuild_release_gap_time,
    input logic rebuild_release_run_open,
    input logic rebuild_release_floor_take,
    input order_t rebuild_release_floor,
    input logic rebuild_release_expect_move,
    input logic rebuild_release_bind,
    output logic [TagW-1:0] release_rebuild_look_tag,
    output logic release_rebuild_look_hit,
    output logic release_rebuild_waiting,
    output logic release_rebuild_active,
    output logic [SlotW-1:0] release_rebuild_slot,
    output logic release_rebuild_orphan,
    output logic release_rebuild_start,
    output logic [SlotW-1:0] release_rebuild_start_slot,
    output seq_t release_rebuild_start_seq,
    output logic release_rebuild_done,
    output logic release_rebuild_advance,
    output logic release_rebuild_grant,
    output ts_t release_rebuild_record_ts,
    output stream_t rebuild_host_stream,
    output order_t release_rebuild_ot
);

  typedef logic [SlotW-1:0] slot_id_t;
  typedef logic [TagW-1:0] tag_t;

  // A gap marker lies one cycle before beat 0 of the flit that decided it
  localparam int unsigned GapLead = 7;

  // A flit counts as ancient when bits 63:30 of now exceed those of its arrival time by two or
  // more as its metadata is loaded, so that it arrived more than 2^30 cycles before
  localparam int unsigned AncientShift = 30;

  tag_t look_tag;
  logic look_hit;
  logic look_valid_q;
  slot_id_t look_slot_q;
  logic look_stale_q;
  logic look_next_q;
  logic look_own_q;
  logic check_q;
  logic release_start_ok;
  logic release_switch;
  logic release_start;
  slot_id_t start_slot;
  logic meta_read;
  slot_id_t meta_slot;
  logic meta_grant;
  logic ahead_read;
  logic beat_read;
  logic beat_grant;
  logic beat_granted;
  logic read_free;
  logic release_done;
  logic release_advance;
  beat_data_t banks_data;
  logic release_active_q;
  slot_id_t release_slot_q;
  beat_idx_t release_idx_q;
  seq_t release_seq_q;
  logic release_corrected_q;
  logic release_orphan_q;
  logic release_meta_q;
  logic next_valid_q;
  slot_id_t next_slot_q;
  ts_t next_ts_q;
  logic next_corrected_q;
  logic next_ancient_q;
  logic switch_q;
  logic ts_load_q;
  logic ts_ahead_q;
  ts_t read_ts;
  flit_status_e read_status;
  ts_t release_ts_q;
  logic release_ancient_q;
  logic read_ancient;
  logic [TsW-1:AncientShift] read_periods;
  order_t beat_ts;
  logic beat_ancient;
  order_t item_time;
  logic [2:0] item_lead;
  order_t item_ahead;
  logic item_kept;
  order_t item_base;
  order_t ot_q;
  logic out_valid_q;
  stream_kind_e out_kind_q;
  beat_idx_t out_idx_q;
  seq_t out_seq_q;
  logic [RunW-1:0] out_count_q;
  gap_reason_e out_reason_q;
  logic gap_shown;
  ts_t stream_ts;
  ts_t record_ts;
  tag_t expect_tag;

  assign expect_tag = rebuild_release_expect[TagW-1:0];

  // Look up the next position to release, E+1 while a flit is being released
  assign look_tag   = (release_active_q && !release_orphan_q) ? expect_tag + 1'b1 : expect_tag;
  assign look_hit   = !rebuild_release_port_busy && rebuild_release_find_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
      look_slot_q  <= '0;
      look_stale_q <= 1'b0;
      look_next_q  <= 1'b0;
      look_own_q   <= 1'b0;
    end else if (flush) begin
      look_valid_q <= 1'b0;
      look_stale_q <= 1'b0;
      look_next_q  <= 1'b0;
      look_own_q   <= 1'b0;
    end else begin
      look_valid_q <= look_hit;
      look_slot_q <= rebuild_release_port_slot;
      look_stale_q <= rebuild_release_port_busy || rebuild_release_scan_step || rebuild_release_seed ||
          rebuild_release_realign;
      look_next_q <= release_active_q && !release_orphan_q && !release_done;
      look_own_q <= !rebuild_release_port_busy && !(release_active_q && !release_orphan_q) &&
          !rebuild_release_expect_move && !rebuild_release_bind;
    end
  end

  // Treat E as possibly bound from every move of E or binding until a lookup of E misses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else if (flush) begin
      check_q <= 1'b0;
    end else if (rebuild_release_expect_move || rebuild_release_bind) begin
      check_q <= 1'b1;
    end else if (look_own_q && !look_valid_q) begin
      check_q <= 1'b0;
    end
  end

  // Start a release whatever the ready, because the first read only fetches the metadata. A flit
  // whose metadata was read during the previous flit follows that flit's beat 3 at once, also when
  // the release makes room, so a drain needs four beat reads a flit and outpaces the arrivals.
  assign release_start_ok = !release_active_q && look_valid_q && !look_stale_q && !look_next_q &&
      rebuild_release_seeded && !rebuild_release_scan_active && !rebuild_release_realign_pending &&
      !rebuild_release_seed && !rebuild_release_realign;
  assign release_switch = release_advance && next_valid_q;
  assign release_start = release_start_ok || release_switch;
  assign start_slot = release_switch ? next_slot_q : look_slot_q;

  // Read the metadata of the flit being started, or of the next one while this one's beats go out
  assign ahead_read = release_active_q && !release_meta_q && !release_orphan_q && !next_valid_q &&
      look_valid_q && !look_stale_q && look_next_q && !rebuild_release_realign &&
      !(release_idx_q == 2'd3 && rebuild_release_go);
  assign meta_read = release_start_ok || (release_active_q && release_meta_q) || ahead_read;
  assign meta_slot = release_active_q ? (release_meta_q ? release_slot_q : look_slot_q) : look_slot_q;

  // Read beats one a cycle while the framer is ready. The read's place and the end of the flit
  // come from flops alone, to keep the start decision off the slot table.
  assign beat_read = release_active_q && !release_meta_q && rebuild_release_go;
  assign beat_grant = beat_read && read_free;
  assign release_done = beat_grant && (release_idx_q == 2'd3);
  assign release_advance = release_done && !release_orphan_q && !rebuild_release_realign;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_active_q <= 1'b0;
      release_meta_q <= 1'b0;
      release_slot_q <= '0;
      release_idx_q <= '0;
      release_seq_q <= '0;
      release_orphan_q <= 1'b0;
    end else if (flush) begin
      release_active_q <= 1'b0;
      release_meta_q   <= 1'b0;
      release_orphan_q <= 1'b0;
    end else if (release_switch) begin
      release_slot_q <= next_slot_q;
      release_idx_q  <= '0;
      release_seq_q  <= rebuild_release_expect + 1'b1;
    end else if (release_start) begin
      release_active_q <= 1'b1;
      release_meta_q <= !meta_grant;
      release_slot_q <= look_slot_q;
      release_idx_q <= '0;
      release_seq_q <= rebuild_release_expect;
      release_orphan_q <= 1'b0;
    end else if (release_active_q) begin
      if (release_meta_q) begin
        release_meta_q <= !meta_grant;
      end else if (beat_grant) begin
        release_idx_q <= release_idx_q + 1'b1;
        release_active_q <= release_idx_q != 2'd3;
      end
      if (rebuild_release_realign) begin
        release_orphan_q <= 1'b1;
      end
    end
  end

  // Keep the next flit's slot until its release starts. A realign or an orphaned end drops it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_slot_q  <= '0;
    end else if (flush || rebuild_release_realign || release_done) begin
      next_valid_q <= 1'b0;
    end else if (ahead_read && meta_grant) begin
      next_valid_q <= 1'b1;
      next_slot_q  <= look_slot_q;
    end
  end

  // Load the arrival time and status a cycle after the metadata grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_load_q  <= 1'b0;
      ts_ahead_q <= 1'b0;
      switch_q   <= 1'b0;
    end else begin
      ts_load_q  <= meta_grant && !flush;
      ts_ahead_q <= ahead_read;
      switch_q   <= release_switch && !flush;
    end
  end

  // Flag an arrival time that lies too far behind now for a 32-bit comparison of order times
  assign read_periods = now[TsW-1:AncientShift] - read_ts[TsW-1:AncientShift];
  assign read_ancient = read_periods > (TsW - AncientShift)'(1);

  // Load the times through clock gates. The flit's time moves over only after the previous flit's
  // beat 3 has been shown with its own.
  logic next_ts_clk;
  logic release_ts_clk;

  blm_clock_gate u_next_ts_gate (
      .clk    (clk),
      .en     (ts_load_q && ts_ahead_q),
      .test_en(1'b0),
      .gclk   (next_ts_clk)
  );

  blm_clock_gate u_release_ts_gate (
      .clk    (clk),
      .en     ((ts_load_q && !ts_ahead_q) || switch_q),
      .test_en(1'b0),
      .gclk   (release_ts_clk)
  );

  always_ff @(posedge next_ts_clk) begin
    next_ts_q <= read_ts;
    next_corrected_q <= read_status == FLIT_CORRECTED;
    next_ancient_q <= read_ancient;
  end

  always_ff @(posedge release_ts_clk) begin
    if (ts_load_q && !ts_ahead_q) begin
      release_ts_q <= read_ts;
      release_corrected_q <= read_status == FLIT_CORRECTED;
      release_ancient_q <= read_ancient;
    end else begin
      release_ts_q <= next_ts_q;
      release_corrected_q <= next_corrected_q;
      release_ancient_q <= next_ancient_q;
    end
  end

  blm_hold_banks u_banks (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .flush                    (flush),
      .rebuild_banks_write      (rebuild_release_write),
      .rebuild_banks_write_slot (rebuild_release_write_slot),
      .rebuild_banks_write_idx  (crc_down_beat.idx),
      .rebuild_banks_write_data (crc_down_beat.data),
      .rebuild_banks_meta       (rebuild_release_record_here),
      .rebuild_banks_meta_ts    (track_flit.ts),
      .rebuild_banks_meta_status(track_flit.status),
      .rebuild_banks_read       (beat_read),
      .rebuild_banks_read_slot  (release_slot_q),
      .rebuild_banks_read_idx   (release_idx_q),
      .rebuild_banks_meta_read  (meta_read),
      .rebuild_banks_meta_slot  (meta_slot),
      .banks_rebuild_free       (read_free),
      .banks_rebuild_grant      (beat_granted),
      .banks_rebuild_meta_grant (meta_grant),
      .banks_rebuild_data       (banks_data),
      .banks_rebuild_read_ts    (read_ts),
      .banks_rebuild_read_status(read_status),
      .banks_rebuild_meta_ts    (record_ts)
  );

  // Take the order time of the beat read this cycle, of a realign marker, or of a run's marker in
  // the cycle after the run's first step: its base time, raised to the order time of the item
  // before it. The candidate is chosen from flops alone, because beats and markers never meet, to
  // keep the late grant off the subtraction.
  always_comb begin
    if (ts_load_q && !ts_ahead_q) begin
      beat_ts = read_ts[OrderW-1:0];
      beat_ancient = read_ancient;
    end else if (switch_q) begin
      beat_ts = next_ts_q[OrderW-1:0];
      beat_ancient = next_ancient_q;
    end else begin
      beat_ts = release_ts_q[OrderW-1:0];
      beat_ancient = release_ancient_q;
    end
  end

  assign item_time = release_active_q ? beat_ts : rebuild_release_gap_time;
  assign item_lead = release_active_q ? 3'(6) - {release_idx_q, 1'b0} : 3'(GapLead);

  // Keep the previous order time unless the item's time passes it by more than the lead. Order
  // times are 32 bits and compared in modular order, which is exact while the two lie less than
  // 2^31 cycles apart: the previous one follows now minus OrderLag while the rebuilder is idle, and
  // an ancient flit always keeps it. The one subtraction then decides, and the base is formed beside
  // it. A kept order time also covers a time below the lead near reset.
  assign item_ahead = item_time - ot_q;
  assign item_kept = item_ahead[OrderW-1] || (item_ahead[OrderW-2:3] == '0 && item_ahead[2:0] <= item_lead) ||
      (release_active_q && beat_ancient);
  assign item_base = item_time - OrderW'(item_lead);

  // Restart from now minus OrderLag at a flush, and follow it while the rebuilder is idle. Every
  // later item's base time is at least that, so the raise is unchanged.
  logic ot_raise;
  logic ot_clk;

  assign ot_raise = (beat_grant || rebuild_release_run_open ||
                     (rebuild_release_gap_emit && !rebuild_release_emit_run)) && !item_kept;

  blm_clock_gate u_ot_gate (
      .clk    (clk),
      .en     (flush || ot_raise || rebuild_release_floor_take || !rst_n),
      .test_en(1'b0),
      .gclk   (ot_clk)
  );

  always_ff @(posedge ot_clk or negedge rst_n) begin
    if (!rst_n) begin
      ot_q <= '0;
    end else if (ot_raise && !flush) begin
      ot_q <= item_base;
    end else begin
      ot_q <= rebuild_release_floor;
    end
  end

  // Register stream control, with the fields of an item loaded through a clock gate
  logic out_clk;

  blm_clock_gate u_out_gate (
      .clk    (clk),
      .en     (((beat_grant || rebuild_release_gap_emit) && !flush) || !rst_n),
      .test_en(1'b0),
      .gclk   (out_clk)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (flush) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= beat_grant || rebuild_release_gap_emit;
    end
  end

  always_ff @(posedge out_clk or negedge rst_n) begin
    if (!rst_n) begin
      out_kind_q <= STREAM_FLIT;
      out_idx_q <= '0;
      out_seq_q <= '0;
      out_count_q <= '0;
      out_reason_q <= GAP_NONE;
    end else begin
      if (beat_grant) begin
        out_kind_q <= STREAM_FLIT;
        out_idx_q <= release_idx_q;
        out_seq_q <= release_seq_q;
        out_count_q <= '0;
        out_reason_q <= GAP_NONE;
      end else begin
        out_kind_q <= STREAM_GAP;
        out_idx_q <= '0;
        out_seq_q <= rebuild_release_emit_run ? rebuild_release_run_start : rebuild_release_realign_seq;
        out_count_q <= rebuild_release_emit_run ? RunW'(rebuild_release_run_length) : '0;
        out_reason_q <= rebuild_release_emit_run ? rebuild_release_run_reason : GAP_REALIGN;
      end
    end
  end

  assign gap_shown = out_valid_q && (out_kind_q == STREAM_GAP);

  // Show the arrival time on every beat, or the time a marker is shown
  always_comb begin
    stream_ts = '0;
    if (gap_shown) begin
      stream_ts = now;
    end else if (out_valid_q) begin
      stream_ts = release_ts_q;
    end
  end

  assign rebuild_host_stream = '{
          valid: out_valid_q,
          kind: out_kind_q,
          idx: out_idx_q,
          seq: out_seq_q,
          count: out_count_q,
          reason: out_reason_q,
          status: (out_valid_q && !gap_shown && release_corrected_q) ? FLIT_CORRECTED : FLIT_CLEAN,
          ts: stream_ts,
          ot: out_valid_q ? TsW'(ot_q) : '0,
          data: banks_data
      };

  // Only the record's arrival time and status are stored here, and the grant is formed here too
  logic unused_record;
  assign unused_record = ^{beat_granted, crc_down_beat.valid, crc_down_beat.dir, track_flit.valid, track_flit.dir, track_flit.seq_class, track_flit.seed,
                           track_flit.unsent, track_flit.signature, track_flit.hdr};

  // Drive the outputs
  assign release_rebuild_look_tag = look_tag;
  assign release_rebuild_look_hit = look_hit;
  assign release_rebuild_waiting = check_q || look_valid_q;
  assign release_rebuild_active = release_active_q;
  assign release_rebuild_slot = release_slot_q;
  assign release_rebuild_orphan = release_orphan_q;
  assign release_rebuild_start = release_start;
  assign release_rebuild_start_slot = start_slot;
  assign release_rebuild_start_seq = release_switch ? rebuild_release_expect + 1'b1 : rebuild_release_expect;
  assign release_rebuild_done = release_done;
  assign release_rebuild_advance = release_advance;
  assign release_rebuild_grant = beat_grant;
  assign release_rebuild_record_ts = record_ts;
  assign release_rebuild_ot = ot_q;

endmodule
