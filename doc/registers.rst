Every register is a 32-bit word at a byte address on the APB port. All
registers live in the ``clk_i`` domain, so an access is carried across to
``clk_i``, executed there in one cycle (or passed to the snapshot store) and
answered back on ``pclk_i``. ``pready_o`` is low while the access crosses.
Address bits 1:0 are ignored and ``pprot_i`` is ignored, so every access is
allowed at every privilege level.

Access types
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behaviour
   * - RW
     - Read and write. Each byte lane whose ``pstrb_i`` bit is set is written,
       the other lanes keep their value. Bits outside the fields read as zero
       and ignore writes.
   * - RO
     - Read only. A write completes with ``pslverr_o`` and has no effect.
   * - W1C
     - A write of 1 clears the status bit, in the byte lanes whose strobe is
       set. A write of 0 has no effect. An event in the same ``clk_i`` cycle
       as the clearing write wins, so the bit stays set.
   * - WO pulse
     - A write of 1, in a lane whose strobe is set, gives a pulse of one
       ``clk_i`` cycle on the matching ``cmd_t`` signal, in the cycle after the
       write executes. Reads return zero.

An access completes with ``pslverr_o`` and has no effect in these cases:

* a read or write of an address that is not in the map below
* a write to an RO register, which includes the ID and the exported DFE taps
* a write to the THP shadow while ``STATUS.THP_ARMED`` is set
* a write to ``MODE`` that would leave ``ECHO_PARTS`` at 0 or above 8
* a write to the snapshot window with any ``pstrb_i`` bit low
* an access that the snapshot store answers with an error
* an access while the ``clk_i`` domain is in reset, or before its release has
  crossed into the APB domain, as the interface specification gives it
  (Resets)

Whenever ``pslverr_o`` is high, ``prdata_o`` is zero. A write with every
strobe low is a legal access and changes nothing in RW, W1C or command
registers.

Register summary
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 20 10 16 40

   * - Address
     - Name
     - Type
     - Reset
     - Contents
   * - 0x0000
     - ``ID``
     - RO
     - 0x4142_5445
     - block identifier ("ABTE")
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x0001_0000
     - register map version 1.0
   * - 0x0010
     - ``MODE``
     - RW
     - 0x0000_0800
     - rate, role, echo partitions
   * - 0x0014
     - ``CMD``
     - WO pulse
     - 0
     - sequencer and THP commands
   * - 0x0018
     - ``CAPTURE``
     - RW
     - 0x0001_1000
     - snapshot period and automatic capture
   * - 0x001C
     - ``POLARITY``
     - RW
     - 0
     - pairs whose wires the cable swaps
   * - 0x0020
     - ``LIMIT``
     - RW
     - 0x0040_1000
     - training state limit, AGC length
   * - 0x0024
     - ``MSE_THRESH``
     - RW
     - 0xB100_0A00
     - EQ exit threshold, MSE jump level
   * - 0x0028
     - ``MSE_MARGIN``
     - RW
     - 0x0280_0400
     - capture and restore MSE margins
   * - 0x002C
     - ``RESTORE``
     - RW
     - 0x0000_0080
     - post-restore MSE check window
   * - 0x0030
     - ``FREEZE``
     - RW
     - 0x0100_0008
     - freeze hold time and limit
   * - 0x0034
     - ``AGC``
     - RW
     - 0x0000_0340
     - AGC target
   * - 0x0038
     - ``TIMING``
     - RW
     - 0x0400_6000
     - master phase code, lock threshold
   * - 0x003C
     - ``DESKEW``
     - RW
     - 0
     - per-pair deskew delays
   * - 0x0040 to 0x0058
     - ``GEAR_ECHO`` to ``GEAR_AGC``
     - RW
     - see below
     - step-size schedules, one per loop
   * - 0x0080
     - ``STATUS``
     - RO
     - 
     - sequencer and link status
   * - 0x0084
     - ``EPOCH``
     - RO
     - 
     - block epoch, THP swap epoch
   * - 0x0088
     - ``FREQ``
     - RO
     - 
     - timing loop frequency term
   * - 0x008C
     - ``PHASE``
     - RO
     - 
     - phase code driven to the front end
   * - 0x0090
     - ``IRQ_STATUS``
     - W1C
     - 0
     - latched interrupt events
   * - 0x0094
     - ``IRQ_ENABLE``
     - RW
     - 0
     - interrupt enables
   * - 0x0098
     - ``IRQ_RAW``
     - RO
     - 
     - event inputs in the cycle of the read
   * - 0x00C0 to 0x00FC
     - ``PAIR[0..3]``
     - RO
     - 
     - per-pair MSE, long-term MSE, DC offset, AGC gain
   * - 0x0400 to 0x05DC
     - ``THP_SHADOW[p][k]``
     - RW
     - 0
     - partner THP coefficients, shadow copy
   * - 0x0600 to 0x07DC
     - ``DFE_TAP[p][k]``
     - RO
     - 
     - converged DFE taps for export
   * - 0x2000 to 0x3FFC
     - ``SNAP[w]``
     - RW
     - 
     - snapshot store window, 2,048 words

