// Protocol checker parked checks of one direction

module blm_check_park
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        flush,
    input  logic                        push,
    input  park_entry_t                 push_entry,
    input  flit_end_t                   own_end,
    input  stamp_t                      other_watermark,
    input  logic                        other_head_valid,
    input  stamp_t                      other_head_stamp,
    input  logic                        decide_ready,
    output logic                        full,
    output logic                        decide,
    output park_entry_t                 head,
    output logic        [ParkDepth-1:0] entry_valid,
    output stamp_t      [ParkDepth-1:0] entry_stamp,
    output logic        [ParkDepth-1:0] entry_known,
    output logic        [ParkDepth-1:0] entry_tag_check,
    output logic                        head_valid,
    output logic                        head_ready
);

  localparam int unsigned PtrW = $clog2(ParkDepth);

  park_entry_t [ParkDepth-1:0] entry_q;
  flit_time_t  [ParkDepth-1:0] arrival_q;
  logic        [ParkDepth-1:0] entry_write;
  logic        [ParkDepth-1:0] valid_q;
  logic        [     PtrW-1:0] head_q;
  logic        [     PtrW-1:0] tail_q;
  logic                        blocked;
  logic                        ready_q;
  logic        [     PtrW-1:0] next_head;
  flit_time_t                  next_arrival;

  assign head = entry_q[head_q];
  assign full = &valid_q;
  assign entry_valid = valid_q;

  always_comb begin
    for (int index = 0; index < ParkDepth; index++) begin
      entry_stamp[index] = entry_q[index].arrival.stamp;
      entry_known[index] = entry_q[index].arrival.known;
      entry_tag_check[index] = entry_q[index].kind != PARK_CREDIT;
    end
  end

  // Let the older of the two heads go first. Only the heads are compared, because a queue's
  // later entry can be older than its head after a replay, and waiting for it could deadlock.
  assign head_valid = valid_q[head_q];

  // Register the readiness of the entry that heads the queue in the next cycle, so a decision
  // starts from flops and one can follow another in the next cycle
  assign next_head = decide ? head_q + 1'b1 : head_q;
  assign next_arrival = entry_q[next_head].arrival;
  assign blocked = other_head_valid && stamp_lt(other_head_stamp, next_arrival.stamp);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= !flush && valid_q[next_head] && next_arrival.known &&
          stamp_le(next_arrival.stamp, other_watermark) && !blocked;
    end
  end

  assign head_ready = ready_q && valid_q[head_q];
  assign decide = head_ready && decide_ready;

  // Write a pushed entry through its own clock gate, so the push does not fan out to every bit.
  // The arrival time is kept apart because a flit end can fill it in later.
  for (genvar index = 0; index < ParkDepth; index++) begin : g_entry
    logic entry_clk;
    park_entry_t body_q;

    assign entry_write[index] = push && !full && tail_q == PtrW'(index);

    blm_clock_gate u_gate (
        .clk    (clk),
        .en     (entry_write[index]),
        .test_en(1'b0),
        .gclk   (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      body_q <= push_entry;
    end

    always_comb begin
      entry_q[index] = body_q;
      entry_q[index].arrival = arrival_q[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_q <= '0;
      valid_q   <= '0;
      head_q    <= '0;
      tail_q    <= '0;
    end else if (flush) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      // Fill in arrival times as flits end
      for (int index = 0; index < ParkDepth; index++) begin
        if (own_end.valid && valid_q[index] && !arrival_q[index].known &&
            entry_q[index].slot == own_end.slot) begin
          arrival_q[index] <= '{known: 1'b1, stamp: own_end.stamp};
        end
      end
      if (decide) begin
        valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      if (push && !full) begin
        arrival_q[tail_q] <= push_entry.arrival;
        if (own_end.valid && !push_entry.arrival.known && push_entry.slot == own_end.slot) begin
          arrival_q[tail_q] <= '{known: 1'b1, stamp: own_end.stamp};
        end
        valid_q[tail_q] <= 1'b1;
        tail_q <= tail_q + 1'b1;
      end
    end
  end

endmodule
