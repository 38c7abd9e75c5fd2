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
``build/synth/<unit>/``, or below ``BUILD_DIR`` when it is given.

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

2 Unit results
==============

Every unit was synthesized alone, with the file list of variant F, and no
figure below covers the wiring of ``hic_core`` or ``hic_meta_mux``. Section 3
gives the reason. ``hic_arb`` was synthesized again after the migration class
was added. The first mapping of ``hic_lock`` did not finish (Section 4). The
two submodules that held the serial counts were synthesized alone, before and
after the change of Section 5. ``hic_mcache`` was synthesized twice more at
the lowest scheduling priority on a loaded host: after its set count became a
parameter, and after the fix of its ``mc_idle`` path (Section 5). Its figures
below are from the second of these.

The following table gives the size of each unit after mapping and the make
target that measured it. Area counts the standard cells only, because the
macro models carry no area.

==================  ========================================  ========  ======  ==========================================  ==========
Unit                Make target                               Cells     Flops   Macros                                      Area (um2)
==================  ========================================  ========  ======  ==========================================  ==========
``hic_port``        ``make synth UNIT=hic_port``              225,839   36,928  26 fakeregfile_32x46, 16 fakeregfile_64x64  31,500
``hic_mcache``      ``make synth UNIT=hic_mcache``            250,870   27,329  16 fakeram7_256x256, 12 fakeram7_128x64,    32,094
                                                                                11 fakeregfile_32x46
``hic_lock``        ``make synth UNIT=hic_lock``              259,431   27,381  8 fakeregfile_128x64                        32,795
``hic_mig``         ``make synth UNIT=hic_mig``               247,762   41,470  20 fakeregfile_32x46, 16 fakeregfile_64x64  34,425
``hic_mig_cmd``     ``make synth UNIT=hic_mig_cmd``           18,634    2,937   none
``hic_cfg``         ``make synth UNIT=hic_cfg``               24,442    5,242   none
``hic_comp``        ``make synth UNIT=hic_comp``              341,393   32,704  448 fakeregfile_128x64                      42,312
``hic_decomp``      ``make synth UNIT=hic_decomp``            280,960   20,667  16 fakeregfile_128x64                       31,512
``hic_alloc``       ``make synth UNIT=hic_alloc``             78,594    12,542  none                                        11,054
``hic_heat``        ``make synth UNIT=hic_heat``              6,866     1,336   none
``hic_arb``         ``make synth UNIT=hic_arb``               106,545   20,653  none                                        15,058
``hic_far``         ``make synth UNIT=hic_far``               55,975    11,376  none
``hic_lock_grace``  ``make synth UNIT=hic_lock_grace``        3,574     408     none                                        478
``hic_lock_table``  ``make synth UNIT=hic_lock_table``        124,469   8,941   none                                        14,556
==================  ========================================  ========  ======  ==========================================  ==========

The ``hic_comp`` figures are those of the engine of the Hualpen-IMC
Microarchitecture, Section 8.2, which holds two page slots, chains two
candidates a cycle and encodes two sequences a cycle, with the parse of
Section 5. The earlier engine, which chose the matches of a page only after
its input pass, mapped to 210,303 cells, 23,396 flops and 208 macros and met
the clock with 241 ps.

``hic_mig`` contains ``hic_mig_cmd``, and ``hic_lock`` contains
``hic_lock_grace`` and ``hic_lock_table``. The flops of ``hic_lock`` are the generic flops that
Yosys kept before technology mapping. The mapped units of
variant N other than ``hic_lock`` add up to 1,563,271 cells.

The following table gives the worst setup slack of each unit, its worst hold
slack where the run recorded it, and the path that sets the setup slack. A
negative slack misses the 3.0 ns clock.

==================  =======  =====  ==================================================================
Unit                Setup    Hold   Worst setup path
==================  =======  =====  ==================================================================
``hic_port``        167      -35    input into ``u_rd0.head_of_id``
``hic_mcache``      104      -2     park list occupied bits into ``mc_idle`` (timed against a
                                    chip-port output budget, Section 6)
``hic_lock``        -103     -21    ``dp_tag`` input through the tag lookup and the line address adder
                                    into ``dq_addr`` (in2reg; reg2reg +644)
``hic_mig``         138             ``xo_job`` input to ``co_ready`` output
``hic_mig_cmd``     799             register to register
``hic_cfg``         1,019           register to register
``hic_comp``        326      21     first stage of the hash multiply into ``u_hash.mul1_low_reg``
                                    (reg2reg, 2,615 ps against 2,941 ps); the parse loop of
                                    Section 5 has 1,208 ps
``hic_decomp``      901             parser ``remaining_reg``
``hic_alloc``       140      -14    register to register
``hic_heat``        746             register to register
``hic_arb``         625      28     ``m1_rid`` input to ``rr_valid`` output
``hic_far``         373             register to register
``hic_lock_grace``  1,073    37     ``fr_index`` input into ``count_reg[1]``
``hic_lock_table``  409      12     ``view_line`` input to ``view_state`` output
==================  =======  =====  ==================================================================

