====================
Hualpen-IMC Timing
====================

1 Method
========

1.1 Units
---------

Each unit is synthesized alone by ``make synth UNIT=<unit>``. Yosys reads the
RTL with slang, synthesizes every module on its own and maps it to the ASAP7
RVT standard cells with ABC. The unit is flattened only after mapping, and
OpenSTA times the netlist against ``syn/hic.sdc`` with the slow-corner
libraries (SS, 0.63 V, 100 C). Mapping module by module keeps each ABC run
small, and it gives the cell count of every module. No logic is optimized
across a module boundary, so a count can differ from that of the earlier flat
runs. The RAM macros are blackboxes timed from their own Liberty models. The
netlist is not placed, so the clock is ideal, wires carry no load and no net
is buffered beyond what ABC inserts within a module. ``rst_n`` is timed as
every other input, with the same budgets, and the runs declare no timing
exception.

The following table lists the reports that a run writes to
``build/synth/<unit>/``, or below ``BUILD_DIR`` when it is given.

==================  ========================================================
Report              Contents
==================  ========================================================
``area.txt``        cells and area of the flattened netlist, RAM macros included
``modules.txt``     cells of every module after mapping, before flattening
``paths_max.txt``   five worst setup paths of each path group
``paths_min.txt``   five worst hold paths
``summary.txt``     worst setup slack, total negative slack, worst hold slack
==================  ========================================================

The counts of ``modules.txt`` add up to more than the flattened netlist,
because flattening removes the logic whose outputs the parent module leaves
unconnected.

The statistics step reads the Liberty files of the RAM macros beside those of
the standard cells, so both reports include the area of the macros. The runs
reported in this document read the standard cell files alone in that step,
so their area is that of the standard cells. The macro area of Sections 2
and 3.6 is the macro count of each unit multiplied by the ``area`` attribute
of the macro's cell in the ASAP7 platform's Liberty files (``lib/NLDM``),
which the following table gives. An elaboration of ``hic_top_f`` in Yosys on
the RTL of Section 3.6 counts the same macros in every unit.

======================  ==========
Macro                   Area (um2)
======================  ==========
``fakeram7_256x256``    2,751.883
``fakeram7_128x64``     343.985
``fakeram7_64x256``     1,517.411
``fakeregfile_128x64``  275.188
``fakeregfile_64x64``   229.324
``fakeregfile_32x46``   82.413
======================  ==========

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

Every unit port carries the 900 ps budget of a chip port. Most unit inputs
are driven by flops of another unit, so a unit path from an input is
pessimistic, and the whole-variant run of Section 1.2 times it as it is.

1.2 Whole variant
-----------------

A flat synthesis of a variant does not fit the memory of the host (Section
3). ``make synth-top VARIANT=f`` (or ``VARIANT=n``, which is also the
default) therefore synthesizes every unit of ``hic_core`` alone, with the
parameters that ``hic_core`` gives it, to ``build/synth/top_<variant>/<unit>/``
and times each unit as in Section 1.1. It then synthesizes
``hic_top_<variant>`` with the units as blackboxes, which leaves the logic of
``hic_core``, ``hic_meta_mux`` and the far-tier glue, and writes a port-only
model of every unit beside that netlist. OpenSTA links the top-level netlist
with the unit netlists and times it against the same SDC, so a path that
crosses units is timed through each of them and only the chip ports carry
the 900 ps budgets. The reports of Section 1.1 are written to
``build/synth/top_<variant>/``.

A unit netlist is made again only when a file of that unit or a shared module
is newer, so a change to one unit maps that unit and the top level only.
``make sta-top`` times the netlists as they stand and maps nothing. The
following table gives the variables of both targets.

=========================  ==============================================================
Variable                   Meaning
=========================  ==============================================================
``VARIANT``                ``f`` or ``n``
``TOP_NETLIST_<unit>``     netlist of a unit mapped elsewhere, in place of
                           ``build/synth/top_<variant>/<unit>/netlist.v``
``TOP_BLACKBOX``           units linked as their port-only models, for example
                           ``"hic_lock hic_mig hic_comp"``
=========================  ==============================================================

Every path that starts or ends in a unit of ``TOP_BLACKBOX`` is left
untimed, because the model has no timing arcs. The run prints the units it
linked as models. A unit with neither a netlist nor a model stops the run
before OpenSTA starts, and OpenSTA itself refuses to link an instance whose
module is missing.

The following table gives the unit parameters that differ from the unit
defaults. The top-level size parameters keep their defaults. Every other unit
has the same parameters in both variants, so its netlist serves both.

=============  ==================================  ==========================
Unit           Variant F                           Variant N
=============  ==================================  ==========================
``hic_cfg``    ``FAR_EN=1``
``hic_mig``    ``FAR_EN=1``
``hic_alloc``  ``FAR_EN=1``
``hic_heat``   ``FAR_EN=1 HOLD_CYCLES=0``          ``HOLD_CYCLES=0``
``hic_lock``                                       ``FAR_EN=0``
``hic_far``    defaults                            not present
=============  ==================================  ==========================

1.3 Reset
---------

``rst_n`` is a synchronous reset, so its paths are data paths. It reaches
the flops of a unit through the unit's reset logic and the valid and ready
outputs of the block's ports through one AND gate each. Handshakes between
units carry no reset term (Hualpen-IMC Microarchitecture, Section 1). In the block, ``rst_n`` drives
one ``hic_reset`` gate for each unit and one for the glue logic of
``hic_core`` (Hualpen-IMC Microarchitecture, Section 1), and each gate drives
the reset net of its unit. A unit run gives the unit's ``rst_n`` the 900 ps
input budget and the BUFx2 drive of every other input.

Before placement, ABC buffers a reset net only inside a module, so a net that
reaches many module instances is timed as one unbuffered net. The layout flow
buffers it (Section 3.8).

2 Unit results
==============

Every unit was synthesized on this landing's RTL with the parameters of
variant F (Section 1.2), by the unit step of ``make synth-top VARIANT=f``
within ``make synth`` (``build/synth/top_f/<unit>/``). For ``hic_lock``,
``hic_port`` and ``hic_mcache`` these parameters are the unit defaults, so
each run is that of ``make synth UNIT=<unit>`` with another output folder.
``hic_mig`` maps with ``FAR_EN=1`` here, and its unit defaults (``FAR_EN=0``,
variant N) are given below the tables with the other variant N units.

The following table gives the size of each unit after mapping. Cell area is
the standard cell area of the run, and macro area is found as in Section 1.1.
Areas are in um2.

==================  ========  ======  ==========================================  =========  ==========
Unit                Cells     Flops   Macros                                      Cell area  Macro area
==================  ========  ======  ==========================================  =========  ==========
``hic_lock``        208,793   19,956  16 fakeregfile_128x64,                      26,202     7,040
                                      32 fakeregfile_32x46
``hic_mig``         268,956   41,971  30 fakeregfile_32x46, 36 fakeregfile_64x64  36,965     10,728
``hic_heat``        9,150     1,690   none                                        1,424      0
``hic_far``         47,761    8,599   6 fakeregfile_32x46                         6,865      494
``hic_alloc``       84,770    13,100  none                                        11,869     0
``hic_cfg``         24,697    5,245   none                                        3,749      0
``hic_arb``         58,790    10,069  26 fakeregfile_32x46                        8,276      2,143
``hic_port``        209,990   27,881  30 fakeregfile_32x46, 18 fakeregfile_64x64  27,990     6,600
``hic_mcache``      303,694   32,051  16 fakeram7_256x256, 12 fakeram7_128x64,    38,750     49,064
                                      11 fakeregfile_32x46
``hic_comp``        329,962   24,094  448 fakeregfile_128x64,                     39,037     127,240
                                      48 fakeregfile_32x46
``hic_decomp``      248,936   12,505  16 fakeregfile_128x64,                      26,526     8,359
                                      48 fakeregfile_32x46
==================  ========  ======  ==========================================  =========  ==========

The following table gives the worst setup slack of each unit, its worst hold
slack and the path that sets the setup slack, in picoseconds. A negative
slack misses the 3.0 ns clock.

==================  =======  =====  ===================================================================
Unit                Setup    Hold   Worst setup path
==================  =======  =====  ===================================================================
``hic_lock``        104.2    -32.9  ``dp_tag`` input into a grace count of ``u_grace_frame``
``hic_mig``         319.2    -34.9  ``dj_entry`` input into the ``fv_data`` register
``hic_heat``        700.8    14.6   ``cfg_host_pages`` input to ``sw_valid`` output
``hic_far``         360.9    -34.0  ``fq_addr`` input to ``fq_ready`` output
``hic_alloc``       54.1     -14.1  ``ab_bound`` input through the frame pool growth into
                                    ``frame_free_reg``
``hic_cfg``         878.9    12.2   ``rst_n`` input to ``irq`` output
``hic_arb``         782.5    -34.9  ``m1_rvalid`` input to ``grr_data`` output
``hic_port``        306.1    -34.9  ``rr_slot`` input through the slot-to-burst lookup into the line
                                    count of ``u_rd1``
``hic_mcache``      290.3    -0.3   ``dw_valid`` input to ``dp_valid`` output
``hic_comp``        175.0    30.2   parse end state into the source history read address
``hic_decomp``      912.0    18.8   ``u_parse.literals_at0`` into ``u_parse.remaining_reg``
==================  =======  =====  ===================================================================

The units whose parameters differ in variant N were mapped by the unit step
of ``make synth-top VARIANT=n``. ``hic_mig`` and ``hic_alloc`` take their
unit defaults there, so those two runs are ``make synth UNIT=hic_mig`` and
``make synth UNIT=hic_alloc``. The following table gives the runs of
``make synth`` on this landing's RTL.

