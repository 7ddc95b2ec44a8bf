// Protocol checker credit accounting of one direction

module blm_check_credit
  import blm_pkg::*;
  import blm_check_pkg::*;
#(
    parameter blm_pkg::dir_t Dir = 1'b0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  lane_hdr_t     [    Lanes-1:0] lane,
    input  lane_mark_t                    mark,
    input  lane_hdr_t     [    Lanes-1:0] grant_lane,
    input  lane_mark_t                    grant_mark,
    input  stamp_t                        own_watermark,
    input  stamp_t                        watermark,
    input  logic                          lower_set,
    input  logic                          forget,
    input  logic                          event_free,
    output check_result_e [    Lanes-1:0] lane_result,
    output late_event_t                   record_event,
    output logic                          record_unverifiable
);

  localparam int unsigned AmountW = 7;
  localparam int unsigned PrefixW = AmountW + $clog2(Lanes);

  // Class 3 is never consumed or granted; its slot only keeps the class index within the arrays
  localparam int unsigned ClassSlots = 4;

  // A recent limit, with its arrival time
  typedef struct packed {
    logic    valid;
    credit_t limit;
    stamp_t  stamp;
  } limit_entry_t;

  // The highest limit known to be in force for every later transaction, and the arrival time of
  // the newest limit that left the history without joining it
  typedef struct packed {
    logic    valid;
    credit_t limit;
    logic    stale;
    stamp_t  stale_stamp;
  } base_t;

  typedef struct packed {
    logic      valid;
    credit_t   used;
    stamp_t    stamp;
    wire_seq_t seq;
    logic      lower;
    logic      found;
    credit_t   best;
  } record_t;

  credit_t      [ClassSlots-1:0]                 used_q;
  logic                                          lower_q;
  limit_entry_t [ClassSlots-1:0]                 newest_q;
  limit_entry_t [ClassSlots-1:0]                 older_q;
  record_t      [ClassSlots-1:0]                 record_q;
  record_t      [ClassSlots-1:0]                 record_d;
  credit_t      [ClassSlots-1:0]                 used_d;
  limit_entry_t [ClassSlots-1:0]                 newest_d;
  limit_entry_t [ClassSlots-1:0]                 older_d;
  base_t        [ClassSlots-1:0]                 base_q;
  base_t        [ClassSlots-1:0]                 base_d;

  // Order of the kept limits, worked out when they change so that a check compares only times
  logic         [ClassSlots-1:0]                 older_over_base_q;
  logic         [ClassSlots-1:0]                 newest_over_base_q;
  logic         [ClassSlots-1:0]                 newest_over_older_q;
  logic         [ClassSlots-1:0]                 decide_ready;
  logic         [ClassSlots-1:0]                 decide;

  // Limits in force at the group's arrival time, one set per class
  logic         [ClassSlots-1:0]                 found;
  logic         [ClassSlots-1:0]                 base_only;
  credit_t      [ClassSlots-1:0]                 limit;
  logic                                          passed;
  logic         [     Lanes-1:0]                 consumes;
  logic         [     Lanes-1:0][           1:0] lane_class;
  logic         [     Lanes-1:0][ AmountW-1:0]   amount;
  logic         [     Lanes-1:0][ PrefixW-1:0]   prefix;
  logic         [ClassSlots-1:0][ PrefixW-1:0]   class_total;
  logic         [     Lanes-1:0]                 over_limit;
  logic         [     Lanes-1:0]                 gets_record;
  logic         [ClassSlots-1:0]                 grant_seen;
  credit_t      [ClassSlots-1:0]                 grant_value;

  function automatic logic grants(input lane_hdr_t item);
    return item.valid && item.hdr[31:30] == TXN_CREDIT && item.hdr[29:28] != CLASS_NOP;
  endfunction

  function automatic credit_t higher(input credit_t a, input credit_t b);
    return credit_exceeds(a, b) ? a : b;
  endfunction

  function automatic logic in_force(input limit_entry_t entry, input stamp_t when);
    return entry.valid && stamp_lt(entry.stamp, when);
  endfunction

  // Find the limit in force for each class: the highest of the base and the recent limits that
  // arrived before the group
  always_comb begin
    for (int cls = 0; cls < ClassSlots; cls++) begin
      logic in_newest;
      logic in_older;
      credit_t best;
      in_newest = in_force(newest_q[cls], mark.stamp);
      in_older = in_force(older_q[cls], mark.stamp);
      if (in_newest && (!base_q[cls].valid || newest_over_base_q[cls]) &&
          (!in_older || newest_over_older_q[cls])) begin
        best = newest_q[cls].limit;
      end else if (in_older && (!base_q[cls].valid || older_over_base_q[cls])) begin
        best = older_q[cls].limit;
      end else if (base_q[cls].valid) begin
        best = base_q[cls].limit;
      end else begin
        best = in_older ? older_q[cls].limit : newest_q[cls].limit;
      end
      base_only[cls] = base_q[cls].valid && !in_newest && !in_older && base_q[cls].stale &&
          stamp_lt(base_q[cls].stale_stamp, mark.stamp);
      found[cls] = (base_q[cls].valid && !base_only[cls]) || in_newest || in_older;
      limit[cls] = best;
    end
    passed = stamp_lt(mark.stamp, watermark);
  end

  // Add up the credits of each lane's class in slot order
  always_comb begin
    class_total = '0;
    for (int index = 0; index < Lanes; index++) begin
      consumes[index] = lane[index].valid && lane[index].hdr[31:30] != TXN_CREDIT;
      lane_class[index] = lane[index].hdr[31:30];
      amount[index] = (lane[index].hdr[31:30] == TXN_READ) ? AmountW'(1) :
          AmountW'(lane[index].hdr[29:24]) + AmountW'(2);
      prefix[index] = '0;
      for (int other = 0; other <= index; other++) begin
        if (consumes[other] && lane_class[other] == lane_class[index]) begin
          prefix[index] = prefix[index] + PrefixW'(amount[other]);
        end
      end
      if (consumes[index]) class_total[lane_class[index]] = prefix[index];
    end
    for (int cls = 0; cls < ClassSlots; cls++) begin
      used_d[cls] = used_q[cls] + credit_t'(class_total[cls]);
    end
  end

  // Judge each lane on its count after it
  always_comb begin
    logic [ClassSlots-1:0] claimed;
    claimed = '0;
    for (int index = 0; index < Lanes; index++) begin
      credit_t used;
      logic [1:0] cls;
      cls = lane_class[index];
      used = used_q[cls] + credit_t'(prefix[index]);
      over_limit[index] = credit_exceeds(used, limit[cls]);
      lane_result[index] = CHECK_PASS;
      gets_record[index] = 1'b0;
      if (consumes[index]) begin
        if ((found[cls] || base_only[cls]) && !over_limit[index]) begin
          lane_result[index] = lower_q ? CHECK_UNVERIFIABLE : CHECK_PASS;
        end else if (found[cls] && passed) begin
          lane_result[index] = CHECK_FAIL;
        end else if (passed || record_q[cls].valid || claimed[cls]) begin
          lane_result[index] = CHECK_UNVERIFIABLE;
        end else begin
          gets_record[index] = 1'b1;
          claimed[cls] = 1'b1;
        end
      end
    end
  end

  // Open the pending records of this cycle
  always_comb begin
    record_d = record_q;
    for (int index = 0; index < Lanes; index++) begin
      if (gets_record[index]) begin
        record_d[lane_class[index]] = '{
            valid: 1'b1,
            used: used_q[lane_class[index]] + credit_t'(prefix[index]),
            stamp: mark.stamp,
            seq: mark.seq,
            lower: lower_q,
            found: found[lane_class[index]],
            best: limit[lane_class[index]]
        };
      end
    end
  end

  // Keep the two newest limits that the other direction grants. A recent limit moves into the
  // base once this direction's watermark has passed it. A third recent limit pushes the older one
  // into the base early.
  always_comb begin
    newest_d = newest_q;
    older_d = older_q;
    base_d = base_q;
    for (int cls = 0; cls < ClassSlots; cls++) begin
      if (older_d[cls].valid && stamp_lt(older_d[cls].stamp, own_watermark)) begin
        base_d[cls].limit = (base_d[cls].valid &&
            credit_exceeds(base_d[cls].limit, older_d[cls].limit)) ? base_d[cls].limit :
            older_d[cls].limit;
        base_d[cls].valid = 1'b1;
        if (!stamp_lt(older_d[cls].stamp, base_d[cls].stale_stamp)) base_d[cls].stale = 1'b0;
        older_d[cls].valid = 1'b0;
      end
      if (newest_d[cls].valid && stamp_lt(newest_d[cls].stamp, own_watermark)) begin
        base_d[cls].limit = (base_d[cls].valid &&
            credit_exceeds(base_d[cls].limit, newest_d[cls].limit)) ? base_d[cls].limit :
            newest_d[cls].limit;
        base_d[cls].valid = 1'b1;
        if (!stamp_lt(newest_d[cls].stamp, base_d[cls].stale_stamp)) base_d[cls].stale = 1'b0;
        newest_d[cls].valid = 1'b0;
      end
    end
    grant_seen = '0;
    grant_value = '0;
    for (int index = 0; index < Lanes; index++) begin
      logic [1:0] cls;
      cls = grant_lane[index].hdr[29:28];
      if (grants(grant_lane[index])) begin
        grant_seen[cls] = 1'b1;
        grant_value[cls] = grant_lane[index].hdr[15:0];
        if (older_d[cls].valid && !base_d[cls].stale) begin
          base_d[cls].stale = 1'b1;
          base_d[cls].stale_stamp = older_d[cls].stamp;
        end
        if (newest_d[cls].valid) older_d[cls] = newest_d[cls];
        newest_d[cls] = '{valid: 1'b1, limit: grant_lane[index].hdr[15:0],
                          stamp: grant_mark.stamp};
      end
    end
  end

  // Decide one waiting record per cycle once the other direction has passed it
  always_comb begin
    decide_ready = '0;
    for (int cls = 0; cls < CreditClasses; cls++) begin
      decide_ready[cls] = record_q[cls].valid && stamp_lt(record_q[cls].stamp, watermark);
    end
    decide = '0;
    for (int cls = CreditClasses - 1; cls >= 0; cls--) begin
      if (decide_ready[cls] && event_free) decide = ClassSlots'(1) << cls;
    end
  end

  always_comb begin
    record_event = '0;
    record_unverifiable = 1'b0;
    for (int cls = 0; cls < CreditClasses; cls++) begin
      if (decide[cls]) begin
        if (!record_q[cls].found) begin
          record_unverifiable = 1'b1;
        end else if (credit_exceeds(record_q[cls].used, record_q[cls].best)) begin
          record_event = '{
              valid: 1'b1,
              code: EV_CREDIT_OVERFLOW,
              dir: Dir,
              seq: record_q[cls].seq,
              stamp: record_q[cls].stamp
          };
        end else if (record_q[cls].lower) begin
          record_unverifiable = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      lower_q <= 1'b0;
      newest_q <= '0;
      older_q <= '0;
      base_q <= '0;
      record_q <= '0;
      older_over_base_q <= '0;
      newest_over_base_q <= '0;
      newest_over_older_q <= '0;
    end else if (clear) begin
      lower_q <= 1'b1;
      newest_q <= '0;
      older_q <= '0;
      base_q <= '0;
      record_q <= '0;
    end else begin
      used_q <= used_d;
      if (lower_set) lower_q <= 1'b1;
      if (forget) begin
        newest_q <= '0;
        older_q <= '0;
        base_q <= '0;
      end else begin
        newest_q <= newest_d;
        older_q <= older_d;
        base_q <= base_d;
      end
      for (int cls = 0; cls < ClassSlots; cls++) begin
        older_over_base_q[cls] <= credit_exceeds(older_d[cls].limit, base_d[cls].limit);
        newest_over_base_q[cls] <= credit_exceeds(newest_d[cls].limit, base_d[cls].limit);
        newest_over_older_q[cls] <= credit_exceeds(newest_d[cls].limit, older_d[cls].limit);
      end

      // Raise the best limit of a waiting record with the last grant of its class in this cycle,
      // when that grant arrived before it
      for (int cls = 0; cls < CreditClasses; cls++) begin
        record_t next;
        next = record_d[cls];
        if (grant_seen[cls] && stamp_lt(grant_mark.stamp, next.stamp)) begin
          next.best = next.found ? higher(next.best, grant_value[cls]) : grant_value[cls];
          next.found = 1'b1;
        end

        // Lost updates of the other direction may have raised the limit in force
        if (forget) next.found = 1'b0;
        if (decide[cls]) next.valid = 1'b0;
        record_q[cls] <= next;
      end
    end
  end

endmodule
