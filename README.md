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
- Data-mode canceller error rotated by the FFE phase of each bin
- Mueller-Muller timing recovery for a loop-timed slave, deskew of up to 31 symbols
- Fast-retrain snapshot of about 48 kbit with a CRC on each record
- APB4 register interface on its own clock

## Running

The CI test command is:

```
make lint test elab formal mutants coverage
```

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on `rtl/abt.f`, waivers in `lint/` |
| `test` | every test in `dv/tests.list`, logs in `build/test/` |
| `elab` | elaboration checks for latches, loops, undriven and multiply driven nets |
| `synth` | synthesis at 400 MHz, slow corner, each unit kept apart, with the area, multiplier, SRAM and slack report in `build/synth/area.rpt` and the worst path of each unit in `build/synth/paths.rpt` |
| `gls` | the netlist of `make synth` in the top-level bench, started from unknown values with the kit's cell models and the macro models, running the tests of `dv/gls.list` named in `GLS_TESTS` (`gls_x_init_s1` by default), logs in `build/gls/` |
| `pnr` | layout of each unit on its own through OpenROAD-flow-scripts, in `build/pnr/<unit>/` (`PNR_UNITS` picks the units) |
| `eq` | each routed netlist of `make pnr` proved equal to the RTL of its unit, in `build/pnr/<unit>/eq/` |
| `coverage` | every bench of the test list under Verilator, line, branch and cover-point counts per unit in `build/coverage/`; fails below 90 %, on a missed cover point or when a bench cannot run; tests in the known issues are skipped unless `COVERAGE_ALL=1`; the report ends with the time of each build and test |
| `formal` | SymbiYosys proofs of the precoder swap, bypass, algebra and pipeline model and of the snapshot capture, capture CRC, verify, load and ownership rules, in `formal/`; fails on any proof that does not pass (see `doc/formal.rst`) |
| `mutants` | the committed table of deliberate one-line faults (`dv/mutants/mutants.csv`), each applied to a copy of the design and run against its test |

CI runs these six targets one after the other (see `.ci/run`, which also installs SciPy and
pytest when they are missing, fails when a tool that the targets need is missing, and prints the
time of each target). `synth`, `gls`, `pnr` and `eq` run outside CI, and their state is given in the
known issues.

The whole `.ci/run` passed on commit 1e78e00 in 48 minutes on 8 cores, while other work kept the
machine at a load average of about 35, so these times are well above those of a quiet machine.
The five targets before coverage had taken 550 s there.

| target | seconds |
|---|---|
| `lint` | 18 |
| `test` | 1,030 |
| `elab` | 2 |
| `formal` | 249 |
| `mutants` | 26 |
| `coverage` | 1,553 |

The coverage run is bound by its total work, 3,190 s of builds and 7,223 s of tests over 8
slots, more than by any one build and its tests. Each top-level package takes one build of the
whole design (617 s for the corner cases, 386 s for the partitions and 314 s for the link tests)
and most of the test time (3,397, 1,920 and 1,290 s). Most unit benches build in 20 to 155 s and
run their tests in a few seconds. The tests of a bench start longest first by their times in
the simulator, which `make test` leaves in `build/test/times.tsv`, and the end of the coverage
report gives the seconds of every bench.

The top-level bench `dv/tb/tb_abt_top.sv` is built once per test package, each file list
carrying one package: `dv/tb/tb_abt_top.f` the link, reset and register tests,
`tb_abt_top_corner.f` the fast-retrain and snapshot corner cases and `tb_abt_top_partition.f`
the partition tests. A test is added as a task of its package, a case of that package's `run`
task and a line of `dv/tests.list` that names the package's file list. `run` forks each test,
so that Verilator compiles every test as a coroutine of its own and the build stays small.

Every bench draws its random values from `abt_rand_pkg` streams seeded by `+test_seed`, which
both runners take from the seed column of the test list, so the simulator and Verilator run the
same stimulus. Each process that draws has a stream of its own, and a statement draws at most
once where a simulator may evaluate operands or arguments in any order.

