====================================
Hualpen-IMC Verification Plan
====================================

1 Overview
==========

Hualpen-IMC is verified against a transaction-level C reference model that is
written from the Hualpen-IMC Interface Specification and runs in the
testbench over DPI. The model keeps the host memory image, the state and
location of every page, the error log and the counters, and predicts every
host response, register read and error log record. Behavioural DRAM and far
memory models sit behind the master ports with random latency, backpressure
and injected error responses. They check every transaction against the
downstream rules (one-beat lines, one transaction per ID, no write in flight
with another access to its line). Once the compressor is built, liblz4 decompresses every
block the design writes to the compressed pool through DPI, and the result
must match the model's bytes.

Tests observe ports only: the host ports, the master ports (and the memory
contents the models hold behind them), the APB port and ``irq``. Expected
values come from the reference model or from liblz4, never from the design.
Bound SystemVerilog checkers assert the handshakes, FIFOs and invariants of
each unit in every test. Two message models and a bank pipeline model of the
protocol are checked with rumur, and each of their counterexamples is
repeated as a test at the ports. SymbiYosys proves the lock table without a
depth bound, the exact expiry of the lock hold block's allocation deadlines
to a depth of 24 and the allocator to a depth of 10 (``make formal-lock``,
``make formal-alloc``), outside CI.

Tests of features that do not yet pass in the RTL are listed as planned.
They are already in the testbench, in ``TOP_TESTS_PENDING`` of
``dv/tb/top.mk``, and run through ``make test-top-pending``, which is not part
of ``make test``. Every test runs under the full rules of the specification.

2 Test configuration
====================

The following table gives the top-level test configuration.

=================  ==========================================================================
Item               Setting
=================  ==========================================================================
Testbench          ``hic_tb_top`` with the test tasks, one test per run (``+test=<name>``)
DUT                ``hic_top_n``, and ``hic_top_f`` with ``HIC_VARIANT_F`` defined
Host side          two AXI4 host models on ``s0_`` and ``s1_`` with random ``RREADY`` and
                   ``BREADY``, random gaps and IDs
Memory side        one DRAM image behind ``m0_`` and ``m1_``, latency drawn per transaction
                   from a range set by the test, random ready, error injection by address
                   range, direction, count and rate (optionally on demand IDs only),
                   read or write responses of a line range held back on request,
                   and a far model on ``m_far_`` in F
Registers          APB master model
Reference model    C model over DPI (``dv/ref``), and liblz4 over DPI for compressed pages
Start-up           geometry programmed over APB, translation table, bitmaps and page data
                   loaded into the DRAM and far models directly (HIC-CMD-05), compressed
                   pages as blocks of ``LZ4_compress_default``, then ``CTRL.ENABLE`` set
Simulator          Verilator 5.052, ``--assert``, ``+verilator+rand+reset+2`` so every
                   flop starts from a random value
Seeds              fixed, ``TB_SEED`` (default 1), the same seed gives the same run.
                   ``random``, ``random_mig`` and ``random_reset_mig`` also run on
                   seeds 2 and 3, and ``make test-seeds TEST=<test> VARIANT=<n|f>
                   SEEDS="..."`` runs any test over a list of seeds
Result             each test prints one ``PASS`` or ``FAIL`` line, targets print ``MEASURE``
                   lines, and a test that times out or cannot run fails
=================  ==========================================================================

Every test ends with the same final checks: the block is idle, every request
has its response, the error log and the counters match the model, and the
bound checkers have reported no failure. The tables are then checked in the
DRAM model, after a FLUSH on an idle block: every entry is a clean codeword with the fields of HIC-MEM-09, every page has
exactly one location, no chunk or frame is named twice or named and free in
its bitmap (HIC-MEM-05), every near and far page holds the model's bytes, and
liblz4 (``LZ4_decompress_safe``) decodes every compressed page to the model's
bytes. Tests that move pages also state which tiers each page may be found in
afterwards, and a reserved state, or FAR in variant N, counts as ERROR there
(HIC-MEM-10).

INIT never frees the locations its pages held (HIC-CMD-04, HIC-MD-08). A test
therefore runs the table check, with its FLUSH, right before each INIT that
completes, and the model reads those locations from the checked table. From then until an INIT that clears the
bitmaps, a chunk or frame held by a page in a normal state must stay used and
named by no page, and one named by an error entry may stay used.

Both top levels are built with ``EPOCH_CYCLES_RESET`` at 16,384, so the
first epoch tick comes 16,384 cycles after reset (HIC-POL-01), and the
reference model takes the same reset value for ``EPOCH_CYCLES`` and its
active copy. A test that changes the policy set waits for a tick before its
commit takes effect, and at the default of 1,000,000 cycles that wait alone
would take longer than the 600-second limit of a run.

3 Test cases
============

The following table lists the test cases. Status "built" marks a test that
is in the testbench and runs in ``make test``, "pending" a test that is in
the testbench but does not pass yet and runs in ``make test-top-pending``,
and every other test is "planned". The top-level tests built are those of ``TOP_TESTS`` in
``dv/tb/top.mk``, run on both variants. Tests named ``mc`` run in the metadata
cache unit testbench, which runs those of ``MC_RUNS`` in
``dv/mcache/mcache.mk``, and observe the ports of that unit. A run is a check
made by a tool other than the simulator. Status "run" marks a run that exists
and passes in its make target, and "planned run" one that is not written yet.
Status "seeds" marks a top-level test that passes but takes longer than a
top-level run in CI may, so it runs only with ``make test-seeds`` and its
result is given in the README.

