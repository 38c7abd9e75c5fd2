===============================
Hualpen-IMC Microarchitecture
===============================

1 Structure
===========

The block runs on one clock, ``clk``, with one synchronous active-low reset,
``rst_n``. ``hic_top_n`` and ``hic_top_f`` instantiate ``hic_core``, which
holds every unit. Widths, field positions and codes used by more than one unit
are defined once in ``rtl/hic_defs.vh``, and every unit includes it.

The following table lists the units and the role of each.

======================  ===========================================================
Unit                    Role
======================  ===========================================================
``hic_port``            host AXI4 slave ports, line split, hazard table, data buffers
``hic_mcache``          metadata cache, four bank pipelines, miss handlers, SECDED
``hic_lock``            post-lookup dispatch, lock table, grace-period counters
``hic_arb``             downstream classes onto ``m0_`` and ``m1_``
``hic_cfg``             APB registers, error log, counters
``hic_mig``             migration engine and command execution (later)
``hic_comp``            LZ4 compressors (later)
``hic_decomp``          LZ4 decompressors (later)
``hic_alloc``           chunk and frame pools (later)
``hic_heat``            access sampling and candidate queues (later)
``hic_far``             far master port, variant F (later)
======================  ===========================================================

All inter-unit handshakes are valid/ready unless a table says otherwise. A
transfer happens in a cycle where both are high. Valid never depends
combinationally on ready. Lanes marked *no ready* are always accepted, and the
sender guarantees that the receiver has room.

Vectors of lanes are flattened with lane 0 in the least significant bits, so
lane ``i`` of a field of width ``W`` is ``field[i*W +: W]``.

2 Common modules
================

The following table lists the common modules.

========================  ============================================================
Module                    Behaviour
========================  ============================================================
``hic_fifo``              synchronous FIFO, parameters ``WIDTH`` and ``DEPTH``;
                          ``push``, ``push_data``, ``full``, ``pop``, ``pop_data``,
                          ``empty``, ``count``; data out is the head (first-word
                          fall-through); push when full and pop when empty are
                          assertion failures
``hic_rr_arb``            round-robin arbiter, parameter ``N``; ``req[N-1:0]``,
                          ``advance`` (move the pointer past the grant), ``grant``
                          one-hot, combinational from ``req`` and the pointer
``hic_secded_enc``        (64,57) encoder, ``data[56:0]`` to ``codeword[63:0]``
``hic_secded_dec``        (64,57) decoder, ``codeword[63:0]`` to ``data[56:0]``
                          (corrected), ``syndrome[6:0]``, ``single_error``, ``double_error``
``hic_entry_enc``         four encoders, 228-bit payload to 256-bit entry
``hic_entry_dec``         four decoders, entry to corrected payload, ``any_error``,
                          ``single_error``, ``double_error``, and ``raw_payload`` (no correction)
``hic_ram_sp``            single-port RAM, ``en``, ``we``, ``addr``, ``wdata``,
                          ``rdata`` one cycle after a read
``hic_ram_1r1w``          one read and one write port, ``wen``, ``waddr``, ``wdata``,
                          ``ren``, ``raddr``, ``rdata`` one cycle after a read
========================  ============================================================

RAM read data is valid only in the cycle after the read, and it is undefined
after a read of an address that is written in the same cycle, so the caller
forwards. Neither wrapper has a write mask. Arrays of more than 4,096 bits are
tiled from the ASAP7 fakeram and fakeregfile macros listed in the layout flow
notes, and smaller ones are flops. The simulation models of the macros are in
``rtl/macro/`` and are never synthesised.

The SECDED codeword places the overall parity in bit 0 and Hamming position
``i`` in bit ``i`` for ``i`` from 1 to 63. Check bits sit at positions 1, 2, 4,
8, 16 and 32, and data bit ``k`` goes to the ``k``-th remaining position in
ascending order. A codeword of all zeros is valid and carries all-zero data.

3 Host port
===========

3.1 Bursts and lines
--------------------

Each host port has a read channel and a write channel. A read channel holds
64 bursts and a read buffer of 64 line slots. A write channel holds 32 bursts
and a write buffer of 32 line slots. An accepted burst waits in an 8-entry
queue of its channel until it can present its lines, and ``AxREADY`` is held
low while that queue is full.