The tool that runs each step, and its version, is listed in [tools/README.rst](tools/README.rst).
Failing tests that are accepted for now are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Measured results

| figure | requirement | measured | measured by |
|---|---|---|---|
| cell area, macros included | none | 161,856 um² | `make synth` |
| flip-flops | none | 179,495 | `make synth` |
| multipliers of 8 bits or wider | 600 | 591 | `make synth` |
| multipliers in filter bank and update | 280 | 264 | `make synth` |
| SRAM macros | 320 kbit | 318.5 kbit | `make synth` |
| worst setup slack, 400 MHz, slow corner | no negative slack | 176.7 ps, met | `make synth` |
| combined echo and NEXT cancellation, 100 m, 5G, end of NEXT | at least 50 dB | 52.4, 53.1, 53.3 and 53.4 dB | `make test` (`top_link_master_5g_s1`) |
| combined echo and NEXT cancellation, 100 m, 2.5G, end of NEXT | at least 50 dB | 56.1, 55.9, 56.0 and 55.5 dB | `make test` (`top_link_master_2g5_s1`) |
| combined echo and NEXT cancellation in DATA, 100 m, 5G | at least 50 dB | 54.1, 54.1, 53.9 and 53.5 dB, the lower of two windows, with 12 symbol errors on pair 1 (known issue top_link_master_5g_s1) | `make test` (`top_link_master_5g_s1`) |
| combined echo and NEXT cancellation over 200,000 DATA symbols, 100 m, 5G | at least 50 dB | lowest of 16 windows 51.5, 49.4, 53.7 and 52.6 dB, missed on pair 1, with 381 symbol errors on pair 1 | `make test` (`top_link_master_5g_long_s1`) |
| combined echo and NEXT cancellation in DATA, 100 m, 2.5G | at least 50 dB | 56.9, 55.8, 56.3 and 55.8 dB, the lower of two windows, with one symbol error on pair 0 | `make test` (`top_link_master_2g5_s1`) |
| combined echo and NEXT cancellation in DATA, 10 m, 5G | none | 51.7 to 52.7 dB per pair, no symbol error | `make test` (`top_deskew_50ns_s1`) |
| slicer SNR against the double-precision model, 100 m, 5G | within 0.5 dB | 0.09 to 0.13 dB apart (table below) | `make test` (`top_link_master_5g_s1`) |
| slicer SNR against the double-precision model, 100 m, 2.5G | within 0.5 dB | 0.02 to 0.07 dB apart (table below) | `make test` (`top_link_master_2g5_s1`) |
| slicer SNR against the double-precision model, 10 m, 5G | within 0.5 dB | 0.01 to 0.21 dB apart (table below), and up to 0.42 dB in the other 10 m link tests, with the model in the formats of the equalizer note (known issue model_high_snr) | `make test` (`top_model_short_5g_s1`) |
| combined echo and NEXT cancellation of a slave in DATA, 100 m, 5G | at least 50 dB | 53.3 to 54.2 dB at -100 ppm with no symbol error, slicer SNR 34.84, 34.24, 36.87 and 36.97 dB against 34.86, 34.27, 36.90 and 37.04 dB in the model; 53.3 to 53.9 dB at +100 ppm and 53.3 to 54.1 dB at 0 ppm (seed 3), which fail on 4 and 8 symbol errors; the 0 ppm run of seed 1 stops in EXCHANGE (known issues) | `make test` (`top_link_slave_m100_s2`, `_p100_s1`, `_0ppm_s3`, `_0ppm_s1`) |
| combined echo and NEXT cancellation of a slave in DATA, 100 m, 2.5G, +100 ppm | at least 50 dB | 55.8 to 56.3 dB, slicer SNR 35.91, 42.02, 43.06 and 43.25 dB against 35.80, 42.10, 43.11 and 43.27 dB in the model; 2 symbol errors on pair 0 at the start of DATA (known issues) | `make test` (`top_link_slave_2g5_p100_s4`) |
| fast retrain to DATA at 5G | 1,536 cycles | 1,223 cycles on the 100 m and 10 m links trained with the register defaults, 1,217 (full restore) and 447 (request after a capture boundary) in the control tests | `make test` (`top_retrain_trained_100m_5g_s1`, `top_retrain_trained_10m_5g_s1`, `top_retrain_capture_before_s1`, `_after_s3`) |
| fast retrain to DATA at 2.5G, 100 m link | none | 2,262 cycles | `make test` (`top_retrain_trained_100m_2g5_s1`) |
| MSE after fast retrain, within 4,096 symbols | within 1 dB | met: PAIR_MSE of pairs 0 to 3 comes back 0.37, 0.24, 0.54 and -0.03 dB from its value before the request on the 100 m link at 5G, -0.60, 0.45, 0.05 and 0.31 dB on the 10 m link at 5G, and 0.28, 0.51, 0.19 and 0.07 dB on the 100 m link at 2.5G, and the slicer MSE within 0.50 dB, but pair 0 of the 100 m link at 5G then makes one symbol error after the restore window (known issue top_retrain_trained_100m_5g_s1) | `make test` (`top_retrain_trained_100m_5g_s1`, `top_retrain_trained_10m_5g_s1`, `top_retrain_trained_100m_2g5_s1`) |
| snapshot round trip, agreement of the lowest partition | none | 51.7 to 53.3 dB, limited by the 12-bit taps (52.1 to 54.1 dB) and no longer by the restore transform (57.7 to 61.8 dB) | `make test` (`canceller_snap_5g_s1`, `_2g5_s2`, `_full_5g_s3`, `_one_5g_s4`) |
| snapshot capture at 5G, 56 partitions, loops frozen | none (28 blocks planned) | 1,792 cycles (28.0 blocks) | `make test` (`canceller_snap_lead_full_5g_s5`) |
| snapshot capture at 5G, 56 partitions, boundary to done | none | 1,985 cycles (31.0 blocks), 1,987 in the link | `make test` (`canceller_snap_lead_full_5g_s5`, `top_snap_window_busy_s1`) |
| line and branch coverage of the RTL | at least 90 % | 96.54 % of lines (1,089 of 1,128), 95.83 % of branches (1,332 of 1,390), every cover point hit, 127 tests under Verilator with none failing and the 21 of the known issues skipped | `make coverage` |

