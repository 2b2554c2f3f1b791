Bracciano-AFD microarchitecture
===============================

The block is a fixed 13-stage pipeline that carries one operation per cycle
from the scheduler, through the flow lookup and flow state store, to the drop
decision. The externally visible rules are in the Bracciano-AFD interface
specification, cited here by section title. This document fixes the units,
the signals between them and the cycle in which each signal is valid, so that
every unit can be built and checked on its own. Widths and field positions
come from the localparam include files in ``rtl/include``.

Every path between two units starts at a flop or macro of the sending unit,
ends at a flop or macro of the receiving unit and crosses one unit boundary. A
unit output is a flop, or one level of selection among flops of the sending
unit, and the receiving unit has the rest of the cycle. Each unit therefore
closes timing alone against port budgets that do not depend on its neighbours.

Units
-----

===================== =================== ====================================
Unit                  Modules             Stages and job
===================== =================== ====================================
Scheduler             brc_afd_sched       S0: credits and ``desc_ready``, slot
                                          choice, stamping, LFSR, init, flush
                                          and scrub sweeps, flush marks
Flow lookup           brc_afd_lookup,     S1 to S8: hash, merge of the S8
                      brc_afd_hash,       register into the S6 row, tag
                      brc_afd_update      precompare, the S7 loop (hit,
                                          insertion, fallback, command
                                          semantics, rollover, new way
                                          contents), shared entries, result
                                          words
Flow state store      brc_afd_store,      S3 to S8: location table, four way
                      brc_afd_store_bank  banks in two copies, forwarding
                                          history of the ops at S9 and S10
Rate meter            brc_afd_meter,      window counter, epoch, window shifts,
                      brc_afd_meter_roll  boundary flags, rollover and byte
                                          count add of one rate record
Fair-share controller brc_afd_fairshare   queue averaging and AR update, one
                                          datapath serving the classes in turn
Drop decision         brc_afd_decide      S8 to S12: allotments, products,
                                          comparisons, held flags, verdict
                                          FIFO, credit return
Configuration         brc_afd_config,     APB4 completer, two banks, active
                      brc_afd_config_bank copies, commit and refill, registered
                                          profile read in S8, static registers,
                                          command and flush requests, status
Counters              brc_afd_counters    per-class statistics and snapshot
===================== =================== ====================================

``brc_afd_meter_roll`` belongs to the rate meter but is instantiated in the
lookup, five times in its update stage ``brc_afd_update`` (one per way and one
for the shared record of the class), so the S7 loop does not leave the lookup.
``brc_afd_store_bank`` holds one way bank. The store instantiates four, and
the module is a separate layout partition (see `Way banks`_).

Leaf modules: ``brc_ram_1rw`` (single-port RAM, fakeram7_2048x39 in
synthesis), ``brc_regfile_1r1w`` (1R1W register file read and written by
whole words, fakeregfile_128x64 in synthesis with the bit mask tied high),
``brc_fifo`` and ``brc_rst_sync``.

Each unit takes ``clk`` and the synchronized ``rst_n`` and has the parameter
``EPOCH_W``. The top only instantiates and connects.

Pipeline registers
------------------

An operation started in cycle t is in stage Sk in cycle t+k. "The op at Sk"
means the contents of the stage-k register in that cycle. ``sch_op_s1`` is the
S1 register, written at the end of S0. Each unit keeps its own pipeline
registers for the fields it needs.

Signals between units
---------------------

Each table lists the outputs of one unit and the units that take them. The
Valid column gives the cycle in which a signal is valid. Sk is the cycle in
which the op concerned is at Sk, w is the completion cycle of the APB write
that causes a request, b is a boundary cycle, and "each" means the value held
in every cycle. The Driver column gives what the output leaves from. "Flop"
is a flop of the sending unit, and "select" is one level of selection among
the sending unit's flops, with its select also from a flop. Block ports are
specified in the interface specification and are not repeated here.

Scheduler
~~~~~~~~~

================ ========= ===== ====== ======================================
Signal           To        Valid Driver Meaning
================ ========= ===== ====== ======================================
sch_op_s1        lookup    S1    flop   Operation word (``AFD_OP_*``
                                        layout). Kind NONE is an empty slot.
                                        LEN is zero for all but descriptors.
                                        For a read command and set visits
                                        SIG[13:0] holds the index (way in
                                        [13:12], set in [11:0]). For flush
                                        markers, flush visits and shared
                                        visits CLS holds the class. Commands
                                        take SIG, CLS, PROF and PIN from
                                        ``cfg_cmd_*``
sch_init_start   config    S1    flop   High while S1 holds init visit 0 of
                                        a sweep, in the cycle after it is
                                        stamped
sch_init_busy    config    each  flop   From the cycle after
                                        ``cfg_init_req`` to the last init
                                        visit, and from reset to the last
                                        init visit after it
