// Capture ring unit test

module blm_capture_tb;

  timeunit 1ns; timeprecision 1ps;

  import blm_pkg::*;

  localparam int unsigned Rows = CaptureRows;
  localparam int unsigned Halves = 2 * Rows;
  localparam int unsigned Slots = Rows / 4;
  localparam int unsigned Spares = 4;
  localparam int unsigned RingSlots = Slots - Spares;
  localparam int unsigned FullRows = 4 * RingSlots;
  localparam int unsigned TimeoutCycles = 400_000;

  // Register byte offsets
  localparam logic [11:0] AddrCtrl = 12'h200;
  localparam logic [11:0] AddrStatus = 12'h204;
  localparam logic [11:0] AddrPre = 12'h208;
  localparam logic [11:0] AddrPost = 12'h20C;
  localparam logic [11:0] AddrTriggerRow = 12'h210;
  localparam logic [11:0] AddrWindowRow = 12'h214;
  localparam logic [11:0] AddrDropped = 12'h218;
  localparam logic [11:0] AddrWindow = 12'h700;

  typedef logic [7:0] record_bytes_t[256];

  logic clk = 1'b0;
  logic rst_n;
  logic flush = 1'b0;
  ts_t now = '0;
  reg_req_t regs_cap_req = '0;
  beat_t crc_down_beat = '0;
  flit_rec_t [NumDir-1:0] match_rec = '0;
  logic trig_cap_fire = 1'b0;
  filter_cfg_t trig_cap_filter = '0;
  reg_rsp_t cap_regs_rsp;
  logic cap_regs_stopped;

  always #1.176 clk = ~clk;

  blm_capture u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .now             (now),
      .regs_cap_req    (regs_cap_req),
      .crc_down_beat   (crc_down_beat),
      .match_rec       (match_rec),
      .trig_cap_fire   (trig_cap_fire),
      .trig_cap_filter (trig_cap_filter),
      .cap_regs_rsp    (cap_regs_rsp),
      .cap_regs_stopped(cap_regs_stopped)
  );

  int errors = 0;
  longint cycle = 0;
  string test_name;
  int unsigned record_lag = 7;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= now + 1'b1;
  end

  // Traffic: flits on the shared beat stream and one record per flit a fixed time after beat 0
  typedef struct {
    longint    due;
    flit_rec_t rec;
  } pending_rec_t;

  bit traffic_on = 1'b0;
  int unsigned gap_max = 3;
  pending_rec_t rec_queue[$];
  logic [BeatW-1:0] flit_data[4];
  int unsigned beat_index = 4;
  int unsigned gap_left = 0;
  dir_t flit_dir;
  int unsigned flits_sent = 0;

  function automatic logic [BeatW-1:0] random_beat();
    logic [BeatW-1:0] data;
    for (int unsigned word_index = 0; word_index < BeatW / 32; word_index++) begin
      data[32*word_index+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic flit_rec_t random_record(input dir_t dir, input logic [BeatW-1:0] beat0);
    flit_rec_t   rec;
    int unsigned pick;
    rec = '0;
    rec.valid = 1'b1;
    rec.dir = dir;
    pick = $urandom_range(0, 9);
    case (pick)
      0, 1, 2: rec.rec_class = REC_NEW;
      3:       rec.rec_class = REC_DUPLICATE;
      4:       rec.rec_class = REC_REPLAY;
      5:       rec.rec_class = REC_BAD;
      6, 7:    rec.rec_class = REC_IDLE;
      8:       rec.rec_class = REC_RESERVED;
      default: rec.rec_class = REC_NEW;
    endcase
    rec.replay_class = replay_class_e'($urandom_range(0, 3));
    rec.status = flit_status_e'($urandom_range(0, 4));
    rec.signature = $urandom;
    rec.hdr = hdr_from_beat(beat0);
    rec.ts = {$urandom, $urandom};
    return rec;
  endfunction

  // A flush ends every flit in flight, so their records never come
  bit flush_seen = 1'b0;

  always @(posedge clk) begin
    if (flush) flush_seen = 1'b1;
  end

  always @(negedge clk) begin
    crc_down_beat <= '0;
    match_rec <= '0;
    if (flush_seen) begin
      rec_queue.delete();
      beat_index = 4;
      gap_left   = 0;
      flush_seen = 1'b0;
    end
    if (rst_n) begin
      if (beat_index < 4) begin
        crc_down_beat <= '{
            valid: 1'b1,
            dir: flit_dir,
            idx: beat_idx_t'(beat_index),
            data: flit_data[beat_index]
        };
        beat_index = beat_index + 1;
      end else if (gap_left > 0) begin
        gap_left = gap_left - 1;
      end else if (traffic_on) begin
        pending_rec_t entry;
        flit_dir = dir_t'($urandom_range(0, 1));
        for (int unsigned beat = 0; beat < 4; beat++) begin
          flit_data[beat] = random_beat();
        end
        entry.due = cycle + record_lag;
        entry.rec = random_record(flit_dir, flit_data[0]);
        rec_queue.push_back(entry);
        crc_down_beat <= '{valid: 1'b1, dir: flit_dir, idx: '0, data: flit_data[0]};
        beat_index = 1;
        gap_left   = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(0, gap_max);
        flits_sent++;
      end
      if (rec_queue.size() > 0 && rec_queue[0].due == cycle) begin
        match_rec[rec_queue[0].rec.dir] <= rec_queue[0].rec;
        void'(rec_queue.pop_front());
      end
    end
  end

  // Reference model, evaluated on what the capture sees at each clock edge
  typedef struct {
    bit whole;
    logic [7:0] bytes[256];
  } flight_t;

  bit m_armed;
  bit m_taking;
  bit m_triggered;
  bit m_wrapped;
  bit m_full;
  int unsigned m_pos;
  int unsigned m_trigger_pos;
  int unsigned m_post_limit;
  int unsigned m_post_count;
  int unsigned m_dropped;
  int unsigned m_pre;
  int unsigned m_post;
  flight_t m_flight[$];
  flight_t m_open;
  bit m_open_valid;
  logic [7:0] m_half[Halves][32];
  bit m_half_written[Halves];
  logic [7:0] m_slot[RingSlots][256];
  bit m_slot_written[RingSlots];
  int unsigned m_records;
  int unsigned m_halves_since_arm;
  int unsigned m_halves_before_trigger;

  function automatic void model_clear();
    m_halves_since_arm = 0;
    m_halves_before_trigger = 0;
    m_triggered = 0;
    m_wrapped = 0;
    m_pos = 0;
    m_trigger_pos = 0;
    m_post_count = 0;
    for (int unsigned half = 0; half < Halves; half++) m_half_written[half] = 0;
    for (int unsigned slot = 0; slot < RingSlots; slot++) m_slot_written[slot] = 0;
  endfunction

  function automatic logic [7:0] flags_byte(input flit_rec_t rec);
    return {1'b0, rec.dir, rec.rec_class, rec.status};
  endfunction

  function automatic bit filter_pass(input flit_rec_t rec);
    bit pass;
    case (rec.rec_class)
      REC_NEW:       pass = trig_cap_filter.good_new;
      REC_DUPLICATE: pass = trig_cap_filter.duplicate;
      REC_REPLAY:    pass = trig_cap_filter.replay;
      REC_BAD:       pass = trig_cap_filter.bad;
      default:       pass = 0;
    endcase
    return pass && trig_cap_filter.dir_en[rec.dir];
  endfunction

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      m_armed  = 0;
      m_taking = 0;
      model_clear();
      m_flight.delete();
      m_open_valid = 0;
      if (!rst_n) begin
        m_full = 0;
        m_dropped = 0;
        m_pre = 'h100;
        m_post = 'h0FF;
      end
    end else begin
      bit arm;
      bit stop;
      bit commit;
      int unsigned advance;
      flit_rec_t rec;

      // Follow the beats
      if (crc_down_beat.valid) begin
        if (crc_down_beat.idx == 0) begin
          m_open.whole = m_taking && m_full;
          m_open_valid = 1;
        end else if (m_open_valid) begin
          m_open.whole = m_open.whole && m_taking && m_full;
        end
        if (m_open_valid) begin
          for (int unsigned byte_index = 0; byte_index < 64; byte_index++) begin
            m_open.bytes[64*crc_down_beat.idx+byte_index] = crc_down_beat.data[8*byte_index+:8];
          end
        end
        if (crc_down_beat.idx == 3 && m_open_valid) begin
          m_flight.push_back(m_open);
          m_open_valid = 0;
        end
      end

      // Registers written at this edge
      arm = regs_cap_req.write && regs_cap_req.addr == AddrCtrl[11:2] && regs_cap_req.wstrb[0] &&
          regs_cap_req.wdata[0] && !regs_cap_req.wdata[1];
      stop = regs_cap_req.write && regs_cap_req.addr == AddrCtrl[11:2] &&
          regs_cap_req.wstrb[0] && regs_cap_req.wdata[1];
      if (regs_cap_req.write && regs_cap_req.addr == AddrPre[11:2]) m_pre = regs_cap_req.wdata[9:0];
      if (regs_cap_req.write && regs_cap_req.addr == AddrPost[11:2]) begin
        m_post = regs_cap_req.wdata[9:0];
      end

      // Take this cycle's record
      rec = match_rec[1].valid ? match_rec[1] : match_rec[0];
      commit = 0;
      advance = 0;
      if (rec.valid) begin
        flight_t flight;
        if (m_flight.size() == 0) begin
          $error("cycle %0d: record with no flit in flight", cycle);
          errors++;
        end else begin
          flight = m_flight.pop_front();
          if (!arm && m_taking && filter_pass(rec)) begin
            if (m_full && flight.whole) begin
              automatic int unsigned slot = m_pos / 8;
              for (int unsigned byte_index = 0; byte_index < 242; byte_index++) begin
                m_slot[slot][byte_index] = flight.bytes[byte_index];
              end
              for (int unsigned byte_index = 0; byte_index < 8; byte_index++) begin
                m_slot[slot][242+byte_index] = rec.ts[8*byte_index+:8];
              end
              for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
                m_slot[slot][250+byte_index] = rec.signature[8*byte_index+:8];
              end
              m_slot[slot][254] = flags_byte(rec);
              m_slot[slot][255] = {6'd0, rec.replay_class};
              m_slot_written[slot] = 1;
              advance = 8;
              commit = 1;
            end else if (m_full) begin
              m_dropped++;
            end else begin
              for (int unsigned byte_index = 0; byte_index < 32; byte_index++) begin
                m_half[m_pos][byte_index] = 8'd0;
              end
              for (int unsigned byte_index = 0; byte_index < 6; byte_index++) begin
                m_half[m_pos][byte_index] = rec.hdr[47-8*byte_index-:8];
              end
              m_half[m_pos][6] = flags_byte(rec);
              m_half[m_pos][7] = {6'd0, rec.replay_class};
              for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
                m_half[m_pos][8+byte_index] = rec.signature[8*byte_index+:8];
              end
              for (int unsigned byte_index = 0; byte_index < 8; byte_index++) begin
                m_half[m_pos][16+byte_index] = rec.ts[8*byte_index+:8];
              end
              m_half_written[m_pos] = 1;
              advance = 1;
              commit = 1;
            end
          end
        end
      end

      if (arm) begin
        m_armed = 1;
        m_taking = 1;
        m_full = trig_cap_filter.full;
        m_dropped = 0;
        model_clear();
      end else begin
        bit fire_taken;
        int unsigned ring_rows;
        int unsigned room;
        fire_taken = trig_cap_fire && m_taking && !m_triggered;
        if (fire_taken) begin
          ring_rows = m_full ? FullRows : Rows;
          room = (m_pre >= ring_rows) ? 0 : ring_rows - m_pre;
          m_post_limit = 2 * ((m_post < room) ? m_post : room);
          m_triggered = 1;
          m_trigger_pos = m_pos;
          m_halves_before_trigger = m_halves_since_arm;
          m_post_count = advance;
          if (m_post_count >= m_post_limit) m_taking = 0;
        end else if (m_triggered && m_taking) begin
          m_post_count += advance;
          if (m_post_count >= m_post_limit) m_taking = 0;
        end
        if (stop) m_taking = 0;
        if (commit) begin
          m_records++;
          m_halves_since_arm += advance;
          m_pos += advance;
          if (m_full && m_pos == 2 * FullRows) m_pos = 0;
          if (!m_full && m_pos == Halves) m_pos = 0;
          if (m_pos < advance) m_wrapped = 1;
        end
      end
    end
  end

  // Register bus: setup phase, then access phase with the answer
  task automatic reg_access(input logic [11:0] addr, input bit write, input logic [31:0] data,
                            output logic [31:0] rdata, output bit err);
    @(negedge clk);
    regs_cap_req <= '0;
    regs_cap_req.setup <= 1'b1;
    regs_cap_req.addr <= addr[11:2];
    @(negedge clk);
    regs_cap_req.setup <= 1'b0;
    regs_cap_req.write <= write;
    regs_cap_req.wdata <= data;
    regs_cap_req.wstrb <= 4'hF;
    @(posedge clk);
    #0.1;
    rdata = cap_regs_rsp.rdata;
    err   = cap_regs_rsp.err;
    @(negedge clk);
    regs_cap_req <= '0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    reg_access(addr, 1'b1, data, rdata, err);
    if (err) begin
      $error("write of 0x%03h answered with an error", addr);
      errors++;
    end
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] rdata, output bit err);
    reg_access(addr, 1'b0, '0, rdata, err);
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value,
                             input bit err_expected, input string what);
    logic [31:0] rdata;
    bit err;
    reg_read(addr, rdata, err);
    if (rdata !== value || err !== err_expected) begin
      $error("%s: 0x%03h read 0x%08h err %0d, expected 0x%08h err %0d", what, addr, rdata, err,
             value, err_expected);
      errors++;
    end
  endtask

  // Compare every row written since arming with the model
  task automatic check_ring(input string what);
    int unsigned rows_checked = 0;
    for (int unsigned row = 0; row < Rows; row++) begin
      bit any = 0;
      logic [7:0] expected[64];
      bit known[64];
      for (int unsigned byte_index = 0; byte_index < 64; byte_index++) known[byte_index] = 0;
      if (m_full) begin
        int unsigned slot = row / 4;
        if (slot < RingSlots && m_slot_written[slot]) begin
          for (int unsigned byte_index = 0; byte_index < 64; byte_index++) begin
            expected[byte_index] = m_slot[slot][64*(row%4)+byte_index];
            known[byte_index] = 1;
          end
          any = 1;
        end
      end else begin
        for (int unsigned half = 0; half < 2; half++) begin
          if (m_half_written[2*row+half]) begin
            for (int unsigned byte_index = 0; byte_index < 32; byte_index++) begin
              expected[32*half+byte_index] = m_half[2*row+half][byte_index];
              known[32*half+byte_index] = 1;
            end
            any = 1;
          end
        end
      end
      if (!any) continue;
      rows_checked++;
      reg_write(AddrWindowRow, row);
      for (int unsigned word_index = 0; word_index < 16; word_index++) begin
        logic [31:0] rdata;
        bit err;
        reg_read(AddrWindow + 12'(4 * word_index), rdata, err);
        if (err) begin
          $error("%s: window row %0d word %0d answered with an error", what, row, word_index);
          errors++;
        end
        for (int unsigned lane = 0; lane < 4; lane++) begin
          int unsigned byte_index = 4 * word_index + lane;
          if (known[byte_index] && rdata[8*lane+:8] !== expected[byte_index]) begin
            $error("%s: row %0d byte %0d is 0x%02h, expected 0x%02h", what, row, byte_index,
                   rdata[8*lane+:8], expected[byte_index]);
            errors++;
          end
        end
      end
    end
    $display("%s: %0d rows compared, %0d records taken in all", what, rows_checked, m_records);
  endtask

  task automatic check_status(input string what);
    logic [31:0] status;
    status = '0;
    status[1] = m_triggered;
    status[2] = 1'b1;
    status[3] = m_full;
    status[4] = m_wrapped;
    status[24:16] = 9'(m_pos / 2);
    status[25] = 1'(m_pos % 2);
    expect_read(AddrStatus, status, 0, what);
    expect_read(AddrTriggerRow, {22'd0, 1'(m_trigger_pos % 2), 9'(m_trigger_pos / 2)}, 0, what);
    expect_read(AddrDropped, m_dropped, 0, what);
  endtask

  // The rows kept before the trigger and written after it follow CAP_PRE and CAP_POST
  task automatic check_depths(input int unsigned pre, input int unsigned post, input string what);
    int unsigned ring_halves;
    int unsigned after;
    int unsigned kept_floor;
    int unsigned post_rows;
    if (!m_triggered) begin
      $error("%s: the trigger was not taken", what);
      errors++;
      return;
    end
    ring_halves = m_full ? 2 * FullRows : Halves;
    after = (m_pos + ring_halves - m_trigger_pos) % ring_halves;
    post_rows = (pre >= ring_halves / 2) ? 0 : ((post < ring_halves / 2 - pre) ? post :
                                                 ring_halves / 2 - pre);
    kept_floor = m_full ? 8 * (pre / 4) : 2 * pre;
    if (kept_floor > m_halves_before_trigger) kept_floor = m_halves_before_trigger;
    if (after < 2 * post_rows || (post_rows == 0 && after > 8)) begin
      $error("%s: %0d half rows after the trigger for %0d post-trigger rows", what, after,
             post_rows);
      errors++;
    end
    if (pre < ring_halves / 2 && ring_halves - after < kept_floor) begin
      $error("%s: %0d half rows left before the trigger, CAP_PRE asks for %0d", what,
             ring_halves - after, kept_floor);
      errors++;
    end
    $display("%s: PRE %0d POST %0d, %0d half rows before the trigger, %0d after", what, pre, post,
             m_halves_before_trigger, after);
  endtask

  task automatic wait_stopped(input int unsigned limit, input string what);
    int unsigned waited = 0;
    bit seen = 0;
    while (!seen && waited < limit) begin
      @(posedge clk);
      #0.1;
      seen = cap_regs_stopped;
      waited++;
    end
    if (!seen) begin
      $error("%s: capture did not stop within %0d cycles", what, limit);
      errors++;
    end
    @(negedge clk);
  endtask

  // One capture: arm, trigger somewhere in the traffic, stop on the post count, compare
  task automatic run_capture(input bit full, input string what);
    filter_cfg_t filter;
    int unsigned pre;
    int unsigned post;
    filter = '0;
    filter.dir_en = 2'($urandom_range(1, 3));
    filter.good_new = $urandom_range(0, 3) != 0;
    filter.duplicate = $urandom_range(0, 1);
    filter.replay = $urandom_range(0, 1);
    filter.bad = $urandom_range(0, 1);
    filter.full = full;
    trig_cap_filter = filter;
    pre = ($urandom_range(0, 3) == 0) ? $urandom_range(300, 1023) : $urandom_range(0, 300);
    post = ($urandom_range(0, 3) == 0) ? $urandom_range(300, 1023) : $urandom_range(0, 300);
    reg_write(AddrPre, pre);
    reg_write(AddrPost, post);
    traffic_on = 1'b1;
    repeat ($urandom_range(0, 40)) @(negedge clk);
    reg_write(AddrCtrl, 32'h1);
    repeat ($urandom_range(200, 6000)) @(negedge clk);
    trig_cap_fire <= 1'b1;
    @(negedge clk);
    trig_cap_fire <= 1'b0;
    wait_stopped(200_000, what);
    traffic_on = 1'b0;
    repeat (40) @(negedge clk);
    check_status(what);
    check_depths(pre, post, what);
    check_ring(what);
  endtask

  // Registers: reset values, read-back, unlisted offsets
  task automatic test_regs();
    expect_read(AddrCtrl, 0, 0, "reset CTRL");
    expect_read(AddrStatus, 0, 0, "reset STATUS");
    expect_read(AddrPre, 'h100, 0, "reset PRE");
    expect_read(AddrPost, 'h0FF, 0, "reset POST");
    expect_read(AddrTriggerRow, 0, 0, "reset TRIGGER_ROW");
    expect_read(AddrWindowRow, 0, 0, "reset WINDOW_ROW");
    expect_read(AddrDropped, 0, 0, "reset DROPPED");
    expect_read(AddrWindow, 0, 0, "window before any capture");
    expect_read(AddrWindow + 12'h03C, 0, 0, "window before any capture");
    reg_write(AddrPre, 32'hFFFF_FFFF);
    expect_read(AddrPre, 'h3FF, 0, "PRE width");
    reg_write(AddrPost, 32'h0000_0123);
    expect_read(AddrPost, 'h123, 0, "POST read-back");
    reg_write(AddrWindowRow, 32'hFFFF_FFFF);
    expect_read(AddrWindowRow, Rows - 1, 0, "WINDOW_ROW width");
    expect_read(12'h21C, 0, 1, "unlisted 0x21C");
    expect_read(12'h2FC, 0, 1, "unlisted 0x2FC");
    expect_read(12'h740, 0, 1, "unlisted 0x740");
    reg_write(AddrPre, 'h100);
    reg_write(AddrPost, 'h0FF);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "header";
    void'($value$plusargs("lag=%d", record_lag));
    void'($value$plusargs("gap=%d", gap_max));
    $display("capture test %s, record %0d cycles after beat 0, gaps up to %0d cycles", test_name,
             record_lag, gap_max);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test_name)
      "regs": test_regs();
      "header": begin
        for (int unsigned round = 0; round < 3; round++) run_capture(1'b0, "header");
      end
      "full": begin
        for (int unsigned round = 0; round < 3; round++) run_capture(1'b1, "full");
      end
      "mixed": begin
        for (int unsigned round = 0; round < 4; round++) begin
          run_capture(1'($urandom_range(0, 1)), "mixed");
        end
      end
      "stop": begin
        // STOP before any trigger, then a window read while armed
        trig_cap_filter = '{
            dir_en: 2'b11,
            good_new: 1,
            duplicate: 1,
            replay: 1,
            bad: 1,
            full: 1
        };
        traffic_on = 1'b1;
        reg_write(AddrCtrl, 32'h1);
        repeat (500) @(negedge clk);
        expect_read(AddrWindow, 0, 1, "window while armed");
        reg_write(AddrCtrl, 32'h2);
        wait_stopped(20, "stop");
        traffic_on = 1'b0;
        repeat (40) @(negedge clk);
        check_status("stop");
        check_ring("stop");
      end
      "rearm": begin
        trig_cap_filter = '{
            dir_en: 2'b11,
            good_new: 1,
            duplicate: 1,
            replay: 0,
            bad: 1,
            full: 1
        };
        traffic_on = 1'b1;
        reg_write(AddrCtrl, 32'h1);
        repeat (700) @(negedge clk);
        trig_cap_filter.full = 1'b0;
        reg_write(AddrCtrl, 32'h1);
        repeat (300) @(negedge clk);
        trig_cap_filter.full = 1'b1;
        reg_write(AddrCtrl, 32'h1);
        repeat (900) @(negedge clk);
        reg_write(AddrCtrl, 32'h2);
        wait_stopped(20, "rearm");
        traffic_on = 1'b0;
        repeat (40) @(negedge clk);
        check_status("rearm");
        check_ring("rearm");
      end
      "flush": begin
        trig_cap_filter = '{
            dir_en: 2'b11,
            good_new: 1,
            duplicate: 1,
            replay: 1,
            bad: 1,
            full: 1
        };
        traffic_on = 1'b1;
        reg_write(AddrCtrl, 32'h1);
        repeat (333) @(negedge clk);
        flush <= 1'b1;
        @(negedge clk);
        flush <= 1'b0;
        expect_read(AddrStatus, 32'h0000_0008, 0, "after flush");
        repeat (50) @(negedge clk);
        run_capture(1'b1, "after flush");
      end
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    $display("%0d flits sent", flits_sent);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (TimeoutCycles * 10) @(posedge clk);
    $error("timeout");
    $finish;
  end

endmodule