==================  ========  ======  =======  =====  ==========================================================
Unit                Cells     Flops   Setup    Hold   Worst setup path
==================  ========  ======  =======  =====  ==========================================================
``hic_lock``        207,973   19,793  327.4    -32.9  ``dp_tag`` input into a grace count of ``u_grace_frame``
``hic_mig``         265,589   41,469  257.4    -34.9  ``dj_entry`` input into the ``fv_data`` register
``hic_heat``        7,308     1,324   731.9    14.6   ``cfg_host_pages`` input to ``sw_valid`` output
``hic_alloc``       84,434    13,051  115.9    -14.1  ``ab_bound`` input into ``frame_free_reg``
``hic_cfg``         24,743    5,243   888.4    12.2   ``rst_n`` input to ``irq`` output
==================  ========  ======  =======  =====  ==========================================================

2.1 Worst path of each group
----------------------------

The following table gives the worst setup path of each path group for the
variant F runs of Section 2, in picoseconds. Register names are those of the
RTL.

==============  =======  ======  ==========================================  ==========================================
Unit            Group    Slack   Start                                       End
==============  =======  ======  ==========================================  ==========================================
``hic_lock``    in2out   519     ``dp_tag[30]``                              ``fd_pop``
``hic_lock``    in2reg   104     ``dp_tag[22]``                              ``u_grace_frame.count_reg``
``hic_lock``    reg2out  1,263   ``busy`` flops                              ``fd_pop``
``hic_lock``    reg2reg  834     ``busy`` flops                              ``u_grace_frame.count_reg``
``hic_mig``     in2out   373     ``co_ctx[1]``                               ``co_ready``
``hic_mig``     in2reg   319     ``dj_entry[32]``                            ``fv_data``
``hic_mig``     reg2out  717     ``u_copy.u_task.t_demand``                  ``co_ready``
``hic_mig``     reg2reg  552     ``u_copy.u_line.u_demote_out`` read pointer ``u_copy.u_line.u_demote_addr`` macro
``hic_port``    in2out   672     ``rst_n``                                   ``s1_bvalid``
``hic_port``    in2reg   306     ``rr_slot``                                 ``u_rd1`` line count
``hic_port``    reg2out  1,407   ``u_rd0.place_wait_reg``                    ``s0_arready``
``hic_port``    reg2reg  450     ``u_rd0.cur_active_reg``                    ``u_rd0.u_pick.mask_reg``
``hic_mcache``  in2out   290     ``dw_valid[1]``                             ``dp_valid[1]``
``hic_mcache``  in2reg   358     ``dw_valid[3]``                             ``u_park.mode_reg``
``hic_mcache``  reg2out  398     ``u_cmd.flush_reg``                         ``lq_ready[2]``
``hic_mcache``  reg2reg  296     park list occupied bits                     ``u_park.kind_reg``
``hic_heat``    in2out   701     ``cfg_host_pages[5]``                       ``sw_valid``
``hic_heat``    in2reg   739     ``epoch[1]``                                ``g_promote.u_promote_queue`` storage
``hic_heat``    reg2out  1,460   ``source_busy_reg``                         ``sw_valid``
``hic_heat``    reg2reg  1,124   ``g_half[1].u_dec`` entry register          ``g_promote.u_promote_queue`` storage
``hic_far``     in2out   361     ``fq_addr[16]``                             ``fq_ready``
``hic_far``     in2reg   387     ``fh_addr[10]``                             ``u_ar_queue.storage``
``hic_far``     reg2out  1,181   ``ent_valid_reg``                           ``fq_ready``
``hic_far``     reg2reg  1,193   ``ent_valid_reg``                           ``u_ar_queue.storage``
``hic_alloc``   in2out   212     ``af_index[0]``                             ``af_ready``
``hic_alloc``   in2reg   54      ``ab_bound[0]``                             ``frame_free_reg``
``hic_alloc``   reg2out  348     ``chunk_bound_set_reg``                     ``af_ready``
``hic_alloc``   reg2reg  458     ``chunk_bound_set_reg``                     ``ar_index``
``hic_cfg``     in2out   879     ``rst_n``                                   ``irq``
``hic_cfg``     in2reg   1,141   ``port_err_valid``                          ``dropped_reg``
``hic_cfg``     reg2out  1,667   ``u_cmd_fifo`` read pointer                 ``cmd_rec[62]``
``hic_cfg``     reg2reg  1,548   ``u_pol.countdown_reg``                     ``u_pol.countdown_reg``
``hic_arb``     in2out   783     ``m1_rvalid``                               ``grr_data[0]``
``hic_arb``     in2reg   905     ``mw_addr[6]``                              ``u_port0.u_meta_wr_queue.storage``
``hic_arb``     reg2out  1,400   ``u_port1.u_w_queue`` read pointer          ``wd_slot[0]``
``hic_arb``     reg2reg  1,633   ``meta_free_reg``                           ``meta_free_reg``
``hic_comp``    in2out   753     ``cx_ctx[1]``                               ``ci_ready``
``hic_comp``    in2reg   1,025   ``cx_ctx[0]``                               ``u_parse`` candidate row macro
``hic_comp``    reg2out  1,587   ``front_state_reg``                         ``ci_ready``
``hic_comp``    reg2reg  175     ``u_parse.end_state``                       ``u_source_history`` macro
``hic_decomp``  in2out   1,026   ``xj_demand``                               ``xj_ready``
``hic_decomp``  in2reg   1,350   ``xj_demand``                               ``u_parse.literal_left_reg``
``hic_decomp``  reg2out  1,470   ``u_parse.state_reg``                       ``xi_ready``
``hic_decomp``  reg2reg  912     ``u_parse.literals_at0``                    ``u_parse.remaining_reg``
==============  =======  ======  ==========================================  ==========================================

2.2 Cells per submodule
-----------------------

The following table gives the cells of the submodules of ``hic_lock``,
``hic_mig``, ``hic_heat`` and ``hic_far`` from ``modules.txt``, each with the
submodules below it. The own logic of a unit is the logic outside its
submodules. The rows of ``hic_lock`` come from its run after the storage
changes of Section 4.1, before the reset gates, those of ``hic_mig`` from
the variant F run of Section 2, and those of ``hic_far``
from an earlier landing's run, so the ``hic_lock`` and ``hic_far`` rows do
not add up to the totals of Section 2.

=============  ===========================================  ========
Unit           Submodule                                    Cells
=============  ===========================================  ========
``hic_lock``   ``u_hold`` (``hic_lock_hold``)               69,919
``hic_lock``   ``u_table`` (``hic_lock_table``)             95,589
``hic_lock``   ``u_jobs`` (``hic_lock_merge``)              1,798
``hic_lock``   ``g_far`` far queues                         698
``hic_lock``   ``g_lane[0..3]`` (``hic_lock_lane``), each   2,975
``hic_lock``   ``u_grace`` (``hic_lock_grace``)             3,800
``hic_lock``   ``u_start_arb`` and ``u_spare_prefix``       83
``hic_lock``   own logic                                    7,005
``hic_mig``    ``u_ctx`` (``hic_mig_ctx``)                  107,376
``hic_mig``    ``u_copy`` (``hic_mig_copy``)                96,037
``hic_mig``    ``u_copy.u_task`` (``hic_mig_copy_task``)    49,349
``hic_mig``    ``u_copy.u_line`` (``hic_mig_copy_line``)    24,030
``hic_mig``    ``u_copy.u_write`` (``hic_mig_copy_write``)  11,047
``hic_mig``    ``u_cmd`` (``hic_mig_cmd``)                  32,488
``hic_mig``    ``u_dj`` (``hic_mig_dj``)                    30,050
``hic_mig``    own logic                                    2,589
``hic_heat``   ``g_half[0..1]`` entry decoders, each        1,183
``hic_heat``   ``g_promote`` and ``u_demote_queue``, each   1,213
``hic_heat``   ``u_hot_arb`` (``hic_rr_arb``)               51
``hic_heat``   own logic                                    4,896
``hic_far``    ``u_low_half`` (``hic_ram_1r1w``)            20,901
``hic_far``    ``u_w_queue`` (``hic_fifo``)                 10,742
``hic_far``    ``u_line_queue`` (``hic_fifo``)              9,740
``hic_far``    AW, AR and B queues (``hic_fifo``)           2,388
``hic_far``    priority encoders                            76
``hic_far``    own logic                                    15,615
=============  ===========================================  ========

2.3 ``hic_port`` area
---------------------

At the start of this landing ``hic_port`` mapped to 252,452 cells and 37,587
flops and missed 3.0 ns by 534 ps. The unit was then changed as follows, with
the same features, the same targets and the same cycles on the latency path.

- The completions of each channel are counted in ``hic_port_cpl``, shared by
  the read and the write channels. Each lane is decoded to one bit per burst
  and every burst adds its bits, where each lane used to read, add and write
  the count of its burst by index in turn, which built a chain of five
  64-way multiplexers and adders.
- Tables read only by index are register files (``hic_ram_1r1w`` with a
  ``FLOP_LIMIT`` of 512 bits): the host line of every read and write slot,
  kept for the record of a failed line, and the page of every write burst.
  The write order queue and line queue carry the burst, the slot and the line
  offset instead of the 34-bit line address, and the lookup address of a write
  line is formed from the page table output.
- The read beat waiting at the read buffer output is read again while the R
  register is full, instead of moving into a 512-bit skid register.
- The round robin over the 64 read bursts loads a pick register, so the pick
  and the reads of the burst tables fall in different cycles.
- The error queue selects one lane record for each entry, instead of writing
  each lane's record by index in turn. The error queue, the record ID lookup
  and the event counts moved to ``hic_port_err``, and the records of each
  channel to ``hic_port_rec``.

