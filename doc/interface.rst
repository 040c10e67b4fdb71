Interface specification
=======================

Abutment-EC is the four-pair DSP of a 2.5GBASE-T/5GBASE-T PHY. This note gives
everything that is seen at the ports and in the registers of ``abt_top``. It is
written so that the block can be verified from it without reading the RTL.
Internal formats and pipelines are in the design note and the unit notes.

Clocks and domains
------------------

The block has two clock domains.

* ``clk_i`` is the loop-timed symbol clock, 400 MHz. Every port except the APB
  port belongs to it, ``irq_o`` included, which a register of the ``clk_i``
  domain drives, so an interrupt controller on another clock synchronizes it.
* ``pclk_i`` is the APB clock, at most 250 MHz. It is asynchronous to
  ``clk_i`` and may be faster or slower. The crossing works at any ratio of
  the two clocks, and the APB port is timed at 250 MHz.

Each domain has its own active-low asynchronous reset (``rst_ni`` for ``clk_i``,
``presetn_i`` for ``pclk_i``). Either may be asserted alone or both together
(Resets), and each is released synchronously inside the block.

``rst_ni`` is released through two flops on ``clk_i``. Counting the first
rising edge of ``clk_i`` after ``rst_ni`` rises as edge 1, the domain leaves
reset with edge 2 and makes its first step with edge 3. In the cycle that
edge 3 begins, block 0 starts and ``pcs_tx_strobe_o`` and ``conv_strobe_o``
are high for the first time, so the first TX symbol is taken in that cycle.
A release inside the recovery or removal window of an edge may count that
edge or the next, so these come with edge 3 or 4 from that edge. Until then
every ``clk_i`` output keeps the value it has in reset (strobes and
``pcs_rx_valid_o`` low, DAC codes zero, ``link_state_o`` IDLE) and every
``clk_i`` input is ignored. The APB side refuses accesses for a while
longer, as the Resets section gives.

At 5G one symbol per pair is exchanged in every ``clk_i`` cycle. At 2.5G one
symbol per pair is exchanged in every second cycle. Symbols are grouped into
blocks of 64. A block lasts 64 cycles at 5G and 128 cycles at 2.5G.

In a loop-timed slave ``clk_i`` is the recovered clock. The front end makes it
from its own reference, shifted by ``phase_code_o`` in steps of 1/1024 of a
``clk_i`` period, so a code that keeps moving changes the frequency of
``clk_i``. The DAC and the ADC both run on ``clk_i``, and the local echo and
NEXT responses therefore stay fixed in ``clk_i`` cycles whatever the code does.
Only the partner's signal crosses the frequency offset, and it is sampled at
the phase that the code selects. In training a slave's timing loop moves the
code until the mean of its Mueller-Muller detector on pair A equals
``TIMING.TED_TARGET``, and in DATA until the mean is zero. A wrap of the code is one whole ``clk_i``
period and drops or repeats no sample. In a master the code holds its
programmed value, so ``clk_i`` keeps the frequency of the reference.

Ports
-----

All ports are sampled or driven on the rising edge of their clock. Buses of
four pairs are packed with pair A in the least significant field (index 0).

