===============================
Bermejo-CDE formal verification
===============================

.. sectnum::

Design
======

Six SymbiYosys harnesses prove, at small sizes, the properties that simulation misses most
easily: that a coefficient bank swaps only at a block boundary, that no sample is dropped or
duplicated across a swap, that an estimator grant arrives within its bound, that the disabled
backpropagation and pilot units are exact delays of their inputs, and that the register-file
delay inside the pilot unit is an exact delay. Each harness sits in its own folder under
``dv/formal`` with one ``.sby`` file, whose task list names every task of the harness.
``dv/formal/run.sh BUILD_DIR`` runs the harnesses one after another. It runs all tasks of a
harness in one SymbiYosys call, because the tasks share one status database, with at most
``FORMAL_JOBS`` solver processes at a time (2 by default). It prints one line per task with its
kind and run time and the count of tasks that passed, and exits non-zero if any task fails, is
undecided or does not finish. A folder without exactly one ``.sby`` file fails, and so does a run
that finds no task. A harness that runs past ``FORMAL_TIMEOUT`` seconds (900 by default) is
stopped, and its unfinished tasks fail. ``make formal`` calls it.

The Yosys front end reads SystemVerilog through its built-in slang reader. Its proofs take
immediate assertions only, so the harnesses state their properties as immediate assertions on
registered observers. Every property is checked in every clock out of reset after the first
clock, which the harnesses spend in reset. Section Concurrent assertions lists the concurrent SVA
in the bound checkers of ``rtl/chk`` that carry the same properties in every simulation.

Every proof task but one is unbounded. The pilot harness is a bounded model check, which passes
when no assertion fails in any run of its depth in clocks from reset and says nothing of later
clocks. PDR is property-directed
reachability, which ends with an inductive invariant and needs no depth. A k-induction proof
passes only if no assertion fails in the first k clocks from reset (the base case) and every run
of k clocks that satisfies the assertions is followed by a clock that satisfies them too (the
induction step), so its depth is the k of the table. A cover task passes when every cover
statement of the harness is reached within its depth, which shows that the assumptions still
allow the behaviour that the proof is about. A task that ends undecided or by time-out is
reported as a failure.

Proofs
======

The following table lists every task that ``make formal`` runs, with the engine and depth of its
``.sby`` file.

===========  ==========  ==========================================  ===========  =========================================
Harness      Task        Property                                    Size         Kind
===========  ==========  ==========================================  ===========  =========================================
cd           prove       Swap only at a block boundary, bank         256 points   Unbounded (PDR, ``abc pdr``)
                         ownership
cd           cover       A swap is reached                           256 points   Cover, depth 40 (``smtbmc``)
cd_swap      prove256    No word dropped, repeated, reordered or     256 points   Unbounded (k-induction, k = 8,
                         late across a swap                                       ``smtbmc yices``)
cd_swap      prove1024   The same, blocks of four clock words        1024 points  Unbounded (k-induction, k = 8,
                                                                                  ``smtbmc yices``)
cd_swap      cover256    A swap block right behind a checked word    256 points   Cover, depth 25 (``smtbmc yices``)
cd_swap      cover1024   The same                                    1024 points  Cover, depth 72 (``smtbmc yices``)
est          prove2      Scheduler grant bound                       2 channels   Unbounded (PDR, ``abc pdr``)
est          prove3      Scheduler grant bound                       3 channels   Unbounded (PDR, ``abc pdr``)
est          prove4      Scheduler grant bound                       4 channels   Unbounded (PDR, ``abc pdr``)
est          cover       A full wait, a full drain and a grant       3 channels   Cover, depth 40 (``smtbmc``)
                         after every other channel are reached
est          cover4      The same                                    4 channels   Cover, depth 50 (``smtbmc``)
dbp          prove       Disabled unit is an exact delay, sideband   8 samples    Unbounded (k-induction, k = 2,
                         delayed by ``LAT_DBP``                                   ``smtbmc yices``)
