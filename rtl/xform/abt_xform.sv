// Shared transform unit of the spectral cancellers: staging, slot table and 14 paths.
`include "abt_assert.svh"

module abt_xform
  import abt_pkg::*;
  import abt_xform_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  timebase_t                                   timebase_i,
    // Only restore_paths, restore_abort and pipe_restart are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctl_t                                        ctl_i,
    input  snap_job_t                                   snap_job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [      NUM_PAIRS-1:0][DAC_W-1:0] tx_i,
    input  logic                                        tx_valid_i,
    input  logic       [      NUM_PAIRS-1:0][ERR_W-1:0] err_i,
    input  logic                                        err_valid_i,
    input  logic                                        err_first_i,
    input  logic       [    TAG_EPOCH_W-1:0]            err_epoch_i,
    input  out_stream_t [     NUM_PAIRS-1:0]            out_spec_i,
    input  xf_stream_t                                  con_i,
    input  xf_stream_t                                  cap_i,
    input  xf_stream_t                                  cap_fft_i,
    input  xf_stream_t                                  ffe_i,
    input  xf_stream_t [NUM_RES_STREAMS-1:0]            res_i,
    output xf_stream_t [      NUM_PAIRS-1:0]            tx_spec_o,
    output xf_stream_t [      NUM_PAIRS-1:0]            echo_est_o,
    output xf_stream_t [      NUM_PAIRS-1:0]            err_spec_o,
    output xf_stream_t                                  con_o,
    output xf_stream_t                                  cap_o,
    output xf_stream_t [NUM_RES_STREAMS-1:0]            res_o
);

  // SLOT TABLE
  // path  0..3   TX FFT of pair p
  // path  4..7   output IFFT of pair p, or restore FFT p
  // path  8..11  error FFT of pair p, or restore FFT 4 + p
  // path 12      constraint IFFT or capture IFFT
  // path 13      constraint FFT, or an FFE tap FFT in a frame the constraints leave free, or
  //              the second capture IFFT
  localparam int unsigned NumPaths = 14;
  localparam int unsigned PathTx = 0;
  localparam int unsigned PathOut = 4;
  localparam int unsigned PathErr = 8;
  localparam int unsigned PathConIfft = 12;
  localparam int unsigned PathConFft = 13;

  `ABT_STATIC_ASSERT(NUM_RES_STREAMS == 2 * NUM_PAIRS, "restore streams map onto eight paths")

  xf_stream_t [ NumPaths-1:0] path_in;
  out_stream_t [NUM_PAIRS-1:0] out_path_in;  // paths 4..7, 18-bit data
  logic       [ NumPaths-1:0] path_inverse;
  logic       [ NumPaths-1:0] path_flip;
  logic       [ NumPaths-1:0] path_fine;
  xf_stream_t [ NumPaths-1:0] path_out;
  xf_stream_t                 con_fft_in;

  // TX STAGING
  xf_stream_t [NUM_PAIRS-1:0] tx_fft;

  // A pipeline restart drops every job in flight, because the time base may change its
  // block length in the same cycle.
  logic                       flush;
  logic                       restore_mode;

  assign flush = ctl_i.pipe_restart;

  // Until the restore load has passed, paths 4 to 11 serve the restore streams, and the output
  // spectra and error blocks, which keep coming, are dropped at their inputs.
  assign restore_mode = ctl_i.restore_paths;

  // RESTORE ABORT
  // A load stopped before its pass hands paths 4 to 11 back with restore jobs still in them,
  // which a new output or error job would meet out of phase. restore_abort drops them, but only
  // once a restore stream has entered, so that a stop early in RESTORE does not cut an output or
  // error job started before it.
  logic restore_fed_q;
  logic res_entering;
  logic res_flush;

  always_comb begin
    res_entering = 1'b0;
    for (int s = 0; s < NUM_RES_STREAMS; s++) begin
      res_entering |= res_i[s].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_fed_q <= 1'b0;
    end else begin
      restore_fed_q <= restore_mode && (restore_fed_q || res_entering);
    end
  end

  assign res_flush = flush || (ctl_i.restore_abort && restore_fed_q);

  abt_xform_txstage u_txstage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush),
      .timebase_i(timebase_i),
      .tx_i      (tx_i),
      .tx_valid_i(tx_valid_i),
      .fft_o     (tx_fft)
  );

  // ERROR STAGING
  xf_stream_t [NUM_PAIRS-1:0] err_fft;

  abt_xform_errstage u_errstage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .timebase_i (timebase_i),
      .err_i      (err_i),
      .err_valid_i(err_valid_i),
      .err_first_i(err_first_i),
      .err_epoch_i(err_epoch_i),
      .fft_o      (err_fft)
  );

  // RESTORE INPUT
  // A restore stream brings the 32 points of taps 0..63, and the zero half follows here.
  xf_stream_t [NUM_RES_STREAMS-1:0]      res_full;
  logic       [NUM_RES_STREAMS-1:0]      res_pad_q;
  logic       [NUM_RES_STREAMS-1:0][4:0] res_pad_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_pad_q     <= '0;
      res_pad_idx_q <= '0;
    end else if (res_flush) begin
      res_pad_q <= '0;
    end else begin
      for (int s = 0; s < NUM_RES_STREAMS; s++) begin
        if (res_i[s].valid && res_i[s].last) begin
          res_pad_q[s]     <= 1'b1;
          res_pad_idx_q[s] <= '0;
        end else if (res_pad_q[s]) begin
          res_pad_idx_q[s] <= res_pad_idx_q[s] + 5'd1;
          if (res_pad_idx_q[s] == 5'd31) begin
            res_pad_q[s] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_RES_STREAMS; s++) begin
      res_full[s] = res_i[s];
      res_full[s].last = 1'b0;
      if (res_pad_q[s]) begin
        res_full[s]       = '0;
        res_full[s].valid = 1'b1;
        res_full[s].last  = (res_pad_idx_q[s] == 5'd31);
        res_full[s].idx   = {1'b1, res_pad_idx_q[s]};
      end
    end
  end

  // RESTORE EXIT
  // After RESTORE the output spectra and error blocks join the paths at their next first
  // point, because the tail of a block cut by the change of state would reach a path out of
  // frame order.
  logic       [NUM_PAIRS-1:0] out_synced_q;
  logic       [NUM_PAIRS-1:0] err_synced_q;
  out_stream_t [NUM_PAIRS-1:0] out_joined;
  xf_stream_t [NUM_PAIRS-1:0] err_joined;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_synced_q <= '1;
      err_synced_q <= '1;
    end else if (restore_mode) begin
      out_synced_q <= '0;
      err_synced_q <= '0;
    end else begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        if (out_spec_i[pair].valid && out_spec_i[pair].first) begin
          out_synced_q[pair] <= 1'b1;
        end
        if (err_fft[pair].valid && err_fft[pair].first) begin
          err_synced_q[pair] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      out_joined[pair] = out_spec_i[pair];
      err_joined[pair] = err_fft[pair];
      if (!out_synced_q[pair] && !out_spec_i[pair].first) begin
        out_joined[pair].valid = 1'b0;
      end
      if (!err_synced_q[pair] && !err_fft[pair].first) begin
        err_joined[pair].valid = 1'b0;
      end
    end
  end

  // PATH INPUTS
  function automatic out_stream_t widen(xf_stream_t stream);
    out_stream_t wide;
    wide.valid   = stream.valid;
    wide.first   = stream.first;
    wide.last    = stream.last;
    wide.idx     = stream.idx;
    wide.data.re = OUT_SPEC_W'(stream.data.re);
    wide.data.im = OUT_SPEC_W'(stream.data.im);
    wide.exp     = stream.exp;
    wide.tag     = stream.tag;
    return wide;
  endfunction

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      path_in[PathTx+pair]      = tx_fft[pair];
      path_inverse[PathTx+pair] = 1'b0;
      path_flip[PathTx+pair]    = 1'b0;

      path_in[PathOut+pair] = '0;
      if (restore_mode) begin
        out_path_in[pair]          = widen(res_full[pair]);
        path_inverse[PathOut+pair] = 1'b0;
        path_flip[PathOut+pair]    = 1'b0;
        path_in[PathErr+pair]      = res_full[NUM_PAIRS+pair];
      end else begin
        out_path_in[pair]          = out_joined[pair];
        path_inverse[PathOut+pair] = 1'b1;
        path_flip[PathOut+pair]    = 1'b1;
        path_in[PathErr+pair]      = err_joined[pair];
      end
      path_inverse[PathErr+pair] = 1'b0;
      path_flip[PathErr+pair] = 1'b0;
    end

    // The output IFFTs keep the core's fraction bits, because the estimate is far below the
    // full scale of its spectrum and would otherwise lose two bits of resolution. The restore
    // FFTs keep them as well, because a record with a leading impulse has a flat spectrum 7
    // bits below its input. The capture limits each record's sum of tap magnitudes so that
    // these outputs cannot saturate.
    path_fine = '0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      path_fine[PathOut+pair] = 1'b1;
      path_fine[PathErr+pair] = restore_mode;
    end

    path_in[PathConIfft]      = cap_i.valid ? cap_i : con_i;
    path_inverse[PathConIfft] = 1'b1;
    path_flip[PathConIfft]    = 1'b0;
    path_in[PathConFft]       = ffe_i;
    if (con_fft_in.valid) begin
      path_in[PathConFft] = con_fft_in;
    end else if (cap_fft_i.valid) begin
      path_in[PathConFft] = cap_fft_i;
    end
    path_inverse[PathConFft] = cap_fft_i.valid;
    path_flip[PathConFft]    = 1'b0;
  end

  // PATHS
  // The TX paths run forward jobs only, on DAC codes placed TX_SHIFT bits up, and the
  // constraint and capture IFFT path runs inverse jobs only.
  // The output paths take the filter bank's wider word into a core one bit wider.
  for (genvar path = 0; path < NumPaths; path++) begin : g_path
    if ((path >= PathOut) && (path < PathOut + NUM_PAIRS)) begin : g_out
      abt_xform_path #(
          .in_t      (out_stream_t),
          .CORE_WIDTH(OUT_CORE_W)
      ) u_path (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .flush_i  (res_flush),
          .in_i     (out_path_in[path-PathOut]),
          .inverse_i(path_inverse[path]),
          .flip_i   (path_flip[path]),
          .fine_i   (path_fine[path]),
          .out_o    (path_out[path])
      );
    end else begin : g_stream
      abt_xform_path #(
          .IN_ZERO_BITS((path < PathTx + NUM_PAIRS) ? TX_SHIFT : 0),
          .INVERSE_ONLY(path == PathConIfft)
      ) u_path (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .flush_i  (((path >= PathOut) && (path < PathConIfft)) ? res_flush : flush),
          .in_i     (path_in[path]),
          .inverse_i(path_inverse[path]),
          .flip_i   (path_flip[path]),
          .fine_i   (path_fine[path]),
          .out_o    (path_out[path])
      );
    end
  end

  // Paths 4..7 read out_path_in, so their entries of path_in stay zero.
  logic unused_out_slots;
  assign unused_out_slots = ^path_in[PathOut+NUM_PAIRS-1:PathOut];

  // CONSTRAINT TURNAROUND
  abt_xform_conbuf u_conbuf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush),
      .ifft_i (path_out[PathConIfft]),
      .fft_o  (con_fft_in)
  );

  // OUTPUTS
  // Inverse outputs leave in path order: position k carries time point bitrev6(k). Only the
  // points m = 0..31 are passed on, and point 31 is the last.
  function automatic xf_stream_t select(xf_stream_t stream, xf_kind_e kind);
    return (stream.valid && (stream.tag.kind == kind)) ? stream : '0;
  endfunction

  function automatic xf_stream_t first_half(xf_stream_t stream, xf_kind_e kind);
    xf_stream_t out;
    out = select(stream, kind);
    if (out.idx[5]) begin
      out = '0;
    end
    out.last = out.valid && (out.idx == 6'(NUM_SLOTS / 2 - 1));
    return out;
  endfunction

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      tx_spec_o[pair]       = path_out[PathTx+pair];
      echo_est_o[pair]      = first_half(path_out[PathOut+pair], XF_OUT_IFFT);
      err_spec_o[pair]      = select(path_out[PathErr+pair], XF_ERR_FFT);
      res_o[pair]           = select(path_out[PathOut+pair], XF_RES_FFT);
      res_o[NUM_PAIRS+pair] = select(path_out[PathErr+pair], XF_RES_FFT);
    end
    // The second capture starts an odd number of cycles after the first, so the kept points
    // of the two inverse outputs fall in alternate cycles.
    cap_o = first_half(path_out[PathConIfft], XF_CAP_IFFT) |
        first_half(path_out[PathConFft], XF_CAP_IFFT);
    con_o = (path_out[PathConFft].tag.kind == XF_CAP_IFFT) ? '0 : path_out[PathConFft];
  end

  // ASSERTIONS
  `ABT_ASSERT_IMPLY(con_and_cap_apart, cap_i.valid, !con_i.valid)
  `ABT_ASSERT_IMPLY(ffe_and_con_fft_apart, ffe_i.valid, !con_fft_in.valid)
  `ABT_ASSERT_IMPLY(cap_fft_apart, cap_fft_i.valid, !con_fft_in.valid && !ffe_i.valid)
  `ABT_ASSERT_IMPLY(cap_fft_kind, cap_fft_i.valid, cap_fft_i.tag.kind == XF_CAP_IFFT)
  `ABT_ASSERT_IMPLY(cap_streams_interleave, first_half(path_out[PathConIfft], XF_CAP_IFFT).valid,
                    !first_half(path_out[PathConFft], XF_CAP_IFFT).valid)
  `ABT_ASSERT_IMPLY(ffe_kind, ffe_i.valid, ffe_i.tag.kind == XF_FFE_FFT)
  `ABT_ASSERT_IMPLY(restore_abort_after_paths, ctl_i.restore_abort, !restore_mode)
  `ABT_COVER(cover_restore_jobs_dropped, ctl_i.restore_abort && restore_fed_q && !flush)
  for (genvar s = 0; s < NUM_RES_STREAMS; s++) begin : g_res_assert
    `ABT_ASSERT_IMPLY(restore_in_restore, res_i[s].valid, restore_mode)
    `ABT_ASSERT_IMPLY(restore_half_length, res_i[s].valid && res_i[s].first, !res_pad_q[s])
    `ABT_ASSERT_IMPLY(restore_last_at_31, res_i[s].valid && res_i[s].last,
                      res_i[s].idx == 6'(NUM_SLOTS / 2 - 1))
  end

endmodule
