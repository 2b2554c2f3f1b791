Formal proofs
=============

The verdict FIFO, the scheduler, the flow state store and the forwarding of
the flow state between the flow lookup and the store are proved with
SymbiYosys at small sizes, for the properties that simulation reaches least
easily: ordering, nothing lost or duplicated, exclusive ownership of the
memories, the data that an operation reads, and progress within a bound.
Each proof has a harness in ``formal/`` that instantiates the units under
proof, drives every input freely and holds the properties. Reset is asserted
in the first cycle and free afterwards, so every property also holds across
a reset in mid-operation.

Yosys reads the harnesses through ``read_slang`` and accepts only immediate
assertions or a clocked assertion of one expression. Every property is
therefore written in that form in the harness, and again as concurrent SVA
in the unit's bound checker in ``dv/checkers``, which runs in every Verilator
simulation with assertions on.

Results
-------

Every proof is run from the repository root, and ``make formal`` runs the
four side by side. Every task of the FIFO, store and forwarding proofs
passed in the ``make formal`` stage of the ``.ci/run`` run on commit
074351a, from a clean clone with an empty HOME on eight cores with nothing
else running. The scheduler proof changed with the scrub period and was run
again alone, with ``make -j2 formal-brc_afd_sched``, so that its seven tasks
shared two cores on a machine that was running other jobs. Every one of its
tasks passed. Run times are the wall-clock times that SymbiYosys reported,
and they vary with the machine's load.

.. list-table::
   :header-rows: 1
   :widths: 12 52 14 14 8

   * - Proof
     - Command
     - Engine
     - Result
     - Run time
   * - FIFO
     - ``sby -f formal/brc_fifo.sby --prefix build/formal/brc_fifo``
     - abc pdr, smtbmc yices
     - proved, unbounded
     - 17 s
   * - Scheduler
     - ``sby -f formal/brc_afd_sched.sby --prefix build/formal/brc_afd_sched``
     - abc pdr, smtbmc bitwuzla
     - proved, unbounded
     - 255 s
   * - Store
     - ``sby -f formal/brc_afd_store.sby --prefix build/formal/brc_afd_store``
     - smtbmc bitwuzla
     - proved, k-induction
     - 6 s
   * - Forwarding
     - ``sby -f formal/brc_afd_fwd.sby --prefix build/formal/brc_afd_fwd``
     - smtbmc bitwuzla
     - proved, k-induction
     - 40 s

The tasks of one ``sby`` call run side by side, so the run time of a proof
is that of its longest task. The FIFO proof has one task per depth (2, 3, 4,
5, 8 and 32) and a cover task that reaches a tagged pair read back and a pop
from a full FIFO within 16 cycles. The depth 32 task and the cover task took
17 s each, the depth 8 task 9 s and the others at most 3 s. The scheduler
proof splits its properties over seven tasks. With two job slots, ``period``
and ``ends`` passed within 5 s of the start, and ``mark``, ``scrub``,
``cmd``, ``flush`` and ``slots`` passed after 95 s, 101 s, 217 s, 234 s and
255 s. Because the seven tasks shared two cores, these are not the times of
the tasks alone. Run side by side on the same loaded machine, with the
harness of the previous revision in both, the ``slots`` task took 102 s on
the scheduler before the scrub period change and 289 s after it, so the
change slows PDR on that task.

The store proof closes by k-induction at depth 12, the forwarding proof and
the ``ends`` task of the scheduler proof at depth 4. In each, the depth is
also the length of the base case, so none of them is bounded. The forwarding
proof also has a ``cover`` task, which took 40 s beside the 32 s of its
``prove`` task.

FIFO
----

``brc_fifo`` is proved with WIDTH = 2 at DEPTH 2 to 5, 8 and 32, the last
being the depth of the verdict FIFO. The array holds DEPTH - 1 entries
beside the output register, so these depths cover an array of one entry,
arrays whose length is a power of two (DEPTH 3 and 5) and arrays of other
lengths (DEPTH 4, 8 and 32). The data is never decoded, so two bits are
enough for the tagged items below to differ from the other items.