sch_flush_busy   config    each  flop   Flush marker waiting or flush sweep
                                        running, from the cycle after
                                        ``cfg_flush_req``
sch_scrub_active config    each  flop   Scrub pass running
================ ========= ===== ====== ======================================

Configuration
~~~~~~~~~~~~~

================ ========= ===== ====== ======================================
Signal           To        Valid Driver Meaning
================ ========= ===== ====== ======================================
cfg_bank         sched     each  flop   Active bank
cfg_gen          sched     each  flop   Generation of the active bank
cfg_commit       meter,    b     flop   High in the boundary cycle b in
                 fairshare              which a commit is carried out
cfg_wshift_new   meter     b     flop   k - 14 of the shadow bank,
                                        registered. The shadow does not
                                        change in the cycle before a commit
cfg_tupd         fairshare each  flop   Update period N of the active bank,
                                        from the active copies
cfg_qmin         fairshare each  flop   QMIN of each class in the active
                                        bank, from the active copies
cfg_qmax         fairshare each  flop   QMAX, likewise
cfg_inc_sh       fairshare each  flop   Increase shift, likewise
cfg_dec_sh       fairshare each  flop   Decrease shift, likewise
cfg_avg_sh       fairshare each  flop   Average shift, likewise
cfg_armin_next   fairshare each  flop   ARMIN of each class in the bank
                                        that is active in the next cycle
cfg_armax_next   fairshare each  flop   ARMAX, likewise
cfg_dprof        sched     each  flop   Default profile of each class in the
                                        active bank, from the active copies
cfg_sprof        sched     each  flop   Shared profile, likewise
cfg_s9_weight    decide    S9    flop   Weight of profile ``lk_s8_prof`` in
                                        bank ``lk_s8_prof_bank``, registered
                                        at the end of S8
cfg_s9_floor     decide    S9    flop   Floor of that profile, likewise
cfg_seed         sched     each  flop   ``LFSR_SEED`` register, 31 bits
cfg_seed_load    sched     w     flop   Pulse when ``LFSR_SEED`` is written
cfg_init_req     sched     w     flop   Pulse on a write of either hash key
                                        word or the age limit
cfg_hash_key     lookup    each  flop   Working hash key, used in S1 and S2
cfg_age_limit    lookup    each  flop   Working age limit, used in S6
cfg_scrub_shift  sched     each  flop   Scrub shift, taken by the next
                                        pass that starts with no pass
                                        running
cfg_cmd_req      sched     w     flop   Command request. ``cfg_cmd_kind``
                                        is the operation kind
                                        (``AFD_OPK_*``), and
                                        ``cfg_cmd_sig``, ``cfg_cmd_cls``,
                                        ``cfg_cmd_prof``, ``cfg_cmd_pin``
                                        and ``cfg_cmd_index`` are its
                                        arguments
cfg_flush_req    sched     w     flop   Flush request for ``cfg_flush_cls``
cfg_snap_req     counters  w     flop   Snapshot request for
                                        ``cfg_snap_cls``
================ ========= ===== ====== ======================================

A per-class field holds class c at ``[c*W +: W]``, with W the width of the
field. Request pulses are high for one cycle, in the completion cycle w of the
APB write. Their arguments are stable from cycle w until the next request of
the same kind.

Rate meter
~~~~~~~~~~

================= ======= ===== ====== ======================================
Signal            To      Valid Driver Meaning
================= ======= ===== ====== ======================================
mtr_epoch         sched,  each  flop   Epoch of this cycle
                  config
mtr_kc            sched   each  flop   k - 14 of the current window
mtr_kp            sched   each  flop   k - 14 of the previous window
mtr_boundary      sched,  each  flop   High in the boundary cycle, the last
                  fair-                cycle of a window
                  share
mtr_boundary_next config  each  flop   High in the cycle before each
                                       boundary cycle
================= ======= ===== ====== ======================================

Fair-share controller
~~~~~~~~~~~~~~~~~~~~~

================ ======== ===== ====== ======================================
Signal           To       Valid Driver Meaning
================ ======== ===== ====== ======================================
fs_ar            sched,   each  flop   AR register of each class, class c at
                 config                ``[c*24 +: 24]``, stamped in S0
================ ======== ===== ====== ======================================

Flow lookup
~~~~~~~~~~~

================ ======= ===== ====== ======================================
Signal           To      Valid Driver Meaning
================ ======= ===== ====== ======================================
lk_s3_valid      store   S3    flop   The op at S3 reads the ways of its
                                      set (descriptors, table commands,
                                      flush and scrub visits of a set)
lk_s3_init       store   S3    flop   The op at S3 is an init visit of a
                                      set. It reads the location row of its
                                      set but no ways, and writes four
                                      cleared ways in S8
lk_s3_set        store   S3    select Its set, from the S3 index register
                                      for a read command and set visits and
                                      from the hash output register for
                                      every other kind
