// Restore and ownership properties of the snapshot store, bound into abt_snap.
`include "abt_assert.svh"

module abt_snap_props
  import abt_pkg::*;
  import abt_snap_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    // Only the mode fields of the control struct are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input ctl_t                             ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             abort_i,
    input logic                             restore_go_i,
    input logic                             capture_go_i,
    input logic                             cap_busy_i,
    input logic                             cap_we_i,
    input logic                             cap_crc_owner_i,
    input logic                             ver_busy_i,
    input logic                             ver_pass_i,
    input logic                             ver_refuse_i,
    input logic                             ver_en_i,
    input logic       [     ROW_ADDR_W-1:0] ver_addr_i,
    input row_t                             ram_rdata_i,
    input logic                             load_busy_i,
    input logic                             load_block_i,
    input logic       [                1:0] load_state_i,
    input logic                             load_emitting_i,
    input logic       [         SLOT_W-1:0] load_point_i,
    input logic       [        CYCLE_W-1:0] load_cycle_i,
    // verify engine state
    input logic       [                2:0] ver_state_i,
    input logic       [           ID_W+4:0] ver_meta_i,
    input logic                             ver_error_i,
    input logic       [               15:0] ver_crc_i,
    input logic                             ver_crc_check_i,
    input logic       [               15:0] ver_stored_crc_i,
    input logic       [                3:0] ver_crc_high_i,
    input logic       [        EPOCH_W-1:0] ver_epoch_i,
    input logic       [         PAIR_W-1:0] ver_pair_i,
    input logic       [         PART_W-1:0] ver_part_i,
    input logic       [                1:0] ver_row_i,
    input rate_e                            ver_rate_i,
    input role_e                            ver_role_i,
    input logic       [                3:0] ver_parts_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input snap_job_t                        job_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input xf_stream_t [NUM_RES_STREAMS-1:0] res_o,
    input logic                             pass_o,
    input logic                             refuse_o,
    input logic                             ffe_load_o,
    input logic                             freq_load_o,
    input logic                             conv_load_o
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

  // REFERENCE CHECK OF THE VERIFY READS
  rate_e                   rate_q;
  role_e                   role_q;
  logic  [            3:0] parts_q;
  logic                    read_q;
  logic  [ ROW_ADDR_W-1:0] read_addr_q;
  logic                    bad_q;
  logic                    header_ok_q;
  logic  [    EPOCH_W-1:0] epoch_q;
  logic  [NUM_RECORDS-1:0] passed_q;  // records read whole with every check met
  logic  [       ID_W-1:0] record_q;
  logic  [            1:0] next_row_q;
  logic                    record_ok_q;
  logic  [           15:0] crc_q;
  logic  [            3:0] crc_high_q;

  logic  [     SIDE_W-1:0] side;
  logic  [       ID_W-1:0] read_id;
  logic  [            1:0] read_row;
  logic                    is_header;
  row_t                    message;
  logic  [           15:0] crc_seed;
  logic  [           15:0] crc_next;
  logic                    row_ok;
  logic                    in_order;

  assign side      = ram_rdata_i[ROW_W-1-:SIDE_W];
  assign read_id   = read_addr_q[ROW_ADDR_W-1:2];
  assign read_row  = read_addr_q[1:0];
  assign is_header = read_addr_q == HEADER_ADDR;
  assign in_order  = (read_row == 2'd0) || ((read_id == record_q) && (read_row == next_row_q));

  // CRC message of the row, with the stored CRC bits taken as zero
  always_comb begin
    message = ram_rdata_i;
    if (is_header) begin
      message[15:0] = '0;
    end else if (read_row == 2'd2) begin
      message[PAYLOAD_W+3:PAYLOAD_W] = '0;
    end else if (read_row == 2'd3) begin
      message[ROW_W-1:PAYLOAD_W] = '0;
    end
    crc_seed = (is_header || read_row == 2'd0) ? 16'hFFFF : crc_q;
  end

  abt_snap_crc u_crc (
      .crc_i(crc_seed),
      .row_i(message),
      .crc_o(crc_next)
  );

  always_comb begin
    if (is_header) begin
      row_ok = (ram_rdata_i[79:64] == 16'hA55A) && (ram_rdata_i[63] == rate_q) &&
               (ram_rdata_i[62] == role_q) && (ram_rdata_i[61:58] == parts_q) &&
               (ram_rdata_i[57:52] == count_of(rate_q, parts_q)) && (ram_rdata_i[15:0] == crc_next);
    end else begin
      unique case (read_row)
        2'd0:    row_ok = side[11:6] == read_id;
        2'd1:    row_ok = side[7:0] == epoch_q[15:8];
        2'd2:    row_ok = side[11:4] == epoch_q[7:0];
        default: row_ok = {crc_high_q, side} == crc_next;
      endcase
      row_ok = row_ok && header_ok_q && in_order && (read_id < ID_W'(NUM_RECORDS));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q      <= RATE_5G;
      role_q      <= ROLE_MASTER;
      parts_q     <= '0;
      read_q      <= 1'b0;
      read_addr_q <= '0;
      bad_q       <= 1'b0;
      header_ok_q <= 1'b0;
      epoch_q     <= '0;
      passed_q    <= '0;
      record_q    <= '0;
      next_row_q  <= '0;
      record_ok_q <= 1'b0;
      crc_q       <= '0;
      crc_high_q  <= '0;
    end else if (abort_i) begin
      read_q <= 1'b0;
    end else if (restore_go_i) begin
      rate_q      <= ctl_i.rate;
      role_q      <= ctl_i.role;
      parts_q     <= ctl_i.echo_parts;
      read_q      <= 1'b0;
      bad_q       <= 1'b0;
      header_ok_q <= 1'b0;
      passed_q    <= '0;
    end else begin
      read_q      <= ver_en_i;
      read_addr_q <= ver_addr_i;
      if (read_q) begin
        crc_q <= crc_next;
        if (!row_ok) begin
          bad_q <= 1'b1;
        end
        if (is_header) begin
          header_ok_q <= row_ok;
          epoch_q     <= ram_rdata_i[31:16];
        end else begin
          record_q    <= read_id;
          next_row_q  <= read_row + 2'd1;
          record_ok_q <= row_ok && ((read_row == 2'd0) || record_ok_q);
          if (read_row == 2'd2) begin
            crc_high_q <= side[3:0];
          end
          if (read_row == 2'd3 && row_ok && record_ok_q) begin
            passed_q[read_id] <= 1'b1;
          end
        end
      end
    end
  end

  logic [NUM_RECORDS-1:0] needed;
  logic                   set_ok;

  assign needed = required(rate_q, parts_q);
  assign set_ok = !bad_q && header_ok_q && ((passed_q & needed) == needed);

  // VERIFY TRACKING
  // The reference follows the verify engine read by read. These relations make
  // the verdict properties inductive and are checked with them.
  localparam logic [2:0] VER_IDLE = 3'd0;
  localparam logic [2:0] VER_PAIR = 3'd2;
  localparam logic [2:0] VER_LANE = 3'd3;
  localparam logic [2:0] VER_DRAIN = 3'd4;

  logic                  meta_valid;
  logic [           1:0] meta_kind;  // header, pair or lane row
  logic [           1:0] meta_row;
  logic [      ID_W-1:0] meta_id;
  logic [ROW_ADDR_W-1:0] meta_addr;
  logic [      ID_W-1:0] issue_id;
  logic                  verifying;
  logic                  track_ok;
  logic                  order_ok;
  logic                  cover_ok;

  assign {meta_valid, meta_kind, meta_row, meta_id} = ver_meta_i;
  assign meta_addr = (meta_kind == 2'd0) ? HEADER_ADDR : {meta_id, meta_row};
  assign issue_id  = (ver_state_i == VER_PAIR) ? ID_W'(NUM_LANES) + ID_W'(ver_pair_i) :
                     ID_W'(ver_pair_i) * ID_W'(NUM_PARTS) + ID_W'(ver_part_i);
  assign verifying = ver_state_i != VER_IDLE;

  always_comb begin
    track_ok = (read_q == meta_valid) && (!meta_valid || read_addr_q == meta_addr) &&
               (crc_q == ver_crc_i) && (crc_high_q == ver_crc_high_i) && (epoch_q == ver_epoch_i) &&
               (ver_state_i <= VER_DRAIN);
    if (verifying) begin
      track_ok &= (rate_q == ver_rate_i) && (role_q == ver_role_i) && (parts_q == ver_parts_i) &&
                  (parts_q >= 4'd1) && (parts_q <= 4'd8) &&
                  (!bad_q || ver_error_i || (ver_crc_check_i && ver_crc_i != ver_stored_crc_i));
    end
  end

  // Rows of a record are read back to back, and the header comes first.
  always_comb begin
    order_ok = 1'b1;
    if (meta_valid && meta_kind != 2'd0 && meta_row != 2'd0) begin
      order_ok &= (record_q == meta_id) && (next_row_q == meta_row) && (record_ok_q || bad_q);
    end
    if ((ver_state_i == VER_PAIR || ver_state_i == VER_LANE) && ver_row_i != 2'd0) begin
      order_ok &= meta_valid && (meta_id == issue_id) && (meta_row == ver_row_i - 2'd1) &&
                  (meta_kind == ((ver_state_i == VER_PAIR) ? 2'd1 : 2'd2));
    end
    if (ver_state_i == VER_LANE) begin
      order_ok &= (ver_part_i < PART_W'(NUM_PARTS)) && needed[issue_id];
    end
    if ((ver_state_i == VER_PAIR || ver_state_i == VER_LANE || ver_state_i == VER_DRAIN) &&
        !(meta_valid && meta_kind == 2'd0)) begin
      order_ok &= header_ok_q || bad_q;
    end
  end

  // Every needed record behind the read position has passed, or is in its last row now.
  always_comb begin
    cover_ok = 1'b1;
    for (int id = 0; id < NUM_RECORDS; id++) begin
      logic behind;
      if (id >= NUM_LANES) begin
        behind = (ver_state_i == VER_LANE) || (ver_state_i == VER_DRAIN) ||
                 ((ver_state_i == VER_PAIR) && (int'(ver_pair_i) > id - NUM_LANES));
      end else begin
        behind = (ver_state_i == VER_DRAIN) || ((ver_state_i == VER_LANE) && (int'(issue_id) > id));
      end
      if (behind && needed[id]) begin
        cover_ok &= passed_q[id] || bad_q ||
                    (read_q && !is_header && read_id == ID_W'(id) && read_row == 2'd3);
      end
    end
  end

  // LOAD GRANT
  // Set by a verdict of pass that no abort met, cleared by an abort or the end of the load.
  logic granted_q;
  logic load_visible;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= 1'b0;
    end else if (abort_i || pass_o) begin
      granted_q <= 1'b0;
    end else if (ver_pass_i) begin
      granted_q <= 1'b1;
    end
  end

  always_comb begin
    load_visible = load_busy_i || pass_o || ffe_load_o || freq_load_o || conv_load_o ||
                   job_o.restore;
    for (int s = 0; s < NUM_RES_STREAMS; s++) begin
      load_visible |= res_o[s].valid;
    end
  end

  logic load_track_ok;

  assign load_track_ok = (granted_q == (load_busy_i || pass_o)) &&
                         !((ver_busy_i || ver_pass_i || ver_refuse_i) && (load_busy_i || pass_o)) &&
                         (!load_block_i || load_state_i == 2'd2) &&
                         (!load_emitting_i ||
                          (load_state_i == 2'd2 && load_point_i < SLOT_W'(TAPS_PER_PART / 2) &&
                           load_point_i == SLOT_W'(load_cycle_i - CYCLE_W'(10))));

  // OWNERSHIP
  logic owners_ok;

  assign owners_ok = !(cap_busy_i && (ver_busy_i || ver_pass_i || load_busy_i)) &&
                     !(cap_we_i && (ver_en_i || load_busy_i)) && !(job_o.capture && job_o.restore) &&
                     !(capture_go_i && restore_go_i);

  // PROPERTIES FOR THE PROVER
`ifdef FORMAL

