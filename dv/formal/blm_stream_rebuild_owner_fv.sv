// Slot ownership proof

module blm_stream_rebuild_owner_fv
  import blm_pkg::*;
  import blm_fv_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input choice_t choose
);

  localparam int unsigned CountW = $clog2(HoldSlots + 1) + 2;
  localparam int unsigned Reach = (1 << TagW) - HoldSlots - HoldWindow;

  logic [HoldSlots-1:0]           free;
  logic [HoldSlots-1:0]           bound;
  logic [HoldSlots-1:0][TagW-1:0] tag;
  logic [HoldSlots-1:0]           releasing;
  logic [HoldSlots-1:0][     1:0] parked;
  logic [HoldSlots-1:0][     1:0] queued;
  logic [HoldSlots-1:0][     2:0] owners;
  logic [HoldSlots-1:0]           written;
  logic [   CountW-1:0]           free_count;
  logic [   CountW-1:0]           used_count;
  logic                           owners_single;
  logic                           free_unowned;
  logic                           count_total;
  logic                           write_target;
  logic                           write_clear;
  logic                           tags_unique;
  logic                           map_bound;
  seq_t                           point_ahead;
  logic                           point_reach;

  blm_stream_rebuild_bench u_bench (
      .clk                (clk),
      .rst_n              (rst_n),
      .choose             (choose),
      .watch              ('0),
      .flush              (),
      .rebuild_host_stream()
  );

  // Collect the owners of every slot
  always_comb begin
    for (int unsigned index = 0; index < HoldSlots; index++) begin
      free[index] = u_bench.u_dut.u_slots.free_q[index];
      bound[index] = u_bench.u_dut.slot_bound[index];
      tag[index] = u_bench.u_dut.slot_tag[index];
      releasing[index] = u_bench.u_dut.release_active_q &&
          (u_bench.u_dut.release_slot_q == slot_id(index));
      written[index] = u_bench.u_dut.beat_write && (u_bench.u_dut.beat_slot == slot_id(index));
      parked[index] = '0;
      for (int unsigned entry = 0; entry < 2; entry++) begin
        if (entry < u_bench.u_dut.park_count_q && u_bench.u_dut.park_slot_q[entry] == slot_id(
                index
            )) begin
          parked[index] = parked[index] + 1'b1;
        end
      end
      queued[index] = '0;
      for (int unsigned entry = 0; entry < 2; entry++) begin
        if (entry < u_bench.u_dut.queue_count_q && u_bench.u_dut.queue_has_slot_q[entry] &&
            u_bench.u_dut.u_arrival.queue_slot_q[entry] == slot_id(
                index
            )) begin
          queued[index] = queued[index] + 1'b1;
        end
      end
      owners[index] = 3'(parked[index]) + 3'(queued[index]) + 3'(bound[index] || releasing[index]);
    end
  end

  // Check every slot against its owners
  always_comb begin
    owners_single = 1'b1;
    free_unowned = 1'b1;
    write_clear = 1'b1;
    tags_unique = 1'b1;
    free_count = '0;
    used_count = '0;
    for (int unsigned index = 0; index < HoldSlots; index++) begin
      if (owners[index] > 3'd1) begin
        owners_single = 1'b0;
      end
      if (free[index] != (owners[index] == '0)) begin
        free_unowned = 1'b0;
      end
      if (written[index] && (bound[index] || releasing[index] || parked[index] != '0)) begin
        write_clear = 1'b0;
      end
      if (written[index] && u_bench.u_dut.beat_first && !free[index]) begin
        write_clear = 1'b0;
      end
      if (written[index] && !u_bench.u_dut.beat_first && queued[index] == '0) begin
        write_clear = 1'b0;
      end
      for (int unsigned other = index + 1; other < HoldSlots; other++) begin
        if (bound[index] && bound[other] && tag[index] == tag[other]) begin
          tags_unique = 1'b0;
        end
      end
      free_count = free_count + CountW'(free[index]);
      used_count = used_count + CountW'(owners[index] != '0);
    end
    count_total  = (free_count + used_count) == CountW'(HoldSlots);
    write_target = !u_bench.u_dut.beat_write || (written != '0);
  end

  // Every bound slot is marked in the decision pointer's map, and at a decision P is not behind E
  // and within the reach of the tags
  always_comb begin
    map_bound = 1'b1;
    for (int unsigned index = 0; index < HoldSlots; index++) begin
      if (bound[index] && !u_bench.u_dut.u_point.map_q[tag[index]]) begin
        map_bound = 1'b0;
      end
    end
  end

  assign point_ahead = seq_diff(u_bench.u_dut.point_q, u_bench.u_dut.expect_q);
  assign point_reach = !u_bench.u_dut.flit_here || !u_bench.u_dut.seeded_q ||
      (!point_ahead[SeqW-1] && point_ahead <= seq_t'(Reach + HoldSlots));

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Reset in the first cycle only
  always_comb begin
    assume (rst_n == started_q);
  end

  always_comb begin
    if (rst_n) begin
      a_owners_single : assert (owners_single);
      a_free_unowned : assert (free_unowned);
      a_count_total : assert (count_total);
      a_write_target : assert (write_target);
      a_write_clear : assert (write_clear);
      a_tags_unique : assert (tags_unique);
      a_map_bound : assert (map_bound);
      a_point_reach : assert (point_reach);
    end
  end

  // Reach the interesting states
  always_comb begin
    if (rst_n) begin
      c_park : cover (u_bench.u_dut.park_count_q != '0);
      c_realign : cover (u_bench.u_dut.realign_now && u_bench.u_dut.release_active_q);
      c_slots_low : cover (free_count <= CountW'(2));
      c_point_ahead : cover (u_bench.u_dut.flit_here && point_ahead >= seq_t'(3));
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_owners_single :
  assert property (owners_single);
  a_free_unowned :
  assert property (free_unowned);
  a_count_total :
  assert property (count_total);
  a_write_target :
  assert property (write_target);
  a_write_clear :
  assert property (u_bench.u_dut.beat_write |-> write_clear);
  a_tags_unique :
  assert property (tags_unique);
  a_map_bound :
  assert property (map_bound);
  a_point_reach :
  assert property (point_reach);
`endif

endmodule