lk_s8_we         store   S8    flop   Ways changed by the op at S8
lk_s8_set        store   S8    flop   Its set, always the ``lk_s3_set`` of
                                      the same op, on which the store's
                                      early set compares rely
lk_s8_row        store   S8    flop   Its four new ways (only the changed
                                      ones are used)
lk_res_s8        decide  S8    flop   Result word (``AFD_RS_*``), RS_DESC
                                      high for a descriptor
lk_s8_prof_bank  config  S8    flop   Stamped bank of the op at S8
                                      (RS_BANK of the result word)
lk_s8_prof       config  S8    flop   Profile of the op at S8 (RS_PROF of
                                      the result word)
lk_cres_valid    config  S8    flop   Pulse with the result of a table
                                      command
lk_cres_fail     config  S8    flop   Command failed
lk_cres_hit      config  S8    flop   Hit bit of ``CMD_STATUS``
lk_cres_live     config  S8    flop   Reported entry is live
lk_cres_flow     config  S8    flop   Flow index of the result
lk_cres_entry    config  S8    flop   Reported entry (``AFD_E_*`` layout)
================ ======= ===== ====== ======================================

Flow state store
~~~~~~~~~~~~~~~~

================ ======= ===== ====== ======================================
Signal           To      Valid Driver Meaning
================ ======= ===== ====== ======================================
st_s6_row        lookup  S6    select The four ways of the set of the op at
                                      S6 as left by every op now at S9 or
                                      beyond (see `Forwarding`_)
================ ======= ===== ====== ======================================

Drop decision
~~~~~~~~~~~~~

================ ========= ===== ====== ======================================
Signal           To        Valid Driver Meaning
================ ========= ===== ====== ======================================
dec_vrd_pop      sched     t+1   flop   High in cycle t+1 for a verdict
                                        transfer in cycle t, and returns one
                                        credit
dec_cnt_valid    counters, S12   flop   A descriptor's verdict is in S12
                 fairshare
dec_cnt_admit    counters  S12   flop   Its verdict, 1 for admit
dec_cnt_cls      counters, S12   flop   Its class
                 fairshare
dec_cnt_len      counters  S12   flop   Its length
dec_held         fairshare S12   flop   One bit per class, set for the class
                                        of a descriptor in S12 whose hold
                                        term is 1
================ ========= ===== ====== ======================================

Counters
~~~~~~~~

================ ====== ===== ====== ======================================
Signal           To     Valid Driver Meaning
================ ====== ===== ====== ======================================
cnt_snap_*       config w+1   flop   Admitted and dropped packets and
                                     bytes of class ``cfg_snap_cls``,
                                     copied at the end of the cycle of
                                     ``cfg_snap_req``
================ ====== ===== ====== ======================================

Memories
--------

Way banks
~~~~~~~~~

The table has eight arrays of 4,096 words, copy 0 and copy 1 of each of the
four way banks. Each is a ``brc_ram_1rw`` of ``AFD_ENTRY_W`` bits, built in
synthesis from fakeram7_2048x39 macros two deep and four wide (156 bits).
Address bit 11 selects the macro row of the two-deep tiling, and the 26 spare
bits of each 156-bit word are written as zero. A RAM's read data is not
defined after a write or an idle cycle.

The way banks are read in S4 at the set of the op, each from the copy that
the op's location row names. In the same cycle the op at S8 writes each of
its changed ways to the copy of that way bank that the op at S4 is not
reading, or to copy 0 when the op at S4 reads no ways, and its row write
names that copy. A read and a write therefore never meet on one macro for
any flow mix, and no write is deferred. The two copies' outputs are selected
in S5 by the copy bit of the read and registered at the end of S5.

``brc_afd_store_bank`` contains one way bank: its two copies, their address,
enable and write-copy logic, the S5 copy select and the S6 register of the
way. Its ports start or end at a flop or macro, except ``st_s4_loc``.

============== ==== =======================================================
Port           Dir  Source or destination
============== ==== =======================================================
st_s4_read     in   Store flop, the op at S4 reads ways
st_s4_set      in   Store flop, set of the op at S4
st_s4_loc      in   Copy bit of this way for the op at S4, from the
                    location row
lk_s8_we       in   Lookup S8 register, this way changed
lk_s8_set      in   Lookup S8 register, set of the op at S8
lk_s8_entry    in   Lookup S8 register, new contents of this way
st_s6_entry    out  Bank flop, the way as read in S4
============== ==== =======================================================

``st_s4_loc`` starts at the output of the location register file. It passes
the wrapper's 2:1 macro select, the 2:1 collision select and the 16:1 select
of the set's copy bits by set[3:0], six 2:1 levels in all. In the bank it
drives the read and write copy selects and the 2:1 address select of each
macro. The ``lk_s8_*`` inputs pass through the store without logic.

