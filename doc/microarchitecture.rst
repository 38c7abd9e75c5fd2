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
``hic_comp``            LZ4 compressors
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

``rst_n`` drives one reset gate (``hic_reset``) for each unit and one for the
glue logic of ``hic_core``, and each unit takes its reset from its own gate.
The gate is ``rst_n`` ANDed with a register that holds ``rst_n`` of the
previous cycle, so a unit enters reset in the cycle in which ``rst_n`` goes
low and is released in the cycle after ``rst_n`` is first sampled high, which is
the first cycle in which a port may accept a transfer (Hualpen-IMC
Interface Specification, HIC-RST-03). Each gate drives the reset net of one
unit, so the net of ``rst_n`` itself has few loads.

A unit's gated reset reaches only the synchronous reset of its flops and the
valid and ready outputs of the block's own ports, which it holds low. Valids
and readies between units carry no reset term. Every unit is reset at the
same edges, so a valid that is still high in the first cycle of reset meets a
receiver that is reset at that edge, and from the second edge on every such
valid comes from a reset flop. RAM contents and flops without a reset can
take a write in that first cycle, and none of them is read as valid after
reset.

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
                          ``ren``, ``raddr``, ``rdata`` one cycle after a read;
                          ``FLOP_LIMIT`` sets the largest array kept in flops
``hic_fifo_ram``          ``hic_fifo`` with its entries in a ``hic_ram_1r1w`` macro
                          and the two oldest in a head buffer of flops; ``empty``
                          is low only while the head is visible, so an entry can
                          be counted a cycle before it can be popped
``hic_prio_enc``          lowest set bit of ``in`` as ``index``, and ``found``;
                          with ``ONE_HOT`` set, the index of a one-hot vector
``hic_reset``             reset gate of one unit, ``unit_rst_n`` falls with ``rst_n``
                          and rises one cycle after it
========================  ============================================================

RAM read data is valid only in the cycle after the read, and it is undefined
after a read of an address that is written in the same cycle, so the caller
forwards. Neither wrapper has a write mask. Arrays of more than 4,096 bits are
tiled from the ASAP7 fakeram and fakeregfile macros listed in the layout flow
notes, and smaller ones are flops unless ``FLOP_LIMIT`` is lowered.
``hic_fifo_ram`` passes a push straight to its head buffer while its macro
holds nothing, so an entry is visible in the cycle after its push, as in
``hic_fifo``. An entry that went through the macro is visible two cycles
after its push. The simulation models of the macros are in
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
and a write buffer of 32 line slots. An accepted read burst that is clear of
the hazard table waits in an 8-entry queue until it can present its lines,
and ``arready`` is held low while that queue is full. A burst that waits for
an older burst to the same lines waits in one of 8 hazard places of its
channel instead (Section 3.2), and ``AxREADY`` is held low while every place
is taken, whether or not the new burst needs one, which keeps the ready off
the hazard compare.

A W beat is accepted only when the AW of its burst has been accepted and a
write buffer slot is free. A write line is presented only after its data is
in the write buffer, so downstream never waits for host write data. Each
slot keeps its line offset, full-strobe flag and burst, and a round-robin
arbiter over the slots presents the lines whose bursts are clear, so a line
of one burst can go ahead of an older burst's line and the lines of a burst
need not leave in beat order. On an idle port the AR handshake is in cycle 0
and ``lq_valid`` of the first line is high in cycle 1.

Line data is written once, into the read or write buffer of its channel, and
the channel's queues carry slot and burst indices. State that is read only by
index is kept in register files. These are the host line of every slot, kept
for the record of a failed line, and the page of every write burst, which is
read when its line is presented and read again in every cycle that the lookup
is held. A write line therefore enters the lookup stream as its slot, its
burst and its offset in the page.

Each channel counts the completions of its lines in one module for both
directions (``hic_port_cpl``). Every completion lane is decoded to one bit
per burst, each burst adds its bits to a count of lines left, and a burst is
released from the hazard table in the cycle after its count reaches zero.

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

A burst whose vector is not clear at its acceptance keeps it in a hazard
place, one of 8 a channel, and other bursts pass it. A write place is freed
in the cycle after its vector clears, and the burst's buffered lines become
eligible at once. A read place joins the tail of the read queue in a cycle
in which no AR is taken, so the queue has one push a cycle. Read bursts of
one ID present their lines in acceptance order, because a burst that took
line slots ahead of an older burst of its ID could not answer before it and
could leave it no slot. A read burst that arrives while a place holds a
burst of its ID therefore takes a place too, with a vector of the older
places of its ID, and leaves only once they have left. Write bursts answer
through their ID lists whatever order their lines complete in and free
their slots at the line completions, so they need no such rule.

3.3 Responses
-------------

Responses of one ID keep their order through per-ID linked lists held in
flops, one list per port and direction. A read burst that heads its ID list
and whose first line has data is picked round robin into a pick register, and
it is served from there in a later cycle, so the round robin over 64 bursts
and the reads of the burst tables fall in different cycles. The next burst of
the ID being served may be picked before it heads its list, and it is served
only after the burst ahead of it has sent its last beat, so bursts of one ID
still leave back to back. A burst leaves its ID list one cycle after its last
beat, which keeps the list update off a downstream return in the same cycle,
and its entry is not given to a new burst in that cycle. The beats of a
burst then leave one after another, each once its line has data, and no
other burst's beat goes between them. A returning line that is next in order
bypasses the read buffer into the R register, which is how the first line of
a burst on an idle port reaches the host.

A read burst is picked only once its last line has a slot, so that the
slot of every next beat is known when a beat leaves. A burst of more lines
than ``RD_SLOTS`` is the exception, because it can only get its later slots
from its own beats. It is picked once its first line has data, and a beat
whose next line has no slot yet stops the response engine until the split
binds that line. The burst is then the head of the split queue, so its newest
slot is ``previous_slot_reg`` and the next line bound is its own. At the
default ``RD_SLOTS`` no burst is that long, and the rule costs nothing.

A beat read from the read buffer waits at the buffer output until the R
register takes it. Because RAM data is only valid in the cycle after its
read, a beat that cannot move on is read again in every cycle, and its slot
is freed only when it moves into the R register.

A write burst whose lines have all completed and which heads its ID list is
picked for the B register round robin. A burst finished by a far completion
(``fb_*``) is picked ahead of the round robin in the next cycle instead, held
in one register, because at most one far completion arrives a cycle. A burst
there that does not head its ID list leaves the register and waits for the
round robin. The far B of a burst's last line therefore reaches the host B
handshake 3 cycles after the ``m_far_`` handshake while ``BREADY`` is high
(Interface Specification, HIC-PRF-06).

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
1      arbitration of the stage 1 slot, tag read
2      tag compare, victim choice, data read, lock compare (``cq_*``)
3      SECDED check and dispatch
=====  =============================================================

Stage 1 gives its slot to one owner a cycle, in the order of the following
table. Owners 5 to 7 are taken only while ``dp_ready`` is high, and a lookup
and a replay of ``lr_*`` only while the admission limit of Section 4.2 allows.

=====  ==========================  ==================================================
Order  Owner                       Notes
=====  ==========================  ==================================================
1      entry write of ``dw_*``     the data RAM of the next cycle is the write's
2      write queue                 corrected and error entries
3      fill                        takes this slot and the next one (Section 4.2)
4      operation retry slot        an operation that could not finish, once woken
5      ``lr_*`` replay             held requests go ahead of new lookups
6      round robin                 park buffer replay, the four lookup streams,
                                   ``mo_*`` and the steps of a range command
7      ``ho_*`` heat update        only when no other owner wants the slot
=====  ==========================  ==================================================

In the dispatch stage ``hic_mcache`` presents the entry read from its data
SRAM together with the result of the syndrome check, and ``hic_lock`` routes
the request in the same cycle. The payload of a host request is taken from
the raw codeword without correction. A nonzero syndrome drops ``dp_valid``,
and the cache corrects the entry, writes it back and replays the request
itself. An operation is given the corrected payload instead, because
``hic_lock`` forms no address from it.

The tag row of a set holds eight 19-bit tags (152 bits). The tags of a bank
are placed in three fakeram7_128x64 macros and the entries in four
fakeram7_256x256 macros. The valid, dirty, pinned and recently used flags of
each way are flops. Stage 2 reads the flags of its set, and the row moves on
to stage 3 with the updates of that cycle applied, so the flags have one
read port for the pipeline and one for the flush walker. The fill data of
the miss handlers and the payloads of the write-back buffer are held in
fakeregfile_32x46 macros (six and five).

4.2 Misses and fills
--------------------

A missing host request is parked in a 32-slot park buffer shared by the
banks, and it joins the fill of its table line or starts one in a free miss
handler. Lookups and ``lr_*`` replays stop 8 slots below full, so every bank
finds a free park slot in any cycle. The victim way is chosen and reserved
when the miss starts its fill, and the replacement order prefers an invalid
way, then a clean way not recently used. A written fill stays out of the
victim choice until a host line, ACQUIRE or COMMIT of its page hits it (a
heat update does not count), so a waiter that replays after a fill always
finds its entry. Each way has a protect flag for this, set by the fill and
cleared by that hit, an invalidation or a pin. To bound the hold when no
waiter comes back, each set has an age flag that a fill clears and a
1,024-cycle tick sets, and a tick that finds it set clears the protect flags
of the set. A fill is therefore protected for 1,024 to 2,047 cycles unless
it is used. A miss also waits while the
write-back buffer holds either entry of its table line, so no fill reads a
DRAM line with a write-back in flight. A pinned neighbour entry is the
exception, because its retries may never succeed.

A dirty victim goes to the write-back buffer in the cycle that its miss
starts the fill, so the write of the old entry and the read of the new one
are in DRAM together. The victim way is invalidated at once and stays
reserved for the fill. The miss handler holds the fill data until the
victim's write-back answers, and only then writes it into the way, so the
old entry reaches DRAM before its way is reused (HIC-MD-07). If the retry of
that write-back also fails, the victim returns to its way, pinned and in the
error state, as any cached entry does after two failed write-backs
(HIC-MD-05). The held fill is then dropped without being written, and the
requests parked on it replay and choose another victim. A miss with a dirty
victim therefore costs one DRAM round trip when its write-back succeeds.

A fill takes two bank slots. The tag row is read in the first, and the whole
row is written back with the new tag from stage 2 in the second, in which
stage 1 admits nothing. A tag read therefore never falls in the cycle of a tag
write, and a request that compared its tags before the write misses and
replays from the park buffer. Every request parked on a fill replays when the
fill is written. If the entry has been evicted again by then, the request
misses and waits for the next fill.