.. list-table::
   :header-rows: 1
   :widths: 22 8 6 10 54

   * - Port
     - Dir
     - Width
     - Clock
     - Function
   * - ``clk_i``
     - in
     - 1
     -
     - symbol clock, 400 MHz
   * - ``rst_ni``
     - in
     - 1
     - async
     - reset of the ``clk_i`` domain, active low
   * - ``pclk_i``
     - in
     - 1
     -
     - APB clock
   * - ``presetn_i``
     - in
     - 1
     - async
     - reset of the APB domain, active low
   * - ``paddr_i``
     - in
     - 16
     - pclk
     - APB4 byte address, bits 1:0 ignored
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - pclk
     - APB4 control
   * - ``pwdata_i``
     - in
     - 32
     - pclk
     - write data
   * - ``pstrb_i``
     - in
     - 4
     - pclk
     - byte strobes (see the register map for their use)
   * - ``pprot_i``
     - in
     - 3
     - pclk
     - ignored, every access is allowed
   * - ``prdata_o``
     - out
     - 32
     - pclk
     - read data, valid with ``pready_o``
   * - ``pready_o``
     - out
     - 1
     - pclk
     - transfer complete
   * - ``pslverr_o``
     - out
     - 1
     - pclk
     - error response, valid with ``pready_o``
   * - ``irq_o``
     - out
     - 1
     - clk
     - interrupt, a level
   * - ``adc_data_i``
     - in
     - 4 x 12
     - clk
     - ADC samples, two's complement, taken in cycles with ``conv_strobe_o``
   * - ``dac_data_o``
     - out
     - 4 x 10
     - clk
     - DAC codes in s4.5, valid in cycles with ``conv_strobe_o``
   * - ``conv_strobe_o``
     - out
     - 1
     - clk
     - converter symbol strobe
   * - ``phase_code_o``
     - out
     - 10
     - clk
     - sampling-phase code to the analog front end
   * - ``pcs_tx_level_i``
     - in
     - 4 x 4
     - clk
     - PAM16 codes from the PCS, taken in cycles with ``pcs_tx_strobe_o``
   * - ``pcs_tx_precode_i``
     - in
     - 1
     - clk
     - precode flag of the symbols taken in the same cycle
   * - ``pcs_tx_strobe_o``
     - out
     - 1
     - clk
     - the block takes a TX symbol of every pair in this cycle
   * - ``pcs_rx_soft_o``
     - out
     - 4 x 12
     - clk
     - deskewed soft values in s4.7, valid with ``pcs_rx_strobe_o``
   * - ``pcs_rx_code_o``
     - out
     - 4 x 4
     - clk
     - hard decisions (PAM16 codes), valid with ``pcs_rx_strobe_o``
   * - ``pcs_rx_strobe_o``
     - out
     - 1
     - clk
     - common RX strobe of all four pairs
   * - ``pcs_rx_valid_o``
     - out
     - 1
     - clk
     - the RX symbols are data-mode symbols of a trained link
   * - ``pcs_rx_precode_i``
     - in
     - 1
     - clk
     - announcement of the partner's first precoded symbol, a pulse on an RX strobe
   * - ``pcs_retrain_i``
     - in
     - 1
     - clk
     - fast-retrain request from the PCS, a one-cycle pulse (a level still high
       in DATA after a restore is a new request); registered on entry, so the
       block acts on a pulse as if it came one cycle later
   * - ``link_state_o``
     - out
     - 4
     - clk
     - sequencer state (encoding below)

Every output of the ``clk_i`` domain is driven from a register,
``pcs_rx_soft_o`` and ``pcs_rx_code_o`` through one gate that empties a slot
that the deskew FIFO has not written. Every input but the clocks, the resets
and the unused ``penable_i`` and ``pprot_i`` ends in a register in the cycle
it arrives, through a few gates for ``adc_data_i``, ``psel_i``, ``pwrite_i``,
``pstrb_i`` and ``pcs_tx_level_i``.

The constraints leave the logic outside the block 30 % of the period of a
port's clock on its side of the port: 750 ps at ``clk_i`` and 1,200 ps at the
highest ``pclk_i``. An input must hold for 125 ps after the edge, and an
output changes no earlier than 125 ps after it, at either clock. ``rst_ni``
and ``presetn_i`` may be asserted and released at any time.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Meaning
   * - PAM16 code ``c``
     - 4-bit unsigned
     - level ``2c - 15``, so code 0 is -15 and code 15 is +15
   * - PAM2 training symbol
     - code 3 or 12
     - level -9 or +9
   * - DAC code
     - s4.5, 10 bits
     - precoded value ``v`` in [-16, 16), LSB 1/32 of a level unit
   * - Soft value
     - s4.7, 12 bits
     - wrapped FFE output in [-16, 16), LSB 1/128
   * - THP and DFE coefficient
     - s3.10, 14 bits
     - tap ``b_k`` in symbol units, LSB 1/1024
   * - ADC sample
     - 12-bit two's complement
     - code -2048 and +2047 are clipped samples
   * - Phase code
     - 10-bit unsigned
     - sampling phase in units of 1/1024 of the ``clk_i`` period at both rates, wrapping; a larger code samples later
   * - MSE
     - u0.16
     - mean squared slicer error in squared level units, saturating just below 1