Slicer SNR of the block and of the model, started from the block's captured state and fed the
same converter samples (`make test`):

| link | pair 0 | pair 1 | pair 2 | pair 3 |
|---|---|---|---|---|
| 100 m, 5G, block / model (dB) | 37.94 / 38.09 | 34.18 / 34.27 | 38.06 / 38.22 | 37.84 / 38.04 |
| 100 m, 2.5G, block / model (dB) | 42.33 / 42.41 | 42.32 / 42.41 | 43.49 / 43.58 | 43.17 / 43.31 |
| 10 m, 5G, block / model (dB) | 50.90 / 51.39 | 47.41 / 47.64 | 51.33 / 51.78 | 51.68 / 52.12 |

The benches draw their noise and symbols from their own streams, and the figures above depend
on that draw. ECHO and NEXT trim the DC estimate of AGC on the cancelled signal (converter note,
Trim in ECHO and NEXT). Without the trim the estimate's error, up to 2.75 LSB on this draw, held
pair 1 of the 100 m link at 5G at 48.3 dB at the end of NEXT. The symbol errors that remain at
100 m follow saturated samples of the equalizer input on the pair with the highest AGC gain
(known issue agc_gear).

The FFE and training DFE start in EQ from a least-squares solution computed from each pair's
identified channel (receive equalizer note, Least-squares start), which takes the 100 m link at
5G out of EQ and lifts the 2.5G link from about 33 to 42 to 44 dB slicer SNR. It costs 9
multipliers and about 16,100 um² of cell area with 16,318 flip-flops, most of it the
identification's 288 taps and residual tree and the solver's vectors and lanes. The slave and the remaining fast-retrain shortfalls are in
the known issues.

