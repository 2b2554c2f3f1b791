Bracciano-AFD interface specification
=====================================

Bracciano-AFD is an approximate-fair-drop admission engine for one FIFO egress
port. For every packet descriptor it looks up the packet's flow in a table of
16,384 flows, counts the flow's bytes over a jumping window, and admits or
drops the packet by the V-WFQ rule ("A Buffer Management Mechanism for
Achieving Approximately Fair Bandwidth Allocation in High-Speed Networks",
section 2.2): a flow whose measured rate R_i exceeds its allotment AR_i is
dropped with probability (R_i - AR_i) / R_i. The fair share AR of each of the
eight traffic classes follows the averaged depth of that class's queue.

This document specifies everything that can be observed at the ports and
registers. It is written so that a transaction-level model can predict every
verdict bit exactly from the port activity. Internal structure is described
only where it fixes an observable rule.

The block runs on one clock, ``clk``, at 384 MHz. All inputs are sampled and
all outputs change on the rising edge. In this document "cycle t" is the clock
period that begins with rising edge t. A signal "in cycle t" is its value
sampled at the end of that cycle, and a register "written in cycle t" holds its
new value from cycle t+1.

Parameters
----------

======== ======= ==============================================================
Name     Default Meaning
======== ======= ==============================================================
EPOCH_W  12      Width of the window epoch. Reduced only in test builds
                 (minimum 6) to bring the epoch horizon within reach of
                 simulation. Every rule below is written for any EPOCH_W.
======== ======= ==============================================================

Ports
-----

============= === ====== =======================================================
Signal        Dir Width  Description
============= === ====== =======================================================
clk           in  1      Clock
rst_n         in  1      Asynchronous reset, active low
desc_valid    in  1      Descriptor offered
desc_ready    out 1      Descriptor can be accepted
desc_sig      in  64     Flow signature
desc_class    in  3      Traffic class
desc_len      in  14     Packet length in bytes
vrd_valid     out 1      Verdict offered
vrd_ready     in  1      Verdict can be taken
vrd_admit     out 1      1 admit, 0 drop
vrd_shared    out 1      Flow was charged to its class's shared entry
vrd_flow      out 14     Flow index, or the class when vrd_shared is 1
vrd_class     out 3      Class of the descriptor
vrd_gen       out 8      Configuration generation used for the verdict
q_depth       in  192    Queue depth of class c in bytes at bits 24c+23:24c
apb_psel      in  1      APB4 select
apb_penable   in  1      APB4 enable
apb_pwrite    in  1      APB4 write
apb_paddr     in  12     APB4 byte address
apb_pwdata    in  32     APB4 write data
apb_pstrb     in  4      APB4 write strobes
apb_pprot     in  3      APB4 protection, ignored
apb_prdata    out 32     APB4 read data
apb_pready    out 1      APB4 ready
apb_pslverr   out 1      APB4 error
============= === ====== =======================================================

Every output is driven from a flop, and every output has a defined value from
the first cycle of reset.

Descriptor stream
~~~~~~~~~~~~~~~~~

A descriptor is accepted in cycle t when ``desc_valid`` and ``desc_ready`` are
both high in cycle t. The block places no rule on ``desc_valid`` or the payload
between acceptances. Every field value is legal. A length of zero is counted as
zero bytes.

``desc_ready`` is low during reset and during an init sweep. Otherwise it is
high in cycle t+1 unless one of the following holds:

* 32 descriptors would be accepted and still without a counted verdict
  transfer at the end of cycle t, counting an acceptance in cycle t and the
  verdict transfers up to cycle t-1 (a transfer frees its credit one cycle
  after it);
* a maintenance operation forces a slot in cycle t+1 (see `Slots`_).

With ``vrd_ready`` held high the block therefore accepts a descriptor in every
cycle, for any flow mix, across window rollovers and commits, except for
forced slots.

Verdict stream
~~~~~~~~~~~~~~

Verdicts leave in acceptance order, one per accepted descriptor. A verdict is
transferred in cycle t when ``vrd_valid`` and ``vrd_ready`` are both high.
``vrd_valid`` stays high and the verdict fields stay stable until the
transfer. The verdict of a descriptor accepted in cycle t is offered in cycle
t+13 when every earlier verdict has been transferred by then. If not, it is
offered in the cycle after the transfer of the verdict before it. The latency
L = 13 is fixed.

Queue depth
~~~~~~~~~~~

``q_depth`` is sampled in every cycle. Its use is given in `Fair share`_.

APB4
~~~~

The block is an APB4 completer with one wait state. An access whose first
access cycle (``apb_psel`` and ``apb_penable`` high) is cycle e completes in
cycle w = e+1, in which ``apb_pready`` is high. The register operation is
carried out at the end of cycle e: a write takes effect from cycle w, and a
read returns the state held in cycle e. ``apb_pready`` is low in every other
cycle and during reset. An access whose access phase is open in T0 is served
as if T0 were its first access cycle, and completes in T0+1.
``apb_paddr[1:0]`` are ignored. ``apb_pprot`` is ignored. A write whose
``apb_pstrb`` is not 4'b1111 completes with ``apb_pslverr`` and changes
nothing. A read, or a write that completes with ``apb_pslverr``, returns
``apb_prdata`` of zero on error.

Reset
-----

``rst_n`` clears the block asynchronously, and a two-flop synchronizer
retimes its release to ``clk``. ``rst_n`` must be low at one rising edge or
more. Let c be the first rising edge at which ``rst_n`` is high after an edge
at which it was low. The first cycle out of reset is T0 = c+1. When ``rst_n``
rises with the input delay of the other inputs after edge c-1, c is the next
edge. A release close to an edge can be taken by the synchronizer at either
edge, so T0 is then c+1 or c+2.