dbp          cover       A disabled word between enabled ones, and   8 samples    Cover, depth 17 (``smtbmc yices``)
                         a saturation event
pilot        bmc         Disabled unit is an exact delay, sideband   2 of 64      Bounded, depth 28 (``smtbmc yices``)
                         delayed by ``LAT_PILOT``, no description    symbols
pilot        cover       A disabled word behind enabled ones, and a  2 of 64      Cover, depth 28 (``smtbmc yices``)
                         valid disabled word                         symbols
pilot_delay  prove       Data delay is an exact delay of 18 clocks   769 bits     Unbounded (k-induction, k = 24,
                         for every word that entered out of reset                 ``smtbmc yices``)
pilot_delay  prove5120   The same                                    5,120 bits   Unbounded (k-induction, k = 20,
                                                                                  ``smtbmc yices``)
pilot_delay  cover       A compared word, and one after a reset in   769 bits     Cover, depth 24 (``smtbmc yices``)
                         mid-run
===========  ==========  ==========================================  ===========  =========================================

Bank swap at a block boundary
=============================

The harness drives ``bmj_cd_coef`` and ``bmj_cd_mult`` of the small build together, with APPLY,
the dispersion value, the band edge, the valid and first marks and the reset free after a first
clock in reset. It proves, in every clock out of reset, that:

* ``out_taken`` is high only in the clock after ``in_first`` was high;
* ``out_bank_swap`` is high only with ``out_first``;
* no write goes to the bank being read, where the active bank is tracked from ``out_taken`` and a
  take hands the shadow bank to the reader in its own clock;
* no write is made while ``out_ready`` is high;
* ``out_ready`` stays high from one clock to the next unless it was taken;
* ``out_taken`` is high only while ``out_ready`` is high.

The cover task reaches a take of a bank that waited for at least one clock. The data lanes are
tied to zero. The large build is not proved by this harness.

Word conservation across a swap
===============================

Formulation
-----------

The harness drives ``bmj_cd_mult`` alone. Four lanes of each polarization (0, 1, 2 and 255, which
read the first and the last write step) carry a free 2-bit signed tag in both I and Q on every
clock, and the other lanes are held at zero. The bank write port is free under the assumptions of
section 4.2, and each written entry is a free choice of the four units 1, -j, -1 and j. A unit
multiplies exactly under the unit's rounding, so the expected output of a word is its own tag
rotated by the unit of the bank entry that its block must read.

A reference written from the unit's specification runs beside the multiplier. It tracks the block
position of each input word, swaps its own bank pair when a first word finds a complete bank
waiting, keeps a copy of every tagged entry as written, and delays its expected words by
``LAT_CD_MULT`` (5) clocks. Its marks are reset with the multiplier, so words in flight at a reset
are expected to leave unmarked. The harness asserts, on every clock out of reset, that:

* ``out_taken`` is high exactly when a first word finds a complete bank waiting;
* ``out_valid``, ``out_first`` and ``out_bank_swap`` equal the reference's, 5 clocks after the
  word entered, and ``out_bank_valid`` says whether the leaving block uses a generated bank;
* every tagged sample of a word inside a block equals its own tag times the unit of the bank and
  entry that its block must read.

The tags are free on every clock, so any output other than the input word of exactly 5 clocks
earlier differs from the reference on some trace. A dropped, repeated, reordered or late word
therefore fails the proof, and so does a word of the swap block that reads the old bank, or a
word that reads another entry. Both block sizes are proved. In the 1024-point task a block is
four clock words, so a bank that completes in mid-block is among the cases proved.

Helper assertions tie the reference to the multiplier's state so that the proof closes by
induction: the active bank and its valid flag equal the reference's, the block position equals
the multiplier's clock counter, and each tagged bank entry that has been written equals the
reference's copy. They are proved with the rest.

Assumptions
-----------

The following table lists the assumptions on the inputs.

