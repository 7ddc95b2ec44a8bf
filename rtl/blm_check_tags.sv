// Protocol checker outstanding-read tables of both directions

module blm_check_tags
  import blm_pkg::*;
  import blm_check_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  flush,
    input  logic                                  tick,
    input  ts_t                                   tick_ts,
    input  batch_t        [NumDir-1:0]            batch,
    input  seq_t          [NumDir-1:0]            batch_seq,
    input  logic          [NumDir-1:0]            decidable,
    input  logic          [NumDir-1:0]            park_room,
    input  logic          [NumDir-1:0]            wait_done,
    input  logic          [NumDir-1:0][Lanes-1:0] park_taken,
    input  logic          [NumDir-1:0]            doubt,
    input  logic          [NumDir-1:0]            park_decide,
    input  logic          [NumDir-1:0]            park_ready,
    input  park_entry_t   [NumDir-1:0]            park_head,
    output logic          [NumDir-1:0][Lanes-1:0] lane_served,
    output check_result_e [NumDir-1:0][Lanes-1:0] lane_result,
    output check_result_e [NumDir-1:0]            park_result,
    output logic          [NumDir-1:0][      2:0] length_fail,
    output logic          [NumDir-1:0][      2:0] length_doubt,
    output logic          [NumDir-1:0]            park_length_valid,
    output logic          [NumDir-1:0]            park_length_fail,
    output logic          [NumDir-1:0]            park_length_doubt,
    output logic          [NumDir-1:0]            timeout_stat,
    output logic          [NumDir-1:0]            timeout_doubt,
    output event_t                                check_timer_event
);

  localparam int unsigned Tags = TagEntries;
  localparam int unsigned Banks = 8;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned Rows = Tags / Banks;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned DataBanks = 4;
  localparam int unsigned DataBankW = $clog2(DataBanks);
  localparam int unsigned DataRows = Tags / DataBanks;
  // A table is in doubt for eight aging ticks after a gap, a flush or a check of it that could
  // not be parked. A read entered or missed in that time has timed out by the end of it.
  localparam int unsigned DoubtTicks = 8;
  localparam int unsigned DoubtW = $clog2(DoubtTicks + 1);


  // A read keeps the tick count of its entry modulo eight. It has timed out once four ticks have
  // passed, and the sweep must find it before the count wraps, within four ticks.
  localparam int unsigned EpochW = 3;
  localparam int unsigned ExpireAge = 4;

  typedef logic [BankW-1:0] bank_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [DataBankW-1:0] data_bank_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [TagW-1:DataBankW] data_row_t;

  typedef enum logic [1:0] {
    LOOK_BATCH = 2'd0,
    LOOK_PARK = 2'd1,
    LOOK_TIMEOUT = 2'd2
  } look_source_e;

  // One port per bank and kind: reads of the table's own direction, completions of the other
  typedef struct packed {
    logic active;
    row_t row;
  } bank_port_t;

  // Table state, indexed by the direction of the reads
  logic         [NumDir-1:0][     Tags-1:0] valid_q;
  epoch_t       [NumDir-1:0][     Tags-1:0] epoch_q;
  epoch_t                                   tick_count_q;
  epoch_t                                   tick_count_next;
  logic         [NumDir-1:0][   DoubtW-1:0] doubt_q;
  logic         [NumDir-1:0]                in_doubt;
  logic                                     report_turn_q;

  // Lane decode, indexed by the direction of the batch
  logic         [NumDir-1:0][    Lanes-1:0] is_read;
  logic         [NumDir-1:0][    Lanes-1:0] is_completion;
  tag_t         [NumDir-1:0][    Lanes-1:0] lane_tag;
  logic         [NumDir-1:0][    Lanes-1:0] lane_found;
  logic         [NumDir-1:0][    Lanes-1:0] lane_set;
  logic         [NumDir-1:0][    Lanes-1:0] lane_hit;
  logic         [NumDir-1:0][    Lanes-1:0] lane_apparent;

  // Bank ports, indexed by table
  bank_port_t   [NumDir-1:0][    Banks-1:0] read_port;
  bank_port_t   [NumDir-1:0][    Banks-1:0] completion_port;
  logic         [NumDir-1:0][    Banks-1:0] read_update;
  logic         [NumDir-1:0][    Banks-1:0] completion_update;
  row_t         [NumDir-1:0][    Banks-1:0] look_read_row;
  row_t         [NumDir-1:0][    Banks-1:0] look_completion_row;
  logic         [NumDir-1:0][    Banks-1:0] read_port_found;
  logic         [NumDir-1:0][    Banks-1:0] completion_port_found;

  logic         [NumDir-1:0][DataBanks-1:0] write_claim;
  logic         [NumDir-1:0][DataBanks-1:0] look_claim;
  logic                                     priority_q;
  logic         [NumDir-1:0]                flash_clear;
  logic         [NumDir-1:0]                park_read;
  logic         [NumDir-1:0]                reserve_read;
  logic         [NumDir-1:0]                reserve_completion;
  logic         [NumDir-1:0]                park_completion;
  logic         [NumDir-1:0]                park_hit;
  row_t         [NumDir-1:0]                sweep_row_q;
  logic         [NumDir-1:0][    Banks-1:0] sweep_found;
  logic         [NumDir-1:0]                sweep_take;
  logic         [NumDir-1:0][    Banks-1:0] pend_mask_q;
  row_t         [NumDir-1:0]                pend_row_q;
  logic         [NumDir-1:0][    Banks-1:0] pend_drop;
  bank_t        [NumDir-1:0]                pend_bank;

  // Data banks of each table: one write or one lookup per bank and cycle
  logic         [NumDir-1:0][DataBanks-1:0] bank_ce;
  logic         [NumDir-1:0][DataBanks-1:0] bank_we;
  data_row_t    [NumDir-1:0][DataBanks-1:0] bank_row;
  tag_data_t    [NumDir-1:0][DataBanks-1:0] bank_wdata;
  tag_data_t    [NumDir-1:0][DataBanks-1:0] bank_rdata;
  look_source_e [NumDir-1:0][DataBanks-1:0] bank_source;
  tag_data_t    [NumDir-1:0][DataBanks-1:0] bank_expect;
  logic         [NumDir-1:0]                timeout_want;
  tag_t         [NumDir-1:0]                timeout_tag;
  logic         [NumDir-1:0]                timeout_grant;

  // Access stage, a cycle after arbitration
  logic         [NumDir-1:0][DataBanks-1:0] access_ce_q;
  logic         [NumDir-1:0][DataBanks-1:0] access_we_q;
  data_row_t    [NumDir-1:0][DataBanks-1:0] access_row_q;
  tag_data_t    [NumDir-1:0][DataBanks-1:0] access_wdata_q;
  look_source_e [NumDir-1:0][DataBanks-1:0] access_source_q;
  tag_data_t    [NumDir-1:0][DataBanks-1:0] access_expect_q;

  // Lookup stage
  logic         [NumDir-1:0][DataBanks-1:0] look_valid_q;
  look_source_e [NumDir-1:0][DataBanks-1:0] look_source_q;
  tag_data_t    [NumDir-1:0][DataBanks-1:0] look_expect_q;
  event_t                                   timer_event;

  function automatic tag_data_t header_data(input logic [5:0] len_m1, input logic [15:0] requester,
                                            input seq_t seq);
    return '{len_m1: len_m1, requester: fold_requester(requester), seq: WireSeqW'(seq)};
  endfunction

  // Decode the headers of both batches
  always_comb begin
    for (int dir = 0; dir < NumDir; dir++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        logic [1:0] ttype;
        logic present;
        ttype = batch[dir].hdr[lane][31:30];
        present = batch[dir].valid && batch[dir].hdr_valid[lane];
        is_read[dir][lane] = present && (ttype == TXN_READ);
        is_completion[dir][lane] = present && (ttype == TXN_COMPLETION);
        lane_tag[dir][lane] = batch[dir].hdr[lane][23:16];
      end
    end
  end

  always_comb begin
    for (int dir = 0; dir < NumDir; dir++) begin
      park_read[dir] = park_decide[dir] && park_head[dir].kind == PARK_READ;
      park_completion[dir] = park_decide[dir] && park_head[dir].kind == PARK_COMPLETION;
      reserve_read[dir] = park_ready[dir] && park_head[dir].kind == PARK_READ;
      reserve_completion[dir] = park_ready[dir] && park_head[dir].kind == PARK_COMPLETION;
    end
  end

  // Data banks that each direction's reads may write and its completions may read this cycle,
  // taken over all its headers whether served or not
  always_comb begin
    for (int dir = 0; dir < NumDir; dir++) begin
      write_claim[dir] = '0;
      look_claim[dir]  = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (is_read[dir][lane]) begin
          write_claim[dir][lane_tag[dir][lane][DataBankW-1:0]] = 1'b1;
        end
        if (is_completion[dir][lane]) begin
          look_claim[dir][lane_tag[dir][lane][DataBankW-1:0]] = 1'b1;
        end
      end
    end
  end

  // Give each bank's lookup port to the parked check that is ready to be decided on the bank, or
  // else to the first lane that uses it. A later lane of the same bank is never served in this cycle, so its lookup is
  // not needed.
  always_comb begin
    look_read_row = '0;
    look_completion_row = '0;
    for (int table_dir = 0; table_dir < NumDir; table_dir++) begin
      int unsigned reader;
      reader = 1 - table_dir;
      for (int lane = Lanes - 1; lane >= 0; lane--) begin
        if (is_read[table_dir][lane]) begin
          look_read_row[table_dir][lane_tag[table_dir][lane][BankW-1:0]] =
              lane_tag[table_dir][lane][TagW-1:BankW];
        end
        if (is_completion[reader][lane]) begin
          look_completion_row[table_dir][lane_tag[reader][lane][BankW-1:0]] =
              lane_tag[reader][lane][TagW-1:BankW];
        end
      end
      if (reserve_read[table_dir]) begin
        look_read_row[table_dir][park_head[table_dir].tag[BankW-1:0]] =
            park_head[table_dir].tag[TagW-1:BankW];
      end
      if (reserve_completion[reader]) begin
        look_completion_row[table_dir][park_head[reader].tag[BankW-1:0]] =
            park_head[reader].tag[TagW-1:BankW];
      end
    end
  end

  // Find the apparent failures that cannot be decided yet. One found in a table in doubt would be
  // unverifiable anyway and need not wait.
  always_comb begin
    for (int dir = 0; dir < NumDir; dir++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        logic busy;
        busy = is_read[dir][lane] ? read_port_found[dir][lane_tag[dir][lane][BankW-1:0]] :
            completion_port_found[1-dir][lane_tag[dir][lane][BankW-1:0]];
        lane_apparent[dir][lane] = !decidable[dir] &&
            ((is_read[dir][lane] && busy && !in_doubt[dir]) ||
             (is_completion[dir][lane] && !busy && !in_doubt[1-dir] && !flash_clear[1-dir]));
      end
    end
  end

  // Serve the lanes in order up to the first one whose port an earlier lane or a parked check
  // ready to be decided already uses; the rest of the batch waits a cycle. A ready parked check
  // keeps its banks even in a cycle where its decision is held back, which keeps the decision
  // itself off the service path. The direction without priority this cycle
  // also keeps off every data bank the other one may use, so neither service depends on the
  // other's.
  always_comb begin
    for (int dir = 0; dir < NumDir; dir++) begin
      logic [Banks-1:0] read_used;
      logic [Banks-1:0] completion_used;
      logic [DataBanks-1:0] write_used;
      logic [DataBanks-1:0] look_used;
      logic yield;
      logic blocked;
      logic parkable;
      yield = priority_q != dir[0];
      read_used = '0;
      completion_used = '0;
      write_used = yield ? look_claim[1-dir] : '0;
      look_used = yield ? write_claim[1-dir] : '0;
      if (reserve_read[dir]) begin
        read_used[park_head[dir].tag[BankW-1:0]] = 1'b1;
        write_used[park_head[dir].tag[DataBankW-1:0]] = 1'b1;
      end
      if (reserve_completion[1-dir]) begin
        write_used[park_head[1-dir].tag[DataBankW-1:0]] = 1'b1;
      end
      if (reserve_completion[dir]) begin
        completion_used[park_head[dir].tag[BankW-1:0]] = 1'b1;
        look_used[park_head[dir].tag[DataBankW-1:0]]   = 1'b1;
      end
      if (reserve_read[1-dir]) begin
        look_used[park_head[1-dir].tag[DataBankW-1:0]] = 1'b1;
      end
      blocked  = 1'b0;
      parkable = park_room[dir];
      for (int lane = 0; lane < Lanes; lane++) begin
        bank_t bank;
        data_bank_t data_bank;
        bank = lane_tag[dir][lane][BankW-1:0];
        data_bank = lane_tag[dir][lane][DataBankW-1:0];
        if ((is_read[dir][lane] && (read_used[bank] || write_used[data_bank])) ||
            (is_completion[dir][lane] && (completion_used[bank] || look_used[data_bank]))) begin
          blocked = 1'b1;
        end

        // Stop at a second apparent failure, which could not be parked, and let it wait until
        // it can be decided at once or parked
        if (lane_apparent[dir][lane] && !wait_done[dir]) begin
          if (!parkable) begin
            blocked = 1'b1;
          end
          parkable = 1'b0;
        end
        lane_served[dir][lane] = !blocked;
        if (is_read[dir][lane]) begin
          read_used[bank] = 1'b1;
          write_used[data_bank] = 1'b1;
        end
        if (is_completion[dir][lane]) begin
          completion_used[bank] = 1'b1;
          look_used[data_bank]  = 1'b1;
        end
      end
    end
  end

  // A gap in one direction may hide completions of the other direction's reads
  always_comb begin
    for (int table_dir = 0; table_dir < NumDir; table_dir++) begin
      flash_clear[table_dir] = batch[1-table_dir].valid && batch[1-table_dir].gap;
    end
  end

  // Route the served lanes and parked checks to the bank ports
  always_comb begin
    read_port = '0;
    completion_port = '0;
    for (int table_dir = 0; table_dir < NumDir; table_dir++) begin
      int unsigned reader;
      reader = 1 - table_dir;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (is_read[table_dir][lane] && lane_served[table_dir][lane]) begin
          read_port[table_dir][lane_tag[table_dir][lane][BankW-1:0]] = '{
              active: 1'b1,
              row: lane_tag[table_dir][lane][TagW-1:BankW]
          };
        end
        if (is_completion[reader][lane] && lane_served[reader][lane]) begin
          completion_port[table_dir][lane_tag[reader][lane][BankW-1:0]] = '{
              active: 1'b1,
              row: lane_tag[reader][lane][TagW-1:BankW]
          };
        end
      end
      if (park_read[table_dir]) begin
        read_port[table_dir][park_head[table_dir].tag[BankW-1:0]] = '{
            active: 1'b1,
            row: park_head[table_dir].tag[TagW-1:BankW]
        };
      end
      if (park_completion[reader]) begin
        completion_port[table_dir][park_head[reader].tag[BankW-1:0]] = '{
            active: 1'b1,
            row: park_head[reader].tag[TagW-1:BankW]
        };
      end
    end
  end

  // Mark the ports that set or clear their entry
  always_comb begin
    read_update = '0;
    completion_update = '0;
    for (int table_dir = 0; table_dir < NumDir; table_dir++) begin
      int unsigned reader;
      reader = 1 - table_dir;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (lane_set[table_dir][lane] && lane_served[table_dir][lane]) begin
          read_update[table_dir][lane_tag[table_dir][lane][BankW-1:0]] = 1'b1;
        end
        if (lane_hit[reader][lane]) begin
          completion_update[table_dir][lane_tag[reader][lane][BankW-1:0]] = 1'b1;
        end
      end
      if (park_read[table_dir]) begin
        read_update[table_dir][park_head[table_dir].tag[BankW-1:0]] = 1'b1;
      end
      if (park_hit[reader]) begin
        completion_update[table_dir][park_head[reader].tag[BankW-1:0]] = 1'b1;
      end
    end
  end

  // Look up each port's entry
  always_comb begin
    for (int table_dir = 0; table_dir < NumDir; table_dir++) begin
      for (int bank = 0; bank < Banks; bank++) begin
        read_port_found[table_dir][bank] = valid_q[table_dir][{
          look_read_row[table_dir][bank], bank_t'(bank)
        }];
        completion_port_found[table_dir][bank] =
            valid_q[table_dir][{look_completion_row[table_dir][bank], bank_t'(bank)}] &&
            !flash_clear[table_dir];
      end
    end
  end

  // Check reads against their own table and completions against the opposite one
  always_comb begin
    for (int dir = 0; dir < NumDir; dir++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        bank_t bank;
        bank = lane_tag[dir][lane][BankW-1:0];
        lane_found[dir][lane] = is_read[dir][lane] ? read_port_found[dir][bank] :
            completion_port_found[1-dir][bank];
        lane_hit[dir][lane] = is_completion[dir][lane] && lane_served[dir][lane] &&
            lane_found[dir][lane];
        lane_result[dir][lane] = CHECK_PASS;
        if (!lane_served[dir][lane]) begin
          lane_result[dir][lane] = CHECK_PASS;
        end else if (is_read[dir][lane] && lane_found[dir][lane]) begin
          if (!decidable[dir]) begin
            lane_result[dir][lane] = CHECK_PARK;
          end else begin
            lane_result[dir][lane] = in_doubt[dir] ? CHECK_UNVERIFIABLE : CHECK_FAIL;
          end
        end else if (is_completion[dir][lane] && !lane_found[dir][lane]) begin
          if (!decidable[dir]) begin
            lane_result[dir][lane] = CHECK_PARK;
          end else begin
            lane_result[dir][lane] = in_doubt[1-dir] ? CHECK_UNVERIFIABLE : CHECK_FAIL;
          end
        end
      end
    end
  end

  // A read enters its table unless it was parked. One that could not be parked is unverifiable
  // and still enters, because the newer read is outstanding whatever became of the older one.
  always_comb begin
    for (int dir = 0; dir < NumDir; dir++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        lane_set[dir][lane] = is_read[dir][lane] &&
            !(lane_result[dir][lane] == CHECK_PARK && park_taken[dir][lane]);
      end
    end
  end

  // Decide the parked checks at the head of each queue
  always_comb begin
    for (int dir = 0; dir < NumDir; dir++) begin
      bank_t bank;
      bank = park_head[dir].tag[BankW-1:0];
      park_hit[dir] = park_completion[dir] && completion_port_found[1-dir][bank];
      park_result[dir] = CHECK_PASS;
      if (park_read[dir] && read_port_found[dir][bank]) begin
        park_result[dir] = in_doubt[dir] ? CHECK_UNVERIFIABLE : CHECK_FAIL;
      end else if (park_completion[dir] && !park_hit[dir]) begin
        park_result[dir] = in_doubt[1-dir] ? CHECK_UNVERIFIABLE : CHECK_FAIL;
      end
    end
  end

  // Sweep each table one row of eight tags per cycle and take the reads that have timed out. A
  // row with timeouts waits while the row taken before it still has timeouts to report. A read set
  // or cleared in this cycle, or a table cleared by a gap, has not timed out.
  assign tick_count_next = tick ? tick_count_q + 1'b1 : tick_count_q;

  always_comb begin
    for (int table_dir = 0; table_dir < NumDir; table_dir++) begin
      for (int bank = 0; bank < Banks; bank++) begin
        tag_t   tag;
        epoch_t age;
        logic   set_here;
        logic   clear_here;
        tag = {sweep_row_q[table_dir], bank_t'(bank)};
        age = tick_count_q - epoch_q[table_dir][tag];
        set_here = read_port[table_dir][bank].active && read_update[table_dir][bank] &&
            read_port[table_dir][bank].row == sweep_row_q[table_dir];
        clear_here = completion_port[table_dir][bank].active &&
            completion_update[table_dir][bank] &&
            completion_port[table_dir][bank].row == sweep_row_q[table_dir];
        sweep_found[table_dir][bank] = valid_q[table_dir][tag] && age >= epoch_t'(ExpireAge) &&
            !set_here && !clear_here && !flash_clear[table_dir];
      end
      sweep_take[table_dir] = (pend_mask_q[table_dir] == '0) || (sweep_found[table_dir] == '0);
    end
  end

  // Report the lowest pending timeout of each table. A new read on its tag cancels it.
  always_comb begin
    for (int table_dir = 0; table_dir < NumDir; table_dir++) begin
      pend_bank[table_dir] = '0;
      for (int bank = Banks - 1; bank >= 0; bank--) begin
        if (pend_mask_q[table_dir][bank]) begin
          pend_bank[table_dir] = bank_t'(bank);
        end
      end
      for (int bank = 0; bank < Banks; bank++) begin
        pend_drop[table_dir][bank] = read_port[table_dir][bank].active &&
            read_update[table_dir][bank] &&
            read_port[table_dir][bank].row == pend_row_q[table_dir];
      end
      timeout_tag[table_dir] = {pend_row_q[table_dir], pend_bank[table_dir]};
      timeout_want[table_dir] = pend_mask_q[table_dir][pend_bank[table_dir]] &&
          !pend_drop[table_dir][pend_bank[table_dir]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_row_q  <= '0;
      pend_mask_q  <= '0;
      pend_row_q   <= '0;
      tick_count_q <= '0;
    end else if (flush) begin
      sweep_row_q  <= '0;
      pend_mask_q  <= '0;
      tick_count_q <= '0;
    end else begin
      tick_count_q <= tick_count_next;
      for (int table_dir = 0; table_dir < NumDir; table_dir++) begin
        logic [Banks-1:0] left;
        left = pend_mask_q[table_dir] & ~pend_drop[table_dir];
        if (timeout_grant[table_dir]) begin
          left[pend_bank[table_dir]] = 1'b0;
        end
        if (sweep_take[table_dir]) begin
          sweep_row_q[table_dir] <= sweep_row_q[table_dir] + 1'b1;
          if (sweep_found[table_dir] != '0) begin
            pend_mask_q[table_dir] <= sweep_found[table_dir];
            pend_row_q[table_dir]  <= sweep_row_q[table_dir];
          end else begin
            pend_mask_q[table_dir] <= left;
          end
        end else begin
          pend_mask_q[table_dir] <= left;
        end
      end
    end
  end

  // Give each data bank to a parked check, then to the read written there, then to the
  // completion looked up there, then to a timeout report. Service already keeps the batch's
  // writes and lookups apart.
  always_comb begin
    for (int table_dir = 0; table_dir < NumDir; table_dir++) begin
      int unsigned reader;
      reader = 1 - table_dir;
      bank_ce[table_dir] = '0;
      bank_we[table_dir] = '0;
      bank_row[table_dir] = '0;
      bank_wdata[table_dir] = '0;
      bank_source[table_dir] = '{default: LOOK_BATCH};
      bank_expect[table_dir] = '0;
      timeout_grant[table_dir] = 1'b0;
      for (int bank = 0; bank < DataBanks; bank++) begin
        if (park_read[table_dir] && park_head[table_dir].tag[DataBankW-1:0] == data_bank_t'(bank)) begin
          bank_ce[table_dir][bank] = 1'b1;
          bank_we[table_dir][bank] = 1'b1;
          bank_row[table_dir][bank] = park_head[table_dir].tag[TagW-1:DataBankW];
          bank_wdata[table_dir][bank] = park_head[table_dir].data;
        end else if (park_hit[reader] && park_head[reader].tag[DataBankW-1:0] == data_bank_t'(bank)) begin
          bank_ce[table_dir][bank] = 1'b1;
          bank_source[table_dir][bank] = LOOK_PARK;
          bank_row[table_dir][bank] = park_head[reader].tag[TagW-1:DataBankW];
          bank_expect[table_dir][bank] = park_head[reader].data;
        end
        for (int lane = 0; lane < Lanes; lane++) begin
          if (lane_set[table_dir][lane] && lane_served[table_dir][lane] &&
              lane_tag[table_dir][lane][DataBankW-1:0] == data_bank_t'(bank)) begin
            bank_ce[table_dir][bank] = 1'b1;
            bank_we[table_dir][bank] = 1'b1;
            bank_row[table_dir][bank] = lane_tag[table_dir][lane][TagW-1:DataBankW];
            bank_wdata[table_dir][bank] = header_data(
              batch[table_dir].hdr[lane][29:24],
              batch[table_dir].hdr[lane][15:0],
              batch_seq[table_dir]
            );
          end
        end
        for (int lane = 0; lane < Lanes; lane++) begin
          if (lane_hit[reader][lane] && lane_tag[reader][lane][DataBankW-1:0] == data_bank_t'(bank) &&
              !bank_ce[table_dir][bank]) begin
            bank_ce[table_dir][bank] = 1'b1;
            bank_source[table_dir][bank] = LOOK_BATCH;
            bank_row[table_dir][bank] = lane_tag[reader][lane][TagW-1:DataBankW];
            bank_expect[table_dir][bank] =
                header_data(batch[reader].hdr[lane][29:24], batch[reader].hdr[lane][15:0], '0);
          end
        end
        if (!bank_ce[table_dir][bank] && timeout_want[table_dir] &&
            timeout_tag[table_dir][DataBankW-1:0] == data_bank_t'(bank) &&
            (report_turn_q == table_dir[0] || !timeout_want[1-table_dir])) begin
          bank_ce[table_dir][bank] = 1'b1;
          bank_source[table_dir][bank] = LOOK_TIMEOUT;
          bank_row[table_dir][bank] = timeout_tag[table_dir][TagW-1:DataBankW];
          timeout_grant[table_dir] = 1'b1;
        end
      end
    end
  end

  // Update the tables. A read enters with the tick count it will have after this cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      epoch_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else begin
      for (int table_dir = 0; table_dir < NumDir; table_dir++) begin
        for (int tag = 0; tag < Tags; tag++) begin
          bank_port_t set_port;
          bank_port_t clear_port;
          logic set;
          logic clear;
          logic expire;
          set_port = read_port[table_dir][tag%Banks];
          clear_port = completion_port[table_dir][tag%Banks];
          set = set_port.active && read_update[table_dir][tag % Banks] &&
              set_port.row == row_t'(tag / Banks);
          clear = clear_port.active && completion_update[table_dir][tag % Banks] &&
              clear_port.row == row_t'(tag / Banks);
          expire = sweep_take[table_dir] && sweep_found[table_dir][tag % Banks] &&
              sweep_row_q[table_dir] == row_t'(tag / Banks);
          if (set) begin
            valid_q[table_dir][tag] <= 1'b1;
            epoch_q[table_dir][tag] <= tick_count_next;
          end else if (clear || flash_clear[table_dir] || expire) begin
            valid_q[table_dir][tag] <= 1'b0;
          end
        end
      end
    end
  end

  // Keep each table's doubt window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doubt_q <= '0;
    end else begin
      for (int table_dir = 0; table_dir < NumDir; table_dir++) begin
        if (flush || (|flash_clear) || doubt[table_dir]) begin
          doubt_q[table_dir] <= DoubtW'(DoubtTicks);
        end else if (tick && doubt_q[table_dir] != '0) begin
          doubt_q[table_dir] <= doubt_q[table_dir] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int table_dir = 0; table_dir < NumDir; table_dir++) begin
      in_doubt[table_dir] = doubt_q[table_dir] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_turn_q <= 1'b0;
      priority_q <= 1'b0;
    end else begin
      priority_q <= !priority_q;
      if (!flush && (|timeout_grant)) begin
        report_turn_q <= !report_turn_q;
      end
    end
  end

  // Per-tag data in four 64-entry macros per table, one per low tag pair
  for (genvar table_dir = 0; table_dir < NumDir; table_dir++) begin : g_table
    for (genvar bank = 0; bank < DataBanks; bank++) begin : g_bank
      blm_ram_sp #(
          .DEPTH(DataRows),
          .WIDTH(TagDataW),
          .MACRO(1'b1)
      ) u_data (
          .clk  (clk),
          .ce   (access_ce_q[table_dir][bank]),
          .we   (access_we_q[table_dir][bank]),
          .addr (access_row_q[table_dir][bank]),
          .wdata(access_wdata_q[table_dir][bank]),
          .rdata(bank_rdata[table_dir][bank])
      );
    end
  end

  // Register each bank's access, which the macro takes a cycle later. A lookup that follows a
  // write of the same tag in the next cycle still finds it, because the accesses keep their order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_ce_q <= '0;
      access_we_q <= '0;
      access_row_q <= '0;
      access_source_q <= '{default: '{default: LOOK_BATCH}};
    end else if (flush) begin
      access_ce_q <= '0;
    end else begin
      access_ce_q <= bank_ce;
      access_we_q <= bank_we;
      access_row_q <= bank_row;
      access_source_q <= bank_source;
    end
  end

  always_ff @(posedge clk) begin
    access_wdata_q  <= bank_wdata;
    access_expect_q <= bank_expect;
  end

  // Register what each lookup is for
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q  <= '0;
      look_source_q <= '{default: '{default: LOOK_BATCH}};
      look_expect_q <= '0;
    end else if (flush) begin
      look_valid_q <= '0;
    end else begin
      look_valid_q  <= access_ce_q & ~access_we_q;
      look_source_q <= access_source_q;
      look_expect_q <= access_expect_q;
    end
  end

  // Compare each completion with its read
  always_comb begin
    for (int dir = 0; dir < NumDir; dir++) begin
      int unsigned table_dir;
      table_dir = 1 - dir;
      length_fail[dir] = '0;
      length_doubt[dir] = '0;
      park_length_valid[dir] = 1'b0;
      park_length_fail[dir] = 1'b0;
      park_length_doubt[dir] = 1'b0;
      for (int bank = 0; bank < DataBanks; bank++) begin
        logic differs;
        differs = bank_rdata[table_dir][bank].len_m1 != look_expect_q[table_dir][bank].len_m1 ||
            bank_rdata[table_dir][bank].requester != look_expect_q[table_dir][bank].requester;
        if (look_valid_q[table_dir][bank] && look_source_q[table_dir][bank] == LOOK_BATCH) begin
          length_fail[dir] += 3'(differs && !in_doubt[table_dir]);
          length_doubt[dir] += 3'(differs && in_doubt[table_dir]);
        end
        if (look_valid_q[table_dir][bank] && look_source_q[table_dir][bank] == LOOK_PARK) begin
          park_length_valid[dir] = 1'b1;
          park_length_fail[dir]  = differs && !in_doubt[table_dir];
          park_length_doubt[dir] = differs && in_doubt[table_dir];
        end
      end
    end
  end

  // Report timed-out reads one per cycle, each with the sequence of its own flit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_event   <= '0;
      timeout_stat  <= '0;
      timeout_doubt <= '0;
    end else if (flush) begin
      timer_event   <= '0;
      timeout_stat  <= '0;
      timeout_doubt <= '0;
    end else begin
      timer_event   <= '0;
      timeout_stat  <= '0;
      timeout_doubt <= '0;
      for (int table_dir = 0; table_dir < NumDir; table_dir++) begin
        for (int bank = 0; bank < DataBanks; bank++) begin
          if (look_valid_q[table_dir][bank] && look_source_q[table_dir][bank] == LOOK_TIMEOUT &&
              in_doubt[table_dir]) begin
            timeout_doubt[table_dir] <= 1'b1;
          end else if (look_valid_q[table_dir][bank] &&
                       look_source_q[table_dir][bank] == LOOK_TIMEOUT) begin
            timer_event.valid <= 1'b1;
            timer_event.code <= EV_COMPLETION_TIMEOUT;
            timer_event.dir <= dir_t'(table_dir);
            timer_event.seq <= seq_t'(bank_rdata[table_dir][bank].seq);
            timer_event.count <= 8'd1;
            timer_event.ts <= tick_ts;
            timeout_stat[table_dir] <= 1'b1;
          end
        end
      end
    end
  end

  assign check_timer_event = timer_event;

endmodule