The outputs take their reset values as soon as ``rst_n`` falls, without
waiting for an edge. While any partner that drives an input or samples an
output keeps running (the parser, the verdict sink, the buffer manager or the
APB requester), ``rst_n`` must therefore fall synchronously to ``clk``, with
the input delay of the other inputs (Bracciano-AFD implementation, section
Constraints). If it falls in cycle t, every output has its reset value in
cycle t, and a partner sees the reset values at edge t+1. At any other time
``rst_n`` may fall only while every partner is itself in reset or stopped,
because an output that changes just before an edge can break the setup time
of the partner that samples it.

While the block is in reset:

* ``desc_ready``, ``vrd_valid``, ``apb_pready`` and ``apb_pslverr`` are low,
  and the verdict fields and ``apb_prdata`` are zero;
* every descriptor and verdict in flight is discarded;
* every register returns to its reset value, the flush marks, window counter,
  epoch and generation return to zero, and the flow table is treated as
  unknown.

The init sweep starts in T0 (see `Init sweep`_). APB accesses are served from
T0 on, including during the sweep.

Flow identification
-------------------

The key of a flow is its signature and its class. The signature is mixed with
the 64-bit hash key K into a 12-bit set index and a 52-bit tag by a two-round
Feistel network, so that the set and the tag together identify the signature
exactly. Additions are modulo 2^32, ``rotl(x, n)`` rotates a 32-bit word left
by n, and ``&`` is a bitwise AND::

    F(x)  = x ^ rotl(x, 7) ^ rotl(x, 19) ^ (rotl(x, 3) & rotl(x, 13))
    L     = sig[63:32]          R  = sig[31:0]
    K0    = K[31:0]             K1 = K[63:32]
    R1    = L ^ F(R + K0)
    R2    = R ^ F(R1 + K1)
    set   = R2[11:0] ^ R2[23:12] ^ R1[31:20]
    tag   = {R1, R2[31:12]}

The set folds in bits of the tag so that signatures which differ only in a
few bits of one half still spread over the sets. R2[11:0] is recovered from
the set and the tag, so the mapping stays invertible.

K is the working hash key, loaded from the ``HASH_KEY_LO`` and
``HASH_KEY_HI`` registers when an init sweep starts. The working key and the
working age limit change only while no descriptor or command is in the
pipeline, so no operation is stamped with them.

The table has 4,096 sets of four ways. The flow index of way w of set s is
``{w[1:0], s[11:0]}``.

Flow table
----------

Each way holds the following entry. Stored fields that are not listed for an
operation are left unchanged by it.

========= ======= ============================================================
Field     Width   Meaning
========= ======= ============================================================
valid     1       Entry in use
pinned    1       Entry never ages and is never replaced
mark      1       Flush mark of the entry's class when it was written
class     3       Class of the flow
profile   4       Weight profile
tag       52      Tag of the flow
epoch     EPOCH_W Window epoch of the last update
ct        28      Bytes in window ``epoch``
cprev     28      Bytes in the window before ``epoch``
========= ======= ============================================================

Each class also has a shared entry holding only epoch, ct and cprev.

Entry state
~~~~~~~~~~~

An operation is stamped in S0 (see `Operations`_) with an epoch E, the eight
flush marks M[0..7] and the other fields listed there. All rules below use the
stamped values. With AGE the working age limit and ``age(e) = (E - e) mod
2^EPOCH_W``:

* an entry is stale when it is not pinned and ``age(epoch) >= AGE``;
* an entry is flushed when it is not pinned and ``mark != M[class]``;
* an entry is live when it is valid, not stale and not flushed;
* an entry hits a key when it is live and its tag and class equal the key's;
* a way is free when its entry is not live.

A stale or flushed entry behaves exactly like an invalid one. At most one way
of a set can hit a key. If more than one did, the lowest-numbered would be
used.

Rollover
~~~~~~~~

The rollover of a rate record (epoch, ct, cprev) to epoch E with a length n
is::

    d = (E - epoch) mod 2^EPOCH_W
    d == 0 :  ct = min(ct + n, 2^28 - 1)
    d == 1 :  cprev = ct ; ct = n
    d >= 2 :  cprev = 0  ; ct = n
    epoch = E

A rollover with n = 0 is a zero-length rollover. It leaves every later
rollover with the same result as it would have had without it, so that no
sweep changes a verdict. ct saturates at 2^28 - 1. This is the one exception
to the rule that ct equals the sum of the lengths of the flow's descriptors
since the start of window ``epoch``. With T_w = 2^14 no flow can saturate.

Operations
----------

Every read or write of the flow table is an operation. At most one operation
is started in each cycle, in stage S0, and operations pass a fixed pipeline
without stalls, so they take effect on the table in the order they are
started.

=============== ======================================================================
Kind            Started by
=============== ======================================================================
descriptor      an accepted descriptor
table command   a write to ``CMD_CTRL`` (install, unpin, set profile, delete, look up,
                read)
flush marker    a write to ``FLUSH``
init visit      the init sweep, one per set and one per shared entry
flush visit     the flush sweep, one per set
scrub visit     the scrub sweep, one per set and one per shared entry
=============== ======================================================================

Stamping
~~~~~~~~

An operation started in cycle t carries the following values of cycle t:

* the window epoch E, the shift of the current window kc and of the previous
  window kp (see `Rate metering`_);
* the active configuration bank and the generation;
* the fair share AR of its class (see `Fair share`_);
* the eight flush marks, after the flip made by a flush marker started in the
  same cycle;
