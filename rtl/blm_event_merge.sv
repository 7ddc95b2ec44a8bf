// Event merger

module blm_event_merge
  import blm_pkg::*;
#(
    parameter int unsigned               Sources                = 16,
    parameter logic        [Sources-1:0] TimeoutSource          = '0,
    parameter logic        [Sources-1:0] SourceMerge            = '1,
    parameter int unsigned               SourceDepth  [Sources] = '{default: 2},
    // Code bits that each source can vary and the value of the others, and the sources whose
    // direction is fixed, with that direction. A queue stores only what its source can vary.
    parameter logic        [        5:0] SourceCodeMask[Sources] = '{default: '1},
    parameter logic        [        5:0] SourceCodeBase[Sources] = '{default: '0},
    parameter logic        [Sources-1:0] SourceDirFixed         = '0,
    parameter logic        [Sources-1:0] SourceDir              = '0,
    // Sources whose events always leave within 2^15 cycles of their ts keep only its low 16 bits
    parameter logic        [Sources-1:0] SourceShortTs          = '0
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  ts_t                  now,
    input  event_t [Sources-1:0] unit_merge_event,
    output event_t               merge_host_event,
    output logic   [Sources-1:0] merge_regs_lost
);

  localparam int unsigned MaxDepth = 4;
  localparam int unsigned FillW = $clog2(MaxDepth + 1);
  localparam int unsigned CountW = 8;
  localparam logic [CountW-1:0] CountMax = '1;

  // Queues keep the low half of the timestamp and take the high half from now on the way out
  localparam int unsigned StoredTsW = 32;
  localparam int unsigned ShortTsW = 16;

  // Merge a repeat into the newest entry only within one flit time of the shared engine
  localparam int unsigned FlitCycles = BeatsPerFlit;
  localparam int unsigned WindowW = $clog2(FlitCycles);

  typedef struct packed {
    event_code_e code;
    dir_t        dir;
    seq_t        seq;
  } key_t;

  typedef struct packed {
    key_t                 key;
    logic [StoredTsW-1:0] ts;
  } entry_t;

  localparam int unsigned KeyW = $bits(key_t);

  logic   [      Sources-1:0]             queue_busy;
  logic   [      Sources-1:0]             push;
  logic   [      Sources-1:0]             repeat_seen;
  logic   [      Sources-1:0]             coalesce;
  logic   [      Sources-1:0]             lost;
  logic   [      Sources-1:0][ FillW-1:0] fill;
  entry_t [      Sources-1:0]             head_entry;
  logic   [      Sources-1:0][CountW-1:0] head_count;

  logic   [      Sources-1:0]             flit_request;
  logic   [      Sources-1:0]             request;
  logic   [      Sources-1:0]             upper_request;
  logic   [      Sources-1:0]             grant;
  logic   [      Sources-1:0]             priority_q;
  entry_t                                 selected_entry;
  logic   [       CountW-1:0]             selected_count;
  logic                                   wrapped;
  logic                                   short_wrapped;
  logic                                   selected_short;
  logic   [StoredTsW-ShortTsW-1:0]          now_middle_before;
  logic   [        StoredTsW-1:0]           selected_low;
  logic   [TsW-StoredTsW-1:0]             now_high_before;
  ts_t                                    selected_ts;
  event_t                                 selected;
  event_t                                 merge_host_event_n_q;
  logic   [      Sources-1:0]             merge_regs_lost_n_q;

  // Isolate the lowest set bit
  function automatic logic [Sources-1:0] lowest_one(input logic [Sources-1:0] bits);
    return bits & (~bits + Sources'(1));
  endfunction

  for (genvar s = 0; s < Sources; s++) begin : g_source
    localparam int unsigned Depth = SourceDepth[s];
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
    localparam logic [PtrW-1:0] LastRow = PtrW'(Depth - 1);
    localparam int unsigned Rows = 1 << PtrW;
    localparam int unsigned QueueFillW = $clog2(Depth + 1);
    localparam logic [KeyW-1:0] KeyMask = {SourceCodeMask[s], !SourceDirFixed[s], {SeqW{1'b1}}};
    localparam logic [KeyW-1:0] KeyBase = {SourceCodeBase[s] & ~SourceCodeMask[s], SourceDir[s], SeqW'(0)};
    localparam int unsigned SourceTsW = SourceShortTs[s] ? ShortTsW : StoredTsW;
    localparam int unsigned StoredBits = $countones(KeyMask);
    localparam int unsigned StoredKeyW = (StoredBits > 0) ? StoredBits : 1;

    // Give every pointer value a row, the ones past the depth reading 0, so no select runs off
    // the end of the array
    entry_t                row_q        [Rows];
    logic [StoredKeyW-1:0] row_key_q    [Rows];
    logic [StoredKeyW-1:0] stored_key;
    logic   [ CountW-1:0] count_q      [Rows];
    logic   [   PtrW-1:0] write_ptr_q;
    logic   [   PtrW-1:0] read_ptr_q;
    logic   [   PtrW-1:0] tail_ptr;
    logic   [ QueueFillW-1:0] fill_q;
    logic   [WindowW-1:0] window_q;
    event_t               incoming;
    key_t                 incoming_key;
    logic                 popped;
    logic                 full;
    logic                 tail_open;
    logic                 tail_match;
    logic   [   CountW:0] count_sum;
    logic   [ CountW-1:0] merged_count;
    logic   [ CountW-1:0] row_count;
    logic   [  Depth-1:0] row_write;
    logic   [  Depth-1:0] count_write;

    if (Depth < 1 || Depth > MaxDepth) begin : g_depth_check
      $error("blm_event_merge: source %0d has depth %0d, outside 1 to %0d", s, Depth, MaxDepth);
    end

    assign incoming = unit_merge_event[s];
    assign popped = grant[s];
    assign full = fill_q == QueueFillW'(Depth);
    assign tail_ptr = (write_ptr_q == '0) ? LastRow : write_ptr_q - PtrW'(1);
    assign incoming_key = '{code: incoming.code, dir: incoming.dir, seq: incoming.seq};

    // Pack the varying key bits, low bit first
    always_comb begin
      int unsigned position;
      position   = 0;
      stored_key = '0;
      for (int unsigned b = 0; b < KeyW; b++) begin
        if (KeyMask[b]) begin
          stored_key[position] = incoming_key[b];
          position++;
        end
      end
    end

    // Merge with the newest entry unless it leaves in this cycle. A queue without merge logic
    // gives a repeat its own entry or loses it, as any other event.
    assign tail_open = (fill_q != '0) && (window_q != '0) && !(popped && fill_q == QueueFillW'(1));
    assign tail_match = row_key_q[tail_ptr] == stored_key;
    assign repeat_seen[s] = incoming.valid && tail_open && tail_match;
    assign coalesce[s] = SourceMerge[s] && repeat_seen[s];

    // Take a new entry, using the room a pop makes in the same cycle
    assign push[s] = incoming.valid && !coalesce[s] && (!full || popped);
    assign lost[s] = incoming.valid && !coalesce[s] && !push[s];

    assign count_sum = {1'b0, count_q[tail_ptr]} + {1'b0, incoming.count};
    assign merged_count = count_sum[CountW] ? CountMax : count_sum[CountW-1:0];
    assign row_count = coalesce[s] ? merged_count : incoming.count;

    // Sources without merge logic always send a count of 1, so their rows keep no count
    if (!SourceMerge[s]) begin : g_unused_count
      logic unused_count;
      assign unused_count = ^{row_count, count_write};
    end

    // Move the pointers and the fill level
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr_q <= '0;
      end else if (push[s]) begin
        write_ptr_q <= (write_ptr_q == LastRow) ? '0 : write_ptr_q + PtrW'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ptr_q <= '0;
      end else if (popped) begin
        read_ptr_q <= (read_ptr_q == LastRow) ? '0 : read_ptr_q + PtrW'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_q <= '0;
      end else if (push[s] != popped) begin
        fill_q <= push[s] ? fill_q + QueueFillW'(1) : fill_q - QueueFillW'(1);
      end
    end

    // Open the merge window on a new entry and close it on a flush
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_q <= '0;
      end else if (flush) begin
        window_q <= '0;
      end else if (push[s]) begin
        window_q <= WindowW'(FlitCycles - 1);
      end else if (window_q != '0) begin
        window_q <= window_q - WindowW'(1);
      end
    end

    // Store rows through gated clocks, with a separate gate for the count of the newest row
    for (genvar i = 0; i < Depth; i++) begin : g_row
      logic                  row_clk;
      logic [StoredKeyW-1:0] key_q;
      logic [     SourceTsW-1:0] ts_q;
      key_t                  row_key;

      assign row_write[i]   = push[s] && (write_ptr_q == PtrW'(i));
      assign count_write[i] = row_write[i] || (coalesce[s] && (tail_ptr == PtrW'(i)));

      blm_clock_gate u_row_gate (
          .clk    (clk),
          .en     (row_write[i]),
          .test_en(1'b0),
          .gclk   (row_clk)
      );

      always_ff @(posedge row_clk) begin
        ts_q <= incoming.ts[SourceTsW-1:0];
      end

      if (StoredBits > 0) begin : g_key
        always_ff @(posedge row_clk) begin
          key_q <= stored_key;
        end
      end else begin : g_fixed_key
        assign key_q = '0;
      end

      assign row_key_q[i] = key_q;

      // Unpack the key, taking the fixed bits from the base
      always_comb begin
        int unsigned position;
        position = 0;
        row_key  = KeyBase;
        for (int unsigned b = 0; b < KeyW; b++) begin
          if (KeyMask[b]) begin
            row_key[b] = key_q[position];
            position++;
          end
        end
      end

      assign row_q[i] = '{key: row_key, ts: StoredTsW'(ts_q)};

      if (SourceMerge[s]) begin : g_count
        logic              count_clk;
        logic [CountW-1:0] entry_count_q;

        blm_clock_gate u_count_gate (
            .clk    (clk),
            .en     (count_write[i]),
            .test_en(1'b0),
            .gclk   (count_clk)
        );

        always_ff @(posedge count_clk) begin
          entry_count_q <= row_count;
        end

        assign count_q[i] = entry_count_q;
      end else begin : g_count_one
        assign count_q[i] = CountW'(1);
      end
    end

    assign fill[s] = FillW'(fill_q);
    assign queue_busy[s] = fill_q != '0;
    for (genvar i = Depth; i < Rows; i++) begin : g_spare
      assign row_q[i]   = '0;
      assign row_key_q[i] = '0;
      assign count_q[i] = '0;
    end

    assign head_entry[s] = row_q[read_ptr_q];
    assign head_count[s] = count_q[read_ptr_q];
  end

  // Serve flit-shown queues round robin, timeout queues only when those are empty
  assign flit_request = queue_busy & ~TimeoutSource;
  assign request = (flit_request != '0) ? flit_request : queue_busy;
  assign upper_request = request & priority_q;
  assign grant = (upper_request != '0) ? lowest_one(upper_request) : lowest_one(request);

  // Give priority to the queues above the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_q <= '1;
    end else if (request != '0) begin
      priority_q <= ~((grant << 1) - Sources'(1));
    end
  end

  // Select the granted head
  always_comb begin
    selected_entry = '0;
    selected_count = '0;
    for (int unsigned s = 0; s < Sources; s++) begin
      selected_entry = selected_entry | (head_entry[s] & {$bits(entry_t) {grant[s]}});
      selected_count = selected_count | (head_count[s] & {CountW{grant[s]}});
    end
  end

  // Widen a short timestamp to the low half first, with bits 31:16 from now and one less when
  // its low bits have wrapped since. Both compares take the selected entry directly, and the
  // decrements take only now, to keep them off the path through the arbiter.
  assign selected_short = (grant & SourceShortTs) != '0;
  assign short_wrapped = selected_entry.ts[ShortTsW-1:0] > now[ShortTsW-1:0];
  assign now_middle_before = now[StoredTsW-1:ShortTsW] - (StoredTsW - ShortTsW)'(1);
  assign selected_low = selected_short
      ? {short_wrapped ? now_middle_before : now[StoredTsW-1:ShortTsW],
         selected_entry.ts[ShortTsW-1:0]}
      : selected_entry.ts;

  // Rebuild the high half of the timestamp, one less when the low half has wrapped since
  assign wrapped = selected_short ? (short_wrapped && (now[StoredTsW-1:ShortTsW] == '0))
      : (selected_entry.ts > now[StoredTsW-1:0]);
  assign now_high_before = now[TsW-1:StoredTsW] - (TsW - StoredTsW)'(1);
  assign selected_ts = (grant == '0) ? '0
      : {wrapped ? now_high_before : now[TsW-1:StoredTsW], selected_low};

  assign selected = '{
          valid: grant != '0,
          code: selected_entry.key.code,
          dir: selected_entry.key.dir,
          seq: selected_entry.key.seq,
          count: selected_count,
          ts: selected_ts
      };

  // Register the merged event and the losses inverted, so the outputs come straight from the
  // flops' inverted outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_host_event_n_q <= '1;
      merge_regs_lost_n_q  <= '1;
    end else begin
      merge_host_event_n_q <= ~selected;
      merge_regs_lost_n_q  <= ~lost;
    end
  end

  assign merge_host_event = ~merge_host_event_n_q;
  assign merge_regs_lost  = ~merge_regs_lost_n_q;

endmodule
