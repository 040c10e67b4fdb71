Registers
=========

``abt_regs`` is the APB4 slave of the block. Only its bridge runs on
``pclk_i``. Every register lives in the ``clk_i`` domain, in ``abt_regs_file``,
so the rest of the design sees configuration and commands as ordinary
``clk_i`` signals. The register map is given in the Register map section of
the Interface specification. Its constants are in ``abt_regs_pkg``, which the
C header ``sw/abt_regs.h`` mirrors.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Part
     - Clock
     - Job
   * - APB state machine
     - ``pclk_i``
     - takes an access on ``psel_i``, launches the request, answers with
       ``pready_o``, ``pslverr_o`` and ``prdata_o`` from registers
   * - request flop and payload
     - ``pclk_i``
     - ``req_q`` and the captured address, direction, data and strobes
   * - synchronizers
     - both
     - request into ``clk_i``, acknowledge and the reset flag into ``pclk_i``
   * - core state machine
     - ``clk_i``
     - runs one access per request and raises the acknowledge
   * - ``abt_regs_file``
     - ``clk_i``
     - decode, register storage, read mux, interrupts, snapshot window port

An access goes through four phases. The APB side captures the payload and
raises ``req_q`` in the setup cycle. The core side sees the request after the
two-flop synchronizer, executes the access and raises ``ack_q`` with the
response held in ``resp_rdata_q`` and ``resp_err_q``. The APB side sees the
acknowledge, drives ``pready_o`` for one cycle and drops the request in the
same edge. The core side drops the acknowledge once it sees the request low,
and the APB side launches nothing new until it has seen the acknowledge low.
``penable_i`` is not needed for this and is only checked by assertions.

The payload is held from before the request rises until the acknowledge has
fallen, and the response is held from before the acknowledge rises until the
next access. Both are therefore read across the clock boundary without
synchronizers. Neither is reset, so an asynchronous reset of one domain can
never change them while the other domain is sampling them.

A register access takes one ``clk_i`` cycle in the core. A snapshot window
access holds ``snap_req_o`` until ``snap_ack_i`` and takes the answer of the
store. The address, direction and data to the store are registered in
``clk_i``.

Latency
-------

With ``Tp`` the ``pclk_i`` period and ``Tc`` the ``clk_i`` period, a register
access completes at most ``5 Tp + 3 Tc`` after the start of its setup cycle,
inside the bound of the Interface specification (Register map, Clock crossing
and resets).

.. list-table::
   :header-rows: 1
   :widths: 50 25

   * - Step
     - At most
   * - setup cycle to ``req_q`` high
     - ``Tp``
   * - request through the synchronizer
     - ``2 Tc``
   * - execution and ``ack_q``
     - ``Tc``
   * - acknowledge through the synchronizer
     - ``2 Tp``
   * - ``pready_o`` high and sampled
     - ``2 Tp``

Resets
------

Each domain has its own asynchronous reset, and each is handled so that a
reset of the other domain alone cannot leave the handshake in a state it does
not expect.

In the block, ``rst_ni`` of the unit is the ``clk_i`` reset after
``u_rst_sync`` of ``abt_top``, so its release already falls just after a
``clk_i`` edge, two edges after the release of the block's ``rst_ni``. The
unit refuses accesses for at most ``8 Tp + 4 Tc`` after the release of its
own ``rst_ni`` (checked by the unit bench), so the block refuses them for at
most ``8 Tp + 6 Tc`` after the release of its pin.

``rst_ni`` reaches the APB side through ``u_core_rst_sync``, whose output falls
at once and rises two ``pclk_i`` edges after the release. It clears ``req_q``
and the two flops of ``u_live_sync``. ``core_live_q`` in the core rises only
after the core has left ``CORE_WAIT_LOW``, so the synchronized copy
``core_live_apb`` stays low from the assertion of ``rst_ni`` until the core is
ready again. That is the flag of the register map. The APB state machine reads
it through ``u_down_sync`` (``core_down_apb``), because its assertion is
asynchronous. While it is set, an access waiting for its acknowledge and every
new access complete with ``pslverr_o``. A pulse of ``rst_ni`` of any length
clears the flag flops, so a reset of a single ``clk_i`` cycle is caught.
The flag needs two ``pclk_i`` edges through ``u_down_sync``, and
``u_ack_sync`` is not reset by ``rst_ni``, so an acknowledge that is already
in ``u_ack_sync`` when ``rst_ni`` falls can reach the state machine first.
That access completes normally, and the reset undoes what it did (Interface
specification, Resets).

