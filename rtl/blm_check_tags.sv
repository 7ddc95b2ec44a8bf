// Outstanding-read table of one direction

module blm_check_tags
  import blm_pkg::*;
  import blm_check_pkg::*;
#(
    parameter blm_pkg::dir_t Dir = 1'b0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         sweep_stop,
    input  logic                         tag_en,
    input  logic                         aging,
    input  tick_t                        bound_tick,
    input  tick_high_t                   bound_high,
    input  doubt_span_t                  span_new,
    input  doubt_span_t                  span_old,
    input  logic          [TagBanks-1:0] access_valid,
    input  logic          [TagBanks-1:0] access_cpl,
    input  tag_access_t   [TagBanks-1:0] access,
    input  wire_seq_t     [TagBanks-1:0] access_seq,
    input  tick_t         [TagBanks-1:0] access_tick,
    input  logic          [TagBanks-1:0] access_doubt,
    input  logic                         timer_taken,
    output logic                         sweep_advanced,
    output logic          [TagBanks-1:0] service_reserve,
    output logic                         timer_full,
    output check_result_e [TagBanks-1:0] access_result,
    output logic          [TagBanks-1:0] length_valid,
    output check_result_e [TagBanks-1:0] length_result,
    output late_event_t                  timer_event,
    output wide_tick_t                   timer_due_tick,
    output logic                         timer_unverifiable,
    output logic                         timer_found
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned PushCountW = $clog2(TagBanks + 1);
  localparam int unsigned PendingW = 9;
  localparam int unsigned FoundW = 5;
  localparam int unsigned CommitW = $clog2(4 * TagBanks + 1);
  localparam int unsigned DataW = $bits(tag_data_t);

  // A read falls due four ticks after the tick of its own order time
  localparam tick_t DueTicks = tick_t'(4);

  typedef logic [AgeW-1:0] entry_tick_t;
  typedef logic [RowW-1:0] row_index_t;

  typedef struct packed {
    logic length;
    logic timeout;
    logic defer;
  } access_flags_t;

  // A completion keeps its length and fold for the compare, a read that found a timeout keeps
  // its data for the write in the next cycle
  typedef struct packed {
    logic       doubt;
    row_index_t row;
    tag_data_t  data;
    tick_t      due;
  } access_hold_t;

  // Timeouts of one sweep decision, due at the bound's tick or the one before
  typedef struct packed {
    logic [TagBanks-1:0] valid;
    logic [TagBanks-1:0] early;
  } service_t;

  typedef struct packed {
    wire_seq_t seq;
    tick_t     due;
  } timer_entry_t;

  function automatic logic span_covers(input doubt_span_t span, input tick_t due);
    return span.valid && (span.start_settled || !tick_before(due, span.start)) &&
        tick_before(due, span.finish);
  endfunction

  // Entry state
  logic          [   TagBanks-1:0][   TagRows-1:0] entry_valid_q;
  entry_tick_t   [   TagBanks-1:0][   TagRows-1:0] entry_tick_q;

  // Access stage
  row_index_t    [   TagBanks-1:0]                 access_row;
  logic          [   TagBanks-1:0]                 found_valid;
  entry_tick_t   [   TagBanks-1:0]                 found_tick;
  entry_tick_t   [   TagBanks-1:0]                 found_age;
  logic          [   TagBanks-1:0]                 found_expired;
  logic          [   TagBanks-1:0]                 found_live;
  logic          [   TagBanks-1:0]                 access_violation;
  logic          [   TagBanks-1:0]                 access_timeout;
  logic          [   TagBanks-1:0]                 access_defer;
  tag_data_t     [   TagBanks-1:0]                 access_data;

  // Sweep stage
  row_index_t                                      sweep_row_q;
  logic          [   TagBanks-1:0]                 sweep_valid;
  entry_tick_t   [   TagBanks-1:0]                 sweep_tick;
  entry_tick_t   [   TagBanks-1:0]                 sweep_age;
  logic          [   TagBanks-1:0]                 sweep_expired;
  logic          [   TagBanks-1:0]                 sweep_same;
  logic          [   TagBanks-1:0]                 sweep_found;
  logic          [   TagBanks-1:0]                 sweep_blocked;
  logic          [   TagBanks-1:0]                 sweep_take;
  logic                                            sweep_room;
  logic                                            sweep_hold;

  // Memory stage
  access_flags_t [   TagBanks-1:0]                 access_s1_q;
  access_hold_t  [   TagBanks-1:0]                 access_hold_s1_q;
  logic                                            check_en_s1_q;
  service_t                                        service_s1_q;
  service_t                                        service_s2_q;
  row_index_t                                      service_row_s1_q;
  tick_t                                           service_tick_s1_q;
  tick_t                                           service_tick_s2_q;
  tick_t                                           service_early_s2;
  logic          [   TagBanks-1:0]                 sram_ce;
  logic          [   TagBanks-1:0]                 sram_we;
  row_index_t    [   TagBanks-1:0]                 sram_row;
  tag_data_t     [   TagBanks-1:0]                 sram_wdata;
  tag_data_t     [   TagBanks-1:0]                 sram_rdata;

  // Timeouts and their queue
  logic          [   TagBanks-1:0]                 push_valid;
  tick_t         [   TagBanks-1:0]                 push_due;
  logic          [   TagBanks-1:0]                 push_doubt;
  logic          [   TagBanks-1:0]                 push_queue;
  logic          [   TagBanks-1:0][PushCountW-1:0] push_offset;
  logic          [ PushCountW-1:0]                 push_accepted;
  logic          [ PushCountW-1:0]                 push_unverifiable;
  logic          [    CommitW-1:0]                 queue_committed;
  logic          [    CommitW-1:0]                 sweep_need;
  logic                                            queue_pop;
  timer_entry_t  [ QueueDepth-1:0]                 queue_entry_q;
  logic          [     QueueW-1:0]                 queue_read_q;
  logic          [     QueueW-1:0]                 queue_write_q;
  logic          [QueueCountW-1:0]                 queue_count_q;
  logic          [   PendingW-1:0]                 unverifiable_pending_q;
  logic          [     FoundW-1:0]                 found_pending_q;
  timer_entry_t                                    queue_head;
  tick_t                                           head_offset;
  logic                                            head_wrapped;
  tick_high_t                                      head_high;

  // Look up each access
  for (genvar bank = 0; bank < TagBanks; bank++) begin : g_access
    assign access_row[bank] = access[bank].row;
    assign found_valid[bank] = entry_valid_q[bank][access_row[bank]];
    assign found_tick[bank] = entry_tick_q[bank][access_row[bank]];
    assign found_age[bank] = access_tick[bank][AgeW-1:0] - found_tick[bank];
    assign found_expired[bank] = aging && found_valid[bank] && found_age[bank][AgeW-1];
    assign found_live[bank] = found_valid[bank] && !found_expired[bank];

    // Reuse for a read, unexpected for a completion
    assign access_violation[bank] = access_cpl[bank] ? !found_live[bank] : found_live[bank];

    always_comb begin
      access_result[bank] = CHECK_PASS;
      if (access_valid[bank] && tag_en && access_violation[bank]) begin
        access_result[bank] = access_doubt[bank] ? CHECK_UNVERIFIABLE : CHECK_FAIL;
      end
    end

    // A timeout found by a read needs the old sequence before the new data is written
    assign access_timeout[bank] = access_valid[bank] && found_expired[bank] && tag_en;
    assign access_defer[bank]   = access_timeout[bank] && !access_cpl[bank];

    assign access_data[bank].len_m1 = access[bank].len_m1;
    assign access_data[bank].fold   = access[bank].fold;
    assign access_data[bank].seq    = access_seq[bank];
  end

  // Sweep one row a cycle
  for (genvar bank = 0; bank < TagBanks; bank++) begin : g_sweep
    assign sweep_valid[bank] = entry_valid_q[bank][sweep_row_q];
    assign sweep_tick[bank] = entry_tick_q[bank][sweep_row_q];
    assign sweep_age[bank] = bound_tick[AgeW-1:0] - sweep_tick[bank];

    // Ages 6 and 7 are reads written after the registered bound, up to two ticks ahead of it
    assign sweep_expired[bank] = aging && sweep_valid[bank] && sweep_age[bank][2] &&
        !sweep_age[bank][1];

    // An access on the same entry reports it itself. A read that writes its bank in the next
    // cycle, or a timer queue without room for the row, holds the sweep on this row. A stopped
    // sweep finds nothing, so it reserves no bank that a waiting header needs before a flush
    // clears the table.
    assign sweep_same[bank] = access_valid[bank] && access_row[bank] == sweep_row_q;
    assign sweep_found[bank] = sweep_expired[bank] && !sweep_same[bank] && !sweep_stop;
    assign sweep_blocked[bank] = sweep_found[bank] && (access_defer[bank] || !sweep_room);
    assign sweep_take[bank] = sweep_found[bank] && !access_defer[bank] && sweep_room;

    // The bank stays reserved while the sweep waits for room, when timer_full holds the
    // table's accesses anyway
    assign service_reserve[bank] = (sweep_found[bank] && tag_en) || access_defer[bank];
  end

  assign sweep_hold = |sweep_blocked;
  assign sweep_advanced = !sweep_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_row_q <= '0;
    end else if (clear) begin
      sweep_row_q <= '0;
    end else begin
      sweep_row_q <= sweep_row_q + RowW'(!sweep_hold);
    end
  end

  // Update the entries, each behind a clock gate of its own. Every write of an entry loads its
  // tick, which a completion, a sweep or a flush leaves behind an invalid entry. The gates stay
  // open during reset so that the reset also reaches the flops while rst_n holds low.
  for (genvar bank = 0; bank < TagBanks; bank++) begin : g_entry_bank
    for (genvar row = 0; row < TagRows; row++) begin : g_entry_row
      logic        access_hit;
      logic        sweep_hit;
      logic        entry_en;
      logic        entry_clk;
      logic        valid_q;
      entry_tick_t tick_q;

      assign access_hit = access_valid[bank] && access_row[bank] == RowW'(row);
      assign sweep_hit  = sweep_take[bank] && sweep_row_q == RowW'(row);
      assign entry_en   = clear || access_hit || sweep_hit || !rst_n;

      blm_clock_gate u_entry_gate (
          .clk    (clk),
          .en     (entry_en),
          .test_en(1'b0),
          .gclk   (entry_clk)
      );

      always_ff @(posedge entry_clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= !clear && access_hit && !access_cpl[bank];
        end
      end

      // A completion loads zero, which puts a gate between the 64 tick loads of the bank and
      // the age compare of the access
      always_ff @(posedge entry_clk) begin
        tick_q <= access_cpl[bank] ? '0 : access_tick[bank][AgeW-1:0];
      end

      assign entry_valid_q[bank][row] = valid_q;
      assign entry_tick_q[bank][row]  = tick_q;
    end
  end

  // Register the memory stage
  for (genvar bank = 0; bank < TagBanks; bank++) begin : g_stage
    access_flags_t access_next;

    assign access_next.length  = access_valid[bank] && access_cpl[bank] && found_live[bank];
    assign access_next.timeout = access_timeout[bank];
    assign access_next.defer   = access_defer[bank];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        access_s1_q[bank] <= '0;
      end else if (clear) begin
        access_s1_q[bank] <= '0;
      end else begin
        access_s1_q[bank] <= access_next;
      end
    end

    always_ff @(posedge clk) begin
      access_hold_s1_q[bank].doubt <= access_doubt[bank];
      access_hold_s1_q[bank].row   <= access_row[bank];
      access_hold_s1_q[bank].data  <= access_data[bank];
      access_hold_s1_q[bank].due   <= access_tick[bank] - TickW'(found_age[bank]) + DueTicks;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_en_s1_q <= 1'b0;
      service_s1_q  <= '0;
      service_s2_q  <= '0;
    end else if (clear) begin
      check_en_s1_q <= 1'b0;
      service_s1_q  <= '0;
      service_s2_q  <= '0;
    end else begin
      check_en_s1_q <= tag_en;
      for (int bank = 0; bank < TagBanks; bank++) begin
        service_s1_q.valid[bank] <= sweep_take[bank] && tag_en;
        service_s1_q.early[bank] <= sweep_age[bank][0];
      end
      service_s2_q <= service_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    service_row_s1_q  <= sweep_row_q;
    service_tick_s1_q <= bound_tick;
    service_tick_s2_q <= service_tick_s1_q;
  end

  // A sweep timeout due at the tick before the bound's, shared by the banks
  assign service_early_s2 = service_tick_s2_q - 1'b1;

  // Drive the data banks
  for (genvar bank = 0; bank < TagBanks; bank++) begin : g_sram
    always_comb begin
      sram_ce[bank]    = 1'b0;
      sram_we[bank]    = 1'b0;
      sram_row[bank]   = access_row[bank];
      sram_wdata[bank] = access_data[bank];
      if (access_s1_q[bank].defer) begin
        sram_ce[bank]    = 1'b1;
        sram_we[bank]    = 1'b1;
        sram_row[bank]   = access_hold_s1_q[bank].row;
        sram_wdata[bank] = access_hold_s1_q[bank].data;
      end else if (service_s1_q.valid[bank]) begin
        sram_ce[bank]  = 1'b1;
        sram_row[bank] = service_row_s1_q;
      end else if (access_valid[bank]) begin
        sram_ce[bank] = 1'b1;
        sram_we[bank] = !access_cpl[bank] && !access_defer[bank];
      end
    end

    blm_ram_sp #(
        .DEPTH(TagRows),
        .WIDTH(DataW),
        .MACRO(1'b1)
    ) u_data (
        .clk  (clk),
        .ce   (sram_ce[bank]),
        .we   (sram_we[bank]),
        .addr (sram_row[bank]),
        .wdata(sram_wdata[bank]),
        .rdata(sram_rdata[bank])
    );

    // Compare the completion with its read
    always_comb begin
      logic mismatch;
      mismatch = sram_rdata[bank].len_m1 != access_hold_s1_q[bank].data.len_m1 ||
          sram_rdata[bank].fold != access_hold_s1_q[bank].data.fold;
      length_valid[bank] = access_s1_q[bank].length;
      length_result[bank] = CHECK_PASS;
      if (access_s1_q[bank].length && check_en_s1_q && mismatch) begin
        length_result[bank] = access_hold_s1_q[bank].doubt ? CHECK_UNVERIFIABLE : CHECK_FAIL;
      end
    end

    // Collect the timeout whose sequence the bank reads out now
    assign push_valid[bank] = access_s1_q[bank].timeout || service_s2_q.valid[bank];
    assign push_due[bank]   = access_s1_q[bank].timeout ? access_hold_s1_q[bank].due :
        service_s2_q.early[bank] ? service_early_s2 : service_tick_s2_q;
    assign push_doubt[bank] = span_covers(
        span_new, push_due[bank]
    ) || span_covers(
        span_old, push_due[bank]
    );
    assign push_queue[bank] = push_valid[bank] && !push_doubt[bank];
  end

  // Count what the queue owes: queued, pushed now, read out next cycle and found by this
  // cycle's accesses. Doubtful timeouts are counted too, although they never enter.
  assign queue_pop = timer_taken && queue_count_q != '0;

  always_comb begin
    queue_committed = CommitW'(queue_count_q);
    sweep_need = '0;
    for (int bank = 0; bank < TagBanks; bank++) begin
      queue_committed = queue_committed + CommitW'(push_valid[bank]) +
          CommitW'(service_s1_q.valid[bank]) + CommitW'(access_timeout[bank]);
      sweep_need = sweep_need + CommitW'(sweep_found[bank] && tag_en);
    end
  end

  // Let the sweep take its row only when the queue has room for it two cycles on. Nothing else
  // reaches the queue in that cycle, because timer_full holds the accesses while the row waits.
  assign sweep_room = queue_committed + sweep_need <= CommitW'(QueueDepth) + CommitW'(queue_pop);

  // Hold the table's accesses while a timeout may be on its way. Accesses served now reach the
  // queue two cycles on and can push a timeout in every bank.
  assign timer_full = queue_count_q != '0 || sweep_need != '0 ||
      (push_valid | service_s1_q.valid | access_timeout) != '0;

  // Place the timeouts in bank order; a pop frees its slot for this cycle's pushes
  always_comb begin
    push_accepted     = '0;
    push_unverifiable = '0;
    for (int bank = 0; bank < TagBanks; bank++) begin
      push_offset[bank] = push_accepted;
      push_accepted     = push_accepted + PushCountW'(push_queue[bank]);
      push_unverifiable = push_unverifiable + PushCountW'(push_valid[bank] && push_doubt[bank]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else if (clear) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else begin
      queue_read_q  <= queue_read_q + QueueW'(queue_pop);
      queue_write_q <= queue_write_q + QueueW'(push_accepted);
      queue_count_q <= queue_count_q + QueueCountW'(push_accepted) - QueueCountW'(queue_pop);
    end
  end

  // Write each slot through a clock gate of its own, from the one bank that lands on it
  for (genvar slot = 0; slot < QueueDepth; slot++) begin : g_queue
    logic         [TagBanks-1:0] lands;
    logic                        slot_clk;
    timer_entry_t                landing;
    timer_entry_t                stored_q;

    always_comb begin
      landing = '0;
      for (int bank = 0; bank < TagBanks; bank++) begin
        lands[bank] = push_queue[bank] &&
            queue_write_q + QueueW'(push_offset[bank]) == QueueW'(slot);
        if (lands[bank]) begin
          landing = landing | timer_entry_t'{seq: sram_rdata[bank].seq, due: push_due[bank]};
        end
      end
    end

    blm_clock_gate u_slot_gate (
        .clk    (clk),
        .en     (lands != '0),
        .test_en(1'b0),
        .gclk   (slot_clk)
    );

    always_ff @(posedge slot_clk) begin
      stored_q <= landing;
    end

    assign queue_entry_q[slot] = stored_q;
  end

  // Count every timeout as it is found, in single-cycle pulses. A flush drops the queue but
  // not these counts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unverifiable_pending_q <= '0;
      found_pending_q        <= '0;
    end else begin
      unverifiable_pending_q <= unverifiable_pending_q + PendingW'(push_unverifiable) -
          PendingW'(unverifiable_pending_q != '0);
      found_pending_q <= found_pending_q + FoundW'(push_accepted) - FoundW'(found_pending_q != '0);
    end
  end

  assign timer_unverifiable = unverifiable_pending_q != '0;
  assign timer_found = found_pending_q != '0;

  // Present the oldest timeout. Its due tick lies within 128 ticks of the bound's, so its high
  // tick bits are the bound's or one either side, and no wide adder follows the queue.
  assign queue_head = queue_entry_q[queue_read_q];
  assign head_offset = queue_head.due - bound_tick;
  assign head_wrapped = queue_head.due < bound_tick;

  always_comb begin
    head_high = bound_high;
    if (!head_offset[TickW-1] && head_wrapped) head_high = bound_high + 1'b1;
    if (head_offset[TickW-1] && !head_wrapped) head_high = bound_high - 1'b1;
  end

  assign timer_due_tick = {head_high, queue_head.due};

  always_comb begin
    timer_event       = '0;
    timer_event.valid = queue_count_q != '0;
    timer_event.code  = EV_COMPLETION_TIMEOUT;
    timer_event.dir   = Dir;
    timer_event.seq   = queue_head.seq;
  end

endmodule