======================================================  ===============================================
Assumption                                              Source
======================================================  ===============================================
The first clock is in reset, and reset is free after    Every reset sequence is allowed
No write and no offer (``in_ready``) during reset       Generator reset
Writes come in step order from step 0, and a restart    Generator (Dispersion compensation unit,
may begin at step 0 at any time                         section 5)
A bank is offered only after its last step has been     ``out_ready`` rises the clock after the last
written since the last swap or reset                    write
No write while the bank is offered                      Bank write port rules
The offer holds until it is taken                       Bank write port rules
``in_valid`` and ``in_first`` are free                  Blocks may be cut short or spaced by idle words
======================================================  ===============================================

The last two rows of the generator's behaviour are proved on ``bmj_cd_coef`` by the bank swap
harness. That harness checks nothing in reset, so the second row rests on the generator's
asynchronous reset of its state and of its write valid marks, not on a proof. Writing in step
order and offering only a complete bank are not proved formally. The unit testbench gives
evidence for them, because every bank that it dumps equals the model bit for bit, but it has no
check on the write sequence itself.

What it leaves out
------------------

The data of the 504 untagged lanes and of words outside a block (more than ``BLOCK_CLOCKS``
words after the last first mark) is not compared. General coefficients, the rounding and the
saturation of the product are not proved, and neither is ``out_disp_active``. These are checked
by the unit testbench and by the bound checker in simulation.

Scheduler grant bound
=====================

The harness proves ``bmj_est_sched`` with two, three and four channels, a drain
(``DRAIN_CLOCKS``) of 4 clocks and sweeps of at most ``S`` = 6 clocks. The four-channel task is the
channel count of the large build. The sweep is abstracted: a model of the engine ends it at any
clock from 1 to 6 clocks after its start, chosen freely, so every order of sweep ends and channel
resets within that length is covered, but the build's sweep of about 102,000 clocks (small) or
243,000 clocks (large) and its drain of 61 or 89 clocks are not. A model of the capture
controllers raises a request only out of reset and holds it until the grant or the channel's
reset. Requests, channel resets and early sweep ends are free. It proves, in every clock out of
reset, that:

* at most one channel holds the grant;
* an abort comes only while the granted channel is in reset;
* the scheduler drains only while it holds a grant;
* a sweep starts only with a grant that was not held in the clock before;
* a grant is released within ``DRAIN_CLOCKS + 1`` clocks of an abort;
* a waiting channel sees at most ``NUM_CHANNELS - 1`` other sweeps start;
* a waiting channel waits at most ``(NUM_CHANNELS - 1) * (S + DRAIN_CLOCKS + 2) + 1`` clocks
  (13 with two channels, 25 with three, 37 with four);
* a new grant goes only to a channel that requested in the clock before and was not in reset then;
* a grant never passes from one channel to another without a clock with no grant between them;
* grants follow round-robin order. A reference pointer in the harness holds the channel after the
  last one granted, channel 0 after ``rst_n``, and a new grant is refused when a channel met
  before the granted one, going round from that pointer, was requesting and out of reset in the
  decision clock.

A waiting channel counts the sweeps that start while its request is high, so a sweep that is
aborted counts as one of its ``NUM_CHANNELS - 1``. The cover tasks reach, with three and with
four channels, a channel that waits the whole clock bound (at step 31 and 43), a grant held for
the whole drain after an abort, and a grant to channel 0 after exactly ``NUM_CHANNELS - 1`` other
sweeps.

Each proof was shown to fail on a fault planted in a copy of the scheduler. These are deliberate
test bugs, and neither is in the product. The following table lists them with the assertion that
failed in ``prove2``, ``prove3`` and ``prove4``.

===============================  ============================================  ==================================
Fault (copy of the RTL)          Change                                        Outcome of each task
===============================  ============================================  ==================================
Round robin from channel 0       ``bmj_est_sched`` sets its pointer to 0 at    Failed, round-robin order at step
                                 every grant                                   7. With the order assertion taken
                                                                               out of the copy's harness,
                                                                               ``prove4`` failed on the count of
                                                                               other sweeps.
