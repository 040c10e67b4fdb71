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
- Adaptation frozen per pair on ADC clipping or on a jump of its 64-symbol MSE over its
  long-term level, with a thaw of its own once the event has passed
- Receive polarity per pair for a cable that swaps the wires of a pair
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
| `regress` | the link tests of `dv/regress.list` on seeds 1 to 6, three at a time (`REGRESS_JOBS`), logs in `build/regress/`; outside CI |
| `elab` | elaboration checks for latches, loops, undriven and multiply driven nets |
| `synth` | synthesis at 400 MHz, slow corner, each unit kept apart, with the area, multiplier, SRAM and slack report in `build/synth/area.rpt` and the worst path of each unit in `build/synth/paths.rpt`, the worst releases of an asynchronous reset in `build/synth/recovery.rpt` |
| `gls` | the netlist of `make synth` in the top-level bench, started from unknown values with the kit's cell models and the macro models, running the tests of `dv/gls.list` named in `GLS_TESTS` (`gls_x_init_s1` by default), logs in `build/gls/` |
| `pnr` | layout of each unit on its own through OpenROAD-flow-scripts, in `build/pnr/<unit>/` (`PNR_UNITS` picks the units) |
| `eq` | each routed netlist of `make pnr` proved equal to the RTL of its unit, in `build/pnr/<unit>/eq/` |
| `coverage` | every bench of the test list under Verilator, line, branch and cover-point counts per unit in `build/coverage/`; fails below 90 %, on a missed cover point or when a bench cannot run; tests in the known issues are skipped unless `COVERAGE_ALL=1`; the report ends with the time of each build and test |
| `formal` | SymbiYosys proofs of the precoder swap, bypass, algebra and pipeline model and of the snapshot capture, capture CRC, verify, load and ownership rules, in `formal/`; fails on any proof that does not pass (see `doc/formal.rst`) |
| `mutants` | the committed table of 60 deliberate one-line faults (`dv/mutants/mutants.csv`), each applied to a copy of the design and run against its test; fails on a row that survives without a resolution in `dv/mutants/survivors.csv` or a row of its own in `doc/known_issues.rst` (see `doc/mutants.rst`) |

`.ci/run` starts `make coverage` first and runs it in the background, because its Verilator
builds need nothing from the other targets. Beside it, `lint`, `elab`, `test`, `formal` and
`mutants` run one after the other. The script also installs SciPy and pytest when they are
missing, fails when a tool that the targets need is missing, and prints the time of each target
and the load of the machine at the end. `synth`, `gls`, `pnr` and `eq` run outside CI, and their
state is given in the known issues.

### Run folders

Every simulation runs in a folder of its own: `build/test/<test>/` for `make test`,
`build/regress/<test>/`, `build/coverage/work/<test>/` and the copy `build/mutants/<id>/`. The
folder links to the tree and has an empty `build/` of its own. Benches write their vectors, model
dumps and reports to fixed paths under `build/` at run time (`+out=build/test/...`,
`+vecdir=build/rxeq/...`, the transform and canceller vectors), and these paths are taken inside
the run's folder, so two runs never share a generated file, whichever target started them. `dv/`
is linked file by file, because the transform bench reaches `build/` from `dv/unit/xform`
through `../../..`. The mutant copies hold real copies of `rtl`, `dv` and `sw`. Python tests run
in the tree and write only to pytest's own temporary folders.

### Wall-clock limits

A test ends on its own cycle watchdog, so its wall-clock limit only catches a hung simulator.
The timeout column of the test list is sized for a run in the simulator on a quiet machine, and
the runners stretch it so that a fully loaded machine does not reach it. Runs in the simulator
(`test`, `regress` and `mutants`) get four times the column (`TIMEOUT_SCALE`) and runs under
Verilator with coverage counters twelve times (`COVERAGE_TIMEOUT_SCALE`). In a CI run of 1efb65f,
at a load of 14 to 72 on 8 cores, `top_parts_change_5g_s3` took 865 s in the simulator and
1,385 s under Verilator against its column of 600 s, and in `make regress` the 100 m master
link at 5G took 420 s where it takes about 115 s on a lighter load.