Addresses between these ranges are unmapped. Registers marked RO without a
reset value show live state from the ``clk_i`` domain, sampled in the cycle the
read executes.

Modes and commands
~~~~~~~~~~~~~~~~~~

``MODE`` (0x0010, RW). The sequencer samples these fields when training starts
and when it accepts a retrain request, never in between.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 0
     - ``RATE``
     - 0
     - 0 is 5G, 1 is 2.5G (``rate_e``)
   * - 1
     - ``ROLE``
     - 0
     - 0 is master, 1 is loop-timed slave (``role_e``)
   * - 2
     - ``LMS_ONLY``
     - 0
     - 1 trains the FFE and DFE in EQ by LMS alone, without the least-squares
       start, so EQ can end as soon as the MSE condition holds. The tests that
       shorten the gears to check control and ordering set it.
   * - 11:8
     - ``ECHO_PARTS``
     - 8
     - active echo partitions at 5G, 1 to 8. Other values are refused.

``CMD`` (0x0014, WO pulse).

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Bit
     - Field
     - Pulse
   * - 0
     - ``START``
     - ``cmd.start``, start training from IDLE
   * - 1
     - ``PROCEED``
     - ``cmd.proceed``, leave LISTEN or SILENT
   * - 2
     - ``STOP``
     - ``cmd.stop``, return to IDLE
   * - 3
     - ``RETRAIN``
     - ``cmd.retrain``, fast-retrain request
   * - 4
     - ``CAPTURE``
     - ``cmd.capture``, capture a snapshot at the next healthy boundary
   * - 5
     - ``THP_COMMIT``
     - ``cmd.thp_commit``, arm the THP shadow

Several bits written together pulse together. What each command does in each
state is given with the sequencer states above.

Echo partitions
~~~~~~~~~~~~~~~

``MODE.ECHO_PARTS`` is chosen from the echo that lies beyond the active span,
because the canceller cannot reach it and it stays in the cancelled signal. We
take the fewest partitions whose echo beyond the span lies more than 50 dB
under the pair's echo and NEXT together, on the worst pair, with white TX and
the whole response of the channel file. At 2.5G the filter bank keeps
``ceil(ECHO_PARTS / 2)`` partitions of 64 symbols. The table gives that figure
in dB for the two channels of the testbench, as computed from
``dv/tests/cases/channels`` (pair in brackets).