Reset channel picked             ``bmj_est_sched`` leaves the channel's reset  Failed, grant to a channel in
                                 out of the eligible set                       reset at step 3
===============================  ============================================  ==================================

Backpropagation bypass
======================

The harness drives ``bmj_dbp`` with ``SAMPLES`` = 8, the smallest width the unit allows, with the
samples, the sideband, the settings (enable, ``XI`` and the taps) and the reset all free after a
first clock in reset. The enable is free on every word, so disabled words meet enabled ones in
every order. A reference delay line holds the inputs of the last ``LAT_DBP`` (14) clocks and a
count of the clocks since the last reset. In every clock out of reset in which the count has
reached 14, the harness asserts that:

* ``out_side`` equals the sideband of 14 clocks earlier;
* if the word that entered 14 clocks earlier had its enable clear, ``out_x`` and ``out_y`` equal
  that word's samples bit for bit and ``out_sat`` is low.

Helper assertions carry the proof through the pipeline one stage at a time, so that induction
closes with k = 2. They state that the unit's enable pipeline equals the enable of each word since
the last reset, that the sideband and the samples beside the phase equal the reference line, and
that for a disabled word the table angle is zero, the cosine and sine are 16384 and 0, the
rotation products are the samples shifted left by 14 and zero, and the rounded sums are the
samples. They are proved with the rest. A reset clears the enable of every word up to the phase
stage, so the words in flight at a reset leave unchanged, and the harness expects exactly that.

The cover task reaches a disabled word leaving between two enabled words and a saturation event.
A copy of the unit in which the disabled words kept their phase (a deliberate test bug, not in
the product) failed the proof, and a bounded run to depth 18 on that copy gave a trace from reset
in which the table angle of a disabled word is not zero at clock 2.
The filter, the mean and the phase of enabled words are not compared with any reference. They
are checked by the unit testbench. The width of 128 samples is not proved.

Pilot bypass
============

The unit has no width parameter, so the harness drives ``bmj_pilot`` at its 64 symbols per
polarization and keeps the check small in another way. Symbols 0 and 63 of both polarizations and
their phases are free, and the other 62 symbols and phases are tied to zero, so that synthesis
removes most of the datapath. The sideband, every field of the settings and the reset are free
after a first clock in reset. The proof task holds the enable of every word
clear, and the cover task leaves it free. A reference delay line holds the inputs of the last
``LAT_PILOT`` (24) clocks and a count of the clocks since the last reset. In every clock out of
reset the harness asserts that:

* within 24 clocks of the last reset, ``out_side.valid`` is low and ``out_info`` is zero;
* once the count has reached 24, ``out_side`` equals the sideband of 24 clocks earlier;
* if the word that entered 24 clocks earlier had its enable clear, ``out_x`` and ``out_y`` equal
  that word's symbols bit for bit, both halves of ``out_phase`` equal its ``in_phase``, and both
  descriptions are OFF with every field but ``change`` zero;
* if no word since the last reset had its enable set, both descriptions are zero.

The scan and tracking paths are cut out of the proof: the harness reads both modules as black
boxes, and their outputs become free values in every clock. A disabled unit that stays an exact
delay whatever those outputs do stays one with the real modules, so the cut makes the proof no
weaker, and it removes the correlators and CORDICs that kept the solver from finishing. The
design is flattened and its constant logic removed before the usual preparation.

The data and phase delay (``bmj_pilot_data_delay``) is replaced as well. The harness reads a
stand-in of the same name and ports from its own folder instead of the unit's module. The
stand-in is a line of flops with a count of the clocks since the last reset. Once the count has
reached ``STAGES`` (18), its output is the input of exactly 18 clocks earlier, and before that it
is a free value in every clock. That is what the proof of section Pilot data delay shows of the
unit's module, so every behaviour of the module is one of the stand-in, and the bypass proof
rests on that proof and loses nothing against one of the whole unit to the same depth. With the 80 register files of the module in the model, the solver grew past 7 GB by step
26 of 28, so the task could not pass within the time limit of ``dv/formal/run.sh``.