The hazard table is unchanged. Its compare is searched in parallel by four
new bursts a cycle, so it stays in flops. A false conflict holds every later
burst of its channel, so its 12 key bits were kept, and no narrower key was
tried.

The following table gives the cells of each submodule of ``hic_port`` from
``modules.txt``, with its submodules, before the changes and in the three
runs described below, and its flops before and after. The channel rows give
port 0, and port 1 is within 2% of them.

=================================================  =======  =======  =======  =======  ======  ======
Submodule                                          Before   First    Second   Last     Flops   Flops
                                                                                       before  after
=================================================  =======  =======  =======  =======  ======  ======
``u_rd0``, ``u_rd1`` (``hic_port_rd``), each       57,656   43,228   42,771   44,396   8,476   5,761
``u_wr0``, ``u_wr1`` (``hic_port_wr``), each       43,068   28,429   28,677   28,679   7,384   4,607
``u_haz`` (``hic_port_haz``)                       38,780   38,894   38,450   38,796   4,800   4,800
``u_err`` (``hic_port_err``) and own logic         12,124   11,845   6,640    6,640    1,067   1,067
Unit after flattening                              252,452  193,027  187,061  189,858  37,587  26,603
=================================================  =======  =======  =======  =======  ======  ======

The first run mapped the unit to 193,027 cells and left one path 78 ps
short (Section 5.1). The second run added the change of the error queue and
kept, in each entry of an ID order list, the index of the entry ahead of it
instead of the one behind it, so that a freed entry found its successor by
a parallel compare. It mapped to 187,061 cells, but the path from the return
lane then missed by 245 ps, because the release strobe fanned out to two
bits of every entry, so the order lists went back to successor indices. The
last run is the RTL of this landing: the second run with those lists
restored, the line data select of Section 5.1 and the next burst of an ID let
into the pick register (Hualpen-IMC Microarchitecture, Section 3.3). It
mapped to 189,858 cells and 26,603 flops and met 3.0 ns with 20 ps. Section
2 gives the unit on this landing's RTL. No run reached the
aim of 120,000 cells, and the unit stays above 150,000 cells. The hazard
table and the two read channels are its largest parts.

2.4 ``hic_comp`` and ``hic_decomp`` storage
--------------------------------------------

At the start of this landing ``make synth UNIT=hic_comp`` mapped the unit to
364,041 cells and 32,740 flops (44,369 um2), with 277 ps of setup slack on
the hash multiply into ``u_hash.mul1_low_reg`` and 25 ps of hold slack.
After the changes it met 3.0 ns with 151 ps, from the parse state through
the extension compare into the source history read address. The state now
gates the compare in that path, and its fanout takes about a tenth of the
path in buffers. The aim is a unit of no more than 150,000 cells at full
size before placement. Each engine's four-line output queue held its 512-bit
lines in flops and mapped to 9,662 cells, and the unit's output register
held another copy. The lines now sit in a register file of four slots in
each engine, the queue carries the slot and the line index, and the RAM's
read register is the output data (Hualpen-IMC Microarchitecture, Section
8.2). The hash pass keeps the 15 bytes of a group once instead of eight
8-byte words, which changed no count because Yosys had already merged the
duplicate flops. In ``hic_decomp`` the three-line output queue and the
three-word line register of each engine became a line RAM of three slots in
four 128-bit columns, and the unit's output register holds no data (Section
8.3 of the same document).

The following table gives the cells of each submodule of one ``hic_comp``
engine from ``modules.txt``, before and after the changes, with the flops of
the unit. The other three engines are identical.

=================================================  =======  =======
Submodule                                          Before   After
=================================================  =======  =======
``u_hash`` (``hic_comp_hash``)                     23,389   23,318
``u_emit`` (``hic_comp_emit``)                     11,394   10,933
``u_parse`` (``hic_comp_parse``) with its scans    14,709   15,790
``u_lines`` and ``u_line_data``, output lines       9,662    209
history alignment, four copies                     9,048    9,411
sequence queues, two                               6,692    6,692
engine own logic (input lines, coding, control)    6,536    6,881
unit own logic (routing and output register)       3,958    3,335
Unit after flattening                              364,041  330,762
Unit flops                                         32,740   24,094
=================================================  =======  =======

``make synth UNIT=hic_decomp`` mapped the unit to 282,491 cells and 20,667
flops (31,872 um2) before its change, with 894 ps of setup slack, and to
247,342 cells and 12,505 flops (26,423 um2) after it, with 899 ps. The output
queue of each engine went from 7,869 cells to 163 and its output writer
(``hic_decomp_exec``) from 34,816 to 33,787, and the unit's own logic from
4,626 to 3,739. The parser of each engine stays at about 23,600 cells.

Neither unit reaches the aim. What remains is logic rather than storage: the
hash bank selection, candidate check and multipliers (``u_hash``), the
encoder's item bytes and line merge (``u_emit``), the window scans of the
parse, the unaligned history reads and, in ``hic_decomp``, the byte
selection of the writer and the 128-byte window of the parser. The window,
the hash pipeline and the sequence queues are read in parallel or every
cycle, so they stay in flops. The idle gating of Hualpen-IMC
Microarchitecture, Section 8.2, adds about 900 cells an engine, in the parse
and the history alignment, and it is part of the ``After`` column. The ``After`` run read the upper
product half of the hash pass as a function in the D path of
``mul2_hash_reg``. The RTL now forms it as an array gated by the stage valid,
to pass Verilator's lint, which adds at most 128 AND gates an engine, and
that form was not synthesized.

3 Whole variant
===============

A flat ``make synth UNIT=hic_top_n`` was run once in an earlier landing and
did not finish. After 48 minutes it was still in the generic optimization of
the flattened design, with 4.4 GB resident, when the host ran out of memory
and the kernel stopped it. ``make synth-top`` (Section 1.2) replaces it.

Sections 3.1 to 3.4 give earlier runs, with some units linked as port-only
models and before the per-unit reset gates. Section 3.6 gives the linked
variants with every unit mapped on this landing's RTL, and its figures
replace theirs.

3.1 Variant F
-------------

``make synth-top VARIANT=f TOP_BLACKBOX="hic_lock hic_mig hic_comp"`` ran
to the end in this landing. ``hic_lock``, ``hic_mig`` and ``hic_comp`` were
being changed on other branches and were not mapped, so they were linked as
port-only models, and every path that starts or ends in them is untimed in
this run. The other eight units were mapped one at a time, with at most
1.9 GB resident (``hic_mcache``), and the top-level timing of the linked
netlists took a few minutes with 3.3 GB resident. The following table gives
the mapped units of the run, with the standard cell area in um2.
``hic_alloc``, ``hic_arb`` and ``hic_port`` include the changes of Section
3.2.

==================  ========  ======  ==========  =======  =====
Unit                Cells     Flops   Cell area   Setup    Hold
==================  ========  ======  ==========  =======  =====
``hic_cfg``         24,881    5,244   3,761       1,142    12
``hic_heat``        9,159     1,690   1,427       766      15
``hic_far``         47,801    8,599   6,871       403      -34
``hic_arb``         59,166    10,069  8,300       752      -35
``hic_alloc``       92,088    13,099  12,196      66       -14
``hic_port``        190,527   26,617  25,784      193      -35
``hic_mcache``      269,469   27,401  34,283      246      -0.3
``hic_decomp``      282,491   20,667  31,872      894      19
top level           24,661    2,824   3,268
==================  ========  ======  ==========  =======  =====

The setup and hold columns are the worst slacks of each unit's own run, in
picoseconds, with the 900 ps and 50 ps port budgets of Section 1.1. The
following table gives the worst path of each group of the top-level run.
Its total negative slack is zero.

=========  ======  ==================================================  ==============================================
Group      Slack   Start                                               End
=========  ======  ==================================================  ==============================================
in2reg     46      ``m1_rvalid``, through ``hic_arb``                  ``u_port.u_rd1`` read buffer macro (``ren_in``)
reg2reg    298     ``u_mcache`` park list occupied bits                ``u_mcache.u_park.line_reg``
in2out     843     ``m1_rid[6]``                                       ``m1_rready``
reg2out    1,423   ``u_port.u_rd0.order_free_txn_reg``                 ``s0_arready``
=========  ======  ==================================================  ==============================================

The worst path is the read return of Section 3.2, which starts at a chip
port and crosses ``hic_arb`` into ``hic_port``. The worst register path
stays inside ``hic_mcache``, so no path between two mapped units is the
worst of its group.

3.2 Paths between units
-----------------------

