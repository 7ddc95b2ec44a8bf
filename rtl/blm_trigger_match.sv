// Trigger comparator array

module blm_trigger_match
  import blm_pkg::*;
#(
    parameter int unsigned Comparators = 8,
    localparam int unsigned KeyW = 37
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   flush,
    input  logic       [Comparators-1:0][     1:0] cmp_source,
    input  logic       [Comparators-1:0][     1:0] cmp_dir,
    input  logic       [Comparators-1:0]           cmp_never,
    input  logic       [Comparators-1:0][KeyW-1:0] cmp_accept0,
    input  logic       [Comparators-1:0][KeyW-1:0] cmp_accept1,
    input  flit_rec_t  [     NumDir-1:0]           match_rec,
    input  txn_slots_t [     NumDir-1:0]           check_trig_txn,
    // Comparators see no timestamps, signatures or record classes
    /* verilator lint_off UNUSEDSIGNAL */
    input  event_t                                 merge_trig_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [            1:0]           compile_source,
    input  logic       [            3:0]           compile_field,
    input  logic       [           31:0]           compile_value,
    input  logic       [           31:0]           compile_mask,
    output logic       [       KeyW-1:0]           compile_accept0,
    output logic       [       KeyW-1:0]           compile_accept1,
    output logic                                   compile_never,
    output logic       [Comparators-1:0]           match_q
);

  localparam logic [1:0] SourceRecord = 2'd0;
  localparam logic [1:0] SourceTxn = 2'd1;
  localparam logic [1:0] SourceEvent = 2'd2;
  localparam logic [1:0] DirEither = 2'd2;
  localparam int unsigned TxnW = 32;

  // Place a field's value and mask at the field's position in its source key. A field that the
  // table does not list, or value bits above the field's width under the mask, can never match.
  logic            field_listed;
  logic [    31:0] width_mask;
  logic [    31:0] field_mask;
  logic [    31:0] field_value;
  logic [KeyW-1:0] key_mask;
  logic [KeyW-1:0] key_value;

  function automatic logic [31:0] low_ones(input int unsigned width);
    return (width >= 32) ? '1 : ((32'd1 << width) - 32'd1);
  endfunction

  always_comb begin
    field_listed = 1'b1;
    width_mask = '0;
    key_mask = '0;
    key_value = '0;
    field_mask = '0;
    field_value = '0;
    case ({
      compile_source, compile_field
    })
      {SourceRecord, 4'd0} : width_mask = low_ones(3);
      {SourceRecord, 4'd1} : width_mask = low_ones(WireSeqW);
      {SourceRecord, 4'd2} : width_mask = low_ones(WireSeqW);
      {SourceRecord, 4'd3} : width_mask = low_ones(2);
      {SourceRecord, 4'd4} : width_mask = low_ones(1);
      {SourceRecord, 4'd5} : width_mask = low_ones(3);
      {SourceRecord, 4'd6} : width_mask = low_ones(2);
      {SourceRecord, 4'd7} : width_mask = low_ones(6);
      {SourceTxn, 4'd0} : width_mask = low_ones(2);
      {SourceTxn, 4'd1} : width_mask = low_ones(6);
      {SourceTxn, 4'd2} : width_mask = low_ones(8);
      {SourceTxn, 4'd3} : width_mask = low_ones(16);
      {SourceTxn, 4'd4} : width_mask = low_ones(32);
      {SourceEvent, 4'd0} : width_mask = low_ones(6);
      {SourceEvent, 4'd1} : width_mask = low_ones(SeqW);
      {SourceEvent, 4'd2} : width_mask = low_ones(8);
      default: field_listed = 1'b0;
    endcase
    field_mask  = compile_mask & width_mask;
    field_value = compile_value & field_mask;
    case ({
      compile_source, compile_field
    })
      {
        SourceRecord, 4'd0
      } : begin
        key_mask  = KeyW'(field_mask) << 29;
        key_value = KeyW'(field_value) << 29;
      end
      {
        SourceRecord, 4'd1
      } : begin
        key_mask  = KeyW'(field_mask) << 16;
        key_value = KeyW'(field_value) << 16;
      end
      {
        SourceRecord, 4'd2
      } : begin
        key_mask  = KeyW'(field_mask) << 6;
        key_value = KeyW'(field_value) << 6;
      end
      {
        SourceRecord, 4'd3
      } : begin
        key_mask  = KeyW'(field_mask) << 26;
        key_value = KeyW'(field_value) << 26;
      end
      {
        SourceRecord, 4'd4
      } : begin
        key_mask  = KeyW'(field_mask) << 28;
        key_value = KeyW'(field_value) << 28;
      end
      {
        SourceRecord, 4'd5
      } : begin
        key_mask  = KeyW'(field_mask) << 32;
        key_value = KeyW'(field_value) << 32;
      end
      {
        SourceRecord, 4'd6
      } : begin
        key_mask  = KeyW'(field_mask) << 35;
        key_value = KeyW'(field_value) << 35;
      end
      {
        SourceTxn, 4'd0
      } : begin
        key_mask  = KeyW'(field_mask) << 30;
        key_value = KeyW'(field_value) << 30;
      end
      {
        SourceTxn, 4'd1
      }, {
        SourceEvent, 4'd0
      } : begin
        key_mask  = KeyW'(field_mask) << 24;
        key_value = KeyW'(field_value) << 24;
      end
      {
        SourceTxn, 4'd2
      } : begin
        key_mask  = KeyW'(field_mask) << 16;
        key_value = KeyW'(field_value) << 16;
      end
      {
        SourceEvent, 4'd1
      } : begin
        key_mask  = KeyW'(field_mask) << 8;
        key_value = KeyW'(field_value) << 8;
      end
      default: begin
        key_mask  = KeyW'(field_mask);
        key_value = KeyW'(field_value);
      end
    endcase
  end

  assign compile_accept1 = ~key_mask | key_value;
  assign compile_accept0 = ~key_value;
  assign compile_never   = !field_listed || |(compile_value & compile_mask & ~width_mask);

  // Build the record and event keys in the layout the compiler uses
  /* verilator lint_off UNUSEDSIGNAL */
  flit_rec_t            record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [KeyW-1:0] record_key;
  logic      [KeyW-1:0] event_key;

  // The matchers hold their records at zero between pulses, so one OR merges the directions
  assign record = match_rec[0] | match_rec[1];

  assign record_key = {
    record.replay_class,
    record.status,
    record.hdr.ftype,
    record.hdr.replay,
    record.hdr.nak,
    record.hdr.seq,
    record.hdr.ack,
    record.hdr.start
  };

  always_comb begin
    event_key = '0;
    event_key[29:24] = merge_trig_event.code;
    event_key[8+:SeqW] = merge_trig_event.seq;
    event_key[7:0] = merge_trig_event.count;
  end

  // Compare every item with every comparator; a key bit passes when its accept bit for that value is set
  logic [Comparators-1:0] match_d;

  for (genvar c = 0; c < Comparators; c++) begin : g_cmp
    logic [NumDir-1:0] dir_ok;
    logic [NumDir-1:0] txn_hit;
    logic              record_hit;
    logic              event_hit;
    logic              hit;

    for (genvar d = 0; d < NumDir; d++) begin : g_dir
      logic [CheckSlots-1:0] slot_hit;

      assign dir_ok[d] = (cmp_dir[c] == DirEither) || (cmp_dir[c] == 2'(d));

      for (genvar s = 0; s < CheckSlots; s++) begin : g_slot
        logic [TxnW-1:0] bit_ok;

        for (genvar b = 0; b < TxnW; b++) begin : g_bit
          assign bit_ok[b] = check_trig_txn[d].hdr[s][b] ? cmp_accept1[c][b] : cmp_accept0[c][b];
        end

        assign slot_hit[s] = check_trig_txn[d].valid[s] && (&bit_ok);
      end

      assign txn_hit[d] = dir_ok[d] && (|slot_hit);
    end

    assign record_hit = record.valid && dir_ok[record.dir] &&
        (&((record_key & cmp_accept1[c]) | (~record_key & cmp_accept0[c])));
    assign event_hit = merge_trig_event.valid && dir_ok[merge_trig_event.dir] &&
        (&((event_key & cmp_accept1[c]) | (~event_key & cmp_accept0[c])));

    always_comb begin
      case (cmp_source[c])
        SourceRecord: hit = record_hit;
        SourceTxn:    hit = |txn_hit;
        SourceEvent:  hit = event_hit;
        default:      hit = 1'b0;
      endcase
    end

    assign match_d[c] = hit && !cmp_never[c];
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