* the default profile and the shared profile of its class from the active
  bank;
* for a descriptor, the LFSR sample u (see `LFSR`_).

Slots
~~~~~

In every cycle in which a descriptor is accepted, that descriptor is the
operation of the cycle. In every other cycle the operation is the first of
the following that is waiting:

1. the flush marker;
2. the table command;
3. a visit of the init sweep;
4. a visit of the flush sweep;
5. a visit of the scrub sweep.

In a cycle forced by a late scrub pass (see `Scrub sweep`_) the scrub visit
goes ahead of the flush visit, and the order is otherwise the same.

A table command or flush marker written by an access that completes in cycle w
waits from cycle w on, and is started in the first cycle from w on in which no
descriptor is accepted and no flush marker ahead of it waits. During an init
sweep, and between the write that requests an init sweep and its start,
commands and markers written after that request wait until the sweep has
finished, which after a restart is the end of the new sweep. The commands and
markers that wait when an init sweep finishes are started in the cycles
straight after its last visit, ahead of any descriptor, with ``desc_ready``
low.

These rules fix the order of every command and marker against the
descriptors from port activity alone: a command is ordered after every
descriptor accepted before the cycle it is started in and before every
descriptor accepted later.

A sweep takes slots only while it runs, as given in its own section (see
`Sweeps`_). A slot falls to a sweep when no descriptor is accepted, no flush
marker or table command is started and no sweep ahead of it in that cycle
runs. A running sweep makes one visit in every slot that falls to it.

Forced slots lower ``desc_ready`` so that maintenance makes progress under
saturating traffic. ``desc_ready`` is low in cycle f, and the slot of cycle f
goes by the priorities above, when one of the following holds:

* a flush marker written in cycle w has not been started before f, and
  f >= w+32;
* a table command written in cycle w has not been started before f, and
  f >= w+32, or f >= w+31 while a flush marker written before f has not been
  started before f either;
* a command or marker written in a cycle in which ``STATUS.INIT_BUSY`` was
  high has not been started before f, and ``INIT_BUSY`` is low in f;
* the flush sweep runs in f, and f - p + n >= 32, where p is the last cycle
  before f in which the flush marker or a flush visit was started, and n is
  1 when a table command written before f has not been started before f,
  0 otherwise;
* a late scrub pass forces f (see `Scrub sweep`_).

A forced marker or command is therefore started in the forced cycle unless a
request ahead of it takes the slot. A command with a marker ahead of it is
started by cycle w+33. The flush rule lets a waiting command go first and
still makes the next flush visit by cycle p+32. Two things can delay the
visit by one cycle each: a waiting command that takes the forced slot, and a
cycle forced by a late scrub pass, which goes to the scrub visit. A ``CMD_CTRL`` write is refused while a command is busy, so
commands start at least ten cycles apart and the next flush visit is made by
cycle p+34.

Descriptor
~~~~~~~~~~

A descriptor with key (tag, c) and length n in set s is handled in this order:

1. If way h hits, the way's rate record is rolled over to E with n. The
   verdict has flow index ``{h, s}`` and uses the way's profile.
2. Otherwise, if a way is free, the lowest-numbered free way f receives
   valid = 1, pinned = 0, mark = M[c], class = c, profile = the stamped
   default profile, the tag, epoch = E, ct = n and cprev = 0. The verdict has
   flow index ``{f, s}`` and uses the default profile.
3. Otherwise the shared entry of class c is rolled over to E with n. The
   verdict has ``vrd_shared`` = 1, flow index c, and uses the stamped shared
   profile.

No live entry is replaced by a descriptor. The values of ct and cprev after the
update are the flow's counts C and R used by the drop decision.

Table commands
~~~~~~~~~~~~~~

A command uses the signature in ``CMD_SIG_LO`` and ``CMD_SIG_HI`` and the
fields of ``CMD_ARG`` as they were when ``CMD_CTRL`` was written. h is the way
that hits the key, if any.

=========== ===================================================================
Command     Effect
=========== ===================================================================
install     With a hit, sets the profile, and with pin = 1 also sets pinned = 1
            and mark = M[c]. Without a hit, writes the entry into the lowest
            free way, or if none is free into the lowest-numbered unpinned way,
            with valid = 1, pinned = pin, mark = M[c], class c, the profile,
            the tag, epoch = E, ct = 0 and cprev = 0. Fails when all four ways
            are live and pinned (a deleted pinned way is free). Replacing a
            live unpinned flow this way is an eviction.
unpin       With a hit on a pinned entry, rolls its rate record over to E with
            zero length, then sets pinned = 0 and mark = M[c], so that aging
            starts at the unpin. A hit on an unpinned entry changes nothing.
            Fails without a hit.
set profile With a hit, sets the profile. Fails without a hit.
delete      With a hit, sets valid = 0. Fails without a hit.
look up     Changes nothing. Fails without a hit.
read        Reads way ``index[13:12]`` of set ``index[11:0]``. Changes nothing
            and never fails.
=========== ===================================================================

The result is written to ``CMD_STATUS`` and the ``CMD_RES_*`` registers. The
flow index is that of the way hit, written or read, and is zero when the
command fails. The hit bit tells whether the key hit before the command for
install, unpin, set profile, delete and look up (an install that replaces
another flow reports no hit), and is the live state of the way for read. The
reported entry is the way's entry after the command. After a failed command
the ``CMD_RES_*`` registers are not defined. After a delete the entry reports
valid = 0 with its other stored fields. For a live
entry its epoch, ct and cprev are reported as a zero-length rollover to E
would leave them, although the stored record is not changed. For an entry that
is not live the raw stored fields are reported, as the operations before the
command left them. The sweeps are operations too, and `Sweeps`_ fixes the
cycle of each visit, so every reported field is predictable.