A unit run gives every unit port a 900 ps budget, so a path that leaves the
flops of one unit through logic and reaches the flops of another through
logic can need up to 1,800 ps of the cycle between the two budgets, and more
with the glue of ``hic_core``. The following table lists the paths of this
kind found in the port logic of the units and in ``hic_core``, with the run
that timed each. A slack in the last column is that of the top-level run of
Section 3.1 unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 48 26 26

   * - Path
     - Units
     - Slack (ps)
   * - frame cache head, ``fd_valid`` and ``fd_frame``, promote start, wake bits of ``hic_lock_hold``
     - ``hic_alloc``, ``hic_lock``
     - -497 in an earlier run, fixed (DR-89), not timed here
   * - master R channel, return routing, ``rr_*``, return lane, response pick and ID lists of ``hic_port``
     - chip port, ``hic_arb``, ``hic_port``
     - -332 in the first run of this landing, 46 after the fix (DR-90)
   * - far line queue, ``fr_*``, read buffer of ``hic_port``
     - ``hic_far``, ``hic_port``
     - 596
   * - master R channel, ``mrr_*``, bitmap engine
     - chip port, ``hic_arb``, ``hic_alloc``
     - 651
   * - master B channel, ``mbr_*``, write-back of ``hic_mcache``
     - chip port, ``hic_arb``, ``hic_mcache``
     - 842
   * - sweep and cache line requests, request guard, ``hic_meta_mux``, ``mr_*`` and ``mw_*``, metadata queues of ``hic_arb``
     - ``hic_heat`` or ``hic_mcache``, top level, ``hic_arb``
     - 879 from ``hic_heat``, 1,000 from ``hic_mcache``
   * - ``fd_pop`` from the start requests into the frame cache pointers and the request answer
     - ``hic_lock``, ``hic_alloc``
     - not timed, 1,439 from ``fd_pop`` in the ``hic_alloc`` run
   * - master R and B channels, ``rr_*`` and ``br_*``, grace counts and held requests
     - chip port, ``hic_arb``, ``hic_lock``
     - not timed
   * - ``dq_ready``, ``dp_ready``, bank pipeline accept
     - ``hic_arb``, ``hic_lock``, ``hic_mcache``
     - not timed, ``dq_ready`` leaves ``hic_arb`` 229 ps after the clock
   * - free queue head, ``af_*``, free routing, ``af_ready`` back to the free queue
     - ``hic_mig``, ``hic_alloc``
     - not timed, 251 from ``af_index`` to ``af_ready`` between two budgets
   * - ``ab_valid`` and ``ab_bound`` from the bound compare, free frame count
     - ``hic_mig``, ``hic_alloc``
     - not timed, 66 from ``ab_bound`` in the ``hic_alloc`` run
   * - ``fr_ready``, the negation of ``rr_valid``, into the forwarded line source
     - chip port, ``hic_arb``, ``hic_port``, ``hic_mig``
     - not timed

Below 500 ps of slack, the top-level run has no path from the flops of one
mapped unit to the flops of another, and the only paths that cross a unit
boundary start at the master R channel and cross ``hic_arb`` into
``hic_port``. The figures of the other measured rows come from
``report_checks`` through the output pins of one unit and the input pins of
the next on the linked netlists. A row marked "not timed" has a port-only
model at one end, and its figure, where given, is the unit run's slack with a
900 ps budget at the other end.

The frame head path (Hualpen-IMC Design Review, DR-89) was found by an
earlier run that linked the ``hic_lock`` and ``hic_mig`` netlists of the last
landing with the top level by hand, with ``hic_port``, ``hic_mcache``,
``hic_comp`` and ``hic_decomp`` left out. Its head of the frame cache went
through 30 cells of ``hic_alloc`` to the frame offered to ``hic_lock`` and
through 50 cells of ``hic_lock`` to the wake bits of ``hic_lock_hold``, and
missed 3.0 ns by 497 ps, with -1,481 ns of total negative slack. ``fd_valid``
and ``fd_frame`` now leave ``hic_alloc`` from flops, 142 ps and 108 ps after
the clock in its unit run. In the ``hic_lock`` run of Section 2 every path
from an input to a flop met the clock with at least 140 ps after its 900 ps
input budget, so the path should now meet with about 900 ps, but it is not
timed until the ``hic_lock`` netlist is linked.

The read return path (Hualpen-IMC Design Review, DR-90) was found by the
first top-level run of this landing, with the ``hic_arb`` and ``hic_port`` of
the last landing. It missed 3.0 ns by 332 ps at 709 endpoints of the two
read channels of ``hic_port``, with -131 ns of total negative slack. From
``m1_rid`` the clash compare of ``hic_arb`` took 385 ps to ``rr_valid``, and
``hic_port`` took 1,975 ps from there to ``head_of_id``, through the start of
a burst from the return lane, its release from the ID list and the read of
the list for the next head. One inverter in that path drove 16 loads
(44.7 fF) and took 312 ps, because a netlist before placement is not
buffered (Section 1.1). After the changes ``rr_valid`` leaves ``hic_arb``
1,063 ps after the clock in its unit run (163 ps after its input budget),
the ID list is updated from registers, and the worst path of the group meets
the clock with 46 ps. The worst in2reg path of the ``hic_port`` unit run,
which starts at ``rr_valid`` in both runs, went from 20 ps to 193 ps.

3.3 Variant N
-------------

``make synth-top VARIANT=n`` ran with the same three port-only models and
with the ``hic_port``, ``hic_mcache``, ``hic_decomp`` and ``hic_arb`` netlists
of Section 3.1 given through ``TOP_NETLIST_<unit>``, because those units have
the same parameters in both variants. The following table gives the units
mapped for variant N, with the standard cell area in um2.

==================  ========  ======  ==========  =======  =====
Unit                Cells     Flops   Cell area   Setup    Hold
==================  ========  ======  ==========  =======  =====
``hic_cfg``         24,774    5,242   3,753       1,141    12
``hic_heat``        7,327     1,324   1,160       783      15
``hic_alloc``       83,994    13,050  11,781      125      -14
top level           24,275    2,821   3,217
==================  ========  ======  ==========  =======  =====

The top-level run of variant N has the same worst paths as that of variant F
(46 ps in2reg, 298 ps reg2reg, 843 ps in2out), no negative setup slack and a
worst hold slack of -35 ps.

3.4 Hold
--------

The worst hold slack of both top-level runs is -35 ps, from ``s0_wdata`` and
``s1_wdata`` into the write buffer macros of ``hic_port``, against the 50 ps
minimum input delay with an ideal clock. The following table gives every
group of paths with negative hold slack in the top-level run of variant F.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Paths
     - Slack (ps)
     - Endpoints
   * - host write data into the ``hic_port`` write buffer macros
     - -35
     - 1,208
   * - far read data into the ``hic_far`` line macros
     - -34
     - 256
   * - ``lq_tag`` flops into the write line table macros of ``hic_port``
     - -0.5
     - 5
   * - miss handler fill codeword flops into the fill macros of ``hic_mcache``
     - -0.3
     - 24

No path between two units has negative hold slack. Each failing path ends at
a macro pin, whose hold time the ideal clock leaves uncovered. The hold
repair of the layout flow, which would close them, was not run.

3.5 Reduced block
-----------------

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
``hic_port``                          ``RD_SLOTS=64 WR_SLOTS=32``       18 fakeregfile_64x64, 30 fakeregfile_32x46
                                      (default)
``hic_port``                          ``RD_SLOTS=32 WR_SLOTS=16``       54 fakeregfile_32x46
``hic_port``                          ``RD_SLOTS=16 WR_SLOTS=8``        52 fakeregfile_32x46
``hic_port``                          ``RD_SLOTS=8 WR_SLOTS=4``         none
``hic_comp``                          ``ENGINES=4`` (default)           448 fakeregfile_128x64, 48 fakeregfile_32x46
``hic_comp``                          ``ENGINES=2``                     224 fakeregfile_128x64, 24 fakeregfile_32x46
``hic_decomp``                        ``ENGINES=4`` (default)           16 fakeregfile_128x64, 48 fakeregfile_32x46
``hic_decomp``                        ``ENGINES=2``                     8 fakeregfile_128x64, 24 fakeregfile_32x46
====================================  ================================  ==============================================

The ``hic_comp`` and ``hic_decomp`` counts with ``ENGINES=2`` follow from
the mapping rule of the RAM wrapper and were not counted by Yosys. The RAM wrapper maps a buffer of 32 entries or
fewer onto the 32-entry register files, so halving the host slots adds port
macros rather than removing them. The read and write buffers fall below the
4,096-bit macro threshold only at 8 read and 4 write slots, where they are
built from flops. The slot line tables and the write page tables of
``hic_port`` are register files above 512 bits (Section 2.3), and the
``hic_port`` rows were counted by Yosys from ``hic_port`` alone after the
changes of that section. The fill and write-back payload RAMs of ``hic_mcache`` fall
below it at 4 miss handlers and 4 write-back buffer entries, where its 11
register files are replaced by flops. The top-level parameters ``MC_MSHRS``,
``MC_WBUF``, ``COMP_ENGINES`` and ``DECOMP_ENGINES`` reach these unit
parameters.

3.6 Linked variants with every unit mapped
------------------------------------------

``make synth`` ran ``make synth-top VARIANT=f`` and ``make synth-top
VARIANT=n`` with every unit mapped and no port-only model, on this landing's
RTL. The unit netlists are those of Section 2. Variant N was given the
variant F netlists of ``hic_port``, ``hic_mcache``, ``hic_comp``,
``hic_decomp`` and ``hic_arb`` through ``TOP_NETLIST_<unit>``, because these
units have the same parameters in both variants, and it maps ``hic_cfg``,
``hic_heat``, ``hic_lock``, ``hic_mig`` and ``hic_alloc`` with its own
(Section 1.2). The following table gives both runs. Slacks are in
picoseconds.

==============================  ============  ============
Figure                          N             F
==============================  ============  ============
Worst setup slack               44.5          -71.6
Total negative slack (ps)       0             -141.4
Failing endpoints               0             4
Worst reg2reg                   113.1         -71.6
Worst in2reg                    44.5          63.8
Worst in2out                    660.6         654.4
Worst reg2out                   1,408.4       1,408.4
Worst hold                      -34.9         -34.9
==============================  ============  ============

The unit netlists of the variant F run hold 1,795,499 cells and 197,161
flops. Their standard cells take 227,702 um2 and their RAM macros
211,669 um2 (Section 1.1), 439,371 um2 in all, of which the macros take 48%.
The top-level logic maps to 24,645 cells, the unit instances included, and
its area is not part of these figures.

