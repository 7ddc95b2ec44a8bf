// Protocol checker event report of one direction

module blm_check_report
  import blm_pkg::*;
  import blm_check_pkg::*;
#(
    parameter blm_pkg::dir_t Dir = 1'b0
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  ts_t                      now,
    input  logic      [TsW-1:StampW] now_high_before,
    input  logic                     flit_end,
    input  wire_seq_t                flit_seq,
    input  stamp_t                   flit_stamp,
    input  count_t                   add_unchecked,
    input  logic      [         2:0] add_credit,
    input  logic      [         2:0] add_reuse,
    input  logic      [         2:0] add_unexpected,
    input  logic      [         2:0] add_length,
    input  logic      [         1:0] ends_in_flight,
    output logic                     room,
    output event_t                   check_event
);

  localparam int unsigned Codes = 5;
  localparam int unsigned DepthW = $clog2(ReportDepth + 1);

  typedef struct packed {
    wire_seq_t          seq;
    stamp_t             stamp;
    count_t [Codes-1:0] count;
  } report_t;

  localparam event_code_e CodeOrder[Codes] = '{
      EV_CHECK_OVERRUN,
      EV_CREDIT_OVERFLOW,
      EV_TAG_REUSE,
      EV_UNEXPECTED_COMPLETION,
      EV_LENGTH_ERROR
  };

  localparam int unsigned PointerW = $clog2(ReportDepth);

  count_t      [      Codes-1:0] acc_q;
  count_t      [      Codes-1:0] acc_next;
  report_t     [ReportDepth-1:0] queue_q;
  logic        [   PointerW-1:0] read_q;
  logic        [   PointerW-1:0] write_q;
  logic        [     DepthW-1:0] count_q;
  logic        [      Codes-1:0] shown_q;
  logic                          push;
  report_t                       head;
  logic        [      Codes-1:0] head_left;
  logic        [      Codes-1:0] head_pick;
  event_code_e                   head_event;
  count_t                        head_count;
  logic                          head_any;
  logic                          head_done;
  event_t                        event_q;
  stamp_t                        event_stamp_q;

  function automatic count_t add_saturate(input count_t base, input count_t amount);
    logic [CountW:0] total;
    total = (CountW + 1)'(base) + (CountW + 1)'(amount);
    return total[CountW] ? '1 : total[CountW-1:0];
  endfunction

  // Collect the violations of the current flit
  always_comb begin
    acc_next[0] = add_saturate(acc_q[0], add_unchecked);
    acc_next[1] = add_saturate(acc_q[1], count_t'(add_credit));
    acc_next[2] = add_saturate(acc_q[2], count_t'(add_reuse));
    acc_next[3] = add_saturate(acc_q[3], count_t'(add_unexpected));
    acc_next[4] = add_saturate(acc_q[4], count_t'(add_length));
  end

  assign room = (DepthW + 1)'(count_q) + (DepthW + 1)'(ends_in_flight) < (DepthW + 1)'(ReportDepth);

  // Show the head flit's codes in order, one a cycle, and mark each one shown
  assign head = queue_q[read_q];

  always_comb begin
    for (int code = 0; code < Codes; code++) begin
      head_left[code] = count_q != '0 && head.count[code] != '0 && !shown_q[code];
    end
    head_any   = 1'b0;
    head_pick  = '0;
    head_event = EV_NONE;
    head_count = '0;
    for (int code = 0; code < Codes; code++) begin
      if (head_left[code] && !head_any) begin
        head_any = 1'b1;
        head_pick[code] = 1'b1;
        head_event = CodeOrder[code];
        head_count = head.count[code];
      end
    end
    head_done = head_any && (head_left & ~head_pick) == '0;
  end

  // Show the event from a flop. Only the arrival stamp is held, and its upper time bits are
  // taken from now after the flop, which gives the same time for a stamp this recent.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
      event_stamp_q <= '0;
    end else if (head_any) begin
      event_q <= '{
          valid: 1'b1,
          code: head_event,
          dir: Dir,
          seq: seq_t'(head.seq),
          count: head_count,
          ts: '0
      };
      event_stamp_q <= head.stamp;
    end else begin
      event_q <= '0;
      event_stamp_q <= '0;
    end
  end

  always_comb begin
    check_event = event_q;
    if (event_q.valid) begin
      check_event.ts = {
        event_stamp_q > now[StampW-1:0] ? now_high_before : now[TsW-1:StampW], event_stamp_q
      };
    end
  end

  // Queue a flit with violations. The checker applies a flit's last group only when the queue
  // has room for it and for every flit end still on its way, so the queue is never full here. A
  // clear drops what was collected for a flit that a flush cut off, and keeps the queue.
  assign push = !clear && flit_end && acc_next != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else if (clear || flit_end) begin
      acc_q <= '0;
    end else begin
      acc_q <= acc_next;
    end
  end

  // Retire the head once its last code is shown
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
      shown_q <= '0;
    end else begin
      if (push) write_q <= write_q + 1'b1;
      if (head_done) read_q <= read_q + 1'b1;
      count_q <= count_q + DepthW'(push) - DepthW'(head_done);
      shown_q <= head_done ? '0 : shown_q | head_pick;
    end
  end

  // Store each flit through a clock gate of its own. An entry is read only while it is queued.
  for (genvar entry = 0; entry < ReportDepth; entry++) begin : g_entry
    logic    entry_clk;
    report_t stored_q;

    blm_clock_gate u_entry_gate (
        .clk    (clk),
        .en     (push && write_q == PointerW'(entry)),
        .test_en(1'b0),
        .gclk   (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      stored_q <= '{seq: flit_seq, stamp: flit_stamp, count: acc_next};
    end

    assign queue_q[entry] = stored_q;
  end

endmodule
