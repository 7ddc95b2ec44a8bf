// Checker tag table checks

module blm_check_tags_assert
  import blm_pkg::*;
  import blm_check_pkg::*;
#(
    parameter int unsigned DataBankW = 2,
    parameter int unsigned EpochW = 3
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic        [NumDir-1:0]                             park_read,
    input logic        [NumDir-1:0]                             park_hit,
    input park_entry_t [NumDir-1:0]                             park_head,
    input logic        [NumDir-1:0][     Lanes-1:0]             lane_set,
    input logic        [NumDir-1:0][     Lanes-1:0]             lane_served,
    input logic        [NumDir-1:0][     Lanes-1:0]             lane_hit,
    input tag_t        [NumDir-1:0][     Lanes-1:0]             lane_tag,
    input logic        [NumDir-1:0][TagEntries-1:0]             valid_q,
    input logic        [NumDir-1:0][TagEntries-1:0][EpochW-1:0] epoch_q,
    input logic        [EpochW-1:0]                             tick_count_q
);

  localparam int unsigned DataBanks = 2 ** DataBankW;

  logic [NumDir-1:0][DataBanks-1:0] bank_lookups;
  logic [NumDir-1:0][DataBanks-1:0] bank_clash;
  logic                             wrap_near;

  default clocking cb @(posedge clk);
  endclocking

  // The checks read the asynchronous reset only to switch themselves off
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Count every user of each data bank of each table in this cycle
  always_comb begin
    for (int table_dir = 0; table_dir < NumDir; table_dir++) begin
      int unsigned reader;
      reader = 1 - table_dir;
      for (int bank = 0; bank < DataBanks; bank++) begin
        int unsigned users;
        int unsigned lookups;
        users   = 0;
        lookups = 0;
        if (park_read[table_dir] && park_head[table_dir].tag[DataBankW-1:0] == DataBankW'(bank)) begin
          users++;
        end
        if (park_hit[reader] && park_head[reader].tag[DataBankW-1:0] == DataBankW'(bank)) begin
          users++;
        end
        for (int lane = 0; lane < Lanes; lane++) begin
          if (lane_set[table_dir][lane] && lane_served[table_dir][lane] &&
              lane_tag[table_dir][lane][DataBankW-1:0] == DataBankW'(bank)) begin
            users++;
          end
          if (lane_hit[reader][lane] && lane_tag[reader][lane][DataBankW-1:0] == DataBankW'(bank)) begin
            users++;
            lookups++;
          end
        end
        bank_lookups[table_dir][bank] = lookups != 0;
        bank_clash[table_dir][bank]   = users > 1;
      end
    end
  end

  // Service keeps parked checks, data writes and lookups apart, so a lookup always gets its bank
  // and no length check is ever skipped for want of a port
  a_lookup_has_bank :
  assert property ((bank_lookups & bank_clash) == '0)
  else $error("blm_check_tags: a completion lookup shares its data bank in one cycle");

  // The sweep reaches every outstanding read before its tick count wraps
  always_comb begin
    wrap_near = 1'b0;
    for (int table_dir = 0; table_dir < NumDir; table_dir++) begin
      for (int tag = 0; tag < TagEntries; tag++) begin
        if (valid_q[table_dir][tag] && EpochW'(tick_count_q - epoch_q[table_dir][tag]) == '1) begin
          wrap_near = 1'b1;
        end
      end
    end
  end

  a_sweep_in_time :
  assert property (!wrap_near)
  else $error("blm_check_tags: an outstanding read reached the last tick count before the sweep");

endmodule

bind blm_check_tags blm_check_tags_assert #(
    .DataBankW(DataBankW),
    .EpochW(EpochW)
) u_check_tags_assert (.*);
