Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and were given only the requirements and the plan. They worked concrete
cases through the plan, recomputed its budgets and reported the faults they
could show. Their faults are the first thirteen rows under `Faults and
fixes`_, and a second reading of the plan found the next six. The last two
rows of that table were found later. The scrub starvation came up during
implementation, and the unknown table after the init sweep was found by the
gate-level X-start test. Each row gives the fault, its fix and the test or run
that covers it. Tests are the top-level tests of ``make test`` and
``make experiments``, listed in ``dv/tests``. Severity is high for a wrong
verdict or lost state, medium for a wrong verdict in a corner or a budget
miss, and low for a wrong figure in the plan or a fault that shows only in
simulation from unknown state or in a rare pattern.

Faults and fixes
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A shadow write a few cycles after a commit lands in the bank that
       descriptors stamped before the boundary still read, and the refill
       then overwrites it without an error.
     - high
     - The commit stays pending until the old bank has drained and been
       refilled at the end of cycle b+13, and shadow writes are refused until
       then.
     - ``shadow_poll``
   * - A flow idle for more than AGE_LIMIT windows hits its stale way or
       misses, depending on whether the scrub has reached its set.
     - high
     - An unpinned entry that is AGE_LIMIT or more windows old never hits
       and counts as free.
     - ``aging_scrub_fast``, ``aging_scrub_slow``
   * - The flush sweep invalidates a pinned flow at a time set by idle slots,
       or leaves an old mark that a later unpin misreads.
     - high
     - The sweep keeps pinned entries and rewrites their mark. Pin and unpin
       write the current mark.
     - ``flush_traffic``
   * - A shared entry idle for 2^EPOCH_W windows finds its epoch equal to the
       current one and adds to a stale count.
     - high
     - Every scrub pass visits the eight shared entries with a zero-length
       rollover.
     - ``epoch_wrap`` (EPOCH_W = 6)
   * - Under a saturated queue AR falls to a few LSBs, where AR >> shift is
       zero, and never rises again.
     - high
     - The increase is at least one LSB.
     - ``ar_recover``, ``ar_min_step``
   * - A free-running window counter makes the first window after a T_w
       increase as short as 2^14 cycles, so R_i is up to 64 times too low.
     - medium
     - The window counter restarts at every boundary and a window keeps the
       length it started with.
     - ``commit_tw_weights``, ``long_windows``
   * - A flush marker that flips the mark late lets the next descriptor hit
       the flushed entry.
     - medium
     - Every operation is stamped in S0 with the flush marks, and the marker
       flips its mark in the cycle it is stamped.
     - ``flush_traffic``
   * - Raising AGE_LIMIT by commit revives stale entries.
     - medium
     - AGE_LIMIT is a static register, and a write to it runs the init
       sweep.
     - ``age_limit_init``
   * - After a commit that lowers ARMAX, descriptors of the new generation
       carry the old AR until the next update.
     - medium
     - Every AR is clamped to the new limits in the commit cycle and S0
       stamps the clamped value.
     - ``ar_limits_commit``
   * - The 28-bit count saturates at T_w = 2^20 under maximum-length
       descriptors in every cycle.
     - medium
     - Saturation at 2^28 - 1 is specified as the one exception to the count
       invariant. No flow can saturate at T_w = 2^14.
     - ``ct_saturation`` (T_w = 2^20), ``saturate_ways`` (2^18), and
       ``ct_max_length``, which sends 16,383-byte descriptors in every cycle
       at T_w = 2^14 and sees every count peak at 2^28 - 2^14.
   * - A smaller table does not bring the logic under 40,000 cells, because
       the table is all in macros.
     - medium
     - Layout runs unit by unit from one configuration and SDC.
     - ``make synth`` cell report, ``make pnr`` unit by unit
   * - Two 64-bit key-addition rounds do not fit one stage.
     - medium
     - The hash is a two-round Feistel network on 32-bit halves with one
       32-bit addition per stage.
     - ``make synth`` timing report
   * - The plan's macro count of 48 to 64 was wrong.
     - low
     - 64 fakeram7_2048x39 and 2 fakeregfile_128x64.
     - ``make synth`` macro count
   * - Two unresponsive flows that send at line rate in alternate windows
       always find R_i = 0 and are never dropped.
     - high
     - A second test applies the drop rule to the current window's count
       against the current window's allotment with the same sample.
     - ``drop_c_alternate``
   * - Hundreds of overflow flows of a class share one flow's allotment and
       are starved.
     - high
     - Each class has a shared profile in both banks, used for verdicts on
       the shared entry.
     - ``review_shared_profile``
   * - Victim choice in a set that holds several classes compares every way
       with the mark of the operation's own class, and overwrites live flows.
     - high
     - All eight flush marks are stamped in S0, and each way is compared with
       the mark of its own class.
     - ``review_flush_classes``
   * - An install into a full set of live unpinned flows either fails or
       replaces an unnamed victim.
     - medium
     - The install replaces the lowest-numbered unpinned way and fails only
       when all four ways are pinned.
     - ``table_cmds``, ``install_evict_status``
   * - Under saturating traffic the flush sweep makes no progress and later
       flushes are refused for as long as the traffic lasts.
     - medium
     - A flush visit that has waited 32 cycles forces a slot, so a sweep
       takes at most 34 x 4,096 cycles.
     - ``review_flush_saturated``
   * - Whether an unpinned flow survives depends on when the scrub last
       rolled it over.
     - medium
     - Unpin rolls the rate record over to the command's epoch, so aging
       starts at the unpin.
     - ``review_unpin_aging_fast``, ``review_unpin_aging_slow``
   * - FLUSH written again as soon as it is accepted, under a descriptor in
       every cycle, keeps a flush sweep running, so a late scrub pass loses
       every forced slot to flush visits. The pass is restarted before it
       ends, stored epochs pass 2^EPOCH_W - 1 windows, and a flow idle that
       long finds its old count again.
     - high
     - The slot forced by a late scrub pass goes to the scrub visit ahead of
       a flush visit, so the pass makes a visit at least every 12 cycles
       outside init sweeps and ends within 49,248 cycles of turning late.
       The flush visit can then come 34 cycles after the previous one.
     - ``review_scrub_flush`` (EPOCH_W = 6), ``make formal`` (scheduler)
   * - Started from unknown macro contents, init visits read the way banks
       and write the copy that their unknown location bits leave free, so
       the table is unknown after the sweep in any simulation from unknown
       state, and the first verdicts after reset have unknown fields.
     - low
     - Init visits read nothing and write cleared ways. S4 is then idle
       during the sweep, every write goes to copy 0 and every location bit
       is set to 0.
     - ``make gates`` (X-start test on the RTL and the netlist)

