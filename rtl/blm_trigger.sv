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
  localparam int unsigned KeyW = 37;
  localparam int unsigned SelW = 8;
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

  // Comparator register words, in address order inside each group of four
  localparam logic [1:0] CmpSel = 2'd0;
  localparam logic [1:0] CmpValue = 2'd1;
  localparam logic [1:0] CmpMask = 2'd2;

  // STATE_COND fields
  localparam int unsigned CondAll = 8;
  localparam int unsigned CondNextLow = 10;
  localparam int unsigned CondFire = 12;

  // Configuration
  logic     [Comparators-1:0][  SelW-1:0] cmp_sel_q;
  logic     [Comparators-1:0][      31:0] cmp_value_q;
  logic     [Comparators-1:0][      31:0] cmp_mask_q;
  logic     [Comparators-1:0][  KeyW-1:0] cmp_accept0_q;
  logic     [Comparators-1:0][  KeyW-1:0] cmp_accept1_q;
  logic     [Comparators-1:0]             cmp_never_q;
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

  // Register access
  logic     [            5:0]             word;
  logic     [  CmpIndexW-1:0]             cmp_index;
  logic     [            1:0]             cmp_word;
  logic     [     StateW-1:0]             state_index;
  logic                                   state_word;
  logic                                   is_cmp;
  logic                                   is_state;
  logic                                   listed;
  logic     [           31:0]             byte_mask;
  logic     [           31:0]             read_data;
  reg_rsp_t                               rsp_q;

  assign word = regs_trig_req.addr[7:2];
  assign cmp_index = CmpIndexW'((word - WordCmpFirst) >> 2);
  assign cmp_word = word[1:0];
  assign state_index = StateW'((word - WordStateFirst) >> 1);
  assign state_word = word[0];
  assign is_cmp = (word >= WordCmpFirst) && (word <= WordCmpLast) && (cmp_word != 2'd3);
  assign is_state = (word >= WordStateFirst) && (word <= WordStateLast);
  assign listed      = is_cmp || is_state || (word == WordCtrl) || (word == WordStatus) ||
      (word == WordFilter);

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    assign byte_mask[8*lane+:8] = {8{regs_trig_req.wstrb[lane]}};
  end

  // Select one comparator for read-back and for compiling a write
  logic [SelW-1:0] sel_now;
  logic [    31:0] value_now;
  logic [    31:0] mask_now;

  assign sel_now   = cmp_sel_q[cmp_index];
  assign value_now = cmp_value_q[cmp_index];
  assign mask_now  = cmp_mask_q[cmp_index];

  // Merge the write into the selected comparator's registers and compile the result
  logic            cmp_write;
  logic [     1:0] source_next;
  logic [     3:0] field_next;
  logic [    31:0] value_next;
  logic [    31:0] mask_next;
  logic [KeyW-1:0] compile_accept0;
  logic [KeyW-1:0] compile_accept1;
  logic            compile_never;

  assign cmp_write = regs_trig_req.write && is_cmp;

  always_comb begin
    source_next = sel_now[1:0];
    field_next  = sel_now[7:4];
    value_next  = value_now;
    mask_next   = mask_now;
    case (cmp_word)
      CmpSel: begin
        if (regs_trig_req.wstrb[0]) begin
          source_next = regs_trig_req.wdata[1:0];
          field_next  = regs_trig_req.wdata[7:4];
        end
      end
      CmpValue: value_next = (value_now & ~byte_mask) | (regs_trig_req.wdata & byte_mask);
      CmpMask:  mask_next = (mask_now & ~byte_mask) | (regs_trig_req.wdata & byte_mask);
      default:  ;
    endcase
  end

  // Store each comparator through clock gates, one per byte lane of the raw registers and one for
  // the compiled form, so that no flop needs a hold multiplexer. Every gate also opens during
  // reset, so that the registers take their reset values without a reset edge.
  for (genvar c = 0; c < Comparators; c++) begin : g_cmp_store
    logic            this_write;
    logic [     3:0] lane_write;
    logic [     3:0] value_clk;
    logic [     3:0] mask_clk;
    logic            sel_clk;
    logic            compiled_clk;
    logic [SelW-1:0] sel_q;
    logic [KeyW-1:0] accept0_q;
    logic [KeyW-1:0] accept1_q;
    logic            never_q;

    assign this_write = cmp_write && (cmp_index == CmpIndexW'(c));
    assign lane_write = {4{this_write}} & regs_trig_req.wstrb;

    blm_clock_gate u_sel_gate (
        .clk    (clk),
        .en     ((lane_write[0] && (cmp_word == CmpSel)) || !rst_n),
        .test_en(1'b0),
        .gclk   (sel_clk)
    );

    blm_clock_gate u_compiled_gate (
        .clk    (clk),
        .en     (this_write || !rst_n),
        .test_en(1'b0),
        .gclk   (compiled_clk)
    );

    for (genvar lane = 0; lane < 4; lane++) begin : g_lane
      blm_clock_gate u_value_gate (
          .clk    (clk),
          .en     ((lane_write[lane] && (cmp_word == CmpValue)) || !rst_n),
          .test_en(1'b0),
          .gclk   (value_clk[lane])
      );

      blm_clock_gate u_mask_gate (
          .clk    (clk),
          .en     ((lane_write[lane] && (cmp_word == CmpMask)) || !rst_n),
          .test_en(1'b0),
          .gclk   (mask_clk[lane])
      );

      logic [7:0] value_q;
      logic [7:0] mask_q;

      always_ff @(posedge value_clk[lane] or negedge rst_n) begin
        if (!rst_n) begin
          value_q <= '0;
        end else begin
          value_q <= regs_trig_req.wdata[8*lane+:8];
        end
      end

      always_ff @(posedge mask_clk[lane] or negedge rst_n) begin
        if (!rst_n) begin
          mask_q <= '0;
        end else begin
          mask_q <= regs_trig_req.wdata[8*lane+:8];
        end
      end

      assign cmp_value_q[c][8*lane+:8] = value_q;
      assign cmp_mask_q[c][8*lane+:8]  = mask_q;
    end

    always_ff @(posedge sel_clk or negedge rst_n) begin
      if (!rst_n) begin
        sel_q <= '0;
      end else begin
        sel_q <= regs_trig_req.wdata[SelW-1:0];
      end
    end

    always_ff @(posedge compiled_clk or negedge rst_n) begin
      if (!rst_n) begin
        accept0_q <= '1;
        accept1_q <= '1;
        never_q   <= 1'b0;
      end else begin
        accept0_q <= compile_accept0;
        accept1_q <= compile_accept1;
        never_q   <= compile_never;
      end
    end

    assign cmp_sel_q[c]     = sel_q;
    assign cmp_accept0_q[c] = accept0_q;
    assign cmp_accept1_q[c] = accept1_q;
    assign cmp_never_q[c]   = never_q;
  end

  // Write the sequencer states and the filter, one clock gate per byte lane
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_q <= FilterReset;
    end else if (regs_trig_req.write && (word == WordFilter)) begin
      filter_q <= (filter_q & ~byte_mask[FilterW-1:0]) |
          (regs_trig_req.wdata[FilterW-1:0] & byte_mask[FilterW-1:0] & FilterWritable);
    end
  end

  // Compare the items of this cycle
  logic [Comparators-1:0][1:0] cmp_source;
  logic [Comparators-1:0][1:0] cmp_dir;

  for (genvar c = 0; c < Comparators; c++) begin : g_cmp_cfg
    assign cmp_source[c] = cmp_sel_q[c][1:0];
    assign cmp_dir[c]    = cmp_sel_q[c][3:2];
  end

  blm_trigger_match #(
      .Comparators(Comparators)
  ) u_match (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .cmp_source      (cmp_source),
      .cmp_dir         (cmp_dir),
      .cmp_never       (cmp_never_q),
      .cmp_accept0     (cmp_accept0_q),
      .cmp_accept1     (cmp_accept1_q),
      .match_rec       (match_rec),
      .check_trig_txn  (check_trig_txn),
      .merge_trig_event(merge_trig_event),
      .compile_source  (source_next),
      .compile_field   (field_next),
      .compile_value   (value_next),
      .compile_mask    (mask_next),
      .compile_accept0 (compile_accept0),
      .compile_accept1 (compile_accept1),
      .compile_never   (compile_never),
      .match_q         (match_q)
  );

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
  assign count_target = (state_count_q[state_q] == '0) ? CountW'(1) : state_count_q[state_q];
  assign count_next = {1'b0, count_q} + 1'b1;
  assign count_reached = count_next >= {1'b0, count_target};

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
      case (cmp_word)
        CmpSel:   read_data = 32'(sel_now);
        CmpValue: read_data = value_now;
        default:  read_data = mask_now;
      endcase
    end else if (is_state) begin
      read_data = state_word ? 32'(state_count_q[state_index]) : 32'(state_cond_q[state_index]);
    end else if (word == WordStatus) begin
      read_data = {count_q, 12'd0, fired_q, armed_q, state_q};
    end else if (word == WordFilter) begin
      read_data = 32'(filter_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else if (regs_trig_req.setup) begin
      rsp_q.rdata <= read_data;
      rsp_q.err   <= !listed;
    end
  end

  assign trig_regs_rsp = rsp_q;

endmodule
