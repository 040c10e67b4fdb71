# Abutment-EC

Abutment-EC is the four-pair DSP of a 2.5GBASE-T/5GBASE-T copper PHY, written in
SystemVerilog for ASAP7 at 400 MHz. Echo and NEXT cancellation run in the frequency domain as
partitioned overlap-save filters that share one transform unit. The receive chain around them
equalizes, slices and deskews the four pairs for the PCS.

```
  PCS TX levels --> thp ----------------------------------------> conv --> DAC codes
                     | TX samples
                     v
  snap <-------> xform (14 FFT/IFFT paths) <-- spectra --> fbank <--> update
                     |   ^
          estimate   |   | error block
                     v   |
  ADC --> conv --> ecsum --> rxeq --> deskew --> PCS RX soft values and decisions
                              |
                              +--> timing --> phase code

  APB4 --> regs <--> seq (time base, training, freeze, fast retrain) --> every unit
```

## Features

- 5G at 400 MBd with 512 echo and 128 NEXT taps per pair, or 2.5G at 200 MBd with 256 and 64
- Echo and NEXT cancellers in partitioned overlap-save form, 14 partitions of 64 per pair
- Shared transform unit with 14 pipelined 128-point real FFT/IFFT paths and block exponents
- Power-normalized frequency-domain LMS with an alternating gradient constraint
- Tomlinson-Harashima precoder for PAM16 with a two's-complement modulo
- 32-tap FFE with LMS, PAM16 slicer and a 24-tap training DFE whose taps are exported
- Mueller-Muller timing recovery tracking ±100 ppm, deskew of up to 31 symbols
- Fast-retrain snapshot of about 48 kbit with a CRC on each record
- APB4 register interface on its own clock

## Running

The CI test command is:

```
make lint test elab
```

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on `rtl/abt.f`, waivers in `lint/` |
| `test` | every test in `dv/tests.list`, logs in `build/test/` |
| `elab` | elaboration checks for latches, loops, undriven and multiply driven nets |
| `synth` | synthesis at 400 MHz, slow corner, with the area report in `build/synth/area.rpt` |
| `pnr` | OpenROAD-flow-scripts from the synthesized netlist, in `build/pnr/` |
| `coverage`, `formal`, `mutants`, `model` | not available yet |

The tool that runs each step, and its version, is listed in [tools/README.rst](tools/README.rst).
Failing tests that are accepted for now are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Measured results

| figure | limit | measured | target |
|---|---|---|---|
| multipliers of 8 bits or wider | 600 | not measured yet | `make synth` |
| multipliers in filter bank and update | 280 | not measured yet | `make synth` |
| SRAM macros | 320 kbit | not measured yet | `make synth` |
| combined echo and NEXT cancellation, 100 m, both rates | at least 50 dB | not measured yet | `make test` |
| slicer SNR against the double-precision model | within 0.5 dB | not measured yet | `make test` |
| fast retrain to data mode at 5G | 1,536 cycles | not measured yet | `make test` |
| MSE after fast retrain, within 4,096 symbols | within 1 dB | not measured yet | `make test` |
