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

Each unit was synthesized alone. A whole variant was not synthesized in this
landing, and the synthesis of ``hic_lock`` did not finish (it had 27,338 flops
and 393,077 generic cells before mapping when it was stopped). ``hic_arb`` was
not synthesized again after the migration class was added. The following
table gives the size of each unit after mapping. Area counts the standard
cells only, because the macro models carry no area. Every figure was measured
by ``make synth UNIT=<unit>`` with the unit's own file list.

===============  =======  ======  ==========================================  ==========
Unit             Cells    Flops   Macros                                      Area (um2)
===============  =======  ======  ==========================================  ==========
``hic_port``     225,839  36,928  26 fakeregfile_32x46, 16 fakeregfile_64x64  31,500
``hic_mcache``   290,885  35,389  16 fakeram7_256x256, 12 fakeram7_128x64     38,416
``hic_mig``      247,762  41,470  20 fakeregfile_32x46, 16 fakeregfile_64x64  34,425
``hic_mig_cmd``  18,634   2,937   none
``hic_cfg``      24,442   5,242   none
``hic_comp``     210,303  23,396  208 fakeregfile_128x64                      26,951
``hic_decomp``   280,960  20,667  16 fakeregfile_128x64                       31,512
``hic_alloc``    78,594   12,542  none                                        11,054
``hic_heat``     6,866    1,336   none
``hic_far``      55,975   11,376  none
===============  =======  ======  ==========================================  ==========

The following table gives the worst setup slack in picoseconds and the path
that sets it. A negative slack misses the 3.0 ns clock. Every unit meets the
clock before placement.

===============  ======  ==================================================================
Unit             Slack   Worst path
===============  ======  ==================================================================
``hic_port``     167     input into ``u_rd0.head_of_id``
``hic_mcache``   40      park list occupancy into ``mc_idle`` (timed against a chip-port
                         output budget, Section 4)
``hic_mig``      138     ``xo_job`` input to ``co_ready`` output
``hic_mig_cmd``  799     register to register
``hic_cfg``      1,019   register to register
``hic_comp``     241     history RAM, candidate compare and next-match choice back to the
                         history RAM address (the loop of design review finding DR-11)
``hic_decomp``   901     parser ``remaining_reg``
``hic_alloc``    140     register to register
``hic_heat``     746     register to register
``hic_far``      373     register to register
===============  ======  ==================================================================

3 Worst paths of the first landing
==================================

The following table lists, for the first synthesis of the first two units,
the worst path in each group that had less than 600 ps of slack.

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

The second landing re-timed ``hic_port`` after its priority encoders became
one common module on ``hic_prefix_or``. That build first missed by 51 ps on a
path through the new forwarded-line mux into the per-ID order list. Replacing
the per-ID tail table with a tail bit per entry removed the path and 6,464
flops, and the unit now meets the clock with 167 ps. The first ``hic_decomp``
build missed by 632 ps on the replication offset of short matches, which
now has a pipeline stage of its own, and the first ``hic_alloc`` build missed
by 864 ps until its geometry inputs and two internal paths were registered.
The first ``hic_mig_cmd`` build missed by 20 ps on an input-to-output path to
``wm_addr``, which is now registered.

Before placement the worst hold slack of ``hic_alloc`` is -14 ps, from the
``cfg_cbmp_base`` input into a flop, of the same kind as the ``hic_port``
case above.
