// Capture properties of the snapshot store, seen at its ports and its RAM write port.
`include "abt_assert.svh"

module abt_snap_cap_props
  import abt_pkg::*;
  import abt_snap_pkg::*;
(
    input logic                                                       clk_i,
    input logic                                                       rst_ni,
    // Only the epoch and the mode fields are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input timebase_t                                                  timebase_i,
    input ctl_t                                                       ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                       capture_i,
    input logic                                                       abort_i,
    input logic                                                       busy_o,
    input logic                                                       valid_o,
    input logic                                                       done_o,
    // RAM write port and the window's own writes
    input logic                                                       ram_en_i,
    input logic                                                       ram_we_i,
    input logic       [ ROW_ADDR_W-1:0]                               ram_addr_i,
    input row_t                                                       ram_wdata_i,
    input logic                                                       window_write_i,
    // capture stream, jobs and the state of the engines, used only by the proofs
    /* verilator lint_off UNUSEDSIGNAL */
    input xf_stream_t                                                 cap_i,
    input snap_job_t                                                  job_o,
    input logic                                                       others_idle_i,
    input logic       [            2:0]                               cap_state_i,
    input logic       [     PAIR_W-1:0]                               cap_pair_i,
    input logic       [            2:0]                               cap_step_i,
    input logic       [    EPOCH_W-1:0]                               cap_epoch_i,
    input rate_e                                                      cap_rate_i,
    input role_e                                                      cap_role_i,
    input logic       [            3:0]                               cap_parts_i,
    input logic       [  NUM_LANES-1:0]                               cap_received_i,
    input logic       [            2:0]                               cap_drain_i,
    input logic                                                       cap_setup_i,
    input logic       [            1:0]                               cap_flush_i,
    input logic       [       ID_W-1:0]                               cap_drain_lane_i,
    input logic                                                       cap_point_valid_i,
    input logic       [     SLOT_W-1:0]                               cap_point_idx_i,
    input logic       [       ID_W-1:0]                               cap_point_lane_i,
    input logic       [            1:0]                               cap_filling_i,
    input logic       [            1:0][    ID_W-1:0]                 cap_record_lane_i,
    input logic                                                       cap_drain_buffer_i,
    input logic       [            4:0]                               cap_settle_i,
    input logic       [     PAIR_W-1:0]                               cap_job_pair_i,
    input logic       [     PART_W-1:0]                               cap_job_part_i,
    input logic                                                       cap_jobs_left_i,
    input logic       [       ID_W-1:0]                               cap_issued_last_i,
    input logic       [TAG_EPOCH_W-1:0]                               cap_blocks_i,
    input logic                                                       cap_success_i,
    input logic                                                       cap_crc_owner_i,
    input logic       [           15:0]                               cap_crc_i,
    input logic       [  PAYLOAD_W-1:0]                               cap_payload_i,
    input logic       [  PAYLOAD_W-1:0]                               cap_hold2_i,
    input logic       [  PAYLOAD_W-1:0]                               cap_hold3_i,
    input logic       [   XF_EXP_W-1:0]                               cap_drain_exp_i,
    input logic       [            4:0]                               cap_drain_extra_i,
    input logic       [  NUM_PAIRS-1:0][   MSE_W-1:0]                 cap_mse_ref_i,
    input logic       [  NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_taps_i,
    input logic       [  NUM_PAIRS-1:0][   AGC_W-1:0]                 agc_gain_i,
    input logic       [  NUM_PAIRS-1:0][    DC_W-1:0]                 dc_offset_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NUM_RECORDS = NUM_LANES + NUM_PAIRS;
  localparam logic [ROW_ADDR_W-1:0] HEADER_ADDR = ROW_ADDR_W'(RECORD_ROWS * NUM_RECORDS);

  // ACTIVE SET
  function automatic logic [3:0] echo_count(input rate_e rate, input logic [3:0] parts);
    return (rate == RATE_5G) ? parts : (parts >> 1) + 4'(parts[0]);
  endfunction

  function automatic logic [NUM_RECORDS-1:0] required(input rate_e rate, input logic [3:0] parts);
    logic [NUM_RECORDS-1:0] set;
    set = '0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      set[NUM_LANES+pair] = 1'b1;
      for (int part = 0; part < NUM_PARTS; part++) begin
        if (part < NUM_ECHO_PARTS) begin
          set[pair*NUM_PARTS+part] = part < int'(echo_count(rate, parts));
        end else begin
          set[pair*NUM_PARTS+part] = (rate == RATE_5G) || (part % 2 == 0);
        end
      end
    end
    return set;
  endfunction

  function automatic logic [5:0] count_of(input rate_e rate, input logic [3:0] parts);
    return 6'(4 * (int'(echo_count(rate, parts)) + ((rate == RATE_5G) ? 6 : 3)) + NUM_PAIRS);
  endfunction

  // CAPTURE AS SEEN AT THE PORTS
  // A capture starts on a request that meets no abort and no running engine, and ends
  // with done_o or an abort. The checker keeps the boundary's epoch and modes and
  // follows every row the capture writes.
  logic                    start;
  logic                    capture_write;
  logic                    capturing_q;
  logic                    cleared_q;  // the header was rewritten without the mark
  logic                    marked_q;  // the header was written with the mark
  logic  [    EPOCH_W-1:0] epoch_q;
  rate_e                   rate_q;
  role_e                   role_q;
  logic  [            3:0] parts_q;
  logic  [NUM_RECORDS-1:0] written_q;  // every row of the record written in this capture
  logic                    in_record_q;
  logic  [       ID_W-1:0] record_q;
  logic  [            1:0] next_row_q;
  logic                    valid_q;
  logic                    done_q;
  logic                    window_q;

  assign start         = capture_i && !abort_i && !busy_o;
  assign capture_write = ram_en_i && ram_we_i && !window_write_i;

  // FIELDS OF THE ROW WRITTEN
  logic [     SIDE_W-1:0] side;
  logic [       ID_W-1:0] write_id;
  logic [            1:0] write_row;
  logic                   is_header;
  logic                   has_mark;
  logic [NUM_RECORDS-1:0] needed;

  assign side      = ram_wdata_i[ROW_W-1-:SIDE_W];
  assign write_id  = ram_addr_i[ROW_ADDR_W-1:2];
  assign write_row = ram_addr_i[1:0];
  assign is_header = ram_addr_i == HEADER_ADDR;
  assign has_mark  = ram_wdata_i[HDR_MARK_LSB+:16] == VALID_MARK;
  assign needed    = required(rate_q, parts_q);

  // Record rows: in order, of the set, with the id and the boundary's epoch. Pair records
  // carry no exponent and no row shifts.
  logic row_ok;

  always_comb begin
    row_ok = (write_id < ID_W'(NUM_RECORDS)) && needed[write_id] && cleared_q && !marked_q;
    if (write_row == 2'd0) begin
      row_ok &= !in_record_q && (side[SIDE_W-1-:ID_W] == write_id) &&
                ((write_id < ID_W'(NUM_LANES)) || (side[5:0] == '0));
    end else begin
      row_ok &= in_record_q && (write_id == record_q) && (write_row == next_row_q);
    end
    if (write_row == 2'd1) begin
      row_ok &= ((write_id < ID_W'(NUM_LANES)) || (side[11:8] == '0)) &&
                (side[7:0] == epoch_q[15:8]);
    end
    if (write_row == 2'd2) begin
      row_ok &= side[11:4] == epoch_q[7:0];
    end
  end

  // Header: cleared first, and the mark only over a whole set of this boundary
  logic header_ok;
  logic mark_fields_ok;

  assign mark_fields_ok = (ram_wdata_i[HDR_EPOCH_LSB+:EPOCH_W] == epoch_q) &&
                          (ram_wdata_i[HDR_RATE_BIT] == rate_q) &&
                          (ram_wdata_i[HDR_ROLE_BIT] == role_q) &&
                          (ram_wdata_i[HDR_PARTS_LSB+:4] == parts_q) &&
                          (ram_wdata_i[HDR_COUNT_LSB+:ID_W] == count_of(
      rate_q, parts_q
  ));

  assign header_ok = has_mark ? (cleared_q && !marked_q && !in_record_q &&
                                 ((written_q & needed) == needed) && mark_fields_ok)
                              : (!cleared_q && (ram_wdata_i[HDR_MARK_LSB+:16] == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capturing_q <= 1'b0;
      cleared_q   <= 1'b0;
      marked_q    <= 1'b0;
      epoch_q     <= '0;
      rate_q      <= RATE_5G;
      role_q      <= ROLE_MASTER;
      parts_q     <= '0;
      written_q   <= '0;
      in_record_q <= 1'b0;
      record_q    <= '0;
      next_row_q  <= '0;
      valid_q     <= 1'b0;
      done_q      <= 1'b0;
      window_q    <= 1'b0;
    end else begin
      valid_q  <= valid_o;
      done_q   <= done_o;
      window_q <= window_write_i;
      // A capture can start in the cycle of the previous one's done_o.
      if (start) begin
        capturing_q <= 1'b1;
        cleared_q   <= 1'b0;
        marked_q    <= 1'b0;
        epoch_q     <= timebase_i.epoch;
        rate_q      <= ctl_i.rate;
        role_q      <= ctl_i.role;
        parts_q     <= ctl_i.echo_parts;
        written_q   <= '0;
        in_record_q <= 1'b0;
      end else if (abort_i || done_o) begin
        capturing_q <= 1'b0;
      end else if (capture_write) begin
        if (is_header) begin
          cleared_q <= cleared_q || !has_mark;
          marked_q  <= has_mark;
        end else begin
          in_record_q <= write_row != 2'd3;
          record_q    <= write_id;
          next_row_q  <= write_row + 2'd1;
          if (write_row == 2'd3) begin
            written_q[write_id] <= 1'b1;
          end
        end
      end
    end
  end

  // CRC OF THE ROWS AS WRITTEN
  // The message is each row with its own CRC bits taken as zero, and a record's rows
  // chain from the initial value in row order.
  logic [15:0] crc_q;
  logic [ 3:0] crc_high_q;
  row_t        message;
  logic [15:0] crc_seed;
  logic [15:0] crc_next;
  logic        crc_ok;

  always_comb begin
    message = ram_wdata_i;
    if (is_header) begin
      message[HDR_CRC_LSB+:16] = '0;
    end else if (write_row == 2'd2) begin
      message[PAYLOAD_W+:4] = '0;
    end else if (write_row == 2'd3) begin
      message[PAYLOAD_W+:SIDE_W] = '0;
    end
    crc_seed = (is_header || write_row == 2'd0) ? CRC_INIT : crc_q;
  end

  abt_snap_crc u_crc (
      .crc_i(crc_seed),
      .row_i(message),
      .crc_o(crc_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q      <= '0;
      crc_high_q <= '0;
    end else if (capture_write && !is_header) begin
      crc_q <= crc_next;
      if (write_row == 2'd2) begin
        crc_high_q <= side[3:0];
      end
    end
  end

  assign crc_ok = !capture_write || !capturing_q ||
                  (is_header ? (!has_mark || ram_wdata_i[HDR_CRC_LSB+:16] == crc_next)
                             : (write_row != 2'd3 || {crc_high_q, side} == crc_next));

  // A capture write is one of the set, a mark only rises with done_o after the header
  // was written whole, and valid_o stays low from the start until then.
  logic write_ok;
  logic valid_ok;

  assign write_ok = !capture_write || (capturing_q && (is_header ? header_ok : row_ok));
  assign valid_ok = (!capturing_q || !valid_o || marked_q) &&
                    (!valid_o || valid_q || window_q || (done_q && marked_q)) &&
                    (!done_o || capturing_q) && (!window_write_i || !busy_o);

  // CAPTURE STREAMS
  // The transform unit sends each capture result as a stream of 64 cycles that keeps a point in
  // every second cycle, in bit-reversed order with one tag. The first stream (constraint IFFT
  // path) starts in a cycle where no kept point of the second is due, and the second (constraint
  // FFT path) starts 7 cycles after a first, so their kept points alternate. Two streams in
  // flight name different jobs. The proofs assume this shape and simulation asserts it.
  localparam int unsigned STREAMS = 2;
  localparam logic [SLOT_W-1:0] SECOND_OFFSET = 6'd7;
  localparam logic [SLOT_W-1:0] STREAM_END = 6'd63;
  localparam logic [2:0] TAIL_END = 3'd7;  // cycles from a stream's end to its row 3 write

  function automatic logic [ID_W-1:0] lane_id(input logic [PAIR_W-1:0] pair,
                                              input logic [PART_W-1:0] part);
    return ID_W'(pair) * ID_W'(NUM_PARTS) + ID_W'(part);
  endfunction

  function automatic logic [SLOT_W-1:0] reverse(input logic [SLOT_W-1:0] value);
    logic [SLOT_W-1:0] result;
    for (int b = 0; b < SLOT_W; b++) begin
      result[b] = value[SLOT_W-1-b];
    end
    return result;
  endfunction

  logic                                  block_last;
  logic                                  cap_busy;
  logic                                  cap_point;
  logic    [    STREAMS-1:0]             run_q;  // stream in flight
  logic    [    STREAMS-1:0][SLOT_W-1:0] phase_q;  // cycle of the stream, 1 to 63
  xf_tag_t [    STREAMS-1:0]             tag_q;
  logic    [    STREAMS-1:0][       2:0] tail_q;  // cycles since the stream's last cycle
  logic    [    STREAMS-1:0][  ID_W-1:0] tail_lane_q;
  logic    [    STREAMS-1:0][  ID_W-1:0] lane;
  logic    [    STREAMS-1:0]             due;  // a kept point of the stream is due
  logic    [    STREAMS-1:0]             begin_stream;
  logic                                  shape_ok;
  logic    [  NUM_LANES-1:0]             issued_q;
  logic    [TAG_EPOCH_W-1:0]             blocks_q;
  logic    [TAG_EPOCH_W-1:0]             age;
  logic    [       ID_W-1:0]             point_lane;

  assign block_last = timebase_i.cycle == ((timebase_i.rate == RATE_5G) ?
      CYCLE_W'(BLOCK_LEN - 1) : CYCLE_W'(2 * BLOCK_LEN - 1));
  assign cap_busy = cap_state_i != '0;
  assign cap_point = cap_i.valid && (cap_i.tag.kind == XF_CAP_IFFT);
  assign age = TAG_EPOCH_W'(timebase_i.epoch) - cap_i.tag.epoch;
  assign point_lane = lane_id(cap_i.tag.pair, cap_i.tag.part);

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      lane[stream] = lane_id(tag_q[stream].pair, tag_q[stream].part);
      due[stream]  = run_q[stream] && !phase_q[stream][0];
    end
    begin_stream[0] = cap_point && !run_q[0] && !due[1];
    begin_stream[1] = cap_point && run_q[0] && (phase_q[0] == SECOND_OFFSET) && !run_q[1];

    shape_ok = 1'b1;
    if (due[0]) begin
      shape_ok = cap_point && (cap_i.tag == tag_q[0]) && (cap_i.idx == reverse(phase_q[0]));
    end else if (due[1]) begin
      shape_ok = cap_point && (cap_i.tag == tag_q[1]) && (cap_i.idx == reverse(phase_q[1]));
    end else if (cap_point) begin
      shape_ok = (begin_stream != '0) && (cap_i.idx == '0);
    end
    if (begin_stream[0] && run_q[1]) begin
      shape_ok &= point_lane != lane[1];
    end
    if (begin_stream[1]) begin
      shape_ok &= point_lane != lane[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q       <= '0;
      phase_q     <= '0;
      tag_q       <= '0;
      tail_q      <= '0;
      tail_lane_q <= '0;
      issued_q    <= '0;
      blocks_q    <= '0;
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (begin_stream[stream]) begin
          run_q[stream]   <= 1'b1;
          phase_q[stream] <= 6'd1;
          tag_q[stream]   <= cap_i.tag;
        end else if (run_q[stream]) begin
          phase_q[stream] <= phase_q[stream] + 1'b1;
          run_q[stream]   <= phase_q[stream] != STREAM_END;
        end
        if (run_q[stream] && (phase_q[stream] == STREAM_END)) begin
          tail_q[stream]      <= 3'd1;
          tail_lane_q[stream] <= lane[stream];
        end else if (tail_q[stream] != '0) begin
          tail_q[stream] <= (tail_q[stream] == TAIL_END) ? '0 : tail_q[stream] + 1'b1;
        end
      end
      if (start) begin
        issued_q <= '0;
        blocks_q <= '0;
      end else begin
        if (job_o.capture) begin
          issued_q[lane_id(job_o.pair, job_o.part)] <= 1'b1;
        end
        if (job_o.capture_fft) begin
          issued_q[lane_id(job_o.pair_fft, job_o.part_fft)] <= 1'b1;
        end
        if (cap_busy && !abort_i && block_last && (blocks_q != '1)) begin
          blocks_q <= blocks_q + 1'b1;
        end
      end
    end
  end

  // RECORDS OF WHOLE STREAMS
  // A kept point is taken when it names a job of the running capture and comes after the pair
  // records. The record of a stream whose every kept point was taken is written whole: its row
  // 3 is written 7 cycles after the stream's last cycle, unless it was written before in this
  // capture or the capture ended or was aborted in between.
  logic               collecting;
  logic               point_taken;
  logic [STREAMS-1:0] taken_q;  // every kept point of the stream so far was taken
  logic [STREAMS-1:0] owed_q;  // record of a whole stream still to be written
  logic               kept_ok;

  assign collecting = capturing_q && !abort_i && !done_o && (written_q[NUM_LANES+:NUM_PAIRS] == '1);
  assign point_taken = collecting && (cap_i.tag.part < PART_W'(NUM_PARTS)) &&
                       issued_q[point_lane] && (age <= blocks_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      owed_q  <= '0;
    end else begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (begin_stream[stream]) begin
          taken_q[stream] <= point_taken;
        end else if (due[stream]) begin
          taken_q[stream] <= taken_q[stream] && point_taken;
        end
        if (start || abort_i || done_o) begin
          owed_q[stream] <= 1'b0;
        end else if (run_q[stream] && (phase_q[stream] == STREAM_END)) begin
          owed_q[stream] <= taken_q[stream];
        end else if (tail_q[stream] == TAIL_END) begin
          owed_q[stream] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    kept_ok = 1'b1;
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (owed_q[stream] && (tail_q[stream] == TAIL_END)) begin
        kept_ok &= written_q[tail_lane_q[stream]] ||
            (capture_write && !is_header && (write_id == tail_lane_q[stream]) &&
             (write_row == 2'd3));
      end
    end
  end

`ifdef FORMAL

