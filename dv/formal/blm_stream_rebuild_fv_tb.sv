// Stream rebuilder proof properties in simulation

module blm_stream_rebuild_fv_tb;

  timeunit 1ps; timeprecision 1ps;

  import blm_pkg::*;
  import blm_fv_pkg::*;

  localparam int unsigned HalfPeriodPs = 1176;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned ReportCycles = 10000;
  localparam int unsigned ReleaseBound = 24;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  choice_t                  choose;
  watch_t                   watch_choice;
  seq_t        [NumDir-1:0] sent_q;
  seq_t        [NumDir-1:0] lost_q;
  logic        [NumDir-1:0] lost_valid_q;
  int unsigned              beats_left;
  int unsigned              delivered;
  int unsigned              gaps;
  int unsigned              realigns;
  int unsigned              watched;
  int unsigned              flushes;

  always #(HalfPeriodPs) clk = ~clk;

  blm_stream_rebuild_owner_fv u_owner (
      .clk   (clk),
      .rst_n (rst_n),
      .choose(choose)
  );

  blm_stream_rebuild_order_fv u_order (
      .clk   (clk),
      .rst_n (rst_n),
      .choose(choose)
  );

  blm_stream_rebuild_unique_fv u_unique (
      .clk   (clk),
      .rst_n (rst_n),
      .choose(choose)
  );

  blm_stream_rebuild_data_fv u_data (
      .clk         (clk),
      .rst_n       (rst_n),
      .choose      (choose),
      .watch_choice(watch_choice)
  );

  blm_stream_rebuild_progress_fv #(
      .Bound(ReleaseBound)
  ) u_progress (
      .clk   (clk),
      .rst_n (rst_n),
      .choose(choose)
  );

  function automatic int unsigned chance(input int unsigned range);
    return $urandom_range(range - 1);
  endfunction

  // Draw the choices of one cycle from transmitters that number, lose and resend flits
  task automatic draw();
    dir_t dir;
    int unsigned pick;
    choice_t next;

    next = '0;
    next.data = {16{$urandom()}};
    next.ts = {$urandom(), $urandom()};
    next.arrive = NumDir'($urandom());
    next.start = beats_left == 0 && chance(10) < 7;
    next.pause = chance(10) == 0;
    next.flush = chance(20000) == 0;
    dir = dir_t'($urandom());
    next.dir = dir;
    next.status = 2'($urandom());
    next.seed = chance(1000) == 0;
    next.place = chance(4) == 0;
    next.far = chance(8) == 0;
    next.nak = NAK_NONE;
    next.ack = sent_q[~dir] - seq_t'(12 + chance(24));
    pick = chance(100);
    if (pick < 5) begin
      next.kind = 3'd0;
      next.seq  = seq_t'($urandom());
    end else if (pick < 9) begin
      next.kind = 3'd1;
    end else if (pick < 10) begin
      next.kind = 3'd4;
    end else if (pick < 22) begin
      next.kind = 3'd3;
      next.seq  = lost_valid_q[dir] ? lost_q[dir] : sent_q[dir] - seq_t'(1 + chance(12));
    end else begin
      next.kind = 3'd2;
      next.seq  = sent_q[dir];
    end
    if (chance(40) == 0) begin
      next.nak = (chance(2) != 0) ? NAK_SELECTIVE : NAK_GOBACK;
    end
    choose <= next;

    // Follow the beats of the flit in progress
    if (next.flush) begin
      beats_left = 0;
    end else if (next.start) begin
      beats_left = BeatsPerFlit - 1;
    end else if (beats_left != 0) begin
      beats_left--;
    end

    // Number the next flit, and resend the last one lost at the monitor
    if (next.start && (next.kind == 3'd0 || next.kind == 3'd2)) begin
      sent_q[dir] <= sent_q[dir] + 1'b1;
    end
    if (next.start && next.kind == 3'd0) begin
      lost_q[dir] <= sent_q[dir];
      lost_valid_q[dir] <= 1'b1;
    end else if (next.start && next.kind == 3'd3) begin
      lost_valid_q[dir] <= 1'b0;
    end
  endtask

  // Count what the order harness sees
  always @(posedge clk) begin
    if (rst_n && u_order.stream.valid) begin
      if (u_order.stream.kind == STREAM_FLIT && u_order.stream.idx == 2'd3)
        delivered <= delivered + 1;
      if (u_order.stream.kind == STREAM_GAP) gaps <= gaps + 1;
      if (u_order.stream.kind == STREAM_GAP && u_order.stream.reason == GAP_REALIGN)
        realigns <= realigns + 1;
    end
    if (rst_n && u_data.watched_beat) watched <= watched + 1;
    if (rst_n && choose.flush) flushes <= flushes + 1;
  end

  initial begin
    choose = '0;
    sent_q = '0;
    beats_left = 0;
    lost_q = '0;
    lost_valid_q = '0;
    watch_choice = '0;
    watch_choice.seq = seq_t'($urandom());
    watch_choice.idx = beat_idx_t'($urandom());
    watch_choice.byte_index = 6'($urandom());
    watch_choice.value = 8'($urandom());
    $display("fv_tb: watching byte %0d of beat %0d of sequence %0d", watch_choice.byte_index,
             watch_choice.idx, watch_choice.seq);

    // Reset
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Run
    for (int unsigned cycle = 1; cycle <= Cycles; cycle++) begin
      @(posedge clk);
      draw();
      if (cycle % ReportCycles == 0) begin
        $display("fv_tb: cycle %0d, %0d flits, %0d gaps, %0d realigns, %0d watched beats", cycle,
                 delivered, gaps, realigns, watched);
      end
    end

    // Check that the run exercised the properties
    if (delivered < 1000) $error("fv_tb: only %0d flits delivered", delivered);
    if (gaps == 0) $error("fv_tb: no gap marker seen");
    if (watched == 0) $error("fv_tb: the watched byte was never delivered");
    $display("fv_tb: %0d flits, %0d gaps, %0d realigns, %0d flushes, %0d watched beats", delivered,
             gaps, realigns, flushes, watched);
    $display("TEST PASSED");
    $finish;
  end

endmodule
