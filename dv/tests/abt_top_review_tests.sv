// Top-level tests of register writes that meet a running training schedule.
package abt_top_review_tests_pkg;
  import abt_pkg::*;
  import abt_tb_pkg::*;

  localparam int BLOCK_CYCLES = 64;  // 5G
  localparam int ELAPSED_BLOCKS = 100;  // spent in ECHO or NEXT before the write
  localparam int AGC_ELAPSED_BLOCKS = 20;
  localparam logic [31:0] SHORT_DURATIONS = 32'h0101_0000;  // DUR0 and DUR1 of one unit each

  task automatic run(abt_env env, string name);
    case (name)
      "gear_write":
      fork
        gear_write(env);
      join
      default: fail({"unknown test ", name});
    endcase
  endtask

  // A write that shortens the schedule of the running state below the blocks
  // already spent in it. The sequencer tests the condition with the value it
  // finds at the next block end, so the state ends there.
  task automatic shorten(input abt_env env, input seq_state_e state, input seq_state_e next,
                         input logic [15:0] addr, input logic [31:0] value, input int elapsed,
                         output bit ok);
    longint written;
    env.symbols(longint'(elapsed) * BLOCK_LEN);
    if (env.line_vif.link_state != state) begin
      fail($sformatf("%s left after fewer than %0d blocks, state is %0d", state.name(), elapsed,
                     env.line_vif.link_state));
      ok = 0;
      return;
    end
    env.write(addr, value);
    written = env.cycles;
    env.wait_state(next, 2 * BLOCK_CYCLES, ok);
    if (ok) begin
      note($sformatf("%s entered %0d cycles after the write of 0x%08h to 0x%04h", next.name(),
                     env.cycles - written, value, addr));
    end else begin
      fail($sformatf("%s did not end within two blocks of a write that shortened it", state.name()));
    end
  endtask

  // Master at 5G on the 100 m channel with every register at reset but MODE
  task automatic gear_write(abt_env env);
    bit ok;
    logic [31:0] value;
    if (!env.use_channel("ref100m", "5g")) begin
      fail("channel ref100m_5g not found");
      return;
    end
    env.start();
    env.reset_both();
    env.write(REG_MODE, 32'h0000_0800);
    env.partner.mode = PARTNER_SILENT;
    env.partner.data_from = -1;
    env.source.switch_at = -1;
    env.source.stop_at = -1;
    env.sink.announce_at = -1;
    env.command(CMD_START);
    env.wait_state(ST_AGC, 8 * BLOCK_CYCLES, ok);
    if (!ok) return;

    // AGC_BLOCKS from 64 to 8 after 20 blocks of AGC
    env.read(REG_LIMIT, value);
    value[23:16] = 8'd8;
    shorten(env, ST_AGC, ST_ECHO, REG_LIMIT, value, AGC_ELAPSED_BLOCKS, ok);
    if (!ok) return;

    // ECHO and NEXT schedules from 512 and 1,024 blocks to 32 after 100 blocks
    env.read(REG_GEAR + 16'(4 * GEAR_ECHO), value);
    shorten(env, ST_ECHO, ST_NEXT, REG_GEAR + 16'(4 * GEAR_ECHO),
            {SHORT_DURATIONS[31:16], value[15:0]}, ELAPSED_BLOCKS, ok);
    if (!ok) return;
    env.read(REG_GEAR + 16'(4 * GEAR_NEXT), value);
    shorten(env, ST_NEXT, ST_SILENT, REG_GEAR + 16'(4 * GEAR_NEXT),
            {SHORT_DURATIONS[31:16], value[15:0]}, ELAPSED_BLOCKS, ok);
  endtask

endpackage