========================  ==========  ==========  ==========  ==========  ==========  ==========  ==========
Channel and rate          1           2           3           4           5           6           7
========================  ==========  ==========  ==========  ==========  ==========  ==========  ==========
100 m, 5G                 24.2 (2)    24.2 (2)    24.2 (2)    25.4 (0)    25.4 (0)    25.4 (0)    46.5 (3)
100 m, 2.5G               21.5 (2)    22.5 (0)    22.5 (0)    none left
10 m, 5G                  38.9 (3)    39.9 (3)    41.2 (3)    42.8 (3)    44.7 (3)    47.4 (3)    52.6 (3)
10 m, 2.5G                37.1 (3)    40.0 (3)    44.6 (3)    none left
========================  ==========  ==========  ==========  ==========  ==========  ==========  ==========

The columns count active partitions at the rate given (at 2.5G the fourth is
the whole span). The 100 m cable needs every partition at both rates. On the
10 m cable 7 partitions at 5G leave 52.6 dB, which the adaptation's own
gradient noise then lowers (known issues, echo_parts_10m and
top_parts_10m_5g_s1), and at 2.5G only the whole span leaves more than 50 dB.
The hybrid's slow undershoot, not the cable, sets the tail on the short cable.

Training and adaptation
~~~~~~~~~~~~~~~~~~~~~~~

Durations are in blocks (64 symbols). Every field below takes effect in the
``clk_i`` cycle after the write executes, and the sequencer uses the value it
finds when it next tests the condition.

.. list-table::
   :header-rows: 1
   :widths: 14 10 26 12 38

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``CAPTURE``
     - 15:0
     - ``PERIOD``
     - 4096
     - blocks between automatic captures in DATA. 0 turns the automatic
       capture off. Any other value must lie above the capture lead (5
       blocks at 5G, 2 at 2.5G), because a period at or below it holds the
       constraint launches for good, and well above the 28 blocks at 5G (14
       at 2.5G) for which a full capture freezes the loops, because a period
       near that length keeps them frozen most of the time.
   * - ``CAPTURE``
     - 16
     - ``AUTO``
     - 1
     - automatic periodic capture enabled
   * - ``LIMIT``
     - 15:0
     - ``BLOCKS``
     - 4096
     - block limit of AGC, ECHO, NEXT, TIMING, EQ and EXCHANGE. 0 turns the
       limit off.
   * - ``LIMIT``
     - 23:16
     - ``AGC_BLOCKS``
     - 64
     - length of the AGC state, and of the AGC's adaptation in LISTEN and TIMING
   * - ``MSE_THRESH``
     - 15:0
     - ``EQ``
     - 0x0A00
     - EQ is left once both MSE averages of every pair are below this
       (u0.16) and the equalizer's least-squares start has given its last
       load, which is not waited for with ``MODE.LMS_ONLY``
   * - ``MSE_THRESH``
     - 27:16
     - ``FLOOR``
     - 0x100
     - least jump level, the top 12 bits of a u0.16 MSE (0x100 is 0x1000)
   * - ``MSE_THRESH``
     - 31:28
     - ``RATIO``
     - 0xB
     - jump level over the long-term MSE, u2.2 (0xB is 2.75)
   * - ``MSE_MARGIN``
     - 15:0
     - ``CAPTURE``
     - 0x0400
     - a boundary is healthy when every MSE is at most this above its
       long-term value
   * - ``MSE_MARGIN``
     - 31:16
     - ``RESTORE``
     - 0x0280
     - the post-restore check passes when every MSE is at most this above
       the stored MSE
   * - ``RESTORE``
     - 15:0
     - ``WINDOW``
     - 128
     - blocks after a restore in which the MSE check must pass
   * - ``FREEZE``
     - 7:0
     - ``HOLD``
     - 8
     - blocks a pair stays frozen after its last clip or MSE jump. A value
       below 6 at 5G or 4 at 2.5G holds for that minimum instead. A read
       returns the value written.
   * - ``FREEZE``
     - 31:16
     - ``LIMIT``
     - 256
     - in DATA, a pair that is still frozen after this many block ends of
       one freeze raises a retrain request. A value below the hold time
       makes a single clip raise it, and a value equal to it does so for a
       clip in the last cycle of a block.
   * - ``AGC``
     - 11:0
     - ``TARGET``
     - 0x340
     - mean magnitude of the AGC output that the gain adapts to, u4.8. The
       equalizer input is a quarter of the level, so 1.0 is four levels at
       the output of an FFE whose main tap is 1.0 (PAM2 of -9 and +9 levels
       with no ISI reads 2.25, 0x240).
   * - ``TIMING``
     - 9:0
     - ``PHASE_CODE``
     - 0
     - phase code held in master mode, driven on ``phase_code_o``
   * - ``TIMING``
     - 15:10
     - ``TED_TARGET``
     - 24
     - signed target of the slave's training detector, in units of 256
       detector LSBs (2 squared levels); the loop settles where the detector
       mean equals it, and the data detector ignores it
   * - ``TIMING``
     - 31:16
     - ``LOCK_THRESHOLD``
     - 1024
     - frequency band of the timing loop's lock, in ``FREQ`` LSBs at 5G
       (1024 is about 1 ppm): the mean frequency of each lock window must
       stay this close to that of the run's first window; the loop doubles it
       at 2.5G, so it means the same ppm at both rates
   * - ``DESKEW``
     - 4:0, 12:8, 20:16, 28:24
     - ``PAIR0`` to ``PAIR3``
     - 0
     - deskew delay of each pair in symbols, 0 to 31
   * - ``POLARITY``
     - 3:0
     - ``INVERT``
     - 0
     - one bit per pair, pair 0 in bit 0, set where the PCS reports the
       pair inverted. The equalizer's polarity check then expects the
       FFE taps of that pair to be led by a negative tap. The check runs in EQ
       only, so the bit must be written before EQ. A slave's pair A pins
       its main FFE tap at -1.0 where bit 0 is set, from the entry to
       LISTEN, so for a slave bit 0 must be written before the start.