A parked request waits for a wake-up only when an event will end its wait.
The following table gives the waits and their events. A request that finds
no write queue or buffer slot for its victim has no such event, so it
replays at once instead of waiting.

=======================================================  ==========================================
Wait                                                     Event that wakes it
=======================================================  ==========================================
fill of its own page in flight                           that fill written, or failed
no free miss handler                                     any fill written or failed
no replaceable way (all pinned, reserved or protected)   any fill, any write-back response, the
                                                         use of a protected fill, or the age tick
victim way, or its table line, in the write-back buffer  any write-back response, or a pin
=======================================================  ==========================================

4.3 Write-back buffer
---------------------

The write-back buffer holds up to 16 entries, pinned ones included. An entry
whose write-back retry has failed stays in the buffer as a pinned entry, and
its write-back is retried every 1,024 cycles until it succeeds. An entry
written by ``dw_*`` while its write-back is in flight keeps its dirty flag
when that write-back completes, because the buffer holds the older payload.
An INIT entry has no cached way, so its completion changes no way state.
When its retry fails, it stays in the buffer, pinned and in the error state,
and a lookup or operation of its page is dispatched with an entry whose state
is ERROR instead of waiting for it.

When every buffer entry is pinned, no entry frees until DRAM accepts a
write-back again, so nothing waits for one. A miss whose victim would be
dirty replays if a clean way has appeared and otherwise dispatches with
``dp_kind`` PINNED (a host line answers SLVERR with ``HIC_EC_PINNED``). An
INIT or FLUSH step that needs an entry raises the command error and is
dropped, and the way keeps its dirty entry. A dirty copy with a double error
cannot be made a pinned error entry then, so its lines and operations
dispatch as UNCORR with a record and the copy stays as it is.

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

4.6 Bank operations
-------------------

The operations of Section 7.2 enter stage 1 from ``mo_*`` and ``ho_*`` and
reach ``hic_lock`` on the dispatch lane with ``dp_op``, ``dp_ctx``,
``dp_mkind`` and ``dp_new``. The cache decides them as in the following
table, and ``hic_lock`` decides everything else.

===============  =============================================  ==============================================
Operation        Entry cached                                   Entry not cached
===============  =============================================  ==============================================
``ACQUIRE``,     dispatched with the entry                      fill started or joined, dispatched with
``COMMIT``                                                      ``dp_miss``, ``fe_*`` names the page later
``RELEASE``      dispatched                                     dispatched, no fill
``HEAT``         dispatched with the entry                      dropped, no fill, no dispatch
===============  =============================================  ==============================================

A miss in a set with every way pinned dispatches with ``dp_kind`` PINNED. An
``ACQUIRE`` or ``COMMIT`` that can start no fill yet (no handler, or no
buffer entry for its dirty victim) waits in a one-entry retry slot of its
bank and enters again when woken, as a parked request does. One that finds
its set pinned except for protected ways dispatches with PINNED instead,
because the operations those fills belong to cannot enter while it holds
the slot. While the slot or
the pipeline holds such an operation, the bank takes no other ``mo_*``
operation and no command step, so one slot is enough. ``fe_valid`` is also
raised for a fill that failed, so that the operations that joined it issue
again.

``dw_valid`` arrives in the cycle after the dispatch that it follows. It
takes the stage 1 slot of that cycle, so its data RAM write falls in the next
cycle, when no read is under way. The way is marked dirty at once. Until the
write reaches the RAM, ``dw_entry`` replaces the read data of any operation
in stage 3 of the same set and way, first from the lane itself and one cycle
later from its holding register, and an older queued write of that way
takes the new payload. A victim written in the same cycle counts as dirty.
An entry write costs one stage 1 slot and no pipeline stage, so a hit still
dispatches two cycles after its handshake. Entry writes follow operations
only, and the near-page traffic of the latency and throughput targets makes
none.

4.7 Range commands
------------------

``mc_cmd_*`` of Section 7.2 starts one command at a time. INIT sends one step
a cycle, page by page, into the bank of each page. A step drops the cached
copy of its page and places an all-zero entry without a way in the
write-back buffer. A step waits while the buffer holds an older copy of the
page or a fill of it is in flight, so the zero entry is always the last write
of the page. A pinned copy is left as it is and ends the command with status
ERROR. FLUSH walks the 128 sets of every bank at once, using the valid, dirty
and pinned flags of each set, and sends one step for each dirty way. A step
places the entry in the write-back buffer and leaves it cached. A dirty
pinned entry ends the command with status ERROR. Each bank carries at most
one step at a time.

The command reports ``mc_cmd_done`` once every step has left the pipeline and
every buffer entry that it made has its response. ``mc_cmd_result`` counts the
entries whose write succeeded. A command entry whose retry fails ends the
command with status ERROR and stays pinned in the buffer.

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
request and a credit. A position 3 that metadata leaves goes to migration.
Otherwise demand goes first, then metadata, then migration. A metadata
request with a credit is therefore granted within four issues on its
channel, and while metadata is quiet migration can take half of a channel
that demand keeps busy. A far drain under full traffic needs that half,
because its copies and the demand promotes beside it write more than a
quarter of the write issues of both ports.

5.3 Write data
--------------

Every write line is held in exactly one buffer until its W beat is fetched,
and the queues of ``hic_arb`` carry only addresses and buffer indices. A
demand write keeps its data in the write buffer of ``hic_port``, which frees
the slot only at the write response. A metadata or migration write is stored
in the line buffer of its class when ``mw_*`` or ``gw_*`` is accepted. Each
line buffer is a ``hic_ram_1r1w`` of 16 lines of data and strobes (576 bits),
mapped to 13 ``fakeregfile_32x46`` macros, and a free mask with a priority
encoder picks the slot. ``mw_ready`` and ``gw_ready`` are low while the
buffer of the class is full or the request queue of the target master port
is full.

An address leaves the issue stage together with a W queue entry that names
the buffer and the index of its data, so W follows AW order on each master
port. The W queue holds 8 entries, and the AW channel waits while it is
full. The head of the W queue reads its buffer when the 3-entry W output
FIFO has room for the data, counting a read still in flight. Every buffer
returns its data one cycle after the read and has one read a cycle. When the
heads of both master ports name the same buffer in one cycle, the ports take
turns. A slot of a line buffer is free again in the cycle after its read.
The first W beat of a write is therefore valid three cycles after its
address is loaded, and it never waits for the host, as HIC-DN-04 requires.

The following table gives the buffers that a W queue entry can name.

==========  ======================================  ======================
Source      Buffer                                  Index
==========  ======================================  ======================
0           write buffer of host port 0 (``wd_*``)  write slot, 5 bits
1           write buffer of host port 1 (``wd_*``)  write slot, 5 bits
2           metadata line buffer                    line slot, 4 bits
3           migration line buffer                   line slot, 4 bits
==========  ======================================  ======================

5.4 Returns
-----------

The following table gives the return interfaces (``hic_arb`` to ``hic_port``),
one lane per host port, *no ready*. The read return is combinational from the
master R channel, so ``hic_port`` can bypass its read buffer. ``hic_arb``
serialises returns of both master ports to one destination (a host port or
the metadata cache) with ``m*_rready`` and ``m*_bready``, and the two master
ports alternate priority. One of two ports that return to one lane always
passes, so ``rr_valid`` of a lane is the OR of the two returns and does not
wait for the compare of the two IDs.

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

5.5 Metadata interface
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

Each of ``hic_port``, ``hic_mcache``, ``hic_lock``, ``hic_mig`` and
``hic_far`` reports errors on one lane, ``err_valid`` and ``err_rec`` (``HIC_ERR_W`` bits, fields ``HIC_ERR_*``),
*no ready*, at most one record a cycle. A unit with more than one error in a
cycle reports one and counts the rest on ``err_drop``. ``hic_mcache`` and
``hic_mig_copy`` report a record whose code raises the ERROR interrupt ahead
of the others, so a dropped record never takes the interrupt with it. At ``hic_cfg``,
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

``hic_port`` drives ``port_idle`` (no accepted request outstanding),
``hic_mcache`` drives ``mc_idle`` (no miss handler or write-back busy, and no
pinned entry waiting for its retry) and ``hic_mig`` drives ``mig_idle`` (no
migration, job or command outstanding). In variant F ``hic_far`` drives
``far_idle`` (no far request queued, in flight or answered and not yet
passed on), and variant N ties it high. ``STATUS.IDLE`` is the AND of the
four and an empty command queue.

7 Lock table and migrations
===========================

7.1 Rules
---------

Every operation that reads or changes entry or lock state resolves in the
dispatch stage. An entry write, a lock install or a lock release made there is
forwarded to the operation one stage behind, in the compare stage, so two
operations on one page never both act on the old state.

A heat update that misses or finds the page changed or locked is dropped, and
so is a demote lock acquisition that finds the page changed or locked. A
demote lock acquisition that misses waits for the fill
it started and is issued once more, and a second miss drops it. A commit that
misses starts the fill of its entry and is issued again when the fill is
written, so a commit whose entry was evicted fills it first. A wait for a fill
also ends at the next epoch tick, because a fill that fails names no page.
An operation that joins a miss handler is answered MISS even when that
handler's fill is written in the cycle of the result, which is before the
context starts to wait. The context therefore records every fill of its page
while its ACQUIRE or COMMIT is in flight, and an operation answered MISS
after such a fill, or in the cycle of one or of an epoch tick, is issued
again at once.

A walker move whose ACQUIRE finds the page locked by another context
(``HIC_OS_LOCKED``) keeps its context and issues the ACQUIRE again after the
next lock release reported on the lane of its bank, or at the next epoch tick,
whichever comes first. A release reported while the ACQUIRE is in flight, or
a tick in the cycle of its result, sends it again at once. It ends only when it has moved the page or found it
changed, so a page that leaves its lock still in the space being handed over
is always moved. A demand promote takes only a lock entry that holds no lock
and whose context is idle (``ctx_busy`` low), because a context that waits
for the answer to its ACQUIRE holds no lock yet and an ACQUIRE that reached
the bank after its context had been given away would install a lock that no
commit or release follows. A promote may still be given a context that a
walker move takes in the same cycle. The move is then sent back to the
walker (``md_requeue``), which starts it again, and its ACQUIRE is dropped
before it leaves the context. A walker move that asks for a frame while the free
frames are at the reserve is refused by ``hic_alloc`` (``aq_walker``), and
its context releases the lock and sends the move back in the same way, as
skipped, so that the walker pauses on it rather than ending the walk.