Variant F fails at four endpoints, the grace counts of ``u_grace_frame`` and
``u_grace`` in ``hic_lock``, by 71.6, 44.6, 23.1 and 2.2 ps. Each path starts
at a data macro of a ``hic_mcache`` bank, runs through the entry check and
the dispatch (``dp_valid``), which leaves the unit about 1,290 ps after the
clock, and ends in the grace count logic of ``hic_lock`` about 1,720 ps
later. The same path in variant N meets with 113.1 ps. The unit runs do not
see this path, because their port budgets do not add up to one cycle. A
``hic_mcache`` output must arrive 900 ps before the clock, so it may leave
as late as 2,100 ps, while ``hic_lock`` assumes its inputs arrive 900 ps
after the clock.

The worst path from an input in both variants runs from the master R channel
(``m0_rid``) through the return routing of ``hic_arb`` into the read release
flops of ``hic_port``, and meets with 63.8 ps (F) and 44.5 ps (N).

3.7 Paths from ``rst_n``
------------------------

The following table gives the paths from ``rst_n`` in the unit runs of
Section 2, with the slack of the worst path to an output and to a flop, the
worst hold slack and the loads of the ``rst_n`` net after flattening, in
picoseconds. The figures come from ``find_timing_paths`` from ``rst_n`` on
the netlists of those runs. A unit whose outputs carry no reset term has no
path from ``rst_n`` to an output. The ``hic_alloc``, ``hic_cfg``,
``hic_heat``, ``hic_lock`` and ``hic_mig`` rows give the variant F runs, and
the variant N runs are within 80 ps of them.

==================  ===========================  ==============  =====  =====
Unit                To an output                 To a flop       Hold   Loads
==================  ===========================  ==============  =====  =====
``hic_cfg``         878.9 (``irq``)              1,669.3         51.4   13
``hic_heat``        none                         1,823.0         45.8   7
``hic_far``         864.7 (``m_far_arvalid``)    1,361.7         55.8   35
``hic_arb``         847.4 (``m0_bready``)        1,292.9         106.7  83
``hic_alloc``       none                         1,566.2         77.2   38
``hic_port``        684.0 (``s1_bvalid``)        633.6           106.0  70
``hic_mcache``      none                         1,495.8         57.3   32
``hic_lock``        none                         1,546.5         120.4  50
``hic_mig``         none                         1,058.0         140.5  111
``hic_comp``        none                         1,643.8         69.3   48
``hic_decomp``      none                         1,586.5         120.3  99
==================  ===========================  ==============  =====  =====

In the linked runs of Section 3.6 the ``rst_n`` net has 22 loads in variant
N and 24 in variant F, the reset gates of the units and of the glue logic,
and no path from ``rst_n`` misses the clock. To an output the worst path
runs to ``s1_bvalid``, with 660.6 ps (N) and 654.4 ps (F). The worst paths
from ``rst_n`` to a flop and the hold slacks from ``rst_n`` were last read
on linked runs of earlier RTL, before the changes of ``hic_port``,
``hic_mcache``, ``hic_lock`` and ``hic_mig`` of Section 5, and not read
again: 605.9 ps (N) and 600.8 ps (F) into a read channel of ``hic_port``
(``u_rd1.u_cpl``), and a hold slack of 27.9 ps (N) and 31.3 ps (F) into the
release flop of a reset gate.

3.8 Layout
----------

``make pnr`` lays out every unit of both variants alone in the OpenROAD flow
for ASAP7, all with one flow configuration (``syn/pnr_config.mk``) and
``syn/hic.sdc``. The units with size parameters are laid out at the smallest
sizes of the Hualpen-IMC Interface Specification, Section 2.6, with the unit
parameters that ``hic_core`` derives from them, and the other units at full
size. Each layout runs from the RTL through the flow's own synthesis (slang,
ABC with the clock period as its delay target) to detailed routing and
extraction, at the WC and BC corners. ``syn/pnr_check.tcl`` then times the
routed database with its extracted parasitics and a propagated clock, and a
layout passes when no signal net is unrouted, the router reports no DRC
violation, the worst setup and hold slacks at both corners are not negative,
and the routed netlist passes both gate-level checks of the Hualpen-IMC
Verification Plan, Section 7. ``make pnr`` runs ``PNR_JOBS`` layouts at a time
(2 unless given), prints one line a layout and fails if any layout fails or
gives no result. ``make pnr-<layout>`` runs one. The results of a layout are
in ``build/pnr/``, with the check in
``build/pnr/reports/asap7/hic/<layout>/hic_check.txt``.

The following table gives the layouts and their unit parameters.

==============  ==============  ==============================================================
Layout          Unit            Parameters
==============  ==============  ==============================================================
``port``        ``hic_port``    ``RD_SLOTS=2 WR_SLOTS=2``
``mcache``      ``hic_mcache``  ``SETS=2 MSHRS=2 WBUF=2 CTX_W=2``
``lock_f``      ``hic_lock``    ``FAR_EN=1 ENTRIES=4 CTX_W=2``
``lock_n``      ``hic_lock``    ``FAR_EN=0 ENTRIES=4 CTX_W=2``
``mig_f``       ``hic_mig``     ``FAR_EN=1 CONTEXTS=4 RESERVE=2 TASKS=8 SLOTS=32 DJ_JOBS=2``
``mig_n``       ``hic_mig``     the same with ``FAR_EN=0``
``comp``        ``hic_comp``    ``ENGINES=2 CTX_W=2``
``decomp``      ``hic_decomp``  ``ENGINES=2 JOB_W=3``
``alloc_f``     ``hic_alloc``   ``FAR_EN=1``
``alloc_n``     ``hic_alloc``   ``FAR_EN=0``
``arb``         ``hic_arb``     defaults
``far``         ``hic_far``     defaults
``cfg_f``       ``hic_cfg``     ``FAR_EN=1``
``cfg_n``       ``hic_cfg``     defaults
``heat_f``      ``hic_heat``    ``FAR_EN=1 HOLD_CYCLES=0``
``heat_n``      ``hic_heat``    ``HOLD_CYCLES=0``
==============  ==============  ==============================================================

The floorplan has a core utilization of 20% and a placement density of 0.35.
The room is for hold buffers. Every input is timed from the ideal clock edge
with its 50 ps minimum delay, and once the clock tree is built the flops
capture 100 to 200 ps after that edge, so every input that reaches a flop
through a few cells misses hold until buffers are added. In ``hic_heat``
hold repair added 10,243 buffers to 9,493 cells, and the flow's repair stops
at 20% of the instances by default, so ``syn/pnr_hooks.tcl`` raises that
limit to 100% for the repairs of clock tree synthesis and global routing.
Hold is repaired with a 20 ps margin, because the flow repairs no hold after
detailed routing, where the routed clock differs from its estimate. No
constraint of the SDC is changed for the layout.

The following table gives each layout's size after the flow's synthesis
(cells and flops of ``synth_stat.txt``, before hold buffers) and how far it
got in this landing. Every unit but ``hic_heat`` and ``hic_cfg`` is past
40,000 cells even at the smallest sizes, because most of its logic does not
scale with them. In ``hic_mcache`` the cache arrays of 2 sets fall below the
4,096-bit macro threshold of the RAM wrapper and become flops. The
counts of ``hic_lock``, ``hic_mig`` and ``hic_mcache`` come from the flow's
synthesis of the RTL before this landing's timing changes of those units.

==============  ========  ======  =====================================================
Layout          Cells     Flops   Result
==============  ========  ======  =====================================================
``port``          60,023  12,293  in global routing with hold repair when this landing closed (-186.7 ps of hold left at that point)
``mcache``       201,486  31,271  not laid out
``lock_f``       121,454  11,334  not laid out (``lock_n`` not synthesized)
``lock_n``                        not laid out
``mig_f``        167,981  29,158  not laid out (``mig_n`` not synthesized)
``mig_n``                         not laid out
``comp``         178,277  12,025  not laid out
``decomp``       131,714   6,509  not laid out
``alloc_f``      104,367  13,068  stopped in global placement to free the host
``alloc_n``       91,558  12,992  stopped in global placement to free the host
``arb``           67,222  10,069  fails in clock tree synthesis (hold -653.8 ps at macro write data, DPL-0036)
``far``           50,119   8,599  in global routing when this landing closed
``cfg_f``         28,304   5,245  in detailed routing when this landing closed
``cfg_n``         28,861   5,243  in detailed routing when this landing closed
``heat_f``         9,493   1,690  fails in clock tree synthesis (RSZ-0060)
``heat_n``         7,818   1,324  passes (make pnr-heat_n)
==============  ========  ======  =====================================================

``heat_n`` passes with the present floorplan, on this landing's RTL. The
flow took 2,224 s on 3 threads of a loaded host, 1,435 s of it in detailed
routing at 5.3 GB, and hold repair added 8,702 buffers to 7,818 cells. The
check found no unrouted net and no DRC violation, setup slack +392.1 ps (WC)
and +807.2 ps (BC) and hold slack +78.3 ps (WC) and +15.3 ps (BC). The routed
netlist left reset with every control output known in Icarus and passed
``heat_promote`` in the full-size variant N (``make pnr-heat_n``, which
ran both checks). An earlier run
with a core utilization of 25% and a placement density of 0.60 had also
passed (setup +453.4 ps WC, hold +17.6 ps BC). With that floorplan
``hic_port``, ``hic_far`` and ``hic_arb`` stopped in clock tree synthesis,
where detailed placement could not place the hold buffers (DPL-0036), and
``hic_cfg`` (40%) and ``hic_heat`` F stopped in global routing on congestion
(GRT-0116), so the floorplan was given 20% and 0.35. ``hic_heat`` F then
reached the 100% buffer limit of hold repair (RSZ-0060, 11,295 buffers),
which is the most the repair accepts, with every hold path met but the worst
0.2 ps short of the 20 ps margin.

