// Outstanding-read table model for the checker unit test

// A plain table with no aging, sweep or doubt, so the unit test sees the checker's order and
// banks alone. The testbench sets the reserved banks through reserve_pattern.
module blm_check_tags
  import blm_pkg::*;
  import blm_check_pkg::*;
#(
    parameter blm_pkg::dir_t Dir = 1'b0
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear,
    input  logic                                  sweep_stop,
    input  logic                                  tag_en,
    input  logic                                  aging,
    input  tick_t                                 bound_tick,
    input  tick_high_t                            bound_high,
    input  doubt_span_t                           span_new,
    input  doubt_span_t                           span_old,
    input  logic          [TagBanks-1:0]          access_valid,
    input  logic          [TagBanks-1:0]          access_cpl,
    input  tag_access_t   [TagBanks-1:0]          access,
    input  wire_seq_t     [TagBanks-1:0]          access_seq,
    input  tick_t         [TagBanks-1:0]          access_tick,
    input  logic          [TagBanks-1:0]          access_doubt,
    input  logic                                  timer_taken,
    output logic                                  sweep_advanced,
    output logic          [TagBanks-1:0]          service_reserve,
    output logic                                  timer_full,
    output check_result_e [TagBanks-1:0]          access_result,
    output logic          [TagBanks-1:0]          length_valid,
    output check_result_e [TagBanks-1:0]          length_result,
    output late_event_t                           timer_event,
    output wide_tick_t                            timer_due_tick,
    output logic                                  timer_unverifiable,
    output logic                                  timer_found
);

  logic [TagEntries-1:0] outstanding;
  tag_access_t [TagEntries-1:0] read_access;
  logic [TagBanks-1:0] reserve_pattern = '0;
  logic [TagBanks-1:0] reserve_before = '0;
  logic [TagBanks-1:0] length_fail;
  int accesses = 0;

  // Reserve nothing while the sweep is stopped, as the table does without a deferred write
  assign service_reserve = sweep_stop ? '0 : reserve_pattern;
  assign sweep_advanced = 1'b1;
  assign timer_event = '0;
  assign timer_due_tick = '0;
  assign timer_unverifiable = 1'b0;
  assign timer_found = 1'b0;
  assign timer_full = 1'b0;

  always_comb begin
    for (int bank = 0; bank < TagBanks; bank++) begin
      logic [7:0] tag;
      tag = {access[bank].row, bank_t'(bank)};
      access_result[bank] = CHECK_PASS;
      if (access_valid[bank] && tag_en) begin
        if (!access_cpl[bank] && outstanding[tag]) access_result[bank] = CHECK_FAIL;
        if (access_cpl[bank] && !outstanding[tag]) access_result[bank] = CHECK_FAIL;
      end
    end
  end

  always_ff @(posedge clk) reserve_before <= service_reserve;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      length_valid <= '0;
      length_fail <= '0;
    end else if (clear) begin
      outstanding <= '0;
      length_valid <= '0;
      length_fail <= '0;
    end else begin
      length_valid <= '0;
      for (int bank = 0; bank < TagBanks; bank++) begin
        logic [7:0] tag;
        tag = {access[bank].row, bank_t'(bank)};
        if (access_valid[bank]) begin
          accesses <= accesses + 1;
          if (reserve_before[bank]) $error("tags %0d: access on reserved bank %0d", Dir, bank);
          if (!access_cpl[bank]) begin
            outstanding[tag] <= 1'b1;
            read_access[tag] <= access[bank];
          end else if (outstanding[tag]) begin
            outstanding[tag] <= 1'b0;
            length_valid[bank] <= tag_en;
            length_fail[bank] <= read_access[tag].len_m1 != access[bank].len_m1 ||
                read_access[tag].fold != access[bank].fold;
          end
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < TagBanks; bank++) begin
      length_result[bank] = length_fail[bank] ? CHECK_FAIL : CHECK_PASS;
    end
  end

endmodule