The THP output follows ``v = wrap(x - sum_k b_k v_(n-k))`` with ``x`` the level
of the PCS code. The wrap is the two's-complement overflow of the s4.5 format,
whose sign bit weighs -16, so ``v`` always lies in [-16, 16). The exact
rounding of the product sum is given in the precoder note.

Transmit path
-------------

``pcs_tx_strobe_o`` is high in every cycle at 5G and in every second cycle at
2.5G. In such a cycle the block takes one code of every pair and the precode
flag. The PCS holds its outputs until a cycle with the strobe has passed.

While the precode flag is low, the DAC code is the level itself in s4.5 (for
example code 12 gives +9.0). The first symbol with the flag high is the first
precoded symbol. In the states IDLE, LISTEN and SILENT the DAC codes are zero,
whatever the PCS sends. The last code that can be non-zero is the one in the
first cycle with ``conv_strobe_o`` at or after the cycle in which
``link_state_o`` enters one of these states. The precoder runs on while TX is
silent, and its feedback holds the codes that it computed, not the zeros sent.

Partner coefficients are written into the THP shadow through the registers and
armed by a commit. The armed set replaces the active set of all four pairs, 96
taps, in exactly one symbol: the first precoded symbol, or when precoding is
already on, the first symbol of the next block. The epoch of that block is
reported in status and the THP swap interrupt is raised. Shadow writes between
a commit and its swap are refused with ``pslverr_o``. An armed set is
withdrawn, and the shadow unlocked, on every entry to IDLE, LISTEN or AGC.

Receive path
------------

``pcs_rx_strobe_o`` is the common strobe of the four deskewed pairs. It is
high in every symbol slot from the end of reset (every cycle at 5G, every
second cycle at 2.5G). Soft values and codes are valid in cycles with the
strobe. Slots that carry no received symbol have code 0 and soft value 0. They
follow reset, and they follow the restart of the receive pipeline on entry to
LISTEN and AGC: counting strobes from the first cycle in which
``link_state_o`` shows LISTEN or AGC, a pair's last empty slot comes on strobe
46 at 5G and 55 at 2.5G, plus that pair's ``DESKEW`` delay in symbols. A stop
within those strobes lets them run on into IDLE.
``pcs_rx_valid_o`` rises two cycles after ``link_state_o`` enters DATA and
falls two cycles after it leaves DATA.

During training the hard decision is the PAM2 decision (code 3 or 12). The
partner precodes from a symbol that the PCS announces. The PCS raises
``pcs_rx_precode_i`` for one cycle with ``pcs_rx_strobe_o``. Counting that
strobe as 0, the output on strobe 512 (``PRECODE_LEAD``) is the first symbol
that the partner sent precoded. From that symbol on, the soft value is the FFE
output wrapped into [-16, 16), and the code is the PAM16 decision of the wrapped
output before it is rounded to s4.7, so a soft value of -16.0 (0x800) can come
with code 0 or 15. Before that symbol the soft value is the FFE output less the
training DFE's feedback, wrapped and rounded in the same way. Every pair
switches on that same output strobe, whatever its deskew delay.

The block takes only the first announcement that comes with the strobe while
``link_state_o`` is EXCHANGE. An announcement in any other state, in a cycle
without the strobe, or after the first one in EXCHANGE is ignored and not kept,
so the PCS must announce in EXCHANGE. The slicer switch and the earliest entry
to DATA both count from the announcement taken.

Deskew delays (0 to 31 symbols per pair) are set by software from the PCS's
frame alignment. With all delays zero the PCS sees the raw pair streams.

A cable can swap the two wires of a pair, which negates the partner's signal
on that pair. The equalizer's polarity check expects the FFE taps of a pair
to be led by a positive tap, and turns a pair whose largest negative tap
exceeds its largest positive tap by more than a quarter. A swapped pair that
converges behind a positive lead would end EQ with every decision inverted.
When the PCS reports a pair inverted, software sets that pair's bit of
``POLARITY.INVERT`` before EQ, and the check then expects a negative lead on
it, with the same margin. The pair then decides the partner's symbols. A slave's
pair A keeps its main FFE tap pinned and is never turned, so its bit sets the
sign of the pin instead (-1.0 where it is set). The bit must then be written
before training starts, because the slave's pair A takes its pin at the
entry to LISTEN.

