// Restore streams that feed the stored taps to the restore FFTs.
`include "abt_assert.svh"

module abt_snap_load
  import abt_pkg::*;
  import abt_snap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timebase_t timebase_i,
    input logic block_last_i,
    input logic start_i,
    input logic abort_i,
    input rate_e rate_i,
    input logic [3:0] echo_parts_i,
    output logic busy_o,
    output logic done_o,  // one cycle, in the last cycle of a block
    output snap_job_t job_o,
    output logic ram_en_o,
    output logic [ROW_ADDR_W-1:0] ram_addr_o,
    input row_t ram_rdata_i,
    output xf_stream_t [NUM_RES_STREAMS-1:0] res_o
);

  localparam int unsigned Groups = NUM_LANES / NUM_RES_STREAMS;
  localparam int unsigned GroupW = $clog2(Groups + 1);
  localparam int unsigned StreamW = $clog2(NUM_RES_STREAMS);
  // Blocks from the one in which the last load block ends to the pass, counting that one, for
  // the restore FFTs and the merge into the sweep. At 2.5G the sweep that merges the last
  // group ends in the block in which its load block ends.
  localparam int unsigned TailBlocks5g = 3;
  localparam int unsigned TailBlocks2g5 = 1;
  // Row k of stream s is read in load cycle 8k+s, and every stream holds row k from
  // load cycle 8k+10, so point 0 leaves in load cycle ResStart.
  localparam int unsigned ResStart = 11;
  // Load cycle 0 is block cycle LoadPhase, so that the restore FFT output, 115 cycles after the
  // stream start, reaches the update in block cycle 58, three cycles after the sweep's first
  // TX slot, at both rates.
  localparam int unsigned LoadPhase = 60;
  localparam int unsigned ReadCycles = RECORD_ROWS * NUM_RES_STREAMS;
  localparam int unsigned PointW = SLOT_W;
  localparam int unsigned LastPoint = TAPS_PER_PART / 2 - 1;

  typedef enum logic [1:0] {
    LoadIdle,
    LoadWait,
    LoadGroups,
    LoadTail
  } load_state_e;

  load_state_e state_q;
  logic block_penultimate;
  logic [CYCLE_W-1:0] load_cycle;
  logic load_last;
  rate_e rate_q;
  logic [3:0] parts_q;
  logic [NUM_RES_STREAMS-1:0][Groups-1:0] left_q;  // groups still to load, per stream
  logic [NUM_RES_STREAMS-1:0][Groups-1:0] left_next;
  logic [NUM_RES_STREAMS-1:0][GroupW-1:0] stream_group;  // Groups when the stream has no lane left
  logic last_block;
  logic [ID_W-1:0] block_lane;
  logic [1:0] tail_last;
  logic [1:0] tail_q;
  snap_job_t job_q;
  logic group_block_q;  // the running block streams a group

  // ROW READS
  logic read_valid;
  logic [StreamW-1:0] read_stream;
  logic [1:0] read_row;
  logic [ID_W-1:0] read_lane;
  logic fill_valid_q;
  logic [StreamW-1:0] fill_stream_q;
  logic [1:0] fill_row_q;

  // STREAM BUFFERS
  logic [NUM_RES_STREAMS-1:0][PAYLOAD_W-1:0] next_q;
  logic [NUM_RES_STREAMS-1:0][PAYLOAD_W-1:0] current_q;
  logic [NUM_RES_STREAMS-1:0][XF_EXP_W-1:0] next_exp_q;
  logic [NUM_RES_STREAMS-1:0][XF_EXP_W-1:0] stream_exp_q;
  row_shifts_t [NUM_RES_STREAMS-1:0] next_extra_q;  // row shifts over the record's
  row_shifts_t [NUM_RES_STREAMS-1:0] stream_extra_q;
  logic [NUM_RES_STREAMS-1:0] stream_live_q;  // the stream has a lane in this load block
  logic [NUM_RES_STREAMS-1:0] stream_active_q;
  xf_tag_t [NUM_RES_STREAMS-1:0] stream_tag_q;
  logic transfer;
  logic transfer_first;
  logic transfer_second;

  // EMISSION
  logic emitting_q;
  logic [PointW-1:0] point_q;
  xf_stream_t [NUM_RES_STREAMS-1:0] res_q;
  logic unused_inputs;

  function automatic logic [ID_W-1:0] group_lane(logic [GroupW-1:0] group, int stream);
    return ID_W'(int'(group) * NUM_RES_STREAMS + stream);
  endfunction

  function automatic logic group_live(logic [GroupW-1:0] group);
    return group < GroupW'(Groups);
  endfunction

  // Lowest group of a mask, or Groups.
  function automatic logic [GroupW-1:0] lowest_group(logic [Groups-1:0] groups);
    logic [GroupW-1:0] found;
    found = GroupW'(Groups);
    for (int group = Groups - 1; group >= 0; group--) begin
      if (groups[group]) begin
        found = GroupW'(group);
      end
    end
    return found;
  endfunction

  // LANE MAP
  // Pair and partition of every lane number come from constant tables, so no divider is
  // built. Numbers past the last lane map to zero.
  typedef logic [2**ID_W-1:0][PAIR_W-1:0] lane_pair_t;
  typedef logic [2**ID_W-1:0][PART_W-1:0] lane_part_t;

  function automatic lane_pair_t lane_pair_table();
    lane_pair_t table_value = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      table_value[lane] = PAIR_W'(lane / NUM_PARTS);
    end
    return table_value;
  endfunction

  function automatic lane_part_t lane_part_table();
    lane_part_t table_value = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      table_value[lane] = PART_W'(lane % NUM_PARTS);
    end
    return table_value;
  endfunction

  localparam lane_pair_t LanePair = lane_pair_table();
  localparam lane_part_t LanePart = lane_part_table();

  function automatic logic lane_active(rate_e rate, logic [3:0] parts, logic [ID_W-1:0] lane);
    return part_active(rate, parts, LanePart[lane]);
  endfunction

  // LOAD SCHEDULE
  // Stream s loads lane 8g+s of group g. At 5G every stream takes every group in turn and
  // streams zeros for an inactive lane. At 2.5G a stream takes only its active lanes, in group
  // order, so the 28 lanes at most of the rate fit into as many blocks as the busiest stream
  // needs (four or five).
  function automatic logic lane_loaded(rate_e rate, logic [3:0] parts, logic [ID_W-1:0] lane);
    return (rate == RATE_5G) || lane_active(rate, parts, lane);
  endfunction

  function automatic logic [Groups-1:0] loaded_groups(rate_e rate, logic [3:0] parts, int stream);
    logic [Groups-1:0] groups;
    for (int group = 0; group < Groups; group++) begin
      groups[group] = lane_loaded(rate, parts, group_lane(GroupW'(group), stream));
    end
    return groups;
  endfunction

  assign block_penultimate = timebase_i.cycle ==
      ((timebase_i.rate == RATE_5G) ? CYCLE_W'(BLOCK_LEN - 2) : CYCLE_W'(2 * BLOCK_LEN - 2));

  // LOAD PHASE
  always_comb begin
    if (timebase_i.rate == RATE_5G) begin
      load_cycle = CYCLE_W'(SLOT_W'(timebase_i.cycle[SLOT_W-1:0] - SLOT_W'(LoadPhase)));
      load_last  = load_cycle == CYCLE_W'(BLOCK_LEN - 1);
    end else begin
      load_cycle = timebase_i.cycle - CYCLE_W'(LoadPhase);
      load_last  = load_cycle == CYCLE_W'(2 * BLOCK_LEN - 1);
    end
  end

  // BLOCK SEQUENCE

  // A stream loads the lowest group it has left, which is cleared at the end of the block.
  always_comb begin
    last_block = (state_q == LoadGroups);
    for (int stream = 0; stream < NUM_RES_STREAMS; stream++) begin
      stream_group[stream] = lowest_group(left_q[stream]);
      left_next[stream] = left_q[stream] & (left_q[stream] - 1'b1);
      last_block &= (left_next[stream] == '0);
    end
  end

  // The job names the lane of stream 0, which has a lane in every load block at both rates.
  assign block_lane = group_lane(lowest_group((state_q == LoadWait) ? left_q[0] : left_next[0]), 0);

  assign tail_last = (rate_q == RATE_5G) ? 2'(TailBlocks5g - 1) : 2'(TailBlocks2g5 - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= LoadIdle;
      rate_q        <= RATE_5G;
      parts_q       <= '0;
      left_q        <= '0;
      tail_q        <= '0;
      job_q         <= '0;
      group_block_q <= 1'b0;
      done_o        <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (abort_i) begin
        state_q       <= LoadIdle;
        job_q         <= '0;
        group_block_q <= 1'b0;
      end else begin
        unique case (state_q)
          LoadIdle: begin
            if (start_i) begin
              state_q <= LoadWait;
              rate_q  <= rate_i;
              parts_q <= echo_parts_i;
              for (int stream = 0; stream < NUM_RES_STREAMS; stream++) begin
                left_q[stream] <= loaded_groups(rate_i, echo_parts_i, stream);
              end
            end
          end

          LoadWait, LoadGroups: begin
            if (load_last) begin
              job_q         <= '0;
              group_block_q <= !last_block;
              if (last_block) begin
                state_q <= LoadTail;
                tail_q  <= '0;
              end else begin
                state_q       <= LoadGroups;
                job_q.restore <= 1'b1;
                job_q.pair    <= LanePair[block_lane];
                job_q.part    <= LanePart[block_lane];
                job_q.epoch   <= TAG_EPOCH_W'(timebase_i.epoch + 1'b1);
                if (state_q == LoadGroups) begin
                  left_q <= left_next;
                end
              end
            end
          end

          // The pass is placed in the last cycle of the block, where the
          // sequencer decides, to save a block of refill wait.
          LoadTail: begin
            if (block_last_i) begin
              tail_q <= tail_q + 1'b1;
            end
            if (block_penultimate && (tail_q == tail_last)) begin
              state_q <= LoadIdle;
              done_o  <= 1'b1;
            end
          end

          default: begin
            state_q <= LoadIdle;
          end
        endcase
      end
    end
  end

  // ROW READS

  assign read_stream = load_cycle[StreamW-1:0];
  assign read_row = load_cycle[StreamW+:2];
  assign read_lane = group_lane(stream_group[read_stream], int'(read_stream));
  assign read_valid = group_block_q && (load_cycle < CYCLE_W'(ReadCycles)) && group_live(
      stream_group[read_stream]
  ) && lane_active(
      rate_q, parts_q, read_lane
  ) && !abort_i;

  assign ram_en_o = read_valid;
  assign ram_addr_o = {read_lane, read_row};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q  <= 1'b0;
      fill_stream_q <= '0;
      fill_row_q    <= '0;
    end else begin
      fill_valid_q  <= read_valid;
      fill_stream_q <= read_stream;
      fill_row_q    <= read_row;
    end
  end

  // STREAM BUFFERS

  // Every stream moves to its next row in the same load cycle (9, 17, 25 and 33). The row
  // shifts sit in the side fields of rows 0 and 1, so they are taken at the second transfer,
  // ahead of the first point of row 1.
  assign transfer = group_block_q && (load_cycle[2:0] == 3'd1) && (load_cycle >= CYCLE_W'(9)) &&
      (load_cycle <= CYCLE_W'(33));
  assign transfer_first = transfer && (load_cycle == CYCLE_W'(9));
  assign transfer_second = transfer && (load_cycle == CYCLE_W'(17));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q          <= '0;
      next_exp_q      <= '0;
      next_extra_q    <= '0;
      stream_extra_q  <= '0;
      current_q       <= '0;
      stream_exp_q    <= '0;
      stream_live_q   <= '0;
      stream_active_q <= '0;
      stream_tag_q    <= '0;
    end else begin
      if (fill_valid_q) begin
        next_q[fill_stream_q] <= ram_rdata_i[PAYLOAD_W-1:0];
        if (fill_row_q == 2'd0) begin
          next_exp_q[fill_stream_q] <= ram_rdata_i[PAYLOAD_W+1+:XF_EXP_W];
          next_extra_q[fill_stream_q][3] <= {1'b0, ram_rdata_i[PAYLOAD_W]};
        end
        if (fill_row_q == 2'd1) begin
          next_extra_q[fill_stream_q][2] <= ram_rdata_i[ROW_W-1-:ROW_SHIFT_W];
          next_extra_q[fill_stream_q][1] <= ram_rdata_i[ROW_W-1-ROW_SHIFT_W-:ROW_SHIFT_W];
          next_extra_q[fill_stream_q][0] <= '0;
        end
      end

      if (transfer_second) begin
        for (int stream = 0; stream < NUM_RES_STREAMS; stream++) begin
          stream_extra_q[stream] <= stream_active_q[stream] ? next_extra_q[stream] : '0;
        end
      end

      if (transfer) begin
        current_q <= next_q;
      end

      if (transfer_first) begin
        for (int stream = 0; stream < NUM_RES_STREAMS; stream++) begin
          logic [ID_W-1:0] lane;
          logic            live;
          logic            active;
          lane   = group_lane(stream_group[stream], stream);
          live   = group_live(stream_group[stream]);
          active = live && lane_active(rate_q, parts_q, lane);
          stream_live_q[stream]      <= live;
          stream_active_q[stream]    <= active;
          stream_exp_q[stream]       <= active ? XF_EXP_W'(next_exp_q[stream] - XF_EXP_W'(4)) : '0;
          stream_tag_q[stream].kind  <= XF_RES_FFT;
          stream_tag_q[stream].pair  <= LanePair[lane];
          stream_tag_q[stream].part  <= LanePart[lane];
          stream_tag_q[stream].epoch <= job_q.epoch;
        end
      end
    end
  end

  // EMISSION

  // Point m carries taps 2m and 2m+1. The transform unit appends the zero half
  // after the point with last set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emitting_q <= 1'b0;
      point_q    <= '0;
      res_q      <= '0;
    end else begin
      logic              emit;
      logic [PointW-1:0] point;
      emit  = 1'b0;
      point = point_q;
      if (abort_i) begin
        emitting_q <= 1'b0;
      end else if (group_block_q && (load_cycle == CYCLE_W'(ResStart - 1))) begin
        emit  = 1'b1;
        point = '0;
        emitting_q <= 1'b1;
        point_q    <= PointW'(1);
      end else if (emitting_q) begin
        emit = 1'b1;
        point_q    <= point_q + 1'b1;
        emitting_q <= point_q != PointW'(LastPoint);
      end

      // A row shifted beyond the record enters the transform that many bits lower, which the
      // four spare bits below the tap hold exactly.
      for (int stream = 0; stream < NUM_RES_STREAMS; stream++) begin
        logic [2*SNAP_TAP_W-1:0] taps;
        logic [ROW_SHIFT_W-1:0] extra;
        logic signed [XF_W-1:0] word_re;
        logic signed [XF_W-1:0] word_im;
        taps = current_q[stream][int'(point[2:0])*2*SNAP_TAP_W+:2*SNAP_TAP_W];
        extra = (point[4:3] == 2'd0) ? '0 : stream_extra_q[stream][point[4:3]];
        word_re = $signed({taps[SNAP_TAP_W-1:0], 4'h0}) >>> extra;
        word_im = $signed({taps[2*SNAP_TAP_W-1:SNAP_TAP_W], 4'h0}) >>> extra;
        res_q[stream] <= '0;
        if (emit && stream_live_q[stream]) begin
          res_q[stream].valid <= 1'b1;
          res_q[stream].first <= point == '0;
          res_q[stream].last  <= point == PointW'(LastPoint);
          res_q[stream].idx   <= point[SLOT_W-1:0];
          res_q[stream].exp   <= stream_exp_q[stream];
          res_q[stream].tag   <= stream_tag_q[stream];
          if (stream_active_q[stream]) begin
            res_q[stream].data.re <= word_re;
            res_q[stream].data.im <= word_im;
          end
        end
      end
    end
  end

  // Row 0 carries the record id beside the exponent
  assign unused_inputs = ^{timebase_i.sym_en, timebase_i.blk_start, ram_rdata_i[ROW_W-1-:ID_W]};

  assign busy_o = state_q != LoadIdle;
  assign job_o = job_q;
  assign res_o = res_q;

  // ASSERTIONS

  `ABT_ASSERT_KNOWN(state_known, state_q)
  `ABT_ASSERT_IMPLY(done_in_last_cycle, done_o, block_last_i)
  `ABT_ASSERT_IMPLY(reads_in_group_blocks, ram_en_o, state_q == LoadGroups)
  `ABT_ASSERT_IMPLY(streams_start_together, emitting_q && (point_q == PointW'(1)),
                    load_cycle == CYCLE_W'(ResStart))
  `ABT_ASSERT_IMPLY(block_has_lane, group_block_q, |stream_live_q || (load_cycle < CYCLE_W'(10)))
  `ABT_ASSERT_IMPLY(group_fits_block, group_block_q,
                    load_cycle != CYCLE_W'(ResStart - 1) || !emitting_q)

endmodule