4 ``hic_lock``
==============

The first synthesis of ``hic_lock`` in an earlier landing did not finish.
ABC received the flat unit as 628,971 AND nodes with 1,174 logic levels,
because the epoch counts of ``hic_lock_grace`` and the write counts of
``hic_lock_table`` were long serial chains of conditional increments. Both
counts now take only the events of the cycle (Section 5), and the unit then
mapped to 259,431 cells and missed the clock by 103 ps on its ``dp_tag``
input to ``dq_addr``.

The first run of this landing was stopped after 19 minutes in technology
mapping, with 12.7 GB resident and the host out of memory. The line states
and dirty bits of ``hic_lock_table`` (32 entries of 64 lines) were written
by index, each of 37 writes a cycle as a part-select at a variable offset
into the whole 4,096-bit row set, and Yosys maps each such write to a
demultiplexer over every bit. The table now decodes the line of each source
once to a 64-bit mask, and every row applies the masks of the sources that
name it, in the same priority. The change was checked against the indexed
form with Yosys (``equiv_make``, ``equiv_simple``, ``equiv_induct``) at 4
entries of 8 lines, where all 1,474 compared signals were proven equal, and
the table and dirty-bit proofs of ``make formal-lock`` pass. The unit then
mapped in 41 minutes to 308,881 cells.

That run missed the clock by 836 ps. The unit was synthesized again after
the hold state took its plane form, and it mapped to 321,590 cells and 34,543
flops and missed by 981 ps on the same path. From ``dp_tag`` the path read
the failed and expired flags of the held request by its tag, which with the
fanout of ``dp_tag`` took 580 ps, and decided a promote start in the lane.
From the busy bits of ``hic_lock_table`` it searched the spare context and
checked it against the acquires of the cycle. Both then went through the
start request, the start arbitration, the lane's action context, the release
decode of ``hic_lock_table`` and the wake of the requests held on the
released entry, into the wake bits of ``hic_lock_hold``. The register part
missed by 417 ps and the path to ``fd_pop`` by 312 ps.

The following changes were made (Hualpen-IMC Design Review, DR-71). The
lookups and selects they move are equivalent to the ones they replace, and
the lock checker asserts the two facts the flag lookup relies on.

* The failed and expired flags are read in the compare stage by ``cq_tag``
  and registered for the dispatch stage.
* A release or failure is registered per lane with the operation's
  ``dp_ctx`` and compared with the context planes in the next cycle, so the
  requests held on the entry wake one cycle after the release. The two
  context mux trees this replaced took about 10,000 cells.
* ``fd_pop`` is taken from the start requests, and the fields of a promote
  install are selected before the start arbitration.
* The action context of a lane is chosen from the operation, the registered
  compare result and the spare entry, without the dispatch decision.
* The two DRAM page sums of a lane are formed in ``hic_lock``. Inside the
  lane Yosys shared one adder behind the outcome mux and placed the add after
  the decision.
* The line state view selects the row of the entry found before the line of
  the dispatch stage picks its state, which takes the fanout of ``dp_line``
  over 32 rows off the decision and saved about 17,000 cells.

A first run with the first three changes mapped to 309,481 cells and missed
by 292 ps, on ``dp_line`` through the line state view and the shared adder
into ``dq_addr``, and by 107 to 223 ps on about 3,000 line state, dirty and
write count registers of ``hic_lock_table`` through the same view and the
lane's action context. The run with all changes mapped to 292,952 cells and
34,771 flops and meets the clock with 106 ps. Its worst path runs from the
``pol_promote_th`` input through the heat compare and the promote start into
the epoch counts of ``hic_lock_grace``. The merged RTL of this landing,
which adds the per-line re-copy compare of ``hic_lock_table`` (Hualpen-IMC
Design Review, DR-69), maps to 297,909 cells and 35,155 flops and meets the
clock with 140 ps on the same path.

4.1 Storage structure
---------------------

The run above left the unit at 297,909 cells and 35,155 flops, about twice
the aim of 150,000 cells a unit (Hualpen-IMC Design Review, DR-84). The hold
block kept a 32-bit deadline for every tag as bit planes and compared them
all with the cycle counter in every cycle. The job and far line queues kept
eight entries a lane in flops. Each lane selected a 128-bit line state row
out of 32 entries, and every row decoded the redirect and dirty marks of all
four lanes. The following changes were made, with the same features and the
same cycles on the latency path.

* Each deadline is kept whole in a register file of its lane and read by a
  sweep of one tag a cycle. A tag within 256 cycles of its deadline compares
  only its low eight bits, so it expires in the same cycle as before
  (Hualpen-IMC Microarchitecture, Section 7.3).
* The lane queues of ``hic_lock_merge`` are register files, and the head of
  the granted lane is read at the grant.
* Each lock entry registers the line of the request that hit it from
  ``cq_line`` of the cache's compare stage, so the line state view and the
  host marks select one line per entry from registers.
* The contexts with held requests are gathered from a quarter of the tags a
  cycle.
* ``hic_rr_arb`` takes the prefix of its grant from the prefix the grant
  came from, in place of a third prefix OR. Yosys proved the two forms equal
  at ``N=24`` (``equiv_make``, ``equiv_simple``, ``equiv_induct``). The
  arbiter is shared, and only ``hic_lock`` was synthesized again.

The following table gives ``make synth UNIT=hic_lock`` before and after the
changes.

===========================  ========  ==============================
Figure                       Before    After
===========================  ========  ==============================
Cells                        297,909   204,490
Flops                        35,155    19,516
Standard cell area (um2)     39,386    25,628
``fakeregfile_128x64``       8         16
``fakeregfile_32x46``        none      32
Worst setup slack (ps)       140       97
Worst hold slack (ps)        -21       -32
===========================  ========  ==============================

The run took 19 minutes and 0.9 GB. The unit stays above 150,000 cells. The
table (95,589 cells) keeps 2 bits of state and a dirty bit for each of 64
lines of 32 entries, written in one cycle by a copy write, a claim, the host
marks and the installs, and read by every entry for the view, so it stays in
flops. The hold block (69,919 cells) keeps 29 bits of each of 192 tags in
planes that are matched in parallel, and four 192-way replay arbiters of
2,254 cells each.

5 Failing paths and fixes
=========================

5.1 This landing
----------------

The following table lists the paths that missed 3.0 ns in this landing, the
change made and the figure after it.

==============  ==========================================  ======  ==========================================  ======
Unit            Path                                        Slack   Change                                      After
==============  ==========================================  ======  ==========================================  ======
``hic_mig``     ``xo_line`` input through the match with    -919    reply queue of ``hic_mig_dj``               met
                128 request tags, a 128-wide prefix and             (Section 5.4)
                the priority encoder to ``xo_ready``
``hic_mig``     ``u_dj.job_state`` through the drain        -114    reply queue of ``hic_mig_dj``               met
                arbiter and the drain index search into             (Section 5.4)
                ``u_dj.tag_valid`` and ``u_dj.job_next``
``hic_lock``    ``ctx_active`` input through the spare      -190    context states registered in ``hic_lock``   57
                context search, the start grant and the
                held tag into the ``u_hold`` deadline
                register file write enables
``hic_mcache``  ``rst_n`` input through the bank reset      -96     unit reset kept out of the valids and       284
                gate and the bank dispatch to ``dp_valid``          readies between units
``hic_port``    ``rst_n`` input through the reset gate of   -309    unit reset kept out of the valids and       met
                ``hic_arb`` and ``rr_valid`` into the               readies between units
                read channel (linked variant F)
``hic_mig``     ``ctx_waited`` input through the urgent     -483    held contexts registered in                 met
                groups of the copy picks into                       ``hic_mig_copy``
                ``u_copy.s_line``
``hic_mig``     ``hc_promote_page`` input through the far   -122.5  heat candidate FIFOs in ``hic_mig``         met
                promote drop to ``hc_demote_ready``                 (Section 5.5)
``hic_mig``     ``xj_spare`` input through the job pick     -314    spare flag registered in                    met
                into ``u_copy.xj_demand_reg``                       ``hic_mig_copy``
``hic_port``    ``rr_valid`` input into                     -534    completion lanes decoded per burst in       met
                ``u_rd1.txn_left_reg``                              ``hic_port_cpl`` (Section 2.3)
``hic_port``    ``u_rd0.txn_error_reg`` into                -125    round robin loads a pick register           met
                ``u_rd0.u_order.next_valid_reg``
``hic_port``    ``rr_valid`` input through the return       -78     line data selected by the forwarded line    20
                lane start into ``u_rd0.head_of_id``                taken, off ``rr_valid``
``hic_alloc``   ``far_open_reg`` through the far end line   -633    far end lines registered from the           -541
                and the refill checks to ``aq_ready``               geometry inputs
``hic_alloc``   ``mgd_chunks_reg`` through the frame pool   -541    frame top and chunk end lines registered    -223
                top and the refill checks to ``aq_ready``           with their sources
``hic_alloc``   ``hint_known_reg`` through the refill       -223    ``aq_ready`` only with an empty request     met
                checks to ``aq_ready``                              register
``hic_alloc``   ``u_engine.take_position_reg`` into         -42     both counts formed, the take selects one    met
                ``frame_free_reg``
``hic_lock``    ``dp_tag`` through the lane decision into   -981    flags read a stage early, release wakes     106
                ``u_hold.wake_reg``                                 registered, lane context and view
                                                                    reordered (Section 4)
==============  ==========================================  ======  ==========================================  ======