The following table gives the worst path of each group for ``hic_arb``.

=========  ======  ========================================  =========================================
Group      Slack   Start                                     End
=========  ======  ========================================  =========================================
in2out     625     ``m1_rid[7]``                             ``rr_valid[0]``
reg2out    1,261   ``u_port1.g_lane[1].u_wr_queue``          ``wd_slot[8]``
                   read pointer
in2reg     1,275   ``dq_addr[40]``                           ``u_port0.u_rd_credit.outstanding_reg``
reg2reg    2,082   ``u_port0.g_lane[2].rd_count``            ``u_port0.u_rd_credit.outstanding_reg``
=========  ======  ========================================  =========================================

3 Whole variant
===============

There is no whole-variant result. ``make synth UNIT=hic_top_n`` was run once
and did not finish. After 48 minutes it was still in the generic optimization
of the flattened design (``opt -full``, before technology mapping), with 4.4
GB resident, when the host ran out of memory and the kernel stopped it. Its
mapping would also have held the logic of ``hic_lock``, whose mapping alone
had not finished at that time (Section 4), so it was not started again. Every
figure in Section 2 therefore comes from a unit synthesized alone.

A layout trial of a reduced block sets the top-level parameters of the
Interface Specification, Section 2.6, and ``make elab`` and ``make synth``
pass them on through ``ELAB_PARAMS`` and ``SYN_PARAMS``. The following table
gives the RAM macros of the units whose size they change, as counted by
Yosys after elaboration. These counts come from elaboration only, and no
reduced unit has been synthesized.

====================================  ================================  ==============================================
Unit                                  Parameters                        Macros
====================================  ================================  ==============================================
``hic_mcache``                        ``SETS=128`` (default)            16 fakeram7_256x256, 12 fakeram7_128x64,
                                                                        11 fakeregfile_32x46
``hic_mcache``                        ``SETS=32``                       4 fakeram7_256x256, 4 fakeram7_64x256,
                                                                        11 fakeregfile_32x46
``hic_mcache``                        ``MSHRS=4 WBUF=4``                16 fakeram7_256x256, 12 fakeram7_128x64
``hic_mcache``                        ``SETS=32 MSHRS=4 WBUF=4``        4 fakeram7_256x256, 4 fakeram7_64x256
``hic_port``                          ``RD_SLOTS=64 WR_SLOTS=32``       16 fakeregfile_64x64, 26 fakeregfile_32x46
                                      (default)
``hic_port``                          ``RD_SLOTS=32 WR_SLOTS=16``       50 fakeregfile_32x46
``hic_port``                          ``RD_SLOTS=16 WR_SLOTS=8``        50 fakeregfile_32x46
``hic_port``                          ``RD_SLOTS=8 WR_SLOTS=4``         none
``hic_comp``                          ``ENGINES=4`` (default)           448 fakeregfile_128x64
``hic_comp``                          ``ENGINES=2``                     224 fakeregfile_128x64
``hic_decomp``                        ``ENGINES=4`` (default)           16 fakeregfile_128x64
``hic_decomp``                        ``ENGINES=2``                     8 fakeregfile_128x64
====================================  ================================  ==============================================

The ``hic_comp`` counts follow from the mapping rule of the RAM wrapper and
were not counted by Yosys. The RAM wrapper maps a buffer of 32 entries or
fewer onto the 32-entry register files, so halving the host slots adds port
macros rather than removing them. The read and write buffers fall below the
4,096-bit macro threshold only at 8 read and 4 write slots, where they are
built from flops. The fill and write-back payload RAMs of ``hic_mcache`` fall
below it at 4 miss handlers and 4 write-back buffer entries, where its 11
register files are replaced by flops. The top-level parameters ``MC_MSHRS``,
``MC_WBUF``, ``COMP_ENGINES`` and ``DECOMP_ENGINES`` reach these unit
parameters.

4 ``hic_lock``
==============

The first synthesis of ``hic_lock`` did not finish. Before mapping it had 323,131
generic cells and 27,381 flops, and ABC receives it as 628,971 AND nodes with
1,174 logic levels. Of the 27,599 outputs of that netlist, 18 lie 575 to 602
two-input gates deep and 224 lie 125 to 150 gates deep, and every other
output lies less than 125 deep. By their number and width, the 18 are the
two 9-bit epoch counts of ``hic_lock_grace`` and the 224 are the 7-bit write
counts of the 32 entries of ``hic_lock_table``. Both counts are built as long
serial chains of conditional increments (Section 5).