Sequencer states
----------------

``link_state_o`` and the status register show the state.

.. list-table::
   :header-rows: 1

   * - Code
     - State
     - TX
     - Adapting
     - Leaves when
   * - 0
     - IDLE
     - silent
     - nothing
     - start command (slave to LISTEN, master to AGC)
   * - 1
     - LISTEN
     - silent
     - slave: DC, AGC, FFE, DFE, timing acquisition; master (after a fallback): nothing
     - proceed command, given once the partner is silent (a slave keeps it
       until its timing loop reports ``FREQ_LOCK``, and only then enters AGC)
   * - 2
     - AGC
     - PCS symbols
     - DC removal settles
     - block count
   * - 3
     - ECHO
     - PCS symbols, partner silent
     - echo cancellers, DC trim
     - gear schedule ends
   * - 4
     - NEXT
     - PCS symbols, partner silent
     - echo and NEXT cancellers, DC trim
     - gear schedule ends (master to SILENT, slave to TIMING)
   * - 5
     - SILENT (master)
     - silent
     - nothing
     - proceed command, given once the slave has trained its cancellers
   * - 6
     - TIMING
     - PCS symbols
     - AGC gain, FFE, DFE (slave: timing frequency held from LISTEN)
     - ``LIMIT.AGC_BLOCKS`` blocks and the ``GEAR_TKP`` schedule have passed
       and, in a slave, the timing loop reports lock
   * - 7
     - EQ
     - PCS symbols
     - FFE, DFE, timing
     - the equalizer's least-squares start has given its last load (not
       waited for with ``MODE.LMS_ONLY``), and the short- and long-term MSE
       of every pair are below ``MSE_THRESH.EQ`` (sequencer note, State
       changes)
   * - 8
     - EXCHANGE
     - PCS symbols
     - FFE, timing (the DFE holds the taps exported on entry)
     - DFE taps exported, partner taps committed, both precode markers seen
   * - 9
     - DATA
     - PCS symbols, THP on
     - DC, cancellers, FFE and timing at tracking steps (AGC gain and DFE
       held)
     - retrain request, fallback
   * - 10
     - RESTORE
     - PCS symbols
     - nothing
     - loaded (to DATA) or refused (full training)

AGC, ECHO, NEXT, TIMING, EQ and EXCHANGE have the block limit of
``LIMIT.BLOCKS``, and RESTORE a fixed limit of 64 blocks. A state that
reaches its limit raises the timeout interrupt and falls back. IDLE, LISTEN,
SILENT and DATA wait without a limit. A fallback silences TX,
withdraws any armed THP set and moves the block to LISTEN in either role, so
that echo training never starts while the partner transmits. A master adapts
nothing in LISTEN. Training starts again with the proceed command, which
software gives once the partner is silent.

The AGC gain sits after the cancellers. A slave adapts it at the start of
LISTEN, where it hears the partner alone, and every role adapts it again at the
start of TIMING, when both ends transmit. At the end of each of these windows
it takes the mean of its values over the window's last blocks, on a pair
frozen by a clip as well. A window cut short by a stop holds that mean after a
power of two of symbols and the last gain after any other count. Training
starts the gain from 1.0 on entry to LISTEN and on a master's entry to AGC, so
a fallback does not carry the gain of the old cable. It is frozen at all other
times.

The FFE and DFE are held at the unit impulse and zero in IDLE, and they
restart there on entry to LISTEN and on a master's entry to AGC. A slave keeps
the taps that LISTEN trained over its entry to AGC, so that TIMING starts with
pair A deciding the partner's symbols. On that entry a pair other than pair A
whose short-term MSE is at or above 0xC000 (-1.25 dB) has not trained and
restarts instead. In EQ a pair restarts as well when its short-term MSE is at
or above 0xC000 at four ends in a row of the equalizer's 8,192-symbol
detector windows (receive equalizer note, Pairs that do not follow the
partner).

MSE and freeze
--------------