Location table
~~~~~~~~~~~~~~

The location table holds one copy bit per way and set in 256 rows of 64 bits,
built from two fakeregfile_128x64 behind ``brc_regfile_1r1w``. A row holds
the copy bits of 16 sets.

=============== =============================================================
Item            Position
=============== =============================================================
Row             set[11:4], set[11] selecting the macro and set[10:4] its row
Copy bit        bit 4 x set[3:0] + w of the row, for way w
=============== =============================================================

The table is read and written by whole rows. Every op that names a set reads
its row in S3 (``lk_s3_valid`` or ``lk_s3_init``) and carries it through S4 to
S8. While the op passes S4 to S7, every row write of the op at S8 to the same
row replaces the carried row, so the carried row is current when the op
reaches S8. In S8 an op whose ``lk_s8_we`` is not zero writes its carried row
back whole, with the copy bits of its changed ways set to the copies that
those ways are written to. The other bits, those of its unchanged ways and of
the other 15 sets, are written as carried. The row compares are made a cycle
early against the store's S7 set, which is the next ``lk_s8_set``.

The register file's output for a row that is read and written at the same
edge is not stated by its Liberty file. A read in S3 that meets the S8 write
of its row at the same edge therefore takes the written row from
``st_s4_written_row``, which is loaded with the write data in every cycle,
and the macro output is not used in that cycle. The behavioural model of
``brc_regfile_1r1w`` and the gate-level model of fakeregfile_128x64 return the
whole row as unknown on such a collision, so any dependence on it shows in
simulation.

=========================== ===== =============================================
Register                    Bits  Content
=========================== ===== =============================================
st_s4_collide               1     The S3 read met the write of its row
st_s4_written_row           64    Row write data of the last edge
st_sK_loc_row, K = 5 to 8   64    Carried row of the op at SK
st_sK_row_hit, K = 4 to 7   1     The op at SK has the row of the op at S8,
                                  compared a cycle early
st_s8_slot                  16    set[3:0] of the op at S8, one-hot
=========================== ===== =============================================

An init visit reads its row in S3 but no ways, and writes four cleared ways in
S8. When S4 reads no ways, as in an init sweep, all writes and copy bits go to
copy 0. Sixteen consecutive init visits share a row, so a sweep takes the
carried-row and collision paths on most cycles. Each visit writes the copy
bits and ways of its set, so the table and the location bits are known after
the sweep whatever the macros held at reset, which a gate-level simulation
from unknown state can show.

Reset
~~~~~

Memory contents survive a reset, and neither wrapper has a reset. In RTL
simulation both wrappers start from random contents. In the store only control
flops are reset: the S4 read flag, the collision flag, the S5 copy selects,
the history write enables and the S6 way selects. The lookup holds
``lk_s8_we`` low during reset.

Forwarding
----------

The S6 row of an op A must hold the four ways of its set as left by every op
ahead of A. An op at distance d is the one started d cycles before A. Each
distance is covered by one source.

======== =========== =============================== =======================
Distance Stage at    Write of that op                Seen by A through
         A's S6
======== =========== =============================== =======================
1        S7          at the end of A's S7 cycle      S7 loop, from the
                                                     lookup's S8 register
2        S8          at the end of A's S6 cycle      lookup's S8 register,
                                                     merged in S6
3        S9          at the end of A's S5 cycle      store history, S9
                                                     entry
4        S10         at A's S4 edge, to the copy A   store history, S10
                     does not read                   entry
5        S11         at A's S3 edge                  collision rule, then
                                                     way banks
6 and up S12 and up  before A's S3 edge              location row, way
                                                     banks
======== =========== =============================== =======================

A reads its location row at the end of S3 and its way banks at the end of S4.
A takes the whole row written at its S3 edge, and its carried row takes every
row write made while A is at S4 to S7. The copy bits used by A's way read
therefore name, for each way, the copy written last up to A's S3 edge, and
that copy holds the data of that write. The write at A's S4 edge goes to the
copy that A is not reading, and the write at its S5 edge comes after the read,
so the way banks miss the ops at distances 3 and 4. At A's S6 these are at S9
and S10, and the store's history holds these two. The ops at distances 1 and 2
are not yet written when A is at S6, and the lookup takes them from its S8
register. The history depth is therefore two ops. Ops at distance 5 and more
need no entry, because their writes land no later than A's S3 edge and A's
location row names the copies they wrote.

Store history
~~~~~~~~~~~~~

========================= ====================================================
Register                  Content
========================= ====================================================
st_s9_we                  Ways changed by the op at S9, reset to zero
st_s9_set, st_s9_row      Set and new ways of the op at S9
st_s10_row                New ways of the op at S10
st_s6_sel_s9              Ways that the op at S6 takes from the S9 entry,
                          reset to zero
