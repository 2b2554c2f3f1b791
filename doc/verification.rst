Bracciano-AFD verification plan
===============================

The block is verified at its ports against one transaction-level reference
model written from the interface specification. The model predicts every
verdict, every register read and every table command result bit-exactly from
the port activity of each cycle, so a top-level test needs no expected
values of its own beyond the conditions it was written to reach. Assertions in bound checkers watch the units from inside, the two
hardest units have their own testbenches, and ten experiments measure the
fairness targets of the requirements on the same testbench.

Reference model
---------------

The model (``dv/model/brc_afd_model_pkg.sv``, class ``brc_afd_model``) is
stepped once per cycle with what the ports carried in that cycle: whether a
descriptor was accepted and its fields, ``q_depth``, and the APB access whose
operation is carried out in the cycle. It holds the state that the
specification makes observable:

* both configuration banks, the commit and its refill at b+13, and the static
  registers;
* the window counter, the epoch and the window shifts kc and kp;
* the queue average, step flag, held flag, the two seen bits and AR of every
  class, the update counter and the depth register of the shared fair-share
  datapath;
* the 31-bit LFSR, advanced 16 steps per accepted descriptor and reloaded by
  a seed write;
* the flow table of 4,096 sets of four ways with the keyed Feistel hash, the
  per-class shared entries and the eight flush marks;
* the waiting table command and flush marker, their slot rules and forced
  slots;
* the init, flush and scrub sweeps, visit by visit;
* the per-class statistics counters and the snapshot.

Stored epochs are ``EPOCH_W`` bits wide, as in the block, and every age and
rollover is taken modulo 2^EPOCH_W. An epoch therefore stays clear of the
current one only because the scrub visits reach it, exactly as in the block.

The model gives every cycle's slot to the operation that the slot rules
choose, so it places each init, flush and scrub visit in the cycle the block
must make it, forced visits included, and applies the visit to its table in
that cycle. An init visit writes every field of the four ways of its set to
zero, or restarts a shared entry at the current epoch. A flush visit
invalidates the unpinned entries of its class with the old mark and writes
the current mark into the pinned ones. A scrub visit of a set invalidates the
valid, unpinned, stale entries and rolls every valid pinned entry over with
zero length, and a scrub visit of a shared entry rolls its record over with
zero length. From this the model predicts ``STATUS.FLUSH_BUSY``,
``STATUS.SCRUB_ACTIVE``, the refusal of every ``FLUSH`` write,
``desc_ready`` in every cycle and every stored field that a read command
reports.

The working hash key and age limit are loaded when the init sweep starts. No
descriptor or command is in the pipeline from the request to the first
operation after the sweep, and the visits in that span that use the age
limit are scrub visits of sets that the sweep then clears, so no prediction
depends on the cycle of the load within that span.

The fair share is modelled as one datapath that visits class (t - T0) mod 8
in cycle t. The visited class's average takes the depth that ``q_depth``
carried in the cycle before, every class has its step flag, and after the
step of the visited class every AR is clamped to the limits of the bank that
is active in the next cycle. The held flag and the seen bit of a class are set
at the end of cycle t+12 from the descriptor accepted in t, after the step of
that cycle has read and cleared the held flag, and the seen bits move on at
the end of every boundary cycle after that set.

For each accepted descriptor the model queues a prediction that holds admit,
shared, flow index, class and generation, and also R, C, Aprev, Acur, the
hold bit and the sample u. For each APB access it gives the read data, a
mask of the bits that the specification fixes, and ``pslverr``. The mask
covers every bit except the ``CMD_RES_*`` registers after a failed command,
which the specification leaves undefined. The raw fields of an entry that is
not live are predicted and checked like any other.

The model has a self-test of its own (``dv/model/selftest``) with worked
cases of the hash, the LFSR, the rollover, the drop rule, table commands, a
commit, the register map and a snapshot. Its sweep cases are worked by hand
from the specification: the last visit of a flush sweep with idle slots and
under a descriptor in every cycle, with commands taking forced slots ahead of
a visit, a flush sweep ended by an init sweep, a scrub pass paused by a flush
sweep, and a late scrub pass forcing every fourth cycle, with a flush sweep
that gives way to it in those cycles. That pass keeps its period of 4 when
``SCRUB_CFG`` = 5 is written during it, so it turns late at epoch 36, and no
pass follows at epochs 40 and 44.

