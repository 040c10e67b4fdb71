// Record layout of the snapshot store.
package abt_snap_pkg;

  import abt_pkg::*;

  // RAM GEOMETRY
  localparam int unsigned ROW_W = 204;
  localparam int unsigned ROWS = 256;
  localparam int unsigned ROW_ADDR_W = 8;
  localparam int unsigned PAYLOAD_W = 192;
  localparam int unsigned SIDE_W = ROW_W - PAYLOAD_W;  // trailer slice per row
  localparam int unsigned RECORD_ROWS = 4;
  localparam int unsigned TAPS_PER_PART = 64;
  localparam int unsigned TAPS_PER_ROW = PAYLOAD_W / SNAP_TAP_W;
  localparam int unsigned POINTS_PER_ROW = TAPS_PER_ROW / 2;
  localparam int unsigned FFE_PER_ROW = PAYLOAD_W / FFE_COEF_W;

  // RECORD MAP
  localparam int unsigned ID_W = 6;
  localparam int unsigned NUM_CANCEL_RECORDS = NUM_LANES;  // record id = lane
  localparam logic [ID_W-1:0] PAIR_RECORD_BASE = ID_W'(NUM_LANES);  // ids 56..59
  localparam logic [ROW_ADDR_W-1:0] HEADER_ROW = ROW_ADDR_W'(RECORD_ROWS * (NUM_LANES + NUM_PAIRS));

  // HEADER FIELDS
  localparam logic [15:0] VALID_MARK = 16'hA55A;
  localparam int unsigned HDR_CRC_LSB = 0;
  localparam int unsigned HDR_EPOCH_LSB = 16;
  localparam int unsigned HDR_FREQ_LSB = 32;
  localparam int unsigned HDR_COUNT_LSB = 52;
  localparam int unsigned HDR_PARTS_LSB = 58;
  localparam int unsigned HDR_ROLE_BIT = 62;
  localparam int unsigned HDR_RATE_BIT = 63;
  localparam int unsigned HDR_MARK_LSB = 64;

  // PAIR RECORD ROW 3 FIELDS
  localparam int unsigned PR_AGC_LSB = 0;
  localparam int unsigned PR_DC_LSB = 12;
  localparam int unsigned PR_MSE_LSB = 28;

  // CRC-16 with polynomial 0x1021, initial value 0xFFFF, MSB first
  localparam logic [15:0] CRC_POLY = 16'h1021;
  localparam logic [15:0] CRC_INIT = 16'hFFFF;

  // ROW SHIFTS
  // Rows 1 to 3 of a canceller record may be scaled up beyond the record exponent. The five
  // spare trailer bits give rows 1 and 2 up to 3 more bits and row 3 one more.
  localparam int unsigned ROW_SHIFT_W = 2;

  typedef logic [RECORD_ROWS-1:0][ROW_SHIFT_W-1:0] row_shifts_t;

  localparam row_shifts_t ROW_SHIFT_MAX = {2'd1, 2'd3, 2'd3, 2'd0};  // row 3 down to row 0

  // The record trailer is 48 bits, 12 in the side field of each row:
  // id[5:0], exp[4:0], row shifts[4:0], epoch[15:0], crc[15:0].
  typedef struct packed {
    logic [ID_W-1:0]        id;
    logic [XF_EXP_W-1:0]    exp;
    logic                   shift3;
    logic [ROW_SHIFT_W-1:0] shift2;
    logic [ROW_SHIFT_W-1:0] shift1;
    logic [EPOCH_W-1:0]     epoch;
    logic [15:0]            crc;
  } trailer_t;

  typedef logic [ROW_W-1:0] row_t;

  function automatic logic [SIDE_W-1:0] trailer_slice(trailer_t trailer, logic [1:0] row);
    logic [4*SIDE_W-1:0] bits;
    bits = trailer;
    return bits[(3-int'(row))*SIDE_W+:SIDE_W];
  endfunction

  // Zeroes the CRC bits of a record row before it enters the CRC.
  function automatic row_t record_crc_mask(row_t data, logic [1:0] row);
    row_t masked;
    masked = data;
    if (row == 2'd2) begin
      masked[PAYLOAD_W+:4] = '0;
    end else if (row == 2'd3) begin
      masked[PAYLOAD_W+:SIDE_W] = '0;
    end
    return masked;
  endfunction

  // ACTIVE PARTITIONS
  // Echo partitions follow the canceller's count, and at 2.5G only the delay-0 NEXT
  // partitions run.
  function automatic logic part_active(rate_e rate, logic [3:0] echo_parts,
                                       logic [PART_W-1:0] part);
    if (part < PART_W'(PART_NEXT_BASE)) begin
      return part < PART_W'(abt_canc_pkg::active_echo_parts(rate, echo_parts));
    end
    return (rate == RATE_5G) || !part[0];
  endfunction

  // Next active partition after part within a pair; wrap means the next pair.
  function automatic logic [PART_W:0] part_next(rate_e rate, logic [3:0] echo_parts,
                                                logic [PART_W-1:0] part);
    logic [PART_W:0] next;
    if (part < PART_W'(PART_NEXT_BASE)) begin
      next = ((part + 1'b1) < PART_W'(abt_canc_pkg::active_echo_parts(rate, echo_parts))) ?
          {1'b0, part + 1'b1} : (PART_W + 1)'(PART_NEXT_BASE);
    end else begin
      next = {1'b0, part} + ((rate == RATE_5G) ? 5'd1 : 5'd2);
    end
    if (next >= (PART_W + 1)'(NUM_PARTS)) begin
      next = {1'b1, {PART_W{1'b0}}};
    end
    return next;
  endfunction

  function automatic logic [ID_W-1:0] record_count(rate_e rate, logic [3:0] echo_parts);
    logic [ID_W-1:0] per_pair;
    per_pair = ID_W'(abt_canc_pkg::active_echo_parts(rate, echo_parts)) +
        ((rate == RATE_5G) ? ID_W'(6) : ID_W'(3));
    return (per_pair << 2) + ID_W'(NUM_PAIRS);
  endfunction

  function automatic logic [ID_W-1:0] lane_of(logic [PAIR_W-1:0] pair, logic [PART_W-1:0] part);
    return ID_W'(pair) * ID_W'(NUM_PARTS) + ID_W'(part);
  endfunction

endpackage