The tasks up to DEPTH 8 are proved by abc pdr. At DEPTH 32 pdr did not
finish within ten minutes, so that task uses k-induction (smtbmc with yices)
at depth 2, a base case of two cycles and an induction step of one. This
closes because the harness also asserts the lemmas listed below, which tie
the counters, pointers and array of ``brc_fifo`` to the occupancy and the
tagged items seen at the ports. Without them the induction step fails
``a_valid_iff_data`` from a state that reset never reaches. The lemmas are
asserted in every task, so pdr proves them at the smaller depths as well.

Ordering uses two tagged items. The harness picks two arbitrary values and
lets the input choose when each is written, the second after the first.
Each tagged item counts the items ahead of it, one less on every pop. The
item must be at the output when none are left, and the first must leave
before the second. Because the count is kept per position and not per
value, the proof holds when other items carry the same values.

========================== ======================== =========================================================
Harness property           Checker twin             Statement
========================== ======================== =========================================================
``a_occupancy_range``      ``a_occupancy_range``    Occupancy (pushes less pops) stays within 0 to DEPTH
``a_no_overflow``          ``a_no_overflow``        ``in_ready`` only with room for one more item
``a_ready_with_room``      ``a_ready_with_room``    ``in_ready`` whenever there is room, except in the
                                                    first cycle after reset
``a_valid_iff_data``       ``a_no_underflow``       ``out_valid`` exactly when the FIFO holds an item
``a_out_hold``             ``a_out_hold``           A stalled output keeps ``out_valid`` and its data
``a_first_inside``,        ``a_data_order``         A tagged item stays inside the occupancy until it is read
``a_second_inside``
``a_first_at_output``,     ``a_data_order``         A tagged item with no items ahead is at the output
``a_second_at_output``
``a_pair_order``           ``a_data_order``         The first tagged item leaves before the second
========================== ======================== =========================================================

``a_data_order`` checks every item, not just two, against a reference
array in the checker, so it is the simulation form of all the tagged-item
properties.

The lemmas read the registers of ``brc_fifo`` by hierarchical reference, so
they hold for this RTL only and have no checker twin. Positions in the array
are taken modulo DEPTH - 1.

========================== =========================================================
Harness lemma              Statement
========================== =========================================================
``a_count_match``          ``fifo_count`` equals the occupancy
``a_store_count``          ``store_count`` is ``fifo_count`` less ``out_valid``
``a_ready_state``          ``in_ready`` is high exactly when ``fifo_count`` is below
                           DEPTH, and low in the first cycle after reset
``a_pointer_range``        ``store_rd_ptr`` is below DEPTH - 1
``a_write_pointer``        ``store_wr_ptr`` is ``store_rd_ptr`` plus ``store_count``
``a_first_stored``,        A tagged item with n items ahead, n above 0, is held in
``a_second_stored``        the array at ``store_rd_ptr`` plus n - 1
``a_tag_state``            A tagged item is never both queued and read, and the second
                           is read only after the first
========================== =========================================================

The depth 32 task was also run on two copies of ``brc_fifo`` with a planted
fault, listed under planted faults. On both, the base case passed and the
induction step failed, so the task ended undecided and ``sby`` returned an
error. A BMC of 40 cycles from reset (abc bmc3) on the same copies reached
the failures at step 35 in both.

Scheduler
---------

``brc_afd_sched`` is proved with EPOCH_W = 6, the smallest legal width.
EPOCH_W only sets the width of the epoch used to time scrub passes, and the
epoch, the window boundary and every other meter, configuration and
fair-share input are free, so scrub passes may start at any boundary. Only
the ``ends`` task ties the epoch and the boundary to the rate meter (see
`Scrub period`_). The
init sweep keeps its full length of 4,104 visits, because the scheduler has
no parameter for it. PDR handles the sweep counter without unrolling it, and
the deep counterexamples of the planted faults below lie about 4,140 cycles
after reset.

The harness constrains the inputs as the configuration unit, the drop
decision and the verdict FIFO drive them:

* at most one of ``cfg_init_req``, ``cfg_cmd_req``, ``cfg_flush_req`` and
  ``cfg_seed_load`` in a cycle, because each comes from one APB write;
