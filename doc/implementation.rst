Bracciano-AFD implementation
============================

The block is built in the OpenROAD reference flow on ASAP7 at 384 MHz
(2,604 ps). The full-size design is synthesized and timed as one netlist with
``make synth``. Its logic is far above 40,000 cells, so it is laid out unit by
unit with ``make pnr``, from the same flow configuration and SDC, with the
unit selected by ``DESIGN_NAME``. The table is not reduced for layout, because
it is held in macros and a smaller table would not bring the logic under that
size.

Flow
----

Both targets call the stock flow with ``syn/config.mk`` and
``syn/constraints.sdc``. Synthesis reads every file of ``rtl/brc_afd.f`` with
the slang frontend and ``BRC_ASAP7_MACROS`` defined, so the memory wrappers
instantiate the PDK's macros:

=========================== ========= ======================================
Array                       Macros    Macro
=========================== ========= ======================================
Way banks, two copies each  64        fakeram7_2048x39 (two deep, four wide)
Location table              2         fakeregfile_128x64
=========================== ========= ======================================

The flow is run at the slow corner (WC) with the fast corner (BC) as a
second corner, both with the macro Liberty files. Hierarchy is kept in
synthesis, so the reports name the unit of every cell and path.

After the netlist is written, ``syn/synth_timing.tcl`` times it with OpenSTA
at the slow corner and writes ``synth_timing.rpt`` next to the flow's cell
report. Clocks are ideal and wires have no load at this point. Only data pins
are timed. Recovery and removal checks are switched off in this report,
because the synchronized reset is not yet buffered, and they are timed in
layout. ``scripts/synth_report.py`` reads both reports and prints the cell,
flop and macro counts, the area and the worst setup paths with their start
and end points. It fails when a report or a section of it is missing, and it
returns an error when any listed path has negative slack.

After a layout, ``syn/signoff.tcl`` writes ``signoff.rpt`` with the worst
setup and hold path of each corner on extracted wires, recovery and removal
included, the number of failing endpoints and the router's DRC count.

Commands::

    make BUILD=build synth
    make BUILD=build pnr DESIGN_NAME=brc_afd_decide
    python3 scripts/synth_report.py build/pnr --design brc_afd_decide

Constraints
-----------

One clock, ``core_clock``, is defined on ``clk`` with a period of 2,604 ps and
50 ps of uncertainty for setup and hold. Every port other than ``clk`` has a
maximum and a minimum delay, relative to the clock edge at the port of the
design that is built:

=========================== ========== ========== ========== ==========
Ports                       Input max  Input min  Output max Output min
=========================== ========== ========== ========== ==========
Block ports                 780        60         780        0
Unit ports                  1302       250        1302       -200
=========================== ========== ========== ========== ==========

Block ports are those of ``brc_afd_top``. When a unit is built alone, its
ports that are also block ports (``desc_*``, ``vrd_*``, ``q_depth``,
``apb_*``) keep the block budget.

A unit port shares the period evenly with the unit on the other side, so the
setup checks of the two units add up to the check of the path between them.
For hold, a unit output must not change before 200 ps after the clock edge at
its port, and its own check adds the clock uncertainty on top. The receiving
unit can therefore assume 250 ps. The uncertainty is counted once across the
boundary, and each side covers its own clock tree.

Exceptions, each with its reason:

* ``rst_n`` of the block is a false path. It only reaches the two-flop
  synchronizer, which asserts reset asynchronously and retimes its release
  to ``clk``. In a unit, ``rst_n`` is the synchronizer output and is timed
  like any other input, recovery and removal included.
* In ``brc_afd_decide``, ``lk_res_s8`` arrives by 300 ps, because it comes
  straight from the lookup S8 register. The profile index and bank that it
  carries through to the configuration (``dec_prof_bank``,
  ``dec_prof_idx``) must leave by 600 ps, so the configuration has until
  mid-period for its table mux before ``cfg_prof_weight`` and
  ``cfg_prof_floor`` return in the same cycle.
* ``dec_vrd_pop`` may arrive at the scheduler by 1,804 ps. It is
  ``vrd_ready`` gated by ``vrd_valid``, and the hold padding it needs from
  the 60 ps block minimum of ``vrd_ready`` takes most of a half period at
  the slow corner. The scheduler only adds it to its credit count.

Hold is repaired before detailed routing on estimated wires, with a margin
of 30 ps (``HOLD_SLACK_MARGIN``) for the change to extracted wires.
The clock period is never changed to meet timing, and a path that fails is
fixed in the RTL.

Results
-------

Synthesis of the full-size design at the slow corner, measured with
``make BUILD=build synth``:

=============================== ==========================================
Figure                          Value
=============================== ==========================================
Cells                           102,896 (102,830 standard cells)
Flops                           13,433
Latches                         0
Macros                          64 fakeram7_2048x39, 2 fakeregfile_128x64
Area                            228,889 µm² (215,197 in macros)
Worst setup slack, data pins    +450.9 ps
=============================== ==========================================

No path has negative slack after synthesis. The 200 worst endpoints all
belong to one loop: the active-bank flop ``cfg_bank`` in the configuration
selects the averaging and step shifts of each class, which feed the shifters
and the 40-bit carry chain of the queue average and the AR step candidates
in the fair-share controller. The bank select fans out through a buffer
chain of about 400 ps before it reaches the shifters.

Layout of ``brc_afd_decide``, measured with
``make BUILD=build pnr DESIGN_NAME=brc_afd_decide``:

====================== ============== ==============
Figure                 Slow (WC)      Fast (BC)
====================== ============== ==============
Worst setup slack      +173.0 ps      +215.3 ps
Worst hold slack       +62.3 ps       -3.0 ps
====================== ============== ==============

Detailed routing completes with no DRC violation. One endpoint fails hold
at the fast corner: the unit output ``dec_cnt_admit``, by 3.0 ps against its
200 ps minimum. Hold was repaired to the 30 ps margin on global-route wires,
and the extracted clock tree reaches the output flops sooner than estimated,
which took 33 ps from this path. A margin of 60 ps stopped at the buffer
limit of the repair, because it pads every unit input as well. The drop
decision therefore does not yet meet the layout target.

Not run
-------

The following were not run:

* Layout of the whole block and of every unit other than the drop decision.
  The macros and the store, lookup and configuration units are not placed,
  so the wire delay of the paths from the location table to the way-bank
  macros is not measured.
* Timing of the block with placed wires. The post-synthesis figures use
  ideal clocks and no wire load.
* The gate-level netlist test in Icarus Verilog.