### Order and coverage builds

Both runners start the longest tests first, by the seconds of the last run in their folder or
else by `dv/test_times.tsv`, which is a copy of `build/test/times.tsv` from a full `make test`
and gives a clean tree the same order. `make regress` keeps the order of its list instead. The coverage run reads `build/test/times.tsv` again each
time a build ends, since in CI `make test` is still running beside it.

The coverage run builds the top-level bench once, from `dv/tb/tb_abt_top_all.f`, whose package
hands each test name to the package that holds it, and runs the tests of all five top-level
file lists from that build. Each unit bench and the census of `abt_top` take one build each.
JOBS slots are shared by the tests and the compile jobs of every build.

### CI time

The whole `.ci/run` passed on a clean clone of commit 85644b9, whose RTL, benches and flow
settings are those of this tree (after it come only documents), with an empty HOME in 6,647 s
on 8 cores, which misses the aim of half an hour. Nothing else ran on the machine, and its
one-minute load read up to about 55 while `make test` ran beside the coverage builds.

| target | seconds |
|---|---|
| `lint` | 18 |
| `elab` | 4 |
| `test` | 3,691 |
| `formal` | 290 |
| `mutants` | 233 |
| `coverage` | 6,646 |
| whole run | 6,647 |

In that run `make test` passed 291 tests and failed the two of the known issues
(`top_parts_10m_5g_s1` and `model_rxeq_lock`), `make formal` passed all 10 checks (nine proofs and one cover), `make
mutants` killed 50 of the 60 rows of its table, found four resolved in
`dv/mutants/survivors.csv` and six listed as known issues (see `doc/mutants.rst`), and `make
coverage` measured 97.17 % of lines (1,202 of 1,237) and 95.67 % of branches (1,502 of 1,570)
with every cover point hit and no problem.

The coverage run is bound by the top-level bench, whose single build took 1,610 s and whose 136
tests took 38,266 s of Verilator time over the 8 slots (the longest 1,340 s) in the run of
85644b9. The test list holds 137 top-level tests, and `top_parts_10m_5g_s1` is left out as a
known issue. A run of ad71271 on a quieter machine built the bench in 902 s and ran its tests in
17,575 s. The runner stops a build after an hour, which only a hung compiler reaches. The unit benches
build in a few minutes and run their tests in seconds. The end of the coverage report gives the
seconds of every bench.

The top-level bench `dv/tb/tb_abt_top.sv` is built once per test package in the simulator, each
file list carrying one package: `dv/tb/tb_abt_top.f` the link, reset and register tests,
`tb_abt_top_corner.f` the fast-retrain and snapshot corner cases, `tb_abt_top_partition.f`
the partition tests, `tb_abt_top_review.f` the register writes during training and
`tb_abt_top_spec.f` the ordering and command rules of the interface specification. A test is
added as a task of its package, a case of that package's `run` task, its name in the `run` task
of `dv/tests/abt_top_all_tests.sv` and a line of `dv/tests.list` that names the package's file
list. `run` forks each test, so that Verilator compiles every test as a coroutine of its own and
the build stays small.

Every bench draws its random values from `abt_rand_pkg` streams seeded by `+test_seed`, which
both runners take from the seed column of the test list, so the simulator and Verilator run the
same stimulus. Each process that draws has a stream of its own, and a statement draws at most
once where a simulator may evaluate operands or arguments in any order.

### Regression over seeds