Gear schedules
~~~~~~~~~~~~~~

Each adaptive loop has one register at ``0x0040 + 4 * gear``, where ``gear`` is
the ``gear_e`` code. A loop runs with step ``2^-SHIFT0`` for ``DUR0`` units of
16 blocks, then with ``2^-SHIFT1`` for ``DUR1`` units, and with
``2^-SHIFT_TRACK`` in DATA. The FFE, the DFE and the timing loop take their
tracking step from EXCHANGE on (Sequencer, Gear schedules). After a fast retrain every loop runs a fixed
re-convergence gear of ``2^-(SHIFT_TRACK - 1)`` for the first 16 blocks of
DATA, and ``2^-SHIFT_TRACK`` after them.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Bits
     - Field
     - Meaning
   * - 4:0
     - ``SHIFT0``
     - step shift of the first gear
   * - 9:5
     - ``SHIFT1``
     - step shift of the second gear
   * - 14:10
     - ``SHIFT_TRACK``
     - step shift in DATA
   * - 23:16
     - ``DUR0``
     - first gear length, units of 16 blocks
   * - 31:24
     - ``DUR1``
     - second gear length, units of 16 blocks

.. list-table::
   :header-rows: 1

   * - Address
     - Register
     - Reset
     - SHIFT0
     - SHIFT1
     - SHIFT_TRACK
     - DUR0
     - DUR1
   * - 0x0040
     - ``GEAR_ECHO``
     - 0x0818_48E6
     - 6
     - 7
     - 18
     - 24
     - 8
   * - 0x0044
     - ``GEAR_NEXT``
     - 0x2020_4906
     - 6
     - 8
     - 18
     - 32
     - 32
   * - 0x0048
     - ``GEAR_FFE``
     - 0x2814_398B
     - 11
     - 12
     - 14
     - 20
     - 40
   * - 0x004C
     - ``GEAR_DFE``
     - 0x2814_358B
     - 11
     - 12
     - 13
     - 20
     - 40
   * - 0x0050
     - ``GEAR_TKP``
     - 0x0810_316A
     - 10
     - 11
     - 12
     - 16
     - 8
   * - 0x0054
     - ``GEAR_TKI``
     - 0x0810_6B16
     - 22
     - 24
     - 26
     - 16
     - 8
   * - 0x0058
     - ``GEAR_AGC``
     - 0x0202_2906
     - 6
     - 8
     - 10
     - 2
     - 2

