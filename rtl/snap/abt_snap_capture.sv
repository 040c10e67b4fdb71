// Snapshot capture into the record RAM.
`include "abt_assert.svh"

module abt_snap_capture
  import abt_pkg::*;
  import abt_snap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [EPOCH_W-1:0] epoch_i,
    input logic block_last_i,
    input logic start_i,
    input logic quiet_i,  // with start_i, no forward job left on the constraint FFT path
    input logic abort_i,
    input rate_e rate_i,
    input role_e role_i,
    input logic [3:0] echo_parts_i,
    input xf_stream_t cap_i,
    input logic [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_taps_i,
    input logic signed [FREQ_W-1:0] freq_i,
    input logic [NUM_PAIRS-1:0][AGC_W-1:0] agc_gain_i,
    input logic [NUM_PAIRS-1:0][DC_W-1:0] dc_offset_i,
    input logic [NUM_PAIRS-1:0][MSE_W-1:0] mse_lt_i,
    output logic busy_o,
    output logic crc_owner_o,  // flop copy of busy_o
    output logic done_o,  // one cycle
    output logic swept_o,  // every capture sweep has passed
    output logic success_o,  // with done_o
    output logic [NUM_PAIRS-1:0][MSE_W-1:0] mse_ref_o,
    output snap_job_t job_o,
    output logic ram_we_o,
    output logic [ROW_ADDR_W-1:0] ram_addr_o,
    output row_t ram_wdata_o,
    output logic [15:0] crc_seed_o,
    output row_t crc_row_o,
    input logic [15:0] crc_i
);

  // Cycles between the boundary and the first read of the frozen FFE, AGC, DC
  // and frequency state, so that updates already in flight have landed.
  localparam int unsigned SettleCycles = 16;
  localparam int unsigned PointIdxW = SLOT_W;
  localparam int unsigned Buffers = 2;  // records collected at once, one per capture stream

  typedef enum logic [2:0] {
    CapIdle,
    CapClear,
    CapSettle,
    CapPairCrc,
    CapPairWrite,
    CapCancel,
    CapHeaderCrc,
    CapHeaderWrite
  } cap_state_e;

  localparam int unsigned SignW = XF_W - 1;
  localparam int unsigned ShiftW = $clog2(XF_W);
  localparam int signed StoredExpMin = -12;  // the restore takes 4 off and the FFT adds 5
  localparam int unsigned MagW = XF_W + 1;  // |re| + |im| of one point
  localparam int unsigned SumW = MagW + $clog2(TAPS_PER_PART / 2);
  // The restore FFT keeps two fraction bits, so its output is at most a 32nd of the magnitude
  // sum of its input words. A record whose shifted words sum to less than 2^19 is therefore
  // restored a bit clear of saturation.
  localparam int unsigned SumLimitW = 19;

  typedef logic [RECORD_ROWS-1:0][TAPS_PER_ROW*XF_W-1:0] record_t;
  typedef logic [RECORD_ROWS-1:0][SignW-1:0] row_changes_t;
  typedef logic [RECORD_ROWS-1:0][ShiftW-1:0] row_shift_t;

  cap_state_e state_q;
  rate_e rate_q;
  role_e role_q;
  logic [3:0] parts_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic [FREQ_W-1:0] freq_q;
  logic [4:0] settle_q;
  logic [PAIR_W-1:0] pair_q;
  logic [2:0] step_q;
  logic [1:0] fetch_row;
  logic [1:0] stage_row;
  logic [PAYLOAD_W-1:0] pair_payload;
  logic [PAYLOAD_W-1:0] pair_payload_q;
  logic [15:0] crc_q;
  logic [NUM_LANES-1:0] active_mask;
  logic [NUM_LANES-1:0] received_q;
  logic [NUM_PAIRS-1:0][MSE_W-1:0] mse_ref_q;

  // JOB ISSUE
  logic jobs_left;
  logic quiet_q;
  logic tail_done;
  snap_job_t job;

  // RECORD ASSEMBLY
  logic point_valid_q;
  logic [PointIdxW-1:0] point_idx_q;
  logic [ID_W-1:0] point_lane_q;
  logic [2*XF_W-1:0] point_words_q;
  logic [XF_EXP_W-1:0] point_exp_q;
  record_t [Buffers-1:0] record_q;
  logic [Buffers-1:0][ID_W-1:0] record_lane_q;
  logic [Buffers-1:0][XF_EXP_W-1:0] record_exp_q;
  row_changes_t [Buffers-1:0] record_changes_q;  // sign changes of each row
  logic [Buffers-1:0][SumW-1:0] record_sum_q;  // magnitude sum of the words
  logic [1:0] point_row;
  logic [SignW-1:0] point_row_changes;
  logic [SumW-1:0] point_sum;
  logic [Buffers-1:0] filling_q;
  logic [Buffers-1:0] point_hit;
  logic point_buffer;
  logic point_last;
  logic setup_q;  // record shifts being chosen
  logic [SignW-1:0] setup_changes;
  logic [ShiftW-1:0] setup_shift;
  row_shift_t setup_row_shift;
  row_shifts_t setup_row_extra;
  logic drain_buffer_q;
  logic [PAYLOAD_W-1:0] assembly_row;
  logic [2:0] drain_q;  // row 0..3 plus one being written
  logic [ID_W-1:0] drain_lane_q;
  logic [XF_EXP_W-1:0] drain_exp_q;
  row_shift_t drain_shift_q;  // left shift of each row
  logic [2*XF_W-1:0] row2_head_q;  // first point of row 2
  logic [4:0] drain_extra_q;  // shifts of rows 3, 2 and 1 over the record's
  logic [PAYLOAD_W-1:0] hold2_q;
  logic [PAYLOAD_W-1:0] hold3_q;
  logic [1:0] flush_q;  // rows 2 and 3 still to write
  logic row_done;
  logic [1:0] row_index;

  row_t pair_row;
  row_t header_row;
  row_t cancel_row;
  trailer_t pair_trailer;
  trailer_t cancel_trailer;
  logic all_received;
  logic unused_marks;

  // RESULT MATCH
  logic [ID_W-1:0] result_lane;
  logic result_match;

  // ACTIVE SET

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_active
    assign active_mask[lane] = part_active(rate_q, parts_q, PART_W'(lane % NUM_PARTS));
  end

  assign all_received = (received_q & active_mask) == active_mask;

  // PAIR RECORDS AND HEADER

  // Each pass over a pair record fetches row k into a register in step k and
  // uses it in step k+1, which keeps the live inputs off the CRC path.
  assign fetch_row = step_q[1:0];
  assign stage_row = 2'(step_q - 1'b1);

  always_comb begin
    pair_payload = '0;
    unique case (fetch_row)
      2'd0, 2'd1, 2'd2: begin
        for (int tap = 0; tap < FFE_PER_ROW; tap++) begin
          if (int'(fetch_row) * FFE_PER_ROW + tap < FFE_TAPS) begin
            pair_payload[tap*FFE_COEF_W+:FFE_COEF_W] =
                ffe_taps_i[pair_q][int'(fetch_row)*FFE_PER_ROW+tap];
          end
        end
      end
      default: begin
        pair_payload[PR_AGC_LSB+:AGC_W] = agc_gain_i[pair_q];
        pair_payload[PR_DC_LSB+:DC_W]   = dc_offset_i[pair_q];
        pair_payload[PR_MSE_LSB+:MSE_W] = mse_ref_q[pair_q];
      end
    endcase

    pair_trailer       = '0;
    pair_trailer.id    = PAIR_RECORD_BASE + ID_W'(pair_q);
    pair_trailer.epoch = epoch_q;
    pair_trailer.crc   = (state_q == CapPairWrite) ? crc_q : 16'h0000;
    pair_row           = {trailer_slice(pair_trailer, stage_row), pair_payload_q};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_payload_q <= '0;
    end else if (((state_q == CapPairCrc) || (state_q == CapPairWrite)) && !step_q[2]) begin
      pair_payload_q <= pair_payload;
    end
  end

  always_comb begin
    header_row                         = '0;
    header_row[HDR_EPOCH_LSB+:EPOCH_W] = epoch_q;
    header_row[HDR_FREQ_LSB+:FREQ_W]   = freq_q;
    header_row[HDR_COUNT_LSB+:ID_W]    = record_count(rate_q, parts_q);
    header_row[HDR_PARTS_LSB+:4]       = parts_q;
    header_row[HDR_ROLE_BIT]           = role_q;
    header_row[HDR_RATE_BIT]           = rate_q;
    header_row[HDR_MARK_LSB+:16]       = VALID_MARK;
    if (state_q == CapHeaderWrite) begin
      header_row[HDR_CRC_LSB+:16] = crc_q;
    end
  end

  // CANCELLER RECORDS

  function automatic logic [SignW-1:0] sign_changes(logic [XF_W-1:0] value);
    return value[XF_W-2:0] ^ value[XF_W-1:1];
  endfunction

  // Left shift that brings the widest word of a record to the top of the transform word
  function automatic logic [ShiftW-1:0] shift_of(logic [SignW-1:0] changes);
    shift_of = ShiftW'(XF_W - 1);
    for (int bit_index = 0; bit_index < SignW; bit_index++) begin
      if (changes[bit_index]) begin
        shift_of = ShiftW'(XF_W - 2 - bit_index);
      end
    end
  endfunction

  // Largest left shift, up to XF_W - 1, that keeps a magnitude sum under 2^SumLimitW
  function automatic logic [ShiftW-1:0] sum_shift(logic [SumW-1:0] sum);
    sum_shift = ShiftW'(XF_W - 1);
    for (int bit_index = 0; bit_index < SumW; bit_index++) begin
      if (sum[bit_index]) begin
        if (bit_index >= int'(SumLimitW) - 1) begin
          sum_shift = '0;
        end else if (int'(SumLimitW) - 1 - bit_index < int'(XF_W) - 1) begin
          sum_shift = ShiftW'(int'(SumLimitW) - 1 - bit_index);
        end else begin
          sum_shift = ShiftW'(XF_W - 1);
        end
      end
    end
  endfunction

  // Tap conversion: normalized transform word to 12 bits, rounded and saturated
  function automatic logic [SNAP_TAP_W-1:0] to_tap(logic signed [XF_W-1:0] value,
                                                   logic [ShiftW-1:0] shift);
    logic signed [XF_W-1:0] normalized;
    logic signed [  XF_W:0] rounded;
    normalized = value <<< shift;
    rounded = ($signed({normalized[XF_W-1], normalized}) + 17'sd8) >>> 4;
    if (rounded > 17'sd2047) begin
      return 12'h7FF;
    end else if (rounded < -17'sd2048) begin
      return 12'h800;
    end
    return rounded[SNAP_TAP_W-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_valid_q <= 1'b0;
      point_idx_q   <= '0;
      point_lane_q  <= '0;
      point_words_q <= '0;
      point_exp_q   <= '0;
    end else begin
      point_valid_q <= (state_q == CapCancel) && !abort_i && result_match &&
          (cap_i.idx < PointIdxW'(TAPS_PER_PART / 2));
      point_idx_q <= cap_i.idx;
      point_lane_q <= result_lane;
      point_words_q <= {cap_i.data.im, cap_i.data.re};
      point_exp_q <= XF_EXP_W'(cap_i.exp + XF_EXP_W'(4));
    end
  end

  // Each capture IFFT delivers its points in bit-reversed order, so every row fills until the
  // last point. A record is collected whole and its rows are then written in order. The second
  // stream runs 7 cycles behind the first, so each record has its own buffer while the two
  // fill, and the first has been written when the second is complete. Point 0 leaves first
  // and claims the buffer that is not filling, later points follow their lane. The next record
  // of a stream starts two cycles after point 31 and overwrites each row only after the drain
  // has read it.
  always_comb begin
    for (int buffer = 0; buffer < Buffers; buffer++) begin
      point_hit[buffer] = filling_q[buffer] && (record_lane_q[buffer] == point_lane_q);
    end
    point_buffer = (point_idx_q == '0) ? filling_q[0] : point_hit[1];
  end

  assign point_last = point_valid_q && (point_idx_q == PointIdxW'(TAPS_PER_PART / 2 - 1));
  assign row_index = 2'(drain_q - 3'd1);
  assign row_done = drain_q != '0;

  // Record normalization
  // Smooth partitions of a trained link have time-domain peaks 5 to 7 bits below the spectral
  // peak that scales the capture stream, so every record is shifted to its own widest word
  // before the 12-bit rounding. The shift is limited so the restore exponent stays in range
  // and the restore FFT output stays clear of saturation. Rows narrower than the record are
  // shifted further, within the row shift limits, because the taps of a decaying response lose
  // most of their precision to the one exponent of the record.
  assign point_row = point_idx_q[4:3];
  assign point_row_changes = sign_changes(
      point_words_q[XF_W-1:0]
  ) | sign_changes(
      point_words_q[2*XF_W-1:XF_W]
  );

  // The magnitudes are added as one's complements with the two signs as carries, so the adder
  // stays off the path from the transform unit.
  always_comb begin
    logic [1:0] negative;
    logic [SignW-1:0] ones_re;
    logic [SignW-1:0] ones_im;
    negative = {point_words_q[2*XF_W-1], point_words_q[XF_W-1]};
    ones_re = point_words_q[SignW-1:0] ^ {SignW{negative[0]}};
    ones_im = point_words_q[XF_W+:SignW] ^ {SignW{negative[1]}};
    point_sum = ((point_idx_q == '0) ? '0 : record_sum_q[point_buffer]) + SumW'(ones_re) +
        SumW'(ones_im) + SumW'(negative[0]) + SumW'(negative[1]);
  end

  // The shifts are chosen in the cycle after point 31 from the finished sum, which keeps the
  // sum's adder off this path.
  always_comb begin
    logic signed [XF_EXP_W:0] headroom;
    setup_changes = '0;
    for (int row = 0; row < RECORD_ROWS; row++) begin
      setup_changes |= record_changes_q[drain_buffer_q][row];
    end
    headroom = (XF_EXP_W + 1)'($signed(record_exp_q[drain_buffer_q])) -
        (XF_EXP_W + 1)'(StoredExpMin);
    setup_shift = shift_of(setup_changes);
    if (sum_shift(record_sum_q[drain_buffer_q]) < setup_shift) begin
      setup_shift = sum_shift(record_sum_q[drain_buffer_q]);
    end
    if (headroom < 0) begin
      setup_shift = '0;
    end else if (headroom < $signed((XF_EXP_W + 1)'(setup_shift))) begin
      setup_shift = ShiftW'(headroom);
    end

    for (int row = 0; row < RECORD_ROWS; row++) begin
      logic [ShiftW-1:0] spare;
      spare = shift_of(record_changes_q[drain_buffer_q][row]) - setup_shift;
      setup_row_extra[row] = (spare > ShiftW'(ROW_SHIFT_MAX[row])) ? ROW_SHIFT_MAX[row] :
          ROW_SHIFT_W'(spare);
      setup_row_shift[row] = setup_shift + ShiftW'(setup_row_extra[row]);
    end
  end

  // Point 16 of the next record of the same stream may overwrite the head of row 2 before the
  // drain, one cycle later for the shift choice, reads it. The head is kept aside in the setup
  // cycle.
  always_comb begin
    logic [TAPS_PER_ROW*XF_W-1:0] words;
    words = record_q[drain_buffer_q][row_index];
    if (row_index == 2'd2) begin
      words[2*XF_W-1:0] = row2_head_q;
    end
    for (int tap = 0; tap < TAPS_PER_ROW; tap++) begin
      assembly_row[tap*SNAP_TAP_W+:SNAP_TAP_W] =
          to_tap(words[tap*XF_W+:XF_W], drain_shift_q[row_index]);
    end
  end

  always_comb begin
    logic [1:0] write_row;
    cancel_trailer        = '0;
    cancel_trailer.id     = drain_lane_q;
    cancel_trailer.exp    = drain_exp_q;
    cancel_trailer.shift1 = drain_extra_q[1:0];
    cancel_trailer.shift2 = drain_extra_q[3:2];
    cancel_trailer.shift3 = drain_extra_q[4];
    cancel_trailer.epoch  = epoch_q;
    cancel_trailer.crc    = crc_q;
    write_row             = (flush_q != '0) ? ((flush_q == 2'd2) ? 2'd2 : 2'd3) : row_index;
    unique case (write_row)
      2'd2:    cancel_row = {trailer_slice(cancel_trailer, 2'd2), hold2_q};
      2'd3:    cancel_row = {trailer_slice(cancel_trailer, 2'd3), hold3_q};
      default: cancel_row = {trailer_slice(cancel_trailer, write_row), assembly_row};
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q         <= '0;
      record_lane_q    <= '0;
      record_exp_q     <= '0;
      record_changes_q <= '0;
      record_sum_q     <= '0;
      filling_q        <= '0;
      hold2_q          <= '0;
      hold3_q          <= '0;
      drain_q          <= '0;
      setup_q          <= 1'b0;
      drain_buffer_q   <= 1'b0;
      drain_lane_q     <= '0;
      drain_exp_q      <= '0;
      drain_shift_q    <= '0;
      drain_extra_q    <= '0;
      row2_head_q      <= '0;
    end else begin
      if (point_valid_q) begin
        record_q[point_buffer][point_row][int'(point_idx_q[2:0])*2*XF_W+:2*XF_W] <= point_words_q;
        record_sum_q[point_buffer] <= point_sum;
        if (point_idx_q == '0) begin
          record_lane_q[point_buffer]               <= point_lane_q;
          record_exp_q[point_buffer]                <= point_exp_q;
          record_changes_q[point_buffer]            <= '0;
          record_changes_q[point_buffer][point_row] <= point_row_changes;
          filling_q[point_buffer]                   <= 1'b1;
        end else begin
          record_changes_q[point_buffer][point_row] <=
              record_changes_q[point_buffer][point_row] | point_row_changes;
        end
        if (point_last) begin
          filling_q[point_buffer] <= 1'b0;
        end
      end

      if (abort_i || (state_q != CapCancel)) begin
        drain_q   <= '0;
        setup_q   <= 1'b0;
        filling_q <= '0;
      end else if (drain_q != '0) begin
        drain_q <= (drain_q == 3'(RECORD_ROWS)) ? '0 : drain_q + 3'd1;
      end else if (setup_q) begin
        setup_q       <= 1'b0;
        row2_head_q   <= record_q[drain_buffer_q][2][2*XF_W-1:0];
        drain_q       <= 3'd1;
        drain_exp_q   <= record_exp_q[drain_buffer_q] - XF_EXP_W'(setup_shift);
        drain_shift_q <= setup_row_shift;
        drain_extra_q <= {setup_row_extra[3][0], setup_row_extra[2], setup_row_extra[1]};
      end else if (point_last) begin
        setup_q        <= 1'b1;
        drain_buffer_q <= point_buffer;
        drain_lane_q   <= record_lane_q[point_buffer];
      end

      if (row_done && (row_index == 2'd2)) begin
        hold2_q <= assembly_row;
      end
      if (row_done && (row_index == 2'd3)) begin
        hold3_q <= assembly_row;
      end
    end
  end

  // CRC AND RAM

  always_comb begin
    crc_seed_o = crc_q;
    crc_row_o  = '0;
    unique case (state_q)
      CapPairCrc: begin
        crc_seed_o = (stage_row == 2'd0) ? CRC_INIT : crc_q;
        crc_row_o  = record_crc_mask(pair_row, stage_row);
      end
      CapHeaderCrc: begin
        crc_seed_o = CRC_INIT;
        crc_row_o  = header_row;
      end
      default: begin
        crc_seed_o = (row_index == 2'd0) ? CRC_INIT : crc_q;
        crc_row_o =
            record_crc_mask({trailer_slice(cancel_trailer, row_index), assembly_row}, row_index);
      end
    endcase
  end

  always_comb begin
    ram_we_o    = 1'b0;
    ram_addr_o  = '0;
    ram_wdata_o = '0;
    unique case (state_q)
      CapClear: begin
        ram_we_o   = 1'b1;
        ram_addr_o = HEADER_ROW;
      end
      CapPairWrite: begin
        ram_we_o    = step_q != '0;
        ram_addr_o  = ROW_ADDR_W'(RECORD_ROWS * (NUM_LANES + int'(pair_q)) + int'(stage_row));
        ram_wdata_o = pair_row;
      end
      CapHeaderWrite: begin
        ram_we_o    = 1'b1;
        ram_addr_o  = HEADER_ROW;
        ram_wdata_o = header_row;
      end
      CapCancel: begin
        ram_wdata_o = cancel_row;
        if (flush_q != '0) begin
          ram_we_o   = 1'b1;
          ram_addr_o = {drain_lane_q, (flush_q == 2'd2) ? 2'd2 : 2'd3};
        end else if (row_done && (row_index <= 2'd1)) begin
          ram_we_o   = 1'b1;
          ram_addr_o = {drain_lane_q, row_index};
        end
      end
      default: begin
      end
    endcase
  end

  // SEQUENCE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= CapIdle;
      rate_q     <= RATE_5G;
      role_q     <= ROLE_MASTER;
      parts_q    <= '0;
      quiet_q    <= 1'b0;
      epoch_q    <= '0;
      freq_q     <= '0;
      settle_q   <= '0;
      pair_q     <= '0;
      step_q     <= '0;
      crc_q      <= '0;
      received_q <= '0;
      mse_ref_q  <= '0;
      flush_q    <= '0;
      done_o     <= 1'b0;
      success_o  <= 1'b0;
    end else begin
      done_o    <= 1'b0;
      success_o <= 1'b0;

      if (abort_i) begin
        state_q <= CapIdle;
        flush_q <= '0;
      end else begin
        unique case (state_q)
          CapIdle: begin
            if (start_i) begin
              state_q    <= CapClear;
              rate_q     <= rate_i;
              role_q     <= role_i;
              parts_q    <= echo_parts_i;
              quiet_q    <= quiet_i;
              epoch_q    <= epoch_i;
              mse_ref_q  <= mse_lt_i;
              received_q <= '0;
              settle_q   <= 5'(SettleCycles - 1);
            end
          end

          CapClear: begin
            state_q <= CapSettle;
          end

          CapSettle: begin
            settle_q <= settle_q - 1'b1;
            if (settle_q == '0) begin
              freq_q  <= freq_i;
              state_q <= CapPairCrc;
              pair_q  <= '0;
              step_q  <= '0;
            end
          end

          CapPairCrc: begin
            step_q <= step_q + 1'b1;
            if (step_q != '0) begin
              crc_q <= crc_i;
            end
            if (step_q == 3'd4) begin
              step_q  <= '0;
              state_q <= CapPairWrite;
            end
          end

          CapPairWrite: begin
            step_q <= step_q + 1'b1;
            if (step_q == 3'd4) begin
              step_q  <= '0;
              pair_q  <= pair_q + 1'b1;
              state_q <= (pair_q == PAIR_W'(NUM_PAIRS - 1)) ? CapCancel : CapPairCrc;
            end
          end

          CapCancel: begin
            if (row_done) begin
              crc_q <= crc_i;
            end
            if (row_done && (row_index == 2'd3)) begin
              flush_q <= 2'd2;
            end else if (flush_q == 2'd2) begin
              flush_q <= 2'd3;
            end else if (flush_q == 2'd3) begin
              flush_q                  <= '0;
              received_q[drain_lane_q] <= 1'b1;
            end

            if ((flush_q == '0) && (drain_q == '0) && !setup_q && !point_valid_q &&
                all_received) begin
              state_q <= CapHeaderCrc;
            end else if (!jobs_left && tail_done && (flush_q == '0) && (drain_q == '0) &&
                         !setup_q) begin
              state_q <= CapIdle;
              done_o  <= 1'b1;
            end
          end

          CapHeaderCrc: begin
            crc_q   <= crc_i;
            state_q <= CapHeaderWrite;
          end

          CapHeaderWrite: begin
            state_q   <= CapIdle;
            done_o    <= 1'b1;
            success_o <= 1'b1;
          end

          default: begin
            state_q <= CapIdle;
          end
        endcase
      end
    end
  end

  // The CRC select is a flop of its own to keep the state decode off the verify
  // CRC path. It falls one cycle after the state returns to idle, unless a new
  // capture starts in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_owner_o <= 1'b0;
    end else if (abort_i) begin
      crc_owner_o <= 1'b0;
    end else if (start_i && (state_q == CapIdle)) begin
      crc_owner_o <= 1'b1;
    end else if (done_o) begin
      crc_owner_o <= 1'b0;
    end
  end

  // CAPTURE JOBS AND RESULT MATCH
  abt_snap_jobs u_jobs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .epoch_i       (epoch_i),
      .block_last_i  (block_last_i),
      .abort_i       (abort_i),
      .idle_i        (state_q == CapIdle),
      .clear_i       (state_q == CapClear),
      .cancel_i      (state_q == CapCancel),
      .rate_i        (rate_q),
      .parts_i       (parts_q),
      .quiet_i       (quiet_q),
      .cap_valid_i   (cap_i.valid),
      .cap_tag_i     (cap_i.tag),
      .result_match_o(result_match),
      .result_lane_o (result_lane),
      .jobs_left_o   (jobs_left),
      .tail_done_o   (tail_done),
      .job_o         (job)
  );

  // Points are placed by idx, so the stream marks are not needed
  assign unused_marks = cap_i.first ^ cap_i.last;

  assign busy_o       = state_q != CapIdle;
  assign swept_o      = busy_o && !jobs_left && !job.capture;
  assign mse_ref_o    = mse_ref_q;
  assign job_o        = job;

  // ASSERTIONS

  `ABT_ASSERT_KNOWN(state_known, state_q)
  `ABT_ASSERT_IMPLY(one_record_at_a_time, row_done && (row_index == 2'd0), flush_q == '0)
  `ABT_ASSERT_IMPLY(record_rows_in_order, point_valid_q && (point_idx_q != '0), |point_hit)
  `ABT_ASSERT_IMPLY(record_buffer_free, point_valid_q && (point_idx_q == '0), !(&filling_q))
  `ABT_ASSERT_IMPLY(record_drain_free, point_last && (state_q == CapCancel),
                    !setup_q && (drain_q == '0) && ((flush_q == '0) || (flush_q == 2'd3)))
  `ABT_ASSERT_IMPLY(setup_before_drain, setup_q, (drain_q == '0) && !point_last)
  `ABT_ASSERT_IMPLY(exponent_in_range,
                    (state_q == CapCancel) && cap_i.valid && (cap_i.tag.kind == XF_CAP_IFFT),
                    $signed(cap_i.exp) <= $signed(XF_EXP_W'(11)))
  `ABT_ASSERT_IMPLY(capture_only_active, point_valid_q, active_mask[point_lane_q])
  `ABT_ASSERT_IMPLY(records_after_pair_records, result_match,
                    !(state_q inside {CapClear, CapSettle, CapPairCrc, CapPairWrite}))
  `ABT_ASSERT_IMPLY(no_write_in_idle, state_q == CapIdle, !ram_we_o)
  `ABT_COVER(
      cover_stale_result,
      (state_q == CapCancel) && cap_i.valid && (cap_i.tag.kind == XF_CAP_IFFT) && !result_match)

endmodule
