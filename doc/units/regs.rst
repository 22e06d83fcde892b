==============
Register block
==============

.. sectnum::

Design
======

The APB4 register block (``bmj_apb_regs``) holds the global page and one page per channel. The
register map, reset values, access types, error rules, commands and the outcomes of requests that
meet are those of the interface specification, section Registers. This document gives only the
internal timing and the choices that the specification leaves to the design.

The block is split into four modules and a package, listed below.

============================  ================================================================
Module                        Contents
============================  ================================================================
``bmj_apb_regs``              Transfer capture, global page, both interrupt pairs, response,
                              page select
``bmj_apb_regs_page``         One channel page: ``CTRL``, ``DISP``, read image, pending and
                              active sets, commands, status read, counters, estimator status
``bmj_apb_regs_shadow``       The shadow set of one channel page and its write rules
``bmj_apb_regs_counter``      One 32-bit saturating counter with its snapshot register
``bmj_apb_regs_pkg``          Offsets of the channel page registers
============================  ================================================================

The ports of ``bmj_apb_regs`` are listed below. The parameters are ``NUM_CHANNELS``,
``FFT_POINTS``, ``DISP_MAX`` and ``LATENCY``, which the top level sets to the build's values and to
``bmj_build_pkg::latency``. Types are those of ``bmj_pkg``.

==================  =====  =========================================  ========================================
Port                Dir    Type                                       Meaning
==================  =====  =========================================  ========================================
``clk``             in     ``logic``                                  Clock
``rst_n``           in     ``logic``                                  Synchronized global reset, active low
``sync_released``   in     ``logic``                                  High once ``rst_n`` is released, from the
                                                                      synchronizer's second last stage
``psel``            in     ``logic``                                  APB4 select
``penable``         in     ``logic``                                  APB4 enable
``pwrite``          in     ``logic``                                  APB4 write
``paddr``           in     ``logic [11:0]``                           APB4 address
``pwdata``          in     ``logic [31:0]``                           APB4 write data
``pstrb``           in     ``logic [3:0]``                            APB4 write strobes
``pprot``           in     ``logic [2:0]``                            APB4 protection, ignored
``prdata``          out    ``logic [31:0]``                           APB4 read data
``pready``          out    ``logic``                                  APB4 ready
``pslverr``         out    ``logic``                                  APB4 error
``irq``             out    ``logic``                                  Interrupt
``ch_in_reset``     in     ``logic [NUM_CHANNELS-1:0]``               Channel in reset, from its reset flop
``ch_boundary``     in     ``logic [NUM_CHANNELS-1:0]``               Last clock of a block at the channel
``ch_soft_reset``   out    ``logic [NUM_CHANNELS-1:0]``               ``CTRL.SOFT_RESET``
``ch_cfg``          out    ``ch_cfg_t [NUM_CHANNELS-1:0]``            Active configuration set
``ch_apply``        out    ``logic [NUM_CHANNELS-1:0]``               APPLY pulse
``ch_disp``         out    ``logic signed [NUM_CHANNELS-1:0][17:0]``  Clamped dispersion for the APPLY
``ch_mimo_reinit``  out    ``logic [NUM_CHANNELS-1:0]``               MIMO reinit pulse
``ch_sweep_start``  out    ``logic [NUM_CHANNELS-1:0]``               Sweep start pulse to the estimator
``ch_evt``          in     ``ch_evt_t [NUM_CHANNELS-1:0]``            Events of the clock, counted and flagged
``ch_stat``         in     ``ch_stat_t [NUM_CHANNELS-1:0]``           Status and estimator results, read live
==================  =====  =========================================  ========================================

Every output towards a channel (``ch_cfg``, ``ch_apply``, ``ch_disp``, ``ch_mimo_reinit``,
``ch_sweep_start``, ``ch_soft_reset``) comes straight from a flop, so no APB input reaches the
datapath except through a flop. The concurrent assertions are in the bound checker
``rtl/chk/bmj_apb_regs_chk.sv``.

Transfer timing
===============