* no ``cfg_cmd_req`` from a command request until that command reaches S1,
  because ``CMD_CTRL`` writes are refused while a command is busy, and in
  the ``scrub`` and ``flush`` tasks not until nine cycles after that;
* no ``cfg_flush_req`` while ``sch_flush_busy`` is high;
* a verdict transfer only when a verdict is owed (accepted descriptors less
  transferred verdicts is above zero), and ``dec_vrd_pop`` high in the
  cycle after each transfer, from a flop in the harness as in the drop
  decision;
* ``cfg_cmd_kind`` is one of the six table command kinds;
* ``cfg_scrub_shift`` lies within 4 to SCRUB_MAX (4 or 5 at EPOCH_W = 6),
  because ``SCRUB_CFG`` refuses other values.

None of these is tighter than the real units. The configuration unit
refuses a command until its result is written at s+8, so the next request
comes in s+10 at the earliest, and it spaces APB completions at least three
cycles apart. A verdict leaves no earlier than 13 cycles after its
descriptor. The scrub and flush bounds depend on the command spacing, and
the other tasks go without it because it kept the ``mark`` task running for
more than 15 minutes.

A verdict transfer frees its credit in the cycle after it, when
``dec_vrd_pop`` is high. The credit properties therefore count a verdict as
owed up to and including that cycle (owed verdicts plus ``dec_vrd_pop``).

========================== ====================== ============================================================
Harness property           Checker twin           Statement
========================== ====================== ============================================================
``a_owed_bound``           ``a_credit_bound``     At most 32 verdicts are owed
``a_ready_credit``         ``a_ready_credit``     ``desc_ready`` is low when 32 verdicts are owed, counting a
                                                  transfer until the cycle after it
``a_credit_free``          ``a_credit_match``     ``desc_ready`` is high when fewer than 32 are owed by that
                                                  count and neither an init sweep nor a forced slot holds it
                                                  low, so no credit is lost
``a_ready_in_init``        ``a_ready_init``       ``desc_ready`` is low while ``sch_init_busy`` is high
``a_one_take``             ``a_one_take``         At most one of an accepted descriptor and the five
                                                  maintenance slots in a cycle
``a_desc_slot``            ``a_desc_slot``,       S1 holds a descriptor exactly in the cycle after
                           ``a_desc_accepted``    ``desc_valid`` and ``desc_ready`` were both high
``a_cmd_once``             ``a_cmd_once``         A table command reaches S1 only while one is requested and
                                                  not yet started, so it is never duplicated
``a_mark_once``            ``a_mark_once``        The same for flush markers
``a_init_start``           ``a_init_start``       ``sch_init_start`` is high exactly when S1 holds init
                                                  visit 0, one cycle after the visit is stamped
``a_cmd_bound``            ``a_cmd_deadline``     A command requested in cycle w with no init sweep busy is
                                                  started by w+32, or by w+33 when a flush marker is
                                                  requested in cycle w+31 or later
``a_mark_bound``           ``a_mark_deadline``    A flush marker requested in cycle w with no init sweep busy
                                                  is started by w+32
``a_scrub_bound``          ``a_scrub_progress``   A late scrub pass makes a visit within 12 cycles of the
                                                  latest of its previous visit, the cycle before it turns
                                                  late and the last cycle with ``sch_init_busy`` high
``a_flush_bound``          ``a_flush_progress``   A flush visit is made within 34 cycles of the marker or
                                                  the previous visit, unless init visit 0 is stamped
``a_scrub_start``          ``a_scrub_start``      A scrub pass starts exactly at a boundary whose next epoch
                                                  is a multiple of 2^q, with q the shift of the running
                                                  pass, or ``cfg_scrub_shift`` when no pass runs
``a_scrub_restart``        ``a_scrub_restart``    In the cycle after a start the pass runs from visit 0, is
                                                  not late and holds the next epoch as E_s
``a_scrub_shift_load``     ``a_scrub_shift_load`` ``sch_scrub_shift`` takes q of the start cycle, so a pass
                                                  that replaces another keeps its period
``a_scrub_shift_hold``     ``a_scrub_shift_hold`` ``sch_scrub_shift`` changes only in the cycle after a start
``a_scrub_late_rise``      ``a_scrub_late_rise``  A pass turns late only in the cycle after one in which it
                                                  ran, did not start and was at least a quarter of its
                                                  period old