A W beat is accepted only when the AW of its burst has been accepted and a
write buffer slot is free. A write line is presented only after its data is
in the write buffer, so downstream never waits for host write data. On an
idle port the AR handshake is in cycle 0 and ``lq_valid`` of the first line
is high in cycle 1.

3.2 Hazard table
----------------

The hazard table holds one entry per accepted burst, 128 read entries and 64
write entries for both ports together. A new burst is compared in its
acceptance cycle against every live entry and against the other bursts
accepted in the same cycle, taken in the order port 0 write, port 0 read,
port 1 write, port 1 read. Two bursts conflict when bits [11:0] of their page
numbers match and their line ranges overlap, and at least one of them is a
write. The compare uses the low page bits only, so bursts to different pages
can conflict and wait without need.

Each new burst keeps a wait vector of the older entries it conflicts with,
and it presents its lines only when the vector is clear. An entry is released
one cycle after every line of its burst has completed. The hazard table has
already ordered every line that reaches the cache, so the cache and every unit
after it may reorder lines freely.

3.3 Responses
-------------

Responses of one ID keep their order through per-ID linked lists held in
flops, one list per port and direction. A read burst starts returning only
when all its lines have data, and its beats then go back to back. A returning
line that is next in order bypasses the read buffer into the R register.

3.4 Lookup interface
--------------------

``hic_port`` presents four lookup streams, one read and one write stream for
each host port. Stream 0 is port 0 reads, 1 is port 0 writes, 2 is port 1
reads and 3 is port 1 writes.

The following table gives the lookup request interface (``hic_port`` to
``hic_mcache``).

=====================  =====  ==========================================================
Signal                 Width  Meaning
=====================  =====  ==========================================================
``lq_valid``           4      request valid, registered in ``hic_port``
``lq_ready``           4      accepted this cycle, combinational from the bank arbiter
``lq_line``            4x34   host line address, ``addr[39:6]``
``lq_tag``             4x8    ``{port, write, slot[5:0]}``, a write slot uses bits 4:0
=====================  =====  ==========================================================

4 Metadata cache
================

4.1 Bank pipeline
-----------------

The cache has four banks of 128 sets of eight ways. Each bank pipeline has
three stages, as in the following table. A hit dispatches two cycles after
its ``lq`` handshake.

=====  =============================================================
Cycle  Stage
=====  =============================================================
1      arbitration between the lookup streams and replays, tag read
2      tag compare, victim choice, data read
3      SECDED check and dispatch
=====  =============================================================

In the dispatch stage ``hic_mcache`` presents the entry read from its data
SRAM together with the result of the syndrome check, and ``hic_lock`` routes
the request in the same cycle. The payload is taken from the raw codeword
without correction. A nonzero syndrome drops ``dp_valid``, and the cache
corrects the entry, writes it back and replays the request itself.

The tag row of a set holds eight 19-bit tags (152 bits). The tags of a bank
are placed in three fakeram7_128x64 macros and the entries in four
fakeram7_256x256 macros.

4.2 Misses and fills
--------------------

A miss is parked in a 32-slot park buffer shared by the banks, and it joins
the fill of its table line or starts one in a free miss handler. New lookups
stop 8 slots below full, so every bank finds a free park slot in any cycle.
The victim way is chosen and reserved when the miss starts its fill, and the
replacement order prefers an invalid way, then a clean way not recently used.

A fill takes two bank slots. The tag row is read in the first, and the whole
row is written back with the new tag from stage 2 in the second, in which
stage 1 admits nothing. A tag read therefore never falls in the cycle of a tag
write, and a request that compared its tags before the write misses and
replays from the park buffer. Every request parked on a fill replays when the
fill is written. If the entry has been evicted again by then, the request
misses and waits for the next fill. Parked requests also wake on a slow timer,
so a request never waits for a fill event that it missed.

4.3 Write-back buffer
---------------------

The write-back buffer holds up to 16 entries, pinned ones included. An entry
whose write-back retry has failed stays in the buffer as a pinned entry, and
its write-back is retried every 1,024 cycles until it succeeds.

4.4 Dispatch interface
----------------------

The following table gives the dispatch interface (``hic_mcache`` to
``hic_lock``), one lane per bank, *no ready*.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``dp_valid``        4        a looked-up request leaves the bank pipeline
``dp_tag``          4x8      request tag
``dp_line``         4x34     host line address
``dp_kind``         4x2      ``HIC_LK_OK``, ``HIC_LK_UNCORR``, ``HIC_LK_FILL_ERR``,
                             ``HIC_LK_PINNED``