Its fair-share cases follow AR cycle by cycle through the visit order, a
depth that is above ``QMAX`` in one cycle only, a commit whose cycle is also
an update cycle, a commit three cycles after an update cycle (classes that
step before it, in it with the old bank's shifts and the new bank's limits,
and after it with the new bank's shifts), and a class that is visited in
every update cycle at ``TUPD_CFG`` = 8. Its held and seen cases rise below
``QMIN`` only with a held flow or after a whole window without traffic, and
place the held flag at the end of t+12 exactly: a flag set in a step cycle
counts only for the next step, and a flag survives a commit and is cleared
by reset. Its held flows are new flows of a profile of weight 1/256, whose
counts pass Acur within a few descriptors, and their verdicts are worked
from the sample u that the model reports. Its LFSR and drop-rule values were
computed outside the model from the specification's step and rule, including
u = 0 one byte above Acur, R at and one byte above Aprev, R at 1.5 and 2
times Aprev at the sample that decides, a floor above the weighted share,
counts of 2^28 - 1 against a saturated and an unsaturated allotment, and a
zero weight, which is dropped without a hold bit. Its read cases report an
entry that is flushed and then invalidated by the flush sweep, a pinned
entry of the same set whose mark the sweep rewrites, an entry that is stale
and then invalidated by the scrub, a pinned entry rolled over by the scrub
and then deleted, and ways cleared by an init sweep. A further case with
``EPOCH_W`` = 6 checks that the scrub's rollover of a shared entry and of a
pinned entry keeps their counts right after the epoch wraps.

Testbench
---------

The top-level testbench (``dv/tb/brc_afd_tb.sv`` and
``dv/tb/brc_afd_tb_pkg.sv``) instantiates ``brc_afd_top`` with a 384 MHz clock
and an environment that is called at every rising edge with the ports of the
cycle that has just ended. The environment steps the model, checks the
outputs and plans the inputs of the next cycle, which the testbench drives
with nonblocking assignments.

================== ===========================================================
Component          Behaviour
================== ===========================================================
Descriptor driver  Offers what the stimulus object returns and holds it until
                   it is accepted. Between offers the fields are random. A
                   test can set ``offer_withdraw`` and ``offer_change``, in
                   percent of the cycles with an offer standing. The offer is
                   then held back for one cycle with random fields, or
                   replaced by the next descriptor of the stimulus, or by
                   random fields one time in four.
Stimulus           A ``brc_afd_stim`` object. ``next`` is called in every cycle
                   in which the driver is free; ``on_verdict`` is called for
                   every verdict transferred, with its descriptor's fields.
Verdict sink       ``vrd_ready`` always high, random with a given percentage,
                   in random bursts, or never.
Egress queue       FIFO of admitted packets in verdict order, drained at
                   3125/48 bytes (200 Gb/s) per cycle. Its per-class depth,
                   saturated at 2^24 - 1, drives ``q_depth``. A test can force
                   the depth of any class.
APB host           Runs queued accesses, optionally with an exact setup cycle,
                   and returns data, ``pslverr`` and the completion cycle.
Reset driver       Holds ``rst_n`` low for a chosen number of cycles at any
                   time, also in mid-traffic.
Window mirror      Follows the window length, boundaries and generation from
                   the APB writes, so that tests can wait for a window.
================== ===========================================================

Scoreboard
~~~~~~~~~~

Every check below runs in every test.

============================= ================================================
Check                         Rule
============================= ================================================
Verdict content               admit, shared, flow, class and generation equal
                              the model's prediction for the oldest descriptor
                              without a verdict
Verdict order and count       one verdict per accepted descriptor, in
                              acceptance order; at the end of a test every
                              accepted descriptor has a verdict or was
                              discarded by a reset, and every prediction was
                              used
Latency                       a verdict is offered exactly in cycle t+13, or
                              in the cycle after the previous transfer; no
                              verdict is offered without a descriptor
Allotment                     a descriptor with R <= Aprev and C <= Acur is
                              never dropped
Shared index                  a shared verdict carries its class as the flow
                              index
Credits                       ``desc_ready`` is low when 32 credits are
                              in use, counting every acceptance up to the
                              cycle before and every verdict transfer up to
                              two cycles before
Init sweep                    ``desc_ready`` is low from the sweep request to
                              its last visit
Forced slots                  ``desc_ready`` equals the model's prediction in
                              every cycle out of reset; every other cycle with
                              ``desc_ready`` low is counted and its cycle kept
                              for the tests
APB                           completion exactly one cycle after the first
                              access cycle, data equal to the model under its
                              mask, ``pslverr`` as predicted, ``prdata`` zero
                              on error
Reset                         ``desc_ready``, ``vrd_valid``, ``apb_pready``
                              and ``apb_pslverr`` low in reset
Watchdog                      each test has a cycle budget
============================= ================================================

Every offer that is withdrawn or changed before it is accepted is counted
from the ports by the reason ``desc_ready`` was low under it: reset, init
sweep, credit limit or forced slot. An offer that the driver holds back in a
cycle with ``desc_ready`` high is counted as a fifth case. The five counts are
printed as ``offers_gone`` on the summary line of every test. The model is
stepped with an acceptance only in a cycle with ``desc_valid`` and
``desc_ready`` both high, so an offer that is not taken never reaches it.

The invariants of the requirements are covered as follows. Loss, duplication
and reordering of descriptors are caught by the order and count checks. The
byte counts of a flow are kept by the model with the rollover rule and reach
the ports through every drop decision and through ``CMD_RES_CT`` and
``CMD_RES_CPREV``, which the tests read back. A flow within its allotment is
never dropped by the allotment check, which also covers the floor, because
Aprev and Acur already include it. ``vrd_gen`` and every bank field that the
decision used come from the bank the model stamped on the descriptor, so a
verdict that mixed two generations differs from the prediction.

Running the tests
~~~~~~~~~~~~~~~~~

``make test`` builds the testbench twice, with ``EPOCH_W`` of 12 and of 6, and
runs the lists ``dv/tests/tests.txt``, ``dv/tests/review_tests.txt``,
``dv/tests/cov_tests.txt``, ``dv/tests/table_tests.txt`` and
``dv/tests/reconfig_tests.txt``. Each line names a test, the epoch width of the
build and a seed, optionally followed by plusargs. The five lists hold 85, 26,
9, 8 and 7 runs. ``make test-unit`` also runs
``scripts/lfsr_check.py`` (see `LFSR and fair-share tests`_). Every run starts
from random initial state (``+verilator+rand+reset+2``) with assertions on,
and writes its log and any experiment files into ``build/runs``. A test
passes when it prints ``TEST name PASSED`` and exits with status zero.

Top-level tests
---------------

The functional tests are in ``dv/tests/brc_afd_tests_pkg.sv``, the tests of
sweep ends and status bits in ``dv/tests/brc_afd_sweep_tests_pkg.sv``, and
``commit_edge`` in ``dv/tests/brc_afd_commit_tests_pkg.sv``.

.. list-table::
   :header-rows: 1
   :widths: 22 42 36

   * - Test
     - Drives
     - Checks beyond the scoreboard
   * - ``smoke``
     - 200 random flows at full load after the init sweep
     - ``ID`` value, no forced slot
   * - ``rand_mix``
     - random flows of all classes across the first rollover, with snapshots
       read under traffic; offers are withdrawn in 5% and changed in 10% of
       the cycles with an offer
     - a rollover is reached, no forced slot
   * - ``rand_mix_bp``
     - random flows with a random and then bursty verdict sink; offers are
       withdrawn in 10% and changed in 20% of the cycles with an offer
     - the credits run out at least once
   * - ``same_flow_rollover``
     - one flow in every cycle across a rollover with a commit and a plain
       rollover
     - window mirror in step, no forced slot
   * - ``alt_flows_set``
     - flows of one set on alternate cycles, the same tags in another class,
       then five flows of one set in turn
     - verdicts charged to a shared entry, no forced slot
   * - ``insert_hit``
     - new flows followed at once by hits, and deletes landing among
       descriptors of the same flow still in the pipeline
     - command results
   * - ``full_set_shared``
     - full sets whose further flows fall back to the shared entries
     - verdicts charged to a shared entry, no forced slot
   * - ``commit_rollover``
     - commit requests completing in a boundary cycle and one cycle after
       one, and a commit lowering ``ARMAX``
     - generation and window length after each commit, ``STATUS``, AR within
       the new limit
   * - ``commit_tw_weights``
     - commits changing T_w up and down, weights, floors and profiles under
       traffic of installed flows
     - window length after each commit
   * - ``backpressure``
     - bursty, random and absent verdict ready; offers are withdrawn in 10%
       and changed in 20% of the cycles with an offer
     - exactly 32 verdicts outstanding when ready stays low, credits run out
   * - ``reset_traffic``
     - resets under traffic, with a descriptor and an access in the first
       cycle after reset and after the init sweep; offers are changed in 20%
       of the cycles with an offer and never withdrawn, so that one stands in
       the first cycle after each sweep
     - completion cycle of the first access, ``INIT_BUSY`` at the end of the
       sweep, first acceptance in cycle 4,104, ``LFSR_SEED`` back at its reset
       value
   * - ``table_cmds``
     - every table command, with failures, eviction by install and an
       all-pinned set
     - ``DONE``, ``FAIL``, ``HIT`` and ``FLOW`` of each command, refusal of a
       command while one is busy
   * - ``flush_traffic``
     - flush under traffic, a descriptor right after the marker, a pinned
       flow across two flushes, then unpinned
     - marker started within 32 cycles, second flush refused while the first
       runs, pinned flow kept, unpinned flow gone after a flush
   * - ``aging_scrub_fast``, ``aging_scrub_slow``
     - flows returning after AGE_LIMIT - 1, AGE_LIMIT and more windows, with
       a scrub pass every 16 windows or the reset setting
     - pinned flow kept; verdicts equal to those of the model, which applies
       every scrub visit in its cycle
   * - ``epoch_wrap``
     - shared entries and pinned flows idle across the epoch wrap (build with
       ``EPOCH_W`` = 6)
     - verdicts charged to shared entries after the wrap
   * - ``ar_recover``
     - queue depth forced to saturation under random traffic, then to zero
       with a held flow in each of classes 0 to 3 and no traffic in classes 4
       to 7
     - AR reaches ``ARMIN``, then climbs back to ``ARMAX`` in classes 0 to 3,
       and in classes 4 to 7 only after a whole window without their traffic
   * - ``age_limit_init``
     - out-of-range and partial ``AGE_LIMIT`` writes, an ``AGE_LIMIT`` write
       and hash key writes, with a command waiting for the sweep
     - refused writes, ``INIT_BUSY``, the forced slot of the waiting command
       straight after the sweep
   * - ``ar_limits_commit``
     - a commit lowering ``ARMAX`` and raising ``ARMIN`` with congested
       classes and classes whose queues are empty from T0
     - AR of the empty classes at ``ARMAX`` before the commit, every AR
       clamped to the new limits at the commit
   * - ``ct_saturation``
     - maximum-length descriptors of one flow at T_w = 2^20
     - ``ct`` read back at 2^28 - 1
   * - ``shadow_poll``
     - shadow writes and ``STATUS`` reads back to back around a commit, with
       descriptors of the edited profiles in flight
     - refusal exactly from the request to b+13, ``COMMIT_PENDING`` over the
       same cycles
   * - ``commit_edge``
     - nine commits at T_w of 2^14 and 2^16 under a descriptor in every
       cycle, each changing the window, the default and shared profiles of
       five classes and the weights and floors they point at, with the first
       shadow write retried until it is taken in b+14 to b+16, or issued after
       the ``STATUS`` poll that shows the refill done, and the last one just
       before ``COMMIT``
     - writes refused up to b+13 and after each ``COMMIT``, verdicts of new
       and overflow flows from b-8 to b+8 against the profile plan, the
       default profile stored by each new flow
   * - ``apb_errors``
     - every APB error case and every register after reset, with 0x108 among
       the unmapped words, and a write to each range-checked register that
       sets reserved bits beside an in-range field (builds with ``EPOCH_W``
       of 12 and 6)
     - reset values, ``pslverr`` on each error, no error for reserved bits,
       the field taken and the reserved bits read as zero
   * - ``forced_slot``
     - table commands and a flush marker under saturating traffic
     - exactly one forced slot within 32 cycles of each request, marker
       before a command waiting with it
   * - ``drop_c_alternate``
     - one flow far above its share, sending only in alternate windows
     - offered bytes above ten allotments and admitted bytes below six in
       each sending window
   * - ``rand_ops``
     - random traffic with fresh flows and zero and jumbo lengths, offers
       withdrawn in 10% and changed in 20% of the cycles with an offer, and
       at random: commands, flushes, shadow writes and commits, seed writes,
       snapshots, forced queue depths, sink modes, ``AGE_LIMIT`` writes and
       resets
     - scoreboard only
   * - ``desc_offer_change``
     - 64 random flows whose offers are withdrawn and changed before
       acceptance: in the power-on reset and init sweep, under traffic up to
       and after the commit of a fixed AR of 0x004000 (so that verdicts
       include drops), with 32 verdicts outstanding (the payload changed in
       every cycle, then at random), in the forced slots of table commands,
       in the init sweep of a ``HASH_KEY_LO`` write (the payload changed in
       every cycle), and in a 40-cycle reset and its init sweep (builds with
       ``EPOCH_W`` of 12 and 6)
     - exactly 32 verdicts outstanding at the credit limit; at least 8 offers
       withdrawn or changed untaken in each of the five cases; no descriptor
       discarded; verdicts equal to acceptances, and both equal to the counts
       taken from the ports
   * - ``flush_end_idle``, ``flush_end_saturated``
     - ``FLUSH`` writes and ``STATUS`` reads back to back from 15 cycles
       before the last visit of a flush sweep until after it, at each of the
       three phases of the APB access, with idle slots or with a descriptor
       accepted in every cycle
     - the accesses straddle the end of the sweep: a refused write before an
       accepted one, ``FLUSH_BUSY`` seen high and then low
   * - ``flush_init``
     - ``STATUS`` read back to back while a flush is written in T0 of the
       power-on sweep, between a hash key write and its sweep, and inside an
       ``AGE_LIMIT`` sweep; flush sweeps ended by a key sweep, with ``FLUSH``
       written back to back from the request, and by an ``AGE_LIMIT`` sweep
     - each flush ends after its init sweep; a refused write before an
       accepted one at the end of the cut sweep
   * - ``scrub_poll_idle``, ``scrub_poll_load``, ``scrub_poll_saturated``
     - ``SCRUB_CFG`` = 4 and T_w = 2^14, ``STATUS`` read back to back across
       the pass of epoch 16: idle, at 60% load with a command and a flush in
       the pass, and with a descriptor in every cycle until the pass is late
       and a flush is written into it
     - ``SCRUB_ACTIVE`` seen to rise and fall; the pass under full load ends
       after its deadline
   * - ``scrub_replace``
     - a late pass under full load held to a few visits by ``AGE_LIMIT``
       writes that restart the init sweep back to back, with ``SCRUB_CFG``
       = 5 written in it, until the pass of epoch 32 replaces it
     - ``SCRUB_ACTIVE`` high across the replacement; the new pass keeps the
       period of 4 of the pass it replaces, so after the last init sweep no
       slot is forced before t0+4 and slots are forced in t0+4 and t0+8 for
       t0 the first cycle of epoch 36, and the pass is over within 49,248
       cycles of t0; with no pass running at the boundary into epoch 48 the
       value 5 applies, and ``SCRUB_ACTIVE`` stays low around it
   * - ``scrub_cfg_write``
     - ``STATUS`` read back to back under full load while ``SCRUB_CFG`` is
       written: 5 in epoch 18 during the pass of epoch 16, 6 while that pass
       is late, 5 after it has ended, 4 in epoch 34 during the pass of
       epoch 32, and 60% load once that pass has ended
     - the pass of epoch 16 keeps its period of 4, with no forced slot before
       t0+4 and forced slots in t0+4 and t0+8 for t0 the first cycle of
       epoch 20, about one in four cycles forced after the write of 6 and the
       pass over within 49,248 cycles of t0; the pass of epoch 32 started
       with a period of 5 and keeps it, late from epoch 40 in the same way
       and over within the same bound; a pass starts at epoch 48 from the
       value 4 and ends without a forced slot
   * - ``scrub_cfg_starve``
     - ``EPOCH_W`` = 6, T_w = 2^14, ``CLS_ARMAX`` of class 3 = 0x8000 (an
       allotment of 4,096 bytes per window at weight 1) and ``SCRUB_CFG`` =
       4; a flow P of class 3 installed pinned with profile 0 sends 200
       descriptors of 9,000 bytes in window 16 after the last visit of the
       pass of epoch 16; then ``SCRUB_CFG`` = 5, a descriptor of other
       classes in every cycle, ``vrd_ready`` high, and in the boundary
       cycles into windows 48 and 80 (epochs 48 and 16) a ``SCRUB_CFG``
       write of 4 that completes in the boundary cycle and one of 5 three
       cycles later; in window 80, 64 windows after its burst, P sends 64
       bytes and is looked up
     - P's look up in window 16 reports ct = 1,800,000 and cprev = 0; the
       pass of epoch 32 is late from epoch 40 (no forced slot before t0+4,
       one in t0+4); AR of class 3 is 0x8000 in window 80; P's last
       descriptor is admitted in its own way, and its look up reports
       ct = 64 and cprev = 0, a rollover from a record two or more windows
       old
   * - ``exp_sixteen``, ``exp_unresponsive``, ``exp_weighted``,
       ``exp_weighted_line``, ``exp_commit``, ``exp_weighted_aimd``,
       ``exp_weighted_aimd_commit``, ``exp_weighted_halving``
     - see `Experiments`_
     - fairness targets, see `Experiments`_

LFSR and fair-share tests
-------------------------

The tests in ``dv/tests/brc_afd_lfsr_tests_pkg.sv`` keep the model's record of
every descriptor they send and work out their own figures from the drop rule
of the interface specification. The chance that a descriptor is admitted is
the share of the 65,536 samples u for which the rule admits it with the
counts the model recorded, and the expected admitted bytes of a flow are the
sum of its lengths times those chances.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Test
     - Drives
     - Pass criterion beyond the scoreboard
   * - ``lfsr_rotation``
     - N equal flows of class 0 in a fixed rotation (``+ROTATION`` of 5, 15
       and 17), one descriptor per cycle, 12,000 descriptors of 100 N bytes
       per flow, at AR fixed at 6,553,600 by ``ARMIN`` = ``ARMAX``, so that
       every flow offers twice its allotment
     - every flow within three standard deviations of its expected admitted
       bytes, and that deviation under 1% of them (about 1/sqrt(12,000) =
       0.91%)
   * - ``lfsr_zero_sample``
     - class 3 at Acur = 100,000 bytes, ten descriptors of 10,000 bytes and one
       of 1 byte in each of four windows, with ``LFSR_SEED`` written so that
       the last gets u = 0 (twice 0x00010000, once 0x7FFF0000) or u = 0xFFFF
     - u = 0 dropped and u = 0xFFFF admitted, where no other sample drops and
       a 16-bit factor 2^16 - u would admit
   * - ``lfsr_drop_pairs``
     - one flow of class 1 in every cycle, with 1,004 bytes in the first cycle
       of every 1/256 of the window, at R = 257,024 against Aprev = 256,000,
       so that every descriptor is dropped for 262 of the 65,536 samples;
       150,000 descriptors after its first window
     - C of every descriptor in step with the stimulus, R above Aprev for
       all 150,000, at least 300 drops, and for j = 1 to 4 the rate at which
       a drop follows a drop j descriptors later within four standard
       deviations of the drop rate
   * - ``held_flag_rise``
     - ``TUPD_CFG`` = 8 and increase shift 10. A class-2 flow at 1.21 times
       its share with the queue between ``QMIN`` and ``QMAX``, then at 0.61
       times with the queue below ``QMIN`` from position 1,024, then at 2.3
       times. Two class-3 flows at half their share and one class-5
       descriptor in the first window, both classes below ``QMIN``.
       ``AR_STATUS`` read every 300 to 400 cycles and back to back over the
       first 600 cycles of the third window
     - AR of class 2 constant from position 1,200 of the halved window to
       position 600 of the third, while at least 400 descriptors of the flow
       have R above Aprev and no hold bit and some are dropped, and rising
       in the third window once the flow's C passes Acur; AR of class 3
       constant; AR of class 5 constant until the end of the second window
       and higher in the third
   * - ``lfsr_seed_register``
     - ``LFSR_SEED`` field checks, then two seed loads under traffic at AR
       fixed at 2,048,000 for class 1, each with a new flow that sends
       509,300 bytes in one window and 300 bytes in every cycle from w-8 to
       w+8 of the next, where the write of 0x00010000 or 0x7FFFFFFF
       completes in w
     - ``LFSR_SEED`` of 0x80000000 and 0 refused and bit 31 read as zero;
       the loaded seed read back; every verdict of the flow equal to the rule
       with its sample, and the descriptor of w given u of the seed's low 16
       bits, dropped on R under u = 0 and admitted under u = 0xFFFF

``scripts/lfsr_check.py`` takes the LFSR step from the interface
specification. It derives the characteristic polynomial from the stepped
sequence with the Berlekamp-Massey algorithm, requires it to equal the stated
polynomial and to be irreducible of degree 31 (Rabin's test), and checks that
the 16-step leap matrix raised to the power 2^31 - 1 is the identity while
the leap itself is not, so the period is 2^31 - 1. For j from 1 to 4 it
requires the sixteen linear functions that give u[15:8] of one sample and of
the j-th sample after it to have GF(2) rank 16. It also requires the step with
feedback s[30] ^ s[27] (taps x^31 + x^28 + 1, characteristic polynomial
x^31 + x^3 + 1) to fail that test, which it does with rank 12 at j = 2. Any
failure gives a nonzero exit status.

``lfsr_rotation`` was also run once on commit 3e65a18, whose LFSR of 16 bits
has period 65,535 = 3 x 5 x 17 x 257 and whose drop rule was the plain rule
of the current specification, with the test's expected admission worked from
that rule. The table gives the range of admitted over expected
bytes across the positions of the rotation and the largest deviation in
standard deviations, for that run and for the 31-bit LFSR.

======== ====================== ============ ====== ====================== ============ ======
Rotation 16-bit LFSR            Largest      Result 31-bit LFSR            Largest      Result
======== ====================== ============ ====== ====================== ============ ======
5        0.9928 to 1.0120       1.71         pass   1.0003 to 1.0120       1.72         pass
15       0.9816 to 1.0335       4.01 (13)    fail   0.9855 to 1.0136       1.75         pass
17       0.9935 to 1.0574       6.80 (3)     fail   0.9853 to 1.0153       1.82         pass
======== ====================== ============ ====== ====================== ============ ======

The position of a failing deviation is given in parentheses. With the 31-bit
LFSR, ``lfsr_drop_pairs`` counts 549 drops in 150,000 descriptors (a rate of
0.00366 against 0.00400 from the rule) and 0, 0, 3 and 4 drops one to four
descriptors after a drop, all within two standard deviations.

Design-review and coverage tests
--------------------------------

The tests in ``dv/tests/brc_afd_review_tests_pkg.sv`` each reach one case of
the design review document and check that the case really occurred, besides
the scoreboard's checks.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Case
   * - ``review_shared_profile``
     - overflow flows of two classes charged to their shared entries with
       shared profiles of different weights, swapped by a commit under
       traffic
   * - ``review_flush_classes``
     - sets holding live flows of several classes, one class flushed, and new
       keys that must reuse only the flushed ways
   * - ``review_flush_saturated``
     - a flush under a descriptor in every cycle; the sweep ends through
       forced slots within 34 x 4,096 cycles and a second flush is accepted
   * - ``review_unpin_aging_fast``, ``review_unpin_aging_slow``
     - pinned flows idle far past AGE_LIMIT, unpinned, then sending again,
       with the scrub fast and slow
   * - ``review_first_cycle``
     - a descriptor and an access in the first cycle after reset, after the
       init sweep and after an init sweep caused by a hash key write
   * - ``review_evict_in_flight``
     - delete, install eviction, flush marker and aging of a flow whose
       descriptors are in the pipeline
   * - ``review_scrub_flush``
     - ``FLUSH`` written again as soon as the last write is accepted, with
       ``STATUS`` read between, under a descriptor in every cycle, at
       ``SCRUB_CFG`` = 4 in a build with ``EPOCH_W`` = 6, until the epoch
       horizon has passed, so that scrub passes turn late while flush sweeps
       run; two flows of class 6 in sets far from the start of a pass, sent
       in window 1 and again after the horizon
   * - ``review_flow_distance``
     - the same flow at distances 1 to 6, with idle cycles or descriptors of
       other sets between, as a new flow and as a hit, six patterns ending
       across a window boundary, at a share of 1,024 bytes per window amid
       random traffic at 60% load
   * - ``review_location_row``
     - flows of the sixteen sets of one location row under a programmed hash
       key, pairs of one set and of two sets of the row at every distance
       from 1 to 6, dense traffic of the row with install, read, look up and
       delete commands in its sets, and an ``AGE_LIMIT`` write in the middle
       of that traffic, which resumes straight after the sweep
   * - ``review_commit_clamp``
     - commits lowering ``ARMAX`` and raising ``ARMIN`` to the same value,
       with a descriptor of the class in every cycle from b-3 to b+3: class 3
       down and up, class 7 down in a boundary cycle in which it steps
       (``TUPD_CFG`` = 8), class 0 down with its visit in b+1
   * - ``review_tupd_min``
     - ``TUPD_CFG`` writes of 0 to 7 and of a word whose field is 7, then 8;
       all classes with queues forced full, then empty after a whole window
       without traffic has cleared their seen flags, then half of them full
       and half empty or between the thresholds, with ``AR_STATUS`` read back
       to back at ``TUPD_CFG`` = 8
   * - ``review_commit_profile``
     - two commits changing the default and shared profiles of class 2, with
       a new flow of the class in every second cycle from b-8 to b+8 and a
       flow of a full set of the class in the others
   * - ``review_read_index``
     - the read command on a way freed by a delete and reused, the four ways
       of a set filled by two classes whose later flows fall back to their
       shared entries, stale ways before and after the scrub pass reaches
       them and after a new flow takes one, and flushed ways before and after
       the flush sweep reaches them

Beyond the scoreboard, each of these tests checks its purpose as follows.
``review_flow_distance``, ``review_location_row`` and ``review_read_index``
work every test flow's ct and cprev from its own logged lengths with the
rollover rule, independently of the model, and compare them with the look-up
results; they read every way of the test sets and require each flow live in
exactly the way its verdicts name. ``review_read_index`` also compares every
field of each way read with the valid, live and stored values it must have.
``review_location_row`` reads the four ways of every set of the row after the
key sweep, and of a second row that no traffic touches after the
``AGE_LIMIT`` sweep, and requires every field to be zero. The planned
descriptors of all three must be accepted in the cycles they were planned
for. ``review_scrub_flush`` requires every scrub pass that turns late in the
run to be seen active and to end within 12 x 4,104 cycles of turning late,
at least four flushes to be accepted, and every descriptor that the two idle
flows send after the horizon to have its verdict.

The faults these tests were written against show as follows:

* a descriptor that misses the update of the same flow two stages ahead
  leaves ct below the sum of the flow's lengths, or inserts the flow a second
  time, which the count and way checks of ``review_flow_distance`` report;
* a location row read that meets the write of its row returns unknown bits
  in the RTL model of the register file, so ways are read from a random copy,
  and the look-up counts, the way checks and the cleared-row checks of
  ``review_location_row`` fail;
* a clamp one cycle late stamps the old AR on the descriptor in b+1, which is
  then admitted where the lowered limit drops it, or dropped where the raised
  limit admits it, and ``AR_STATUS`` differs from the model;
* a ``TUPD_CFG`` of 1 to 7 accepted fails the error checks, and a class that
  loses every second step at ``TUPD_CFG`` = 8 needs 16 cycles a step instead
  of 8, outside the bound of 8 cycles a step plus 64 that
  ``review_tupd_min`` allows;
* class settings taken from the active bank install the flows accepted from
  b-8 to b with the new default profile, which their look-ups report.

The tests in ``dv/tests/brc_afd_cov_tests_pkg.sv`` close coverage gaps:
``long_windows`` (T_w of 2^17 to 2^20), ``ar_min_step``, ``scrub_forced`` (a
scrub pass past its deadline under full load), ``evict_in_flight``,
``install_evict_status``, ``rand_config`` (random shadow banks committed under
traffic) and ``saturate_ways``. ``make coverage`` runs every list of ``make
test`` with line, branch, toggle and user coverage, except the experiments
(``exp_*``), and checks 90% of lines and branches and every cover point of
``dv/coverage/brc_afd_cover.sv`` and the checkers. The experiments take half
the simulated cycles of the lists, and in the CI run of commit 6857a3c they
reached no line, branch or cover point that the other runs missed, so they
run in ``make test`` only.
Verilator counts procedural code and conditional operators only, so
continuous assignments without one carry no line point; toggle coverage is
reported for them and is not gated.

Flow-table tests
----------------

The tests in ``dv/tests/brc_afd_table_tests_pkg.sv`` load the flow table, the
sweeps, reset and the flow control at the ports. They log every acceptance
and every verdict at the ports. A count is worked out from the logged lengths
with the rollover rule, on window indices that neither wrap nor saturate, and
a placement is worked out by replaying the rules of the interface
specification on a table kept by the test. A command is placed in the first
cycle from the completion of its ``CMD_CTRL`` write in which no descriptor is
accepted.

.. list-table::
   :header-rows: 1
   :widths: 22 42 36

   * - Test
     - Drives
     - Checks beyond the scoreboard
   * - ``ct_max_length``
     - T_w = 2^14 and a descriptor of 16,383 bytes in every cycle of windows 1
       to 6: one flow in windows 1 to 3 and 6, three flows charged to the
       shared entry behind a set of four pinned flows in window 4, and all
       four in turn in window 5, with a look up of the first flow in window 3
       and in the idle window 7
     - C and R of every verdict equal to the counts of the logged lengths and
       below 2^28 - 1, both records peaking at exactly 2^14 x 16,383 =
       2^28 - 2^14, one acceptance in every cycle of each window except the
       forced slot of the first look up, ``ct`` and ``cprev`` of each look up
       as worked from the log, with ``cprev`` at the peak
   * - ``table_overload``
     - six flows in every set (24,576 in all) in random classes at full load,
       first set by set, then the sets in turn, then 30,000 descriptors of
       which half fall in four sets that 19 commands aim at: an evicting
       install, four pinned installs filling a set and a fifth that fails,
       unpins, installs and a delete in that set, reads, a delete, set
       profile and look ups, and then a flush of class 6 under the rest of
       the traffic. With ``+AGE=2`` the same runs at T_w = 2^14 and
       ``AGE_LIMIT`` = 2, so that flows go stale between their visits
     - exactly two shared verdicts per set in the first pass, and in the
       second without aging (fewer with it), the way or shared entry of
       every verdict and ``FAIL``, ``HIT`` and ``FLOW`` of every command equal
       to the replay with aging and flush marks, flows of class 6 inserted
       again after the marker, every command and the marker started in the
       forced slot 32 cycles after its write and no other forced slot before
       the flush
   * - ``cmd_in_flight``
     - look up, read, set profile, pinning install, unpin, delete and
       evicting install on a flow of a full set, and an install of a new
       flow, each started in a gap with a descriptor of the flow in every
       stage from S1 to S12 and the flow sent again in the 12 cycles after
       the gap, with lengths of 0, 1 and 16,383 bytes among others and a
       default and shared profile of weight zero, and a look up and an unpin
       of a pinned flow started in the first cycle of a window with the flow
       in flight from the window before
     - each command started in its gap, verdicts that change exactly at the
       command because weight zero drops a descriptor exactly when its
       counts are not both zero (so the zero-length descriptors of a
       re-inserted flow and of a fresh shared entry are admitted), the
       evicted flow charged to the shared entry from the next cycle, ``ct``
       and ``cprev`` reported by every look up, read and unpin as worked
       from the log, across the window boundary too
   * - ``reset_midway``
     - generation 1 at T_w = 2^14 with the static registers and the bank
       changed, a flush sweep running, traffic at full load and the verdict
       sink ready in 60% of cycles, then a reset in the access cycle of a
       ``CMD_CTRL`` write, and a second reset in the setup cycle of an
       ``LFSR_SEED`` write between a ``HASH_KEY_HI`` write and its init sweep
       with every credit in use. Between the resets, an install is written
       to complete three cycles before a ``HASH_KEY_LO`` write under full
       load, with a look up written after it and a new flow accepted in the
       completion cycle of the key write
     - each interrupted access completed in T0+1, every register at its
       reset value during the sweep, the command written across the reset
       run on the reset ``CMD_SIG`` and ``CMD_ARG`` straight after the sweep
       and failing, first acceptance in cycle 4,105, the pinned flow gone,
       mark 0 after the reset and 1 after a flush, ``GEN`` and ``EPOCH`` zero,
       statistics zero and then equal to the verdicts at the port, the seed
       written across the second reset loaded and the key write lost, with a
       new flow placed in way 0 of its set under the reset key. Around the
       key write, the install started in the cycle after the completion of
       the key write and placed under the old key, the flow of that cycle
       placed under the old key, the look up started after the sweep and
       failing, descriptors accepted again 4,121 cycles after the key write,
       and a new flow placed under the new key
   * - ``sink_stall``
     - a descriptor offered in every cycle with lengths of 0, 1 and 16,383
       bytes among others, ``vrd_ready`` low for about 8,600 cycles with a
       snapshot, two look ups and two flushes in the stall, then high for 1
       to 8 cycles between stalls of 200 to 2,000 cycles
     - 32 verdicts outstanding and no acceptance in the stall, the snapshot
       in the stall counting every accepted descriptor and later matching
       the verdicts at the port, the command busy when read in w+8 and done
       in w+9, each flush sweep ending 4,096 cycles after its marker with a
       ``FLUSH`` write refused one cycle and accepted two cycles after the
       last visit, the first acceptance two cycles after the first transfer,
       and the counters of every class equal to the verdicts at the port
   * - ``sweep_in_flight``
     - a flush of class 3 with idle slots and descriptors in every other
       cycle around the visits of two sets, where the flushed unpinned flow
       comes back one cycle before the visit and the pinned flow of the
       class is updated one cycle after it, and the other way round in the
       second set; then ``SCRUB_CFG`` = 4, ``AGE_LIMIT`` = 4 and T_w = 2^14
       with the same pattern for a stale flow and a pinned flow around two
       scrub visits of the pass of epoch 16
     - every visit in the planned cycle between the two descriptors, the
       returning flows placed in way 0 with counts from their return, the
       pinned flows with every count and, after the flush, the new mark,
       and the other flows of the sets in their ways with every count, all
       read back by look up and worked from the log

Reconfiguration tests
---------------------

The tests in ``dv/tests/brc_afd_reconfig_tests_pkg.sv`` probe commits,
weights, floors and classes under load. Each works its expected values again
from the interface specification, without the model, and also checks that it
reached the case it was written for.

.. list-table::
   :header-rows: 1
   :widths: 22 42 36

   * - Test
     - Drives
     - Checks beyond the scoreboard
   * - ``reconfig_commit_phase``
     - nine commits at T_w = 2^14 under a descriptor in every cycle, with the
       queues of classes 0 to 3 held full and those of classes 4 to 7 empty
       and without traffic. The ``TUPD_CFG`` of each generation (in turn 43,
       8191, 16381, 9, 11, 19, 53, 23 and 8) places the next commit 1 to 8 and
       then 0 cycles after an update cycle. Every commit changes the update period,
       limits and shifts of every class, among them an increase shift of 0 with
       ``ARMAX`` = 0xFFFFFF, a decrease shift of 0 down to an ``ARMIN`` of 0,
       ``ARMIN`` above ``ARMAX``, ``ARMIN`` equal to ``ARMAX``, an AR
       clamped to 0 that then climbs by the minimum step, and a ``QMAX`` of
       0xFFFFFF against the full queue, first with an average shift above 0
       and then with a shift of 0. ``AR_STATUS`` is read back to back
       from b-36 to b+50
     - every ``AR_STATUS`` read equal to AR worked cycle by cycle from the
       fair-share rules, and each corner setting reached; each commit at its
       planned distance from the update cycle; ``vrd_gen`` of every verdict
       equal to the number of commits before its acceptance cycle
   * - ``reconfig_floor_weight``
     - eight pinned flows of class 2, one per profile, at fixed rates under
       full load of the other classes, with AR fixed by ``ARMIN`` =
       ``ARMAX``. Three generations change T_w (2^14, 2^15, 2^14), AR, the
       weights (0, 1, 0x80, 0x100, 0x200, 0xFFFF) and the floors (0, 9,000,
       9,999, 30,000, 0x1FFFFF), with flows at exactly their floor, one byte
       above it and at exactly their weighted share, two of them sent in the
       first window of 2^16 cycles so that the next window has R equal to
       Aprev through kp = 2, and a weighted share of 2^28 + 4,095 bytes that
       saturates both allotments. One flow sends in every cycle from b-8 to
       b+8 of the two later commits, which turn its allotment from zero to
       the largest floor and back
     - every verdict of the eight flows equal to the drop rule worked from the
       flow's own lengths, the window shifts, the programmed weight, floor and
       AR and the LFSR sample of its place in the sequence; the flows planned
       within their allotment never dropped and those with an allotment of
       zero always dropped, in every verdict of the generation; R equal to
       Aprev reached; the verdicts around each commit turning exactly at
       b+1; ct and cprev of each flow against its lengths
   * - ``reconfig_classes_apb``
     - full load in all eight classes, each with its own thresholds, limits,
       shifts and profiles, and a queue depth that changes in every cycle and
       swings between half of ``QMIN`` and twice ``QMAX``. Every readable
       register is read under this traffic before and after a set of refused
       accesses, around a ``COMMIT`` write of 0 and around three commits. The
       last is requested in b+14 of the one before, after a request in b+11
     - shadow, static and write-only registers as written or at reset;
       ``STATUS`` with the generation, epoch and ``COMMIT_PENDING`` of its
       cycle; every ``AR_STATUS`` within the limits of its generation and
       changing only across a visit of its class or a commit; each snapshot
       equal to the verdicts of its class accepted by w-13; ``pslverr`` and
       zero data on every refused access, with nothing changed; no commit
       after a write of 0; the request in b+11 refused and the one in b+14
       carried out at the next boundary
   * - ``reconfig_hold_floor``
     - classes 4 to 6 with empty queues and AR free to rise from ``ARMIN``
       to ``ARMAX``, at ``TUPD_CFG`` = 64. Class 4 sends flows of weight 0
       and class 5 flows of weight 1/256 whose floor of 1,000 bytes is above
       their weighted share, all far above their allotment, and class 6 sends
       nothing. A commit then sets the weight of the class 4 profile to 1/256
     - AR of class 4 constant while its flows have weight 0, because they
       never set the hold bit; AR of classes 5 and 6 rising at every read
       until it reaches ``ARMAX``, and that of class 4 after the commit

Experiments
-----------

The experiments reproduce section 3.3 of "A Buffer Management Mechanism for
Achieving Approximately Fair Bandwidth Allocation in High-Speed Networks",
scaled to the 200 Gb/s drain of the egress queue model. They are in
``dv/tb/brc_afd_traffic_pkg.sv`` with the traffic sources, and run in CI from
the same test list as the functional tests, under the same scoreboard. The
deciding runs of ``exp_weighted_paper`` and ``exp_weighted_halving_commit``
take about three minutes each and run from ``dv/tests/experiments.txt`` with
``make experiments``, outside CI.

Sources
~~~~~~~

A constant-rate source sends packets of a fixed length at a fixed mean rate
from a random phase. It keeps its schedule when the port is busy and catches
up afterwards, so that its mean rate is exact. It ignores drops.

An AIMD source is a window-based sender in congestion avoidance, paced at
200 Gb/s. An admitted packet is acknowledged one reaction delay after it has
left the egress queue, and the window then grows by the increase step times
one segment squared over the window, which is the increase step in segments
per round trip. A drop is reported one reaction delay after its verdict and
multiplies the window by the back-off, down to two segments. Losses of
packets sent before the last cut belong to the same loss event and are
ignored. The segment, delay, starting window, increase step and back-off of
each experiment are given under `Settings`_.

A merging stimulus serves all sources of an experiment. In every cycle the
source that has waited longest is offered, with ties taken in rotation. The
stimulus keeps a shadow of the egress queue to give each admitted packet its
departure time, and writes every verdict to a CSV file.

Settings
~~~~~~~~

The register values below are written to the shadow bank and committed before
any traffic starts, and the sources start with the first window of the new
generation. All flows are in class 0. Floors are zero in every profile.

================ ============ ===================================================
Register         Value        Reason
================ ============ ===================================================
``WIN_CFG.K``    14           T_w = 2^14 cycles, 30 windows in about 500,000
                              cycles
``TUPD_CFG``     1,024        16 updates per window and four per AIMD round
                              trip, so AR moves little before the sources react
``AVG_SH``       5            the class is sampled every eighth cycle, so the
                              average follows the queue over 8 x 2^5 = 256
                              cycles, long against one 1,500-byte packet (23
                              cycles at the drain rate) and short against
                              ``TUPD``
``DEC_SH``       4            a step of 1/16; AR falls from the line rate to the
                              fair share of sixteen flows in 43 updates (under
                              three windows)
``INC_SH``       5            a step of 1/32, half the decrease, so that AR
                              rises gently into a queue that has just drained
``QMIN``         65,536       about 1,000 cycles of drain, so the queue does not
                              empty while AR is one step below balance
``QMAX``         262,144      about the bandwidth-delay product of the AIMD
                              round trip (267 KB)
``ARMIN``        0x0208D5     ``ARMAX`` / 64, the share of 64 equal flows
``ARMAX``        0x823555     the line rate (reset value), as AR_max is the link
                              capacity in the paper
================ ============ ===================================================

The shifts are written as ``CLS_CTRL`` = 0x000545 (default and shared profile
0). Profile weights are 0x100 (1.0) unless an experiment says otherwise.

The AIMD sources are set up as follows.

================ ==================== ============================ ==========================
Parameter        ``exp_unresponsive`` ``exp_weighted_aimd``,       ``exp_weighted_halving``
                                      ``exp_weighted_aimd_commit``
================ ==================== ============================ ==========================
Segment          1,000 bytes          256 bytes                    1,500 bytes
Reaction delay   4,096 cycles         16,384 cycles, one window    2,048 cycles
Starting window  10 segments          the flow's weighted share of as for
                                      the link rate times the      ``exp_weighted_aimd``
                                      reaction delay (flow i at    (flow i at 6 i segments)
                                      about 278 i segments)
Increase step    1 segment            8 segments per round trip    1 segment per round trip
Back-off         0.5                  0.98                         0.5
================ ==================== ============================ ==========================

``exp_weighted_halving`` runs the same five flows with the testbench's
default source, which halves its window once per loss event and adds one
segment per round trip. With the queue between ``QMIN`` and ``QMAX`` its
round trip is about 3,000 to 6,000 cycles, so the weight-5 flow (about 65
segments in flight) climbs back from a halving in about nine windows and the
weight-1 flow in about two. Every flow therefore goes through many cycles of
halving and recovery in its run.

Each weighted AIMD source starts with its weighted share, because from an
equal start the weight-5 flow would need about 200 windows of additive
increase to reach its share. The starting windows leave out the queue, so the
queue fills from empty, and AR stays at ``ARMAX`` until the average depth
reaches ``QMAX``, in window 30 on seed 1. The measured windows of
``exp_weighted_aimd`` are 51 to 60.

Weighted experiment settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The weighted target is decided by the four experiments below, with halving
sources at the paper's proportions, at a data-center round trip and across a
commit to T_w = 2^20, and with constant-rate flows at the line rate. Their
settings were fixed before their first run and are not changed after a
result. Registers not named in the table keep the values of `Settings`_. The
five flows are pinned with profiles 1 to 5 of weights 1 to 5, all in class
0, and every floor is zero. C is the drain rate of 3125/48 bytes per cycle,
so one window of 2^14 cycles carries 1,066,667 bytes.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Setting
     - ``exp_weighted_paper``
     - ``exp_weighted_halving``
     - ``exp_weighted_halving_commit``
     - ``exp_weighted_line``
   * - Packets
     - 1,500 bytes
     - 1,500 bytes
     - 1,500 bytes
     - 1,500 bytes
   * - Sources
     - halving source, one segment per round trip, window halved once per
       loss event
     - as ``exp_weighted_paper``
     - as ``exp_weighted_paper``
     - constant rate at C each, from a random phase
   * - Starting window of flow i
     - i/15 of C times the reaction delay plus ``QMAX``, 123 i segments
     - i/15 of C times the reaction delay, 6 i segments
     - as ``exp_weighted_halving``
     - none
   * - Reaction delay
     - 8,192 cycles
     - 2,048 cycles
     - 2,048 cycles
     - none
   * - Round trip assumed
     - 16,384 cycles
     - 3,000 to 6,000 cycles
     - 3,000 to 6,000 cycles
     - none
   * - T_w (``WIN_CFG.K``)
     - 2^14
     - 2^14
     - 2^14 for 40 windows, then 2^20 from a commit at the end of window 40
     - 2^14
   * - ``TUPD_CFG``
     - 1,024
     - 1,024
     - 1,024
     - 1,024
   * - ``INC_SH``, ``DEC_SH``, ``AVG_SH``
     - 5, 4, 5
     - 5, 4, 5
     - 5, 4, 5
     - 5, 4, 5
   * - ``QMIN``
     - 139,810 (0x022222)
     - 65,536
     - 65,536
     - 65,536
   * - ``QMAX``
     - 2,236,962 (0x222222)
     - 262,144
     - 262,144
     - 262,144
   * - ``ARMIN``, ``ARMAX``
     - 0x0208D5, 0x823555
     - 0x0208D5, 0x823555
     - 0x0208D5, 0x823555
     - 0x0208D5, 0x823555
   * - ``WIN_ALLOW``
     - 3,000 (reset value)
     - 3,000 (reset value)
     - 3,000 (reset value)
     - 3,000 (reset value)
   * - Seeds
     - 1, 2, 3
     - 1, 2, 3
     - 1, 2, 3
     - 1, 2, 3, 32
   * - Run
     - 600 windows
     - 260 windows
     - 40 windows of 2^14, then 8 windows of 2^20
     - 220 windows
   * - Warm-up
     - windows 1 to 100
     - windows 1 to 40
     - the 40 windows of 2^14 and windows 1 to 7 after the commit
     - windows 1 to 20
   * - Measured span
     - windows 101 to 600
     - windows 41 to 260
     - window 8 after the commit (2^20 cycles)
     - windows 21 to 220
   * - Loss events of the weight-5 flow needed in the span
     - 3
     - 10
     - 3
     - none
   * - Figure reported beside
     - windows 591 to 600
     - windows 251 to 260
     - each of windows 1 to 8 after the commit, and the eight together
     - windows 211 to 220
   * - Deciding run
     - ``make experiments``
     - ``make test``
     - ``make experiments``
     - ``make test``

The ``WIN_ALLOW`` row applied to a register that the final design does not
have, and the register held 3,000 bytes, its reset value, in every run.

The target is met when, on every seed, every flow is within 5% of its
weighted share over the measured span. A run whose span holds fewer loss
events of the weight-5 source than the table gives cannot decide the target
and fails, because the span was sized for that many halving cycles. The test
also prints the figure of the last ten windows and the standard deviation of
the weight-1 flow's throughput over the span, estimated from ten equal
batches of the span. Neither decides.

``exp_weighted_paper`` keeps the proportions of the third experiment of "A
Buffer Management Mechanism for Achieving Approximately Fair Bandwidth
Allocation in High-Speed Networks" (section 3.3.3) with the settings of its
section 3.1: a 10 Mb/s link, T_w of 50 ms, q_max of 128 KB equal to the
buffer, q_min of 8 KB, AR_max equal to the link rate, five TCP flows of
weights 1 to 5 and runs of 30 s. A window holds 62,500 bytes there and
1,066,667 bytes here, so ``QMAX`` is 2.097 windows of bytes, ``QMIN`` 0.131
windows, and 30 s is 600 windows. The paper gives no link delays. Its V-WFQ
queue in that experiment swings between 0 and 60 KB, which is 0 to 49 ms of
queueing at 10 Mb/s, half a window on average. The reaction delay, which
stands for the propagation part of the round trip, is set to that mean,
half a window, so the round trip is about one window and the 600 windows are
also about 600 round trips. The halving source stands for TCP Reno in
congestion avoidance. It has no slow start, so each flow starts with its
weighted share of the link rate times the reaction delay plus ``QMAX``, and
the queue reaches ``QMAX`` within the first round trips, as it would under
slow start. The egress queue model has no buffer limit, so the tail drop of
the 128 KB buffer is not reproduced. The paper's minimum guaranteed rate of
625 kb/s is left out, because it is 0.94 of the weight-1 share and would hold
the weight-1 flow within 6% of its share by itself. The paper's 1,000-byte
segments give 62.5 segments per window against 711 here, so every sawtooth
below is about eleven times longer in windows than in the paper.

``exp_weighted_halving`` and ``exp_weighted_halving_commit`` keep the
data-center round trip of the earlier ``exp_weighted_halving``, the 2,048-cycle
reaction delay and the controller settings of `Settings`_. The commit of
``exp_weighted_halving_commit`` is requested about 4,000 cycles into window
40, is carried out at its end and changes ``WIN_CFG.K`` only.

Measured span
^^^^^^^^^^^^^

The span of each experiment puts three standard deviations of the weight-1
flow's admitted bytes inside the 5% tolerance and, with halving sources,
holds the number of halving cycles of the weight-5 flow that the table gives.

A constant-rate flow at the line rate offers n = 2^14 x C / 1,500 = 711.1
packets per window, and flow i keeps each with probability p_i = i/15. Its
admitted packets are binomial, with a standard deviation of
sqrt((1 - p_i) / (n p_i)) of their mean per window, 14.0% for the weight-1
flow and 9.6% for the weight-2 flow, and 14.0% / sqrt(S) over S windows
(4.4% over ten). Three standard deviations are within 5% from S = 71
windows. The earlier design left all five flows 1.7% below their shares on
average over ten windows (see `Causes of the weighted misses`_), and that
level adds to the spread. ``exp_weighted_line`` therefore measures 200
windows, where three standard deviations are 3.0% and 2.0% of the tolerance
is left for the level.

A halving source at its allotment follows a sawtooth. Its window rises by
one segment per round trip from half its peak to the peak, is cut at a loss
and rises again, so its rate averages 0.75 of the peak, and the peak window
of flow i is W_i = (i/15) (C / 0.75) RTT / 1,500 segments. One cycle lasts
P_i = (W_i / 2) RTT, which grows with the square of the round trip. Over a
span S much longer than P from a random phase, the bytes above or below the
mean collected in a part cycle at each end of the span are
(A P / 4)(u^2 - u) at phase u, with variance (A P)^2 / 2,880 for a peak rate
A. Against the 0.75 A S bytes of the span, the standard deviation of the
mean is P / (28.5 S) for both ends together.

* ``exp_weighted_paper``, RTT = 16,384 cycles: W_1 = 63.2 segments, P_1 =
  31.6 windows and P_5 = 158 windows. The span of 500 windows holds 3.2
  weight-5 cycles, and the standard deviation of its mean is 0.22% for the
  weight-1 flow and 1.1% for the weight-5 flow (3.3% at three). The run
  length of 600 windows is the paper's, so no longer span is possible. A
  round trip of 1.3 windows would already leave only 1.9 weight-5 cycles in
  the span, and the run would then fail as unable to decide.
* ``exp_weighted_halving``, at the long end RTT = 6,000 cycles: W_1 = 23.1
  segments, P_1 = 4.2 windows and P_5 = 21.2 windows. Ten weight-5 cycles take
  212 windows, and the span is 220 windows, where the standard deviation of
  the mean is 0.07% for the weight-1 flow and 0.34% for the weight-5 flow.
* ``exp_weighted_halving_commit``, RTT = 6,000 cycles: the eighth window
  after the commit is 64 windows of 2^14 long and holds 3.0 weight-5 cycles.
  The standard deviation of its mean is 0.23% for the weight-1 flow and
  1.2% for the weight-5 flow (3.5% at three).

The sawtooth leaves out the spread of the peak from one cycle to the next,
which averages over the 15 to 52 weight-1 cycles of these spans. The runs of
the earlier design give no usable figure for it, because their allotments
did not bind (see `Causes of the weighted misses`_), and the spread of their
ten-window means, 20% to 40% for the weight-1 flow, came from that. The
batch estimate that every run prints shows whether a span fell short.

Definitions
~~~~~~~~~~~

Throughput x_i is the rate at which the admitted bytes of flow i leave the
egress queue, with the queue drained as a fluid at 3125/48 bytes per cycle.
Windows are the windows of the block, taken from the window mirror, and
figures are over the last ten windows of the run unless stated. With C the
drain rate and z_i the ideal throughput of flow i (weighted max-min fair,
with the offered rate as demand)::

    efficiency     = sum(x_i) / C
    fairness index = (sum(x_i / z_i))^2 / (N * sum((x_i / z_i)^2))

Each test computes its figures, prints a table of every flow and fails on a
missed target, so that the simulation result stands alone.
``scripts/fairness.py`` recomputes the figures in NumPy from the CSV file and
a JSON file with the windows and flows, both written by the test into the run
folder, prints one line per experiment and exits non-zero on a missed target
or a missing or unreadable result::

    python3 scripts/fairness.py build/runs --flows

Experiment list
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 48 34

   * - Test
     - Traffic
     - Target
   * - ``exp_sixteen``
     - sixteen constant-rate flows, flow i at i times C/16, 1,500-byte
       packets, 30 windows
     - fairness index at least 0.97 and efficiency at least 0.95
   * - ``exp_unresponsive``
     - one constant-rate flow at the line rate in 1,500-byte packets among
       fifteen AIMD flows, 30 windows
     - none; fairness index, efficiency and the unresponsive flow's
       throughput over its fair share are reported
   * - ``exp_weighted``
     - five constant-rate flows pinned by install commands with profiles 1
       to 5 of weights 1 to 5, each offering twice its weighted share in
       256-byte packets, 30 windows
     - every flow within 5% of its weighted share
   * - ``exp_weighted_line``
     - as ``exp_weighted``, with every flow at the line rate in 1,500-byte
       packets, 220 windows, seeds 1 to 3 and 32
     - every flow within 5% of its weighted share over windows 21 to 220
   * - ``exp_weighted_aimd``
     - five AIMD flows pinned with profiles 1 to 5 of weights 1 to 5, 60
       windows, seeds 1 to 3
     - every flow within 5% of its weighted share
   * - ``exp_weighted_halving``
     - as ``exp_weighted_aimd``, with the halving source, 260 windows, seeds
       1 to 3
     - every flow within 5% of its weighted share over windows 41 to 260
   * - ``exp_weighted_paper``
     - the halving flows at the proportions of the paper's third
       experiment, 600 windows, seeds 1 to 3, run by ``make experiments``
     - every flow within 5% of its weighted share over windows 101 to 600
   * - ``exp_weighted_halving_commit``
     - the traffic of ``exp_weighted_halving``; after 40 windows a commit
       sets T_w to 2^20; then 8 windows of 2^20, seeds 1 to 3, run by
       ``make experiments``
     - every flow within 5% of its weighted share over the eighth window
       after the commit
   * - ``exp_commit``
     - the traffic of ``exp_sixteen`` with flows pinned to profile 1 (flows
       1 to 8) and profile 2 (flows 9 to 16), both of weight 1; after 14
       windows a commit sets profile 2 to weight 2 and T_w to 2^15; then 10
       windows of 2^15
     - fairness index at least 0.97, against the new weighted shares, in
       every window from the eighth after the commit on
   * - ``exp_weighted_aimd_commit``
     - the traffic of ``exp_weighted_aimd``; after 50 windows a commit sets
       profile 5 to weight 4 and T_w to 2^15; then 18 windows of 2^15,
       seeds 1 to 3
     - fairness index at least 0.97, against the new weighted shares, in
       every window from the eighth after the commit on, and every flow
       within 5% of its new share over the last ten windows

The packets of ``exp_weighted`` are small because a random drop makes the
admitted bytes of a flow over ten windows binomial. At the line rate in
1,500-byte packets the standard deviation for the weight-1 flow would be
4.4% of its share, close to the tolerance. Offering twice the share in
256-byte packets brings it to 1.3%.

The verdicts of the experiments are fixed by the specification and compared
with the model one by one, so a block that passes the scoreboard also
reproduces the figures exactly. The AIMD sources react to those verdicts
only, so the AIMD experiments are deterministic as well.

The weighted AIMD experiments print a table of every window with AR over the
share of weight 1 and each flow's throughput over its share, and the number
of cuts and the window range of every source. Each test writes its own
figures into the JSON file, and ``scripts/fairness.py`` fails when the figures
it recomputes differ from them by more than 10^-6. For the experiments with a
measured span these are the deviation over the span, the deviation of the
figure beside it and the batch standard deviation. Loss events are a state
of the sources and cannot be rebuilt from the verdicts, so the script takes
the testbench's count and fails a run whose span holds fewer than it needs. Each line of
``dv/tests/known_failures.txt`` names one run by its test and seed, the one
target it misses (``share``, the weighted-share deviation), a bound equal to
the deviation measured on that run as the testbench prints it (``14.98%``),
and a reason, and a line that lacks any of them is rejected. Such a run is reported as
``KNOWN`` by ``scripts/run_tests.py`` and does not fail ``make test`` only
when every error it logs is a miss of that target within the bound, the error
count of its summary line agrees, and the simulator reports nothing else. Any
other error of such a run, a miss of another target, an assertion, a crash or
a time-out fails it as in every other test. ``scripts/fairness.py`` applies
the same lines to its own figures. A listed run that meets its target fails
until its line is removed. An undecided run and a disagreement with the
testbench always fail.

Traces
~~~~~~

An experiment run with ``+TRACE=file`` writes a per-window trace of its class
and of each of its flows to that file, one CSV row per window and flow. The
block's internal values are read from the reference model, which predicts
them bit-exactly, and the trace does not change the stimulus. The trace
checks that each flow's count equals the bytes of its verdicts in each
window. ``scripts/weighted_trace.py`` prints the figures used below from one
or more traces, over a chosen range of windows.

==================================== ==========================================
Columns                              Content
==================================== ==========================================
``window``, ``start``, ``length``    window number from 1, first cycle, cycles
``ar``, ``ar_min``, ``ar_max``,      AR of the class at the end of the window,
``ar_mean``                          its extremes and mean, in bytes per 2^14
                                     cycles (the allotment of weight 1)
``ar_rises``, ``ar_falls``           cycles in which AR rose or fell
``avg_min``, ``avg_mean``,           averaged depth in bytes
``avg_max``
``below_qmin``, ``above_qmax``       share of the cycles with the averaged
                                     depth below ``QMIN`` or at or above
                                     ``QMAX``
``depth_mean``, ``depth_max``,       queue depth in bytes, and the thresholds
``qmin``, ``qmax``                   of the active bank
``flow``, ``weight``                 source name, weight of its profile
``r``, ``c``                         count of the previous window and of this
                                     window (R and C at its end)
``allot``                            allotment A14 at the end of the window
``adm_bytes``, ``drp_bytes``,        admitted and dropped bytes and packets
``adm_pkts``, ``drp_pkts``           accepted in the window
``held_pkts``                        packets whose hold bit was set
``r_only_drops``, ``c_drops``        drops that the test on C would not have
                                     made, and drops that it made
``admit_expect``, ``admit_var``      sum of the admit probabilities of the
                                     flow's packets for a uniform u, and of
                                     their binomial variances
``cuts``, ``cwnd``, ``cwnd_peak``    loss events of the source in the window,
                                     its window in bytes at the end and at
                                     most
==================================== ==========================================

Results
~~~~~~~

The figures below were measured with the test lists of ``make test`` and
``make experiments``, with every verdict equal to the reference model's, and
agree with those that ``scripts/fairness.py`` recomputes from the verdicts.
For the experiments with a measured span the result gives the deviation over
the span first and the figure beside it second.

================================ ==== ======== ======== ========== ===================================
Test                             Seed Windows  Fairness Efficiency Result
================================ ==== ======== ======== ========== ===================================
``exp_sixteen``                  1    21..30   0.9979   0.9538     pass
``exp_unresponsive``             1    21..30   0.9434   1.0000     unresponsive flow at 1.757 times
                                                                   its share
``exp_weighted``                 1    21..30   1.0000   0.9870     largest deviation 1.72%
``exp_weighted_line``            1    21..220  1.0000   0.9887     1.66%, 2.56% over 211..220
``exp_weighted_line``            2    21..220  0.9999   0.9863     2.31%, 5.39% over 211..220
``exp_weighted_line``            3    21..220  1.0000   0.9874     2.66%, 3.81% over 211..220
``exp_weighted_line``            32   21..220  1.0000   0.9915     1.73%, 2.97% over 211..220
``exp_commit``                   1    15..24   0.9985   0.9499     fairness index at 0.97 or above
                                                                   from the second window after the
                                                                   commit
``exp_weighted_aimd``            1    51..60   0.9958   1.0000     14.98% (flow 1), target missed
``exp_weighted_aimd``            2    51..60   0.9995   1.0000     5.12% (flow 1), target missed
``exp_weighted_aimd``            3    51..60   0.9991   1.0000     5.36% (flow 3), target missed
``exp_weighted_aimd_commit``     1    59..68   0.9990   1.0000     6.71% (flow 1), target missed
``exp_weighted_aimd_commit``     2    59..68   0.9987   1.0000     7.87% (flow 1), target missed
``exp_weighted_aimd_commit``     3    59..68   0.9981   1.0000     9.84% (flow 1), target missed
``exp_weighted_halving``         1    41..260  0.9831   0.9688     22.97% (flow 5), 35.32% over
                                                                   251..260, target missed
``exp_weighted_halving``         2    41..260  0.9857   0.9665     20.56% (flow 5), 40.26% over
                                                                   251..260, target missed
``exp_weighted_halving``         3    41..260  0.9944   0.9565     10.54% (flow 1), 20.34% over
                                                                   251..260, target missed
``exp_weighted_halving_commit``  1-3  48                           see Known issues
``exp_weighted_paper``           1-3  101..600                     see Known issues
================================ ==== ======== ======== ========== ===================================

The windows of ``exp_commit`` are those after the commit, those of
``exp_weighted_aimd_commit`` are the ninth to the eighteenth after it, and
window 48 of ``exp_weighted_halving_commit`` is the eighth window of 2^20
cycles after its commit.

``exp_weighted_line`` meets the target on its four seeds. The batch standard
deviation of the weight-1 flow over the span is 0.75% to 1.16%, against the
binomial 0.99%, and the ten-window figure of seed 2 alone is above 5%, as the
binomial spread of 4.4% over ten windows lets it be. ``exp_weighted`` meets
it as before.

The experiments with responsive sources miss the target on every seed. In
``exp_weighted_halving`` the batch standard deviation of the weight-1 flow
over the 220 windows is 2.2% to 2.3%, where the sawtooth estimate under
`Measured span`_ gave 0.07%, so three standard deviations are about 7% and
the span is shorter than the target needs. The causes are under `Causes of
the remaining misses`_.

The largest deviations of the responsive experiments are compared below with
two earlier states of the drop rule. The first revision gated the test on R
by an allotment for the elapsed part of the window, and was replaced by the
current rule because it made ``exp_weighted_aimd`` worse. Before the change
the rule had no hold bit, and AR rose below ``QMIN`` at every update.

=============================== ================== ================== ================
Test, seeds 1 to 3              Before the change  First revision     Current design
=============================== ================== ================== ================
``exp_weighted_aimd``           4.40, 5.52, 3.61%  21.2, 12.2, 6.4%   14.98, 5.12,
                                                                      5.36%
``exp_weighted_aimd_commit``    9.47, 8.16, 6.78%  8.7, 10.3, 13.6%   6.71, 7.87,
                                                                      9.84%
``exp_weighted_halving``        62.4, 108.4,       18.9, 25.8, 25.6%  22.97, 20.56,
                                29.6% (ten                            10.54%
                                windows)
``exp_weighted_halving_commit`` not run            52.8, 14.1, 14.5%  see Known issues
``exp_weighted_paper``          not run            59.9, 44.0, 55.8%, see Known issues
                                                   too few loss
                                                   events to decide
=============================== ================== ================== ================

The efficiency of ``exp_sixteen`` fell from 0.9891 before the change to
0.9538, close to the limit of 0.95, and has not been traced.

The AIMD settings were chosen by comparing the source settings below with
seed 1 on an earlier fair-share controller. That controller averaged each
class in every cycle at an average shift of 8, which gives the same time
constant of 256 cycles, and was otherwise set as under `Settings`_.

========================== ======================= ==============================
AIMD settings              ``exp_weighted_aimd``   ``exp_weighted_aimd_commit``
========================== ======================= ==============================
as ``exp_unresponsive``,   46.7%; AR left          below 0.97 in the last window;
and a commit that set      ``ARMAX`` in window 32  40.5%
profile 1 to weight 2      and few flows were
after 40 windows           dropped
as in `Settings`_          4.40%                   from window 1; 9.47%
as in `Settings`_, with an 41.3%; AR left          from window 6; 8.51%
increase step of 4 and a   ``ARMAX`` only in
back-off of 0.96           window 59
========================== ======================= ==============================

The settings of the second row are the ones in use. The V-WFQ paper gives no
figure per flow for its weighted TCP run (section 3.3.3, figure 9). It
reports the throughput of V-WFQ as proportional to the weight and close to that of DRR.
For one UDP flow among fifteen TCP flows (section 3.3.2) it reports the UDP
flow at about twice its fair share and most TCP flows above 85% of theirs.

Causes of the remaining misses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The misses of the current design were traced on seeds 1 to 3 of
``exp_weighted_halving``, ``exp_weighted_aimd`` and
``exp_weighted_aimd_commit`` (``+TRACE``, see `Traces`_), and the figures are
from ``scripts/weighted_trace.py`` and the trace files. Every allotment is its
weight times AR, so AR over the weight-1 share is also every flow's allotment
over its share.

``exp_weighted_aimd`` misses because AR stops moving above the shares while
the averaged depth stays between ``QMIN`` and ``QMAX``. AR holds at 1.1633
times the weight-1 share from window 47 on seed 1, and at 1.0576 from window
41 on seed 2 and from window 38 on seed 3. Over windows 51 to 60 the averaged
depth never falls below ``QMIN`` and never reaches ``QMAX`` (its extremes are
1.87 to 2.45 ``QMIN`` and 0.67 to 0.84 ``QMAX``), so every step of the class
takes the case that keeps AR. The held flag plays no part there. It is set in
9 or 10 of the ten windows by the weight-1 flow, whose count is 1.24 to 1.30
of its allotment on average, but it counts only below ``QMIN``. The weight-1
flow loses 17% to 24% of its bytes and admits 0.99 to 1.00 of its allotment,
so it takes the whole excess of AR over its share, while the flows of weights
3 to 5 stay at 0.83 to 0.87 of their allotments and are not dropped. The
admitted total is 0.99 to 1.02 of the link, so the queue grows slowly (on
seed 1 the mean averaged depth rises from 94 KB in window 48 to 186 KB in
window 60) and does not reach ``QMAX`` within the run. The level of AR was set
by the last rise before the hold. On seed 1 the averaged depth was below
``QMIN`` for 62% of window 47, with the weight-1 flow held, and AR rose by
five steps of 1/32 from 0.9974 times the share. The weight-1 flow ends at
1.150, 1.051 and 1.038 of its share on seeds 1 to 3, and on seed 3 the
deciding deviation is that of the weight-3 flow, at 0.946.

``exp_weighted_aimd_commit`` misses in the same way. Over windows 9 to 18
after the commit the averaged depth is never below ``QMIN``, and AR holds at
1.086 and 1.083 times the weight-1 share on seeds 1 and 2. On seed 3 it falls
once, from 1.187 to 1.043, when the averaged depth reaches ``QMAX`` for 0.7%
of the span. The weight-1 flow's count passes its whole-window allotment in 6
or 7 of the ten windows, it takes 15 to 17 loss events, loses 7% to 8% of its
bytes and admits 1.07 to 1.11 of its share. The weight-5 flow admits 0.99 to
1.01 of its own.

``exp_weighted_halving`` misses because the weight-1 flow keeps AR rising
below ``QMIN`` while the heavier flows, cut several times in one window, do
not use their allotments. Over windows 41 to 260 the averaged depth is below
``QMIN`` 31% to 38% of the time, in 82 to 94 of the 220 windows and down to
0.002 ``QMIN``, and at or above ``QMAX`` 2.2% to 2.8% of the time, in 16 to 21
windows. A packet with its hold bit set arrives in 95 to 107 windows, and in
50 to 64 of the windows below ``QMIN``. AR rises in 59 to 69 windows (149 to
199 steps) and falls in 16 to 20 (76 to 98 steps), and stands at a median of
1.58 to 1.61 times the weight-1 share, between 0.80 and 2.16.

The lighter flows reach their whole-window allotments most often, and they
set the held flag.

================ ======== ======== ======== ======== ========
Flow weight      1        2        3        4        5
================ ======== ======== ======== ======== ========
Windows above    47-59    27-33    18-24    14-20    12-15
allotment
Loss events      173-197  95-114   70-81    52-72    57-63
Windows with a   73-82    45-52    30-38    20-30    20-23
loss event
C/allotment in   0.72-    0.63-    0.55-    0.52-    0.58-
loss windows     0.76     0.69     0.68     0.63     0.65
C/allotment in   0.54-    0.46-    0.39-    0.36-    0.23-
the next window  0.65     0.52     0.47     0.45     0.35
Mean window,     12.8-    24.1-    33.4-    42.8-    46.4-
segments         13.8     27.5     38.7     50.2     52.7
Admitted/share   1.105-   1.048-   0.962-   0.922-   0.770-
                 1.133    1.143    1.082    1.042    0.914
================ ======== ======== ======== ======== ========

A flow takes two to three loss events in each window with a loss, and up to
six. 60% to 79% of the weight-5 flow's drops and 69% to 74% of the weight-1
flow's are made on R alone, because R stays at the count of the window before
the cut. The weight-5 flow therefore falls to 0.23 to 0.35 of its allotment
in the window after a loss and climbs back by one segment per round trip,
and its window averages about that of the weight-4 flow, 3.4 to 4.1 times
the weight-1 flow's instead of 5. The queue empties after these cuts, and
each rise of AR that the held weight-1 flow allows raises the other
allotments further above their use.

``exp_weighted_paper`` and ``exp_weighted_halving_commit`` have not been
traced on the current design. Their figures are in Bracciano-AFD, section
Measured results.

Causes of the weighted misses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The design before the changes to the drop rule, the LFSR and the fair-share
rise missed the weighted target on seven of its nine runs with responsive
sources, and with line-rate flows on 14 of seeds 11 to 40. Its misses were
traced (``+TRACE``, see `Traces`_) on seeds 1 to 3 of the 60-window
``exp_weighted_halving`` and of ``exp_weighted_aimd_commit``, and on seeds 11
to 40 of the 30-window ``exp_weighted_line``, with every verdict equal to the
model's. The figures are from ``scripts/weighted_trace.py``. Because every
allotment is its weight times AR, AR over the weight-1 share is also every
flow's allotment over its share.

``exp_weighted_halving`` missed because the allotments stopped binding and the
sources then shared the link by their own dynamics. Over windows 11 to 60:

* After a round of losses the averaged depth falls below ``QMIN`` for 11% to
  16% of the time, in three or four episodes of two to five windows, down to
  0.004 to 0.15 of ``QMIN``. AR rises by 1/32 at each of the 16 updates of a
  window below ``QMIN``, whether or not a flow is held, a factor of 1.64 per
  window, and reaches
  5.3 to 6.3 times the weight-1 share. The queue then stays between ``QMIN``
  and ``QMAX`` for about ten windows, where AR holds, at a median of 1.9 to
  2.9 times the weight-1 share at the window ends.
* With every allotment about twice its share, the weight-1 flow's count is
  above its allotment in 14% to 20% of the windows and the weight-5 flow's in
  2% to 4%. The sources have about the same round trip and each adds one
  segment per round trip, so their windows average 19 to 24 segments for weight 1 against 58 to 68
  for weight 5, a ratio of 2.5 to 3.5 instead of 5. The weight-1 flow admits
  1.38 to 1.79 of its share and the weight-4 flow 0.73 to 0.85.
* 75% to 81% of all drops fall on packets whose current count is within the
  allotment, so R alone drops them. R is the count of the previous window and
  stays high for the whole window after the source has halved, so a flow that
  loses is dropped and cut again in the same window. The 33 to 36 windows
  with a loss event in each run hold 63 to 70 loss events, up to four in one
  window, and in 21% to 24% of them the flow is also dropped on R alone in the
  next window. In its windows with a loss event the weight-1 flow's count is
  0.63 to 0.87 of its allotment on average.

``exp_weighted_aimd_commit`` missed because AR held above the shares and only
the weight-1 flow reached its allotment. Over windows 9 to 18 after the commit
the averaged depth stays between ``QMIN`` and ``QMAX`` (below ``QMIN`` at most
2% of the time, never above ``QMAX``), and AR holds at 1.01 to 1.22 times
the weight-1 share. The weight-1 flow admits 0.97 to 0.99 of its allotment,
with a count of 1.07 to 1.09 of it, while the flows of weights 2 to 5 admit
0.85 to 0.95 of theirs. Its source adds eight 256-byte segments per round
trip, about 3% of its share against 0.6% for the last flow, and keeps 98% of
its window on a loss, so it loses 7% to 11% of its bytes and takes 15 to 17
loss events in the ten windows, against 0 to 6 for the weight-5 flow and at
most 2% of their bytes for the others. Its count changes by less than 1.5%
from one window to the next on average, so the lag of R adds little here. The excess of the
allotments over the link goes to it, and it ends 6.8% to 9.5% above its new
share.

In ``exp_weighted_line`` the weight-1 deficit was a bias, not spread. Over
windows 21 to 30 of seeds 11 to 40 the weight-1 flow ends 3.1% below its
share on average (standard deviation 3.9% across seeds), the weight-2 flow
2.4% below, and no flow of any seed is more than 5% above its share. Two
effects add up:

* All five flows run below their shares together, by 1.7% on average
  (standard deviation 0.8%), because AR oscillates. The averaged depth is at
  or above ``QMAX`` 15% of the time, AR falls as low as 0.56 times the
  weight-1 share, and the averaged depth then falls below ``QMIN`` 34% of the
  time, down to 416 bytes, with the queue empty at times.
* The 16-bit LFSR samples each flow from a fixed subset of its states. The
  five flows arrive in a fixed rotation (in all 106,665 verdicts of seed 32
  each descriptor is of the flow five places before it), so a flow draws
  every fifth sample, from one of five cosets of the period of 65,535. With u
  recomputed from the seed and the order of the logged verdicts, the share of
  the weight-1 flow's own samples at or above its drop threshold in windows
  21 to 30 takes only five values across the 30 seeds, 0.90, 0.96, 0.975,
  0.977 and 1.02 of 1/15, set by the flow's place in the rotation. Its
  admitted fraction follows that share with a correlation of 0.96 and a
  residual standard deviation of 1.1%, and the admitted packets of the
  weight-1 flow fall 0.67 binomial standard deviations below their expectation
  on average (the weight-2 flow 0.79). The seven seeds at 0.90 are seven of
  the nine on which the weight-1 flow ends more than 5% below its share.

With the prime-period LFSR the sample subset no longer depends on the
rotation, and the binomial spread of 4.4% over ten windows remains, which is
why ``exp_weighted_line`` now measures 200 windows.

Port assertions
---------------

``brc_afd_top_chk`` is bound to ``brc_afd_top`` and checks the outputs at the
ports: quiet outputs in reset with the verdict fields and ``apb_prdata`` at
zero, known outputs after it, a verdict held until its transfer, and the APB4
completer timing. On the inputs it checks only the
APB4 requester rule of holding a transfer from its setup cycle to its
completion. The rule is checked only while the block is out of reset, because
the interface specification (Bracciano-AFD interface specification, section
Reset) places no rule on the requester during reset, so an access can be held
across a reset or dropped in it. Write data and strobes are compared on writes
only, because a read leaves them undefined. ``a_master_holds_access`` in
``brc_afd_config_chk`` applies the same rule from the first cycle after reset.

Nothing is asserted on ``desc_valid``, the descriptor fields, ``vrd_ready`` or
``q_depth``. The descriptor stream places no rule on ``desc_valid`` or the
payload between acceptances (same specification, section Descriptor stream).
An assertion that an offer is held until it is accepted would therefore be
wrong, and ``desc_offer_change`` trips one in its first init sweep.

Cover points
------------

The bound checkers in ``dv/checkers`` hold the following cover points.

=========================== ===================================================
Checker                     Event
=========================== ===================================================
``brc_afd_config_chk``      commit carried out in the completion cycle of its
                            request; a profile other than 0 read at S8 from
                            the bank that is not active; shadow write refused
                            while a commit is pending; bank refill; table
                            command result
``brc_afd_sched_chk``       init sweep restarted by a second request; command
                            forced after waiting 32 cycles; all 32 credits in
                            use
``brc_afd_meter_chk``       window boundary; boundary with a change of window
                            length; epoch wrap
``brc_afd_fairshare_chk``   AR at ``ARMIN`` and at ``ARMAX`` in the cycle
                            after the step of its class, per class; commit in
                            an update cycle; commit in the cycle of a step;
                            commit while some classes but not all have their
                            step flag; step in an update cycle
``brc_afd_store_chk``       youngest older update of the set at S6 at each
                            age from 1 (the operation at S9) to 6, from the
                            history or from the macros; location row read
                            that meets the write of its row, in another set
                            and in its own set
``brc_afd_decide_chk``      verdict held by ``vrd_ready`` low; drop; a
                            descriptor over its allotment admitted by the
                            random sample
``brc_afd_counters_chk``    snapshot of a class in a cycle in which its
                            counters update
``brc_fifo_chk``            FIFO full; pop while full
=========================== ===================================================

Several tests also check that they reached their condition, for example a
credit stall, a verdict charged to a shared entry or a forced slot, and fail
otherwise.

Unit testbenches and proofs
---------------------------

The flow state store and the flow lookup have testbenches of their own in
``dv/unit``, run by ``make test-unit``. The store testbench drives way reads
and init visits from S3 to S8 on the simulation models of the SRAM and
register file macros. It places two writing operations of one location row
at every distance from 1 to 6 (the same set and ways, the same set and other
ways, or another set of the row), runs init sweeps with and without other
operations between the visits, and resets in mid-traffic. It checks the row
seen in S6 against every update of the operations at S9 and beyond, because
the lookup merges the operations at S7 and S8 itself. The register file model
of this testbench returns random data for a row read and written at the same
edge. The lookup testbench drives stamped operations against a model of the
store and checks its results and the final table against a reference of its
own. The verdict FIFO, the scheduler, the store and the forwarding between
the lookup and the store are also proved with SymbiYosys, as described in the
formal proofs document.

Gate-level tests
----------------

``make gates`` runs three tests of the full-size netlist of ``make synth`` in
Icarus Verilog 13, with the platform's RVT cell models and ``empty.v``. The
netlist is synthesized first when it is missing or older than the RTL. This
is a release check and is not part of ``make ci``. The cells have no delay,
so the testbench (``dv/gates/brc_afd_gate_tb.v``) applies the inputs of a
cycle just after the clock edge and samples the outputs just before the next
one. The tests also run on the RTL with the same macro models, so that a
failure can be placed in the design or in synthesis.

Macro models
~~~~~~~~~~~~

``dv/gates`` holds models of the two macros, written from the pin lists and
timing arcs of their Liberty files. Every enable is active high.

=================== ==========================================================
Macro               Model
=================== ==========================================================
fakeram7_2048x39    Single port without a write mask. A read (``ce_in`` high,
                    ``we_in`` low) registers the word on ``rd_out`` at the
                    clock edge. After a write or an idle cycle ``rd_out`` is
                    unknown, because the wrapper uses read data only in the
                    cycle after a read.
fakeregfile_128x64  Read port on ``rclk``, write port on ``wclk`` with a bit
                    mask. ``rdata_out`` is unknown after a cycle without a
                    read, and the whole row is unknown after a read of the
                    row written at the same edge, because the Liberty file
                    leaves that case open.
=================== ==========================================================

Contents start unknown, or from a seeded pattern with ``+macro_seed``. An
unknown enable, or an unknown address or mask while enabled, in any cycle
after the one in which reset is asserted fails the test.

The location table is read and written by whole 64-bit rows (the wrapper
drives every mask bit high). A read that meets the write of its row at the
same edge takes the written row from a register of the store, so the store
never uses the macro's output for such a read. The behavioural model of
``brc_regfile_1r1w`` in RTL simulation returns the whole row as unknown in
that case as well, so any dependence on the macro's collision output shows in
every test, the init sweep included. The testbench reports the number of
edges at which one location row is read and written.

Netlist test
~~~~~~~~~~~~

The case is held in ``dv/tests/cases``: ``gate_case_stim.txt`` has the inputs
of every cycle and ``gate_case_expect.txt`` the outputs that the
specification fixes in every cycle. Both are written by the Verilator test
``gate_case`` (``dv/tests/brc_afd_gate_case_pkg.sv``) with ``make
gate-case``. The verdicts, read data, masks and ``pslverr`` come from the
reference model, and ``desc_ready``, ``vrd_valid`` and ``apb_pready`` follow
from the port timing rules of the specification (latency, credits, init
sweep, one wait state). The same run compares the RTL with these values in
every cycle after the first, and ``make gates`` repeats it and fails when the
files it writes differ from the committed ones.

The case lasts 7,236 cycles:

* reset for four cycles;
* during the init sweep, reads of ``ID``, ``STATUS`` and ``LFSR_SEED``, a
  seed write, a shadow write, a commit request that stays pending because its
  boundary lies beyond the case, a refused shadow write, a write with partial
  strobes and a read of a reserved address;
* 3,000 cycles with a descriptor offered in every cycle. Half come from two
  flows of 12,000 to 16,383-byte packets that outgrow their allotment, and
  the rest from six flows of one set (two fall back to the shared entry),
  40 light flows of all classes and a few new flows. The verdict sink is
  always ready, then ready in 80% of cycles, then in bursts;
* a snapshot of class 0 read back, with ``AR_STATUS[0]`` and ``STATUS``.

It holds 2,323 verdicts, 223 of them drops and 72 charged to a shared entry,
677 cycles with every credit in use, and 21 register accesses, 3 of them
refused.

The netlist starts with every flop unknown and the macros from a seeded
pattern. In every cycle the testbench compares ``desc_ready``, ``vrd_valid``,
``apb_pready`` and ``apb_pslverr``, the verdict fields whenever a verdict is
expected, and ``apb_prdata`` under the model's mask whenever an access
completes. It stops at the first difference or unknown value and prints the
stimulus, expected and seen lines of that cycle.

X-start test
~~~~~~~~~~~~

Every flop and macro word starts unknown, and the inputs are unknown until
cycle 0. Reset is low in cycles 0 to 3, so T0 is cycle 6. From T0 a read of
``ID`` is started and one descriptor of class 5 is offered until it is
accepted, with ``vrd_ready`` high. The test fails when:

* ``desc_ready``, ``vrd_valid``, ``apb_pready`` or ``apb_pslverr`` is unknown
  in any cycle up to T0 + 4,156, or high before T0;
* ``desc_ready`` is first high in a cycle other than T0 + 4,104;
* the read does not complete in T0 + 2 with the ``ID`` value;
* the descriptor is not accepted in T0 + 4,104, its verdict is not offered 13
  cycles later, or the verdict is not an admit of class 5 and generation 0
  with every field known (a new flow within its allotment is never dropped);
* a macro control pin is unknown.

It also reports the cycles in which any data output is unknown.

X-start test with traffic
~~~~~~~~~~~~~~~~~~~~~~~~~

The X-start test holds ``q_depth`` at zero, so AR stays clamped at ARMAX and
the fair-share step never meets an unknown input. The second X-start run
(``+xdepth``) starts the same way and runs 16,000 cycles past the init sweep
at the reset settings (T_w = 2^16, t_update = 1,024):

* from T0 + 4,304 to T0 + 10,104 the depths of classes 0 and 1 are 2^24 - 1,
  then zero;
* class 0 is offered a 1,500-byte descriptor of one of 64 flows every 16
  cycles until T0 + 18,104, and class 1 from then on, with ``vrd_ready``
  high;
* ``AR_STATUS`` of classes 0 and 1 is read in turn every 500 cycles.

It fails when a control output is unknown in any cycle, when a verdict or the
read data of an access is unknown, when a descriptor has no verdict, when AR
never leaves ARMAX, or when the AR of class 1, which has seen no traffic
since reset, does not rise again below QMIN before its traffic starts. ``make test`` runs it on the RTL (``make xdepth``), and
``make gates`` on the RTL and the netlist. On the RTL before the fair-share
arrival decode was selected by the valid, the run failed with 131 unknown
verdicts and reads, because the class of an empty pipeline slot comes from an
unreset stage and its shifted decode made the seen flags of the idle class
unknown.

Gate-level results
~~~~~~~~~~~~~~~~~~

``make gates`` was run on commit 562bef1, whose RTL is the final RTL and
differs from that of commit 074351a only in the scheduler. Its netlist has
95,106 cells (95,040 standard cells), 13,855 flops, 64 fakeram7_2048x39 and
2 fakeregfile_128x64. The case files written from the model matched the
committed ones, and all six runs passed. The netlist run times below are
those of that run, with the three netlist runs in parallel on an eight-core
machine that a CI run shared. On commit 074351a, with nothing else running,
the same six runs passed with netlist run times of 976.8, 442.4 and
1,800.5 s.

================ ============================== ============== ==========
Run              Checked                        Same-row edges Run time
================ ============================== ============== ==========
RTL, case        2,323 verdicts, 21 accesses    3,118          under 1 min
RTL, X-start     control outputs, first verdict 2,816          under 1 min
RTL, xdepth      every output, 1,000 verdicts,  2,816          under 1 min
                 32 AR reads
Netlist, case    2,323 verdicts, 21 accesses    3,118          770.5 s
Netlist, X-start control outputs, first verdict 2,816          341.7 s
Netlist, xdepth  every output, 1,000 verdicts,  2,816          1,757.9 s
                 32 AR reads
================ ============================== ============== ==========

In the xdepth runs, the RTL and the netlist read the same AR values (class
1 fell to 0x4DB2A7 and rose to 0x630539 while idle), and AR was below ARMAX
in 29 of the 32 reads. No output was unknown in either run. The RTL of commit
618cb9d fails the xdepth run, as described under `X-start test with
traffic`_, while its netlist passed it, because the synthesized decode gives
zero for an empty slot whatever its class.

At every same-row edge the register-file model returned the whole location
row as unknown, and no control output was unknown in any sample of the
X-start runs. On the previous RTL, whose location table was written one way
at a time, the case failed on the RTL when the written bits were unknown at
such edges, because it relied on an output of fakeregfile_128x64 that the
Liberty file does not state. The whole-row location table described under
`Macro models`_ removes that dependence.

Init visits clear the ways without reading them. A visit that read the way
banks would choose the copy to write from location bits that are unknown
after a start from unknown macro contents, which the X-start test reports.

Not yet covered
---------------

* The experiments use one class and T_w = 2^14, with 2^15 after the commits
  of ``exp_commit`` and ``exp_weighted_aimd_commit`` and 2^20 after that of
  ``exp_weighted_halving_commit``. Several classes sharing the queue are not
  measured.
* Floors are zero in every experiment. The minimum-rate protection is
  checked bit by bit by the scoreboard in the functional tests, but no
  experiment measures the throughput it protects.
* The gate-level tests run the netlist before placement and without
  delays. No simulation with back-annotated delays is run.