``a_scrub_late_due``       ``a_scrub_late_due``   A pass that was at least a quarter of its period old in
                                                  the previous cycle, and still runs, is late
``a_scrub_ends``           ``a_scrub_ends``       A late pass with ``sch_init_busy`` low since it turned
                                                  late ends before the next start
========================== ====================== ============================================================

``a_credit_free`` takes the cycles in which an init sweep or a forced slot
holds ``desc_ready`` low from the scheduler's own next-state terms, one
cycle late in a harness flop, just as ``desc_ready`` is registered.
``a_credit_match`` in the checker compares the scheduler's count of owed
verdicts with its own count, in which ``dec_vrd_pop`` returns the credit.

An operation started in cycle s is seen at S1 in cycle s+1, which is how the
harness observes it. The two bounds hold even when an init sweep is
requested while the request waits, and together with ``a_cmd_once`` and
``a_mark_once`` they show that such a request is started exactly once.
Requests written while an init sweep is requested or running wait for the
sweep and are outside the bound. Both bounds are tight: with the limit
lowered by one cycle, PDR finds a command started at w+32, and a command
behind a late marker started at w+33 (see `Planted faults`_).

A late scrub pass has a forced cycle every four cycles, and a marker and a
command can take one each of any three, so its visits are at most 12 cycles
apart. A flush visit can be delayed by one cycle each by a command and by a
forced scrub cycle, which gives 34 cycles. Both bounds are tight (see
`Planted faults`_). ``sch_init_start`` follows the stamp of init visit 0 by
one cycle, so ``a_flush_bound`` exempts the stamp cycle itself, taken from
the scheduler's stamp condition.

Scrub period
~~~~~~~~~~~~

The harness keeps its own shift and E_s for the running pass, loaded from
q and the next epoch at each start that the rule of the
interface specification gives, and the ``period`` task proves the six
properties from ``a_scrub_start`` to ``a_scrub_late_due`` against them. The
epoch is free in that task, so the age of a pass can jump past a quarter of
its period, and the lateness properties compare with at least a quarter. In
simulation the epoch steps by one a window, and the checker twin of
``a_scrub_late_rise`` requires the age to equal a quarter.

The ``ends`` task proves ``a_scrub_ends`` by k-induction at depth 4 with
smtbmc and bitwuzla. It assumes what the rate meter guarantees: the epoch
starts at 0 after reset and steps by one in the cycle after each boundary
(``m_epoch_step``), and boundaries are at least 2^14 cycles apart, the
window at its smallest T_w (``m_window_min``). It also assumes
``a_scrub_bound``, which the ``scrub`` task proves under the same command
spacing and fewer assumptions, so every trace of the ``ends`` task meets it.
The other tasks drop the two meter assumptions.

A pass reaches a quarter of its period in the first cycle t0 of a window,
and it is late from t0+1. It then needs at most 12 x 4,104 = 49,248 cycles,
which is less than four windows of 2^14 cycles. A start needs a next epoch
that is a multiple of 2^P, while E_s is a multiple of 16 and the pass turns
late at an age of 2^(P-2), so the next start comes at least eight windows
after the pass turned late. The harness counts the cycles, scrub visits and
boundaries since the pass turned late, and the task asserts the following
lemmas beside ``a_scrub_ends`` and ``a_scrub_start``. They read the
registers of ``brc_afd_sched`` and hold for this RTL only. Only
``a_scrub_index_range`` has a checker twin (``a_scrub_idx_range``).

========================== =================================================================
Harness lemma              Statement
========================== =================================================================
``a_scrub_model``          While a pass runs, ``sch_scrub_shift`` and ``sch_scrub_epoch``
                           equal the harness's period and E_s, the period is legal and E_s
                           is a multiple of 16
``a_scrub_index_range``    ``sch_scrub_index`` is at most 4,103
``a_scrub_turn``           A running pass that is not late is younger than a quarter of its
                           period, or exactly that old in the first cycle of a window
``a_late_age``             A late pass is a quarter of its period plus the boundaries since
                           it turned late old, and its visit gap is below 12