After its reset the core waits in ``CORE_WAIT_LOW`` until it has seen the
request low. The request synchronizer resets to 1 for this purpose, so the
core never mistakes its own reset value for a low request. The same request
is also cleared by the reset through ``u_core_rst_sync``, so the two measures
overlap. Either of them alone keeps a request held across the reset from
being executed.

``presetn_i`` is released through ``u_apb_rst_sync`` and resets the APB state
machine and the response registers only. ``req_q`` is left alone, so a launched
request is still executed and acknowledged, and the state machine retires it
before it launches the next one. The acknowledge and flag synchronizers are
reset by the raw ``presetn_i``, so they have settled two edges before the state
machine is released and cannot show their reset values to it.

Interrupts
----------

``irq_o`` is registered from the next state of ``IRQ_STATUS`` and
``IRQ_ENABLE`` (Interface specification, Register map, Interrupts).

Clock domain crossings
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Signal
     - Direction
     - Handling
   * - ``req_q``
     - to ``clk_i``
     - ``u_req_sync``, two flops, reset value 1
   * - ``ack_q``
     - to ``pclk_i``
     - ``u_ack_sync``, two flops
   * - ``core_live_q``
     - to ``pclk_i``
     - ``u_live_sync`` then ``u_down_sync``, four flops
   * - ``rst_ni``
     - to ``pclk_i``
     - ``u_core_rst_sync``
   * - ``addr_q``, ``write_q``, ``wdata_q``, ``strb_q``
     - to ``clk_i``
     - held by the handshake
   * - ``resp_rdata_q``, ``resp_err_q``
     - to ``pclk_i``
     - held by the handshake

The held buses are timed in the constraints by a maximum delay without clock
latencies (``set_max_delay -ignore_clock_latency``, the SDC form of a
datapath-only bound) on every path between the two clocks, one period of the
receiving clock in each direction:

* The payload leaves with ``req_q``, and the register file takes it on the
  third ``clk_i`` edge after ``req_q`` has reached ``u_req_sync``, so it has
  two ``clk_i`` periods. The bound is 2,500 ps, and the other period is left
  for the skew of the two clock trees.
* The response loads with ``ack_q``, and ``prdata_q`` and ``pslverr_q`` take
  it on the third ``pclk_i`` edge after ``ack_q`` has reached ``u_ack_sync``,
  so it has two ``pclk_i`` periods. The bound is 4,000 ps, one period at the
  highest APB clock of 250 MHz.

The same bounds hold the synchronizer inputs and the ``clk_i`` reset into
``u_core_rst_sync``. Hold and removal checks between the clocks are cut,
because the synchronizers and the handshake make them safe at any phase. With
the payload timed, the read path from ``addr_q`` through the decode and read
mux into ``resp_rdata_q`` is the longest of the unit.

Assertions
----------

* APB protocol seen from the slave: ``penable_i`` only with ``psel_i``, select
  and payload held until ``pready_o``, ``pready_o`` only in an access phase and
  for one cycle.
* Request side: no request over a high acknowledge, the request held until
  acknowledged, launches only when the handshake has settled.
* Acknowledge side: held while the request is high, released when it falls,
  only after the core is live. The payload is stable while the core works on
  it.
* Register file: no access while the window is busy, the store acknowledges
  only a pending request and the request is held until then, commands last one
  cycle, ``irq_o`` follows status and enable.
* A static check folds every register map constant against ``abt_pkg`` and the
  hard-wired decode (reset values inside their fields, strides, region
  alignment, ``irq_e`` positions, state and mode codes).

Cost
----

The unit has no multipliers and no memory macros. Of its flops, 1,344 hold
the THP shadow (96 taps of 14 bits), and the read path into ``resp_rdata_q``
is the longest. Its area, flip-flops and slack in ``make synth`` and its
layout by ``make pnr-regs`` are given in the README (Synthesis by unit,
Layout).

