Deskew
======

``abt_deskew`` delays each pair by its own number of symbols so that the four
pairs leave on one strobe. Each pair writes one word per symbol slot into a
32-entry circular buffer (a 32 x 16 RAM through the RAM wrapper, held in
flops), and all four share the write address. The slot is the cycle after
``timebase_i.sym_en``, which is where the equalizer shows a new symbol with
``valid_i``. A slot without ``valid_i`` writes zero. In the cycle after a
write, pair ``p`` reads the word written ``D_p`` symbols before the newest one,
where ``D_p`` is ``cfg_i.deskew_delay[p]`` (0 to 31). The read data is the
output, and ``strobe_o`` marks it.

The strobe therefore runs in every symbol slot from the first one after reset,
also before the equalizer is primed and across the gap in ``r`` after a
pipeline restart. The PCS counts strobes to find the receive latency of each
pair, and it would count too few if the strobe followed ``valid_i``. On
27f6902, at 5G, the equalizer started 361 slots after reset and lost 37 more
at the restart on entry to AGC, which is more than the 339 symbols from the
partner's symbol to its decision, so a latency counted from such strobes would
have been negative.

A delay of 31 symbols covers 77.5 ns at 5G and 155 ns at 2.5G, so the 50 ns of
pair skew fits at both rates.

Timing
------

``strobe_o`` is high exactly two cycles after each symbol slot, and the
outputs hold from one strobe to the next. On a strobe, pair ``p`` shows the
symbol written ``D_p`` slots before the one that caused the strobe. With every delay at zero the PCS sees the raw pair streams,
two cycles after the equalizer.

============================= =================================
Path                          Latency
============================= =================================
slot to ``strobe_o``          2 cycles
pair ``p`` data               2 cycles plus ``D_p`` symbols
============================= =================================

Delay changes
-------------

The delays are taken from ``cfg_i`` in the cycle with ``timebase_i.blk_start``
and apply to every read after it, so the first strobe with the new delays is
the first one two or more cycles after that cycle. Until then the pairs keep
their old delays. From then on a pair's output steps to the new delay at
once: its stream skips or repeats up to 31 symbols, since the buffer always
holds the last 32. We do not mark this in ``data_valid_o``, because the delays
are meant to be set in training, before the PCS announces precoding. The
receive equalizer takes the delays at the same boundaries for its precode
switch, so a change between the announcement and the switch misplaces the
switch.

Words before reset
------------------

The buffer array has no reset, so after power-up it holds unknown values and
after a ``clk_i`` reset it holds the words of the previous run. A strobe whose
word for pair ``p`` was not written since reset (fewer than ``D_p + 1`` slots
so far) therefore shows zero for that pair's soft value and code. Each pair
registers this with its read, from the slot count since reset, which saturates
at 32. Every strobe thus carries known data from the first one after reset.

Data valid
----------

``data_valid_o`` (``pcs_rx_valid_o``) is high while the state is DATA and 32
symbols have been written since reset. It follows the state with the same two
cycles of latency as the data, and it is not tied to the strobe.

Ports
-----

==================== ===== ========================================================
Port                 Dir   Function
==================== ===== ========================================================
``soft_i``           in    soft value of each pair, s4.7, with ``valid_i``
``code_i``           in    code of each pair, with ``valid_i``
``valid_i``          in    a symbol of every pair, only in a slot
``soft_o``           out   deskewed soft values, with ``strobe_o``
``code_o``           out   deskewed codes, with ``strobe_o``
``strobe_o``         out   common strobe
``data_valid_o``     out   data-mode symbols of a trained link
``timebase_i``       in    ``blk_start``, ``sym_en``
``ctl_i``            in    ``state``
``cfg_i``            in    ``deskew_delay``
==================== ===== ========================================================

Assertions
----------

The unit asserts that the fill count stays within 32, that ``valid_i`` comes
only in a slot, that the write address moves exactly with the slots, that
``strobe_o`` follows each slot by two cycles (through the read), that data
marked valid was written, and that the outputs are known on every strobe.

Verification
------------

The receive equalizer bench drives this unit. It measures each pair's offset
from the decisions with all delays at zero, checks the offsets against the
arrival skews, programs the delays, and then checks every strobe against the
alignment it must have, before and after the block boundary that applies the
change. It also checks ``data_valid_o`` outside and inside DATA.
``rxeq_5g_s1`` and ``rxeq_2g5_s3`` pass. In the top-level link tests the
strobe follows the symbol enable with a constant offset, and on 27f6902 the
PCS found the lag of each pair at 334 to 336 strobes on the 10 m channel.

``dv/unit/deskew/tb_abt_deskew.sv`` checks every strobe against a reference of
the words written per slot, with random delays of 1 to 31 (one of them 31),
random symbols and ``valid_i`` low in one slot of eight. It starts from the
unknown array after power-up, then applies a 0.9 ns reset between two clock
edges and a reset of three cycles, and expects zero for every word not written
since the last reset and known outputs on every strobe. It runs as
``deskew_5g_s1`` and ``deskew_2g5_s2`` and passes. With the outputs taken
straight from the array it fails on the first strobe after power-up.
