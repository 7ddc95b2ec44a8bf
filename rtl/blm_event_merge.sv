// Event merger

module blm_event_merge
  import blm_pkg::*;
#(
    parameter int unsigned               Sources       = 6,
    parameter logic        [Sources-1:0] TimeoutSource = '0
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 flush,
    input  event_t [Sources-1:0] unit_merge_event,
    output event_t               merge_host_event,
    output logic   [Sources-1:0] merge_regs_lost
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned PtrW = $clog2(QueueDepth);
  localparam int unsigned FillW = PtrW + 1;
  localparam int unsigned CountW = 8;
  localparam logic [CountW-1:0] CountMax = '1;

  // Merge a repeat into the newest entry only within one flit time of the shared engine
  localparam int unsigned FlitCycles = BeatsPerFlit;
  localparam int unsigned WindowW = $clog2(FlitCycles);

  typedef struct packed {
    event_code_e code;
    dir_t        dir;
    seq_t        seq;
  } key_t;

  typedef struct packed {
    key_t key;
    ts_t  ts;
  } entry_t;

  logic   [Sources-1:0]             queue_busy;
  logic   [Sources-1:0]             push;
  logic   [Sources-1:0]             coalesce;
  logic   [Sources-1:0]             lost;
  logic   [Sources-1:0][ FillW-1:0] fill;
  entry_t [Sources-1:0]             head_entry;
  logic   [Sources-1:0][CountW-1:0] head_count;

  logic   [Sources-1:0]             flit_request;
  logic   [Sources-1:0]             request;
  logic   [Sources-1:0]             upper_request;
  logic   [Sources-1:0]             grant;
  logic   [Sources-1:0]             priority_q;
  entry_t                           selected_entry;
  logic   [ CountW-1:0]             selected_count;
  event_t                           selected;
  event_t                           merge_host_event_q;
  logic   [Sources-1:0]             merge_regs_lost_q;

  // Isolate the lowest set bit
  function automatic logic [Sources-1:0] lowest_one(input logic [Sources-1:0] bits);
    return bits & (~bits + Sources'(1));
  endfunction

  for (genvar s = 0; s < Sources; s++) begin : g_source
    entry_t                  row_q        [QueueDepth];
    logic   [    CountW-1:0] count_q      [QueueDepth];
    logic   [      PtrW-1:0] write_ptr_q;
    logic   [      PtrW-1:0] read_ptr_q;
    logic   [      PtrW-1:0] tail_ptr;
    logic   [     FillW-1:0] fill_q;
    logic   [   WindowW-1:0] window_q;
    event_t                  incoming;
    key_t                    incoming_key;
    key_t                    tail_key;
    logic                    popped;
    logic                    tail_open;
    logic                    tail_match;
    logic   [      CountW:0] count_sum;
    logic   [    CountW-1:0] merged_count;
    logic   [    CountW-1:0] row_count;
    logic   [QueueDepth-1:0] row_write;
    logic   [QueueDepth-1:0] count_write;

    assign incoming = unit_merge_event[s];
    assign popped = grant[s];
    assign tail_ptr = write_ptr_q - PtrW'(1);
    assign incoming_key = '{code: incoming.code, dir: incoming.dir, seq: incoming.seq};
    assign tail_key = row_q[tail_ptr].key;

    // Merge with the newest entry unless it leaves in this cycle
    assign tail_open = (fill_q != '0) && (window_q != '0) && !(popped && fill_q == FillW'(1));
    assign tail_match = tail_key == incoming_key;
    assign coalesce[s] = incoming.valid && tail_open && tail_match;

    // Take a new entry, using the room a pop makes in the same cycle
    assign push[s] = incoming.valid && !coalesce[s] && ((fill_q != FillW'(QueueDepth)) || popped);
    assign lost[s] = incoming.valid && !coalesce[s] && !push[s];

    assign count_sum = {1'b0, count_q[tail_ptr]} + {1'b0, incoming.count};
    assign merged_count = count_sum[CountW] ? CountMax : count_sum[CountW-1:0];
    assign row_count = coalesce[s] ? merged_count : incoming.count;

    // Move the pointers and the fill level
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr_q <= '0;
      end else if (push[s]) begin
        write_ptr_q <= write_ptr_q + PtrW'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ptr_q <= '0;
      end else if (popped) begin
        read_ptr_q <= read_ptr_q + PtrW'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_q <= '0;
      end else if (push[s] != popped) begin
        fill_q <= push[s] ? fill_q + FillW'(1) : fill_q - FillW'(1);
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
    for (genvar i = 0; i < QueueDepth; i++) begin : g_row
      logic                row_clk;
      logic                count_clk;
      entry_t              entry_q;
      logic   [CountW-1:0] entry_count_q;

      assign row_write[i]   = push[s] && (write_ptr_q == PtrW'(i));
      assign count_write[i] = row_write[i] || (coalesce[s] && (tail_ptr == PtrW'(i)));

      blm_clock_gate u_row_gate (
          .clk    (clk),
          .en     (row_write[i]),
          .test_en(1'b0),
          .gclk   (row_clk)
      );

      blm_clock_gate u_count_gate (
          .clk    (clk),
          .en     (count_write[i]),
          .test_en(1'b0),
          .gclk   (count_clk)
      );

      always_ff @(posedge row_clk) begin
        entry_q <= '{key: incoming_key, ts: incoming.ts};
      end

      always_ff @(posedge count_clk) begin
        entry_count_q <= row_count;
      end

      assign row_q[i]   = entry_q;
      assign count_q[i] = entry_count_q;
    end

    assign fill[s] = fill_q;
    assign queue_busy[s] = fill[s] != '0;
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

  assign selected = '{
          valid: grant != '0,
          code: selected_entry.key.code,
          dir: selected_entry.key.dir,
          seq: selected_entry.key.seq,
          count: selected_count,
          ts: selected_entry.ts
      };

  // Register the merged event and the losses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_host_event_q <= '0;
      merge_regs_lost_q  <= '0;
    end else begin
      merge_host_event_q <= selected;
      merge_regs_lost_q  <= lost;
    end
  end

  assign merge_host_event = merge_host_event_q;
  assign merge_regs_lost  = merge_regs_lost_q;

endmodule
