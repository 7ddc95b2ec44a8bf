// Trigger comparators

module blm_trigger_match
  import blm_pkg::*;
#(
    parameter  int unsigned Comparators = 8,
    localparam int unsigned IndexW      = $clog2(Comparators)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         flush,
    // Register access to one comparator
    input  logic                         cmp_write,
    input  logic       [     IndexW-1:0] cmp_index,
    input  logic       [            1:0] cmp_word,
    input  logic       [           31:0] cmp_wdata,
    input  logic       [            3:0] cmp_wstrb,
    output logic       [           31:0] cmp_rdata,
    // Comparators see no timestamps, signatures or record classes
    /* verilator lint_off UNUSEDSIGNAL */
    input  flit_rec_t  [     NumDir-1:0] match_rec,
    input  txn_slots_t [     NumDir-1:0] check_trig_txn,
    input  event_t                       merge_trig_event,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [Comparators-1:0] match_q
);

  localparam int unsigned SelW = 8;
  localparam int unsigned Slots = NumDir * CheckSlots;

  // Register words of one comparator
  localparam logic [1:0] WordSel = 2'd0;
  localparam logic [1:0] WordValue = 2'd1;
  localparam logic [1:0] WordMask = 2'd2;

  // CMP_SEL codes
  localparam logic [1:0] SourceRecord = 2'd0;
  localparam logic [1:0] SourceTxn = 2'd1;
  localparam logic [1:0] SourceEvent = 2'd2;
  localparam logic [1:0] DirNone = 2'd3;
  localparam logic [3:0] TxnType = 4'd0;
  localparam logic [3:0] TxnLength = 4'd1;
  localparam logic [3:0] TxnTag = 4'd2;

  // Field widths by source, in field-code order
  localparam int unsigned RecordFields = 8;
  localparam int unsigned TxnFields = 5;
  localparam int unsigned EventFields = 3;
  localparam int unsigned RecordWidth[RecordFields] = '{3, WireSeqW, WireSeqW, 2, 1, 3, 2, 6};
  localparam int unsigned TxnWidth[TxnFields] = '{2, 6, 8, 16, 32};
  localparam int unsigned EventWidth[EventFields] = '{6, SeqW, 8};

  // Record and event fields are compared in the low bits of slot 0
  localparam int unsigned SingleW = (WireSeqW > SeqW) ? WireSeqW : SeqW;
  localparam int unsigned SingleFields = RecordFields + EventFields;

  function automatic logic [31:0] low_ones(input int unsigned width);
    return (width >= 32) ? '1 : ((32'd1 << width) - 32'd1);
  endfunction

  // Width of a listed field as a mask of low bits, zero for a field that the table does not list
  function automatic logic [31:0] field_width_mask(input logic [1:0] source,
                                                   input logic [3:0] field);
    logic [31:0] width_mask = '0;
    case (source)
      SourceRecord: if (field < 4'(RecordFields)) width_mask = low_ones(RecordWidth[field[2:0]]);
      SourceTxn:    if (field < 4'(TxnFields)) width_mask = low_ones(TxnWidth[field[2:0]]);
      SourceEvent:  if (field < 4'(EventFields)) width_mask = low_ones(EventWidth[field[1:0]]);
      default:      ;
    endcase
    return width_mask;
  endfunction

  // Swap a transaction field from the low bits into its place in the header
  function automatic logic [31:0] place(input logic [31:0] word, input logic [1:0] source,
                                        input logic [3:0] field);
    logic [31:0] placed = word;
    if (source == SourceTxn) begin
      case (field)
        TxnType:   {placed[31:30], placed[1:0]} = {word[1:0], word[31:30]};
        TxnLength: {placed[29:24], placed[5:0]} = {word[5:0], word[29:24]};
        TxnTag:    {placed[23:16], placed[7:0]} = {word[7:0], word[23:16]};
        default:   ;
      endcase
    end
    return placed;
  endfunction

  // Settings, kept only in compiled form. An item bit that is set fails the compare where
  // reject1 is set, and a clear one where reject0 is set.
  logic [Comparators-1:0][SelW-1:0] sel_q;
  logic [Comparators-1:0][    31:0] reject1_q;
  logic [Comparators-1:0][    31:0] reject0_q;
  logic [Comparators-1:0]           never_q;

  // Read the addressed comparator back from its masks. Placing a field is its own inverse.
  logic [       SelW-1:0]           sel_now;
  logic [           31:0]           value_now;
  logic [           31:0]           mask_now;
  logic [           31:0]           byte_mask;

  assign sel_now   = sel_q[cmp_index];
  assign value_now = place(reject0_q[cmp_index], sel_now[1:0], sel_now[7:4]);
  assign mask_now  = place(reject1_q[cmp_index] | reject0_q[cmp_index], sel_now[1:0], sel_now[7:4]);

  always_comb begin
    case (cmp_word)
      WordSel:   cmp_rdata = 32'(sel_now);
      WordValue: cmp_rdata = value_now;
      default:   cmp_rdata = mask_now;
    endcase
  end

  // Merge the write. A new select opens the mask over its whole field.
  logic [SelW-1:0] sel_next;
  logic [    31:0] value_next;
  logic [    31:0] mask_next;

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    assign byte_mask[8*lane+:8] = {8{cmp_wstrb[lane]}};
  end

  always_comb begin
    sel_next   = sel_now;
    value_next = value_now;
    mask_next  = mask_now;
    case (cmp_word)
      WordSel: begin
        if (cmp_wstrb[0]) begin
          sel_next   = cmp_wdata[SelW-1:0];
          value_next = '0;
          mask_next  = '1;
        end
      end
      WordValue: value_next = (value_now & ~byte_mask) | (cmp_wdata & byte_mask);
      WordMask:  mask_next = (mask_now & ~byte_mask) | (cmp_wdata & byte_mask);
      default:   ;
    endcase
  end

  // Compile the merged settings
  logic [ 1:0] source_next;
  logic [ 3:0] field_next;
  logic [31:0] width_mask;
  logic        never;
  logic [31:0] care_placed;
  logic [31:0] value_placed;
  logic [31:0] reject1_next;
  logic [31:0] reject0_next;

  assign source_next = sel_next[1:0];
  assign field_next = sel_next[7:4];
  assign width_mask = field_width_mask(source_next, field_next);
  assign never = !(|width_mask) || (sel_next[3:2] == DirNone);
  assign care_placed = place(mask_next & width_mask, source_next, field_next);
  assign value_placed = place(value_next, source_next, field_next);
  assign reject1_next = care_placed & ~value_placed;
  assign reject0_next = care_placed & value_placed;

  // Store each comparator through one clock gate, so that no flop needs a hold multiplexer. The
  // gate also opens during reset, so that the registers take their reset values without a reset
  // edge. The select is kept inverted, so its decode and readback take the inverted outputs.
  for (genvar c = 0; c < Comparators; c++) begin : g_store
    logic            store_clk;
    logic [SelW-1:0] sel_n_q;
    logic [    31:0] reject1_store_q;
    logic [    31:0] reject0_store_q;
    logic            never_store_q;

    blm_clock_gate u_gate (
        .clk    (clk),
        .en     ((cmp_write && (cmp_index == IndexW'(c))) || !rst_n),
        .test_en(1'b0),
        .gclk   (store_clk)
    );

    // The reset settings match every record of direction 0
    always_ff @(posedge store_clk or negedge rst_n) begin
      if (!rst_n) begin
        sel_n_q         <= '1;
        reject1_store_q <= '0;
        reject0_store_q <= '0;
        never_store_q   <= 1'b0;
      end else begin
        sel_n_q         <= ~sel_next;
        reject1_store_q <= reject1_next;
        reject0_store_q <= reject0_next;
        never_store_q   <= never;
      end
    end

    assign sel_q[c]     = ~sel_n_q;
    assign reject1_q[c] = reject1_store_q;
    assign reject0_q[c] = reject0_store_q;
    assign never_q[c]   = never_store_q;
  end

  // Merge the flit records; the matchers hold their records at zero between pulses
  /* verilator lint_off UNUSEDSIGNAL */
  flit_rec_t record;
  /* verilator lint_on UNUSEDSIGNAL */

  assign record = match_rec[0] | match_rec[1];

  // Zero-extend the record fields, then the event fields, in field-code order
  logic [SingleFields-1:0][SingleW-1:0] single_field;

  assign single_field = '{
          SingleW'(merge_trig_event.count),
          SingleW'(merge_trig_event.seq),
          SingleW'(merge_trig_event.code),
          SingleW'(record.hdr.start),
          SingleW'(record.replay_class),
          SingleW'(record.status),
          SingleW'(record.hdr.replay),
          SingleW'(record.hdr.nak),
          SingleW'(record.hdr.ack),
          SingleW'(record.hdr.seq),
          SingleW'(record.hdr.ftype)
      };

  // Gather the transaction headers of both directions
  logic [Slots-1:0]       txn_valid;
  logic [Slots-1:0][31:0] txn_header;

  for (genvar d = 0; d < NumDir; d++) begin : g_txn
    assign txn_valid[d*CheckSlots+:CheckSlots]  = check_trig_txn[d].valid;
    assign txn_header[d*CheckSlots+:CheckSlots] = check_trig_txn[d].hdr;
  end

  // Compare the items of this cycle. A record or event comparator uses slot 0 for its one item,
  // with the selected field in the low bits; its reject masks are clear above the field's width.
  logic [Comparators-1:0] match_d;

  for (genvar c = 0; c < Comparators; c++) begin : g_cmp
    logic [             1:0]       source;
    logic [             1:0]       dir;
    logic [             2:0]       field;
    logic [      NumDir-1:0]       dir_ok;
    logic                          is_txn;
    logic                          is_record;
    logic                          is_event;
    logic [SingleFields-1:0]       single_pick;
    logic [     SingleW-1:0]       single_value;
    logic                          single_valid;
    logic [       Slots-1:0]       slot_valid;
    logic [       Slots-1:0][31:0] slot_item;
    logic [       Slots-1:0]       slot_hit;

    // Field code bit 3 only ever names an unlisted field, which never matches
    assign source = sel_q[c][1:0];
    assign dir    = sel_q[c][3:2];
    assign field  = sel_q[c][6:4];

    assign is_txn    = source == SourceTxn;
    assign is_record = source == SourceRecord;
    assign is_event  = source == SourceEvent;

    // DIR 3 never matches, so it may pass either direction here
    assign dir_ok[0] = !dir[0];
    assign dir_ok[1] = dir[1] || dir[0];

    // Pick the record or event field
    for (genvar f = 0; f < RecordFields; f++) begin : g_pick_record
      assign single_pick[f] = is_record && (field == 3'(f));
    end

    for (genvar f = 0; f < EventFields; f++) begin : g_pick_event
      assign single_pick[RecordFields+f] = is_event && (field == 3'(f));
    end

    always_comb begin
      single_value = txn_header[0][SingleW-1:0] & {SingleW{is_txn}};
      for (int unsigned f = 0; f < SingleFields; f++) begin
        single_value |= single_field[f] & {SingleW{single_pick[f]}};
      end
    end

    assign single_valid = (is_record && record.valid && dir_ok[record.dir]) ||
        (is_event && merge_trig_event.valid && dir_ok[merge_trig_event.dir]);

    // Fill the slots and compare each with the reject masks
    for (genvar s = 0; s < Slots; s++) begin : g_slot
      if (s == 0) begin : g_shared
        assign slot_valid[s] = is_txn ? (txn_valid[s] && dir_ok[0]) : single_valid;
        assign slot_item[s]  = {txn_header[s][31:SingleW], single_value};
      end else begin : g_txn_only
        assign slot_valid[s] = is_txn && txn_valid[s] && dir_ok[s/CheckSlots];
        assign slot_item[s]  = txn_header[s];
      end

      assign slot_hit[s] = slot_valid[s] &&
          !(|((slot_item[s] & reject1_q[c]) | (~slot_item[s] & reject0_q[c])));
    end

    assign match_d[c] = !never_q[c] && (|slot_hit);
  end

  // Register the match bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q <= '0;
    end else if (flush) begin
      match_q <= '0;
    end else begin
      match_q <= match_d;
    end
  end

endmodule