Review of the unit-boundary change
----------------------------------

After the first unit layouts the plan was changed so that every path between
units starts and ends at a flop or macro and crosses one boundary: the S7
loop lies inside the lookup, the store's S6 output comes from its own
history, the profile read is registered in the configuration, the location
table is read and written by whole rows, and one fair-share datapath serves
the eight classes. One reviewer who had no part in the change read it with
the requirements. Each case below was taken into the plan.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Flow X at cycle 0, another set at cycle 1 and X again at cycle 2.
       When the third operation is in S6, the first one's row is only in the
       lookup's S8 register and in no history of the store, so the third
       update starts from the row before the first one, loses its bytes or
       inserts X twice.
     - high
     - The lookup merges its own S8 register into the S6 row, and the store's
       history holds the operations at S9 and S10. The history depth is
       derived from every source in the microarchitecture.
     - ``review_flow_distance``, the lookup and store unit testbenches,
       ``make formal`` (forwarding)
   * - A 64-bit location row holds 16 sets. A read of a row that meets the
       write of that row at the same edge gets the macro's collision output,
       which its Liberty file does not state, for every set of the row. The
       init sweep collides in most cycles.
     - high
     - Every operation carries the row it read in S3, kept current by the
       row writes ahead of it, and writes it whole in S8. A read that meets
       the write of its row takes the written row. The register-file models
       return the whole row as unknown on a collision.
     - ``review_location_row``, the store unit testbench, ``make formal``
       (store and forwarding), ``make gates`` (X-start test)
   * - The banks swap at edge E and the controller sees the new ARMAX only
       after E, so a descriptor stamped in the first cycle of the new
       generation carries the old, larger AR.
     - medium
     - The configuration presents the limits of the bank that is active in
       the next cycle from a flop, so the clamp is written at the swap edge.
     - ``review_commit_clamp``
   * - With TUPD_CFG = 4 the shared step datapath visits each class once in
       eight cycles, so every second step is lost.
     - medium
     - TUPD_CFG has a minimum of 8 and smaller values are refused with
       ``PSLVERR``. Each class steps at its first visit after each update
       cycle.
     - ``review_tupd_min``, ``apb_errors``
   * - A new flow stamped with the old bank reaches S7 after a commit that
       changed its class's default profile and is installed with the new
       profile.
     - medium
     - The default and shared profiles are stamped in S0 from the
       operation's own bank and carried to S7.
     - ``review_commit_profile``
   * - A profile read registered in the configuration moves the drop test to
       S12 and the FIFO write to S13, which changes the latency, the credits
       and the FIFO depth.
     - low
     - The configuration registers the profile at the end of S8 and the drop
       decision uses it in S9, where it used to register it itself, so the
       latency stays 13 cycles with 32 credits and a 32-entry FIFO.
     - latency check of every top-level test in ``make test``,
       ``make formal`` (FIFO at depth 32)