.. list-table::
   :header-rows: 1
   :widths: 16 10 8 44 22

   * - Test
     - ID
     - Status
     - Description
     - Requirements
   * - ``smoke``
     - TC-HIC-01
     - built
     - A read and a write of a near page, a zero-page read and a read of a page
       of another state, checked against the model.
     - HIC-PG-01, HIC-PG-02, HIC-ORD-01
   * - ``bursts``
     - TC-HIC-02
     - built
     - INCR bursts of every length from 1 to 64 beats, WRAP bursts of 2, 4, 8
       and 16 beats from every start line, unaligned start addresses, random
       strobes, with host and DRAM backpressure.
     - HIC-AXI-01, HIC-AXI-03, HIC-ORD-01, HIC-ORD-04, HIC-ORD-05, HIC-MEM-01,
       HIC-DN-01, HIC-DN-03
   * - ``random``
     - TC-HIC-03
     - built
     - 2,500 random bursts over hot, near, zero, error and not-served pages on
       both ports, DRAM latency from 5 to 120 cycles, backpressure on every
       channel, seeds 1, 2 and 3.
     - HIC-ORD-01 to HIC-ORD-07, HIC-AXI-05, HIC-DN-01 to HIC-DN-05,
       HIC-PG-01 to HIC-PG-03, HIC-MD-03, HIC-ERR-06
   * - ``hazard``
     - TC-HIC-04
     - built
     - Reads and writes of four lines of one page from both ports, with
       writes and reads accepted in the same cycle on one line. The test fails
       if no same-cycle tie was produced.
     - HIC-ORD-01, HIC-ORD-02, HIC-ORD-07, HIC-ORD-10
   * - ``id_order``
     - TC-HIC-05
     - built
     - Three reused IDs mixed with random ones, DRAM latency up to 300
       cycles, so responses of one ID must wait for older ones while other
       IDs overtake.
     - HIC-ORD-03, HIC-ORD-04, HIC-ORD-06
   * - ``outstanding``
     - TC-HIC-06
     - built
     - With ``RREADY`` low each port accepts at least 64 single-beat read
       bursts, and with ``BREADY`` low at least 32 single-beat write bursts,
       then drains.
     - HIC-AXI-05
   * - ``page_states``
     - TC-HIC-07
     - built
     - Reads and writes of zero, error, reserved-state, compressed and far
       pages and of the last host page.
     - HIC-PG-02 to HIC-PG-05, HIC-MEM-09, HIC-MEM-10, HIC-ERR-01,
       HIC-ERR-04
   * - ``unsupported``
     - TC-HIC-08
     - built
     - FIXED bursts, sizes 5 and 0, WRAP of 1, 3 and 32 beats, pages at and
       above ``HOST_PAGES``, the highest address, and a FIXED burst above
       ``HOST_PAGES`` for the priority.
     - HIC-AXI-07, HIC-AXI-08, HIC-ORD-05, HIC-ERR-01 to HIC-ERR-04
   * - ``disabled``
     - TC-HIC-09
     - built
     - Bursts before ``ENABLE`` with the priority over unsupported and decode
       errors, then enable, clearing ``ENABLE`` with bursts in flight, and a
       geometry write after the lock.
     - HIC-AXI-07, HIC-RST-04, HIC-ORD-08, HIC-REG-02, HIC-REG-04
   * - ``first_cycle``
     - TC-HIC-10
     - built
     - A host burst and an APB access in the first cycle after reset ends.
     - HIC-RST-01, HIC-RST-03, HIC-IF-01
   * - ``reset_mid``
     - TC-HIC-11
     - built
     - Reset in mid traffic twice, with the host and DRAM models reset with
       the block, an access in the first cycle after each reset, then normal
       traffic.
     - HIC-RST-01, HIC-RST-02, HIC-RST-03, HIC-RST-05
   * - ``set_conflict``
     - TC-HIC-12
     - built
     - Sixteen pages of one set, four with single-bit errors, so corrected
       entries are evicted and written back, then checked in DRAM.
     - HIC-MD-01, HIC-MD-07, HIC-MEM-08, HIC-ERR-06
   * - ``ecc_single``
     - TC-HIC-13
     - built
     - Single-bit errors at 20 codeword positions, including the parity bit,
       check bits and every word, corrected with no host-visible effect and
       written back corrected after eviction.
     - HIC-MEM-07, HIC-MEM-08, HIC-ERR-06
   * - ``ecc_double``
     - TC-HIC-14
     - built
     - Double errors in fetched entries: every waiting request answers
       SLVERR, the entry is fetched again on the next access.
     - HIC-MEM-08, HIC-MD-04, HIC-ERR-01, HIC-ERR-03
   * - ``dram_err``
     - TC-HIC-15
     - built
     - Error responses on demand reads and writes, always and at random,
       then reads of the lines written.
     - HIC-PG-01, HIC-ORD-05, HIC-ORD-09, HIC-DN-06, HIC-ERR-01 to HIC-ERR-04
   * - ``meta_fill_err``
     - TC-HIC-16
     - built
     - An error response on the fill of a read, of a write and of two
       requests waiting on one fill, then a successful access.
     - HIC-MD-04, HIC-ERR-01, HIC-ERR-03
   * - ``meta_wb_err``
     - TC-HIC-17
     - built
     - Two error responses on the write-back of a dirty entry: the page
       answers SLVERR, the periodic retry writes the error entry to DRAM.
     - HIC-MD-05, HIC-ERR-01
   * - ``pinned``
     - TC-HIC-18
     - built
     - Eight pinned ways in one set, a miss there answers SLVERR with
       ``HIC_EC_PINNED``, then recovery once the write-backs succeed.
     - HIC-MD-05, HIC-MD-06
   * - ``mshr``
     - TC-HIC-19
     - built
     - 48 misses to different pages with long DRAM latency, 16 fills in
       flight at most and exactly 16 reached.
     - HIC-MD-02
   * - ``mc_sram_single``
     - TC-HIC-140
     - built
     - Single errors at eight positions of the SRAM copies of clean and dirty
       entries, found by host reads, host writes and FLUSH. Each is counted
       once in ``CNT_ECC_CORR`` by the time the finder completes, no entry is
       fetched again, nothing reaches the host or the error log, and FLUSH
       writes the entries back corrected.
     - HIC-MD-09, HIC-MEM-08, HIC-ERR-06
   * - ``mc_sram_double_clean``
     - TC-HIC-141
     - built
     - Double errors in six clean SRAM copies, found by single reads, writes,
       bursts and a WRAP burst. Each entry is fetched again (six table reads
       at the DRAM port), every access completes with its data and
       ``CNT_ECC_UNCORR`` counts six, with no record and no interrupt.
     - HIC-MD-09, HIC-ERR-01
   * - ``mc_sram_double_dirty``
     - TC-HIC-142
     - built
     - Double errors in four dirty SRAM copies, found by reads and writes of
       one and several lines on both ports. Every line answers SLVERR, one
       META_UNC record per page carries the burst's ID and port and one of
       its lines, the other lines count in ``CNT_ERR_PAGE``,
       ``IRQ_STATUS.ERROR`` is set and DRAM ends with the error entry.
     - HIC-MD-09, HIC-ERR-01, HIC-ERR-03, HIC-ERR-04
   * - ``mc_sram_double_mig``
     - TC-HIC-143
     - built
     - A double error in a dirty SRAM copy found by the lock acquisition of a
       background demote, after a read with ID 0x5A on port 0. The record
       carries ID 0, port 0, no direction and no response, the page answers
       SLVERR and the other pages are demoted.
     - HIC-MD-09, HIC-ERR-03
   * - ``mc_sram_double_flush``
     - TC-HIC-144
     - built
     - Double errors in two dirty SRAM copies found by FLUSH while port 0
       reads run with nonzero IDs. FLUSH ends with status ERROR, each record
       carries ID 0 and the page address, and both pages answer SLVERR.
     - HIC-MD-09, HIC-CMD-13, HIC-ERR-03
   * - ``mc_sram_double_walk``
     - TC-HIC-145
     - built
     - A RANGE_DISABLE over 40 compressed pages. After the walk's first chunk
       read, a read fetches the last page's entry with a single error, so
       the copy is dirty, and a double error is then put into it. The
       walker's lock acquisition finds it, the command ends with status
       ERROR and a count below 40, one META_UNC record carries ID 0, and the
       page answers SLVERR.
     - HIC-MD-09, HIC-CMD-15, HIC-ERR-03
   * - ``starvation``
     - TC-HIC-20
     - built
     - A metadata miss while both ports keep demand hits queued on one master
       port. The miss completes within 1,000 cycles.
     - HIC-DN-07
   * - ``latency``
     - TC-HIC-21
     - built
     - Single reads on an idle block with a cached entry and a fixed 40-cycle
       DRAM latency, largest added latency reported.
     - HIC-PRF-01
   * - ``throughput``
     - TC-HIC-22
     - built
     - Warm-up over 2,048 consecutive near pages, then AR and AW every cycle
       on both ports for a 20,000-cycle window at 40 cycles of DRAM latency.
     - HIC-PRF-02
   * - ``apb_regs``
     - TC-HIC-23
     - built
     - Reset values, geometry read and write, unmapped offsets, the lock,
       counters and their clear, error log count, overflow and drops.
     - HIC-REG-01 to HIC-REG-04, HIC-REG-07, HIC-REG-08, HIC-ERR-05 to
       HIC-ERR-07, HIC-IF-02, HIC-REG-06, HIC-POL-01
   * - ``port_constants``
     - TC-HIC-24
     - built
     - Random traffic with a monitor that checks every constant output of the
       master ports (and the far port in variant F) in every cycle, including
       reset, and the ``AxQOS`` of each class while ``AxVALID`` is high.
     - HIC-IF-01, HIC-DN-01, HIC-DN-05
   * - ``cross_4k``
     - TC-HIC-25
     - built
     - INCR reads and writes whose start line plus ``AxLEN`` passes line 63
       of the page, each answered SLVERR on every beat with one
       ``HIC_EC_UNSUP`` record.
     - HIC-AXI-02, HIC-AXI-07
   * - ``w_early``
     - TC-HIC-26
     - built
     - Write data offered ahead of its AW and in the same cycle, with long
       bursts so that write slots recycle. No W beat is taken before its AW,
       nothing deadlocks, at least 8 AWs are taken while their data is held
       back, and the data lands as the model predicts.
     - HIC-AXI-05, HIC-AXI-06
   * - ``apb_strobes``
     - TC-HIC-27
     - built
     - APB writes with partial and empty ``pstrb`` to geometry, ``CTRL``,
       ``ELOG_STATUS``, ``ELOG_POP`` and ``CNT_CTRL``.
     - HIC-REG-10
   * - ``mc hit_fill``
     - TC-MC-01
     - built
     - Lookups that hit and fill on all four streams and banks at once.
     - HIC-MD-01, HIC-MD-03
   * - ``mc miss_merge``
     - TC-MC-02
     - built
     - Several requests to one entry, and both entries of one table line,
       merged on one fill.
     - HIC-MD-02
   * - ``mc mshr_full``
     - TC-MC-03
     - built
     - All 16 miss handlers busy, with backpressure and waiting lines on every
       page.
     - HIC-MD-02
   * - ``mc evict``
     - TC-MC-04
     - built
     - Eviction of clean and dirty entries, at most eight pages of a set
       resident, conflicting sets under backpressure and reordering.
     - HIC-MD-07
   * - ``mc ecc_single``
     - TC-MC-05
     - built
     - Single errors in fetched entries, corrected, installed dirty and
       written back corrected on eviction.
     - HIC-MEM-08
   * - ``mc ecc_double``
     - TC-MC-06
     - built
     - Double errors in fetched entries, reported and fetched again.
     - HIC-MD-04
   * - ``mc fill_err``
     - TC-MC-07
     - built
     - Error responses on fills, every waiting request reported, the entry
       fetched again.
     - HIC-MD-04
   * - ``mc wb_retry``
     - TC-MC-08
     - built
     - A write-back that fails once and succeeds on its retry.
     - HIC-MD-05
   * - ``mc wb_error``
     - TC-MC-09
     - built
     - A write-back that fails twice, the page in the error state, retries
       about every 1,024 cycles until the DRAM copy holds the error entry.
     - HIC-MD-05
   * - ``mc pinned``
     - TC-MC-10
     - built
     - A set with every way pinned answers misses with the pinned result, then
       serves misses again once the write-backs succeed.
     - HIC-MD-06
   * - ``mc wbuf``
     - TC-MC-11
     - built
     - Write-back buffer held by backpressure and slow responses, misses to
       entries in it, error pages beside their partner entry.
     - HIC-MD-07
   * - ``mc random``
     - TC-MC-12
     - built
     - Random lookups, fills and write-backs with errors and backpressure,
       seeds 1, 2 and 3.
     - HIC-MD-01 to HIC-MD-07
   * - ``mc reset``
     - TC-MC-13
     - built
     - Reset in mid traffic, seeds 1 and 2.
     - HIC-RST-01, HIC-RST-02
   * - ``mc exokay``
     - TC-MC-14
     - built
     - EXOKAY on a fill is taken as a good response.
     - HIC-DN-06
   * - ``mc sram_error``
     - TC-HIC-30
     - built
     - Errors inverted in the SRAM copy through the RAM models' testbench
       hook. A double error in a clean copy is fetched again and a single
       one corrected with no fetch. Double errors in dirty copies are found
       by a lookup (UNCORR, record of a host line), an ACQUIRE (UNCORR,
       record with no host fields) and a FLUSH (status ERROR, record with no
       host fields and the page address), seeds 1 and 2.
     - HIC-MD-05, HIC-MD-09, HIC-MEM-08, HIC-ERR-03
   * - ``mc_bank_forward``
     - TC-HIC-31
     - built
     - Metadata cache unit testbench (``make test-mcache``, seeds 1 and 2):
       back-to-back operations on one page in the bank pipeline (lookup
       behind a lock install, heat update behind a commit, write behind a
       demote commit), answered by a behavioural stand-in for the lock table.
     - HIC-MIG-07
   * - ``promote_read``
     - TC-HIC-32
     - built
     - Reads and multi-line bursts of compressed pages, critical line first,
       exactly one promote per page, decompress-only reads when promotion is
       off, the heat is low, frames or locks run out, or the page is in a
       disabled range.
     - HIC-PG-04, HIC-MIG-01, HIC-MIG-06, HIC-MIG-07, HIC-ENG-04
   * - ``promote_write``
     - TC-HIC-33
     - built
     - Full-line and partial-strobe writes to compressed and zero pages,
       placed before, during and after the copy of their line.
     - HIC-MIG-04, HIC-PG-05, HIC-ORD-01
   * - ``promote_err``
     - TC-HIC-34
     - built
     - Error responses on a chunk read and on a frame write, and a malformed
       block, each before and after a host write was redirected. A read
       error is injected twice on one chunk line, so it also fails the
       retry, and frame writes fail on every attempt.
     - HIC-MIG-08, HIC-MIG-09, HIC-MIG-10, HIC-MD-08, HIC-ERR-01
   * - ``demote``
     - TC-HIC-35
     - built
     - Demotes of all-zero, compressible and incompressible pages, pages whose
       block is 3,584 and 3,585 bytes, and a host write that aborts a
       demote. Host writes keep off the all-zero pages, and the run covers
       one sweep pass. Every block is decoded by liblz4.
     - HIC-MIG-02, HIC-MIG-05, HIC-MEM-11, HIC-MEM-12, HIC-POL-04
   * - ``alloc_timeout``
     - TC-HIC-38
     - built
     - Writes to compressed pages with no free frame or lock entry: held,
       then SLVERR after ``ALLOC_TIMEOUT``, or served when the demotion of a
       zero page frees a frame in time. Every near page with random bytes
       carries its incompressible flag, so only the zero pages are queued.
     - HIC-PG-05, HIC-REG-06, HIC-POL-04
   * - ``resize_shrink``
     - TC-HIC-39
     - built
     - Shrinks by every legal step under traffic, with migrations and
       decompress-only reads in flight and free-cache indices above the new
       limit. The layout of HIC-PRF-04 is cut to its first 4,096 pages, so
       each walk reads half the table. The longest read wait is checked
       against HIC-MIG-15 (571,641 cycles).
     - HIC-CMD-06, HIC-CMD-07, HIC-MEM-03, HIC-MEM-05, HIC-REG-05, HIC-MIG-15
   * - ``resize_grow``
     - TC-HIC-40
     - built
     - Grows twice under traffic, including a promote holding a redirected
       write whose frame falls in the space handed over. The layout of
       HIC-PRF-04 is cut to its first 4,096 pages, so every page fits in a
       frame above the reserve after both grows (HIC-MIG-12). The longest
       read wait is checked against HIC-MIG-15 (571,641 cycles).
     - HIC-CMD-06, HIC-CMD-07, HIC-MIG-15
   * - ``resize_fail``
     - TC-HIC-41
     - built
     - An evacuate read that fails twice (status ERROR) and a shrink to a
       limit of 0 with no room (NO_SPACE, no page moved): bounds,
       ``STATUS.GAP`` and ``POOL_LIMIT`` checked, then a repeated RESIZE that
       succeeds.
     - HIC-CMD-08, HIC-MIG-08
   * - ``range_disable``
     - TC-HIC-42
     - built
     - Range disable and enable, a demote into a disabled range, the frame
       reserve with demotion on and off, NO_SPACE after four epoch ticks.
     - HIC-CMD-09, HIC-MIG-12
   * - ``compact``
     - TC-HIC-43
     - built
     - COMPACT of chunk ranges under traffic, and with no room. Traffic may
       promote pages of the range first, so the count is at most the pages
       found there before, and no page may hold a chunk of the range after.
     - HIC-CMD-10
   * - ``far_access``
     - TC-HIC-44
     - built
     - Variant F: reads and writes of far pages with partial strobes, far
       error responses.
     - HIC-PG-06, HIC-MEM-01, HIC-DN-01, HIC-DN-02
   * - ``far_drain``
     - TC-HIC-45
     - built
     - Variant F: ``STATUS.IDLE`` low in every read during which a far write
       stays outstanding, a drain with an incompressible cold page being
       demoted to far as it starts, a far error during a drain, FAR_ONLINE
       after a drain.
     - HIC-CMD-11, HIC-CMD-12
   * - ``init_flush``
     - TC-HIC-46
     - built
     - INIT with and without the bitmap clear, invalid ranges, INIT of an
       error page, the locations of initialised near and compressed pages
       kept used, and FLUSH on an idle block followed by a check of both
       bitmaps against the model's pages.
     - HIC-CMD-04, HIC-CMD-13, HIC-MEM-04 to HIC-MEM-06, HIC-MD-08
   * - ``commands``
     - TC-HIC-47
     - built
     - Invalid opcodes and arguments, variant F opcodes in variant N, then
       eight FLUSH commands that fill the completion queue, a ninth that is
       held behind it, eight that fill the command queue and two pushes that
       answer PSLVERR, each step taken once the block has reached it. Tags,
       counts and push order of all 17 completions.
     - HIC-CMD-01 to HIC-CMD-03, HIC-CMD-14
   * - ``policy``
     - TC-HIC-48
     - built
     - Shadow writes with and without commit, the copy at the tick, short
       epochs, each ``POLICY_EN`` bit, promote thresholds of 0 and 255, on
       4,096 pages with 64 compressible near pages, so that one sweep pass
       of the demotion step fits in the run.
     - HIC-POL-01 to HIC-POL-04, HIC-PG-04, HIC-MIG-02
   * - ``irq``
     - TC-HIC-49
     - built
     - Each interrupt cause with its enable set and clear, W1C of one bit
       leaving the others, a write with no strobe, no ERROR from decode
       errors, ERROR from a failed fill, an uncorrectable fetched entry and
       a failed write-back retry, and ERROR with ELOG_OVF for a failed fill
       whose record drops. ERROR from a malformed block and a far error is
       driven by ``irq_full_log``.
     - HIC-REG-09, HIC-ERR-05
   * - ``irq_full_log``
     - TC-HIC-104
     - built
     - The error log is filled with 16 decode errors, then each event that
       raises the ERROR interrupt occurs once with the log full: a failed
       fill, an uncorrectable fetched entry, a failed write-back retry, a
       malformed block on a promote and on a decompress-only read and, in
       variant F, one far line that fails both reads of a drain promote.
       Each event must set ERROR and ELOG_OVF, leave 16 records and add
       exactly one to ``DROPPED``.
     - HIC-REG-09, HIC-ERR-01, HIC-ERR-05, HIC-MIG-10, HIC-MD-05,
       HIC-CMD-11
   * - ``meta_evict_mig``
     - TC-HIC-50
     - built
     - Eviction of the entry of a page in migration, and two failed
       write-backs of a page just promoted, by misses in its set or by a
       FLUSH, so that it enters the error state under any replacement
       policy, then reads of it and of a page promoted after it, and its
       INIT.
     - HIC-MD-05, HIC-MD-07, HIC-MD-08
   * - ``pinned_command``
     - TC-HIC-51
     - built
     - Eight dirty entries of one set whose write-backs always fail, evicted
       by misses until every way is pinned and a further miss answers
       ``HIC_EC_PINNED``. Then an INIT and a walker step that need the set, and
       a FLUSH, end with status ERROR, and INIT of the pinned pages once
       their write-backs succeed keeps their frames used.
     - HIC-MD-05, HIC-MD-06, HIC-MD-08, HIC-CMD-04, HIC-CMD-13, HIC-CMD-15
   * - ``reconfig_bound``
     - TC-HIC-52
     - built (seed 1)
     - The three reconfigurations of HIC-PRF-04 under full traffic, one after
       the other. Each fails on its own when a host request waits more than
       4,000 cycles, and reports ``MEASURE max_wait_<operation>``, with the
       largest of all as ``MEASURE max_wait``. For the longest host line of
       each operation inside the block, a log line gives its cycles in
       lookup, behind a lock, waiting for an engine, for a frame, for the
       copier and downstream (``hic_tb_wait``, bound into ``hic_core``). A
       request accepted before the completion record is read counts for an
       operation even when it completes up to 4,000 cycles after it, and one
       still pending then counts with the wait it has so far.
     - HIC-PRF-04, HIC-MIG-11, HIC-MIG-13, HIC-DN-07
   * - ``reconfig_bound_disable``
     - TC-HIC-52
     - built
     - The RANGE_DISABLE run of ``reconfig_bound`` from its own bring-up, with
       the same traffic, checks and ``MEASURE`` lines, so that it fits the run
       time of a top-level test.
     - HIC-PRF-04, HIC-MIG-11, HIC-MIG-13, HIC-DN-07
   * - ``reconfig_bound_resize``
     - TC-HIC-52
     - built (seed 1); passes on seeds 1 to 5 of both variants
     - The RESIZE run of ``reconfig_bound`` in the same way.
     - HIC-PRF-04, HIC-MIG-11, HIC-MIG-13, HIC-DN-07
   * - ``reconfig_bound_drain``
     - TC-HIC-52
     - built (seed 1); passes on F seeds 1 to 3
     - The FAR_DRAIN run of ``reconfig_bound`` in the same way, which also
       reports the far pages moved per 1,000 cycles from the push of the
       command to its completion (``walk_rate_far_drain``). In variant N it
       checks that FAR_DRAIN ends with BAD_COMMAND.
     - HIC-PRF-04, HIC-MIG-11, HIC-MIG-13, HIC-DN-07
   * - ``decomp_unit``
     - TC-HIC-53
     - built
     - Decompressor unit testbench (``make test-decomp``): blocks of
       ``LZ4_compress_default`` and the HC levels, every offset from 1 to 64
       with match lengths across the 16-byte boundary, each malformed reason,
       back-to-back jobs on four engines, cycles per page for generated page
       classes, and a running walker job raised to urgent whose queued lines
       then leave ahead of the other walker jobs (``raised_order``).
     - HIC-ENG-02, HIC-ENG-03
   * - ``comp_unit``
     - TC-HIC-54
     - built
     - Compressor unit testbench (``make test-comp`` and ``make
       test-corpus``): every block decoded by ``LZ4_decompress_safe`` and
       predicted byte for byte by the reference model of the parse, pages of
       3,583, 3,584 and 3,585 bytes, the page corpus with total chunks against
       ``LZ4_compress_default`` and the four engines' bytes a cycle. The
       ``rate`` runs send pages of one class back to back (zero, zero-heavy,
       random, text, shared library, one byte set, one-byte runs), on one
       engine and on four, report ``MEASURE comp rate`` in cycles per page
       and fail above 518 cycles an engine. With one engine every start that
       waits on the full engine is checked against the restart bound of
       HIC-ENG-11, and the ``wrap`` run sends 1,100 jobs, more than the
       hash tags of an engine.
     - HIC-ENG-01, HIC-PRF-03, HIC-MEM-11
   * - ``lock_burst_comp_promote``
     - TC-HIC-70
     - built
     - Two-line INCR reads of 64 compressed pages, two to a page on both
       ports, with both lines back to back in the bank, against a frame pool
       with one free frame per bitmap line, so that every refill hands out
       one frame, and ``ALLOC_TIMEOUT`` at 1,000. Fails when the hold
       checker times a wait for a frame past ``ALLOC_TIMEOUT + 16``, or when
       a read waits longer than the bound of HIC-MIG-15 for this traffic
       (541,017 cycles). Reports ``MEASURE max_read_wait`` and ``MEASURE
       max_frame_wait``.
     - HIC-MIG-07, HIC-PG-04, HIC-PG-05, HIC-MIG-15
   * - ``lock_write_behind_commit``
     - TC-HIC-71
     - built
     - A write to a promoting page timed to reach the bank one cycle after the
       promote commit.
     - HIC-MIG-06, HIC-MIG-07
   * - ``lock_write_behind_demote``
     - TC-HIC-72
     - built
     - A write to a page one cycle behind its demote commit.
     - HIC-MIG-07
   * - ``lock_heat_behind_commit``
     - TC-HIC-73
     - built
     - Sample rate 1 and a read of a page in the cycle after its promote
       commit.
     - HIC-MIG-07, HIC-POL-03
   * - ``lock_fill_match``
     - TC-HIC-74
     - built
     - A miss with a second request to the same entry entering the bank in the
       fill cycle and in the cycle before.
     - HIC-MD-02, HIC-MD-07
   * - ``lock_fill_waiter_evicted``
     - TC-HIC-75
     - built
     - Requests waiting on a fill while the set is forced to evict the entry
       again before they replay.
     - HIC-MD-02
   * - ``lock_write_before_demote``
     - TC-HIC-76
     - built
     - A write to a page in each of the ten cycles before its demote commit.
     - HIC-MIG-05
   * - ``lock_write_before_copy``
     - TC-HIC-77
     - built
     - A write to a page in each of the ten cycles before the commit of a
       demote to far and of a promote from far.
     - HIC-MIG-05
   * - ``lock_write_before_lock``
     - TC-HIC-78
     - built
     - A write to a near page dispatched in the cycle before a demote takes
       its lock, with the DRAM write delayed.
     - HIC-MIG-03
   * - ``lock_read_before_free``
     - TC-HIC-79
     - built
     - A read of a page dispatched just before its demote commit, with the
       DRAM read delayed past the reuse of the frame.
     - HIC-MIG-03
   * - ``lock_recopy_bound``
     - TC-HIC-80
     - built
     - Writes in every cycle to a page being copied until the commit is
       seen. In F they go to line 60 of a far page from before promotion is
       enabled, and to line 17 once the promote from far has written its
       first copy of that line. In N they go to every line of a near page in
       turn during the frame compact of a pool grow, and at least one must be
       served at the source frame between the first copy read and the
       commit. The commit is seen as the first host write that reaches the
       destination frame. It must come within 87,300 cycles of the first copy
       read and while the writes go on, some line must be copied twice (a
       cancelled commit) and none more than three times. Reports ``MEASURE
       recopy_span`` and ``MEASURE recopy_copies``.
     - HIC-MIG-05, HIC-MIG-13, HIC-MIG-14
   * - ``lock_promote_partial_write``
     - TC-HIC-81
     - built
     - A write with 32 of 64 strobes to a line of a page being promoted,
       before that line is copied.
     - HIC-MIG-04
   * - ``lock_promote_err_after_write``
     - TC-HIC-82
     - built
     - SLVERR on both reads of a chunk after a full-line write was redirected.
     - HIC-MIG-08, HIC-MIG-09
   * - ``lock_promote_err_no_write``
     - TC-HIC-83
     - built
     - SLVERR on both reads of a chunk with reads of copied lines in flight,
       then a promote of another page.
     - HIC-MIG-03, HIC-MIG-08, HIC-MIG-09
   * - ``lock_grow_redirected``
     - TC-HIC-84
     - built
     - A pool grow while a promote into the frames handed over holds a
       redirected, acknowledged write.
     - HIC-CMD-07
   * - ``lock_grow_early_promote``
     - TC-HIC-85
     - built
     - A pool grow while a promote locked before the fence is still copying
       into the frames handed over.
     - HIC-CMD-06
   * - ``lock_shrink_decomp_read``
     - TC-HIC-86
     - built
     - A pool shrink with a decompress-only read of a chunk above the new
       limit in flight and the DRAM read delayed.
     - HIC-CMD-06, HIC-MIG-03
   * - ``lock_resize_error_page``
     - TC-HIC-87
     - built
     - A pool grow with a page in the error state in the frames handed over.
     - HIC-CMD-08, HIC-MD-08
   * - ``lock_meta_wb_reuse``
     - TC-HIC-88
     - built
     - SLVERR on both write-backs of the entry of an evacuated page, then
       reads of it and of the page that reused its chunk, with
       ``ALLOC_TIMEOUT`` raised as in ``random_mig``.
     - HIC-MD-05
   * - ``lock_drain_demote_far``
     - TC-HIC-89
     - built
     - FAR_DRAIN while an incompressible cold page is demoted to far.
     - HIC-CMD-11
   * - ``lock_drain_error_page``
     - TC-HIC-90
     - built
     - FAR_DRAIN with a far page whose entry write-back failed twice. The
       entry is fetched with a single-bit error, so the corrected copy is
       dirty, and every write-back of its table line fails until the drain
       has ended. The drain may end with status OK or ERROR (HIC-CMD-15), the
       page stays in the error state, and the periodic write-back then
       stores the error state in DRAM.
     - HIC-CMD-11, HIC-CMD-15, HIC-MD-05, HIC-MD-08
   * - ``lock_fenced_promote_late``
     - TC-HIC-111
     - built
     - A grow RESIZE fences the frames of eight promotes in flight, whose
       spare frames above the new limit were first taken by promotes that
       fail. Each page gets a full-line write 22 to 43 cycles after its
       forwarded last line, around the end of its copy task and its commit,
       and one 400 cycles later. Every line reads back its last write, the
       RESIZE ends with OK and a copy into a fenced frame was seen.
     - HIC-CMD-06, HIC-CMD-07, HIC-MIG-01
   * - ``lock_fenced_promote_write``
     - TC-HIC-105
     - built
     - 24 demand promotes, each started by a read, and a grow whose new
       limit lies just above the frame the first of them is seen copying
       into, so that frame is fenced in flight. Host writes reach the pages
       before the fence, during the copies and after them. Every line reads
       back its last write, and the grow ends with OK or, with no room
       above the limit, NO_SPACE.
     - HIC-CMD-06, HIC-CMD-07, HIC-MIG-03, HIC-MIG-04
   * - ``lock_commit_pinned_release``
     - TC-HIC-146
     - built
     - One free frame and a DRAM latency of 300 cycles. A read starts a
       promote, a full-line write to a zero page waits for a frame, and
       every copied line is read at once, so 44 reads are redirected to the
       frame. A double error is then put into the dirty entry, so the commit
       is refused and the promote released. Every read returns the page's
       data, no frame line is written while a read of it is in flight, and
       the zero page ends near.
     - HIC-MIG-03, HIC-MD-09
   * - ``lock_commit_pinned_release_pinned``
     - TC-HIC-149
     - built
     - As ``lock_commit_pinned_release``, with the commit refused with PINNED.
       Eight dirty entries of the promoted page's set fail every write-back
       until all eight ways are pinned, and one is unpinned for the page.
       During the copy the write responses of the upper half of the frame
       and every read of the frame are held at DRAM, copied lines are read,
       and a ninth dirty entry evicts the page's entry, which a miss then
       pins. The copy then ends and its commit finds the set pinned. For
       16,000 cycles the write to the zero page, which needs the released
       frame, must not complete, and no frame line may be written while a
       read of it is held. After the retries succeed every line of both
       pages reads back, and a read of the page while the set is pinned
       answers SLVERR with a PINNED record.
     - HIC-MIG-03, HIC-MD-05, HIC-MD-06
   * - ``lock_pinned_redirect_write``
     - TC-HIC-150
     - built
     - Design Review DR-51. The set is pinned as in
       ``lock_commit_pinned_release_pinned``, and eight full-line writes are
       redirected to the frame of the page's promote before its entry is
       evicted and the set pinned again. A read of the page while the set is
       pinned answers SLVERR with a PINNED record for each line, and once
       the retries succeed every line must read its last write
       (HIC-MD-10).
     - HIC-MIG-04, HIC-MD-05, HIC-MD-06, HIC-ORD-01
   * - ``lock_write_offered_demote``
     - TC-HIC-147
     - built
     - 24 cold compressible pages and a demote budget of 24. Once four
       demotes read their frames, a full-line write goes to each of the
       other pages, so the demotes that wait for an engine are aborted.
       Every write completes in under 512 cycles, the input time of one
       compressor job, and ``MEASURE offered_demote_write_wait`` gives the
       longest.
     - HIC-MIG-05, HIC-MIG-13
   * - ``heat_far_promote``
     - TC-HIC-106
     - built
     - Variant F: with ``PROMOTE_TH`` 8 and only FAR_PROMOTE enabled, a far
       page read seven times in one epoch stays far and one read twelve
       times is promoted. Variant N: a far entry read under the same policy
       answers as an error page and stays far.
     - HIC-POL-03, HIC-MEM-10, HIC-MIG-01
   * - ``heat_far_promote_drain``
     - TC-HIC-107
     - built
     - Variant F: the last eight far pages of a FAR_DRAIN walk are made hot
       while the drain runs, so their heat promotes meet the walker's moves
       of the same pages. Every far page ends near, and at least one must
       have been promoted by heat, or the case was not reached. Variant N:
       FAR_DRAIN completes with BAD_COMMAND.
     - HIC-CMD-11, HIC-CMD-14, HIC-MIG-01
   * - ``mig_share_starve``
     - TC-HIC-108
     - built
     - COMPACT of chunks 0 to 511 among 800 compressed pages, with the DRAM
       latency and backpressure of HIC-PRF-04, while reads of the other
       compressed pages, each page once, keep demand promotes asking for the
       migration class. The span of each compacted page,
       from the first migration read of its old chunks to the last write
       response on its new ones, must stay within the one-pass bound of
       HIC-MIG-14 for the background group (29,206 cycles), and the longest
       is reported.
     - HIC-MIG-11, HIC-MIG-14, HIC-CMD-10
   * - ``demote_3584``
     - TC-HIC-91
     - built
     - Demotion of near pages built by the model's parse (Interface
       Specification, Section 12) to give a block of exactly 3,584 bytes.
       Each must become a compressed page of seven chunks that holds the
       model's block byte for byte.
     - HIC-MEM-12, HIC-MIG-02, HIC-ENG-05 to HIC-ENG-10
   * - ``demote_3585``
     - TC-HIC-92
     - built
     - The same with a 3,585-byte block. Each page must stay near with its
       incompressible flag set.
     - HIC-MEM-12, HIC-MIG-02, HIC-ENG-05 to HIC-ENG-10
   * - ``heat_promote``
     - TC-HIC-100
     - built
     - With ``PROMOTE_TH`` 8 and every line sampled, a compressed page read
       seven times in one epoch stays compressed and one read twelve times
       is promoted.
     - HIC-PG-04, HIC-POL-03
   * - ``heat_decay``
     - TC-HIC-101
     - built
     - Heat of 7 left for three epochs decays to 0, so seven more reads
       stay below ``PROMOTE_TH`` 8. Left for one epoch it decays to 3, and
       seven more reads promote.
     - HIC-PG-04, HIC-POL-03
   * - ``heat_demote``
     - TC-HIC-102
     - built
     - Sixteen near pages are made hot, then eight are kept hot and eight
       left alone with ``DEMOTE_TH`` 2. Only the cold ones are demoted.
     - HIC-POL-03, HIC-POL-04, HIC-MIG-02
   * - ``demote_during_walk``
     - TC-HIC-165
     - built
     - 64 cold near pages and a RANGE_DISABLE over 128 compressed pages,
       with a host read of one to four lines in the range every 64 cycles for
       the whole walk. DEMOTE is turned on with ``DEMOTE_TH`` 2 and a
       2,000-cycle epoch after the command is pushed. A near page counts
       when the first chunk it names in the table after a FLUSH took a
       migration write response in the first half of the time from the push
       to the completion record. The test fails if no page counts.
     - HIC-MIG-11, HIC-POL-03, HIC-CMD-09
   * - ``promote_load_grace``
     - TC-HIC-185
     - built
     - 400 pages at the default sizes, 40 near, 240 compressed and 120 zero
       in an order drawn from the seed. A RANGE_DISABLE of pages 300 to 399
       is pushed, and then one single-beat burst goes to every compressed
       and zero page at once, on a port drawn for each, 40% of them writes
       and in a seeded order. The DRAM model answers every read and write
       after a fixed 100 cycles (90 with ``+dram_latency=90``) with no
       backpressure, and ``ALLOC_TIMEOUT`` is raised as in ``random_mig``.
       Every response and the completion record (count at most the
       compressed pages of the range) are checked against the model. After a
       FLUSH every written page must be near, every zero page that was only
       read must be zero, and the range must hold no compressed page. The
       longest read and write waits are reported, and a read wait above the
       bound of HIC-MIG-15 for frames handed out as asked fails the test.
       ``hold_bounded`` judges every lock against HIC-MIG-14. Seed 1 runs
       in ``make test`` on both variants. Other seeds and the latency of 90
       run with ``make test-seeds`` (``TB_PLUSARGS=+dram_latency=90``).
     - HIC-MIG-14, HIC-MIG-15, HIC-CMD-09, HIC-PG-04, HIC-PG-05
   * - ``policy_tick``
     - TC-HIC-103
     - built
     - ``PROMOTE_TH`` moved from 255 to 0 under traffic, with one read of a
       compressed page every 64 cycles. Reads accepted from the tick on
       (taken from ``irq`` with only POLICY enabled) promote, and reads
       accepted 100 cycles or more before it do not.
     - HIC-POL-01, HIC-POL-02, HIC-PG-04, HIC-REG-09
   * - ``write_mid_compress``
     - TC-HIC-93
     - built
     - Host writes to a page issued as soon as the migration reads of its
       demote are seen on the master port, so they land during the
       compression. ``DEMOTE_BUDGET`` is 1, so the demotes come one an
       epoch, and the reads are watched from before the commit in whatever
       page order the sweep takes. Every page ends near with the written
       data.
     - HIC-MIG-05, HIC-ORD-01
   * - ``shrink_mid_alloc``
     - TC-HIC-94
     - built
     - Pool shrinks by two steps while background demotion allocates chunks,
       no chunk left at or above the final limit.
     - HIC-MEM-03, HIC-CMD-06
   * - ``meta_evict_mid_mig``
     - TC-HIC-95
     - built
     - Misses that evict the entry of a page whose promote is copying, seen
       from its first frame write, and a write to the page at the same time.
     - HIC-MD-07, HIC-MIG-07
   * - ``far_err_drain``
     - TC-HIC-96
     - built
     - Variant F: a far page that answers SLVERR on every read during
       FAR_DRAIN. Status ERROR, the page stays far, the tier stays online,
       ``HIC_EC_FAR`` and the ERROR interrupt.
     - HIC-CMD-11, HIC-MIG-08, HIC-REG-09
   * - ``far_write_starve``
     - TC-HIC-109
     - built
     - Variant F: both ports present a near write every cycle at 8 cycles of
       DRAM latency, so DRAM write responses arrive as densely as the write
       slots allow, while port 0 adds one single-line far write every 16
       cycles, each on an ID with no older burst pending. The largest wait
       from the far B handshake of the line to the host B handshake is
       reported and fails above 3 cycles.
     - HIC-PRF-06, HIC-PG-06
   * - ``lock_heat_far_drain``
     - TC-HIC-110
     - built
     - Variant F: eight far pages made hot one after another with
       ``FAR_PROMOTE`` set, and a FAR_DRAIN pushed as soon as the first heat
       promote writes its frame, so the drain waits for it and the walker
       meets pages held by later heat promotes. The drain ends OK having
       moved at most seven pages, and every page is near with its data.
       Variant N: FAR_DRAIN completes with BAD_COMMAND.
     - HIC-CMD-11, HIC-MIG-01
   * - ``random_mig``
     - TC-HIC-97
     - built
     - Random bursts on both ports run from their own thread over 1,024
       pages of every tier, half of them to 128 hot pages, while background
       demotion and promotion run (in F also far demotion and promotion).
       ``PROMOTE_TH`` is 2, so some reads of compressed pages are served by
       decompress-only jobs. Every command kind runs once, in an order drawn
       from the seed, each after 500 to 3,000 cycles of traffic, and one
       time in three the next command is pushed while the last still runs:
       INIT of 32 pages, which the bursts avoid while it runs, a RESIZE
       shrink by a quarter and the grow back, RANGE_DISABLE of 128 pages and
       its RANGE_ENABLE, COMPACT of 2,048 chunks, FLUSH, FAR_DRAIN and
       FAR_ONLINE (BAD_COMMAND in variant N). Every completion is checked
       (status OK and a count within the pages in play), with
       ``POOL_LIMIT`` and ``STATUS.GAP`` after each resize and
       ``STATUS.FAR`` after the far commands. Later table checks find no
       compressed page in a disabled range and no far page while the tier is
       offline. Quiet points before INIT, after half of the schedule and at
       the end check the error log, counters, interrupt and tables, and count
       the tier moves in the table. A phase of more than 40,000 cycles must
       have moved pages from near to compressed and from compressed to near.
       After the last quiet point the reset falls while background
       migrations copy, with an access in the first cycle after it, and
       traffic runs on the reloaded layout. Host, DRAM and far ready are low
       15% of the time, six demand transfers to frame or far lines take
       SLVERR before the reset and six after it, and ``ALLOC_TIMEOUT`` is
       raised to 1,000,000, so every write that takes no injected error must
       complete OKAY. Seed 1 runs in ``make test``, and seeds 2 and 3 are
       pending on the lock bound of HIC-MIG-14 (DR-112).
     - HIC-ORD-01, HIC-MIG-01, HIC-MIG-02, HIC-MEM-05, HIC-PG-01, HIC-PG-04,
       HIC-PG-06, HIC-CMD-03, HIC-CMD-04, HIC-CMD-06, HIC-CMD-09 to
       HIC-CMD-13, HIC-RST-02, HIC-RST-03
   * - ``reset_mid_mig``
     - TC-HIC-98
     - built
     - Reset while promotes copy, with an access in the first cycle after it,
       twice, then traffic.
     - HIC-RST-01 to HIC-RST-03, HIC-RST-05
   * - ``reset_mid_drain``
     - TC-HIC-99
     - built
     - Reset in mid FAR_DRAIN (variant F) or in the walk of a range disable
       (variant N) under full traffic, with an access in the first cycle
       after it.
     - HIC-RST-01 to HIC-RST-03, HIC-CMD-11
   * - ``random_reset_mig``
     - TC-HIC-148
     - built
     - The layout, traffic, policy, checks, backpressure and error injection
       of ``random_mig``. The schedule of every command kind drawn from the
       seed runs up to a walker command (RESIZE, RANGE_DISABLE, COMPACT or,
       in F, FAR_DRAIN) in its middle third, or elsewhere when the middle
       third holds none, and a quiet point checks the tables. That command
       is then pushed under traffic, and once it has left the queue the
       reset falls on the first cycle with a migration transfer after a
       random delay of up to 3,000 cycles from the next migration read, with
       an access in the first cycle after it. The testbench models are reset
       with the block, the layout is loaded again, and the schedule runs on
       from the interrupted command. A grow, enable or online whose shrink,
       disable or drain ran before the reset gets that command again first.
       Every read and completion is checked, and the tables at every quiet
       point and at the end. Seeds 1 to 3 run in ``make test``.
     - HIC-ORD-01, HIC-MIG-01, HIC-MEM-05, HIC-PG-01, HIC-PG-06, HIC-CMD-04,
       HIC-CMD-06, HIC-CMD-09 to HIC-CMD-13, HIC-RST-01 to HIC-RST-03
   * - ``random_mig_sched``
     - TC-HIC-155
     - built
     - The backpressure, error injection and reset of ``random_mig`` on half
       the layout of HIC-PRF-04 (4,096 pages), with the bursts run from their
       own thread over every page so that every command is pushed under
       demand traffic. Before the reset a RESIZE shrink and the grow back,
       RANGE_DISABLE of 64 pages with its RANGE_ENABLE, COMPACT of chunks 0
       to 1,023 and FLUSH each run once in an order drawn from the seed, and
       after it RANGE_DISABLE, COMPACT and FLUSH. RESIZE and RANGE_DISABLE
       must end OK unless the reference model predicts a shortage from the
       worst case of HIC-MIG-12 and HIC-CMD-08, counted from the table at the
       last exact point and the pages the host touched since. A RESIZE that
       ends NO_SPACE ends the resizes of its phase. Every read and write
       response, completion record and both quiescent checks are checked
       against the model, and the longest read wait against HIC-MIG-15
       (573,041 cycles). Seed 1 runs in ``make test`` on both variants, and
       seeds 2 and 3 with ``make test-seeds``.
     - HIC-ORD-01, HIC-MIG-01, HIC-MIG-11, HIC-MIG-12, HIC-MIG-15,
       HIC-CMD-08, HIC-PG-05, HIC-RST-02, HIC-RST-03
   * - ``cmd_under_traffic``
     - TC-HIC-156
     - built
     - Every command kind pushed in a fixed order while random bursts run on
       both ports over 2,048 pages of every tier, with host, DRAM and far
       backpressure. With promotion only, after a policy commit that moves
       ``PROMOTE_TH``: INIT of 64 pages that the bursts avoid, a 25% RESIZE
       shrink, FLUSH, COMPACT of chunks 0 to 2,047, RANGE_DISABLE with the
       RESIZE grow queued behind it, RANGE_ENABLE, FAR_DRAIN and FAR_ONLINE
       (BAD_COMMAND in variant N). A quiescent check follows, with no
       compressed page in the disabled range or holding a compacted chunk
       and, in F, no far page. A second policy commit moves both thresholds
       and turns on demotion (and in F far demotion and promotion), and the
       commands run again, RANGE_DISABLE, RESIZE grow and FLUSH queued
       together. Every read, completion record and status is checked, with
       the tables at both quiet points. ``ALLOC_TIMEOUT`` is raised as in
       ``random_mig``. The longest read wait is checked against HIC-MIG-15
       (573,041 cycles), and the first shrink's pages and cycles are
       reported (``MEASURE walk_rate_shrink``).
     - HIC-MIG-15, HIC-CMD-01 to HIC-CMD-04, HIC-CMD-06, HIC-CMD-09 to HIC-CMD-13,
       HIC-CMD-15, HIC-POL-02, HIC-MIG-01, HIC-MEM-05, HIC-ORD-01, HIC-ORD-10
   * - ``far_drain_read_job``
     - TC-HIC-157
     - built
     - Variant F: FAR_DRAIN of 24 far pages with the far model at 800 to
       1,200 cycles of latency. While ``STATUS.FAR`` reads 2, reads of 32
       compressed pages with promotion on and ``PROMOTE_TH`` 0 and writes to
       8 more, then reads of 8 others after the drain has completed OK. The
       test fails if the drain has ended before the reads complete. The read
       pages stay compressed, and the written pages, the pages read after
       the drain and the far pages end near. Variant N: FAR_DRAIN completes
       with BAD_COMMAND. The longest read wait is checked against
       HIC-MIG-15 (570,241 cycles).
     - HIC-PG-04, HIC-CMD-11, HIC-MIG-15
   * - ``dj_read_burst``
     - TC-HIC-158
     - built
     - With promotion off, an INCR read of 64 lines of a compressed page of
       five chunks, a WRAP read of 16 lines of another, and an INCR read of
       64 lines of a block with a zero match offset in its first sequence,
       each alone in the block. Every migration read of the pool is counted
       by line. No chunk line of a good block is read more than once and none
       of the malformed block more than twice, the malformed read answers
       SLVERR for every line and writes exactly one ``HIC_EC_MALFORMED``
       record, and the pages stay compressed. The read counts are reported.
     - HIC-PG-04, HIC-MIG-08, HIC-MIG-10, HIC-ERR-05
   * - ``dj_read_order``
     - TC-HIC-175
     - built
     - Every frame of the frame pool holds a near page and promotion keeps
       its reset enable and threshold, so reads of compressed pages are
       served by decompress-only jobs. Four reads are made of pages whose
       blocks take 37 chunk lines: an INCR read of 64 lines and a WRAP read
       of 16 lines at line 0, each of a good block and of a block with a
       zero match offset in its first sequence. Each is made on an idle
       block long after its enable, once with the page's metadata entry
       missing and once with it cached by an earlier read of line 63, and
       once more on a block reset and brought up for it alone, a few
       hundred cycles after ``CTRL`` enable and behind eight single-line
       reads of near pages on the same port. Every DRAM read of the page's
       chunks is counted by line. Each line of the block must be read once,
       or twice for the malformed block, and no line after the block. Every
       line of a good read is checked by the model, every line of a
       malformed read must answer SLVERR, the malformed read must leave
       exactly one ``HIC_EC_MALFORMED`` record with reason 1 and the good
       read none, and the pages stay compressed. The read and record counts
       are reported. It runs on seeds 1 and 2.
     - HIC-PG-04, HIC-MIG-08, HIC-MIG-10, HIC-ERR-04
   * - ``mig_bg_decomp_starve``
     - TC-HIC-159
     - built
     - RANGE_DISABLE of 64 compressed pages with the DRAM latency and
       backpressure of HIC-PRF-04, while single-line reads of 192 other
       compressed pages keep 24 reads a port outstanding with promotion off,
       so decompress-only jobs always wait for the four engines. No host
       request reaches the range. The test fails as soon as a walker promote
       holds its lock longer than the bound of HIC-MIG-14 for a promote with
       no held request (128,294 cycles), and reports the longest hold.
     - HIC-MIG-11, HIC-MIG-14, HIC-ENG-12
   * - ``walker_hold_wait``
     - TC-HIC-160
     - built
     - A RESIZE grow from 16,384 to 20,480 chunks frame compacts 20 near
       pages with the DRAM model at a fixed latency of 30 cycles. Each page
       is written by three writers on port ``page % 2`` until the command
       completes, writer ``l`` on its lines ``l``, ``l + 3`` and so on with
       one full-line write in flight, which keeps 30 writes of each port in
       flight. Every move therefore has its commits cancelled and more than
       four want a hold place for their final pass at once (HIC-MIG-11). No
       response is withheld. The migration checker counts the commits that
       can start a final pass and are issued within 8 cycles of a place
       leaving after the context had seen all four places taken. The test
       fails if no commit waited, or if a frame compact held its lock past
       ``B + W`` (116,506 cycles in N, 203,806 in F), which
       ``hold_bounded`` also asserts.
     - HIC-MIG-11, HIC-MIG-14
   * - ``far_drain_frame_reserve``
     - TC-HIC-161
     - built
     - A walk of 48 frame moves (variant F: FAR_DRAIN of 48 far pages with
       the far model at 800 to 1,200 cycles, variant N: RANGE_DISABLE of
       48 compressed pages) starts with ``FRAME_LOW_WM`` 12 frames below
       the free count and ``POLICY_EN.DEMOTE`` off. Reads of the moved pages
       run throughout, and writes to 40 zero pages, one every 100 cycles,
       take the count to the watermark while moves are in flight. The
       command must complete OK with every page moved, at least one page
       must have been demoted by frame recovery, and every page reads back
       its data.
     - HIC-MIG-12, HIC-CMD-11
   * - ``answered_both_ports``
     - TC-HIC-162
     - built
     - Both ports hold ``ARVALID`` high with single-beat reads above
       ``HOST_PAGES`` for 3,000 cycles, a new one after each handshake, with
       ``RREADY`` high. The test fails if either port has fewer than 45% of
       the accepted bursts, and prints both counts. Every burst is then
       answered DECERR and the error log is checked with its overflow.
     - HIC-AXI-05, HIC-AXI-07, HIC-AXI-09
   * - ``long_bursts``
     - TC-HIC-163
     - built
     - Reads of 17 and 64 lines, writes of 57 and 64 lines and a 64-line
       read of a zero page, then 300 bursts on both ports on eight IDs, half
       of 17 to 64 lines, over near and zero pages. It also runs on the
       reduced block of ``make reduced-test`` (``RD_SLOTS=16 WR_SLOTS=8``),
       where these bursts have more lines than the port has slots.
     - HIC-AXI-01, HIC-AXI-05, HIC-ORD-03, HIC-ORD-04
   * - ``reset_one_cycle``
     - TC-HIC-164
     - built
     - Three times, random bursts (80% writes) over 256 pages, two in five
       zero and two in five compressed, then once the lock unit holds
       requests, ``rst_n`` low for exactly one clock edge. Every bound
       checker stays on. Then 300 bursts on the same layout with the full
       final checks. The test fails if no request is held before a reset.
     - HIC-RST-01 to HIC-RST-03
   * - ``reset_release``
     - TC-HIC-215
     - built
     - Five resets of one to eight edges, the first from idle and the others
       in mid-traffic, with bursts offered on both host ports from the
       reset on. At every edge that samples ``rst_n`` low and at the first
       edge that samples it high, every valid and ready output (host,
       master, APB, ``irq`` and in F the far port) must be low. At the next
       edge the AR and AW readies of both host ports must be high. A port
       that leaves reset an edge early or late fails one of the two. Then
       200 bursts with the full final checks. It runs on seeds 1 to 3.
     - HIC-RST-01, HIC-RST-03
   * - ``walker_hold_place``
     - TC-HIC-200
     - built
     - A RESIZE grow from 16,384 to 20,480 chunks frame compacts 12 near
       pages. Page ``k`` is written on its lines ``k``, ``k + 12`` and so
       on, from two writers that each keep one full-line write in flight,
       so every move has its commits cancelled. A move copies a line at
       most once a pass, so only a final pass makes the third copy of a
       line. The DRAM model withholds the responses to those copies, and
       the first four moves in a final pass keep their places for 4,000
       cycles before the responses are given. The test then requires
       exactly four moves in a final pass, each with a host write left
       unanswered for at least 3,800 of those cycles. No other move that
       has had a commit cancelled (a line copied twice) may commit in that
       time, and a fifth final pass would have been held as well. A move that has
       made no copy for 500 cycles counts as waiting and must serve at
       least four writes at its source in DRAM meanwhile. At least one move
       must wait. After the responses, each waiting move must go on within
       ``W`` of HIC-MIG-14 (29,206 cycles in N, 116,506 in F) of its last
       copy, no more than four pages may hold a write for over 1,000
       cycles at any time, the migration checker must count a commit that
       waited for a place, and every frame compact must end within
       ``B + W``. The longest wait is reported as ``MEASURE
       hold_place_port_wait_max``.
     - HIC-MIG-05, HIC-MIG-11, HIC-MIG-14
   * - ``walker_hold_wait_far``
     - TC-HIC-201
     - built
     - Variant F: the test of TC-HIC-200 with a FAR_DRAIN of 12 far pages
       in place of the grow. A write to a far page that has not committed
       can be served only at the far source, so every answered write of a
       waiting promote counts as served there, and the first demand write
       of the page that reaches DRAM marks its commit. Each waiting promote
       must go on within 116,506 cycles, and every walker promote from far
       must end within 203,806 cycles. Variant N has no far tier, and there
       the FAR_DRAIN must complete BAD_COMMAND with count 0.
     - HIC-MIG-05, HIC-MIG-11, HIC-MIG-14, HIC-CMD-11
   * - ``held_line_writes``
     - TC-HIC-230
     - built
     - The grow and writes of TC-HIC-200, with the DRAM model withholding
       the responses to third copies of lines for 8,000 cycles. Once a move
       in its final pass holds a host write, two writes to one
       line of its page that its writers do not write are sent on port 1.
       Eight rounds, 400 cycles apart, then send a single-line write and a
       single-line read of each of eight near pages that no migration holds
       on each port, every request with its own ID. Each of them must be
       answered within 4,000 cycles of being handed to the host driver,
       which is the bound of HIC-PRF-04, because such a request meets none
       of the terms of HIC-MIG-15. The two writes to the held line must
       stay unanswered until the responses are given, and then be answered
       within ``B + W`` of HIC-MIG-14. The longest wait is reported as
       ``MEASURE held_line_other_wait_max``.
     - HIC-MIG-05, HIC-MIG-15, HIC-ORD-03, HIC-ORD-07
   * - ``hic_msg_copy``
     - TC-HIC-60
     - run
     - Message model of copy migrations, the conditional commit, grace
       periods, failed write-backs and the far drain, run by ``make model``.
       It passes at fault 0, and faults 1 to 6 each give a counterexample.
     - HIC-MIG-03, HIC-MIG-05, HIC-MD-05, HIC-CMD-11
   * - ``hic_msg_promote``
     - TC-HIC-61
     - run
     - Message model of promotes, redirected writes and both resize
       directions, with chunk read and frame write errors, run by
       ``make model``. It passes at fault 0, and faults 1 to 7 each give a
       counterexample.
     - HIC-MIG-04, HIC-MIG-08, HIC-MIG-09, HIC-CMD-06, HIC-CMD-07
   * - ``hic_pipe``
     - TC-HIC-62
     - run
     - Bank pipeline model with the lock table, cycle by cycle, with its
       forwarding, fill matching and replay, run by ``make model``. It
       passes at fault 0, and faults 1 to 8 each give a counterexample.
     - HIC-MIG-06, HIC-MIG-07
   * - ``formal_alloc``
     - TC-HIC-63
     - planned run
     - SymbiYosys proof of the allocator at small sizes: no index handed out
       twice or outside its bound.
     - HIC-MEM-03, HIC-MEM-05
   * - ``formal_lock``
     - TC-HIC-64
     - planned run
     - SymbiYosys proof of the lock table at small sizes: one lock per page,
       held requests released within a bound, and a held request's
       allocation deadline expiring exactly on time (bounded, depth 24).
     - HIC-MIG-01, HIC-MIG-06
   * - ``synth``
     - TC-HIC-65
     - planned run
     - ``make synth`` of the full design at 333 MHz, with the compressor's
       match loop reported.
     - HIC-PRF-05
   * - ``arb_issue_order``
     - TC-HIC-152
     - built
     - Arbiter unit testbench (``make test-arb-mig``, seed 1): metadata and
       migration reads and writes offered every cycle beside demand on every
       lane, all demand to master port 0, with a DRAM latency of 3 cycles so
       that no class runs out of credits. From cycle 200, when the demand
       queues have filled, every metadata issue on the AR channel of port 0
       must fall at one position of four and every migration issue at the
       position two away from it or, in a cycle without a metadata request,
       at the metadata position, which the arbiter checker judges. Each
       class must issue at least 100 times. The AW channel is not checked,
       because demand does not wait on it in every cycle. Every demand and
       metadata W beat is compared with the data given for its write slot or
       source.
     - HIC-DN-07
   * - ``cfg_elog_stamp``
     - TC-HIC-153
     - built
     - Register block unit testbench (``make test-cmd``, seed 1): six error
       records at random gaps on two lanes. Each stamp in ``ELOG_DATA3``
       must differ from the one before by exactly the cycles between their
       arrivals, and the first must lie within 2 cycles of the cycles since
       reset. The same is checked again after a second reset.
     - HIC-ERR-02
   * - ``port_rd_unit``
     - TC-HIC-154
     - built
     - Host read channel unit testbench (``make test-port-rd``). ``random``:
       1,500 INCR and WRAP bursts of up to 16 beats on four IDs, with
       lookups completed after 1 to 40 cycles through the return lane or as
       zero lines through the completion lanes, and backpressure on the
       lookup stream and R. ``long``: 400 INCR bursts of up to 64 beats
       and WRAP bursts. Every beat is checked for its line's data and response, RLAST,
       ID order and back-to-back beats, and bursts above ``HOST_PAGES`` for
       DECERR on every beat and no lookup. A run fails if neither an AR nor
       an R beat is taken for 20,000 cycles. ``random`` runs at ``RD_SLOTS``
       64 (seeds 1 and 2) and 16 (seed 1), ``long`` at 64 (seed 1), 16
       (seeds 1 and 2) and 2 (seed 1).
     - HIC-AXI-01, HIC-AXI-05, HIC-AXI-07, HIC-ORD-03 to HIC-ORD-05
   * - ``port_rd_hazard``
     - TC-HIC-220
     - built
     - Host read channel unit testbench (``make test-port-rd``, test
       ``hazard``). Four single bursts of ID 0 to four pages wait for older
       writes, which the testbench releases one by one from cycle 6,000,
       and two more bursts of ID 0 follow them. 600 bursts of IDs 1 to 3 to
       the other pages follow. No line of a waiting page may be looked up
       before its release, no line of a later ID 0 burst before the last
       release, and every burst of IDs 1 to 3 must be answered within 1,500
       cycles of its AR (MEASURE ``longest_pass``). Runs at ``RD_SLOTS`` 64
       (seeds 1 and 2) and 16 (seed 1).
     - HIC-ORD-11, HIC-AXI-05
   * - ``port_wr_unit``
     - TC-HIC-221
     - built
     - Host write channel unit testbench (``make test-port-wr``). Every W
       beat carries its line address, and the write buffer is read at each
       lookup, so each presented line must carry its own beat's data and the
       full-strobe flag of its strobes. ``random``: 1,500 INCR and WRAP
       bursts of up to 16 beats on four IDs, lookups completed after 1 to 40
       cycles through the write response or the completion lanes, with
       backpressure on the lookup stream and B. B must follow ID order with
       OKAY. ``hazard``: four single-line bursts of ID 0 wait for older writes
       released one by one from cycle 6,000, and 600 bursts of IDs 1 to 3 to
       other pages must each be answered within 1,500 cycles of its AW
       (MEASURE ``longest_pass``). Runs at ``WR_SLOTS`` 32 (seeds 1 and 2)
       and 8 (seed 1).
     - HIC-ORD-07, HIC-ORD-11, HIC-AXI-05
   * - ``mig_dj_join``
     - TC-HIC-170
     - built
     - Migration unit testbench (``make test-mig``, test ``dj_join``, seeds
       1 and 2), with a decompressor model that yields the page after the
       last chunk line. A decompress-only read of line 5 starts a job, and
       after the decompressor start a read of line 0 follows before any
       output line. The output is held at line 10 while a read of line 10
       arrives, and a read of line 11 is presented in the cycle in which
       line 11 leaves. The job must start the decompressor once and read the
       11 chunk lines once, and every read gets its line. The same reads of
       lines 27, 0 and 5 of a block malformed on every attempt must start
       the decompressor twice, read 22 chunk lines, answer SLVERR and write
       one ``HIC_EC_MALFORMED`` record. A block malformed once, after four
       output lines, takes a read of line 1 that arrives after the failing
       job end into the retry, again with two starts and 22 chunk lines.
     - HIC-PG-04, HIC-MIG-08, HIC-MIG-10
   * - ``mig_record_wait``
     - TC-HIC-180
     - built
     - Migration unit testbench (``make test-mig``, ``record_wait`` on seeds
       1 and 2): a compressed promote commits while the grace period count of
       every demand access is held, so its chunk record cannot be returned.
       A zero promote then takes the lowest lock entry that the unit reports
       free (``ctx_active`` low and no lock) and must commit within 2,000
       cycles, with no chunk freed while the count is held. Once the count
       runs again, both source chunks must be freed exactly once and the
       zero page's frame must hold zeros. The migration checker follows
       every record through the grace queues.
     - HIC-MIG-03, HIC-MIG-11, HIC-MIG-14
   * - ``mig_demote_disabled``
     - TC-HIC-245
     - built
     - Migration unit testbench (``make test-mig``, ``demote_disabled`` on
       seed 1). ``cfg_enable`` falls in the cycle after a demote candidate is
       taken and rises 40 cycles later. No demote may issue an ACQUIRE in
       the 80 cycles that follow, and the unit must be idle at their end. A
       second candidate of the same all-zero page must then demote it with
       one ACQUIRE, leave a zero entry and free its frame.
     - HIC-POL-04, HIC-MIG-02
   * - ``random_mig_sched_full``
     - TC-HIC-195
     - seeds
     - TC-HIC-155 on the whole table of HIC-PRF-04 (8,192 pages), with a
       COMPACT of chunks 0 to 4,095 and a RESIZE shrink after the reset as
       well as before it. The bursts over every page take the free frames to
       the reserve, so RESIZE grows and RANGE_DISABLE commands end NO_SPACE.
       Each such completion must be predicted by the reference model from
       the rule of HIC-MIG-12, and the log gives the model's prediction for
       every RESIZE and RANGE_DISABLE. Run with ``make test-seeds
       TEST=random_mig_sched_full VARIANT=<n|f> SEEDS="1 2 3"
       TB_RUN_TIMEOUT=3600``.
     - HIC-MIG-12, HIC-MIG-15, HIC-CMD-08, HIC-CMD-09, HIC-CMD-10,
       HIC-PG-05, HIC-RST-02
   * - ``frame_shortage``
     - TC-HIC-196
     - built
     - A frame pool of 1,024 frames, 760 of them held by near pages flagged
       incompressible and 64 by cold compressible near pages, with bursts of
       one to eight beats on both ports over 20 compressed and 20 zero pages
       in each phase, and in the short phases a read of a further compressed
       page every 1,000 cycles. A RANGE_DISABLE of 40 pages with ``FRAME_LOW_WM`` at 8,
       for which the worst case of HIC-MIG-12 leaves frames once the bursts
       have touched every page of their set, must end OK with count 40. A
       RANGE_DISABLE of 200 pages and then a RESIZE grow of 512 frames, both
       with ``FRAME_LOW_WM`` at 48, background demotion of cold pages and a
       worst case that runs out at the push, may end OK or NO_SPACE, and
       NO_SPACE only where the model predicts it. Each command starts from a
       quiet point, at which demotion is stopped, a FLUSH runs on an idle
       block and the model checks and takes the table (HIC-MEM-05). After
       the commands every page touched is read back, and the longest read
       wait of the run is checked against HIC-MIG-15 with ``F = A`` (571,641
       cycles at a latency of 90), because no phase touches more pages than
       its free frames.
     - HIC-MIG-12, HIC-MIG-15, HIC-CMD-06, HIC-CMD-08, HIC-CMD-09, HIC-PG-04,
       HIC-PG-05
   * - ``refattrib``
     - TC-HIC-210
     - built
     - Self-test of the reference model (``make test-refattrib``). Two
       waiting host writes with equal line offset, strobes and bytes, whose
       frame writes are answered in the other order, must pass, also with a
       SLVERR that the error log record attributes. A B before its line's
       frame write, a B for a second equal write that only one frame write
       serves, a frame write with no waiting host write, a second frame
       write for one host write and the younger write of a line written
       first must each give exactly one model error.
     - the model's checks of HIC-ORD-06 and HIC-ORD-07
   * - ``read_behind_held_write``
     - TC-HIC-235
     - built
     - 512 near pages hold every frame and demotion stays off, so nothing
       frees a frame. Eight single-line writes to zero and compressed pages
       on port 0 are held, with ``ALLOC_TIMEOUT`` at 20,000. A read of a line
       that a held write reaches follows on each port, then on both ports
       16 reads and 8 writes of near pages and 8 reads of compressed pages.
       Waits count from the cycle a request is offered. Near requests must
       be answered within 4,000 cycles, the figure of HIC-PRF-04 under its
       DRAM model, because HIC-MIG-15 gives a near request no term.
       Compressed reads are served by decompress-only jobs and checked
       against HIC-MIG-15 with ``F = ALLOC_TIMEOUT + 16``. Each held write
       must end with SLVERR and an ``ALLOC_TO`` record between
       ``ALLOC_TIMEOUT`` and ``ALLOC_TIMEOUT + 4,016`` cycles, and its page
       must keep its state.
     - HIC-PG-04, HIC-PG-05, HIC-ORD-01, HIC-ORD-10, HIC-MIG-15