Reset values
~~~~~~~~~~~~

The reset values are chosen for the 100 m reference channel at 5G, so that
software writes only ``MODE``, the THP shadow and the commands to train a link
on it. We chose each one as follows.

* ``GEAR_ECHO`` and ``GEAR_NEXT``. The cancelled signal reaches the error
  transform in s11.4, so a canceller shift is 4 larger than the same step in
  ADC LSB. ECHO runs 2^-6 for 384 blocks and 2^-7 for 128. NEXT runs 2^-6 for
  512 blocks and 2^-8 for 512, while the echo loop stays at its second gear of
  2^-7. With the NEXT gears of the reference model, an echo step of 2^-8 in
  NEXT gave 3 to 4 dB less cancellation at the end of NEXT on the 100 m
  channel, and one of 2^-6 up to 2 dB less.
* ``SHIFT_TRACK`` of the cancellers is 18. In DATA the s4.11 slicer error
  takes the place of ``r`` unscaled, so this step is far below the training
  steps. The slicer error is much larger than the training error, and at
  shifts of 12 and 10 its gradient noise cost the link much of its
  cancellation in DATA, while at 18 the tracking changes nothing that the
  link tests measure (known issues, data_tracking_step).
* ``GEAR_FFE`` and ``GEAR_DFE`` run 2^-11 for 320 blocks, then 2^-12. A first
  gear of 2^-10 left pairs of the 100 m channel unconverged (Receive
  equalizer, Start-up).
* The FFE tracks in DATA at 2^-14. A larger step lets the gradient noise of
  its taps lift the scatter of pair 1's short-term MSE over its long-term MSE
  on the 100 m link at 5G past the capture margin at some block ends
  (``top_link_master_5g_long``), and with a smaller one the FFE of a slave at
  +100 ppm cannot follow the sampling phase (``top_link_slave_p100``). The
  figures of this tree are in the README. The DFE's tracking step of 2^-13
  has not been measured with the FFE at 2^-14.
* ``GEAR_TKP`` and ``GEAR_TKI`` give kp 10, 11, 12 and ki 22, 24, 26, with 256
  blocks (16,384 symbols) of acquisition. These keep at least 58 degrees of
  phase margin at the loop delay of the receive path at 5G (Timing recovery,
  Gains). With kp 4 and ki 10 the frequency term runs to its limit.
* ``TIMING.LOCK_THRESHOLD`` is 1024 LSB, about 1 ppm per 1024-symbol window.
  With 256 or less, the noise of the acquisition gear makes the lock fall
  again.
* ``TIMING.TED_TARGET`` is 24, which puts a slave's pair A on the 100 m
  channel at 5G near the phase of the master tests, where the first
  post-cursor less the first pre-cursor is 0.437 of the main cursor. At the
  plain detector zero, 0.38 UI later, the equalizer does not train pair 1
  (Timing recovery, Detector target). Other cables need their own value.
* ``LIMIT.AGC_BLOCKS`` is 64, the length of both ``GEAR_AGC`` gears (16 x 2
  blocks each). The gain is then held at its mean over the 32 blocks of the
  second gear of 2^-8, which lay within 11 % of the gain of a long average in
  the converter note's replay, and the s5.11 equalizer input is sized so that
  no DATA sample saturates at a gain within that margin (Converter interface,
  Held gain and Equalizer input range). With 32 the AGC would stop at the end
  of its first gear of 2^-6 and hold the mean of that noisier loop over its
  last 16 blocks, whose spread was not measured.
