// CRC-16 of one snapshot row, most significant bit first.
`include "abt_assert.svh"

module abt_snap_crc
  import abt_pkg::*;
  import abt_snap_pkg::*;
(
    input  logic [15:0] crc_i,
    input  row_t        row_i,
    output logic [15:0] crc_o
);

  always_comb begin
    logic [15:0] crc;
    crc = crc_i;
    for (int bit_index = ROW_W - 1; bit_index >= 0; bit_index--) begin
      crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ row_i[bit_index]) ? CRC_POLY : 16'h0000);
    end
    crc_o = crc;
  end

endmodule
