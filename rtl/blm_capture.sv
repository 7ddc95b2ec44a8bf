// Capture ring

module blm_capture
  import blm_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    // Records carry their own arrival time, and the upper write data bits hold no field
    /* verilator lint_off UNUSEDSIGNAL */
    input  ts_t                      now,
    input  reg_req_t                 regs_cap_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  beat_t                    crc_down_beat,
    input  flit_rec_t   [NumDir-1:0] match_rec,
    input  logic                     trig_cap_fire,
    input  filter_cfg_t              trig_cap_filter,
    output reg_rsp_t                 cap_regs_rsp,
    output logic                     cap_regs_stopped
);

  // Ring geometry: half rows, rows and record slots of four rows
  localparam int unsigned Rows = CaptureRows;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned HalfW = RowW + 1;
  localparam int unsigned Slots = Rows / BeatsPerFlit;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned HalfBits = BeatW / 2;
  localparam int unsigned HalfBytes = BeatBytes / 2;

  // Full records are written into spare slots before their class is known and enter the ring
  // only when kept, through the slot map. Spares cover the flits between beat 0 and the record.
  localparam int unsigned Spares = 4;
  localparam int unsigned SpareW = $clog2(Spares);
  localparam int unsigned RingSlots = Slots - Spares;
  localparam int unsigned FullRows = RingSlots * BeatsPerFlit;
  localparam logic [HalfW-1:0] FullHalfEnd = HalfW'(2 * FullRows);
  localparam logic [HalfW-1:0] HalvesPerRecord = HalfW'(2 * BeatsPerFlit);

  // Tails of beat 3 (flit bytes 224 to 241) waiting for their record, which comes four cycles later
  localparam int unsigned Tails = 2;
  localparam int unsigned TailW = $clog2(Tails);
  localparam int unsigned TailBytes = CrcFirst - 3 * BeatBytes - HalfBytes;

  localparam int unsigned LimitW = HalfW + 1;
  localparam int unsigned DepthW = 11;
  localparam int unsigned DroppedW = 16;

  // Register words: block in address bits 11:8, word in bits 7:2
  localparam logic [3:0] BlockCapture = 4'h2;
  localparam logic [3:0] BlockWindow = 4'h7;
  localparam logic [5:0] WordCtrl = 6'h00;
  localparam logic [5:0] WordStatus = 6'h01;
  localparam logic [5:0] WordPre = 6'h02;
  localparam logic [5:0] WordPost = 6'h03;
  localparam logic [5:0] WordTriggerRow = 6'h04;
  localparam logic [5:0] WordWindowRow = 6'h05;
  localparam logic [5:0] WordDropped = 6'h06;
  localparam int unsigned WindowWords = BeatBytes / 4;
  localparam logic [9:0] PreReset = 10'h100;
  localparam logic [9:0] PostReset = 10'h0FF;

  typedef logic [SlotW-1:0] slot_t;

  // Decode the register request
  logic [3:0] block;
  logic [5:0] word;
  logic       is_window;
  logic       listed;
  logic       ctrl_write;
  logic       arm;
  logic       stop_command;

  assign block = regs_cap_req.addr[11:8];
  assign word = regs_cap_req.addr[7:2];
  assign is_window = (block == BlockWindow) && (word < 6'(WindowWords));
  assign listed = is_window || ((block == BlockCapture) && (word <= WordDropped));
  assign ctrl_write = regs_cap_req.write && (block == BlockCapture) && (word == WordCtrl) &&
      regs_cap_req.wstrb[0];
  assign arm = ctrl_write && regs_cap_req.wdata[0] && !regs_cap_req.wdata[1];
  assign stop_command = ctrl_write && regs_cap_req.wdata[1];

  // Configuration
  localparam int unsigned CfgW = 10;
  localparam int unsigned CfgLanes = 2;

  logic [CfgW-1:0] pre_q;
  logic [CfgW-1:0] post_q;
  logic [RowW-1:0] window_row_q;

  // Bits of a field that fall into a byte lane
  function automatic int unsigned lane_bits(input int unsigned width, input int unsigned lane);
    if (width <= 8 * lane) return 0;
    return (width - 8 * lane < 8) ? width - 8 * lane : 8;
  endfunction

  // Write each byte lane through its own clock gate, so no flop needs a hold multiplexer. The
  // gates also open during reset, so the lanes take their reset values without a reset edge.
  for (genvar lane = 0; lane < CfgLanes; lane++) begin : g_cfg_lane
    localparam int unsigned DepthBits = lane_bits(CfgW, lane);
    localparam int unsigned RowBits = lane_bits(RowW, lane);

    logic                 lane_write;
    logic                 pre_clk;
    logic                 post_clk;
    logic [DepthBits-1:0] pre_byte_q;
    logic [DepthBits-1:0] post_byte_q;

    assign lane_write = regs_cap_req.write && (block == BlockCapture) && regs_cap_req.wstrb[lane];

    blm_clock_gate u_pre_gate (
        .clk    (clk),
        .en     ((lane_write && (word == WordPre)) || !rst_n),
        .test_en(1'b0),
        .gclk   (pre_clk)
    );

    blm_clock_gate u_post_gate (
        .clk    (clk),
        .en     ((lane_write && (word == WordPost)) || !rst_n),
        .test_en(1'b0),
        .gclk   (post_clk)
    );

    always_ff @(posedge pre_clk or negedge rst_n) begin
      if (!rst_n) begin
        pre_byte_q <= PreReset[8*lane+:DepthBits];
      end else begin
        pre_byte_q <= regs_cap_req.wdata[8*lane+:DepthBits];
      end
    end

    always_ff @(posedge post_clk or negedge rst_n) begin
      if (!rst_n) begin
        post_byte_q <= PostReset[8*lane+:DepthBits];
      end else begin
        post_byte_q <= regs_cap_req.wdata[8*lane+:DepthBits];
      end
    end

    assign pre_q[8*lane+:DepthBits]  = pre_byte_q;
    assign post_q[8*lane+:DepthBits] = post_byte_q;

    if (RowBits > 0) begin : g_row
      logic               row_clk;
      logic [RowBits-1:0] row_byte_q;

      blm_clock_gate u_row_gate (
          .clk    (clk),
          .en     ((lane_write && (word == WordWindowRow)) || !rst_n),
          .test_en(1'b0),
          .gclk   (row_clk)
      );

      always_ff @(posedge row_clk or negedge rst_n) begin
        if (!rst_n) begin
          row_byte_q <= '0;
        end else begin
          row_byte_q <= regs_cap_req.wdata[8*lane+:RowBits];
        end
      end

      assign window_row_q[8*lane+:RowBits] = row_byte_q;
    end
  end

  // Capture state
  logic                 armed_q;
  logic                 taking_q;
  logic                 triggered_q;
  logic                 stopped_q;
  logic                 wrapped_q;
  logic                 full_q;
  logic                 stopped_pulse_q;
  logic  [   HalfW-1:0] write_pos_q;
  logic  [   HalfW-1:0] trigger_pos_q;
  logic  [  LimitW-1:0] post_limit_q;
  logic  [  LimitW-1:0] post_count_q;
  logic  [DroppedW-1:0] dropped_q;

  // Follow the flit on the shared beat stream
  logic                 beat_head;
  logic                 beat_body;
  logic                 beat_tail;
  logic                 open_q;
  dir_t                 open_dir_q;
  slot_t                open_slot_q;
  logic  [  SpareW-1:0] open_entry_q;

  assign beat_head = crc_down_beat.valid && (crc_down_beat.idx == '0) && !flush;
  assign beat_body = crc_down_beat.valid && (crc_down_beat.idx != '0) && open_q &&
      (crc_down_beat.dir == open_dir_q) && !flush;
  assign beat_tail = beat_body && (crc_down_beat.idx == beat_idx_t'(BeatsPerFlit - 1));

  // Spare slots: entries from read to alloc hold flits in flight, the rest are free
  slot_t [Spares-1:0] spare_slot_q;
  logic  [Spares-1:0] spare_whole_q;
  logic  [  SpareW:0] spare_read_q;
  logic  [  SpareW:0] spare_alloc_q;
  logic  [SpareW-1:0] read_entry;
  logic  [SpareW-1:0] alloc_entry;
  slot_t              head_slot;
  slot_t              beat_slot;
  logic               beat_writing;

  assign read_entry = spare_read_q[SpareW-1:0];
  assign alloc_entry = spare_alloc_q[SpareW-1:0];
  assign head_slot = spare_slot_q[alloc_entry];
  assign beat_slot = beat_head ? head_slot : open_slot_q;
  assign beat_writing = taking_q && full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= 1'b0;
      open_dir_q   <= 1'b0;
      open_slot_q  <= '0;
      open_entry_q <= '0;
    end else if (flush) begin
      open_q <= 1'b0;
    end else if (beat_head) begin
      open_q       <= 1'b1;
      open_dir_q   <= crc_down_beat.dir;
      open_slot_q  <= head_slot;
      open_entry_q <= alloc_entry;
    end else if (beat_tail) begin
      open_q <= 1'b0;
    end
  end

  // Select the one record of this cycle
  flit_rec_t record;
  logic      record_pass;
  logic      record_take;
  logic      record_whole;
  slot_t     record_slot;
  logic      commit_full;
  logic      commit_half;
  logic      record_dropped;

  // The matchers hold their records at zero between pulses, so one OR merges the directions
  assign record = match_rec[0] | match_rec[1];

  always_comb begin
    case (record.rec_class)
      REC_NEW:       record_pass = trig_cap_filter.good_new;
      REC_DUPLICATE: record_pass = trig_cap_filter.duplicate;
      REC_REPLAY:    record_pass = trig_cap_filter.replay;
      REC_BAD:       record_pass = trig_cap_filter.bad;
      default:       record_pass = 1'b0;
    endcase
    record_pass = record_pass && trig_cap_filter.dir_en[record.dir];
  end

  assign record_take = record.valid && record_pass && taking_q;
  assign record_whole = spare_whole_q[read_entry];
  assign record_slot = spare_slot_q[read_entry];
  assign commit_full = record_take && full_q && record_whole;
  assign commit_half = record_take && !full_q;
  assign record_dropped = record_take && full_q && !record_whole;

  // Slot map in commit order: entry 0 holds the newest record, the last entry the oldest, which
  // leaves the ring when the next record is kept. One clock gate serves the whole shift, and it
  // also opens during reset so that the map reaches its reset value without a reset edge.
  // Odd entries hold their slot inverted. The library's flops with reset only have an inverted
  // output, so each stage then loads the previous one's output and the shift takes no inverters.
  slot_t [RingSlots-1:0] map_q;
  slot_t                 map_oldest;
  logic                  map_clk;

  blm_clock_gate u_map_gate (
      .clk    (clk),
      .en     (commit_full || !rst_n),
      .test_en(1'b0),
      .gclk   (map_clk)
  );

  always_ff @(posedge map_clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < RingSlots; entry++) begin
        map_q[entry] <= slot_t'(RingSlots - 1 - entry) ^ {SlotW{entry[0]}};
      end
    end else begin
      map_q[0] <= record_slot;
      for (int unsigned entry = 1; entry < RingSlots; entry++) begin
        map_q[entry] <= ~map_q[entry-1];
      end
    end
  end

  assign map_oldest = map_q[RingSlots-1] ^ {SlotW{1'(RingSlots - 1)}};

  // Allocate a spare at beat 0 and give one back with every record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_whole_q <= '0;
      spare_read_q  <= '0;
      spare_alloc_q <= '0;
    end else if (flush) begin
      spare_alloc_q <= spare_read_q;
    end else begin
      if (beat_head) begin
        spare_whole_q[alloc_entry] <= beat_writing;
        spare_alloc_q <= spare_alloc_q + 1'b1;
      end else if (beat_body && !beat_writing) begin
        spare_whole_q[open_entry_q] <= 1'b0;
      end
      if (record.valid) begin
        spare_read_q <= spare_read_q + 1'b1;
      end
    end
  end

  // Swap the oldest ring slot into the spare of a kept record, through a clock gate per spare
  for (genvar entry = 0; entry < Spares; entry++) begin : g_spare
    logic  spare_clk;
    slot_t slot_q;

    blm_clock_gate u_spare_gate (
        .clk    (clk),
        .en     ((commit_full && (read_entry == SpareW'(entry))) || !rst_n),
        .test_en(1'b0),
        .gclk   (spare_clk)
    );

    always_ff @(posedge spare_clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_q <= slot_t'(RingSlots + entry);
      end else begin
        slot_q <= map_oldest;
      end
    end

    assign spare_slot_q[entry] = slot_q;
  end

  // Keep the tail bytes of beat 3 until the record's row 3 upper half is written
  // Entries past the last tail read as 0, so every pointer value selects a defined entry
  logic [2**TailW-1:0][8*TailBytes-1:0] tail_q;
  logic [     TailW:0]                  tail_write_ptr_q;
  logic [     TailW:0]                  tail_read_ptr_q;
  logic                                 tail_pop;

  // Keep the tails inverted, so the write data select takes the flops' inverted outputs and the
  // inverters sit once on the shared beat input
  for (genvar entry = 0; entry < Tails; entry++) begin : g_tail
    logic                   tail_clk;
    logic [8*TailBytes-1:0] bytes_n_q;

    blm_clock_gate u_tail_gate (
        .clk    (clk),
        .en     (beat_tail && (tail_write_ptr_q[TailW-1:0] == TailW'(entry))),
        .test_en(1'b0),
        .gclk   (tail_clk)
    );

    always_ff @(posedge tail_clk) begin
      bytes_n_q <= ~crc_down_beat.data[HalfBits+:8*TailBytes];
    end

    assign tail_q[entry] = ~bytes_n_q;
  end

  for (genvar entry = Tails; entry < 2 ** TailW; entry++) begin : g_tail_pad
    assign tail_q[entry] = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_write_ptr_q <= '0;
      tail_read_ptr_q  <= '0;
    end else if (flush) begin
      tail_write_ptr_q <= '0;
      tail_read_ptr_q  <= '0;
    end else begin
      if (beat_tail) begin
        tail_write_ptr_q <= (tail_write_ptr_q[TailW-1:0] == TailW'(Tails - 1)) ?
            {~tail_write_ptr_q[TailW], {TailW{1'b0}}} : tail_write_ptr_q + 1'b1;
      end
      if (tail_pop) begin
        tail_read_ptr_q <= (tail_read_ptr_q[TailW-1:0] == TailW'(Tails - 1)) ?
            {~tail_read_ptr_q[TailW], {TailW{1'b0}}} : tail_read_ptr_q + 1'b1;
      end
    end
  end

  // Hold each record's metadata until its tail is written or dropped
  logic             meta_valid_q;
  logic             meta_write_q;
  slot_t            meta_slot_q;
  logic       [7:0] meta_flags_q;
  logic       [7:0] meta_replay_q;
  signature_t       meta_signature_q;
  ts_t              meta_ts_q;
  logic             high_beat_write;
  logic             tail_write;
  logic       [7:0] record_flags;
  logic       [7:0] record_replay;

  assign record_flags = {1'b0, record.dir, record.rec_class, record.status};
  assign record_replay = {6'd0, record.replay_class};
  assign high_beat_write = beat_writing && (beat_head || (beat_body && !beat_tail));
  assign tail_write = meta_valid_q && meta_write_q && !high_beat_write;
  assign tail_pop = meta_valid_q && (!meta_write_q || !high_beat_write);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_q <= 1'b0;
      meta_write_q <= 1'b0;
    end else if (flush) begin
      meta_valid_q <= 1'b0;
      meta_write_q <= 1'b0;
    end else if (record.valid) begin
      meta_valid_q <= 1'b1;
      meta_write_q <= commit_full;
    end else if (tail_pop) begin
      meta_valid_q <= 1'b0;
      meta_write_q <= 1'b0;
    end
  end

  logic meta_clk;

  blm_clock_gate u_meta_gate (
      .clk    (clk),
      .en     (record.valid),
      .test_en(1'b0),
      .gclk   (meta_clk)
  );

  // Keep the metadata inverted like the tails. The record is an OR of both directions, so the
  // inversion comes free on the way in.
  localparam int unsigned MetaW = SlotW + 16 + SignatureW + TsW;

  logic [MetaW-1:0] meta_n_q;

  always_ff @(posedge meta_clk) begin
    meta_n_q <= ~{record_slot, record_flags, record_replay, record.signature, record.ts};
  end

  assign {meta_slot_q, meta_flags_q, meta_replay_q, meta_signature_q, meta_ts_q} = ~meta_n_q;

  // Record layouts, byte j of a half row at [8j +: 8]
  logic [HalfBits-1:0] header_record;
  logic [HalfBits-1:0] tail_record;

  always_comb begin
    header_record = '0;
    for (int unsigned byte_index = 0; byte_index < HdrBytes; byte_index++) begin
      header_record[8*byte_index+:8] = record.hdr[HdrW-1-8*byte_index-:8];
    end
    header_record[8*6+:8] = record_flags;
    header_record[8*7+:8] = record_replay;
    header_record[8*8+:SignatureW] = record.signature;
    header_record[8*16+:TsW] = record.ts;
  end

  always_comb begin
    tail_record = '0;
    tail_record[0+:8*TailBytes] = tail_q[tail_read_ptr_q[TailW-1:0]];
    tail_record[8*TailBytes+:TsW] = meta_ts_q;
    tail_record[8*(TailBytes+8)+:SignatureW] = meta_signature_q;
    tail_record[8*(TailBytes+12)+:8] = meta_flags_q;
    tail_record[8*(TailBytes+13)+:8] = meta_replay_q;
  end

  // Window read: translate a logical row of a full-record ring through the map
  logic             window_read;
  logic [ RowW-1:0] window_phys_row;
  logic [SlotW-1:0] window_slot;
  logic [  SlotW:0] map_position;
  logic [SlotW-1:0] commit_slot;

  // Serve the window only from a stopped capture; before the first one the ring holds no data
  assign window_read = regs_cap_req.setup && is_window && stopped_q;
  assign window_slot = window_row_q[RowW-1:2];
  assign commit_slot = write_pos_q[HalfW-1:3];

  // Positions past the map read as slot 0 and are never selected. The entry is read as stored
  // and its parity applied after the selection.
  slot_t [Slots-1:0] map_view;

  assign map_view = {{Spares{slot_t'(0)}}, map_q};

  always_comb begin
    window_phys_row = window_row_q;
    map_position = {1'b0, commit_slot} - {1'b0, window_slot} - 1'b1;
    if (map_position[SlotW]) begin
      map_position = map_position + (SlotW + 1)'(RingSlots);
    end
    if (full_q && (32'(window_slot) < RingSlots)) begin
      window_phys_row = {
        map_view[map_position[SlotW-1:0]] ^ {SlotW{map_position[0]}}, window_row_q[1:0]
      };
    end
  end

  // Ring macros: the lower half of every row in one column, the upper half in the other, and
  // each macro of a column holds TileRows consecutive rows
  localparam int unsigned MacroRows = 256;
  localparam int unsigned Tiles = (Rows > MacroRows) ? Rows / MacroRows : 1;
  localparam int unsigned TileRows = Rows / Tiles;
  localparam int unsigned TileRowW = $clog2(TileRows);
  localparam int unsigned Macros = 2 * Tiles;
  localparam int unsigned MacroW = $clog2(Macros);
  localparam int unsigned HalfWords = HalfBits / 32;

  logic                low_ce;
  logic                low_we;
  logic [    RowW-1:0] low_addr;
  logic [HalfBits-1:0] low_wdata;
  logic                high_ce;
  logic                high_we;
  logic [    RowW-1:0] high_addr;
  logic [HalfBits-1:0] high_wdata;
  logic [    RowW-1:0] beat_row;
  logic [    RowW-1:0] half_row;

  assign beat_row = {beat_slot, crc_down_beat.idx};
  assign half_row = write_pos_q[HalfW-1:1];

  always_comb begin
    low_we = 1'b0;
    low_addr = window_phys_row;
    low_wdata = crc_down_beat.data[0+:HalfBits];
    high_we = 1'b0;
    high_addr = window_phys_row;
    high_wdata = crc_down_beat.data[HalfBits+:HalfBits];
    if (full_q) begin
      low_we   = beat_writing && (beat_head || beat_body);
      low_addr = beat_row;
      if (tail_write) begin
        high_we = 1'b1;
        high_addr = {meta_slot_q, beat_idx_t'(BeatsPerFlit - 1)};
        high_wdata = tail_record;
      end else begin
        high_we   = high_beat_write;
        high_addr = beat_row;
      end
    end else begin
      low_we = commit_half && !write_pos_q[0];
      high_we = commit_half && write_pos_q[0];
      low_addr = half_row;
      high_addr = half_row;
      low_wdata = header_record;
      high_wdata = header_record;
    end
    if (window_read) begin
      low_addr  = window_phys_row;
      high_addr = window_phys_row;
    end
  end

  assign low_ce  = low_we || window_read;
  assign high_ce = high_we || window_read;

  // Give each block of rows macros of its own, so a window read selects its word from every
  // macro output in one step
  logic [Macros-1:0][HalfWords-1:0][31:0] macro_rdata;
  logic [MacroW-1:0]                      window_macro;

  for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
    logic low_hit;
    logic high_hit;

    if (Tiles > 1) begin : g_split
      assign low_hit  = low_addr[RowW-1:TileRowW] == (RowW - TileRowW)'(tile);
      assign high_hit = high_addr[RowW-1:TileRowW] == (RowW - TileRowW)'(tile);
    end else begin : g_whole
      assign low_hit  = 1'b1;
      assign high_hit = 1'b1;
    end

    blm_ram_sp #(
        .DEPTH(TileRows),
        .WIDTH(HalfBits)
    ) u_ram_low (
        .clk  (clk),
        .ce   (low_ce && low_hit),
        .we   (low_we),
        .addr (low_addr[TileRowW-1:0]),
        .wdata(low_wdata),
        .rdata(macro_rdata[2*tile])
    );

    blm_ram_sp #(
        .DEPTH(TileRows),
        .WIDTH(HalfBits)
    ) u_ram_high (
        .clk  (clk),
        .ce   (high_ce && high_hit),
        .we   (high_we),
        .addr (high_addr[TileRowW-1:0]),
        .wdata(high_wdata),
        .rdata(macro_rdata[2*tile+1])
    );
  end

  if (Tiles > 1) begin : g_window_tile
    assign window_macro = {window_phys_row[RowW-1:TileRowW], word[3]};
  end else begin : g_window_half
    assign window_macro = word[3];
  end

  // Advance the write position, count the post-trigger rows and stop
  logic [ HalfW-1:0] write_pos_next;
  logic [LimitW-1:0] advance;
  logic [LimitW-1:0] post_count_next;
  logic [DepthW-1:0] ring_rows;
  logic [DepthW-1:0] post_room;
  logic [LimitW-2:0] post_rows;
  logic              fire_taken;
  logic              post_done;
  logic              finish;

  assign advance = commit_full ? LimitW'(HalvesPerRecord) : LimitW'(commit_half);

  always_comb begin
    write_pos_next = write_pos_q + HalfW'(advance);
    if (full_q && (write_pos_next == FullHalfEnd)) begin
      write_pos_next = '0;
    end
  end

  assign ring_rows = full_q ? DepthW'(FullRows) : DepthW'(Rows);
  assign post_room = (DepthW'(pre_q) >= ring_rows) ? '0 : ring_rows - DepthW'(pre_q);
  assign post_rows = (DepthW'(post_q) < post_room) ? (LimitW - 1)'(post_q) :
      (LimitW - 1)'(post_room);
  assign fire_taken = trig_cap_fire && taking_q && !triggered_q;
  assign post_count_next = fire_taken ? advance : post_count_q + advance;
  assign post_done = (fire_taken || (triggered_q && taking_q)) &&
      (post_count_next >= (fire_taken ? {post_rows, 1'b0} : post_limit_q));
  assign finish = armed_q && !taking_q && !(meta_valid_q && meta_write_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q         <= 1'b0;
      taking_q        <= 1'b0;
      triggered_q     <= 1'b0;
      stopped_q       <= 1'b0;
      wrapped_q       <= 1'b0;
      full_q          <= 1'b0;
      stopped_pulse_q <= 1'b0;
      write_pos_q     <= '0;
      post_count_q    <= '0;
    end else if (flush) begin
      armed_q         <= 1'b0;
      taking_q        <= 1'b0;
      triggered_q     <= 1'b0;
      stopped_q       <= 1'b0;
      wrapped_q       <= 1'b0;
      stopped_pulse_q <= 1'b0;
      write_pos_q     <= '0;
      post_count_q    <= '0;
    end else if (arm) begin
      armed_q         <= 1'b1;
      taking_q        <= 1'b1;
      triggered_q     <= 1'b0;
      stopped_q       <= 1'b0;
      wrapped_q       <= 1'b0;
      full_q          <= trig_cap_filter.full;
      stopped_pulse_q <= 1'b0;
      write_pos_q     <= '0;
      post_count_q    <= '0;
    end else begin
      stopped_pulse_q <= finish;
      if (finish) begin
        armed_q   <= 1'b0;
        stopped_q <= 1'b1;
      end
      if (stop_command || post_done) begin
        taking_q <= 1'b0;
      end
      if (commit_full || commit_half) begin
        write_pos_q <= write_pos_next;
        if (write_pos_next == '0) begin
          wrapped_q <= 1'b1;
        end
      end
      if (fire_taken) begin
        triggered_q <= 1'b1;
      end
      if (fire_taken || triggered_q) begin
        post_count_q <= post_count_next;
      end
    end
  end

  // Latch the trigger row, the post-trigger limit and the dropped count through clock gates of
  // their own
  logic trigger_clk;
  logic limit_clk;
  logic dropped_clk;

  blm_clock_gate u_trigger_gate (
      .clk    (clk),
      .en     (flush || arm || fire_taken || !rst_n),
      .test_en(1'b0),
      .gclk   (trigger_clk)
  );

  always_ff @(posedge trigger_clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_pos_q <= '0;
    end else begin
      trigger_pos_q <= (flush || arm) ? '0 : write_pos_q;
    end
  end

  blm_clock_gate u_limit_gate (
      .clk    (clk),
      .en     ((fire_taken && !flush && !arm) || !rst_n),
      .test_en(1'b0),
      .gclk   (limit_clk)
  );

  always_ff @(posedge limit_clk or negedge rst_n) begin
    if (!rst_n) begin
      post_limit_q <= '0;
    end else begin
      post_limit_q <= {post_rows, 1'b0};
    end
  end

  blm_clock_gate u_dropped_gate (
      .clk    (clk),
      .en     (((arm || (record_dropped && (dropped_q != '1))) && !flush) || !rst_n),
      .test_en(1'b0),
      .gclk   (dropped_clk)
  );

  always_ff @(posedge dropped_clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= '0;
    end else begin
      dropped_q <= arm ? '0 : dropped_q + 1'b1;
    end
  end

  assign cap_regs_stopped = stopped_pulse_q;

  // Read back registers in the setup phase; window data comes straight from the macros
  logic     [      31:0] read_data;
  reg_rsp_t              rsp_q;
  reg_rsp_t              rsp_n_q;
  logic                  window_q;
  logic     [MacroW-1:0] window_macro_q;
  logic     [       2:0] window_word_q;

  always_comb begin
    read_data = '0;
    if (block == BlockCapture) begin
      case (word)
        WordStatus: begin
          read_data[0] = armed_q;
          read_data[1] = triggered_q;
          read_data[2] = stopped_q;
          read_data[3] = full_q;
          read_data[4] = wrapped_q;
          read_data[16+:RowW] = write_pos_q[HalfW-1:1];
          read_data[25] = write_pos_q[0];
        end
        WordPre: read_data[9:0] = pre_q;
        WordPost: read_data[9:0] = post_q;
        WordTriggerRow: begin
          read_data[RowW-1:0] = trigger_pos_q[HalfW-1:1];
          read_data[9] = trigger_pos_q[0];
        end
        WordWindowRow: read_data[RowW-1:0] = window_row_q;
        WordDropped: read_data[DroppedW-1:0] = dropped_q;
        default: ;
      endcase
    end
  end

  logic rsp_clk;

  blm_clock_gate u_rsp_gate (
      .clk    (clk),
      .en     (regs_cap_req.setup || !rst_n),
      .test_en(1'b0),
      .gclk   (rsp_clk)
  );

  // Hold the response inverted, so the bus takes it from the flops' inverted outputs
  always_ff @(posedge rsp_clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_n_q        <= '1;
      window_q       <= 1'b0;
      window_macro_q <= '0;
      window_word_q  <= '0;
    end else begin
      rsp_n_q.rdata  <= ~read_data;
      rsp_n_q.err    <= listed && !(is_window && armed_q);
      window_q       <= window_read;
      window_macro_q <= window_macro;
      window_word_q  <= word[2:0];
    end
  end

  assign rsp_q = ~rsp_n_q;

  always_comb begin
    cap_regs_rsp = rsp_q;
    if (window_q) begin
      cap_regs_rsp.rdata = macro_rdata[window_macro_q][window_word_q];
    end
  end

endmodule