4 Requirement coverage
======================

The following table traces each requirement of the specification to its
test cases.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requirement
     - Test cases
   * - HIC-IF-01
     - TC-HIC-10, TC-HIC-24
   * - HIC-IF-02
     - TC-HIC-23
   * - HIC-AXI-01
     - TC-HIC-02, TC-HIC-154, TC-HIC-163
   * - HIC-AXI-02
     - TC-HIC-25
   * - HIC-AXI-03
     - TC-HIC-02, TC-HIC-33
   * - HIC-AXI-04
     - TC-HIC-03
   * - HIC-AXI-05
     - TC-HIC-03, TC-HIC-06, TC-HIC-26, TC-HIC-154, TC-HIC-162, TC-HIC-163
   * - HIC-AXI-06
     - TC-HIC-03, TC-HIC-26
   * - HIC-AXI-07, HIC-AXI-08
     - TC-HIC-08, TC-HIC-09, TC-HIC-25
   * - HIC-AXI-09
     - TC-HIC-162
   * - HIC-ORD-01
     - TC-HIC-01 to TC-HIC-04, TC-HIC-33, TC-HIC-97, TC-HIC-148
   * - HIC-ORD-02
     - TC-HIC-04
   * - HIC-ORD-03, HIC-ORD-04
     - TC-HIC-03, TC-HIC-05
   * - HIC-ORD-05
     - TC-HIC-02, TC-HIC-08, TC-HIC-15
   * - HIC-ORD-06
     - TC-HIC-03, TC-HIC-05
   * - HIC-ORD-07
     - TC-HIC-03, TC-HIC-04
   * - HIC-ORD-08
     - TC-HIC-09
   * - HIC-ORD-09
     - TC-HIC-15
   * - HIC-ORD-10
     - TC-HIC-04, and the planned tests named in each row of its table
   * - HIC-ORD-11
     - TC-HIC-220, TC-HIC-221
   * - HIC-MEM-01
     - TC-HIC-02, TC-HIC-44
   * - HIC-MEM-02
     - none, a rule for software
   * - HIC-MEM-03
     - TC-HIC-39, TC-HIC-63, TC-HIC-94
   * - HIC-MEM-04 to HIC-MEM-06
     - TC-HIC-39, TC-HIC-46, TC-HIC-63
   * - HIC-MEM-07
     - TC-HIC-13, and every test through the model's entry encoder
   * - HIC-MEM-08
     - TC-HIC-12 to TC-HIC-14, TC-MC-05, TC-HIC-30, TC-HIC-140
   * - HIC-MEM-09, HIC-MEM-10
     - TC-HIC-07, TC-HIC-106
   * - HIC-MEM-11
     - TC-HIC-35, TC-HIC-54
   * - HIC-MEM-12
     - TC-HIC-35, TC-HIC-91, TC-HIC-92
   * - HIC-DN-01 to HIC-DN-05
     - TC-HIC-02, TC-HIC-03, TC-HIC-24, TC-HIC-44, and the DRAM model's
       checks in every test
   * - HIC-DN-06
     - TC-HIC-15, TC-MC-14
   * - HIC-DN-07
     - TC-HIC-20, TC-HIC-52, TC-HIC-152
   * - HIC-PG-01
     - TC-HIC-01, TC-HIC-03, TC-HIC-15
   * - HIC-PG-02, HIC-PG-03
     - TC-HIC-01, TC-HIC-03, TC-HIC-07
   * - HIC-PG-04
     - TC-HIC-32, TC-HIC-97, TC-HIC-100, TC-HIC-101, TC-HIC-103, TC-HIC-157,
       TC-HIC-158, TC-HIC-170, TC-HIC-175
   * - HIC-PG-05
     - TC-HIC-33, TC-HIC-38, TC-HIC-235
   * - HIC-PG-06
     - TC-HIC-44
   * - HIC-PG-07, HIC-MIG-01
     - TC-HIC-32, TC-HIC-64, TC-HIC-106, TC-HIC-107, TC-HIC-110, TC-HIC-111
   * - HIC-MIG-02
     - TC-HIC-35, TC-HIC-91, TC-HIC-92, TC-HIC-97, TC-HIC-102
   * - HIC-MIG-03
     - TC-HIC-60, TC-HIC-78, TC-HIC-79, TC-HIC-83, TC-HIC-86, TC-HIC-105,
       TC-HIC-149, TC-HIC-180
   * - HIC-MIG-04
     - TC-HIC-33, TC-HIC-61, TC-HIC-81, TC-HIC-105, TC-HIC-150
   * - HIC-MIG-05
     - TC-HIC-35, TC-HIC-60, TC-HIC-76, TC-HIC-77, TC-HIC-80, TC-HIC-93,
       TC-HIC-200, TC-HIC-201
   * - HIC-MIG-06
     - TC-HIC-32, TC-HIC-62, TC-HIC-64, TC-HIC-71
   * - HIC-MIG-07
     - TC-HIC-31, TC-HIC-32, TC-HIC-62, TC-HIC-70 to TC-HIC-73
   * - HIC-MIG-08 to HIC-MIG-10
     - TC-HIC-34, TC-HIC-41, TC-HIC-61, TC-HIC-82, TC-HIC-83, TC-HIC-158,
       TC-HIC-170, TC-HIC-175
   * - HIC-MIG-11
     - TC-HIC-52, TC-HIC-108, TC-HIC-159, TC-HIC-160, TC-HIC-165,
       TC-HIC-200, TC-HIC-201
   * - HIC-MIG-12
     - TC-HIC-42, TC-HIC-161, TC-HIC-195, TC-HIC-196
   * - HIC-MIG-13
     - TC-HIC-52, TC-HIC-80
   * - HIC-MIG-14
     - TC-HIC-80, TC-HIC-108, TC-HIC-159, TC-HIC-160, TC-HIC-180,
       TC-HIC-185, TC-HIC-200, TC-HIC-201
   * - HIC-MIG-15
     - TC-HIC-39, TC-HIC-40, TC-HIC-70, TC-HIC-155, TC-HIC-156, TC-HIC-157,
       TC-HIC-185, TC-HIC-195, TC-HIC-196, TC-HIC-230, TC-HIC-235
   * - HIC-MD-01
     - TC-HIC-11, TC-HIC-12, TC-MC-01, TC-MC-12
   * - HIC-MD-02
     - TC-HIC-19, TC-MC-02, TC-MC-03, TC-HIC-74, TC-HIC-75
   * - HIC-MD-03
     - TC-HIC-03, TC-HIC-23, TC-MC-01
   * - HIC-MD-04
     - TC-HIC-14, TC-HIC-16, TC-MC-06, TC-MC-07
   * - HIC-MD-05
     - TC-HIC-17, TC-HIC-18, TC-MC-08, TC-MC-09, TC-HIC-30, TC-HIC-50,
       TC-HIC-60, TC-HIC-88
   * - HIC-MD-06
     - TC-HIC-18, TC-MC-10, TC-HIC-51, TC-HIC-149, TC-HIC-150
   * - HIC-MD-07
     - TC-HIC-12, TC-MC-04, TC-MC-11, TC-HIC-50, TC-HIC-74, TC-HIC-95
   * - HIC-MD-08
     - TC-HIC-34, TC-HIC-46, TC-HIC-50, TC-HIC-51, TC-HIC-87, TC-HIC-90
   * - HIC-MD-09
     - TC-HIC-30, TC-HIC-140 to TC-HIC-144
   * - HIC-ERR-01 to HIC-ERR-04
     - TC-HIC-07, TC-HIC-08, TC-HIC-14 to TC-HIC-18, TC-HIC-153, and every
       test that reads the error log, where the model compares the AXI ID,
       port, direction and response of each record
   * - HIC-ERR-05
     - TC-HIC-23, TC-HIC-104
   * - HIC-ERR-06
     - TC-HIC-03, TC-HIC-12, TC-HIC-13, TC-HIC-23, TC-HIC-140
   * - HIC-ERR-07
     - TC-HIC-23
   * - HIC-REG-01, HIC-REG-02
     - TC-HIC-09, TC-HIC-23
   * - HIC-REG-03
     - TC-HIC-23
   * - HIC-REG-04
     - TC-HIC-09, TC-HIC-23
   * - HIC-REG-05
     - TC-HIC-39, TC-HIC-41
   * - HIC-REG-06
     - TC-HIC-38
   * - HIC-REG-07, HIC-REG-08
     - TC-HIC-23
   * - HIC-REG-10
     - TC-HIC-27
   * - HIC-REG-09
     - TC-HIC-49, TC-HIC-103, TC-HIC-104, and the ``irq`` check of ``make
       elab`` (Section 6)
   * - HIC-POL-01 to HIC-POL-04
     - TC-HIC-35, TC-HIC-48, TC-HIC-73, TC-HIC-100 to TC-HIC-103, TC-HIC-106,
       TC-HIC-165, TC-HIC-245
   * - HIC-CMD-01 to HIC-CMD-03
     - TC-HIC-47
   * - HIC-CMD-04, HIC-CMD-13
     - TC-HIC-46, TC-HIC-51, TC-HIC-97, TC-HIC-144, TC-HIC-148 and the final check of every
       test
   * - HIC-CMD-05
     - every built test (start-up)
   * - HIC-CMD-06, HIC-CMD-07
     - TC-HIC-39, TC-HIC-40, TC-HIC-61, TC-HIC-84 to TC-HIC-86, TC-HIC-97, TC-HIC-105,
       TC-HIC-111, TC-HIC-148
   * - HIC-CMD-08
     - TC-HIC-41, TC-HIC-61, TC-HIC-87
   * - HIC-CMD-09
     - TC-HIC-42, TC-HIC-97, TC-HIC-148, TC-HIC-165
   * - HIC-CMD-10
     - TC-HIC-43, TC-HIC-97, TC-HIC-108, TC-HIC-148
   * - HIC-CMD-11, HIC-CMD-12
     - TC-HIC-45, TC-HIC-60, TC-HIC-89, TC-HIC-90, TC-HIC-96, TC-HIC-97, TC-HIC-99, TC-HIC-107,
       TC-HIC-110, TC-HIC-148, TC-HIC-157, TC-HIC-161, TC-HIC-201
   * - HIC-CMD-14
     - TC-HIC-39, TC-HIC-42, TC-HIC-47, TC-HIC-107
   * - HIC-CMD-15
     - TC-HIC-39, TC-HIC-41, TC-HIC-42, TC-HIC-51
   * - HIC-RST-01, HIC-RST-02
     - TC-HIC-10, TC-HIC-11, TC-MC-13, TC-HIC-97 to TC-HIC-99, TC-HIC-148,
       TC-HIC-164, TC-HIC-215
   * - HIC-RST-03
     - TC-HIC-10, TC-HIC-11, TC-HIC-97, TC-HIC-148, TC-HIC-164, TC-HIC-215
   * - HIC-RST-04
     - TC-HIC-09
   * - HIC-RST-05
     - TC-HIC-11
   * - HIC-ENG-01, HIC-ENG-11
     - TC-HIC-54
   * - HIC-ENG-02, HIC-ENG-03
     - TC-HIC-53
   * - HIC-ENG-04
     - TC-HIC-32, TC-HIC-52
   * - HIC-ENG-05 to HIC-ENG-10
     - TC-HIC-54, TC-HIC-91, TC-HIC-92
   * - HIC-PRF-01
     - TC-HIC-21
   * - HIC-PRF-02
     - TC-HIC-22
   * - HIC-PRF-03
     - TC-HIC-54
   * - HIC-PRF-04
     - TC-HIC-52
   * - HIC-PRF-05
     - TC-HIC-65
   * - HIC-PRF-06
     - TC-HIC-109

