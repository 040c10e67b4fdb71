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

  localparam int unsigned TermsW = ROW_W + 16;

  // Each CRC bit after a row is the parity of a fixed set of row and seed bits. The sets are
  // worked out here from the bit-serial form, so that every bit becomes a balanced XOR tree
  // instead of a 204-deep chain.
  typedef logic [15:0][TermsW-1:0] crc_matrix_t;

  function automatic crc_matrix_t crc_matrix();
    crc_matrix_t              state;
    logic        [TermsW-1:0] feedback;
    for (int crc_bit = 0; crc_bit < 16; crc_bit++) begin
      state[crc_bit] = TermsW'(1) << crc_bit;
    end
    for (int bit_index = ROW_W - 1; bit_index >= 0; bit_index--) begin
      feedback = state[15];
      feedback[16+bit_index] = ~feedback[16+bit_index];
      for (int crc_bit = 15; crc_bit > 0; crc_bit--) begin
        state[crc_bit] = state[crc_bit-1] ^ (CRC_POLY[crc_bit] ? feedback : '0);
      end
      state[0] = CRC_POLY[0] ? feedback : '0;
    end
    return state;
  endfunction

  localparam crc_matrix_t CrcMatrix = crc_matrix();

  logic [TermsW-1:0] terms;

  assign terms = {row_i, crc_i};

  for (genvar crc_bit = 0; crc_bit < 16; crc_bit++) begin : g_bit
    assign crc_o[crc_bit] = ^(terms & CrcMatrix[crc_bit]);
  end

endmodule
