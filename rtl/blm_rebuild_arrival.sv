// Hold buffer arrival and slot queue

module blm_rebuild_arrival
  import blm_pkg::*;
#(
    parameter blm_pkg::dir_t Dir = 1'b0,
    localparam int unsigned SlotGroups = HoldSlots / HoldBanks,
    localparam int unsigned GroupW = (SlotGroups > 1) ? $clog2(SlotGroups) : 1,
    localparam int unsigned SlotW = GroupW + 3
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input beat_t crc_down_beat,
    input logic rebuild_arrival_spare_valid,
    input logic [SlotW-1:0] rebuild_arrival_spare_slot,
    input logic rebuild_arrival_decided,
    input seq_t rebuild_arrival_expect,
    input seq_t rebuild_arrival_point,
    output logic arrival_rebuild_beat_here,
    output logic arrival_rebuild_beat_first,
    output logic arrival_rebuild_write,
    output logic [SlotW-1:0] arrival_rebuild_write_slot,
    output logic arrival_rebuild_take,
    output logic [1:0] arrival_rebuild_queue_count,
    output logic [SlotW-1:0] arrival_rebuild_next_slot,
    output logic [1:0] arrival_rebuild_queue_has_slot,
    output logic arrival_rebuild_head_has_slot,
    output logic [SlotW-1:0] arrival_rebuild_head_slot,
    output logic arrival_rebuild_expect_queued,
    output logic arrival_rebuild_point_queued
);

  typedef logic [SlotW-1:0] slot_id_t;

  logic beat_here;
  logic beat_first;
  logic beat_write;
  slot_id_t beat_slot;
  logic alloc;
  logic write_ok_q;
  slot_id_t write_slot_q;
  logic [1:0] queue_count_q;
  slot_id_t [1:0] queue_slot_q;
  logic [1:0] queue_has_slot_q;
  logic head_has_slot;
  slot_id_t head_slot;
  link_hdr_t beat_hdr;
  seq_t beat_seq;
  seq_t [1:0] queue_seq_q;
  logic expect_queued;
  logic point_queued;

  // Write beats into the slot taken at beat 0
  assign beat_here = crc_down_beat.valid && (crc_down_beat.dir == Dir);
  assign beat_first = beat_here && (crc_down_beat.idx == 2'd0);
  assign beat_slot = beat_first ? rebuild_arrival_spare_slot : write_slot_q;
  assign beat_write = beat_here && (beat_first ? rebuild_arrival_spare_valid : write_ok_q);
  assign alloc = beat_first && rebuild_arrival_spare_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ok_q <= 1'b0;
    end else if (flush) begin
      write_ok_q <= 1'b0;
    end else if (beat_here) begin
      write_ok_q <= beat_first ? rebuild_arrival_spare_valid : (write_ok_q && crc_down_beat.idx != 2'd3);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      write_slot_q <= rebuild_arrival_spare_slot;
    end
  end

  // Queue slots until their record arrives
  assign head_has_slot = (queue_count_q != '0) && queue_has_slot_q[0];
  assign head_slot = queue_slot_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      queue_slot_q <= '0;
      queue_has_slot_q <= '0;
    end else if (flush) begin
      queue_count_q <= '0;
      queue_has_slot_q <= '0;
    end else begin
      unique case ({
        beat_first, rebuild_arrival_decided
      })
        2'b10: begin
          queue_count_q <= queue_count_q + 1'b1;
          queue_slot_q[queue_count_q[0]] <= rebuild_arrival_spare_slot;
          queue_has_slot_q[queue_count_q[0]] <= rebuild_arrival_spare_valid;
        end
        2'b01: begin
          queue_count_q <= (queue_count_q != '0) ? queue_count_q - 1'b1 : '0;
          queue_slot_q[0] <= queue_slot_q[1];
          queue_has_slot_q[0] <= queue_has_slot_q[1];
        end
        2'b11: begin
          queue_slot_q[0] <= (queue_count_q == 2'd1) ? rebuild_arrival_spare_slot : queue_slot_q[1];
          queue_has_slot_q[0] <= (queue_count_q == 2'd1) ? rebuild_arrival_spare_valid : queue_has_slot_q[1];
          queue_slot_q[1] <= rebuild_arrival_spare_slot;
          queue_has_slot_q[1] <= rebuild_arrival_spare_valid;
        end
        default: begin
        end
      endcase
    end
  end

  // Keep the header sequence of every queued flit, so a gap for E can wait for a copy of E
  assign beat_hdr = hdr_from_beat(crc_down_beat.data);
  assign beat_seq = beat_hdr.seq[SeqW-1:0];

  always_ff @(posedge clk) begin
    unique case ({
      beat_first, rebuild_arrival_decided
    })
      2'b10: queue_seq_q[queue_count_q[0]] <= beat_seq;
      2'b01: queue_seq_q[0] <= queue_seq_q[1];
      2'b11: begin
        queue_seq_q[0] <= (queue_count_q == 2'd1) ? beat_seq : queue_seq_q[1];
        queue_seq_q[1] <= beat_seq;
      end
      default: begin
      end
    endcase
  end

  logic unused_beat;
  assign unused_beat = ^{crc_down_beat.data[BeatW-1:HdrW], beat_hdr};

  assign expect_queued = ((queue_count_q != '0) && queue_seq_q[0] == rebuild_arrival_expect) ||
      ((queue_count_q == 2'd2) && queue_seq_q[1] == rebuild_arrival_expect);

  assign point_queued = ((queue_count_q != '0) && queue_seq_q[0] == rebuild_arrival_point) ||
      ((queue_count_q == 2'd2) && queue_seq_q[1] == rebuild_arrival_point);

  // Drive the outputs
  assign arrival_rebuild_beat_here = beat_here;
  assign arrival_rebuild_beat_first = beat_first;
  assign arrival_rebuild_write = beat_write;
  assign arrival_rebuild_write_slot = beat_slot;
  assign arrival_rebuild_take = alloc;
  assign arrival_rebuild_queue_count = queue_count_q;
  assign arrival_rebuild_next_slot = queue_slot_q[1];
  assign arrival_rebuild_queue_has_slot = queue_has_slot_q;
  assign arrival_rebuild_head_has_slot = head_has_slot;
  assign arrival_rebuild_head_slot = head_slot;
  assign arrival_rebuild_expect_queued = expect_queued;
  assign arrival_rebuild_point_queued = point_queued;

endmodule
