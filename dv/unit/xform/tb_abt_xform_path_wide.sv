// Transform path bench on an output path, 18-bit input into a 20-bit core.
`timescale 1ns / 1ps

module tb_abt_xform_path_wide;

  tb_abt_xform_path #(.WIDE(1'b1)) bench ();

endmodule