`make regress` runs `dv/regress.list`, which has the format of `dv/tests.list` and goes to the
same runner through `--list`. It holds the 100 m master links at 5G and 2.5G, the 10 m master
link at 5G, the 5G slaves at +100, -100 and 0 ppm, the 2.5G slave at +100 ppm, the three trained
retrain tests, the two trained cable swaps and the trained MSE jump, each on seeds 1 to 6 and
ordered seed by seed. The three long runs of undisturbed DATA with the freeze monitor (100 m at
5G and 2.5G, 10 m at 5G), whose seed 1 is in the test list, run there on seeds 2 and 3. The four 5G slave tests of the test list are three configurations, because
the 0 ppm slave runs there on seeds 1 and 3. The table gives the 84 runs of `make regress` of
6d8bf12, whose RTL and top-level benches are this tree's (after it come the second draw of
planted faults with its unit bench checks, the clock gates of synthesis and documents), three
at a time beside a full `make test` and layouts. 83 passed.

| test | passes | failing seeds |
|---|---|---|
| `top_link_master_5g` | 6 of 6 | none |
| `top_link_master_2g5` | 6 of 6 | none |
| `top_link_master_short` | 6 of 6 | none |
| `top_link_slave_p100` | 6 of 6 | none |
| `top_link_slave_m100` | 6 of 6 | none |
| `top_link_slave_0ppm` | 6 of 6 | none |
| `top_link_slave_2g5_p100` | 6 of 6 | none |
| `top_retrain_trained_100m_5g` | 6 of 6 | none |
| `top_retrain_trained_10m_5g` | 5 of 6 | 4 |
| `top_retrain_trained_100m_2g5` | 6 of 6 | none |
| `top_cable_swap_trained_10m_5g` | 6 of 6 | none |
| `top_cable_swap_trained_100m_2g5` | 6 of 6 | none |
| `top_mse_jump_trained_10m_5g` | 6 of 6 | none |
| `top_link_master_5g_long` | 2 of 2 (seeds 2, 3) | none |
| `top_link_master_10m_5g_long` | 2 of 2 (seeds 2, 3) | none |
| `top_link_master_2g5_long` | 2 of 2 (seeds 2, 3) | none |

Seed 4 of the 10 m retrain comes back with pair 0's PAIR_MSE 1.08 dB above its value before the
request (slicer MSE 0.90 dB), against 1 dB allowed, with no symbol error. The same draw without
the request reads 0.97 dB in the same window, so the excess is the scatter of the link's error
power between the windows that the test compares, not the restore (known issues,
top_retrain_trained_10m_5g_s4).

The long runs of undisturbed DATA check every block end as a capture boundary and every pair's
block MSE against its jump level. On seeds 2 and 3 no pair froze and every block end was
healthy. The margin is that of pair 1's highest block MSE under its jump level.

| test | seed | DATA cycles | healthy block ends | pair 1 margin |
|---|---|---|---|---|
| `top_link_master_5g_long` | 2 | 201,260 | 3,144 of 3,144 | 1.87 dB |
| `top_link_master_5g_long` | 3 | 201,226 | 3,144 of 3,144 | 1.81 dB |
| `top_link_master_10m_5g_long` | 2 | 121,249 | 1,894 of 1,894 | 13.27 dB |
| `top_link_master_10m_5g_long` | 3 | 121,245 | 1,894 of 1,894 | 13.20 dB |
| `top_link_master_2g5_long` | 2 | 242,232 | 1,892 of 1,892 | 8.87 dB |
| `top_link_master_2g5_long` | 3 | 242,226 | 1,892 of 1,892 | 8.39 dB |

The tool that runs each step, and its version, is listed in [tools/README.rst](tools/README.rst).
Failing tests that are accepted for now are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Measured results