The table gives the slack of each bound of the Clock domain crossings
section after routing in ``make pnr-regs`` of c4b147a. The flow's report
gives only the worst path under a maximum delay, so the last two rows were
read from the routed database at the slow corner by hand. The constraints
there were those of this tree and the RTL of the unit differed only in the
reset value of ``GEAR_FFE``, but synthesis did not yet infer clock gates.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Check
     - Slack (ps)
     - Worst path
   * - payload, 2,500 ps bound
     - 915.7
     - ``addr_q`` through the read mux to ``resp_rdata_q``
   * - response, 4,000 ps bound
     - 3,774.7
     - ``resp_rdata_q`` to ``prdata_q`` (slow corner)
   * - clk_i reset into ``u_core_rst_sync``, 4,000 ps bound
     - 3,146.1
     - port ``rst_ni`` (slow corner)

Verification
------------

``dv/unit/regs/tb_abt_regs.sv`` runs the unit against a register model written
from the register map. The snapshot store is replaced by a model that answers
after 0 to 6 cycles and can be set to refuse. Each run has six epochs with a
new clock pair, ``Tc`` from 2.5 to 5 ns and ``Tp`` from 0.25 to 24 times
``Tc``. An epoch contains

* random reads and writes over every register, the tap arrays, the window and
  unmapped addresses, with random strobes, idle gaps and back-to-back accesses,
* changes of the status inputs, event pulses, held event levels, the THP armed
  flag and the store refusal between accesses,
* an event in the cycle of a clearing write, and out-of-range partition counts
  written whole and by byte,
* an access in the first cycle after a reset of each domain,
* a reset of each domain alone in each of six phases of an access (setup cycle,
  request pending, acknowledge high, return to zero, response, idle), each with
  a pulse of one cycle, a fraction of a cycle and several cycles, followed by
  an access as early as the bus allows.

The bench checks read data and error responses, the timing bounds of the
register map, ``cfg_o`` and ``thp_shadow_o`` against the model, the number of
command pulses, ``irq_o``, and that nothing of an interrupted write survives a
``clk_i`` reset. Phases that no reset reached make the run fail. After an APB
reset the interrupted write must have taken effect once or not at all.

``dv/unit/regs/test_regs_header.py`` compiles a program that includes
``sw/abt_regs.h`` with the system C compiler, prints every macro and evaluates
the address helpers, and compares the values with the localparams of
``abt_regs_pkg``. A constant missing on either side fails the test, as does a
package constant that is not a plain literal.

``make test`` runs the bench on seeds 1 and 2, on seed 3 with 20 epochs and
from a random start state on seed 7, and the header test. The runs of the
table below are those of bf0927f, the commit that added the unit.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Run
     - Result
   * - bench, seeds 1 to 9, 20 to 80 and 200 to 400, simulator
     - pass
   * - bench, 25 epochs, seeds 101 to 103
     - pass, about 11,500 accesses each
   * - bench from a random start state, seeds 7 to 11
     - pass
   * - bench under Verilator, seeds 1 to 8
     - pass
   * - header test
     - pass, 425 values compared
   * - line coverage of ``abt_regs`` and ``abt_regs_file``, seeds 1 to 3
     - every line but the unreachable defaults and the elaboration-time
       functions
   * - bench against faulty copies of the RTL, seeds 1 and 2
     - each caught: flag removed, flag ignored while waiting, event losing to
       the clear, event ignored, strobes ignored, partition check removed,
       armed check removed, window strobe check removed, tap sign extension
       removed, error data not zeroed (registers and window), ``IRQ_RAW``
       from the wrong source, request reset by the APB reset, acknowledge
       synchronizer reset to 1

The faulty copy with the request synchronizer reset to 0 passes, because the
reset also clears ``req_q``. That fault is equivalent while both measures stay
in place.

Under Verilator, ``disable iff`` is only evaluated at clock edges, so the
assertion macros add a flag there that marks a reset since the last edge. The
bench makes the same resets, shorter than a cycle included, under both
simulators.
