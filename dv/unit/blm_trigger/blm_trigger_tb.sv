// Trigger sequencer unit test

module blm_trigger_tb;

  timeunit 1ns; timeprecision 1ps;

  import blm_pkg::*;

  localparam int unsigned Comparators = 8;
  localparam int unsigned States = 4;

  localparam logic [11:0] AddrCtrl = 12'h100;
  localparam logic [11:0] AddrStatus = 12'h104;
  localparam logic [11:0] AddrFilter = 12'h1B0;

  function automatic logic [11:0] cmp_addr(input int unsigned k, input int unsigned word);
    return 12'h110 + 12'(16 * k + 4 * word);
  endfunction

  function automatic logic [11:0] state_addr(input int unsigned s, input int unsigned word);
    return 12'h190 + 12'(8 * s + 4 * word);
  endfunction

  logic clk = 1'b0;
  logic rst_n;
  logic flush = 1'b0;
  ts_t now = '0;
  reg_req_t regs_trig_req = '0;
  flit_rec_t [NumDir-1:0] match_rec = '0;
  txn_slots_t [NumDir-1:0] check_trig_txn = '0;
  event_t merge_trig_event = '0;
  reg_rsp_t trig_regs_rsp;
  logic trig_host_trigger;
  event_t trig_event;
  filter_cfg_t trig_cap_filter;

  always #1.176 clk = ~clk;

  blm_trigger u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .now              (now),
      .regs_trig_req    (regs_trig_req),
      .match_rec        (match_rec),
      .check_trig_txn   (check_trig_txn),
      .merge_trig_event (merge_trig_event),
      .trig_regs_rsp    (trig_regs_rsp),
      .trig_host_trigger(trig_host_trigger),
      .trig_event       (trig_event),
      .trig_cap_filter  (trig_cap_filter)
  );

  int errors = 0;
  int fires = 0;
  int occurrences = 0;
  string test_name;

  always @(posedge clk) now <= now + 1'b1;

  // Configuration as software wrote it
  logic [7:0] cfg_sel[Comparators];
  logic [31:0] cfg_value[Comparators];
  logic [31:0] cfg_mask[Comparators];
  logic [12:0] cfg_cond[States];
  logic [15:0] cfg_count[States];

  // Field of one item as the field table defines it, zero-extended
  function automatic bit field_of(input int unsigned source, input int unsigned field,
                                  input flit_rec_t rec, input logic [31:0] txn, input event_t ev,
                                  output logic [31:0] value);
    value = '0;
    case (source)
      0:
      case (field)
        0: value = 32'(rec.hdr.ftype);
        1: value = 32'(rec.hdr.seq);
        2: value = 32'(rec.hdr.ack);
        3: value = 32'(rec.hdr.nak);
        4: value = 32'(rec.hdr.replay);
        5: value = 32'(rec.status);
        6: value = 32'(rec.replay_class);
        7: value = 32'(rec.hdr.start);
        default: return 0;
      endcase
      1:
      case (field)
        0: value = 32'(txn[31:30]);
        1: value = 32'(txn[29:24]);
        2: value = 32'(txn[23:16]);
        3: value = 32'(txn[15:0]);
        4: value = txn;
        default: return 0;
      endcase
      2:
      case (field)
        0: value = 32'(ev.code);
        1: value = 32'(ev.seq);
        2: value = 32'(ev.count);
        default: return 0;
      endcase
      default: return 0;
    endcase
    return 1;
  endfunction

  // Width of a listed field, 0 for a field that the table does not list
  function automatic int unsigned field_width(input int unsigned source, input int unsigned field);
    int unsigned record_width[8] = '{3, 10, 10, 2, 1, 3, 2, 6};
    int unsigned txn_width[5] = '{2, 6, 8, 16, 32};
    int unsigned event_width[3] = '{6, 10, 8};
    case (source)
      0: return (field < 8) ? record_width[field] : 0;
      1: return (field < 5) ? txn_width[field] : 0;
      2: return (field < 3) ? event_width[field] : 0;
      default: return 0;
    endcase
  endfunction

  function automatic logic [31:0] width_ones(input logic [7:0] sel);
    int unsigned width = field_width(sel[1:0], sel[7:4]);
    return (width >= 32) ? 32'hFFFF_FFFF : ((32'd1 << width) - 32'd1);
  endfunction

  function automatic bit dir_ok(input int unsigned k, input dir_t dir);
    return (cfg_sel[k][3:2] == 2'd2) || (cfg_sel[k][3:2] == 2'(dir));
  endfunction

  function automatic bit cmp_match(input int unsigned k);
    int unsigned source = cfg_sel[k][1:0];
    int unsigned field = cfg_sel[k][7:4];
    logic [31:0] value;
    flit_rec_t rec;
    rec = match_rec[1].valid ? match_rec[1] : match_rec[0];
    if (source == 0 && rec.valid && dir_ok(k, rec.dir)) begin
      if (field_of(
              0, field, rec, '0, '0, value
          ) && (value & cfg_mask[k]) == (cfg_value[k] & cfg_mask[k]))
        return 1;
    end
    if (source == 1) begin
      for (int unsigned d = 0; d < NumDir; d++) begin
        if (!dir_ok(k, dir_t'(d))) continue;
        for (int unsigned s = 0; s < CheckSlots; s++) begin
          if (!check_trig_txn[d].valid[s]) continue;
          if (field_of(
                  1, field, '0, check_trig_txn[d].hdr[s], '0, value
              ) && (value & cfg_mask[k]) == (cfg_value[k] & cfg_mask[k]))
            return 1;
        end
      end
    end
    if (source == 2 && merge_trig_event.valid && dir_ok(k, merge_trig_event.dir)) begin
      if (field_of(
              2, field, '0, '0, merge_trig_event, value
          ) && (value & cfg_mask[k]) == (cfg_value[k] & cfg_mask[k]))
        return 1;
    end
    return 0;
  endfunction

  // Reference sequencer
  bit m_armed;
  bit m_fired;
  int unsigned m_state;
  int unsigned m_count;
  logic [Comparators-1:0] m_match;
  bit m_fire;
  bit m_arm_write;
  bit m_disarm_write;

  always @(posedge clk) begin
    automatic bit fire_now = 0;
    if (!rst_n) begin
      m_armed = 0;
      m_fired = 0;
      m_state = 0;
      m_count = 0;
      m_match = '0;
    end else if (flush) begin
      m_armed = 0;
      m_state = 0;
      m_count = 0;
      m_match = '0;
    end else begin
      if (m_disarm_write) begin
        m_armed = 0;
      end else if (m_arm_write) begin
        m_armed = 1;
        m_fired = 0;
        m_state = 0;
        m_count = 0;
      end else if (m_armed) begin
        automatic logic [7:0] set = cfg_cond[m_state][7:0];
        automatic bit met = cfg_cond[m_state][8] ? ((m_match & set) == set) : |(m_match & set);
        automatic int unsigned target = (cfg_count[m_state] == 0) ? 1 : cfg_count[m_state];
        if (met) begin
          occurrences++;
          if (m_count + 1 < target) begin
            m_count++;
          end else if (cfg_cond[m_state][12]) begin
            m_armed  = 0;
            m_fired  = 1;
            m_count  = 0;
            fire_now = 1;
          end else begin
            m_state = cfg_cond[m_state][11:10];
            m_count = 0;
          end
        end
      end
      for (int unsigned k = 0; k < Comparators; k++) m_match[k] = cmp_match(k);
    end
    m_fire <= fire_now;
  end

  // Compare the trigger and its event every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      if (trig_host_trigger !== m_fire) begin
        $error("trigger is %b, expected %b", trig_host_trigger, m_fire);
        errors++;
      end
      if (trig_event.valid !== m_fire || (m_fire && (trig_event.code != EV_TRIGGER ||
                                                     trig_event.ts != now))) begin
        $error("trigger event %p does not match", trig_event);
        errors++;
      end
      if (m_fire) fires++;
    end
  end

  // Register bus
  task automatic reg_access(input logic [11:0] addr, input bit write, input logic [31:0] data,
                            input logic [3:0] strobes, output logic [31:0] rdata, output bit err);
    @(negedge clk);
    regs_trig_req <= '0;
    regs_trig_req.setup <= 1'b1;
    regs_trig_req.addr <= addr[11:2];
    @(negedge clk);
    regs_trig_req.setup <= 1'b0;
    regs_trig_req.write <= write;
    regs_trig_req.wdata <= data;
    regs_trig_req.wstrb <= strobes;
    if (write && addr == AddrCtrl && strobes[0]) begin
      m_arm_write = data[0];
      m_disarm_write = data[1];
    end
    @(posedge clk);
    #0.1;
    m_arm_write = 0;
    m_disarm_write = 0;
    rdata = trig_regs_rsp.rdata;
    err = trig_regs_rsp.err;
    @(negedge clk);
    regs_trig_req <= '0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    reg_access(addr, 1'b1, data, 4'hF, rdata, err);
    if (err) begin
      $error("write of 0x%03h answered with an error", addr);
      errors++;
    end
  endtask

  // Write a word in two halves with partial strobes, the other half of each write carrying junk
  task automatic reg_write_split(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    reg_access(addr, 1'b1, ~data, 4'hF, rdata, err);
    reg_access(addr, 1'b1, {~data[31:16], data[15:0]}, 4'h3, rdata, err);
    reg_access(addr, 1'b1, {data[31:16], ~data[15:0]}, 4'hC, rdata, err);
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value,
                             input bit err_expected);
    logic [31:0] rdata;
    bit err;
    reg_access(addr, 1'b0, '0, 4'h0, rdata, err);
    if (rdata !== value || err !== err_expected) begin
      $error("0x%03h read 0x%08h err %0d, expected 0x%08h err %0d", addr, rdata, err, value,
             err_expected);
      errors++;
    end
  endtask

  // Random items drawn from small sets, so that comparators hit often
  logic [31:0] txn_pool[8];
  bit traffic_on = 0;
  bit directed = 0;

  always @(negedge clk) begin
    if (!directed) begin
      match_rec <= '0;
      check_trig_txn <= '0;
      merge_trig_event <= '0;
    end
    if (traffic_on) begin
      if ($urandom_range(0, 3) == 0) begin
        flit_rec_t rec = '0;
        rec.valid = 1'b1;
        rec.dir = dir_t'($urandom_range(0, 1));
        rec.rec_class = rec_class_e'($urandom_range(0, 5));
        rec.replay_class = replay_class_e'($urandom_range(0, 3));
        rec.status = flit_status_e'($urandom_range(0, 4));
        rec.hdr = {$urandom, 16'(0)};
        rec.hdr.ftype = 3'($urandom_range(0, 2));
        rec.hdr.nak = 2'($urandom_range(0, 2));
        rec.hdr.seq = 10'($urandom_range(0, 7));
        rec.signature = $urandom;
        rec.ts = {$urandom, $urandom};
        match_rec[rec.dir] <= rec;
      end
      for (int unsigned d = 0; d < NumDir; d++) begin
        for (int unsigned s = 0; s < CheckSlots; s++) begin
          if ($urandom_range(0, 5) == 0) begin
            check_trig_txn[d].valid[s] <= 1'b1;
            check_trig_txn[d].hdr[s] <= txn_pool[$urandom_range(
                0, 7
            )] ^ (($urandom_range(
                0, 3
            ) == 0) ? 32'(1 << $urandom_range(
                0, 31
            )) : 32'd0);
          end
        end
      end
      if ($urandom_range(0, 4) == 0) begin
        event_t ev = '0;
        ev.valid = 1'b1;
        ev.code = event_code_e'($urandom_range(1, 12));
        ev.dir = dir_t'($urandom_range(0, 1));
        ev.seq = seq_t'($urandom_range(0, 7));
        ev.count = 8'($urandom_range(1, 3));
        ev.ts = {$urandom, $urandom};
        merge_trig_event <= ev;
      end
    end
  end

  // Random configuration: each comparator aims at one field with a value taken from the pools
  task automatic configure();
    for (int unsigned k = 0; k < Comparators; k++) begin
      int unsigned source = $urandom_range(0, 2);
      int unsigned field;
      logic [31:0] value;
      logic [31:0] mask;
      case (source)
        0: field = $urandom_range(0, 7);
        1: field = $urandom_range(0, 4);
        default: field = $urandom_range(0, 2);
      endcase
      if ($urandom_range(0, 15) == 0) field = $urandom_range(8, 15);
      mask = ($urandom_range(0, 3) == 0) ? $urandom : 32'hFFFF_FFFF;
      case (source)
        0: value = $urandom_range(0, 7);
        1: begin
          logic [31:0] pick = txn_pool[$urandom_range(0, 7)];
          case (field)
            0: value = pick[31:30];
            1: value = pick[29:24];
            2: value = pick[23:16];
            3: value = pick[15:0];
            default: value = pick;
          endcase
        end
        default: value = $urandom_range(0, 12);
      endcase
      if ($urandom_range(0, 9) == 0) value = value | 32'h8000_0000;
      cfg_sel[k] = {
        4'(field), 2'($urandom_range(0, 3) == 0 ? 3 : $urandom_range(0, 2)), 2'(source)
      };

      // Keep what the comparator keeps: the field's bits, and value bits under the mask
      cfg_mask[k]  = mask & width_ones(cfg_sel[k]);
      cfg_value[k] = value & cfg_mask[k];

      // Write the select first, then value and mask in either order, whole or by halves
      reg_write(cmp_addr(k, 0), cfg_sel[k]);
      case ($urandom_range(
          0, 2
      ))
        0: begin
          reg_write(cmp_addr(k, 1), value);
          reg_write(cmp_addr(k, 2), mask);
        end
        1: begin
          reg_write(cmp_addr(k, 2), mask);
          reg_write_split(cmp_addr(k, 1), value);
        end
        default: begin
          reg_write_split(cmp_addr(k, 2), mask);
          reg_write_split(cmp_addr(k, 1), value);
        end
      endcase
    end
    for (int unsigned s = 0; s < States; s++) begin
      logic [12:0] cond = '0;
      logic [15:0] count;
      cond[7:0] = 8'($urandom);
      cond[8] = $urandom_range(0, 1);
      cond[11:10] = 2'($urandom_range(0, 3));
      cond[12] = ($urandom_range(0, 1) == 0);
      count = 16'($urandom_range(0, 4));
      // The sequencer may still be armed, and it takes new settings from the cycle after the
      // write, so the model takes them only once the write is done
      reg_write(state_addr(s, 0), 32'(cond) | 32'h0000_E200);
      cfg_cond[s] = cond;
      reg_write(state_addr(s, 1), 32'(count));
      cfg_count[s] = count;
    end
  endtask

  // Read every register back as the comparators keep it
  task automatic check_readback();
    for (int unsigned k = 0; k < Comparators; k++) begin
      expect_read(cmp_addr(k, 0), 32'(cfg_sel[k]), 0);
      expect_read(cmp_addr(k, 1), cfg_value[k], 0);
      expect_read(cmp_addr(k, 2), cfg_mask[k], 0);
      expect_read(cmp_addr(k, 3), 0, 1);
    end
    for (int unsigned s = 0; s < States; s++) begin
      expect_read(state_addr(s, 0), 32'(cfg_cond[s]), 0);
      expect_read(state_addr(s, 1), 32'(cfg_count[s]), 0);
    end
  endtask

  task automatic check_status();
    expect_read(AddrStatus, {16'(m_count), 12'd0, m_fired, m_armed, 2'(m_state)}, 0);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    for (int unsigned entry = 0; entry < 8; entry++) begin
      txn_pool[entry] = $urandom;
    end
    for (int unsigned k = 0; k < Comparators; k++) begin
      cfg_sel[k]   = '0;
      cfg_value[k] = '0;
      cfg_mask[k]  = '0;
    end
    for (int unsigned s = 0; s < States; s++) begin
      cfg_cond[s]  = '0;
      cfg_count[s] = '0;
    end
    m_arm_write = 0;
    m_disarm_write = 0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    $display("trigger test %s", test_name);

    // Reset values, filter and unlisted offsets
    check_readback();
    expect_read(AddrCtrl, 0, 0);
    expect_read(AddrStatus, 0, 0);
    expect_read(AddrFilter, 32'h3F, 0);
    expect_read(12'h108, 0, 1);
    expect_read(12'h1B4, 0, 1);
    expect_read(12'h1FC, 0, 1);
    reg_write(AddrFilter, 32'hFFFF_FFFF);
    expect_read(AddrFilter, 32'h13F, 0);
    if (trig_cap_filter !==
        '{dir_en: 2'b11, good_new: 1, duplicate: 1, replay: 1, bad: 1, full: 1}
        ) begin
      $error("filter output %p", trig_cap_filter);
      errors++;
    end

    // Check what a comparator keeps of its value and mask
    $display("comparator readback");
    reg_write(cmp_addr(0, 0), {4'd2, 2'd2, 2'd1});
    expect_read(cmp_addr(0, 1), 32'h0000_0000, 0);
    expect_read(cmp_addr(0, 2), 32'h0000_00FF, 0);
    reg_write(cmp_addr(0, 1), 32'h1234_56A5);
    expect_read(cmp_addr(0, 1), 32'h0000_00A5, 0);
    reg_write(cmp_addr(0, 2), 32'hFFFF_FF0F);
    expect_read(cmp_addr(0, 1), 32'h0000_0005, 0);
    expect_read(cmp_addr(0, 2), 32'h0000_000F, 0);
    reg_write(cmp_addr(0, 2), 32'h0000_00FF);
    expect_read(cmp_addr(0, 1), 32'h0000_0005, 0);
    expect_read(cmp_addr(0, 2), 32'h0000_00FF, 0);
    reg_write(cmp_addr(0, 0), {4'd4, 2'd0, 2'd1});
    expect_read(cmp_addr(0, 1), 32'h0000_0000, 0);
    expect_read(cmp_addr(0, 2), 32'hFFFF_FFFF, 0);
    reg_write(cmp_addr(0, 1), 32'hC0DE_0001);
    expect_read(cmp_addr(0, 1), 32'hC0DE_0001, 0);
    reg_write(cmp_addr(0, 0), {4'd0, 2'd1, 2'd0});
    expect_read(cmp_addr(0, 1), 32'h0000_0000, 0);
    expect_read(cmp_addr(0, 2), 32'h0000_0007, 0);
    reg_write(cmp_addr(0, 0), {4'd9, 2'd0, 2'd2});
    expect_read(cmp_addr(0, 2), 32'h0000_0000, 0);

    // Return comparator 0 to its reset setting
    reg_write(cmp_addr(0, 0), 32'h0);
    reg_write(cmp_addr(0, 2), 32'h0);
    check_readback();

    case (test_name)
      "random": begin
        for (int unsigned round = 0; round < 80; round++) begin
          traffic_on = 0;
          repeat (3) @(negedge clk);
          configure();
          check_readback();
          traffic_on = 1;
          reg_write(AddrCtrl, 32'h1);
          repeat ($urandom_range(20, 400)) @(negedge clk);
          if ($urandom_range(0, 4) == 0) begin
            reg_write(AddrCtrl, 32'h2);
          end else if ($urandom_range(0, 4) == 0) begin
            flush <= 1'b1;
            @(negedge clk);
            flush <= 1'b0;
          end
          traffic_on = 0;
          repeat (4) @(negedge clk);
          check_status();
          if (round % 20 == 19) begin
            $display("random: %0d rounds, %0d triggers, %0d occurrences", round + 1, fires,
                     occurrences);
          end
        end
      end
      "r13": begin
        directed = 1;
        // Two comparators ANDed may match on two transactions of one cycle, and a cycle in which
        // several items match adds one occurrence
        cfg_sel[0] = {4'd2, 2'd2, 2'd1};
        cfg_value[0] = 32'h05;
        cfg_mask[0] = 32'hFF;
        cfg_sel[1] = {4'd2, 2'd2, 2'd1};
        cfg_value[1] = 32'h06;
        cfg_mask[1] = 32'hFF;
        for (int unsigned k = 0; k < 2; k++) begin
          reg_write(cmp_addr(k, 0), cfg_sel[k]);
          reg_write(cmp_addr(k, 1), cfg_value[k]);
          reg_write(cmp_addr(k, 2), cfg_mask[k]);
        end
        cfg_cond[0]  = 13'h1103;
        cfg_count[0] = 16'd2;
        reg_write(state_addr(0, 0), 32'(cfg_cond[0]));
        reg_write(state_addr(0, 1), 32'(cfg_count[0]));
        reg_write(AddrCtrl, 32'h1);
        // Tags 5 and 6 in two slots of different directions, and a second tag 5
        @(negedge clk);
        check_trig_txn[0].valid[0] <= 1'b1;
        check_trig_txn[0].hdr[0] <= 32'h4000_0000 | (32'h05 << 16);
        check_trig_txn[0].valid[CheckSlots-2] <= 1'b1;
        check_trig_txn[0].hdr[CheckSlots-2] <= 32'h4000_0000 | (32'h05 << 16);
        check_trig_txn[1].valid[CheckSlots-1] <= 1'b1;
        check_trig_txn[1].hdr[CheckSlots-1] <= 32'h4000_0000 | (32'h06 << 16);
        @(negedge clk);
        check_trig_txn <= '0;
        repeat (3) @(negedge clk);
        check_status();
        if (m_count != 1 || fires != 0) begin
          $error("r13: one cycle of matches counted %0d occurrences, %0d triggers", m_count, fires);
          errors++;
        end
        // Only one of the two in a cycle does not meet the condition
        check_trig_txn[0].valid[0] <= 1'b1;
        check_trig_txn[0].hdr[0]   <= 32'h4000_0000 | (32'h05 << 16);
        @(negedge clk);
        check_trig_txn <= '0;
        repeat (3) @(negedge clk);
        if (fires != 0) begin
          $error("r13: fired on one comparator of an ALL condition");
          errors++;
        end
        check_trig_txn[1].valid[1:0] <= 2'b11;
        check_trig_txn[1].hdr[0] <= 32'h0000_0000 | (32'h06 << 16);
        check_trig_txn[1].hdr[1] <= 32'h8000_0000 | (32'h05 << 16);
        @(negedge clk);
        check_trig_txn <= '0;
        repeat (3) @(negedge clk);
        if (fires != 1) begin
          $error("r13: %0d triggers after the second cycle, expected 1", fires);
          errors++;
        end
        check_status();
      end
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    $display("%0d triggers, %0d occurrences counted", fires, occurrences);
    if (fires == 0) begin
      $error("the trigger never fired");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