``a_late_visits``          The cycles since the pass turned late are at most 12 times its
                           visits since then plus the visit gap, and those visits are at
                           most ``sch_scrub_index``
``a_late_windows``         The cycles since the pass turned late, plus one, are at least
                           2^14 times the boundaries since then plus the cycles since the
                           last boundary
========================== =================================================================

The lemmas ``a_late_visits`` and ``a_scrub_index_range`` also prove the
whole-pass figure of the interface specification, because together they
place the last visit of a late pass with ``sch_init_busy`` low by cycle
t0 + 49,248.

The proof holds at EPOCH_W = 6, where the shift is 4 or 5. The argument
above does not depend on the shift, but no larger EPOCH_W was run. With the
window lowered to 2^12 cycles in a copy of the harness, the induction step
fails on ``a_scrub_ends``, because eight windows of 2^12 cycles are shorter
than the 49,248 cycles that the lemmas allow a late pass. At 2^13 cycles it
passes.

Store
-----

``brc_afd_store`` is proved with EPOCH_W = 6, which only sets the entry
width. The four way banks (``brc_afd_store_bank``) are the real ones, but
their eight RAMs (``brc_ram_1rw``) and the location register file
(``brc_regfile_1r1w``) are read as black boxes and cut, so their read data
are free inputs in every cycle. The harness assumes what the lookup
guarantees: a write in S8 comes from an op that read its location row in S3
and names that op's set, and no write is made in reset.

The location table is read and written by whole rows of 64 bits, which hold
the four copy bits of each of the 16 sets of the row. The harness keeps a
shadow of one location row, chosen freely and held constant, and loads it
at every write of that row. The read data of the register file are assumed
equal to the shadow only for a read that does not meet a write of the row
at the same edge. On a collision they stay free, so a store that used the
macro output there would fail. Because the row is chosen freely, the row
properties hold for every row.

The proof says nothing about the way data returned in S6, which the store
testbench and the forwarding proof check.

========================== ======================== =========================================================
Harness property           Checker twin             Statement
========================== ======================== =========================================================
``a_one_access``           ``a_one_access``         No way-bank copy is read and written in one cycle
``a_read_valid``           ``a_read_valid``         S4 reads ways exactly for an op that had ``lk_s3_valid``
``a_read_copy``            ``a_read_copy``          S4 reads each way bank from exactly the copy its
                                                    location bit names, and nothing when it reads no ways
``a_write_copy``           ``a_write_copy``         Each changed way is written to exactly one copy, the
                                                    one its copy select names
``a_write_other_copy``     ``a_write_other_copy``   A write goes to the copy that S4 is not reading
``a_idle_copy_zero``       ``a_idle_copy_zero``     When S4 reads no ways, writes go to copy 0
``a_select_read_copy``     ``a_select_read_copy``   S5 takes each way from the copy that was read in S4
``a_loc_read``             ``a_loc_read``           The row of the S3 set is read for every op that names
                                                    a set (``lk_s3_valid`` or ``lk_s3_init``)
``a_loc_write``            ``a_loc_write``          The row of the S8 set is written exactly when a way
                                                    changes
``a_row_copy``             ``a_row_copy``           The written row holds, for each changed way of the op's
                                                    own set, the copy that the way was written to
``a_row_rest``             ``a_row_rest``           The written row keeps every other bit as the table
                                                    holds it
``a_carried_row``          ``a_carried_row``        The row carried at each of S4 to S8 equals the row as
                                                    the table holds it
========================== ======================== =========================================================

The checker keeps a shadow of all 256 rows, so ``a_row_rest`` and
``a_carried_row`` are checked there for every row. It also checks the
lookup's side of the harness assumption (``a_write_set``) and the S6 row
against the youngest update of ops at S9 and beyond
(``a_forward_youngest``).

Forwarding
----------

The forwarding proof takes ``brc_afd_lookup`` and ``brc_afd_store``
connected as in the top level, with EPOCH_W = 6 and the behavioural models
of the way-bank RAMs and of the location register file
(``BRC_ASAP7_MACROS`` is not defined). The S7 update, the rollover datapath
and the S8 register are the real ones. The hash (``brc_afd_hash``) is read
as a black box and cut, so the set and tag at S3 are free in every cycle,
and the operation word at S1 is free within the legal kinds.

