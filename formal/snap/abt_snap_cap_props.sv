// Capture properties of the snapshot store, seen at its ports and its RAM write port.
`include "abt_assert.svh"

module abt_snap_cap_props
  import abt_pkg::*;
  import abt_snap_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    // Only the epoch and the mode fields are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input timebase_t                  timebase_i,
    input ctl_t                       ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       capture_i,
    input logic                       abort_i,
    input logic                       busy_o,
    input logic                       valid_o,
    input logic                       done_o,
    // RAM write port and the window's own writes
    input logic                       ram_en_i,
    input logic                       ram_we_i,
    input logic      [ROW_ADDR_W-1:0] ram_addr_i,
    input row_t                       ram_wdata_i,
    input logic                       window_write_i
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

  // Record rows: in order, of the set, with the id and the boundary's epoch
  logic row_ok;

  always_comb begin
    row_ok = (write_id < ID_W'(NUM_RECORDS)) && needed[write_id] && cleared_q && !marked_q;
    if (write_row == 2'd0) begin
      row_ok &= !in_record_q && (side[SIDE_W-1-:ID_W] == write_id) && !side[0] &&
                ((write_id < ID_W'(NUM_LANES)) || (side[5:1] == '0));
    end else begin
      row_ok &= in_record_q && (write_id == record_q) && (write_row == next_row_q);
    end
    if (write_row == 2'd1) begin
      row_ok &= (side[11:8] == '0) && (side[7:0] == epoch_q[15:8]);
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
      if (abort_i || done_o) begin
        capturing_q <= 1'b0;
      end else if (start) begin
        capturing_q <= 1'b1;
        cleared_q   <= 1'b0;
        marked_q    <= 1'b0;
        epoch_q     <= timebase_i.epoch;
        rate_q      <= ctl_i.rate;
        role_q      <= ctl_i.role;
        parts_q     <= ctl_i.echo_parts;
        written_q   <= '0;
        in_record_q <= 1'b0;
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

`ifdef FORMAL

`ifdef SNAP_FV_CAPTURE
  always_comb begin
    if (rst_ni) begin
      assert (write_ok);
      assert (valid_ok);
    end
  end
`endif

`ifdef SNAP_FV_CAPTURE_CRC
  always_comb begin
    if (rst_ni) begin
      assert (crc_ok);
    end
  end
`endif

`else

  `ABT_ASSERT(capture_write_a, write_ok)
  `ABT_ASSERT(capture_valid_a, valid_ok)
  `ABT_ASSERT(capture_crc_a, crc_ok)
  `ABT_ASSERT_NEXT(capture_clears_valid_a, start, !valid_o)
  `ABT_COVER(capture_marked_c, capture_write && is_header && has_mark)
  `ABT_COVER(capture_aborted_c, capturing_q && abort_i)

`endif

endmodule