`ifdef SNAP_FV_CAPTURE
  // ENVIRONMENT OF THE CAPTURE PROOFS
  // Capture results have the shape above. Every kept point names a job issued in the running
  // capture, with the epoch of a block since its boundary, and never comes while the capture
  // is still at its pair records (the unit asserts this as records_after_pair_records).
  localparam logic [2:0] CAP_IDLE = 3'd0;
  localparam logic [2:0] CAP_CLEAR = 3'd1;
  localparam logic [2:0] CAP_SETTLE = 3'd2;
  localparam logic [2:0] CAP_PAIR_CRC = 3'd3;
  localparam logic [2:0] CAP_PAIR_WRITE = 3'd4;
  localparam logic [2:0] CAP_CANCEL = 3'd5;
  localparam logic [2:0] CAP_HEADER_CRC = 3'd6;
  localparam logic [2:0] CAP_HEADER_WRITE = 3'd7;

  logic busy;

  assign busy = cap_busy;

  always_comb begin
    assume (shape_ok);
    if (cap_point) begin
      assume ((cap_i.tag.part < PART_W'(NUM_PARTS)) && issued_q[point_lane] && (age <= blocks_q));
      assume (!(cap_state_i inside {CAP_CLEAR, CAP_SETTLE, CAP_PAIR_CRC, CAP_PAIR_WRITE}));
    end
  end

  // INVARIANTS OF THE CAPTURE
  // They tie the checker and the environment to the capture engine, and make the
  // properties above inductive. Each is checked with them.
  logic [NUM_LANES-1:0] active;
  logic                 engine_ok;
  logic                 record_ok;
  logic                 lanes_ok;
  logic                 stream_ok;

  assign active = needed[NUM_LANES-1:0];

  always_comb begin
    engine_ok = others_idle_i && (!done_o || (!busy && capturing_q)) &&
                (!cap_success_i || (done_o && marked_q)) && (busy || done_o || !capturing_q) &&
                (!capturing_q || marked_q || !valid_o);
    if (busy) begin
      engine_ok &= capturing_q && !marked_q && (cap_parts_i >= 4'd1) && (cap_parts_i <= 4'd8) &&
                   (epoch_q == cap_epoch_i) && (rate_q == cap_rate_i) &&
                   (role_q == cap_role_i) && (parts_q == cap_parts_i) &&
                   (cleared_q == (cap_state_i != CAP_CLEAR)) &&
                   (written_q[NUM_LANES-1:0] == cap_received_i) &&
                   ((cap_received_i & ~active) == '0) && (blocks_q == cap_blocks_i);
    end
  end

  // Rows of the record being written
  always_comb begin
    record_ok = 1'b1;
    unique case (cap_state_i)
      CAP_CLEAR, CAP_SETTLE: begin
        record_ok = !in_record_q && (written_q[NUM_LANES+:NUM_PAIRS] == '0) &&
                    (cap_received_i == '0);
      end
      CAP_PAIR_CRC, CAP_PAIR_WRITE: begin
        record_ok = (cap_step_i <= 3'd4) && (cap_received_i == '0);
        for (int pair = 0; pair < NUM_PAIRS; pair++) begin
          record_ok &= written_q[NUM_LANES+pair] == (pair < int'(cap_pair_i));
        end
        if ((cap_state_i == CAP_PAIR_CRC) || (cap_step_i <= 3'd1)) begin
          record_ok &= !in_record_q;
        end else begin
          record_ok &= in_record_q && (record_q == ID_W'(NUM_LANES) + ID_W'(cap_pair_i)) &&
                       (next_row_q == 2'(cap_step_i - 3'd1));
        end
      end
      CAP_CANCEL: begin
        record_ok = (written_q[NUM_LANES+:NUM_PAIRS] == '1) && (cap_drain_i <= 3'd4) &&
                    (cap_flush_i != 2'd1) && ((cap_flush_i == '0) || (cap_drain_i == '0));
        if ((cap_drain_i != '0) || (cap_flush_i != '0) || cap_setup_i) begin
          record_ok &= (cap_drain_lane_i < ID_W'(NUM_LANES)) && active[cap_drain_lane_i];
        end
        if (cap_setup_i) begin
          record_ok &= (cap_drain_i == '0) && (cap_flush_i == '0);
        end
        if (cap_flush_i == 2'd3) begin
          record_ok &= in_record_q && (record_q == cap_drain_lane_i) && (next_row_q == 2'd3);
        end else if ((cap_flush_i == 2'd2) || (cap_drain_i >= 3'd3)) begin
          record_ok &= in_record_q && (record_q == cap_drain_lane_i) && (next_row_q == 2'd2);
        end else if (cap_drain_i == 3'd2) begin
          record_ok &= in_record_q && (record_q == cap_drain_lane_i) && (next_row_q == 2'd1);
        end else begin
          record_ok &= !in_record_q;
        end
      end
      CAP_HEADER_CRC, CAP_HEADER_WRITE: begin
        record_ok = !in_record_q && ((written_q & needed) == needed);
      end
      default: begin
      end
    endcase
    // A drain or shift choice started in the cycle that ends the capture stays one cycle in
    // idle.
    if (cap_state_i != CAP_CANCEL) begin
      record_ok &= (cap_flush_i == '0) && (!busy || ((cap_drain_i == '0) && !cap_setup_i));
    end
    if (cap_state_i inside {CAP_CLEAR, CAP_SETTLE, CAP_PAIR_CRC, CAP_PAIR_WRITE}) begin
      record_ok &= !cap_point_valid_i && (cap_filling_i == '0);
    end
  end

  // Jobs name active lanes in rising order, and results name issued ones.
  always_comb begin
    lanes_ok = 1'b1;
    if (cap_state_i == CAP_CLEAR) begin
      lanes_ok = (issued_q == '0) && !job_o.capture && !job_o.capture_fft &&
                 (cap_issued_last_i == '0) && (cap_job_pair_i == '0) && (cap_job_part_i == '0) &&
                 cap_jobs_left_i;
    end else if (busy) begin
      lanes_ok = (issued_q & ~active) == '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lanes_ok &= !issued_q[lane] || (ID_W'(lane) <= cap_issued_last_i);
      end
      if (job_o.capture) begin
        lanes_ok &= (job_o.part < PART_W'(NUM_PARTS)) && active[lane_id(job_o.pair, job_o.part)] &&
            (lane_id(job_o.pair, job_o.part) <= cap_issued_last_i);
      end
      if (job_o.capture_fft) begin
        lanes_ok &= (job_o.part_fft < PART_W'(NUM_PARTS)) &&
            active[lane_id(job_o.pair_fft, job_o.part_fft)] &&
            (lane_id(job_o.pair_fft, job_o.part_fft) <= cap_issued_last_i);
      end
      if (cap_jobs_left_i) begin
        lanes_ok &= (cap_job_part_i < PART_W'(NUM_PARTS)) &&
            active[lane_id(cap_job_pair_i, cap_job_part_i)] &&
            (lane_id(cap_job_pair_i, cap_job_part_i) > cap_issued_last_i);
      end
    end
  end

  // The streams as the environment sends them, and in the record buffers. The first stream
  // fills buffer 0 and the second buffer 1. A record's drain follows its stream's last cycle:
  // the shift choice, rows 0 to 3 read (0 and 1 written), then rows 2 and 3 written.
  logic [STREAMS-1:0] tail_setup;
  logic [STREAMS-1:0] tail_drain;
  logic [STREAMS-1:0] tail_flush;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      tail_setup[stream] = tail_q[stream] == 3'd1;
      tail_drain[stream] = (tail_q[stream] >= 3'd2) && (tail_q[stream] <= 3'd5);
      tail_flush[stream] = tail_q[stream] >= 3'd6;
    end
  end

  always_comb begin
    stream_ok = 1'b1;
    for (int stream = 0; stream < STREAMS; stream++) begin
      stream_ok &= (run_q[stream] == (phase_q[stream] != '0)) && (tail_q[stream] <= TAIL_END);
    end
    // The second stream runs 7 cycles behind its first, and a later first keeps to the
    // second's empty cycles.
    if (run_q[1]) begin
      if (phase_q[1] <= 6'd56) begin
        stream_ok &= run_q[0] && (phase_q[0] == phase_q[1] + SECOND_OFFSET);
      end else begin
        stream_ok &= (tail_q[0] == 3'(phase_q[1] - 6'd56)) &&
            (!run_q[0] || ((phase_q[0] <= phase_q[1] - 6'd57) && (phase_q[0][0] != phase_q[1][0])));
      end
    end
    if (run_q[0] && run_q[1]) begin
      stream_ok &= lane[0] != lane[1];
    end
    if (tail_q[0] != '0) begin
      stream_ok &= (tail_q[1] == '0) && (!run_q[0] || (phase_q[0] < 6'(tail_q[0])));
    end
    if (tail_q[1] != '0) begin
      stream_ok &= !run_q[0] || (phase_q[0] <= 6'd6 + 6'(tail_q[1]));
    end

    // No stream runs while the capture settles or writes its pair records.
    if (cap_state_i == CAP_SETTLE) begin
      stream_ok &= (run_q == '0);
      for (int stream = 0; stream < STREAMS; stream++) begin
        stream_ok &= (tail_q[stream] == '0) || (5'(tail_q[stream]) + cap_settle_i >= 5'd16);
      end
    end
    if (cap_state_i inside {CAP_PAIR_CRC, CAP_PAIR_WRITE}) begin
      stream_ok &= (run_q == '0) && (tail_q == '0);
    end

    // A stream's record is owed only while the capture collects or ends.
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (run_q[stream] && taken_q[stream] && phase_q[stream][0]) begin
        stream_ok &= (cap_state_i inside {CAP_CANCEL, CAP_HEADER_CRC, CAP_HEADER_WRITE}) || done_o;
      end
      if (owed_q[stream]) begin
        stream_ok &= (tail_q[stream] != '0) && (tail_lane_q[stream] < ID_W'(NUM_LANES)) &&
            issued_q[tail_lane_q[stream]] &&
            ((cap_state_i inside {CAP_CANCEL, CAP_HEADER_CRC, CAP_HEADER_WRITE}) || done_o);
      end
    end

    if (cap_state_i == CAP_CANCEL) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (run_q[stream]) begin
          stream_ok &= (tag_q[stream].part < PART_W'(NUM_PARTS)) && issued_q[lane[stream]];
        end
        if (tail_q[stream] != '0) begin
          stream_ok &= (tail_lane_q[stream] < ID_W'(NUM_LANES)) && issued_q[tail_lane_q[stream]];
        end
        stream_ok &= cap_filling_i[stream] == (run_q[stream] && (phase_q[stream] >= 6'd2));
        if (run_q[stream] && (phase_q[stream] >= 6'd2)) begin
          stream_ok &= cap_record_lane_i[stream] == lane[stream];
        end
        if (run_q[stream] && phase_q[stream][0]) begin
          stream_ok &= cap_point_valid_i && (cap_point_lane_i == lane[stream]) &&
              (cap_point_idx_i == reverse(phase_q[stream] - 1'b1));
        end
        if (tail_q[stream] != '0) begin
          stream_ok &= (cap_drain_buffer_i == 1'(stream)) &&
              (cap_drain_lane_i == tail_lane_q[stream]);
        end
      end
      stream_ok &= cap_point_valid_i ==
          ((run_q[0] && phase_q[0][0]) || (run_q[1] && phase_q[1][0]));
      stream_ok &= (cap_setup_i == (tail_setup != '0)) &&
          ((cap_drain_i != '0) == (tail_drain != '0)) &&
          ((cap_flush_i != '0) == (tail_flush != '0));
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (tail_drain[stream]) begin
          stream_ok &= cap_drain_i == tail_q[stream] - 3'd1;
        end
        if (tail_flush[stream]) begin
          stream_ok &= cap_flush_i == 2'(tail_q[stream] - 3'd4);
        end
      end
    end
  end

`ifdef SNAP_FV_COVER
  // The two streams meet in the capture.
  always_comb begin
    if (rst_ni) begin
      cover ((cap_state_i == CAP_CANCEL) && (run_q == 2'b11) && taken_q[0] && taken_q[1]);
    end
  end
`endif

`ifndef SNAP_FV_CAPTURE_CRC
  always_comb begin
    if (rst_ni) begin
      assert (write_ok);
      assert (valid_ok);
      assert (kept_ok);
      assert (engine_ok);
      assert (record_ok);
      assert (lanes_ok);
      assert (stream_ok);
    end
  end
`else
  // The control invariants are proved by snap_capture, whose free CRC allows every
  // behaviour of this one, so this proof takes them as given.
  always_comb begin
    if (rst_ni) begin
      assume (write_ok);
      assume (engine_ok);
      assume (record_ok);
      assume (lanes_ok);
      assume (stream_ok);
    end
  end
`endif
`endif

`ifdef SNAP_FV_CAPTURE_CRC
  // CRC OF EACH RECORD
  // The engine takes the CRC of a record in one pass and writes its rows in another
  // (pair records), or writes rows 2 and 3 from holding registers after the CRC has
  // passed them (canceller records). These relations tie its running CRC to the CRC
  // of the rows as they are written.
  function automatic row_t pair_row_ref(input logic [PAIR_W-1:0] pair, input logic [1:0] row);
    trailer_t                 trailer;
    logic     [PAYLOAD_W-1:0] payload;
    trailer       = '0;
    trailer.id    = ID_W'(NUM_LANES) + ID_W'(pair);
    trailer.epoch = epoch_q;
    payload       = '0;
    if (row == 2'd3) begin
      payload[PR_AGC_LSB+:AGC_W] = agc_gain_i[pair];
      payload[PR_DC_LSB+:DC_W]   = dc_offset_i[pair];
      payload[PR_MSE_LSB+:MSE_W] = cap_mse_ref_i[pair];
    end else begin
      for (int tap = 0; tap < FFE_PER_ROW; tap++) begin
        if (int'(row) * FFE_PER_ROW + tap < FFE_TAPS) begin
          payload[tap*FFE_COEF_W+:FFE_COEF_W] = ffe_taps_i[pair][int'(row)*FFE_PER_ROW+tap];
        end
      end
    end
    return record_crc_mask({trailer_slice(trailer, row), payload}, row);
  endfunction

  function automatic logic [PAYLOAD_W-1:0] pair_payload_ref(input logic [PAIR_W-1:0] pair,
                                                            input logic [1:0] row);
    row_t full;
    full = pair_row_ref(pair, row);
    return full[PAYLOAD_W-1:0];
  endfunction

  trailer_t              cancel_trailer;
  row_t                  cancel_row2;
  row_t                  cancel_row3;
  logic     [ 3:0][15:0] pair_crc;  // after rows 0 to k of the pair record
  logic     [15:0]       row2_crc;
  logic     [15:0]       row23_crc;
  logic     [15:0]       row3_crc;
  logic                  crc_track_ok;

  always_comb begin
    cancel_trailer = '0;
    cancel_trailer.id = cap_drain_lane_i;
    cancel_trailer.exp = cap_drain_exp_i;
    cancel_trailer.shift1 = cap_drain_extra_i[1:0];
    cancel_trailer.shift2 = cap_drain_extra_i[3:2];
    cancel_trailer.shift3 = cap_drain_extra_i[4];
    cancel_trailer.epoch = epoch_q;
    cancel_row2 = record_crc_mask({trailer_slice(cancel_trailer, 2'd2), cap_hold2_i}, 2'd2);
    cancel_row3 = record_crc_mask({trailer_slice(cancel_trailer, 2'd3), cap_hold3_i}, 2'd3);
  end

  for (genvar row = 0; row < RECORD_ROWS; row++) begin : g_pair_crc
    abt_snap_crc u_crc (
        .crc_i((row == 0) ? CRC_INIT : pair_crc[(row==0)?0 : row-1]),
        .row_i(pair_row_ref(cap_pair_i, 2'(row))),
        .crc_o(pair_crc[row])
    );
  end

  abt_snap_crc u_row2_crc (
      .crc_i(crc_q),
      .row_i(cancel_row2),
      .crc_o(row2_crc)
  );

  abt_snap_crc u_row23_crc (
      .crc_i(row2_crc),
      .row_i(cancel_row3),
      .crc_o(row23_crc)
  );

  abt_snap_crc u_row3_crc (
      .crc_i(crc_q),
      .row_i(cancel_row3),
      .crc_o(row3_crc)
  );

  always_comb begin
    crc_track_ok = !busy || cap_crc_owner_i;
    unique case (cap_state_i)
      CAP_PAIR_CRC: begin
        if (cap_step_i != '0) begin
          crc_track_ok &= cap_payload_i == pair_payload_ref(cap_pair_i, 2'(cap_step_i - 3'd1));
        end
        if (cap_step_i >= 3'd2) begin
          crc_track_ok &= cap_crc_i == pair_crc[cap_step_i-3'd2];
        end
      end
      CAP_PAIR_WRITE: begin
        crc_track_ok &= cap_crc_i == pair_crc[3];
        if (cap_step_i != '0) begin
          crc_track_ok &= cap_payload_i == pair_payload_ref(cap_pair_i, 2'(cap_step_i - 3'd1));
        end
        if (cap_step_i >= 3'd2) begin
          crc_track_ok &= crc_q == pair_crc[cap_step_i-3'd2];
        end
        if (cap_step_i == 3'd4) begin
          crc_track_ok &= crc_high_q == cap_crc_i[15:12];
        end
      end
      CAP_CANCEL: begin
        if ((cap_drain_i == 3'd2) || (cap_drain_i == 3'd3)) begin
          crc_track_ok &= crc_q == cap_crc_i;
        end
        if (cap_drain_i == 3'd4) begin
          crc_track_ok &= cap_crc_i == row2_crc;
        end
        if (cap_flush_i == 2'd2) begin
          crc_track_ok &= cap_crc_i == row23_crc;
        end
        if (cap_flush_i == 2'd3) begin
          crc_track_ok &= (cap_crc_i == row3_crc) && (crc_high_q == cap_crc_i[15:12]);
        end
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    if (rst_ni) begin
      assert (crc_track_ok);
      assert (crc_ok);
    end
  end
`endif

`else

  `ABT_ASSERT(capture_write_a, write_ok)
  `ABT_ASSERT(capture_valid_a, valid_ok)
  `ABT_ASSERT(capture_crc_a, crc_ok)
  `ABT_ASSERT(capture_record_a, kept_ok)
  `ABT_ASSERT(capture_stream_a, shape_ok)
  `ABT_ASSERT_NEXT(capture_clears_valid_a, start, !valid_o)
  `ABT_COVER(capture_marked_c, capture_write && is_header && has_mark)
  `ABT_COVER(capture_aborted_c, capturing_q && abort_i)
  `ABT_COVER(capture_streams_meet_c, (run_q == 2'b11) && taken_q[0] && taken_q[1])
  `ABT_COVER(capture_second_record_c, owed_q[1] && (tail_q[1] == TAIL_END))

`endif

endmodule