Heat candidates enter ``hic_mig`` through two-entry FIFOs, one for demotes
and, in variant F, one for far promotes. ``hc_demote_ready`` and
``hc_promote_ready`` are the not-full flags of these FIFOs, so no input of
``hic_mig`` reaches them, and a candidate is offered to the contexts one cycle
after it is taken. The FIFOs are emptied while ``cfg_enable`` is 0, as the
heat queues are, so a candidate taken before ``CTRL.ENABLE`` clears never
starts after it (Hualpen-IMC Design Review, DR-176). Every drop check and
start rule below applies to the FIFO head.

Demote candidates are dropped before they take a context when their page lies
in a disabled range or in the range of a running INIT. The commit keeps its
own check of the disabled ranges.

A location is returned to its pool only after a grace period that began after
the event that unpublished it (a commit, or the abort of a promote whose frame
may have received redirected requests). The grace period ends when every
demand access dispatched before it began has completed. A copy from a frame
(demote, demote to far, frame compact and promote from far) also waits for a
grace period after it takes its lock and before its first copy read, so that
writes dispatched before the lock have reached the frame.

Two grace periods run side by side. The first counts every demand access,
and the second only those that reach a frame or a far frame (reads and
writes of near and far pages and redirected accesses). Reads served by the
decompressors, a promote's triggering read and a decompress-only read, read
only chunks and wait for an engine, so under bursts of compressed reads they
stretch the first period to thousands of cycles. Frees of frames and far
frames and the waits of copies from a frame use the second period, which is
bounded by the DRAM and far latencies. Frees of chunks use the first.

The free record of a commit or release is written to a record RAM with the
operation, one record a context, and the context keeps the ``gp_count`` of
its result beside it. The record goes to the free queue only once that count
has advanced by two, so every record in the queue is ripe and the queue
drains at the allocator's rate. Stamps take ``gp_count`` and
``gp_frame_count`` as they arrive, while every grace wait compares them with
copies registered one cycle late, so a wait ends at most one cycle after its
second period (DR-177). A context may take a new lock as soon as its
result arrives, but its next commit waits until its previous record has left
the RAM. A commit therefore waits at most for its own context's last grace
period, never for the frees of other pages.

Lock entry ``i`` and migration context ``i`` are the same index (``ctx``, 0 to
31). A context is busy from the dispatch that installs its lock until the
dispatch that releases it. Background and command migrations take a lock
while more than eight entries are free, or while they hold fewer than eight.
While a walker move or a demote candidate waits for an entry, a demand
promote starts only while demand promotes hold fewer than 24 entries.
Otherwise its read is served by a decompress-only job and its write waits
for an entry as it would for a frame. Each side thus keeps eight entries
that the other cannot take, so neither a command walk nor demotion can starve
under a steady stream of demand promotes.

Demotion also has one entry of its own beside the walker's moves, because
the walker's eight moves can fill the eight entries kept for the background
side. While a demote candidate waits and no demote is in flight
(``demote_turn_reg``), new walker moves are held back, the candidate takes
any idle context as long as background and command migrations hold fewer
than 24 entries, and demand promotes start only while they hold fewer than
23. The next entry to come free therefore goes to the demote, and heat
demotion keeps running during every walk. A walker move otherwise goes
first, except while it waits for one of the four hold places
(``demote_pass_reg``, registered one cycle behind that wait), when demote
candidates start ahead of it under the usual entry rules.

7.2 Bank operations
-------------------

Besides the host lookups and their replays, each bank pipeline carries
operations of the following table. They take a stage-1 slot like a lookup and
resolve in the dispatch stage, where ``hic_lock`` decides them against the
entry and the lock table and reports the result to ``hic_mig``.

==================  ====  ============================================================
Operation           Code  Dispatch
==================  ====  ============================================================
``HIC_OP_HOST``     0     host line lookup or replay (internal to the cache and lock)
``HIC_OP_ACQUIRE``  1     install lock ``ctx`` of kind ``mo_kind`` if the page is
                          unlocked, not pinned and its state is a source of that kind
``HIC_OP_COMMIT``   2     conditional commit of ``mo_entry``, releases ``ctx``
``HIC_OP_RELEASE``  3     releases ``ctx`` and leaves the entry unchanged (abort)
``HIC_OP_HEAT``     4     heat update (``hic_heat`` only), dropped on a miss or a lock
==================  ====  ============================================================

The following table gives the migration operation interface (``hic_mig`` to
``hic_mcache``), one lane per bank, valid/ready. The bank of an operation is
``mo_page[1:0]``.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``mo_valid``        4        operation
``mo_ready``        4        accepted
``mo_code``         4x3      ``HIC_OP_*``
``mo_page``         4x28     host page
``mo_ctx``          4x5      lock entry and migration context
``mo_kind``         4x4      migration kind ``HIC_MK_*`` (ACQUIRE), or
                             ``HIC_MK_FENCED_PROMOTE`` (8) on the COMMIT of a promote
                             whose frame is fenced
``mo_entry``        4x228    new entry payload (COMMIT)
==================  =======  ==============================================================

Each lane has its own operation register in ``hic_mig``, so an operation that
waits for a busy bank holds back no other bank. At most one ACQUIRE is in
flight per bank, from its offer on ``mo_*`` to its result on ``mres_*``, and
the four banks take theirs in parallel. A bank carries one operation at a
time through its pipeline and retry slot (Section 4.6), so a second ACQUIRE
for the same bank would only wait in ``hic_mig``. The entry returned by an
ACQUIRE waits in a holding register of its lane until the write port of the
context RAM is free, because a demand promote start writes that RAM first.
The context is not served again until its entry is written, and its lane
takes no new ACQUIRE while the holding register is full.

The following table gives the operation results (``hic_lock`` to
``hic_mig``), one lane per bank, *no ready*.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``mres_valid``      4        an operation dispatched
``mres_ctx``        4x5      its context
``mres_code``       4x3      its ``HIC_OP_*``
``mres_status``     4x3      ``HIC_OS_*``
``mres_entry``      4x228    entry found (ACQUIRE, corrected payload)
==================  =======  ==============================================================

The following table gives the result codes.

====================  ====  ====================================================================
Status                Code  Meaning
====================  ====  ====================================================================
``HIC_OS_OK``         0     done (ACQUIRE: lock installed, COMMIT: entry written, lock released)
``HIC_OS_MISS``       1     entry not cached, its fill has been started, issue again after
                            ``fe_valid`` names the page
``HIC_OS_CHANGED``    2     ACQUIRE found the page in the error state or not a source of the
                            kind, or COMMIT found the page in the error state, nothing done
``HIC_OS_CANCEL``     3     COMMIT found a dirty line or a source write in flight, lock kept
``HIC_OS_ABORT``      4     COMMIT of a demote whose abort bit is set, or of the error entry of
                            a failed promote or of a promote into a fenced frame that no host
                            write reached, lock released, entry unchanged
``HIC_OS_PINNED``     5     the entry is pinned or its set is all pinned, or an ACQUIRE found a
                            dirty copy with a double error and made it the pinned error entry,
                            nothing else done
``HIC_OS_LOCKED``     6     ACQUIRE found the page locked by another context, nothing done
``HIC_OS_WAIT``       7     COMMIT of a promote whose frame a host write reached found its set
                            all pinned, lock kept, nothing else done
====================  ====  ====================================================================

A result with ``mres_code`` of ``HIC_OP_HOST`` and status ``HIC_OS_ABORT``
comes from no operation. It reports that a host write reached the page of
demote ``mres_ctx``, so the context releases a demote that has not started
its copy and cancels its compressor task (copier task mode 6, ending with
status 5) if the job has not started. A job offered to the compressor
that no engine has taken is withdrawn (``cj_valid`` falls without
``cj_ready``), so the write waits for no compressor job. A failed promote always
sends a COMMIT of the error entry, and the lock lane turns it into an abort
when the lock table recorded no host write into the promote's frame. A
promote whose frame is below ``bnd_frame`` sends its COMMIT with kind
``HIC_MK_FENCED_PROMOTE``, which the lock lane turns into an abort in the
same way. The context never decides this itself, because a full-line write
can be redirected to a copied line after the copy task has ended, and only
the dispatch stage sees every redirected write in order with the commit.
An aborted fenced promote frees its frame after a grace period, and its held
requests replay on the unchanged page.

A COMMIT that answers ``HIC_OS_PINNED`` or ``HIC_OS_CHANGED`` is followed by a
RELEASE, and a walker move then reports ``HIC_MD_ERROR``. The destinations of
that release are freed after a grace period, because host reads may already
have been redirected to a promote's frame. A walker ACQUIRE that answers
``HIC_OS_PINNED`` also reports ``HIC_MD_ERROR``, which ends the command with
status ERROR (HIC-CMD-15 of the interface specification).

The lock lane answers ``HIC_OS_PINNED`` to a promote only while the lock table
records no host write into its frame. Once one is recorded, the frame holds
the only copy of that write, so a COMMIT that finds the set all pinned answers
``HIC_OS_WAIT`` instead and the lock stays. The context then waits for
``wf_valid`` of its bank and issues the same COMMIT again. A way made clean
between the pick of the COMMIT and its result is not seen by that COMMIT, so
the context remembers it and issues the COMMIT again at once. The epoch tick
also ends the wait. A failed promote answered ``HIC_OS_WAIT`` fails the
requests it holds in the same dispatch (``act_fail`` without a release),
which wakes them to answer SLVERR.

A COMMIT never writes over an entry in the error state, and the lane answers
``HIC_OS_CHANGED`` for it. Such an entry is a pinned entry of a failed
write-back or a broken dirty copy. A pinned entry that lives only in the
write-back buffer reaches the lane with no way, so an entry write would land
in the victim way, which holds another page's entry.

The following table gives the fill events (``hic_mcache`` to ``hic_mig``), one
lane per bank, *no ready*.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``fe_valid``        4        a fill was written to the cache
``fe_page``         4x28     its page
``wf_valid``        4        a write-back made a way of the bank clean (registered), the only
                             event that frees a way of an all-pinned set
==================  =======  ==============================================================

The following table gives the heat update interface (``hic_heat`` to
``hic_mcache``), one lane per bank, valid/ready, and the samples and hot far
pages it draws from (``hic_lock`` to ``hic_heat``), *no ready*. A sample is a
host line that dispatched on an unlocked near, compressed or far page. In
variant F a heat update that writes a far entry whose new heat is at or above
``PROMOTE_TH`` reports its page on ``hot_*`` in the cycle after the dispatch
stage. In variant N ``hot_valid`` stays low.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``ho_valid``        4        heat update
``ho_ready``        4        accepted, lowest priority in stage 1
``ho_page``         4x28     host page
``hs_valid``        4        demand line dispatched
``hs_page``         4x28     its page
``hot_valid``       4        a heat update made a far page hot (F)
``hot_page``        4x28     its page
==================  =======  ==============================================================