``dp_entry``        4x228    entry payload (raw, valid when ``dp_kind`` is OK)
``dp_ready``        4        from ``hic_lock``, while low the bank admits no new request
==================  =======  ==============================================================

``dp_ready`` is admission control, not a stall. A bank holds at most three
requests in its pipeline, so ``hic_lock`` keeps ``dp_ready`` high only while it
can take four more dispatches on that lane.

4.5 Demand dispatch
-------------------

``hic_lock`` decodes the state and forms the DRAM line address of a near page
as ``{cfg_mgd_base + frame, line[5:0]}``. Its outputs are registered at the end
of the dispatch cycle.

The following table gives the demand queue interface (``hic_lock`` to
``hic_arb``), one lane per bank, *no ready*.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``dq_valid``        4        demand access
``dq_write``        4        write
``dq_addr``         4x34     DRAM line address
``dq_tag``          4x8      request tag, becomes the downstream ID
``dq_ready``        4        from ``hic_arb``, Section 5.1
==================  =======  ==============================================================

The following table gives the completion interface (``hic_lock`` to
``hic_port``) for requests that finish without a DRAM access, one lane per bank,
*no ready*.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``pc_valid``        4        the line completes
``pc_tag``          4x8      request tag
``pc_resp``         4x2      AXI response of the line
``pc_zero``         4        read data is all zeros
==================  =======  ==============================================================

5 Downstream
============

5.1 Queues and credits
----------------------

