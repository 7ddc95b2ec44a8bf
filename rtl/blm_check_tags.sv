// Protocol checker outstanding-read table of one direction

module blm_check_tags
  import blm_pkg::*;
  import blm_check_pkg::*;
#(
    parameter blm_pkg::dir_t Dir = 1'b0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear,
    input  logic                            tag_en,
    input  logic                            doubt,
    input  logic          [      AgeW-1:0]  tick_count,
    input  stamp_t                          tick_stamp,
    input  lane_hdr_t     [     Lanes-1:0]  read_lane,
    input  lane_mark_t                      read_mark,
    input  lane_hdr_t     [     Lanes-1:0]  cpl_lane,
    input  lane_mark_t                      cpl_mark,
    input  logic          [  TagBanks-1:0]  bank_valid,
    input  logic          [  TagBanks-1:0]  bank_cpl,
    input  lane_t         [  TagBanks-1:0]  bank_lane,
    input  stamp_t                          read_watermark,
    input  stamp_t                          read_watermark_next,
    input  stamp_t                          cpl_watermark,
    input  logic                            record_taken,
    input  logic                            timer_taken,
    output logic          [  TagBanks-1:0]  service_reserve,
    output check_result_e [     Lanes-1:0]  read_result,
    output check_result_e [     Lanes-1:0]  cpl_result,
    output check_result_e [     Lanes-1:0]  cpl_length_result,
    output logic                            read_doubt,
    output late_event_t                     record_event,
    output logic          [    NumDir-1:0]  record_unverifiable,
    output late_event_t                     timer_event,
    output logic          [   RepeatW-1:0]  timer_repeat,
    output logic          [    NumDir-1:0]  timer_unverifiable
);

  localparam dir_t CplDir = ~Dir;
  localparam int unsigned PlaceW = $clog2(WatchPlaces);
  localparam int unsigned TimerCountW = $clog2(TimerDepth + 1);
  localparam int unsigned EarlyCountW = $clog2(EarlyDepth + 1);

  typedef enum logic [2:0] {
    SERVICE_DEFER = 3'd0,
    SERVICE_RECORD = 3'd1,
    SERVICE_TIMEOUT = 3'd2,
    SERVICE_EARLY = 3'd3,
    SERVICE_FREE = 3'd4
  } service_kind_e;

  typedef struct packed {
    logic              valid;
    service_kind_e     kind;
    logic              bank_use;
    tag_t              tag;
    logic [PlaceW-1:0] place;
    tag_data_t         data;
    logic              event_out;
  } service_t;

  // What a bank does in the check stage
  typedef enum logic [2:0] {
    SRAM_NONE = 3'd0,
    SRAM_WRITE = 3'd1,
    SRAM_COMPARE = 3'd2,
    SRAM_EARLY = 3'd3,
    SRAM_SERVICE = 3'd4
  } sram_use_e;

  typedef struct packed {
    logic      valid;
    sram_use_e access;
    row_t      row;
    lane_t     lane;
    logic      cpl;
    logic [5:0] len_m1;
    logic [FoldW-1:0] fold;
    logic      record_compare;
    logic      record_fail;
    logic      reported;
  } s2_bank_t;

  tag_state_e  [  TagBanks-1:0][TagRows-1:0]    state_q;
  age_t        [  TagBanks-1:0][TagRows-1:0]    age_q;
  row_t        [  TagBanks-1:0]                 port_row;
  tag_state_e  [  TagBanks-1:0]                 port_state;
  age_t        [  TagBanks-1:0]                 port_age;
  logic        [  TagBanks-1:0]                 service_here;
  logic                                         read_passed;
  logic                                         cpl_passed;
  logic        [WatchPlaces-1:0]                read_before;
  logic        [WatchPlaces-1:0]                cpl_after;
  tag_state_e                                   service_state;
  age_t                                         service_age;
  watch_t      [WatchPlaces-1:0]                watch_q;
  logic        [WatchPlaces-1:0]                deciding_q;
  logic                                         older_q;
  service_t                                     service_res_q;
  service_t                                     service_exec_q;
  service_t                                     service_s2_q;
  service_t                                     service_next;
  logic                                         defer_valid_q;
  tag_t                                         defer_tag_q;
  tag_data_t                                    defer_data_q;
  row_t                                         sweep_row_q;
  late_event_t                                  record_event_q;
  late_event_t [TimerDepth-1:0]                 timer_fifo_q;
  logic        [TimerDepth-1:0][RepeatW-1:0]    timer_repeat_q;
  logic        [TimerCountW-1:0]                timer_count_q;

  // Check stage per bank
  logic        [  TagBanks-1:0]                 bank_we;
  tag_state_e  [  TagBanks-1:0]                 bank_state_next;
  age_t        [  TagBanks-1:0]                 bank_age_next;
  row_t        [  TagBanks-1:0]                 bank_row;
  logic        [  TagBanks-1:0]                 sram_ce;
  logic        [  TagBanks-1:0]                 sram_we;
  row_t        [  TagBanks-1:0]                 sram_row;
  tag_data_t   [  TagBanks-1:0]                 sram_wdata;
  tag_data_t   [  TagBanks-1:0]                 sram_rdata;
  s2_bank_t    [  TagBanks-1:0]                 s2_bank_d;
  s2_bank_t    [  TagBanks-1:0]                 s2_bank_q;
  lane_mark_t                                   s2_read_mark_q;
  logic                                         s2_doubt_cause;

  // Watch updates of the check stage
  watch_t      [WatchPlaces-1:0]                watch_d;
  logic                                         record_made;
  logic        [PlaceW-1:0]                     record_place;
  logic                                         defer_load;
  tag_data_t                                    defer_load_data;
  tag_t                                         defer_load_tag;
  logic                                         doubt_cause;
  tag_t        [  TagBanks-1:0]                 check_tag;
  logic        [  TagBanks-1:0]                 early_push;
  logic        [  TagBanks-1:0]                 early_freed;

  // Early completions without a record, in arrival order
  early_wait_t [ EarlyDepth-1:0]                early_q;
  logic        [EarlyCountW-1:0]                early_count_q;
  logic                                         early_head_freed;
  logic                                         early_ready;
  logic                                         early_issue;
  logic                                         early_pop;
  logic                                         early_cancel;
  logic                                         early_report;
  logic        [EarlyMerge-1:0]                 early_merge;
  logic        [   RepeatW-1:0]                 early_repeat;
  late_event_t                                  timer_queue_event;

  // Sweep
  tag_state_e  [  TagBanks-1:0]                 sweep_state;
  age_t        [  TagBanks-1:0]                 sweep_age;
  logic        [  TagBanks-1:0]                 sweep_found;
  logic                                         sweep_issue;
  logic                                         sweep_advance;
  logic        [WatchPlaces-1:0]                decide_ready;
  logic                                         decide_issue;
  logic        [PlaceW-1:0]                     decide_place;
  logic                                         record_busy;
  logic        [TimerCountW:0]                  timer_pending;
  logic                                         timer_push_service;
  logic                                         timer_push_lane;
  late_event_t                                  timer_lane_event;
  late_event_t                                  timer_service_event;
  logic                                         timer_lane_unverifiable;
  logic                                         timer_service_unverifiable;
  dir_t                                         timer_service_dir;

  function automatic tag_t tag_of(input lane_hdr_t item);
    return item.hdr[23:16];
  endfunction

  function automatic tag_data_t data_of(input lane_hdr_t item, input wire_seq_t seq);
    return '{len_m1: item.hdr[29:24], fold: fold_requester(item.hdr[15:0]), seq: seq};
  endfunction

  function automatic check_result_e gate(input check_result_e result);
    if (!tag_en) return CHECK_PASS;
    if (result == CHECK_FAIL && doubt) return CHECK_UNVERIFIABLE;
    return result;
  endfunction

  function automatic logic watch_match(input watch_t item, input tag_t tag);
    return item.valid && item.tag == tag;
  endfunction

  //--------------------------------------------------------------------------------------------
  // Check stage
  //--------------------------------------------------------------------------------------------

  // Each bank reads the state of one row: its reserved service access or its header
  always_comb begin
    for (int bank = 0; bank < TagBanks; bank++) begin
      tag_t tag;
      tag = bank_cpl[bank] ? tag_of(cpl_lane[bank_lane[bank]]) : tag_of(read_lane[bank_lane[bank]]);
      service_here[bank] = service_exec_q.valid && service_exec_q.bank_use &&
          service_exec_q.tag[BankW-1:0] == BankW'(bank);
      port_row[bank] = service_here[bank] ? service_exec_q.tag[BankW+:RowW] : tag[BankW+:RowW];
      port_state[bank] = state_q[bank][port_row[bank]];
      port_age[bank] = age_q[bank][port_row[bank]];
    end
    service_state = port_state[service_exec_q.tag[BankW-1:0]];
    service_age = port_age[service_exec_q.tag[BankW-1:0]];
  end

  // Compare arrival times once per direction
  always_comb begin
    read_passed = stamp_lt(read_mark.stamp, cpl_watermark);
    cpl_passed = stamp_lt(cpl_mark.stamp, read_watermark);
    for (int place = 0; place < WatchPlaces; place++) begin
      read_before[place] = stamp_lt(read_mark.stamp, watch_q[place].stamp);
      cpl_after[place] = stamp_lt(watch_q[place].stamp, cpl_mark.stamp);
    end
  end

  always_comb begin
    logic want_any;
    logic [WatchPlaces-1:0] free_place;
    logic [PlaceW-1:0] open_place;
    logic open_found;

    watch_d = watch_q;
    record_made = 1'b0;
    record_place = '0;
    doubt_cause = 1'b0;
    read_result = '{default: CHECK_PASS};
    cpl_result = '{default: CHECK_PASS};

    // Find a place for a new record: a free one, else the older answered one
    open_found = 1'b0;
    open_place = '0;
    for (int place = WatchPlaces - 1; place >= 0; place--) begin
      free_place[place] = !watch_q[place].valid;
      if (free_place[place]) begin
        open_found = 1'b1;
        open_place = PlaceW'(place);
      end
    end
    if (!open_found) begin
      for (int place = 0; place < WatchPlaces; place++) begin
        if (watch_q[place].kind == WATCH_ANSWERED && !deciding_q[place] &&
            !(decide_issue && decide_place == PlaceW'(place)) &&
            (!open_found || PlaceW'(place) == PlaceW'(older_q))) begin
          open_found = 1'b1;
          open_place = PlaceW'(place);
        end
      end
    end

    // Early and reuse records go ahead of answered ones within a cycle
    want_any = 1'b0;
    for (int bank = 0; bank < TagBanks; bank++) begin
      check_tag[bank] = bank_cpl[bank] ? tag_of(cpl_lane[bank_lane[bank]]) :
          tag_of(read_lane[bank_lane[bank]]);
      early_push[bank] = 1'b0;
      early_freed[bank] = 1'b0;
      bank_we[bank] = 1'b0;
      bank_state_next[bank] = TAG_FREE;
      bank_age_next[bank] = '0;
      bank_row[bank] = '0;
      sram_ce[bank] = 1'b0;
      sram_we[bank] = 1'b0;
      sram_row[bank] = '0;
      sram_wdata[bank] = '0;
      s2_bank_d[bank] = '0;
    end

    for (int pass = 0; pass < 2; pass++) begin
      for (int bank = 0; bank < TagBanks; bank++) begin
        if (bank_valid[bank] && (pass == 0 || !want_any)) begin
          lane_hdr_t item;
          tag_t tag;
          tag_state_e state;
          age_t age;
          logic [WatchPlaces-1:0] early_hit;
          logic [WatchPlaces-1:0] answered_hit;
          logic [WatchPlaces-1:0] reuse_hit;
          logic cpl;
          logic may_record;
          cpl = bank_cpl[bank];
          item = cpl ? cpl_lane[bank_lane[bank]] : read_lane[bank_lane[bank]];
          tag = tag_of(item);
          state = port_state[bank];
          age = port_age[bank];
          for (int place = 0; place < WatchPlaces; place++) begin
            early_hit[place] = watch_match(watch_q[place], tag) &&
                watch_q[place].kind == WATCH_EARLY && !watch_q[place].settled;
            answered_hit[place] = watch_match(watch_q[place], tag) &&
                watch_q[place].kind == WATCH_ANSWERED;
            reuse_hit[place] = watch_match(watch_q[place], tag) &&
                watch_q[place].kind == WATCH_REUSE && !watch_q[place].settled &&
                !watch_q[place].cancelled;
          end
          may_record = !record_made && open_found;

          // The first pass settles early and reuse records, the second answered ones
          if (pass == 0) begin
            bank_row[bank] = port_row[bank];
            sram_row[bank] = port_row[bank];
            s2_bank_d[bank].valid = 1'b1;
            s2_bank_d[bank].row = port_row[bank];
            s2_bank_d[bank].lane = bank_lane[bank];
            s2_bank_d[bank].cpl = cpl;
            s2_bank_d[bank].len_m1 = item.hdr[29:24];
            s2_bank_d[bank].fold = fold_requester(item.hdr[15:0]);
            if (!cpl) begin
              // A read of this table
              unique case (state)
                TAG_READ: begin
                  if (reuse_hit != '0) begin
                    read_result[bank_lane[bank]] = gate(CHECK_UNVERIFIABLE);
                    for (int place = 0; place < WatchPlaces; place++) begin
                      if (reuse_hit[place]) watch_d[place].data = data_of(item, cpl ? cpl_mark.seq : read_mark.seq);
                    end
                  end else if (read_passed) begin
                    read_result[bank_lane[bank]] = gate(CHECK_FAIL);
                    bank_we[bank] = 1'b1;
                    bank_state_next[bank] = TAG_READ;
                    bank_age_next[bank] = tick_count;
                    sram_ce[bank] = 1'b1;
                    sram_we[bank] = 1'b1;
                    sram_wdata[bank] = data_of(item, cpl ? cpl_mark.seq : read_mark.seq);
                  end else if (may_record) begin
                    record_made = 1'b1;
                    record_place = open_place;
                    watch_d[open_place] = '{
                        valid: 1'b1,
                        kind: WATCH_REUSE,
                        tag: tag,
                        stamp: read_mark.stamp,
                        data: data_of(item, cpl ? cpl_mark.seq : read_mark.seq),
                        settled: 1'b0,
                        length_fail: 1'b0,
                        cancelled: 1'b0
                    };
                  end else begin
                    read_result[bank_lane[bank]] = gate(CHECK_UNVERIFIABLE);
                    doubt_cause = 1'b1;
                    bank_we[bank] = 1'b1;
                    bank_state_next[bank] = TAG_READ;
                    bank_age_next[bank] = tick_count;
                    sram_ce[bank] = 1'b1;
                    sram_we[bank] = 1'b1;
                    sram_wdata[bank] = data_of(item, cpl ? cpl_mark.seq : read_mark.seq);
                  end
                end
                TAG_EARLY: begin
                  if (early_hit != '0) begin
                    for (int place = 0; place < WatchPlaces; place++) begin
                      if (early_hit[place]) begin
                        if (read_before[place]) begin
                          watch_d[place].kind = WATCH_ANSWERED;
                          watch_d[place].length_fail =
                              watch_q[place].data.len_m1 != item.hdr[29:24] ||
                              watch_q[place].data.fold != fold_requester(item.hdr[15:0]);
                          bank_we[bank] = 1'b1;
                          bank_state_next[bank] = TAG_FREE;
                        end else begin
                          watch_d[place].settled = 1'b1;
                          bank_we[bank] = 1'b1;
                          bank_state_next[bank] = TAG_READ;
                          bank_age_next[bank] = tick_count;
                          sram_ce[bank] = 1'b1;
                          sram_we[bank] = 1'b1;
                          sram_wdata[bank] = data_of(item, cpl ? cpl_mark.seq : read_mark.seq);
                        end
                      end
                    end
                  end else begin
                    // Decide on the stored arrival time when the data comes back
                    bank_we[bank] = 1'b1;
                    bank_state_next[bank] = TAG_FREE;
                    sram_ce[bank] = 1'b1;
                    s2_bank_d[bank].access = SRAM_EARLY;
                    early_freed[bank] = 1'b1;

                    // The early queue has reported this completion already
                    s2_bank_d[bank].reported = service_res_q.valid &&
                        service_res_q.kind == SERVICE_FREE && service_res_q.tag == tag;
                    for (int index = 0; index < EarlyDepth; index++) begin
                      if (early_q[index].valid && early_q[index].reported &&
                          early_q[index].tag == tag) begin
                        s2_bank_d[bank].reported = 1'b1;
                      end
                    end
                  end
                end
                default: begin
                  logic answered_later;
                  answered_later = 1'b0;
                  for (int place = 0; place < WatchPlaces; place++) begin
                    if (answered_hit[place] && read_before[place]) begin
                      answered_later = 1'b1;
                    end
                  end
                  if (answered_later) begin
                    read_result[bank_lane[bank]] = gate(CHECK_FAIL);
                  end else begin
                    bank_we[bank] = 1'b1;
                    bank_state_next[bank] = TAG_READ;
                    bank_age_next[bank] = tick_count;
                    sram_ce[bank] = 1'b1;
                    sram_we[bank] = 1'b1;
                    sram_wdata[bank] = data_of(item, cpl ? cpl_mark.seq : read_mark.seq);
                  end
                end
              endcase
            end else begin
              // A completion of the other direction
              unique case (state)
                TAG_READ: begin
                  if (reuse_hit != '0) begin
                    for (int place = 0; place < WatchPlaces; place++) begin
                      if (reuse_hit[place]) begin
                        if (cpl_after[place]) begin
                          watch_d[place].settled = 1'b1;
                          s2_bank_d[bank].record_compare = 1'b1;
                          s2_bank_d[bank].record_fail =
                              watch_q[place].data.len_m1 != item.hdr[29:24] ||
                              watch_q[place].data.fold != fold_requester(item.hdr[15:0]);
                          bank_we[bank] = 1'b1;
                          bank_state_next[bank] = TAG_FREE;
                        end else begin
                          watch_d[place].cancelled = 1'b1;
                          bank_we[bank] = 1'b1;
                          bank_state_next[bank] = TAG_READ;
                          bank_age_next[bank] = tick_count;
                          sram_ce[bank] = 1'b1;
                          s2_bank_d[bank].access = SRAM_COMPARE;
                        end
                      end
                    end
                  end else begin
                    bank_we[bank] = 1'b1;
                    bank_state_next[bank] = TAG_FREE;
                    sram_ce[bank] = 1'b1;
                    s2_bank_d[bank].access = SRAM_COMPARE;
                  end
                end
                TAG_EARLY: begin
                  cpl_result[bank_lane[bank]] = cpl_passed ?
                      gate(CHECK_FAIL) : gate(CHECK_UNVERIFIABLE);
                end
                default: begin
                  if (cpl_passed) begin
                    cpl_result[bank_lane[bank]] = gate(CHECK_FAIL);
                  end else begin
                    bank_we[bank] = 1'b1;
                    bank_state_next[bank] = TAG_EARLY;
                    bank_age_next[bank] = coarse_of(cpl_mark.stamp);
                    sram_ce[bank] = 1'b1;
                    sram_we[bank] = 1'b1;
                    sram_wdata[bank] = '{
                        len_m1: item.hdr[29:24],
                        fold: cpl_mark.stamp[ShortStampW-1:0],
                        seq: cpl_mark.seq
                    };
                    if (may_record) begin
                      record_made = 1'b1;
                      record_place = open_place;
                      watch_d[open_place] = '{
                          valid: 1'b1,
                          kind: WATCH_EARLY,
                          tag: tag,
                          stamp: cpl_mark.stamp,
                          data: data_of(item, cpl ? cpl_mark.seq : read_mark.seq),
                          settled: 1'b0,
                          length_fail: 1'b0,
                          cancelled: 1'b0
                      };
                    end else begin
                      early_push[bank] = 1'b1;
                    end
                  end
                end
              endcase
            end
          end else if (cpl && state == TAG_READ && reuse_hit == '0 && !cpl_passed && may_record) begin
            // An answered record takes what place is left
            record_made = 1'b1;
            record_place = open_place;
            watch_d[open_place] = '{
                valid: 1'b1,
                kind: WATCH_ANSWERED,
                tag: tag,
                stamp: cpl_mark.stamp,
                data: data_of(item, cpl ? cpl_mark.seq : read_mark.seq),
                settled: 1'b0,
                length_fail: 1'b0,
                cancelled: 1'b0
            };
          end
        end
      end
      if (pass == 0) want_any = record_made;
    end

    // A service access takes its reserved bank
    if (service_exec_q.valid && service_exec_q.bank_use) begin
      int bank;
      tag_t tag;
      tag = service_exec_q.tag;
      bank = int'(tag[BankW-1:0]);
      bank_row[bank] = port_row[bank];
      sram_row[bank] = port_row[bank];
      s2_bank_d[bank] = '0;
      unique case (service_exec_q.kind)
        SERVICE_DEFER: begin
          sram_ce[bank] = 1'b1;
          sram_we[bank] = 1'b1;
          sram_wdata[bank] = service_exec_q.data;
          bank_we[bank] = 1'b1;
          bank_state_next[bank] = TAG_READ;
          bank_age_next[bank] = tick_count;
        end
        SERVICE_RECORD: begin
          if (watch_q[service_exec_q.place].kind == WATCH_REUSE) begin
            if (!watch_q[service_exec_q.place].settled) begin
              sram_ce[bank] = 1'b1;
              sram_we[bank] = 1'b1;
              sram_wdata[bank] = watch_q[service_exec_q.place].data;
            end
            if (!watch_q[service_exec_q.place].settled && !watch_q[service_exec_q.place].cancelled) begin
              bank_we[bank] = 1'b1;
              bank_state_next[bank] = TAG_READ;
              bank_age_next[bank] = tick_count;
            end
          end else if (service_state == TAG_EARLY && !watch_q[service_exec_q.place].settled) begin
            bank_we[bank] = 1'b1;
            bank_state_next[bank] = TAG_FREE;
          end
        end
        SERVICE_FREE: begin
          if (service_state == TAG_EARLY) begin
            bank_we[bank] = 1'b1;
            bank_state_next[bank] = TAG_FREE;
          end
        end
        SERVICE_TIMEOUT: begin
          if (service_state == TAG_READ && (tick_count - service_age) >= AgeW'(4)) begin
            bank_we[bank] = 1'b1;
            bank_state_next[bank] = TAG_FREE;
            sram_ce[bank] = 1'b1;
            s2_bank_d[bank].valid = 1'b1;
            s2_bank_d[bank].access = SRAM_SERVICE;
          end
        end
        default: begin
          if (service_state == TAG_EARLY) begin
            bank_we[bank] = 1'b1;
            bank_state_next[bank] = TAG_FREE;
            sram_ce[bank] = 1'b1;
            s2_bank_d[bank].valid = 1'b1;
            s2_bank_d[bank].access = SRAM_SERVICE;
          end
        end
      endcase
    end
  end

  assign read_doubt = doubt_cause || s2_doubt_cause;

  //--------------------------------------------------------------------------------------------
  // Tag state and data
  //--------------------------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
      age_q <= '0;
    end else begin
      if (clear) begin
        state_q <= '0;
      end
      for (int bank = 0; bank < TagBanks; bank++) begin
        if (bank_we[bank] && !clear) begin
          state_q[bank][bank_row[bank]] <= bank_state_next[bank];
          age_q[bank][bank_row[bank]] <= bank_age_next[bank];
        end
      end
    end
  end

  for (genvar bank = 0; bank < TagBanks; bank++) begin : g_bank
    blm_ram_sp #(
        .DEPTH(TagRows),
        .WIDTH(TagDataW),
        .MACRO(1'b1)
    ) u_data (
        .clk  (clk),
        .ce   (sram_ce[bank]),
        .we   (sram_we[bank]),
        .addr (sram_row[bank]),
        .wdata(sram_wdata[bank]),
        .rdata(sram_rdata[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_bank_q <= '0;
    end else begin
      s2_bank_q <= clear ? '0 : s2_bank_d;
    end
  end

  always_ff @(posedge clk) begin
    s2_read_mark_q <= read_mark;
  end

  // Compare completions with their reads, and report what early completions show
  always_comb begin
    cpl_length_result = '{default: CHECK_PASS};
    defer_load = 1'b0;
    defer_load_tag = '0;
    defer_load_data = '0;
    s2_doubt_cause = 1'b0;
    timer_push_lane = 1'b0;
    timer_lane_event = '0;
    timer_lane_unverifiable = 1'b0;
    for (int bank = TagBanks - 1; bank >= 0; bank--) begin
      tag_data_t stored;
      logic [ShortStampW-1:0] diff;
      logic read_first;
      stored = sram_rdata[bank];
      diff = '0;
      read_first = 1'b0;
      if (s2_bank_q[bank].valid && s2_bank_q[bank].cpl) begin
        if (s2_bank_q[bank].record_compare) begin
          cpl_length_result[s2_bank_q[bank].lane] =
              s2_bank_q[bank].record_fail ? gate(CHECK_FAIL) : CHECK_PASS;
        end else if (s2_bank_q[bank].access == SRAM_COMPARE) begin
          cpl_length_result[s2_bank_q[bank].lane] =
              (stored.len_m1 != s2_bank_q[bank].len_m1 || stored.fold != s2_bank_q[bank].fold) ?
              gate(CHECK_FAIL) : CHECK_PASS;
        end
      end
      if (s2_bank_q[bank].valid && !s2_bank_q[bank].cpl && s2_bank_q[bank].access == SRAM_EARLY) begin
        diff = s2_read_mark_q.stamp[ShortStampW-1:0] - stored.fold;
        read_first = diff[ShortStampW-1];
        if (!read_first) begin
          // The read came after the completion: report it and make the read outstanding
          if (!defer_load && !defer_valid_q) begin
            defer_load = 1'b1;
            defer_load_tag = {s2_bank_q[bank].row, BankW'(bank)};
            defer_load_data = '{len_m1: s2_bank_q[bank].len_m1, fold: s2_bank_q[bank].fold,
                                seq: s2_read_mark_q.seq};
          end else begin
            s2_doubt_cause = 1'b1;
          end
        end
        if (tag_en && !s2_bank_q[bank].reported &&
            (!read_first || stored.len_m1 != s2_bank_q[bank].len_m1)) begin
          timer_push_lane = 1'b1;
          timer_lane_unverifiable = doubt;
          timer_lane_event = '{
              valid: !doubt,
              code: read_first ? EV_LENGTH_ERROR : EV_UNEXPECTED_COMPLETION,
              dir: CplDir,
              seq: stored.seq,
              stamp: short_to_stamp(stored.fold, s2_read_mark_q.stamp)
          };
        end
      end
    end
  end

  //--------------------------------------------------------------------------------------------
  // Watch records
  //--------------------------------------------------------------------------------------------

  always_comb begin
    for (int place = 0; place < WatchPlaces; place++) begin
      watch_t item;
      item = watch_q[place];
      unique case (item.kind)
        WATCH_EARLY: decide_ready[place] = item.settled || stamp_lt(item.stamp, read_watermark);
        WATCH_ANSWERED: decide_ready[place] = stamp_lt(item.stamp, read_watermark);
        default: decide_ready[place] = item.settled || item.cancelled ||
            stamp_lt(item.stamp, cpl_watermark);
      endcase
      decide_ready[place] = decide_ready[place] && item.valid && !deciding_q[place];
    end
  end

  assign record_busy = record_event_q.valid ||
      (service_res_q.valid && service_res_q.event_out) ||
      (service_exec_q.valid && service_exec_q.event_out);

  always_comb begin
    decide_issue = 1'b0;
    decide_place = '0;
    for (int place = WatchPlaces - 1; place >= 0; place--) begin
      if (decide_ready[place]) begin
        decide_issue = 1'b1;
        decide_place = PlaceW'(place);
      end
    end
    if (record_busy || defer_valid_q) decide_issue = 1'b0;
  end

  // Record events leave in the exec cycle of their service
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q <= '0;
      deciding_q <= '0;
      older_q <= 1'b0;
      record_event_q <= '0;
      record_unverifiable <= '0;
    end else if (clear) begin
      watch_q <= '0;
      deciding_q <= '0;
      older_q <= 1'b0;
      record_event_q <= '0;
      record_unverifiable <= '0;
    end else begin
      watch_t [WatchPlaces-1:0] next;
      logic [WatchPlaces-1:0] deciding;
      next = watch_d;
      deciding = deciding_q;
      record_unverifiable <= '0;
      if (record_taken) record_event_q.valid <= 1'b0;
      if (record_made) older_q <= !record_place[0];
      if (decide_issue) deciding[decide_place] = 1'b1;

      // Decide a record: report what it shows and free its place
      if (service_exec_q.valid && service_exec_q.kind == SERVICE_RECORD) begin
        watch_t item;
        late_event_t shown;
        item = watch_q[service_exec_q.place];
        shown = '0;
        unique case (item.kind)
          WATCH_EARLY: begin
            if (item.settled || service_state == TAG_EARLY) begin
              shown = '{valid: 1'b1, code: EV_UNEXPECTED_COMPLETION, dir: CplDir,
                        seq: item.data.seq, stamp: item.stamp};
            end
          end
          WATCH_ANSWERED: begin
            if (item.length_fail) begin
              shown = '{valid: 1'b1, code: EV_LENGTH_ERROR, dir: CplDir, seq: item.data.seq,
                        stamp: item.stamp};
            end
          end
          default: begin
            if (!item.cancelled) begin
              shown = '{valid: 1'b1, code: EV_TAG_REUSE, dir: Dir, seq: item.data.seq,
                        stamp: item.stamp};
            end
          end
        endcase
        if (shown.valid && tag_en) begin
          if (doubt) record_unverifiable[shown.dir] <= 1'b1;
          else record_event_q <= shown;
        end
        next[service_exec_q.place].valid = 1'b0;
        deciding[service_exec_q.place] = 1'b0;
      end
      watch_q <= next;
      deciding_q <= deciding;
    end
  end

  assign record_event = record_event_q;

  //--------------------------------------------------------------------------------------------
  // Sweep and service
  //--------------------------------------------------------------------------------------------

  always_comb begin
    sweep_found = '0;
    for (int bank = 0; bank < TagBanks; bank++) begin
      tag_t tag;
      logic listed;
      logic in_flight;
      tag = {sweep_row_q, BankW'(bank)};
      sweep_state[bank] = state_q[bank][sweep_row_q];
      sweep_age[bank] = age_q[bank][sweep_row_q];
      listed = 1'b0;
      for (int place = 0; place < WatchPlaces; place++) begin
        if (watch_match(watch_q[place], tag)) listed = 1'b1;
      end
      for (int index = 0; index < EarlyDepth; index++) begin
        if (early_q[index].valid && early_q[index].tag == tag) listed = 1'b1;
      end
      in_flight = (service_res_q.valid && service_res_q.tag == tag) ||
          (service_exec_q.valid && service_exec_q.tag == tag);
      sweep_found[bank] = !in_flight &&
          ((sweep_state[bank] == TAG_READ && (tick_count - sweep_age[bank]) >= AgeW'(4)) ||
           (sweep_state[bank] == TAG_EARLY && !listed &&
            coarse_after(coarse_of(read_watermark), sweep_age[bank])));
    end
  end

  assign timer_pending = (TimerCountW + 1)'(timer_count_q) +
      (TimerCountW + 1)'(service_res_q.valid && service_res_q.kind inside {SERVICE_TIMEOUT, SERVICE_EARLY}) +
      (TimerCountW + 1)'(service_exec_q.valid && service_exec_q.kind inside {SERVICE_TIMEOUT, SERVICE_EARLY}) +
      (TimerCountW + 1)'(service_s2_q.valid);

  always_comb begin
    watch_t decided;
    decided = watch_q[decide_place];
    service_next = '0;
    sweep_issue = 1'b0;
    early_issue = 1'b0;
    if (defer_valid_q) begin
      service_next = '{valid: 1'b1, kind: SERVICE_DEFER, bank_use: 1'b1, tag: defer_tag_q,
                       place: '0, data: defer_data_q, event_out: 1'b0};
    end else if (decide_issue) begin
      service_next = '{
          valid: 1'b1,
          kind: SERVICE_RECORD,
          bank_use: (decided.kind == WATCH_REUSE && !decided.settled) ||
              (decided.kind == WATCH_EARLY && !decided.settled),
          tag: decided.tag,
          place: decide_place,
          data: decided.data,
          event_out: 1'b1
      };
    end else if (early_ready && timer_pending < (TimerCountW + 1)'(TimerDepth - 1)) begin
      service_next = '{valid: 1'b1, kind: SERVICE_FREE, bank_use: 1'b1, tag: early_q[0].tag,
                       place: '0, data: '0, event_out: 1'b0};
      early_issue = 1'b1;
    end else if (sweep_found != '0 && timer_pending < (TimerCountW + 1)'(TimerDepth - 1)) begin
      for (int bank = TagBanks - 1; bank >= 0; bank--) begin
        if (sweep_found[bank]) begin
          service_next = '{
              valid: 1'b1,
              kind: (sweep_state[bank] == TAG_READ) ? SERVICE_TIMEOUT : SERVICE_EARLY,
              bank_use: 1'b1,
              tag: {sweep_row_q, BankW'(bank)},
              place: '0,
              data: '0,
              event_out: 1'b0
          };
        end
      end
      sweep_issue = 1'b1;
    end
  end

  // Stay on a row while it holds more than the one action issued
  assign sweep_advance = (sweep_found == '0) ||
      (sweep_issue && $countones(sweep_found) == 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      service_res_q <= '0;
      service_exec_q <= '0;
      service_s2_q <= '0;
      sweep_row_q <= '0;
      defer_valid_q <= 1'b0;
      defer_tag_q <= '0;
      defer_data_q <= '0;
    end else if (clear) begin
      service_res_q <= '0;
      service_exec_q <= '0;
      service_s2_q <= '0;
      sweep_row_q <= '0;
      defer_valid_q <= 1'b0;
    end else begin
      service_res_q <= service_next;
      service_exec_q <= early_cancel ? '0 : service_res_q;
      service_s2_q <= '0;
      if (service_exec_q.valid && service_exec_q.kind inside {SERVICE_TIMEOUT, SERVICE_EARLY} &&
          s2_bank_d[service_exec_q.tag[BankW-1:0]].access == SRAM_SERVICE) begin
        service_s2_q <= service_exec_q;
      end
      if (sweep_advance) sweep_row_q <= sweep_row_q + 1'b1;
      if (service_next.valid && service_next.kind == SERVICE_DEFER) defer_valid_q <= 1'b0;
      if (defer_load) begin
        defer_valid_q <= 1'b1;
        defer_tag_q <= defer_load_tag;
        defer_data_q <= defer_load_data;
      end
    end
  end

  //--------------------------------------------------------------------------------------------
  // Early completions without a record
  //--------------------------------------------------------------------------------------------

  // Find a read that answers the head in this cycle
  always_comb begin
    early_head_freed = 1'b0;
    for (int bank = 0; bank < TagBanks; bank++) begin
      if (early_freed[bank] && check_tag[bank] == early_q[0].tag) early_head_freed = 1'b1;
    end
  end

  // Decide the head ahead of the sweep: report at issue and free the entry in the exec cycle. The
  // bound W[T] takes in the next cycle already covers every read from the check stage on, so the
  // head is decided a cycle early. An unverifiable count waits for a cycle in which no other timer
  // outcome of the table is counted, because the count is one bit per direction.
  assign early_ready = early_q[0].valid && !early_head_freed &&
      stamp_lt(early_q[0].stamp, read_watermark_next) &&
      !(doubt && (timer_push_lane || service_s2_q.valid));
  assign early_pop = early_issue || (early_count_q != '0 && !early_q[0].valid);
  assign early_report = early_issue && !early_q[0].reported;

  // Report the entries of the same flit behind the head with it, as one event with a count. Their
  // entries are freed later, one a cycle, and stay listed until then.
  always_comb begin
    logic run;
    run = !doubt;
    early_merge = '0;
    early_repeat = RepeatW'(1);
    for (int index = 1; index < EarlyMerge; index++) begin
      logic freed;
      freed = 1'b0;
      for (int bank = 0; bank < TagBanks; bank++) begin
        if (early_freed[bank] && check_tag[bank] == early_q[index].tag) freed = 1'b1;
      end
      run = run && early_q[index].valid && !early_q[index].reported && !freed &&
          early_q[index].seq == early_q[0].seq && early_q[index].stamp == early_q[0].stamp;
      if (run && early_report) begin
        early_merge[index] = 1'b1;
        early_repeat = early_repeat + 1'b1;
      end
    end
  end

  // Drop the free of an entry that a read answered after the report; its own report is held back
  assign early_cancel = service_res_q.valid && service_res_q.kind == SERVICE_FREE &&
      bank_we[service_res_q.tag[BankW-1:0]] &&
      bank_row[service_res_q.tag[BankW-1:0]] == service_res_q.tag[BankW+:RowW];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_q <= '0;
      early_count_q <= '0;
    end else if (clear) begin
      early_q <= '0;
      early_count_q <= '0;
    end else begin
      early_wait_t [EarlyDepth-1:0] queue;
      logic [EarlyCountW-1:0] count;
      queue = early_q;
      count = early_count_q;

      // Mark what the head's event reports, then remove the head once issued or answered
      for (int index = 1; index < EarlyMerge; index++) begin
        if (early_merge[index]) queue[index].reported = 1'b1;
      end
      if (early_pop) begin
        for (int index = 0; index < EarlyDepth - 1; index++) queue[index] = queue[index+1];
        queue[EarlyDepth-1] = '0;
        count = count - 1'b1;
      end

      // Forget completions that a read has answered
      for (int index = 0; index < EarlyDepth; index++) begin
        for (int bank = 0; bank < TagBanks; bank++) begin
          if (early_freed[bank] && queue[index].tag == check_tag[bank]) queue[index].valid = 1'b0;
        end
      end

      // Append new ones in bank order; when full, the sweep decides them
      for (int bank = 0; bank < TagBanks; bank++) begin
        if (early_push[bank] && count < EarlyCountW'(EarlyDepth)) begin
          queue[count] = '{valid: 1'b1, tag: check_tag[bank], stamp: cpl_mark.stamp,
                           seq: cpl_mark.seq, reported: 1'b0};
          count = count + 1'b1;
        end
      end
      early_q <= queue;
      early_count_q <= count;
    end
  end

  assign service_reserve = (service_res_q.valid && service_res_q.bank_use) ?
      (TagBanks'(1) << service_res_q.tag[BankW-1:0]) : '0;

  // Timer events of the sweep
  always_comb begin
    tag_data_t stored;
    stored = sram_rdata[service_s2_q.tag[BankW-1:0]];
    timer_push_service = service_s2_q.valid && tag_en;
    timer_service_unverifiable = doubt;
    timer_service_event = '0;
    timer_service_dir = (service_s2_q.kind == SERVICE_TIMEOUT) ? Dir : CplDir;
    if (service_s2_q.kind == SERVICE_TIMEOUT) begin
      timer_service_event = '{valid: !doubt, code: EV_COMPLETION_TIMEOUT, dir: Dir,
                              seq: stored.seq, stamp: tick_stamp};
    end else begin
      timer_service_event = '{valid: !doubt, code: EV_UNEXPECTED_COMPLETION, dir: CplDir,
                              seq: stored.seq, stamp: short_to_stamp(stored.fold, read_watermark)};
    end
  end

  // Timer queue: the sweep keeps a place free for the check stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_fifo_q <= '0;
      timer_repeat_q <= '0;
      timer_count_q <= '0;
      timer_unverifiable <= '0;
    end else if (clear) begin
      timer_fifo_q <= '0;
      timer_repeat_q <= '0;
      timer_count_q <= '0;
      timer_unverifiable <= '0;
    end else begin
      late_event_t [TimerDepth-1:0] fifo;
      logic [TimerDepth-1:0][RepeatW-1:0] repeats;
      logic [TimerCountW-1:0] count;
      fifo = timer_fifo_q;
      repeats = timer_repeat_q;
      count = timer_count_q;
      if (timer_taken && count != '0) begin
        for (int index = 0; index < TimerDepth - 1; index++) begin
          fifo[index] = fifo[index+1];
          repeats[index] = repeats[index+1];
        end
        fifo[TimerDepth-1] = '0;
        repeats[TimerDepth-1] = '0;
        count = count - 1'b1;
      end
      if (early_report && tag_en && !doubt && count < TimerCountW'(TimerDepth)) begin
        fifo[count] = timer_queue_event;
        repeats[count] = early_repeat;
        count = count + 1'b1;
      end
      if (timer_push_service && timer_service_event.valid && count < TimerCountW'(TimerDepth)) begin
        fifo[count] = timer_service_event;
        repeats[count] = RepeatW'(1);
        count = count + 1'b1;
      end
      if (timer_push_lane && timer_lane_event.valid && count < TimerCountW'(TimerDepth)) begin
        fifo[count] = timer_lane_event;
        repeats[count] = RepeatW'(1);
        count = count + 1'b1;
      end
      timer_fifo_q <= fifo;
      timer_repeat_q <= repeats;
      timer_count_q <= count;
      timer_unverifiable <= '0;
      if (timer_push_service && timer_service_unverifiable) begin
        timer_unverifiable[timer_service_dir] <= 1'b1;
      end
      if (timer_push_lane && timer_lane_unverifiable) timer_unverifiable[CplDir] <= 1'b1;
      if (s2_doubt_cause) timer_unverifiable[Dir] <= 1'b1;
      if (early_report && tag_en && doubt) timer_unverifiable[CplDir] <= 1'b1;
    end
  end

  assign timer_queue_event = '{valid: 1'b1, code: EV_UNEXPECTED_COMPLETION, dir: CplDir,
                               seq: early_q[0].seq, stamp: early_q[0].stamp};

  assign timer_event = timer_fifo_q[0];
  assign timer_repeat = timer_repeat_q[0];

endmodule
