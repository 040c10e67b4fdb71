// Port list of the ASAP7 integrated clock-gate cell, for tools that read the design without its Liberty.
module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);
endmodule