The check is bounded at 28 clocks, so it covers the flush after a reset and the first four words
that leave after it, with every pattern of resets within that span. The symbols tied to zero are
compared too, but a zero passes any rotation unchanged, so the proof says nothing of their lanes.
All 64 lanes are checked in simulation by the unit testbench and by the concurrent assertions.
It does not show that a disabled unit stays an exact delay after a long run, because the
harness, written from the unit document alone, holds no invariant of the unit's state that would
close an induction. The concurrent assertions of ``bmj_pilot_chk`` carry the same
properties through every clock of every simulation of the unit. The cover task reaches a disabled
word that leaves behind an enabled one, and a valid disabled word.

At 36 clocks the solver took more than two minutes a step from step 26 on, so the bound is 28.
With the stand-in for the data delay the task ran in 391 s beside other jobs, most of it in steps
26 and 27, and its solver peaked at 0.93 GB (``make formal``).

Pilot data delay
================

``bmj_pilot_data_delay`` holds the symbols and phases of the pilot unit for 18 clocks in a
circular buffer of 32 rows of register files behind ``bmj_ram_1r1w``. Every group of ten register
files has its own copy of the pointers and the read enable. The harness drives the module alone at
the unit's 18 stages. The ``prove`` task uses a width of 769 bits, the smallest at which two
groups both sit in register files (ten and three, with the third one padded), because the wrapper
keeps a RAM of 4,096 bits or fewer in flops. The ``prove5120`` task uses the unit's width of 5,120
bits (80 register files in eight groups). The input word and the reset are free after a first
clock in reset. A reference delay line holds the inputs of the last 18 clocks and a
count of the clocks since the last reset. In every clock out of reset in which the count has
reached 18, the harness asserts that ``out_data`` equals the input of exactly 18 clocks earlier.
The first word compared is the one that entered in the first clock out of reset, so the proof
covers every word that enters out of reset. The output in the first 18 clocks after a reset is
not defined and is not checked.

Helper assertions on the pointers let the induction close. In every group the read enable is high
in every clock out of reset but the first, the write pointer equals that of group 0, and the read
pointer is 16 rows behind the write pointer, modulo 32, at the row written 16 clocks earlier.
They are proved with the rest. The contents of the register files need no helper, because no
word stays in the buffer and its read register longer than 18 clocks, which is less than the k of
either task.

The first word is compared in step 20, so the base case of ``prove`` (k = 24) compares words in
four clocks. The base case of ``prove5120`` (k = 20) compares none, because at k = 24 its base
case took more than two minutes a step from step 20 on. Its induction step, which starts from any
state that meets the helper assertions, carries the full-width proof, and the two cases together
are a complete proof.

The register-file model gives an unknown word after a clock without a read and after a read of
the row written at the same edge. The harness turns every unknown constant of the design into a free
value in every clock before the usual preparation, so that no proof can rest on such a word being
read as zero. The cover task reaches a compared word, and a compared word after a second reset.

The proof was shown to fail on faults planted in copies of the module. These are deliberate test
bugs, and none is in the product. The following table lists them with the outcome of the proof
task and of a bounded run to depth 24, at 769 bits, of a copy of the harness without the helper
assertions. Step 20 is the first clock in which a word is compared.

================================  ==========================================  ==============================
Fault (copy of the RTL)           ``prove`` and ``prove5120``                 Without the helpers, depth 24
================================  ==========================================  ==============================
Read pointer one row off in       Both failed, read pointer helper in the     Exact delay failed at step 20
every group (``READ_START`` plus  base case at step 2
one)
Read pointer of the last group    Both failed, read pointer helper in the     Exact delay failed at step 20
one row off at reset              base case at step 2
Read register left out, so a      ``prove`` failed, exact delay in the base   Exact delay failed at step 20
delay of 17 clocks                case at step 20. ``prove5120`` failed its
                                  induction step and ended undecided, which
                                  ``dv/formal/run.sh`` counts as a failure.
