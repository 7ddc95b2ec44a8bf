// Gap declaration times

module blm_rebuild_stamp
  import blm_pkg::*;
#(
    localparam int unsigned StampW = 15,
    localparam int unsigned Depth = HoldSlots + 6,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned PlaceW = SeqW - 1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        flush,
    input  ts_t         now,
    input  seq_t        rebuild_stamp_expect,
    input  logic        rebuild_stamp_seed,
    input  logic        rebuild_stamp_realign,
    input  logic        rebuild_stamp_realign_pending,
    input  logic        rebuild_stamp_declare,
    input  seq_t        rebuild_stamp_declare_first,
    input  logic        rebuild_stamp_declare_lost,
    input  logic        rebuild_stamp_declare_opens,
    input  logic        rebuild_stamp_step,
    input  logic        rebuild_stamp_jump,
    input  seq_t        rebuild_stamp_jump_target,
    input  logic        rebuild_stamp_expect_move,
    input  logic        rebuild_stamp_active,
    input  seq_t        rebuild_stamp_run_first,
    input  gap_reason_e rebuild_stamp_reason,
    input  logic        rebuild_stamp_run_full,
    input  logic        rebuild_stamp_run_cut,
    input  logic        rebuild_stamp_emit,
    input  logic        rebuild_stamp_emit_run,
    output ts_t         stamp_rebuild_gap_ts,
    output seq_t        stamp_rebuild_next_ahead
);

  typedef logic [StampW-1:0] stamp_t;
  typedef logic [PlaceW-1:0] place_t;

  typedef struct packed {
    place_t first;
    stamp_t stamp;
  } entry_t;

  function automatic logic ahead_or_equal(input seq_t distance);
    return !distance[SeqW-1];
  endfunction

  entry_t [Depth-1:0] entry_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic [CountW-1:0] tail;
  stamp_t declared;
  place_t expect_place;
  logic declare_here;
  logic continues;
  logic push;
  logic push_q;
  seq_t push_first_q;
  stamp_t push_stamp_q;
  logic restart;
  logic pop;
  place_t second_ahead;
  place_t jump_ahead;
  entry_t pushed;
  stamp_t covering;
  logic run_start;
  logic run_open_q;
  logic cut_q;
  stamp_t run_stamp_q;
  stamp_t realign_stamp_q;
  stamp_t shown_realign_q;
  logic shown_is_realign_q;
  stamp_t shown_stamp;
  logic shown_wrapped;
  logic clearing;

  assign clearing = flush || rebuild_stamp_seed || rebuild_stamp_realign;

  // The point sees a decision one cycle after the decision cycle, which the stamp names
  assign declared = now[StampW-1:0] - 1'b1;
  assign expect_place = rebuild_stamp_expect[PlaceW-1:0];
  assign declare_here = rebuild_stamp_declare_first == rebuild_stamp_expect;

  // Merge a decision into the run before it when its first position continues an owed run of the
  // same reason whose marker is not shown yet. Its positions then never start a run of their own.
  always_comb begin
    continues = !rebuild_stamp_declare_opens;
    if (declare_here) begin
      continues = continues && rebuild_stamp_active && !rebuild_stamp_run_full && !rebuild_stamp_emit &&
          (rebuild_stamp_reason == (rebuild_stamp_declare_lost ? GAP_LOST : GAP_OVERFLOW));
    end
  end

  assign push = rebuild_stamp_declare && !continues;

  // Stage the entry for a cycle to keep the decision off the queue's enables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= push && !clearing;
    end
  end

  always_ff @(posedge clk) begin
    push_first_q <= rebuild_stamp_declare_first;
    push_stamp_q <= declared;
  end

  // A staged entry whose first position E has reached replaces the queue, since every queued entry
  // then starts before it
  assign restart = push_q && ahead_or_equal(seq_diff(rebuild_stamp_expect, push_first_q));
  assign pushed = '{first: push_first_q[PlaceW-1:0], stamp: push_stamp_q};

  // Move to the next entry when E reaches its first position, or when a jump passes it. Positions
  // of queued entries lie less than half the sequence space ahead of E, so the low bits suffice.
  assign second_ahead = entry_q[1].first - expect_place;
  assign jump_ahead = rebuild_stamp_jump_target[PlaceW-1:0] - expect_place;
  assign pop = (count_q >= CountW'(2)) && !restart &&
      ((second_ahead == '0) || (rebuild_stamp_jump && second_ahead <= jump_ahead));

  // Let a step of E reach the first position of the next entry but not pass it, so that it pops
  assign stamp_rebuild_next_ahead = (count_q >= CountW'(2)) ? seq_t'(second_ahead) : '1;

  logic unused_target;
  assign unused_target = rebuild_stamp_jump_target[SeqW-1];

  // Keep the entries in position order, the entry that covers E at the head
  assign tail = count_q - CountW'(pop);

  always_comb begin
    count_d = tail + CountW'(push_q);
    if (restart) begin
      count_d = CountW'(1);
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < Depth; index++) begin
      if (restart) begin
        if (index == 0) begin
          entry_q[index] <= pushed;
        end
      end else if (push_q && tail == CountW'(index)) begin
        entry_q[index] <= pushed;
      end else if (pop && index + 1 < Depth) begin
        entry_q[index] <= entry_q[index+1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clearing) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // Take the time of a run from the entry that covers its first position. An entry staged in the
  // cycle of the first step replaces that time a cycle later when it covers the first position. A
  // run that continues one cut at its length limit keeps the time of the run it continues.
  assign covering = restart ? push_stamp_q : (pop ? entry_q[1].stamp : entry_q[0].stamp);
  assign run_start = rebuild_stamp_step && !rebuild_stamp_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q <= 1'b0;
      run_open_q <= 1'b0;
      run_stamp_q <= '0;
    end else if (clearing) begin
      cut_q <= 1'b0;
      run_open_q <= 1'b0;
    end else begin
      if (rebuild_stamp_run_cut) begin
        cut_q <= 1'b1;
      end else if (run_start || rebuild_stamp_expect_move) begin
        cut_q <= 1'b0;
      end
      run_open_q <= run_start && !cut_q;
      if (run_start && !cut_q) begin
        run_stamp_q <= covering;
      end else if (run_open_q && push_q && ahead_or_equal(seq_diff(rebuild_stamp_run_first, push_first_q))) begin
        run_stamp_q <= push_stamp_q;
      end
    end
  end

  // Keep the cycle of the first realign of each marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_stamp_q <= '0;
    end else if (rebuild_stamp_realign && (!rebuild_stamp_realign_pending || (rebuild_stamp_emit &&
                                                                           !rebuild_stamp_emit_run))) begin
      realign_stamp_q <= now[StampW-1:0];
    end
  end

  // Hold a realign time from its emit to the cycle its marker is shown. A run keeps its own time
  // until then, because the next run starts no earlier than the cycle its marker is shown.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_realign_q <= '0;
      shown_is_realign_q <= 1'b0;
    end else if (rebuild_stamp_emit) begin
      shown_realign_q <= realign_stamp_q;
      shown_is_realign_q <= !rebuild_stamp_emit_run;
    end
  end

  // Widen the time from now, which is exact while a marker is shown less than 2^15 cycles after its
  // declaration
  assign shown_stamp = shown_is_realign_q ? shown_realign_q : run_stamp_q;
  assign shown_wrapped = shown_stamp > now[StampW-1:0];
  assign stamp_rebuild_gap_ts = {now[TsW-1:StampW] - (TsW - StampW)'(shown_wrapped), shown_stamp};

endmodule