Address, direction, write data and strobes are captured in flops in every clock in which ``psel``
is high. APB4 holds them stable from the setup phase, so the access phase decodes from these flops.
The capture flops are data flops without reset, so a transfer whose setup phase falls while
``rst_n`` is low still completes correctly in the first clock after the release.

The response signals are formed as follows.

===========  ========================================================================================
Signal       Logic in the access phase
===========  ========================================================================================
``prdata``   Combinational from the capture flops and register state, never from an APB input. A read
             returns the register as it stands in the clock in which the transfer completes.
``pready``   ``sync_released`` and not a held COMMIT. The hold term uses ``psel``, ``penable``, the
             channel's ``ch_boundary`` and ``ch_in_reset`` combinationally.
``pslverr``  ``psel`` and ``penable`` and ``pready`` and the decoded error. The error term uses the
             channel's ``ch_in_reset`` of the completing clock, so an access in the first clock after
             a channel reset ends is accepted.
===========  ========================================================================================

The reset synchronizer of the top level (``bmj_rst_sync``) has two last stages that sample its first
stage side by side. One drives ``rst_n``, which reaches only the reset pins of the block's flops.
The other, kept apart from it in synthesis, drives ``sync_released``, whose only load is
``pready``. Both are cleared at once when the global reset asserts and rise at the same edge, so
``pready`` is low exactly while the block is in reset, as the interface specification requires,
and the port is formed from a flop and never from the reset net. The two stages can differ only
when the first stage stays metastable for a whole clock, which is the synchronizer's own failure
case.

A register write takes effect at the rising edge that ends its access phase, so the next transfer
reads the new value. The global registers ``ID``, ``VERSION``, ``BUILD``, ``DISP_MAX`` and
``LATENCY`` are constants of the build.

COMMIT and block boundary
=========================

A COMMIT that completes in clock ``t`` loads the pending set at the edge that ends ``t``. The pending
set is copied into the active set (``ch_cfg``) at the end of the first later clock in which
``ch_boundary`` or ``ch_in_reset`` of the channel is high, so a set goes live with the first word of
a block or while the channel is in reset. A COMMIT that completes in a clock with ``ch_boundary`` high
still goes through the pending set and takes effect at the following boundary. The shadows are not
involved after the COMMIT, so a later shadow write never reaches that set.

The backpropagation settings (``DBP_CTRL``, ``DBP_XI`` and the five ``DBP_TAP`` registers) are the
field ``dbp`` of the same shadow set, so they take exactly this path and reach ``ch_cfg.dbp`` only
at the boundary that applies their COMMIT. Like the other shadows they are reset by ``rst_n`` and
kept through a channel reset. ``DBP_XI`` reads sign-extended from its 18 bits. Each tap is a 16-bit
field that reads back as written, so the upper half of ``DBP_TAP8`` reads zero.

The pilot settings (``PILOT_CTRL`` and the eight ``PILOT_SEQ`` registers), ``CMA_RADIUS`` and
``FOE_CTRL.RING_SELECT`` are the fields ``pilot``, ``mimo_cma_radius`` and ``foe_ring_select`` of
the same shadow set and take the same path to ``ch_cfg``. The rules of ``PILOT_CTRL`` are applied
in the shadow write. A written ``SPACING`` of 3 is stored as 2, and the stored ``HALF_WINDOW`` is
the smaller of the merged field and ``128 / P - 1`` for the spacing that is stored by the same
write. The merged field is the written byte where ``pstrb`` selects it and the stored byte
elsewhere, so a write of byte 0 alone can lower the stored ``HALF_WINDOW``. ``THRESHOLD`` takes
every value of its four bits. The pending and active sets copy the shadow unchanged, so COMMIT has
no clamp of its own, and a read of ``PILOT_CTRL`` always returns the value that the next COMMIT
applies. Symbol word ``r`` of a sequence is bits ``32 r + 31`` to ``32 r`` of ``seq_x`` or
``seq_y``.