`ifdef SNAP_FV_VERIFY
  always_comb begin
    if (rst_ni) begin
      assert (!ver_pass_i || set_ok);
`ifdef SNAP_FV_NO_CAPTURE
      assert (!cap_busy_i && !cap_crc_owner_i);
`endif
      assert (track_ok);
      assert (order_ok);
      assert (cover_ok);
    end
  end
`endif

`ifdef SNAP_FV_LOAD
  always_comb begin
    if (rst_ni) begin
      assert (!load_visible || granted_q);
      assert (load_track_ok);
      assert (!(pass_o && refuse_o));
    end
  end
`endif

`ifdef SNAP_FV_OWNER
  always_comb begin
    if (rst_ni) begin
      assert (owners_ok);
    end
  end
`endif

`else

  // PROPERTIES FOR SIMULATION
  `ABT_ASSERT_IMPLY(pass_whole_set_a, ver_pass_i, set_ok)
  `ABT_ASSERT_IMPLY(refuse_bad_set_a, ver_refuse_i, !set_ok)
  `ABT_ASSERT(verify_track_a, track_ok && order_ok && cover_ok)
  `ABT_ASSERT_IMPLY(load_granted_a, load_visible, granted_q)
  `ABT_ASSERT(one_verdict_a, !(pass_o && refuse_o))
  `ABT_ASSERT(verdict_then_load_a, ver_pass_i && !abort_i |=> load_busy_i || pass_o)
  `ABT_ASSERT(load_track_a, load_track_ok)
  `ABT_ASSERT(owners_a, owners_ok)
  `ABT_ASSERT(crc_owner_a, (!cap_busy_i || cap_crc_owner_i) && (!ver_busy_i || !cap_crc_owner_i))
  `ABT_ASSERT(capture_alone_a, cap_busy_i |-> !ver_busy_i && !load_busy_i)
  `ABT_COVER(pass_c, ver_pass_i)
  `ABT_COVER(refuse_c, ver_refuse_i)

`endif

endmodule