The following table gives the range interface of the cache (``hic_mig`` to
``hic_mcache``), valid/ready for the request and a pulse for the result.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``mc_cmd_valid``    1        start INIT of a page range or FLUSH
``mc_cmd_ready``    1        accepted
``mc_cmd_flush``    1        1 for FLUSH, 0 for INIT
``mc_cmd_page``     28       first page (INIT)
``mc_cmd_count``    28       page count (INIT)
``mc_cmd_done``     1        the command finished, every DRAM write it made has its response
``mc_cmd_status``   2        ``HIC_CPL_OK``, or ``HIC_CPL_ERROR`` for a pinned entry
``mc_cmd_result``   28       entries written (INIT) or written back (FLUSH)
==================  =======  ==============================================================

7.3 Demand promotes and decompress-only reads
---------------------------------------------

``hic_lock`` starts a demand promote in the dispatch stage of the triggering
line, at most one a cycle over the four banks. It pops a frame from the
allocator's demand head in that cycle, so the start can never find the frame
gone. ``hic_alloc`` offers the head from registers, so the cache read and
the pool compare stay out of the dispatch stage. An offer is registered only
in a cycle in which the head is not popped and the frame bounds do not move,
so the offered frame is still the head when it is taken, and after a take
the next frame is offered one cycle later. No frame is offered while a frame
request of ``hic_mig`` waits in the request register, also when that request
waits for the end of a count scan. The following table gives the
frame head (``hic_alloc`` to
``hic_lock``) and the promote start (``hic_lock`` to ``hic_mig``), *no
ready*, because the context is free by construction.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``fd_valid``        1        a frame is available to a demand promote (registered)
``fd_frame``        28       the frame (registered)
``fd_free``         1        the frame pool holds a free frame, or a count scan has not
                             ended (registered)
``fd_pop``          1        taken (from ``hic_lock``)
``fd_want``         1        a demand promote wants a frame (from ``hic_lock``,
                             registered), for a line that would start one and while a
                             write is parked for a frame or lock entry
``ctx_active``      32       contexts not idle (from ``hic_mig``), whose entries are not
                             offered to a promote
``ps_valid``        1        promote started, lock installed
``ps_ctx``          5        context
``ps_kind``         4        ``HIC_MK_PROMOTE`` or ``HIC_MK_PROMOTE_ZERO``
``ps_page``         28       page
``ps_entry``        228      entry at the start (chunks and length)
``ps_frame``        28       destination frame
``ps_trig``         1        a read triggered it, forward line ``ps_line`` to ``ps_tag``
``ps_tag``          8        host tag of the triggering read
``ps_line``         6        line in the page
==================  =======  ==============================================================

A read that would start a promote while ``fd_valid`` is low and ``fd_free``
is high is parked in ``hic_lock_hold`` with the frame wait, the wait of a
write that finds no frame. A rising ``fd_valid``, a lock release or the end
of the wait replays it, and a read that finds the frame taken by another
lane parks again. The wait ends for every parked read when ``fd_free``
falls, and for one read when its own deadline passes. The replayed read then
becomes a decompress-only job. A write starts only with ``fd_valid`` high.
The parked read holds no lock entry, frame or grace count, so the refill it
waits for never waits on it.

Every tag of ``hic_lock_hold`` has an allocation deadline, set to
``ALLOC_TIMEOUT`` cycles after the dispatch that first parks it for a frame.
A write keeps its deadline while it parks for a frame again, and answers
SLVERR once it has passed (HIC-PG-05). A read keeps its deadline through
every park, because a read that lost the frame may next wait for the lock of
the promote that took the page. A passed deadline wakes the request, and its
replay finds ``flag_expired`` set, so the read no longer parks for a frame
and takes one only when ``fd_valid`` is already high. The deadline is
cleared by the first dispatch that does not park the request. The deadline
replaced a time-out on the allocator's head, which every arriving frame
restarted, so a read that kept losing frames could wait without a bound.

The whole 32-bit deadline is written at the arm into a register file of the
lane that parks the tag (``hic_ram_1r1w``, 192 entries a lane). In flops each
tag keeps only a near bit and the low eight bits of its deadline. A sweep
reads one tag a cycle from the four register files and sets the near bit of
an armed tag whose deadline lies less than 256 cycles ahead, and an arm with
a time-out below 256 sets it at once. A near tag expires when its low bits
equal those of the cycle counter. Every tag is read again within 193 cycles,
so the read that first finds its deadline within 256 cycles finds it at
least 63 cycles ahead, and the tag expires in exactly the cycle of a full
compare. A read in the cycle of the tag's own arm is dropped, because the
register file does not return data written in that cycle. A request parks on
the lane of its page's bank every time, so its deadline is always in the
register file the sweep selects by the lane plane. The hold checker asserts
the lane and the expiry cycle of every arm against a full-width copy of the
deadline.

``hic_lock_hold`` keeps the wait reason, context, line, lane, near bit and low
deadline bits of its tags as bit planes, one vector of all tags per field bit. A park or a
dispatch is decoded once per lane into a vector of tags, and each wake rule
(line written, entry released or failed, frame event, deadline reached) is
one comparison of the event's value against the planes. A release or a
failure is made by an operation on the entry named by its ``dp_ctx``, so
each lane's event is registered with that context and compared with the
context planes in the next cycle. Requests held on a released entry therefore
wake one cycle after the release, which keeps the commit decision off the
comparison over every tag. A tag picked for replay in the cycle of a failure
still takes the failed flag. The context and line comparisons are evaluated
only in a cycle with their event. ``ctx_waited`` only orders the picks of the
copier, so it is gathered from a quarter of the tags a cycle and loaded every
four cycles, and it can lag the held set by up to eight cycles. The replay
lanes encode the grant of their round-robin arbiter with constant masks.

The failed and expired flags of a host request are read in the compare
stage, by ``cq_tag``, and registered for the dispatch stage. The bank
pipeline moves every request from stage 2 to stage 3 in the next cycle, and a
tag in the compare stage is neither held, parked nor dispatched, so the
registered flag equals the flag of the tag in the dispatch stage. The
lock checker asserts both facts. This takes the lookup over 192 tags off the
promote start and its arbitration.

In variant F a read starts no promote while the far tier drains.
``hic_core`` decodes ``far_draining`` from ``STATUS.FAR`` of ``hic_mig_cmd``,
and ``hic_lock`` clears the promote enable of every lane with it, so the read
becomes a decompress-only job and never parks for a frame. A write still
starts its promote. The frames that read promotes would take are those the
drain needs last, because nothing returns frames while demotion is off
(HIC-CMD-11). The lock checker asserts that no read starts a promote while
``far_draining`` is high (``read_start_in_drain``).

Writes waiting for a frame go ahead of reads. While the allocation time-out
of any held write is armed (registered, one cycle late), a read takes no
frame from the head and does not park for one. It becomes a decompress-only
job, and reads already parked are replayed as the wait ends. Without this
rule the parked reads, which outnumber the write slots two to one and wake on
the same frame arrival, can take every frame of a slow refill until the
writes time out.

A read of a compressed page that cannot start a promote becomes a
decompress-only job. The following table gives its request (``hic_lock`` to
``hic_mig``), valid/ready. ``hic_lock`` queues jobs it cannot hand over and
lowers ``dp_ready`` before its queue overflows.

``hic_mig`` serves every queued line of a block with one job. A request joins a
job whose first chunk equals slot 0 of ``dj_entry`` when that job is queued,
or when it is running and the line is not below the next line it will
produce. Otherwise it opens a new job. A chunk is not reused while a job that
reads it is counted in the grace period, so the first chunk names both the
page and the block. Requests are kept by host read tag (128 entries, each
with its job and line), because a tag is in flight at most once, so a job
takes any number of lines and the lines of one read share one job and one
error record. A request for the line that leaves the decompressor in the same
cycle is answered by that line. A failing job end (``xs_ok`` low) sets the
next line of the job back to 0, because the retry of HIC-MIG-08 decodes the
block again from its first line.

Answers wait in a reply queue of two slots, each holding one line, its
response and the vector of tags it answers. An output line is compared with
every entry, and the entries that match move into the line's slot in the same
cycle. The head slot sends its lowest tag each cycle, so a line that two reads
asked for takes two cycles at the head. Each slot also holds the index of its
lowest tag, encoded when the slot is written and again from the remaining tags
when the head sends one, so ``fr_tag`` comes from a register. ``xo_ready`` is
high while a slot is free, also for a line that no request waits for, so the
ready of the decompressor output does not depend on the tag search. A job that
has ended moves all its remaining entries into one slot answered with SLVERR.
A slot is offered to ``fr_*`` in the cycle after its line leaves the
decompressor.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``dj_valid``        1        decompress-only read of one line
``dj_ready``        1        accepted
``dj_page``         28       page
``dj_entry``        228      entry (chunks and length)
``dj_tag``          8        host tag
``dj_line``         6        line in the page
==================  =======  ==============================================================

Forwarded lines (from a promote's decompressor output, a decompress-only job
or a far read) reach ``hic_port`` on one lane, valid/ready, merged into the
read buffer when no downstream return for that port is in the same cycle. A
forwarded line that has waited 16 cycles stops the issue of new read lines
on its port until it is taken, because downstream returns have no ready and
only a free cycle can admit it.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``fr_valid``        1        a read line completes with data
``fr_ready``        1        accepted
``fr_tag``          8        host tag
``fr_data``         512      data
``fr_resp``         2        AXI response
==================  =======  ==============================================================

7.4 Copy lines and grace periods
--------------------------------

The copier claims each line before it writes the line to the destination,
and reports each line written. ``hic_lock`` keeps the per-line state of every
context (not copied, copy in flight, copied, redirected) and, beside it, a
dirty bit per line, so the claim and a host write to that line are ordered in
one place. A page belongs to one bank, so an entry is hit by at most one lane
in a cycle, and the compare stage registers beside every entry the line of
the host request that hit it (``cq_line``). In the dispatch stage each entry
selects the state of that line from its own row and each lane takes the
state of the entry it hit, so the dispatch line does not enter the line
state view. A redirect or a dirty mark is made by the host request that hit
the entry, and it is applied to the entry's registered line. The table
checker asserts both facts. A host write served at the source of a copy sets the dirty bit,
and its write tag records the context and the line until its response. A
claim goes only while no such write to its line is in flight. A first pass
claims every line not yet copied, dirty or not, and a re-copy pass claims
every dirty line. A claim that goes clears the dirty bit, and a line write
(``ld_*``) never does, so a write that lands while its line is in flight
still cancels the commit. A claim in the cycle of a host write to its line
answers skip, and so does a claim of a line with a write in flight, which
stays dirty for the next pass.

