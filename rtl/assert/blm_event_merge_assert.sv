// Event merger checks

module blm_event_merge_assert
  import blm_pkg::*;
#(
    parameter int unsigned Sources = 6,
    parameter logic [Sources-1:0] TimeoutSource = '0,
    parameter logic [Sources-1:0] SourceMerge = '1,
    parameter int unsigned SourceDepth[Sources] = '{default: 2},
    parameter logic [5:0] SourceCodeMask[Sources] = '{default: '1},
    parameter logic [5:0] SourceCodeBase[Sources] = '{default: '0},
    parameter logic [Sources-1:0] SourceDirFixed = '0,
    parameter logic [Sources-1:0] SourceDir = '0,
    parameter int unsigned FillW = 3,
    parameter logic [Sources-1:0] SourceShortTs = '0,
    parameter int unsigned StoredTsW = 32,
    parameter int unsigned ShortTsW = 16
) (
    input logic                            clk,
    input logic                            rst_n,
    input ts_t                             now,
    input event_t [Sources-1:0]            unit_merge_event,
    input event_t                          merge_host_event,
    input logic   [Sources-1:0]            merge_regs_lost,
    input logic   [Sources-1:0]            queue_busy,
    input logic   [Sources-1:0]            push,
    input logic   [Sources-1:0]            repeat_seen,
    input logic   [Sources-1:0]            coalesce,
    input logic   [Sources-1:0]            lost,
    input logic   [Sources-1:0]            grant,
    input logic   [Sources-1:0][FillW-1:0] fill
);

  default clocking cb @(posedge clk);
  endclocking

  // Sampling rst_n in the checks trips the sync-and-async flop warning on the design's reset
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);

  // Checks that look back one cycle also wait for a cycle out of reset, because an attempt may
  // start in the cycle the reset is released

  // Check the arbiter
  a_grant_onehot :
  assert property ($onehot0(grant))
  else $error("blm_event_merge: grant %b is not one-hot", grant);

  a_grant_busy :
  assert property ((grant & ~queue_busy) == '0)
  else $error("blm_event_merge: grant %b to an empty queue (busy %b)", grant, queue_busy);

  a_work_conserving :
  assert property ((queue_busy != '0) |-> (grant != '0))
  else $error("blm_event_merge: queues %b wait with no grant", queue_busy);

  a_flit_first :
  assert property (((grant & TimeoutSource) != '0) |-> ((queue_busy & ~TimeoutSource) == '0))
  else $error("blm_event_merge: timeout queue served while a flit-shown queue waits");

  // Check the merged output
  a_output_follows_grant :
  assert property ($past(rst_n) |-> merge_host_event.valid == $past(grant != '0))
  else $error("blm_event_merge: output valid does not follow the grant");

  a_output_count :
  assert property (merge_host_event.valid |-> (merge_host_event.count != '0))
  else $error("blm_event_merge: merged event with count 0");

  a_output_known :
  assert property (merge_host_event.valid |-> !$isunknown(merge_host_event))
  else $error("blm_event_merge: merged event has unknown bits");

  a_lost_registered :
  assert property ($past(rst_n) |-> merge_regs_lost == $past(lost))
  else $error("blm_event_merge: lost pulses do not follow the queues");

  for (genvar s = 0; s < Sources; s++) begin : g_source
    localparam int unsigned QueueDepth = SourceDepth[s];

    // Check the source contract
    a_source_count :
    assert property (unit_merge_event[s].valid |-> (unit_merge_event[s].count != '0))
    else $error("blm_event_merge: source %0d sent an event with count 0", s);

    // Check that a source varies only the key bits its queue stores
    a_source_code :
    assert property (unit_merge_event[s].valid |-> ((unit_merge_event[s].code & ~SourceCodeMask[s])
        == (SourceCodeBase[s] & ~SourceCodeMask[s])))
    else $error("blm_event_merge: source %0d sent code %02h outside its set", s,
                unit_merge_event[s].code);

    a_source_dir :
    assert property (unit_merge_event[s].valid && SourceDirFixed[s]
        |-> unit_merge_event[s].dir == SourceDir[s])
    else $error("blm_event_merge: source %0d sent direction %0d", s, unit_merge_event[s].dir);

    // Check that a source without merge logic sends single events, since its rows keep no count
    if (!SourceMerge[s]) begin : g_single
      a_source_single :
      assert property (unit_merge_event[s].valid |-> (unit_merge_event[s].count == 8'd1))
      else
        $error(
            "blm_event_merge: source %0d has no merge logic but sent count %0d",
            s,
            unit_merge_event[s].count
        );
    end

    // Keep every timestamp in the past and far inside the range of the stored low bits
    localparam int unsigned SourceTsW = SourceShortTs[s] ? ShortTsW : StoredTsW;

    a_source_ts :
    assert property (unit_merge_event[s].valid |-> (unit_merge_event[s].ts <= now)
        && ((now - unit_merge_event[s].ts) < (ts_t'(1) << (SourceTsW - 1))))
    else
      $error(
          "blm_event_merge: source %0d timestamp %0d is not within 2^%0d cycles before %0d",
          s,
          unit_merge_event[s].ts,
          SourceTsW - 1,
          now
      );

    a_source_known :
    assert property (!$isunknown(unit_merge_event[s].valid))
    else $error("blm_event_merge: source %0d valid is unknown", s);

    // Queue, merge or lose each event once
    a_one_outcome :
    assert property (unit_merge_event[s].valid |-> $onehot({push[s], coalesce[s], lost[s]}))
    else
      $error(
          "blm_event_merge: source %0d event has outcome %b", s, {push[s], coalesce[s], lost[s]}
      );

    a_no_outcome :
    assert property (!unit_merge_event[s].valid |-> !(push[s] || coalesce[s] || lost[s]))
    else $error("blm_event_merge: source %0d acts with no event", s);

    // Check the queue
    a_fill_range :
    assert property (fill[s] <= FillW'(QueueDepth))
    else $error("blm_event_merge: source %0d fill %0d above depth", s, fill[s]);

    a_push_room :
    assert property (push[s] |-> (fill[s] < FillW'(QueueDepth)) || grant[s])
    else $error("blm_event_merge: source %0d pushed into a full queue", s);

    a_lost_full :
    assert property (lost[s] |-> (fill[s] == FillW'(QueueDepth)) && !grant[s])
    else $error("blm_event_merge: source %0d lost an event with room left", s);

    a_coalesce_busy :
    assert property (coalesce[s] |-> (fill[s] != '0))
    else $error("blm_event_merge: source %0d merged into an empty queue", s);

    // Merge every repeat the rule names. A queue without merge logic gives a repeat its own
    // entry or counts it lost, as any other event.
    if (SourceMerge[s]) begin : g_merge
      a_merge_repeat :
      assert property (coalesce[s] == repeat_seen[s])
      else $error("blm_event_merge: source %0d did not merge a repeat", s);
    end else begin : g_no_merge
      a_repeat_unmerged :
      assert property (repeat_seen[s] |-> !coalesce[s] && (push[s] || lost[s]))
      else
        $error(
            "blm_event_merge: source %0d merged or dropped a repeat of %02h seq %0d (outcome %b)",
            s,
            $sampled(unit_merge_event[s].code),
            $sampled(unit_merge_event[s].seq),
            $sampled({push[s], coalesce[s], lost[s]})
        );
    end

    a_fill_step :
    assert property ($past(
        rst_n
    ) |-> fill[s] == $past(
        fill[s]
    ) + FillW'($past(
        push[s]
    )) - FillW'($past(
        grant[s]
    )))
    else $error("blm_event_merge: source %0d fill did not follow push and pop", s);

    // Serve a flit-shown queue within one round
    if (!TimeoutSource[s]) begin : g_bounded
      a_bounded_wait :
      assert property (queue_busy[s] |-> ##[0:Sources-1] grant[s])
      else $error("blm_event_merge: source %0d waited more than %0d cycles", s, Sources);
    end
  end

endmodule

bind blm_event_merge blm_event_merge_assert #(
    .Sources      (Sources),
    .TimeoutSource(TimeoutSource),
    .SourceMerge  (SourceMerge),
    .SourceDepth  (SourceDepth),
    .SourceCodeMask(SourceCodeMask),
    .SourceCodeBase(SourceCodeBase),
    .SourceDirFixed(SourceDirFixed),
    .SourceDir    (SourceDir),
    .FillW        (FillW),
    .SourceShortTs(SourceShortTs),
    .StoredTsW    (StoredTsW),
    .ShortTsW     (ShortTsW)
) u_event_merge_assert (
    .clk             (clk),
    .rst_n           (rst_n),
    .now             (now),
    .unit_merge_event(unit_merge_event),
    .merge_host_event(merge_host_event),
    .merge_regs_lost (merge_regs_lost),
    .queue_busy      (queue_busy),
    .push            (push),
    .repeat_seen     (repeat_seen),
    .coalesce        (coalesce),
    .lost            (lost),
    .grant           (grant),
    .fill            (fill)
);