Flush
~~~~~

A write of class c to ``FLUSH`` requests a flush marker. When the marker is
started, mark M[c] flips in that cycle, so the marker and every later
operation carry the new mark and every earlier one the old mark. All unpinned
entries of class c become flushed at once. The marker restarts the shared
entry of class c with epoch = E, ct = 0 and cprev = 0. A flush sweep of class
c then follows (see `Flush sweep`_).

``STATUS.FLUSH_BUSY`` is high from the completion cycle of the ``FLUSH`` write
to the cycle in which the sweep makes its last visit or is ended by an init
sweep, both included. A ``FLUSH`` write carried out in a cycle in which
``FLUSH_BUSY`` is high completes with ``apb_pslverr`` and changes nothing. For
a sweep whose last visit is made in cycle x, a ``FLUSH`` write that completes
in cycle x+1 or earlier is refused and one that completes in x+2 or later is
accepted.

A ``FLUSH`` write during an init sweep, or between the write that requests an
init sweep and its start, is accepted when ``FLUSH_BUSY`` is low. Its marker
waits for the init sweep by the rules of `Slots`_, and its flush sweep
follows the marker as usual.

Sweeps
------

Sweep visits change no verdict and no command result for a live entry. They
take slots, and they change the stored fields of entries that are not live,
which the read command reports.

Init sweep
~~~~~~~~~~

An init sweep starts in T0 after reset, and in cycle w+16 after a write to
``HASH_KEY_LO``, ``HASH_KEY_HI`` or ``AGE_LIMIT`` that completes in cycle w.
The working hash key and working age limit are loaded at the start of the
sweep. A sweep that starts in cycle s makes 4,104 visits in the consecutive
cycles s to s+4103, and runs in exactly these cycles: sets 0 to 4,095, each
visit writing every field of all four ways to zero, then the shared entries of
classes 0 to 7, each restarted with epoch = E, ct = 0 and cprev = 0.

A further such write that completes in cycle w', in or before the cycle of
the last visit, restarts the sweep by the same rule. A sweep that has started
makes its last visit in cycle w', and the new sweep starts in w'+16. No init
visit is made in the cycles w+1 to w+15 after a request, so their slots fall
to the flush and scrub sweeps when no request is started in them.

``STATUS.INIT_BUSY`` is high from T0 after reset, and from cycle w+1 after a
request, to the cycle of the last visit of the sweep, both included.
``desc_ready`` is low while ``INIT_BUSY`` is high. Descriptors accepted before
cycle w+1 are handled with the old key and table.

Flush sweep
~~~~~~~~~~~

The flush sweep of a marker of class c started in cycle m runs from cycle m+1
to the cycle x of its last visit, both included. It visits sets 0 to 4,095
in order, one visit in each slot that falls to it, so its first visit is made
in the first such slot from m+1 on. The forced slots of `Slots`_ bound the
time between visits. In each way with valid = 1 and class c, a pinned entry
takes mark = M[c] and an unpinned entry with mark != M[c] takes valid = 0.

An init sweep that starts in cycle s while a flush sweep runs ends the flush
sweep in that cycle, because it clears the table. The flush sweep makes no
visit from s on, and ``FLUSH_BUSY`` is low from s+1. Up to s, including the
cycles between the init request and s, the flush sweep takes the slots that
fall to it as usual.

As an example, let ``desc_valid`` and ``vrd_ready`` be high in every cycle,
with no init sweep, no late scrub pass and no other request, and let a
``FLUSH`` write complete in cycle w. A descriptor is accepted in every cycle
from w to w+31. ``desc_ready`` is low in w+32, where the marker is started.
Visit k of the sweep is forced in cycle w+32+32k, and the last visit is made
in x = w+131,104. ``FLUSH_BUSY`` is high from w to x, so a ``FLUSH`` write
completing in w+131,105 is refused and one completing in w+131,106 is
accepted.

Scrub sweep
~~~~~~~~~~~

Each scrub pass has a shift P, and passes start 2^P windows apart. A pass
starts in a boundary cycle b when the epoch E_s of the window that starts in
b+1 is a multiple of 2^q, and q becomes the shift of the new pass. While a
pass runs in b, q is the shift of that pass. Otherwise q is the value of
``SCRUB_CFG`` in b. A write to ``SCRUB_CFG`` therefore takes effect at the
first boundary at which no pass runs, and a running pass keeps its shift to
the end, as does a pass that replaces it.

The pass runs from cycle b+1 to the cycle of its last visit, both included,
and ``STATUS.SCRUB_ACTIVE`` is high in exactly the cycles in which a pass
runs. A pass makes 4,104 visits, one in each slot that falls to it: sets 0 to
4,095 and then the shared entries of classes 0 to 7. In a set, every valid,
unpinned, stale entry takes valid = 0, and every valid, pinned entry is
rolled over to E with zero length. A shared entry is rolled over to E with
zero length.

A pass that still runs in a boundary cycle at which a new pass starts is
replaced by the new pass, which starts again at set 0 in the next cycle, so
``SCRUB_ACTIVE`` stays high. A pass makes no visit in the cycles of init
visits, and while a flush sweep runs it advances only in the cycles that it
forces as a late pass. Init and flush sweeps neither start nor end a pass.

