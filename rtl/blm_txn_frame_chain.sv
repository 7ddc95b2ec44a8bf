// Framer header chain of half a beat

module blm_txn_frame_chain #(
    parameter int unsigned Slots = 8,
    parameter int unsigned Base  = 0,
    parameter int unsigned PosW  = 7
) (
    input  logic [Slots-1:0][ PosW-1:0] slot_next,
    input  logic [ PosW-1:0]            limit,
    output logic [Slots-1:0][Slots-1:0] entry_found,
    output logic [Slots-1:0][ PosW-1:0] entry_exit
);

  logic [Slots-1:0][Slots-1:0] hop;
  logic [Slots-1:0]            in_half;
  logic [Slots-1:0]            leaves;

  // Decode where each header's successor lands
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      in_half[slot] = PosW'(Base + slot) < limit;
      leaves[slot]  = slot_next[slot] >= limit;
      for (int target = 0; target < Slots; target++) begin
        hop[slot][target] = (target > slot) && (slot_next[slot] == PosW'(Base + target));
      end
    end
  end

  // Follow the chain from every entry slot
  always_comb begin
    for (int entry = 0; entry < Slots; entry++) begin
      entry_found[entry] = '0;
      entry_exit[entry]  = '0;
      for (int slot = entry; slot < Slots; slot++) begin
        if (slot == entry) begin
          entry_found[entry][slot] = in_half[slot];
        end else begin
          for (int from = entry; from < slot; from ++) begin
            entry_found[entry][slot] |= entry_found[entry][from] && hop[from][slot];
          end
          entry_found[entry][slot] &= in_half[slot];
        end
      end

      // Exactly one header of a chain has its successor outside the half
      for (int slot = entry; slot < Slots; slot++) begin
        entry_exit[entry] |= {PosW{entry_found[entry][slot] && leaves[slot]}} & slot_next[slot];
      end
    end
  end

endmodule
