=====================================
Hualpen-IMC Interface Specification
=====================================

1 Overview
==========

Hualpen-IMC is an inline memory compression and tiering controller placed
between the last-level cache and one DDR5 controller. Host memory is divided
into 4 KiB pages. Each page is held in one of four tiers: as a near page in an
uncompressed 4 KiB frame, as a compressed page in up to seven 512-byte chunks
of a compressed pool, as a zero page with no storage, or (variant F) as a far
page in a frame behind the far-tier link. A translation table in DRAM records
the state and location of every page. Pages move between tiers in the
background while host traffic continues, and software changes pool boundaries
and policies through commands and shadowed registers.

The block has one clock, ``clk``, at 333 MHz, and one synchronous active-low
reset, ``rst_n``. Variant N is ``hic_top_n``. Variant F is ``hic_top_f``, which
adds the far tier and the ``m_far_`` master port. Everything in this document
applies to both variants unless it names one.

This document states every rule that is visible at the ports and registers.
Each rule carries a requirement ID (``HIC-<area>-<number>``) that the
verification plan traces. The areas are listed below.

========  ==============================================================
Area      Covers
========  ==============================================================
``IF``    port list, reset values of outputs
``AXI``   host AXI4 subset, requests answered by the port
``ORD``   ordering and same-address outcomes
``DN``    downstream master ports
``MEM``   DRAM regions, translation entry, bitmaps, chunk layout
``PG``    page states and lookup outcomes
``MIG``   migrations and what the host sees during them
``MD``    metadata cache and its errors
``ERR``   error responses, error log, counters
``REG``   register map and fields
``POL``   policy set, epochs, heat
``CMD``   command and completion queues, commands
``RST``   reset and enable
``ENG``   compressor and decompressor behaviour
``PRF``   performance targets and their measurement
========  ==============================================================

2 Ports
=======

2.1 Clock, reset and interrupt
------------------------------

The following table lists the clock, reset and interrupt ports.

=========  =====  =====  =========  ===============================================
Signal     Dir    Width  Reset      Description
=========  =====  =====  =========  ===============================================
``clk``    in     1                 clock, 333 MHz
``rst_n``  in     1                 synchronous reset, active low
``irq``    out    1      0          level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
=========  =====  =====  =========  ===============================================

2.2 Host ports
--------------

The two host ports ``s0_`` and ``s1_`` are AXI4 slaves with identical signal
sets. The following table lists the signals of one port, with ``s*_``
standing for ``s0_`` or ``s1_``. An output whose reset column is blank is
undefined while its valid is low.

=================  =====  =====  =====  ==================================================
Signal             Dir    Width  Reset  Description
=================  =====  =====  =====  ==================================================
``s*_awid``        in     8             write ID
``s*_awaddr``      in     40            write address
``s*_awlen``       in     8             beats minus one
``s*_awsize``      in     3             must be 6 (64 bytes)
``s*_awburst``     in     2             INCR or WRAP
``s*_awlock``      in     1             treated as a normal access
``s*_awcache``     in     4             ignored
``s*_awprot``      in     3             ignored
``s*_awqos``       in     4             ignored
``s*_awvalid``     in     1
``s*_awready``     out    1      0
``s*_wdata``       in     512           one 64-byte line per beat
``s*_wstrb``       in     64            byte enables
``s*_wlast``       in     1
``s*_wvalid``      in     1
``s*_wready``      out    1      0
``s*_bid``         out    8
``s*_bresp``       out    2
``s*_bvalid``      out    1      0
``s*_bready``      in     1
``s*_arid``        in     8             read ID
``s*_araddr``      in     40            read address
``s*_arlen``       in     8             beats minus one
``s*_arsize``      in     3             must be 6 (64 bytes)
``s*_arburst``     in     2             INCR or WRAP
``s*_arlock``      in     1             treated as a normal access
``s*_arcache``     in     4             ignored
``s*_arprot``      in     3             ignored
``s*_arqos``       in     4             ignored
``s*_arvalid``     in     1
``s*_arready``     out    1      0
``s*_rid``         out    8
``s*_rdata``       out    512
``s*_rresp``       out    2
``s*_rlast``       out    1
``s*_rvalid``      out    1      0
``s*_rready``      in     1
=================  =====  =====  =====  ==================================================

2.3 DDR master ports
--------------------

The two master ports ``m0_`` and ``m1_`` are AXI4 masters to the DDR5
controller with identical signal sets. Both address the same DRAM. The
following table lists the signals of one port, with ``m*_`` standing for
``m0_`` or ``m1_``. An output whose reset column is blank is undefined
while its valid is low. Constant outputs hold their value in every cycle
(HIC-IF-01).

=================  =====  =====  ==========  =============================================
Signal             Dir    Width  Reset       Description
=================  =====  =====  ==========  =============================================
``m*_awid``        out    8                  class and source, HIC-DN-05
``m*_awaddr``      out    40                 DRAM byte address, 64-byte aligned
``m*_awlen``       out    8      0           constant 0 (one beat)
``m*_awsize``      out    3      6           constant 6 (64 bytes)
``m*_awburst``     out    2      1           constant INCR
``m*_awlock``      out    1      0           constant 0
``m*_awcache``     out    4      4'b0011     constant, normal non-cacheable bufferable
``m*_awprot``      out    3      0           constant 0
``m*_awqos``       out    4                  traffic class, HIC-DN-05
``m*_awvalid``     out    1      0
``m*_awready``     in     1
``m*_wdata``       out    512
``m*_wstrb``       out    64
``m*_wlast``       out    1      1           constant 1
``m*_wvalid``      out    1      0
``m*_wready``      in     1
``m*_bid``         in     8
``m*_bresp``       in     2
``m*_bvalid``      in     1
``m*_bready``      out    1      0
``m*_arid``        out    8                  class and source, HIC-DN-05
``m*_araddr``      out    40                 DRAM byte address, 64-byte aligned
``m*_arlen``       out    8      0           constant 0 (one beat)
``m*_arsize``      out    3      6           constant 6 (64 bytes)
``m*_arburst``     out    2      1           constant INCR
``m*_arlock``      out    1      0           constant 0
``m*_arcache``     out    4      4'b0011     constant, normal non-cacheable bufferable
``m*_arprot``      out    3      0           constant 0
``m*_arqos``       out    4                  traffic class, HIC-DN-05
``m*_arvalid``     out    1      0
``m*_arready``     in     1
``m*_rid``         in     8
``m*_rdata``       in     512
``m*_rresp``       in     2
``m*_rlast``       in     1                  ignored, every burst has one beat
``m*_rvalid``      in     1
``m*_rready``      out    1      0
=================  =====  =====  ==========  =============================================

2.4 Far port (variant F)
------------------------

The far port ``m_far_`` exists only in ``hic_top_f``. It is an AXI4 master
with the signal set of Section 2.3 except for the data width. The following
table lists the signals that differ.

====================  =====  =====  =====  ==========================================
Signal                Dir    Width  Reset  Description
====================  =====  =====  =====  ==========================================
``m_far_awlen``       out    8      1      constant 1 (two beats)
``m_far_awsize``      out    3      5      constant 5 (32 bytes)
``m_far_wdata``       out    256           one half line per beat
``m_far_wstrb``       out    32
``m_far_wlast``       out    1             high on the second beat
``m_far_arlen``       out    8      1      constant 1 (two beats)
``m_far_arsize``      out    3      5      constant 5 (32 bytes)
``m_far_rdata``       in     256
``m_far_rlast``       in     1             ignored, the second beat ends the burst
====================  =====  =====  =====  ==========================================

2.5 Register port
-----------------

The register port is an APB4 slave. The following table lists its signals.

=====================  =====  =====  =====  ==============================================
Signal                 Dir    Width  Reset  Description
=====================  =====  =====  =====  ==============================================
``s_apb_psel``         in     1
``s_apb_penable``      in     1
``s_apb_pwrite``       in     1
``s_apb_paddr``        in     12            byte offset, bits 1:0 ignored
``s_apb_pwdata``       in     32
``s_apb_pstrb``        in     4             byte lane enables of a write
``s_apb_pprot``        in     3             ignored
``s_apb_pready``       out    1      0      high in every access phase
``s_apb_prdata``       out    32            valid in the cycle ``pready`` is high
``s_apb_pslverr``      out    1      0      high only in an access phase
=====================  =====  =====  =====  ==============================================

2.6 Parameters
--------------

Both top levels take the parameters in the following table. Every value other
than the default is for simulation and for layout trials of a reduced block;
the limits and figures of this specification hold at the defaults.

======================  ==========  ==================================================
Parameter               Default     Description
======================  ==========  ==================================================
``EPOCH_CYCLES_RESET``  1,000,000   reset value of ``EPOCH_CYCLES`` and its active copy
``RD_SLOTS``            64          read bursts and read lines outstanding per host
                                    port, a power of two from 2 to 64
``WR_SLOTS``            32          write bursts and write lines outstanding per host
                                    port, a power of two from 2 to 32
``MC_SETS``             128         sets per metadata cache bank, a power of two from
                                    2 to 128
``MC_MSHRS``            16          metadata miss handlers, a power of two from 2 to 16
``MC_WBUF``             16          metadata write-back buffer entries, a power of two
                                    from 2 to 16
``COMP_ENGINES``        4           compressor engines, from 2 to 4
``DECOMP_ENGINES``      4           decompressor engines, from 2 to 4
``LOCK_ENTRIES``        32          lock entries, which are also the migration
                                    contexts, a power of two from 4 to 32
``LOCK_RESERVE``        8           lock entries kept for demand promotes, below
                                    ``LOCK_ENTRIES``
``COPY_TASKS``          64          copier tasks, a power of two from
                                    ``2 x LOCK_ENTRIES`` to 64
``COPY_SLOTS``          64          copier line slots, a power of two from 32 to 64
``DJ_JOBS``             32          decompress-only jobs, a power of two from 2 to
                                    ``COPY_TASKS / 2``
======================  ==========  ==================================================

A reduced block keeps every port, field and identifier at its full width.
Slot numbers in downstream IDs stay below ``RD_SLOTS`` or ``WR_SLOTS``, and
migration slot numbers below ``COPY_SLOTS``. Miss handler and write-back
buffer numbers in metadata source IDs stay below ``MC_MSHRS`` and
``MC_WBUF``, and the metadata cache holds ``4 x 8 x MC_SETS`` entries. At
most ``LOCK_ENTRIES`` pages are in transition, and lock entries are shared
between demand promotes and background migrations as HIC-MIG-11 gives.
Because a walker job never takes the last free decompressor engine, a block
with two decompressor engines runs one walker job at a time.

Every burst length of HIC-AXI-01 is served at every value of ``RD_SLOTS`` and
``WR_SLOTS``. A read burst of more lines than ``RD_SLOTS`` starts its beats
once its first line has returned and heads its ID, and its later lines take
the slots that its own beats free, so it holds the R channel of its port
until its last beat. Such a burst is therefore slower than at the defaults,
but its beats stay back to back and in ID order (HIC-ORD-03, HIC-ORD-04). A
write line frees its slot when it completes, so a write burst of more lines
than ``WR_SLOTS`` takes its W beats as its earlier lines complete.

Both variants have been linted and elaborated at the defaults and at the
reduced block of ``make reduced`` (``RD_SLOTS=16 WR_SLOTS=8 MC_SETS=32
MC_MSHRS=4 MC_WBUF=4 COMP_ENGINES=2 DECOMP_ENGINES=2 LOCK_ENTRIES=16
LOCK_RESERVE=4 COPY_TASKS=32 COPY_SLOTS=32 DJ_JOBS=2``). No other value has
been elaborated. The lower limits in the table above have not been
elaborated. ``make reduced-test`` runs ``smoke``, ``promote_read``,
``demote`` and ``long_bursts`` on N with ``RD_SLOTS=16 WR_SLOTS=8
LOCK_ENTRIES=16 LOCK_RESERVE=4 COPY_TASKS=32 COPY_SLOTS=32 DJ_JOBS=2`` and the
other sizes at their defaults, and all four pass at seed 1. No block with
reduced cache sizes or engine counts has been simulated at the top level,
because the testbench reaches into the metadata cache macros. The read
channel unit testbench runs at ``RD_SLOTS`` of 64, 16 and 2.

**HIC-IF-01** The outputs described as constant in Sections 2.3 and 2.4 hold
their values in every cycle, including reset. ``m*_awqos`` and ``m*_arqos``
are not among them (HIC-DN-05).

**HIC-IF-02** ``pready`` is high in every APB access phase, so every transfer
completes without wait states. ``pslverr`` is high only in an access phase
that answers an error.

3 Host interface
================

3.1 Supported bursts
--------------------

Every beat on a host port moves one whole 64-byte line. A burst is split into
line requests, and each line is served according to the state of the page it
falls in (Section 5).

**HIC-AXI-01** A burst is supported when ``AxSIZE`` is 6 and ``AxBURST`` is
INCR within one 4 KiB page, or WRAP with ``AxLEN`` of 1, 3, 7 or 15. The start
address is aligned down to its 64-byte line. Beat ``n`` of an INCR burst
addresses line ``(addr >> 6) + n``. A WRAP burst wraps within the block of
``AxLEN+1`` lines that contains its start line.