| figure | requirement | measured | measured by |
|---|---|---|---|
| cell area, macros included | none | 151,271 um² | `make synth` |
| flip-flops | none | 175,186 | `make synth` |
| multipliers of 8 bits or wider | 600 | 591 | `make synth` |
| multipliers in filter bank and update | 280 | 264 | `make synth` |
| SRAM macros | 320 kbit | 318.5 kbit | `make synth` |
| worst setup slack, 400 MHz, slow corner | no negative slack | 45.6 ps (filter bank exponent alignment) | `make synth` |
| combined echo and NEXT cancellation, 100 m, 5G, end of NEXT | at least 50 dB | 52.7, 53.2, 53.3 and 53.0 dB | `make test` (`top_link_master_5g_s1`) |
| combined echo and NEXT cancellation, 100 m, 2.5G, end of NEXT | at least 50 dB | 56.2, 55.9, 55.6 and 55.4 dB | `make test` (`top_link_master_2g5_s1`) |
| combined echo and NEXT cancellation in DATA, 100 m, 5G | at least 50 dB | 53.7, 54.4, 54.0 and 53.7 dB, the lower of two windows, with no symbol error in 27,277 symbols | `make test` (`top_link_master_5g_s1`) |
| combined echo and NEXT cancellation over 200,000 DATA symbols, 100 m, 5G | at least 50 dB | lowest of 16 windows 53.5, 53.6, 54.0 and 53.3 dB, with no symbol error in 202,309 symbols, and 3,143 of 3,143 block ends healthy capture boundaries | `make test` (`top_link_master_5g_long_s1`) |
| combined echo and NEXT cancellation in DATA, 100 m, 2.5G | at least 50 dB | 56.6, 56.0, 56.7 and 56.0 dB, the lower of two windows, with no symbol error in 24,682 symbols | `make test` (`top_link_master_2g5_s1`) |
| combined echo and NEXT cancellation in DATA, 10 m, 5G | none | 51.4 to 52.8 dB per pair, the lower of two windows, no symbol error in 15,351 symbols | `make test` (`top_model_short_5g_s1`) |
| slicer SNR against the double-precision model, 100 m, 5G | within 0.5 dB | 0.09 to 0.18 dB below it, and 0.07 to 0.16 dB below the formats model (table below) | `make test` (`top_link_master_5g_s1`) |
| slicer SNR against the double-precision model, 100 m, 2.5G | within 0.5 dB | 0.04 to 0.07 dB below it, and from 0.02 dB below to 0.03 dB above the formats model (table below) | `make test` (`top_link_master_2g5_s1`) |
| slicer SNR against the model, 10 m, 5G | none, the requirement names the 100 m channel (the test holds the formats model within 0.5 dB) | from 0.05 dB above to 0.22 dB below the formats model, and 0.32 to 0.65 dB below the double-precision model (table below). In the other 10 m link tests up to 0.33 dB from the formats model and up to 0.88 dB below the double-precision model (known issue model_high_snr) | `make test` (`top_model_short_5g_s1` and the other 10 m link tests) |
| combined echo and NEXT cancellation of a slave in DATA, 100 m, 5G | at least 50 dB | over seeds 1 to 6, 53.1 to 54.4 dB at +100 ppm, 53.0 to 54.3 dB at -100 ppm and 53.1 to 54.4 dB at 0 ppm, the lower of two windows, each with no symbol error in 27,190 to 27,380 symbols, and slicer SNR 0.02 to 0.23 dB below the double-precision model on every pair | `make regress` (`top_link_slave_p100`, `_m100` and `_0ppm`, seeds 1 to 6) |
| combined echo and NEXT cancellation of a slave in DATA, 100 m, 2.5G, +100 ppm | at least 50 dB | over seeds 1 to 6, 55.4 to 57.2 dB, the lower of two windows, each with no symbol error in 24,665 to 24,909 symbols, and slicer SNR from 0.16 dB below to 0.13 dB above the double-precision model on every pair | `make regress` (`top_link_slave_2g5_p100`, seeds 1 to 6) |
| fast retrain to DATA at 5G | 1,536 cycles | 1,257 cycles on the 100 m link and 1,259 on the 10 m link, both trained with the register defaults, 1,218 (full restore) and 448 (request after a capture boundary) in the control tests, 1,159 to 1,283 cycles to `pcs_rx_valid_o` over 36 requests at eight block phases and in the last cycle of a block with ECHO_PARTS 1, 3, 5 and 8, all counted from the request at the pin | `make test` (`top_retrain_trained_100m_5g_s1`, `top_retrain_trained_10m_5g_s1`, `top_retrain_capture_before_s1`, `_after_s3`, `top_retrain_sweep_5g_s2`) |
| fast retrain at 2.5G, request to `pcs_rx_valid_o` | 1,600 cycles (4 us) | 1,422 cycles on the 100 m link trained with the register defaults (DATA after 1,420), 1,284 to 1,539 cycles over 36 requests at eight block phases and in the last cycle of a block with ECHO_PARTS 1, 3, 5 and 8 on the 10 m link (at most 1,539 by the sequencer note's budget), counted from the request at the pin | `make test` (`top_retrain_trained_100m_2g5_s1`, `top_retrain_sweep_2g5_s1`) |
| MSE after fast retrain, within 4,096 symbols | within 1 dB | met in 17 of the 18 draws of `make regress`, missed on seed 4 of the 10 m link at 5G, which comes back 1.08 dB above on pair 0 (known issues, top_retrain_trained_10m_5g_s4). On seed 1 PAIR_MSE of pairs 0 to 3 comes back 0.00, -0.01, 0.13 and -0.27 dB from its value before the request on the 100 m link at 5G, -0.25, -0.05, -0.10 and 0.05 dB on the 10 m link at 5G, and -0.38, -0.15, -0.21 and -0.08 dB on the 100 m link at 2.5G; no symbol error before the request or after the restore | `make regress` (`top_retrain_trained_100m_5g`, `_10m_5g` and `_100m_2g5`, seeds 1 to 6), `make test` (seed 1) |
| snapshot round trip, agreement of the lowest partition | none | 55.2 to 56.3 dB with the row shifts, the stored taps 56.4 to 58.0 dB and the restore transform 57.1 to 62.5 dB | `make test` of d1b34a5 (`canceller_snap_5g_s1`, `_2g5_s2`, `_full_5g_s3`, `_one_5g_s4`) |
| snapshot capture at 5G, 56 partitions, loops frozen | none (28 blocks planned) | 1,792 cycles (28.0 blocks) | `make test` (`canceller_snap_lead_full_5g_s5`) |
| snapshot capture at 5G, 56 partitions, boundary to done | none | 1,986 cycles (31.0 blocks), 1,988 in the link | `make test` of d1b34a5 (`canceller_snap_lead_full_5g_s5`, `top_snap_window_busy_s1`) |
| line and branch coverage of the RTL | at least 90 % | 97.17 % of lines (1,202 of 1,237), 95.67 % of branches (1,502 of 1,570), every cover point hit, the tests of the known issues skipped and none failing | `make coverage` |

Slicer SNR of the block, of the double-precision model and of the model in the equalizer's
formats, both started from the block's captured state and fed the same converter samples
(`make test`). The requirement's figure is the double-precision column on the 100 m links, which
the link tests there check. On the 10 m link the test checks the formats column.

| link | pair 0 | pair 1 | pair 2 | pair 3 |
|---|---|---|---|---|
| 100 m, 5G, block / double / formats (dB) | 37.99 / 38.17 / 38.15 | 35.16 / 35.25 / 35.23 | 38.17 / 38.27 / 38.27 | 38.00 / 38.18 / 38.16 |
| 100 m, 2.5G, block / double / formats (dB) | 43.63 / 43.67 / 43.61 | 42.50 / 42.57 / 42.52 | 43.73 / 43.77 / 43.73 | 43.78 / 43.83 / 43.75 |
| 10 m, 5G, block / double / formats (dB) | 52.24 / 52.61 / 52.19 | 47.71 / 48.03 / 47.81 | 51.00 / 51.65 / 51.22 | 51.66 / 52.12 / 51.75 |

The benches draw their noise and symbols from their own streams, and the figures above depend
on that draw. ECHO and NEXT trim the DC estimate of AGC on the cancelled signal (converter note,
Trim in ECHO and NEXT), because the estimate of AGC keeps an error of its own. Before the trim
(a55a4c4, with 32 AGC blocks) it reached 2.75 LSB on pair 1 of `top_link_master_5g_s1` and held
that pair under 50 dB at the end of NEXT. `LIMIT.AGC_BLOCKS` is 64 after reset, so that the
AGC's adaptation in TIMING runs both of its gears, and the gain is then held at its mean over
the second gear (converter note, Held gain), because the last gain of that gear is
still 10 to 12 % rms from the gain of a long average. The 100 m links at 5G,
the 200,000-symbol run and the slaves at +100 ppm and 0 ppm (seed 3) included, make no symbol
error.

The FFE and training DFE start in EQ from a least-squares solution computed from each pair's
identified channel (receive equalizer note, Least-squares start), with which the 100 m link at
5G leaves EQ and the 2.5G link reaches 42 to 44 dB slicer SNR. It costs 9
multipliers and, in a synthesis of ad0ab1f before it read the FFE's delay line, about
16,100 um² of cell area with 16,318 flip-flops, most of it the
identification's 288 taps and residual tree and the solver's vectors and lanes. A slave's pair A
takes the start too, with its main tap held at the loop's reference (receive equalizer note), and
the slave's timing loop settles at a programmed detector target (TIMING.TED_TARGET) where the
equalizer can train. A pair whose decisions stop following the partner in EQ is restarted, and
one that has converged with its decisions inverted is turned (receive equalizer note, Pairs that
do not follow the partner). A slave keeps the equalizer taps that LISTEN trained over its entry to
AGC, so its timing loop trims the phase in TIMING with pair A deciding the partner's symbols
(timing note, The phase trim of TIMING). LISTEN ends on the lock, which can come before every pair
has trained, so a pair whose MSE shows that it has not trained restarts on that entry instead, and
a pair that stays untrained for four detector windows of EQ restarts there (receive equalizer
note, Start-up and Pairs that do not follow the partner). Of the 24 slave draws of
`make regress` of 6d8bf12, at 5G at +100, -100 and 0 ppm and at 2.5G at +100 ppm on seeds 1 to
6, all 24 reach DATA without a symbol error. In `make regress` of 822601f, seven of them
restarted a pair on the entry to AGC, and two of those a pair again in EQ.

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

The figures of this table and of the synthesis rows above are from `make synth` of commit
264f6d4, whose RTL is this tree's. Synthesis there turns register enables into clock gates,
beside those that the RTL instantiates, except in the filter bank and at the equalizer
solver's span registers (see [tools/README.rst](tools/README.rst)). The filter bank's worst
path, 45.6 ps, moves by some 60 ps from one synthesis run to the next with no change of its
RTL (known issue synth), and its layout meets with 318.0 ps.

| unit | area (um²) | share | flip-flops | multipliers | worst setup slack (ps) | worst path |
|---|---|---|---|---|---|---|
| `u_xform` | 41,240 | 27.3 % | 79,533 | 70 | 92.3 | twiddle of a path (to `u_twiddle.b_term_q`) |
| `u_fbank` | 36,552 | 24.2 % | 19,667 | 168 | 45.6 | exponent alignment (to `max_exp_q`) |
| `u_rxeq` | 33,986 | 22.5 % | 31,226 | 157 | 143.1 | start solver's remainder (to `u_start.u_solve.rem_q`) |
| `u_update` | 19,825 | 13.1 % | 20,454 | 96 | 93.7 | restore coefficient of the snapshot path (to `u_snap.res_coef_q`) |
| `u_snap` | 7,476 | 4.9 % | 9,395 | 0 | 161.2 | record sum of the capture (to `u_capture.record_sum_q`) |
| `u_thp` | 4,307 | 2.8 % | 2,718 | 96 | 211.7 | precoder group sum (to `group_sum_q`) |
| `u_ecsum` | 3,457 | 2.3 % | 6,332 | 0 | 305.1 | estimate scaling (to `est_scaled_q`) |
| `u_regs` | 1,513 | 1.0 % | 1,992 | 0 | 481.0 | read data (to `resp_rdata_q`) |
| `u_conv` | 1,048 | 0.7 % | 810 | 4 | 213.0 | AGC gain accumulator (to `gain_acc_q`) |
| `u_deskew` | 900 | 0.6 % | 2,157 | 0 | 1,274.9 | FIFO read (to `rd_data_q`) |
| `u_seq` | 503 | 0.3 % | 406 | 0 | 321.5 | control word (to `ctl_q`) |
| `u_timing` | 447 | 0.3 % | 493 | 0 | 342.8 | frequency (to `freq_q`) |

The multiplier count comes from the word-level design that `syn/multipliers.tcl` writes. A
product counts when both operands are run-time signals of 8 bits or more, so the timing
detector's products with a 6-bit decision do not. The count agrees with the `*` operators of
the RTL, unit by unit.

### Layout

The whole design is far past the 40,000 cells that one layout run may take (its units have
4,183 to 401,962 cells after layout), so `make pnr` synthesizes each unit on its own and lays
it out from the same `syn/config.mk` and `syn/abt_top.sdc`. The SDC gives every unit port 30 %
of the period as input or output delay in place of the neighbouring units, and 125 ps as the
minimum delay. A unit without `pclk_i` gets a virtual APB clock. The APB ports are timed at
the highest APB clock of the interface specification, 250 MHz. The `rst_ni` port of a unit
carries the `clk_i` reset after the block's synchronizer, so its release is timed at every
register as recovery and removal, while the block's own `rst_ni` and `presetn_i` are not timed.
Paths between `clk_i` and `pclk_i`, which only `u_regs` has, are held to one period of the
receiving clock without clock latencies (register unit note, Clock domain crossings).
Slacks are the worst of the slow (WC) and fast (BC) corners after routing,
and hold slacks, like setup slacks, are taken after the SDC's 50 ps of clock uncertainty. A
unit fails on any router DRC or antenna fault, negative setup, hold, recovery or removal
slack, slew or capacitance violation, or a figure that is missing from the flow's reports, and
`syn/pnr_check.py` writes its row to `build/pnr/<unit>/check.txt`.

Each row names the commit whose RTL it was laid out from, with `make pnr-<unit>` and the
layout settings of this tree, at two threads. Every unit's RTL at the commit of its row is
that of this tree, and `make eq` proved each routed netlist equal to it. The layout time is the wall time of `make pnr-<unit>`, synthesis
included, and the proof time that of `make eq-<unit>`, on the shared machine, whose load
average was 6 to 28 on its 8 cores where we read it during these runs, with two layouts and
the runs of other trees beside them.

| unit | RTL | cells after layout | worst setup slack (ps) | worst hold slack (ps) | recovery slack (ps) | removal slack (ps) | router DRC | result | layout (min) | proof (s) | worst setup path |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `u_xform` | 65f797b | 401,962 | 438.4 | 8.9 | 713.0 | 90.2 | 0 | passes | 19 | 227 | twiddle of an output path (`u_twiddle.c_q` to `common_q`) |
| `u_fbank` (58 macros) | 65f797b | 266,926 | 318.0 | 7.3 | 487.9 | 122.2 | 0 | passes | 16 | 117 | MAC product (`coef_re_q` to `high1_q`) |
| `u_update` (2 macros) | 65f797b | 198,255 | 94.4 | 8.4 | 1,030.2 | 40.9 | 0 | passes | 9 | 286 | port `snap_job_i` to the lane register of the store interface (`u_snap.next_lane_q`) |
| `u_rxeq` | 264f6d4 | 311,658 | 220.2 | 9.2 | 638.9 | 103.6 | 0 | passes | 9 | 269 | FFE step to an FFE tap of pair 2 (`u_ffe.step_q` to `tap_q`) |
| `u_snap` (6 macros) | 65f797b | 51,036 | 767.9 | 16.0 | 840.3 | 49.2 | 0 | passes | 4 | 17 | capture point lane to the record sum (`u_capture.point_lane_q` to `record_sum_q`) |
| `u_ecsum` (3 macros) | 264f6d4 | 21,399 | 587.8 | 11.6 | 1,290.0 | 80.0 | 0 | passes | 2 | 5 | port `dc_fine_i` to the residual (`r_q`) |
| `u_thp` | 264f6d4 | 46,502 | 515.6 | 5.7 | 1,165.6 | 48.7 | 0 | passes | 2 | 12 | precoder group sum (`v_hist_q` to `group_sum_q`) |
| `u_regs` | f1ce4f4 | 20,703 | 860.0 | 7.7 | 1,482.4 | 11.8 | 0 | passes | 2 | 5 | port `status_i` to the read data (`resp_rdata_q`) |
| `u_deskew` | f1ce4f4 | 6,221 | 1,129.2 | 2.4 | 1,413.4 | 48.7 | 0 | passes | 1 | 2 | FIFO write flag to port `code_o` (`written_q`) |
| `u_conv` | f1ce4f4 | 11,958 | 341.4 | 9.5 | 1,529.4 | 30.9 | 0 | passes | 1 | 5 | port `r_i` to the gain product of pair 2 (`gen_pair[2].product_q`) |
| `u_seq` | 264f6d4 | 5,770 | 435.8 | 6.5 | 1,564.6 | 29.3 | 0 | passes | 2 | 3 | port `cfg_i` to the control word (`ctl_q`) |
| `u_timing` | f1ce4f4 | 4,183 | 457.7 | 7.3 | 1,554.0 | 53.6 | 0 | passes | 1 | 4 | port `timebase_i` to the frequency (`freq_q`) |

Every net is routed in these units, with no router DRC or antenna fault. Hold is repaired a
second time after the clock tree (`syn/post_cts.tcl`), because the first repair stops at its
buffer limit in every unit but `u_rxeq`, `u_ecsum`, `u_deskew`, `u_seq` and `u_timing`.

Hold is repaired with 10 ps in hand, with 15 ps in `u_xform` and `u_rxeq` and with 20 ps in
`u_fbank` and `u_snap`, because detailed routing takes a few ps back after the last repair and
the flow repairs nothing after it. Routing took back up to about 13 ps in our runs.

The hold repair after global routing can leave hold buffers in `u_fbank` past the slew limit, on
address nets that a column of register files shares, so that unit repairs slew once more before
detailed routing (`syn/post_grt.tcl`).

`u_ecsum` is laid out on a die for 24 % utilization with an 8 um macro halo, and its register
files are placed by hand (`syn/ecsum_macros.tcl`), stacked on the left edge with their pins
towards the core. The router leaves shorts and spacing faults on M4 along the pins of a
register file at the edge of the die at 40 %, and along a channel where the macro placer sets two
register files with their pin edges facing each other. The stack needs a core over 118 um
high, which 24 % gives.

`make eq` proves each routed netlist equal to the RTL of its unit in the tree it runs in, with
the equivalence checker, guided by the stages of the unit's own synthesis (the job is described
in [tools/README.rst](tools/README.rst)). Registers are matched freely, not one to one, and the
macros are compared at their pins. The RTL may be newer than the RTL the unit was laid out
from, so a change that should leave a unit's logic as it is can be checked against the
existing layout. The target writes both commits, and the RTL files that differ between them,
to `build/pnr/<unit>/eq/compared.txt`.

Every routed netlist in the table was proved equal to the RTL of this tree, with unknowns of
the reference taken as free. The clock gates that synthesis puts in are read there as the
library cells they are. For the ten units with such gates the proof times are those of a
second `make eq` on the same routed netlists, with the stages of a new synthesis of the unit,
whose netlist was the same byte for byte. The proof of `u_regs` does not check its clock
crossings. `u_update` keeps 94 ps of setup slack, on the path from its `snap_job_i` port,
which the SDC gives 30 % of the period outside the unit, into its store interface. `u_deskew`
keeps only 2.4 ps of hold slack.