``hic_arb`` turns a demand tag into the downstream ID ``{1'b0, port, slot}``,
so each response routes back without search. The master port of a line is
``^(addr & 34'h0_0000_0041)``, the XOR of DRAM line address bits 0 and 6.

Each demand lane feeds four 8-entry queues, one per master port and
direction. ``dq_ready`` of a lane is high when each of its four queues has at
least 5 free entries. Each master port keeps the credits of the following
table, one per transaction in flight. The rest of each pool is shared, and
demand has no reserve.

=========  =====  =================  ==================
Direction  Total  Metadata reserve   Migration reserve
=========  =====  =================  ==================
read       64     4                  4
write      48     4                  4
=========  =====  =================  ==================

5.2 Issue order
---------------

The AR and AW channels of each master port have a 2-bit issue position
counter that advances on every issue. Position 3 belongs to metadata and
position 1 to migration. The owner of a position wins it when it has a
request and a credit. Otherwise demand goes first, then metadata, then
migration. A metadata request with a credit is therefore granted within four
issues on its channel.

Write data is fetched from ``hic_port`` into a 4-entry staging buffer per
master port. An AW and its W enter the output register and a 4-entry W queue
together, so W follows AW order, and a W beat may be valid in the same cycle
as its AW.

5.3 Returns
-----------

The following table gives the return interfaces (``hic_arb`` to ``hic_port``),
one lane per host port, *no ready*. The read return is combinational from the
master R channel, so ``hic_port`` can bypass its read buffer. ``hic_arb``
serialises returns of both master ports to one destination (a host port or
the metadata cache) with ``m*_rready`` and ``m*_bready``, and the two master
ports alternate priority.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``rr_valid``        2        read line returns
``rr_slot``         2x6      read slot
``rr_data``         2x512    line data
``rr_resp``         2x2      AXI response
``br_valid``        2        write line completes downstream
``br_slot``         2x5      write slot
``br_resp``         2x2      AXI response
==================  =======  ==============================================================

The following table gives the write data fetch interface (``hic_arb`` to
``hic_port``), one lane per host port, *no ready*. Data and strobes come from
the write buffer one cycle after the request.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``wd_req``          2        read the write buffer
``wd_slot``         2x5      write slot
``wd_data``         2x512    data, one cycle after ``wd_req``
``wd_strb``         2x64     strobes, one cycle after ``wd_req``
==================  =======  ==============================================================

5.4 Metadata interface
----------------------

The following table gives the metadata interface (``hic_mcache`` to
``hic_arb``). Requests are valid/ready, and responses have *no ready*.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``mr_valid``        1        metadata line read
``mr_ready``        1        accepted
``mr_addr``         34       DRAM line address
``mr_src``          6        source, echoed in the response
``mw_valid``        1        metadata line write
``mw_ready``        1        accepted
``mw_addr``         34       DRAM line address
``mw_src``          6        source, echoed in the response
``mw_data``         512      data
``mw_strb``         64       strobes (an entry write sets 32 of them)
``mrr_valid``       1        read response
``mrr_src``         6        source
``mrr_data``        512      data
``mrr_resp``        2        AXI response
``mbr_valid``       1        write response
``mbr_src``         6        source
``mbr_resp``        2        AXI response
==================  =======  ==============================================================

Sources 0 to 15 are miss handlers and 16 to 31 are write-back buffer entries.
Sources 32 to 63 are kept for the allocator's bitmap engine.

6 Configuration, events and errors
==================================

The following table gives the configuration that ``hic_cfg`` drives. Geometry
registers are writable only until ``ENABLE`` is first set after reset, so units
treat them as constant while traffic runs.

===================  =====  =============================================================
Signal               Width  Meaning
===================  =====  =============================================================
``cfg_enable``       1      host requests are served
``cfg_host_pages``   28     pages at or above it are decode errors
``cfg_tt_base``      28     translation table base, ``addr[39:12]``
``cfg_mgd_base``     28     managed region base, ``addr[39:12]``
===================  =====  =============================================================

Each of ``hic_port``, ``hic_mcache`` and ``hic_lock`` reports errors on one
lane, ``err_valid`` and ``err_rec`` (``HIC_ERR_W`` bits, fields ``HIC_ERR_*``),
*no ready*, at most one record a cycle. A unit with more than one error in a
cycle reports one and counts the rest on ``err_drop``. At ``hic_cfg``,
``err_drop`` is the number of records dropped in that cycle, 3 bits wide
(parameter ``ERR_DROP_W``). ``hic_port`` and ``hic_lock`` drive a 3-bit count.
``hic_mcache`` drives a 1-bit pulse, one per dropped record, at most one a
cycle, and keeps the rest as a backlog.

``hic_cfg`` holds one record per lane and drains the three lanes round robin
into its 16-record FIFO. A record that arrives while the holding register of
its lane is still full, or that is granted while the FIFO is full, is dropped
and counted with the error log overflow.

Event counters are fed by increments per cycle. The following table lists
them.

=========================  =====  ==================  ========================================
Signal                     Width  Source              Counts
=========================  =====  ==================  ========================================
``ev_rd_lines``            2      ``hic_port``        read lines returned to the host
``ev_wr_lines``            2      ``hic_port``        write lines completed to the host
``ev_host_err``            2      ``hic_port``        bursts answered with an error by the port
``ev_meta_hit``            3      ``hic_mcache``      demand lookups that hit
``ev_meta_miss``           3      ``hic_mcache``      demand lookups that missed
``ev_meta_wb``             1      ``hic_mcache``      entry write-backs issued
``ev_ecc_corr``            1      ``hic_mcache``      single-bit errors corrected
``ev_ecc_uncorr``          1      ``hic_mcache``      double-bit errors detected
``ev_zero_rd``             3      ``hic_lock``        zero-page reads completed
``ev_err_page``            3      ``hic_lock``        accesses to pages in the error state
=========================  =====  ==================  ========================================

``hic_port`` drives ``port_idle`` (no accepted request outstanding) and
``hic_mcache`` drives ``mc_idle`` (no miss handler or write-back busy, and no
pinned entry waiting for its retry). ``STATUS.IDLE`` is the AND of the two.

7 Lock table and migrations
===========================

The lock table, the migration engine and the table walker are not built in
this landing. When they are, the bank pipeline and the lock table follow the
rules below, which the protocol models check (Hualpen-IMC Protocol Models,
Section 8).

Every operation that reads or changes entry or lock state resolves in the
dispatch stage. An entry write, a lock install or a lock release made there is
forwarded to the operation one stage behind, in the compare stage, so two
operations on one page never both act on the old state.

A heat update or a demote lock acquisition that misses, or that finds the page
changed, is dropped. A commit that misses is parked and replays, and a commit
whose entry was evicted fills it first.

A location is returned to its pool only after a grace period that began after
the event that unpublished it (a commit, or the abort of a promote whose frame
may have received redirected requests). The grace period ends when every
demand access dispatched before it began has completed. A copy from a frame
(demote, demote to far and frame compact) also waits for a grace period after
it takes its lock and before its first copy read, so that writes dispatched
before the lock have reached the frame.