================================  ==========================================  ==============================

Concurrent assertions
=====================

The bound checkers run in the unit testbenches of their units and in every top-level run on the RTL,
in Verilator and in the second simulator. The following table lists the assertions of ``bmj_cd_chk``
that carry the swap properties.

==============================  ===========================================================
Assertion (``bmj_cd_chk``)      Property
==============================  ===========================================================
``swap_at_boundary``            A swap only with a sampled first mark
``active_changes_at_boundary``  The active bank changes only after a first mark
``one_bank_per_block``          Every word of a block reads one bank
``swap_event_at_boundary``      ``out_bank_swap`` only with ``out_first``
``write_not_read_bank``         No write to the bank being read
``no_write_while_ready``        No write while a bank is offered
``ready_held_until_taken``      The offer holds until it is taken
``taken_only_when_ready``       A take only while a bank is offered
``waiting_bank_taken``          A first mark that finds a bank offered takes it
``word_marks_kept``             ``out_valid`` and ``out_first`` equal the input marks 5
                                clocks earlier
``flight_discarded_at_reset``   No mark and no swap pulse leaves in the 5 clocks after a
                                reset
``swap_leaves_with_block``      ``out_bank_swap`` leaves 4 clocks after ``out_taken``
``bank_valid_with_block``       ``out_bank_valid`` is low after a reset and rises with the
                                first swap block, 4 clocks after ``out_taken``
``word_samples_kept``           Every sample of every lane of a valid word equals its
                                input of 5 clocks earlier times the coefficient it read,
                                rounded and saturated as specified
==============================  ===========================================================

``word_samples_kept`` checks all 256 lanes of both polarizations of every valid word with the
coefficients of the run, so it checks in simulation the lanes that the formal task leaves out. Which
coefficient a word reads is checked by the other assertions and the unit testbench, not by this one.

The following table lists the assertions of ``bmj_est_chk`` that carry the scheduler's
properties.

==================================  ===========================================================
Assertion (``bmj_est_chk``)         Property
==================================  ===========================================================
``grant_one_hot``                   At most one channel holds the grant
``grant_never_switches``            A held grant stays or falls, never passes to another
                                    channel directly
``start_with_new_grant``            A sweep starts only with a grant not held the clock before
``abort_only_for_granted_reset``    An abort only while the granted channel is in reset
``abort_releases_grant``            The grant is low within ``DRAIN_CLOCKS + 1`` clocks of an
                                    abort
``drain_only_with_grant``           The scheduler drains only while it holds a grant
``grant_to_requester``              A new grant only to a channel that requested the clock
                                    before and was not in reset then
``grant_within_bound``              A waiting channel sees at most ``NUM_CHANNELS - 1`` other
                                    sweeps start
``grant_in_round_robin_order``      A new grant goes to the first channel, from the one after
                                    the last granted (channel 0 after ``rst_n``), that
                                    requested and was out of reset in the clock before
``wait_clocks_within_bound``        A waiting channel waits at most ``WAIT_BOUND`` clocks
==================================  ===========================================================

The harness proves the waiting bound for sweeps of at most 6 clocks. The checker states it for
the specification's sweep limit ``S`` of 333,000 clocks from the grant, as
``WAIT_BOUND = (NUM_CHANNELS - 1) * (S + DRAIN_CLOCKS + 2) + 1``. This is 333,064 clocks in the
small build and 999,274 in the large build. For an engine narrower than 32 lanes ``S`` is
multiplied by ``32 / ENGINE_LANES``, because its sweep takes proportionally longer. A channel
waits while its request is high, it holds no grant and it is out of reset, as in the harness.

The following table lists the assertions of ``bmj_dbp_chk`` that carry the backpropagation
bypass properties. They compare against the inputs of exactly ``LAT_DBP`` clocks earlier, counted
from the last reset.