5 Negative tests
================

The following table lists each checker of the design and the tests that
drive it into its error path.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Checker
     - Test cases
   * - Enable gate (``CTRL.ENABLE``)
     - TC-HIC-09, TC-HIC-10, TC-HIC-11
   * - Burst checker (FIXED, size, WRAP length, 4 KiB crossing)
     - TC-HIC-08, TC-HIC-09, TC-HIC-25 (planned)
   * - Address decoder (``HOST_PAGES``)
     - TC-HIC-07, TC-HIC-08, TC-HIC-23
   * - Hazard table (same-line stall)
     - TC-HIC-04, TC-HIC-03
   * - Response ordering per ID
     - TC-HIC-05, TC-HIC-06
   * - Page state decoder (error, reserved and not-served states)
     - TC-HIC-07, TC-HIC-03
   * - Demand response error path
     - TC-HIC-15
   * - SECDED decoder, DRAM copy
     - TC-HIC-12, TC-HIC-13, TC-HIC-14, TC-MC-05, TC-MC-06
   * - SECDED decoder, SRAM copy
     - TC-HIC-30, TC-HIC-140 to TC-HIC-144
   * - Fill error path
     - TC-HIC-14, TC-HIC-16, TC-MC-06, TC-MC-07
   * - Write-back retry and pin
     - TC-HIC-17, TC-HIC-18, TC-MC-08, TC-MC-09, TC-HIC-50 (planned)
   * - Pinned-set miss
     - TC-HIC-18, TC-MC-10, TC-HIC-51
   * - Miss handler limit
     - TC-HIC-19, TC-MC-03
   * - Metadata issue slot
     - TC-HIC-20
   * - APB decoder (unmapped offsets, read-only writes)
     - TC-HIC-23
   * - Geometry lock
     - TC-HIC-09, TC-HIC-23
   * - Error log overflow and drop count
     - TC-HIC-23
   * - Malformed-block detector
     - TC-HIC-34, TC-HIC-53 (planned)
   * - Migration retry and abort
     - TC-HIC-34, TC-HIC-41 (planned)
   * - Commit conditions (abort bit, dirty lines, destination out of bound)
     - TC-HIC-35, TC-HIC-40, TC-HIC-76, TC-HIC-77 (planned)
   * - Allocator bounds
     - TC-HIC-39, TC-HIC-40, TC-HIC-63 (planned)
   * - Lock table (full table, hold, timeout)
     - TC-HIC-32, TC-HIC-38, TC-HIC-64 (planned)
   * - Frame reserve watermark
     - TC-HIC-42 (planned)
   * - Command decoder (BAD_COMMAND)
     - TC-HIC-46, TC-HIC-47
   * - Command and completion queues full
     - TC-HIC-47
   * - Far error path
     - TC-HIC-44, TC-HIC-45 (planned)
   * - Incompressible detector (block past 3,584 bytes)
     - TC-HIC-92 (planned)
   * - Interrupt cause gating (no ERROR for decode errors, ERROR on a dropped
       record)
     - TC-HIC-49, TC-HIC-104
   * - Promote and demote thresholds (heat below, at and above, decayed)
     - TC-HIC-100 to TC-HIC-103 (planned)

