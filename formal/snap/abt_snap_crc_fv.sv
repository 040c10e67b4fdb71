// Stand-in for the row CRC in proofs of control, with a free result.
module abt_snap_crc
  import abt_snap_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [15:0] crc_i,
    input  row_t        row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [15:0] crc_o
);

  // Left undriven, so the proof script makes it a free value in every cycle.
  logic [15:0] any_crc;

  assign crc_o = any_crc;

endmodule
