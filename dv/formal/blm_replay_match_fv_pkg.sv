// Replay matcher proof choices

package blm_replay_match_fv_pkg;

  import blm_pkg::*;

  // Tracker classes the stimulus may pick, any other code is a repeat
  localparam logic [2:0] KindBad = 3'd0;
  localparam logic [2:0] KindIdle = 3'd1;
  localparam logic [2:0] KindReserved = 3'd2;
  localparam logic [2:0] KindNew = 3'd3;

  // Free choices of one cycle
  typedef struct packed {
    logic       flush;
    logic       start;
    dir_t       dir;
    logic [2:0] kind;
    logic       seed;
    logic       unsent;
    logic       replay;
    seq_t       seq;
    logic [1:0] signature;
    seq_t       ack;
    logic [1:0] nak;
    logic       seq_en;
    logic       known;
    logic [3:0] timeout;
  } match_choice_t;

endpackage
