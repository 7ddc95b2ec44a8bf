// Replay matcher proof properties in simulation

module blm_replay_match_fv_tb;

  timeunit 1ps; timeprecision 1ps;

  import blm_pkg::*;
  import blm_replay_match_fv_pkg::*;

  localparam int unsigned HalfPeriodPs = 1176;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned ReportCycles = 10000;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  match_choice_t              choose;
  seq_t          [NumDir-1:0] sent_q;
  seq_t          [NumDir-1:0] acked_q;
  int unsigned                beats_left;
  int unsigned                replays      [4];
  int unsigned                duplicates;
  int unsigned                flushes;
  int unsigned                losses;
  logic                       known;

  always #(HalfPeriodPs) clk = ~clk;

  blm_replay_match_fv u_harness (
      .clk   (clk),
      .rst_n (rst_n),
      .choose(choose)
  );

  function automatic int unsigned chance(input int unsigned range);
    return $urandom_range(range - 1);
  endfunction

  // Draw one cycle's choices from transmitters that number and resend flits
  task automatic draw();
    match_choice_t next;
    dir_t dir;
    int unsigned pick;

    next = '0;
    dir = dir_t'($urandom());
    next.dir = dir;
    next.start = beats_left == 0 && chance(10) < 8;
    next.flush = chance(5000) == 0;
    next.seq_en = chance(10) != 0;

    // Lose the tracker's state now and then, and place it again a little later
    if (known ? chance(3000) == 0 : chance(40) == 0) known = !known;
    next.known = known;
    pick = chance(100);
    if (pick < 8) begin
      next.kind = KindBad;
      next.seq  = seq_t'($urandom());
    end else if (pick < 13) begin
      next.kind = KindIdle;
    end else if (pick < 14) begin
      next.kind = KindReserved;
    end else if (pick < 55) begin
      next.kind = KindNew;
      next.seq = sent_q[dir];
      next.replay = chance(10) == 0;
      next.seed = chance(500) == 0;
      next.unsent = chance(20) == 0;
    end else begin
      next.kind = 3'd4;
      next.seq = sent_q[dir] - seq_t'(1 + chance(8));
      next.replay = chance(10) != 0;
    end
    next.signature = next.seq[1:0] ^ ((chance(30) == 0) ? 2'd1 : 2'd0);
    next.ack = acked_q[~dir];
    if (chance(8) == 0) next.nak = (chance(2) != 0) ? NAK_SELECTIVE : NAK_GOBACK;
    choose <= next;

    // Follow the beats of the flit in progress
    if (next.flush) begin
      beats_left = 0;
    end else if (next.start) begin
      beats_left = BeatsPerFlit - 1;
    end else if (beats_left != 0) begin
      beats_left--;
    end
    if (next.start && next.kind == KindNew) sent_q[dir] <= sent_q[dir] + 1'b1;

    // Acknowledge in order and never past the last flit sent
    if (next.start && acked_q[~dir] != sent_q[~dir] - 1'b1 && chance(10) < 4) begin
      acked_q[~dir] <= acked_q[~dir] + 1'b1;
    end
  endtask

  // Count what the harness sees
  always @(posedge clk) begin
    if (rst_n && u_harness.match_host_replay.valid) begin
      replays[u_harness.match_host_replay.replay_class] <= replays[u_harness.match_host_replay.replay_class] + 1;
    end
    if (rst_n && u_harness.match_rec.valid && u_harness.match_rec.rec_class == REC_DUPLICATE) begin
      duplicates <= duplicates + 1;
    end
    if (rst_n && choose.flush) flushes <= flushes + 1;
    if (rst_n && u_harness.ref_lost) losses <= losses + 1;
  end

  initial begin
    choose = '0;
    choose.timeout = 4'($urandom_range(15, 4));
    sent_q = '0;
    acked_q = '1;
    beats_left = 0;
    replays = '{default: 0};
    duplicates = 0;
    flushes = 0;
    losses = 0;
    known = 1'b1;
    $display("fv_tb: no-replay timeout %0d cycles", choose.timeout);

    // Reset
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Run
    for (int unsigned cycle = 1; cycle <= Cycles; cycle++) begin
      @(posedge clk);
      draw();
      if (cycle % ReportCycles == 0) begin
        $display("fv_tb: cycle %0d, selective %0d, go-back %0d, timeout %0d, duplicates %0d",
                 cycle, replays[REPLAY_SELECTIVE], replays[REPLAY_GOBACK], replays[REPLAY_TIMEOUT],
                 duplicates);
      end
    end

    // Check that the run exercised the properties
    if (replays[REPLAY_SELECTIVE] == 0) $error("fv_tb: no selective replay");
    if (replays[REPLAY_GOBACK] == 0) $error("fv_tb: no go-back replay");
    if (replays[REPLAY_TIMEOUT] == 0) $error("fv_tb: no timeout replay");
    if (duplicates == 0) $error("fv_tb: no duplicate");
    if (losses == 0) $error("fv_tb: no lost state");
    $display("fv_tb: %0d flushes, %0d lost states", flushes, losses);
    $display("TEST PASSED");
    $finish;
  end

endmodule