**HIC-AXI-02** An INCR burst crosses a 4 KiB boundary when its start line
within the page (``addr[11:6]``) plus ``AxLEN`` is above 63. AXI forbids such a
burst, and the port answers it as an unsupported burst (HIC-AXI-07). Note that
this limits INCR bursts to 64 beats.

**HIC-AXI-03** In a write, ``WSTRB`` selects the bytes written. Bytes whose
strobe is low keep their previous value. A beat with no strobe set changes
no byte and otherwise follows the rules of any write. On a near page it is
written downstream with every strobe low, and B waits for that write's
response (HIC-ORD-06).

**HIC-AXI-04** ``AxLOCK`` is treated as a normal access and the response is
never EXOKAY. ``AxCACHE``, ``AxPROT`` and ``AxQOS`` have no effect.

**HIC-AXI-05** A burst is outstanding from its address handshake until its
last response handshake. Each port accepts at least 64 outstanding read
bursts and at least 32 outstanding write bursts, and it may hold a few more
while their responses drain. Below those counts ``arready`` may still be
held low while 8 accepted read bursts of that port wait for line slots or
lookups, and ``arready`` (``awready``) while the 8 hazard places of that
channel are taken (HIC-ORD-11). A master that sends many AWs ahead of their
W data is throttled at 32. Every burst is eventually accepted.

**HIC-AXI-06** ``wready`` is asserted only for a W beat whose AW has been
accepted, so a W beat is never taken before its AW. The write is ordered at
its AW handshake.

3.2 Requests answered by the port
---------------------------------

Some bursts are answered by the port without any memory access. A read burst
answered this way returns ``AxLEN+1`` beats with the error response and
``RLAST`` on the last. A write burst answered this way has all its W beats
accepted and gets one B with the error response.

**HIC-AXI-07** The port answers a burst without memory access in the cases of
the following table, checked in the order of the table. The first matching
case gives the response and the error log code. Each such burst writes one
error log record and increments ``CNT_HOST_ERR`` by one.

=====  ============================================================  =========  ===================
Order  Case                                                          Response   Error log code
=====  ============================================================  =========  ===================
1      ``CTRL.ENABLE`` is 0 at the address handshake                 SLVERR     ``HIC_EC_DISABLED``
2      FIXED burst, ``AxSIZE`` not 6, WRAP with ``AxLEN`` not in     SLVERR     ``HIC_EC_UNSUP``
       {1, 3, 7, 15}, INCR crossing 4 KiB (HIC-AXI-02), or the
       reserved burst type 3
3      start page (``addr[39:12]``) at or above ``HOST_PAGES``       DECERR     ``HIC_EC_DECODE``
=====  ============================================================  =========  ===================

**HIC-AXI-08** A burst answered by the port takes no part in the ordering of
Section 3.3 except that its response keeps its place in the ID order of its
port and direction.

**HIC-AXI-09** The records of port-answered bursts enter the error log at
most one every three cycles, and a channel holds ``AxREADY`` low while its
record waits. The four channels (reads and writes of both ports) are admitted
in round robin, from the channel after the one admitted last, so a waiting
channel is admitted before any other channel is admitted twice. While both
ports offer such bursts in every cycle, each port has about half of them
accepted.

3.3 Responses and ordering
--------------------------

Host-visible order is acceptance order. The block keeps this order for every
page state and across every migration.

**HIC-ORD-01** A read burst is ordered at its AR handshake and a write burst
at its AW handshake. A read of a line returns the bytes of the last write to
that line ordered before the read, merged byte by byte over all earlier
writes according to their strobes. Bytes never written read as the page's
initial content, which is zero after INIT.

**HIC-ORD-02** Bursts accepted in the same cycle are ordered port 0 before
port 1, and on one port the write before the read.

**HIC-ORD-03** Responses return in AXI ID order per port and direction. The
order of responses with different IDs, and between the two ports, is free.

**HIC-ORD-04** The beats of one read burst are returned back to back, with no
beat of another burst between them. ``RVALID`` may drop between beats.

**HIC-ORD-05** ``RRESP`` is given per beat and is the response of that line.
``BRESP`` is DECERR for a burst answered with a decode error, otherwise SLVERR
if any line of the burst got SLVERR, otherwise OKAY.

**HIC-ORD-06** A write response is sent only after every line of the burst has
its downstream write response, or has been completed without a downstream
access. Write responses are never posted.

**HIC-ORD-07** Two writes to one line are applied in their order, so the later
one's strobed bytes win. A write to a line and a read of another line of the
same page are independent, and their relative timing is free.

**HIC-ORD-08** A burst is checked against ``CTRL.ENABLE`` as the register
stands at its address handshake. A burst accepted in the cycle in which an APB
write to ``CTRL`` completes may see either value.

**HIC-ORD-09** A write line answered SLVERR without a memory access changes
nothing. A write line answered SLVERR because of a downstream error leaves
the bytes it strobed undefined until they are written again.

3.4 Requests that meet
----------------------

**HIC-ORD-10** Where requests meet on one address or resource, the outcome is
the one given in the following table. Where the table says the order is free,
a test must accept every order.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Meeting
     - Outcome
   * - read and write of one line
     - acceptance order (HIC-ORD-01, HIC-ORD-02)
   * - two writes of one line
     - acceptance order, the later strobed bytes win
   * - two reads of one line
     - both return the same data, the order of their responses is free
       across IDs
   * - accesses to different lines of one page
     - independent, order free, also while the page migrates
   * - host access and migration of its page
     - Section 6.2, never stale data or a lost write
   * - host access and INIT of its page
     - not specified, software keeps traffic away from pages being
       initialised
   * - host access and any other command
     - the command's moves follow Section 6.2, and the host sees no change
       of data
   * - demand write and a full lock table or no free frame
     - the write is held, then SLVERR after ``ALLOC_TIMEOUT`` (HIC-PG-05)
   * - demand read of a compressed page and a full lock table or no free
       frame
     - decompress-only read (HIC-PG-04)
   * - miss and full miss handlers, full banks or full downstream queues
     - the request waits, with no error
   * - miss and a set with every way pinned
     - SLVERR (HIC-MD-06)
   * - commit of a promote whose frame holds a host write and a set with
       every way pinned
     - the lock stays and the commit is made once a way is clean, with host
       lines of the page answered as HIC-MD-10 gives
   * - ``CTRL`` write and a burst handshake in one cycle
     - either value (HIC-ORD-08)
   * - ``POLICY_COMMIT`` and an epoch tick in one cycle
     - applied at that tick or the next (HIC-POL-02)
   * - counter clear and an increment in one cycle
     - the increment may be lost (HIC-ERR-07)
   * - error log push and pop in one cycle
     - both take effect, the push is dropped only if the log was full
       before the pop
   * - completion push and ``CPL_POP`` in one cycle
     - both take effect
   * - ``CMD_PUSH`` and a running command
     - the record waits in the queue, commands run in push order
   * - FLUSH and traffic
     - entries dirty when FLUSH starts are written back, entries dirtied
       during it may stay dirty
   * - RESIZE and allocations near the limit
     - no index is handed out inside the fenced space (HIC-CMD-06)
   * - a burst and an older burst of its port that waits for the same lines
     - the later burst passes it unless both are reads of one ID
       (HIC-ORD-11)

**HIC-ORD-11** A read burst that overlaps an older write burst, or a write
burst that overlaps an older burst of either direction, waits for that
burst to complete before it presents a line (HIC-ORD-01, HIC-ORD-07). The
compare covers both ports and takes bits [11:0] of the page number, so it
also holds a burst behind an older one to a page whose number differs only
above bit 11. A waiting burst takes one of 8 hazard places of its channel,
and so does every later read burst of its ID while it waits, because read
responses of one ID leave in order (HIC-ORD-03). Every other burst of the
port passes the waiting ones, so a held write (HIC-PG-05, Section 6.2)
delays only later requests to its own lines and the reads of one ID behind
them. A burst that meets no older burst to its lines waits for a hazard
place only while all 8 places of its channel hold bursts that wait, and
then only until one of them stops waiting. A waiting write keeps
its buffered lines, and W beats of later bursts wait while every write
buffer slot of the port holds such a line.

4 Memory organisation
=====================

4.1 DRAM regions
----------------

Host addresses are 40 bits. Host page ``P`` covers bytes ``P*4096`` to
``P*4096+4095``. Behind the block, DRAM holds four regions, each placed by a
geometry register that gives its base as a 4 KiB page number. The managed
region is divided into 512-byte chunks numbered from 0, and eight chunks make a
4 KiB frame, so frame ``f`` holds chunks ``8f`` to ``8f+7``.

The following table gives the regions and the address of each item in them.

=====================  ==============================================  ===================================
Region                 Byte address of an item                         Size in bytes
=====================  ==============================================  ===================================
Translation table      entry of page ``P``: ``TT_BASE*4096 + P*32``    ``HOST_PAGES*32``
Chunk bitmap           bit of chunk ``c``: byte ``CBMP_BASE*4096 +     ``MGD_CHUNKS/8``
                       c/8``, bit ``c%8``
Frame bitmap           bit of bitmap index ``i``: byte                 ``(MGD_CHUNKS/8 + FAR_FRAMES)/8``,
                       ``FBMP_BASE*4096 + i/8``, bit ``i%8``           rounded up to 64
Managed region         chunk ``c``: ``MGD_BASE*4096 + c*512``,         ``MGD_CHUNKS*512``
                       frame ``f``: ``MGD_BASE*4096 + f*4096``
Far region (F)         far frame ``k``: ``FAR_BASE*4096 + k*4096``     ``FAR_FRAMES*4096``, on the far port
=====================  ==============================================  ===================================

**HIC-MEM-01** Every address in the table is formed exactly as given. Line
``n`` (0 to 63) of a page held in frame ``f`` starts at
``MGD_BASE*4096 + f*4096 + n*64``. A far page in far frame ``k`` has line
``n`` at ``FAR_BASE*4096 + k*4096 + n*64`` on the far port, as two 32-byte
beats, lower half first.

**HIC-MEM-02** Software places the regions so that they do not overlap and
lie inside the DRAM. The block does not check this.

**HIC-MEM-03** The pool limit divides the managed region. Chunks with index
below the limit belong to the compressed pool, and frames ``f`` with
``8f`` at or above the limit are near frames. The limit, ``MGD_CHUNKS`` and
every RESIZE target are multiples of 4,096 chunks (2 MiB), so no 64-byte
bitmap line covers both pools. An index is handed out only when it lies
inside its pool's bound at that moment, including an index that was fetched
into a free cache before the bound moved.

**HIC-MEM-04** The frame bitmap holds one bit per managed frame at index
``f`` for ``f`` from 0 to ``MGD_CHUNKS/8 - 1``. In variant F the bit of far
frame ``k`` follows at index ``MGD_CHUNKS/8 + k``. Bits of managed frames
below the pool limit are never set.

**HIC-MEM-05** A bitmap bit is 1 when its chunk or frame is used and 0 when it
is free. After a FLUSH command completes on an idle block (no host request,
migration or command outstanding), each bit in a pool's bounds is 1 exactly
when the chunk or frame is named by a page in the near, compressed or far
state, or is held by a page that entered the error state (Section 7.3). No
chunk or frame is named by two pages. Bits outside a pool's current bounds
are 0 once every resize has completed with status OK.

**HIC-MEM-06** Between FLUSH commands a bitmap bit may be 1 for a free index
that sits in an on-chip free cache. The DRAM copy of a translation entry may
be older than the cached copy until the entry is written back.

4.2 Translation entry
---------------------

A translation entry is 32 bytes, stored as four 64-bit words. Word ``w`` is at
byte offset ``8*w`` of the entry and is little-endian. Each word is a (64,57)
SECDED codeword, so an entry carries 228 payload bits.

**HIC-MEM-07** Payload bit ``p`` (0 to 227) is data bit ``p % 57`` of word
``p / 57``. A data word ``d[56:0]`` is encoded into codeword ``c[63:0]`` in
three steps:

1. Data bit ``k`` is placed at the ``k``-th position in ascending order of
   the positions 1 to 63 that are not powers of two. Data bit 0 goes to
   position 3, bit 1 to 5, bit 2 to 6, bit 3 to 7, bit 4 to 9, and bit 56 to
   63.
2. Check bit ``c[2^j]`` (``j`` from 0 to 5, positions 1, 2, 4, 8, 16 and
   32) is the XOR of every ``c[i]``, ``i`` from 1 to 63 and not a power of
   two, for which bit ``j`` of ``i`` is set.
3. ``c[0]`` makes the parity of all 64 bits even.

A codeword of all zeros is valid and carries zero data. Data ``57'h1``
encodes to ``64'h000000000000000F`` and data ``57'h2`` to
``64'h0000000000000033``. A near page in frame ``0x1234`` with all other
fields zero has word 0 ``64'h00091A010000011C`` and words 1 to 3 zero.

**HIC-MEM-08** On decoding, the syndrome ``s`` is the XOR of the positions
``i`` (1 to 63) whose bit is set, and ``q`` is the parity of all 64 bits. With
``s`` = 0 and ``q`` = 0 the word is correct. With ``q`` = 1 a single error
at position ``s`` is corrected (``s`` = 0 means bit 0). With ``s`` nonzero
and ``q`` = 0 the word has an uncorrectable double error. An entry has a
single error when at least one word has one and no word has a double error.
It has an uncorrectable error when any word has a double error.