st_s6_sel_s10             Ways that it takes from the S10 entry, reset to
                          zero
========================= ====================================================

The way selects are formed while A is at S5, against the ops that reach S9
and S10 next (``lk_s8_we`` and ``lk_s8_set``, and the S9 entry), and
registered. ``st_s6_row`` takes each way from the S9 entry when that op wrote
the way in A's set, else from the S10 entry when that op did, else from the
bank's S6 register. It is therefore one level of selection among flops.

Merge in the lookup
~~~~~~~~~~~~~~~~~~~

When A is at S5, the op two stages ahead is at S7. Its set is compared with
A's and registered in ``lk_near_s6``, which also requires that A reads its
ways. In S6 each way for which ``lk_near_s6`` and ``lk_s8_we`` are high is
taken from ``lk_s8_row``, and the other ways from ``st_s6_row``. The
precompare runs on the merged row (tag and class equality with the key, the
stale and flushed tests against the stamped epoch, marks and age limit, and
the live bit) and is registered into S7 with the row. The path from the S8
register through this merge ends at the S7 register, outside the S7 loop.

Two cases
~~~~~~~~~

Same flow at distance 2 with another set between. P updates flow X in set s, Q
updates another set one cycle later, and R of flow X follows one cycle after
Q. When R is at S6, P is at S8. P is not in ``st_s6_row``, which holds only
ops at S9 and beyond, and not yet in the way banks, so R takes P's ways from
the S8 register through ``lk_near_s6``. In R's S7 cycle the bypass compares R
only with Q, which names another set. Without the merge in S6, R would update
X from the row before P, so P's bytes would be lost or X inserted a second
time.

Location-row collision. X (way 0 of set s) and Y (another way of set s, or a
way of another set of the same row) are updated by ops at distance 5. Y reads
its row at the S3 edge at which X's op writes it, and takes the written row,
which holds all copy bits of the row as left by the ops ahead of X together
with X's flips. At distances 1 to 4 Y's carried row takes X's row write while
Y is at S7 to S4. In each case Y's S8 row write keeps X's flip, and no bit of
the row comes from the macro's undefined collision output.

S7 loop and shared entries
--------------------------

S7 is the only loop of the pipeline and lies inside the lookup. It runs from
the S8 register through the bypass of the op one stage ahead, the rollover,
the hit and free-way choice and the update select, back into the S8 register.
Everything that can be computed without the op one stage ahead is computed in
S6 and registered: the precompare of the merged row, the equality of the key
(52-bit tag and 3-bit class) with the key of the op one stage ahead, and the
equality of their sets (``lk_ahead_set_s7``, for an op that reads its ways
behind an op that reads ways or is an init visit). The loop therefore holds:

* one 2:1 bypass select per way, on ``lk_ahead_set_s7`` and ``lk_s8_we``
* the rollover of ``brc_afd_meter_roll``, a saturating 28-bit add with the
  two epoch equalities beside it
* the hit and free-way priority over four ways, from the registered
  precompare bits and two S8 flags per way
* the update select of the new way contents

Its budget is one 28-bit add, a 4-way select and two mux levels, about
1.8 ns of the 2.47 ns usable at the ASAP7 slow corner.