6 Runs outside the tests
========================

``make elab`` checks in Yosys, on both variants, that the input cone of
``irq``, cut at flop data inputs, holds the ``irq`` flop of ``hic_cfg`` and
the flop of its reset gate, at most two other cells, and reaches no input
other than ``clk`` and ``rst_n`` (HIC-REG-09).

``make model`` runs the three protocol models with rumur. It is not part of
CI. Each model is checked as designed, where it must pass, and with each of
its deliberate faults, where it must give a counterexample. The tests
TC-HIC-70 to TC-HIC-90 repeat the counterexamples at the ports. They are the
tests listed in the Hualpen-IMC Protocol Models, Section 10. The following
table maps each fault to its tests.

.. list-table::
   :header-rows: 1
   :widths: 20 10 40 30

   * - Model
     - Fault
     - Counterexample
     - Test cases
   * - ``hic_msg_copy``
     - 1, 6
     - a commit that ignores its conditions, a re-copy while writes are in
       flight
     - TC-HIC-76, TC-HIC-77, TC-HIC-80
   * - ``hic_msg_copy``
     - 2, 3
     - a source freed, or a copy started, with no grace period
     - TC-HIC-78, TC-HIC-79
   * - ``hic_msg_copy``
     - 4
     - a dirty entry dropped after two failed write-backs
     - TC-HIC-17, TC-HIC-88
   * - ``hic_msg_copy``
     - 5
     - a far drain that leaves the far-frame pool open
     - TC-HIC-89
   * - ``hic_msg_copy``
     - CE-1
     - a pinned far page in the error state skipped by the drain
     - TC-HIC-90
   * - ``hic_msg_promote``
     - 1
     - a partial write redirected before its line is in the frame
     - TC-HIC-81
   * - ``hic_msg_promote``
     - 2
     - an out-of-bound promote aborted after a redirected write
     - TC-HIC-84
   * - ``hic_msg_promote``
     - 3
     - a failed chunk read that aborts after a redirected write
     - TC-HIC-82
   * - ``hic_msg_promote``
     - 4
     - an aborted promote that frees its frame with no grace period
     - TC-HIC-83
   * - ``hic_msg_promote``
     - 5, 6
     - a resize that does not wait for earlier migrations, or hands the
       space over at once
     - TC-HIC-85, TC-HIC-86
   * - ``hic_msg_promote``
     - 7
     - a resize walk that passes over a page in the error state
     - TC-HIC-87
   * - ``hic_pipe``
     - 1, 5 to 8
     - a dispatch-stage entry write, lock install or release not forwarded
     - TC-HIC-70 to TC-HIC-73
   * - ``hic_pipe``
     - 2, 3, CE-3
     - a fill not matched against the operations behind it, or a waiter
       stranded by a second eviction
     - TC-HIC-74, TC-HIC-75
   * - ``hic_pipe``
     - 4
     - held requests not replayed at release
     - TC-HIC-71