Let t0 be the first cycle in which a pass runs and (E - E_s) mod 2^EPOCH_W
>= 2^(P-2), with E the epoch of cycle t0. This is the first cycle of the
window with epoch E_s + 2^(P-2). The pass is late from t0+1. ``desc_ready``
is then low in the cycles t0+4, t0+8, t0+12 and so on, for as long as that
pass runs. A pass that replaces another does not take over its lateness and
is late from its own t0+1.

A cycle forced by a late pass goes to a waiting marker, command or init visit
first and otherwise to the scrub visit, never to a flush visit. A marker
starts a flush sweep of 4,096 visits during which ``FLUSH`` is refused, and
commands start at least ten cycles apart (see `Slots`_). Of any three
consecutive cycles that the pass forces and in which ``STATUS.INIT_BUSY`` is
low, at least one therefore makes a scrub visit. A late pass makes its next
visit within 12 cycles of the latest of t0, its previous visit and the last
cycle in which ``INIT_BUSY`` was high. A late pass during which ``INIT_BUSY``
stays low makes its last visit by cycle t0 + 49,248 (12 x 4,104), for any
traffic, commands and flushes. At T_w = 2^14 that cycle lies in the window
with epoch E_s + 2^(P-2) + 3 or earlier, well before the next start at
E_s + 2^P.

While ``INIT_BUSY`` stays low, every pass therefore ends before the next one
starts, and the next start comes at most 2^SCRUB_MAX windows after the start
of a pass, for any sequence of ``SCRUB_CFG`` writes, because every epoch
that is a multiple of 2^SCRUB_MAX is a multiple of 2^q for every legal q. Two consecutive visits
of one set are then at most 2^SCRUB_MAX + 2^(SCRUB_MAX-2) + 3 epochs apart.
A visit keeps an unpinned entry only when it is younger than the age limit,
and the age limit is at most AGE_MAX, so a valid entry is at most
AGE_MAX - 1 + 2^SCRUB_MAX + 2^(SCRUB_MAX-2) + 3 windows old when the next
visit reaches it: 57 at EPOCH_W = 6 and 2,817 at EPOCH_W = 12. That is below
2^EPOCH_W for every EPOCH_W. From the end of each init sweep, which clears
every set and restarts every shared entry, and while ``INIT_BUSY`` stays low,
the scrub therefore keeps every stored epoch of a valid entry and every
shared entry within 2^EPOCH_W - 1 windows of the current one, and no age is
taken modulo 2^EPOCH_W from an older epoch. The bound also holds for the
operations started in the cycles between an init request and the start of
its sweep, which see the table as it was before the request. Once a sweep
has started, no descriptor is accepted and no command is started until it
ends, and the visits in the cycles before a restarted sweep only write sets
that the new sweep clears before any descriptor or command reads them. This
is why the ranges of ``AGE_LIMIT`` and ``SCRUB_CFG`` depend on EPOCH_W.

With the reset value of ``SCRUB_CFG`` (SCRUB_MAX, 11 at EPOCH_W = 12) and
T_w = 2^14, the first pass runs from window 2,048 and the first slot is
forced in window 2,560, about 0.11 s after reset, under continuous traffic.

Rate metering
-------------

The window length is T_w = 2^k cycles, with k from 14 to 20 taken from the
active bank. The window counter is zero in T0 and counts cycles. The last
cycle of a window, in which the counter equals 2^k - 1, is a boundary cycle.
After a boundary cycle the counter restarts at zero and the epoch steps by one
modulo 2^EPOCH_W, so a window always has the length that was active when it
started. The epoch is zero in T0.

An operation is stamped with ``kc = k - 14`` of its window and
``kp = k' - 14`` of the window before it. In the first window after reset
``kp = kc``.

R = cprev is the count of the previous window and C = ct the count of the
current window, both after the update of the descriptor.

Fair share
----------

For each class c the block keeps an average queue depth ``avg`` (40 bits,
unsigned, 16 fraction bits) and a fair share ``AR`` (24 bits, unsigned, 3
fraction bits, in bytes per 2^14 cycles, so that its meaning does not depend
on T_w). One datapath serves the eight classes in turn. The class visited in
cycle t is v(t) = (t - T0) mod 8, so class 0 is visited in T0, T0+8 and so
on. A register q holds, in cycle t, the depth of the class visited in t as
it was in the cycle before::

    q(t)       = q_depth_v(t)(t - 1)
    avg_v(t+1) = avg_v(t) + ((q(t) * 2^16 - avg_v(t)) >>> s)   with v = v(t)

where ``>>>`` is an arithmetic shift of the signed difference (rounding
towards minus infinity) and s is the average shift of class v in the bank
active in cycle t. The averages of the other seven classes do not change in
cycle t. Each class is therefore sampled once every eight cycles, and the
average follows a step of the depth with a time constant of 8 x 2^s cycles.
avg, q and the update counter are zero in T0, and AR is the reset value of
``ARMAX``.

The update counter m counts cycles. With N the active ``TUPD_CFG`` (at
least 8), a cycle in which m = N - 1 is an update cycle. After an update
cycle, and after a commit cycle, m restarts at zero. Each class has a step
flag, which is clear in T0 and is set at the end of every update cycle. A
class steps in the cycle in which it is visited with its flag set, and its
flag is then cleared at the end of that cycle unless that cycle is itself an
update cycle. Every class therefore steps once within the eight cycles that
follow an update cycle, at its first visit after it. When class c steps in
cycle t, with ``a = avg_c(t) >> 16``::

    a >= QMAX                       :  AR' = AR - (AR >> dec_shift)
    a <  QMIN and (H_c or not S_c)  :  AR' = AR + max(AR >> inc_shift, 1)
    otherwise                       :  AR' = AR