A way taken from the S8 register does not always carry the key and the epoch
of the op one ahead. Set profile and install on a hit keep the stored epoch,
and scrub and flush visits rewrite pinned ways of other flows. The S8 register
therefore carries two flags per way, ``lk_fresh_s8`` (the epoch was rewritten
by an insertion or a rollover) and ``lk_new_key_s8`` (the way received the
op's key by insertion), and the S7 match of a bypassed way is formed from
these flags, the precomputed key equality and the stored fields. A way written
without a new epoch keeps the epoch seen in S6, so the S6 stale test still
holds for it, and a restamped or new way is never stale. ``lk_s8_we`` marks
only ways whose contents change, so a flush visit of a pinned way that already
has the current mark, or an unpin of an unpinned flow, writes nothing.

The default and shared profiles used in S7 are those stamped in S0 from the
op's own bank (``AFD_OP_DPROF``, ``AFD_OP_SPROF``), so a commit between S0
and S7 never changes the profile given to a new flow.

Rollover
~~~~~~~~

``brc_afd_meter_roll`` takes a rate record (``AFD_R_*`` layout), the stamped
epoch E and the length n of the op at S7, and returns the record rolled over
to E with n added (interface specification, "Rollover"). It holds no state.
The epoch distance is found with two equalities of the record's epoch, with E
and with E - 1, rather than with a subtraction, and E - 1 depends on the S7
register alone. The length is zero for all ops but descriptors.

Shared entries
~~~~~~~~~~~~~~

The eight per-class shared entries are flops of the lookup beside the S7
register.

============ ================ ===== =========================================
Register     Bits             Reset Content
============ ================ ===== =========================================
lk_shared_s7 8 x AFD_RATE_W   0     Rate record of class c at
                                    ``[c*AFD_RATE_W +: AFD_RATE_W]``
============ ================ ===== =========================================

The record of the class of the op at S7 is selected among the eight, rolled
over by the fifth ``brc_afd_meter_roll`` instance and written at the end of
S7 as follows.

============================== ==============================================
Op at S7                       Write to the record of its class
============================== ==============================================
Descriptor that falls back     Rollover to E with the descriptor's length
Flush marker                   Restart with epoch E and ct and cprev zero
Init visit of a shared entry   Restart
Scrub visit of a shared entry  Zero-length rollover to E
Any other                      None
============================== ==============================================

The next op reads the written record directly in the following cycle, so the
shared entries need no bypass. The result word of a fallback carries the
rolled-over ct and cprev of the record.

Rate meter
----------

The window counter is zero in the first cycle after reset and restarts at
zero after every boundary cycle. ``mtr_boundary_next`` is registered when the
counter equals 2^k - 3, and ``mtr_boundary`` is ``mtr_boundary_next`` one
cycle later, high when the counter equals 2^k - 1. The configuration can
therefore register ``cfg_commit`` for the boundary cycle from a flop of the
meter. At the end of a boundary cycle the epoch steps by one, ``mtr_kp`` takes
``mtr_kc``, and ``mtr_kc`` takes ``cfg_wshift_new`` when ``cfg_commit`` is
high. The counter compare uses ``mtr_kc`` of the running window, which does
not change before its boundary cycle ends.

Configuration
-------------

Commit
~~~~~~

``cfg_commit`` is registered at the end of cycle b-1 from
``mtr_boundary_next`` and a commit that is either pending in b-1 or written by
an APB operation carried out at the end of b-1. This gives the commit timing
of the interface specification ("Configuration and generations") from a flop.
At the end of b the banks swap, the generation steps, the pending request
clears and a drain counter starts. The old bank is refilled from the new
active bank at the end of b+13, and ``COMMIT_PENDING`` clears at the same
edge.

Active copies and next-cycle limits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fair-share settings of the active bank (``cfg_tupd``, ``cfg_qmin``,
``cfg_qmax``, ``cfg_inc_sh``, ``cfg_dec_sh``, ``cfg_avg_sh``) and the class
profiles (``cfg_dprof``, ``cfg_sprof``) leave the configuration from a
separate copy. The copy is loaded from the shadow bank at the end of the
commit cycle, at the same edge as the swap, and holds otherwise, because the
active bank is never written. It therefore equals the active bank's fields in
every cycle. Reset gives the copy the reset values that both banks take.

``cfg_armin_next`` and ``cfg_armax_next`` are the limits of the bank that is
active in the next cycle, registered one cycle ahead. Their flops take the
limits of bank ``cfg_bank`` XOR ``cfg_commit`` XOR ``cfg_commit_next``, the
bank active two cycles on. In a commit cycle they hold the new bank's limits,
and the fair-share controller writes the clamped AR at the swap edge. Neither
bank's limits change between the two edges, because shadow writes are
refused while the commit is pending.

``cfg_wshift_new`` is the shadow bank's window shift, registered. The meter
takes it only in a commit cycle. The shadow does not change in the cycle
before, because a commit write is refused until the refill edge has passed
and shadow writes are refused while the commit is pending.

Registered profile read
~~~~~~~~~~~~~~~~~~~~~~~

The configuration selects the profile tables of bank ``lk_s8_prof_bank``,
picks entry ``lk_s8_prof`` and registers its weight and floor at the end of
S8. The drop decision uses ``cfg_s9_weight`` and ``cfg_s9_floor`` in S9 as
they are, so the latency stays 13 cycles. The last op stamped with the old
bank is stamped in b and reads its profile at the end of b+8, five cycles
before the refill.

Working key and age limit
~~~~~~~~~~~~~~~~~~~~~~~~~

The working hash key and age limit load from their registers at the end of the
cycle in which ``sch_init_start`` is high, when init visit 0 is at S1. An op
stamped before visit 0 has finished both hash rounds by then, so it is hashed
with the old key.

Drop decision and credits
-------------------------

The drop decision takes the result word in S8 and the weight and floor of the
stamped bank in S9. The rule of the interface specification ("Drop
decision") states drop_r and drop_c in the form
Aprev x 2^16 < R x (2^16 - u), which implies R > Aprev, so no subtraction
stage follows the products.

A14 is never formed. The share (W x AR) >> 11 is shifted by kp and kc and
saturated at 2^28 - 1, and the floor is shifted by kp and kc without
saturation, because a 21-bit floor shifted by at most 7 fits in 28 bits.
Aprev and Acur are then the larger of the two shifted terms, and each test
against them is the AND of two comparisons, one per term. drop_r, for
example, is Tp x 2^16 < P and Fp x 2^16 < P, where Tp and Fp are the share
and the floor shifted by kp and P = R x (2^16 - u). C > Acur is likewise
C > Tc and C > Fc. No maximum stands in front of the comparisons in S11.

W x AR, R x (2^16 - u) and C x (2^16 - u) are formed as two halves in one
stage and summed in the next.

===== ======================================================================
Stage Work
===== ======================================================================
S8    2^16 - u
S9    W x AR as two 16 x 12 halves, R x (2^16 - u) and C x (2^16 - u) as two
      14 x 17 halves each, F shifted by kp and by kc, W != 0
S10   (W x AR) >> 11, R x (2^16 - u) and C x (2^16 - u) from their halves
S11   the share shifted by kp and kc and saturated, drop_r, drop_c and
      hold = C > Acur and W != 0
S12   verdict into the FIFO, ``dec_cnt_*`` and ``dec_held`` valid
===== ======================================================================

The verdict is written into the verdict FIFO at the end of S12, and
``dec_cnt_*`` are valid in S12 for the counters to add at the end of that
cycle. ``dec_held`` is valid in the same cycle, with the bit of the
descriptor's class set when hold = 1. ``cfg_snap_req`` in cycle w copies the
counters as held in cycle w.

The FIFO has 32 entries, one of them its output register, so a verdict
written at the end of S12 into an empty FIFO is offered in the next cycle.
``dec_vrd_pop`` is registered from ``vrd_valid & vrd_ready``. The scheduler
adds the acceptance of cycle t and subtracts ``dec_vrd_pop`` of cycle t at
the end of t, so its count is acceptances up to cycle t less transfers up to
cycle t-1, as in the interface specification ("Descriptor stream").
``desc_ready`` is registered from that count and keeps it at 32 or less, so
the FIFO never overflows.

Fair-share controller
---------------------

The controller keeps the average queue depth, the AR, the step flag and the
held flag of every class in flops. One averaging datapath and one step
datapath serve the eight classes in turn, one class per cycle, class 0 first
in the first cycle after reset.

================ ====== =======================================================
Register         Bits   Content
================ ====== =======================================================
fs_class_avg     8x40   Average depth of each class, 16 fraction bits
fs_class_ar      8x24   AR of each class, driving ``fs_ar``
fs_pending       8      Step flag of each class
fs_held          8      Held flag H_c of each class
fs_seen_current  8      Descriptor of the class seen in this window
fs_seen_previous 8      Descriptor of the class seen in the last window
fs_class         3      Class visited in this cycle
fs_q             24     Depth of the visited class, sampled in the cycle before
fs_avg_visited   40     Average of the visited class
fs_ar_visited    24     AR of the visited class
fs_update_count  24     Update counter u
fs_update        1      High in an update cycle
================ ====== =======================================================

Visits
~~~~~~

A visit takes two cycles. At the end of the select cycle the depth, the
average and the AR of the class visited next are loaded into ``fs_q``,
``fs_avg_visited`` and ``fs_ar_visited``. In the visit cycle the new average
and the stepped AR are computed from these registers and the visited class's
settings, and written to the class's registers at the end of the cycle.
Consecutive visits overlap, so one class is written in every cycle.

The settings of the visited class are selected with ``fs_class`` in the visit
cycle itself. They cannot be selected a cycle earlier, because a commit in the
select cycle changes them, so each setting input feeds a path through the
whole visit cycle.

Consecutive cycles visit different classes, so the class loaded in a select
cycle is never the one written at the end of that cycle, and its average needs
no bypass. Its AR can still change at that edge through the clamp of a commit.
``fs_ar_visited`` is therefore loaded with the clamped value that the class's
register takes at the same edge, and equals the class's AR in the visit cycle.

Sampling
~~~~~~~~

At the end of every cycle ``fs_q`` takes the depth of the class visited next,
through one 8:1 select straight into the register, which keeps the block
input within its budget. Each class is sampled once in eight cycles, so its
average follows a step of the depth with a time constant of 8 x 2^s cycles,
512 cycles (1.33 us) at the reset average shift of 6. A change of depth that
lasts fewer than eight cycles can fall between two samples of its class.

Averaging datapath
~~~~~~~~~~~~~~~~~~

The average is computed as

::

    avg + (q * 2^16 >> s) - (avg >> s) - r

where r is 1 when the low s bits of avg are not all zero. This equals the
arithmetic shift of the signed difference (interface specification, "Fair
share") exactly, because s is at most 15, and it keeps the shifters ahead of
the adder. The three terms are reduced in carry-save form with a carry-in of
1 - r, so the visit cycle holds the shifters, one full-adder level and one
40-bit carry chain.

Step datapath
~~~~~~~~~~~~~

The step datapath forms AR - (AR >> dec_shift) and
AR + max(AR >> inc_shift, 1) from ``fs_ar_visited`` and clamps both to the
visited class's limits for the next cycle. The integer part of
``fs_avg_visited`` is compared with QMIN and QMAX in parallel, and the
comparisons only choose between the two clamped values and enable the write.
A step at or above QMAX always writes the decrease. A step below QMIN writes
the increase only when the held flag of the visited class is set or no
descriptor of the class was seen in this or the last window, and is otherwise
treated as a step between the limits. Both flags are selected with
``fs_class`` and gate the QMIN comparison on the write enable only. The choice
is written as and-or rather than as a mux, because synthesis otherwise shares
the two carry chains behind one mux and places the queue comparisons ahead of
them. The longest path is a shifter, a 24-bit carry chain, a 25-bit comparison
and two levels of selection.

A class that does not move in the cycle, the visited class included when its
step flag is clear, its average lies between QMIN and QMAX, or its average is
below QMIN without a held flag and with traffic seen, takes its AR clamped to
``cfg_armin_next`` and ``cfg_armax_next``. Outside a commit cycle these
limits do not change and the clamp leaves AR as it is. In a commit cycle it
clamps all eight classes at the swap edge, so S0 stamps the clamped AR with
the new generation. Each class therefore has a pair of limit comparators, and
only the shifters and adders are shared.

Update counter and step flags
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fs_update_count`` restarts after an update cycle and after a commit
cycle. ``fs_update`` is registered a cycle ahead, when the counter equals
N - 2. This is exact because ``cfg_tupd`` changes only at a commit, after
which the counter restarts and the next update cycle is at least eight cycles
away. All step flags are set at the end of an update cycle, and at the end of
any other cycle the flag of the visited class is cleared. The visited class
steps when its flag is set.

Held flags
~~~~~~~~~~

At the end of every cycle ``fs_held`` takes ``dec_held`` ORed with its own
value, less the flag of the class that steps in that cycle. A class whose bit
of ``dec_held`` is set in the cycle of its step therefore keeps its flag for
its next step.

The seen flags are set from ``dec_cnt_valid`` and ``dec_cnt_cls``, the same
S12 flops that feed the counters. At the end of a boundary cycle
``fs_seen_previous`` takes ``fs_seen_current`` with the arrivals of that
cycle, and ``fs_seen_current`` is cleared. Reset clears all flags, and a
commit leaves them unchanged.

Scheduler details
-----------------

A forced slot is still given by priority, so when a flush marker already
waits, a command that becomes due also forces the cycle before its own
deadline, and both meet their bounds. A marker written in the last two cycles
of a command's wait can take the command's forced slot, and the command then
starts in w+33. A flush visit forces the slot 32 cycles after the marker or
the previous visit, or 31 cycles when a command waits, so that the command
goes first. A command written in the last two cycles can still take the forced
slot, and the visit then comes 33 cycles after the previous one. The slot
forced by a late scrub pass (``sch_scrub_late`` with ``sch_scrub_phase`` at 3)
takes the scrub visit ahead of the flush visit, because back-to-back flushes
would otherwise keep a flush sweep running and the scrub pass would never end.
The flush visit then follows in the next cycle, so it can come as late as 34
cycles after the previous one. Markers, commands and init visits stay ahead of
the scrub in every slot. An init start drops a running flush sweep, because
the init clears every set, while a scrub pass carries on through an init
sweep. A scrub start boundary during a running pass restarts the pass at
set 0. The LFSR takes ``cfg_seed`` in T0 through a first-cycle flag, so it does
not depend on a reset constant. The 16-step leap is one XOR network of the
31-bit state, and the operation word carries bits [15:0] of the state before
the leap. A read command carries zero in SIG[63:14], init set visits carry
class 0, and empty slots carry the full stamp with kind NONE.

A scrub pass keeps its own shift in ``sch_scrub_shift``.
``sch_scrub_period`` is ``sch_scrub_shift`` while ``sch_scrub_run`` is high
and ``cfg_scrub_shift`` otherwise. It gives the start mask, and a start
loads it into ``sch_scrub_shift``, so a pass that replaces a running one
keeps that pass's shift. A start mask taken from the live register would let
``SCRUB_CFG`` writes restart every pass before it turns late.
``sch_scrub_epoch`` holds the epoch E_s of the pass, and ``sch_scrub_late``
rises in the cycle after ``mtr_epoch - sch_scrub_epoch`` (modulo 2^EPOCH_W)
first reaches ``sch_scrub_quarter``, a quarter of the period (4 windows at a
shift of 4). The reset value of ``sch_scrub_shift`` is never used, because no
pass runs after reset and the first start takes its mask from
``cfg_scrub_shift``.

``sch_init_start`` and ``sch_flush_busy`` are flops. An init start ends a
running flush sweep in the cycle in which visit 0 is stamped, from the
scheduler's own stamp condition, so the registered output does not delay it.