* ``AGC.TARGET`` is 0x340 (3.25 equalizer-input units, 13 levels), the value
  that puts the main tap of a slave's pair A at 1.0 on the 100 m channel at 5G.
  Other cables need their own value (Receive equalizer, Start-up). A master
  adapts every main tap, but the target still sets the scale of the equalizer
  input, and with it the effective FFE and DFE steps, which grow with its
  square. The reset gears of ``GEAR_FFE`` and ``GEAR_DFE`` are sized for
  targets of 0x240 to 0x440. With 0x200 the main taps of a master ran into
  their limit of 2.0.
* ``MSE_THRESH.EQ`` is 0x0A00 (0.039 squared levels, -14.1 dB). At that MSE
  the PAM16 slicer, whose decision distance is one level, errs on about 5e-7
  of the symbols with Gaussian noise.
* ``MSE_THRESH.RATIO`` is 0xB (2.75) and ``MSE_THRESH.FLOOR`` 0x100, a floor
  of 0x1000 (0.0625 squared levels, -12.0 dB). In DATA a pair freezes when its
  block MSE, the mean over 64 symbols, exceeds the larger of the two
  (interface specification, MSE and freeze). The floor must lie 6 dB under
  the block MSE of a pair that loses its signal, and over the healthy pairs
  that the ratio does not cover. The ratio must lift pair 1 of the 100 m link
  at 5G over its scatter and keep its level 6 dB under that of a lost signal.
  We set both in 19a01ca from the undisturbed DATA of
  ``top_link_master_5g_long_s1`` (100 m, 5G, 200,000 symbols),
  ``top_link_master_10m_5g_long_s1`` (10 m, 5G, 120,000 symbols) and
  ``top_link_master_2g5_long_s1`` (100 m, 2.5G, 120,000 symbols) and from the
  jump tests at 5G of that tree. Recomputed from the soft values and
  decisions that these tests record (``dv/model/mse_jump_study.py``), with
  the window at every eighth symbol offset, the highest block MSE of a
  healthy pair there was 0x1076 with a long-term MSE of 0x0701 to 0x07BD
  (pair 1 of the 100 m link at 5G, 2.29 times its long-term MSE at most),
  0x0AF7 on the other pairs of that link, 0x02C2 at 2.5G and 0x0116 on the
  10 m link, and a pair whose ADC was held at mid-scale for two blocks
  reached 0x56A7 on the 100 m link and 0x422D on the 10 m link. That put the
  floor under 0x108B and the ratio at most 2.77. The margins and lost-signal
  levels that ``make test`` measures are given in the interface
  specification (MSE and freeze). No value of these two fields gives both
  6 dB to an event and much room to the scatter of pair 1 of the 100 m link
  at 5G (known issues, jump_margin_100m).
* ``MSE_MARGIN.CAPTURE`` is 0x0400, three deviations of the short-term MSE at
  the EQ threshold with white noise. The long undisturbed runs
  (``top_link_master_5g_long_s1``, ``top_link_master_10m_5g_long_s1`` and
  ``top_link_master_2g5_long_s1``), whose freeze monitor checks every block
  end of DATA, keep every block end healthy in ``make test`` of this tree
  (interface specification, MSE and freeze). Pair 1 of the 100 m link at 5G
  comes closest to the margin (known issues, jump_margin_100m).
* ``MSE_MARGIN.RESTORE`` is 0x0280, which is 1 dB at the EQ threshold, the
  bound that the requirements set on the MSE after a fast retrain.
* ``RESTORE.WINDOW`` is 128 blocks, twice the 4,096 symbols in which the MSE
  must recover, so that a restore that meets the requirement is not failed.
* ``FREEZE.HOLD`` is 8 blocks, four time constants of the short-term MSE, so
  the average has settled before adaptation resumes. The minimum of 6 blocks
  at 5G and 4 at 2.5G is the shortest hold whose freeze outlasts the path of
  a clipped sample to the DC trim and the AGC (Sequencer, Freeze).