A COMMIT written while a set is pending is held with ``pready`` low until a clock in which
``ch_boundary`` is high, and it completes in that clock. At the same edge the old pending set
becomes active and the shadows become the new pending set. With one boundary every ``P`` clocks the
hold lasts at most ``P - 2`` clocks, because the first COMMIT and the setup phase of the second take
two clocks. The large build therefore waits 0, 1 or 2 clocks and the small build never waits.

If the channel enters reset while a COMMIT is held, that COMMIT completes with ``pslverr`` in the
first clock in which ``ch_in_reset`` is high and has no effect. In the same clock the pending set
moves into the active set. ``STATUS.COMMIT_PENDING`` is low after that move, so it reads zero after
the release.

The following table gives the timing of the other commands and of ``CTRL``.

====================  =================================================================================
Output                Timing
====================  =================================================================================
``ch_apply``          High for one clock, the clock after the ``CMD`` write completes
``ch_disp``           Loaded with the clamped ``DISP`` at the same edge as ``ch_apply`` rises. Kept
                      through a channel reset and cleared by ``rst_n``.
``ch_mimo_reinit``    High for one clock, the clock after the ``CMD`` write completes
``ch_sweep_start``    High for one clock, the clock after the ``CMD`` write completes
``ch_soft_reset``     ``CTRL.SOFT_RESET``, changing at the edge that ends the ``CTRL`` write
====================  =================================================================================

Statistics
==========

Every counter is 32 bits wide and saturates at ``0xFFFFFFFF``. Its increment per clock is one for
the single-bit events, up to 255 for ``slips`` and up to 511 for ``fec_sats``. An event is counted at
the edge that ends the clock in which it is presented. A SNAPSHOT that completes in clock ``t``
copies the count as it stands in ``t``, which holds the events up to ``t - 1``. With ``CLEAR`` the
counter restarts from the increment of clock ``t``. ``CLEAR`` without ``SNAPSHOT`` clears the counters
in the same way and leaves the snapshot registers as they are.

Counters and snapshots are held at zero in every clock in which ``ch_in_reset`` is high. Events
presented while the channel is in reset are ignored by the counters and by both interrupt status
registers.

``DBP_SATS`` is the eighth counter of a page. It adds one for every clock in which
``ch_evt.dbp_sat`` is high, and its snapshot sits at ``0x7C``, the last slot of the snapshot range,
so the eight snapshots are read by one 3-bit index.

``PILOT_ERRORS`` and ``LOCK_LOSSES`` are the ninth and tenth counters, with increments of up to 8
from ``ch_evt.pilot_errors`` and up to 2 from ``ch_evt.pilot_losses``. Their snapshots at ``0xC0``
and ``0xC4`` lie outside the range of the 3-bit index and are decoded on their own. SNAPSHOT and
CLEAR act on all ten counters in the same clock, and a channel reset holds all ten at zero.

``PILOT_STATUS`` is read live from ``ch_stat.pilot``, like the other status registers, and a read
while the channel is in reset completes with ``pslverr``.

Interrupt
=========

An event sets its ``IRQ_STATUS`` bit at the edge that ends the clock of the event. ``irq`` is high
while any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``. It is formed combinationally from
those flops, so it rises one clock after the event. A write-one-to-clear uses only the bytes that
``pstrb`` selects, and a new event of the same bit in the same clock keeps the bit set. A channel
reset does not clear ``IRQ_STATUS``.

Only the bits ``8c + e`` of channels that the build has, with ``e`` from 0 to 7, exist in
``IRQ_STATUS`` and ``IRQ_ENABLE``. The bits of absent channels read zero and ignore writes. The small
build therefore has ``IRQ_ENABLE`` bits ``0x0000FFFF`` and the large build ``0xFFFFFFFF``. Event 7
is the estimator's ``est_done`` pulse.

``IRQ2_STATUS`` and ``IRQ2_ENABLE`` are a second pair built the same way, with the same set, clear
and strobe rules, and with events 0 to 2 defined. Event 0 is ``ch_evt.dbp_sat``, event 1
``ch_evt.pilot_lock`` and event 2 a nonzero ``ch_evt.pilot_losses``. Their writable bits are
``0x00000707`` in the small build and ``0x07070707`` in the large build. ``irq`` is high while
any bit is set in both registers of either pair, each pair formed from its own flops.