The mapping ran for 39 minutes without finishing, and then the host ran out
of memory and the kernel stopped Yosys. Its ABC process ran on for 68
minutes, 37 of them on the CPU of the loaded host, and had not finished when
it was stopped. ABC's SAT sweep (``&fraig -x``), the second step of its
script, had not finished after five minutes when it was run alone on the
same input. The likely cause was the depth of the two chains.
``hic_lock_grace`` alone had 4,757 cells and missed the clock by 7,424 ps on
its chain, and the ABC mapping of ``hic_lock_table`` alone had not finished
after 22 minutes. With the counts changed (Section 5), ``hic_lock_table``
maps in about seven minutes of ABC time and meets the clock (Section 2).
The whole of ``hic_lock`` was synthesized again after both changes. Its ABC
step took 68 minutes, and the unit maps to 259,431 cells. It misses the clock
by 103 ps on one input path (Section 5), and its worst hold slack is -21 ps
on ``dq_ready`` to ``dp_ready``.

5 Failing paths and fixes
=========================

The first run of ``hic_lock_grace`` missed the clock by 7,424 ps, on its two
epoch counts, which a loop of 192 conditional increments over the finished
tags built as one serial chain. At most five tags finish in a cycle (two read
returns, two write responses and one forwarded line), so the counts are now
taken from those five events, reading ``counted_reg`` and ``epoch_of_reg``
at each event's index and counting a forwarded line that names the tag of a
read return in the same cycle once. The unit then meets the clock with
1,073 ps to spare (Section 2). The write counts of ``hic_lock_table`` had
the same form, a loop of 64 conditional increments per entry. At most two
source writes complete in a cycle, one per port, so each entry is now
decremented by the number of those two that name it. The lock unit tests
(``make test-lock``) and the table proof (``make formal-lock``) pass after
both changes.

``hic_lock`` as a whole then misses the clock by 103 ps (total -380 ps) on
paths from the ``dp_tag`` input, which select a held request by its tag and
add the line to its frame in the same cycle to form ``dq_addr``. The input
carries the 900 ps budget of a chip port, and the path has not been timed
inside the core. Registering the selected frame and line and adding them a
cycle later would cost one cycle on every demand access, and the near read
has no spare stage in its 6-cycle budget. Each lane therefore now forms both
frame addresses (entry frame and redirect destination, each plus the managed
base) in parallel with the dispatch decision, and the outcome only selects
one of the two sums, at no cycle cost. ``hic_lock`` has not been synthesized
again since this change, so Section 2 still gives the figures from before it.

The second synthesis of ``hic_mcache`` missed the clock by 97 ps on the path
from the park list to ``mc_idle``. The idle flag compared the occupancy
count of the 32 park entries with zero, and the count was built as a chain
of adders. The flag now takes the OR of the occupied bits, and the count
is kept only in the bound checker. After that change the unit meets the clock
with 104 ps on the same path (``make synth UNIT=hic_mcache``).

The first synthesis of the two-slot ``hic_comp`` engine missed the clock by
1,222 ps on the parse loop of ``hic_comp_parse``: from the candidate row
macros through the first link choice and the second, which started where the
first match ended, back to the candidate row address (4,122 ps against
2,900 ps). Each choice was a priority search over the 32 window lanes, and
the row address was added after both. The window is now scanned for links
without the cursor, by two log-depth scans, and the cursor only selects one
of eight results. The row address is selected among five sets formed from
the registered base row, and the literal counts, offsets and lengths of the
chosen sequences are formed in the next cycle (Hualpen-IMC
Microarchitecture, Section 8.2). The parse and its sequences are unchanged.
The following table gives the loops of one engine after the change, timed
with ``report_checks`` on the netlist of ``make synth UNIT=hic_comp``.

==================================  =========  =======
Loop                                Arrival    Slack
==================================  =========  =======
candidate rows to candidate rows    1,692      1,208
history to history                  1,992      909
candidate rows to history           1,803      1,097
==================================  =========  =======

The unit then meets the clock with 326 ps on a path of the hash multiply,
which the change did not touch. The compressor unit tests (``make
test-comp``) and the corpus (``make test-corpus``) pass after it, with 518
cycles a page on every class and a ratio of 1.0499.

6 Hold slack before placement
=============================

Before placement the worst hold slack of ``hic_port`` is -35 ps, on host
write data that goes straight from the input ports into the write buffer
macros against the 50 ps minimum input delay with an ideal clock. The worst
hold slack of ``hic_alloc`` is -14 ps, from the ``cfg_cbmp_base`` input into
a flop, of the same kind. Both are listed as measured. They have to be closed
by the hold repair of the layout flow, which has not been run. The runs of
the other units in Section 2 that give no hold figure did not record one.

The worst ``hic_mcache`` path ends at ``mc_idle``, which is timed against
the 900 ps output budget of a chip port. In the block it only feeds the
``STATUS`` register in ``hic_cfg``, so the budget is pessimistic there. The
worst hold slack of ``hic_mcache`` is -2 ps, of the same kind as those above.

7 History
=========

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

The first synthesis of ``hic_port`` missed 3.0 ns by 238 ps. About 1.2 ns of
that path was a serial OR chain inside the round-robin pick of the next of 64
read transactions, because the arbiter isolated the lowest request with a
borrow chain. The arbiter now finds it with log-depth prefix ORs, and the
same path has 219 ps of slack.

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
