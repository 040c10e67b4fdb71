// Precoder testbench with a symbol-level model and a back-to-back receiver.
module tb_abt_thp;
  import abt_pkg::*;

  localparam int Latency = 6;  // symbol slots from level_i to v_o
  localparam int Ring = 64;  // symbol records kept for the receiver
  localparam int SetRing = 8;
  localparam int TimeoutCycles = 600000;
  localparam int MaxReports = 20;
  localparam int SumFrac = DAC_FRAC + THP_COEF_FRAC;
  localparam longint WrapUnits = longint'(32) <<< SumFrac;
  localparam int CoefMax = (1 << (THP_COEF_W - 1)) - 1;

  typedef int coef_set_t[NUM_PAIRS][THP_TAPS];

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  always #1.25ns clk = !clk;

  // DUT
  timebase_t                                               timebase;
  ctl_t                                                    ctl;
  logic      [NUM_PAIRS-1:0][   PAM_W-1:0]                 level;
  logic                                                    precode;
  logic      [NUM_PAIRS-1:0][THP_TAPS-1:0][THP_COEF_W-1:0] shadow;
  logic                                                    commit;
  logic      [NUM_PAIRS-1:0][   DAC_W-1:0]                 v;
  logic                                                    v_valid;
  logic                                                    armed;
  logic                                                    precoding;
  logic                                                    swap;
  logic      [  EPOCH_W-1:0]                               swap_epoch;

  abt_thp u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .timebase_i  (timebase),
      .ctl_i       (ctl),
      .level_i     (level),
      .precode_i   (precode),
      .shadow_i    (shadow),
      .commit_i    (commit),
      .v_o         (v),
      .v_valid_o   (v_valid),
      .armed_o     (armed),
      .precoding_o (precoding),
      .swap_o      (swap),
      .swap_epoch_o(swap_epoch)
  );

  // DRIVER KNOBS
  rate_e rate_knob = RATE_5G;
  logic precode_knob = 1'b0;
  logic silent_knob = 1'b0;
  int commit_permille = 0;
  int disarm_permille = 0;
  int hunt_permille = 0;
  int shadow_permille = 0;
  logic full_range_sets = 1'b1;
  logic integer_sets = 1'b0;
  logic force_commit = 1'b0;
  logic force_disarm = 1'b0;
  int engineer_target = 0;  // +16 or -16 on the next first precoded symbol
  int reset_cycles = 0;
  logic shadow_req = 1'b0;
  coef_set_t shadow_next;

  // TIME BASE STATE
  int tb_cycle = 0;
  int tb_len = BLOCK_LEN;
  int engineer_step = 0;
  logic armed_seen = 1'b0;

  // MODEL STATE
  logic m_armed;
  logic m_last_pre;
  int m_sym;  // symbols since reset
  coef_set_t m_sets[SetRing];
  int m_set_id;
  int m_hist[NUM_PAIRS][THP_TAPS];  // model v, newest first
  int m_v[Ring][NUM_PAIRS];
  logic m_pre[Ring];
  int m_code[Ring][NUM_PAIRS];
  int m_set_of[Ring];
  int obs_v[Ring][NUM_PAIRS];
  logic obs_ok[Ring];
  logic m_decided;
  int m_decision_sym;
  logic [EPOCH_W-1:0] m_pending_epoch;
  logic [EPOCH_W-1:0] m_swap_epoch;
  logic m_swap_next;

  // RESULTS AND COVERAGE
  int errors = 0;
  int round_trips = 0;
  int round_trip_skips = 0;
  int v_checks = 0;
  int swaps_first[2];
  int swaps_block[2];
  int hits_pos[2];
  int hits_neg[2];
  int ties = 0;
  int commits_ignored = 0;
  int disarm_cancels = 0;
  int disarm_blocks = 0;
  int commit_odd_swaps = 0;
  int resets_in_traffic = 0;
  int silent_checks = 0;
  logic commit_on_odd;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= MaxReports) begin
      $display("ERROR at %0t: %s", $time, msg);
    end
  endfunction

  // ARITHMETIC HELPERS
  function automatic longint floor_div(input longint a, input longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) begin
      q = q - 1;
    end
    return q;
  endfunction

  function automatic longint wrap_range(input longint value, input longint span);
    return value - span * floor_div(value + span / 2, span);
  endfunction

  function automatic int level_of(input int code);
    return 2 * code - 15;
  endfunction

  function automatic int signed_coef(input logic [THP_COEF_W-1:0] bits);
    return int'($signed(bits));
  endfunction

  function automatic int signed_v(input logic [DAC_W-1:0] bits);
    return int'($signed(bits));
  endfunction

  // Feedback sum of one pair in units of 2^-15, newest history first.
  function automatic longint feedback(input int set_id, input int pair, input int hist[THP_TAPS]);
    longint sum;
    sum = 0;
    for (int k = 0; k < THP_TAPS; k++) begin
      sum += longint'(m_sets[set_id%SetRing][pair][k]) * longint'(hist[k]);
    end
    return sum;
  endfunction

  // COEFFICIENT SETS
  // The driver and the test sequence each draw from a stream of their own.
  abt_rand_pkg::abt_rand drive_draws = new("driver");
  abt_rand_pkg::abt_rand test_draws = new("test");

  function automatic void random_set(input abt_rand_pkg::abt_rand draws, output coef_set_t set);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int k = 0; k < THP_TAPS; k++) begin
        if (integer_sets) begin
          set[p][k] = ((k < 6) && (draws.range(2) != 0)) ?
              (int'(draws.range(2)) - 1) * (1 << THP_COEF_FRAC) : 0;
        end else if (full_range_sets) begin
          set[p][k] = int'(draws.range(2 * CoefMax + 1)) - CoefMax - 1;
        end else begin
          set[p][k] = (int'(draws.range(2 * 1024)) - 1024) >>> (k / 4);
        end
      end
    end
  endfunction

  function automatic logic [NUM_PAIRS-1:0][THP_TAPS-1:0][THP_COEF_W-1:0] pack_set(
      input coef_set_t set);
    logic [NUM_PAIRS-1:0][THP_TAPS-1:0][THP_COEF_W-1:0] bits;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int k = 0; k < THP_TAPS; k++) begin
        bits[p][k] = THP_COEF_W'(set[p][k]);
      end
    end
    return bits;
  endfunction

  function automatic void unpack_set(input logic [NUM_PAIRS-1:0][THP_TAPS-1:0][THP_COEF_W-1:0] bits,
                                     output coef_set_t set);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int k = 0; k < THP_TAPS; k++) begin
        set[p][k] = signed_coef(bits[p][k]);
      end
    end
  endfunction

  // DRIVER
  // Inputs change on the falling edge and hold for the cycle that ends at the next rising edge.
  always @(negedge clk) begin
    logic sym_now;
    logic armed_prev;
    logic first_after_reset;

    armed_prev = armed_seen;
    armed_seen = armed;

    // Time base
    tb_cycle   = tb_cycle + 1;
    if (tb_cycle >= tb_len) begin
      tb_cycle = 0;
      timebase.epoch = timebase.epoch + 1'b1;
      timebase.rate = rate_knob;
      tb_len = (rate_knob == RATE_5G) ? BLOCK_LEN : 2 * BLOCK_LEN;
    end
    timebase.cycle = CYCLE_W'(tb_cycle);
    timebase.blk_start = (tb_cycle == 0);
    timebase.sym_en = (timebase.rate == RATE_5G) || (tb_cycle % 2 == 0);
    sym_now = timebase.sym_en;

    // Reset requests, with a commit in the first cycle after each release
    first_after_reset = 1'b0;
    if (reset_cycles > 0) begin
      rst_n = 1'b0;
      reset_cycles--;
    end else begin
      first_after_reset = !rst_n;
      rst_n = 1'b1;
    end

    // Control
    ctl = '0;
    ctl.tx_silent = silent_knob;
    ctl.thp_disarm = force_disarm || (int'(drive_draws.range(999)) < disarm_permille);
    force_disarm = 1'b0;
    commit = force_commit || first_after_reset || (int'(drive_draws.range(999)) < commit_permille);
    force_commit = 1'b0;

    // Register model: a shadow write lands only after a cycle with armed_o low
    if (!shadow_req && (int'(drive_draws.range(999)) < shadow_permille)) begin
      random_set(drive_draws, shadow_next);
      shadow_req = 1'b1;
    end
    if (shadow_req && !armed_prev) begin
      shadow = pack_set(shadow_next);
      shadow_req = 1'b0;
    end

    // Levels: garbage between symbol enables must be ignored
    if (!sym_now) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        level[p] = PAM_W'(drive_draws.next32());
      end
      precode = 1'(drive_draws.next32());
    end else if (engineer_step == 2) begin
      engineered_second(engineer_target);
      engineer_step   = 0;
      engineer_target = 0;
    end else begin
      if ((engineer_target != 0) && !precode_knob && !m_last_pre && !armed_prev && !armed) begin
        engineered_first(engineer_target);
        engineer_step = 2;
      end else begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          level[p] = PAM_W'(hunt_code(p));
        end
        precode = precode_knob;
      end
    end
  end

  // A level that puts the unwrapped value exactly on +16 or -16 where one exists.
  function automatic int hunt_code(input int pair);
    longint sum;
    longint target;
    int     x;
    if (int'(drive_draws.range(999)) >= hunt_permille || !precode_knob) begin
      return int'(drive_draws.range(15));
    end
    sum = feedback(m_set_id, pair, m_hist[pair]);
    if (sum % (longint'(1) <<< SumFrac) != 0) begin
      return int'(drive_draws.range(15));
    end
    target = sum >>> SumFrac;
    x = (target < 0) ? int'(target) + 16 : int'(target) - 16;
    if ((x < -15) || (x > 15) || (x % 2 == 0)) begin
      return int'(drive_draws.range(15));
    end
    return (x + 15) / 2;
  endfunction

  // Last bypass symbol at +-1, and a set whose first precoded sum lands on the target.
  task automatic engineered_first(input int target);
    coef_set_t set;
    longint    rest;
    int        x_next;
    int        sign;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int k = 0; k < THP_TAPS; k++) begin
        set[p][k] = int'(drive_draws.range(32)) - 16;
      end
    end
    x_next = (target > 0) ? 15 : -15;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      sign = (p % 2 == 0) ? 1 : -1;
      level[p] = PAM_W'((sign + 15) / 2);
      rest = 0;
      for (int k = 1; k < THP_TAPS; k++) begin
        rest += longint'(set[p][k]) * longint'(m_hist[p][k-1] / (1 << DAC_FRAC));
      end
      set[p][0] = sign * int'(longint'(x_next) * (1 << THP_COEF_FRAC)
                              - longint'(target) * (1 << THP_COEF_FRAC) - rest);
      if ((set[p][0] > CoefMax) || (set[p][0] < -CoefMax - 1)) begin
        set[p][0] = 0;
      end
    end
    precode = 1'b0;
    shadow  = pack_set(set);
    commit  = 1'b1;
  endtask

  task automatic engineered_second(input int target);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      level[p] = (target > 0) ? 4'd15 : 4'd0;
    end
    precode = 1'b1;
    precode_knob = 1'b1;
  endtask

  // MODEL AND CHECKER
  // Runs on the rising edge with the inputs and outputs of the cycle that ends there.
  function automatic void model_reset();
    m_armed = 1'b0;
    m_last_pre = 1'b0;
    m_sym = 0;
    m_set_id = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int k = 0; k < THP_TAPS; k++) begin
        m_sets[0][p][k] = 0;
        m_hist[p][k] = 0;
      end
    end
    for (int i = 0; i < Ring; i++) begin
      m_pre[i] = 1'b0;
      m_set_of[i] = 0;
      obs_ok[i] = 1'b1;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        m_v[i][p] = 0;
        obs_v[i][p] = 0;
        m_code[i][p] = 0;
      end
    end
    m_decided = 1'b0;
    m_decision_sym = 0;
    m_pending_epoch = '0;
    m_swap_epoch = '0;
    m_swap_next = 1'b0;
  endfunction

  function automatic logic model_inflight();
    return m_decided && (m_sym >= m_decision_sym + 1) && (m_sym <= m_decision_sym + 5);
  endfunction

  // Receiver: channel 1 + B(z) on the observed codes, modulo and PAM16 slicer.
  function automatic void receive(input int sym);
    int        slot;
    longint    y;
    longint    wrapped;
    int        decided;
    coef_set_t set;
    slot = sym % Ring;
    for (int k = 0; k <= THP_TAPS; k++) begin
      if ((sym - k >= 0) && !obs_ok[(sym-k)%Ring]) begin
        round_trip_skips++;
        return;
      end
    end
    set = m_sets[m_set_of[slot]%SetRing];
    for (int p = 0; p < NUM_PAIRS; p++) begin
      y = longint'(obs_v[slot][p]) <<< THP_COEF_FRAC;
      for (int k = 1; k <= THP_TAPS; k++) begin
        if (sym - k >= 0) begin
          y += longint'(set[p][k-1]) * longint'(obs_v[(sym-k)%Ring][p]);
        end
      end
      wrapped = wrap_range(y, WrapUnits);
      decided = 2 * int'(floor_div(wrapped, longint'(2) <<< SumFrac)) + 1;
      if (decided != level_of(m_code[slot][p])) begin
        fail($sformatf(
             "round trip pair %0d symbol %0d: sent %0d, received %0d",
             p,
             sym,
             level_of(
                 m_code[slot][p]
             ),
             decided
             ));
      end
    end
    round_trips++;
  endfunction

  always @(posedge clk) begin
    logic      swap_now;
    logic      expect_armed;
    int        slot;
    int        out_sym;
    int        exp_v;
    longint    sum;
    longint    unwrapped;
    longint    rounded;
    int        rate_index;
    coef_set_t set;

    if (!rst_n) begin
      model_reset();
      if ((v != '0) || armed || swap || precoding) begin
        fail("outputs not idle in reset");
      end
    end else begin
      rate_index   = (timebase.rate == RATE_5G) ? 0 : 1;

      // Outputs of this cycle
      expect_armed = m_armed || model_inflight();
      if (armed !== expect_armed) begin
        fail($sformatf("armed_o %0b, expected %0b", armed, expect_armed));
      end
      if (swap !== m_swap_next) begin
        fail($sformatf("swap_o %0b, expected %0b", swap, m_swap_next));
      end
      if (swap_epoch !== m_swap_epoch) begin
        fail($sformatf("swap_epoch_o %0d, expected %0d", swap_epoch, m_swap_epoch));
      end
      if (v_valid !== timebase.sym_en) begin
        fail("v_valid_o differs from the symbol enable");
      end
      if (ctl.tx_silent) begin
        silent_checks++;
        if (v != '0) begin
          fail("v_o not zero while silent");
        end
      end
      m_swap_next = 1'b0;

      if (timebase.sym_en) begin
        out_sym = m_sym - Latency;
        slot = ((out_sym % Ring) + Ring) % Ring;
        if (precoding !== ((out_sym >= 0) && m_pre[slot])) begin
          fail($sformatf("precoding_o %0b for symbol %0d", precoding, out_sym));
        end
        if (out_sym >= 0) begin
          obs_ok[slot] = !ctl.tx_silent;
          for (int p = 0; p < NUM_PAIRS; p++) begin
            obs_v[slot][p] = signed_v(v[p]);
            exp_v = ctl.tx_silent ? 0 : m_v[slot][p];
            v_checks++;
            if (signed_v(v[p]) != exp_v) begin
              fail($sformatf(
                   "v_o pair %0d symbol %0d: %0d, expected %0d", p, out_sym, signed_v(v[p]), exp_v
                   ));
            end
          end
          if (m_pre[slot]) begin
            receive(out_sym);
          end
        end

        // Swap decision for the symbol taken in this cycle
        swap_now = m_armed && !ctl.thp_disarm && precode && (!m_last_pre || timebase.blk_start);
        if (m_armed && ctl.thp_disarm && precode && (!m_last_pre || timebase.blk_start)) begin
          disarm_blocks++;
        end
        if (swap_now) begin
          unpack_set(shadow, set);
          m_set_id++;
          m_sets[m_set_id%SetRing] = set;
          m_decided = 1'b1;
          m_decision_sym = m_sym;
          m_pending_epoch = timebase.epoch;
          if (m_last_pre) begin
            swaps_block[rate_index]++;
          end else begin
            swaps_first[rate_index]++;
          end
          if (commit_on_odd) begin
            commit_odd_swaps++;
          end
        end

        // Model symbol
        slot = m_sym % Ring;
        m_pre[slot] = precode;
        m_set_of[slot] = m_set_id;
        for (int p = 0; p < NUM_PAIRS; p++) begin
          m_code[slot][p] = int'(level[p]);
          if (precode) begin
            sum = feedback(m_set_id, p, m_hist[p]);
            unwrapped = (longint'(level_of(level[p])) <<< SumFrac) - sum;
            if (unwrapped == (longint'(16) <<< SumFrac)) begin
              hits_pos[rate_index]++;
            end
            if (unwrapped == -(longint'(16) <<< SumFrac)) begin
              hits_neg[rate_index]++;
            end
            if (floor_div(
                    sum, 1 << THP_COEF_FRAC
                ) * (1 << THP_COEF_FRAC) + (1 << (THP_COEF_FRAC - 1)) == sum) begin
              ties++;
            end
            rounded = floor_div(sum + (1 << (THP_COEF_FRAC - 1)), 1 << THP_COEF_FRAC);
            m_v[slot][p] = int'(wrap_range(longint'(level_of(level[p]) * (1 << DAC_FRAC)) - rounded,
                                           longint'(1) <<< DAC_W));
          end else begin
            m_v[slot][p] = level_of(level[p]) * (1 << DAC_FRAC);
          end
          for (int k = THP_TAPS - 1; k > 0; k--) begin
            m_hist[p][k] = m_hist[p][k-1];
          end
          m_hist[p][0] = m_v[slot][p];
        end
        m_last_pre = precode;

        // Swap completes with the output register of the swap symbol
        if (m_decided && (m_sym == m_decision_sym + 5)) begin
          m_swap_next  = 1'b1;
          m_swap_epoch = m_pending_epoch;
        end
        if (swap_now) begin
          m_armed = 1'b0;
        end
        m_sym++;
      end else begin
        swap_now = 1'b0;
      end

      // Arming, after the decision of this cycle
      if (ctl.thp_disarm) begin
        if (m_armed) begin
          disarm_cancels++;
        end
        m_armed = 1'b0;
      end else if (commit) begin
        if (expect_armed) begin
          commits_ignored++;
        end else begin
          m_armed = 1'b1;
          commit_on_odd = !timebase.sym_en;
        end
      end
    end
  end

  // SEQUENCE HELPERS
  function automatic int upcoming_cycle();
    return (tb_cycle + 1 >= tb_len) ? 0 : tb_cycle + 1;
  endfunction

  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_upcoming(input int cycle);
    @(posedge clk);
    while (upcoming_cycle() != cycle) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_swap_idle();
    int guard;
    guard = 0;
    while ((armed || shadow_req) && guard < 4000) begin
      @(posedge clk);
      guard++;
    end
    @(posedge clk);
  endtask

  task automatic new_shadow();
    random_set(test_draws, shadow_next);
    shadow_req = 1'b1;
    wait_swap_idle();
    cycles(2);
  endtask

  task automatic set_rate(input rate_e rate);
    rate_knob = rate;
    cycles(6 * BLOCK_LEN);
  endtask

  // Commit at a cycle offset from the start of the next block while precoding.
  task automatic commit_near_block(input int offset);
    new_shadow();
    if (offset < 0) begin
      wait_upcoming(tb_len + offset);
    end else begin
      wait_upcoming(0);
      if (offset > 0) begin
        wait_upcoming(offset);
      end
    end
    force_commit = 1'b1;
    cycles(3 * tb_len);
  endtask

  // Switch from bypass to precoding at block cycle 20, with a commit at an offset from it.
  task automatic commit_near_switch(input int offset);
    precode_knob = 1'b0;
    cycles(2 * Latency * 2);
    new_shadow();
    wait_upcoming(0);
    if (offset < 0) begin
      wait_upcoming(20 + offset);
      force_commit = 1'b1;
      wait_upcoming(20);
      precode_knob = 1'b1;
    end else begin
      wait_upcoming(20);
      precode_knob = 1'b1;
      if (offset == 0) begin
        force_commit = 1'b1;
      end else begin
        wait_upcoming(20 + offset);
        force_commit = 1'b1;
      end
    end
    cycles(3 * tb_len);
  endtask

  task automatic disarm_cases();
    // Withdrawn before the block start
    new_shadow();
    wait_upcoming(tb_len - 10);
    force_commit = 1'b1;
    wait_upcoming(tb_len - 4);
    force_disarm = 1'b1;
    cycles(2 * tb_len);

    // Disarm in the cycle of the decision
    new_shadow();
    wait_upcoming(tb_len - 10);
    force_commit = 1'b1;
    wait_upcoming(0);
    force_disarm = 1'b1;
    cycles(2 * tb_len);

    // Disarm in the cycle after the decision leaves the swap alone
    new_shadow();
    wait_upcoming(tb_len - 10);
    force_commit = 1'b1;
    wait_upcoming(1);
    force_disarm = 1'b1;
    cycles(2 * tb_len);

    // A second commit while armed is ignored
    new_shadow();
    wait_upcoming(tb_len - 12);
    force_commit = 1'b1;
    wait_upcoming(tb_len - 6);
    force_commit = 1'b1;
    cycles(2 * tb_len);
  endtask

  task automatic exact_landing(input int target);
    precode_knob = 1'b0;
    cycles(4 * tb_len);
    engineer_target = target;
    cycles(2 * tb_len);
  endtask

  task automatic run_rate(input rate_e rate);
    set_rate(rate);

    // Random traffic with full-range and decaying sets
    precode_knob = 1'b1;
    full_range_sets = 1'b1;
    commit_permille = 3;
    shadow_permille = 20;
    cycles(20 * tb_len);
    full_range_sets = 1'b0;
    cycles(20 * tb_len);
    commit_permille = 0;
    shadow_permille = 0;
    wait_swap_idle();

    // Commits around the block start and around the first precoded symbol
    precode_knob = 1'b1;
    for (int offset = -3; offset <= 3; offset++) begin
      commit_near_block(offset);
    end
    for (int offset = -3; offset <= 2; offset++) begin
      commit_near_switch(offset);
    end
    precode_knob = 1'b1;
    disarm_cases();

    // Sums that land exactly on +16 and -16
    exact_landing(16);
    exact_landing(-16);
    integer_sets = 1'b1;
    new_shadow();
    wait_upcoming(tb_len - 8);
    force_commit  = 1'b1;
    precode_knob  = 1'b1;
    hunt_permille = 500;
    cycles(20 * tb_len);
    hunt_permille = 0;
    integer_sets  = 1'b0;

    // Silence and precode toggling
    silent_knob   = 1'b1;
    cycles(3 * tb_len + 7);
    silent_knob = 1'b0;
    for (int i = 0; i < 6; i++) begin
      precode_knob = 1'b0;
      cycles(int'(test_draws.range(40)) + 1);
      precode_knob = 1'b1;
      commit_permille = 20;
      shadow_permille = 50;
      disarm_permille = 5;
      cycles(int'(test_draws.range(200)) + 1);
    end
    commit_permille = 0;
    shadow_permille = 0;
    disarm_permille = 0;

    // Reset in mid-traffic, then a commit in the first cycle after it
    commit_permille = 5;
    shadow_permille = 30;
    cycles(int'(test_draws.range(300)) + 100);
    reset_cycles = int'(test_draws.range(3)) + 1;
    resets_in_traffic++;
    commit_permille = 0;
    shadow_permille = 0;
    @(posedge clk);
    while (!rst_n || reset_cycles > 0) begin
      @(posedge clk);
    end
    cycles(4 * tb_len);
  endtask

  // MAIN
  initial begin
    timebase = '0;
    timebase.rate = RATE_5G;
    timebase.epoch = '1;
    tb_cycle = BLOCK_LEN - 1;
    ctl = '0;
    level = '0;
    precode = 1'b0;
    shadow = '0;
    commit = 1'b0;
    rst_n = 1'b0;
    swaps_first = '{0, 0};
    swaps_block = '{0, 0};
    hits_pos = '{0, 0};
    hits_neg = '{0, 0};
    commit_on_odd = 1'b0;
    model_reset();
    random_set(test_draws, shadow_next);
    shadow = pack_set(shadow_next);
    reset_cycles = 4;
    cycles(8);

    // Bypass with the set committed in the first cycle after reset, then precoding
    cycles(200);
    precode_knob = 1'b1;
    cycles(200);

    run_rate(RATE_5G);
    run_rate(RATE_2G5);
    run_rate(RATE_5G);
    finish_test();
  end

  initial begin
    cycles(TimeoutCycles);
    fail($sformatf("watchdog expired after %0d cycles", TimeoutCycles));
    finish_test();
  end

  // RESULT
  task automatic finish_test();
    $display("v checks %0d, round trips %0d (skipped %0d), silent checks %0d", v_checks,
             round_trips, round_trip_skips, silent_checks);
    $display("swaps at the first precoded symbol 5G %0d 2.5G %0d, at a block start 5G %0d 2.5G %0d",
             swaps_first[0], swaps_first[1], swaps_block[0], swaps_block[1]);
    $display("exact +16 5G %0d 2.5G %0d, exact -16 5G %0d 2.5G %0d, rounding ties %0d",
             hits_pos[0], hits_pos[1], hits_neg[0], hits_neg[1], ties);
    $display("commits ignored %0d, disarm cancels %0d, disarms at a decision %0d", commits_ignored,
             disarm_cancels, disarm_blocks);
    $display("swaps from a commit between symbol enables %0d, resets in traffic %0d",
             commit_odd_swaps, resets_in_traffic);
    for (int r = 0; r < 2; r++) begin
      if (swaps_first[r] == 0 || swaps_block[r] == 0 || hits_pos[r] == 0 || hits_neg[r] == 0) begin
        fail($sformatf("coverage hole at rate index %0d", r));
      end
    end
    if (ties == 0 || commits_ignored == 0 || disarm_cancels == 0 || disarm_blocks == 0
        || commit_odd_swaps == 0 || resets_in_traffic == 0 || round_trips < 10000
        || silent_checks == 0) begin
      fail("coverage hole in the directed cases");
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
