// Hold buffer banks

module blm_hold_banks
  import blm_pkg::*;
#(
    localparam int unsigned SlotGroups = HoldSlots / HoldBanks,
    localparam int unsigned GroupW = (SlotGroups > 1) ? $clog2(SlotGroups) : 1,
    localparam int unsigned SlotW = GroupW + 3
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  logic                     rebuild_banks_write,
    input  logic         [SlotW-1:0] rebuild_banks_write_slot,
    input  beat_idx_t                rebuild_banks_write_idx,
    input  beat_data_t               rebuild_banks_write_data,
    input  logic                     rebuild_banks_meta,
    input  ts_t                      rebuild_banks_meta_ts,
    input  flit_status_e             rebuild_banks_meta_status,
    input  logic                     rebuild_banks_read,
    input  logic         [SlotW-1:0] rebuild_banks_read_slot,
    input  beat_idx_t                rebuild_banks_read_idx,
    input  logic                     rebuild_banks_meta_read,
    input  logic         [SlotW-1:0] rebuild_banks_meta_slot,
    output logic                     banks_rebuild_free,
    output logic                     banks_rebuild_grant,
    output logic                     banks_rebuild_meta_grant,
    output beat_data_t               banks_rebuild_data,
    output ts_t                      banks_rebuild_read_ts,
    output flit_status_e             banks_rebuild_read_status,
    output ts_t                      banks_rebuild_meta_ts
);

  localparam int unsigned RowBytes = 32;
  localparam int unsigned RowW = RowBytes * 8;
  localparam int unsigned RowsPerSlot = FlitBytes / RowBytes;
  localparam int unsigned BankDepth = SlotGroups * RowsPerSlot;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned RowIdxW = $clog2(RowsPerSlot);

  // Row 7 keeps flit bytes 224 to 241 and takes the metadata in the rest
  localparam int unsigned KeepBytes = CrcFirst - (FlitBytes - RowBytes);
  localparam int unsigned KeepW = KeepBytes * 8;
  localparam int unsigned TsBytes = TsW / 8;

  if (HoldBanks != 5) begin : g_bad_banks
    $error("blm_hold_banks: the row placement needs exactly 5 banks, not %0d", HoldBanks);
  end
  if (HoldSlots % HoldBanks != 0 || SlotGroups < 2) begin : g_bad_slots
    $error("blm_hold_banks: %0d slots do not form two or more groups of 5", HoldSlots);
  end
  if (BankDepth != (1 << (GroupW + RowIdxW))) begin : g_bad_depth
    $error("blm_hold_banks: slot groups must be a power of two, not %0d", SlotGroups);
  end

  // Two banks take low rows, two take high rows, and one takes both
  typedef enum logic [2:0] {
    BANK_LO0 = 3'd0,
    BANK_LO1 = 3'd1,
    BANK_SHARED = 3'd2,
    BANK_HI0 = 3'd3,
    BANK_HI1 = 3'd4
  } bank_e;

  typedef struct packed {
    bank_e              lo_bank;
    logic [RowIdxW-1:0] lo_row;
    bank_e              hi_bank;
    logic [RowIdxW-1:0] hi_row;
  } place_t;

  // Place the two 32-byte rows of a beat. Row 6 always sits in a low bank and row 7 never does, so
  // row 7 can always be written in the cycle of the next flit's beat 3 at the latest.
  function automatic place_t place_beat(input logic [2:0] member, input beat_idx_t idx);
    place_t place;
    case ({
      member, idx
    })
      {3'd0, 2'd0} : place = '{BANK_SHARED, 3'd0, BANK_HI0, 3'd0};
      {3'd0, 2'd1} : place = '{BANK_LO0, 3'd0, BANK_HI1, 3'd0};
      {3'd0, 2'd2} : place = '{BANK_LO1, 3'd0, BANK_HI0, 3'd1};
      {3'd0, 2'd3} : place = '{BANK_LO0, 3'd1, BANK_SHARED, 3'd4};
      {3'd1, 2'd0} : place = '{BANK_LO1, 3'd1, BANK_HI1, 3'd1};
      {3'd1, 2'd1} : place = '{BANK_SHARED, 3'd1, BANK_HI0, 3'd2};
      {3'd1, 2'd2} : place = '{BANK_LO0, 3'd2, BANK_HI1, 3'd2};
      {3'd1, 2'd3} : place = '{BANK_LO1, 3'd2, BANK_SHARED, 3'd5};
      {3'd2, 2'd0} : place = '{BANK_LO0, 3'd3, BANK_HI0, 3'd3};
      {3'd2, 2'd1} : place = '{BANK_LO1, 3'd3, BANK_HI1, 3'd3};
      {3'd2, 2'd2} : place = '{BANK_SHARED, 3'd2, BANK_HI0, 3'd4};
      {3'd2, 2'd3} : place = '{BANK_LO0, 3'd4, BANK_SHARED, 3'd6};
      {3'd3, 2'd0} : place = '{BANK_SHARED, 3'd3, BANK_HI1, 3'd4};
      {3'd3, 2'd1} : place = '{BANK_LO1, 3'd4, BANK_HI0, 3'd5};
      {3'd3, 2'd2} : place = '{BANK_LO0, 3'd5, BANK_HI1, 3'd5};
      {3'd3, 2'd3} : place = '{BANK_LO1, 3'd5, BANK_SHARED, 3'd7};
      {3'd4, 2'd0} : place = '{BANK_LO0, 3'd6, BANK_HI0, 3'd6};
      {3'd4, 2'd1} : place = '{BANK_LO1, 3'd6, BANK_HI1, 3'd6};
      {3'd4, 2'd2} : place = '{BANK_LO0, 3'd7, BANK_HI0, 3'd7};
      {3'd4, 2'd3} : place = '{BANK_LO1, 3'd7, BANK_HI1, 3'd7};
      default: place = '{BANK_LO0, 3'd0, BANK_HI0, 3'd0};
    endcase
    return place;
  endfunction

  function automatic logic [HoldBanks-1:0] bank_onehot(input bank_e bank);
    return HoldBanks'(1) << bank;
  endfunction

  // Row 7 of the last flit waits here for its timestamp
  logic                         pend_valid_q;
  logic                         pend_meta_q;
  logic         [    SlotW-1:0] pend_slot_q;
  logic         [    KeepW-1:0] pend_bytes_q;
  ts_t                          pend_ts_q;
  flit_status_e                 pend_status_q;
  logic                         pend_write;
  logic         [HoldBanks-1:0] pend_bank;
  logic                         pend_own;
  logic                         pend_due;
  logic         [     RowW-1:0] pend_row;

  // Bank ports
  place_t                       write_place;
  place_t                       pend_place;
  place_t                       read_place;
  logic                         write_hi;
  logic         [HoldBanks-1:0] write_lo_bank;
  logic         [HoldBanks-1:0] write_hi_bank;
  logic         [HoldBanks-1:0] bank_written;
  logic         [HoldBanks-1:0] read_lo_bank;
  logic         [HoldBanks-1:0] read_hi_bank;
  logic         [HoldBanks-1:0] read_banks;
  logic         [HoldBanks-1:0] meta_bank;
  logic         [HoldBanks-1:0] bank_read;
  logic         [BankAddrW-1:0] bank_addr      [HoldBanks];
  logic         [     RowW-1:0] bank_wdata     [HoldBanks];
  logic         [     RowW-1:0] bank_rdata     [HoldBanks];
  logic         [   GroupW-1:0] write_group;
  logic         [   GroupW-1:0] pend_group;
  logic         [   GroupW-1:0] read_group;
  logic         [   GroupW-1:0] meta_group;
  place_t                       meta_place;
  logic         [     RowW-1:0] write_lo_row;
  logic         [     RowW-1:0] write_hi_row;
  logic         [     RowW-1:0] hi_row_bus;
  logic         [  RowIdxW-1:0] write_hi_index;

  // Read data selects, one cycle after the grant
  logic         [          2:0] lo_select_q;
  logic         [          2:0] hi_select_q;
  logic         [     RowW-1:0] read_lo_row;
  logic         [     RowW-1:0] read_hi_row;

  // Metadata row read ahead of beat 0
  logic                         meta_bypass;
  logic                         meta_bypass_q;
  logic                         meta_grant;
  logic         [          2:0] meta_select_q;
  logic         [     RowW-1:0] meta_row;
  ts_t                          row_ts;

  assign write_group = rebuild_banks_write_slot[SlotW-1:3];
  assign pend_group = pend_slot_q[SlotW-1:3];
  assign read_group = rebuild_banks_read_slot[SlotW-1:3];
  assign meta_group = rebuild_banks_meta_slot[SlotW-1:3];
  assign write_lo_row = rebuild_banks_write_data[RowW-1:0];
  assign write_hi_row = rebuild_banks_write_data[BeatW-1:RowW];

  // Place the arriving beat, row 7, the beat read and the metadata read
  assign write_place = place_beat(rebuild_banks_write_slot[2:0], rebuild_banks_write_idx);
  assign pend_place = place_beat(pend_slot_q[2:0], 2'd3);
  assign read_place = place_beat(rebuild_banks_read_slot[2:0], rebuild_banks_read_idx);
  assign meta_place = place_beat(rebuild_banks_meta_slot[2:0], 2'd3);

  // Write row 7 once its timestamp is latched, in a cycle that writes no high row of a beat. It
  // gives way to a beat read of its bank, because a drain needs every cycle that no beat writes,
  // but goes at the next beat 3, which reuses the buffer, and before a read of its own row.
  assign write_hi = rebuild_banks_write && (rebuild_banks_write_idx != 2'd3);
  assign pend_bank = bank_onehot(pend_place.hi_bank);
  assign pend_own = (rebuild_banks_read_slot == pend_slot_q) && (rebuild_banks_read_idx == 2'd3);
  assign pend_due = (rebuild_banks_write && rebuild_banks_write_idx == 2'd3) || pend_own ||
      !rebuild_banks_read || ((pend_bank & (read_lo_bank | read_hi_bank)) == '0);
  assign pend_write = pend_valid_q && pend_meta_q && !write_hi && pend_due;

  assign write_lo_bank = rebuild_banks_write ? bank_onehot(write_place.lo_bank) : '0;
  assign write_hi_bank = write_hi ? bank_onehot(
      write_place.hi_bank
  ) : pend_write ? bank_onehot(
      pend_place.hi_bank
  ) : '0;
  assign write_hi_index = write_hi ? write_place.hi_row : pend_place.hi_row;

  // Grant the beat read when its banks are free of writes
  assign bank_written = write_lo_bank | write_hi_bank;
  assign read_lo_bank = bank_onehot(read_place.lo_bank);
  assign read_hi_bank = bank_onehot(read_place.hi_bank);
  assign read_banks = rebuild_banks_read ? (read_lo_bank | read_hi_bank) : '0;
  assign banks_rebuild_free = (bank_written & (read_lo_bank | read_hi_bank)) == '0;
  assign banks_rebuild_grant = rebuild_banks_read && banks_rebuild_free;

  // Grant the metadata read of row 7 in a bank that neither a write nor the beat read asks for.
  // A row 7 still waiting here gives its arrival time straight away.
  assign meta_bank = bank_onehot(meta_place.hi_bank);
  assign meta_bypass = pend_valid_q && pend_meta_q && (pend_slot_q == rebuild_banks_meta_slot);
  assign meta_grant = rebuild_banks_meta_read &&
      (meta_bypass || ((meta_bank & (bank_written | read_banks)) == '0));
  assign bank_read = (banks_rebuild_grant ? (read_lo_bank | read_hi_bank) : '0) |
      ((meta_grant && !meta_bypass) ? meta_bank : '0);
  assign banks_rebuild_meta_grant = meta_grant;

  // Build row 7 with the timestamp most significant byte first and the status after it
  always_comb begin
    pend_row = '0;
    pend_row[KeepW-1:0] = pend_bytes_q;
    for (int b = 0; b < TsBytes; b++) begin
      pend_row[8*(KeepBytes+b)+:8] = pend_ts_q[TsW-1-8*b-:8];
    end
    pend_row[8*(KeepBytes+TsBytes)+:$bits(flit_status_e)] = pend_status_q;
  end

  assign hi_row_bus = write_hi ? write_hi_row : pend_row;

  // Address and data of every bank
  for (genvar bank = 0; bank < HoldBanks; bank++) begin : g_bank
    always_comb begin
      if (write_lo_bank[bank]) begin
        bank_addr[bank] = {write_group, write_place.lo_row};
      end else if (write_hi_bank[bank]) begin
        bank_addr[bank] = {write_hi ? write_group : pend_group, write_hi_index};
      end else if (read_banks[bank] && read_lo_bank[bank]) begin
        bank_addr[bank] = {read_group, read_place.lo_row};
      end else if (read_banks[bank]) begin
        bank_addr[bank] = {read_group, read_place.hi_row};
      end else begin
        bank_addr[bank] = {meta_group, meta_place.hi_row};
      end
    end

    // Select write data per bank
    if (bank == BANK_LO0 || bank == BANK_LO1) begin : g_lo_data
      assign bank_wdata[bank] = write_lo_row;
    end else if (bank == BANK_SHARED) begin : g_shared_data
      assign bank_wdata[bank] = write_lo_bank[bank] ? write_lo_row : hi_row_bus;
    end else begin : g_hi_data
      assign bank_wdata[bank] = hi_row_bus;
    end

    blm_ram_sp #(
        .DEPTH(BankDepth),
        .WIDTH(RowW)
    ) u_bank (
        .clk  (clk),
        .ce   (bank_written[bank] | bank_read[bank]),
        .we   (bank_written[bank]),
        .addr (bank_addr[bank]),
        .wdata(bank_wdata[bank]),
        .rdata(bank_rdata[bank])
    );
  end

  // Hold row 7 and its metadata
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      pend_meta_q  <= 1'b0;
    end else if (flush) begin
      pend_valid_q <= 1'b0;
      pend_meta_q  <= 1'b0;
    end else if (rebuild_banks_write && rebuild_banks_write_idx == 2'd3) begin
      pend_valid_q <= 1'b1;
      pend_meta_q  <= 1'b0;
    end else if (pend_write) begin
      pend_valid_q <= 1'b0;
      pend_meta_q  <= 1'b0;
    end else if (pend_valid_q && rebuild_banks_meta) begin
      pend_meta_q <= 1'b1;
    end
  end

  // Load row 7 and its metadata through clock gates, which take the place of hold multiplexers
  logic pend_row_clk;
  logic pend_meta_clk;

  blm_clock_gate u_pend_row_gate (
      .clk    (clk),
      .en     (rebuild_banks_write && rebuild_banks_write_idx == 2'd3),
      .test_en(1'b0),
      .gclk   (pend_row_clk)
  );

  blm_clock_gate u_pend_meta_gate (
      .clk    (clk),
      .en     (pend_valid_q && !pend_meta_q && rebuild_banks_meta),
      .test_en(1'b0),
      .gclk   (pend_meta_clk)
  );

  always_ff @(posedge pend_row_clk) begin
    pend_slot_q  <= rebuild_banks_write_slot;
    pend_bytes_q <= write_hi_row[KeepW-1:0];
  end

  always_ff @(posedge pend_meta_clk) begin
    pend_ts_q <= rebuild_banks_meta_ts;
    pend_status_q <= rebuild_banks_meta_status;
  end

  // Steer the read data, zero without a grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lo_select_q <= '0;
      hi_select_q <= '0;
    end else begin
      lo_select_q <= banks_rebuild_grant ? {
        read_lo_bank[BANK_SHARED], read_lo_bank[BANK_LO1], read_lo_bank[BANK_LO0]
      } : '0;
      hi_select_q <= banks_rebuild_grant ? {
        read_hi_bank[BANK_SHARED], read_hi_bank[BANK_HI1], read_hi_bank[BANK_HI0]
      } : '0;
    end
  end

  assign read_lo_row = ({RowW{lo_select_q[0]}} & bank_rdata[BANK_LO0]) |
      ({RowW{lo_select_q[1]}} & bank_rdata[BANK_LO1]) |
      ({RowW{lo_select_q[2]}} & bank_rdata[BANK_SHARED]);
  assign read_hi_row = ({RowW{hi_select_q[0]}} & bank_rdata[BANK_HI0]) |
      ({RowW{hi_select_q[1]}} & bank_rdata[BANK_HI1]) |
      ({RowW{hi_select_q[2]}} & bank_rdata[BANK_SHARED]);
  assign banks_rebuild_data = {read_hi_row, read_lo_row};

  // Give the arrival time and status of a metadata read one cycle after its grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_bypass_q <= 1'b0;
      meta_select_q <= '0;
    end else begin
      meta_bypass_q <= meta_grant && meta_bypass;
      meta_select_q <= (meta_grant && !meta_bypass) ? {
        meta_bank[BANK_SHARED], meta_bank[BANK_HI1], meta_bank[BANK_HI0]
      } : '0;
    end
  end

  assign meta_row = ({RowW{meta_select_q[0]}} & bank_rdata[BANK_HI0]) |
      ({RowW{meta_select_q[1]}} & bank_rdata[BANK_HI1]) |
      ({RowW{meta_select_q[2]}} & bank_rdata[BANK_SHARED]);

  always_comb begin
    for (int b = 0; b < TsBytes; b++) begin
      row_ts[TsW-1-8*b-:8] = meta_row[8*(KeepBytes+b)+:8];
    end
  end

  assign banks_rebuild_read_ts = meta_bypass_q ? pend_ts_q : row_ts;
  assign banks_rebuild_read_status = meta_bypass_q ? pend_status_q :
      flit_status_e'(meta_row[8*(KeepBytes+TsBytes)+:$bits(
      flit_status_e
  )]);

  // Lend the latched timestamp to the decision, which comes before the next flit's record
  assign banks_rebuild_meta_ts = pend_ts_q;

  // Row 7 is a high row, so the low half of its placement is never used
  logic unused_pend_place;
  assign unused_pend_place = ^{pend_place.lo_bank, pend_place.lo_row, meta_place.lo_bank,
                               meta_place.lo_row};

endmodule