AR' is computed without overflow, on 25 bits, and the clamp below brings it
back to 24 bits. QMIN, QMAX and the shifts are those of class c in the bank active in cycle
t. H_c and S_c are the held and seen flags of class c in cycle t.

H_c and S_c let AR rise below QMIN only while a flow of the class is held
back by its allotment, or while the class has had no traffic for a whole
window. Responsive sources that have just halved their rates let the
averaged depth fall below QMIN while no flow is limited, and AR would
otherwise climb until no allotment binds.

A descriptor accepted in cycle t whose hold bit (see `Drop decision`_) is 1
sets H_c of its class at the end of cycle t+12. H_c is cleared at the end of
every cycle in which class c steps, unless a descriptor sets it at the end of
that same cycle, so a flag set in a step cycle is first seen at the next
step. Descriptors accepted up to 20 cycles before a step can therefore
count for it, and an AR that has just stopped binding can still rise by up
to two more increments with ``TUPD_CFG`` below 13, and by one otherwise.

S_c records traffic over whole windows. Each class has two bits, cur_c and
prev_c, and S_c = cur_c or prev_c. Every descriptor accepted in cycle t sets
cur_c of its class at the end of cycle t+12. At the end of a boundary cycle,
prev_c takes cur_c, including a set in that cycle, and cur_c is cleared. S_c
is therefore clear only after a whole window without a descriptor of the
class, counted 12 cycles late, or before the first descriptor after reset.

H_c, cur_c and prev_c are clear in T0, and a commit does not change them.

