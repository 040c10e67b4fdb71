// Testbench of the snapshot store: window, capture, verify pass and restore streams.
module tb_abt_snap;
  import abt_pkg::*;

  localparam int TimeoutCycles = 400000;
  localparam int AccessTimeout = 50;
  localparam int RestoreTimeout = 3000;
  localparam int CaptureTimeout = 80 * 128;

  // RECORD LAYOUT
  localparam int RowBits = 204;
  localparam int HeaderRow = 240;
  localparam int PairRowBase = 224;
  localparam int Lanes = 56;
  // The restore FFT output of a stream that starts in this block cycle meets the sweep's merge
  // stage, 115 cycles later in block cycle 58, at both rates.
  localparam int ResStart5g = 7;
  localparam int ResStart2g5 = 71;
  localparam logic [15:0] ValidMark = 16'hA55A;

  typedef logic [RowBits-1:0] row_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   cycles = 0;

  always #1.25ns clk = !clk;

  // DUT

  timebase_t timebase;
  ctl_t      ctl;
  cfg_t      cfg;
  logic capture, restore, abort;
  logic busy, valid, done, pass, refuse;
  logic [NUM_PAIRS-1:0][MSE_W-1:0] mse_ref;
  logic win_req, win_we, win_ack, win_err;
  logic [SNAP_ADDR_W-1:0] win_addr;
  logic [APB_DATA_W-1:0] win_wdata, win_rdata;
  snap_job_t job;
  xf_stream_t cap;
  xf_stream_t [NUM_RES_STREAMS-1:0] res;
  logic [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_live, ffe_load_taps;
  logic signed [FREQ_W-1:0] freq_live, freq_load_value;
  logic [NUM_PAIRS-1:0][AGC_W-1:0] agc_live, agc_load;
  logic [NUM_PAIRS-1:0][DC_W-1:0] dc_live, dc_load;
  logic [NUM_PAIRS-1:0][MSE_W-1:0] mse_lt;
  logic ffe_load, freq_load, conv_load;

  abt_snap u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .timebase_i       (timebase),
      .ctl_i            (ctl),
      .cfg_i            (cfg),
      .capture_i        (capture),
      .restore_i        (restore),
      .abort_i          (abort),
      .busy_o           (busy),
      .valid_o          (valid),
      .done_o           (done),
      .pass_o           (pass),
      .refuse_o         (refuse),
      .mse_ref_o        (mse_ref),
      .win_req_i        (win_req),
      .win_we_i         (win_we),
      .win_addr_i       (win_addr),
      .win_wdata_i      (win_wdata),
      .win_ack_o        (win_ack),
      .win_rdata_o      (win_rdata),
      .win_err_o        (win_err),
      .job_o            (job),
      .cap_i            (cap),
      .res_o            (res),
      .ffe_taps_i       (ffe_live),
      .freq_i           (freq_live),
      .agc_gain_i       (agc_live),
      .dc_offset_i      (dc_live),
      .mse_lt_i         (mse_lt),
      .ffe_load_o       (ffe_load),
      .ffe_load_taps_o  (ffe_load_taps),
      .freq_load_o      (freq_load),
      .freq_load_value_o(freq_load_value),
      .conv_load_o      (conv_load),
      .agc_load_gain_o  (agc_load),
      .dc_load_o        (dc_load)
  );

  // TIME BASE

  rate_e tb_rate = RATE_5G;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timebase <= '{sym_en: 1'b1, blk_start: 1'b1, cycle: '0, epoch: 16'h3A70, rate: RATE_5G};
    end else begin
      logic [CYCLE_W-1:0] next_cycle;
      next_cycle = (timebase.cycle == ((timebase.rate == RATE_5G) ? 7'd63 : 7'd127)) ? '0 :
          timebase.cycle + 1'b1;
      timebase.cycle     <= next_cycle;
      timebase.blk_start <= next_cycle == '0;
      timebase.sym_en    <= (timebase.rate == RATE_5G) || !next_cycle[0];
      if (next_cycle == '0) begin
        timebase.epoch <= timebase.epoch + 1'b1;
        timebase.rate  <= tb_rate;
      end
    end
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > TimeoutCycles) begin
      $display("ERROR: watchdog expired after %0d cycles", cycles);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      $display("ERROR: %s (cycle %0d)", message, cycles);
    end
  endtask

  // REFERENCE MODEL OF THE STORED SET

  rate_e m_rate;
  role_e m_role;
  int    m_parts;
  int    m_epoch;
  int    m_freq;
  int    m_taps  [    Lanes] [      64];
  int    m_exp   [    Lanes];
  int    m_extra [    Lanes] [       4];  // row shift beyond the record exponent
  int    m_ffe   [NUM_PAIRS] [FFE_TAPS];
  int    m_agc   [NUM_PAIRS];
  int    m_dc    [NUM_PAIRS];
  int    m_mse   [NUM_PAIRS];

  function automatic int echo_active(rate_e rate, int parts);
    return (rate == RATE_5G) ? parts : (parts + 1) / 2;
  endfunction

  function automatic bit lane_active(rate_e rate, int parts, int lane);
    int part = lane % 14;
    if (part < 8) return part < echo_active(rate, parts);
    return (rate == RATE_5G) || ((part - 8) % 2 == 0);
  endfunction

  // Load blocks of a restore and the block in which a lane is loaded. Stream s carries lanes
  // 8g+s. At 5G it takes every group in turn, and at 2.5G only its active lanes in group order.
  function automatic int lane_block(rate_e rate, int parts, int lane);
    int block = 0;
    for (int below = lane % NUM_RES_STREAMS; below < lane; below += NUM_RES_STREAMS) begin
      if (rate == RATE_5G || lane_active(rate, parts, below)) block++;
    end
    return block;
  endfunction

  function automatic bit lane_loaded(rate_e rate, int parts, int lane);
    return (rate == RATE_5G) || lane_active(rate, parts, lane);
  endfunction

  function automatic int load_blocks(rate_e rate, int parts);
    int blocks = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane_loaded(rate, parts, lane) && lane_block(rate, parts, lane) + 1 > blocks) begin
        blocks = lane_block(rate, parts, lane) + 1;
      end
    end
    return blocks;
  endfunction

  function automatic int record_count(rate_e rate, int parts);
    return 4 * (echo_active(rate, parts) + ((rate == RATE_5G) ? 6 : 3)) + 4;
  endfunction

  // CRC-16, polynomial 0x1021, initial 0xFFFF, one bit at a time
  function automatic logic [15:0] crc_bits(bit message[$]);
    logic [15:0] crc = 16'hFFFF;
    foreach (message[index]) begin
      bit feedback = crc[15] ^ message[index];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  function automatic void append_row(ref bit message[$], input row_t row);
    for (int index = RowBits - 1; index >= 0; index--) message.push_back(row[index]);
  endfunction

  // Row shift limits of rows 0 to 3
  localparam int RowShiftMax[4] = '{0, 3, 3, 1};

  function automatic logic [47:0] trailer(int id, int exponent, int extra[4], int epoch,
                                          logic [15:0] crc);
    return {6'(id), 5'(exponent), 1'(extra[3]), 2'(extra[2]), 2'(extra[1]), 16'(epoch), crc};
  endfunction

  // Rows of record id (lane 0..55 or pair record 56..59) with the given epoch
  function automatic void build_record(int id, int epoch, output row_t rows[4]);
    int exponent = 0;
    int extra[4] = '{0, 0, 0, 0};
    logic [15:0] crc;
    bit message[$];
    for (int row = 0; row < 4; row++) rows[row] = '0;
    if (id < Lanes) begin
      exponent = m_exp[id];
      extra = m_extra[id];
      for (int tap = 0; tap < 64; tap++) begin
        rows[tap/16][12*(tap%16)+:12] = 12'(m_taps[id][tap]);
      end
    end else begin
      int pair = id - Lanes;
      for (int tap = 0; tap < FFE_TAPS; tap++) begin
        rows[tap/12][16*(tap%12)+:16] = 16'(m_ffe[pair][tap]);
      end
      rows[3][11:0]  = 12'(m_agc[pair]);
      rows[3][27:12] = 16'(m_dc[pair]);
      rows[3][43:28] = 16'(m_mse[pair]);
    end
    for (int row = 0; row < 4; row++) begin
      logic [47:0] side = trailer(id, exponent, extra, epoch, 16'h0000);
      rows[row][203:192] = side[47-12*row-:12];
      append_row(message, rows[row]);
    end
    crc = crc_bits(message);
    rows[2][195:192] = crc[15:12];
    rows[3][203:192] = crc[11:0];
  endfunction

  function automatic row_t build_header(bit with_mark);
    row_t row = '0;
    bit   message  [$];
    row[31:16] = 16'(m_epoch);
    row[51:32] = 20'(m_freq);
    row[57:52] = 6'(record_count(m_rate, m_parts));
    row[61:58] = 4'(m_parts);
    row[62]    = m_role;
    row[63]    = m_rate;
    row[79:64] = with_mark ? ValidMark : 16'h0000;
    append_row(message, row);
    row[15:0] = crc_bits(message);
    return row;
  endfunction

  // Only the test sequence draws. A statement draws at most once where a simulator may take
  // its operands or arguments in any order.
  abt_rand_pkg::abt_rand draws = new("test");

  function automatic void randomize_model(rate_e rate, role_e role, int parts);
    m_rate  = rate;
    m_role  = role;
    m_parts = parts;
    m_epoch = draws.range(0, 65535);
    m_freq  = draws.range(0, (1 << FREQ_W) - 1);
    for (int lane = 0; lane < Lanes; lane++) begin
      m_exp[lane] = draws.range(0, 12);
      for (int row = 0; row < 4; row++) m_extra[lane][row] = draws.range(0, RowShiftMax[row]);
      for (int tap = 0; tap < 64; tap++) m_taps[lane][tap] = draws.range(0, 4095);
    end
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int tap = 0; tap < FFE_TAPS; tap++) m_ffe[pair][tap] = draws.range(0, 65535);
      m_agc[pair] = draws.range(0, 4095);
      m_dc[pair]  = draws.range(0, 65535);
      m_mse[pair] = draws.range(0, 65535);
    end
  endfunction

  // WINDOW

  task automatic window(input bit write, input int address, input logic [31:0] data,
                        output logic [31:0] read_data, output bit error);
    int waited = 0;
    @(negedge clk);
    win_req   = 1'b1;
    win_we    = write;
    win_addr  = SNAP_ADDR_W'(address);
    win_wdata = data;
    do begin
      @(negedge clk);
      waited++;
    end while (!win_ack && waited < AccessTimeout);
    check(win_ack, $sformatf("window access to %0d not acknowledged", address));
    read_data = win_rdata;
    error     = win_err;
    win_req   = 1'b0;
    win_we    = 1'b0;
  endtask

  task automatic write_word(int address, logic [31:0] data);
    logic [31:0] unused;
    bit error;
    window(1'b1, address, data, unused, error);
    check(!error, $sformatf("window write to %0d refused", address));
  endtask

  task automatic read_word(int address, output logic [31:0] data);
    bit error;
    window(1'b0, address, '0, data, error);
    check(!error, $sformatf("window read of %0d refused", address));
  endtask

  task automatic write_row(int row, row_t data);
    for (int word = 0; word < 7; word++) begin
      write_word(8 * row + word, (word < 6) ? data[32*word+:32] : {20'b0, data[203:192]});
    end
  endtask

  task automatic read_row(int row, output row_t data);
    logic [31:0] word_data;
    for (int word = 0; word < 7; word++) begin
      read_word(8 * row + word, word_data);
      if (word < 6) data[32*word+:32] = word_data;
      else begin
        data[203:192] = word_data[11:0];
        check(word_data[31:12] == '0, $sformatf("row %0d word 6 carries bits above 203", row));
      end
    end
  endtask

  task automatic write_record(int id, int epoch);
    row_t rows[4];
    build_record(id, epoch, rows);
    for (int row = 0; row < 4; row++) write_row(4 * id + row, rows[row]);
  endtask

  // The whole set, with unchecked rows of inactive lanes filled with noise
  task automatic write_set();
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane_active(m_rate, m_parts, lane)) begin
        write_record(lane, m_epoch);
      end else begin
        for (int row = 0; row < 4; row++) begin
          logic [31:0] noise[8];
          foreach (noise[word]) noise[word] = draws.next32();
          write_row(4 * lane + row, {
                    noise[0], noise[1], noise[2], noise[3], noise[4], noise[5], noise[6], noise[7]
                    });
        end
      end
    end
    for (int pair = 0; pair < NUM_PAIRS; pair++) write_record(Lanes + pair, m_epoch);
    write_row(HeaderRow, build_header(1'b1));
  endtask

  // CAPTURE STREAM SOURCE

  // Answers each capture job as the transform unit does, one block after the job: from cycle 20
  // the first job's 32 kept points leave in bit-reversed order in every second cycle, and the
  // second job's 7 cycles later, so the two records arrive interleaved. With cap_delay set, each
  // job is answered that many blocks later, as the last records of the transform unit are. A
  // result keeps the data of its launch and still leaves after an abort. Only jobs taken in the
  // current generation of the test are counted.
  localparam int SecondOffset = 7;
  int cap_re[Lanes][64];
  int cap_im[Lanes][64];
  int cap_exp[Lanes];
  int cap_jobs[Lanes];
  int cap_pairs;
  int cap_generation = 0;
  int cap_prev_generation = 0;
  int cap_delay = 0;
  snap_job_t cap_queue[$];
  int cap_queue_generation[$];
  bit cap_running[2] = '{1'b0, 1'b0};
  int cap_pos[2];
  int cap_lane[2];
  int cap_epoch[2];
  int cap_data_re[2][64];
  int cap_data_im[2][64];
  int cap_data_exp[2];
  snap_job_t cap_prev = '0;

  function automatic void launch(int stream, int lane, int epoch);
    if (cap_prev_generation == cap_generation) cap_jobs[lane]++;
    cap_running[stream]  = 1'b1;
    cap_pos[stream]      = 0;
    cap_lane[stream]     = lane;
    cap_epoch[stream]    = epoch;
    cap_data_exp[stream] = cap_exp[lane];
    for (int point = 0; point < 64; point++) begin
      cap_data_re[stream][point] = cap_re[lane][point];
      cap_data_im[stream][point] = cap_im[lane][point];
    end
  endfunction

  function automatic int bitrev5(int value);
    int result = 0;
    for (int b = 0; b < 5; b++) if (value[b]) result |= 1 << (4 - b);
    return result;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      cap         = '0;
      cap_running = '{1'b0, 1'b0};
      cap_queue.delete();
      cap_queue_generation.delete();
    end else begin
      if (timebase.cycle == 7'd20 && cap_prev.capture) begin
        launch(0, cap_prev.pair * 14 + cap_prev.part, cap_prev.epoch);
      end
      if (timebase.cycle == 7'(20 + SecondOffset) && cap_prev.capture && cap_prev.capture_fft) begin
        if (cap_prev_generation == cap_generation) cap_pairs++;
        launch(1, cap_prev.pair_fft * 14 + cap_prev.part_fft, cap_prev.epoch);
      end
      if (timebase.cycle == 7'(20 + SecondOffset)) begin
        cap_queue.push_back(job);
        cap_queue_generation.push_back(cap_generation);
        if (cap_queue.size() > cap_delay) begin
          cap_prev            = cap_queue.pop_front();
          cap_prev_generation = cap_queue_generation.pop_front();
        end else begin
          cap_prev = '0;
        end
      end
      cap = '0;
      for (int stream = 0; stream < 2; stream++) begin
        if (cap_running[stream]) begin
          if (cap_pos[stream] % 2 == 0) begin
            automatic int point = bitrev5(cap_pos[stream] / 2);
            automatic int lane = cap_lane[stream];
            cap.valid     = 1'b1;
            cap.first     = point == 0;
            cap.last      = point == 31;
            cap.idx       = SLOT_W'(point);
            cap.data.re   = XF_W'(cap_data_re[stream][point]);
            cap.data.im   = XF_W'(cap_data_im[stream][point]);
            cap.exp       = XF_EXP_W'(cap_data_exp[stream]);
            cap.tag.kind  = XF_CAP_IFFT;
            cap.tag.pair  = PAIR_W'(lane / 14);
            cap.tag.part  = PART_W'(lane % 14);
            cap.tag.epoch = TAG_EPOCH_W'(cap_epoch[stream]);
          end
          cap_pos[stream]++;
          if (cap_pos[stream] == 64) cap_running[stream] = 1'b0;
        end
      end
    end
  end

  // Largest shift that keeps every word of the record's first 32 points in 16 bits and the
  // magnitude sum of those words under 2^19, with the stored exponent at -12 or above
  function automatic int record_shift(int lane, int exponent);
    int shift = 0;
    bit fits = 1'b1;
    longint sum = 0;
    for (int point = 0; point < 32; point++) begin
      sum += (cap_re[lane][point] < 0) ? -cap_re[lane][point] : cap_re[lane][point];
      sum += (cap_im[lane][point] < 0) ? -cap_im[lane][point] : cap_im[lane][point];
    end
    while (fits && (shift < 15) && (exponent - shift > -12)) begin
      if (sum * (longint'(1) << (shift + 1)) >= (longint'(1) << 19)) fits = 1'b0;
      for (int point = 0; point < 32; point++) begin
        int doubled_re = cap_re[lane][point] * (1 << (shift + 1));
        int doubled_im = cap_im[lane][point] * (1 << (shift + 1));
        if ((doubled_re > 32767) || (doubled_re < -32768) || (doubled_im > 32767) ||
            (doubled_im < -32768)) begin
          fits = 1'b0;
        end
      end
      if (fits) shift++;
    end
    return shift;
  endfunction

  // Further shift of one row, up to its limit, that keeps the row's words in 16 bits
  function automatic int row_shift(int lane, int row, int shift);
    int extra = 0;
    bit fits = 1'b1;
    while (fits && (extra < RowShiftMax[row]) && (shift + extra < 15)) begin
      for (int point = 8 * row; point < 8 * row + 8; point++) begin
        int doubled_re = cap_re[lane][point] * (1 << (shift + extra + 1));
        int doubled_im = cap_im[lane][point] * (1 << (shift + extra + 1));
        if ((doubled_re > 32767) || (doubled_re < -32768) || (doubled_im > 32767) ||
            (doubled_im < -32768)) begin
          fits = 1'b0;
        end
      end
      if (fits) extra++;
    end
    return extra;
  endfunction

  function automatic int to_tap(int value);
    int rounded = (value + 8) >>> 4;
    if (rounded > 2047) return 2047;
    if (rounded < -2048) return -2048;
    return rounded;
  endfunction

  // RESTORE STREAM CHECKER

  bit res_check = 1'b0;
  int res_points[Lanes];
  int res_block[Lanes];
  int res_first_cycle[$];

  always @(negedge clk) begin
    if (rst_n && res_check) begin
      automatic int block_point = -1;
      automatic bit block_first = 1'b0;
      for (int stream = 0; stream < NUM_RES_STREAMS; stream++) begin
        if (res[stream].valid && block_point < 0) block_point = res[stream].idx;
        if (res[stream].valid && res[stream].first) block_first = 1'b1;
      end
      if (block_first) res_first_cycle.push_back(int'(timebase.cycle));
      for (int stream = 0; stream < NUM_RES_STREAMS; stream++) begin
        if (res[stream].valid) begin
          automatic int lane = res[stream].tag.pair * 14 + res[stream].tag.part;
          automatic int point = res[stream].idx;
          automatic bit active = lane_active(m_rate, m_parts, lane);
          logic signed [XF_W-1:0] expect_re, expect_im;
          logic signed [XF_EXP_W-1:0] expect_exp;
          expect_re  = '0;
          expect_im  = '0;
          if (active) begin
            expect_re = XF_W'(m_taps[lane][2*point] << 4);
            expect_im = XF_W'(m_taps[lane][2*point+1] << 4);
            expect_re = expect_re >>> m_extra[lane][point/8];
            expect_im = expect_im >>> m_extra[lane][point/8];
          end
          expect_exp = active ? XF_EXP_W'(m_exp[lane] - 4) : '0;
          check(res[stream].tag.kind == XF_RES_FFT, "restore stream tag kind");
          check(res[stream].idx == block_point, "restore streams not aligned");
          if (m_rate == RATE_5G) check(res[0].valid, "5G restore stream 0 idle");
          if (point == 0) begin
            res_block[lane] = res_first_cycle.size() - 1;
            check(res_block[lane] == lane_block(m_rate, m_parts, lane), $sformatf(
                  "lane %0d in load block %0d, expected %0d", lane, res_block[lane],
                  lane_block(m_rate, m_parts, lane)));
          end
          check(lane % NUM_RES_STREAMS == stream, $sformatf("lane %0d on stream %0d", lane, stream
                ));
          check(res[stream].first == (point == 0) && res[stream].last == (point == 31),
                "restore stream first/last marks");
          check(res[stream].data.re == expect_re && res[stream].data.im == expect_im, $sformatf(
                "restore lane %0d point %0d data %h %h expected %h %h",
                lane,
                point,
                res[stream].data.re,
                res[stream].data.im,
                expect_re,
                expect_im
                ));
          check(res[stream].exp == expect_exp, $sformatf("restore lane %0d exponent", lane));
          check(point == res_points[lane], $sformatf("restore lane %0d point order", lane));
          res_points[lane]++;
        end
      end
    end
  end

  // SEQUENCES

  task automatic set_modes(rate_e rate, role_e role, int parts);
    ctl            = '0;
    ctl.rate       = rate;
    ctl.role       = role;
    ctl.echo_parts = 4'(parts);
  endtask

  task automatic wait_block_start();
    do @(negedge clk); while (!timebase.blk_start);
  endtask

  // Returns 1 on pass, 0 on refuse, and the cycles from request to verdict
  task automatic run_restore(output bit passed, output int latency, input bit check_streams);
    int waited = 0;
    foreach (res_points[lane]) res_points[lane] = 0;
    res_first_cycle.delete();
    res_check = check_streams;
    wait_block_start();
    restore = 1'b1;
    @(negedge clk);
    restore = 1'b0;
    while (!pass && !refuse && waited < RestoreTimeout) begin
      @(negedge clk);
      waited++;
    end
    passed  = pass;
    latency = waited + 1;
    check(pass || refuse, "restore gave no verdict");
    check(!(pass && refuse), "restore passed and refused");
    if (pass) begin
      check(ffe_load && freq_load && conv_load, "direct loads missing with pass");
      check(timebase.cycle == ((timebase.rate == RATE_5G) ? 63 : 127),
            "pass outside the last cycle of a block");
      if (timebase.rate == RATE_5G) check(latency <= 896, "restore slower than 896 cycles at 5G");
      // At 2.5G the load starts in block cycle 60 of the block after the request and the pass
      // comes at the end of the block in which the last load block ends.
      if (timebase.rate == RATE_2G5) begin
        check(latency <= 128 * (2 + load_blocks(m_rate, m_parts)), $sformatf(
              "restore took %0d cycles for %0d load blocks at 2.5G", latency, load_blocks(
              m_rate, m_parts)));
      end
    end else begin
      check(!ffe_load && !freq_load && !conv_load, "direct loads with refuse");
    end
    repeat (2) @(negedge clk);
    check(!busy, "busy after verdict");
    res_check = 1'b0;
  endtask

  task automatic expect_restore(bit expect_pass, string what);
    bit passed;
    int latency;
    run_restore(passed, latency, 1'b0);
    check(passed == expect_pass, $sformatf("%s: restore %s", what, passed ? "passed" : "refused"));
    $display("%s: %s after %0d cycles", what, passed ? "pass" : "refuse", latency);
  endtask

  task automatic check_loads();
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int tap = 0; tap < FFE_TAPS; tap++) begin
        check(ffe_load_taps[pair][tap] == 16'(m_ffe[pair][tap]), $sformatf(
              "FFE load pair %0d tap %0d", pair, tap));
      end
      check(agc_load[pair] == 12'(m_agc[pair]), $sformatf("AGC load pair %0d", pair));
      check(dc_load[pair] == 16'(m_dc[pair]), $sformatf("DC load pair %0d", pair));
      check(mse_ref[pair] == 16'(m_mse[pair]), $sformatf("MSE reference pair %0d", pair));
    end
    check(freq_load_value == FREQ_W'(m_freq), "frequency load");
  endtask

  task automatic flip_bit(int row, int bit_index);
    logic [31:0] data;
    read_word(8 * row + bit_index / 32, data);
    data[bit_index%32] = !data[bit_index%32];
    write_word(8 * row + bit_index / 32, data);
  endtask

  function automatic int random_active_lane();
    int lane;
    do lane = draws.range(0, Lanes - 1); while (!lane_active(m_rate, m_parts, lane));
    return lane;
  endfunction

  // TESTS

  task automatic test_crc_reference();
    bit message[$];
    byte text[9] = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    foreach (text[index]) for (int b = 7; b >= 0; b--) message.push_back(text[index][b]);
    check(crc_bits(message) == 16'h29B1, "bench CRC does not give the CRC-16 check value");
  endtask

  task automatic test_window();
    logic [31:0] data[7];
    logic [31:0] read_data;
    bit error;
    for (int word = 0; word < 7; word++) begin
      data[word] = draws.next32();
      write_word(8 * 250 + word, data[word]);
    end
    write_word(8 * 250 + 7, 32'hFFFF_FFFF);
    for (int word = 0; word < 8; word++) begin
      read_word(8 * 250 + word, read_data);
      if (word < 6) check(read_data == data[word], $sformatf("window word %0d read back", word));
      else if (word == 6) check(read_data == {20'b0, data[6][11:0]}, "window word 6 read back");
      else check(read_data == '0, "window word 7 not zero");
    end
  endtask

  task automatic test_restore_valid(string what);
    bit passed;
    int latency;
    run_restore(passed, latency, 1'b1);
    check(passed, $sformatf("%s: valid set refused", what));
    check_loads();
    for (int lane = 0; lane < Lanes; lane++) begin
      check(res_points[lane] == (lane_loaded(m_rate, m_parts, lane) ? 32 : 0), $sformatf(
            "lane %0d got %0d restore points", lane, res_points[lane]));
    end
    check(res_first_cycle.size() == load_blocks(m_rate, m_parts), $sformatf(
          "%0d restore load blocks, expected %0d", res_first_cycle.size(), load_blocks(
          m_rate, m_parts)));
    foreach (res_first_cycle[index]) begin
      check(res_first_cycle[index] == ((timebase.rate == RATE_5G) ? ResStart5g : ResStart2g5),
            "restore stream start cycle");
    end
    $display("%s: pass after %0d cycles, %0d load blocks", what, latency,
             res_first_cycle.size());
  endtask

  task automatic test_refusals();
    int   lane;
    int   row;
    row_t header;

    // Corrupted record through the window
    lane = random_active_lane();
    row = 4 * lane + draws.range(3);
    flip_bit(row, draws.range(191));
    expect_restore(1'b0, "corrupted canceller record");
    write_record(lane, m_epoch);
    expect_restore(1'b1, "record repaired");

    row = PairRowBase + 4 * draws.range(3) + 3;
    flip_bit(row, draws.range(203, 192));
    expect_restore(1'b0, "corrupted pair record trailer");
    for (int pair = 0; pair < NUM_PAIRS; pair++) write_record(Lanes + pair, m_epoch);

    // Record of another epoch with a correct CRC
    lane = random_active_lane();
    write_record(lane, m_epoch ^ (1 << draws.range(0, 15)));
    expect_restore(1'b0, "record from another epoch");
    write_record(lane, m_epoch);

    // Record in the wrong place
    lane = random_active_lane();
    begin
      row_t rows[4];
      int other = (lane + 1) % Lanes;
      build_record(other, m_epoch, rows);
      for (int row = 0; row < 4; row++) write_row(4 * lane + row, rows[row]);
      expect_restore(1'b0, "record of another lane");
      write_record(lane, m_epoch);
    end

    // Header
    header = build_header(1'b1);
    header[0] = !header[0];
    write_row(HeaderRow, header);
    expect_restore(1'b0, "header CRC");
    write_row(HeaderRow, build_header(1'b1));

    // Modes differing from the request
    set_modes((m_rate == RATE_5G) ? RATE_2G5 : RATE_5G, m_role, m_parts);
    expect_restore(1'b0, "other rate");
    set_modes(m_rate, (m_role == ROLE_MASTER) ? ROLE_SLAVE : ROLE_MASTER, m_parts);
    expect_restore(1'b0, "other role");
    set_modes(m_rate, m_role, (m_parts == 8) ? 7 : m_parts + 1);
    expect_restore(1'b0, "other partition count");
    set_modes(m_rate, m_role, m_parts);
    expect_restore(1'b1, "modes restored");

    // Rows of inactive lanes are not part of the set
    for (lane = 0; lane < Lanes; lane++) begin
      if (!lane_active(m_rate, m_parts, lane)) begin
        flip_bit(4 * lane, draws.range(0, 203));
        break;
      end
    end
    expect_restore(1'b1, "inactive lane noise");
  endtask

  task automatic test_window_while_busy();
    logic [31:0] old_word, new_word, read_data;
    bit error;
    int lane = random_active_lane();
    bit passed;
    int latency;
    read_word(8 * 4 * lane, old_word);
    fork
      run_restore(passed, latency, 1'b0);
      begin
        wait (busy);
        repeat (20) @(negedge clk);
        window(1'b1, 8 * 4 * lane, ~old_word, read_data, error);
        check(error, "window write during restore not refused");
        window(1'b0, 8 * 4 * lane, '0, read_data, error);
        check(error, "window read during restore not refused");
      end
    join
    check(passed, "restore with window traffic refused");
    read_word(8 * 4 * lane, new_word);
    check(new_word == old_word, "window write during restore took effect");
  endtask

  // The second stream joins after five job blocks at 5G and two at 2.5G, once the constraint
  // FFT path has drained, and then every block carries two jobs while two lanes are left.
  function automatic int expected_pairs(rate_e rate, int parts);
    int active = 0;
    int join_blocks = (rate == RATE_5G) ? 5 : 2;
    for (int lane = 0; lane < Lanes; lane++) active += lane_active(rate, parts, lane);
    return (active <= join_blocks) ? 0 : (active - join_blocks) / 2;
  endfunction

  // Canceller taps of the next capture
  task automatic new_capture_data();
    for (int lane = 0; lane < Lanes; lane++) begin
      // Half the lanes have small words, as a trained link gives for smooth partitions, and the
      // later rows of most records decay by up to 5 bits more
      int narrow = draws.range(0, 1) ? draws.range(1, 15) : 0;
      int decay = draws.range(0, 5);
      cap_exp[lane] = draws.range(0, 22) - 11;
      for (int point = 0; point < 64; point++) begin
        int row_narrow = (point < 8 || point >= 32) ? narrow : narrow + decay * (point / 8) / 3;
        cap_re[lane][point] = $signed(16'(draws.next32())) >>> row_narrow;
        cap_im[lane][point] = $signed(16'(draws.next32())) >>> row_narrow;
        if ((narrow == 0) && (draws.range(0, 9) == 0)) cap_re[lane][point] = 32767;
      end
    end
  endtask

  // With abort_first, a capture of other taps is aborted in the last block before the boundary,
  // after the job of that block was taken. Jobs are answered two blocks late, so the last three
  // results of the aborted capture arrive during the new one, two of them in its canceller phase.
  task automatic test_capture(bit abort_first = 1'b0);
    int epoch;
    int shifted_rows;
    int limited_rows;
    int waited = 0;
    rate_e rate = m_rate;
    role_e role = m_role;
    int parts = m_parts;

    if (abort_first) begin
      cap_delay = 2;
      new_capture_data();
      wait_block_start();
      capture = 1'b1;
      @(negedge clk);
      capture = 1'b0;
      repeat ((rate == RATE_5G) ? 6 : 3) wait_block_start();
      repeat (40) @(negedge clk);
      check(busy, "capture to be aborted has ended");
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
    end

    // Live state and capture streams
    randomize_model(rate, role, parts);
    cap_generation++;
    foreach (cap_jobs[lane]) cap_jobs[lane] = 0;
    cap_pairs = 0;
    new_capture_data();
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int tap = 0; tap < FFE_TAPS; tap++) ffe_live[pair][tap] = 16'(m_ffe[pair][tap]);
      agc_live[pair] = 12'(m_agc[pair]);
      dc_live[pair]  = 16'(m_dc[pair]);
      mse_lt[pair]   = 16'(m_mse[pair]);
    end
    freq_live = FREQ_W'(m_freq);

    wait_block_start();
    epoch   = timebase.epoch;
    capture = 1'b1;
    @(negedge clk);
    capture = 1'b0;
    mse_lt  = ~mse_lt;  // the boundary value must be kept
    while (!done && waited < CaptureTimeout) begin
      @(negedge clk);
      waited++;
      if (waited == 100) begin
        logic [31:0] read_data;
        bit error;
        window(1'b0, 8 * HeaderRow, '0, read_data, error);
        check(error, "window read during capture not refused");
      end
    end
    check(done, "capture did not finish");
    @(negedge clk);
    check(valid, "capture left the snapshot invalid");
    $display("capture: done after %0d cycles, %0.2f blocks, %0d blocks with two jobs", waited + 1,
             real'(waited + 1) / ((rate == RATE_5G) ? 64.0 : 128.0), cap_pairs);
    check(cap_pairs == expected_pairs(rate, parts), $sformatf(
          "%0d blocks with two capture jobs, expected %0d", cap_pairs, expected_pairs(rate, parts)));

    // Expected set
    m_epoch = epoch;
    shifted_rows = 0;
    limited_rows = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      bit active = lane_active(rate, parts, lane);
      int shift;
      check(cap_jobs[lane] == (active ? 1 : 0), $sformatf(
            "lane %0d got %0d capture jobs", lane, cap_jobs[lane]));
      shift = record_shift(lane, cap_exp[lane] + 4);
      m_exp[lane] = cap_exp[lane] + 4 - shift;
      for (int row = 0; row < 4; row++) begin
        m_extra[lane][row] = row_shift(lane, row, shift);
        if (active && m_extra[lane][row] != 0) shifted_rows++;
        if (active && row != 0 && m_extra[lane][row] == RowShiftMax[row]) limited_rows++;
      end
      for (int point = 0; point < 32; point++) begin
        int row_total = shift + m_extra[lane][point/8];
        m_taps[lane][2*point]   = to_tap(cap_re[lane][point] * (1 << row_total)) & 12'hFFF;
        m_taps[lane][2*point+1] = to_tap(cap_im[lane][point] * (1 << row_total)) & 12'hFFF;
      end
    end

    $display("capture: %0d rows shifted beyond their record, %0d of them at the row limit",
             shifted_rows, limited_rows);
    check(shifted_rows != 0 && limited_rows != 0, "no row shifted beyond its record, or none to its limit");

    for (int id = 0; id < Lanes + NUM_PAIRS; id++) begin
      if (id >= Lanes || lane_active(rate, parts, id)) begin
        row_t expected[4];
        row_t stored;
        build_record(id, m_epoch, expected);
        for (int row = 0; row < 4; row++) begin
          read_row(4 * id + row, stored);
          check(stored == expected[row], $sformatf(
                "captured record %0d row %0d\n  got %h\n  exp %h", id, row, stored, expected[row]));
        end
      end
    end
    begin
      row_t stored;
      read_row(HeaderRow, stored);
      check(stored == build_header(1'b1), "captured header");
    end
  endtask

  // A set is restored only in the training it was captured in. Training starts with a
  // pipeline restart on entry to LISTEN or AGC, and the set is invalid from the next cycle on,
  // while its rows stay as they were.
  task automatic test_training_start(seq_state_e state);
    row_t header;
    check(valid, $sformatf("no valid set before the start of %s", state.name()));
    wait_block_start();
    ctl.state = state;
    ctl.pipe_restart = 1'b1;
    @(negedge clk);
    ctl.pipe_restart = 1'b0;
    check(!valid, $sformatf("set still valid after the pipeline restart of %s", state.name()));
    repeat (2 * 128) @(negedge clk);
    check(!valid, $sformatf("set valid again after the start of %s", state.name()));
    read_row(HeaderRow, header);
    check(header == build_header(1'b1), "header changed by the start of a training");
    ctl.state = ST_IDLE;
  endtask

  task automatic test_abort();
    logic [31:0] data;
    bit valid_before = valid;

    // Capture and abort in one cycle start nothing
    wait_block_start();
    capture = 1'b1;
    abort   = 1'b1;
    @(negedge clk);
    capture = 1'b0;
    abort   = 1'b0;
    @(negedge clk);
    check(!busy && valid == valid_before, "capture with abort in the same cycle started");

    // Abort in mid-capture leaves the snapshot invalid
    wait_block_start();
    capture = 1'b1;
    @(negedge clk);
    capture = 1'b0;
    repeat (300) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    @(negedge clk);
    check(!busy && !valid, "aborted capture");
    read_word(8 * HeaderRow + 2, data);
    check(data[15:0] != ValidMark, "aborted capture kept the valid mark");
    repeat (3 * 128) @(negedge clk);
    check(!done, "aborted capture reported done");
    expect_restore(1'b0, "restore after an aborted capture");

    // Abort in mid-restore
    write_set();
    check(valid, "window write of a marked header did not validate the set");
    wait_block_start();
    restore = 1'b1;
    @(negedge clk);
    restore = 1'b0;
    repeat (500) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    repeat (8 * 128) begin
      @(negedge clk);
      check(!pass && !ffe_load, "aborted restore loaded");
    end
    check(!busy, "busy after an aborted restore");
    check(valid, "aborted restore left the set invalid");

    // The valid mark follows header writes
    write_row(HeaderRow, build_header(1'b0));
    check(!valid, "cleared valid mark kept the set valid");
    write_row(HeaderRow, build_header(1'b1));
    check(valid, "valid mark did not validate the set");
  endtask

  // An abort in the cycle of the pass comes after the last merged word. The store still gives
  // the pass and the direct loads in that cycle, but keeps its MSE reference. A second set with
  // new MSE values is written so that a reference taken from it would show.
  task automatic test_abort_at_pass();
    bit passed;
    int latency;
    int differing;
    logic [NUM_PAIRS-1:0][MSE_W-1:0] ref_before;
    run_restore(passed, latency, 1'b0);
    check(passed, "restore before the abort at its pass refused");
    ref_before = mse_ref;
    randomize_model(m_rate, m_role, m_parts);
    write_set();
    differing = 0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) differing += int'(16'(m_mse[pair]) != ref_before[pair]);
    check(differing != 0, "the new set has the MSE reference of the old one");
    wait_block_start();
    restore = 1'b1;
    @(negedge clk);
    restore = 1'b0;
    repeat (latency - 1) @(negedge clk);
    check(pass && ffe_load && freq_load && conv_load, "no pass in the cycle of the abort");
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    check(mse_ref == ref_before, "MSE reference taken at a pass with an abort");
    check(!busy && valid, "store busy or set invalid after an abort at the pass");
    repeat (4 * 128) begin
      @(negedge clk);
      check(!pass && !ffe_load, "verdict or load after an abort at the pass");
    end
    $display("abort in the cycle of the pass: pass and direct loads given, MSE reference kept, %0d cycles",
             latency);
  endtask

  // A window write of the mark against a pipeline restart 1 cycle before to 2 cycles after the
  // store takes the request. The row is written in the cycle after the request is taken, and a
  // restart in that cycle or later leaves the set invalid, while an earlier one does not.
  task automatic test_restart_mark();
    logic [31:0] word;
    for (int offset = -1; offset <= 2; offset++) begin
      write_row(HeaderRow, build_header(1'b0));
      check(!valid, "set valid without its mark");
      read_word(8 * HeaderRow + 2, word);
      word[15:0] = ValidMark;
      @(negedge clk);
      ctl.pipe_restart = offset == -1;
      @(negedge clk);
      ctl.pipe_restart = offset == 0;
      win_req   = 1'b1;
      win_we    = 1'b1;
      win_addr  = SNAP_ADDR_W'(8 * HeaderRow + 2);
      win_wdata = word;
      #0.01;
      check(u_dut.win_accept, "mark write not taken in the cycle of the request");
      @(negedge clk);
      ctl.pipe_restart = offset == 1;
      check(u_dut.win_write, "mark not written in the cycle after the request");
      @(negedge clk);
      ctl.pipe_restart = offset == 2;
      check(win_ack && !win_err, "mark write not acknowledged without error");
      win_req = 1'b0;
      win_we  = 1'b0;
      @(negedge clk);
      ctl.pipe_restart = 1'b0;
      @(negedge clk);
      check(valid == (offset < 1), $sformatf(
            "restart %0d cycles after the mark write was taken: set valid %0b", offset, valid));
      read_word(8 * HeaderRow + 2, word);
      check(word[15:0] == ValidMark, "mark not in the header after the write");
    end
    write_row(HeaderRow, build_header(1'b1));
    check(valid, "set invalid after the mark was written again");
  endtask

  // MAIN

  initial begin
    rate_e rate;
    role_e role;
    int parts;

    capture   = 1'b0;
    restore   = 1'b0;
    abort     = 1'b0;
    win_req   = 1'b0;
    win_we    = 1'b0;
    win_addr  = '0;
    win_wdata = '0;
    cfg       = '0;
    ffe_live  = '0;
    freq_live = '0;
    agc_live  = '0;
    dc_live   = '0;
    mse_lt    = '0;

    rate      = (draws.range(0, 1) == 0) ? RATE_5G : RATE_2G5;
    role      = (draws.range(0, 1) == 0) ? ROLE_MASTER : ROLE_SLAVE;
    parts     = draws.range(1, 8);
    if ($test$plusargs("rate_5g")) rate = RATE_5G;
    if ($test$plusargs("rate_2g5")) rate = RATE_2G5;
    if ($value$plusargs("parts=%d", parts)) begin
    end
    tb_rate = rate;
    set_modes(rate, role, parts);
    $display("modes: rate %s, role %s, %0d echo partitions", rate.name(), role.name(), parts);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (200) @(negedge clk);
    check(timebase.rate == rate, "time base rate");

    test_crc_reference();
    test_window();

    randomize_model(rate, role, parts);
    write_set();
    check(valid, "set written through the window is not valid");
    test_restore_valid("restore of a written set");
    test_refusals();
    test_window_while_busy();

    test_capture();
    test_restore_valid("restore of a captured set");
    test_training_start(ST_AGC);
    write_set();
    test_training_start(ST_LISTEN);

    test_abort();
    test_abort_at_pass();
    test_restart_mark();
    test_capture(1'b1);
    test_restore_valid("restore of a capture restarted after an abort");

    repeat (10) @(negedge clk);
    $display("%0d errors", errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