* ``POLARITY.INVERT`` is zero. Software sets a pair's bit when the PCS
  reports that the cable swaps the pair's wires. A swapped pair left at zero
  ends EQ with inverted decisions, because the polarity check turns it if its
  FFE converged negated and leaves it if its decisions did
  (``top_link_swapped_clear_5g_s1``). A slave's pair A left at zero keeps
  its pin at 1.0 and ends EQ inverted as well
  (``top_link_swapped_slave_pair_a_clear_5g_s1``).
* ``CAPTURE.PERIOD`` is 4,096 blocks, so a capture of every partition keeps
  the loops frozen for 0.7 % of the time at 5G (snapshot store note,
  Capture).

The cancellation that the canceller gears reach at the end of NEXT on the
100 m links at both rates is given in the README (Measured results).

Status
~~~~~~

``STATUS`` (0x0080, RO) shows the ``status_t`` fields.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``STATE``
     - sequencer state, as ``link_state_o``
   * - 4
     - ``RATE``
     - rate in use (not the ``MODE`` field)
   * - 5
     - ``ROLE``
     - role in use
   * - 11:8
     - ``ECHO_PARTS``
     - echo partitions in use
   * - 12
     - ``LINK_UP``
     - ``pcs_rx_valid_o``
   * - 13
     - ``SNAP_VALID``
     - a valid snapshot is stored, cleared when a training starts (entry to
       LISTEN or AGC)
   * - 14
     - ``SNAP_BUSY``
     - a capture or restore is running
   * - 15
     - ``THP_ARMED``
     - a committed THP set waits for its swap, shadow writes are refused
   * - 16
     - ``THP_PRECODING``
     - the THP precodes
   * - 17
     - ``FREQ_LOCK``
     - the timing loop reports frequency lock
   * - 23:20
     - ``FREEZE``
     - per-pair freeze, pair 0 in bit 20
   * - 27:24
     - ``MODULO_ACTIVE``
     - per-pair receiver modulo and PAM16 slicing, pair 0 in bit 24

``EPOCH`` (0x0084, RO) holds the block epoch in bits 15:0 (``BLOCK``) and the
epoch of the last THP swap in bits 31:16 (``THP_SWAP``). Both halves are
sampled in the same cycle.

``FREQ`` (0x0088, RO) holds the 20-bit frequency term of the timing loop in
bits 19:0 (``VALUE``), sign-extended to 32 bits. Its LSB is 2^-20 phase code
per symbol, so 1 ppm is 1073.7 LSB at 5G and 2147.5 LSB at 2.5G. ``PHASE`` (0x008C, RO) holds
the 10-bit phase code in bits 9:0 (``CODE``).

Per-pair registers
~~~~~~~~~~~~~~~~~~

Pair ``p`` (0 to 3) has four RO words at ``0x00C0 + 0x10 * p``.

.. list-table::
   :header-rows: 1
   :widths: 12 16 12 60

   * - Offset
     - Register
     - Bits
     - Meaning
   * - 0x0
     - ``PAIR_MSE``
     - 15:0
     - short-term MSE, u0.16
   * - 0x4
     - ``PAIR_MSE_LT``
     - 15:0
     - long-term MSE, u0.16
   * - 0x8
     - ``PAIR_DC``
     - 15:0
     - DC offset estimate, s11.4 in ADC LSB, sign-extended to 32 bits
   * - 0xC
     - ``PAIR_AGC_GAIN``
     - 11:0
     - AGC gain, u3.9

Interrupts
~~~~~~~~~~

