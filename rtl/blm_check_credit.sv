// Protocol checker credit accounting of one direction

module blm_check_credit
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      flush,
    input  batch_t                    batch,
    input  logic          [Lanes-1:0] lane_served,
    input  flit_time_t                arrival,
    input  logic                      decidable,
    input  batch_t                    update_batch,
    input  flit_time_t                update_arrival,
    input  flit_end_t                 update_end,
    input  park_entry_t               park_head,
    output check_result_e [Lanes-1:0] lane_result,
    output credit_class_e             park_class,
    output credit_t                   park_used,
    output logic                      lane_lower,
    output check_result_e             park_result,
    output count_t                    tentative_unverifiable,
    output count_t                    tentative_fail
);

  localparam int unsigned AmountW = 7;

  // Class 3 is never consumed; its slot only keeps the class index within the arrays
  localparam int unsigned ClassSlots = 4;
  localparam int unsigned SumW = AmountW + $clog2(Lanes);

  typedef struct packed {
    logic       valid;
    credit_t    limit;
    flit_time_t arrival;
  } limit_entry_t;

  typedef struct packed {
    logic    found;
    credit_t limit;
  } limit_at_t;

  // Consumed counts, and the limits granted by the other direction, newest first
  credit_t       [ClassSlots-1:0]                        used_q;
  logic          [ClassSlots-1:0]                        lower_q;
  limit_entry_t  [ClassSlots-1:0]                        newest_q;
  limit_entry_t  [ClassSlots-1:0]                        older_q;
  flit_slot_t    [ClassSlots-1:0]                        newest_slot_q;
  flit_slot_t    [ClassSlots-1:0]                        older_slot_q;

  logic          [     Lanes-1:0]                        consumes;
  logic          [     Lanes-1:0][AmountW-1:0]           amount;
  logic          [ClassSlots-1:0]                        lower_now;
  logic          [ClassSlots-1:0][   SumW-1:0]           served_total;
  check_result_e [     Lanes-1:0]                        raw_result;
  logic          [ClassSlots-1:0][  Lanes-1:0][SumW-1:0] prefix;
  logic          [ClassSlots-1:0][   SumW-1:0]           headroom;
  logic          [ClassSlots-1:0]                        overdrawn;
  credit_class_e [     Lanes-1:0]                        lane_class;
  limit_at_t     [ClassSlots-1:0]                        lane_limit;
  logic          [ClassSlots-1:0]                        upper_only;
  logic          [ClassSlots-1:0]                        dropped_q;
  logic          [ClassSlots-1:0]                        update_seen;
  credit_t       [ClassSlots-1:0]                        update_limit;
  logic                                                  update_known;
  limit_at_t                                             park_limit;
  limit_at_t                                             park_after;
  logic          [     Lanes-1:0]                        tentative;
  count_t        [ClassSlots-1:0]                        tentative_next;
  credit_t       [ClassSlots-1:0]                        tentative_first;
  logic          [ClassSlots-1:0][   SumW-1:0]           tentative_step;
  logic          [ClassSlots-1:0]                        tentative_any;
  logic          [ClassSlots-1:0]                        tentative_done;
  count_t        [ClassSlots-1:0]                        tentative_count_q;
  credit_t       [ClassSlots-1:0]                        tentative_first_q;
  credit_t       [ClassSlots-1:0]                        tentative_base_q;
  logic          [ClassSlots-1:0][   SumW-1:0]           tentative_step_q;
  flit_time_t                                            update_time;

  // A limit covers the transactions that arrived after its own flit, not one of the same cycle
  function automatic logic entry_in_force(input logic valid, input flit_time_t entry_arrival,
                                          input stamp_t when);
    return valid && entry_arrival.known && stamp_lt(entry_arrival.stamp, when);
  endfunction

  function automatic limit_at_t limit_at(input limit_entry_t newest, input limit_entry_t older,
                                         input stamp_t when);
    limit_at_t result;
    logic newest_in_force;
    logic older_in_force;
    result = '0;
    newest_in_force = entry_in_force(newest.valid, newest.arrival, when);
    older_in_force = entry_in_force(older.valid, older.arrival, when);

    // Take the higher of two limits in force. A replayed update is delivered with its late
    // arrival time, after newer and higher ones.
    if (newest_in_force && older_in_force && credit_exceeds(older.limit, newest.limit)) begin
      result = '{found: 1'b1, limit: older.limit};
    end else if (newest_in_force) begin
      result = '{found: 1'b1, limit: newest.limit};
    end else if (older_in_force) begin
      result = '{found: 1'b1, limit: older.limit};
    end
    return result;
  endfunction

  // Limits only grow, so one that arrived after a transaction bounds the limit in force at its
  // arrival from above. A count beyond it is an overflow even when the limit in force was dropped.
  function automatic limit_at_t limit_after(input limit_entry_t newest, input limit_entry_t older);
    limit_at_t result;
    logic newest_known;
    logic older_known;
    result = '0;
    newest_known = newest.valid && newest.arrival.known;
    older_known = older.valid && older.arrival.known;
    if (older_known && !(newest_known && credit_exceeds(older.limit, newest.limit))) begin
      result = '{found: 1'b1, limit: older.limit};
    end else if (newest_known) begin
      result = '{found: 1'b1, limit: newest.limit};
    end
    return result;
  endfunction

  // A gap before this batch makes the counts lower bounds from here on
  assign lower_now  = lower_q | {ClassSlots{batch.valid && batch.gap}};
  assign lane_lower = |lower_now;

  // Classify the headers
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [1:0] ttype;
      logic [5:0] len_m1;
      ttype = batch.hdr[lane][31:30];
      len_m1 = batch.hdr[lane][29:24];
      consumes[lane] = batch.valid && batch.hdr_valid[lane] && (ttype != TXN_CREDIT);
      unique case (txn_type_e'(ttype))
        TXN_WRITE: lane_class[lane] = CLASS_POSTED;
        TXN_READ:  lane_class[lane] = CLASS_NONPOSTED;
        default:   lane_class[lane] = CLASS_COMPLETION;
      endcase
      amount[lane] = (ttype == TXN_READ) ? AmountW'(1) : AmountW'(len_m1) + AmountW'(2);
    end
  end

  // Sum the credits of each class up to every header, in three prefix levels
  always_comb begin
    for (int cls = 0; cls < ClassSlots; cls++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        prefix[cls][lane] = (consumes[lane] && lane_class[lane] == credit_class_e'(cls)) ?
            SumW'(amount[lane]) : '0;
      end
      for (int span = 1; span < Lanes; span = span * 2) begin
        for (int lane = Lanes - 1; lane >= span; lane--) begin
          prefix[cls][lane] = prefix[cls][lane] + prefix[cls][lane-span];
        end
      end
    end
  end

  // Room left under the limit in force at the flit's arrival time, clamped to the sums' range.
  // Before the flit's own time is known the newest limit known is used instead, and the headers
  // it passes are held as tentative until the time is known.
  always_comb begin
    for (int cls = 0; cls < ClassSlots; cls++) begin
      credit_t left;
      upper_only[cls] = 1'b0;
      if (arrival.known) begin
        lane_limit[cls] = limit_at(newest_q[cls], older_q[cls], arrival.stamp);
        if (!lane_limit[cls].found && dropped_q[cls]) begin
          lane_limit[cls] = limit_after(newest_q[cls], older_q[cls]);
          upper_only[cls] = lane_limit[cls].found;
        end
      end else if (newest_q[cls].valid && newest_q[cls].arrival.known) begin
        lane_limit[cls] = '{found: 1'b1, limit: newest_q[cls].limit};
      end else if (older_q[cls].valid && older_q[cls].arrival.known) begin
        lane_limit[cls] = '{found: 1'b1, limit: older_q[cls].limit};
      end else begin
        lane_limit[cls] = '0;
      end
      left = lane_limit[cls].limit - used_q[cls];
      if (left[CreditLimitW-1]) begin
        headroom[cls]  = '0;
        overdrawn[cls] = 1'b1;
      end else begin
        headroom[cls]  = (left > credit_t'({SumW{1'b1}})) ? '1 : SumW'(left);
        overdrawn[cls] = 1'b0;
      end
    end
  end

  // Check each header against that limit. The headers are checked whether or not their tag
  // checks are served this cycle, and the served ones, always the first, are picked at the end.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [1:0] cls;
      logic exceeds;
      cls = lane_class[lane][1:0];
      exceeds = overdrawn[cls] || (prefix[cls][lane] > headroom[cls]);
      tentative[lane] = 1'b0;
      if (!consumes[lane]) begin
        raw_result[lane] = CHECK_PASS;
      end else if (upper_only[cls] && exceeds) begin
        raw_result[lane] = CHECK_FAIL;
      end else if (upper_only[cls]) begin
        raw_result[lane] = decidable ? CHECK_UNVERIFIABLE : CHECK_PARK;
      end else if (lane_limit[cls].found && !exceeds) begin
        raw_result[lane] = lower_now[cls] ? CHECK_UNVERIFIABLE : CHECK_PASS;
        tentative[lane]  = !arrival.known && !lower_now[cls];
      end else if (decidable) begin
        raw_result[lane] = lane_limit[cls].found ? CHECK_FAIL : CHECK_UNVERIFIABLE;
      end else begin
        raw_result[lane] = CHECK_PARK;
      end
      lane_result[lane] = lane_served[lane] ? raw_result[lane] : CHECK_PASS;
    end
  end

  // Sum the credits of the served headers
  always_comb begin
    for (int cls = 0; cls < ClassSlots; cls++) begin
      served_total[cls] = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (lane_served[lane]) begin
          served_total[cls] = prefix[cls][lane];
        end
      end
    end
  end

  // Keep, per class, how many headers passed tentatively and the first and last of their counts.
  // The counts only grow, so every tentative header lies between the two. The last count is kept
  // as the count before the presentation and its own step, and added when it is judged, to keep
  // the adder off the path from the tag service.
  always_comb begin
    for (int cls = 0; cls < ClassSlots; cls++) begin
      int first;
      int last;
      first = -1;
      last = -1;
      tentative_next[cls] = tentative_count_q[cls];
      for (int lane = 0; lane < Lanes; lane++) begin
        if (tentative[lane] && lane_class[lane] == credit_class_e'(cls)) begin
          if (first < 0) first = lane;
          if (lane_served[lane]) begin
            last = lane;
          end
        end
      end

      // Prepare the new count for every number of served headers and pick one at the end
      begin
        count_t [Lanes-1:0] upto_lane;
        logic [3:0] seen;
        seen = '0;
        for (int lane = 0; lane < Lanes; lane++) begin
          if (tentative[lane] && lane_class[lane] == credit_class_e'(cls)) begin
            seen += 4'd1;
          end
          upto_lane[lane] = (tentative_count_q[cls] > ~count_t'(seen)) ?
              '1 : tentative_count_q[cls] + count_t'(seen);
        end
        for (int lane = 0; lane < Lanes; lane++) begin
          if (lane_served[lane]) begin
            tentative_next[cls] = upto_lane[lane];
          end
        end
      end
      tentative_first[cls] = used_q[cls] + credit_t'(prefix[cls][(first<0)?0 : first]);
      tentative_step[cls]  = prefix[cls][(last<0)?0 : last];

      // Served headers are always the first ones, so the class adds a tentative header exactly
      // when its first one is served
      tentative_any[cls]   = (first >= 0) && lane_served[(first<0)?0 : first];
    end
  end

  // Once the flit's time is known, judge the tentative headers of each class against the limit
  // then in force. When the first and the last fall on different sides, only the last is known
  // to fail, and the others are unverifiable.
  always_comb begin
    logic [CountW:0] failed;
    logic [CountW:0] unverified;
    failed = '0;
    unverified = '0;
    for (int cls = 0; cls < ClassSlots; cls++) begin
      tentative_done[cls] = batch.valid && arrival.known && tentative_count_q[cls] != '0;
      if (tentative_done[cls]) begin
        if (!lane_limit[cls].found) begin
          unverified += (CountW + 1)'(tentative_count_q[cls]);
        end else if (credit_exceeds(tentative_first_q[cls], lane_limit[cls].limit)) begin
          failed += (CountW + 1)'(tentative_count_q[cls]);
        end else if (credit_exceeds(
                tentative_base_q[cls] + credit_t'(tentative_step_q[cls]), lane_limit[cls].limit
            )) begin
          failed += (CountW + 1)'(1);
          unverified += (CountW + 1)'(tentative_count_q[cls] - 1'b1);
        end else if (upper_only[cls]) begin
          unverified += (CountW + 1)'(tentative_count_q[cls]);
        end
      end
    end
    tentative_fail = failed[CountW] ? '1 : failed[CountW-1:0];
    tentative_unverifiable = unverified[CountW] ? '1 : unverified[CountW-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tentative_count_q <= '0;
      tentative_first_q <= '0;
      tentative_base_q  <= '0;
      tentative_step_q  <= '0;
    end else if (flush) begin
      tentative_count_q <= '0;
    end else begin
      for (int cls = 0; cls < ClassSlots; cls++) begin
        if (tentative_done[cls]) begin
          tentative_count_q[cls] <= '0;
        end else if (tentative_any[cls]) begin
          if (tentative_count_q[cls] == '0) begin
            tentative_first_q[cls] <= tentative_first[cls];
          end
          tentative_base_q[cls]  <= used_q[cls];
          tentative_step_q[cls]  <= tentative_step[cls];
          tentative_count_q[cls] <= tentative_next[cls];
        end
      end
    end
  end

  // Count of the first header that must wait, for the parked queue
  always_comb begin
    park_class = CLASS_POSTED;
    park_used  = '0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (raw_result[lane] == CHECK_PARK) begin
        park_class = lane_class[lane];
        park_used  = used_q[lane_class[lane][1:0]] + credit_t'(prefix[lane_class[lane][1:0]][lane]);
      end
    end
  end

  // Decide a parked check now that every limit granted before its arrival has been seen
  always_comb begin
    park_limit = limit_at(
      newest_q[park_head.credit_class[1:0]],
      older_q[park_head.credit_class[1:0]],
      park_head.arrival.stamp
    );
    park_after =
        limit_after(newest_q[park_head.credit_class[1:0]], older_q[park_head.credit_class[1:0]]);
    if (!park_limit.found) begin
      park_result = (dropped_q[park_head.credit_class[1:0]] && park_after.found && credit_exceeds(
                     park_head.used, park_after.limit)) ? CHECK_FAIL : CHECK_UNVERIFIABLE;
    end else if (credit_exceeds(park_head.used, park_limit.limit)) begin
      park_result = CHECK_FAIL;
    end else begin
      park_result = park_head.lower ? CHECK_UNVERIFIABLE : CHECK_PASS;
    end
  end

  // Collect the last limit of each class shown by the other direction in this cycle
  always_comb begin
    update_seen  = '0;
    update_limit = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [1:0] ttype;
      logic [1:0] update_class;
      ttype = update_batch.hdr[lane][31:30];
      update_class = update_batch.hdr[lane][29:28];
      if (update_batch.valid && update_batch.hdr_valid[lane] && ttype == TXN_CREDIT &&
          update_class != CLASS_NOP) begin
        update_seen[update_class]  = 1'b1;
        update_limit[update_class] = update_batch.hdr[lane][CreditLimitW-1:0];
      end
    end
  end

  assign update_known = update_arrival.known ||
      (update_end.valid && update_end.slot == update_batch.slot);

  assign update_time = '{
          known: update_known,
          stamp: (update_arrival.known || !update_known) ? update_arrival.stamp : update_end.stamp
      };

  // Note which classes have dropped a limit from their history. Only then can a transaction
  // that no kept limit covers follow an update of its class.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= '0;
    end else if (flush) begin
      dropped_q <= '0;
    end else begin
      for (int cls = 0; cls < ClassSlots; cls++) begin
        if (update_batch.valid && update_batch.gap) begin
          dropped_q[cls] <= 1'b0;
        end else if (update_seen[cls] && older_q[cls].valid) begin
          dropped_q[cls] <= 1'b1;
        end
      end
    end
  end

  // Keep the counts and the limit history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      lower_q <= '0;
      newest_q <= '0;
      older_q <= '0;
      newest_slot_q <= '0;
      older_slot_q <= '0;
    end else if (flush) begin
      lower_q  <= '1;
      newest_q <= '0;
      older_q  <= '0;
    end else begin
      lower_q <= lower_now;
      for (int cls = 0; cls < CreditClasses; cls++) begin
        if (batch.valid) begin
          used_q[cls] <= used_q[cls] + credit_t'(served_total[cls]);
        end

        // Fill in the arrival time of a limit once its flit ends
        if (update_end.valid && !newest_q[cls].arrival.known &&
            newest_slot_q[cls] == update_end.slot) begin
          newest_q[cls].arrival <= '{known: 1'b1, stamp: update_end.stamp};
        end
        if (update_end.valid && !older_q[cls].arrival.known &&
            older_slot_q[cls] == update_end.slot) begin
          older_q[cls].arrival <= '{known: 1'b1, stamp: update_end.stamp};
        end

        // A gap in the other direction may have hidden limits, so forget the ones known
        if (update_batch.valid && update_batch.gap) begin
          newest_q[cls].valid <= 1'b0;
          older_q[cls].valid  <= 1'b0;
        end

        if (update_seen[cls]) begin
          newest_q[cls] <= '{valid: 1'b1, limit: update_limit[cls], arrival: update_time};
          older_q[cls] <= (update_batch.valid && update_batch.gap) ? '0 : newest_q[cls];
          newest_slot_q[cls] <= update_batch.slot;
          older_slot_q[cls] <= newest_slot_q[cls];
          if (update_end.valid && !newest_q[cls].arrival.known &&
              newest_slot_q[cls] == update_end.slot) begin
            older_q[cls].arrival <= '{known: 1'b1, stamp: update_end.stamp};
          end
        end
      end
    end
  end

  // The batch's position in its flit and the parked check's tag fields are not needed here
  logic unused_fields;
  assign unused_fields = ^{batch.last,  batch.slot, update_batch.last,
                           park_head.kind, park_head.tag, park_head.data, park_head.seq,
                           park_head.slot, park_head.arrival.known};

endmodule
