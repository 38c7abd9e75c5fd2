===============================
Hualpen-IMC Microarchitecture
===============================

1 Structure
===========

The block runs on one clock, ``clk``, with one synchronous active-low reset,
``rst_n``. ``hic_top_n`` and ``hic_top_f`` instantiate ``hic_core``, which
holds every unit. Widths, field positions and codes used by more than one unit
are defined once in ``rtl/hic_defs.vh``, and every unit includes it.

The following table lists the units and the source file of each.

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
                          (corrected), ``syndrome[6:0]``, ``single``, ``double``
``hic_entry_enc``         four encoders, 228-bit payload to 256-bit entry
``hic_entry_dec``         four decoders, entry to corrected payload, ``any_error``,
                          ``single``, ``double``, and ``raw_payload`` (no correction)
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

3 Host requests into the metadata cache
=======================================

``hic_port`` presents four lookup streams, one read and one write stream for
each host port. Stream 0 is port 0 reads, 1 is port 0 writes, 2 is port 1 reads
and 3 is port 1 writes. A write line is presented only after its write data is
in the write buffer, so downstream never waits for host write data.

The following table gives the lookup request interface (``hic_port`` to
``hic_mcache``).

=====================  =====  ==========================================================
Signal                 Width  Meaning
=====================  =====  ==========================================================
``lq_valid``           4      request valid, registered in ``hic_port``
``lq_ready``           4      accepted this cycle, combinational from the bank arbiter
``lq_line``            4x34   host line address, ``addr[39:6]``
``lq_tag``             4x8    ``{port, write, slot[5:0]}``; a write slot uses bits 4:0
=====================  =====  ==========================================================

The hazard table in ``hic_port`` has already ordered every line that reaches
the cache, so the cache and everything after it may reorder lines freely.

4 Dispatch
==========

Each bank pipeline has three stages: tag read (cycle 1), tag compare and data
read (cycle 2) and dispatch (cycle 3). In the dispatch stage ``hic_mcache``
presents the entry read from its data SRAM together with the result of the
syndrome check, and ``hic_lock`` routes the request in the same cycle. The
payload is taken from the raw codeword without correction. A nonzero syndrome
drops ``dp_valid``, and the cache corrects the entry, writes it back and
replays the request itself.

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
``dp_ready``        4        from ``hic_lock``; while low the bank admits no new request
==================  =======  ==============================================================

``dp_ready`` is admission control, not a stall. A bank holds at most three
requests in its pipeline, so ``hic_lock`` keeps ``dp_ready`` high only while it
can take four more dispatches on that lane.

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
``dq_ready``        4        from ``hic_arb``; high while the lane can take four more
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

``hic_arb`` turns a demand tag into the downstream ID ``{1'b0, port, slot}``,
so each response routes back without search. The master port of a line is
``^(addr & 34'h0_0000_0041)``, the XOR of DRAM line address bits 0 and 6.

The following table gives the return interfaces (``hic_arb`` to ``hic_port``),
one lane per host port, *no ready*. The read return is combinational from the
master R channel, so ``hic_port`` can bypass its read buffer. ``hic_arb``
serialises returns of both master ports to one host port with ``m*_rready`` and
``m*_bready``.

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
cycle reports one and pulses ``err_drop`` for the rest, and ``hic_cfg`` counts
drops with the error log overflow.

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
``hic_mcache`` drives ``mc_idle`` (no miss handler or write-back busy).