An assumption lets only three sets reach the table. Sets 0x5a3 and 0x5ac
share location row 0x5a, and set 0xa53 has the slot of 0x5a3 in row 0xa5,
so operations on one set, on two sets of one row and on one slot of two
rows meet at every distance. The register file returns an unknown row when
a row is read and written at the same edge. The proof turns that value into
a free input, so it fails if the store ever uses it.

The harness keeps a shadow of the four ways of each of the three sets.
Every S8 write copies its written ways into the shadow, and reset clears
the shadow's valid bits, because the table is unknown after reset. Yosys
cannot read a memory through a hierarchical name, so a small module is
bound into each behavioural array to bring out its words for the three
sets.

======================= ======================= ===========================================================
Harness property        Checker twin            Statement
======================= ======================= ===========================================================
``a_s7_row``            ``a_s7_row``            For an op at S7 that reads a set, the row used by the S7
                                                update holds in every way the last write of that way,
                                                which is the S8 write of the same cycle if there is one
                                                and the shadow otherwise
``a_location``          ``a_location``          For every way written since reset, the copy that its
                                                location bit names holds the shadow's entry
``a_s6_row``            ``a_s6_row``            For an op at S6 that reads a set, ``st_s6_row`` holds the
                                                shadow's entry in every written way
``a_carried_row``       ``a_carried_row``       The location row carried by each op from S4 to S8 equals
                                                the row as the register file holds it
``a_set_agree``         ``a_set_agree``         The store and the lookup carry the same set for every op
                                                at S4 to S7
``a_stage_flags``       ``a_stage_flags``       The set-read and init flags of S3 to S7 agree with the
                                                op's kind
======================= ======================= ===========================================================

The first two properties are the ones that matter to the rest of the
block. The other four are invariants that make the induction close in four
cycles, and they are checked like the others.

The checker ``brc_afd_fwd_chk`` is bound into ``brc_afd_top`` and keeps a
shadow of all 4,096 sets. In simulation ``a_location`` is checked for every
set of the location row and every way-bank word written at the previous
edge. An entry can only become wrong when it is written, so this is the
same check as the proof's check of every tracked set in every cycle.

The ``cover`` task reaches each forwarding source and both kinds of
collision within 12 cycles of reset: the S7 loop (``c_s7_loop``), the merge
of the S8 register at S6 (``c_s8_merge``), the store history at S9 and at
S10 (``c_history_s9``, ``c_history_s10``), a written way read from the
arrays (``c_memory``), a location read at S3 that meets the write of another
set of its row (``c_row_collision``), and a carried row of another set of
the row that is being written (``c_row_carried``).

Planted faults
--------------

A property that cannot fail proves nothing, so each proof was run against
copies of the RTL with one planted fault. The faults were applied to copies
in the build folder, never to ``rtl/``. Where a fault failed several
properties at the same step, all are listed.

The FIFO and store faults and the scrub period faults were run on the RTL of
this revision. The other scheduler faults and the lookup faults were run
before commit 0c5339f, which added the 31-bit LFSR to the scheduler and
renamed its signals. The lookup's signals were renamed later as well, and
neither set has been run again.

======== ============================================================ ======================= ==========
Unit     Fault                                                        Failing property        Step
======== ============================================================ ======================= ==========
FIFO     refill reads the write pointer                               ``a_first_at_output``   8
FIFO     ``in_ready`` from the current count, not the next            ``a_no_overflow``       7
FIFO     every push also written to the array                         ``a_first_at_output``   6
FIFO     read pointer wraps at 1                                      ``a_first_at_output``   9
FIFO     ``out_valid`` not cleared by the last pop                    ``a_valid_iff_data``    5
FIFO     DEPTH 32, ``in_ready`` still high at DEPTH items             ``a_no_overflow``,      35
                                                                      ``a_ready_state``
FIFO     DEPTH 32, read pointer wraps one entry early                 ``a_first_stored``,     35
                                                                      ``a_write_pointer``