The three interrupt registers share one bit layout, that of ``irq_e``.
``IRQ_STATUS`` latches every event whatever the enables, and ``irq_o`` is high
while any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``. ``irq_o`` is a
``clk_i`` register and follows a change of either register one cycle later.
``IRQ_RAW`` shows the event inputs in the cycle the read executes. Most events
are single-cycle pulses, so it mainly shows level sources such as ``CLIP``.

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - Bit
     - Field
     - Event
   * - 0
     - ``DATA_UP``
     - DATA entered
   * - 1
     - ``TIMEOUT``
     - a state reached its block limit (Sequencer states)
   * - 2
     - ``FALLBACK``
     - fallback to full training
   * - 3
     - ``RESTORE_DONE``
     - a restore loaded its set
   * - 4
     - ``RESTORE_REFUSED``
     - a restore refused its set
   * - 5
     - ``CAPTURE_DONE``
     - a capture finished
   * - 6
     - ``FREEZE_LIMIT``
     - in DATA, a pair was still frozen after ``FREEZE.LIMIT`` block ends of
       one freeze
   * - 7
     - ``THP_SWAP``
     - the armed THP set became active
   * - 8
     - ``CLIP``
     - an ADC sample clipped on any pair
   * - 9
     - ``FREQ_LOCK``
     - the timing loop locked
   * - 10
     - ``MSE_CHECK_FAIL``
     - the post-restore MSE check failed

THP shadow and DFE taps
~~~~~~~~~~~~~~~~~~~~~~~

Tap ``k`` (0 to 23) of pair ``p`` sits at ``0x0400 + 0x80 * p + 4 * k`` in the
THP shadow and at ``0x0600 + 0x80 * p + 4 * k`` in the DFE taps. Tap ``k`` is
the coefficient of ``v_(n-k-1)``, so tap 0 is ``b_1``. Each word holds one
s3.10 coefficient in bits 13:0 (``COEF``) and reads sign-extended to 32 bits.
Words with ``k`` from 24 to 31 are unmapped. The two arrays share their layout,
so the exported DFE taps can be copied word by word into the partner's shadow.

A shadow write takes byte lanes 0 and 1 from ``pstrb_i`` and ignores lanes 2
and 3. The shadow drives ``abt_thp`` directly, and a ``CMD.THP_COMMIT`` arms it.
Shadow writes are refused while ``STATUS.THP_ARMED`` is set, so software should
write all 96 taps, then commit, then wait for ``THP_SWAP``. Reads are always
allowed.

Snapshot window
~~~~~~~~~~~~~~~

Byte address ``0x2000 + 4 * w`` maps to word ``w`` (0 to 2047) of the snapshot
store, passed on as ``SNAP_ADDR_W``-bit word address. A read or a full-word
write is handed to the store, and its answer defines ``prdata_o`` and
``pslverr_o``. The record layout, and which words are writable, are given in
the snapshot note. During a capture or restore the store answers with an error,
so such accesses complete with ``pslverr_o`` and have no effect. A write with a
partial strobe is refused by the register block and never reaches the store.

Clock crossing and resets
~~~~~~~~~~~~~~~~~~~~~~~~~

An access is launched in its setup cycle, or later if the previous access is
still being retired. With ``Tp`` the ``pclk_i`` period and ``Tc`` the
``clk_i`` period, a register access completes within ``6 Tp + 4 Tc`` of its
setup cycle, plus the answer time of the snapshot store for the window. The
next access may be launched once the previous one has been retired in the
``clk_i`` domain, which takes up to ``3 Tp + 3 Tc`` after its completion.
Accesses are executed in the order they are issued, each exactly once.

A reset of the ``clk_i`` domain is noticed on the APB side at once, however
short. The outcome of an access that overlaps it, and how long accesses are
refused after its release, are given in the interface specification
(Resets).

While ``presetn_i`` is low, ``pready_o`` is low and no access is taken. An
access whose request had been launched before the APB reset is still executed
once in the ``clk_i`` domain, but gets no response. An access that starts in
the first cycle after ``presetn_i`` rises is served normally, after that
request has been retired, and completes within ``16 Tp + 10 Tc`` of the
release.
