// Top-level checks

module blm_lmon_assert
  import blm_pkg::*;
#(
    parameter int unsigned                    EventSources,
    parameter int unsigned                    SrcCrc,
    parameter int unsigned                    SrcTrack,
    parameter int unsigned                    SrcMatch,
    parameter int unsigned                    SrcFrame,
    parameter int unsigned                    SrcTrigger,
    parameter logic        [EventSources-1:0] MergeSources
) (
    input logic                            clk,
    input logic                            rst_sync_n,
    input replay_t   [blm_pkg::NumDir-1:0] match_host_replay,
    input flit_rec_t [blm_pkg::NumDir-1:0] match_rec,
    input event_t    [   EventSources-1:0] unit_merge_event
);

  // Name the sources that present at most one event per flit
  localparam logic [EventSources-1:0] DirPair = EventSources'((1 << NumDir) - 1);
  localparam logic [EventSources-1:0] SingleSources = (EventSources'(1) << SrcCrc)
      | (EventSources'(1) << SrcTrack) | (DirPair << SrcMatch) | (DirPair << SrcFrame);
  localparam logic [EventSources-1:0] TriggerSource = EventSources'(1) << SrcTrigger;

  typedef struct packed {
    event_code_e code;
    dir_t        dir;
    seq_t        seq;
  } event_key_t;

  logic unused_events;

  default clocking cb @(posedge clk);
  endclocking

  // The checks read the asynchronous reset only to switch themselves off
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_sync_n);
  /* verilator lint_on SYNCASYNCNET */

  // Keep the merged replay records and flit records to one direction a cycle
  a_one_replay :
  assert property (!(match_host_replay[0].valid && match_host_replay[1].valid))
  else $error("blm_lmon: replay records of both directions in one cycle");

  a_one_record :
  assert property (!(match_rec[0].valid && match_rec[1].valid))
  else $error("blm_lmon: flit records of both directions in one cycle");

  // Match the checked sources to the queues without merge logic, the trigger's aside
  if (SingleSources != (~MergeSources & ~TriggerSource)) begin : g_single_check
    $error(
        "blm_lmon_assert: sources %h checked for repeats, but queues %h have no merge logic",
        SingleSources,
        ~MergeSources & ~TriggerSource
    );
  end

  // Leave the other sources to the merger's checker
  assign unused_events = ^unit_merge_event;

  // Check that these sources present at most one event per flit
  for (genvar s = 0; s < EventSources; s++) begin : g_source
    if (SingleSources[s]) begin : g_single
      event_key_t event_key;

      assign event_key = '{
              code: unit_merge_event[s].code,
              dir: unit_merge_event[s].dir,
              seq: unit_merge_event[s].seq
          };

      for (genvar back = 1; back < BeatsPerFlit; back++) begin : g_back
        a_one_per_flit :
        assert property (unit_merge_event[s].valid && $past(unit_merge_event[s].valid, back)
            |-> event_key != $past(event_key, back))
        else
          $error(
              "blm_lmon: source %0d repeats code %02h dir %0d seq %0d after %0d cycles",
              s,
              $sampled(unit_merge_event[s].code),
              $sampled(unit_merge_event[s].dir),
              $sampled(unit_merge_event[s].seq),
              back
          );
      end
    end
  end

endmodule

bind blm_lmon blm_lmon_assert #(
    .EventSources(EventSources),
    .SrcCrc      (SrcCrc),
    .SrcTrack    (SrcTrack),
    .SrcMatch    (SrcMatch),
    .SrcFrame    (SrcFrame),
    .SrcTrigger  (SrcTrigger),
    .MergeSources(MergeSources)
) u_lmon_assert (.*);