Estimator status
================

The shared estimator drives ``ch_stat.est_busy`` and the six results (``est_disp``, ``est_cost``,
``est_freq``, ``est_cycles``, ``est_fft_ovf``, ``est_ifft_ovf``) as live values and holds the
results between sweeps. The page reads them without a register of its own, so ``EST_STATUS.BUSY``
and the result registers follow the estimator in the clock of the read. ``EST_DISP`` and
``EST_FREQ`` are sign-extended from 18 and 16 bits. ``EST_OVF`` is the two saturation counts side
by side, and ``EST_STATUS.FFT_OVF`` and ``IFFT_OVF`` are the OR of the bits of each count, so a
write of ones to them changes nothing.

``EST_STATUS.START_ERROR`` is the only state that the page keeps for the estimator. It is a flop
that is set at the edge that ends a clock with ``ch_evt.est_start_error`` high, and cleared at the
edge that ends a completed write to ``EST_STATUS`` with ``pstrb[0]`` and bit 1 set. A new error in
the clock of that write wins, so the bit stays set. The flop is cleared by ``rst_n`` only. A channel
reset keeps it, and an error reported while the channel is in reset is ignored.

A read of ``EST_STATUS`` returns the flop ORed with an error reported in the same clock. The
estimator reports a refused start two clocks after the ``CMD`` write completes, which is the access
phase of the next transfer, so a read issued straight after a refused ``SWEEP_START`` already sees
``START_ERROR``. ``BUSY`` rises in the same clock, so that read also sees ``BUSY`` after an accepted
start.

Decisions
=========

The following table lists the choices made where the interface specification is silent.

==============================================  ================================================
Case                                            Outcome
==============================================  ================================================
``paddr[1:0]`` not zero                         ``pslverr``, no effect
Write with ``pstrb`` zero to a read-only or     ``pslverr``
unmapped address
Write with ``pstrb`` zero to ``CMD`` of a       ``pslverr``
channel in reset
Read of ``CMD`` of a channel in reset           Zero, no error
``FFT_SHIFT`` and ``IFFT_SHIFT`` bits above     Stored and passed on in every build
``log2(FFT_POINTS)``
``FORCE_MU`` read                               12-bit field, not sign-extended
``FORCE_MODE`` value 3                          Stored and passed on unchanged
``CLEAR`` without ``SNAPSHOT``                  Clears the counters
Event while the channel is in reset             Not counted, no status bit
Write to ``EST_STATUS`` of a channel in reset   ``pslverr``, ``START_ERROR`` unchanged
``START_ERROR`` read in the clock of a new      Reads one
estimator error
``SWEEP_START`` completing in the last clock    Accepted. The pulse reaches the estimator in
before the channel enters reset                 the first clock of the reset, which drops it.
COMMIT in a clock with ``ch_boundary`` high     Pending until the next boundary
==============================================  ================================================

Verification
============

The register header (``include/bmj_cde_regs.h``) is compared with the register tables of the
interface specification by ``dv/unit/regs/check_header.py``. It checks every offset, access type,
reset value (both builds where the table says build), field shift and mask, named field value, the
page and interrupt bit macros and the event numbers of both interrupt tables, and fails on any missing, extra or
different constant and on any line of the header it cannot parse. It does not check the interrupt
event names, which the specification gives only as descriptions. It writes the header constants as
a SystemVerilog include, which the testbench uses for every address, reset value and field.

``dv/unit/regs/check_ready.ys``, which ``run.sh`` runs before the simulations, reads the block
at the large build's sizes with the open synthesis tool, flattens it and checks its structure. The
reset must reach flops, no path of gates may lead from ``rst_n`` to ``pready``, and one must lead
from ``sync_released`` to ``pready``. The check failed on the block as it was before
``sync_released`` was added, where ``pready`` took ``rst_n`` through an AND gate. The bound checker
asserts that ``sync_released`` equals ``rst_n`` at every change of either, which checks the top
level's wiring whenever the top-level testbench runs. The unit testbenches drive both ports from
one signal, so the behaviour they check is the same as before.

