// Verify pass over a stored snapshot before a restore.
`include "abt_assert.svh"

module abt_snap_verify
  import abt_pkg::*;
  import abt_snap_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       start_i,
    input  logic                                                       abort_i,
    input  rate_e                                                      rate_i,
    input  role_e                                                      role_i,
    input  logic        [           3:0]                               echo_parts_i,
    output logic                                                       busy_o,
    output logic                                                       pass_o,        // one cycle
    output logic                                                       refuse_o,      // one cycle
    output logic                                                       ram_en_o,
    output logic        [ROW_ADDR_W-1:0]                               ram_addr_o,
    input  row_t                                                       ram_rdata_i,
    output logic        [          15:0]                               crc_seed_o,
    output row_t                                                       crc_row_o,
    input  logic        [          15:0]                               crc_i,
    output logic        [ NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_taps_o,
    output logic        [ NUM_PAIRS-1:0][   AGC_W-1:0]                 agc_gain_o,
    output logic        [ NUM_PAIRS-1:0][    DC_W-1:0]                 dc_offset_o,
    output logic        [ NUM_PAIRS-1:0][   MSE_W-1:0]                 mse_o,
    output logic signed [    FREQ_W-1:0]                               freq_o
);

  typedef enum logic [2:0] {
    VerIdle,
    VerHeader,
    VerPair,
    VerLane,
    VerDrain
  } ver_state_e;

  typedef enum logic [1:0] {
    RowHeader,
    RowPair,
    RowLane
  } row_kind_e;

  typedef struct packed {
    logic            valid;
    row_kind_e       kind;
    logic [1:0]      row;
    logic [ID_W-1:0] id;
  } read_meta_t;

  ver_state_e                                                state_q;
  rate_e                                                     rate_q;
  role_e                                                     role_q;
  logic        [          3:0]                               parts_q;
  logic        [   PAIR_W-1:0]                               pair_q;
  logic        [   PART_W-1:0]                               part_q;
  logic        [          1:0]                               row_q;
  read_meta_t                                                issue;
  read_meta_t                                                meta_q;
  logic        [  EPOCH_W-1:0]                               epoch_q;
  logic        [         15:0]                               crc_q;
  logic        [          3:0]                               crc_high_q;
  logic        [         15:0]                               stored_crc_q;
  logic                                                      crc_check_q;
  logic                                                      error_q;
  logic                                                      row_error;
  logic        [   SIDE_W-1:0]                               side;

  logic        [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_q;
  logic        [NUM_PAIRS-1:0][   AGC_W-1:0]                 agc_q;
  logic        [NUM_PAIRS-1:0][    DC_W-1:0]                 dc_q;
  logic        [NUM_PAIRS-1:0][   MSE_W-1:0]                 mse_q;
  logic signed [   FREQ_W-1:0]                               freq_q;

  // READ SEQUENCE

  // Header, then the four pair records, then every active canceller record in
  // lane order, one row per cycle.
  always_comb begin
    issue      = '0;
    ram_addr_o = '0;
    unique case (state_q)
      VerHeader: begin
        issue.valid = 1'b1;
        issue.kind  = RowHeader;
        ram_addr_o  = HEADER_ROW;
      end
      VerPair: begin
        issue.valid = 1'b1;
        issue.kind  = RowPair;
        issue.row   = row_q;
        issue.id    = PAIR_RECORD_BASE + ID_W'(pair_q);
        ram_addr_o  = {issue.id, row_q};
      end
      VerLane: begin
        issue.valid = 1'b1;
        issue.kind  = RowLane;
        issue.row   = row_q;
        issue.id    = lane_of(pair_q, part_q);
        ram_addr_o  = {issue.id, row_q};
      end
      default: begin
      end
    endcase
  end

  assign ram_en_o = issue.valid && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= VerIdle;
      rate_q  <= RATE_5G;
      role_q  <= ROLE_MASTER;
      parts_q <= '0;
      pair_q  <= '0;
      part_q  <= '0;
      row_q   <= '0;
      meta_q  <= '0;
    end else if (abort_i) begin
      state_q <= VerIdle;
      meta_q  <= '0;
    end else begin
      meta_q <= issue;
      unique case (state_q)
        VerIdle: begin
          if (start_i) begin
            state_q <= VerHeader;
            rate_q  <= rate_i;
            role_q  <= role_i;
            parts_q <= echo_parts_i;
          end
        end

        VerHeader: begin
          state_q <= VerPair;
          pair_q  <= '0;
          row_q   <= '0;
        end

        VerPair: begin
          row_q <= row_q + 1'b1;
          if (row_q == 2'd3) begin
            pair_q <= pair_q + 1'b1;
            if (pair_q == PAIR_W'(NUM_PAIRS - 1)) begin
              state_q <= VerLane;
              pair_q  <= '0;
              part_q  <= '0;
            end
          end
        end

        VerLane: begin
          row_q <= row_q + 1'b1;
          if (row_q == 2'd3) begin
            logic [PART_W:0] next;
            next = part_next(rate_q, parts_q, part_q);
            part_q <= next[PART_W-1:0];
            if (next[PART_W]) begin
              pair_q <= pair_q + 1'b1;
              if (pair_q == PAIR_W'(NUM_PAIRS - 1)) begin
                state_q <= VerDrain;
              end
            end
          end
        end

        VerDrain: begin
          if (!meta_q.valid && !crc_check_q) begin
            state_q <= VerIdle;
          end
        end

        default: begin
          state_q <= VerIdle;
        end
      endcase
    end
  end

  // ROW CHECKS

  assign side = ram_rdata_i[PAYLOAD_W+:SIDE_W];

  always_comb begin
    crc_seed_o = ((meta_q.kind == RowHeader) || (meta_q.row == 2'd0)) ? CRC_INIT : crc_q;
    crc_row_o  = record_crc_mask(ram_rdata_i, meta_q.row);
    row_error  = 1'b0;

    if (meta_q.kind == RowHeader) begin
      crc_row_o = ram_rdata_i;
      crc_row_o[HDR_CRC_LSB+:16] = '0;
      row_error = (ram_rdata_i[HDR_MARK_LSB+:16] != VALID_MARK) ||
          (ram_rdata_i[HDR_RATE_BIT] != rate_q) ||
          (ram_rdata_i[HDR_ROLE_BIT] != role_q) ||
          (ram_rdata_i[HDR_PARTS_LSB+:4] != parts_q) ||
          (ram_rdata_i[HDR_COUNT_LSB+:ID_W] != record_count(rate_q, parts_q));
    end else begin
      unique case (meta_q.row)
        2'd0: row_error = side[SIDE_W-1-:ID_W] != meta_q.id;
        2'd1: row_error = side[7:0] != epoch_q[15:8];
        2'd2: row_error = side[SIDE_W-1:4] != epoch_q[7:0];
        default: row_error = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q      <= '0;
      crc_q        <= '0;
      crc_high_q   <= '0;
      stored_crc_q <= '0;
      crc_check_q  <= 1'b0;
      error_q      <= 1'b0;
      pass_o       <= 1'b0;
      refuse_o     <= 1'b0;
    end else begin
      pass_o <= 1'b0;
      refuse_o <= 1'b0;
      crc_check_q <= 1'b0;
      if (start_i && (state_q == VerIdle)) begin
        error_q <= 1'b0;
      end else if (!abort_i) begin
        if (crc_check_q && (crc_q != stored_crc_q)) begin
          error_q <= 1'b1;
        end
      end

      // The stored CRC is compared in the cycle after the computed one is
      // registered, to keep the compare off the CRC tree.
      if (meta_q.valid && !abort_i) begin
        crc_q <= crc_i;
        if (row_error) begin
          error_q <= 1'b1;
        end
        if ((meta_q.kind == RowHeader) || (meta_q.row == 2'd3)) begin
          crc_check_q <= 1'b1;
          stored_crc_q <= (meta_q.kind == RowHeader) ? ram_rdata_i[HDR_CRC_LSB+:16] :
              {crc_high_q, side};
        end
        if (meta_q.kind == RowHeader) begin
          epoch_q <= ram_rdata_i[HDR_EPOCH_LSB+:EPOCH_W];
        end
        if (meta_q.row == 2'd2) begin
          crc_high_q <= side[3:0];
        end
      end

      if ((state_q == VerDrain) && !meta_q.valid && !crc_check_q && !abort_i) begin
        pass_o   <= !error_q;
        refuse_o <= error_q;
      end
    end
  end

  // LOAD VALUES

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ffe_q  <= '0;
      agc_q  <= '0;
      dc_q   <= '0;
      mse_q  <= '0;
      freq_q <= '0;
    end else if (meta_q.valid) begin
      if (meta_q.kind == RowHeader) begin
        freq_q <= ram_rdata_i[HDR_FREQ_LSB+:FREQ_W];
      end
      if (meta_q.kind == RowPair) begin
        logic [PAIR_W-1:0] pair;
        pair = PAIR_W'(meta_q.id - PAIR_RECORD_BASE);
        if (meta_q.row == 2'd3) begin
          agc_q[pair] <= ram_rdata_i[PR_AGC_LSB+:AGC_W];
          dc_q[pair]  <= ram_rdata_i[PR_DC_LSB+:DC_W];
          mse_q[pair] <= ram_rdata_i[PR_MSE_LSB+:MSE_W];
        end else begin
          for (int tap = 0; tap < FFE_PER_ROW; tap++) begin
            if (int'(meta_q.row) * FFE_PER_ROW + tap < FFE_TAPS) begin
              ffe_q[pair][int'(meta_q.row)*FFE_PER_ROW+tap] <=
                  ram_rdata_i[tap*FFE_COEF_W+:FFE_COEF_W];
            end
          end
        end
      end
    end
  end

  assign busy_o      = state_q != VerIdle;
  assign ffe_taps_o  = ffe_q;
  assign agc_gain_o  = agc_q;
  assign dc_offset_o = dc_q;
  assign mse_o       = mse_q;
  assign freq_o      = freq_q;

  // ASSERTIONS

  `ABT_ASSERT_KNOWN(state_known, state_q)
  `ABT_ASSERT_ONEHOT0(one_verdict, {pass_o, refuse_o})
  `ABT_ASSERT_IMPLY(reads_only_when_busy, ram_en_o, state_q != VerIdle)
  `ABT_ASSERT_IMPLY(verdict_known, meta_q.valid && !abort_i, !$isunknown(row_error))

endmodule