The models leave out bursts, the cache geometry and the built fill timing,
entry errors, compaction and range disable, frame compact as a copy
migration, the walker's rate limits (so the 4,000-cycle bound), far errors
during a drain, and reset (Hualpen-IMC Protocol Models, Section 11). The unit
testbenches and the top-level tests cover these.

7 Gate-level checks
===================

Each unit netlist of the layout flow is checked twice, by the targets of
``dv/gls/gls.mk``, which ``make pnr`` calls for every layout. They are not
part of ``make test``. A layout is named by its unit less ``hic_``, with
``_f`` or ``_n`` where the unit's parameters differ between variants, and its
netlist is ``build/pnr/results/asap7/hic/<layout>/6_final.v`` unless
``GLS_NETLIST_<layout>`` names another. The cells run from the platform's
``verilog/stdcell`` models (``*RVT*.v`` and ``empty.v``) and the RAM macros
from ``rtl/macro``. The following table lists the checks.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Target
     - ID
     - Description
   * - ``gls-reset-<layout>``
     - TC-HIC-260
     - Icarus starts every flop, cell state and macro word of the netlist at
       X, with every input other than ``clk`` tied to 0. ``rst_n`` is held
       low for two edges, which is what the reset gate of a unit gives it
       for a block reset of one edge (HIC-RST-01), and then released. Every
       control output must be 0 or 1 after the last reset edge and in each
       of the 16 cycles after it. A control output is one whose name ends in
       ``valid``, ``ready``, ``req``, ``want``, ``pop``, ``done``, ``tick``,
       ``busy``, ``idle``, ``open``, ``active``, ``urgent``, ``waited``,
       ``spare``, ``slverr``, ``online``, ``_en`` or ``_enable``, ``irq``, or
       an event output ``ev_*``. The other outputs are payload, which may stay
       unknown until its valid rises, and the run reports how many of them
       are still unknown. The run fails on a missing netlist, a port line it
       cannot read, a compile error, a netlist without control outputs, one
       unknown control output sample, or a log without a PASS line.
   * - ``gls-top-<layout>``
     - TC-HIC-261
     - The top-level testbench of Section 2 is built with the netlist in
       place of the unit's RTL file, in the variant of the layout, and runs
       one test on seed 1 with the reference model and every other unit's
       checkers. The test observes ports only, and ``HIC_GLS_<UNIT>`` leaves
       out the unit's own bound checker and the testbench's references into
       the unit (the wait trace of ``hic_tb_wait``, the lock and migration
       checker figures and the metadata SRAM error hooks). The units laid
       out at full size run in the full-size block. A unit laid out at
       reduced size runs in a block of the same sizes, set by
       ``GLS_TB_PARAMS_<layout>``. The run fails on a missing netlist, a
       build error, any FAIL line or failed assertion, or no result.

