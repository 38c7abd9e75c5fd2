====================
Hualpen-IMC Timing
====================

1 Method
========

Each unit is synthesized alone by ``make synth UNIT=<unit>``. Yosys maps the
unit to the ASAP7 RVT standard cells with ABC, and OpenSTA times the netlist
against ``syn/hic.sdc`` with the slow-corner libraries (SS, 0.63 V, 100 C).
The RAM macros are blackboxes timed from their own Liberty models. The netlist
is not placed, so the clock is ideal, wires carry no load and no net is
buffered beyond what ABC inserts. Paths from ``rst_n`` are not timed before
placement because the reset net is not buffered yet. Reports are written to
``build/synth/<unit>/``.

The following table gives the constraints. Times are in picoseconds, the unit
of the ASAP7 libraries.

====================  =========  =========
Constraint            Maximum    Minimum
====================  =========  =========
Clock period          3,000
Clock uncertainty     50
Input delay           900        50
Output delay          900        50
Input drive           BUFx2
Output load           4 fF
====================  =========  =========

2 Results
=========

The following table gives the size of each unit after mapping. Area counts the
standard cells only, because the macro models carry no area.

==============  =======  ======  ==========================================  ==========
Unit            Cells    Flops   Macros                                      Area (um2)
==============  =======  ======  ==========================================  ==========
``hic_mcache``  247,678  31,029  16 fakeram7_256x256, 12 fakeram7_128x64     32,596
``hic_port``    245,636  43,326  26 fakeregfile_32x46, 16 fakeregfile_64x64  35,197
==============  =======  ======  ==========================================  ==========

The following table gives the worst setup slack of each path group in
picoseconds. A negative slack misses the 3.0 ns clock.

==============  =======  ======  =======  ======
Unit            reg2reg  in2reg  reg2out  in2out
==============  =======  ======  =======  ======
``hic_mcache``  496      885     39       702
``hic_port``    219      122     1,518    none
==============  =======  ======  =======  ======

3 Worst paths
=============

The following table lists the worst path of each unit in each group that has
less than 600 ps of slack.

==============  ===========================  ==================================  =====  ==============================================
Unit            Start                        End                                 Slack  Logic
==============  ===========================  ==================================  =====  ==============================================
``hic_port``    ``rr_slot``                  ``u_rd1.u_order.tail_valid_reg``    122    read return slot decode into the order queue
``hic_port``    ``u_rd1.txn_error_reg[59]``  ``u_rd1.u_order.next_valid_reg``    219    pick of the next read transaction and the
                                                                                        order queue update
``hic_mcache``  ``u_park.occupied``          ``mc_idle``                         39     park list occupancy count into the idle flag
``hic_mcache``  ``u_park.occupied``          ``u_park.kind_reg``                 496    free entry search of the park list
==============  ===========================  ==================================  =====  ==============================================

4 History and open items
========================

The first synthesis of ``hic_port`` missed 3.0 ns by 238 ps. About 1.2 ns of
that path was a serial OR chain inside the round-robin pick of the next of 64
read transactions, because the arbiter isolated the lowest request with a
borrow chain. The arbiter now finds it with log-depth prefix ORs, and the
same path has 219 ps of slack.

Before placement the worst hold slack is -35 ps, on host write data that goes
straight from the input ports into the write buffer macros against the 50 ps
minimum input delay with an ideal clock. It has to be closed by the hold
repair of the layout flow, which has not been run.

The closest ``hic_mcache`` path ends at ``mc_idle``, which is timed against
the 900 ps output budget of a chip port. In the block it only feeds the
``STATUS`` register in ``hic_cfg``, so the budget is pessimistic there.