A class that does not step in cycle t has AR' = AR. In every cycle, for
every class::

    AR(t+1) = min(max(AR', ARMIN), ARMAX)

with the limits of the class in the bank that is active in cycle t+1. In a
commit cycle every AR is therefore clamped to the new bank's limits, and the
operations stamped from the next cycle on carry the clamped values. A commit
does not change the step flags: the classes that have not stepped since the
last update cycle step at their next visits with the settings of the new
bank. Outside commit cycles the clamp changes only the class that steps.

Drop decision
-------------

The profile of the verdict (see `Descriptor`_) selects a weight W (16 bits,
unsigned, 8 fraction bits) and a floor F (21 bits, bytes per 2^14 cycles)
from the operation's stamped bank. With the stamped AR, kc, kp and u::

    A14    = max((W * AR) >> 11, F)
    Aprev  = min(A14 << kp, 2^28 - 1)
    Acur   = min(A14 << kc, 2^28 - 1)
    drop_r = Aprev * 2^16 < R * (2^16 - u)
    drop_c = Acur * 2^16 < C * (2^16 - u)
    admit  = not (drop_r or drop_c)
    hold   = C > Acur  and  W != 0

All arithmetic is on unsigned integers without overflow, and 2^16 - u is a
17-bit factor, because u can be zero.

drop_r is the V-WFQ rule with R_i = R against the allotment Aprev, scaled to
the length of the previous window: the packet is dropped with probability
(R - Aprev) / R, and never when R is within Aprev. drop_c applies the same
rule, with the same sample, to the bytes C seen so far in the current window
against the allotment Acur of the whole current window, so that a flow that
is silent in alternate windows, with R of zero, is still dropped with
probability (C - Acur) / C once its count passes Acur. A flow whose R is
within Aprev and whose C is within Acur is never dropped. Both are counts of
whole packets, so a flow whose rate is just below its allotment can still
be dropped in a window that packet boundaries put one packet above it.

The hold bit of a descriptor sets the held flag of its class (see `Fair
share`_). It is 1 when the count of the current window alone already shows
the flow above its allotment, not the count of the previous window, which
stays high for a whole window after a responsive source has cut its rate. A
flow that drop_r still drops on that R while its count stays within Acur
therefore does not hold AR, and AR stays where it is for up to that window
with the queue below QMIN. A flow with a weight of zero is left out, because
raising AR frees nothing for it. A flow held only by its floor is not left
out, so it keeps AR rising below QMIN like any held flow.

LFSR
~~~~

The LFSR state s is 31 bits and is never zero. One step is::

    s' = {s[29:0], s[30] ^ s[27] ^ s[25] ^ s[23] ^ s[15] ^ s[9] ^ s[8] ^ s[4]}

The characteristic polynomial x^31 + x^26 + x^22 + x^21 + x^15 + x^7 + x^5 +
x^3 + 1 is irreducible, and 2^31 - 1 is prime, so every nonzero
state lies on one cycle of period 2^31 - 1. A flow that arrives in any fixed
rotation of descriptors therefore samples every state in turn.

The sample u of a descriptor is s[15:0] in the cycle it is accepted. At the
end of every cycle in which a descriptor is accepted, the LFSR advances 16
steps, so u is the 16 bits that the previous leap produced, or the low 16
bits of the seed for the first descriptor after T0 or after a seed load, and
consecutive samples are disjoint stretches of the sequence. For every j from 1 to 4, the
bits u[15:8] of one sample and of the j-th sample after it are sixteen
linearly independent functions of the state. The LFSR check script of the
test suite checks the period and this property.

The LFSR holds ``LFSR_SEED`` in T0, and a write to ``LFSR_SEED`` completing
in cycle w loads the seed so that the LFSR holds it in cycle w, replacing any
advance at the end of cycle w-1.

Configuration and generations
-----------------------------

The generational configuration is held in two banks. Software writes the
shadow bank. The active bank is used by the block. A write of 1 to
``COMMIT`` completing in cycle w makes a commit pending from cycle w. The
commit is carried out in the first boundary cycle b >= w: at the end of b
the banks swap and the generation steps by one modulo 256, so every
operation started from b+1 carries the new bank and generation and every
operation started up to b the old ones. The window that starts in b+1 has
the new T_w, the update counter restarts, and every AR is clamped to the new
limits (see `Fair share`_).

The bank that became the shadow is kept unchanged until every operation
stamped with it has left the pipeline. It is then refilled from the new
active bank at the end of cycle b+13, so that software edits the new shadow
incrementally. ``STATUS.COMMIT_PENDING`` is high from cycle w to cycle b+13.
While it is high, writes to the shadow bank and to ``COMMIT`` complete with
``apb_pslverr`` and change nothing. An access whose operation is carried out
in cycle b+14 or later (completing in b+15 or later) is served normally.

Every verdict uses exactly one generation: all of its bank fields come from
the bank it was stamped with, and ``vrd_gen`` is that bank's generation.

The hash key, the age limit, the LFSR seed and the scrub setting are static
registers outside the generations.

Statistics
----------

For each class the block counts admitted packets, admitted bytes, dropped
packets and dropped bytes. Packet counters are 40 bits and byte counters 48
bits, so neither wraps within an hour at 200 Gb/s. A descriptor accepted in
cycle t is counted at the end of cycle t+12. A write of class c to
``SNAP_CTRL`` completing in cycle w copies the four counters of class c, as
they are in cycle w, into the ``SNAP_*`` registers at the end of cycle w. The
snapshot therefore includes exactly the descriptors accepted in cycle w-13 or
earlier, whose verdicts are offered from cycle w on. Counters are never
cleared except by reset.

Errors
------

The following complete with ``apb_pslverr`` high and change nothing:

* an access to an address that is not in the register map, including
  reserved words inside a register group;
* a write to a read-only register;
* a write with ``apb_pstrb`` other than 4'b1111;
* a write of an out-of-range value: ``WIN_CFG.K`` outside 14 to 20,
  ``TUPD_CFG.N`` below 8, ``LFSR_SEED[30:0]`` of zero, ``AGE_LIMIT[7:0]``
  outside 2 to AGE_MAX, ``SCRUB_CFG.P`` outside 4 to SCRUB_MAX, or
  ``CMD_CTRL.OP`` of 0 or 7;
* a write to the shadow bank or to ``COMMIT`` while a commit is pending;
* a write to ``CMD_CTRL`` while a command is busy;
* a write to ``FLUSH`` while ``STATUS.FLUSH_BUSY`` is high.

AGE_MAX is 255 for EPOCH_W of 10 or more and 2^(EPOCH_W-2) - 1 otherwise.
SCRUB_MAX is EPOCH_W - 1, at most 11. A read of a write-only register returns
zero without error. Reserved bits read as zero and ignore writes. A range
check looks at the field alone, so reserved bits never cause an error.

A table command that cannot complete sets ``CMD_STATUS.FAIL``: an install
into a set whose four ways are pinned, and an unpin, set profile, delete or
look up without a hit.

Where requests meet
-------------------

=============================================== ===============================
Case                                            Outcome
=============================================== ===============================
Two operations on one set in consecutive cycles The second sees the table as
                                                left by the first, for any
                                                kinds, including the same
                                                flow in every cycle
Descriptor and table command on one flow        Ordered by the slot rules
Descriptor in the cycle after a flush marker    Sees the new mark
Commit request in a boundary cycle              Carried out in that cycle
Commit request one cycle after a boundary       Waits for the next boundary
Commit in a cycle in which a class steps        Step with the old bank,
                                                clamp to the new limits
Commit with classes still to step               They step at their visits
                                                with the new bank's settings
Shadow write from commit request to b+13        Refused with ``apb_pslverr``
Flush marker and table command waiting          Flush marker first
Command written during an init sweep            Started after the sweep, before
                                                any descriptor
Hash key write under traffic                    Earlier descriptors use the old
                                                key, later ones the new key
                                                and an empty table
LFSR seed write while descriptors flow          Descriptor accepted in the
                                                completion cycle gets the seed
Snapshot while counters update                  Exactly the descriptors
                                                accepted by cycle w-13
Two flushes                                     The second is refused up to
                                                the cycle after the last
                                                visit of the first sweep
Flush written during an init sweep              Marker started after the init
                                                sweep, before any descriptor
Init sweep starting during a flush sweep        Flush sweep ends, no further
                                                flush visit
Scrub boundary during a running scrub pass      Pass restarted at set 0
``SCRUB_CFG`` write while a scrub pass runs     The pass keeps its shift,
                                                and the new value applies from
                                                the first boundary at which no
                                                pass runs
Late scrub pass and flush sweep                 A cycle forced by the pass
                                                goes to the scrub visit, any
                                                other slot to the flush visit
=============================================== ===============================

Register map
------------

All registers are 32 bits wide. "RW" registers read back what was written,
"RO" registers refuse writes, "WO" registers read as zero.

======= ==================== ==== ============ ================================
Offset  Name                 Type Reset        Fields
======= ==================== ==== ============ ================================
0x000   ID                   RO   0xAFD00100   Block identifier
0x004   STATUS               RO   0x00000001   [0] INIT_BUSY, [1]
                                               COMMIT_PENDING, [2] CMD_BUSY,
                                               [3] FLUSH_BUSY, [4]
                                               SCRUB_ACTIVE, [15:8] GEN,
                                               [16+EPOCH_W-1:16] EPOCH
0x008   COMMIT               WO   \-           [0] write 1 to request a commit;
                                               a write of 0 does nothing
0x00C   FLUSH                WO   \-           [2:0] class to flush
0x010   LFSR_SEED            RW   0x0000ACE1   [30:0] seed, nonzero
0x014   AGE_LIMIT            RW   16 [#]_      [7:0] age limit in windows
0x018   SCRUB_CFG            RW   SCRUB_MAX    [3:0] P, a pass every 2^P
                                               windows
0x020   HASH_KEY_LO          RW   0x9E3779B9   K[31:0]
0x024   HASH_KEY_HI          RW   0x7F4A7C15   K[63:32]
0x040   SNAP_CTRL            WO   \-           [2:0] class to snapshot
0x044   SNAP_ADM_PKT_LO      RO   0            admitted packets [31:0]
0x048   SNAP_ADM_PKT_HI      RO   0            [7:0] admitted packets [39:32]
0x04C   SNAP_ADM_BYTE_LO     RO   0            admitted bytes [31:0]
0x050   SNAP_ADM_BYTE_HI     RO   0            [15:0] admitted bytes [47:32]
0x054   SNAP_DRP_PKT_LO      RO   0            dropped packets [31:0]
0x058   SNAP_DRP_PKT_HI      RO   0            [7:0] dropped packets [39:32]
0x05C   SNAP_DRP_BYTE_LO     RO   0            dropped bytes [31:0]
0x060   SNAP_DRP_BYTE_HI     RO   0            [15:0] dropped bytes [47:32]
0x080   CMD_SIG_LO           RW   0            signature [31:0]
0x084   CMD_SIG_HI           RW   0            signature [63:32]
0x088   CMD_ARG              RW   0            [2:0] CLASS, [7:4] PROFILE, [8]
                                               PIN, [29:16] INDEX
0x08C   CMD_CTRL             WO   \-           [2:0] OP: 1 install, 2 unpin,
                                               3 set profile, 4 delete, 5 look
                                               up, 6 read
0x090   CMD_STATUS           RO   0            [0] BUSY, [1] DONE, [2] FAIL,
                                               [3] HIT, [29:16] FLOW
0x094   CMD_RES_TAG_LO       RO   0            tag [31:0]
0x098   CMD_RES_TAG_HI       RO   0            [19:0] tag [51:32]
0x09C   CMD_RES_FLAGS        RO   0            [0] VALID, [1] PINNED, [2] MARK,
                                               [3] LIVE, [6:4] CLASS, [11:8]
                                               PROFILE, [16+EPOCH_W-1:16]
                                               EPOCH
0x0A0   CMD_RES_CT           RO   0            [27:0] ct
0x0A4   CMD_RES_CPREV        RO   0            [27:0] cprev
0x0C0   AR_STATUS[c]         RO   0x823555     [23:0] AR of class c, at
                                               0x0C0 + 4c
0x100   WIN_CFG              RW   16           [4:0] K, shadow bank
0x104   TUPD_CFG             RW   1024         [23:0] N, shadow bank
0x200   CLS_QMIN[c]          RW   0x004000     [23:0] bytes, shadow bank
0x204   CLS_QMAX[c]          RW   0x010000     [23:0] bytes, shadow bank
0x208   CLS_ARMIN[c]         RW   0x000040     [23:0] AR format, shadow bank
0x20C   CLS_ARMAX[c]         RW   0x823555     [23:0] AR format, shadow bank
0x210   CLS_CTRL[c]          RW   0x00000644   [3:0] INC_SH, [7:4] DEC_SH,
                                               [11:8] AVG_SH, [19:16] DPROF,
                                               [23:20] SPROF, shadow bank
0x300   PROF_WEIGHT[p]       RW   0x0100       [15:0] weight, shadow bank
0x304   PROF_FLOOR[p]        RW   0            [20:0] floor, shadow bank
======= ==================== ==== ============ ================================

.. [#] AGE_MAX when that is below 16.

The class registers of class c are at 0x200 + 0x20 * c, and offsets 0x14 to
0x1C of each class group are reserved. The profile registers of profile p are at
0x300 + 8p. Reads of the shadow bank return the shadow bank. Both banks hold
the reset values after reset.

While a command is busy, ``FAIL``, ``HIT`` and ``FLOW`` keep the values of
the previous command. ``CMD_STATUS.BUSY`` is set by the ``CMD_CTRL`` write, so a read carried out
in its completion cycle w or later sees it. For a command started in cycle s
the result is written at the end of cycle s+8: ``BUSY`` clears, ``DONE`` is
set, and reads carried out in cycle s+9 or later return the result. ``DONE``
is cleared by the next ``CMD_CTRL`` write. ``STATUS.CMD_BUSY`` equals
``CMD_STATUS.BUSY``. ``STATUS.INIT_BUSY`` is given in `Init sweep`_,
``STATUS.FLUSH_BUSY`` in `Flush`_ and ``STATUS.SCRUB_ACTIVE`` in
`Scrub sweep`_. The ``ARMAX`` reset value is the 200 Gb/s line rate at
384 MHz, 1,066,666.7 bytes per 2^14 cycles.

Pipeline
--------

The stages are given for reference. Only the latency and the ordering rules
above are observable.

===== ========================================================================
Stage Work
===== ========================================================================
S0    slot choice and stamping
S1    first hash round
S2    second hash round
S3    read of the set's copy-location bits
S4    read of the four way banks, each from the copy its location bit names
S5    memory outputs registered
S6    merge with in-flight updates; tags compared against the key
S7    hit, insertion or fallback; rollover; new way contents
S8    changed ways written to the other copy and location row written;
      weight and floor of the profile read from the stamped bank
S9    products
S10   products, allotments
S11   comparisons, admit or drop
S12   verdict written to the verdict FIFO and counters updated
===== ========================================================================
