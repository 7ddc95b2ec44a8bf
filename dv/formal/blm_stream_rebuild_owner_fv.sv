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

  // Helper invariants for the induction
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned ParkDepth = 2;

  slot_id_t [HoldSlots-1:0] ids;
  logic                     arriving_here;
  logic     [          2:0] stim_flits;
  logic                     stim_steps;
  logic                     queue_flits;
  logic                     newest_slot;
  logic                     spare_ready;
  logic                     slot_ids;
  logic                     park_tags;
  logic                     release_bound;
  logic                     next_bound;
  logic                     look_bound;
  logic                     unseeded_empty;
  logic                     newest_index;
  slot_id_t                 newest_id;
  slot_id_t                 spare_id;
  slot_id_t                 look_id;
  slot_id_t                 next_id;
  seq_t                     look_seq;

  function automatic logic slot_valid(input slot_id_t slot);
    return slot[2:0] < 3'(HoldBanks) && 32'(slot[SlotW-1:3]) < SlotGroups;
  endfunction

  always_comb begin
    for (int unsigned index = 0; index < HoldSlots; index++) begin
      ids[index] = slot_id(index);
    end
  end

  assign arriving_here = u_bench.u_stim.active_q && u_bench.u_stim.arriving_q.dir == 1'b0;

  // Count the flits of the direction between beat 0 and their decision
  always_comb begin
    stim_flits = 3'(arriving_here) + 3'(u_bench.u_dut.record_s1_q) + 3'(u_bench.u_dut.record_s2_q);
    for (int unsigned stage = 0; stage < 3; stage++) begin
      stim_flits = stim_flits + 3'(u_bench.u_stim.delay_q[stage].valid &&
                                   u_bench.u_stim.delay_q[stage].dir == 1'b0);
    end
  end

  // Keep flits of both directions four cycles apart through the stimulus and the record stages
  always_comb begin
    stim_steps = 1'b1;
    if (u_bench.u_stim.active_q == (u_bench.u_stim.idx_q == '0) ||
        (u_bench.u_stim.active_q && !u_bench.u_stim.arriving_q.valid)) begin
      stim_steps = 1'b0;
    end
    if (u_bench.u_stim.delay_q[0].valid && u_bench.u_stim.active_q) begin
      stim_steps = 1'b0;
    end
    if (u_bench.u_stim.delay_q[1].valid && u_bench.u_stim.active_q && u_bench.u_stim.idx_q > 2'd1) begin
      stim_steps = 1'b0;
    end
    if (u_bench.u_stim.delay_q[2].valid && u_bench.u_stim.active_q && u_bench.u_stim.idx_q > 2'd2) begin
      stim_steps = 1'b0;
    end
    if (3'(u_bench.u_stim.delay_q[0].valid) + 3'(u_bench.u_stim.delay_q[1].valid) +
        3'(u_bench.u_stim.delay_q[2].valid) + 3'(u_bench.u_dut.record_s1_q) > 3'd1) begin
      stim_steps = 1'b0;
    end
    if (u_bench.u_dut.record_s2_q && (u_bench.u_stim.delay_q[1].valid ||
        u_bench.u_stim.delay_q[2].valid || u_bench.u_dut.record_s1_q)) begin
      stim_steps = 1'b0;
    end
  end

  assign queue_flits = stim_flits <= 3'(QueueDepth) && u_bench.u_dut.queue_count_q == stim_flits[1:0];

  // Write beats 1 to 3 into the slot of the newest queue entry
  assign newest_index = u_bench.u_dut.queue_count_q == 2'd2;
  assign newest_id = u_bench.u_dut.u_arrival.queue_slot_q[newest_index];
  assign newest_slot = !arriving_here ||
      (u_bench.u_dut.u_arrival.write_ok_q == u_bench.u_dut.queue_has_slot_q[newest_index] &&
       (!u_bench.u_dut.u_arrival.write_ok_q || u_bench.u_dut.u_arrival.write_slot_q == newest_id));

  // Offer a free slot, or the one that the beat 0 of the last cycle took
  assign spare_id = u_bench.u_dut.u_slots.spare_slot_q;

  always_comb begin
    spare_ready = !u_bench.u_dut.u_slots.spare_valid_q;
    for (int unsigned index = 0; index < HoldSlots; index++) begin
      if (spare_id == ids[index] && (free[index] || (arriving_here && u_bench.u_stim.idx_q == 2'd1 &&
          u_bench.u_dut.u_arrival.write_ok_q && u_bench.u_dut.u_arrival.write_slot_q == spare_id))) begin
        spare_ready = 1'b1;
      end
    end
  end

  // Hold only slot numbers that exist
  always_comb begin
    slot_ids = u_bench.u_dut.park_count_q <= 2'(ParkDepth) &&
        (!u_bench.u_dut.release_active_q || slot_valid(u_bench.u_dut.release_slot_q)) &&
        (!arriving_here || !u_bench.u_dut.u_arrival.write_ok_q ||
         slot_valid(u_bench.u_dut.u_arrival.write_slot_q));
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      if (entry < u_bench.u_dut.queue_count_q && u_bench.u_dut.queue_has_slot_q[entry] &&
          !slot_valid(u_bench.u_dut.u_arrival.queue_slot_q[entry])) begin
        slot_ids = 1'b0;
      end
    end
    for (int unsigned entry = 0; entry < ParkDepth; entry++) begin
      if (entry < u_bench.u_dut.park_count_q && !slot_valid(u_bench.u_dut.park_slot_q[entry])) begin
        slot_ids = 1'b0;
      end
    end
  end

  // Give every parked slot the tag of its flit
  always_comb begin
    park_tags = 1'b1;
    for (int unsigned entry = 0; entry < ParkDepth; entry++) begin
      for (int unsigned index = 0; index < HoldSlots; index++) begin
        if (entry < u_bench.u_dut.park_count_q && u_bench.u_dut.park_slot_q[entry] == ids[index] &&
            tag[index] != u_bench.u_dut.u_decide.park_seq_q[entry][TagW-1:0]) begin
          park_tags = 1'b0;
        end
      end
    end
  end

  // Release, read ahead and look up only bound slots of E and E+1
  assign look_id = u_bench.u_dut.u_release.look_slot_q;
  assign next_id = u_bench.u_dut.u_release.next_slot_q;
  assign look_seq = u_bench.u_dut.u_release.look_next_q ? u_bench.u_dut.expect_q + 1'b1 :
      u_bench.u_dut.expect_q;

  always_comb begin
    release_bound = !u_bench.u_dut.release_active_q;
    next_bound = !u_bench.u_dut.u_release.next_valid_q;
    look_bound = !u_bench.u_dut.u_release.look_valid_q || u_bench.u_dut.u_release.look_stale_q;
    for (int unsigned index = 0; index < HoldSlots; index++) begin
      if (u_bench.u_dut.release_slot_q == ids[index] && (u_bench.u_dut.release_orphan_q ? !bound[index] :
          bound[index] && tag[index] == u_bench.u_dut.expect_q[TagW-1:0])) begin
        release_bound = 1'b1;
      end
      if (next_id == ids[index] && u_bench.u_dut.release_active_q && !u_bench.u_dut.release_orphan_q &&
          bound[index] && tag[index] == TagW'(u_bench.u_dut.expect_q + 1'b1)) begin
        next_bound = 1'b1;
      end
      if (look_id == ids[index] && bound[index] && tag[index] == look_seq[TagW-1:0]) begin
        look_bound = 1'b1;
      end
    end
  end

  // Bind nothing before the first seed
  assign unseeded_empty = u_bench.u_dut.seeded_q || (bound == '0 && u_bench.u_dut.park_count_q == '0 &&
      !u_bench.u_dut.release_active_q);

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
      h_stim_steps : assert (stim_steps);
      h_queue_flits : assert (queue_flits);
      h_newest_slot : assert (newest_slot);
      h_spare_ready : assert (spare_ready);
      h_slot_ids : assert (slot_ids);
      h_park_tags : assert (park_tags);
      h_release_bound : assert (release_bound);
      h_next_bound : assert (next_bound);
      h_look_bound : assert (look_bound);
      h_unseeded_empty : assert (unseeded_empty);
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
  h_stim_steps :
  assert property (stim_steps);
  h_queue_flits :
  assert property (queue_flits);
  h_newest_slot :
  assert property (newest_slot);
  h_spare_ready :
  assert property (spare_ready);
  h_slot_ids :
  assert property (slot_ids);
  h_park_tags :
  assert property (park_tags);
  h_release_bound :
  assert property (release_bound);
  h_next_bound :
  assert property (next_bound);
  h_look_bound :
  assert property (look_bound);
  h_unseeded_empty :
  assert property (unseeded_empty);
`endif

endmodule
