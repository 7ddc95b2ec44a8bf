// Link tracker checks

// Checkers look at a few fields of wide records and sample the reset in their disable condition
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module blm_link_track_assert
  import blm_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     flush,
    input ts_t                      now,
    input verdict_t                 crc_down_verdict,
    input track_flit_t              track_flit,
    input ack_t                     track_ack,
    input event_t                   track_event,
    input logic        [NumDir-1:0] known_q,
    input seq_t        [NumDir-1:0] highest_q,
    input logic        [NumDir-1:0] check_off_q,
    input logic        [NumDir-1:0] track_rebuild_known,
    input logic        [NumDir-1:0] track_rebuild_place,
    input logic        [NumDir-1:0] lost_q,
    input seq_t        [NumDir-1:0] bad_count_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // One record per verdict, exactly one cycle later and in the same direction
  a_record_follows :
  assert property ($past(
      rst_n
  ) && !$past(
      flush
  ) |-> track_flit.valid == $past(
      crc_down_verdict.valid
  ));
  a_record_dir :
  assert property ($past(
      rst_n
  ) && track_flit.valid |-> track_flit.dir == $past(
      crc_down_verdict.dir
  ));

  // Acks come only with good payload or idle flits and name the opposite direction
  a_ack_with_record :
  assert property (track_ack.valid |-> track_flit.valid && track_ack.dir == ~track_flit.dir &&
                   track_flit.seq_class inside {SEQ_IDLE, SEQ_NEW, SEQ_REPEAT});
  a_ack_every_good :
  assert property (track_flit.valid && track_flit.seq_class inside {SEQ_IDLE, SEQ_NEW, SEQ_REPEAT}
                   |-> track_ack.valid);

  // A seed comes only from an unknown state, and a bad or reserved flit never looks good
  a_seed_new :
  assert property (track_flit.valid && track_flit.seed |-> track_flit.seq_class == SEQ_NEW);
  a_bad_status :
  assert property (track_flit.valid && track_flit.seq_class != SEQ_BAD |-> is_good(
      track_flit.status
  ));

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_dir
    a_seed_unknown :
    assert property ($past(
        rst_n
    ) && track_flit.valid && track_flit.dir == dir && track_flit.seed && !$past(
        flush
    ) |-> !$past(
        known_q[dir]
    ));

    // Highest moves only with a new flit, or with the ack that places a lost direction
    a_highest_new :
    assert property ($past(
        rst_n
    ) && !$past(
        flush
    ) && highest_q[dir] != $past(
        highest_q[dir]
    ) |-> (track_flit.valid && track_flit.dir == dir && track_flit.seq_class == SEQ_NEW &&
           highest_q[dir] == track_flit.hdr.seq[SeqW-1:0]) ||
        (track_rebuild_place[dir] && track_ack.valid && track_ack.dir == dir &&
         highest_q[dir] == track_ack.ack));

    // A lost direction never seeds, and its placement leaves a transmitter window of slack
    a_lost_no_seed :
    assert property (track_flit.valid && track_flit.dir == dir && $past(
        lost_q[dir]
    ) && !$past(
        flush
    ) |-> !track_flit.seed);
    a_place_slack :
    assert property (track_rebuild_place[dir] |-> bad_count_q[dir] >= seq_t'(SeqSpace / 4) &&
                     !lost_q[dir]);
    a_place_lost :
    assert property ($past(rst_n) && track_rebuild_place[dir] |-> $past(lost_q[dir]));

    c_place :
    cover property (track_rebuild_place[dir]);

    c_old_copy_unknown :
    cover property (track_flit.valid && track_flit.dir == dir && track_flit.hdr.replay &&
                    track_flit.seq_class == SEQ_REPEAT && !$past(
        known_q[dir]
    ));
  end

  // Only a fresh copy seeds, and the known flag goes out as it is held
  a_seed_fresh :
  assert property (track_flit.valid && track_flit.seed |-> !track_flit.hdr.replay);
  a_known_out :
  assert property ($past(
      rst_n
  ) && !$past(
      flush
  ) && !$past(
      crc_down_verdict.valid
  ) |-> track_rebuild_known == $past(
      known_q
  ));

  // A flit reaches its verdict well within the range of the loss counter
  a_verdict_age :
  assert property (crc_down_verdict.valid |-> (now - crc_down_verdict.ts) < 64);

  // No unsent acknowledgement is reported while the check is held off
  a_unsent_held_off :
  assert property (crc_down_verdict.valid && check_off_q[~crc_down_verdict.dir] && !flush |=>
                   !(track_event.valid && track_event.code == EV_ACK_UNSENT));

  // Events only with their flit
  a_event_record :
  assert property (track_event.valid |-> track_flit.valid);

  c_ack_unsent :
  cover property (track_event.valid && track_event.code == EV_ACK_UNSENT);
  c_reserved :
  cover property (track_flit.valid && track_flit.seq_class == SEQ_RSVD);
  c_held_off :
  cover property (crc_down_verdict.valid && check_off_q[~crc_down_verdict.dir]);


endmodule

bind blm_link_track blm_link_track_assert u_link_track_assert (.*);