==============================  ===========================================================
Assertion (``bmj_dbp_chk``)     Property
==============================  ===========================================================
``side_latency``                ``out_side`` is the input sideband of 14 clocks earlier
``disabled_exact_delay``        A word whose enable was clear leaves bit for bit as it
                                entered, for every word whose samples are known
``disabled_no_event``           No saturation event with a disabled word
``sat_on_block_end``            A saturation event only on a word whose next word opens a
                                block
==============================  ===========================================================

The last of these is not proved by the harness. The checker is bound in every run that reads the
checker list. When it was added it ran with no failure in the fifteen small-build top-level tests
of ``make test-top``, in which the unit stays disabled at its reset settings, and in a simulation
of the unit made during its design with the unit enabled. It fired ``disabled_exact_delay`` on a
copy in which the disabled words kept their phase (a deliberate test bug). In the event-driven
simulator it first fired on the words that reach the unit before the pipeline ahead of it has
flushed its power-up values, because the rotation of a partly unknown sample is wholly unknown
there. It now leaves out words whose input samples are unknown, which in the two-state Verilator
is no word at all.

The following table lists the assertions of ``bmj_pilot_chk`` that carry the pilot bypass
properties. They compare against the inputs of exactly ``LAT_PILOT`` clocks earlier, counted from
the last reset.

=====================================  ===========================================================
Assertion (``bmj_pilot_chk``)          Property
=====================================  ===========================================================
``side_latency``                       ``out_side`` is the input sideband of 24 clocks earlier
``flushed_after_reset``                No valid mark and a zero description within 24 clocks of a
                                       reset
``disabled_exact_delay``               A word whose enable was clear leaves bit for bit with its
                                       input phase in both halves of ``out_phase``, for every
                                       word whose symbols and phases are known
``disabled_off``                       A word whose enable was clear is described as OFF, with
                                       every field but ``change`` zero
=====================================  ===========================================================

The checker is bound in the unit testbench of the pilot unit (``make unit-pilot``) and in every
run that reads the checker list. These assertions ran through the 16 cases of CI on the unit and
on its synthesized netlist (``make gls-tb``) without firing, when they sat in a checker of their
own beside ``bmj_pilot_chk``. Since the two were merged, the checker has run without firing in
``make unit-pilot``, in the small-build tests of ``make test-top`` and in the top-level scenario
``pilot_seq_change``, and the netlist run has not been repeated. Before the unit existed it fired
``disabled_exact_delay`` on a plain delay line with a flipped phase bit, a deliberate test bug
outside the project.

The following table lists the assertions of ``bmj_pilot_data_delay_chk``, which carry the
properties of the data delay proof. The checker is bound to ``bmj_pilot_data_delay`` and compares
against the inputs of exactly ``STAGES`` clocks earlier, counted from the last reset.

============================  ===========================================================
Assertion                     Property
============================  ===========================================================
``exact_delay``               ``out_data`` is the input of 18 clocks earlier, for every
                              word whose bits are known
``read_lead``                 In every group the read pointer is 16 rows behind the
                              write pointer, modulo 32
``copies_agree``              Every group's write pointer and read enable equal those of
                              group 0
``read_after_first_clock``    The read enable is high in every clock out of reset but
                              the first
============================  ===========================================================

The checker is bound in every run that reads the checker list and in the unit testbench of the
pilot unit. When it was added it ran without firing in the 16 scenarios of ``make unit-pilot``.
It was also run in a short Verilator testbench outside the project that drove random words of
5,120 bits through the module for 400 clocks, with a reset in mid-run. It did not fire on the
module, and on copies with the first and the last fault of the data delay proof (deliberate test
bugs) it fired ``read_lead`` and ``exact_delay``. It has not yet run in the top-level tests or in
the second simulator.

The assertions ``bank_valid_with_block``, ``drain_only_with_grant`` and
``wait_clocks_within_bound`` were run with no failure in the unit testbenches of both units in
Verilator (``make unit-est`` and ``make unit-cd``) and in the second simulator, and in the four
top-level tests of ``make test-sim2``. In the second simulator the unit testbenches were started
from the command line, because no make target runs them there. They ran every case of the
estimator's small build, the five accuracy corners of its large build, its 16-lane case and both
builds of the dispersion unit, and the units' model checks passed on their results.