Every pair keeps three averages of its squared slicer error. The error is
clipped to magnitudes below one level before it is squared, so a pair whose
decisions are random reads about 1/3 (0x5555).

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Average
     - Window
     - Used for
   * - short-term MSE (``PAIR_MSE``)
     - exponential, ``A += e^2 - A / 128``, about 128 symbols
     - EQ exit, capture health, post-restore check, thaw
   * - long-term MSE (``PAIR_MSE_LT``)
     - exponential over about 8,192 symbols, held while the pair is frozen
     - EQ exit, capture health, jump level
   * - block MSE
     - plain mean of 64 consecutive symbols, new every 64 symbols
     - jump check

All three restart from zero on entry to AGC. A pair is frozen (its canceller,
FFE, DFE and AGC adaptation stop) while it is in a clip hold or a jump hold.
Each hold lasts until ``FREEZE.HOLD`` block ends (at least 6 at 5G and 4 at
2.5G) have passed since it last started:

* a clip hold starts with every clipped ADC sample of the pair, in any state
  but IDLE,
* a jump hold starts in DATA with every jump, and again in every cycle of the
  hold in which the short-term MSE is at or above ``MSE_THRESH.EQ``.

A clip hold that is still running when the symbol rate changes starts again
at the change, with the hold time of the new rate, because samples received
before the change still reach the AGC after it (sequencer note, Freeze).

A jump is a block MSE over the pair's jump level, the larger of
``MSE_THRESH.RATIO`` times its long-term MSE and ``MSE_THRESH.FLOOR``. A jump
disarms the pair, and while it is disarmed only a block MSE over both its jump
level and ``MSE_THRESH.EQ`` is a jump. The pair is armed again in a cycle of
DATA in which it is not in a jump hold and its long-term MSE is at or above
its short-term MSE (``PAIR_MSE_LT`` at or above ``PAIR_MSE``), and on leaving
DATA. Leaving DATA ends every jump hold, and a clip hold runs on. After a stop
no pair shows a jump freeze from the first cycle in IDLE. After a fallback the
first cycle in LISTEN still shows the freeze of the last cycle in DATA.

A pair that loses its signal freezes once the first block MSE that holds its
lost symbols is complete, and the receive pipeline takes most of that time. It
thaws on its own once the event has passed and its short-term MSE has stayed
under the EQ exit level for ``FREEZE.HOLD`` blocks, also when its MSE has
settled at a new level over the jump level of its held long-term MSE. It then
adapts at the new level while its long-term MSE catches up. A pair whose
short-term MSE stays at or above the EQ exit level stays frozen, and in DATA a
pair that is still frozen after ``FREEZE.LIMIT`` block ends of one freeze
raises a retrain request.

With the register defaults no pair froze in undisturbed DATA of 200,000
symbols on the 100 m channel at 5G and 120,000 symbols on the 10 m channel at
5G and the 100 m channel at 2.5G. A pair whose ADC was held at mid-scale for
two blocks froze and reached a block MSE 7.45 dB over its jump level on the
10 m link at 5G, 7.54 dB on the 100 m link at 5G and 7.52 dB at 2.5G (pair 2,
``top_mse_jump_trained_*``).

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Test (``make test``)
     - Highest healthy block MSE
     - Jump level there
     - Margin dB
     - Block ends healthy
   * - ``top_link_master_5g_long_s1``
     - 0x0CE7 (pair 1)
     - 0x1277
     - 1.56
     - 3,143 of 3,143
   * - ``top_link_master_10m_5g_long_s1``
     - 0x00D1 (pair 1)
     - 0x1000
     - 12.92
     - 1,893 of 1,893
   * - ``top_link_master_2g5_long_s1``
     - 0x026F (pair 1)
     - 0x1000
     - 8.18
     - 1,892 of 1,892

The margin is that of the pair closest to its jump level. "Block ends
healthy" counts the block ends of DATA at which a capture would have started.
Every block end of the three runs was healthy. Pair 1 of the 100 m link at 5G
came closest to the capture margin, with its short-term MSE at most 0x0354
over its long-term MSE (known issues, jump_margin_100m).

Snapshot and fast retrain
-------------------------

