// Filter bank and coefficient update against vectors of the reference model.
`include "abt_assert.svh"

module tb_canceller;
  import abt_pkg::*;
  import abt_xform_pkg::*;

  // SCENARIO LIMITS
  localparam int unsigned MaxBlocks = 32;
  localparam int unsigned Beats = MaxBlocks * NUM_PAIRS * NUM_SLOTS;
  localparam int unsigned ResBeats = MaxBlocks * NUM_RES_STREAMS * NUM_SLOTS;
  localparam int unsigned T0 = 40;  // cycle of the first sweep
  localparam int unsigned ErrOffset = 30;  // error block m arrives in block m + 3
  localparam int unsigned ConOffset = 40;  // constraint result of launch n arrives in block n + 2
  localparam int unsigned WriteOffset = 5;  // bench writes of the filter bank scenario
  localparam int unsigned OutLatency = 11;
  localparam int unsigned ConLatency = 5;
  localparam int unsigned ResOffset = 3;  // restore slots enter in sweep cycle 3
  localparam int unsigned RecipCheck = 20;
  localparam int unsigned ResetOffset = 20;  // reset in mid-block, before the error stream
  localparam int unsigned ResetCycles = 6;
  localparam int unsigned MaxReport = 20;
  localparam logic [31:0] FnvStart = 32'h811c9dc5;
  localparam logic [31:0] FnvPrime = 32'h01000193;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  initial #0.5 rst_n = 1'b0;
  int unsigned cyc = 0;

  always #1.25 clk = ~clk;

  always_ff @(posedge clk) begin
    cyc <= cyc + 1;
  end

  // VECTORS
  string dir;
  string scenario;
  int blocks;
  int switch_block;
  int reset_block;
  int period;  // cycles per block
  int rate_2g5;
  int with_restore;
  logic [5:0] order[NUM_SLOTS];
  logic [31:0] ctl_mem[MaxBlocks];
  logic [31:0] tx_mem[Beats];
  logic [7:0] tx_exp_mem[MaxBlocks*NUM_PAIRS];
  logic [2*OUT_SPEC_W-1:0] out_mem[Beats];
  logic [7:0] out_exp_mem[MaxBlocks*NUM_PAIRS];
  logic [31:0] fdl_hash_mem[MaxBlocks];
  logic [7:0] err_info_mem[MaxBlocks];
  logic [31:0] err_mem[Beats];
  logic [7:0] err_exp_mem[MaxBlocks*NUM_PAIRS];
  logic [19:0] con_info_mem[MaxBlocks];
  logic [31:0] con_mem[MaxBlocks*NUM_SLOTS];
  logic [31:0] coef_hash_mem[MaxBlocks*NUM_LANES];
  logic [47:0] con_out_mem[MaxBlocks];
  logic [23:0] recip_mem[MaxBlocks*(NUM_SLOTS+1)];
  logic [7:0] res_info_mem[MaxBlocks];
  logic [31:0] res_mem[ResBeats];
  logic [7:0] res_exp_mem[MaxBlocks*NUM_RES_STREAMS];
  coef_word_t coef_final_mem[NUM_SLOTS];
  localparam int unsigned CapBlocks = 2;
  logic [15:0] cap_info_mem[3*CapBlocks];  // per capture block: block, lane and exponent by stream
  logic [31:0] cap_mem[2*CapBlocks*NUM_SLOTS];
  coef_word_t coef_a_mem[NUM_SLOTS];
  coef_word_t coef_b_mem[NUM_SLOTS];

  function automatic int read_param(string path, string name);
    int fd;
    int value;
    string key;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    while ($fscanf(
        fd, "%s %d", key, value
    ) == 2) begin
      if (key == name) begin
        $fclose(fd);
        return value;
      end
    end
    $fclose(fd);
    return -1;
  endfunction

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) begin
      scenario = "update";
    end
    dir = {"dv/tests/cases/canceller/", scenario};
    blocks = read_param({dir, "/params.txt"}, "blocks");
    switch_block = read_param({dir, "/params.txt"}, "switch");
    reset_block = read_param({dir, "/params.txt"}, "reset");
    period = read_param({dir, "/params.txt"}, "period");
    rate_2g5 = read_param({dir, "/params.txt"}, "rate_2g5");
    with_restore = read_param({dir, "/params.txt"}, "restore");
    if (blocks <= 0 || blocks > MaxBlocks) begin
      $fatal(1, "bad block count %0d in %s", blocks, dir);
    end
    $readmemh({dir, "/order.hex"}, order);
    $readmemh({dir, "/ctl.hex"}, ctl_mem);
    $readmemh({dir, "/tx.hex"}, tx_mem);
    $readmemh({dir, "/tx_exp.hex"}, tx_exp_mem);
    $readmemh({dir, "/out.hex"}, out_mem);
    $readmemh({dir, "/out_exp.hex"}, out_exp_mem);
    $readmemh({dir, "/fdl_hash.hex"}, fdl_hash_mem);
    if (scenario == "fbank") begin
      $readmemh({dir, "/coef_a.hex"}, coef_a_mem);
      $readmemh({dir, "/coef_b.hex"}, coef_b_mem);
    end else begin
      $readmemh({dir, "/err_info.hex"}, err_info_mem);
      $readmemh({dir, "/err.hex"}, err_mem);
      $readmemh({dir, "/err_exp.hex"}, err_exp_mem);
      $readmemh({dir, "/con_info.hex"}, con_info_mem);
      $readmemh({dir, "/con.hex"}, con_mem);
      $readmemh({dir, "/coef_hash.hex"}, coef_hash_mem);
      $readmemh({dir, "/con_out.hex"}, con_out_mem);
      $readmemh({dir, "/recip.hex"}, recip_mem);
      $readmemh({dir, "/coef_final.hex"}, coef_final_mem);
      $readmemh({dir, "/cap_info.hex"}, cap_info_mem);
      $readmemh({dir, "/cap.hex"}, cap_mem);
    end
    if (with_restore == 1) begin
      $readmemh({dir, "/res_info.hex"}, res_info_mem);
      $readmemh({dir, "/res.hex"}, res_mem);
      $readmemh({dir, "/res_exp.hex"}, res_exp_mem);
    end
  end

  // DUT
  timebase_t                        timebase;
  ctl_t                             ctl;
  snap_job_t                        snap_job;
  xf_stream_t [      NUM_PAIRS-1:0] tx_spec;
  xf_stream_t [      NUM_PAIRS-1:0] err_spec;
  out_stream_t [     NUM_PAIRS-1:0] out_spec;
  xf_stream_t                       con_out;
  xf_stream_t                       con_in;
  xf_stream_t                       cap_out;
  xf_stream_t                       cap_fft_out;
  xf_stream_t [NUM_RES_STREAMS-1:0] res_in;
  abt_canc_pkg::sweep_t             sweep;
  coef_word_t                       coef_rd;
  fdl_word_t                        fdl_rd;
  fdl_exp_t                         fdl_exp;
  logic                             update_wr_valid;
  logic       [         SLOT_W-1:0] update_wr_slot;
  coef_word_t                       update_wr;
  logic                             bench_wr_valid;
  logic       [         SLOT_W-1:0] bench_wr_slot;
  coef_word_t                       bench_wr;
  logic                             coef_wr_valid;
  logic       [         SLOT_W-1:0] coef_wr_slot;
  coef_word_t                       coef_wr;
  bit                               bench_writes;

  assign bench_writes  = scenario == "fbank";
  assign coef_wr_valid = bench_writes ? bench_wr_valid : update_wr_valid;
  assign coef_wr_slot  = bench_writes ? bench_wr_slot : update_wr_slot;
  assign coef_wr       = bench_writes ? bench_wr : update_wr;
  assign timebase      = '0;

  abt_fbank u_fbank (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .timebase_i     (timebase),
      .ctl_i          (ctl),
      .tx_spec_i      (tx_spec),
      .out_spec_o     (out_spec),
      .sweep_o        (sweep),
      .coef_rd_o      (coef_rd),
      .fdl_rd_o       (fdl_rd),
      .fdl_exp_o      (fdl_exp),
      .coef_wr_valid_i(coef_wr_valid),
      .coef_wr_slot_i (coef_wr_slot),
      .coef_wr_i      (coef_wr)
  );

  abt_update u_update (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .timebase_i     (timebase),
      .ctl_i          (ctl),
      .snap_job_i     (snap_job),
      .tx_spec_i      (tx_spec),
      .err_spec_i     (err_spec),
      .sweep_i        (sweep),
      .coef_rd_i      (coef_rd),
      .fdl_rd_i       (fdl_rd),
      .fdl_exp_i      (fdl_exp),
      .coef_wr_valid_o(update_wr_valid),
      .coef_wr_slot_o (update_wr_slot),
      .coef_wr_o      (update_wr),
      .con_o          (con_out),
      .con_i          (con_in),
      .cap_o          (cap_out),
      .cap_fft_o      (cap_fft_out),
      .res_i          (res_in),
      .ffe_taps_i     ('0),
      .ffe_o          ()
  );

  // STIMULUS
  function automatic bit beat_of(int unsigned offset, output int block, output int pos);
    if (cyc < T0 + offset) begin
      return 1'b0;
    end
    block = int'((cyc - T0 - offset) / period);
    pos   = int'((cyc - T0 - offset) % period);
    return pos < NUM_SLOTS;
  endfunction

  function automatic xf_stream_t beat(int block, int pos, logic [31:0] data, logic [7:0] exp,
                                      xf_kind_e kind, int pair, int part, int epoch);
    xf_stream_t value;
    value           = '0;
    value.valid     = 1'b1;
    value.first     = pos == 0;
    value.last      = pos == NUM_SLOTS - 1;
    value.idx       = order[pos];
    value.data.re   = data[31:16];
    value.data.im   = data[15:0];
    value.exp       = exp[XF_EXP_W-1:0];
    value.tag.kind  = kind;
    value.tag.pair  = PAIR_W'(pair);
    value.tag.part  = PART_W'(part);
    value.tag.epoch = TAG_EPOCH_W'(epoch);
    return value;
  endfunction

  always_comb begin
    int block;
    int pos;
    tx_spec  = '0;
    err_spec = '0;
    con_in   = '0;
    res_in   = '0;
    if (rst_n && beat_of(0, block, pos) && block < blocks) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        tx_spec[pair] = beat(
          block,
          pos,
          tx_mem[(block*NUM_PAIRS+pair)*NUM_SLOTS+pos],
          tx_exp_mem[block*NUM_PAIRS+pair],
          XF_TX_FFT,
          pair,
          0,
          block % 16
        );
      end
    end
    if (rst_n && !bench_writes && beat_of(
            ErrOffset, block, pos
        ) && block < blocks && err_info_mem[block][4]) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        err_spec[pair] = beat(
          block,
          pos,
          err_mem[(block*NUM_PAIRS+pair)*NUM_SLOTS+pos],
          err_exp_mem[block*NUM_PAIRS+pair],
          XF_ERR_FFT,
          pair,
          0,
          int'(err_info_mem[block][3:0])
        );
      end
    end
    if (rst_n && !bench_writes && beat_of(
            ConOffset, block, pos
        ) && block < blocks && con_info_mem[block][19]) begin
      con_in = beat(
        block,
        pos,
        con_mem[block*NUM_SLOTS+pos],
        8'(con_info_mem[block][4:0]),
        XF_CON_FFT,
        int'(con_info_mem[block][18:17]),
        int'(con_info_mem[block][16:13]),
        int'(con_info_mem[block][12:9])
      );
    end
    if (rst_n && with_restore == 1 && beat_of(
            ResOffset, block, pos
        ) && block < blocks && res_info_mem[block][7]) begin
      for (int stream = 0; stream < NUM_RES_STREAMS; stream++) begin
        int lane;
        lane = 8 * int'(res_info_mem[block][6:4]) + stream;
        if (lane < NUM_LANES) begin
          res_in[stream] = beat(
            block,
            pos,
            res_mem[(block*NUM_RES_STREAMS+stream)*NUM_SLOTS+pos],
            res_exp_mem[block*NUM_RES_STREAMS+stream],
            XF_RES_FFT,
            lane / NUM_PARTS,
            lane % NUM_PARTS,
            int'(res_info_mem[block][3:0])
          );
        end
      end
    end
  end

  // Controls of block b hold from five cycles before its sweep starts.
  always_comb begin
    int block;
    int pos;
    logic [31:0] word;
    ctl      = '0;
    snap_job = '0;
    block    = (cyc + 5 < T0) ? 0 : int'((cyc + 5 - T0) / period);
    if (block >= blocks) begin
      block = blocks - 1;
    end
    word = ctl_mem[block];
    ctl.rate = (rate_2g5 == 1) ? RATE_2G5 : RATE_5G;
    ctl.echo_adapt = word[22];
    ctl.next_adapt = word[21];
    ctl.mu_echo = word[20:16];
    ctl.mu_next = word[15:11];
    ctl.freeze = word[10:7];
    ctl.echo_parts = word[6:3];
    // A capture job names lane l for the first stream and l + 1 for the second.
    if (word[23]) begin
      snap_job.capture     = 1'b1;
      snap_job.pair        = PAIR_W'(word[31:26] / NUM_PARTS);
      snap_job.part        = PART_W'(word[31:26] % NUM_PARTS);
      snap_job.capture_fft = 1'b1;
      snap_job.pair_fft    = PAIR_W'((word[31:26] + 1) / NUM_PARTS);
      snap_job.part_fft    = PART_W'((word[31:26] + 1) % NUM_PARTS);
      snap_job.epoch       = TAG_EPOCH_W'(block);
    end
    if (word[25]) begin
      snap_job.restore = 1'b1;
      snap_job.pair    = PAIR_W'(word[31:26] / NUM_PARTS);
      snap_job.part    = PART_W'(word[31:26] % NUM_PARTS);
      snap_job.epoch   = TAG_EPOCH_W'(block);
    end
    for (int next = 0; next < blocks; next++) begin
      if (ctl_mem[next][24] && cyc == T0 + next * period - 10) begin
        ctl.pipe_restart = 1'b1;
      end
    end
  end

  always_comb begin
    int block;
    int pos;
    bench_wr_valid = 1'b0;
    bench_wr_slot  = '0;
    bench_wr       = '0;
    if (rst_n && bench_writes && beat_of(WriteOffset, block, pos) && block < blocks) begin
      bench_wr_valid = 1'b1;
      bench_wr_slot  = order[pos];
      bench_wr       = (block < switch_block) ? coef_a_mem[order[pos]] : coef_b_mem[order[pos]];
    end
  end

  // CHECKS
  int errors = 0;
  int checks = 0;
  int out_count[MaxBlocks];
  int write_count[MaxBlocks];
  logic [31:0] fdl_hash;
  logic [31:0] con_hash;
  logic [31:0] lane_hash[NUM_LANES];
  bit con_seen[MaxBlocks];

  function automatic logic [31:0] fnv(logic [31:0] value, logic [31:0] chunk);
    return (value * FnvPrime) ^ chunk;
  endfunction

  task automatic mismatch(string what);
    errors++;
    if (errors <= MaxReport) begin
      $display("[%0t] MISMATCH %s", $time, what);
    end
  endtask

  // Output spectra
  always @(posedge clk) begin
    int block;
    int pos;
    if (rst_n && out_spec[0].valid && !(beat_of(OutLatency, block, pos) && block < blocks)) begin
      mismatch($sformatf("output slot outside the expected cycles at %0d", cyc));
    end else if (rst_n && out_spec[0].valid && block != reset_block) begin
      out_count[block]++;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        logic [2*OUT_SPEC_W-1:0] want;
        want = out_mem[(block*NUM_PAIRS+pair)*NUM_SLOTS+pos];
        checks++;
        if (out_spec[pair].idx != order[pos] || out_spec[pair].first != (pos == 0) ||
            out_spec[pair].last != (pos == NUM_SLOTS - 1) ||
            out_spec[pair].tag.epoch != TAG_EPOCH_W'(block) ||
            out_spec[pair].tag.kind != XF_OUT_IFFT || out_spec[pair].tag.pair != PAIR_W'(pair))
        begin
          mismatch($sformatf("block %0d pair %0d beat %0d framing", block, pair, pos));
        end
        if ({out_spec[pair].data.re, out_spec[pair].data.im} !== want ||
            out_spec[pair].exp !== out_exp_mem[block*NUM_PAIRS+pair][XF_EXP_W-1:0]) begin
          mismatch($sformatf(
                   "block %0d pair %0d slot %0d out %h exp %0d, model %h exp %0d",
                   block,
                   pair,
                   order[pos],
                   {
                     out_spec[pair].data.re, out_spec[pair].data.im
                   },
                   out_spec[pair].exp,
                   want,
                   $signed(
                       out_exp_mem[block*NUM_PAIRS+pair][XF_EXP_W-1:0]
                   )
                   ));
        end
      end
    end
  end

  // Delay line taps
  always @(posedge clk) begin
    int block;
    int pos;
    logic [31:0] value;
    if (rst_n && sweep[1].valid && beat_of(1, block, pos) && block != reset_block) begin
      value = (pos == 0) ? FnvStart : fdl_hash;
      if (sweep[1].slot != order[pos] || sweep[1].first != (pos == 0)) begin
        mismatch($sformatf("sweep %0d beat %0d slot %0d", block, pos, sweep[1].slot));
      end
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        for (int delay = 0; delay < FDL_TAPS; delay++) begin
          value = fnv(value, {4'b0, fdl_rd[pair][delay].re, fdl_rd[pair][delay].im});
        end
      end
      if (pos == NUM_SLOTS - 1) begin
        for (int pair = 0; pair < NUM_PAIRS; pair++) begin
          for (int delay = 0; delay < FDL_TAPS; delay++) begin
            value = fnv(value, {27'b0, fdl_exp[pair][delay]});
          end
        end
        checks++;
        if (value !== fdl_hash_mem[block]) begin
          mismatch($sformatf("sweep %0d delay line taps", block));
        end
      end
      fdl_hash = value;
    end
  end

  // Coefficient writes of the update
  always @(posedge clk) begin
    int block;
    int pos;
    if (rst_n && !bench_writes && update_wr_valid && beat_of(
            WriteOffset, block, pos
        ) && block != reset_block) begin
      write_count[block]++;
      if (update_wr_slot != order[pos]) begin
        mismatch($sformatf("block %0d write beat %0d slot %0d", block, pos, update_wr_slot));
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic [39:0] word;
        logic [31:0] value;
        word = update_wr[lane];
        value = (pos == 0) ? FnvStart : lane_hash[lane];
        value = fnv(value, word[31:0]);
        value = fnv(value, {24'b0, word[39:32]});
        lane_hash[lane] = value;
        if (pos == NUM_SLOTS - 1) begin
          checks++;
          if (value !== coef_hash_mem[block*NUM_LANES+lane]) begin
            mismatch($sformatf(
                     "block %0d coefficients of pair %0d partition %0d",
                     block,
                     lane / NUM_PARTS,
                     lane % NUM_PARTS
                     ));
          end
        end
      end
      if (block == blocks - 1) begin
        checks++;
        if (update_wr !== coef_final_mem[update_wr_slot]) begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            if (update_wr[lane] !== coef_final_mem[update_wr_slot][lane]) begin
              mismatch($sformatf(
                       "final slot %0d pair %0d partition %0d: %h, model %h",
                       update_wr_slot,
                       lane / NUM_PARTS,
                       lane % NUM_PARTS,
                       update_wr[lane],
                       coef_final_mem[update_wr_slot][lane]
                       ));
            end
          end
        end
      end
    end
  end

  // Capture streams
  // Stream 0 leaves with the constraint launch, stream 1 seven cycles later, both in sweep order
  // and only in a capture block.
  localparam int unsigned CapFftDelay = 7;
  int cap_beats[CapBlocks][2];

  function automatic int cap_index(int block);
    for (int index = 0; index < CapBlocks; index++) begin
      if (int'(cap_info_mem[3*index]) == block) return index;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    int block;
    int pos;
    int index;
    int lane;
    int line;
    xf_stream_t stream;
    for (int number = 0; number < 2; number++) begin
      stream = number ? cap_fft_out : cap_out;
      if (rst_n && !bench_writes && stream.valid) begin
        index = beat_of(ConLatency + number * CapFftDelay, block, pos) ? cap_index(block) : -1;
        if (index < 0) begin
          mismatch($sformatf("capture stream %0d out of a capture block (cycle %0d)", number, cyc));
        end else begin
          cap_beats[index][number]++;
          line = 3 * index + 1 + number;
          lane = int'(cap_info_mem[line][15:8]);
          if (stream.idx != order[pos] || stream.first != (pos == 0) ||
              stream.last != (pos == NUM_SLOTS - 1) || stream.tag.kind != XF_CAP_IFFT ||
              int'(stream.tag.pair) * NUM_PARTS + int'(stream.tag.part) != lane ||
              stream.exp != cap_info_mem[line][XF_EXP_W-1:0] ||
              {stream.data.re, stream.data.im} != cap_mem[(2*index+number)*NUM_SLOTS+pos]) begin
            mismatch($sformatf(
                     "block %0d capture stream %0d beat %0d: lane %0d exp %0d data %h, model lane %0d exp %0d data %h",
                     block,
                     number,
                     pos,
                     int'(stream.tag.pair) * NUM_PARTS + int'(stream.tag.part),
                     stream.exp,
                     {
                       stream.data.re, stream.data.im
                     },
                     lane,
                     cap_info_mem[line][XF_EXP_W-1:0],
                     cap_mem[(2*index+number)*NUM_SLOTS+pos]
                     ));
          end
          if (pos == NUM_SLOTS - 1) checks++;
        end
      end
    end
  end

  // Constraint launches
  always @(posedge clk) begin
    int block;
    int pos;
    logic [47:0] want;
    logic [31:0] value;
    if (rst_n && !bench_writes && con_out.valid && beat_of(
            ConLatency, block, pos
        ) && block != reset_block) begin
      want = con_out_mem[block];
      value = (pos == 0) ? FnvStart : con_hash;
      value = fnv(value, {con_out.data.re, con_out.data.im});
      con_hash = value;
      if (con_out.idx != order[pos] || con_out.first != (pos == 0) ||
          con_out.tag.kind != XF_CON_IFFT || !want[42] ||
          {con_out.tag.pair, con_out.tag.part, con_out.tag.epoch} != want[41:32] ||
          con_out.exp != want[47:43]) begin
        mismatch($sformatf(
                 "block %0d constraint launch beat %0d tag %h exp %0d, model %h exp %0d",
                 block,
                 pos,
                 {
                   con_out.tag.pair, con_out.tag.part, con_out.tag.epoch
                 },
                 con_out.exp,
                 want[41:32],
                 want[47:43]
                 ));
      end
      if (pos == NUM_SLOTS - 1) begin
        checks++;
        con_seen[block] = 1'b1;
        if (value !== want[31:0]) begin
          mismatch($sformatf("block %0d constraint launch data", block));
        end
      end
    end
  end

  // Reciprocal table, checked per bin while it holds the value of the latest sweep
  always @(posedge clk) begin
    int block;
    int pos;
    if (rst_n && !bench_writes && beat_of(
            RecipCheck, block, pos
        ) && block < blocks && block != reset_block) begin
      for (int half = 0; half < 2; half++) begin
        int bin;
        logic [23:0] want;
        logic [20:0] got;
        bin = (order[pos] == 0) ? 64 * half : int'(order[pos]);
        if (half == 0 || order[pos] == 0) begin
          want = recip_mem[block*(NUM_SLOTS+1)+bin];
          got  = {u_update.u_norm.recip_q[bin], u_update.u_norm.recip_lead_q[bin]};
          if (!want[21]) begin
            checks++;
            if (got !== want[20:0]) begin
              mismatch($sformatf(
                       "block %0d reciprocal of bin %0d: %h, model %h", block, bin, got, want[20:0]
                       ));
            end
          end
        end
      end
    end
  end

  // RUN
  initial begin
    int limit;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    limit = T0 + (blocks + 1) * period + 40;
    while (cyc < limit) begin
      @(posedge clk);
      if (reset_block >= 0 && cyc == T0 + reset_block * period + ResetOffset) begin
        rst_n <= 1'b0;
        repeat (ResetCycles) @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    for (int block = 0; block < blocks; block++) begin
      if (block != reset_block && out_count[block] != NUM_SLOTS) begin
        mismatch($sformatf("block %0d has %0d output slots", block, out_count[block]));
      end
      if (block != reset_block && !bench_writes && write_count[block] != NUM_SLOTS) begin
        mismatch($sformatf("block %0d has %0d coefficient writes", block, write_count[block]));
      end
    end
    if (!bench_writes) begin
      for (int index = 0; index < CapBlocks; index++) begin
        for (int number = 0; number < 2; number++) begin
          if (cap_info_mem[3*index] != 16'hFF && cap_beats[index][number] != NUM_SLOTS) begin
            mismatch($sformatf("capture block %0d stream %0d has %0d beats",
                               cap_info_mem[3*index], number, cap_beats[index][number]));
          end
        end
      end
    end
    if (!bench_writes) begin
      for (int block = 0; block < blocks; block++) begin
        if (block != reset_block && con_seen[block] != con_out_mem[block][42]) begin
          mismatch($sformatf(
                   "block %0d constraint launch %0d, model %0d",
                   block,
                   con_seen[block],
                   con_out_mem[block][42]
                   ));
        end
      end
    end

    $display("%s: %0d checks, %0d mismatches", scenario, checks, errors);
    if (errors != 0 || checks == 0) begin
      $error("canceller bench failed");
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #100us;
    $error("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
