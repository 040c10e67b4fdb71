// Partition map and sweep timing shared by the filter bank and the coefficient update.
package abt_canc_pkg;

  import abt_pkg::*;

  // SWEEP TIMING
  localparam int unsigned COEF_LAG = 3;  // cycles from the FDL read data to the coefficient read data
  // The transform word has room for a constant TX block, and random data peaks about four
  // bits below that, so a stored spectrum drops one LSB and saturates rather than dropping two.
  localparam int unsigned SPEC_DROP = 1;  // LSBs dropped when a spectrum is stored
  localparam int unsigned GRAD_LANES_PER_PAIR = NUM_GRAD_LANES / NUM_PAIRS;

  // CONSTRAINT STREAMS
  // The correction of a converged partition lies far below 2^-16, so the constraint streams
  // carry their exponent plus this bias to keep it inside the 5-bit field.
  localparam int signed CON_EXP_BIAS = 16;

  // STORED SPECTRUM
  // Rounds a transform output component to the stored width, half up, saturating.
  function automatic logic signed [SPEC_W-1:0] spec_round(logic signed [XF_W-1:0] value);
    logic signed [XF_W:0] rounded;
    rounded = (XF_W + 1)'(value) + (XF_W + 1)'(1 <<< (SPEC_DROP - 1));
    rounded = rounded >>> SPEC_DROP;
    if (rounded > (XF_W + 1)'((1 <<< (SPEC_W - 1)) - 1)) begin
      return SPEC_W'((1 <<< (SPEC_W - 1)) - 1);
    end
    if (rounded < -(XF_W + 1)'(1 <<< (SPEC_W - 1))) begin
      return SPEC_W'(1 <<< (SPEC_W - 1));
    end
    return SPEC_W'(rounded);
  endfunction

  // PARTITION MAP
  function automatic bit part_is_echo(int unsigned part);
    return part < PART_NEXT_BASE;
  endfunction

  // TX pair whose spectrum feeds partition part of receive pair pair
  function automatic int unsigned part_source(int unsigned pair, int unsigned part);
    int unsigned source_rank;
    if (part_is_echo(part)) begin
      return pair;
    end
    source_rank = (part - PART_NEXT_BASE) >> $clog2(NUM_NEXT_PER_SRC);
    return (source_rank < pair) ? source_rank : source_rank + 1;
  endfunction

  // Block delay of the spectrum that partition part multiplies
  function automatic int unsigned part_delay(int unsigned part);
    if (part_is_echo(part)) begin
      return part;
    end
    return (part - PART_NEXT_BASE) & (NUM_NEXT_PER_SRC - 1);
  endfunction

  // Echo partitions in use. A 2.5G partition spans two 5G ones, so ceil(echo_parts / 2) covers
  // the same cable span as echo_parts does at 5G.
  function automatic logic [4:0] active_echo_parts(rate_e rate, logic [3:0] echo_count);
    if (rate == RATE_2G5) begin
      return ({1'b0, echo_count} + 5'd1) >> 1;
    end
    return {1'b0, echo_count};
  endfunction

  // Partitions in use for a rate and an echo partition count, lane = pair*14 + partition
  function automatic logic [NUM_LANES-1:0] active_lanes(rate_e rate, logic [3:0] echo_count);
    logic [4:0] echo_parts;
    echo_parts = active_echo_parts(rate, echo_count);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int part = 0; part < NUM_PARTS; part++) begin
        if (part_is_echo(part)) begin
          active_lanes[pair*NUM_PARTS+part] = 5'(part) < echo_parts;
        end else begin
          active_lanes[pair*NUM_PARTS+part] = (rate == RATE_5G) || (part_delay(part) == 0);
        end
      end
    end
  endfunction

  // Gradient lane of a receive pair that serves partition part
  function automatic int unsigned part_grad_lane(int unsigned part);
    if (part >= PART_NEXT_BASE) begin
      return part - PART_NEXT_BASE;
    end
    return (part < GRAD_LANES_PER_PAIR - 1) ? part : GRAD_LANES_PER_PAIR - 1;
  endfunction

  // The two partitions of a gradient lane, in the order of block parity
  function automatic int unsigned grad_lane_part(int unsigned lane, bit second);
    if (lane == GRAD_LANES_PER_PAIR - 1) begin
      return second ? NUM_ECHO_PARTS - 1 : NUM_ECHO_PARTS - 2;
    end
    return second ? PART_NEXT_BASE + lane : lane;
  endfunction

  localparam int unsigned LANE_W = $clog2(NUM_LANES);

  // First lane of mask at or after start, wrapping, with a found flag on top
  function automatic logic [LANE_W:0] lane_first_from(logic [NUM_LANES-1:0] mask,
                                                      logic [LANE_W-1:0] start);
    logic [NUM_LANES-1:0] rotated;
    logic [ LANE_W-1:0] offset_found;
    logic [   LANE_W:0] lane;
    rotated      = NUM_LANES'({mask, mask} >> start);
    offset_found = '0;
    for (int offset = NUM_LANES - 1; offset >= 0; offset--) begin
      if (rotated[offset]) begin
        offset_found = LANE_W'(offset);
      end
    end
    lane = (LANE_W + 1)'(start) + (LANE_W + 1)'(offset_found);
    if (lane >= (LANE_W + 1)'(NUM_LANES)) begin
      lane = lane - (LANE_W + 1)'(NUM_LANES);
    end
    return {|rotated, LANE_W'(lane)};
  endfunction

  // COEFFICIENT LANE SELECT
  // A lane past the last one selects zero.
  function automatic coef_cplx_t lane_coef(coef_word_t word, logic [LANE_W-1:0] lane);
    lane_coef = '0;
    for (int index = 0; index < NUM_LANES; index++) begin
      if (lane == LANE_W'(index)) begin
        lane_coef = word[index];
      end
    end
  endfunction

  // SWEEP PIPELINE
  // Stage 0 is the TX spectrum slot as it arrives and stage n the same slot n cycles later.
  // The filter bank keeps the pipeline and the update reads its registered stages 1 and up.
  localparam int unsigned SWEEP_STAGES = COEF_LAG + 1;

  typedef struct packed {
    logic                   valid;
    logic                   first;
    logic                   last;
    logic [SLOT_W-1:0]      slot;
    logic [TAG_EPOCH_W-1:0] epoch;
  } sweep_stage_t;

  typedef sweep_stage_t [SWEEP_STAGES:1] sweep_t;

endpackage