The following table gives the payload fields (``HIC_E_*`` in the RTL
definitions).

===============  ==============  =============================================================
Field            Payload bits    Meaning
===============  ==============  =============================================================
state            [2:0]           0 ZERO, 1 NEAR, 2 COMP, 3 FAR, 4 ERROR, 5 to 7 reserved
incompressible   [3]             the page's LZ4 output exceeded 3,584 bytes at its last demote
length           [15:4]          compressed length in bytes (COMP only)
heat             [23:16]         access heat
stamp            [31:24]         low 8 bits of the epoch of the last heat update
slot ``k``       [32+28k +: 28]  ``k`` from 0 to 6, chunk indices of a COMP page
===============  ==============  =============================================================

**HIC-MEM-09** The fields of each state are used as in the following table.
Fields not listed are zero when the block writes the entry. An all-zero entry
is a valid zero page.

=========  ===========================================================================
State      Fields
=========  ===========================================================================
ZERO       slots and length zero
NEAR       slot 0 is the frame index ``f``, with ``8f`` at or above the pool limit
COMP       length from 1 to 3,584, slots 0 to ``n-1`` hold the chunk indices with
           ``n`` = ceil(length/512), all below the pool limit
FAR        slot 0 is the far frame index, below ``FAR_FRAMES``
ERROR      other fields carry no meaning, and the page answers SLVERR until INIT
=========  ===========================================================================

**HIC-MEM-10** A reserved state (5 to 7) is treated as ERROR. In variant N the
FAR state is also treated as ERROR. An access to such a page does not change
its entry, and a write-back of the entry (for example after a corrected
single error) keeps its state, except where Section 7.2 sets it to ERROR.

4.3 Compressed page layout
--------------------------

**HIC-MEM-11** A compressed page is one LZ4 block (the block format of the
LZ4 block format description, without frame header or checksum) of
``length`` bytes that decodes to exactly 4,096 bytes. Block byte ``b`` is
stored at byte ``b % 512`` of the chunk in slot ``b / 512``. The bytes after
the block in its last chunk are undefined. liblz4 (``LZ4_decompress_safe``)
decodes every block the design writes.

**HIC-MEM-12** A page whose LZ4 block would exceed 3,584 bytes (seven chunks)
is not stored compressed.

4.4 Downstream transactions
---------------------------

**HIC-DN-01** Every DRAM transaction is one 64-byte beat at a 64-byte aligned
address. Every far transaction is one 64-byte line as two 32-byte beats.

**HIC-DN-02** No two DRAM transactions to the same 64-byte line are in flight
at once, across both master ports, when one of them is a write. A transaction
is in flight from its address handshake to its response handshake. No two far
transactions to one line are in flight at once when one is a write.

**HIC-DN-03** Every DRAM access falls inside the translation table, a bitmap,
or the managed region. A demand access to a near page addresses its own frame.

**HIC-DN-04** Write data on each master port follows the order of its write
addresses. A write address is issued only when all its data can follow
without waiting for the host.

**HIC-DN-05** The block accepts responses in any order across IDs. It keeps
at most one read and one write in flight per ID on each master port. The
downstream ID and ``AxQOS`` name the traffic class, as in the following
table. ``AxQOS`` is meaningful only while ``AxVALID`` is high.

