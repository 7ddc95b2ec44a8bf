// Hold slot table

module blm_hold_slots
  import blm_pkg::*;
#(
    localparam int unsigned SlotGroups = HoldSlots / HoldBanks,
    localparam int unsigned GroupW = (SlotGroups > 1) ? $clog2(SlotGroups) : 1,
    localparam int unsigned SlotW = GroupW + 3,
    localparam int unsigned TagW = $clog2(RebuildTags)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic                           rebuild_slots_take,
    input  logic [    SlotW-1:0]           rebuild_slots_decide_slot,
    input  logic                           rebuild_slots_hold,
    input  logic                           rebuild_slots_bind,
    input  logic                           rebuild_slots_free,
    input  logic [     TagW-1:0]           rebuild_slots_tag,
    input  logic [     TagW-1:0]           rebuild_slots_hold_tag,
    input  logic [    SlotW-1:0]           rebuild_slots_release_slot,
    input  logic                           rebuild_slots_releasing,
    input  logic                           rebuild_slots_released,
    input  logic                           rebuild_slots_realign,
    input  logic                           rebuild_slots_head_busy,
    input  logic [    SlotW-1:0]           rebuild_slots_next_slot,
    input  logic                           rebuild_slots_next_busy,
    output logic                           slots_rebuild_spare_valid,
    output logic [    SlotW-1:0]           slots_rebuild_spare_slot,
    output logic [HoldSlots-1:0]           slots_rebuild_match,
    output logic [    SlotW-1:0]           slots_rebuild_match_slot,
    output logic [HoldSlots-1:0]           slots_rebuild_bound,
    output logic [HoldSlots-1:0][TagW-1:0] slots_rebuild_tags
);

  typedef logic [SlotW-1:0] slot_id_t;
  typedef logic [TagW-1:0] tag_t;

  // Slot numbers count members of a group of five, then groups
  function automatic slot_id_t slot_id(input int unsigned index);
    return {GroupW'(index / HoldBanks), 3'(index % HoldBanks)};
  endfunction

  function automatic logic [HoldSlots-1:0] decode_slot(input slot_id_t slot);
    logic [HoldSlots-1:0] onehot;
    for (int index = 0; index < HoldSlots; index++) begin
      onehot[index] = slot == slot_id(index);
    end
    return onehot;
  endfunction

  logic     [HoldSlots-1:0] free_q;
  logic     [HoldSlots-1:0] bound_q;
  tag_t     [HoldSlots-1:0] tag_q;
  logic     [HoldSlots-1:0] take;
  logic     [HoldSlots-1:0] spare_onehot;
  logic     [HoldSlots-1:0] decide_onehot;
  logic     [HoldSlots-1:0] release_onehot;
  logic     [HoldSlots-1:0] next_onehot;
  logic                     spare_valid_q;
  slot_id_t                 spare_slot_q;
  logic                     spare_valid_d;
  slot_id_t                 spare_slot_d;

  // Decode each slot number once
  assign spare_onehot = decode_slot(spare_slot_q);
  assign decide_onehot = decode_slot(rebuild_slots_decide_slot);
  assign release_onehot = decode_slot(rebuild_slots_release_slot);
  assign next_onehot = decode_slot(rebuild_slots_next_slot);

  // Step every slot through free, arriving, held and releasing. A realign frees every held slot
  // but the ones still arriving and the one being released, and unbinds them all.
  for (genvar slot = 0; slot < HoldSlots; slot++) begin : g_slot
    logic give_back;
    logic busy;

    assign take[slot] = rebuild_slots_take && spare_onehot[slot];
    assign give_back = (rebuild_slots_free && decide_onehot[slot]) ||
        (rebuild_slots_released && release_onehot[slot]);
    assign busy = (rebuild_slots_head_busy && decide_onehot[slot]) ||
        (rebuild_slots_next_busy && next_onehot[slot]) ||
        (rebuild_slots_releasing && release_onehot[slot]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_q[slot]  <= 1'b1;
        bound_q[slot] <= 1'b0;
      end else if (flush) begin
        free_q[slot]  <= 1'b1;
        bound_q[slot] <= 1'b0;
      end else begin
        if (take[slot]) begin
          free_q[slot] <= 1'b0;
        end else if (give_back || (rebuild_slots_realign && !busy)) begin
          free_q[slot] <= 1'b1;
        end
        if (rebuild_slots_bind && decide_onehot[slot]) begin
          bound_q[slot] <= 1'b1;
        end else if (rebuild_slots_realign || (rebuild_slots_released && release_onehot[slot])) begin
          bound_q[slot] <= 1'b0;
        end
      end
    end

    // Write the tag with the flit, because a parked flit binds later under the same tag. The
    // tag is stored through a clock gate of its own instead of a hold multiplexer.
    logic tag_clk;
    tag_t slot_tag_q;

    blm_clock_gate u_tag_gate (
        .clk    (clk),
        .en     (rebuild_slots_hold && decide_onehot[slot]),
        .test_en(1'b0),
        .gclk   (tag_clk)
    );

    always_ff @(posedge tag_clk) begin
      slot_tag_q <= rebuild_slots_hold_tag;
    end

    assign tag_q[slot] = slot_tag_q;

    // Compare the tag of every bound slot with the one looked up
    assign slots_rebuild_match[slot] = bound_q[slot] && (tag_q[slot] == rebuild_slots_tag);
  end

  // Encode the matching slot, of which there is at most one
  always_comb begin
    slots_rebuild_match_slot = '0;
    for (int slot = 0; slot < HoldSlots; slot++) begin
      if (slots_rebuild_match[slot]) begin
        slots_rebuild_match_slot = slots_rebuild_match_slot | slot_id(slot);
      end
    end
  end

  // Keep the lowest free slot ready for the next beat 0. A slot taken in this cycle is still
  // offered in the next one, which is safe because beats 0 of a direction come four cycles apart.
  always_comb begin
    spare_valid_d = 1'b0;
    spare_slot_d  = '0;
    for (int slot = HoldSlots - 1; slot >= 0; slot--) begin
      if (free_q[slot]) begin
        spare_valid_d = 1'b1;
        spare_slot_d  = slot_id(slot);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= 1'b1;
      spare_slot_q  <= slot_id(0);
    end else if (flush) begin
      spare_valid_q <= 1'b1;
      spare_slot_q  <= slot_id(0);
    end else begin
      spare_valid_q <= spare_valid_d;
      spare_slot_q  <= spare_slot_d;
    end
  end

  assign slots_rebuild_spare_valid = spare_valid_q;
  assign slots_rebuild_spare_slot = spare_slot_q;
  assign slots_rebuild_bound = bound_q;
  assign slots_rebuild_tags = tag_q;

endmodule