The test of each layout drives its unit. ``smoke`` reads a compressed page,
which reaches the decompressor and the migration engine. The following table
gives the test and the block sizes of each layout.

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - Layouts
     - Test
     - Block sizes
   * - ``heat_f``, ``heat_n``
     - ``heat_promote``
     - full size
   * - ``cfg_f``, ``cfg_n``
     - ``apb_regs``
     - full size
   * - ``far``, ``arb``
     - ``far_access``, ``smoke``
     - full size
   * - ``alloc_f``, ``alloc_n``
     - ``demote``
     - full size
   * - ``port``
     - ``smoke``
     - ``RD_SLOTS=2 WR_SLOTS=2``
   * - ``mcache``
     - ``smoke``
     - ``MC_SETS=2 MC_MSHRS=2 MC_WBUF=2 LOCK_ENTRIES=4 LOCK_RESERVE=2``
   * - ``lock_f``, ``lock_n``
     - ``smoke``
     - ``LOCK_ENTRIES=4 LOCK_RESERVE=2``
   * - ``mig_f``, ``mig_n``
     - ``smoke``
     - ``LOCK_ENTRIES=4 LOCK_RESERVE=2 COPY_TASKS=8 COPY_SLOTS=32 DJ_JOBS=2``
   * - ``comp``
     - ``demote``
     - ``COMP_ENGINES=2 LOCK_ENTRIES=4 LOCK_RESERVE=2``
   * - ``decomp``
     - ``smoke``
     - ``DECOMP_ENGINES=2 COPY_TASKS=8 COPY_SLOTS=32 DJ_JOBS=2``

Icarus runs the netlist with zero delays and the cell flops as primitives.
A routed netlist holds clock tree buffers, and in Icarus a flop whose clock
passes more buffers can take the value that a flop before it took at the
same edge. Such a race can move a value by a cycle in the reset check. In a
probe with one flop clocked through three buffers behind another, Icarus
showed the race and Verilator did not, so the top-level test is not affected.
The Yosys netlists of ``make synth`` have no clock tree.