The first four rows come from unit runs on the RTL with the reset gates and
the ``hic_port`` row from the linked variant F, and Section 5.4 describes the ``hic_mig_dj`` paths and their
change. Before it, ``make synth UNIT=hic_mig`` failed at 1,528 endpoints,
all in ``hic_mig_dj`` but ``xo_ready`` itself: 1,044 bits of the forward
FIFO, 256 request tag valid bits and 224 bits of the next line of the jobs.
With ``FAR_EN=1`` the drain path missed by 103.3 ps.

The ``hic_lock`` row was a unit run with ``ctx_active`` against its 900 ps
input budget. With the context states registered, the unit meets the clock
with 57.3 ps on a ``dp_tag`` path and 90.9 ps with ``FAR_EN=0`` (Section 2).
The ``hic_mcache`` and ``hic_port`` paths started at ``rst_n``, whose unit
reset gate reached the dispatch valids of ``hic_mcache`` and ``rr_valid`` of
``hic_arb`` in the same cycle (Hualpen-IMC Microarchitecture, Section 1).
The unit reset now reaches only flops and the block's own port handshakes.
In the linked variants no path from ``rst_n`` misses (Section 3.7), and the
``hic_port`` endpoints that were limited by it now meet the clock from the
master R channel through ``hic_arb`` (Section 3.6).

The held contexts of ``hic_lock`` (``ctx_waited``) only order the picks of
``hic_mig_copy`` between urgent and background work, so registering them
costs one cycle of priority and no cycle on any transfer. They already leave
``hic_lock`` from a flop, so the unit path was timed against the 900 ps port
budget. The far-tier end lines of ``hic_alloc`` are sums of geometry inputs
that are registered every cycle, so the sums are now registered beside them
from the same inputs and the checks see the same values in the same cycle.
The ``hc_promote_page`` path missed by 0.3 to 5 ps between two port budgets
in those runs, by 76.4 ps in the run of Section 5.4 and by 122.5 ps on this landing's RTL
before the change of Section 5.5, which removed it. In the block it ran from
the promote queue of ``hic_heat``. The
``xj_spare`` path of ``hic_mig`` appeared behind the ``ctx_waited`` path once
that was fixed, and the ``hic_port`` paths appeared in the module-by-module
mapping of this landing.

The spare flag of ``hic_decomp`` only decides whether a background job may
enter the decompressor start register, so ``hic_mig_copy`` now takes it from
a register that is cleared in a cycle with a start (Hualpen-IMC Design
Review, DR-74). With the variant F parameters the unit then meets the clock
with 3 ps of slack (Section 2). ``make synth UNIT=hic_mig`` with the unit
defaults (``FAR_EN=0``) gave 290,601 cells and 47,754 flops and misses by
28 ps, from the ``xo_job`` input through the decompressor output take to
the ``co_ready`` output, between two port budgets. In the block ``xo_job``
leaves ``hic_decomp`` from a flop. No change was made for that path. The ``take_position_reg`` path of ``hic_alloc`` did
not change between its last two runs, and its slack moved with the mapping of
the logic around it. These paths were found too late in the landing for a
change and a further run, and they are listed with the figures measured.

``aq_ready`` of ``hic_alloc`` took the answer of the pending request, whose
empty check compares the refill hint with the pool's end line. A request is
now taken only into an empty request register, so the allocator takes a new
request at most every second cycle (Hualpen-IMC Design Review, DR-72). The
free frame count took a frame taken by the bitmap engine after the engine's
index add and bound checks, and then added the sums of a scan or a pool
growth. Both counts are now formed and the take selects one with an AND-OR,
because Yosys shares two adders that feed one mux. The first run with these
changes, with the unit defaults (``FAR_EN=0``) and a mux in place of the
AND-OR, met the clock with 5 ps, on the same ``ab_bound`` path. The run of
the tables, with ``FAR_EN=1``, meets it with 86 ps. The previous figure of
the unit was not measured again before the change, because the synthesis
slots of the host were taken.

The changes of Section 2.3 removed both ``hic_port`` paths. The worst path then ran
from ``rr_valid`` through the start of a burst from the return lane, the
release of its burst from the ID order list and the successor read of that
list into ``head_of_id``. ``rr_valid`` also selected the 512 bits of the
line data, and its buffer tree took about 320 ps of the path. The line data is now selected by the forwarded
line taken (``fr_taken``), so the tree of ``rr_valid`` drives only the control
path, and the same path then has 20 ps of slack.

5.2 ``hic_arb`` line storage
----------------------------

``hic_arb`` mapped to 108,237 cells and 20,669 flops while every master port
queued 512-bit lines in flop FIFOs just below the 4,096-bit macro threshold
of the RAM wrapper. Each port held a 4-entry staging buffer of fetched host
write data, 2-entry metadata and migration write queues with their data, and
a 4-entry W queue that copied the data of every write again. These four
FIFOs took 66,546 cells of the two ports. Write lines are now held once
(Hualpen-IMC Microarchitecture, Section 5.3). The following table gives
``make synth UNIT=hic_arb`` before and after the change.

===========================  ========  ========
Figure                       Before    After
===========================  ========  ========
Cells                        108,237   58,819
Flops                        20,669    10,069
Standard cell area (um2)     15,567    8,281
``fakeregfile_32x46``        none      26
Worst setup slack (ps)       726       708
Worst hold slack (ps)        38        -35
===========================  ========  ========

The W output FIFOs (8,749 cells a port) and the demand lane queues (1,685
cells a queue, 16 queues) now hold most of the remaining cells.

5.3 ``hic_mig`` copier
----------------------

``hic_mig`` mapped to 312,998 cells on the RTL before this change and
missed the clock on two copier paths. The copier kept every slot and write
tag address, its 64-entry slot queues and the task pages in flops behind
64-way multiplexers, and copied the destination address of each written line
into its write tag. State read by one number a cycle now sits in register
file macros, the slot queues use ``hic_fifo_ram``, the free slot and tag come
from ``hic_prio_enc`` with a running free count, and the copier is split
into four modules (Hualpen-IMC Microarchitecture, Section 8.1, and
Hualpen-IMC Design Review, DR-81 to DR-83). The following table gives
``make synth UNIT=hic_mig SYN_PARAMS=FAR_EN=1`` before the change, after the
split alone, and after the whole change.

===========================  ===========  ===========  ===========
Figure                       Before       Split        After
===========================  ===========  ===========  ===========
Cells of ``hic_mig``         312,998      291,468      256,653
Cells of ``u_copy``          not kept     130,384      95,358
Flops of ``hic_mig``         51,494       47,225       40,684
``fakeregfile_64x64``        24           24           36
Worst setup slack (ps)       -42          -1.8         -7.2
Worst copier slack (ps)      -42          79           97
Worst hold slack (ps)        -35          -35          -35
===========================  ===========  ===========  ===========

The split run still kept the destination addresses, the slot queues and the
task pages in flops. The following table gives the copier paths that missed
3.0 ns and the change made for each.

==========================================  ======  ==========================================  ======
Path                                        Slack   Change                                      After
==========================================  ======  ==========================================  ======
``u_copy.t_rd_next`` through the read pick  -42     lines-left flag per task, pending count     met
into ``u_copy.t_pending``                           steps taken from one-hot grants
``xo_job`` input through the decompressed   -38     compressor take formed from the picks       met
line take to ``co_ready``                           without a decompressed line
``xo_job`` input through the slot           -2.7    both sums formed, the allocation selects    met
allocation into the running free count              one with an AND-OR
==========================================  ======  ==========================================  ======

The third path appeared with the running free count, in the run before the
last. The worst copier paths of the last run are ``xo_job`` into the pending
count (97 ps), ``xo_job`` to ``xo_ready`` (201 ps) and ``co_ctx`` to
``co_ready`` (383 ps). The unit missed the clock only on the
``hc_promote_page`` path of Section 5.1, outside the copier, by 1.8 ps in
the split run and 7.2 ps in the last one, with no change to its logic. The
hold slack of -35 ps is ``dj_entry`` into the entry macros of ``u_dj``.
``u_ctx`` (98,446 cells) and the task table of the copier (48,725) are now
the largest parts, and ``hic_mig`` stays above the aim of 150,000 cells a
unit.

5.4 ``hic_mig`` decompress-only request table
---------------------------------------------

The decompress-only jobs keep their requests by host read tag (Hualpen-IMC
Microarchitecture, Section 7.3). ``make synth UNIT=hic_mig`` with the unit
defaults missed 3.0 ns by 918.8 ps on the RTL before this change, with
-363 ns of total negative slack, from ``xo_line`` through ``hic_mig_dj`` to
``xo_ready``. Each output line was compared with the 128 tags, and a 128-wide
prefix and a priority encoder decided ``xo_ready`` in the same cycle. The
same search missed by 289 ps into the forward FIFO, and the drain search
of an ended job missed by 114 ps from ``job_state`` through the drain pick and
a second 128-wide encoder into ``tag_valid``.

The forward FIFO is now a reply queue of two slots, each holding a line, the
vector of the tags it answers and the index of its lowest tag. The tag search
of an output line ends at the write of the slot, and ``xo_ready`` is the
free-slot flag, so no input of the decompressor output reaches it through
``hic_mig_dj``. A draining job moves all its tags into one slot. The change
adds no cycle, because a line is offered on ``fr_*`` in the cycle after it
leaves the decompressor (Hualpen-IMC Design Review, DR-121).