Sched    ``sch_init_start`` from the stamp condition, not a flop      ``a_init_start``        2
Sched    credit returned one cycle after ``dec_vrd_pop``              ``a_credit_free``       4,138
Sched    scrub slot taken in a descriptor cycle [#old]_               ``a_one_take``          4,106
Sched    S1 kind from ``desc_valid`` alone [#old]_                    ``a_desc_slot``         3
Sched    command wait never cleared [#old]_                           ``a_cmd_once``          4,108
Sched    ``desc_ready`` not lowered by the init sweep [#old]_         ``a_ready_in_init``     3
Sched    slot deadline of 33 cycles [#old]_                           ``a_cmd_bound``         4,139
Sched    no early forcing of a command behind a marker [#old]_        ``a_cmd_bound``         4,140
Sched    marker forced one cycle late [#old]_                         ``a_mark_bound``        4,139
Sched    flush visits take the forced scrub slot (old rule) [#old]_   ``a_scrub_bound``       15 [#bmc]_
Sched    scrub bound lowered to 11 cycles [#old]_                     ``a_scrub_bound``       14 [#bmc]_
Sched    flush bound lowered to 33 cycles [#old]_                     ``a_flush_bound``       35 [#bmc]_
Sched    start mask from ``cfg_scrub_shift`` while a pass runs        ``a_scrub_start``       3
Sched    late at half the period instead of a quarter                 ``a_scrub_late_due``    5
Store    S4 read not gated by the S3 way read                         ``a_read_copy``         2
Store    S5 copy select inverted                                      ``a_select_read_copy``  4
Store    write to the copy that S4 reads                              ``a_one_access``,       7
                                                                      ``a_write_copy``,
                                                                      ``a_row_copy``
Store    copy select not forced to 0 when S4 reads no ways            ``a_idle_copy_zero``,   7
                                                                      ``a_write_copy``,
                                                                      ``a_row_copy``
Store    own copy bit inverted in the written row                     ``a_row_copy``          7
Store    own set of the written row decoded from the S6 set           ``a_row_copy``          7
Store    S3 read takes the register file output on a collision        ``a_carried_row``       8
Store    carried row at S6 misses a write of its row                  ``a_carried_row``       8
Lookup   S6 merge of the S8 register removed                          ``a_s7_row``            10
Lookup   S7 loop bypass removed                                       ``a_s7_row``            9
Store    history entry of S10 removed                                 ``a_s6_row``            11
Store    S4 row taken from the register file on a collision           ``a_carried_row``       10
Store    carried row at S6 misses the write of its row                ``a_carried_row``       10
======== ============================================================ ======================= ==========

The scheduler faults with deep counterexamples take PDR 3 to 15 minutes
each, far longer than the proofs, because the counterexample must first run
through the init sweep. The store faults above the last five fail the base
case of the store proof. The last five rows are planted in the forwarding
proof and were found by BMC (smtbmc with bitwuzla, depth 16). With the four
helper properties removed, the collision fault fails ``a_s7_row`` at step 13
and the carried-row fault fails ``a_location`` at step 13.

.. [#old] Run on an earlier scheduler, in which ``sch_init_start`` and
   ``sch_flush_busy`` were not registered and the credit return was not
   delayed. These faults have not been run on the current scheduler.

.. [#bmc] The last three faults were found by BMC (smtbmc with yices, depth 90)
   on copies whose init sweep is idle out of reset, so the step counts from
   T0 without the sweep. PDR on copies with the full sweep had not reached
   the counterexample after 45 minutes and was stopped. A copy with the
   same reset change and the shipped limits passed the same BMC to depth 90.

Not covered
-----------

* The stamps of the scheduler (epoch, bank, generation, AR, profiles, flush
  marks, LFSR sample) are checked only by the bound checker in simulation.
* The flush sweep bound is proved between visits only. Its whole-sweep
  figure (34 x 4,096 cycles) follows from it and is not proved as such.
* The scrub period and ``a_scrub_ends`` are proved at EPOCH_W = 6 only,
  with shifts of 4 and 5.
* The forwarding proof says nothing about the values that the S7 update
  computes. The lookup testbench and the top-level tests check them against
  the reference model.
* The forwarding proof does not include the hash or the macro wrappers
  (``BRC_ASAP7_MACROS``), and it covers three sets of the table.
