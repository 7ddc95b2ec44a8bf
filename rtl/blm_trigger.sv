// Trigger sequencer and capture filter

module blm_trigger
  import blm_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  ts_t                      now,
    // The register file decodes the block, so address bits 11:8 are not looked at again
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_req_t                 regs_trig_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  flit_rec_t   [NumDir-1:0] match_rec,
    input  txn_slots_t  [NumDir-1:0] check_trig_txn,
    input  event_t                   merge_trig_event,
    output reg_rsp_t                 trig_regs_rsp,
    output logic                     trig_host_trigger,
    output event_t                   trig_event,
    output filter_cfg_t              trig_cap_filter
);

  localparam int unsigned Comparators = 8;
  localparam int unsigned CmpIndexW = $clog2(Comparators);
  localparam int unsigned States = 4;
  localparam int unsigned StateW = $clog2(States);
  localparam int unsigned CountW = 16;
  localparam int unsigned CondW = 13;
  localparam int unsigned FilterW = 9;
  localparam logic [FilterW-1:0] FilterReset = 9'h03F;
  localparam logic [FilterW-1:0] FilterWritable = 9'h13F;
  localparam logic [CondW-1:0] CondWritable = 13'h1DFF;

  // Word offsets inside the block (address bits 7:2)
  localparam logic [5:0] WordCtrl = 6'h00;
  localparam logic [5:0] WordStatus = 6'h01;
  localparam logic [5:0] WordCmpFirst = 6'h04;
  localparam logic [5:0] WordCmpLast = 6'h23;
  localparam logic [5:0] WordStateFirst = 6'h24;
  localparam logic [5:0] WordStateLast = 6'h2B;
  localparam logic [5:0] WordFilter = 6'h2C;

  // STATE_COND fields
  localparam int unsigned CondAll = 8;
  localparam int unsigned CondNextLow = 10;
  localparam int unsigned CondFire = 12;

  // Sequencer states and filter
  logic     [     States-1:0][ CondW-1:0] state_cond_q;
  logic     [     States-1:0][CountW-1:0] state_count_q;
  logic     [    FilterW-1:0]             filter_q;

  // Sequencer
  logic                                   armed_q;
  logic                                   fired_q;
  logic     [     StateW-1:0]             state_q;
  logic     [     CountW-1:0]             count_q;
  logic                                   fire_q;
  logic     [Comparators-1:0]             match_q;
  logic     [Comparators-1:0]             match_position_q;

  // Register access
  logic     [            5:0]             word;
  logic     [  CmpIndexW-1:0]             cmp_index;
  logic     [            1:0]             cmp_word;
  logic     [     StateW-1:0]             state_index;
  logic                                   state_word;
  logic                                   is_cmp;
  logic                                   is_state;
  logic                                   listed;
  logic     [           31:0]             read_data;
  reg_rsp_t                               rsp_q;

  assign word = regs_trig_req.addr[7:2];
  // Comparator k sits at position k + 1 (modulo 8) of the match unit, so the word's address
  // bits pick its position without a subtraction
  assign cmp_index = word[CmpIndexW+1:2];
  assign cmp_word = word[1:0];
  assign state_index = StateW'((word - WordStateFirst) >> 1);
  assign state_word = word[0];
  assign is_cmp = (word >= WordCmpFirst) && (word <= WordCmpLast) && (cmp_word != 2'd3);
  assign is_state = (word >= WordStateFirst) && (word <= WordStateLast);
  assign listed      = is_cmp || is_state || (word == WordCtrl) || (word == WordStatus) ||
      (word == WordFilter);

  // Write the sequencer states, one clock gate per byte lane
  for (genvar st = 0; st < States; st++) begin : g_state_store
    logic [1:0] cond_clk;
    logic [1:0] count_clk;

    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      localparam int unsigned CondLaneW = (lane == 0) ? 8 : CondW - 8;

      blm_clock_gate u_cond_gate (
          .clk(clk),
          .en     ((regs_trig_req.write && is_state && !state_word &&
                    (state_index == StateW'(st)) && regs_trig_req.wstrb[lane]) || !rst_n),
          .test_en(1'b0),
          .gclk(cond_clk[lane])
      );

      blm_clock_gate u_count_gate (
          .clk(clk),
          .en     ((regs_trig_req.write && is_state && state_word &&
                    (state_index == StateW'(st)) && regs_trig_req.wstrb[lane]) || !rst_n),
          .test_en(1'b0),
          .gclk(count_clk[lane])
      );

      logic [CondLaneW-1:0] cond_byte_q;
      logic [          7:0] count_byte_q;

      always_ff @(posedge cond_clk[lane] or negedge rst_n) begin
        if (!rst_n) begin
          cond_byte_q <= '0;
        end else begin
          cond_byte_q <= regs_trig_req.wdata[8*lane+:CondLaneW] & CondWritable[8*lane+:CondLaneW];
        end
      end

      always_ff @(posedge count_clk[lane] or negedge rst_n) begin
        if (!rst_n) begin
          count_byte_q <= '0;
        end else begin
          count_byte_q <= regs_trig_req.wdata[8*lane+:8];
        end
      end

      assign state_cond_q[st][8*lane+:CondLaneW] = cond_byte_q;
      assign state_count_q[st][8*lane+:8] = count_byte_q;
    end
  end

  // Write the filter, with its bits 6 and 7 held at zero
  logic filter_clk;

  blm_clock_gate u_filter_gate (
      .clk    (clk),
      .en     ((regs_trig_req.write && (word == WordFilter) && regs_trig_req.wstrb[0]) || !rst_n),
      .test_en(1'b0),
      .gclk   (filter_clk)
  );

  logic [7:0] filter_byte_q;
  logic       filter_full_q;

  always_ff @(posedge filter_clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_byte_q <= FilterReset[7:0];
    end else begin
      filter_byte_q <= regs_trig_req.wdata[7:0] & FilterWritable[7:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_full_q <= FilterReset[8];
    end else if (regs_trig_req.write && (word == WordFilter) && regs_trig_req.wstrb[1]) begin
      filter_full_q <= regs_trig_req.wdata[8];
    end
  end

  assign filter_q = {filter_full_q, filter_byte_q};

  // Compare the items of this cycle
  logic [31:0] cmp_rdata;

  blm_trigger_match #(
      .Comparators(Comparators)
  ) u_match (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .cmp_write       (regs_trig_req.write && is_cmp),
      .cmp_index       (cmp_index),
      .cmp_word        (cmp_word),
      .cmp_wdata       (regs_trig_req.wdata),
      .cmp_wstrb       (regs_trig_req.wstrb),
      .cmp_rdata       (cmp_rdata),
      .match_rec       (match_rec),
      .check_trig_txn  (check_trig_txn),
      .merge_trig_event(merge_trig_event),
      .match_q         (match_position_q)
  );

  for (genvar k = 0; k < Comparators; k++) begin : g_match
    assign match_q[k] = match_position_q[(k+1)%Comparators];
  end

  // Evaluate the current state's condition once per cycle
  logic [Comparators-1:0] cond_set;
  logic                   cond_all;
  logic                   cond_met;
  logic [     CountW-1:0] count_target;
  logic [       CountW:0] count_next;
  logic                   count_reached;
  logic                   arm;
  logic                   disarm;

  assign cond_set = state_cond_q[state_q][Comparators-1:0];
  assign cond_all = state_cond_q[state_q][CondAll];
  assign cond_met = cond_all ? ((match_q & cond_set) == cond_set) : |(match_q & cond_set);
  assign count_next = {1'b0, count_q} + 1'b1;

  // A COUNT of 0 is met by the first occurrence like a COUNT of 1, so the compare needs no
  // adjusted target
  assign count_reached = count_next >= {1'b0, state_count_q[state_q]};

  // Give the bound checker the target as the specification states it
  assign count_target = (state_count_q[state_q] == '0) ? CountW'(1) : state_count_q[state_q];

  assign arm = regs_trig_req.write && (word == WordCtrl) && regs_trig_req.wstrb[0] &&
      regs_trig_req.wdata[0];
  assign disarm = regs_trig_req.write && (word == WordCtrl) && regs_trig_req.wstrb[0] &&
      regs_trig_req.wdata[1];

  // Step the sequencer; DISARM wins over ARM in one write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      fired_q <= 1'b0;
      state_q <= '0;
      count_q <= '0;
      fire_q  <= 1'b0;
    end else if (flush) begin
      armed_q <= 1'b0;
      state_q <= '0;
      count_q <= '0;
      fire_q  <= 1'b0;
    end else if (disarm) begin
      armed_q <= 1'b0;
      fire_q  <= 1'b0;
    end else if (arm) begin
      armed_q <= 1'b1;
      fired_q <= 1'b0;
      state_q <= '0;
      count_q <= '0;
      fire_q  <= 1'b0;
    end else begin
      fire_q <= 1'b0;
      if (armed_q && cond_met) begin
        if (!count_reached) begin
          count_q <= count_next[CountW-1:0];
        end else if (state_cond_q[state_q][CondFire]) begin
          armed_q <= 1'b0;
          fired_q <= 1'b1;
          count_q <= '0;
          fire_q  <= 1'b1;
        end else begin
          state_q <= state_cond_q[state_q][CondNextLow+:StateW];
          count_q <= '0;
        end
      end
    end
  end

  assign trig_host_trigger = fire_q;

  always_comb begin
    trig_event       = '0;
    trig_event.valid = fire_q;
    trig_event.code  = EV_TRIGGER;
    trig_event.count = 8'd1;
    trig_event.ts    = now;
  end

  // Export the filter
  assign trig_cap_filter = '{
          dir_en: filter_q[1:0],
          good_new: filter_q[2],
          duplicate: filter_q[3],
          replay: filter_q[4],
          bad: filter_q[5],
          full: filter_q[8]
      };

  // Read back in the setup phase and hold the answer through the access phase
  always_comb begin
    read_data = '0;
    if (is_cmp) begin
      read_data = cmp_rdata;
    end else if (is_state) begin
      read_data = state_word ? 32'(state_count_q[state_index]) : 32'(state_cond_q[state_index]);
    end else if (word == WordStatus) begin
      read_data = {count_q, 12'd0, fired_q, armed_q, state_q};
    end else if (word == WordFilter) begin
      read_data = 32'(filter_q);
    end
  end

  logic rsp_clk;

  blm_clock_gate u_rsp_gate (
      .clk    (clk),
      .en     (regs_trig_req.setup || !rst_n),
      .test_en(1'b0),
      .gclk   (rsp_clk)
  );

  always_ff @(posedge rsp_clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q.rdata <= read_data;
      rsp_q.err   <= !listed;
    end
  end

  assign trig_regs_rsp = rsp_q;

endmodule
