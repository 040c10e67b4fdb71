// Least-squares start of the four pairs, with one identification and one solver taken in turn.
module abt_rxeq_start
  import abt_pkg::*;
  import abt_rxeq_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        run_i,
    input  logic                                        adv_i,
    input  logic signed [NUM_PAIRS-1:0][      EQ_W-1:0] x_i,
    input  logic        [NUM_PAIRS-1:0]                 negative_i,
    input  logic        [NUM_PAIRS-1:0]                 pinned_i,
    output logic        [NUM_PAIRS-1:0]                 load_o,
    output logic        [ FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_o,
    output logic        [ DFE_TAPS-1:0][THP_COEF_W-1:0] dfe_o,
    output logic        [NUM_PAIRS-1:0]                 final_o,
    output logic                                        done_o
);

  `include "abt_assert.svh"

  localparam int unsigned Windows = START_PASSES * NUM_PAIRS;
  localparam int unsigned WindowW = $clog2(Windows + 1);
  localparam int unsigned PrimeW = $clog2(START_PRIME + 1);

  // SCHEDULE
  // Window w identifies pair w mod 4. The pair select moves on once the solver has taken the
  // previous window, and the history of the new pair fills for START_PRIME advances before its
  // window opens. A window opens only after the solver has read the previous taps.
  logic run_q;
  logic [WindowW-1:0] window_q;  // window being identified or waiting for the solver
  logic [WindowW-1:0] solving_q;  // window in the solver
  logic [WindowW-1:0] loads_q;
  logic [PrimeW-1:0] prime_q;
  logic open_q;  // the window of window_q has been opened
  logic [NUM_PAIRS-1:0] final_q;
  logic [NUM_PAIRS-1:0] load_q;
  logic [1:0] pair;
  logic [1:0] solving_pair;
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

  assign pair = window_q[1:0];
  assign solving_pair = solving_q[1:0];
  assign begin_run = run_i && !run_q;
  assign clear = run_q && !open_q && window_q < WindowW'(Windows) &&
      prime_q == PrimeW'(START_PRIME) && !solve_reading;
  assign start_solve = run_q && open_q && id_done && !solve_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= 1'b0;
      window_q  <= '0;
      solving_q <= '0;
      loads_q   <= '0;
      prime_q   <= '0;
      open_q    <= 1'b0;
      final_q   <= '0;
      load_q    <= '0;
    end else begin
      run_q  <= run_i;
      load_q <= '0;
      if (begin_run || !run_i) begin
        window_q  <= '0;
        solving_q <= '0;
        loads_q   <= '0;
        prime_q   <= '0;
        open_q    <= 1'b0;
        final_q   <= '0;
      end else begin
        // history of the selected pair
        if (adv_i && prime_q != PrimeW'(START_PRIME)) prime_q <= prime_q + 1'b1;

        if (clear) open_q <= 1'b1;

        // The solver takes the window, and the select moves to the next pair.
        if (start_solve) begin
          solving_q <= window_q;
          window_q  <= window_q + 1'b1;
          open_q    <= 1'b0;
          prime_q   <= '0;
        end

        if (solve_done) begin
          load_q[solving_pair] <= 1'b1;
          loads_q <= loads_q + 1'b1;
          if (solving_q >= WindowW'(Windows - NUM_PAIRS)) final_q[solving_pair] <= 1'b1;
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
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start_solve),
      .pin_i    (pinned_i[pair]),
      .noise_i  (noise),
      .index_o  (index),
      .tap_i    (tap),
      .busy_o   (solve_busy),
      .reading_o(solve_reading),
      .done_o   (solve_done),
      .ffe_o    (solve_ffe),
      .dfe_o    (solve_dfe)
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
  assign done_o  = run_q && loads_q == WindowW'(Windows);

  // ASSERTIONS
  `ABT_ASSERT_KNOWN(a_control_known, {load_o, final_o, done_o})
  `ABT_ASSERT_ONEHOT0(a_one_load, load_o)
  `ABT_ASSERT_IMPLY(a_clear_after_read, clear, !solve_reading)
  `ABT_ASSERT_IMPLY(a_loads_counted, run_q, loads_q <= WindowW'(Windows))

endmodule
