// Least-squares start of the four pairs, with one identification and one solver taken in turn.
module abt_rxeq_start
  import abt_pkg::*;
  import abt_rxeq_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        run_i,
    input  logic                                        adv_i,
    input  logic signed [NUM_PAIRS-1:0][      EQ_W-1:0] x_i,  // ID_PRE advances behind negative_i
    input  logic        [NUM_PAIRS-1:0]                 negative_i,
    input  logic        [NUM_PAIRS-1:0]                 pinned_i,
    input  logic        [NUM_PAIRS-1:0]                 pin_negative_i,
    input  logic        [NUM_PAIRS-1:0]                 restart_i,
    output logic        [NUM_PAIRS-1:0]                 load_o,
    output logic        [ FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_o,
    output logic        [ DFE_TAPS-1:0][THP_COEF_W-1:0] dfe_o,
    output logic        [NUM_PAIRS-1:0]                 final_o,
    output logic                                        done_o
);

  `include "abt_assert.svh"

  localparam int unsigned PassW = $clog2(START_PASSES + 1);
  localparam int unsigned PrimeW = $clog2(START_PRIME + 1);

  // SCHEDULE
  // Every pair is owed START_PASSES windows, taken in turn (pair 0 to 3, then again). The select
  // moves to the next pair that is still owed a window once the solver has taken the previous
  // one, and the history of the new pair fills for START_PRIME advances before its window opens.
  // A window opens only after the solver has read the previous taps. A restart of a pair owes it
  // every pass again and drops its window and its solve in flight.
  logic run_q;
  logic [1:0] pair_q;  // pair being identified or waiting for the solver
  logic [1:0] solving_q;  // pair in the solver
  logic [NUM_PAIRS-1:0][PassW-1:0] owed_q;  // windows still to open
  logic [PrimeW-1:0] prime_q;
  logic open_q;  // the window of pair_q has been opened
  logic busy_q;  // a window is in the solver
  logic void_q;  // the solve in flight belongs to a restarted pair
  logic [NUM_PAIRS-1:0] final_q;
  logic [NUM_PAIRS-1:0] load_q;
  logic [1:0] pair;
  logic [1:0] next_pair;
  logic next_owed;
  logic clear;
  logic start_solve;
  logic id_done;
  logic [ID_NOISE_W-1:0] noise;
  logic [ID_INDEX_W-1:0] index;
  logic signed [ID_TAP_W-1:0] tap;
  logic solve_busy;
  logic solve_reading;
  logic solve_done;
  logic begin_run;
  logic idle;

  assign pair = pair_q;
  assign begin_run = run_i && !run_q;
  assign idle = owed_q == '0;
  assign clear = run_q && !open_q && owed_q[pair_q] != '0 &&
      prime_q == PrimeW'(START_PRIME) && !solve_reading;
  assign start_solve = run_q && open_q && id_done && !solve_busy;

  // next pair owed a window after the one the solver takes
  logic [1:0] candidate;

  always_comb begin
    next_pair = pair_q;
    next_owed = 1'b0;
    candidate = pair_q;
    for (int step = NUM_PAIRS; step >= 1; step--) begin
      candidate = pair_q + 2'(step);
      if ((candidate == pair_q) ? (owed_q[candidate] > PassW'(1)) : (owed_q[candidate] != '0)) begin
        next_pair = candidate;
        next_owed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= 1'b0;
      pair_q    <= '0;
      solving_q <= '0;
      owed_q    <= '0;
      prime_q   <= '0;
      open_q    <= 1'b0;
      busy_q    <= 1'b0;
      void_q    <= 1'b0;
      final_q   <= '0;
      load_q    <= '0;
    end else begin
      run_q  <= run_i;
      load_q <= '0;
      if (begin_run || !run_i) begin
        pair_q  <= '0;
        owed_q  <= {NUM_PAIRS{PassW'(START_PASSES)}};
        prime_q <= '0;
        open_q  <= 1'b0;
        final_q <= '0;
        // The solver has no clear, so a solve of the run that ended runs on and is not loaded.
        busy_q  <= solve_busy;
        void_q  <= solve_busy;
      end else begin
        // history of the selected pair
        if (adv_i && prime_q != PrimeW'(START_PRIME)) prime_q <= prime_q + 1'b1;

        if (clear) open_q <= 1'b1;

        // A new solve can start in the cycle of the last one's done.
        if (solve_done) begin
          busy_q <= 1'b0;
          if (!void_q && !restart_i[solving_q]) begin
            load_q[solving_q] <= 1'b1;
            if (owed_q[solving_q] == '0) final_q[solving_q] <= 1'b1;
          end
        end

        // The solver takes the window, and the select moves to the next pair owed one.
        if (start_solve) begin
          solving_q      <= pair_q;
          owed_q[pair_q] <= owed_q[pair_q] - 1'b1;
          busy_q         <= 1'b1;
          void_q         <= 1'b0;
          open_q         <= 1'b0;
          prime_q        <= '0;
          if (next_owed) pair_q <= next_pair;
        end

        // restart
        for (int p = 0; p < NUM_PAIRS; p++) begin
          if (restart_i[p]) begin
            owed_q[p]  <= PassW'(START_PASSES);
            final_q[p] <= 1'b0;
            if (start_solve ? (pair_q == 2'(p)) : (busy_q && solving_q == 2'(p))) void_q <= 1'b1;
            if (pair_q == 2'(p) && !start_solve) begin
              open_q  <= 1'b0;
              prime_q <= '0;
            end
          end
        end
        if (idle && !open_q && |restart_i && !start_solve) begin
          for (int p = NUM_PAIRS - 1; p >= 0; p--) begin
            if (restart_i[p]) pair_q <= 2'(p);
          end
          prime_q <= '0;
        end
      end
    end
  end

  // IDENTIFICATION
  abt_rxeq_ident u_ident (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear),
      .valid_i   (adv_i && run_q),
      .x_i       (x_i[pair]),
      .negative_i(negative_i[pair]),
      .index_i   (index),
      .tap_o     (tap),
      .noise_o   (noise),
      .done_o    (id_done)
  );

  // SOLVER
  logic signed [FFE_COEF_W-1:0] solve_ffe[FFE_TAPS];
  logic signed [THP_COEF_W-1:0] solve_dfe[DFE_TAPS];

  abt_rxeq_solve u_solve (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_solve),
      .pin_i         (pinned_i[pair]),
      .pin_negative_i(pin_negative_i[pair]),
      .noise_i       (noise),
      .index_o       (index),
      .tap_i         (tap),
      .busy_o        (solve_busy),
      .reading_o     (solve_reading),
      .done_o        (solve_done),
      .ffe_o         (solve_ffe),
      .dfe_o         (solve_dfe)
  );

  for (genvar k = 0; k < FFE_TAPS; k++) begin : g_ffe
    assign ffe_o[k] = solve_ffe[k];
  end

  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_dfe
    assign dfe_o[k] = solve_dfe[k];
  end

  // OUTPUTS
  assign load_o  = load_q;
  assign final_o = final_q;
  assign done_o  = run_q && idle && !open_q && !busy_q;

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(a_control_known, {load_o, final_o, done_o})
  `ABT_ASSERT_ONEHOT0(a_one_load, load_o)
  `ABT_ASSERT_IMPLY(a_clear_after_read, clear, !solve_reading)
  `ABT_ASSERT_IMPLY(a_owed_bounded, run_q, owed_q[pair_q] <= PassW'(START_PASSES))
  `ABT_ASSERT_IMPLY(a_solver_tracked, solve_done, busy_q)
  `ABT_STATIC_ASSERT(START_PRIME >= ID_LAGS + ID_DELAY,
                     "a window would open on decisions from before the reset", g_prime_failed)

endmodule