In DATA a snapshot of the trained state is captured at a block boundary, on
command or periodically. Only a healthy boundary is taken: no pair frozen or in
hold, no retrain pending and every pair's MSE within the capture margin of its
long-term value. Otherwise the capture waits for the next boundary that is due.
A capture command outside DATA, or while a capture is pending or running, is
dropped.
Ahead of a capture boundary the block stops its gradient constraint for five
blocks at 5G and two at 2.5G, so a commanded capture starts at the sixth block
end after the command at the earliest (the third at 2.5G), and a periodic one
on its period. All adaptation is frozen from the boundary until the capture
has read its last partition, which is ``ceil(n / 2)`` blocks with ``n`` active
partitions, and the capture ends about three blocks later at 5G and about one
block later at 2.5G with the capture-done interrupt. The snapshot window refuses every access until then.
A full capture at 5G (56 partitions) freezes the link for 1,792 cycles (28
blocks) and ends 1,988 cycles (31 blocks) after the boundary, and one at 2.5G
(28 partitions) freezes it for 14 blocks and ends after about 15.

A retrain request (``pcs_retrain_i`` or the retrain command) in DATA samples
rate, echo partitions and role from the registers. With a valid snapshot whose
header matches them, the block goes to RESTORE, checks every record and loads
the set, then enters DATA. A restore either loads the whole set or refuses.
A refusal raises the restore-refused interrupt and falls back to full training.
When the snapshot is valid and the modes are unchanged, fast retrain raises
``pcs_rx_valid_o`` within 1,536 cycles of the request at 5G and within 1,600
cycles (4 us) at 2.5G. By the
sequencer's budget it takes at most 1,283 cycles at 5G and 1,539 at 2.5G,
counted from the request at the pin, whatever the block phase of the request
and the number of echo partitions.

After a restore the MSE must come within the restore margin of the MSE stored
in the snapshot within the restore window. If it does not, the block falls back
to full training with the MSE-check interrupt. Until the check passes, a retrain
request or an expired freeze limit also falls back, so restores never repeat in
a loop.

A snapshot is restored only in the training it was captured in, except a set
that software writes back through the window and validates with its mark,
which is restored as written, whichever training it came from. Software must
therefore write back only a set of the running training. A new
training may run on another cable, and it exports new DFE taps to the
partner's precoder, so a set of an earlier training would not match the link.
Every training starts on entry to LISTEN or AGC, either after the start
command or after a fallback (a timeout, a refused restore, a failed
post-restore check or a retrain request that cannot restore). The block
invalidates the snapshot on entry to that state, and ``STATUS.SNAP_VALID``
reads zero from then on. The records stay readable
through the window. A retrain request in the new training before its first
capture with the modes unchanged therefore finds no valid snapshot, and the
block falls back to full training with the fallback interrupt and without
entering RESTORE; with rate, partitions or role changed it spends one block in
RESTORE and is refused, valid snapshot or not (Ordering). A stop
keeps the snapshot valid in IDLE until the next start command.

Snapshot records and window
---------------------------

The snapshot store keeps its records in a 256-row RAM of 204 bits. The layout
of every record, the CRC and the APB window onto the RAM are part of this
specification and are kept in the snapshot store note, from which they are
included here.

.. include:: units/snap.rst
   :start-after: .. records start
   :end-before: .. records end

.. include:: units/snap.rst
   :start-after: .. window start
   :end-before: .. window end

Ordering
--------

