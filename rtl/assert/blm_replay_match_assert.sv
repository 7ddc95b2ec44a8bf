// Replay matcher checks

// Checkers look at a few fields of wide records and sample the reset in their disable condition
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module blm_replay_match_assert
  import blm_pkg::*;
#(
    parameter dir_t Dir = 1'b0,
    localparam int unsigned IndexW = $clog2(ReplayEntries)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            flush,
    input cfg_check_t                      cfg_check,
    input track_flit_t                     track_flit,
    input replay_t                         match_host_replay,
    input flit_rec_t                       match_rec,
    input match_stat_t                     match_regs_stat,
    input event_t                          match_event,
    input event_t                          match_timer_event,
    input logic                            beat_first,
    input logic                            read_valid_q,
    input logic        [              1:0] capture_count_q,
    input logic                            write_pending_q,
    input logic                            ram_write,
    input logic                            flit_here,
    input logic                            flit_payload,
    input logic                            flit_replay,
    input logic                            flit_recorded,
    input logic                            flit_mismatch,
    input logic                            flit_unsent,
    input logic                            sel_hit,
    input logic                            write_known_q,
    input logic        [       IndexW-1:0] write_index_q,
    input logic        [       IndexW-1:0] flit_index,
    input logic                            sel_pending_q,
    input seq_t                            sel_seq_q,
    input logic                            sel_running_q,
    input logic                            goback_open_q,
    input logic                            goback_running_q,
    input logic                            goback_answered_q,
    input logic                            goback_train_q,
    input logic                            goback_seen_q,
    input logic                            goback_acked_q,
    input logic                            goback_closes,
    input logic                            state_lost,
    input logic                            flit_outage,
    input logic        [ReplayEntries-1:0] entry_valid_q,
    input logic                            ack_here,
    input ack_t                            track_ack,
    input logic        [              1:0] unseen_retired,
    input logic                            unseen_carry_q,
    input logic                            sel_expires,
    input logic                            goback_expires
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || $sampled(
      flush
  ));

  function automatic logic behind(input seq_t a, input seq_t b);
    seq_t distance;
    distance = seq_diff(a, b);
    return distance[SeqW-1];
  endfunction

  // Acknowledgements and verdicts of this direction come from different flits, a flit apart
  a_ack_apart :
  assert property (!(ack_here && flit_here));

  // One record per verdict of this direction, one cycle later
  a_record_per_verdict :
  assert property (flit_here && !flush |=> match_rec.valid);
  a_record_has_verdict :
  assert property (!$past(flit_here) |-> !match_rec.valid);
  a_record_dir :
  assert property (match_rec.valid |-> match_rec.dir == Dir);

  // Idle records are zero, because the top ORs both directions
  a_record_zero :
  assert property (!match_rec.valid |-> match_rec == '0);
  a_replay_zero :
  assert property (!match_host_replay.valid |-> match_host_replay == '0);

  // Each replay gets exactly one replay record with one class
  a_replay_once :
  assert property (match_host_replay.valid ==
                   (match_rec.valid && match_rec.rec_class inside {REC_DUPLICATE, REC_REPLAY}));
  a_replay_classed :
  assert property (match_host_replay.valid |->
                   match_host_replay.replay_class != REPLAY_NONE &&
                   match_host_replay.replay_class == match_rec.replay_class);
  a_not_replay_unclassed :
  assert property (match_rec.valid && !match_host_replay.valid |->
                   match_rec.replay_class == REPLAY_NONE);
  a_replay_counted_once :
  assert property (!$past(
      flush
  ) |-> $countones(
      {match_regs_stat.selective, match_regs_stat.goback, match_regs_stat.timeout}
  ) == ($past(
      flit_here && flit_replay
  ) ? 1 : 0));

  // A selective replay pairs with the NAK of its own sequence, a go-back one with a NAK not after it
  a_selective_pairs_own :
  assert property (match_host_replay.valid && match_host_replay.replay_class == REPLAY_SELECTIVE
                   |-> match_host_replay.nak_seq == match_host_replay.seq);
  a_goback_in_range :
  assert property (match_host_replay.valid && match_host_replay.replay_class == REPLAY_GOBACK
                   |-> !behind(
      match_host_replay.seq, match_host_replay.nak_seq
  ));

  // A selective NAK is retired by its first replay, so no second replay pairs with it
  a_selective_retired :
  assert property (flit_here && flit_replay && sel_hit |=> !sel_pending_q);

  // A duplicate needs a seen original, which a new flit never has
  a_duplicate_repeat :
  assert property (flit_recorded |-> track_flit.seq_class == SEQ_REPEAT);
  a_mismatch_or_unsent :
  assert property (flit_here |-> !(flit_mismatch && flit_unsent));

  // Events follow the enable
  a_event_enabled :
  assert property (match_event.valid |-> $past(cfg_check.seq_en));
  a_event_code :
  assert property (match_event.valid |->
                   match_event.code inside {EV_REPLAY_MISMATCH, EV_REPLAY_UNSENT});
  a_timer_enabled :
  assert property (match_timer_event.valid |-> $past(cfg_check.seq_en));
  a_one_expiry :
  assert property (!(sel_expires && goback_expires));

  // Reads of one direction are at least a flit apart, so the write buffer drains in one cycle
  a_read_spacing :
  assert property (beat_first |=> !beat_first [* 3]);
  a_write_drains :
  assert property (write_pending_q && !ram_write |=> ram_write);
  a_write_not_lost :
  assert property (flit_here && flit_payload |-> !write_pending_q || ram_write);

  // Each verdict finds its read result, and at most two wait
  a_capture_ready :
  assert property (flit_here |-> capture_count_q != '0);
  a_capture_bound :
  assert property (capture_count_q <= 2'd2);
  a_capture_no_overflow :
  assert property (read_valid_q && !flit_here |-> capture_count_q != 2'd2);

  // Records and timers agree
  a_running_pending :
  assert property (sel_running_q |-> sel_pending_q);
  a_goback_running_open :
  assert property (goback_running_q |-> goback_open_q && !goback_answered_q);

  // A lost state empties the table, and no flit meets an entry from before it
  a_lost_no_lookup :
  assert property (state_lost |-> !flit_recorded);
  a_lost_clears :
  assert property (state_lost && !(flit_here && flit_payload) |=> entry_valid_q == '0);

  // Go-back record marks agree
  a_goback_acked_answered :
  assert property (goback_acked_q |-> goback_answered_q);
  a_goback_seen_train :
  assert property (goback_seen_q |-> goback_train_q);

  // Only a new flit closes a go-back record, after one of its replays or an ack past its end
  a_goback_close_reason :
  assert property (goback_closes |-> !track_flit.hdr.replay &&
                   ((goback_answered_q && goback_seen_q) || goback_acked_q));
  a_goback_stays_open :
  assert property (goback_open_q && !goback_closes && !flit_outage |=> goback_open_q);

  // A second retirement is carried one cycle, and never meets another
  a_carry_alone :
  assert property (unseen_carry_q |-> unseen_retired != 2'b11);

  // The link never NAKs a flit before a pending selective NAK
  a_nak_not_before_selective :
  assert property (ack_here && track_ack.nak inside {NAK_SELECTIVE, NAK_GOBACK} && sel_pending_q
                   |-> !behind(
      seq_t'(track_ack.ack + 1'b1), sel_seq_q
  ));

  c_selective :
  cover property (match_host_replay.valid && match_host_replay.replay_class == REPLAY_SELECTIVE);
  c_goback :
  cover property (match_host_replay.valid && match_host_replay.replay_class == REPLAY_GOBACK);
  c_timeout :
  cover property (match_host_replay.valid && match_host_replay.replay_class == REPLAY_TIMEOUT);
  c_write_waits :
  cover property (write_pending_q && beat_first);
  c_forward :
  cover property (flit_here && write_known_q && write_index_q == flit_index && flit_recorded);
  c_two_retired :
  cover property (unseen_retired == 2'b11);
  c_lost_clears :
  cover property (state_lost && entry_valid_q != '0);
  c_goback_closed_by_ack :
  cover property (goback_closes && !goback_seen_q);

endmodule

bind blm_replay_match blm_replay_match_assert #(.Dir(Dir)) u_replay_match_assert (.*);