Review of the drop sampling and controller change
-------------------------------------------------

After the second round of results the weighted target was missed with halving
sources and with line-rate sources on some seeds, and the period of the 16-bit
LFSR was found to have small factors. The plan was changed to a prime-period
LFSR and to a drop rule and fair-share controller made for responsive
sources. The first case below was found by working the specification's LFSR
step, and one reviewer who had no part in the change read it with the
requirements. Each case was taken into the plan. Four further reviewers, each
new to the change and given only the requirements and the changed
specification, read the drop rule and the fair-share rise in turn, and the
rule was revised after each reading. Their cases are the last rows.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The 16-bit LFSR has period 65,535 = 3 x 5 x 17 x 257. Fifteen equal
       flows at line rate in a fixed rotation each sample one coset of 4,369
       states, so the admitted fraction of a flow settles at 0.906 to 1.068
       of its allotment by its position, however long the run, and at 0.860
       to 1.138 for seventeen flows.
     - high
     - A 31-bit LFSR of prime period 2^31 - 1 leaps 16 steps per accepted
       descriptor and u is the 16 new bits, so a flow in any fixed rotation
       samples every state. ``LFSR_SEED`` is 31 bits wide and refuses zero.
     - ``lfsr_rotation`` (rotations of 5, 15 and 17), also run once on
       commit 3e65a18 with the 16-bit LFSR, ``scripts/lfsr_check.py`` in
       ``make test``
   * - u can be zero. Sixteen zero bits in a row occur 2^15 - 1 times in a
       period of 2^31 - 1, about once in 65,538 samples. With a 16-bit factor
       2^16 - u the product is zero, and a descriptor above its allotment is
       admitted where the rule drops it.
     - medium
     - The factor 2^16 - u is 17 bits wide, and the specification gives each
       comparison once, in the form the RTL uses.
     - ``lfsr_zero_sample``, drop-rule cases of the model self-test
   * - Disjoint samples are not independent. With the trinomial step
       s[30] ^ s[27] (taps x^31 + x^28 + 1) and u the 16 bits after the leap,
       u(k+2)[15:4] = u(k)[14:3] ^ u(k)[11:0]. One flow in every cycle at a
       drop probability of 1/256 then sees a second drop two descriptors after
       a drop with probability 1/16, and a halving source takes the pair for
       one loss.
     - low
     - The polynomial, tap order and sample bits make u[15:8] of one sample
       and of the j-th sample after it, for j = 1 to 4, sixteen linearly
       independent functions of the state, which a committed script checks.
     - ``scripts/lfsr_check.py`` in ``make test``, ``lfsr_drop_pairs``
   * - The rate estimate lags by a whole window. A halving flow gains one
       segment per round trip during a lag of at least T_w, so its overshoot
       is about equal in bytes for every flow and w_i times smaller against
       the allotment of flow i. A class-wide AR cannot correct it.
     - high
     - A first revision applied drop_r only while the current count was
       above the allotment of the elapsed part of the window. It was
       reviewed and measured, and it let the AIMD sources of
       ``exp_weighted_aimd`` run above their allotments (21.2% on seed 1 in
       ``make test``), so it was removed. The lag itself is not fixed, and the weighted
       target with halving sources is listed as missed. The held flags
       remove the climb of AR that the lag set off.
     - ``exp_weighted_halving``, ``exp_weighted_paper``,
       ``exp_weighted_halving_commit``, per-window traces in the
       verification plan
   * - A held flag taken from the previous window's rate stays set after the
       source has halved, so the class counts as held and AR rises by the
       worst overshoot in every sawtooth.
     - medium
     - The hold bit of a descriptor is C > Acur, from the current window
       alone. Its timing against a t_update of 8 cycles is specified.
     - ``held_flag_rise``
   * - Packet size, t_update, shifts, averaging, seeds and span of the
       weighted experiments were free, and a run that fails at 1,500 bytes
       can pass at 64 bytes.
     - medium
     - The verification plan fixes every setting, the span and the deciding
       run of each weighted experiment before its first run.
     - the settings table of the verification plan, committed before the
       first runs
   * - In the first revision, a test of the current count against the
       elapsed allotment dropped a flow that sends its packets in a burst at
       the start of each window at a tenth of its allotment, and an
       allowance added to every allotment let thousands of small flows, or
       a flow at 16 times its share, through undropped.
     - high
     - The elapsed allotment and its allowance were removed with the gate.
       drop_c is the test against the whole window's allotment.
     - drop-rule cases of the model self-test, ``rand_mix``,
       ``exp_sixteen``, ``exp_unresponsive``
   * - A class driven to ``ARMIN`` and then left idle never sets its held
       flag, so AR stays at ``ARMIN`` and the first flow to return is held
       far below the link rate for many windows.
     - medium
     - AR also rises below ``QMIN`` while the class has seen no descriptor
       for a whole window.
     - ``held_flag_rise`` (class 5), ``ar_recover``
   * - A seen flag cleared at every step reads as idle whenever a slow class
       sends fewer descriptors than there are update cycles, and flows with
       a weight of zero set the held flag although raising AR frees nothing
       for them.
     - medium
     - The seen flag is cleared only after a whole window without a
       descriptor of the class. A descriptor with a weight of zero has no
       hold bit.
     - ``held_flag_rise``, drop-rule cases of the model self-test
   * - A flow that drop_r drops on a stale R while its current count stays
       within Acur does not hold AR, so with the queue below ``QMIN`` AR can
       stay where it is for a whole window while the link is not full.
     - medium
     - None in the rule, because a hold bit from R is the fault of the row
       above. The behaviour is stated in the interface specification, and
       the efficiency of the experiments is measured.
     - ``exp_sixteen`` (efficiency 0.9538 in ``make test``),
       ``exp_weighted_halving``
   * - With ``TUPD_CFG`` below 13, held descriptors stamped before a step
       can count for the next two steps, so AR can rise two increments past
       the level at which it stops binding. A flow held only by a floor
       that no AR can reach keeps AR rising below ``QMIN``.
     - low
     - Both are stated in the interface specification. The floor case
       needs the class's ``ARMAX`` in the drop decision and is not fixed.
     - ``held_flag_rise``