The slacks come from the synthesis timing report, which takes ideal clocks, wire loads by
fan-out and only the buffers that synthesis builds itself. Synthesis sizes each path to just
meet its own estimate of the layout, and the report then showed multiplier and adder stages up
to 10 % of the period late. We therefore build for 85 % of the period, with a fan-out limit of 16
in the SDC, while the clock and the reported slacks stay at 2.5 ns (see
[tools/README.rst](tools/README.rst)). Without that margin the same RTL ended 25 to 40 ps short
in `u_xform`, `u_fbank` and `u_update`, and the result moved by some 40 ps from one small change
of the text to the next. The margin and the limit cost about 2.5 % of cell area. The worst path
into each unit is written to `build/synth/paths.rpt`.

### Synthesis by unit

| unit | area (um²) | share | flip-flops | multipliers | worst setup slack (ps) | worst path |
|---|---|---|---|---|---|---|
| `u_xform` | 47,557 | 29.4 % | 82,547 | 70 | 185.8 | twiddle multiplier of a path (to `u_twiddle.common_q`) |
| `u_fbank` | 37,315 | 23.1 % | 20,885 | 168 | 178.7 | lane product (to `prod1_q`) |
| `u_rxeq` | 33,525 | 20.7 % | 31,168 | 157 | 199.2 | FFE partial sum (to `u_ffe.sum1_q`) |
| `u_update` | 22,175 | 13.7 % | 21,447 | 96 | 176.7 | lane product (to `prod1_q`) |
| `u_snap` | 8,054 | 5.0 % | 8,929 | 0 | 480.1 | verify CRC (to `u_verify.crc_q`) |
| `u_thp` | 4,541 | 2.8 % | 2,718 | 96 | 235.1 | precoder group sum (to `group_sum_q`) |
| `u_ecsum` | 4,430 | 2.7 % | 6,332 | 0 | 393.3 | estimate scaling (to `est_scaled_q`) |
| `u_regs` | 1,451 | 0.9 % | 1,982 | 0 | 624.7 | read data select (to `resp_rdata_q`) |
| `u_deskew` | 1,181 | 0.7 % | 2,157 | 0 | 1,413.2 | FIFO read (to `rd_data_q`) |
| `u_conv` | 876 | 0.5 % | 687 | 4 | 276.0 | AGC gain product (to `product_q`) |
| `u_seq` | 348 | 0.2 % | 292 | 0 | 280.1 | control word (to `ctl_q`) |
| `u_timing` | 347 | 0.2 % | 351 | 0 | 373.6 | frequency reference (to `freq_ref_q`) |

The multiplier count comes from the word-level design that `syn/multipliers.tcl` writes. A
product counts when both operands are run-time signals of 8 bits or more, so the timing
detector's products with a 6-bit decision do not. The count agrees with the `*` operators of
the RTL, unit by unit.

### Layout

The whole design has about 876,000 cells, far past the 40,000 cells that one layout run may
take, so `make pnr` synthesizes each unit on its own and lays it out from the same
`syn/config.mk` and `syn/abt_top.sdc`. The SDC gives every unit port 30 % of the period as
input or output delay in place of the neighbouring units. A unit without `pclk_i` gets a
virtual APB clock. Slacks are the worst of the slow (WC) and fast (BC) corners after routing.
A unit fails on any router DRC or antenna fault, negative setup or hold slack, or a figure that
is missing from the flow's reports, and `syn/pnr_check.py` writes its row to
`build/pnr/<unit>/check.txt`.

