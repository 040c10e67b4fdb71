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
make lint test elab formal mutants
```

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on `rtl/abt.f`, waivers in `lint/` |
| `test` | every test in `dv/tests.list`, logs in `build/test/` |
| `elab` | elaboration checks for latches, loops, undriven and multiply driven nets |
| `synth` | synthesis at 400 MHz, slow corner, each unit kept apart, with the area, multiplier, SRAM and slack report in `build/synth/area.rpt` and the worst path of each unit in `build/synth/paths.rpt` |
| `pnr` | layout of each unit on its own through OpenROAD-flow-scripts, in `build/pnr/<unit>/` (`PNR_UNITS` picks the units) |
| `eq` | each routed netlist of `make pnr` proved equal to the RTL of its unit, in `build/pnr/<unit>/eq/` |
| `coverage` | every bench of the test list under Verilator, line, branch and cover-point counts per unit in `build/coverage/`; fails below 90 %, on a missed cover point or when a bench cannot run; tests in the known issues are skipped unless `COVERAGE_ALL=1` |
| `formal` | SymbiYosys proofs of the precoder swap, bypass, algebra and pipeline model and of the snapshot capture, capture CRC, verify, load and ownership rules, in `formal/`; fails on any proof that does not pass (see `doc/formal.rst`) |
| `mutants` | the committed table of deliberate one-line faults (`dv/mutants/mutants.csv`), each applied to a copy of the design and run against its test |

CI runs `make lint test elab formal mutants` (see `.ci/run`, which also installs SciPy and
pytest when they are missing, and fails when a tool that the targets need is missing).
`coverage`, `synth`, `pnr` and `eq` run outside CI for now, and their state is given in the known
issues. `make coverage JOBS=4` passes on this tree and took 26 minutes beside a layout run, with
22 slot-minutes of Verilator builds and tests, so it has not yet been added to CI.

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
| cell area, macros included | none | 165,805 um² | `make synth` |
| flip-flops | none | 182,266 | `make synth` |
| multipliers of 8 bits or wider | 600 | 591 | `make synth` |
| multipliers in filter bank and update | 280 | 264 | `make synth` |
| SRAM macros | 320 kbit | 318.5 kbit | `make synth` |
| worst setup slack, 400 MHz, slow corner | no negative slack | 53.2 ps, met | `make synth` |
| combined echo and NEXT cancellation, 100 m, 5G, end of NEXT | at least 50 dB | 50.8, 48.3, 53.3 and 53.1 dB, missed on pair 1 | `make test` (`top_link_master_5g_s1`) |
| combined echo and NEXT cancellation, 100 m, 2.5G, end of NEXT | at least 50 dB | 55.0, 53.9, 56.2 and 55.4 dB | `make test` (`top_link_master_2g5_s1`) |
| combined echo and NEXT cancellation in DATA, 100 m, 5G | at least 50 dB | 52.6, 50.1, 53.8 and 53.7 dB, the lower of two windows, with 37 symbol errors on pair 1 | `make test` (`top_link_master_5g_s1`) |
| combined echo and NEXT cancellation in DATA, 100 m, 2.5G | at least 50 dB | 55.7, 53.1, 56.8 and 56.0 dB, the lower of two windows, with one symbol error on pair 0 | `make test` (`top_link_master_2g5_s1`) |
| combined echo and NEXT cancellation in DATA, 10 m, 5G | none | 51.9 to 52.9 dB per pair, no symbol error | `make test` (`top_deskew_50ns_s1`) |
| slicer SNR against the double-precision model, 100 m, 5G | within 0.5 dB | 0.07 to 0.14 dB apart (table below) | `make test` (`top_link_master_5g_s1`) |
| slicer SNR against the double-precision model, 100 m, 2.5G | within 0.5 dB | 0.02 to 0.11 dB apart (table below) | `make test` (`top_link_master_2g5_s1`) |
| slicer SNR against the double-precision model, 10 m, 5G | within 0.5 dB | 0.31 to 0.48 dB apart (table below), and up to 0.93 dB in other 10 m runs (known issue model_high_snr) | `make test` (`top_model_short_5g_s1`) |
| fast retrain to DATA at 5G | 1,536 cycles | 1,223 cycles on the 100 m and 10 m links trained with the register defaults, 1,217 (full restore) and 447 (request after a capture boundary) in the control tests | `make test` (`top_retrain_trained_100m_5g_s1`, `top_retrain_trained_10m_5g_s1`, `top_retrain_capture_before_s1`, `_after_s3`) |
| fast retrain to DATA at 2.5G, 100 m link | none | 2,262 cycles | `make test` (`top_retrain_trained_100m_2g5_s1`) |
| MSE after fast retrain, within 4,096 symbols | within 1 dB | missed: PAIR_MSE of pairs 0 to 3 comes back 2.44, 0.77, 1.83 and 1.28 dB worse on the 100 m link at 5G, -0.18, 1.09, 0.41 and 0.84 dB on the 10 m link at 5G, and 0.76, 2.40, 0.95 and 0.93 dB on the 100 m link at 2.5G (known issue restore_mse) | `make test` (`top_retrain_trained_100m_5g_s1`, `top_retrain_trained_10m_5g_s1`, `top_retrain_trained_100m_2g5_s1`) |
| snapshot capture at 5G, 56 partitions, loops frozen | none (28 blocks planned) | 1,792 cycles (28.0 blocks) | `make test` (`canceller_snap_lead_full_5g_s5`) |
| snapshot capture at 5G, 56 partitions, boundary to done | none | 1,985 cycles (31.0 blocks), 1,987 in the link | `make test` (`canceller_snap_lead_full_5g_s5`, `top_snap_window_busy_s1`) |
| line and branch coverage of the RTL | at least 90 % | 96.29 % of lines (1,091 of 1,133), 95.96 % of branches (1,330 of 1,386), every cover point hit, 128 tests under Verilator with none failing | `make coverage` |

Slicer SNR of the block and of the model, started from the block's captured state and fed the
same converter samples (`make test`):

| link | pair 0 | pair 1 | pair 2 | pair 3 |
|---|---|---|---|---|
| 100 m, 5G, block / model (dB) | 37.94 / 38.07 | 33.05 / 32.98 | 38.18 / 38.30 | 38.05 / 38.19 |
| 100 m, 2.5G, block / model (dB) | 42.33 / 42.38 | 41.82 / 41.84 | 43.54 / 43.63 | 43.34 / 43.45 |
| 10 m, 5G, block / model (dB) | 51.37 / 51.68 | 47.32 / 47.65 | 51.33 / 51.68 | 51.78 / 52.26 |

The benches draw their noise and symbols from their own streams, and the figures above depend
on that draw. On the simulator's earlier streams the 100 m link at 5G ended NEXT at 51.7 to
53.2 dB (known issue link_draw_margin).

The FFE and training DFE start in EQ from a least-squares solution computed from each pair's
identified channel (receive equalizer note, Least-squares start), which takes the 100 m link at
5G out of EQ and lifts the 2.5G link from about 33 to 42 to 44 dB slicer SNR. It costs 9
multipliers and about 20,000 um² of cell area, most of it the identification's 288 taps per pair
and the solver's vectors in flops. The slave and the remaining fast-retrain shortfalls are in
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
| `u_xform` | 47,663 | 28.7 % | 82,547 | 70 | 109.3 | twiddle multiplier of a path (to `u_twiddle.a_term_q`) |
| `u_fbank` | 37,571 | 22.7 % | 20,885 | 168 | 69.5 | block exponent maximum (to `max_exp_q`) |
| `u_rxeq` | 36,886 | 22.2 % | 33,939 | 157 | 104.0 | equalizer start solver residual (to `u_start.u_solve.rr_q`) |
| `u_update` | 22,333 | 13.5 % | 21,447 | 96 | 189.0 | capture stream word (to `u_snap.res_coef_q`) |
| `u_snap` | 8,076 | 4.9 % | 8,929 | 0 | 475.8 | capture CRC (to `u_capture.crc_q`) |
| `u_thp` | 4,564 | 2.8 % | 2,718 | 96 | 53.2 | precoder group sum (to `group_sum_q`) |
| `u_ecsum` | 4,432 | 2.7 % | 6,332 | 0 | 309.7 | estimate scaling (to `est_scaled_q`) |
| `u_regs` | 1,460 | 0.9 % | 1,982 | 0 | 737.1 | read data select (to `resp_rdata_q`) |
| `u_deskew` | 1,181 | 0.7 % | 2,157 | 0 | 1,399.9 | FIFO read (to `rd_data_q`) |
| `u_conv` | 884 | 0.5 % | 687 | 4 | 75.0 | AGC loop (to `gain_acc_q`) |
| `u_seq` | 352 | 0.2 % | 292 | 0 | 270.3 | control word (to `ctl_q`) |
| `u_timing` | 350 | 0.2 % | 351 | 0 | 311.6 | frequency reference (to `freq_ref_q`) |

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

Each row names the commit whose RTL it was laid out from, with `make pnr-<unit> THREADS=2`
unless noted. The rows of a55a4c4 were laid out on a branch whose RTL and SDC are those of that
commit. The `u_fbank` row was laid out with `THREADS=3` from 58be066, before two fields were
added to the control word (`ctl_t`), so its port list is no longer that of the RTL.

| unit | RTL | cells after layout | worst setup slack (ps) | worst hold slack (ps) | router DRC | result | worst setup path |
|---|---|---|---|---|---|---|---|
| `u_xform` | a55a4c4 | 482,832 | 495.3 | 5.1 | 0 | passes | twiddle product of FFT path 9 (`u_pair.tw_re_q` to `u_pair.prod_a_q`) |
| `u_fbank` (58 macros) | 58be066 | 264,508 | 241.2 | 0.4 | 0 | passes | port `tx_spec_i` to port `sweep_o`, with no register between |
| `u_update` (2 macros) | a55a4c4 | 249,943 | 93.9 | 6.5 | 0 | passes | port `sweep_i` to the capture measurement width (`u_snap.meas_done_width_q`) |
| `u_rxeq` | a55a4c4 | 340,602 | 228.6 | 8.1 | 0 | passes | FFE tap update of pair 1 (`u_ffe.step_q` to `tap_q`) |
| `u_snap` (6 macros) | a55a4c4 | 68,035 | 798.3 | 11.2 | 0 | passes | capture drain to the capture CRC (`u_capture.drain_q` to `u_capture.crc_q`) |
| `u_ecsum` (3 macros) | a55a4c4 | 46,275 | 591.6 | 9.9 | 0 | passes | port `dc_fine_i` to the residual (`r_q`) |
| `u_thp` | a55a4c4 | 40,549 | 542.5 | 8.0 | 0 | passes | precoder group sum (`v_hist_q` to `group_sum_q`) |
| `u_regs` | a55a4c4 | 23,311 | 930.0 | 7.6 | 0 | passes | port `status_i` to the read data (`resp_rdata_q`) |
| `u_deskew` | a55a4c4 | 12,155 | 1,107.0 | 8.8 | 0 | passes | FIFO write flag to port `soft_o` (`written_q`) |
| `u_conv` | a55a4c4 | 10,196 | 404.1 | 6.4 | 0 | passes | port `r_i` to the gain product of pair 2 (`gen_pair[2].product_q`) |
| `u_seq` | a55a4c4 | 4,601 | 579.4 | 10.2 | 0 | passes | port `mse_i` to the control word (`ctl_q`) |
| `u_timing` | a55a4c4 | 3,477 | 429.3 | 9.9 | 0 | passes | port `ctl_i` to the detector's proportional term (`ted_prop_q`) |

Every net is routed in these units, with no router DRC or antenna fault. Hold is repaired a
second time after the clock tree (`syn/post_cts.tcl`), because the first repair stops at its
buffer limit in every unit but `u_rxeq`, `u_thp` and `u_timing`. Timing repair cells take 12 to
42 % of the standard-cell area after layout in the rows of a55a4c4.

Hold is repaired with 10 ps in hand, with 15 ps in `u_fbank` and with 20 ps in `u_snap`. The
filter bank's register-file clock pins sit about 250 ps ahead of its registers in the clock
tree, so its read paths need long hold chains. With 10 ps routing took 14 ps back on one read path
(-4.2 ps at the slow corner), and with 20 ps the added buffers crowded global routing between
the register files past its limit. Its hold slack of 0.4 ps at 15 ps is thin. The snapshot
store lost 11 ps on a register to the `res_o` port at the fast corner. `u_ecsum` is laid out on
a die for 30 % utilization with an 8 um macro halo, because at 40 % the router left shorts and
spacing faults on M4 along the pins of a register file at the edge of the die. Its register files
are placed by hand (`syn/ecsum_macros.tcl`), stacked on the left edge with their pins towards
the core. On the RTL of a55a4c4 the macro placer had set two of them with their pin edges facing
one channel, and the router left 277 faults on M4 along one of those edges.

`make eq` proves each routed netlist equal to the RTL of its unit in the tree it runs in, with
the equivalence checker, guided by the stages of the unit's own synthesis (the job is described
in [tools/README.rst](tools/README.rst)). Registers are matched freely, not one to one, and the
macros are compared at their pins. The RTL may be newer than the RTL the unit was laid out
from, so a change that should leave a unit's logic as it is can be checked against the
existing layout. The target writes both commits, and the RTL files that differ between them,
to `build/pnr/<unit>/eq/compared.txt`.

The routed netlists of every unit laid out from a55a4c4 but `u_ecsum` were proved equal to the
RTL of a55a4c4. The proof of `u_regs` does not check its clock crossings. The proof of `u_ecsum`
ends with no answer, as it did on 58be066 (known issue pnr).