The unit testbench (``dv/unit/regs``) is class based. A model written from the interface
specification steps once per clock from the sampled inputs and checks every output of the block in
every clock: ``ch_cfg``, ``ch_disp``, ``ch_apply``, ``ch_mimo_reinit``, ``ch_sweep_start``,
``ch_soft_reset``, ``irq``, ``pready`` in every access phase, and ``pslverr`` and read data of every
transfer. The agents emulate the channel reset flop (pin request or ``CTRL.SOFT_RESET``), a block
counter for ``ch_boundary`` with a period of four or one clock, random or fixed events and random
status. The directed tests cover reset values, access types and byte strobes, every word address of
the map, each command and status read during a channel reset, accesses in the first clock after a
channel reset and after ``rst_n``, held COMMITs at every block phase, COMMIT pending or held as the
channel enters reset, SNAPSHOT with and without CLEAR against an event in every clock, saturation,
and the interrupt. An estimator stand-in in the agents (busy from a start to its result, an error
for a start while busy, each one clock after the pulse it answers) drives the estimator test:
``BUSY`` and ``START_ERROR`` on the transfer right after each ``SWEEP_START``, event 7 and the four
results, a ``START_ERROR`` clear meeting an error in its access phase only, ``SWEEP_START`` and
``EST_STATUS`` writes refused during a channel reset, ``START_ERROR`` kept through a channel reset,
errors and event 7 ignored during one, and ``START_ERROR`` cleared by ``rst_n``. A second estimator
test runs five sweeps per channel with set saturation counts (one count zero, the other zero, both
at the extremes, random, and both zero) and reads ``EST_OVF`` and ``EST_STATUS`` after each, the
previous values while the next sweep runs, both after a write of ones, and both kept through a
channel reset, with ``EST_OVF`` refused during one. ``SWEEP_START`` and the ``EST_STATUS`` and
``EST_DISP`` reads are also among the accesses in the first clock after a channel reset. Saturation
is reached by forcing every counter to ``0xFFFFFFFC`` from the testbench and then presenting
full-rate events. A random sequence of 3000 transfers with channel resets, soft resets and global
resets in mid-transfer follows. ``run.sh`` runs three seeds in each build. Error responses include
the map scans and the refused accesses to channels in reset.

Further directed tests time requests that meet (``bmj_regs_tb_tests_meet.svh``). Each states its
expected outcome in the test, beside the model's check of every clock, and these checks are
counted apart. The tests are listed below.

* A write with all strobes low goes to every word address of the 4 KB space and to 32 addresses
  off the word grid. It must be refused exactly where the address is unmapped, read-only or off
  the grid, a ``CMD`` write must issue nothing, and every stored register must read back unchanged.
* Each command (APPLY beyond the dispersion range, MIMO_REINIT, SWEEP_START, SNAPSHOT with CLEAR,
  and all four with COMMIT) completes in the last clock before a channel reset, on every channel.
  It must complete without wait or error, and its pulses must appear for one clock in the first
  clock of the reset. After the release the clamped ``ch_disp`` is kept, the COMMIT is live with
  ``COMMIT_PENDING`` low, and the snapshot registers read zero.
* A write of ones to ``IRQ_STATUS`` must clear the bits of events in its setup phase and leave set
  those of events in its access phase or in the clock after it, for every bit.
* APPLY and COMMIT of a new ``CD_BAND`` edge in one write, at every block phase, must issue the
  APPLY with the active edge. An APPLY after ``COMMIT_PENDING`` falls must see the new edge.
* A COMMIT held when ``rst_n`` asserts must complete with ``pslverr`` and leave the reset
  configuration. Transfers whose setup phase falls in ``rst_n`` complete in the first clock after
  it without wait, with an APPLY and a status read refused, because the channels are still in
  reset, and a configuration read accepted.