The check is made per line because a page written in every cycle never
drains its count of source writes. With a count per page, every claim of the
first two passes was skipped, so the whole copy ran in the final pass while
host writes were held. The count per page still decides the commit
(``HIC_OS_CANCEL``) and starts the final pass's claims, because host writes
are held by then. The following table gives the interface (``hic_mig`` to
``hic_lock``).

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``lc_valid``        1        claim a line, valid/ready
``lc_ready``        1        accepted
``lc_ctx``          5        context
``lc_line``         6        line
``lc_redo``         1        re-copy pass, claim only a dirty line
``lcr_valid``       1        claim result, in claim order, *no ready*
``lcr_ctx``         5        context
``lcr_line``        6        line
``lcr_go``          1        1: copy it now (in flight), 0: skip it (redirected, clean on a
                             re-copy, or a write to it in flight)
``ld_valid``        1        a claimed line is written at the destination, *no ready*
``ld_ctx``          5        context
``ld_line``         6        line
``ld_ok``           1        0 when the write failed after its retry
==================  =======  ==============================================================

A grace period is requested by level and counted by ``hic_lock``. A context
that samples ``gp_count`` or ``gp_frame_count`` at an event may reuse what
the event unpublished once that count has advanced by two, because the first
period to end may have begun before the event.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``gp_req``          1        some context waits for a grace period (``hic_mig``)
``gp_count``        4        grace periods completed, wraps (``hic_lock``)
``gp_frame_req``    1        some context waits for a period of the accesses that reach a
                             frame (``hic_mig``)
``gp_frame_count``  4        such periods completed, wraps (``hic_lock``)
==================  =======  ==============================================================

``hic_lock`` counts a demand access from the dispatch that sends it
downstream, redirects it, starts its promote or hands it to a decompress-only
job, until its last completion. The second count takes only the accesses
sent downstream, to the far port or redirected. A request parked in the dispatch stage is not
counted while it is held, and it is counted again from the dispatch of its
replay. ``hic_lock`` observes the downstream returns ``rr_*`` and ``br_*``,
the far write completions ``fb_*`` and the forwarded lines ``fr_*`` for
this. A port can see a DRAM write response and a far write completion in one
cycle, so the grace counts and the source-write counts of the lock table take
four write completions a cycle, two per port.

7.5 Cache and lock table
------------------------

The bank pipeline of ``hic_mcache`` and the lock table of ``hic_lock`` meet
through the interface of the following table, one lane per bank. The lock
compare runs in stage 2 on ``cq_page``, and ``cq_line`` selects the line state
of the entry it finds. The dispatch lane ``dp_*`` of Section
4.4 also carries operations, and a lookup of an operation that misses reaches
``hic_lock`` with ``dp_miss`` set after the cache has started its fill, so
``hic_lock`` can report ``HIC_OS_MISS``. ``dw_*`` is registered in
``hic_lock`` and valid in the cycle after the dispatch it belongs to. The
cache writes it to the set and way of that dispatch and forwards it to the
operations in stages 2 and 3 that read the same way.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``cq_valid``        4        an operation or lookup is in the compare stage
``cq_page``         4x28     its page
``cq_line``         4x6      its line in the page
``cq_tag``          4x8      its host tag, in the dispatch stage one cycle later
``dp_op``           4x3      ``HIC_OP_*`` of the dispatched operation
``dp_ctx``          4x5      its context
``dp_mkind``        4x4      its migration kind (ACQUIRE)
``dp_new``          4x228    its new entry (COMMIT)
``dp_miss``         4        the operation missed, its fill has started
``dp_full``         4        the host write has all 64 strobes set, from ``lq_full``
``dw_valid``        4        write ``dw_entry`` to the way dispatched last cycle, dirty
``dw_entry``        4x228    payload
``lr_valid``        4        replay of a held host request, valid/ready
``lr_ready``        4        accepted, ahead of new lookups
``lr_line``         4x34     host line
``lr_tag``          4x8      host tag
``lr_full``         4        the write has all 64 strobes set
==================  =======  ==============================================================

``hic_port`` adds ``lq_full`` (4 bits, one per lookup stream) to the lookup
interface of Section 3.4, high for a write line whose 64 strobes are all set,
and the cache carries it with the request, through the park buffer, to
``dp_full``.

8 Engines, allocator and data paths
===================================

8.1 Migration data
------------------