Review of the scrub period change
---------------------------------

Verification found that a sequence of ``SCRUB_CFG`` writes could restart
every scrub pass in the cycle in which it turned late (first row). The scrub
rule was changed so that each pass has a period of its own and turns late at
a quarter of it. One reviewer who had no part in the change read the changed
specification with the requirements and reported the other rows, and each
was taken into the specification.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - At EPOCH_W = 6, ``SCRUB_CFG`` written to 4 in each boundary cycle
       into an odd multiple of 16 and back to 5 three cycles later, under a
       descriptor in every cycle. The period was read in every cycle, so
       each pass was replaced as it turned late and no visit was made in 64
       windows. The epoch of a pinned flow aliased, and its descriptor of 64
       bytes was dropped with ct = 1,800,064. With a constant period the
       stated bound still let an entry reach an age of 65 windows at
       EPOCH_W = 6.
     - high
     - A pass takes its period when it starts with no pass running and keeps
       it to the end. It turns late a quarter of its period after its start,
       so it ends before the next start, and a valid entry is at most 57
       windows old at EPOCH_W = 6 when a visit reaches it.
     - ``scrub_cfg_starve`` (EPOCH_W = 6), ``scrub_cfg_write``,
       ``make formal`` (scheduler, ``period`` and ``ends`` tasks)
   * - A pass held back by init sweeps is replaced at a multiple of its
       period of 4 by a pass that takes a new ``SCRUB_CFG`` of 11. That pass
       starts off its own grid and is replaced 16 windows later without
       ending, although ``INIT_BUSY`` stays low.
     - medium
     - A pass that replaces another keeps the period of the pass it
       replaces, so every pass starts on a multiple of its own period.
     - ``scrub_replace`` (EPOCH_W = 6), ``make formal`` (scheduler,
       ``a_scrub_shift_load``)
   * - "A pass that replaces a late pass is not late" reads either as not
       late from its start or as never late, and the two readings differ in
       ``desc_ready`` for thousands of cycles.
     - medium
     - A replacing pass does not take over the lateness of the pass it
       replaces and is late from its own t0+1.
     - ``scrub_replace``, ``make formal`` (scheduler, ``a_scrub_restart``
       and ``a_scrub_late_due``)
   * - ``AGE_LIMIT`` written every 4,100 cycles for 70 windows cuts off
       every init sweep before its last sets, and the scrub never reaches
       them, so the stored epochs there pass 2^EPOCH_W - 1 windows although
       the specification said they never do.
     - low
     - The bound is stated from the end of each init sweep and while
       ``INIT_BUSY`` stays low. No descriptor or command sees the table
       while it is high.
     - ``scrub_replace`` (init sweeps restarted back to back)
   * - A waiting command written before p+31 can also take the slot forced
       for the flush visit, which the rule of the flush bound did not name.
     - low
     - The rule names any waiting command.
     - ``review_scrub_flush``, ``make formal`` (scheduler, ``flush`` task)