* SNAPSHOT with CLEAR and a later SNAPSHOT meet constant events on every counter of every channel,
  and each snapshot must equal the increment times the clocks between the two.
* ``IRQ_STATUS`` and ``IRQ_ENABLE`` must be kept through a reset of each channel, with ``irq``
  following them.

Directed tests of the backpropagation settings and the second interrupt pair
(``bmj_regs_tb_tests_dbp.svh``) state their expected outcomes in the same way and are counted
apart. They are listed below.

* After ``rst_n``, ``IRQ2_STATUS``, ``IRQ2_ENABLE``, the seven settings registers and ``DBP_SATS``
  of every channel must read their reset values, and ``ch_cfg.dbp`` must hold the settings that
  those values give. The same holds after a second ``rst_n`` that follows other values.
* ``DBP_XI`` must read sign-extended for a negative and a positive value and after a write of its
  byte 2 alone. The upper half of ``DBP_TAP8`` must read zero, a strobed write of ``DBP_TAP45``
  must change one byte, ``DBP_CTRL`` must keep only ``EN``, and a write to ``DBP_SATS`` must be
  refused. The writable bits of ``IRQ2_ENABLE`` must be bit 0 of each channel's byte.
* Random settings written before a channel reset, and one written during it, must read back after
  it.
* Random settings written without COMMIT must not reach ``ch_cfg.dbp``. After a COMMIT at every
  block phase, with a ``DBP_XI`` write right behind it, ``ch_cfg.dbp`` must change at most once,
  only at the end of a clock with ``ch_boundary`` high, and then hold the committed values.
* Events of the first pair must leave ``IRQ2_STATUS`` clear. A ``dbp_sat`` event of each channel
  must set only its ``IRQ2_STATUS`` bit and raise ``irq`` through ``IRQ2_ENABLE`` alone, with
  ``IRQ_ENABLE`` all ones and ``IRQ_STATUS`` clear. Disabling the bit must drop ``irq``, and the
  clear must act on written ones in strobed bytes only.
* A write of ones to ``IRQ2_STATUS`` must clear an event of its setup phase and keep one of its
  access phase or of the clock after.
* ``dbp_sat`` events while a channel is in reset must set no bit and count nothing.
  ``IRQ2_STATUS`` and ``IRQ2_ENABLE`` must be kept through a reset of each channel, with ``irq``
  following them.
* ``DBP_SATS`` must count a constant event between a SNAPSHOT with CLEAR and two later SNAPSHOTs to
  the clock, keep its snapshot between them, and read zero after a channel reset.

``DBP_SATS`` also takes part in every test above that covers all counters (SNAPSHOT and CLEAR
against events, saturation from a preload and the event burst), and the random sequence writes the
settings registers and both interrupt pairs.

The command, band-edge, ``rst_n`` and settings COMMIT tests run at both block periods. Three planted faults that
these tests catch are listed in the top-level verification plan (Bermejo-CDE top-level
verification plan, section Planted faults).

The pilot registers, ``CMA_RADIUS``, ``FOE_CTRL.RING_SELECT``, the two pilot counters and
events 1 and 2 of the second pair were added after the runs, faults and implementation figures
below. The testbench model does not know them yet and fails on every seed, taking their addresses
as unmapped, and none of the figures below covers them.

The following table gives the results of one run of ``dv/unit/regs/run.sh``, which
``make unit-regs`` runs as part of ``make test``. The header check runs there too, as the check
``regs-header``.

============  ======  ===========  ===========  ==========  =========  ===============  ===========  ======
Build         Seed    Checks       Meet checks  DBP checks  Transfers  Error responses  Held clocks  Result
============  ======  ===========  ===========  ==========  =========  ===============  ===========  ======
Large         1       658,023      1,712        375         10,578     4,464            7            Pass
Large         2       661,111      1,712        375         10,578     4,506            5            Pass
Large         3       659,957      1,712        375         10,578     4,415            7            Pass
Small         1       280,475      1,394        157         8,433      4,407            0            Pass
Small         2       278,289      1,394        157         8,418      4,362            0            Pass
Small         3       277,998      1,394        157         8,416      4,426            0            Pass
============  ======  ===========  ===========  ==========  =========  ===============  ===========  ======

