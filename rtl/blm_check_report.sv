// Protocol checker event report of one direction

module blm_check_report
  import blm_pkg::*;
  import blm_check_pkg::*;
#(
    parameter blm_pkg::dir_t Dir = 1'b0
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   flush,
    input  ts_t    now,
    input  logic   flit_done,
    input  seq_t   flit_seq,
    input  stamp_t flit_stamp,
    input  count_t flit_overrun,
    input  logic   [3:0] credit_fail,
    input  logic   [3:0] reuse_fail,
    input  logic   [3:0] unexpected_fail,
    input  logic   [3:0] length_fail,
    input  logic   park_event_valid,
    input  event_code_e park_event_code,
    input  seq_t   park_event_seq,
    input  stamp_t park_event_stamp,
    input  logic   length_event_valid,
    input  seq_t   length_event_seq,
    input  stamp_t length_event_stamp,
    input  logic   [1:0] length_pending,
    output logic   summary_busy,
    output logic   park_ready,
    output event_t check_event
);

  localparam int unsigned Codes = 5;

  localparam event_code_e [Codes-1:0] SummaryCode = '{
      EV_LENGTH_ERROR,
      EV_UNEXPECTED_COMPLETION,
      EV_TAG_REUSE,
      EV_CREDIT_OVERFLOW,
      EV_CHECK_OVERRUN
  };

  count_t [Codes-1:1] total_q;
  count_t [Codes-1:0] total_now;
  count_t [Codes-1:0] summary_count_q;
  logic   [Codes-1:0] summary_pending_q;
  seq_t               summary_seq_q;
  stamp_t             summary_stamp_q;
  logic   [Codes-1:0] summary_take;

  typedef struct packed {
    event_code_e code;
    seq_t        seq;
    stamp_t      stamp;
  } park_event_t;

  localparam int unsigned ParkEvents = 4;
  localparam int unsigned ParkPtrW = $clog2(ParkEvents);

  park_event_t [ParkEvents-1:0] park_fifo_q;
  logic        [  ParkPtrW-1:0] park_read_q;
  logic        [  ParkPtrW-1:0] park_write_q;
  logic        [    ParkPtrW:0] park_count_q;
  logic                         park_valid;
  park_event_t                  park_head;
  logic        [           1:0] park_pushes;

  function automatic count_t add_saturate(input count_t total, input logic [3:0] more);
    logic [CountW:0] sum;
    sum = {1'b0, total} + (CountW + 1)'(more);
    return sum[CountW] ? '1 : sum[CountW-1:0];
  endfunction

  // Count this flit's violations so far
  always_comb begin
    total_now[0] = flit_overrun;
    total_now[1] = add_saturate(total_q[1], credit_fail);
    total_now[2] = add_saturate(total_q[2], reuse_fail);
    total_now[3] = add_saturate(total_q[3], unexpected_fail);
    total_now[4] = add_saturate(total_q[4], length_fail);
  end

  // Send the lowest pending code of the summary
  always_comb begin
    summary_take = '0;
    for (int code = Codes - 1; code >= 0; code--) begin
      if (summary_pending_q[code]) begin
        summary_take = '0;
        summary_take[code] = 1'b1;
      end
    end
    if (park_valid) begin
      summary_take = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
      summary_count_q <= '0;
      summary_pending_q <= '0;
      summary_seq_q <= '0;
      summary_stamp_q <= '0;
    end else if (flush) begin
      total_q <= '0;
      summary_pending_q <= '0;
    end else if (flit_done) begin
      total_q <= '0;
      summary_count_q <= total_now;
      for (int code = 0; code < Codes; code++) begin
        summary_pending_q[code] <= total_now[code] != '0;
      end
      summary_seq_q   <= flit_seq;
      summary_stamp_q <= flit_stamp;
    end else begin
      total_q <= total_now[Codes-1:1];
      summary_pending_q <= summary_pending_q & ~summary_take;
    end
  end

  assign summary_busy = |summary_pending_q;

  // Queue the events of parked checks, which go out ahead of the summaries. A length event comes
  // from a decision two cycles older than a decision event of the same cycle, so it goes first.
  assign park_valid = park_count_q != '0;
  assign park_head = park_fifo_q[park_read_q];
  assign park_pushes = 2'(length_event_valid) + 2'(park_event_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_fifo_q  <= '0;
      park_read_q  <= '0;
      park_write_q <= '0;
      park_count_q <= '0;
    end else if (flush) begin
      park_read_q  <= '0;
      park_write_q <= '0;
      park_count_q <= '0;
    end else begin
      if (length_event_valid) begin
        park_fifo_q[park_write_q] <= '{
            code: EV_LENGTH_ERROR,
            seq: length_event_seq,
            stamp: length_event_stamp
        };
      end
      if (park_event_valid) begin
        park_fifo_q[park_write_q+ParkPtrW'(length_event_valid)] <= '{
            code: park_event_code,
            seq: park_event_seq,
            stamp: park_event_stamp
        };
      end
      park_write_q <= park_write_q + ParkPtrW'(park_pushes);
      park_read_q  <= park_read_q + ParkPtrW'(park_valid);
      park_count_q <= park_count_q + (ParkPtrW + 1)'(park_pushes) - (ParkPtrW + 1)'(park_valid);
    end
  end

  // Take a new decision only while its event and those still owed by earlier decisions fit
  assign park_ready = park_count_q + (ParkPtrW + 1)'(length_pending) <
      (ParkPtrW + 1)'(ParkEvents - 1);

  always_comb begin
    check_event = '0;
    check_event.dir = Dir;
    if (park_valid) begin
      check_event.valid = 1'b1;
      check_event.code = park_head.code;
      check_event.seq = park_head.seq;
      check_event.count = 8'd1;
      check_event.ts = stamp_to_ts(park_head.stamp, now);
    end else if (|summary_take) begin
      check_event.valid = 1'b1;
      check_event.seq = summary_seq_q;
      check_event.ts = stamp_to_ts(summary_stamp_q, now);
      for (int code = 0; code < Codes; code++) begin
        if (summary_take[code]) begin
          check_event.code  = SummaryCode[code];
          check_event.count = summary_count_q[code];
        end
      end
    end
  end

endmodule
