// Converter interface testbench with a slot-level model of every path.
module tb_abt_conv;
  import abt_pkg::*;

  localparam int TimeoutCycles = 600000;
  localparam int MaxReports = 20;
  localparam int DcFrac = DC_W - ADC_W;
  localparam int DcAccFrac = 18;
  localparam int DcShift = 12;
  localparam int DcShiftData = 16;
  localparam int DcShiftTrim = 12;
  localparam longint DcAccMax = (longint'(1) <<< (ADC_W + DcAccFrac - 1)) - 1;
  localparam int GainExtra = 12;
  localparam int GainAccFrac = 9 + GainExtra;
  localparam longint GainAccMax = (longint'(1) <<< (AGC_W + GainExtra)) - 1;
  localparam int EqShift = R_FRAC + 9 + 6 - EQ_FRAC;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  always #1.25ns clk = !clk;

  // DUT
  timebase_t                            timebase;
  ctl_t                                 ctl;
  logic                                 agc_average;
  cfg_t                                 cfg;
  logic      [NUM_PAIRS-1:0][ADC_W-1:0] adc;
  logic      [NUM_PAIRS-1:0][ RX_W-1:0] rx;
  logic                                 rx_valid;
  logic      [NUM_PAIRS-1:0]            clip;
  logic      [NUM_PAIRS-1:0][  R_W-1:0] r;
  logic                                 r_valid;
  logic      [NUM_PAIRS-1:0][EQ_IN_W-1:0] eq;
  logic                                 eq_valid;
  logic      [NUM_PAIRS-1:0][DAC_W-1:0] tx_v;
  logic                                 tx_valid;
  logic      [NUM_PAIRS-1:0][DAC_W-1:0] dac;
  logic                                 strobe;
  logic      [NUM_PAIRS-1:0][AGC_W-1:0] gain;
  logic      [NUM_PAIRS-1:0][ DC_W-1:0] dc;
  logic      [NUM_PAIRS-1:0][  R_W-1:0] dc_fine;
  logic      [NUM_PAIRS-1:0][ DC_W-1:0] dc_removed;
  logic                                 load;
  logic      [NUM_PAIRS-1:0][AGC_W-1:0] load_gain;
  logic      [NUM_PAIRS-1:0][ DC_W-1:0] load_dc;

  abt_conv u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .timebase_i     (timebase),
      .ctl_i          (ctl),
      .agc_average_i  (agc_average),
      .cfg_i          (cfg),
      .adc_data_i     (adc),
      .rx_o           (rx),
      .rx_valid_o     (rx_valid),
      .clip_o         (clip),
      .r_i            (r),
      .r_valid_i      (r_valid),
      .eq_o           (eq),
      .eq_valid_o     (eq_valid),
      .tx_v_i         (tx_v),
      .tx_valid_i     (tx_valid),
      .dac_data_o     (dac),
      .conv_strobe_o  (strobe),
      .agc_gain_o     (gain),
      .dc_offset_o    (dc),
      .dc_fine_o      (dc_fine),
      .dc_removed_o   (dc_removed),
      .load_i         (load),
      .load_agc_gain_i(load_gain),
      .load_dc_i      (load_dc)
  );

  // DRIVER KNOBS
  rate_e                      rate_knob = RATE_5G;
  int                         dc_offset_knob                   [NUM_PAIRS];
  int                         adc_amplitude = 300;
  int                         rail_permille = 0;
  int                         r_amplitude = 200;  // in ADC LSB
  int                         r_valid_permille = 1000;
  logic                       r_residual_knob = 1'b0;  // r is the offset left over, plus noise
  logic                       dc_adapt_knob = 1'b0;
  seq_state_e                 state_knob = ST_IDLE;
  logic                       agc_adapt_knob = 1'b0;
  logic                       agc_average_knob = 1'b0;
  logic                       silent_knob = 1'b0;
  logic       [NUM_PAIRS-1:0] freeze_knob = '0;
  int                         mu_knob = 10;
  int                         load_permille = 0;
  int                         restart_permille = 0;  // entry pulses of LISTEN or AGC
  role_e                      role_knob = ROLE_MASTER;
  int                         reset_cycles = 0;
  int                         tb_cycle = 0;
  int                         tb_len = BLOCK_LEN;

  // MODEL STATE, one register per DUT stage
  longint                     m_dc_acc                         [NUM_PAIRS];
  longint                     m_dc_applied                     [NUM_PAIRS];
  int                         m_dc_fine                        [NUM_PAIRS];
  int                         m_fine_count;  // symbols of DATA, modulo 1024
  int                         m_adc                            [NUM_PAIRS];
  logic                       m_rail                           [NUM_PAIRS];
  int                         m_rx                             [NUM_PAIRS];
  logic                       m_clip                           [NUM_PAIRS];
  longint                     m_product                        [NUM_PAIRS];
  int                         m_eq                             [NUM_PAIRS];
  longint                     m_err                            [NUM_PAIRS];
  longint                     m_gain_acc                       [NUM_PAIRS];
  longint                     m_average_sum                    [NUM_PAIRS];
  longint                     m_average_count;
  logic                       m_average_seen;
  int                         m_dac                            [NUM_PAIRS];
  logic                       m_product_valid;
  logic                       m_eq_valid;
  logic                       m_err_valid;

  // RESULTS
  int                         errors = 0;
  int                         checks = 0;
  int                         clips_seen = 0;
  int                         saturations = 0;
  int                         loads_seen = 0;
  int                         gain_moves = 0;
  int                         gain_clamps = 0;
  int                         eq_saturations = 0;
  int                         eq_beyond_s4 = 0;  // unsaturated eq samples outside s4.11
  int                         fine_seen = 0;
  int                         fine_held = 0;
  int                         fine_rate_steps = 0;  // fine steps seen by the DATA rate check
  int                         applied_held = 0;
  int                         trim_moves = 0;
  int                         settles = 0;
  int                         frozen_settles = 0;
  int                         cut_means = 0;  // windows cut short to a power of two
  int                         cut_lasts = 0;  // windows cut short to another count

  function automatic void fail(input string msg);
    errors++;
    if (errors <= MaxReports) begin
      $display("ERROR at %0t: %s", $time, msg);
    end
  endfunction

  function automatic longint floor_div(input longint a, input longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) begin
      q = q - 1;
    end
    return q;
  endfunction

  function automatic longint clamp(input longint value, input longint low, input longint high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  function automatic int gain_of(input longint acc);
    return int'(acc >>> GainExtra);
  endfunction

  function automatic void model_reset();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      m_dc_acc[p] = 0;
      m_dc_applied[p] = 0;
      m_dc_fine[p] = 0;
      m_adc[p] = 0;
      m_rail[p] = 1'b0;
      m_rx[p] = 0;
      m_clip[p] = 1'b0;
      m_product[p] = 0;
      m_eq[p] = 0;
      m_err[p] = 0;
      m_gain_acc[p] = longint'(1) <<< GainAccFrac;
      m_average_sum[p] = 0;
      m_dac[p] = 0;
    end
    m_average_count = 0;
    m_average_seen = 1'b0;
    m_fine_count = 0;
    m_product_valid = 1'b0;
    m_eq_valid = 1'b0;
    m_err_valid = 1'b0;
  endfunction

  // DRIVER
  abt_rand_pkg::abt_rand drive_draws = new("driver");
  abt_rand_pkg::abt_rand scenario_draws = new("scenario");

  always @(negedge clk) begin
    int value;
    int r_whole;

    tb_cycle = tb_cycle + 1;
    if (tb_cycle >= tb_len) begin
      tb_cycle = 0;
      timebase.epoch = timebase.epoch + 1'b1;
      timebase.rate = rate_knob;
      tb_len = (rate_knob == RATE_5G) ? BLOCK_LEN : 2 * BLOCK_LEN;
    end
    timebase.cycle = CYCLE_W'(tb_cycle);
    timebase.blk_start = (tb_cycle == 0);
    timebase.sym_en = (timebase.rate == RATE_5G) || (tb_cycle % 2 == 0);

    if (reset_cycles > 0) begin
      rst_n = 1'b0;
      reset_cycles--;
    end else begin
      rst_n = 1'b1;
    end

    ctl = '0;
    ctl.state = state_knob;
    ctl.role = role_knob;
    ctl.dc_adapt = dc_adapt_knob;
    ctl.agc_adapt = agc_adapt_knob;
    agc_average = agc_average_knob;
    ctl.tx_silent = silent_knob;
    ctl.freeze = freeze_knob;
    ctl.mu_agc = 5'(mu_knob);
    ctl.pipe_restart = (int'(drive_draws.range(999)) < restart_permille);

    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (int'(drive_draws.range(999)) < rail_permille) begin
        value = drive_draws.range(1) ? 2047 : -2048;
      end else begin
        value = dc_offset_knob[p] + int'(drive_draws.range(2 * adc_amplitude)) - adc_amplitude;
        value = int'(clamp(value, -2048, 2047));
      end
      adc[p] = ADC_W'(value);
      // two statements, since a simulator may take the operands in either order
      r_whole = int'(drive_draws.range(2 * r_amplitude)) - r_amplitude;
      r[p] = R_W'(r_whole * (1 << R_FRAC) + int'(drive_draws.range((1 << R_FRAC) - 1)));
      // the residual of a cancelled signal: the offset less what is removed, and noise with
      // its mean of 15/32 LSB taken out
      if (r_residual_knob) begin
        r[p] = R_W'(clamp(longint'($signed(r[p])) + 16 * dc_offset_knob[p]
                          - longint'($signed(dc_removed[p])) - 8, -32768, 32767));
      end
      tx_v[p] = DAC_W'(drive_draws.next32());
      load_gain[p] = AGC_W'(drive_draws.next32());
      load_dc[p] = DC_W'(drive_draws.next32());
    end
    r_valid = timebase.sym_en && (int'(drive_draws.range(999)) < r_valid_permille);
    tx_valid = timebase.sym_en && (drive_draws.range(15) != 0);
    load = (int'(drive_draws.range(999)) < load_permille);
  end

  // MODEL AND CHECKER
  always @(posedge clk) begin
    longint dc_round;
    longint dc_nearest;
    longint dc_rest;
    longint diff;
    longint load_applied;
    longint load_fine;
    longint rounded;
    longint magnitude;
    longint step;
    int     shift;
    int     band;
    logic   agc_on;
    logic   trim_on;

    if (!rst_n) begin
      model_reset();
    end else begin
      // Outputs of this cycle
      checks++;
      if (strobe !== timebase.sym_en || rx_valid !== timebase.sym_en) begin
        fail("strobe or rx_valid_o differs from the symbol enable");
      end
      if (eq_valid !== (m_eq_valid && timebase.sym_en)) begin
        fail($sformatf("eq_valid_o %0b", eq_valid));
      end
      for (int p = 0; p < NUM_PAIRS; p++) begin
        if (int'($signed(rx[p])) != m_rx[p]) begin
          fail($sformatf("rx_o pair %0d: %0d, expected %0d", p, $signed(rx[p]), m_rx[p]));
        end
        if (clip[p] !== m_clip[p]) begin
          fail($sformatf("clip_o pair %0d: %0b, expected %0b", p, clip[p], m_clip[p]));
        end
        if (int'($signed(eq[p])) != m_eq[p]) begin
          fail($sformatf("eq_o pair %0d: %0d, expected %0d", p, $signed(eq[p]), m_eq[p]));
        end
        if (int'(gain[p]) != gain_of(m_gain_acc[p])) begin
          fail($sformatf(
               "agc_gain_o pair %0d: %0d, expected %0d", p, gain[p], gain_of(m_gain_acc[p])));
        end
        if (longint'($signed(dc[p])) != (m_dc_acc[p] >>> (DcAccFrac - DcFrac))) begin
          fail($sformatf("dc_offset_o pair %0d: %0d", p, $signed(dc[p])));
        end
        if (int'($signed(dc_fine[p])) != m_dc_fine[p]) begin
          fail($sformatf(
               "dc_fine_o pair %0d: %0d, expected %0d", p, $signed(dc_fine[p]), m_dc_fine[p]));
        end
        if (longint'($signed(dc_removed[p])) !=
            clamp(16 * m_dc_applied[p] + m_dc_fine[p], -32768, 32767)) begin
          fail($sformatf("dc_removed_o pair %0d: %0d, expected %0d", p, $signed(dc_removed[p]),
                         16 * m_dc_applied[p] + m_dc_fine[p]));
        end
        if (int'($signed(dac[p])) != m_dac[p]) begin
          fail($sformatf("dac_data_o pair %0d: %0d, expected %0d", p, $signed(dac[p]), m_dac[p]));
        end
        clips_seen += int'(clip[p] && timebase.sym_en);
      end

      // Next state, every stage from the old values
      for (int p = 0; p < NUM_PAIRS; p++) begin
        longint old_gain;
        longint old_dc;
        longint old_sum;
        logic   settle;
        logic   gain_restart;
        old_gain = m_gain_acc[p];
        old_dc   = m_dc_acc[p];
        agc_on   = ctl.agc_adapt && !ctl.freeze[p];
        trim_on  = (ctl.state inside {ST_ECHO, ST_NEXT}) && r_valid && !ctl.freeze[p];
        band     = (ctl.state inside {ST_ECHO, ST_NEXT}) ? 0 : 16;
        // The held gain is the mean of the gain codes over the averaging window.
        old_sum = m_average_sum[p];
        // taken as the window ends, and only over a power of two of symbols, frozen or not
        // training starts from a gain of 1.0, except in a slave's AGC after its LISTEN window
        gain_restart = !load && ctl.pipe_restart && ((ctl.state == ST_LISTEN) ||
            ((ctl.state == ST_AGC) && (ctl.role == ROLE_MASTER)));
        settle = !load && !gain_restart && m_average_seen && !agc_average &&
            (m_average_count != 0) && ((m_average_count & (m_average_count - 1)) == 0);
        if (!agc_average) begin
          m_average_sum[p] = 0;
        end else if (timebase.sym_en) begin
          m_average_sum[p] += longint'(gain_of(old_gain));
        end
        if (settle) begin
          m_gain_acc[p] = (old_sum <<< GainExtra) / m_average_count;
          settles++;
          frozen_settles += int'(ctl.freeze[p]);
        end
        if (gain_restart) m_gain_acc[p] = longint'(1) <<< GainAccFrac;
        if (load) begin
          m_gain_acc[p] = longint'(load_gain[p]) <<< GainExtra;
          m_dc_acc[p]   = longint'($signed(load_dc[p])) <<< (DcAccFrac - DcFrac);
          load_applied = floor_div(longint'($signed(load_dc[p])), 16);
          load_fine    = longint'($signed(load_dc[p])) - 16 * load_applied;
          loads_seen++;
        end else if (ctl.pipe_restart && ctl.state == ST_AGC) begin
          m_dc_acc[p] = 0;
        end
        if (timebase.sym_en) begin
          dc_round = floor_div(old_dc + (1 << (DcAccFrac - 1)), longint'(1) <<< DcAccFrac);
          dc_nearest = floor_div(old_dc + (1 << (DcAccFrac - DcFrac - 1)),
                                 longint'(1) <<< (DcAccFrac - DcFrac));
          // The whole-LSB offset is held from ECHO on, and a load sets it (below).
          if (load) begin
            diff = longint'(m_adc[p]) - ((ctl.state inside {ST_IDLE, ST_LISTEN, ST_AGC}) ?
                                         dc_round : m_dc_applied[p]);
          end else if (ctl.state != ST_DATA && !(ctl.state inside {ST_IDLE, ST_LISTEN, ST_AGC}))
          begin
            diff = longint'(m_adc[p]) - m_dc_applied[p];
            dc_rest = dc_nearest - 16 * m_dc_applied[p] - m_dc_fine[p];
            if (dc_rest > band && m_dc_fine[p] < 32767) m_dc_fine[p]++;
            else if (dc_rest < -band && m_dc_fine[p] > -32768) m_dc_fine[p]--;
          end else if (ctl.state == ST_DATA) begin
            diff = longint'(m_adc[p]) - m_dc_applied[p];
            // the fine offset steps by one towards the rest of the estimate outside a band,
            // only on every 1024th symbol of DATA
            dc_rest = dc_nearest - 16 * m_dc_applied[p] - m_dc_fine[p];
            if (m_fine_count == 0) begin
              if (dc_rest > 16 && m_dc_fine[p] < 32767) m_dc_fine[p]++;
              else if (dc_rest < -16 && m_dc_fine[p] > -32768) m_dc_fine[p]--;
            end
            fine_seen += int'(m_dc_fine[p] != 0);
            fine_held += int'(dc_rest != 0 && dc_rest >= -16 && dc_rest <= 16);
            applied_held += int'(dc_round != m_dc_applied[p]);
          end else begin
            diff = longint'(m_adc[p]) - dc_round;
            m_dc_applied[p] = dc_round;
            m_dc_fine[p] = 0;
          end
          m_rx[p] = int'(clamp(diff, -2048, 2047));
          saturations += int'(diff != m_rx[p]);
          m_clip[p] = m_rail[p];
          if (!load && !(ctl.pipe_restart && ctl.state == ST_AGC) && trim_on) begin
            m_dc_acc[p] = clamp(old_dc + longint'($signed(r[p])) *
                                (longint'(1) <<< (DcAccFrac - R_FRAC - DcShiftTrim)),
                                -DcAccMax - 1, DcAccMax);
            trim_moves += int'(m_dc_acc[p] != old_dc);
          end else if (!load && !(ctl.pipe_restart && ctl.state == ST_AGC) && ctl.dc_adapt) begin
            shift = (ctl.state == ST_DATA) ? DcShiftData : DcShift;
            m_dc_acc[p] = old_dc - floor_div(old_dc, longint'(1) <<< shift) +
                longint'(m_adc[p]) * (longint'(1) <<< (DcAccFrac - shift));
          end
          m_adc[p]  = int'($signed(adc[p]));
          m_rail[p] = (m_adc[p] == 2047) || (m_adc[p] == -2048);

          if (!load && !gain_restart && !settle && m_err_valid && agc_on) begin
            step = floor_div(m_err[p] * (1 << (GainAccFrac - EQ_FRAC)), longint'(1) <<< ctl.mu_agc);
            m_gain_acc[p] = clamp(old_gain + step, 0, GainAccMax);
            gain_moves++;
            gain_clamps += int'(m_gain_acc[p] != old_gain + step);
          end
          magnitude = (m_eq[p] < 0) ? -m_eq[p] : m_eq[p];
          m_err[p]  = longint'(cfg.agc_target) * (1 << (EQ_FRAC - 8)) - magnitude;
          rounded   = floor_div(m_product[p] + (1 << (EqShift - 1)), 1 << EqShift);
          m_eq[p]   = int'(clamp(rounded, -65536, 65535));
          eq_saturations += int'(rounded != m_eq[p]);
          eq_beyond_s4 += int'((rounded == m_eq[p]) && (rounded > 32767 || rounded < -32768));
          m_product[p] = longint'($signed(r[p])) * longint'(gain_of(old_gain));
          m_dac[p] = (tx_valid && !ctl.tx_silent) ? int'($signed(tx_v[p])) : 0;
        end
        if (load) begin
          m_dc_applied[p] = load_applied;
          m_dc_fine[p] = load_fine;
        end
      end
      if (timebase.sym_en) begin
        m_fine_count = (ctl.state == ST_DATA) ? (m_fine_count + 1) % 1024 : 0;
      end
      m_average_seen = agc_average;
      if (!agc_average) begin
        m_average_count = 0;
      end else if (timebase.sym_en) begin
        m_average_count++;
      end
      if (timebase.sym_en) begin
        m_err_valid = m_eq_valid;
        m_eq_valid = m_product_valid;
        m_product_valid = r_valid;
      end
    end
  end

  // BEHAVIOURAL CHECKS
  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic check_dc_converged();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      int offset;
      offset = int'($signed(dc[p])) >>> DcFrac;
      if ((offset - dc_offset_knob[p] > 8) || (dc_offset_knob[p] - offset > 8)) begin
        fail($sformatf("DC of pair %0d settled at %0d, offset %0d", p, offset, dc_offset_knob[p]));
      end
    end
  endtask

  // Rate of the fine offset in DATA, from the outputs alone. Each pair's F must step by one
  // at most once per 1024 symbols, and keep stepping about that often while the estimate
  // lies more than one LSB from the removed offset.
  task automatic check_fine_rate(input rate_e rate, input int count);
    int                            per_symbol;
    int                            rest;
    int                            since   [NUM_PAIRS];
    int                            steps   [NUM_PAIRS];
    int                            outside [NUM_PAIRS];
    logic [NUM_PAIRS-1:0][R_W-1:0] last;
    per_symbol = (rate == RATE_5G) ? 1 : 2;
    @(negedge clk);
    last = dc_fine;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      since[p] = 1024 * per_symbol;
      steps[p] = 0;
      outside[p] = 0;
    end
    repeat (count) begin
      @(negedge clk);
      for (int p = 0; p < NUM_PAIRS; p++) begin
        // dc_offset_o is the floor of the estimate in s11.4, so allow 1/16 LSB
        rest = int'($signed(dc[p])) - int'($signed(dc_removed[p]));
        outside[p] += int'(rest > 17 || rest < -17);
        since[p]++;
        if (dc_fine[p] != last[p]) begin
          if (since[p] < 1024 * per_symbol) begin
            fail($sformatf("fine offset of pair %0d stepped %0d cycles after its last step in DATA",
                           p, since[p]));
          end
          if (int'($signed(dc_fine[p])) - int'($signed(last[p])) != 1
              && int'($signed(last[p])) - int'($signed(dc_fine[p])) != 1) begin
            fail($sformatf("fine offset of pair %0d moved from %0d to %0d in DATA", p,
                           $signed(last[p]), $signed(dc_fine[p])));
          end
          steps[p]++;
          since[p] = 0;
        end
      end
      last = dc_fine;
    end
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (outside[p] < 4096 * per_symbol) begin
        fail($sformatf("estimate of pair %0d left the band for only %0d cycles of DATA", p,
                       outside[p]));
      end
      if (steps[p] < outside[p] / (1024 * per_symbol) - 1) begin
        fail($sformatf("fine offset of pair %0d took %0d steps in %0d cycles outside the band",
                       p, steps[p], outside[p]));
      end
      fine_rate_steps += steps[p];
    end
    $display("DATA rate check: fine steps %0d %0d %0d %0d, cycles outside the band %0d %0d %0d %0d",
             steps[0], steps[1], steps[2], steps[3], outside[0], outside[1], outside[2],
             outside[3]);
  endtask

  // Mean |eq| over a window, against the target.
  task automatic check_agc_converged();
    longint sum   [NUM_PAIRS];
    int     count;
    count = 0;
    for (int p = 0; p < NUM_PAIRS; p++) sum[p] = 0;
    repeat (4000) begin
      @(posedge clk);
      if (eq_valid) begin
        count++;
        for (int p = 0; p < NUM_PAIRS; p++) begin
          sum[p] += ($signed(eq[p]) < 0) ? -longint'($signed(eq[p])) : longint'($signed(eq[p]));
        end
      end
    end
    for (int p = 0; p < NUM_PAIRS; p++) begin
      longint mean;
      longint target;
      mean   = sum[p] / count;
      target = longint'(cfg.agc_target) * 8;
      if (!freeze_knob[p] && ((mean > target + target / 20) || (mean < target - target / 20))) begin
        fail($sformatf("AGC of pair %0d settled at mean %0d, target %0d", p, mean, target));
      end
    end
  endtask

  // One averaging window of cut symbols with the loop adapting. The pairs of clip_pairs freeze
  // from symbol clip_from of the window until a block after it, as a clip late in the window
  // does, and a stop freezes every pair in the cycle where the window falls. The gain codes
  // are summed here as the unit sees them, and each pair must then hold their mean if cut is
  // a power of two and its last gain otherwise.
  task automatic average_window(input string name, input int cut, input int clip_from,
                                input logic [NUM_PAIRS-1:0] clip_pairs, input bit stop);
    longint                          sum     [NUM_PAIRS];
    int                              count;
    int                              expected;
    bit                              mean;
    logic [NUM_PAIRS-1:0][AGC_W-1:0] last;
    mean = (cut & (cut - 1)) == 0;
    foreach (sum[p]) sum[p] = 0;
    count = 0;
    agc_adapt_knob = 1'b1;
    agc_average_knob = 1'b1;
    while (count < cut) begin
      @(posedge clk);
      if (agc_average && timebase.sym_en) begin
        count++;
        for (int p = 0; p < NUM_PAIRS; p++) sum[p] += longint'(gain[p]);
        if (count == clip_from) freeze_knob = clip_pairs;
      end
    end
    agc_adapt_knob = 1'b0;
    agc_average_knob = 1'b0;
    if (stop) freeze_knob = '1;
    @(negedge clk);
    last = gain;
    cycles(2);
    if (stop) freeze_knob = '0;
    cycles(tb_len);
    freeze_knob = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      expected = mean ? int'(sum[p] / count) : int'(last[p]);
      if (int'(gain[p]) != expected) begin
        fail($sformatf("%s of %0d symbols: pair %0d holds %0d, expected %0d (%s)", name, cut, p,
                       gain[p], expected, mean ? "mean" : "last gain"));
      end
    end
    if (clip_pairs == '0 || stop) begin
      if (mean) cut_means++;
      else cut_lasts++;
    end
    $display("AGC %s of %0d symbols: gains %0d %0d %0d %0d", name, cut, gain[0], gain[1], gain[2],
             gain[3]);
  endtask

  // Symbols of a window cut short: a power of two of 64 to 1,024, or another count below 2,048
  function automatic int cut_length(input bit power);
    int length;
    if (power) return BLOCK_LEN << scenario_draws.range(4);
    do begin
      length = BLOCK_LEN + 1 + int'(scenario_draws.range(30 * BLOCK_LEN));
    end while ((length & (length - 1)) == 0);
    return length;
  endfunction

  // The loop runs for 8 blocks at a fast step, then windows of the sequencer's cases follow:
  // a full window of 2^k blocks with a clip on pair 1 in its last eight blocks, fallbacks and
  // stops after a power of two of symbols and after another count.
  task automatic check_agc_average(input int mu);
    int blocks;
    int clip_span;
    r_amplitude = 150 + int'(scenario_draws.range(400));
    mu_knob = 6;
    agc_adapt_knob = 1'b1;
    cycles(8 * tb_len);
    mu_knob = mu;
    blocks = 2 << scenario_draws.range(4);
    clip_span = ((blocks > 8) ? 8 : blocks - 1) * BLOCK_LEN;
    average_window("window with a clip", blocks * BLOCK_LEN,
                   blocks * BLOCK_LEN - int'(scenario_draws.range(clip_span - 1)), 4'b0010, 1'b0);
    average_window("fallback", cut_length(1'b1), 0, '0, 1'b0);
    average_window("fallback", cut_length(1'b0), 0, '0, 1'b0);
    average_window("stop", cut_length(1'b1), 0, '0, 1'b1);
    average_window("stop", cut_length(1'b0), 0, '0, 1'b1);
    average_window("stop with a clip", cut_length(1'b1), 1 + int'(scenario_draws.range(63)),
                   4'b0100, 1'b1);
  endtask

  task automatic pulse_restart(input seq_state_e state);
    state_knob = state;
    restart_permille = 1000;
    cycles(1);
    restart_permille = 0;
    cycles(1);
  endtask

  task automatic check_gain_restart();
    logic [NUM_PAIRS-1:0][AGC_W-1:0] held;
    held = gain;
    if (held == {NUM_PAIRS{AGC_W'(512)}}) begin
      fail("every pair still at a gain of 1.0 before the restart checks");
    end
    role_knob = ROLE_SLAVE;
    pulse_restart(ST_AGC);
    if (gain != held) fail("a slave's AGC entry moved the gain");
    pulse_restart(ST_LISTEN);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (gain[p] != AGC_W'(512)) begin
        fail($sformatf("gain of pair %0d is 0x%03h after the entry to LISTEN", p, gain[p]));
      end
    end
    role_knob = ROLE_MASTER;
    state_knob = ST_IDLE;
  endtask

  task automatic run_rate(input rate_e rate);
    logic [NUM_PAIRS-1:0][AGC_W-1:0] held;
    int start_dc[NUM_PAIRS];
    rate_knob = rate;
    cycles(4 * BLOCK_LEN);

    // DC removal converges on a per-pair offset
    for (int p = 0; p < NUM_PAIRS; p++) dc_offset_knob[p] = int'(scenario_draws.range(400)) - 200;
    dc_adapt_knob = 1'b1;
    cycles((rate == RATE_5G) ? 40000 : 80000);
    check_dc_converged();

    // In DATA the estimate follows an offset step of 40 LSB with a time constant of 65536
    // symbols, so it covers about a quarter of the step in 20000 symbols. It leaves the band
    // after about 1700 symbols, and the fine offset then lags behind it at its DATA rate.
    state_knob = ST_DATA;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      start_dc[p] = int'($signed(dc[p]));
      dc_offset_knob[p] += 40;
    end
    check_fine_rate(rate, (rate == RATE_5G) ? 20000 : 40000);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      int moved;
      moved = (int'($signed(dc[p])) - start_dc[p]) >>> DcFrac;
      if (moved < 6 || moved > 16) begin
        fail($sformatf("DC of pair %0d moved by %0d LSB in DATA, 6 to 16 expected", p, moved));
      end
    end
    // RESTORE keeps the removed offset, and a load there sets it to the loaded one, which
    // DATA then keeps
    state_knob = ST_RESTORE;
    dc_adapt_knob = 1'b0;
    cycles(500);
    load_permille = 5;
    cycles(3000);
    load_permille = 0;
    state_knob = ST_DATA;
    dc_adapt_knob = 1'b1;
    cycles(2000);
    // AGC entry restarts the estimate, and the samples after it adapt from zero
    state_knob = ST_AGC;
    restart_permille = 1000;
    cycles(1);
    restart_permille = 0;
    cycles(1);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (int'($signed(dc[p])) != 0) begin
        fail($sformatf("DC of pair %0d is %0d after the AGC entry", p, $signed(dc[p])));
      end
    end
    cycles((rate == RATE_5G) ? 40000 : 80000);
    check_dc_converged();

    // ECHO and NEXT trim the estimate on the residual of r, which brings the removed offset
    // to the true one at fine resolution. A frozen pair holds its estimate.
    state_knob = ST_ECHO;
    dc_adapt_knob = 1'b0;
    r_residual_knob = 1'b1;
    r_amplitude = 4;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      dc_offset_knob[p] += int'(scenario_draws.range(6)) - 3;
    end
    freeze_knob = 4'b0010;
    cycles(2000);
    freeze_knob = '0;
    cycles((rate == RATE_5G) ? 40000 : 80000);
    state_knob = ST_NEXT;
    cycles(1000);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (($signed(dc_removed[p]) - 16 * dc_offset_knob[p] > 4)
          || (16 * dc_offset_knob[p] - $signed(dc_removed[p]) > 4)) begin
        fail($sformatf("pair %0d removes %0d/16 LSB after the trim, offset %0d LSB", p,
                       $signed(dc_removed[p]), dc_offset_knob[p]));
      end
      start_dc[p] = int'($signed(dc_removed[p]));
    end

    // after NEXT the removed offset holds
    state_knob = ST_SILENT;
    cycles(1000);
    state_knob = ST_TIMING;
    cycles(1000);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (int'($signed(dc_removed[p])) != start_dc[p]) begin
        fail($sformatf("pair %0d: removed offset moved from %0d to %0d after NEXT", p,
                       start_dc[p], $signed(dc_removed[p])));
      end
    end
    r_residual_knob = 1'b0;
    r_amplitude = 200;
    state_knob = ST_IDLE;

    // AGC converges to the target, except on a frozen pair
    cfg.agc_target = AGC_W'(5 << 8);
    r_amplitude = 150 + int'(scenario_draws.range(400));
    mu_knob = 9;
    freeze_knob = 4'b0100;
    held = gain;
    agc_adapt_knob = 1'b1;
    cycles(20000);
    check_agc_converged();
    if (gain[2] != held[2]) begin
      fail("gain of a frozen pair moved");
    end
    agc_adapt_knob = 1'b0;
    freeze_knob = '0;

    // Gain averaged over the end of the window and held
    check_agc_average(mu_knob);

    // A slave's AGC entry keeps the gain of its LISTEN window, and the entry to LISTEN of
    // either role starts again from 1.0
    check_gain_restart();

    // Rails, saturation, gaps in r_valid_i, silence, loads and fast steps
    rail_permille = 30;
    adc_amplitude = 2047;
    dc_adapt_knob = 1'b1;
    r_amplitude = 2047;
    r_valid_permille = 700;
    agc_adapt_knob = 1'b1;
    mu_knob = 2;
    load_permille = 5;
    silent_knob = 1'b1;
    cycles(2000);
    silent_knob = 1'b0;
    cycles(5000);
    rail_permille = 0;
    adc_amplitude = 300;
    r_amplitude = 200;
    r_valid_permille = 1000;
    agc_adapt_knob = 1'b0;
    dc_adapt_knob = 1'b0;
    load_permille = 0;

    // Reset in mid-traffic
    reset_cycles = 2;
    cycles(200);
  endtask

  // MAIN
  initial begin
    timebase = '0;
    timebase.rate = RATE_5G;
    tb_cycle = BLOCK_LEN - 1;
    ctl = '0;
    cfg = '0;
    adc = '0;
    r = '0;
    tx_v = '0;
    load = 1'b0;
    load_gain = '0;
    load_dc = '0;
    r_valid = 1'b0;
    tx_valid = 1'b0;
    rst_n = 1'b0;
    for (int p = 0; p < NUM_PAIRS; p++) dc_offset_knob[p] = 0;
    model_reset();
    reset_cycles = 3;
    cycles(6);
    run_rate(RATE_5G);
    run_rate(RATE_2G5);
    finish_test();
  end

  initial begin
    cycles(TimeoutCycles);
    fail($sformatf("watchdog expired after %0d cycles", TimeoutCycles));
    finish_test();
  end

  // RESULT
  task automatic finish_test();
    $display("cycles checked %0d, clips %0d, rx saturations %0d, eq saturations %0d, loads %0d",
             checks, clips_seen, saturations, eq_saturations, loads_seen);
    $display("eq samples beyond s4.11 and inside s5.11: %0d", eq_beyond_s4);
    $display("gain updates %0d, of which clamped %0d", gain_moves, gain_clamps);
    $display(
        "DATA: %0d symbols with a fine offset, %0d held inside the band, %0d with the rounded estimate moved",
        fine_seen, fine_held, applied_held);
    $display("ECHO and NEXT: %0d trim steps of the estimate", trim_moves);
    $display("AGC: %0d settles of the averaged gain, %0d of them frozen", settles, frozen_settles);
    $display("AGC: windows cut short, %0d to a power of two and %0d to another count", cut_means,
             cut_lasts);
    if (clips_seen == 0 || saturations == 0 || eq_saturations == 0 || eq_beyond_s4 == 0
        || loads_seen == 0 || gain_moves == 0 || gain_clamps == 0 || fine_seen == 0
        || fine_held == 0 || fine_rate_steps == 0 || applied_held == 0 || trim_moves == 0 || settles == 0
        || frozen_settles == 0 || cut_means == 0 || cut_lasts == 0) begin
      fail("coverage hole");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
  endtask

endmodule
