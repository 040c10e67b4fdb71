// Internal formats and pipeline timing of the transform unit and the canceller sum.
package abt_xform_pkg;

  import abt_pkg::*;
  import abt_xform_tables_pkg::*;

  // INTERNAL FORMATS
  localparam int unsigned CORE_FRAC = 2;  // fraction bits below the stream LSB
  localparam int unsigned CORE_W = XF_W + 1 + CORE_FRAC;  // one guard bit for the sqrt(2) growth
  localparam int unsigned TW_W = 16;  // twiddle component, s1.14
  localparam int unsigned TW_FRAC = 14;
  localparam int unsigned INV_SQRT2_FRAC = 16;

  typedef struct packed {
    logic signed [CORE_W-1:0] re;
    logic signed [CORE_W-1:0] im;
  } core_cplx_t;

  // OUTPUT SPECTRA
  // The filter bank's output word is two bits wider than a stream, and the output IFFTs take
  // it into a core one bit wider than the others. An inverse job fills half of a core's range,
  // so the bank saturates the word 32 inside its range to keep the merge below 2^19.
  localparam int unsigned OUT_SPEC_W = XF_W + 2;
  localparam int unsigned OUT_SPEC_LIMIT = (1 << (OUT_SPEC_W - 1)) - 32;
  localparam int unsigned OUT_CORE_W = CORE_W + 1;

  typedef struct packed {
    logic signed [OUT_SPEC_W-1:0] re;
    logic signed [OUT_SPEC_W-1:0] im;
  } out_cplx_t;

  typedef struct packed {
    logic                       valid;
    logic                       first;
    logic                       last;
    logic [SLOT_W-1:0]          idx;
    out_cplx_t                  data;
    logic signed [XF_EXP_W-1:0] exp;
    xf_tag_t                    tag;
  } out_stream_t;

  // PATH TIMING
  // Latencies count from the cycle a point is presented at the path input to the cycle the
  // matching output point is presented.
  localparam int unsigned CORE_LATENCY = 63 + 13;  // delay lines plus pipeline registers
  localparam int unsigned FWD_LATENCY = 1 + CORE_LATENCY + SPLIT_READ_OFFSET + 7;
  localparam int unsigned INV_LATENCY = 1 + CORE_READ_OFFSET + CORE_LATENCY + 2;
  localparam int signed FWD_EXP_STEP = 7;  // unnormalized 128-point DFT
  localparam int signed INV_EXP_STEP = 1;  // 128-point inverse DFT with the 1/128

  // STAGING
  localparam int signed TX_EXP = -6;  // DAC code placed 6 bits up in the stream word
  localparam int unsigned TX_SHIFT = XF_W - DAC_W;
  localparam int unsigned TX_READ_5G = 2;  // block cycle of the first TX window read
  localparam int unsigned TX_READ_2G5 = 66;
  // The 5G read waits 32 cycles, which centres the error block in the update's window for
  // a delay of 6 blocks. One stored block allows 1 to 32.
  localparam int unsigned ERR_READ_5G = 32;  // cycles from the first error sample to the first read
  localparam int unsigned ERR_READ_2G5 = 66;
  localparam int unsigned ERR_HEADROOM = 1;  // bits left above the previous block's peak
  // The FFT takes the exponent with its first point, so the turnaround waits until the last
  // tail point of the constraint IFFT has been written and its peak is known.
  localparam int unsigned CON_READ = 65;  // constraint IFFT output to the first buffer read
  localparam int unsigned CON_FFT_START = INV_LATENCY + CON_READ + 2;  // con_i to the FFT input

  // CANCELLER SUM
  // Block n is replayed from the alignment buffer EST_BLOCKS blocks after it was written,
  // at block cycle EST_CYCLE, which is 293 cycles (5G) and 351 cycles (2.5G) after its
  // first sample. With an 11-cycle filter bank the last estimate point of the block is
  // then four cycles ahead of its read.
  localparam int unsigned ALIGN_BLOCKS = 5;  // receive alignment depth in blocks
  localparam int unsigned EST_BLOCKS_5G = 4;
  localparam int unsigned EST_CYCLE_5G = 37;
  localparam int unsigned EST_BLOCKS_2G5 = 2;
  localparam int unsigned EST_CYCLE_2G5 = 96;  // even, so r leaves on symbol cycles
  localparam int unsigned SLICER_LAG = 20;  // r samples from a symbol's r to its slicer error

endpackage
