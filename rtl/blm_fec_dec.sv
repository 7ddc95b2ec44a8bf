// Shared FEC decoder

// Keep the decoder's border. Optimized across it, the aligners' head-row selects fold into the
// direction select here, which took more cells in all and set the block's worst path.
(* keep_hierarchy *)
module blm_fec_dec
  import blm_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    flush,
    input  logic       [NumDir-1:0] align_fec_ready,
    input  beat_data_t [NumDir-1:0] align_fec_data,
    input  ts_t        [NumDir-1:0] align_fec_ts,
    output logic       [NumDir-1:0] fec_align_pop,
    output beat_t                   fec_crc_beat,
    output fec_info_t               fec_crc_info
);

  localparam int unsigned LineStages = 5;
  localparam int unsigned LastStage = LineStages - 1;
  localparam int unsigned SymbolW = 8;
  localparam int unsigned PhaseShortBytes = BeatBytes / Interleaves;
  localparam beat_idx_t LastBeat = beat_idx_t'(BeatsPerFlit - 1);
  localparam int unsigned SelectCopies = 16;
  localparam int unsigned CopyBits = BeatW / SelectCopies;

  typedef logic [SymbolW-1:0] symbol_t;
  typedef logic [Interleaves-1:0][SymbolW-1:0] symbol_set_t;

  // Interleave lengths and the offset of each interleave's last byte from byte 255
  localparam symbol_t InterleaveLength[Interleaves] = '{8'd86, 8'd85, 8'd85};
  localparam symbol_t LastByteOffset[Interleaves] = '{8'd0, 8'd2, 8'd1};

  // Byte j of beat b belongs to interleave (b + j) mod 3, so phase j mod 3 rotates with the beat
  function automatic int unsigned interleave_of(input int unsigned phase, input beat_idx_t idx);
    return (phase + int'(idx)) % Interleaves;
  endfunction

  // Round-robin flit arbitration
  logic      active_q;
  logic      busy_q;
  beat_idx_t pop_idx_q;
  dir_t      last_dir_q;
  logic      grant;
  dir_t      grant_dir;
  logic      read_valid;
  dir_t      read_dir;
  dir_t      read_dir_q;
  dir_t      next_dir;
  logic      continuing;
  beat_idx_t read_idx;

  // Prefer the direction not granted last when both are ready
  always_comb begin
    if (align_fec_ready[0] != align_fec_ready[1]) begin
      next_dir = align_fec_ready[1];
    end else begin
      next_dir = ~last_dir_q;
    end
  end

  // The choice is made one cycle ahead, so the 512-bit read select comes from flops rather than
  // from the ready inputs. An idle decoder therefore takes one cycle to turn to a newly ready
  // direction, and a ready direction waits at most five cycles.
  assign grant_dir  = read_dir_q;
  assign grant      = active_q && !busy_q && !flush && align_fec_ready[read_dir_q];
  assign read_valid = grant || (busy_q && !flush);
  assign read_dir   = read_dir_q;
  assign read_idx   = busy_q ? pop_idx_q : '0;
  assign continuing = grant || (busy_q && (pop_idx_q != LastBeat));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_dir_q <= 1'b0;
    end else if (flush) begin
      read_dir_q <= 1'b0;
    end else if (!continuing) begin
      read_dir_q <= next_dir;
    end
  end

  for (genvar dir = 0; dir < NumDir; dir++) begin : g_pop
    assign fec_align_pop[dir] = read_valid && (read_dir == dir_t'(dir));
  end

  // Copy the choice one-hot for each 32-bit slice of the read select. A single flop would drive
  // over a thousand pins through a buffer tree that sets the decoder's worst path. The keep
  // attribute stops synthesis from joining the equal copies again.
  (* keep *) logic [SelectCopies-1:0][NumDir-1:0] read_select_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_select_q <= {SelectCopies{NumDir'(1)}};
    end else if (flush) begin
      read_select_q <= {SelectCopies{NumDir'(1)}};
    end else if (!continuing) begin
      read_select_q <= {SelectCopies{NumDir'(1) << next_dir}};
    end
  end

  // Hold off grants until the first cycle out of reset
  // The pop is combinational from ready, so without this a source that stays
  // ready through reset would see pops while the decoder is held.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Count the four reads of the granted flit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      pop_idx_q  <= '0;
      last_dir_q <= 1'b1;
    end else if (flush) begin
      busy_q     <= 1'b0;
      pop_idx_q  <= '0;
      last_dir_q <= 1'b1;
    end else begin
      if (grant) begin
        busy_q     <= 1'b1;
        pop_idx_q  <= beat_idx_t'(1);
        last_dir_q <= grant_dir;
      end else if (busy_q) begin
        busy_q    <= (pop_idx_q != LastBeat);
        pop_idx_q <= pop_idx_q + beat_idx_t'(1);
      end
    end
  end

  // Flit timestamp, taken at the grant
  logic ts_clk;
  ts_t  ts_s0;

  blm_clock_gate u_ts_gate (
      .clk    (clk),
      .en     (grant),
      .test_en(1'b0),
      .gclk   (ts_clk)
  );

  always_ff @(posedge ts_clk) begin
    ts_s0 <= align_fec_ts[grant_dir];
  end

  // Beat line
  beat_data_t                  read_data;
  logic       [LineStages-1:0] line_valid_q;
  dir_t       [LineStages-1:0] line_dir_q;
  beat_idx_t  [LineStages-1:0] line_idx_q;
  beat_data_t [LineStages-1:0] line_data_q;
  beat_data_t                  last_data;
  beat_idx_t                   last_idx;
  logic                        tail_s0;
  logic                        head_last;

  // Select the read beat slice by slice
  always_comb begin
    read_data = '0;
    for (int unsigned copy = 0; copy < SelectCopies; copy++) begin
      for (int unsigned dir = 0; dir < NumDir; dir++) begin
        read_data[copy*CopyBits+:CopyBits] |= align_fec_data[dir][copy*CopyBits+:CopyBits] &
            {CopyBits{read_select_q[copy][dir]}};
      end
    end
  end

  // Shift control fields under reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
      line_dir_q   <= '0;
      line_idx_q   <= '0;
    end else if (flush) begin
      line_valid_q <= '0;
      line_dir_q   <= '0;
      line_idx_q   <= '0;
    end else begin
      line_valid_q <= {line_valid_q[LastStage-1:0], read_valid};
      line_dir_q   <= {line_dir_q[LastStage-1:0], read_dir};
      line_idx_q   <= {line_idx_q[LastStage-1:0], read_idx};
    end
  end

  // Invert the data at every stage, because the library's flops have only an inverted output and
  // synthesis keeps each register's polarity. Odd stages hold the complement and need no inverter.
  always_ff @(posedge clk) begin
    line_data_q[0] <= read_data;
    for (int unsigned stage = 1; stage < LineStages; stage++) begin
      line_data_q[stage] <= ~line_data_q[stage-1];
    end
  end

  assign last_data = line_data_q[LastStage] ^ {BeatW{LastStage % 2 == 1}};
  assign last_idx  = line_idx_q[LastStage];
  assign tail_s0   = line_valid_q[0] && (line_idx_q[0] == LastBeat);
  assign head_last = line_valid_q[LastStage] && (last_idx == '0);

  // Syndrome terms of the read beat, registered beside line stage 0
  symbol_set_t beat_parity;
  symbol_set_t beat_weighted;
  symbol_set_t beat_parity_s0;
  symbol_set_t beat_weighted_s0;

  blm_fec_syndrome u_syndrome (
      .data    (read_data),
      .parity  (beat_parity),
      .weighted(beat_weighted)
  );

  always_ff @(posedge clk) begin
    beat_parity_s0   <= beat_parity;
    beat_weighted_s0 <= beat_weighted;
  end

  // Fold the stage 0 beat into the sums of the beats before it. The register on the terms keeps
  // the fold out of the cycle of the read select and the syndrome tree, and the sums are still
  // complete when the last beat is in stage 0. The sums are kept by phase. Interleave i lies in
  // phase (i - b) mod 3 of beat b, so its sums move down one phase from one beat to the next, and
  // phase i holds interleave i at beat 3.
  symbol_set_t scaled_short;
  symbol_set_t scaled_long;
  symbol_set_t parity_sum;
  symbol_set_t weighted_sum;
  symbol_set_t parity_before;
  symbol_set_t weighted_before;

  assign parity_sum   = parity_before ^ beat_parity_s0;
  assign weighted_sum = weighted_before ^ beat_weighted_s0;

  // Scale the running S1 by the symbols the next beat adds to the interleave, one more in phase 0
  for (genvar phase = 0; phase < Interleaves; phase++) begin : g_scale
    blm_gf_const_mul #(
        .EXPONENT(PhaseShortBytes)
    ) u_short (
        .value  (weighted_sum[(phase+1)%Interleaves]),
        .product(scaled_short[phase])
    );

    if (phase == 0) begin : g_long
      blm_gf_const_mul #(
          .EXPONENT(1)
      ) u_long (
          .value  (scaled_short[phase]),
          .product(scaled_long[phase])
      );
    end else begin : g_short
      assign scaled_long[phase] = scaled_short[phase];
    end
  end

  // Restart the sums as beat 0 is read, else move them down one phase
  always_ff @(posedge clk) begin
    if (read_idx == '0) begin
      parity_before   <= '0;
      weighted_before <= '0;
    end else begin
      for (int unsigned phase = 0; phase < Interleaves; phase++) begin
        parity_before[phase]   <= parity_sum[(phase+1)%Interleaves];
        weighted_before[phase] <= scaled_long[phase];
      end
    end
  end

  // Error degree from the syndrome ratio. Each logarithm is 17 * high + low modulo 255. The high
  // parts are subtracted modulo 15 as the last beat is folded in, and the low parts are
  // subtracted and joined to that difference in the cycles that correct the flit's beats.
  typedef logic [Interleaves-1:0][3:0] log_high_set_t;

  log_high_set_t                   parity_log_high;
  symbol_set_t                     parity_log_low;
  log_high_set_t                   weighted_log_high;
  symbol_set_t                     weighted_log_low;
  log_high_set_t                   high_difference;
  logic          [Interleaves-1:0] candidate_next;
  logic          [Interleaves-1:0] failed_next;
  log_high_set_t                   high_difference_s1;
  symbol_set_t                     parity_log;
  symbol_set_t                     weighted_log;
  symbol_set_t                     degree_s1;
  symbol_set_t                     value_s1;
  logic          [Interleaves-1:0] candidate_s1;
  logic          [Interleaves-1:0] failed_s1;

  for (genvar interleave = 0; interleave < Interleaves; interleave++) begin : g_log
    blm_gf_log_rom u_parity_log (
        .value   (parity_sum[interleave]),
        .log_high(parity_log_high[interleave]),
        .log_low (parity_log_low[interleave])
    );

    blm_gf_log_rom u_weighted_log (
        .value   (weighted_sum[interleave]),
        .log_high(weighted_log_high[interleave]),
        .log_low (weighted_log_low[interleave])
    );
  end

  // Subtract the high parts and flag zero syndromes
  always_comb begin
    for (int unsigned interleave = 0; interleave < Interleaves; interleave++) begin
      logic [4:0] high_step;
      logic parity_zero;
      logic weighted_zero;
      high_step = {1'b0, weighted_log_high[interleave]} - {1'b0, parity_log_high[interleave]};
      high_difference[interleave] = high_step[4] ? high_step[3:0] + 4'd15 : high_step[3:0];
      parity_zero = (parity_sum[interleave] == '0);
      weighted_zero = (weighted_sum[interleave] == '0);
      candidate_next[interleave] = !parity_zero && !weighted_zero;
      failed_next[interleave] = parity_zero != weighted_zero;
    end
  end

  // Hold the flit's decode and timestamp while its beats pass the last stage. The timestamp is
  // kept as its complement, so that it loads the inverted output of the grant stage and drives
  // the checker from its own inverted output.
  logic tail_clk;
  ts_t  ts_n_s1;

  blm_clock_gate u_tail_gate (
      .clk    (clk),
      .en     (tail_s0),
      .test_en(1'b0),
      .gclk   (tail_clk)
  );

  always_ff @(posedge tail_clk) begin
    candidate_s1       <= candidate_next;
    failed_s1          <= failed_next;
    high_difference_s1 <= high_difference;
    parity_log         <= parity_log_low;
    weighted_log       <= weighted_log_low;
    value_s1           <= parity_sum;
    ts_n_s1            <= ~ts_s0;
  end

  // Subtract logs modulo 255 as 17 * h + w - p, which lies between -254 and 492. Below zero it
  // wraps by adding 255, which is one less modulo 256, and from 255 up by subtracting 255, which
  // is one more.
  always_comb begin
    for (int unsigned interleave = 0; interleave < Interleaves; interleave++) begin
      logic [  SymbolW:0] difference;
      logic [SymbolW+1:0] sum;
      difference = {1'b0, weighted_log[interleave]} - {1'b0, parity_log[interleave]};
      sum = {difference[SymbolW], difference} +
          {2'b00, high_difference_s1[interleave], high_difference_s1[interleave]};
      if (sum[SymbolW+1]) begin
        degree_s1[interleave] = sum[SymbolW-1:0] - 1'b1;
      end else if (sum >= 10'd255) begin
        degree_s1[interleave] = sum[SymbolW-1:0] + 1'b1;
      end else begin
        degree_s1[interleave] = sum[SymbolW-1:0];
      end
    end
  end

  // Correction of the beat in the last line stage
  logic        [Interleaves-1:0] fixed;
  logic        [Interleaves-1:0] applied;
  logic                          uncorrectable;
  symbol_set_t                   phase_value;
  logic        [  BeatBytes-1:0] hit;
  beat_data_t                    correction;
  fec_result_e                   result;
  logic        [            1:0] symbols;

  // Degree that puts an interleave's error on flit byte p. The byte is 255 - offset - 3 * degree
  // modulo 256, and 171 is the inverse of 3 modulo 256.
  function automatic symbol_t degree_at(input symbol_t offset, input int unsigned flit_byte);
    return symbol_t'((171 * (511 - int'(offset) - flit_byte)) % 256);
  endfunction

  // Take the degrees that fall inside each interleave
  always_comb begin
    for (int unsigned interleave = 0; interleave < Interleaves; interleave++) begin
      fixed[interleave] = candidate_s1[interleave] &&
          (degree_s1[interleave] < InterleaveLength[interleave]);
    end
  end

  assign uncorrectable = |(failed_s1 | (candidate_s1 & ~fixed));
  assign applied       = uncorrectable ? '0 : fixed;

  // Flip the one byte of each corrected interleave that falls in this beat
  always_comb begin
    for (int unsigned phase = 0; phase < Interleaves; phase++) begin
      phase_value[phase] = value_s1[interleave_of(phase, last_idx)];
    end
    for (int unsigned byte_index = 0; byte_index < BeatBytes; byte_index++) begin
      hit[byte_index] = 1'b0;
      for (int unsigned idx = 0; idx < BeatsPerFlit; idx++) begin
        for (int unsigned interleave = 0; interleave < Interleaves; interleave++) begin
          symbol_t target;
          target = degree_at(LastByteOffset[interleave], BeatBytes * idx + byte_index);
          // An applied degree lies inside its interleave, so other degrees need no compare
          if ((target < InterleaveLength[interleave]) && (last_idx == beat_idx_t'(idx)) &&
              applied[interleave] && (degree_s1[interleave] == target)) begin
            hit[byte_index] = 1'b1;
          end
        end
      end
      correction[8*byte_index+:8] = hit[byte_index] ? phase_value[byte_index%Interleaves] : '0;
    end
  end

  // Summarize the flit
  always_comb begin
    if (uncorrectable) begin
      result = FEC_UNCORRECTABLE;
    end else if (|fixed) begin
      result = FEC_CORRECTED;
    end else begin
      result = FEC_CLEAN;
    end
    symbols = 2'(applied[0]) + 2'(applied[1]) + 2'(applied[2]);
  end

  // Output registers
  logic       out_valid_q;
  dir_t       out_dir_q;
  beat_idx_t  out_idx_q;
  beat_data_t out_data_n_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_dir_q   <= 1'b0;
      out_idx_q   <= '0;
    end else if (flush) begin
      out_valid_q <= 1'b0;
      out_dir_q   <= 1'b0;
      out_idx_q   <= '0;
    end else begin
      out_valid_q <= line_valid_q[LastStage];
      out_dir_q   <= line_dir_q[LastStage];
      out_idx_q   <= last_idx;
    end
  end

  // Keep the output data as its complement, for the same reason as the line
  always_ff @(posedge clk) begin
    out_data_n_q <= ~(last_data ^ correction);
  end

  assign fec_crc_beat = '{
          valid: out_valid_q,
          dir: out_dir_q,
          idx: out_idx_q,
          data: ~out_data_n_q
      };

  // Flit summary, defined in the cycle of beat 0 only
  fec_result_e info_result_q;
  logic [1:0] info_symbols_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_result_q  <= FEC_CLEAN;
      info_symbols_q <= '0;
    end else if (head_last) begin
      info_result_q  <= result;
      info_symbols_q <= symbols;
    end
  end

  assign fec_crc_info = '{result: info_result_q, symbols: info_symbols_q, ts: ~ts_n_s1};

endmodule