The `u_rxeq` row was laid out with `make pnr-rxeq THREADS=2` from the RTL of commit f56c4cc,
with the equalizer start. Every other row was laid out with `make pnr-<unit> THREADS=3` from the
RTL of commit 58be066. Since then the RTL of `u_conv`, `u_regs`, `u_seq`, `u_snap`, `u_timing`,
`u_update` and `u_xform` and the shared package have changed, and those units have not been
laid out again. The equalizer start in `u_rxeq` has been cut for area since f56c4cc and has not
been laid out again either.

| unit | cells after layout | worst setup slack (ps) | worst hold slack (ps) | router DRC | result | worst setup path |
|---|---|---|---|---|---|---|
| `u_xform` | 482,499 | 460.7 | 2.3 | 0 | passes | rotation sum of FFT path 0 (`u_rot2.pre_diff_q` to `u_rot2.data_o`) |
| `u_fbank` (58 macros) | 264,508 | 241.2 | 0.4 | 0 | passes | port `tx_spec_i` to port `sweep_o`, with no register between |
| `u_update` (2 macros) | 240,351 | 193.5 | 8.6 | 0 | passes | port `sweep_i` to the capture stream word (`u_snap.cap_q`) |
| `u_rxeq` | 340,602 | 228.6 | 8.1 | 0 | passes | FFE tap update of pair 1 (`u_ffe.step_q` to `tap_q`) |
| `u_snap` (6 macros) | 67,370 | 853.3 | 5.3 | 0 | passes | capture drain to the verify CRC (`u_capture.drain_q` to `u_verify.crc_q`) |
| `u_ecsum` (3 macros) | 46,603 | 571.8 | 9.2 | 0 | passes | port `dc_fine_i` to the residual (`r_q`) |
| `u_thp` | 42,364 | 514.2 | 9.2 | 0 | passes | precoder group sum (`v_hist_q` to `group_sum_q`) |
| `u_regs` | 23,419 | 1,009.4 | 8.4 | 0 | passes | port `status_i` to the read data (`resp_rdata_q`) |
| `u_deskew` | 12,055 | 1,105.2 | 9.6 | 0 | passes | FIFO write flag to port `soft_o` (`written_q`) |
| `u_conv` | 9,639 | 325.9 | 9.2 | 0 | passes | fine DC offset (`dc_acc_q` to `dc_fine_q`) |
| `u_seq` | 4,541 | 559.7 | 9.8 | 0 | passes | port `mse_i` to the control word (`ctl_q`) |
| `u_timing` | 3,105 | 430.4 | 9.7 | 0 | passes | port `timebase_i` to the integrator clip flag (`clipped_q`) |

Every net is routed in these units, with no router DRC or antenna fault. Hold is repaired a
second time after the clock tree (`syn/post_cts.tcl`), because the first repair stops at its
buffer limit in every unit but `u_rxeq` and `u_timing`. Timing repair buffers take 14 to 43 %
of the standard-cell area after layout.

Hold is repaired with 10 ps in hand, with 15 ps in `u_fbank` and with 20 ps in `u_snap`. The
filter bank's register-file clock pins sit about 250 ps ahead of its registers in the clock
tree, so its read paths need long hold chains. With 10 ps routing took 14 ps back on one read path
(-4.2 ps at the slow corner), and with 20 ps the added buffers crowded global routing between
the register files past its limit. Its hold slack of 0.4 ps at 15 ps is thin. The snapshot
store lost 11 ps on a register to the `res_o` port at the fast corner. `u_ecsum` is laid out on
a die for 30 % utilization with an 8 um macro halo, because at 40 % the router left shorts and
spacing faults on M4 along the pins of a register file at the edge of the die.

`make eq` proves each routed netlist equal to the RTL of its unit with the equivalence
checker, guided by the stages of the unit's own synthesis (the job is described in
[tools/README.rst](tools/README.rst)). Registers are matched freely, not one to one, and the
macros are compared at their pins. The proof passed for every unit but `u_ecsum`, whose run
ended with no answer because no relation between the registers was found. The proof of
`u_regs` does not check its clock crossings.