==========  ====================================  ==========  ============================
Class       ``AxID``                              ``AxQOS``   Traffic
==========  ====================================  ==========  ============================
demand      ``{1'b0, host port, slot[5:0]}``      8           host line accesses
metadata    ``{2'b10, source[5:0]}``              12 (0xC)    translation entries, bitmaps
migration   ``{2'b11, slot[5:0]}``                4           page data moved by migrations
==========  ====================================  ==========  ============================

**HIC-DN-06** A downstream response other than OKAY or EXOKAY is an error.
EXOKAY is taken as OKAY for every class, including demand accesses, fills and
write-backs. What an error causes depends on the traffic and is given in
Sections 5, 6 and 7.

**HIC-DN-07** On each master port's AR and AW channels, the migration class
and the metadata class each get at least one issue slot in every four address
handshakes while they have requests waiting, however busy the demand class
is. A metadata slot that the metadata class does not use goes to the
migration class when it has a request waiting. Demand has priority for the
other slots.

5 Page states and lookups
=========================

Every line request looks up the translation entry of its page in the metadata
cache and is served according to the state found. The following table gives
the outcome for each state when no migration holds the page.

=======  ==========================================  ==========================================
State    Read of a line                              Write of a line
=======  ==========================================  ==========================================
NEAR     read from the frame                         written to the frame
ZERO     zeros, OKAY, no DRAM access                 starts a zero promote (Section 6)
COMP     decompressed, the line returned as soon     starts a compressed promote (Section 6)
         as it is produced, a promote may start
FAR      read from the far frame (variant F)         written to the far frame (variant F)
ERROR    SLVERR, no memory access                    SLVERR, no memory access
=======  ==========================================  ==========================================

**HIC-PG-01** A line of a near page is read or written at its frame address
(HIC-MEM-01). The response of the line is the downstream response, with any
error turned into SLVERR and logged with ``HIC_EC_DEM_RD`` or
``HIC_EC_DEM_WR``.

**HIC-PG-02** A read of a zero page returns 64 zero bytes with OKAY, makes no
memory access and increments ``CNT_ZERO_RD``.

**HIC-PG-03** An access to a page in the error state, or in a state treated
as ERROR, answers SLVERR, makes no memory access and increments
``CNT_ERR_PAGE``. It writes no error log record.

**HIC-PG-04** A read of a compressed page starts a promote when promotion is
enabled (``POLICY_EN.PROMOTE``), the page's heat is at or above
``PROMOTE_TH``, a frame and a lock entry are free, the page is not in a
disabled range, no walk recovers frames (HIC-MIG-12), and (variant F) the far
tier is not draining (``STATUS.FAR`` is not 2). Otherwise it is served by a
decompress-only job that returns the requested lines and changes nothing.
Lines of the read that reach the decompressors after that job has ended are
served by another decompress-only job. Either way each line is returned as
soon as the decompressor produces it.

A frame is free while the frame pool holds one, even when it has not yet been
fetched from the frame bitmap. A read that finds a free frame but none ready
to hand out waits for one and then starts its promote. It is served by a
decompress-only job instead once the frame pool is empty, while a held write
waits for a frame or lock entry (HIC-PG-05), or once the read itself has
waited ``ALLOC_TIMEOUT`` cycles since it first waited for a frame. Every read
has its own deadline, so a read that loses each arriving frame to other
requests still stops waiting on time. Held writes are served first because a
read can always be served without a promote.

No read or write waits for a frame longer than ``ALLOC_TIMEOUT + 16`` cycles
from the cycle it first waits for one. By then it has been released to
replay, after which a read is served by its promote or by a decompress-only
job, and a write is answered as HIC-PG-05 gives. A read that is held behind
the lock of another migration in between waits for that migration, not for a
frame, and keeps its deadline.

**HIC-PG-05** A write to a compressed or zero page always needs a promote.
When no frame or lock entry is free, the write is held. A held write that has
not started after ``ALLOC_TIMEOUT`` cycles completes with SLVERR and writes an
error log record with ``HIC_EC_ALLOC_TO``. The page is unchanged. A held
write delays later requests of its port only as HIC-ORD-11 gives.

**HIC-PG-06** A read of a far page is served from the far port, and a write
is written there. A far error response answers SLVERR for the line and is
logged with ``HIC_EC_DEM_RD`` or ``HIC_EC_DEM_WR``, info bit 2 set.

**HIC-PG-07** A read or write of a line of a page held by a migration follows
Section 6.2.

6 Migrations
============

6.1 Kinds and triggers
----------------------

A migration moves one page and holds one of the 32 entries of the page lock
table from the moment it reads the page's entry until it commits or aborts.
Eight entries are kept for demand-triggered promotes. A commit writes the
page's new entry and releases the lock in one step, after which every host
request sees the new location. The following table lists the kinds.

======================  ===========================  ==================================================
Kind                    Source to destination        Started by
======================  ===========================  ==================================================
Promote (compressed)    chunks to a new frame        demand read (HIC-PG-04), demand write, range disable
Promote (zero)          nothing to a new frame       demand write
Demote                  frame to chunks, or to zero  background demotion of a cold near page
Demote to far (F)       frame to a far frame         background demotion of a near page whose
                                                     incompressible flag is set
Promote from far (F)    far frame to a frame         background promotion of a hot far page, FAR_DRAIN
Frame compact           frame to a new frame         RESIZE that grows the pool
Evacuate                chunks to new chunks         RESIZE that shrinks the pool
Chunk compact           chunks to new chunks         COMPACT
======================  ===========================  ==================================================

**HIC-MIG-01** Every page has exactly one valid location at every commit. A
migration that aborts leaves the page's entry unchanged and returns the
locations it allocated to their pools.

**HIC-MIG-02** A demote reads the frame into a compressor. An all-zero page
becomes a zero page and uses no chunk. A page whose block fits in seven
chunks becomes a compressed page. A page whose block exceeds 3,584 bytes
stays near and gets its incompressible flag set. A near page whose flag is
set is never compressed again. In variant F, with the far tier online and
``POLICY_EN.FAR_DEMOTE`` set, a later demote moves it to a far frame, and
otherwise it is not demoted. A demote that cannot allocate a chunk still
compresses the whole page. It then aborts, unless the block exceeds 3,584
bytes, in which case the page gets its incompressible flag set as above. A
demote candidate in a disabled range or in the range of a running INIT is
dropped before it takes a lock.

**HIC-MIG-03** A location that host requests could reach is returned to its
pool only after every demand access that could still reach it has completed.
This covers the source of a committed migration and the frame of an aborted
promote, to which held requests may already have been redirected. A
destination that was never reachable (that of an aborted demote, including a
demote to far aborted by a drain, or of a demote that found an all-zero or
incompressible page) is returned at once.

A read served by a decompressor (the triggering read of a promote or a
decompress-only read) reaches only chunks. A frame or far frame is therefore
returned without waiting for such reads, while a chunk waits for them too.

A migration's locations to return form one free record, which leaves the
migration's context when the migration commits or is released. A record
whose grace period is over goes to the allocator at once. Any other record
waits in a grace queue of 32 records, one queue for frames and far frames
and one for chunks, and is returned once two grace periods of its class
have ended after the commit. A context keeps its record only while the
queue of that record is full, and until the record has left, the context
takes no new migration and its lock entry is not free for HIC-PG-04,
HIC-PG-05 and HIC-MIG-11.
No commit or release therefore waits for the record of an earlier
migration, and no lock time of HIC-MIG-14 contains a grace period of
chunks.

A grace period of frames lasts as long as the longest demand access to a
near or far page, or redirected to a frame, that was in flight when it
began. A grace period of chunks also waits for reads served by a
decompressor, which wait for an engine start and are bounded by
HIC-MIG-15, so it can last up to that bound. Under a load of reads of
compressed pages these reads make it the longer of the two.

6.2 Host requests during a migration
------------------------------------

The following table gives what a host read or write of a line sees while its
page is held by each migration kind.

======================  ==================================================  ==================================================
Kind                    Read of a line                                      Write of a line
======================  ==================================================  ==================================================
Promote (compressed)    the triggering read is forwarded from the           full-line write: redirected to the frame and the
                        decompressor, other reads are held until their      copy of that line is dropped, or held until the
                        line is in the frame (copied or written by the      copy write of that line completes if it is already
                        host) and then redirected there                     in flight. Partial write: held until the
                                                                            decompressed line is written, then redirected
Promote (zero)          zeros until the copy write of the zero line has     as for a compressed promote, with zeros as the
                        completed, then redirected                          old line
Demote                  served from the frame                               the demote aborts, the write is held until the
                                                                            release and then served at the frame
Demote to far,          served from the source                              served at the source, the line is marked dirty
promote from far,                                                           and copied again. A write to a line whose copy
frame compact                                                               is in flight is held until its copy write
                                                                            completes
Evacuate,               held until the commit, then replayed                held until the commit, then replayed
chunk compact
======================  ==================================================  ==================================================

**HIC-MIG-04** During a promote, a host write whose 64 strobes are all set is
redirected to the new frame and the copy of that line is dropped. A write
with any strobe clear is held until the decompressed (or zero) line has been
written to the frame and then redirected, so the line holds the old bytes
merged with the new ones. A held write keeps its order against later
requests to the same line.

**HIC-MIG-05** The commit of a migration is conditional. A demote whose page
received a host write since the lock was taken aborts and the page stays near
with the written data. A copy migration (demote to far, promote from far,
frame compact) with any dirty line, or with a host write to the source still
in flight, does not commit and copies the dirty lines again once the writes
that dirtied them have completed. After a second cancelled commit the final
pass holds host writes to the page until the commit, so every copy finishes.
A later request to the line of such a held write waits for it as well, and
requests to other pages wait for it only as HIC-ORD-11 gives.

**HIC-MIG-06** Requests held during a migration replay in their order after
the commit or abort and see the page's new entry.

**HIC-MIG-07** Two operations on one page never both act on the old entry. In
particular a read burst of several lines to a compressed page starts exactly
one promote, a heat update that follows a commit does not restore the old
entry, and a write that follows a demote commit is served by the new entry.

6.3 Migration errors
--------------------

**HIC-MIG-08** A migration read or write that gets an error response is
retried once, and a decompress job that finds a malformed block reads the
chunks once more. If the second attempt also fails, the outcome depends on
whether a host write has been redirected to the destination, as in the
following table. Each failure after the retry writes an error log record
with ``HIC_EC_MIG_RD``, ``HIC_EC_MIG_WR``, ``HIC_EC_MALFORMED`` or, on the far
port, ``HIC_EC_FAR``.

=======================================  ==========================================================
Case                                     Outcome
=======================================  ==========================================================
no host write redirected                 the migration aborts, the page keeps its old entry
host write redirected (promotes only)    the page commits in the error state with the new frame
                                         in slot 0, its chunks are returned to the pool, and it
                                         answers SLVERR until INIT
=======================================  ==========================================================

**HIC-MIG-09** When a promote fails, the triggering read answers SLVERR for
every line not yet returned, and every request held by the promote answers
SLVERR. A held write is then not performed.

**HIC-MIG-10** A decompress-only read whose block is malformed after the
second attempt answers SLVERR for its lines not yet returned, writes one
record with ``HIC_EC_MALFORMED`` for each job that serves it and leaves the
page compressed. Lines of a read that reach the decompressors after its job
has ended (for example those of a burst of more lines than ``RD_SLOTS``) are
served by another job.

6.4 Bounds and reserve
----------------------

**HIC-MIG-11** At most four migrations started by the table walker that hold
host requests (evacuate, chunk compact, the promotes of a range disable, and
the final pass of any copy) are in flight at once. Frame compacts and the
promotes of a far drain serve host requests at their source, so they hold
none before a final pass and count only against the walker's limit of eight
moves. The walker takes a lock only when an engine can start the page at
once.

Lock entries are shared between demand promotes and the other migrations
(walker moves and demotes), each side keeping ``LOCK_RESERVE`` entries that
the other cannot take. A migration that is not demand-triggered takes a lock
entry while more than ``LOCK_RESERVE`` entries are free, or while such
migrations hold fewer than ``LOCK_RESERVE`` entries. While a walker move or
a demote candidate waits for an entry, a demand promote takes one only while
demand promotes hold fewer than ``LOCK_ENTRIES - LOCK_RESERVE`` entries, and
for HIC-PG-04 and HIC-PG-05 no lock entry is free otherwise. Each lock entry
belongs to one migration context, and a demand promote takes an entry only
while it holds no lock and its context is idle and keeps no free record
(HIC-MIG-03), so a lock acquisition still on its way to the table never
installs a lock for a later migration.

Demotes also have one entry of their own. While a demote candidate waits and
no demote holds an entry, the demote takes the next free entry ahead of any
walker move, provided that migrations that are not demand-triggered hold
fewer than ``LOCK_ENTRIES - LOCK_RESERVE`` entries, and demand promotes take
an entry only while they hold fewer than ``LOCK_ENTRIES - LOCK_RESERVE - 1``.
Whenever candidates wait, a demote therefore starts by the time one
migration in flight has ended, during a walk as at any other time. A walker
move goes ahead of a demote candidate only while it can start, so a move
that waits for one of the four places above does not hold back demotes.

Within the migration class, work is served in two groups. The urgent group
holds demand-triggered promotes, decompress-only jobs and every migration on
which a host request is held at that moment, whether it was started by the
walker or not. The background group holds the rest. A migration moves between
the groups as requests are held on it and released. Line reads, line claims
and decompressor job starts are granted in turns of four while both groups
ask, three to the urgent group and one to the background group. A group
alone is granted every turn. A line read of the urgent group also goes ahead
of a claimed copy line of the background group, except on every fourth such
choice. Decompressor job starts follow the same turns. A background job
that takes the background turn is offered as a demand job (HIC-ENG-12) and
starts on the first free engine. While no urgent job asks for a start, a
background job is offered only while two engines are free, so a job that
waits for an engine never holds back an urgent job that asks later.

**HIC-MIG-12** Walker migrations that allocate a frame (range-disable
promotes, far-drain promotes and frame compacts) leave ``FRAME_LOW_WM``
frames free for demand promotes. The walker starts such a move only while the
free frame count is above the watermark. A started move that asks for its
frame while the count is at or below the watermark is refused the frame and
released with its page unchanged. Requests held on it replay on the page, the
move is not counted as moved, and the walker queues it again ahead of the
moves it has read from the table.

The walker is paused while the next move it would start needs a frame and
the count is at or below the watermark. A pause starts frame recovery, in
which background demotion runs whether or not ``POLICY_EN.DEMOTE`` is set
and without its budget limit. Candidates are chosen as for background
demotion (Section 9.5, HIC-POL-04), so a near page is demoted when its heat
is at or below ``DEMOTE_TH``, and pages in a disabled range or flagged
incompressible are passed over. Recovery lasts until the count reaches
``FRAME_HIGH_WM`` or the command ends, and the walker resumes as soon as the
count is above ``FRAME_LOW_WM``.

While recovery lasts, reads of compressed pages start no promote and are
served by decompress-only jobs (HIC-PG-04), and a read that waits for a frame
when recovery starts is released to such a job. Heat promotes from far start
only while the count is above ``FRAME_LOW_WM``, as at any time. The frames that
demotion frees therefore go only to the walk and to writes to compressed and
zero pages, which cannot complete without a frame (HIC-PG-05) and may also
take the ``FRAME_LOW_WM`` frames that the walker leaves. A paused walk
resumes whenever demotion frees frames faster than such writes take them.

A command ends with status NO_SPACE in exactly the following cases:

1. The walker stays paused through four epoch ticks. The pause must hold
   without a break from before the first of the four ticks until the fourth,
   and any cycle in which the count is above the watermark, or no waiting
   move needs a frame, ends it and clears its ticks.
2. An evacuate or a chunk compact asks for a chunk while the chunk pool holds
   no free chunk below its bound ``C``. The walk then stops at once.

No other shortage of frames ends a command. The free frame count is the
number of frames between ``F / 8`` and ``MGD_CHUNKS / 8 - 1`` that no entry
names and no migration holds.

Case 1 can be predicted from a quiet point, a cycle at which no host request,
migration or command is in flight. Let ``R`` be the free frame count at any
quiet point before the command starts, which is the number of frames of the
frame pool less those named by near pages and by pages in the error state
that hold a frame (HIC-CMD-08). From there to the end of the command, every
page can lower the count by at most one frame, because a
demote returns the frame that the page's next promote takes, and only the
following pages can lower it at all:

* a page that was compressed at the quiet point and has been read or
  written since,
* a zero page that has been written since,
* in variant F, a far page that has been read or written since,
* a page that a command since the quiet point moves into a frame, which
  counts every compressed page in the range of a RANGE_DISABLE and every far
  page for a FAR_DRAIN, as they were at the quiet point, and
  ``(L - L0) / 8`` frames for a RESIZE that grows the pool from ``L0`` to
  ``L``, the command itself included.

Let ``D`` be the number of such pages and frames. Beyond those counted, at
most 73 frames are neither named by an entry nor free: a destination and a
source waiting for its grace period for each of the 32 lock entries, eight
frees waiting in the allocator's free queue and one being read out of a
context. A command can therefore end NO_SPACE for want of frames only when
``R - D`` is at most ``FRAME_LOW_WM + 73``, taking the largest
``FRAME_LOW_WM`` that the active or shadow set has held since the quiet
point, and only when at least three whole epochs have passed between
its first pause and its completion. Recovery runs throughout the pause, so
with short epochs a pause can reach its fourth tick while demotes that would
have raised the count are still in flight.

Case 2 can be predicted from the same quiet point. A RESIZE to a lower limit
``L`` can end NO_SPACE only when more than ``L`` chunks are needed below
``L``: those that compressed pages with every chunk below ``L`` held at the
quiet point, those of the pages it evacuates, seven for every demote that can
start after the quiet point (Section 9.5) and those that earlier commands
since the quiet point evacuated or compacted.

**HIC-MIG-13** Under the conditions of HIC-PRF-04, no host request waits more
than 4,000 cycles, and every started migration finishes.

**HIC-MIG-14** A migration that has taken its lock commits or releases it
within ``B = A + 3(G + P + C)`` cycles, a promote of a compressed page within
``B = A + G + E + P + C`` and a demote within ``B = A + G + K + C``, under
any demand traffic. ``A`` covers the lock acquisition and the allocation of
up to seven destinations, ``G`` is one grace period of the accesses that
reach a frame (the longest demand access to a near or far page, or
redirected to a destination), ``P`` is one pass of 64 line copies, ``C`` is
one commit, including the fill of an evicted entry, and ``K`` is a demote's wait for a compressor
together with its own compressor job. A copy migration runs at most three
passes, because the pass after the second cancelled commit holds host writes
and its commit cannot be cancelled. Every other kind runs one pass. A pass is
bounded by ``P = (4 / S) * 4 * 64 * M + 2L``, where ``S`` is the number of
grants in four given to the migration's group (HIC-MIG-11), ``M`` is the
number of requesters in that group, which share its grants round robin, and
``L`` is the DRAM latency. The migration class has at least one issue slot
in four on each master port. The urgent group has ``S = 3`` and at most 36
requesters (32 migrations and the decompress-only jobs that hold one of the
four decompressor engines). The background group has ``S = 1`` and at most 24
requesters, because a migration that is not demand-triggered takes a lock
only while more than eight entries are free or while fewer than eight such
migrations hold one, and the demote of its own entry only while fewer than
24 such migrations hold one. A demote reads its frame only while its compressor job
runs. At most 24 demotes are in flight and the block
has four compressors, so a demote waits for at most five jobs ahead of its
own and ``K = 6 * (max(P, 1100) + 8) + 512``, where 1,100 cycles covers a
compressor job whose input is not held back and 512 cycles one clear of its
hash table. Under the conditions of HIC-PRF-04 (``G`` at most 4,000, ``L``
at most 90 plus backpressure, ``A`` at most 200 and ``C`` at most 250), ``P``
is at most 12,468 cycles in the urgent group and 24,756 cycles in the
background group. ``B`` is then at most 29,206 cycles for one pass and
87,300 cycles for a copy migration, and 153,600 cycles for a demote.

``E`` is the wait of a promote's decompressor job for its start. Job starts
are made in turns of four, as line reads are, and the jobs of one group
share its starts round robin. The four engines make at least four starts in
every ``J + 16`` cycles in which a job waits, where ``J`` is the longest
decompressor job from its start to its status. A job reads at most 56 chunk
lines and hands over 64 lines at the pace of its task, so ``J`` is at most
``P`` of the background group, 24,756 cycles. A job therefore starts within
``E = (N / S)(J + 16)`` cycles, where ``N`` is the number of jobs of its
group that ask for a start. The background group holds at most four such
jobs, the promotes of a range disable, so ``E`` is at most 99,088 cycles
and a walker promote on which no host request is held commits or is
released within 128,294 cycles. The urgent group holds at most 64 (32
migrations and 32 decompress-only jobs), so ``E`` is at most 528,470 cycles
and a demand promote, or a walker promote that a host request reaches
before its job starts, commits or is released within 545,388 cycles.

A frame compact started by the walker holds host writes only in its final
pass, so the commit that can start that pass first waits for one of the four
places of HIC-MIG-11, and its bound is ``B + W``. Waiting commits take the
places in turn and ahead of new walker migrations that hold requests, and a
place is released within the bound of the migration that holds it. In
variant N every holder runs one pass or only its final pass, and at most four
frame compacts wait, because the walker keeps at most eight moves in flight,
so ``W`` is at most 29,206 cycles and a walker frame compact finishes within
116,506 cycles. In variant F a promote from far holds a place for up to three
passes and up to two heat promotes may hold places beside the walker's moves,
so ``W`` is at most 87,300 + 29,206 = 116,506 cycles and the bound is 203,806
cycles.

The following table gives the bound of each kind of migration for the
default sizes, with the terms taken at the limits of HIC-PRF-04 and any
demand traffic.

============  ============  ==============================================================
Variant N     Variant F     Migration
============  ============  ==============================================================
128,294       128,294       promote of a compressed page on which no host request is held
                            before its decompressor job starts (background)
545,388       545,388       any other promote of a compressed page (urgent)
29,206        29,206        promote of a zero page, evacuate, chunk compact
none          87,300        demote to far, promote from far started by heat
116,506       203,806       frame compact or far promote started by the walker
153,600       153,600       demote
============  ============  ==============================================================

Every started migration therefore commits or is released within 545,388
cycles.

A promote whose commit waits for a way of a pinned set (HIC-MD-10) is outside
this bound until a way of that set is clean.

**HIC-MIG-15** Outside the conditions of HIC-PRF-04, the wait of a host read
is bounded by what it can meet. It is counted as in HIC-PRF-04, leaving out
every cycle in which a read response of its port is valid and the host holds
``RREADY`` low. A read waits at most ``F + H + D + P + E`` cycles, where
``F`` is its wait for a frame (HIC-PG-04), ``H`` its hold behind a migration
of its page, ``D`` the start wait of its decompressor job, ``P`` the urgent
pass of HIC-MIG-14 (``12,288 + 2L``), within which the job gets its chunk
reads, and ``E`` is the job itself, 1,297 cycles by HIC-ENG-02 for the 1,025
sequences that a 4,096-byte page can hold at most. A read that overlaps a
held write, or follows such a read of its ID, first waits for that write as
HIC-ORD-11 gives, within HIC-PG-05 or the bound of the migration that holds
it, and the terms above count from the end of that wait. Any other read
waits for no held write unless the 8 hazard places of its channel are
taken.

Where frames are handed out as they are asked for, ``F`` is ``A`` of
HIC-MIG-14. Where more requests wait for frames than the pool returns, a
read can lose each frame to others until its deadline, and ``F`` is
``ALLOC_TIMEOUT + 16``. The job of a read belongs to the urgent group, so
``D`` is the start wait ``E`` of HIC-MIG-14 for that group,
``(64 / 3)(J + 16)`` with ``J = 24,576 + 2L``, which is 528,470 cycles at a
latency of 90. A read is held only by a promote, an evacuate or a chunk
compact (Section 6.2). An evacuate, a chunk compact or a promote of a zero
page runs one pass, so ``H`` is at most ``B`` of one pass,
``29,026 + 2L``, after which the read may still need a job. A read held by a
promote of a compressed page is released to the frame once its line is
there, within the bound of that promote, which is below
``H + D + P + E`` with that ``H``. The figures ``A``, ``G`` and ``C`` of
HIC-MIG-14 are taken as stated there. A held write is bounded by HIC-PG-05
while it waits for a frame or lock entry, and then by the bound of the
migration that holds it.

The following table gives the bound for each traffic condition that the
top-level tests drive, with ``L`` the largest latency of the DRAM model.

============================================================  =====  ======  ======  =======  ===========
Traffic condition                                             L      F       H       D        Bound
============================================================  =====  ======  ======  =======  ===========
64 demand promotes of compressed pages against a frame        40     1,016   0       526,336  541,017
pool that returns one frame at a time, ``ALLOC_TIMEOUT``
of 1,000, no other migration
RESIZE walks under the traffic of HIC-PRF-04 with random      90     200     29,206  528,470  571,641
bursts, host backpressure
every command kind under random bursts of one to eight        120    200     29,266  529,750  573,041
beats over every tier, host, DRAM and far backpressure
FAR_DRAIN from a slow far port, with reads of compressed      60     200     29,146  527,190  570,241
pages served by decompress-only jobs and writes that promote
a RANGE_DISABLE of a quarter of 400 pages with one            100    200     29,226  528,896  572,107
single-beat read or write of every compressed and zero
page on both ports, fixed DRAM latency
============================================================  =====  ======  ======  =======  ===========

7 Metadata cache and errors
===========================

7.1 Operation
-------------

The metadata cache holds 4,096 translation entries, 8 ways by 512 sets, in
four banks. Page number bits [1:0] select the bank and bits [8:2] the set, so
pages that share bits [8:0] compete for one set of eight ways. A lookup that
misses fetches the 64-byte line holding the entry from the translation table.
A fill installs only the entry that missed. A dirty entry is written back
when it is evicted and on FLUSH. An entry write sets the 32 strobes of its
half of the line.

**HIC-MD-01** After reset the cache is empty. Every entry in it was read from
DRAM or written by the block.

**HIC-MD-02** Up to 16 fills are in flight at once, and a request whose
entry is being fetched joins that fill instead of starting another.

**HIC-MD-03** Each demand line counts once in ``CNT_META_HIT`` or
``CNT_META_MISS``, according to its first lookup. A line that joins a fetch
already in progress counts as a miss.

7.2 Metadata errors
-------------------

The following table gives the outcome of each metadata error.

===========================================  ==================================================  ==========================  ==================
Event                                        Outcome                                             Error log                   Counter
===========================================  ==================================================  ==========================  ==================
single error in a fetched entry              corrected, installed dirty, host sees nothing       none                        ``CNT_ECC_CORR``
double error in a fetched entry              every request waiting on the fill answers SLVERR,   ``HIC_EC_META_UNC``         ``CNT_ECC_UNCORR``
                                             the entry is not installed
error response on a fill                     every request waiting on the fill answers SLVERR,   ``HIC_EC_META_FILL``        none
                                             the entry is not installed
single error in the SRAM copy                corrected and rewritten, host sees nothing          none                        ``CNT_ECC_CORR``
double error in the SRAM copy, clean entry   entry dropped and fetched again                     none                        ``CNT_ECC_UNCORR``
double error in the SRAM copy, dirty entry   entry becomes ERROR, pinned as below                ``HIC_EC_META_UNC``         ``CNT_ECC_UNCORR``
error response on a write-back               retried once                                        none                        none
error response on the retry                  entry state becomes ERROR, stays dirty and pinned   ``HIC_EC_META_WB``          none
miss in a set whose eight ways are pinned    SLVERR for the request, nothing fetched             ``HIC_EC_PINNED``           none
===========================================  ==================================================  ==========================  ==================

**HIC-MD-04** A fill that fails is not installed, so a later access to the
page fetches the entry again and may succeed.

**HIC-MD-09** An error in the SRAM copy is found by the first operation that
reads the entry: a host line, a migration's lock acquisition or commit, a
heat update or a FLUSH step. A single error is corrected and counted once,
whichever of them finds it. A double error in a clean copy is found only by a
host line or a migration, which then waits for the fetch. The host line that
turns a dirty copy with a double error into the error entry answers SLVERR
and writes the record. When the lines of one burst read the copy together,
this may be any of them. Every other line of the page answers SLVERR for the
error state (``CNT_ERR_PAGE``). A migration that finds one does not start, or is
released instead of committed, and a FLUSH that finds one completes with
status ERROR. The entry written back
holds the ERROR state and zeros in every other field, because none of its
fields can be trusted, so the locations the page held stay used in the
bitmaps until an INIT that clears them (HIC-MD-08).

**HIC-MD-05** A dirty entry is never dropped. A pinned entry's write-back is
retried every 1,024 cycles until it succeeds, which unpins its way. DRAM then
holds the entry in the error state, and the page answers SLVERR until INIT.

**HIC-MD-06** A miss in a set whose eight ways are all pinned answers SLVERR
at once instead of waiting. A command that needs an entry of such a set (a
walker step or INIT of the page) ends with status ERROR, so software can run
INIT of the pinned pages once their write-backs succeed. The same holds while
every entry of the metadata write-back buffer (``MC_WBUF`` of Section 2.6) is
pinned, because then only a successful write-back frees one. A miss whose
replaceable ways are all dirty answers SLVERR with ``HIC_EC_PINNED``, and an
INIT step or a FLUSH step that needs a buffer entry ends its command with
status ERROR and leaves the entry as it was. A migration's lock acquisition
or commit that misses is answered as in a pinned set when the only ways of
its set that are not pinned hold fills that other requests have not yet
used.

**HIC-MD-07** The replacement policy is not part of this specification, and
a test must accept the eviction of any way that is not pinned. A fetched
entry is not evicted before a host line or a migration operation of its page
has used it, for at least 1,024 cycles after it is written, so two requests
that wait for fills in one set never evict each other's entry. A dirty victim
is written back before its way is reused, so a corrected entry reaches DRAM
when it is evicted. A miss to a page whose entry write-back is in flight waits
for that write to complete before it fetches the entry. A metadata write-back
of a page in migration is handled like any other.

**HIC-MD-10** A promote whose frame has received a host write (HIC-MIG-04)
never ends with its page left compressed or zero. When its commit finds the
page's entry evicted and all eight ways of the set pinned, nothing is written
and the lock stays. The frame keeps every line copied or written, and the
commit is made again after the next write-back in the page's bank that leaves
a way clean. Once DRAM accepts the pinned write-backs again, the promote
therefore commits within the 1,024-cycle retry period, one write-back and one
commit (``C`` of HIC-MIG-14, which includes the fill of the entry). Until
then the following holds.

- A host line of the page that finds the set still pinned answers SLVERR with
  ``HIC_EC_PINNED`` (HIC-MD-06). One that finds a way free fetches the entry
  and is served as during the promote (Section 6.2), so a read returns the
  frame's data.
- A promote that failed after the host write (HIC-MIG-08) answers every
  request it holds with SLVERR at once, and commits the error state once a way
  is free.

While DRAM keeps failing the pinned write-backs the promote stays locked. This
is an error condition. It is reported by the ``HIC_EC_META_WB`` record and the
``IRQ_STATUS.ERROR`` cause of each pinned entry (Section 8.1), and
``STATUS.IDLE`` stays low. The bound of HIC-MIG-14 does not apply to that
promote. A command that waits for the migrations in flight (INIT) or whose
walk reaches the page (HIC-CMD-14) waits for it too. A promote whose
frame no host write has reached is released instead, and its page keeps its
old entry.

**HIC-MD-11** A commit never replaces an entry in the error state. A migration
whose page enters the error state while it holds the lock (its entry's
write-back retry failed, or its dirty SRAM copy has a double error) is
released instead of committed. The page answers SLVERR until INIT, and the
requests the migration held answer SLVERR when they replay. Writes already
redirected to a promote's frame are given up with the rest of the page, so no
read returns data from before them.

7.3 Space of pages in the error state
-------------------------------------

**HIC-MD-08** Entering the error state changes only the state field, so the
entry keeps naming the chunks or frame the page held, and their bitmap bits
stay 1. INIT of the page does not free them, because the locations named by
an error entry cannot be trusted. Software recovers the space with an INIT
that clears the bitmaps. Migrations never start on a page in the error
state.

8 Errors, error log and counters
================================

8.1 Error summary
-----------------

The following table collects every error the host can see and what it
records. The ``irq`` column gives the ``IRQ_STATUS.ERROR`` cause.

=================================================  ==============================  =====================  ===
Event                                              Host sees                       Error log code         irq
=================================================  ==============================  =====================  ===
burst while disabled                               SLVERR every beat               ``HIC_EC_DISABLED``    no
unsupported burst                                  SLVERR every beat               ``HIC_EC_UNSUP``       no
page at or above ``HOST_PAGES``                    DECERR every beat               ``HIC_EC_DECODE``      no
error response on a demand read                    SLVERR on that beat             ``HIC_EC_DEM_RD``      no
error response on a demand write                   SLVERR in BRESP                 ``HIC_EC_DEM_WR``      no
uncorrectable metadata, fill error                 SLVERR for the waiting lines    ``HIC_EC_META_UNC``,   yes
                                                                                   ``HIC_EC_META_FILL``
failed metadata write-back retry                   SLVERR for the page until INIT  ``HIC_EC_META_WB``     yes
miss in a pinned set                               SLVERR                          ``HIC_EC_PINNED``      no
migration read or write error                      Section 6.3                     ``HIC_EC_MIG_RD``,     no
                                                                                   ``HIC_EC_MIG_WR``
malformed compressed block                         SLVERR for the read             ``HIC_EC_MALFORMED``   yes
write held past ``ALLOC_TIMEOUT``                  SLVERR                          ``HIC_EC_ALLOC_TO``    no
far error during a migration                       Section 6.3, HIC-CMD-11         ``HIC_EC_FAR``         yes
access to a page in the error state                SLVERR                          none                   no
=================================================  ==============================  =====================  ===

**HIC-ERR-01** Each event in the table writes exactly one error log record,
except accesses to pages in the error state, which write none. Port-answered
bursts write one record per burst. Demand errors write one record per failing
line, migration errors one per failing line after the retry, and a miss in a
pinned set one per line. A failed fill (an error response or a double error
in the fetched entry), a double error in a dirty SRAM copy and a failed
write-back retry each write one record, however many requests wait on the
entry.

8.2 Error log
-------------

The error log is a FIFO of 16 records. Records from different sources may
reach it in either order when they occur close together. A record can reach
the log long after the response of its host request, and no bound is given
for that delay. Every record of an event is in the log, or counted in
``ELOG_STATUS.DROPPED``, from the eighth cycle after a cycle in which
``STATUS.IDLE`` is 1.

**HIC-ERR-02** A record is captured in the fields of the following table.
``ELOG_DATA3`` holds the number of rising ``clk`` edges after the one that
follows the first edge sampling ``rst_n`` high, up to and including the edge
that captures the record.

===============  ============  =============================================================
Register         Bits          Field
===============  ============  =============================================================
``ELOG_DATA0``   [7:0]         error code (``HIC_EC_*``)
``ELOG_DATA0``   [15:8]        AXI ID of the host request, 0 when none
``ELOG_DATA0``   [16]          host port, 0 when none
``ELOG_DATA0``   [17]          1 for a write
``ELOG_DATA0``   [19:18]       response given to the host, 0 when none
``ELOG_DATA1``   [31:0]        address bits [31:0]
``ELOG_DATA2``   [7:0]         address bits [39:32]
``ELOG_DATA2``   [31:8]        info, by code as below
``ELOG_DATA3``   [31:0]        cycle counter at capture, wraps
===============  ============  =============================================================

**HIC-ERR-03** The host fields (AXI ID, port, direction and response) and
the address of a record depend on where it is written, as in the following
table. A record of a failed host line carries the AXI ID of the burst that
the line belongs to, whichever unit writes the record, and a record without a
host request carries ID 0. A line address has bits [5:0] zero and a page
address has bits [11:0] zero.

==============================================  =======  ===================  ========  ====================
Codes                                           ID       Port and direction   Response  Address
==============================================  =======  ===================  ========  ====================
DISABLED, UNSUP, DECODE                         burst's  burst's              given     ``AxADDR`` as
                                                                                        received
DEM_RD, DEM_WR                                  line's   line's               SLVERR    host line
NOT_IMPL, PINNED, ALLOC_TO, META_UNC found in   line's   line's               SLVERR    host line
the SRAM copy by a host line
META_UNC found in the SRAM copy by a migration  0        0                    0         host page
or a command
META_FILL, META_UNC found in a fetched entry    0        0                    SLVERR    host page of the
                                                                                        entry fetched
META_WB                                         0        0                    0         host page
MIG_RD, MIG_WR, MALFORMED, FAR                  0        0                    0         host page
==============================================  =======  ===================  ========  ====================

The response of a fill error record is the one given to the waiting lines.

**HIC-ERR-04** The info field is defined per code in the following table. It
is 0 for codes not listed.

======================================  ===================================================
Codes                                   Info
======================================  ===================================================
DISABLED, UNSUP, DECODE                 [7:0] ``AxLEN``, [10:8] ``AxSIZE``, [12:11] ``AxBURST``
DEM_RD, DEM_WR                          [1:0] downstream response, [2] 1 for the far port
META_UNC                                [0] 1 when found in the SRAM copy
MIG_RD, MIG_WR, FAR                     [1:0] downstream response
MALFORMED                               [2:0] reason: 1 zero offset, 2 offset before the
                                        start of the page, 3 output past 4,096 bytes,
                                        4 input past the block length, 5 input ended
                                        before 4,096 bytes of output
NOT_IMPL                                [2:0] page state found
======================================  ===================================================

**HIC-ERR-05** When a record arrives and the log holds 16 records, the record
is dropped, ``ELOG_STATUS.OVERFLOW`` is set and ``IRQ_STATUS.ELOG_OVF`` is
set. Records that arrive close together may also be dropped while the log
has room, and the same then happens. ``ELOG_STATUS.DROPPED`` counts every
dropped record. Over any period, records captured plus records dropped equal
the events of Section 8.1.

8.3 Counters
------------

The counters are 32 bits wide, count up by the events of the following
table and wrap. They are read at ``CNT_BASE + 4*index`` and cleared together
by writing 1 to ``CNT_CTRL`` bit 0. Increments may be delayed by a few cycles,
so a counter is exact once the block is idle.

=====  ===================  ========================================================
Index  Name                 Counts
=====  ===================  ========================================================
0      ``CNT_RD_LINES``     read beats delivered to the host (R handshakes), any response
1      ``CNT_WR_LINES``     write lines completed, one per W beat of a burst whose B was sent
2      ``CNT_META_HIT``     demand lines whose first lookup hit
3      ``CNT_META_MISS``    demand lines whose first lookup missed
4      ``CNT_META_WB``      entry writes issued, retries and INIT's entry writes included
5      ``CNT_ECC_CORR``     once per entry with a single error, fetched or in the SRAM copy
6      ``CNT_ECC_UNCORR``   double errors detected, in fetched entries or the SRAM copy
7      ``CNT_ERR_PAGE``     lines answered SLVERR because of the page's error state
8      ``CNT_ZERO_RD``      zero-page read lines completed
9      ``CNT_HOST_ERR``     bursts answered by the port (HIC-AXI-07)
=====  ===================  ========================================================

**HIC-ERR-06** A demand line is a line of a burst not answered by the port.
Once the block is idle, ``CNT_META_HIT + CNT_META_MISS`` equals the demand
lines since the counters were cleared.

**HIC-ERR-07** An increment that falls in the cycle of a clear may be lost.

9 Registers
===========

9.1 Access rules
----------------

Registers are 32 bits at word offsets on the APB port. The following table
gives the access types used in the register map.

======  ==================================================================================
Type    Behaviour
======  ==================================================================================
RW      read and write
RWL     read and write until ``CTRL.ENABLE`` is first set after reset, then read-only
RO      read-only
WO      write-only, reads 0
W1C     write 1 to clear
W1S     write 1 to set
======  ==================================================================================

**HIC-REG-01** A read or write of an offset not in the map reads 0, has no
effect and answers PSLVERR.

**HIC-REG-02** A write to a RWL register after it has become read-only is
ignored and answers PSLVERR. A write to a RO register is ignored and answered
OKAY. Reserved bits read 0 and writes to them are ignored without error.

**HIC-REG-10** A write honours ``pstrb``. A byte lane whose strobe is low keeps
its old value, and a W1C, W1S or clear bit in that lane is not acted on. A
write to ``ELOG_POP``, ``CMD_PUSH`` or ``CPL_POP`` acts when at least one
strobe is high, and a write with every strobe low changes nothing.

**HIC-REG-03** ``FAR_BASE``, ``FAR_FRAMES`` and bits 3:2 of ``POLICY_EN``
exist in both variants. Variant N stores them and makes no other use of them.

9.2 Register map
----------------

The following table gives the register map. Offsets are in bytes.

======  =====================  ======  ============  ================================================
Offset  Name                   Type    Reset         Description
======  =====================  ======  ============  ================================================
0x000   ``ID``                 RO      0x48494D43    block identifier
0x004   ``VERSION``            RO      0x0000_0001   version and variant (0x0001_0001 in F)
0x008   ``CTRL``               RW      0             enable
0x00C   ``STATUS``             RO      0x0000_0004   state of the block
0x010   ``HOST_PAGES``         RWL     0             number of host pages
0x014   ``TT_BASE``            RWL     0             translation table base page
0x018   ``CBMP_BASE``          RWL     0             chunk bitmap base page
0x01C   ``FBMP_BASE``          RWL     0             frame bitmap base page
0x020   ``MGD_BASE``           RWL     0             managed region base page
0x024   ``MGD_CHUNKS``         RWL     0             chunks in the managed region
0x028   ``POOL_LIMIT``         RWL     0             pool limit in chunks
0x02C   ``FAR_BASE``           RWL     0             far region base page (F)
0x030   ``FAR_FRAMES``         RWL     0             far frames (F)
0x034   ``ALLOC_TIMEOUT``      RW      0x0000_1000   limit of a wait for a frame
0x040   ``PROMOTE_TH``         RW      0             shadow promote threshold
0x044   ``DEMOTE_TH``          RW      0             shadow demote threshold
0x048   ``SAMPLE_RATE``        RW      6             shadow heat sample rate
0x04C   ``DEMOTE_BUDGET``      RW      64            shadow demotes per epoch
0x050   ``FRAME_LOW_WM``       RW      64            shadow frame reserve
0x054   ``FRAME_HIGH_WM``      RW      256           shadow demotion target
0x058   ``EPOCH_CYCLES``       RW      see 2.6       shadow epoch length in cycles
0x05C   ``POLICY_EN``          RW      0x0000_0002   shadow enables
0x060   ``POLICY_COMMIT``      W1S     0             copy the shadow set at the next tick
0x080   ``ACTIVE_*``           RO      as shadow     active set, 0x080 to 0x09C
0x0A0   ``EPOCH``              RO      0             epoch count
0x100   ``CMD_DATA0``          RW      0             command word 0
0x104   ``CMD_DATA1``          RW      0             command word 1
0x108   ``CMD_DATA2``          RW      0             command word 2
0x10C   ``CMD_DATA3``          RW      0             command word 3
0x110   ``CMD_PUSH``           WO      0             push the command record
0x114   ``CMD_STATUS``         RO      0             command queue state
0x120   ``CPL_DATA0``          RO      0             head completion word 0
0x124   ``CPL_DATA1``          RO      0             head completion word 1
0x128   ``CPL_POP``            WO      0             pop the head completion
0x12C   ``CPL_STATUS``         RO      0             completion queue state
0x140   ``IRQ_STATUS``         W1C     0             interrupt causes
0x144   ``IRQ_ENABLE``         RW      0             interrupt enables
0x160   ``ELOG_DATA0``         RO      0             head record word 0
0x164   ``ELOG_DATA1``         RO      0             head record word 1
0x168   ``ELOG_DATA2``         RO      0             head record word 2
0x16C   ``ELOG_DATA3``         RO      0             head record word 3
0x170   ``ELOG_POP``           WO      0             pop the head record
0x174   ``ELOG_STATUS``        mixed   0             error log state
0x200   ``CNT_*``              RO      0             counters 0 to 9, 0x200 to 0x224
0x2FC   ``CNT_CTRL``           WO      0             counter clear
======  =====================  ======  ============  ================================================

9.3 Identification and control
------------------------------

The following table gives the fields of ``VERSION``.

=======  ========  =====  =======  ============================================
Bits     Field     Type   Reset    Description
=======  ========  =====  =======  ============================================
[7:0]    MINOR     RO     1        minor version
[15:8]   MAJOR     RO     0        major version
[16]     FAR       RO     variant  1 in variant F, 0 in variant N
=======  ========  =====  =======  ============================================

The following table gives the fields of ``CTRL`` and ``STATUS``.

=============  =============  ====  =====  ===================================================
Register       Field          Type  Reset  Description
=============  =============  ====  =====  ===================================================
``CTRL``       [0] ENABLE     RW    0      host bursts are served, setting it locks geometry
``STATUS``     [0] ENABLED    RO    0      copy of ``CTRL.ENABLE``
``STATUS``     [1] LOCKED     RO    0      geometry registers have become read-only
``STATUS``     [2] IDLE       RO    1      no host burst, fill, write-back, migration,
                                           far transaction or command outstanding, and
                                           the command queue empty
``STATUS``     [3] CMD_BUSY   RO    0      a command is running
``STATUS``     [5:4] FAR      RO    0      far tier: 0 offline, 1 online, 2 draining (F)
``STATUS``     [6] GAP        RO    0      the pool bounds differ after a failed RESIZE
=============  =============  ====  =====  ===================================================

Note that ``STATUS.IDLE`` stays low while a pinned metadata entry waits for
its periodic write-back retry (HIC-MD-05).

9.4 Geometry
------------

**HIC-REG-04** The geometry registers hold the fields of the following table.
Page-number fields give a byte address of ``value*4096``. Every field reads
back the value written. Software programs ``MGD_CHUNKS`` and ``POOL_LIMIT``
as multiples of 4,096 chunks, with ``POOL_LIMIT`` at or below
``MGD_CHUNKS``. The block does not check this, and other values leave the
pools undefined.

==================  =========  ==============================================================
Register            Bits       Field
==================  =========  ==============================================================
``HOST_PAGES``      [27:0]     pages at or above this number decode as errors
``TT_BASE``         [27:0]     translation table base page
``CBMP_BASE``       [27:0]     chunk bitmap base page
``FBMP_BASE``       [27:0]     frame bitmap base page
``MGD_BASE``        [27:0]     managed region base page
``MGD_CHUNKS``      [27:0]     chunks in the managed region
``POOL_LIMIT``      [27:0]     pool limit in chunks
``FAR_BASE``        [27:0]     far region base page on the far port (F)
``FAR_FRAMES``      [27:0]     far frames (F)
``ALLOC_TIMEOUT``   [31:0]     cycles a write may wait for a frame or lock entry, and
                               cycles a read may wait for a frame (HIC-PG-04)
==================  =========  ==============================================================

**HIC-REG-05** Once geometry is locked, ``POOL_LIMIT`` reads the limit set by
the last RESIZE that completed with status OK, or the programmed value if
there was none.

**HIC-REG-06** ``ALLOC_TIMEOUT`` can be written at any time. A held write, and
a read waiting for a frame, use the value at the moment it first waits for a
frame. The reset value of 4,096 cycles lies above the bound of HIC-MIG-13, so
under the conditions of HIC-PRF-04 no held write reaches its time-out. Outside
those conditions no bound is given for the time from AW to B of a write whose
page needs a promote, except for a held write that times out. On an
otherwise idle block whose metadata cache holds the page's entry, its B comes
at most ``ALLOC_TIMEOUT + 11`` cycles after the later of its AW and last W
handshakes, with ``BREADY`` high, and a miss on the entry adds the time of its
fill.

9.5 Policy set and epochs
-------------------------

The policy registers at 0x040 to 0x05C form the shadow set. The active set
at ``0x080 + (offset - 0x040)`` holds the values in use. The following table
gives the fields of the policy set.

===================  =========  ============================================================
Register             Bits       Field
===================  =========  ============================================================
``PROMOTE_TH``       [7:0]      a compressed page promotes on a read when its heat is at or
                                above this value, a far page is queued for promotion
``DEMOTE_TH``        [7:0]      a near page is queued for demotion when its heat is at or
                                below this value
``SAMPLE_RATE``      [3:0]      a demand line is sampled for heat with probability
                                ``2^-value``
``DEMOTE_BUDGET``    [15:0]     demotes started per epoch
``FRAME_LOW_WM``     [27:0]     frames kept free for demand promotes (HIC-MIG-12)
``FRAME_HIGH_WM``    [27:0]     free frame count below which demotion ignores its budget
``EPOCH_CYCLES``     [31:0]     epoch length, values below 64 act as 64
``POLICY_EN``        [0]        DEMOTE, background demotion of cold near pages, also run
                                by the frame recovery of a walk (HIC-MIG-12)
``POLICY_EN``        [1]        PROMOTE, reads of compressed pages may promote
``POLICY_EN``        [2]        FAR_DEMOTE, a near page whose incompressible flag is set
                                is demoted to a far frame (F)
``POLICY_EN``        [3]        FAR_PROMOTE, hot far pages are promoted (F)
===================  =========  ============================================================

**HIC-POL-01** The epoch sequencer ticks every ``EPOCH_CYCLES`` cycles of the
active set, from reset on, so the first tick comes ``EPOCH_CYCLES_RESET``
cycles after reset (Section 2.6). ``EPOCH`` counts ticks and wraps. An epoch length copied at a tick
applies to the epoch that this tick starts.

**HIC-POL-02** Writing 1 to ``POLICY_COMMIT`` bit 0 copies the whole shadow
set to the active set at the next tick, sets ``IRQ_STATUS.POLICY`` and clears
the bit. It reads 1 while the copy is pending. A commit written in the cycle
of a tick takes effect at that tick or the next. Only the active set affects
the block.

**HIC-POL-03** A heat update decays the stored heat by halving it once for
each epoch since its stamp (to 0 after eight or more), adds one with
saturation at 255 and stamps the low 8 bits of ``EPOCH``. Heat and stamp are
hints. They never affect data, and a reference model may ignore them when it
compares entries.

**HIC-POL-04** Background demotion and promotion run only while
``CTRL.ENABLE`` is 1. A near page whose incompressible flag is set is not
queued for demotion to chunks. Only INIT clears the flag.

9.6 Interrupts
--------------

The following table gives the fields of ``IRQ_STATUS`` and ``IRQ_ENABLE``.
Each status bit is set by its event and cleared by writing 1. ``irq`` is high
while any bit is set in both registers.

=====  ============  ====================================================================
Bit    Name          Set when
=====  ============  ====================================================================
0      CMD_DONE      a completion record is pushed
1      ERROR         an event marked yes in Section 8.1 occurs, even if its record drops
2      ELOG_OVF      an error log record is dropped
3      POLICY        a committed shadow set is copied to the active set
=====  ============  ====================================================================

**HIC-REG-09** Each ``IRQ_STATUS`` bit is set by its event whether or not it
is enabled, and ``irq`` follows ``IRQ_STATUS & IRQ_ENABLE`` without waiting
for another event. ``irq`` is driven by a flop loaded with the next values of
both registers, so in every cycle it equals ``|(IRQ_STATUS & IRQ_ENABLE)`` as
the registers stand, and it does not pulse when one enabled bit clears in the
cycle in which another sets, or when an enable bit clears in the cycle in
which its status bit sets. Only the ``rst_n`` gate of HIC-RST-01 follows
the flop, because ``irq`` is normally synchronized on another clock.

9.7 Error log and counter registers
-----------------------------------

The following table gives the fields of ``ELOG_STATUS``. The record fields are
in HIC-ERR-02.

=========  ==========  =====  ====================================================================
Bits       Name        Type   Description
=========  ==========  =====  ====================================================================
[4:0]      COUNT       RO     records held (0 to 16)
[8]        OVERFLOW    W1C    a record was dropped, writing 1 also clears DROPPED
[31:16]    DROPPED     RO     records dropped, saturates at 0xFFFF
=========  ==========  =====  ====================================================================

**HIC-REG-07** ``ELOG_DATA0`` to ``ELOG_DATA3`` show the head record and read
0 when the log is empty. A write to ``ELOG_POP`` removes the head and is
ignored when the log is empty.

**HIC-REG-08** A write with bit 0 set to ``CNT_CTRL`` clears every counter.
``CNT_CTRL`` reads 0.

10 Commands
===========

10.1 Queues
-----------

Range operations are commands. Software writes a record into ``CMD_DATA0`` to
``CMD_DATA3`` and writes ``CMD_PUSH``. The command queue holds 8 records, the
commands run one at a time in queue order, and each ends with a completion
record in the completion queue, which also holds 8 records.

The following table gives the command record.

===============  ============  ======================================================
Register         Bits          Field
===============  ============  ======================================================
``CMD_DATA0``    [7:0]         opcode
``CMD_DATA0``    [15:8]        tag, returned in the completion record
``CMD_DATA1``    [31:0]        argument 0
``CMD_DATA2``    [31:0]        argument 1
``CMD_DATA3``    [31:0]        argument 2
===============  ============  ======================================================

The following table gives the completion record and the queue status
registers.

=================  ============  ======================================================
Register           Bits          Field
=================  ============  ======================================================
``CPL_DATA0``      [7:0]         opcode
``CPL_DATA0``      [15:8]        tag
``CPL_DATA0``      [19:16]       status
``CPL_DATA1``      [31:0]        count, by opcode as in Section 10.2
``CMD_STATUS``     [3:0]         records waiting in the command queue
``CMD_STATUS``     [8]           a command is running
``CPL_STATUS``     [3:0]         records in the completion queue
=================  ============  ======================================================

**HIC-CMD-01** A write to ``CMD_PUSH`` copies ``CMD_DATA0`` to ``CMD_DATA3``
into the command queue. When the queue holds 8 records the push is dropped
and answers PSLVERR. ``CMD_DATA*`` keep their values after a push.

**HIC-CMD-02** ``CPL_DATA0`` and ``CPL_DATA1`` show the head completion and
read 0 when the queue is empty. A write to ``CPL_POP`` removes the head and is
ignored when the queue is empty. A finished command waits until the
completion queue has room, and the next command starts only after that.

**HIC-CMD-03** Commands run whether or not ``CTRL.ENABLE`` is set. Host
traffic may run during every command except INIT of the pages being
initialised.

The following table gives the status codes.

=====  ===============  ===========================================================
Code   Name             Meaning
=====  ===============  ===========================================================
0      OK               the command finished
1      NO_SPACE         it stopped for lack of space, and the work done stays done
2      ERROR            a page could not be moved or a needed entry was unavailable
3      BAD_COMMAND      the opcode or an argument is invalid, nothing was done
=====  ===============  ===========================================================

10.2 Command set
----------------

The following table gives the opcodes, their arguments and the count each
completion returns. Unused arguments are ignored. An opcode not in the table,
a variant F opcode in variant N, a page or chunk count of 0 and a page range
that reaches past ``HOST_PAGES`` each complete with BAD_COMMAND and count 0.
Arguments are compared as 32-bit values, so a first page of ``2^28`` or more
is past ``HOST_PAGES``. Only bits [23:0] of argument 2 are carried to the
command, and only its bit 0 has a meaning.

======  =================  ====================================  =================================
Opcode  Command            Arguments                             Count
======  =================  ====================================  =================================
0x01    INIT               0 first page, 1 page count,           entries written
                           2 bit 0 clears both bitmaps
0x02    RESIZE             0 new pool limit in chunks            pages moved
0x03    RANGE_DISABLE      0 first page, 1 page count            pages promoted
0x04    RANGE_ENABLE       0 first page, 1 page count            0
0x05    COMPACT            0 first chunk, 1 chunk count          pages moved
0x06    FAR_DRAIN          none (F)                              pages promoted
0x07    FAR_ONLINE         none (F)                              0
0x08    FLUSH              none                                  entries written back
======  =================  ====================================  =================================

**HIC-CMD-04** INIT writes the entry of every page in its range as an all-zero
entry, in the cache and in DRAM, and leaves the range with no dirty copy.
With argument 2 bit 0 set it also writes every bit of the chunk bitmap and the
frame bitmap to 0. The clear is allowed only when the range covers every page
from 0 to ``HOST_PAGES-1``, and otherwise the command completes with
BAD_COMMAND. INIT never frees the old locations of its pages (HIC-MD-08).
No migration of a page in its range starts while INIT runs, and before INIT
writes its first entry every migration that was in flight when it started
has committed or aborted.

**HIC-CMD-05** INIT is not required at start-up when DRAM already holds
consistent tables and bitmaps. A testbench may load them directly.

**HIC-CMD-06** RESIZE moves the pool limit to ``L``. ``L`` must be a multiple
of 4,096 and at most ``MGD_CHUNKS``, or the command completes with
BAD_COMMAND. The chunk pool's bound ``C`` and the frame pool's bound ``F``
(both in chunks) normally equal the limit. RESIZE runs in these steps:

1. The shrinking side is fenced first. ``C`` becomes ``min(C, L)`` and ``F``
   becomes ``max(F, L)``, so no index between them is handed out.
2. Migrations that allocated before step 1 finish. These include a demand
   promote whose frame was taken in the cycle before the fence, so the
   migrations in flight are taken at least five cycles after the fence and
   after the allocator has finished the bound move.
3. Every dirty metadata entry is written back (HIC-CMD-15), and then the
   walker moves every page that holds a chunk at or above ``L`` (evacuate) or
   a frame ``f`` with ``8f`` below ``L`` (frame compact). A promote that
   committed into the fenced frames (HIC-CMD-07) is moved as well, whether it
   committed before the walk, during it or after it.
4. After every demand access that may still read an old location has
   completed, both bounds become ``L`` and ``POOL_LIMIT`` reads ``L``.

A RESIZE to the limit that both bounds already hold completes with status OK
and count 0 and does nothing.

**HIC-CMD-07** A migration whose destination is outside its pool's bound at
its commit aborts, unless a host write has been redirected to it. This
includes a write redirected after the promote's last line was copied and
before its commit. A promote that holds a redirected write commits, and step 3
relocates it. One that
commits in the error state there ends the RESIZE with status ERROR
(HIC-CMD-08).

**HIC-CMD-08** When a page move of RESIZE fails, the command completes with
status ERROR. When it runs out of space (HIC-MIG-12), it completes with
NO_SPACE. A page in the error state that holds space being handed over cannot
be moved, and the command completes with status ERROR. Such a page is taken to hold the
chunks of slots 0 to ``n-1`` (``n`` = ceil(length/512)) when its length field
is nonzero, and otherwise the frame in slot 0 when slot 0 is nonzero.
In every case step 4 is not done. The receiving pool's bound stays where it
was, the fenced space stays closed to allocation, and ``STATUS.GAP`` is 1
until a later RESIZE completes with status OK.

**HIC-CMD-09** RANGE_DISABLE adds the page range to the disabled ranges first
and then promotes every compressed page in it. A demote into a disabled range
aborts at its commit. Up to four ranges can be disabled, and a fifth
completes with BAD_COMMAND. RANGE_ENABLE removes a range that exactly matches
a disabled one and otherwise completes with BAD_COMMAND. Ranges may overlap,
and a range disabled twice is held twice and needs two RANGE_ENABLE commands.
A RANGE_DISABLE that ends with ERROR or NO_SPACE leaves its range disabled.

**HIC-CMD-10** COMPACT closes the chunk range to allocation while it runs,
moves every compressed page with a chunk in the range to free chunks outside
it, in no stated order, and reopens the range. A range that reaches past the
pool limit (``POOL_LIMIT``) completes with BAD_COMMAND.

**HIC-CMD-11** FAR_DRAIN closes the far-frame pool and marks the tier draining
(``STATUS.FAR`` = 2). A demote to far that commits while the tier is draining
aborts, and the page stays near with its incompressible flag set. The drain
then waits for far migrations in flight, promotes every far page (pages in
the error state are skipped and keep their far frames until INIT), waits until
no demand access can still reach the far tier and takes the tier offline
(``STATUS.FAR`` = 0). A far error on a drain promote leaves that page far, and
the drain completes with status ERROR with the tier back online and the
far-frame pool open. A drain that ends with NO_SPACE does the same.
FAR_DRAIN of a tier that is already offline completes with status OK and
count 0.

While the tier is draining, reads of compressed pages start no promote
(HIC-PG-04), so the free frames are left to the drain's promotes and to
writes to compressed and zero pages, which still promote (HIC-PG-05). A
heat promote of a far page still starts, because it moves a page that the
drain would otherwise move. When the free frames fall to ``FRAME_LOW_WM``,
the drain pauses and recovers frames by demotion whatever ``POLICY_EN``
holds (HIC-MIG-12). Recovery may demote pages that the drain has already
promoted, and it demotes to the compressed pool only, because a demote to
far aborts while the tier is draining. The drain ends with NO_SPACE only in
the cases of HIC-MIG-12.

**HIC-CMD-12** FAR_ONLINE brings an offline tier online, and completes with
status OK and no effect when the tier is online. In variant F the
tier comes online when ``CTRL.ENABLE`` is first set with ``FAR_FRAMES``
nonzero.

**HIC-CMD-13** FLUSH writes back every dirty entry in the metadata cache and
returns every index held in the on-chip free caches to its bitmap. The
entries of pinned ways are not written back by FLUSH, and a FLUSH that finds
one, or whose own write-back pins one, completes with status ERROR. A FLUSH
that finds every write-back buffer entry pinned (HIC-MD-06) also completes
with status ERROR, and the dirty entries it could not place stay dirty and
cached.

**HIC-CMD-14** The walker's reads of the table are hints. Every page move
re-reads the entry when it takes the lock, so pages that change during a
walk are moved correctly or left alone. A page move that finds the page
locked by another migration waits until a lock is released and tries again,
so a page that the other migration leaves in place (an aborted demote,
promote from far or demand promote) is still moved. A walk ends only when no
page it found locked is still unmoved. No other page enters the space being
handed over after the walker passed it, because the space is fenced and the
migrations that allocated before the fence have finished before the walk.

**HIC-CMD-15** RESIZE, RANGE_DISABLE, COMPACT and FAR_DRAIN run in this order:
they fence (the bound, range or far state of the command), wait for the
migrations in flight as in HIC-CMD-06 step 2 (for FAR_DRAIN only those with a
far source or destination), write back every dirty metadata entry as FLUSH
does, and walk the table. A pinned entry found by the write-back makes the
command complete with status ERROR before any page is moved. A walk read that
gets an error response, or an uncorrectable entry of a page inside the walked
range, also ends the command with status ERROR, with no error log record and
no counter change.
The first page move that fails or runs out of space stops the walk, and the
count of such a completion is the number of pages moved until then.

11 Reset and enable
===================

The block, its host masters and the DDR and far controllers leave reset
together, so no response from before a reset arrives after it. There is one
clock domain, so there is no reset of one domain alone.

**HIC-RST-01** While ``rst_n`` is low, and until the first ``clk`` edge that
samples it high, every valid and ready output is low and ``irq`` is low, so
no port accepts a transfer while the logic behind it is in reset. Every flop
is reset at that edge as well.

**HIC-RST-02** After reset the block is disabled, the metadata cache, every
queue, the error log and the free caches are empty, every counter and
register holds its reset value, and geometry is unlocked. The content of DRAM
is not changed by a reset, but dirty entries that were cached before it are
lost.

**HIC-RST-03** The ready outputs of the host AR and AW channels rise after
the first ``clk`` edge that samples ``rst_n`` high, so a host port can accept
a burst from the next edge on. Every port may accept a transfer from then on. A host burst
accepted before ``CTRL.ENABLE`` is set answers SLVERR (``HIC_EC_DISABLED``),
and an APB access completes normally.

**HIC-RST-04** Setting ``CTRL.ENABLE`` starts service of new bursts and locks
the geometry registers until the next reset. Clearing it makes new bursts
answer SLVERR, while bursts already accepted complete normally, and it does
not unlock geometry.

**HIC-RST-05** A reset of the block while its DDR or far controller stays out
of reset is not supported. A downstream response or W beat of a transaction
from before the reset would be paired with new traffic. The testbench resets
its DRAM and far models together with the block.

12 Compression engines
======================

**HIC-ENG-01** Each compressor engine compresses pages back to back at 8
bytes a cycle less a fixed turnaround of 6 cycles a page. With its input lines
offered and its output lines taken without a wait, an engine starts a page
every 518 cycles (7.9 bytes a cycle): 512 cycles take the page in at 8 bytes a
cycle, and the first input line of the next job can be taken 14 cycles after
the last input line of a job. The match choice and encoding of a page run
while the next page is taken in, and a page whose match choice or encoding
takes longer than the input of the next page delays that page's successor by
the excess. The engine emits an LZ4 block that obeys the end-of-block rules of
the LZ4 block format description. Matches lie within the page.

**HIC-ENG-02** A decompressor writes up to 16 output bytes a cycle, and one
cycle can hold the literals of a sequence and the start of its match. A page
with ``S`` sequences takes at most ``256 + S + 16`` cycles from its first
chunk beat to its last output line. At the ports, take a single-beat read of
line 63 of a compressed page on an otherwise idle block, served by a
decompress-only job or by the promote it starts, with a fixed DRAM latency,
no backpressure and ``RREADY`` high. Its R beat comes at most
``256 + S + 21`` cycles after the R handshake of the block's first chunk line
on a master port. Matches of every offset from 1 to 4,095, including offsets
below 16 and overlapping matches, decode as liblz4 decodes them.

**HIC-ENG-03** A decompressor reports a malformed block, with the reasons of
HIC-ERR-04, for a zero offset, an offset reaching before the start of the
page, output past 4,096 bytes, input past the block length, or input ending
before 4,096 bytes of output. It does not check the end-of-block rules.

**HIC-ENG-04** Demand decompress jobs start ahead of walker jobs.

The compressor parses a page in two passes. The first pass gives every
position a candidate (or none) from the hash table, and the second chooses
matches greedily from those candidates. The block therefore depends only on
the page bytes, and HIC-ENG-05 to HIC-ENG-10 give it byte for byte. In these
rules the page bytes are ``B[0]`` to ``B[4095]``.

**HIC-ENG-05** Positions 0 to 4,084 are hashed, and positions 4,085 to 4,095
are neither looked up nor inserted. Position ``p`` has the word
``W(p) = B[p] + 2^8 B[p+1] + 2^16 B[p+2] + 2^24 B[p+3]`` and the 12-bit hash
``H(p) = ((W(p) * 2654435761) mod 2^32) >> 20``.

**HIC-ENG-06** The hash table has 4,096 entries, and entry ``h`` lies in bank
``h mod 8``. Positions are taken in groups of eight, group ``g`` holding
positions ``8g`` to ``8g+7``, in increasing order of ``g``. A hashed position
whose bank is also the bank of a higher hashed position of its group is
dropped, and a dropped position is neither looked up nor inserted. Every other
hashed position is looked up and inserted. The lookups of a group see the
inserts of every earlier group and none of their own group. The table is empty
at the start of every job.

**HIC-ENG-07** An insert of ``p`` writes ``p`` and ``W(p)`` to entry
``H(p)``, replacing what it held. A lookup of ``p`` gives the candidate ``q``
when entry ``H(p)`` holds position ``q`` with the word ``W(p)``. Otherwise,
and for every dropped or unhashed position, ``p`` has no candidate. Positions
that end up inside a match are inserted like every other, because the first
pass does not depend on the parse.

**HIC-ENG-08** The second pass keeps a cursor ``c`` and an anchor ``a``, both
0 at the start. While ``c`` is at most 4,084, a cursor with no candidate moves
on by one. A cursor ``p`` with candidate ``q`` starts a match of offset
``p - q`` (1 to 4,084) and length ``L``, the largest value with
``p + L <= 4091`` and ``B[p+i] = B[q+i]`` for every ``i`` below ``L``. ``L`` is
at least 4 and has no other limit. The match and the literals ``B[a]`` to
``B[p-1]`` form one sequence, and ``c`` and ``a`` both become ``p + L``. When
the cursor passes 4,084, a last sequence holds the literals ``B[a]`` to
``B[4095]`` and no match. Every match thus starts at least 12 bytes and ends
at least 5 bytes before the end of the page, as the end-of-block rules
require.

**HIC-ENG-09** Each sequence is encoded as the LZ4 block format description
gives. The token holds the literal count ``N``, capped at 15, in its high
nibble and ``L - 4``, capped at 15, in its low nibble. When ``N`` is 15 or
more, the token is followed by ``floor((N - 15) / 255)`` bytes of 255 and one
byte of ``(N - 15) mod 255``. The literals follow, then the offset in two
bytes, least significant first. When ``L - 4`` is 15 or more, the match length
bytes follow in the same form for ``L - 19``. The last sequence has a low
nibble of 0 and ends after its literals.

**HIC-ENG-10** A page of 4,096 zero bytes ends its job with ``HIC_CS_ZERO``
and no output line. A block of at most 3,584 bytes ends with
``HIC_CS_BLOCK`` and its length in ``cs_length``, after output lines 0 to
``ceil(length / 64) - 1``. A block of 3,584 bytes is therefore stored. A
block that reaches a 3,585th byte ends with ``HIC_CS_INCOMP`` as soon as that
byte is produced. Its lines 0 to 55 (the first 3,584 bytes of the block) are
sent before the status, and no later line is sent.

**HIC-ENG-11** ``hic_comp`` holds four engines, and each holds up to two
jobs: one taking its input lines and one choosing matches and sending output
lines. A job start is accepted while an engine has no job taking input. The
64 input lines of a job come in page order from the cycle after its start is
accepted, and lines of different jobs may interleave. Output
lines of a job come in index order, and lines of different jobs may
interleave. The status of a job follows its last output line. A cancel
(``cx_valid``) ends a job at once, with no output line from the cancel cycle
on and no status, and its ``cx_ctx`` may start a new job from the next cycle.
A cancel in the cycle of the job's status, or later, has no effect. No input
line of a cancelled job is sent after the cancel, and a line presented in the
cancel cycle is withdrawn without a handshake. An engine whose input side
holds a job with all 64 lines taken accepts a waiting job start at most 20
cycles after the last of those lines, or 1 cycle after the status of its other
job, whichever is later. A cancelled job leaves its side of the engine in the
cycle of the cancel. After reset an engine clears its hash table for 512
cycles before its first job, and no later job waits for a clear.

**HIC-ENG-12** ``hic_decomp`` holds four engines, and each runs one job at a
time. A demand job (``xj_demand`` high) is accepted while an engine is free,
and any other job only while at least two are free. ``hic_mig`` offers a
background job as a demand job on its turn of HIC-MIG-11. ``xj_spare`` is
high while at least two engines are free. Among finished lines waiting for the output lane, lines
of demand jobs are presented first. Input lines of a job may be sent from the
cycle in which its start is accepted, and lines of different jobs may
interleave.

**HIC-ENG-13** A job whose block is malformed sends, in line order, every page
line whose bytes all precede the faulty sequence, and it may also send lines
completed by the literals of that sequence, never a line with a byte after
them. It then takes the rest of its ``ceil(length / 64)`` input lines, and its
``xs_valid`` follows with ``xs_ok`` low and the reason. A block that ends at a
sequence boundary after exactly 4,096 bytes of output decodes correctly even
if its last sequence has a match.

13 Targets
==========

The following table gives the four targets and the exact conditions under
which each is measured. A DRAM model is placed behind both master ports, and
host masters keep ``RREADY`` and ``BREADY`` high unless stated.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - ID
     - Target
     - Measurement
   * - HIC-PRF-01
     - at most 6 added cycles
     - One single-beat read to a near page whose entry is cached, on an idle
       block, with the DRAM model at a fixed latency ``L`` from the
       ``m*_ar`` handshake to ``m*_rvalid`` and no backpressure. Added
       latency is the cycle of the first ``s*_rvalid`` minus the cycle of the
       ``s*_ar`` handshake minus ``L``.
   * - HIC-PRF-02
     - at least 1.8 lines a cycle
     - 2,048 consecutive pages are near. A warm-up pass reads one line of
       each so their entries are cached. Then both ports hold ``ARVALID`` and
       ``AWVALID`` high every cycle with single-beat INCR bursts to lines
       chosen uniformly at random over those pages, random IDs and full
       strobes. The DRAM model has a fixed 40-cycle latency and no
       backpressure. The figure is R beats plus B-completed write lines,
       counted over a window of at least 20,000 cycles, divided by the cycles
       of the window.
   * - HIC-PRF-03
     - compressed size within 115% of liblz4
     - A page corpus is built at test time from installed files (text and
       shared libraries) plus generated zero-heavy and random pages. Each
       page counts 0 chunks if all zero, 8 if its block exceeds seven chunks,
       otherwise ceil(block length / 512). The design's total over the
       corpus is at most 1.15 times the total for ``LZ4_compress_default``.
   * - HIC-PRF-04
     - no host request waits over 4,000 cycles
     - ``HOST_PAGES`` is 8,192 and ``MGD_CHUNKS`` is 65,536 with a pool limit
       of 16,384. Pages 0 to 2,047 are near and hot. Page ``P`` above them
       takes its state from ``P mod 3`` in variant N (zero, near,
       compressed) and ``P mod 4`` in variant F (zero, near, compressed,
       far). Compressed pages hold data whose block takes one to three
       chunks, and their chunks are spread uniformly over the whole pool.
       ``POLICY_EN`` keeps its reset value. Traffic is that of
       HIC-PRF-02 except that 1 access in 128 goes to a page chosen
       uniformly over all pages. The DRAM model has a latency drawn uniformly
       from 30 to 90 cycles and drops each of its ready outputs with
       probability 1/8 each cycle. Three runs are made: a RESIZE from 16,384
       to 12,288 chunks, a RANGE_DISABLE of pages 2,048 to 3,071 and (variant
       F) a FAR_DRAIN. Frame recovery (HIC-MIG-12) may demote pages while
       a command runs. A read waits from its AR handshake to its first
       ``RVALID`` with ``RLAST``, and a write from the later of its AW
       handshake and its last W handshake to its ``BVALID``. Every command
       must complete with status OK.

**HIC-PRF-05** The block meets every target at 333 MHz in the ASAP7 flow.

**HIC-PRF-06** A far write response is never held behind DRAM traffic.
``m_far_bready`` is high in every cycle that ``m_far_bvalid`` is high. Take a write burst on one host port whose last line to complete is
written to the far port, and no older burst of its ID on that port still
waits for its B. While the host holds ``BREADY`` high, the burst's B
handshake comes at most 3 cycles after the ``m_far_`` B handshake of that
line, whatever the DRAM write responses of either port do. This holds under
the traffic of HIC-PRF-02 on both ports.
