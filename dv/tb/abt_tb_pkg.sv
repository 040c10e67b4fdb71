// Top-level bench parts: APB driver, cable plant, converters, link partner and PCS.
package abt_tb_pkg;
  import abt_pkg::*;
  import abt_rand_pkg::*;

  // REGISTER MAP
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_MODE = 16'h0010;
  localparam logic [15:0] REG_CMD = 16'h0014;
  localparam logic [15:0] REG_CAPTURE = 16'h0018;
  localparam logic [15:0] REG_LIMIT = 16'h0020;
  localparam logic [15:0] REG_MSE_THRESH = 16'h0024;
  localparam logic [15:0] REG_MSE_MARGIN = 16'h0028;
  localparam logic [15:0] REG_RESTORE = 16'h002C;
  localparam logic [15:0] REG_FREEZE = 16'h0030;
  localparam logic [15:0] REG_AGC = 16'h0034;
  localparam logic [15:0] REG_TIMING = 16'h0038;
  localparam logic [15:0] REG_DESKEW = 16'h003C;
  localparam logic [15:0] REG_POLARITY = 16'h001C;
  localparam logic [15:0] REG_GEAR = 16'h0040;
  localparam logic [15:0] REG_STATUS = 16'h0080;
  localparam logic [15:0] REG_EPOCH = 16'h0084;
  localparam logic [15:0] REG_FREQ = 16'h0088;
  localparam logic [15:0] REG_PHASE = 16'h008C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0090;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0094;
  localparam logic [15:0] REG_IRQ_RAW = 16'h0098;
  localparam logic [15:0] REG_PAIR = 16'h00C0;
  localparam logic [15:0] REG_THP_SHADOW = 16'h0400;
  localparam logic [15:0] REG_DFE_TAP = 16'h0600;
  localparam logic [15:0] REG_SNAP = 16'h2000;

  localparam logic [31:0] ID_VALUE = 32'h4142_5445;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam int CMD_START = 0;
  localparam int CMD_PROCEED = 1;
  localparam int CMD_STOP = 2;
  localparam int CMD_RETRAIN = 3;
  localparam int CMD_CAPTURE = 4;
  localparam int CMD_THP_COMMIT = 5;

  localparam int STATUS_LINK_UP = 12;
  localparam int STATUS_SNAP_VALID = 13;
  localparam int STATUS_SNAP_BUSY = 14;
  localparam int STATUS_THP_ARMED = 15;
  localparam int STATUS_THP_PRECODING = 16;
  localparam int STATUS_FREQ_LOCK = 17;
  localparam int STATUS_MODULO_LSB = 24;

  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
    string       name;
  } reg_desc_t;

  function automatic void rw_registers(ref reg_desc_t regs[$]);
    regs.delete();
    regs.push_back('{REG_MODE, 32'h0000_0800, 32'h0000_0F07, "MODE"});
    regs.push_back('{REG_CAPTURE, 32'h0001_1000, 32'h0001_FFFF, "CAPTURE"});
    regs.push_back('{REG_LIMIT, 32'h0040_1000, 32'h00FF_FFFF, "LIMIT"});
    regs.push_back('{REG_MSE_THRESH, 32'hB100_0A00, 32'hFFFF_FFFF, "MSE_THRESH"});
    regs.push_back('{REG_MSE_MARGIN, 32'h0280_0400, 32'hFFFF_FFFF, "MSE_MARGIN"});
    regs.push_back('{REG_RESTORE, 32'h0000_0080, 32'h0000_FFFF, "RESTORE"});
    regs.push_back('{REG_FREEZE, 32'h0100_0008, 32'hFFFF_00FF, "FREEZE"});
    regs.push_back('{REG_AGC, 32'h0000_0340, 32'h0000_0FFF, "AGC"});
    regs.push_back('{REG_TIMING, 32'h0400_6000, 32'hFFFF_FFFF, "TIMING"});
    regs.push_back('{REG_DESKEW, 32'h0000_0000, 32'h1F1F_1F1F, "DESKEW"});
    regs.push_back('{REG_POLARITY, 32'h0000_0000, 32'h0000_000F, "POLARITY"});
    regs.push_back('{REG_GEAR + 16'h00, 32'h0818_48E6, 32'hFFFF_7FFF, "GEAR_ECHO"});
    regs.push_back('{REG_GEAR + 16'h04, 32'h2020_4906, 32'hFFFF_7FFF, "GEAR_NEXT"});
    regs.push_back('{REG_GEAR + 16'h08, 32'h2814_398B, 32'hFFFF_7FFF, "GEAR_FFE"});
    regs.push_back('{REG_GEAR + 16'h0C, 32'h2814_358B, 32'hFFFF_7FFF, "GEAR_DFE"});
    regs.push_back('{REG_GEAR + 16'h10, 32'h0810_316A, 32'hFFFF_7FFF, "GEAR_TKP"});
    regs.push_back('{REG_GEAR + 16'h14, 32'h0810_6B16, 32'hFFFF_7FFF, "GEAR_TKI"});
    regs.push_back('{REG_GEAR + 16'h18, 32'h0202_2906, 32'hFFFF_7FFF, "GEAR_AGC"});
    regs.push_back('{REG_IRQ_ENABLE, 32'h0000_0000, 32'h0000_07FF, "IRQ_ENABLE"});
  endfunction

  function automatic logic [15:0] shadow_addr(int pair, int tap);
    return REG_THP_SHADOW + 16'(32'h80 * pair + 4 * tap);
  endfunction

  function automatic logic [15:0] dfe_addr(int pair, int tap);
    return REG_DFE_TAP + 16'(32'h80 * pair + 4 * tap);
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  // REPORTING
  int unsigned error_count;
  longint unsigned watchdog_limit = 64'd2_000_000;
  bit start_outputs_known;  // outputs were 0 or 1 before the first reset

  // FREEZE MONITOR
  // Filled by the top-level testbench from the sequencer while on is set and the link is in
  // DATA: frozen cycles of each pair, block ends and how many of them were healthy capture
  // boundaries, the highest block MSE of each pair against its jump level, and the rise of each
  // pair's short-term MSE over its long-term MSE at the block ends.
  typedef struct {
    bit          on;
    longint      cycles;
    longint      frozen[NUM_PAIRS];
    longint      block_ends;
    longint      healthy_ends;
    real         ratio_max[NUM_PAIRS];  // block MSE over jump level
    int unsigned block_at_max[NUM_PAIRS];
    int unsigned level_at_max[NUM_PAIRS];
    int unsigned lt_at_max[NUM_PAIRS];
    int          rise_max[NUM_PAIRS];  // short-term MSE over long-term MSE at a block end
    longint      rise_over[NUM_PAIRS];  // block ends with that rise over the capture margin
    real         rise_sum[NUM_PAIRS];
    real         rise_square_sum[NUM_PAIRS];
  } freeze_monitor_t;

  freeze_monitor_t freeze_monitor;

  function automatic void freeze_monitor_start();
    freeze_monitor.on = 1'b1;
    freeze_monitor.cycles = 0;
    freeze_monitor.block_ends = 0;
    freeze_monitor.healthy_ends = 0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      freeze_monitor.frozen[p] = 0;
      freeze_monitor.ratio_max[p] = 0.0;
      freeze_monitor.block_at_max[p] = 0;
      freeze_monitor.level_at_max[p] = 0;
      freeze_monitor.lt_at_max[p] = 0;
      freeze_monitor.rise_max[p] = -(1 << MSE_W);
      freeze_monitor.rise_over[p] = 0;
      freeze_monitor.rise_sum[p] = 0.0;
      freeze_monitor.rise_square_sum[p] = 0.0;
    end
  endfunction

  // REFILL MONITOR
  // Filled by the top-level testbench while refill_on is set: the words that every sweep of
  // the filter bank reads, taken from a copy of the coefficient RAM that follows its writes,
  // the estimate and residual of every receive block in the canceller sum, the block means of
  // pair 0's MSE, and the pass and DATA entry of a restore. Blocks are full epochs.
  typedef struct {
    longint start;  // cycle of the sweep's first TX slot
    int     block;
  } refill_sweep_t;

  typedef struct {
    int     block;
    longint first_r;  // cycle of the block's first r sample
    bit     estimate;  // the canceller sum found the block's echo estimate
    real    power;  // mean r^2 over the four pairs, ADC LSB^2
    int     samples;
  } refill_block_t;

  bit            refill_on;
  longint        refill_cycle;
  longint        refill_pass_at;
  int            refill_pass_block;
  longint        refill_data_at;
  longint        refill_restore_at;
  longint        refill_paths_low_at;
  int unsigned   refill_read_mismatches;
  int unsigned   refill_data_mse[NUM_PAIRS];
  int unsigned   refill_data_block_mse[NUM_PAIRS];
  refill_sweep_t refill_sweeps[$];
  coef_word_t    refill_reads[$];  // 64 words per kept sweep
  coef_word_t    refill_final[NUM_SLOTS];  // the RAM at DATA entry
  refill_block_t refill_blocks[$];
  longint        refill_mean_starts[$];  // cycles of the first square of each block mean
  longint        refill_mean_ends[$];  // cycles in which each block mean is complete
  longint        refill_out_at[int];  // first output spectrum slot of each block's sweep
  longint        refill_estimate_at[int];  // first estimate point of each block
  longint        refill_error_at[int];  // first error spectrum slot of each block

  function automatic void refill_monitor_start();
    refill_on = 1'b1;
    refill_pass_at = -1;
    refill_data_at = -1;
    refill_restore_at = -1;
    refill_paths_low_at = -1;
    refill_read_mismatches = 0;
    refill_sweeps.delete();
    refill_reads.delete();
    refill_blocks.delete();
    refill_mean_starts.delete();
    refill_mean_ends.delete();
    refill_out_at.delete();
    refill_estimate_at.delete();
    refill_error_at.delete();
  endfunction

  // The newest block with this tag epoch at or before the block now running
  function automatic int refill_block_of(logic [TAG_EPOCH_W-1:0] tag, logic [15:0] now);
    logic [TAG_EPOCH_W-1:0] back;
    back = now[TAG_EPOCH_W-1:0] - tag;
    return int'(now) - int'(back);
  endfunction

  // FILTER BANK SATURATION
  // Filled by the top-level testbench from the output rounding of every pair of the filter
  // bank over the whole run: the output slots that carry coefficients and those of them that
  // saturated, per sequencer state, the blocks with a saturated slot, and the largest output
  // of DATA against the saturation limit. A block is counted in the state of its first slot.
  // Every saturated block of DATA is also kept with its place after DATA entry, so that a
  // test can leave out the settling blocks.
  localparam int NUM_STATES = 16;
  localparam int SATURATION_LOG_LINES = 48;  // saturated blocks printed as they end

  typedef struct {
    int     pair;
    int     data_block;  // blocks since DATA entry, 0 for the first block of DATA
    int     slots;
    longint cycle;
  } saturated_block_t;

  typedef struct {
    longint           slots[NUM_STATES][NUM_PAIRS];
    longint           saturated[NUM_STATES][NUM_PAIRS];
    longint           blocks[NUM_STATES][NUM_PAIRS];
    longint           saturated_blocks[NUM_STATES][NUM_PAIRS];
    real              data_peak[NUM_PAIRS];  // largest DATA output over the saturation limit
    int               data_peak_block[NUM_PAIRS];
    longint           mismatches;  // slots whose output word differs from the rounding
    int               lines;
  } fbank_saturation_t;

  fbank_saturation_t fbank_saturation;
  saturated_block_t  fbank_data_events[$];

  // Saturated slots of DATA from the given block after DATA entry on
  function automatic longint data_saturated_after(int settle_blocks, int pair);
    longint count;
    count = 0;
    foreach (fbank_data_events[i]) begin
      if (fbank_data_events[i].pair == pair && fbank_data_events[i].data_block >= settle_blocks)
      begin
        count += longint'(fbank_data_events[i].slots);
      end
    end
    return count;
  endfunction

  function automatic void fbank_saturation_report();
    $display("filter bank output slots with coefficients per pair, and saturated slots and blocks of pairs 0 to 3:");
    $display("%11s  %10s  %27s  %27s", "state", "slots", "saturated slots",
             "saturated blocks");
    for (int s = 0; s < NUM_STATES; s++) begin
      seq_state_e state;
      longint     total;
      state = seq_state_e'(s);
      total = 0;
      for (int p = 0; p < NUM_PAIRS; p++) total += fbank_saturation.slots[s][p];
      if (total != 0) begin
        $display("%11s  %10d  %6d %6d %6d %6d  %6d %6d %6d %6d",
                 state.name(), fbank_saturation.slots[s][0],
                 fbank_saturation.saturated[s][0], fbank_saturation.saturated[s][1],
                 fbank_saturation.saturated[s][2], fbank_saturation.saturated[s][3],
                 fbank_saturation.saturated_blocks[s][0], fbank_saturation.saturated_blocks[s][1],
                 fbank_saturation.saturated_blocks[s][2], fbank_saturation.saturated_blocks[s][3]);
      end
    end
    if (fbank_saturation.blocks[ST_DATA][0] != 0) begin
      $display("largest DATA output over the saturation limit: %0.3f %0.3f %0.3f %0.3f (blocks %0d %0d %0d %0d after DATA entry)",
               fbank_saturation.data_peak[0], fbank_saturation.data_peak[1],
               fbank_saturation.data_peak[2], fbank_saturation.data_peak[3],
               fbank_saturation.data_peak_block[0], fbank_saturation.data_peak_block[1],
               fbank_saturation.data_peak_block[2], fbank_saturation.data_peak_block[3]);
    end
    $display("filter bank output words that differ from the rounding of their sums: %0d",
             fbank_saturation.mismatches);
  endfunction

  function automatic void fail(string msg);
    error_count++;
    if (error_count <= 200) $display("ERROR %0.1f ns: %s", $realtime, msg);
    if (error_count == 200) $display("further errors are counted, not printed");
  endfunction

  function automatic void note(string msg);
    $display("%0.1f ns: %s", $realtime, msg);
  endfunction

  function automatic void check(bit condition, string msg);
    if (!condition) fail(msg);
  endfunction

  // ARITHMETIC
  function automatic int level_of(int code);
    return 2 * code - 15;
  endfunction

  function automatic int wrap10(longint value);
    logic signed [DAC_W-1:0] wrapped;
    wrapped = value[DAC_W-1:0];
    return int'(wrapped);
  endfunction

  function automatic int sext(logic [31:0] value, int width);
    logic [31:0] shifted;
    shifted = value << (32 - width);
    return $signed(shifted) >>> (32 - width);
  endfunction

  function automatic real db10(real ratio);
    if (ratio <= 0.0) return -999.0;
    return 10.0 * $log10(ratio);
  endfunction

  // RANDOM STREAMS
  // Every process that draws has a stream of its own, so the order in which a simulator runs
  // processes that wake together changes no draw.
  abt_rand test_draws = new("test");  // test sequences
  abt_rand noise_draws = new("noise");  // receiver noise, kept across channel changes

  function automatic int unsigned rand32();
    return test_draws.next32();
  endfunction

  function automatic int unsigned rand_range(int unsigned high, int unsigned low = 0);
    return test_draws.range(high, low);
  endfunction

  // PLUSARGS
  function automatic int arg_int(string name, int default_value);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  function automatic real arg_real(string name, real default_value);
    real value;
    if ($value$plusargs({name, "=%f"}, value)) return value;
    return default_value;
  endfunction

  function automatic string arg_string(string name, string default_value);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) return value;
    return default_value;
  endfunction

  // List of reals separated by commas or colons, such as +skew=0,12,31,50. A test list splits
  // its plusargs at commas, so its lines take colons.
  function automatic bit arg_reals(string name, ref real values[$]);
    string text;
    string token;
    values.delete();
    if (!$value$plusargs({name, "=%s"}, text)) return 0;
    token = "";
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == "," || text[i] == ":") begin
        values.push_back(token.atoreal());
        token = "";
      end else begin
        token = {token, string'(text[i])};
      end
    end
    return 1;
  endfunction

  // TEXT AND JSON
  function automatic string read_text(string path);
    int    fd;
    string line;
    string text;
    fd = $fopen(path, "r");
    if (fd == 0) return "";
    text = "";
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) > 0) text = {text, line};
    end
    $fclose(fd);
    return text;
  endfunction

  function automatic int find_text(string text, string key, int from = 0);
    for (int i = from; i + key.len() <= text.len(); i++) begin
      if (text.substr(i, i + key.len() - 1) == key) return i;
    end
    return -1;
  endfunction

  // Numbers of a JSON member, a scalar or a flat list. Nested lists are flattened.
  function automatic bit json_reals(string text, string key, ref real values[$]);
    int    at;
    int    depth;
    string token;
    byte   c;
    values.delete();
    at = find_text(text, {"\"", key, "\""});
    if (at < 0) return 0;
    at = find_text(text, ":", at);
    if (at < 0) return 0;
    depth = 0;
    token = "";
    for (int i = at + 1; i < text.len(); i++) begin
      c = text[i];
      if ((c >= "0" && c <= "9") || c == "-" || c == "+" || c == "." || c == "e" || c == "E") begin
        token = {token, string'(c)};
      end else begin
        if (token.len() > 0) values.push_back(token.atoreal());
        token = "";
        if (c == "[") depth++;
        else if (c == "]") depth--;
        if (depth == 0 && (c == "," || c == "}" || c == "]")) break;
        if (depth == 0 && c == "n") break;
      end
    end
    return values.size() > 0;
  endfunction

  // APB DRIVER
  typedef enum int {
    APB_OKAY,
    APB_ERROR,
    APB_ABORTED
  } apb_resp_e;

  class abt_apb_driver;
    virtual abt_apb_if vif;
    realtime pclk_period;
    realtime clk_period;
    int unsigned max_gap;
    int unsigned back_to_back_percent;
    int unsigned timeout_cycles;
    int unsigned count;
    realtime last_done;
    realtime last_setup;
    bit check_latency;
    abt_rand draws;

    function new(virtual abt_apb_if vif, realtime pclk_period, realtime clk_period);
      this.vif = vif;
      draws = new("apb");
      this.pclk_period = pclk_period;
      this.clk_period = clk_period;
      max_gap = 4;
      back_to_back_percent = 30;
      timeout_cycles = 2000;
      last_done = -1.0;
      check_latency = 1;
    endfunction

    function void idle_bus();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
      vif.pprot <= '0;
    endfunction

    function int draw_gap();
      if (draws.range(99) < back_to_back_percent) return 0;
      return draws.range(max_gap, 1);
    endfunction

    // One transfer. gap is the number of idle cycles before it, -1 draws one.
    task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata,
                            output apb_resp_e resp, input int gap = -1);
      int unsigned waits;
      int unsigned resets;
      int          idle;
      realtime     bound;
      idle = (gap < 0) ? draw_gap() : gap;
      if ($realtime != last_done) @(posedge vif.pclk);
      repeat (idle) @(posedge vif.pclk);

      // setup phase
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? wdata : draws.next32();
      vif.pstrb <= write ? strb : 4'b0000;
      vif.pprot <= 3'(draws.next32());
      last_setup = $realtime;
      resets = vif.resets;
      @(posedge vif.pclk);
      if (vif.presetn === 1'b1 && vif.resets == resets) vif.penable <= 1'b1;

      // access phase
      rdata = '0;
      waits = 0;
      forever begin
        if (vif.presetn !== 1'b1 || vif.resets != resets) begin
          resp = APB_ABORTED;
          break;
        end
        @(posedge vif.pclk);
        if (vif.presetn !== 1'b1 || vif.resets != resets) begin
          resp = APB_ABORTED;
          break;
        end
        if (vif.pready === 1'b1) begin
          resp  = (vif.pslverr === 1'b1) ? APB_ERROR : APB_OKAY;
          rdata = vif.prdata;
          break;
        end
        waits++;
        if (waits > timeout_cycles) begin
          fail($sformatf(
               "APB %s at 0x%04h got no pready_o in %0d cycles",
               write ? "write" : "read",
               addr,
               timeout_cycles
               ));
          resp = APB_ABORTED;
          break;
        end
      end
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      last_done = $realtime;
      count++;

      // Launch may wait for the previous access to retire, so the bound adds that time.
      bound = 9.0 * pclk_period + 7.0 * clk_period + pclk_period;
      if (check_latency && resp != APB_ABORTED && addr < REG_SNAP
          && last_done - last_setup > bound) begin
        fail($sformatf(
             "APB access at 0x%04h took %0.1f ns, bound %0.1f ns",
             addr,
             last_done - last_setup,
             bound
             ));
      end
    endtask
  endclass

  // CABLE PLANT RESPONSES
  localparam int MAX_IL_TAPS = 256;
  localparam int MAX_ECHO_TAPS = 512;
  localparam int MAX_NEXT_TAPS = 128;
  localparam int NUM_SOURCES = NUM_PAIRS - 1;

  class abt_channel;
    string name;
    string rate;
    int il_taps;
    int echo_taps;
    int next_taps;
    int delay[NUM_PAIRS];
    real skew_ns[NUM_PAIRS];
    real noise_rms;
    real baud;
    int il[NUM_PAIRS][MAX_IL_TAPS];
    int main_cursor[NUM_PAIRS];
    int echo[NUM_PAIRS][MAX_ECHO_TAPS];
    int next[NUM_PAIRS][NUM_SOURCES][MAX_NEXT_TAPS];
    logic [23:0] il_mem[NUM_PAIRS*MAX_IL_TAPS];
    logic [23:0] echo_mem[NUM_PAIRS*MAX_ECHO_TAPS];
    logic [23:0] next_mem[NUM_PAIRS*NUM_SOURCES*MAX_NEXT_TAPS];

    function bit load(string dir, string name, string rate);
      string       stem;
      string       meta;
      real         values [$];
      int unsigned errors;
      errors = error_count;
      this.name = name;
      this.rate = rate;
      stem = {dir, "/", name, "_", rate};
      meta = read_text({stem, ".json"});
      if (meta.len() == 0) begin
        fail({"cannot read ", stem, ".json"});
        return 0;
      end

      // metadata
      if (!json_reals(meta, "il_taps", values)) return 0;
      il_taps = int'(values[0]);
      if (!json_reals(meta, "echo_taps", values)) return 0;
      echo_taps = int'(values[0]);
      if (!json_reals(meta, "next_taps", values)) return 0;
      next_taps = int'(values[0]);
      if (!json_reals(meta, "baud", values)) return 0;
      baud = values[0];
      if (!json_reals(meta, "noise_rms_lsb", values)) return 0;
      noise_rms = values[0];
      if (!json_reals(meta, "delay_symbols", values) || values.size() != NUM_PAIRS) return 0;
      foreach (delay[p]) delay[p] = int'(values[p]);
      if (!json_reals(meta, "skew_ns", values) || values.size() != NUM_PAIRS) return 0;
      foreach (skew_ns[p]) skew_ns[p] = values[p];
      if (il_taps > MAX_IL_TAPS || echo_taps > MAX_ECHO_TAPS || next_taps > MAX_NEXT_TAPS) begin
        fail({"channel ", stem, " is longer than the plant holds"});
        return 0;
      end

      // responses, 24-bit two's complement, scaled by 2^16
      foreach (il_mem[i]) il_mem[i] = 'x;
      foreach (echo_mem[i]) echo_mem[i] = 'x;
      foreach (next_mem[i]) next_mem[i] = 'x;
      $readmemh({stem, "_il.hex"}, il_mem, 0, NUM_PAIRS * il_taps - 1);
      $readmemh({stem, "_echo.hex"}, echo_mem, 0, NUM_PAIRS * echo_taps - 1);
      $readmemh({stem, "_next.hex"}, next_mem, 0, NUM_PAIRS * NUM_SOURCES * next_taps - 1);
      for (int p = 0; p < NUM_PAIRS; p++) begin
        for (int k = 0; k < il_taps; k++) il[p][k] = to_int(il_mem[p*il_taps+k]);
        for (int k = 0; k < echo_taps; k++) echo[p][k] = to_int(echo_mem[p*echo_taps+k]);
        for (int s = 0; s < NUM_SOURCES; s++) begin
          for (int k = 0; k < next_taps; k++) begin
            next[p][s][k] = to_int(next_mem[(p*NUM_SOURCES+s)*next_taps+k]);
          end
        end
        main_cursor[p] = 0;
        for (int k = 1; k < il_taps; k++) begin
          if (magnitude(il[p][k]) > magnitude(il[p][main_cursor[p]])) main_cursor[p] = k;
        end
      end
      return error_count == errors;
    endfunction

    function int to_int(logic [23:0] word);
      if ($isunknown(word)) begin
        fail({"channel file of ", name, "_", rate, " is short or unreadable"});
        return 0;
      end
      return int'($signed(word));
    endfunction

    // Main cursor and post-cursors of a through response, as s3.10 taps b_1..b_24.
    function void post_cursors(int pair, ref int taps[THP_TAPS]);
      int  main;
      real b;
      main = main_cursor[pair];
      for (int k = 0; k < THP_TAPS; k++) begin
        b = (main + k + 1 < il_taps) ? real'(il[pair][main+k+1]) / real'(il[pair][main]) : 0.0;
        taps[k] = clamp_coef(b);
      end
    endfunction

    static function int magnitude(int value);
      return value < 0 ? -value : value;
    endfunction

    static function int clamp_coef(real b);
      int value;
      value = int'($floor(b * 1024.0 + 0.5));
      if (value > 8191) value = 8191;
      if (value < -8192) value = -8192;
      return value;
    endfunction
  endclass

  // ANALOG SUM
  // Echo and NEXT run on the local symbol grid. The through path runs on the
  // partner's grid and is resampled at the local sampling instants.
  localparam int DAC_HIST = 1024;
  localparam int PARTNER_HIST = 512;
  localparam int THROUGH_HIST = 1024;
  localparam int INTERP_HALF = 4;

  class abt_cable_plant;
    abt_channel ch;
    int dac_hist[NUM_PAIRS][DAC_HIST];
    longint local_count;
    int partner_hist[NUM_PAIRS][PARTNER_HIST];
    real through_out[NUM_PAIRS][THROUGH_HIST];
    longint partner_count;
    real extra_delay[NUM_PAIRS];  // symbols beyond the channel's own delay
    bit invert[NUM_PAIRS];  // the cable swaps the pair's wires, which negates the partner's signal
    real noise_rms;

    function new(abt_channel ch);
      this.ch   = ch;
      noise_rms = ch.noise_rms;
      foreach (extra_delay[p]) extra_delay[p] = 0.0;
    endfunction

    function void push_local(int codes[NUM_PAIRS]);
      for (int p = 0; p < NUM_PAIRS; p++) dac_hist[p][local_count%DAC_HIST] = codes[p];
      local_count++;
    endfunction

    // Echo and NEXT at the newest local sample, ADC LSB.
    function real crosstalk(int pair);
      longint acc;
      longint newest;
      int     source;
      acc = 0;
      newest = local_count - 1;
      for (int k = 0; k < ch.echo_taps; k++) begin
        acc += longint'(ch.echo[pair][k]) * dac_hist[pair][(newest-k)%DAC_HIST];
      end
      for (int s = 0; s < NUM_SOURCES; s++) begin
        source = (s < pair) ? s : s + 1;
        for (int k = 0; k < ch.next_taps; k++) begin
          acc += longint'(ch.next[pair][s][k]) * dac_hist[source][(newest-k)%DAC_HIST];
        end
      end
      return real'(acc) / 65536.0;
    endfunction

    function void push_partner(int codes[NUM_PAIRS]);
      longint acc;
      longint index;
      index = partner_count;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        partner_hist[p][index%PARTNER_HIST] = codes[p];
        acc = 0;
        for (int k = 0; k < ch.il_taps; k++) begin
          if (index - k >= 0)
            acc += longint'(ch.il[p][k]) * partner_hist[p][(index-k)%PARTNER_HIST];
        end
        through_out[p][index%THROUGH_HIST] = real'(acc) / 65536.0;
      end
      partner_count++;
    endfunction

    function real through_at(int pair, longint index);
      if (index < 0 || index >= partner_count || index <= partner_count - THROUGH_HIST) return 0.0;
      return through_out[pair][index%THROUGH_HIST];
    endfunction

    // Through signal at a point of the partner's grid, with a Hann-windowed sinc.
    function real through(int pair, real position);
      longint whole;
      real    mu;
      real    t;
      real    weight;
      real    sum;
      real    norm;
      whole = longint'($floor(position));
      mu = position - real'(whole);
      if (mu < 1.0e-9) return through_at(pair, whole);
      sum  = 0.0;
      norm = 0.0;
      for (int i = 1 - INTERP_HALF; i <= INTERP_HALF; i++) begin
        t = mu - real'(i);
        weight = $sin(3.141592653589793 * t) / (3.141592653589793 * t) *
            (0.5 + 0.5 * $cos(3.141592653589793 * t / (INTERP_HALF + 0.5)));
        sum += weight * through_at(pair, whole + i);
        norm += weight;
      end
      return sum / norm;
    endfunction
  endclass

  // LINK PARTNER
  typedef enum int {
    PARTNER_SILENT = 0,
    PARTNER_TRAIN  = 1,
    PARTNER_DATA   = 2
  } partner_mode_e;

  localparam int SYMBOL_LOG = 16384;
  localparam int FOLLOW_WINDOW = 512;  // data symbols per window of the sink's follow check

  class abt_partner;
    partner_mode_e mode;
    longint count;
    longint data_from;  // first PAM16 symbol, precoded
    int taps[NUM_PAIRS][THP_TAPS];  // s3.10, b_1 first
    int history[NUM_PAIRS][THP_TAPS];  // sent codes, newest first
    byte code_log[NUM_PAIRS][SYMBOL_LOG];
    partner_mode_e kind_log[SYMBOL_LOG];
    abt_rand draws;

    function new();
      draws = new("partner");
      mode = PARTNER_SILENT;
      data_from = -1;
      foreach (taps[p, k]) taps[p][k] = 0;
      foreach (history[p, k]) history[p][k] = 0;
    endfunction

    function void next(output int codes[NUM_PAIRS]);
      partner_mode_e kind;
      int            code;
      longint        sum;
      longint        feedback;
      int            value;
      kind = mode;
      if (data_from >= 0 && count >= data_from) kind = PARTNER_DATA;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        case (kind)
          PARTNER_TRAIN: begin
            code  = draws.range(1) ? int'(TRAIN_CODE_HI) : int'(TRAIN_CODE_LO);
            value = 32 * level_of(code);
          end
          PARTNER_DATA: begin
            code = draws.range(15);
            sum  = 0;
            for (int k = 0; k < THP_TAPS; k++) sum += longint'(taps[p][k]) * history[p][k];
            feedback = (sum + 512) >>> 10;
            value = wrap10(32 * level_of(code) - feedback);
          end
          default: begin
            code  = -1;
            value = 0;
          end
        endcase
        for (int k = THP_TAPS - 1; k > 0; k--) history[p][k] = history[p][k-1];
        history[p][0] = value;
        code_log[p][count%SYMBOL_LOG] = byte'(code);
        codes[p] = value;
      end
      kind_log[count%SYMBOL_LOG] = kind;
      count++;
    endfunction

    function partner_mode_e kind_of(longint index);
      if (index < 0 || index >= count || index <= count - SYMBOL_LOG) return PARTNER_SILENT;
      return kind_log[index%SYMBOL_LOG];
    endfunction

    function int code_of(int pair, longint index);
      return int'(code_log[pair][index%SYMBOL_LOG]);
    endfunction
  endclass

  // PCS TRANSMIT SOURCE
  typedef class abt_tx_checker;

  class abt_pcs_source;
    virtual abt_line_if vif;
    longint count;  // symbols taken by the block
    longint switch_at;  // first PAM16 precoded symbol, -1 none
    longint stop_at;  // first symbol back to PAM2 training, -1 none
    bit advance;
    byte code_log[NUM_PAIRS][SYMBOL_LOG];
    bit flag_log[SYMBOL_LOG];
    abt_rand draws;
    // burst of DATA levels that steer each pair's DAC codes, near zero for burst_quiet symbols
    // and then a tone of burst_bins[p] cycles per 128 symbols for burst_tone symbols
    abt_tx_checker tx_check;
    longint burst_at;  // first symbol of the burst, -1 none
    int burst_quiet;
    int burst_tone;
    int burst_bins[NUM_PAIRS];
    real burst_amplitude;  // DAC LSB

    function new(virtual abt_line_if vif);
      this.vif = vif;
      draws = new("pcs_source");
      switch_at = -1;
      stop_at = -1;
      burst_at = -1;
      vif.tx_level = '0;
      vif.tx_precode = 1'b0;
    endfunction

    function void present();
      bit data;
      bit burst;
      data  = switch_at >= 0 && count >= switch_at && (stop_at < 0 || count < stop_at);
      burst = data && burst_at >= 0 && count >= burst_at && count < burst_at + burst_quiet + burst_tone;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        if (burst) vif.tx_level[p] = PAM_W'(burst_code(p, count));
        else if (data) vif.tx_level[p] = PAM_W'(draws.range(15));
        else vif.tx_level[p] = draws.range(1) ? TRAIN_CODE_HI : TRAIN_CODE_LO;
      end
      vif.tx_precode = data;
    endfunction

    // The code whose precoded DAC code lies nearest the burst's target. The precoder history
    // is taken from the DAC codes seen so far and carried on through the symbols still in
    // the TX pipeline with the precoder arithmetic of the THP note.
    function int burst_code(int pair, longint index);
      int     history[THP_TAPS];
      longint known;
      int     code;
      int     best;
      real    target;
      real    phase;
      known = tx_check.count - 1 - tx_check.lag;
      if (!tx_check.aligned || known < index - 64) begin
        fail("burst asked for before the DAC codes follow the PCS symbols");
        return draws.range(15);
      end
      for (int k = 0; k < THP_TAPS; k++) begin
        history[k] = tx_check.dac_log[pair][(known - THP_TAPS + 1 + k + tx_check.lag) % SYMBOL_LOG];
      end
      for (longint i = known + 1; i < index; i++) begin
        code = tx_check.precode(pair, level_of(int'(code_log[pair][i%SYMBOL_LOG])), history);
        for (int k = 0; k < THP_TAPS - 1; k++) history[k] = history[k+1];
        history[THP_TAPS-1] = code;
      end
      phase = real'(index - burst_at - burst_quiet);
      target = (phase < 0.0) ? 0.0 :
          burst_amplitude * $cos(2.0 * 3.141592653589793 * real'(burst_bins[pair]) * phase / 128.0);
      best = 0;
      for (int c = 1; c < 16; c++) begin
        if ((real'(tx_check.precode(pair, level_of(c), history)) - target) ** 2
            < (real'(tx_check.precode(pair, level_of(best), history)) - target) ** 2) begin
          best = c;
        end
      end
      return best;
    endfunction

    // Called at every falling edge. The block takes the symbol at the next rising edge.
    function void tick();
      if (vif.rst_n !== 1'b1) begin
        advance = 1'b1;
        return;
      end
      if (advance) present();
      advance = vif.tx_strobe;
      if (vif.tx_strobe) begin
        for (int p = 0; p < NUM_PAIRS; p++) code_log[p][count%SYMBOL_LOG] = byte'(vif.tx_level[p]);
        flag_log[count%SYMBOL_LOG] = vif.tx_precode;
        count++;
      end
    endfunction
  endclass

  // TRANSMIT CHECK
  // An ideal partner receiver: the DAC codes through 1 + B(z), wrapped and
  // sliced, must give back the PCS symbols.
  class abt_tx_checker;
    abt_pcs_source source;
    int taps[NUM_PAIRS][THP_TAPS];
    int dac_log[NUM_PAIRS][SYMBOL_LOG];
    int state_log[SYMBOL_LOG];
    longint count;
    int lag;
    bit aligned;
    longint plain_checked;
    longint precoded_checked;
    longint silent_checked;
    longint mismatches;

    function new(abt_pcs_source source);
      this.source = source;
      lag = -1;
    endfunction

    static function bit silent_state(int state);
      return state == ST_IDLE || state == ST_LISTEN || state == ST_SILENT;
    endfunction

    // DAC index = PCS index + lag, found from bypassed training symbols.
    function bit align(int window = 128, int max_lag = 64);
      bit good;
      longint n;
      longint k;
      for (int l = 0; l <= max_lag; l++) begin
        good = count > window + l + 8;
        for (int i = 0; i < window && good; i++) begin
          n = count - 8 - i;
          k = n - l;
          if (k < 0 || k >= source.count || source.flag_log[k%SYMBOL_LOG]) good = 0;
          else begin
            for (int p = 0; p < NUM_PAIRS; p++) begin
              if (dac_log[p][n%SYMBOL_LOG] != 32 * level_of(source.code_log[p][k%SYMBOL_LOG]))
                good = 0;
            end
          end
        end
        if (good) begin
          lag = l;
          aligned = 1;
          note($sformatf("TX path: DAC code follows its PCS symbol by %0d symbols", l));
          return 1;
        end
      end
      return 0;
    endfunction

    function void sample (int codes[NUM_PAIRS], int state);
      for (int p = 0; p < NUM_PAIRS; p++) dac_log[p][count%SYMBOL_LOG] = codes[p];
      state_log[count%SYMBOL_LOG] = state;
      count++;
      if (aligned && count > 96) check_one(count - 64);
    endfunction

    // One symbol, well inside a stretch of one kind of state.
    function void check_one(longint n);
      bit     all_silent;
      bit     all_active;
      longint k;
      longint acc;
      longint wrapped;
      int     level;
      all_silent = 1;
      all_active = 1;
      for (longint i = n - 32; i <= n + 32; i++) begin
        if (silent_state(state_log[i%SYMBOL_LOG])) all_active = 0;
        else all_silent = 0;
      end
      if (all_silent) begin
        silent_checked++;
        for (int p = 0; p < NUM_PAIRS; p++) begin
          if (dac_log[p][n%SYMBOL_LOG] != 0) report(n, p, "nonzero DAC code in a silent state");
        end
        return;
      end
      k = n - lag;
      if (!all_active || k < 0 || k >= source.count) return;
      if (!source.flag_log[k%SYMBOL_LOG]) begin
        plain_checked++;
        for (int p = 0; p < NUM_PAIRS; p++) begin
          level = level_of(source.code_log[p][k%SYMBOL_LOG]);
          if (dac_log[p][n%SYMBOL_LOG] != 32 * level)
            report(n, p, "bypassed symbol is not the level");
        end
        return;
      end
      precoded_checked++;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        // channel output in units of 2^-15, wrapped into one period of 32 levels
        acc = longint'(dac_log[p][n%SYMBOL_LOG]) * 1024;
        for (int t = 0; t < THP_TAPS; t++) begin
          acc += longint'(taps[p][t]) * dac_log[p][(n-t-1)%SYMBOL_LOG];
        end
        level   = level_of(source.code_log[p][k%SYMBOL_LOG]);
        wrapped = ((acc - 32768 * level) % 1048576 + 1048576 + 524288) % 1048576 - 524288;
        if (wrapped > 512 || wrapped < -512) begin
          report(n, p, $sformatf(
                 "precoded symbol decodes %0.3f levels off", real'(wrapped) / 32768.0));
        end
      end
    endfunction

    // DAC code of one precoded level, history oldest first
    function int precode(int pair, int level, int history[THP_TAPS]);
      longint sum;
      sum = 0;
      for (int k = 0; k < THP_TAPS; k++) sum += longint'(taps[pair][k]) * history[THP_TAPS-1-k];
      return wrap10(32 * level - ((sum + 512) >>> 10));
    endfunction

    function void report(longint n, int pair, string what);
      mismatches++;
      if (mismatches <= 10) fail($sformatf("TX pair %0d symbol %0d: %s", pair, n, what));
    endfunction
  endclass

  // PCS RECEIVE SINK
  class abt_pcs_sink;
    virtual abt_line_if vif;
    abt_partner partner;
    longint count;  // RX strobes
    byte code_log[NUM_PAIRS][SYMBOL_LOG];
    shortint soft_log[NUM_PAIRS][SYMBOL_LOG];
    bit valid_log[SYMBOL_LOG];
    int lag[NUM_PAIRS];
    int common_lag;
    longint announce_at;
    longint stray_at;      // announcement on this strobe, to be ignored outside EXCHANGE
    longint stray_off_at;  // announcement in the first cycle without a strobe after count reaches it
    bit early_valid_seen;
    longint switch_at;  // strobe of the partner's first precoded symbol, -1 none
    int switch_window;  // strobes checked on each side of switch_at, 0 none
    longint switch_checked[NUM_PAIRS];
    longint switch_errors[NUM_PAIRS];
    longint check_from;
    bit check_valid_only;
    longint checked[NUM_PAIRS];
    longint errors[NUM_PAIRS];
    longint run_errors[NUM_PAIRS];  // errors in the open window of FOLLOW_WINDOW data symbols
    longint worst_errors[NUM_PAIRS];  // most errors in one closed window
    longint worst_end[NUM_PAIRS];  // strobe that closed that window, from switch_at
    longint training_checked;
    longint training_errors;
    bit snr_on;
    real err_power[NUM_PAIRS];
    longint err_count[NUM_PAIRS];
    int last_soft[NUM_PAIRS];
    int last_code[NUM_PAIRS];

    function new(virtual abt_line_if vif, abt_partner partner);
      this.vif = vif;
      this.partner = partner;
      announce_at = -1;
      stray_at = -1;
      stray_off_at = -1;
      early_valid_seen = 1'b0;
      switch_at = -1;
      switch_window = 0;
      check_from = -1;
      common_lag = -1;
      check_valid_only = 1;
      vif.rx_precode = 1'b0;
    endfunction

    function void tick();
      longint index;
      vif.rx_precode = 1'b0;
      if (vif.rst_n !== 1'b1) return;
      if (!vif.rx_strobe) begin
        if (count == stray_off_at) vif.rx_precode = 1'b1;
        return;
      end
      index = count;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        code_log[p][index%SYMBOL_LOG] = byte'(vif.rx_code[p]);
        soft_log[p][index%SYMBOL_LOG] = shortint'($signed(vif.rx_soft[p]));
        last_soft[p] = int'($signed(vif.rx_soft[p]));
        last_code[p] = int'(vif.rx_code[p]);
      end
      valid_log[index%SYMBOL_LOG] = vif.rx_valid;
      if (index == announce_at || index == stray_at) vif.rx_precode = 1'b1;
      // DATA comes PRECODE_LEAD symbols after the announcement at the earliest
      if (switch_at >= 0 && index < switch_at && vif.rx_valid && !early_valid_seen) begin
        early_valid_seen = 1'b1;
        fail($sformatf("RX strobe %0d valid %0d strobes before the precode switch", index,
                       switch_at - index));
      end
      if (switch_at >= 0 && index >= switch_at - switch_window && index < switch_at + switch_window)
        check_switch(index);
      if (check_from >= 0 && index >= check_from) check_one(index);
      count++;
    endfunction

    // Decisions next to the precode switch, PAM2 before it and PAM16 from it on,
    // whatever pcs_rx_valid_o says.
    function void check_switch(longint index);
      longint        sent;
      partner_mode_e kind;
      partner_mode_e wanted;
      int            got;
      int            expected;
      sent   = index - common_lag;
      kind   = partner.kind_of(sent);
      wanted = (index < switch_at) ? PARTNER_TRAIN : PARTNER_DATA;
      if (kind != wanted) begin
        fail($sformatf(
             "RX strobe %0d, %0d from the switch: partner symbol %0d is %s, expected %s",
             index,
             index - switch_at,
             sent,
             kind.name(),
             wanted.name()
             ));
        return;
      end
      for (int p = 0; p < NUM_PAIRS; p++) begin
        got = int'(vif.rx_code[p]);
        expected = partner.code_of(p, sent);
        switch_checked[p]++;
        if (got != expected) begin
          switch_errors[p]++;
          if (switch_errors[p] <= 5) begin
            fail($sformatf(
                 "RX pair %0d strobe %0d, %0d from the precode switch: code %0d, sent %0d",
                 p,
                 index,
                 index - switch_at,
                 got,
                 expected
                 ));
          end
        end
      end
    endfunction

    function void check_one(longint index);
      longint        sent;
      partner_mode_e kind;
      int            expected;
      int            got;
      real           err;
      sent = index - common_lag;
      kind = partner.kind_of(sent);
      if (check_valid_only && !vif.rx_valid) return;
      if (kind == PARTNER_TRAIN) begin
        training_checked++;
        for (int p = 0; p < NUM_PAIRS; p++) begin
          if (int'(vif.rx_code[p]) != partner.code_of(p, sent)) training_errors++;
        end
        return;
      end
      if (kind != PARTNER_DATA) return;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        expected = partner.code_of(p, sent);
        got = int'(vif.rx_code[p]);
        checked[p]++;
        if (got != expected) run_errors[p]++;
        if (checked[p] % FOLLOW_WINDOW == 0) begin
          if (run_errors[p] > worst_errors[p]) begin
            worst_errors[p] = run_errors[p];
            worst_end[p] = index - switch_at;
          end
          run_errors[p] = 0;
        end
        if (got != expected) begin
          errors[p]++;
          if (errors[p] <= 5) begin
            fail($sformatf(
                 "RX pair %0d strobe %0d (partner symbol %0d): code %0d, sent %0d",
                 p,
                 index,
                 sent,
                 got,
                 expected
                 ));
          end
        end
        if (snr_on) begin
          err = real'($signed(vif.rx_soft[p])) / 128.0 - real'(level_of(got));
          err_power[p] += err * err;
          err_count[p]++;
        end
      end
    endfunction

    // Lag of each pair's PAM2 decisions behind the partner's training symbols.
    function bit align(int window, int max_lag, ref int lags[NUM_PAIRS]);
      int     best;
      int     best_lag;
      int     hits;
      longint sent;
      bit     same;
      bit     found;
      found = 1;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        best = -1;
        best_lag = -1;
        for (int l = 0; l <= max_lag; l++) begin
          hits = 0;
          for (int i = 1; i <= window; i++) begin
            sent = count - i - l;
            same = int'(code_log[p][(count-i)%SYMBOL_LOG]) == partner.code_of(p, sent);
            if (same && partner.kind_of(sent) == PARTNER_TRAIN) hits++;
          end
          if (hits > best) begin
            best = hits;
            best_lag = l;
          end
        end
        lags[p] = best_lag;
        if (best < window - 2) begin
          found = 0;
          fail($sformatf(
               "RX pair %0d: best PAM2 alignment hits %0d of %0d symbols (lag %0d)",
               p,
               best,
               window,
               best_lag
               ));
        end
      end
      return found;
    endfunction

    // A pair whose decisions no longer follow the partner errs on about half of
    // its symbols or more (15 of 16 when the two are unrelated), and a pair that
    // follows it on a few bursts one code off at most.
    function bit lost(int pair);
      return worst_errors[pair] > FOLLOW_WINDOW / 4;
    endfunction

    function real snr_db(int pair);
      if (err_count[pair] == 0) return -999.0;
      return db10(85.0 / (err_power[pair] / real'(err_count[pair])));
    endfunction
  endclass

  // CONVERTERS
  // DAC, phase interpolator and ADC of the block's own front end, with the
  // records used for the cancellation figures and the model dump.
  localparam int RECORD_LEN = 8192;

  class abt_frontend;
    virtual abt_line_if vif;
    abt_cable_plant plant;
    abt_partner partner;
    abt_tx_checker tx_check;
    abt_pcs_sink sink;
    real partner_period;  // local symbol periods
    real partner_phase;  // local symbol periods
    real phase_ui;  // unwrapped phase code, local symbol periods
    int last_code;
    bit have_code;
    int cycles_per_symbol;  // clk_i cycles between converter strobes
    int since_strobe;
    longint count;  // local samples
    bit noise_on;
    bit override_on[NUM_PAIRS];
    int override_value[NUM_PAIRS];
    real noise_gain[NUM_PAIRS];  // a step of the plant noise on one pair
    bit through_off[NUM_PAIRS];  // the partner's signal cut from one pair
    real crosstalk_log[NUM_PAIRS][RECORD_LEN];
    real rest_log[NUM_PAIRS][RECORD_LEN];
    real cancelled_log[NUM_PAIRS][RECORD_LEN];
    int dump_fd;
    bit dump_armed;
    longint dump_start;
    longint precode_row[NUM_PAIRS];
    longint cursor_symbol[NUM_PAIRS];  // partner symbol whose main cursor is in the last sample
    int clipped;
    bit eq_count_on;  // count equalizer input samples in DATA
    longint eq_samples;
    longint eq_saturated[NUM_PAIRS];  // equalizer input samples at either limit of s5.11
    longint eq_beyond_s4[NUM_PAIRS];  // samples at or beyond the s4.11 limits
    int phase_state;  // link state of the last sampling phase note
    // converter freeze at each cancelled sample, and the overridden ADC samples, kept only
    // once a test sizes the log
    logic [NUM_PAIRS-1:0] freeze_log[];
    longint override_index[NUM_PAIRS][$];
    // slow disturbance of one pair's receive signal, such as a baseline wander
    int wander_pair;  // -1 none
    string wander_kind;  // sine or lowpass
    real wander_lsb;  // peak of the sine, rms of the low-pass noise, ADC LSB
    real wander_period;  // symbols, of the sine or 2 pi times the low-pass time constant
    longint wander_from;  // symbols into the first DATA
    longint wander_start;  // local sample of its first value, -1 until DATA is seen
    real wander_state;
    abt_rand wander_draws;

    function new(virtual abt_line_if vif, abt_cable_plant plant, abt_partner partner,
                 abt_tx_checker tx_check, abt_pcs_sink sink);
      this.vif = vif;
      this.plant = plant;
      this.partner = partner;
      this.tx_check = tx_check;
      this.sink = sink;
      partner_period = 1.0;
      partner_phase = 0.0;
      cycles_per_symbol = 1;
      noise_on = 1;
      foreach (noise_gain[p]) noise_gain[p] = 1.0;
      dump_start = -1;
      phase_state = -1;
      foreach (precode_row[p]) precode_row[p] = -1;
      vif.adc_data = '0;
      wander_draws = new("wander");
      set_wander(arg_int("wander_pair", -1), arg_string("wander_kind", "sine"),
                 arg_real("wander_lsb", 0.0), arg_real("wander_period", 1024.0),
                 longint'(arg_int("wander_from", 0)));
    endfunction

    // WANDER
    // A later call replaces the disturbance, which starts from symbol from of the first DATA,
    // or at once when the link is in DATA already.
    function void set_wander(int pair, string kind, real lsb, real period, longint from);
      wander_pair = pair;
      wander_kind = kind;
      wander_lsb = lsb;
      wander_period = period;
      wander_from = from;
      wander_start = -1;
      wander_state = 0.0;
      if (pair < 0) return;
      if (!(kind inside {"sine", "lowpass"}) || pair >= NUM_PAIRS || period < 2.0) begin
        fail($sformatf("wander on pair %0d of kind %s with period %0.1f is not defined", pair, kind,
                       period));
        wander_pair = -1;
        return;
      end
      if (vif.link_state == ST_DATA) wander_start = count + from;
      note($sformatf("wander on pair %0d: %s of %0.2f ADC LSB, period %0.0f symbols, from symbol %0d of DATA",
                     pair, kind, lsb, period, from));
    endfunction

    // The low-pass is one pole on white noise, scaled to the rms asked for, and starts from a
    // draw of its own steady state so that it has no ramp.
    function real wander(int pair);
      real pole;
      if (wander_pair != pair) return 0.0;
      if (wander_start < 0) begin
        if (vif.link_state != ST_DATA) return 0.0;
        wander_start = count + wander_from;
      end
      if (count < wander_start) return 0.0;
      if (wander_kind == "sine") begin
        return wander_lsb * $sin(2.0 * 3.141592653589793 * real'(count - wander_start) /
                                 wander_period);
      end
      pole = 2.0 * 3.141592653589793 / wander_period;
      if (count == wander_start) wander_state = wander_lsb * wander_draws.gaussian();
      else wander_state += pole * (wander_lsb * $sqrt((2.0 - pole) / pole) * wander_draws.gaussian()
                                   - wander_state);
      return wander_state;
    endfunction

    function void tick();
      if (vif.rst_n !== 1'b1) return;

      // cancelled signal, stamped with the index of the next ADC sample
      if (vif.cancelled_valid === 1'b1) begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          cancelled_log[p][count%RECORD_LEN] = real'($signed(vif.cancelled[p])) /
              real'(1 << R_FRAC);
        end
        if (freeze_log.size() > 0) freeze_log[count%freeze_log.size()] = vif.conv_freeze;
      end
      // equalizer input at its limits
      if (eq_count_on && vif.eq_valid === 1'b1 && vif.link_state == ST_DATA) begin
        eq_samples++;
        for (int p = 0; p < NUM_PAIRS; p++) begin
          if (vif.eq[p] == EQ_IN_W'(2 ** (EQ_IN_W - 1) - 1)
              || vif.eq[p] == EQ_IN_W'(2 ** (EQ_IN_W - 1))) begin
            eq_saturated[p]++;
          end
          if ($signed(vif.eq[p]) >= 2 ** (EQ_W - 1) || $signed(vif.eq[p]) < -(2 ** (EQ_W - 1))) begin
            eq_beyond_s4[p]++;
          end
        end
      end
      since_strobe++;
      if (vif.conv_strobe === 1'b1) begin
        if (since_strobe <= 2) cycles_per_symbol = since_strobe;
        since_strobe = 0;
        convert();
      end
    endfunction

    function void convert();
      int     codes        [NUM_PAIRS];
      int     partner_codes[NUM_PAIRS];
      int     adc          [NUM_PAIRS];
      int     cursor       [NUM_PAIRS];
      longint sent;
      int     delta;
      real    when;
      real    position;
      real    xtalk;
      real    voltage;
      real    x;
      longint value;

      // DAC and phase interpolator
      // The code shifts the whole clk_i by 1/1024 of a cycle per step, so at 2.5G
      // a symbol spans 2048 codes. DAC and ADC move together, which leaves echo and
      // NEXT on the local grid, and only the partner's signal sees the phase.
      for (int p = 0; p < NUM_PAIRS; p++) codes[p] = int'($signed(vif.dac_data[p]));
      if (!have_code) begin
        phase_ui  = real'(vif.phase_code) / (1024.0 * real'(cycles_per_symbol));
        have_code = 1;
      end else begin
        delta = (int'(vif.phase_code) - last_code + 1536) % 1024 - 512;
        phase_ui += real'(delta) / (1024.0 * real'(cycles_per_symbol));
      end
      last_code = int'(vif.phase_code);
      plant.push_local(codes);
      tx_check.sample(codes, int'(vif.link_state));

      // partner symbols up to this instant
      when = real'(count) + phase_ui;
      position = (when - partner_phase) / partner_period;
      // 0 is the phase of the master tests, where each sample meets a partner symbol
      if (int'(vif.link_state) != phase_state) begin
        phase_state = int'(vif.link_state);
        note($sformatf("sampling phase %0.3f UI against the partner's symbols",
                       position - $floor(position + 0.5)));
      end
      while (real'(plant.partner_count) <= position) begin
        partner.next(partner_codes);
        plant.push_partner(partner_codes);
      end

      // ADC
      for (int p = 0; p < NUM_PAIRS; p++) begin
        x = position - real'(plant.ch.delay[p]) - plant.extra_delay[p];
        xtalk = plant.crosstalk(p);
        voltage = xtalk;
        if (!through_off[p]) voltage += plant.invert[p] ? -plant.through(p, x) : plant.through(p, x);
        if (noise_on) voltage += noise_gain[p] * plant.noise_rms * noise_draws.gaussian();
        voltage += wander(p);
        value = longint'($floor(voltage + 0.5));
        if (value > 2047) value = 2047;
        if (value < -2048) value = -2048;
        if (override_on[p]) begin
          value = override_value[p];
          if (freeze_log.size() > 0) override_index[p].push_back(count);
        end
        if (value == 2047 || value == -2048) clipped++;
        adc[p] = int'(value);
        vif.adc_data[p] = ADC_W'(value);

        // partner training level whose main cursor is in this sample
        sent = longint'($floor(x + 0.5)) - plant.ch.main_cursor[p];
        cursor_symbol[p] = sent;
        cursor[p] = (partner.kind_of(sent) == PARTNER_TRAIN) ? level_of(partner.code_of(p, sent)) :
            0;

        crosstalk_log[p][count%RECORD_LEN] = xtalk;
        rest_log[p][count%RECORD_LEN] = real'(value) - xtalk;
        if (partner.data_from >= 0 && precode_row[p] < 0 && dump_start >= 0
            && x >= real'(partner.data_from + plant.ch.main_cursor[p])) begin
          precode_row[p] = count - dump_start;
        end
      end

      // model dump, from the first block out of IDLE
      if (dump_armed && dump_start < 0 && vif.link_state != ST_IDLE) dump_start = count;
      if (dump_fd != 0 && dump_start >= 0) begin
        $fwrite(
            dump_fd,
            "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
            vif.link_state, adc[0], adc[1], adc[2], adc[3], codes[0], codes[1], codes[2], codes[3],
            sink.last_soft[0], sink.last_soft[1], sink.last_soft[2], sink.last_soft[3],
            sink.last_code[0], sink.last_code[1], sink.last_code[2], sink.last_code[3], cursor[0],
            cursor[1], cursor[2], cursor[3]);
      end
      count++;
    endfunction

    // Records of one measurement window, kept until the lag is known.
    real saved_crosstalk[NUM_PAIRS][];
    real saved_rest[NUM_PAIRS][];
    real saved_cancelled[NUM_PAIRS][];

    function bit in_records(longint first, longint last);
      return first > count - RECORD_LEN + 8 && last < count;
    endfunction

    // Keeps ADC samples [last - window, last) and the cancelled samples up to max_lag later.
    function bit save_window(longint last, int window, int max_lag);
      longint n;
      if (!in_records(last - window, last + max_lag)) begin
        fail("cancellation window is outside the records");
        return 0;
      end
      for (int p = 0; p < NUM_PAIRS; p++) begin
        saved_crosstalk[p] = new[window];
        saved_rest[p] = new[window];
        saved_cancelled[p] = new[window + max_lag + 1];
        for (int i = 0; i < window + max_lag + 1; i++) begin
          n = last - window + i;
          if (i < window) begin
            saved_crosstalk[p][i] = crosstalk_log[p][n%RECORD_LEN];
            saved_rest[p][i] = rest_log[p][n%RECORD_LEN];
          end
          saved_cancelled[p][i] = cancelled_log[p][n%RECORD_LEN];
        end
      end
      return 1;
    endfunction

    // Lag of the cancelled stream behind the ADC samples. It needs the partner
    // on the line: the part of the ADC signal that is not echo or NEXT must be
    // large against what the canceller leaves, and it correlates best at the lag.
    function int find_lag(longint last, int window, int max_lag);
      real    best;
      real    corr;
      longint n;
      int     found;
      if (!in_records(last - window, last + max_lag)) begin
        fail("lag window is outside the records");
        return -1;
      end
      best  = -1.0e300;
      found = -1;
      for (int l = 0; l <= max_lag; l++) begin
        corr = 0.0;
        for (int i = 0; i < window; i++) begin
          n = last - window + i;
          for (int p = 0; p < NUM_PAIRS; p++) begin
            corr += cancelled_log[p][(n+l)%RECORD_LEN] * rest_log[p][n%RECORD_LEN];
          end
        end
        if (corr > best) begin
          best  = corr;
          found = l;
        end
      end
      return found;
    endfunction

    // Echo plus NEXT over what the canceller leaves of it, in the saved window.
    function void cancellation(int lag, ref real db[NUM_PAIRS]);
      real mean;
      real residual;
      real power;
      real left;
      int  window;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        window = saved_crosstalk[p].size();
        mean   = 0.0;
        for (int i = 0; i < window; i++) mean += saved_cancelled[p][i+lag] - saved_rest[p][i];
        mean /= real'(window);
        power = 0.0;
        left  = 0.0;
        for (int i = 0; i < window; i++) begin
          residual = saved_cancelled[p][i+lag] - saved_rest[p][i] - mean;
          power += saved_crosstalk[p][i] ** 2;
          left += residual * residual;
        end
        db[p] = db10(power / left);
      end
    endfunction
  endclass

  // INTERRUPT MONITOR
  class abt_irq_monitor;
    virtual abt_line_if vif;
    bit last;
    int rises;
    realtime last_rise;

    function new(virtual abt_line_if vif);
      this.vif = vif;
    endfunction

    function void tick();
      if (vif.rst_n !== 1'b1) begin
        last = 1'b0;
        return;
      end
      if (vif.irq === 1'b1 && !last) begin
        rises++;
        last_rise = $realtime;
      end
      last = (vif.irq === 1'b1);
    endfunction
  endclass

  // ENVIRONMENT
  class abt_env;
    virtual abt_apb_if apb_vif;
    virtual abt_line_if line_vif;
    abt_apb_driver apb;
    abt_channel channel;
    abt_cable_plant plant;
    abt_partner partner;
    abt_pcs_source source;
    abt_pcs_sink sink;
    abt_tx_checker tx_check;
    abt_frontend frontend;
    abt_irq_monitor irq_monitor;
    realtime clk_period;
    realtime pclk_period;
    string out_dir;
    longint cycles;
    bit watch_link;  // the link must keep running
    longint retrain_cycle;  // pcs_retrain_i is high for this one cycle
    longint state_since;  // first cycle of the current link state
    logic [3:0] last_state;
    int unsigned entries[16];  // entries into each link state
    longint change_cycle[$];
    logic [3:0] change_state[$];
    longint last_tx_strobe;
    bit tx_slow;  // pcs_tx_strobe_o comes every second cycle
    bit tx_rate_known;
    int unsigned rate_switches;
    longint rate_switch_cycle;
    logic [15:0] states_seen;  // since the last IDLE or LISTEN

    function new(virtual abt_apb_if apb_vif, virtual abt_line_if line_vif, realtime clk_period,
                 realtime pclk_period);
      this.apb_vif = apb_vif;
      this.line_vif = line_vif;
      this.clk_period = clk_period;
      this.pclk_period = pclk_period;
      out_dir = arg_string("out", "build/test/top");
      apb = new(apb_vif, pclk_period, clk_period);
      apb.idle_bus();
      apb_vif.presetn = 1'b0;
      line_vif.rst_n = 1'b0;
      line_vif.retrain = 1'b0;
      retrain_cycle = -1;
      last_tx_strobe = -1;
      last_state = 'x;
      channel = new();
      partner = new();
      source = new(line_vif);
      sink = new(line_vif, partner);
      tx_check = new(source);
      source.tx_check = tx_check;
      irq_monitor = new(line_vif);
    endfunction

    // The plant needs a channel, so the link tests load one before start().
    function bit use_channel(string name, string rate);
      string dir;
      dir = arg_string("channels", "dv/tests/cases/channels");
      if (!channel.load(dir, name, rate)) return 0;
      plant = new(channel);
      frontend = new(line_vif, plant, partner, tx_check, sink);
      return 1;
    endfunction

    task automatic start();
      if (frontend == null && !use_channel("ref100m", "5g")) return;
      fork
        line_loop();
      join_none
    endtask

    // Swaps the cable in mid-run. Echo, NEXT and the through path take the new
    // responses from the next sample on, and the histories are kept.
    function bit swap_channel(string name, string rate);
      abt_channel next;
      next = new();
      if (!next.load(arg_string("channels", "dv/tests/cases/channels"), name, rate)) return 0;
      channel = next;
      plant.ch = next;
      plant.noise_rms = next.noise_rms;
      note($sformatf("cable plant now %s_%s", name, rate));
      return 1;
    endfunction

    // Every clk_i-side action of the bench, in one process so that their order is fixed.
    task automatic line_loop();
      forever begin
        @(negedge line_vif.clk);
        cycles++;
        line_vif.retrain = (cycles == retrain_cycle);
        trace_states();
        source.tick();
        frontend.tick();
        sink.tick();
        irq_monitor.tick();
        if (line_vif.link_state == ST_IDLE || line_vif.link_state == ST_LISTEN) states_seen = '0;
        if (!$isunknown(line_vif.link_state)) states_seen[line_vif.link_state] = 1'b1;
        if (watch_link && (line_vif.link_state == ST_IDLE || line_vif.conv_strobe !== 1'b1)) begin
          fail("link stopped during a reset of the APB domain");
          watch_link = 0;
        end
      end
    endtask

    // State changes and the symbol rate seen on pcs_tx_strobe_o.
    function void trace_states();
      longint gap;
      if (line_vif.link_state !== last_state) begin
        state_since = cycles;
        last_state  = line_vif.link_state;
        if (!$isunknown(line_vif.link_state)) begin
          entries[line_vif.link_state]++;
          change_cycle.push_back(cycles);
          change_state.push_back(line_vif.link_state);
        end
      end
      if (line_vif.rst_n !== 1'b1) begin
        last_tx_strobe = -1;
        return;
      end
      if (line_vif.tx_strobe !== 1'b1) return;
      gap = cycles - last_tx_strobe;
      if (last_tx_strobe >= 0 && gap <= 2) begin
        if (tx_rate_known && (gap == 2) != tx_slow) begin
          rate_switches++;
          rate_switch_cycle = cycles;
        end
        tx_slow = (gap == 2);
        tx_rate_known = 1;
      end
      last_tx_strobe = cycles;
    endfunction

    // Setup phase, or with access set the access phase, of the transfer on the bus.
    task automatic wait_bus(bit access);
      while (!(apb_vif.psel === 1'b1 && (!access || apb_vif.penable === 1'b1))) begin
        @(apb_vif.psel or apb_vif.penable);
      end
    endtask

    task automatic clk_cycles(int n);
      repeat (n) @(negedge line_vif.clk);
    endtask

    task automatic symbols(longint n);
      longint target;
      target = frontend.count + n;
      while (frontend.count < target) @(negedge line_vif.clk);
    endtask

    task automatic reset_both();
      apb.idle_bus();
      apb_vif.presetn = 1'b0;
      line_vif.rst_n  = 1'b0;
      #(3.3 * pclk_period + 1.7 * clk_period);
      line_vif.rst_n = 1'b1;
      #(0.37 * pclk_period);
      apb_vif.presetn = 1'b1;

      // the release of rst_ni takes up to 8 Tp + 6 Tc to reach the APB side
      #(10.0 * pclk_period + 6.0 * clk_period);
      @(posedge apb_vif.pclk);
    endtask

    // REGISTER ACCESS
    task automatic raw(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                       input logic [3:0] strb, output logic [31:0] rdata, output apb_resp_e resp,
                       input int gap = -1);
      apb.transfer(write, addr, wdata, strb, rdata, resp, gap);
    endtask

    task automatic write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      logic [31:0] rdata;
      apb_resp_e resp;
      apb.transfer(1'b1, addr, data, strb, rdata, resp);
      if (resp != APB_OKAY) fail($sformatf("write 0x%08h to 0x%04h: %s", data, addr, resp.name()));
    endtask

    task automatic read(input logic [15:0] addr, output logic [31:0] data);
      apb_resp_e resp;
      apb.transfer(1'b0, addr, '0, '0, data, resp);
      if (resp != APB_OKAY) fail($sformatf("read of 0x%04h: %s", addr, resp.name()));
    endtask

    task automatic read_expect(logic [15:0] addr, logic [31:0] expected, logic [31:0] mask,
                               string what);
      logic [31:0] data;
      read(addr, data);
      if ((data & mask) !== (expected & mask)) begin
        fail($sformatf(
             "%s at 0x%04h reads 0x%08h, expected 0x%08h (mask 0x%08h)",
             what,
             addr,
             data,
             expected,
             mask
             ));
      end
    endtask

    task automatic expect_error(bit write, logic [15:0] addr, logic [31:0] wdata = '0,
                                logic [3:0] strb = 4'hF);
      logic [31:0] rdata;
      apb_resp_e resp;
      apb.transfer(write, addr, wdata, strb, rdata, resp);
      if (resp != APB_ERROR) begin
        fail($sformatf(
             "%s at 0x%04h completed %s, expected PSLVERR",
             write ? "write" : "read",
             addr,
             resp.name()
             ));
      end
      if (rdata !== '0)
        fail($sformatf("access at 0x%04h: prdata 0x%08h with PSLVERR", addr, rdata));
    endtask

    task automatic command(int bit_index);
      write(REG_CMD, 32'h1 << bit_index);
    endtask

    task automatic status(output logic [31:0] value);
      read(REG_STATUS, value);
    endtask

    // LINK HELPERS
    task automatic wait_state(input seq_state_e state, input longint max_cycles,
                              output bit reached);
      longint limit;
      limit   = cycles + max_cycles;
      reached = 0;
      while (cycles < limit) begin
        @(negedge line_vif.clk);
        if (line_vif.link_state == state
            || (state != ST_IDLE && state != ST_LISTEN && states_seen[state])) begin
          reached = 1;
          note($sformatf("link state %s", state.name()));
          return;
        end
      end
      fail($sformatf(
           "link state %s not reached in %0d cycles, state is %0d",
           state.name(),
           max_cycles,
           line_vif.link_state
           ));
    endtask

    task automatic wait_leave(input seq_state_e state, input longint max_cycles, output bit left);
      longint limit;
      limit = cycles + max_cycles;
      left  = 0;
      while (cycles < limit) begin
        @(negedge line_vif.clk);
        if (line_vif.link_state != state) begin
          left = 1;
          return;
        end
      end
      fail($sformatf("link stayed in %s for %0d cycles", state.name(), max_cycles));
    endtask

    // THP shadow or DFE taps, all four pairs.
    task automatic write_shadow(int taps[NUM_PAIRS][THP_TAPS]);
      for (int p = 0; p < NUM_PAIRS; p++) begin
        for (int k = 0; k < THP_TAPS; k++) write(shadow_addr(p, k), 32'(taps[p][k]));
      end
    endtask

    task automatic read_dfe(ref int taps[NUM_PAIRS][THP_TAPS]);
      logic [31:0] data;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        for (int k = 0; k < THP_TAPS; k++) begin
          read(dfe_addr(p, k), data);
          taps[p][k] = sext(data, THP_COEF_W);
          if (data !== 32'(taps[p][k]))
            fail($sformatf("DFE tap %0d of pair %0d not sign-extended", k, p));
        end
      end
    endtask

    // Runs the NumPy model on the dump and returns its JSON report.
    function string run_model(string dump, string meta);
      string report;
      string command;
      int    status;
      report = {out_dir, "/model_report.json"};
      command = $sformatf(
          "%s dv/model/abt_model.py --dump %s --meta %s > %s",
          arg_string(
              "python", "python3"
          ),
          dump,
          meta,
          report
      );
      note({"running ", command});
      status = $system(command);
      if (status != 0) begin
        fail($sformatf("model run failed with status %0d", status));
        return "";
      end
      return read_text(report);
    endfunction
  endclass

endpackage