The following table gives the migration class (``hic_mig`` to ``hic_arb``).
Requests are valid/ready and responses have *no ready*. The low six bits of
the downstream ID ``{2'b11, slot}`` name a line slot on a read and a write
tag on a write, and ``hic_mig`` keeps at most one read in flight per slot and
one write per tag.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``gr_valid``        1        migration line read
``gr_ready``        1        accepted
``gr_addr``         34       DRAM line address
``gr_slot``         6        slot
``grr_valid``       1        read response
``grr_slot``        6        slot
``grr_data``        512      data
``grr_resp``        2        AXI response
``gw_valid``        1        migration line write, data with the request
``gw_ready``        1        accepted
``gw_addr``         34       DRAM line address
``gw_slot``         6        slot
``gw_data``         512      data
``gw_strb``         64       strobes
``gbr_valid``       1        write response
``gbr_slot``        6        slot
``gbr_resp``        2        AXI response
==================  =======  ==============================================================

The copier is ``hic_mig_copy`` with three parts below it. The following
table gives the part of the copier that each module holds.

=======================  ============================================================
Module                   Holds
=======================  ============================================================
``hic_mig_copy``         task lists, line read generator, read queues, read retries,
                         line claims, buffer write port
``hic_mig_copy_task``    task table, pending line counts, engine job starts, task
                         completions, forwarded trigger lines, error records
``hic_mig_copy_line``    line slots, line buffer, order queues, destination
                         addresses, chunk requests, decompressor and compressor feeds
``hic_mig_copy_write``   write tags, write issue, far line port, write responses,
                         line done reports
=======================  ============================================================

The copier holds every line in one of 64 slots of a line buffer, from its
read (or the engine output that made it) until its write is issued. A line is
written once into the line buffer, and every queue behind it carries only the
slot number. The buffer's one read port serves the write issue first, then
the decompressor input, then the compressor input. Each of the three keeps
two lines in a stage ahead of its port, so a port that accepts every cycle
never waits for the buffer. The write then takes one of 64 write tags, which
keep its task and line, while a tag register file keeps its destination
address and a copy of its data until the last write response, so a failed
write is retried from the tag. The slot is freed once its data has been read
from the buffer, and never waits for the DRAM or far write latency. New line
reads are generated only while more than 18 slots are free, which keeps room
for the decompressor and compressor outputs. The free slot and the free tag
are each the lowest free bit of their busy vector (``hic_prio_enc``), and the
free slot count is kept as a running count of allocations and frees. Reads
wait in two queues of 8 entries, one for ``gr_*`` and one for ``fq_*``, so a
far read that ``hic_far`` holds back never stalls a chunk read behind it.

State read by a slot, tag or task number sits in register files, and state
that the copier searches or reads at several numbers in one cycle (busy bits,
slot task and line, per-task counts and flags) stays in flops. The following
table gives the buffers and register files of the copier.

=====================  ===============  ============================================================
Buffer                 Entries x bits   Held from and to
=====================  ===============  ============================================================
line buffer            64 x 512         read or engine output to the read for its write or engine
source address         64 x 34          line read generated to its one retry
destination address    64 x 34          line read generated to its write issue
demote address         64 x 34          chunk known to the write issue of a compressor output line
write tag copy         64 x 546         write issue to the final write response
order queues (6)       64 x 6 each      slot numbers for the write issue, each engine feed, the copy
                                        order, the claims of decompressed lines and read retries
write retry queue      64 x 6           failed write to its retry
task page              64 x 28          task start to its last error record
write, engine stages   2 lines each     buffer read to the ``gw_*``/``fq_*``, ``xi_*``, ``ci_*``
                                        handshake
DRAM read queue        8                line read generated to ``gr_*`` handshake
far read queue         8                line read generated to ``fq_*`` handshake
=====================  ===============  ============================================================

A read that fails is retried once. Its slot number waits in the read retry
queue, and its source address is read back from the register file into a
retry stage a cycle before it joins its read queue. The destination address
of a line comes from the generator's register file, or from the demote
address register file for a compressor output line, whose chunk is known only
when the line leaves the chunk queue. A slot flag set at the allocation picks
between them, and both are read in the cycle the write takes its tag, so the
address arrives with the line.

Each task counts its lines in flight. A pick adds to the count of the task
whose bit its one-hot grant holds, without encoding the grant first, and a
task's read counter keeps a flag for lines left to read, so the read pick
starts from registers. The compressor output is accepted only in a cycle
with no decompressor output line offered and no pick of the line read
generator. That choice uses the generator's picks as formed without a
decompressed line, which are the same picks in those cycles, so the
decompressor's job number does not reach ``co_ready``.

The copier in ``hic_mig_copy`` sets the order of the migration class, because
``hic_arb`` keeps the order of ``gr_*`` and ``gw_*`` in its queues. A task is
urgent while ``t_demand`` is set (a demand promote or a decompress-only job,
from the task start) or while ``ctx_waited`` from ``hic_lock_hold`` has the
bit of its context. ``ctx_waited`` is registered and has a bit set for every
context on which a host request is held for a line or for the release. Three
arbiters of the copier, the line read generator, the claim generator and the
decompressor job start, pass their requests through ``hic_mig_share``. It
grants the urgent group unless the background group also asks and its 2-bit
turn is 3. The turn advances only on a grant made while both groups ask.

The following table gives what each group may pass at each point of the
copier.

====================  ==========================================  ==========================================
Point                 Urgent task                                 Background task
====================  ==========================================  ==========================================
go queue              may go ahead of a background head, three    waits behind urgent reads at most three
                      times in a row                              times
line read             three grants in four                        one grant in four
line claim            three grants in four                        one grant in four
decompressor start    any free engine (``xj_demand`` high)        one start in four on any free engine while
                                                                  urgent jobs ask, otherwise only while
                                                                  ``xj_spare`` is high
decompressor output   every line, ahead of background lines       as an urgent line after a start on its turn,
                                                                  otherwise only while no urgent engine has a
                                                                  line
====================  ==========================================  ==========================================

``xj_demand`` is registered with the job in the start register and is set
there if the task becomes urgent while it waits, so a job never sits in that
register with a reserve it cannot pass. A background job loaded on its turn
while an urgent job asks is loaded with ``xj_demand`` high, so it takes the
next free engine and its output lines rank with those of demand jobs. Its
start is therefore never held off by demand jobs, and an urgent job waits
behind it for one engine at most. The copier also gives the
decompressors its urgent set on ``xj_urgent``, one bit a job id. An engine
whose job id has its bit set is raised to urgent for the rest of its job, so
a walker job that a host request comes to wait on after its start no longer
queues its output lines behind background jobs. Urgency is never lowered
while the job runs. Behind the
generator an urgent read waits only for the reads the copier's read queue
holds and the two of the migration queue of its master port in ``hic_arb``.

--------------

A compressor job is one page. Its 64 lines are given in order, and its
output is the LZ4 block in 64-byte lines, line ``k`` holding block bytes
``64k`` to ``64k+63``. ``hic_mig`` writes output line ``k`` to chunk slot
``k/8``, and allocates the chunk when line ``8j`` of slot ``j`` arrives. The
job ends with one status. A job id is the context.

When a chunk allocation fails, ``hic_mig`` keeps accepting the job's output
lines without writing them and acts on the final status, because only that
status tells an incompressible page from a block. ``HIC_CS_INCOMP`` then sets
the incompressible flag as usual, and ``HIC_CS_BLOCK`` or ``HIC_CS_ZERO`` aborts
the demote. ``hic_mig`` therefore never raises ``cx_valid``.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``cj_valid``        1        job start, valid/ready
``cj_ready``        1        an engine is free
``cj_ctx``          5        job id
``ci_valid``        1        input line, valid/ready, lines of one job in order
``ci_ready``        1        accepted
``ci_ctx``          5        job id
``ci_data``         512      page bytes, byte 0 in bits 7:0
``co_valid``        1        output line, valid/ready
``co_ready``        1        accepted
``co_ctx``          5        job id
``co_index``        6        line of the block, 0 to 55
``co_data``         512      block bytes, bytes past the end undefined
``cs_valid``        1        job end, after its last output line, *no ready*
``cs_ctx``          5        job id
``cs_status``       2        ``HIC_CS_BLOCK``, ``HIC_CS_ZERO``, ``HIC_CS_INCOMP``
``cs_length``       12       block length in bytes (BLOCK)
``cx_valid``        1        cancel a job (demote aborted), *no ready*
``cx_ctx``          5        job id
==================  =======  ==============================================================

Each engine is split into an input side and an output side (the front and
the back of ``hic_comp_engine``), and each side holds one job. The input side takes a job's lines into one of two page slots
of the history and of the candidate rows, and hashes 8 positions a cycle. When
the last candidate row of the page is written and the output side is idle,
the job moves to the output side, which chooses matches and encodes the block
from that slot while the input side takes the next page into the other slot.
The output side is reset at the end of every job, so each job starts from a
clean parse, sequence queue and encoder.

The hash table is not cleared between jobs. Every job has a 10-bit tag, and an
entry matches only when it carries the tag of the current job. Word 0 of a
page forms no group of positions, and its slot in the hash pipeline rewrites
one row of every bank with the previous tag. Each row is thus rewritten once
in 512 jobs while a tag repeats only after 1,024, so no entry outlives its
tag. The table is cleared only after reset, for 512 cycles.

Each hash entry holds the position plus 8 and the 8 bytes from the position.
The lookup compares all 8 with the bytes at the current position, so a
candidate row gives each position its source and a length code: the match
length less 4 for a match of 4 to 7 bytes, or long for 8 bytes or more.
Position 4,084 is limited to 7 bytes, because a match ends by byte 4,090.

The parse reads four candidate rows (32 positions) a cycle, starting at the
row of its cursor, and follows a chain of two links. The first link takes the
first candidate from the cursor, and when that is a short match the second
link takes the first candidate after its end, so two short sequences are
chosen in one cycle. A long match reads 16 bytes of source and current
history a cycle from its ninth byte. In the cycle in which it ends, one more
short sequence can follow it from the same window. A window with no
candidate after the cursor moves the cursor to its end.

Neither link is searched from the cursor. Two log-depth scans
(``hic_comp_scan``) work on the window alone: the first gives, for every
lane, the first candidate at or after it, and the second gives, for each of
the eight lanes of the first row, the first candidate and the candidate that
follows its match. The cursor's offset in its row then selects one of eight
pairs, and the end of a long match selects one of the first scan's results.
The next window lies one to four rows on, so the four bank addresses of each
advance are formed from the registered base row and the chain only selects
one set. The loop from the candidate rows back to their read address is thus
two scans and a few selects long (Hualpen-IMC Timing, Section 5).

The chosen links are registered, and their literal counts, offsets and match
lengths are formed from those registers in the next cycle. Sequences are then
registered again, their field lengths are coded (token, length extensions
and total length), and they are written alternately to two sequence queues
of 8 entries, so two can be written and read in one cycle. A sequence
reaches its queue two cycles after it is chosen, so the parse chooses only
while each queue has at most 5 entries.
The encoder sends an item of up to 16 bytes a cycle. An item is either up to
16 bytes of one sequence or two whole sequences that together fit in 16
bytes. The literals of an item come from two history reads, one for each
sequence, each placed so that item byte ``j`` reads history byte ``j``. The
line packer then fills 64-byte lines and stops at the 3,585th byte.

Finished lines are written to a line RAM of four slots, and the line queue
holds only the slot and the line index of each line. ``hic_comp`` reads the
slot at the head of an engine's queue in the cycle in which it loads that
line into its output register, so the RAM's read register holds the data of
``co_data`` and the output register holds only the context, the index and
the engine. The read register changes only at the next take from the same
engine, which comes only with the next load, so ``co_data`` is stable while
``co_valid`` waits. The encoder writes a slot only while the queue has room,
so the slot at the head is never written in the cycle in which it is read
(Hualpen-IMC Design Review, DR-86).

A pipeline stage loads its data registers only when it holds valid work, and
the wide functions of a stage are formed only while it is valid: the hash
products, the bank selection and candidate check of the hash pass, the
window decode of the parse, the history alignment, and the item bytes and
line merge of the encoder. An idle engine therefore does not switch its
datapath, and in simulation its stages cost almost nothing.

The following table gives the RAMs of one engine and the macros that the RAM
wrapper maps them to.

================  =========  ============  =====================  ===========================
RAM               Copies     Shape         Content                Macros
================  =========  ============  =====================  ===========================
hash table bank   8          512 x 86      tag, position, bytes   64 fakeregfile_128x64
history bank      4 x 2      256 x 128     two page slots         32 fakeregfile_128x64
candidate rows    4          256 x 128     two page slots         16 fakeregfile_128x64
output lines      1          4 x 512       line slots             12 fakeregfile_32x46
================  =========  ============  =====================  ===========================

The four engines hold 448 fakeregfile_128x64 and 48 fakeregfile_32x46
macros.

8.3 Decompressor
----------------

A decompressor job is one block. Its input lines are the block in order,
``ceil(length/64)`` of them. Its output lines come in line order, 0 to 63.
Job ids 0 to 31 are contexts and 32 to 63 decompress-only jobs.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``xj_valid``        1        job start, valid/ready
``xj_ready``        1        an engine can take it
``xj_job``          6        job id
``xj_length``       12       block length in bytes
``xj_demand``       1        urgent job, may take the last free engine
``xj_spare``        1        at least two engines are free
``xj_urgent``       64       urgent job ids, raises a running job's output lines
``xi_valid``        1        input line, valid/ready
``xi_ready``        1        accepted
``xi_job``          6        job id
``xi_data``         512      block bytes
``xo_valid``        1        output line, valid/ready
``xo_ready``        1        accepted
``xo_job``          6        job id
``xo_line``         6        line of the page
``xo_data``         512      page bytes
``xs_valid``        1        job end, *no ready*
``xs_job``          6        job id
``xs_ok``           1        the block decoded to exactly 4,096 bytes
``xs_reason``       3        malformed-block reason of HIC-ERR-04 when not ok
==================  =======  ==============================================================

Each engine writes one 16-byte word of its page a cycle. The words of a line
go to the four 128-bit columns of a line RAM of three slots, in the slot of
the line being built, and the line queue takes the slot and the line index
with the last word. A step issues only while at most one line is queued, so
the slot being built never holds a queued line (Hualpen-IMC Design Review,
DR-87). As in the compressor, ``hic_decomp`` reads the slot at the head of
the granted engine's queue in the cycle in which it loads its output
register, and ``xo_data`` is the read register of that engine's line RAM.
Each column maps to three fakeregfile_32x46 macros, 12 for each engine and
48 for the four.

The parser shifts its 128-byte window only in a cycle that appends a line or
consumes bytes, and the pattern phases, byte selects, output bytes and
history word of the writer are formed only while their stage is valid.

8.4 Allocator
-------------

The allocator serves requests in order. An empty pool answers at once with
``ar_ok`` low. The following table gives the interface (``hic_mig`` to
``hic_alloc``). Pools are ``HIC_POOL_CHUNK`` (0), ``HIC_POOL_FRAME`` (1) and
``HIC_POOL_FAR`` (2).

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``aq_valid``        1        allocation request, valid/ready
``aq_ready``        1        accepted, only while no earlier request waits for its answer
``aq_pool``         2        pool
``aq_walker``       1        a walker request, refused while frames are at the reserve
``ar_valid``        1        answer, in request order, *no ready*
``ar_pool``         2        pool
``ar_ok``           1        an index was handed out
``ar_index``        28       chunk, frame or far frame
``af_valid``        1        free an index, valid/ready
``af_ready``        1        accepted
``af_pool``         2        pool
``af_index``        28       index
``ab_valid``        1        set a bound, valid/ready, acts on every later hand-out
``ab_ready``        1        accepted, cached indices outside it are being returned
``ab_pool``         2        pool
``ab_bound``        28       chunk pool: first chunk outside, frame pool: lowest chunk
                             inside, far pool: 0 closes it and 1 opens it
``ax_valid``        1        exclude a chunk range from hand-out (COMPACT), level
``ax_first``        28       first chunk
``ax_count``        28       chunk count
``al_op``           2        0 none, 1 return every cached index to its bitmap, 2 clear
                             both bitmaps and empty every cache (INIT)
``al_busy``         1        a bound move, an ``al_op`` or the free frame scan is in progress
``al_frames``       28       free frames known to the allocator
``al_reserve``      28       ``FRAME_LOW_WM`` of the active policy set
==================  =======  ==============================================================

The metadata port of ``hic_arb`` is shared by the cache (sources 0 to 31),
the allocator's bitmap engine (32 to 47) and the table walker and heat sweep
(48 to 55 and 56 to 63) through ``hic_meta_mux``.

``al_frames`` is the number of clear bits of the frame pool in the frame
bitmap plus the frames in the free cache, whose bits are set. An INIT clear
sets it to the size of the pool. When ``cfg_enable`` rises and no INIT clear
has set it, the allocator reads every line of the frame pool once and loads
the count with the clear bits found. A bound move that shrinks the frame pool
(the fence of a grow) starts the same scan, because the free frames of the
fenced lines are known only from their bits. Until a scan ends ``al_busy`` is
asserted, frame refills, bit clears and walker frame requests are held, and
frees are counted as they are queued.

A refill reads the bitmap from a hint line, the lowest line that may hold a
free chunk, and a pool whose hint has passed its last line and whose cache is
empty answers ``ar_ok`` low. A chunk cleared in the bitmap moves the hint back
to its line, except a chunk inside the ``ax_*`` range, which no refill can
take. The fall of ``ax_valid`` moves the hint back to the first line of the
range. Without that exception, frees of excluded chunks arriving faster than
one scan of the pool (a COMPACT of the whole pool beside demand promotes)
would keep a chunk request from ever being answered.

8.5 Commands
------------

``hic_cfg`` hands the head command to ``hic_mig`` and takes its completion.
Both are valid/ready.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``cmd_valid``       1        head of the command queue
``cmd_ready``       1        taken, the command runs
``cmd_rec``         104      ``{arg2[23:0], arg1, arg0, tag[7:0], opcode[7:0]}``, only bit 0
                             of argument 2 has a meaning
``cpl_valid``       1        completion
``cpl_ready``       1        the completion queue has room
``cpl_rec``         64       ``{count[31:0], 12'b0, status[3:0], tag[7:0], opcode[7:0]}``
``st_busy``         1        a command runs
``st_pool_limit``   28       ``POOL_LIMIT`` after geometry is locked
``st_gap``          1        ``STATUS.GAP``
``st_far``          2        ``STATUS.FAR``
``mig_idle``        1        no migration, job or command outstanding
==================  =======  ==============================================================

8.6 Walker starts
-----------------

Inside ``hic_mig``, the command and walker block (``hic_mig_cmd``) starts page
moves in the context block (``hic_mig_ctx``) through the interface of the
following table. ``ms_ready`` stays low while four walker migrations that hold
host requests are in flight, or while no context may be taken (Section 7.1).

The walker keeps at most eight moves started and not yet ended. A move of a
kind that holds host requests counts toward the four of HIC-MIG-11 from its
start to its end, including the wait for the fill of its entry. A frame
compact holds host writes only in its final pass, so it counts from the
commit that follows its first cancelled commit, which is the commit that can
start that pass. That commit is issued only once it has taken one of the four
places (``final_place``). Waiting commits take the places round robin among
themselves, and while one waits ``ms_ready`` stays low for moves that hold
requests, so the wait is bounded by the holders in flight (HIC-MIG-14). The
place is kept until the context ends, even when that commit is not
cancelled. In variant F the far promotes of heat candidates count as well,
from their start. The moves in
flight take their locks in parallel, one ACQUIRE per bank (Section 7.2), so
a walk of pages that hold host requests is paced by the four held moves and
the copy time of each, and a grow and a far drain by the eight frame compacts
or far promotes in flight. Neither of those two kinds counts toward the four.

An event on ``md_*`` ends a walker move when ``md_end`` is set, and asks the
walker to start a move of ``md_page`` of kind ``md_kind`` when ``md_requeue``
is set. Both are set for a walker move whose context a demand promote took
in the cycle of its start,
and for a walker move refused a frame at the reserve, which reports
``HIC_MD_SKIPPED`` and its own kind.
Only ``md_requeue`` is set for a promote that committed with its frame below
``bnd_frame`` (allowed once a host write was redirected to it, Section 7.2).
The walker moves such a page as a frame compact before the space is handed
over, and one that committed in the error state (``md_status`` =
``HIC_MD_ERROR``) ends the command with status ERROR. The table walk can queue
the same page again, so a frame compact whose page no longer holds a frame
below ``bnd_frame`` when its lock is taken is released as skipped. The walk
reads the DRAM copy of the table, and a page can leave the fenced chunks
between that read and its lock (a promote and a demote), so an evacuate whose
page holds no used chunk at or above ``bnd_chunk`` when its lock is taken is
released as skipped as well.

In variant F ``hic_mig`` also starts far promotes of heat candidates on this
interface, in cycles the walker leaves it free, and keeps up to two of them.
Candidates are dropped while the tier is offline, and they still start while
a FAR_DRAIN runs. The drain waits only for the far migrations in flight when
it fenced, and its walk waits for a page locked by a heat promote and moves
the page itself if the promote leaves it far (HIC-CMD-14).
Each is recorded with the context of its start (``ms_ctx``), and an event is
kept from the walker exactly when its ``md_ctx`` names one of them. Events
are never matched by page, because a walker move of the same page, started
by a FAR_DRAIN after the candidate, can end in the same window.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``ms_valid``        1        move a page, valid/ready
``ms_ready``        1        accepted, the context acquires the lock itself
``ms_kind``         4        ``HIC_MK_*``
``ms_page``         28       page, from the walker's hint
``ms_ctx``          5        context that a start in this cycle takes
``md_valid``        1        move event, *no ready*
``md_ctx``          5        context of the move
``md_page``         28       page
``md_status``       2        ``HIC_MD_MOVED``, ``HIC_MD_SKIPPED`` (changed or not a source),
                             ``HIC_MD_ERROR``, ``HIC_MD_NO_SPACE``
``md_end``          1        the event ends a walker move
``md_requeue``      1        the walker must start a move of ``md_page``
``md_kind``         4        ``HIC_MK_*`` of that move
``ctx_busy``        32       contexts not idle
``ctx_far``         32       busy contexts whose source or destination is far
``dis_valid``       4        disabled ranges, from ``hic_mig_cmd``
``dis_first``       4x28     first page
``dis_count``       4x28     page count
``bnd_chunk``       28       chunk pool bound ``C`` for the commit check
``bnd_frame``       28       frame pool bound ``F`` for the commit check
``far_state``       2        ``STATUS.FAR`` encoding
``ini_valid``       1        an INIT runs, also a ``hic_mig`` output to ``hic_lock``
``ini_first``       28       its first page
``ini_count``       28       its page count
==================  =======  ==============================================================

``hic_mig`` drives ``frame_recover`` from the walker. It is set by the first
cycle in which the walker is paused at the frame reserve and cleared when
``al_frames`` reaches ``pol_frame_high_wm`` or the walk ends. While it is
high the top level ORs it into bit 0 (DEMOTE) of the ``pol_en`` that
``hic_heat`` and the migration contexts see, so the sweep runs and demote
candidates are taken whatever ``POLICY_EN`` holds (HIC-MIG-12). The budget
is already ignored at or below ``FRAME_LOW_WM``.

``hic_lock`` must start no demand promote of a page in the ``ini_*`` range
while ``ini_valid`` is high. A read there is served as a decompress-only job,
and a write is held as when no frame is free.

8.7 Policy and epochs
---------------------

``hic_cfg`` drives the active policy set and the epoch to every unit.

=======================  =====  ============================================================
Signal                   Width  Meaning
=======================  =====  ============================================================
``pol_promote_th``       8      ``ACTIVE_PROMOTE_TH``
``pol_demote_th``        8      ``ACTIVE_DEMOTE_TH``
``pol_sample_rate``      4      ``ACTIVE_SAMPLE_RATE``
``pol_demote_budget``    16     ``ACTIVE_DEMOTE_BUDGET``
``pol_frame_low_wm``     28     ``ACTIVE_FRAME_LOW_WM``
``pol_frame_high_wm``    28     ``ACTIVE_FRAME_HIGH_WM``
``pol_en``               4      ``ACTIVE_POLICY_EN``
``epoch``                32     ``EPOCH``
``epoch_tick``           1      pulse in the cycle ``EPOCH`` advances
``cfg_alloc_timeout``    32     ``ALLOC_TIMEOUT``
=======================  =====  ============================================================

Each of ``hic_port``, ``hic_mcache``, ``hic_lock``, ``hic_mig`` and ``hic_far``
has an error lane into ``hic_cfg``. ``IRQ_STATUS.ERROR`` is set from the codes
that Section 8.1 of the specification marks, decoded by ``hic_cfg`` from the
lanes before any drop. Only ``hic_port`` knows the AXI ID of a request, so the
lanes of ``hic_mcache``, ``hic_lock`` and ``hic_far`` carry the request tag in
the ID field and pass through ``hic_port`` on their way to ``hic_cfg``. It
looks the tag up in the cycle a record arrives and hands the lane on one
cycle later with the burst's ID in place of the tag. Records of a fetched
entry and of the migration codes keep ID 0 and pass unchanged. A META_UNC
record of the SRAM copy is looked up only when its finder was a host line,
which the lane of ``hic_mcache`` says with ``err_host`` beside the record.
A record found by a migration or a FLUSH step leaves the bank with ID 0,
port 0, no direction and response 0, because tag 0 would otherwise name
whatever burst holds read slot 0 of port 0.

``hic_port`` merges its own records into the lane in an 8-entry error queue,
which offers one record every three cycles because ``hic_cfg`` holds one
record per lane. Failed demand lines of the four channels enter first and are
dropped when the queue is full. The records of port-answered bursts enter
only while four entries stay free behind them, and a channel holds its
``AxREADY`` low while its record waits. These four channels are admitted in
round robin from the channel after the last one admitted, so both ports share
the queue when both send port-answered bursts in every cycle.

``irq`` leaves a flop of ``hic_cfg`` loaded with the next values of
``IRQ_STATUS`` and ``IRQ_ENABLE``, followed only by the reset gate of the
unit (``rst_n`` and the flop of ``hic_reset``). That flop rises only in a
cycle in which the ``irq`` flop is held at 0, so the gate adds no pulse.

8.8 Command block ports
-----------------------

``hic_mig_cmd`` has parameter ``FAR_EN`` and the following ports besides
``clk`` and ``rst_n``: ``cmd_*``, ``cpl_*`` and ``st_*`` of Section 8.5;
``mc_cmd_*`` of Section 7.2; ``ab_*``, ``ax_*``, ``al_op``, ``al_busy`` and
``al_frames`` of Section 8.4; ``ms_*``, ``md_*``, ``ctx_busy``, ``ctx_far``,
``dis_*``, ``bnd_*``, ``far_state`` and ``ini_*`` of Section 8.6; ``gp_req`` (named
``cmd_gp_req`` at the ``hic_mig`` level, where it is ORed with the contexts'
request) and ``gp_count`` of Section 7.4; ``pol_frame_low_wm``,
``pol_frame_high_wm`` and ``epoch_tick`` of Section 8.7; the output
``frame_recover``; the geometry ``cfg_host_pages``,
``cfg_tt_base``, ``cfg_mgd_chunks``, ``cfg_pool_limit`` and
``cfg_far_frames``; and the walker's metadata read port of the following
table, which ``hic_mig`` passes to ``hic_meta_mux``.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``wm_valid``        1        translation table line read, valid/ready
``wm_ready``        1        accepted
``wm_addr``         34       DRAM line address
``wm_src``          6        source, 48 to 55
``wmr_valid``       1        response, *no ready*
``wmr_src``         6        source
``wmr_data``        512      two entries, the even page in bytes 0 to 31
``wmr_resp``        2        AXI response
==================  =======  ==============================================================

8.9 Far master and heat sweep
-----------------------------

``hic_far`` (variant F) turns far line requests into two-beat INCR bursts on
``m_far_``, lower half first. Demand requests come from ``hic_lock`` and
migration requests from ``hic_mig``, and the two are granted alternately
when both wait. Each granted request holds one entry of a 32-entry in-flight
table from its grant to its response handshake, so at most 32 far
transactions are in flight, reads and writes together. That keeps the read
data channel busy at two beats a line while the round trip of a far read is
up to 64 cycles. A request whose line matches an entry is not granted while
either of the two is a write. The downstream ID and ``AxQOS`` follow the
classes of HIC-DN-05, and responses may return in any order and with read
beats of different IDs interleaved.

Far line addresses on both request ports are ``far frame * 64 + line``, and
``hic_far`` adds ``cfg_far_base``. Write data of a demand write is fetched
from the write buffer of ``hic_port`` in the grant cycle through
``hic_far_wd``, which gives the fetch lane of a host port to ``hic_arb``
whenever it asks and to ``hic_far`` otherwise. A demand error response
answers SLVERR and writes a ``HIC_EC_DEM_RD`` or ``HIC_EC_DEM_WR`` record
with info bit 2 set on the error lane of Section 8.7. The record carries the
host line of ``fh_line`` and the request tag in its ID field, which
``hic_port`` resolves to the AXI ID. A read record and a write record of the
same cycle are both kept, one of them a cycle later, and ``err_drop``
counts a third. A migration response is passed to ``hic_mig`` unchanged.
``hic_far_fr`` merges the demand read returns with the ``fr_`` lane of
``hic_mig`` into the single ``fr_`` lane of Section 7.3, alternating when
both wait. A line that ``hic_port`` refuses stays on the lane until it is
taken, so the merge never swaps it for a line of the other source.

Inside ``hic_lock`` each bank lane pushes its far lines into an 8-entry
queue (``hic_lock_merge``, the same module that queues the decompress-only
jobs). A lane takes new lookups only while its queue holds at most four
lines, which leaves room for the lines already in its pipeline, and the four
queues are served round robin into ``fh_*``. Each lane queue is a register
file (``hic_ram_1r1w`` with a flop limit of 512 bits). The head of the granted
lane is read in the cycle of the grant, and the register file output serves
as the output register, which holds while no lane is read. Far write completions
(``fb_*``) have no ready. Each goes to ``hic_port`` and to the grace and
copy counts of ``hic_lock`` in the cycle after its ``m_far_`` handshake,
beside any DRAM write response of the same host port, so ``hic_lock``
counts it in the cycle ``hic_port`` frees the slot and a reused slot is never
counted twice. Demand and migration write responses are queued apart.
Migration responses wait for ``hic_mig`` in a 32-entry queue, and a migration
write is granted only while the migration writes in flight and the responses
queued are fewer than 32. Every response therefore has a place when it is
shown, and ``m_far_bready`` is high whenever the block is out of reset, so a
demand response is never held behind a migration response.

The following table gives the ports of ``hic_far`` besides ``clk``,
``rst_n`` and ``m_far_`` of the Interface Specification, Section 2.4.
Requests and returns are valid/ready, and the fetch and error lanes have no
ready.

==================  =======  ==============================================================
Signal              Width    Meaning
==================  =======  ==============================================================
``fh_valid``        1        demand far line access (``hic_lock``)
``fh_ready``        1        accepted
``fh_write``        1        write
``fh_addr``         34       far line address
``fh_line``         34       host line address, for the error record
``fh_tag``          8        request tag, becomes the downstream ID
``fw_req``          1        fetch write data of ``fh_tag`` now (``hic_far_wd``)
``fw_port``         1        host port of the fetch
``fw_slot``         5        write slot
``fw_busy``         2        the lane of that port is taken by ``hic_arb`` this cycle
``wd_data``         2x512    write buffer data, one cycle after ``fw_req``
``wd_strb``         2x64     write buffer strobes, one cycle after ``fw_req``
``fr_valid``        1        demand read line returns, to ``hic_far_fr``
``fr_ready``        1        accepted
``fr_tag``          8        host tag
``fr_data``         512      line data
``fr_resp``         2        OKAY or SLVERR
``fb_valid``        1        demand write line completes, to ``hic_port``, *no ready*
``fb_tag``          8        host tag
``fb_resp``         2        OKAY or SLVERR
``fq_valid``        1        migration far line access (``hic_mig``)
``fq_ready``        1        accepted
``fq_write``        1        write, all 64 bytes
``fq_addr``         34       far line address
``fq_slot``         6        migration slot
``fq_data``         512      write data
``fqr_valid``       1        migration read line returns
``fqr_ready``       1        accepted
``fqr_slot``        6        slot
``fqr_data``        512      line data
``fqr_resp``        2        downstream response, the first error of the two beats
``fqb_valid``       1        migration write completes
``fqb_ready``       1        accepted
``fqb_slot``        6        slot
``fqb_resp``        2        downstream response
``cfg_far_base``    28       ``FAR_BASE``
``far_idle``        1        no far request is queued or in flight (``STATUS.IDLE``)
``err_valid``       1        error record, *no ready*
``err_rec``         84       record
``err_drop``        3        records dropped this cycle
==================  =======  ==============================================================

``hic_mig`` takes a write completion only in a cycle without a ``gbr_*``
return, so ``fqb_ready`` is connected to ``!gbr_valid``.

``hic_heat`` samples the ``hs_*`` lanes of Section 7.2 with one LFSR per
lane. A sampled line loads the ``ho_*`` register of its lane, which waits at
most four cycles for ``ho_ready`` and is then withdrawn untaken, so
``ho_valid`` may fall without a handshake. A new sample replaces a waiting
update only in the cycle that update is taken or withdrawn.

While ``cfg_enable`` is 1 the sweep reads one translation table line every
16 cycles, from page 0 to ``HOST_PAGES-1`` and round again, with up to eight
reads outstanding. The decayed heat of each entry is the heat halved once for
each epoch between the stamp and the low 8 bits of ``EPOCH``, and 0 after
eight or more. The following table gives the candidates. An entry with a
double error, a read with an error response and a line that finds its queue
full are dropped, because the next pass finds the page again. The sweep reads
the DRAM copy of the table, which may be older than the cached entry, so a
candidate is only a hint and ``hic_mig`` decides on the entry it finds when
it takes the lock. A demote whose entry there has a decayed heat above
``DEMOTE_TH`` releases the lock and leaves the page near. Both queues
hold eight table lines and are emptied while ``cfg_enable`` is 0.

================  ==========================================================================
Queue             Entry
================  ==========================================================================
demote            NEAR, decayed heat at or below ``DEMOTE_TH``, ``POLICY_EN.DEMOTE``, and
                  the incompressible flag clear (or, in variant F, ``POLICY_EN.FAR_DEMOTE``)
promote (F)       FAR, decayed heat at or above ``PROMOTE_TH``, ``POLICY_EN.FAR_PROMOTE``
================  ==========================================================================

Far pages reach the promote queue mainly from ``hot_*``, because the DRAM
copy that the sweep reads holds the heat only after a write-back, and a pass
over a large table spans several epochs, by which time the heat has decayed.
Each lane of ``hot_*`` keeps its latest page in a register until the promote
queue takes it, and a newer page of the lane replaces it. A round-robin
arbiter offers one waiting page a cycle, in cycles where no sweep line is
pushed and the queue has room, as a record with one page picked. A hot page is
offered again by every heat update that finds it still hot, so the queue can
hold a page more than once. ``hic_mig`` drops a candidate whose page it is
promoting already, and a later one finds the page near when it takes the
lock. The registers are cleared while ``cfg_enable`` or
``POLICY_EN.FAR_PROMOTE`` is 0.

The following table gives the ports of ``hic_heat`` besides ``clk``,
``rst_n``, ``hs_*``, ``hot_*`` and ``ho_*`` of Section 7.2 and
``pol_promote_th``, ``pol_demote_th``, ``pol_sample_rate``, ``pol_en``,
``epoch`` and ``epoch_tick`` of Section 8.7. The sweep port has the form of ``wm_*`` in
Section 8.8 and connects to the heat group of ``hic_meta_mux``.

======================  =======  ==========================================================
Signal                  Width    Meaning
======================  =======  ==========================================================
``sw_valid``            1        translation table line read, valid/ready
``sw_ready``            1        accepted
``sw_addr``             34       DRAM line address
``sw_src``              6        source, 56 to 63
``swr_valid``           1        response, *no ready*
``swr_src``             6        source
``swr_data``            512      two entries, the even page in bytes 0 to 31
``swr_resp``            2        AXI response
``hc_demote_valid``     1        demote candidate, valid/ready (``hic_mig``)
``hc_demote_ready``     1        accepted
``hc_demote_page``      28       page
``hc_promote_valid``    1        far promote candidate, valid/ready, variant F
``hc_promote_ready``    1        accepted
``hc_promote_page``     28       page
``cfg_enable``          1        ``CTRL.ENABLE``
``cfg_tt_base``         28       ``TT_BASE``
``cfg_host_pages``      28       ``HOST_PAGES``
======================  =======  ==========================================================