``grant_in_round_robin_order`` ran with no failure in Verilator in ``make unit-est``,
``make unit-est-meet``, ``make unit-est-grant`` and the fifteen small-build tests of
``make test-top``, and in the second simulator in the grant testbench, started from the command
line. In both simulators it fired on the copy of the scheduler whose round robin restarts at
channel 0 (P15 of the planted faults of the Bermejo-CDE top-level verification plan).

Each of the three was also shown to fail on a fault planted in a copy of the RTL, in both
simulators. These are deliberate test bugs, and none is in the product. The following table
lists them with the first assertion that fired.

===============================  ===========================================  =====================================
Fault (copy of the RTL)          Change                                       First to fire
===============================  ===========================================  =====================================
Bank valid mark one clock early  ``bmj_cd_mult`` sets its bank valid flag     ``bank_valid_with_block`` in both
                                 from ``swap_s2`` instead of ``swap_s3``      builds, in the clock in which the
                                                                              testbench's own check also fails
Drain never left                 ``bmj_est_sched`` stays in its drain state   ``drain_only_with_grant``, in the
                                 after it releases the grant                  first clock with the grant low
Grant held after the sweep       ``bmj_est_sched`` ignores the end of a       ``wait_clocks_within_bound`` of
                                 sweep, so the grant is never released        channel 1, after 333,065 clocks of
                                                                              waiting
===============================  ===========================================  =====================================

Results
=======

The following table gives the run times of one ``make formal`` run on the machine's SymbiYosys
and Yosys. The harnesses ran one after another, and the tasks of each harness ran two solver
processes at a time. A time is the task's own wall time, so tasks that shared the two processes
took longer than they would alone.

===========  ==========  ======  ==========
Harness      Task        Result  Time (s)
===========  ==========  ======  ==========
cd           prove       PASS    5
cd           cover       PASS    13
cd_swap      prove256    PASS    19
cd_swap      prove1024   PASS    23
cd_swap      cover256    PASS    33
cd_swap      cover1024   PASS    74
dbp          prove       PASS    90
dbp          cover       PASS    67
est          prove2      PASS    2
est          prove3      PASS    18
est          prove4      PASS    10
est          cover       PASS    3
est          cover4      PASS    12
pilot        bmc         PASS    391
pilot        cover       PASS    89
pilot_delay  prove       PASS    18
pilot_delay  prove5120   PASS    136
pilot_delay  cover       PASS    5
===========  ==========  ======  ==========

All 18 tasks passed. The whole run took 12 min 7 s of wall time and 1,008 s of task time, on a
machine that other jobs held at a load average of about 20. The largest process of the run, the
solver of the pilot ``bmc`` task, peaked at 0.93 GB, and the solver of ``prove5120`` at 0.19 GB
in a separate run of that task. In an earlier run of the first 13 tasks, with the time limit set
to 15 s, the five tasks that finished within it passed, each of the eight others was reported as
a failure, and the run exited with status 1.

The word-conservation proof was checked against faults put into copies of the multiplier. In the
small build, a swap block that reads the old bank, a cleared valid mark on the
swap word and a held data register on the swap word each gave a counterexample at clock 22 in a
bounded run to depth 30. In the 1024-point build, a first mark that leaves one clock early failed
in the base case at clock 5, and a swap allowed on the second word of a block and a coefficient
read with the wrong clock of the block failed the induction step, which was not replayed to a
trace. A fault that stopped the block counter from wrapping passed, because a two-bit counter
wraps by itself.

When the word-conservation assertions were added to ``bmj_cd_chk``, they were run in the unit
testbench of the dispersion unit in both builds, and in the small build on the second simulator,
with no failure. The cleared valid mark fired ``word_marks_kept`` on both simulators, and the
held data register fired ``word_samples_kept``.