Where two requests can meet on one resource, the outcome is as follows.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - APB access to the snapshot window during a capture or restore
     - completes with ``pslverr_o``, no effect, read data zero; it never delays
       the capture or restore
   * - THP commit in the cycle of a swap symbol
     - a commit takes effect in the cycle after its register write reaches the
       ``clk_i`` domain; a set armed in the cycle of the swap waits for the next
       swap point
   * - Shadow write while a set is armed
     - refused with ``pslverr_o``, shadow unchanged
   * - Writes to rate, role or echo partitions during training
     - take effect at the next training start or accepted retrain request, never
       in between
   * - Retrain request before a capture boundary, or in the boundary cycle
     - the pending capture is cancelled, the old snapshot stays valid and is
       used for the restore; the boundary cycle is the first cycle of the block
       that the capture would start in, and a ``pcs_retrain_i`` pulse counts in
       the cycle after it is at the pin, so a pulse in the last cycle before the
       boundary cycle is the last one that cancels the capture
   * - Retrain request after a capture boundary, modes unchanged
     - verify and load are skipped because every loop has been frozen since the
       boundary (or, in the last three blocks of the capture, has tracked for
       at most those blocks); the capture finishes and DATA is entered after
       the refill
   * - Retrain request after a capture boundary, rate, partitions or role changed
     - the capture is aborted and the snapshot is left invalid; the block spends
       one block in RESTORE, raises the restore-refused and fallback interrupts
       and starts full training in the new mode
   * - Retrain request with rate, partitions or role changed, whether or not
       a snapshot is valid
     - one block in RESTORE without reading the snapshot, then the
       restore-refused and fallback interrupts and full training in the new
       mode, which invalidates the snapshot
   * - Start command in IDLE, or a fallback, with a valid snapshot
     - the snapshot is invalidated on entry to LISTEN or AGC, and
       ``STATUS.SNAP_VALID`` clears; a retrain request with the modes
       unchanged before the first capture of the new training falls back to
       full training without entering RESTORE
   * - Retrain request during RESTORE
     - ignored; the restore runs to its end
   * - Retrain request after a restore, before its MSE check passes
     - falls back to full training
   * - ADC clip or MSE jump on a pair
     - that pair's canceller, FFE, DFE and AGC adaptation stop for the hold
       time (``FREEZE.HOLD``, at least 6 blocks at 5G and 4 at 2.5G), and
       after a jump until its short-term MSE has stayed under the EQ exit
       level for the hold time (MSE and freeze); the timing loop holds its
       proportional input while pair A is frozen; in DATA a freeze longer than
       the freeze limit raises a retrain request; in training states the
       freeze only delays convergence
   * - Start command outside IDLE, proceed command outside LISTEN or SILENT
     - ignored
   * - ``pcs_rx_precode_i`` outside EXCHANGE, without ``pcs_rx_strobe_o``, or
       after the first announcement taken in EXCHANGE
     - ignored by the equalizer and the sequencer alike and not kept, so the
       block stays in EXCHANGE until an announcement on a strobe in EXCHANGE
   * - Stop command in any state
     - IDLE two cycles later, TX silent, any armed THP set withdrawn; a valid
       snapshot stays valid until the next start command, a capture in progress
       is aborted and leaves no valid snapshot, and a restore in progress stops
       at once and loads nothing more; a stop one cycle before the end of a
       restore comes after its last load, and the block enters IDLE all the
       same

Resets
------

A reset of the ``clk_i`` domain alone (``rst_ni`` low, ``presetn_i`` high)
returns every unit of that domain to IDLE. The DAC codes go to zero,
``pcs_tx_strobe_o``, ``pcs_rx_strobe_o``, ``pcs_rx_valid_o`` and
``conv_strobe_o`` are low during the reset, every register returns to its reset
value, and the snapshot is invalid. The APB side notices the reset even when it
lasts a single ``clk_i`` cycle. From the moment ``rst_ni`` falls until the APB
side has seen its synchronized release, every APB access completes with
``pslverr_o`` and has no effect, one caught in flight included. The exception
is an access that the ``clk_i`` domain executed before ``rst_ni`` fell, whose
acknowledge was still crossing. It may complete normally, and the reset then
undoes its effect. A request that was in flight and not yet executed is
dropped and never runs after the reset.

A reset of the APB domain alone (``presetn_i`` low, ``rst_ni`` high) does not
disturb the link. An access that had already reached the ``clk_i`` domain
completes there, so a write takes effect, but no response is given on APB. The
first access after ``presetn_i`` rises is served normally.

No port accepts a transfer while the logic behind it is in reset. An APB access
in the first ``pclk_i`` cycle after ``presetn_i`` rises is served, and completes
within 16 Tp + 10 Tc of its setup cycle (Tp is the ``pclk_i`` period and Tc the
``clk_i`` period). An access after ``rst_ni`` rises completes with
``pslverr_o`` until the release has crossed into the APB domain, which takes at
most 8 Tp + 6 Tc, and is served after that. In normal operation a register
access completes within 6 Tp + 4 Tc of its setup cycle. Every response with
``pslverr_o`` returns zero read data.

Register map
------------

Every register of the block is listed below.

.. include:: registers.rst