The zero-strobe scan refuses 923 of the 1024 word addresses in the large build and 971 in the
small build.

The same testbench passes in the second simulator of the flow (Bermejo-CDE tool set), also with a
random two-state start of the block's flops. With the estimator registers it was run there for the
large build, seed 1, and for the small build, seed 2, with a random two-state start, and both passed
with the counts of the Verilator runs of that tree. Those runs were made before the tests of
requests that meet were added. Since then it has run there only with the register block as a
netlist, and passed (Bermejo-CDE tool set, section Netlist simulation). A run there with
``+burst=8405100`` presents 511 saturated soft components per clock on every channel for 8,405,100
clocks and reads ``FEC_SATS`` as ``0xFFFFFFFF`` with no preload. That run is not part of
``run.sh`` because it takes about two minutes in Verilator.

Eighteen one-line faults were put into a copy of the RTL (snapshot timing, saturation,
clear, interrupt clear priority and strobes, pending set at reset entry, hold condition, status error
in reset, event gating, clamp, ``pready`` in reset, enable mask, a field position, a shadow write
leaking into the pending set, byte strobes, the out-of-build page error, sign extension and command
decode). The large build, seed 1, failed on each. A nineteenth fault, which reloaded the pending set
from the old shadows on every shadow write, passed. It cannot be observed, because at most one
transfer completes between a COMMIT and the next boundary and its reload copies the unchanged
shadows. Those faults were run before the estimator registers were added and have not been
repeated since.

Twelve further one-line faults in the estimator logic were run the same way: the ``START_ERROR``
clear winning over a new error, the flag cleared by a channel reset, errors taken during a channel
reset, the clear on the wrong bit, the same-clock error left out of the read, ``EST_STATUS`` accepted
during a channel reset, event 7 left unwired, the interrupt masks kept at seven events, a
``SWEEP_START`` pulse that holds, one issued by a write to any register, and the sign extension of
``EST_DISP`` and ``EST_FREQ``. Each fails the large build, seed 1. The first of them passed until
the clear-meets-error test presented the error in the access phase only, and the test was changed
to do so.

Eight one-line faults in the backpropagation registers and the second interrupt pair were run the
same way: the ``IRQ2_STATUS`` clear winning over a new event, ``irq`` formed from the first pair
alone, ``dbp_sat`` flagged while the channel is in reset, ``DBP_XI`` read without sign extension,
``DBP_SATS`` counting another event, ``TAP8`` written into ``TAP7``, ``IRQ2_ENABLE`` masked with
the first pair's bits, and the settings sent to ``ch_cfg.dbp`` from the shadows instead of the
active set. Each fails the large build, seed 1, the last through the checker's assertion that
``ch_cfg`` changes only after a boundary or in reset.

The model and the RTL come from one reading of the specification, so a misreading of it
that both share would not be found here.

The block with the backpropagation registers, the second interrupt pair and ``sync_released`` is
synthesized and timed at the large build's sizes (``make synth``, row ``regs``), with 38,752 cells,
924.5 ps of setup slack at the slow corner and 35.1 ps of hold slack at the fast corner. It is laid
out (``make pnr``, row ``regs``) with 48,312 routed cells, no routing or rule fault, 590.5 ps of
setup and 75.1 ps of hold slack at the slow corner and 1,193.2 ps and 31.6 ps at the fast corner,
and the routed netlist is proved equal to the RTL. Its synthesized netlist passes the unit
testbench at seed 1 of each build and the reset check (``make gls-tb`` with
``GLS_TESTBENCHES=regs GLS_SEEDS=1``), and leaves a reset from unknown state with every control
output known (``make gls-units`` with ``GLS_UNITS=regs``). The other seeds of the netlist
simulation were last run, and passed, before the tests of requests that meet were added. The
figures are in the tool set document (Bermejo-CDE tool set, sections Synthesis and timing, Layout
and Netlist simulation).