The index of the lowest tag is encoded when a slot is written, so ``fv_tag``
and ``fr_tag`` leave ``hic_mig_dj`` from a register (DR-122). A tree of pairs
finds the lowest tag in seven mux levels. The pushed vector is encoded with
and without the request that joins in the same cycle, the drain vector is
encoded on its own, and the join and push selects pick the index last. A
take that leaves tags in the head slot loads the index of its next tag, and
a pop loads the index of the second slot, so the head still sends one tag a
cycle. Encoding at the head instead put the 128-wide search between
``u_dj.fq_tags_reg`` and ``fr_tag``, which the linked netlists of both
variants missed by 462 ps (N) and 473 ps (F) into the read completion lanes
of ``hic_port`` (``u_rd1.txn_valid_reg``). The unit runs could not see that
path, because they gave it more than 400 ps of slack against the 900 ps
output budget. With the registered index, the worst path through ``fr_tag``
in the linked variant F of Section 3.6 meets the clock with 605.0 ps, and
variant N was not read for it.

The following table gives ``make synth UNIT=hic_mig_dj`` and ``make synth
UNIT=hic_mig`` with the unit defaults before and after the change. The slack
from the decompressor output is the worst slack of a path that starts at
``xo_valid``, ``xo_job``, ``xo_line`` or ``xo_data``, read with
``report_checks -from`` on the netlist of each run, and the ``fr_tag``
arrival is the latest one through the ``fv_tag`` nets of ``u_dj``, read
with ``report_checks -through``. The ``hic_mig`` run after the change also
holds the grace queues of free records in ``hic_mig_ctx``.

===========================================  ============  ============
Figure                                       Before        After
===========================================  ============  ============
Cells of ``hic_mig_dj``                      28,817        29,086
Flops of ``hic_mig_dj``                      4,742         4,991
Worst setup slack of ``hic_mig_dj`` (ps)     -761.7        347.1
``hic_mig_dj`` from the decompressor (ps)    -761.7        963.4
Cells of ``hic_mig``                         256,632       264,115
Flops of ``hic_mig``                         40,209        41,336
Worst setup slack of ``hic_mig`` (ps)        -918.8        17.2
``hic_mig`` from the decompressor (ps)       -918.8        234.0
``xo_job`` to ``xo_ready`` in ``hic_mig``    -863.4        234.0
``fr_tag`` through ``fv_tag`` (ps)           not read      185.2
===========================================  ============  ============

In ``hic_mig_dj`` alone the worst path runs from ``dj_entry`` through the
merge match of a request and its same-cycle join into the head index
register (347.1 ps). The drain search reaches the same register from
``job_state`` with 864.4 ps. In ``hic_mig`` the worst path from the
decompressor output is ``xo_job`` through the copier's ``xo_drop`` to
``xo_ready`` (234.0 ps), and the unit met 3.0 ns with 17.2 ps in that run, from the
``gp_count`` input through the free pick of ``hic_mig_ctx`` into
``u_ctx.fp_route_reg``. That path missed by 77.4 ps in an earlier run
without the grace queues, and its slack has moved between runs with the
mapping of ``u_ctx``, so it stays the closest path of the unit.

With the variant F parameters (``make synth UNIT=hic_mig
SYN_PARAMS=FAR_EN=1``) the unit mapped to 267,564 cells and 41,777 flops in
that run and missed by 76.4 ps, with -177.7 ps of total negative slack. The worst path is
the ``hc_promote_page`` path of Section 5.1, from the input through the far
promote drop to ``hc_demote_ready`` between two port budgets, and the
``gp_count`` path into ``u_ctx.fp_route_reg`` misses by 50.4 ps. Neither
path passes through ``hic_mig_dj``. The decompressor output meets the clock
there with 271.9 ps (``xo_ready``). ``fr_tag`` arrives through ``fv_tag``
at 159.8 ps, and at 439.8 ps at the latest, from the count of the reply
queue through the select between the copier and the decompress-only jobs. A run of the RTL before the change with the same
parameters, made for the whole-variant timing of Section 3, gave -857.7 ps
on ``xo_ready`` and -45.9 ps on the ``hc_promote_page`` path.

5.5 ``hic_mig`` candidate handshake and grace counts
-----------------------------------------------------

``make synth UNIT=hic_mig SYN_PARAMS=FAR_EN=1`` missed 3.0 ns by 122.5 ps on
the RTL before this change, from ``hc_promote_page`` through the far promote
drop and the context start rules to ``hc_demote_ready``, between two port
budgets. The demote ready also took the drop checks of ``hc_demote_page``
against the INIT and disabled ranges and the ``ps_valid`` input in the same
cycle. Each heat candidate stream now enters a two-entry FIFO in ``hic_mig``,
and both readies are the not-full flags of the FIFOs (Hualpen-IMC
Microarchitecture, Section 7.1, and Hualpen-IMC Design Review, DR-176). The
in2reg path of 2 ps ran from ``gp_frame_count`` through the due compares of
the 32 free records and the free pick into ``u_ctx.fp_route_reg``, and the
grace waits now compare with counts registered one cycle late (DR-177).

The first run of the same target after these two changes met the clock with
227.0 ps, from
``xo_job`` through the select of the task fields, the skip compare and the
trigger compare to ``xo_ready``, and with 263.6 ps in2reg on the same select
into the done arbiter of ``u_copy.u_task``. Each task now forms its drop and
trigger answers from its own output count, because a job gives its lines in
order from line 0, and ``xo_job`` selects one bit of each, so ``xo_line``
no longer reaches ``xo_ready``. Two forms that still compared ``xo_line``
in every task gave 364.0 ps (a 64-way mux of the answers) and 345.0 ps (a
one-hot select) from ``xo_line`` to ``xo_drop`` between two port budgets in
``make synth UNIT=hic_mig_copy_task``, and neither was kept.

The following table gives the worst setup slack of each path group, in
picoseconds, before the changes (Sections 2 and 2.1 of the previous landing)
and after them, with the unit defaults (``FAR_EN=0``), with ``FAR_EN=1`` and
at the reduced sizes of the layout runs, ``make synth UNIT=hic_mig
SYN_PARAMS="FAR_EN=1 CONTEXTS=4 RESERVE=2 TASKS=8 SLOTS=32 DJ_JOBS=2 CTX_W=2
TASK_W=3"``.

=========  ========  ===========  ===========  ===========
Group      Before F  After N      After F      Reduced F
=========  ========  ===========  ===========  ===========
in2out     -122.5    403.4        412.8        604.7
in2reg     2         333.4        340.4        517.0
reg2out    511       754.7        719.9        979.2
reg2reg    611       577.2        558.0        838.4
=========  ========  ===========  ===========  ===========

The worst hold slack is -34.9 ps in the full-size runs and -1.5 ps at the
reduced sizes, where the unit maps to 167,975 cells with 45
``fakeregfile_32x46``. The FIFOs and the registered counts add 130 flops
at full size.

5.6 Earlier landings
--------------------

The first run of ``hic_lock_grace`` missed the clock by 7,424 ps, on its two
epoch counts, which a loop of 192 conditional increments over the finished
tags built as one serial chain. At most five tags finish in a cycle (two read
returns, two write responses and one forwarded line), so the counts are now
taken from those five events. The write counts of ``hic_lock_table`` had the
same form, and each entry is now decremented by the number of the two source
writes of the cycle that name it.

``hic_lock`` then missed the clock by 103 ps on paths from the ``dp_tag``
input, which selected a held request by its tag and added the line to its
frame in the same cycle to form ``dq_addr``. Each lane now forms both frame
addresses (entry frame and redirect destination, each plus the managed base)
in parallel with the dispatch decision, and the outcome only selects one of
the two sums. In this landing no ``dq_addr`` path is among the failing ones.

The second synthesis of ``hic_mcache`` missed the clock by 97 ps on the path
from the park list to ``mc_idle``. The idle flag compared the occupancy
count of the 32 park entries with zero, and the count was built as a chain
of adders. The flag now takes the OR of the occupied bits, and the unit meets
the clock with 104 ps on the same path.

The first synthesis of the two-slot ``hic_comp`` engine missed the clock by
1,222 ps on the parse loop of ``hic_comp_parse``: from the candidate row
macros through the first link choice and the second, which started where the
first match ended, back to the candidate row address (4,122 ps against
2,900 ps). The window is now scanned for links without the cursor, by two
log-depth scans, and the cursor only selects one of eight results
(Hualpen-IMC Microarchitecture, Section 8.2). The following table gives the
loops of one engine after the change, timed with ``report_checks`` on the
netlist of ``make synth UNIT=hic_comp``.

==================================  =========  =======
Loop                                Arrival    Slack
==================================  =========  =======
candidate rows to candidate rows    1,692      1,208
history to history                  1,992      909
candidate rows to history           1,803      1,097
==================================  =========  =======

The first synthesis of ``hic_port`` missed 3.0 ns by 238 ps, on a serial OR
chain inside the round-robin pick of the next of 64 read transactions. The
arbiter now finds the lowest request with log-depth prefix ORs. A later build
missed by 51 ps through the forwarded-line mux into the per-ID order list,
which a tail bit per entry replaced. The first ``hic_decomp`` build missed by
632 ps on the replication offset of short matches, which now has a pipeline
stage of its own. The first ``hic_alloc`` build missed by 864 ps until its
geometry inputs and two internal paths were registered, and the first
``hic_mig_cmd`` build missed by 20 ps on an input-to-output path to
``wm_addr``, which is now registered.

6 Hold slack before placement
=============================

Before placement the worst hold slack is -35 ps in ``hic_port`` (host write
data from the input ports into the write buffer macros), -35 ps in ``hic_mig``
and in ``hic_arb`` (``mw_data`` into the metadata line buffer macros), -21 ps
in ``hic_lock`` (``dp_entry`` into the job queue register files), -34 ps in
``hic_far`` (``m_far_rdata`` into the low-half line macros), -14 ps in ``hic_alloc``
(``cfg_cbmp_base`` into a flop) and -2 ps in ``hic_mcache``. Each runs
against the 50 ps minimum input delay with an ideal clock, and they have to
be closed by the hold repair of the layout flow, which has not been run.
