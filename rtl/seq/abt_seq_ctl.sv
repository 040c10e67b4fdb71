// Control word of the sequencer state, before its output register.
`include "abt_assert.svh"

module abt_seq_ctl
  import abt_pkg::*;
#(
    parameter int unsigned BlockW = 16
) (
    input  seq_state_e                 state_i,
    input  logic                       entry_i,        // first cycle of state_i
    input  rate_e                      rate_i,
    input  role_e                      role_i,
    input  logic       [          3:0] echo_parts_i,
    input  logic       [   BlockW-1:0] blocks_i,       // blocks since entry
    input  logic                       reconverge_i,   // DATA entered from RESTORE
    input  logic                       loading_i,      // restore load not yet passed
    input  logic                       load_abort_i,   // RESTORE left before the load passed
    input  logic                       frozen_i,       // capture running or stop
    input  logic                       con_hold_i,     // no constraint launch ahead of a capture
    input  logic       [NUM_PAIRS-1:0] pair_freeze_i,
    input  gear_t      [NUM_GEARS-1:0] gear_i,
    input  logic       [          7:0] agc_blocks_i,
    output ctl_t                       ctl_o,
    output logic                       agc_average_o   // gain sample joins the held average
);

  // A restored set is a tracked set, so after a restore every loop runs one
  // binary step coarser than shift_track for the first ReconvergeBlocks blocks of
  // DATA and then tracks. The training gears are not used there, because the cancellers'
  // steps are for the training error and the equalizer's shift1 leaves gradient
  // noise for far longer than the recovery window.
  localparam int unsigned ReconvergeBlocks = 16;

  // The AGC holds the mean of its gain over the last blocks of its window, because the last
  // gear alone leaves one draw of a noisy loop. The average spans a power of two of blocks
  // in the second half of the window, after the loop has pulled in from silence or a clamp,
  // and the converter takes it when agc_average falls.
  localparam int unsigned AgcAverageMaxBlocks = 32;

  function automatic logic [5:0] agc_average_blocks(logic [7:0] agc_blocks);
    if (agc_blocks >= 8'(2 * AgcAverageMaxBlocks)) return 6'(AgcAverageMaxBlocks);
    if (agc_blocks >= 8'd32) return 6'd16;
    if (agc_blocks >= 8'd16) return 6'd8;
    if (agc_blocks >= 8'd8) return 6'd4;
    if (agc_blocks >= 8'd4) return 6'd2;
    if (agc_blocks >= 8'd2) return 6'd1;
    return '0;
  endfunction

  function automatic logic [4:0] gear_shift(
      logic [4:0] shift0, logic [4:0] shift1, logic [4:0] shift_track, logic [7:0] dur0,
      logic [BlockW-1:0] blocks, logic data, logic reconverge);
    if (data) begin
      if (reconverge && (blocks < BlockW'(ReconvergeBlocks)) && (shift_track != '0)) begin
        return shift_track - 5'd1;
      end
      return shift_track;
    end
    return (blocks < (BlockW'(dur0) << 4)) ? shift0 : shift1;
  endfunction

  always_comb begin
    logic       frozen_all;
    logic       slave;
    logic       agc_window;
    logic [5:0] average_blocks;

    frozen_all       = frozen_i || (state_i == ST_RESTORE);
    slave            = role_i == ROLE_SLAVE;

    ctl_o            = '0;
    ctl_o.state      = state_i;
    ctl_o.rate       = rate_i;
    ctl_o.role       = role_i;
    ctl_o.echo_parts = echo_parts_i;
    ctl_o.err_src    = ERR_CANCELLED;
    ctl_o.tim_mode   = TIM_OFF;
    agc_window       = 1'b0;

    for (int gear = 0; gear < NUM_GEARS; gear++) begin
      logic [4:0] shift;
      shift = gear_shift(
        gear_i[gear].shift0,
        gear_i[gear].shift1,
        gear_i[gear].shift_track,
        gear_i[gear].dur0,
        blocks_i,
        state_i == ST_DATA,
        reconverge_i
      );
      unique case (gear_e'(gear))
        GEAR_ECHO: ctl_o.mu_echo = shift;
        GEAR_NEXT: ctl_o.mu_next = shift;
        GEAR_FFE:  ctl_o.mu_ffe = shift;
        GEAR_DFE:  ctl_o.mu_dfe = shift;
        GEAR_TKP:  ctl_o.tim_kp = shift;
        GEAR_TKI:  ctl_o.tim_ki = shift;
        default:   ctl_o.mu_agc = shift;
      endcase
    end

    // Echo keeps its second gear while the NEXT partitions train.
    if (state_i == ST_NEXT) begin
      ctl_o.mu_echo = gear_i[GEAR_ECHO].shift1;
    end

    // The timing loop tracks with the gear of DATA from EXCHANGE on. EXCHANGE is shorter than the
    // first gear, and with the DFE frozen since the export the phase noise of that gear reached
    // the slicers of every pair of a 2.5G slave.
    // The equalizer tracks there too. A restarted schedule put a converged FFE back on its first
    // gear, whose excursions on the 100 m channel at 2.5G carried a pair into DATA with wrong
    // PAM16 decisions.
    if (state_i == ST_EXCHANGE) begin
      ctl_o.tim_kp = gear_i[GEAR_TKP].shift_track;
      ctl_o.tim_ki = gear_i[GEAR_TKI].shift_track;
      ctl_o.mu_ffe = gear_i[GEAR_FFE].shift_track;
      ctl_o.mu_dfe = gear_i[GEAR_DFE].shift_track;
    end

    unique case (state_i)
      ST_IDLE: begin
        ctl_o.tx_silent = 1'b1;
      end
      ST_LISTEN: begin
        ctl_o.tx_silent = 1'b1;
        if (slave) begin
          agc_window      = 1'b1;
          ctl_o.dc_adapt  = 1'b1;
          ctl_o.ffe_adapt = 1'b1;
          ctl_o.dfe_adapt = 1'b1;
          ctl_o.tim_mode  = TIM_ACQUIRE;
        end
      end
      ST_AGC: begin
        ctl_o.dc_adapt = 1'b1;
        ctl_o.tim_mode = slave ? TIM_HOLD_FREQ : TIM_OFF;
      end
      ST_ECHO: begin
        ctl_o.echo_adapt = 1'b1;
        ctl_o.tim_mode   = slave ? TIM_HOLD_FREQ : TIM_OFF;
      end
      ST_NEXT: begin
        ctl_o.echo_adapt = 1'b1;
        ctl_o.next_adapt = 1'b1;
        ctl_o.tim_mode   = slave ? TIM_HOLD_FREQ : TIM_OFF;
      end
      ST_SILENT: begin
        ctl_o.tx_silent = 1'b1;
      end
      ST_TIMING: begin
        agc_window      = 1'b1;
        ctl_o.ffe_adapt = 1'b1;
        ctl_o.dfe_adapt = 1'b1;
        // Pair A's decisions can be wrong early in this state. A loop that
        // tracked on them ran its frequency to the limit, so the slave keeps
        // its LISTEN frequency here. Its phase has drifted on that frequency since
        // LISTEN, by up to 0.3 UI, so the proportional path pulls it back
        // before the equalizers of the other pairs train.
        if (slave) begin
          ctl_o.tim_mode = TIM_PHASE;
        end
      end
      ST_EQ, ST_EXCHANGE: begin
        ctl_o.ffe_adapt = 1'b1;
        ctl_o.dfe_adapt = 1'b1;
        ctl_o.tim_mode  = slave ? TIM_TRACK : TIM_OFF;
      end
      ST_DATA: begin
        ctl_o.dc_adapt   = 1'b1;
        ctl_o.echo_adapt = 1'b1;
        ctl_o.next_adapt = 1'b1;
        ctl_o.ffe_adapt  = 1'b1;
        ctl_o.err_src    = ERR_SLICER;
        ctl_o.tim_mode   = slave ? TIM_TRACK : TIM_OFF;
      end
      ST_RESTORE: begin
        ctl_o.err_src  = ERR_SLICER;
        ctl_o.tim_mode = slave ? TIM_HOLD_FREQ : TIM_OFF;
      end
      default: begin
        ctl_o.tx_silent = 1'b1;
      end
    endcase

    // AGC window and its average
    average_blocks = agc_average_blocks(agc_blocks_i);
    ctl_o.agc_adapt = agc_window && (blocks_i < BlockW'(agc_blocks_i));
    agc_average_o = ctl_o.agc_adapt && (average_blocks != '0) &&
        (blocks_i >= BlockW'(agc_blocks_i) - BlockW'(average_blocks));

    // Every loop stays frozen from a capture boundary until the capture ends,
    // and in the cycle before a stop enters IDLE.
    if (frozen_all) begin
      ctl_o.dc_adapt = 1'b0;
      ctl_o.agc_adapt = 1'b0;
      agc_average_o = 1'b0;
      ctl_o.echo_adapt = 1'b0;
      ctl_o.next_adapt = 1'b0;
      ctl_o.ffe_adapt = 1'b0;
      ctl_o.dfe_adapt = 1'b0;
      if (ctl_o.tim_mode != TIM_OFF) begin
        ctl_o.tim_mode = TIM_HOLD_FREQ;
      end
    end
    ctl_o.freeze = frozen_all ? '1 : pair_freeze_i;
    ctl_o.restore_paths = loading_i;
    ctl_o.restore_abort = load_abort_i;
    ctl_o.con_hold = con_hold_i;

    // Entry pulses
    if (entry_i) begin
      ctl_o.pipe_restart = (state_i == ST_LISTEN) || (state_i == ST_AGC);
      ctl_o.thp_disarm   = (state_i == ST_IDLE) || (state_i == ST_LISTEN) || (state_i == ST_AGC);
      ctl_o.dfe_export   = state_i == ST_EXCHANGE;
    end
  end

  // ASSERTIONS
  // A gear schedule runs up to 16 * 510 blocks.
  `ABT_STATIC_ASSERT(BlockW >= 13, "abt_seq_ctl: BlockW too narrow for the gear schedules")

endmodule
