===============================
Hualpen-IMC Design Review
===============================

1 Result
========

The architecture was reviewed before design work by reviewers who had no part
in it and worked only from the requirements and the architecture. They worked
concrete cases through it step by step and recomputed its budgets. A second
look at the verification plan added six cases. Every fault below has been
fixed in the architecture and stated as a rule of the interface
specification.

The following table lists each failing case, its severity, the fix and the
test or run that covers it. Tests are named as in the Hualpen-IMC
Verification Plan, Section 3, which gives the status of each. The protocol model
runs (``hic_msg_copy``, ``hic_msg_promote`` and ``hic_pipe``) are made by
``make model``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-01
     - A two-line read burst to a compressed page. Line 0 installs a lock in
       the dispatch stage while line 1, one stage behind, compares the lock
       table and reads the old entry, so line 1 starts a second promote. Two
       locks are held on one page, a frame leaks and redirected writes are
       lost. The same gap lets a heat update one cycle behind a commit write
       back the old entry, and a write one cycle behind a demote commit land
       in a frame about to be freed.
     - critical
     - Every read and change of entry and lock state resolves in the dispatch
       stage. Entry writes, lock installs and releases are forwarded to the
       operation one stage behind, and fills are matched by set and way.
     - ``hic_pipe`` TC-HIC-62 at faults 1 and 5 to 8,
       ``lock_burst_comp_promote`` TC-HIC-70, ``lock_heat_behind_commit``
       TC-HIC-73, ``lock_write_behind_demote`` TC-HIC-72 and
       ``mc_bank_forward`` TC-HIC-31
   * - DR-02
     - A copy migration sees an empty dirty mask and queues its commit. A
       host write reaches dispatch first, is served at the source and marks a
       line dirty, then the commit installs the new entry and the write is
       lost when the source is freed. A demote commits although a write set
       its abort bit.
     - critical
     - The commit is a conditional bank pipeline operation that reads the
       abort bit, the dirty mask and the writes in flight to the source. A
       dirty copy cancels the commit and runs another pass, and a second
       cancel holds writes for the final pass.
     - ``hic_msg_copy`` TC-HIC-60 at faults 1 and 6,
       ``lock_write_before_demote`` TC-HIC-76 and ``lock_write_before_copy``
       TC-HIC-77
   * - DR-03
     - A write to a compressed page being promoted is redirected to the new
       frame and acknowledged. A chunk read then returns SLVERR, or the block
       is malformed, the promote aborts and the page stays compressed, so the
       acknowledged write is lost.
     - critical
     - A failed read is retried once. The promote aborts with the page
       unchanged only if no host write was redirected, and otherwise the page
       commits in the error state and answers SLVERR until INIT. A failed
       write to the new frame is handled the same way.
     - ``hic_msg_promote`` TC-HIC-61 at fault 3,
       ``lock_promote_err_after_write`` TC-HIC-82 and ``promote_err``
       TC-HIC-34
   * - DR-04
     - A pool grow or shrink hands space to the other pool while a migration
       that was given a frame or chunk inside it commits behind the walker,
       or while a decompress-only read still reads a chunk there. One DRAM
       range ends with two owners, or a read returns another page's bytes.
     - critical
     - The shrinking side's allocator is fenced first, every index is checked
       against its bound when it is handed out, migrations that allocated
       before the fence finish, a destination outside its bound aborts at
       commit, the walker moves every page in the space, and the other bound
       moves only after a grace period that began after the walk's last
       commit.
     - ``hic_msg_promote`` TC-HIC-61 at faults 5 and 6,
       ``lock_grow_early_promote`` TC-HIC-85, ``lock_shrink_decomp_read``
       TC-HIC-86, ``resize_shrink`` TC-HIC-39, ``resize_grow`` TC-HIC-40,
       ``formal_alloc`` TC-HIC-63
   * - DR-05
     - FAR_DRAIN walks past a near page that is then demoted to far, because
       it is incompressible and the tier is still online. The tier goes
       offline with a page still far.
     - major
     - FAR_DRAIN closes the far-frame pool and marks the tier draining first.
       A demote to far that commits while draining aborts. The drain waits
       for far migrations in flight, walks, waits a grace period and only
       then takes the tier offline.
     - ``hic_msg_copy`` TC-HIC-60 at fault 5, ``lock_drain_demote_far``
       TC-HIC-89 and ``far_drain`` TC-HIC-45
   * - DR-06
     - A dirty entry whose write-back fails twice is dropped. The DRAM copy
       still names chunks that were freed and reused, so a later miss loads
       it and the page returns another page's data, and a later promote frees
       a chunk that has another owner.
     - major
     - A dirty entry is never dropped. After the retry fails it stays cached,
       dirty and pinned in the error state, and its write-back is retried
       every 1,024 cycles until it succeeds.
     - ``meta_wb_err`` TC-HIC-17, ``hic_msg_copy`` TC-HIC-60 at
       fault 4, ``lock_meta_wb_reuse`` TC-HIC-88
   * - DR-07
     - During a shrink or range disable under full traffic the walker holds
       up to 24 locks whose pages hold host requests, while migration gets one
       issue slot in eight. The batch takes about 5,700 cycles for a shrink
       and 6,100 for a disable, past the 4,000-cycle bound.
     - critical
     - Walker migrations that hold host requests are limited to four and take
       a lock only when their engine slot is granted. Pages with held
       requests and demand promotes go first in the migration class, and
       migration gets at least one issue slot in four on each master port.
     - ``reconfig_bound`` TC-HIC-52
   * - DR-08
     - The decompressor spends one cycle on the literals and one on the match
       of each sequence. A page of short sequences decodes at about 6 bytes a
       cycle, 680 cycles a page, and the decompressor queue grows without
       bound during reconfiguration.
     - major
     - The literals and the start of the match of one sequence are written in
       the same 16-byte cycle, about 340 cycles a page. Demand jobs start
       ahead of walker jobs.
     - ``decomp_unit`` TC-HIC-53, ``reconfig_bound`` TC-HIC-52
   * - DR-09
     - A match with an offset of 16 to 47 reads history bytes written in the
       last three cycles. The 1R1W macro returns stale data for them and the
       output is corrupt.
     - major
     - The last 48 output bytes are kept in flops and forwarded.
     - ``decomp_unit`` TC-HIC-53, offsets 1 to 64 checked against
       liblz4
   * - DR-10
     - The pool limit moved in 512-chunk steps, but one frame-bitmap line
       covers 4,096 chunks. A frame refill could read pool bits as free frames
       and hand out a frame on top of live chunks.
     - major
     - The limit moves in steps of 4,096 chunks (2 MiB), and every index is
       checked against its bound when it is handed out.
     - ``resize_shrink`` TC-HIC-39, ``formal_alloc`` TC-HIC-63
      
   * - DR-11
     - The compressor's loop from match selection to the next history read
       takes about 3.2 ns against the 3.0 ns clock, so it would take two
       cycles a sequence and fall to about 6 bytes a cycle.
     - minor
     - Each hash entry holds the position already offset for the extension
       read, so the loop fits one cycle.
     - ``comp_unit`` TC-HIC-54, ``synth`` TC-HIC-65
   * - DR-12
     - A write with some strobes clear reaches a compressed or zero page
       during its promote before its line has been decompressed. If it is
       redirected and the copy of the line dropped, the bytes it did not
       strobe are never written to the frame.
     - critical
     - The copy of a line is dropped only for a write with all 64 strobes
       set. A partial write is held until the decompressed or zero line is in
       the frame, then redirected, so the line holds the old bytes merged
       with the new ones.
     - ``hic_msg_promote`` TC-HIC-61 at fault 1,
       ``lock_promote_partial_write`` TC-HIC-81 and ``promote_write``
       TC-HIC-33
   * - DR-13
     - A grow moves the frame bound while a promote holds a redirected and
       acknowledged host write in a frame that falls in the space handed
       over. The out-of-bound abort at commit discards the write.
     - critical
     - The out-of-bound abort applies only to migrations with no redirected
       host write. Such a promote commits, and the resize walk that follows
       relocates it.
     - ``hic_msg_promote`` TC-HIC-61 at fault 2, ``lock_grow_redirected``
       TC-HIC-84
   * - DR-14
     - A RESIZE page move fails, yet the receiving pool's bound moves and a
       chunk or frame still in use is handed to the other pool.
     - major
     - The command completes with status ERROR, the receiving bound stays,
       and the fenced space stays closed to allocation (``STATUS.GAP``) until
       a repeated RESIZE succeeds.
     - ``hic_msg_promote`` TC-HIC-61 at fault 7, ``lock_resize_error_page``
       TC-HIC-87 and ``resize_fail`` TC-HIC-41
   * - DR-15
     - A range disable or far drain promotes pages until no frame is free. A
       demand write to a compressed page is then held until
       ``ALLOC_TIMEOUT`` and answers SLVERR, an error the host did not cause.
     - major
     - Walker promotes and drains stop at the ``FRAME_LOW_WM`` reserve while
       background demotion refills it, and the command ends with NO_SPACE if
       the reserve is not refilled by the fourth epoch tick.
     - ``range_disable`` TC-HIC-42, ``reconfig_bound`` TC-HIC-52
   * - DR-16
     - Demand traffic saturates both master ports. Fills and write-backs have
       only their reserved credits and never win an issue slot, so a miss
       waits without bound.
     - major
     - On each master port's AR and AW channels the metadata class gets at
       least one issue slot in four while it has requests, as migration
       does.
     - ``starvation`` TC-HIC-20, ``reconfig_bound`` TC-HIC-52
      
   * - DR-17
     - All eight ways of a set are pinned by failed write-backs. A miss there
       waits for a way that never frees, and a command that needs the set
       hangs, so the INIT that would recover the pages cannot run.
     - major
     - A miss in a fully pinned set answers SLVERR with ``HIC_EC_PINNED``,
       pinned write-backs are retried every 1,024 cycles, and a command that
       needs the set ends with status ERROR.
     - ``pinned`` TC-HIC-18 and ``mc pinned`` TC-MC-10,
       ``pinned_command`` TC-HIC-51
   * - DR-18
     - A reset of the block alone with downstream transactions outstanding
       would pair a stale W beat or response with new traffic.
     - note
     - None in the design. The block and its AXI neighbours leave reset
       together, as AXI requires, and the specification says that a reset of
       the block alone is not supported.
     - ``reset_mid`` TC-HIC-11 and ``first_cycle`` TC-HIC-10,
       which reset the testbench's models with the block
   * - DR-73
     - The arbiter's write path keeps each metadata and migration line in a
       line buffer macro and frees the slot when its W beat is read. A new
       request takes the slot in the same cycle, its write meets the read on
       one address, and the macro returns unknown data for the beat.
     - major
     - A slot is free again only in the cycle after its read, when the data
       has reached the W output FIFO. The arbiter checker asserts that a
       request takes a free slot and that a read gives back a held one.
     - ``arb migration`` and ``arb issue_order`` (``make test-arb-mig``),
       which check every demand and metadata W beat against the data given
       for its slot, and ``throughput`` TC-HIC-22
   * - DR-74
     - The migration engine's decompressor start takes the two-engine spare
       flag from a register to meet the clock. A background job starts on a
       flag that was sampled in the cycle of another start, so it waits in
       the start register for a second free engine, and an urgent job waits
       behind it until an engine frees.
     - minor
     - The flag is registered only from cycles without a start. Engines are
       taken only by a start from that register, so a flag kept this way is
       never set while fewer than two engines are free.
     - ``make test-mig``, ``promote_read`` and ``demote`` top-level tests
   * - DR-81
     - The copier's line read pick compares every task's read counter with
       its line count, grants through the share and round-robin arbiters,
       encodes the grant and compares the result with every task number
       before it adds to that task's pending line count. The path from
       ``t_rd_next`` into ``t_pending`` misses 3.0 ns by 42 ps.
     - major
     - Each task keeps a flag for lines left to read, set with its counter,
       and every step of the pending count takes its bit from a one-hot
       vector, for a pick the grant itself. The pick then starts from
       registers, and no encoder or compare lies on the path. The worst
       copier path then has 97 ps of slack (Hualpen-IMC Timing, Section
       5.3).
     - ``make synth UNIT=hic_mig SYN_PARAMS=FAR_EN=1``, ``make test-mig``,
       ``promote_read``, ``demote``, ``compact`` and ``lock_recopy_bound``
       on both variants
   * - DR-82
     - A decompressor output line looks up its task by ``xo_job``, and the
       take of the line blocks the copy and read picks of the generator,
       which the compressor output waits for. ``xo_job`` reaches ``co_ready``
       38 ps late between two port budgets.
     - minor
     - The compressor output is refused in every cycle with a decompressor
       line offered, so its take uses the generator's picks as formed
       without a decompressed line, which are the same picks in the cycles
       where it can be taken.
     - ``make synth UNIT=hic_mig SYN_PARAMS=FAR_EN=1``, ``make test-mig``
       (``demote_*`` runs), ``demote`` and ``heat_far_promote`` top-level
       tests
   * - DR-83
     - The copier kept every slot and write tag address, seven 64-entry slot
       queues and the task pages in flops read through 64-way multiplexers,
       and searched for a free slot and a free tag with two copies of the
       same loop. ``hic_mig`` mapped to 312,998 cells, twice the aim of
       150,000 cells a unit, with the copier its largest part.
     - minor
     - State read by one number a cycle moved into register file macros:
       source and destination addresses, the write tag's address with its
       data copy, the task pages, and the slot queues through a FIFO with a
       head buffer of flops (``hic_fifo_ram``). A macro returns unknown data
       for a row written in the same cycle, so a bound checker asserts for
       every such port that its read and write never meet on one row. The
       free slot and tag come from ``hic_prio_enc`` and the free count is a
       running count. The copier was split into four modules.
     - ``make synth UNIT=hic_mig SYN_PARAMS=FAR_EN=1`` (Hualpen-IMC Timing,
       Section 5.3), ``make test-mig`` with the copier and FIFO checkers,
       the top-level tests of DR-81 and DR-82
   * - DR-96
     - A reduced block (``RD_SLOTS`` 16) takes one INCR read of 17 lines on
       an idle port. A read burst was picked for its beats only once its
       last line had a slot, and slots free only as beats leave, so the
       burst never got its seventeenth slot. No beat came, and the port took
       no further AR.
     - critical
     - A burst of more lines than ``RD_SLOTS`` is picked once its first line
       has data, and a beat whose next line has no slot stops the response
       engine until the split binds that line, which reuses the slots the
       burst's own beats free. Bursts of at most ``RD_SLOTS`` lines are
       served as before. Write slots free at line completion, which does
       not wait for B, so writes of 64 lines already passed at ``WR_SLOTS``
       8.
     - ``port_rd_unit`` (``long`` at ``RD_SLOTS`` 16 and 2), ``long_bursts``
       in ``make reduced-test`` and on both variants
   * - DR-97
     - Both host ports offer a port-answered read (a page above
       ``HOST_PAGES``) in every cycle. The error queue frees one place every
       three cycles, and the port-answered records were admitted port 0
       first, so port 0 had 1,001 bursts accepted in 3,000 cycles and port
       1 four, with ``s1_arready`` low from then on.
     - major
     - The four channels' port-answered records are admitted in round robin
       from the channel after the last one admitted (HIC-AXI-09). The port
       checker's queue model follows the same order, and it asserts that a
       waiting record is admitted within three admissions of other channels.
     - ``answered_both_ports`` on both variants
   * - DR-98
     - ``irq`` was the AND-OR of the ``IRQ_STATUS`` and ``IRQ_ENABLE`` flops.
       When one enabled bit clears in the cycle another sets, or an enable
       bit clears as its status bit sets, ``irq`` keeps its level in both
       cycles but can pulse for the skew between the flops, and a
       synchronizer at an interrupt controller on another clock can take
       the pulse.
     - minor
     - ``irq`` leaves a flop loaded with the next values of both registers,
       with only the ``rst_n`` gate after it, so its level in every cycle is
       unchanged (HIC-REG-09).
     - ``irq`` check of ``make elab`` (Hualpen-IMC Verification Plan,
       Section 6), ``irq``, ``irq_full_log`` and ``apb_regs`` on both
       variants
   * - DR-99
     - ``rst_n`` low for exactly one clock edge while ``hic_lock`` holds
       requests. The hold checker compared ``$past(held_reg)`` with
       ``held_reg`` under ``disable iff (!rst_n)`` only, so at the edge that
       samples ``rst_n`` high again ``$past`` still gave the tags held before
       the reset, and ``held_kept`` failed on a design that behaves. Eleven
       other checker properties read a past value in the same way.
     - minor
     - A fault of the checkers, not of the design. Every property that
       reads a past value at the start of its evaluation holds only once
       ``rst_n`` was high at the edge before (two edges for a past value two
       cycles back). Properties that read a past value after ``|=>`` need no
       change, because an evaluation that starts in reset is disabled.
     - ``reset_one_cycle`` on both variants
   * - DR-145
     - The linked variant F, every unit mapped. The gated reset of each unit
       (``rst_n`` ANDed with the release register of ``hic_reset``) was also
       ANDed into valid, ready and grant logic that leaves the unit, so
       ``rst_n`` with its input budget ran through the bank dispatch of
       ``hic_mcache`` and ``dp_valid`` into the dispatch of ``hic_lock`` and
       its deadline write enables in one cycle, and through ``rr_valid`` of
       ``hic_arb`` into ``hic_port``. These paths missed the clock by more
       than the paths between flops.
     - major
     - The gated reset goes only to the synchronous reset of flops and to
       the valid and ready outputs of the block's own ports. Valids and
       readies between units carry no reset term, because every unit is
       reset at the same edges. A valid that is still high in the first
       cycle of reset meets a receiver that is reset at that edge, and from
       the second edge every valid comes from a reset flop. The unit
       checkers assert quiet valids from the second reset edge on, and the
       port checkers at every edge in reset.
     - ``reset_release`` TC-HIC-215, ``reset_one_cycle``, ``reset_mid``
       and ``first_cycle`` on both variants, the unit tests of every unit
       changed, ``make synth UNIT=hic_mcache`` and ``make synth
       UNIT=hic_arb``

2 Budgets rechecked
===================

The reviewers recomputed three budgets and found them within target. The
added latency of a near read with a metadata hit is 6 cycles, with cycle 2 at
about 1.2 ns and cycle 3 at about 1.8 ns. The throughput of 1.8 lines a cycle
needs about 2.6 lookups a cycle from four streams into four banks, which
holds when each port presents its read and its write in the same cycle. The
metadata cache fits the fakeram macros (Hualpen-IMC Microarchitecture,
Section 4.1), and the hash tables fit 1R1W fakeregfile macros. Whether bank-conflict drops in the compressor's hash table keep the
compressed size within 115% can only be settled on the corpus
(``comp_unit`` TC-HIC-54).

3 Review of the migration contract
==================================

The contract between the lock table, the cache's bank operations, the
migration engine, the engines, the allocator and the commands
(Hualpen-IMC Microarchitecture, Sections 7 and 8, and the new rules of the
interface specification, Sections 6, 10 and 12) changed the architecture, so
it was reviewed in the same way by a reviewer who had no part in it and read
only the requirements and the plan. The following table gives the faults that
were shown with a failing case.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-19
     - A grow RESIZE fences frames while a demote holds page Z in one of
       them. The walker's move of Z finds the page locked and skips it, a host
       write aborts the demote, Z stays in the fenced frame, and step 4 hands
       the frame to the chunk pool. The same gap exists in a far drain, a
       shrink and a range disable.
     - critical
     - ``hic_lock`` answers a new result ``HIC_OS_LOCKED`` for a page locked by
       another context. A walker move that gets it waits for a release and asks
       again, and a walk ends only when no such move is waiting (HIC-CMD-14).
     - ``cmd requeue`` and ``mig walker_locked`` unit tests, ``lock_*`` top-level tests
   * - DR-20
     - The walker reads the table from DRAM after a write-back. A promote
       whose frame was taken by the demand head in the cycle before the fence
       commits after the write-back, so the walker sees the page as
       compressed and step 4 hands its frame over.
     - critical
     - The order is fence, a settle of the hand-out paths, the wait for
       contexts busy after it, the write-back, then the walk. A commit into
       fenced space is reported to the command block, which moves the page
       before the space is handed over (HIC-CMD-06, HIC-CMD-15).
     - ``cmd settle`` and ``cmd fenced_error`` unit tests, ``resize_grow``
   * - DR-21
     - A copy kind claims a line and issues its copy read. A host write to
       that line is served at the source and marks it dirty, then the copy
       write's completion marks the line copied, the commit sees no dirty
       line and the host write is lost.
     - critical
     - Dirty is a bit of its own per line, set by a host write to the source
       and cleared only by a re-copy claim, never by the completion of a copy
       write. A claim that meets a host write in the same cycle is skipped.
     - ``lock`` unit test ``copy_dirty`` and the unbounded lock proof task
       ``dirty`` (``make formal-lock``)
   * - DR-22
     - A write held for lack of a frame counts toward every grace period that
       begins after its dispatch, so no freed frame returns until the write
       times out with SLVERR.
     - major
     - None needed. An access counts from the dispatch that sends it
       downstream, redirects it or starts its promote, and a held request
       leaves the count while parked. Assertions in the lock checker state it.
     - ``lock`` unit test ``grace_held``
   * - DR-23
     - Demand promotes go first in the migration class. Under a stream of
       compressed-page reads they take the whole migration share, and
       background demotes and frame compacts starve for far longer than the
       bound of HIC-MIG-14.
     - major
     - The copier grants line reads, line claims and decompressor job starts
       in turns of four while both groups ask, three to the urgent group and
       one to the background group (HIC-MIG-11). HIC-MIG-14 computes the
       pass time from the share and the requesters of each group.
     - ``mig_share_starve``, ``reconfig_bound``
   * - DR-24
     - The bound of HIC-MIG-14 leaves out decompress-only jobs in the
       migration class, writes held in a final pass, and the compressor's
       time per page.
     - major
     - HIC-MIG-14 counts the decompress-only jobs that hold a decompressor
       engine among the requesters of the migration class and adds a
       demote's wait for a compressor. A final pass that holds writes is
       served in the priority group of the migration class.
     - ``reconfig_bound``
   * - DR-25
     - Port 0 gets a downstream return every cycle, so a forwarded line,
       which is merged only in a cycle without one, is never accepted and
       blocks the decompressor output.
     - major
     - Fixed in ``hic_port``. A forwarded line that has waited 16 cycles stops
       the issue of new read lines on its port, so the returns in flight
       drain and leave a free cycle for it. The ``fr_starved`` assertions of
       the port checker bound the wait.
     - ``promote_read``
   * - DR-26
     - A page of random bytes is demoted with three chunks free. The fourth
       chunk allocation fails before the compressor reports INCOMP, so the
       demote aborts, the incompressible flag is never set and the page is
       compressed again at every sweep.
     - major
     - A demote that runs out of chunks keeps taking the compressor output
       without writing it and acts on the final status. INCOMP sets the flag
       and BLOCK aborts.
     - ``mig demote_incomp_nospace`` unit test
   * - DR-27
     - INIT with the bitmap clear runs while a demote holds a page of its
       range. The demote commits after the clear, so the page names chunks
       that the bitmap calls free.
     - major
     - INIT waits for every busy context first, and while it runs ``hic_lock``
       starts no promote and ``hic_mig`` no demote in its range.
     - ``cmd init_fence`` unit test, ``init_flush``
   * - DR-28
     - With every context busy or no frame free, 128 single-line reads of
       compressed pages each become a decompress-only job of a whole page, the
       job queue fills and admission of near-page requests stops.
     - major
     - A decompress-only request joins a queued or running job of its page that
       has not passed its line.
     - ``mig dj_merge`` unit test
   * - DR-29
     - The heat sweep queues demotes of pages in a disabled range, which are
       compressed and then aborted at commit.
     - minor
     - A demote candidate in a disabled range is dropped before it takes a
       lock, and the commit check stays.
     - none yet
   * - DR-30
     - A copy migration has claimed a line and its copy read is in flight.
       A host write to that line is served at the source, so a read and a
       write to one DRAM line are in flight together, against HIC-DN-02.
       The data stays correct, because the line is dirty and copied again.
     - minor
     - ``hic_lock`` holds a host write to a copy-source line whose copy is
       in flight until the copy write of that line completes, and a write to
       a page being demoted until the release.
     - ``lock`` unit tests ``copy_dirty`` and ``demote``;
       ``lock_write_before_lock``
   * - DR-31
     - A RESIZE grow fences the frame of a demand promote. After the
       promote's copy task has ended, a full-line host write to the page is
       redirected to a copied line of the frame and acknowledged. The context
       judged the fence from its copy task's record of redirected writes,
       which missed the write, so it released the lock and freed the frame,
       the page stayed compressed and the write was lost.
     - critical
     - A promote whose frame is fenced sends a conditional COMMIT. The
       dispatch stage commits it when the lock table recorded a host write
       into the frame, and otherwise aborts it, so the frame is freed after
       a grace period and held requests replay on the unchanged page. The
       copy task's record of redirected writes is removed.
     - ``lock_fenced_promote_late`` TC-HIC-111 and ``lock`` unit test
       ``fenced_promote`` and ``lock_fenced_promote_write`` TC-HIC-105 (built)
   * - DR-32
     - A promote that committed into fenced frames is queued for a frame
       compact by its commit, and the table walk of the grow can find the
       same page again. The second move acquires the page after the first
       has moved it and moves it once more, so a grow with few frames above
       the new limit ends with NO_SPACE although every page fits.
     - major
     - A frame compact whose page no longer holds a frame below the frame
       bound when its lock is taken is released as skipped.
     - ``lock_fenced_promote_late`` TC-HIC-111 (built)
   * - DR-33
     - ``hic_mig`` admits one ACQUIRE at a time for all 32 contexts and has
       one bank operation register for the four banks. An ACQUIRE or commit
       that waits for a busy bank holds back the lock acquisition of every
       other move, so a walk runs one lock acquisition at a time and a grow
       took about 820 cycles a page.
     - minor
     - One ACQUIRE in flight per bank and one operation register per bank. A
       bank carries one operation at a time, so a deeper queue would only
       wait in ``hic_mig``. The acquired entry waits in a holding register of
       its lane for the write port of the context RAM. The four held walker
       moves of HIC-MIG-11 are unchanged.
     - ``range_disable``, ``resize_shrink``, ``resize_grow`` and ``compact``
       (built) report the walk rate as MEASURE lines, and the migration
       checker asserts one ACQUIRE per bank
   * - DR-34
     - A migration's lock acquisition or a FLUSH step finds a double error
       in a dirty SRAM copy. Its META_UNC record carries tag 0, which
       ``hic_port`` resolves to the ID of whatever burst holds read slot 0 of
       port 0, where the specification gives ID 0.
     - minor
     - The error lane of ``hic_mcache`` carries ``err_host`` beside the
       record, and ``hic_port`` resolves the ID only when it is set. A record
       without a host request leaves the bank with ID 0, port 0, no direction
       and response 0. The metadata cache checker asserts these fields.
     - ``mc_sram_double_mig``, ``mc_sram_double_flush``, ``mc sram_error``
       (built)
   * - DR-35
     - A FLUSH step that finds a double error in a dirty SRAM copy names the
       page built from its step line, which holds only the set and bank, so
       the record gives another page's address.
     - minor
     - The record of a FLUSH step takes its page from the tag row read in
       stage 2, as the write-back does. Found by reading while the tests
       below were written, and fixed before they first ran.
     - ``mc_sram_double_flush``, ``mc sram_error`` (built)
   * - DR-36
     - A host line or a lock acquisition finds a double error in a dirty SRAM
       copy in a cycle in which the write-back buffer is not at its bank's
       turn (three cycles in four). The line answers SLVERR, or the
       acquisition UNCORR, but the entry is not marked, so no record is
       written, ``CNT_ECC_UNCORR`` does not count, and the next line of the
       page finds the error again, so the record that is finally written may
       name a later burst. Before the fix ``mc_sram_double_dirty`` counted 2
       of 4 errors and missed a record.
     - major
     - A finder that cannot mark the entry does not dispatch. A host line
       replays from the park buffer and an operation from the retry slot
       until the bank's turn comes, so the line or operation that marks the
       entry answers for it and writes the record in one step. Another line
       of the same burst may mark it first, and the record then names that
       line.
     - ``mc_sram_double_dirty``, ``mc sram_error`` (built)
   * - DR-37
     - FLUSH finds a single error in a dirty SRAM copy. It writes the
       corrected entry back but neither counts the error nor rewrites the
       copy, so ``CNT_ECC_CORR`` depends on whether a later access reads the
       page.
     - minor
     - The FLUSH step pushes the corrected entry into the write queue and
       counts it, as a host line does. Found by reading, fixed with the
       test, which checks the count right after the FLUSH.
     - ``mc_sram_single`` (built)
   * - DR-38
     - Both ports write near lines every cycle, so each port sees a DRAM
       write response in nearly every cycle. A far write completion entered
       ``hic_port`` only in a cycle without one on its port, because the lock
       table counted one write completion a port a cycle. It, and every far
       write response queued behind it in ``hic_far``, waited without bound,
       and a migration response at the head of the shared queue held demand
       responses behind the copier's DRAM responses as well.
     - major
     - ``hic_lock`` counts two write completions per port a cycle (DRAM and
       far) in its grace and source-write counts, and ``fb_*`` has no ready.
       ``hic_far`` takes a demand write response in the cycle it is shown and
       queues migration responses apart. A burst finished by a far completion
       takes the next B slot of its port (HIC-PRF-06, 3 cycles).
     - ``far_write_starve`` (MEASURE ``far_write_b_wait_max``), ``far``
       unit tests
   * - DR-39
     - ``STATUS.IDLE`` read 1 while a far write was still in flight, because
       ``far_idle`` of ``hic_far`` was left open, so software could judge the
       block idle, or take the tier offline, with far writes outstanding.
     - major
     - ``far_idle`` is part of ``STATUS.IDLE`` in variant F.
     - ``cmd`` unit test ``status`` (``cfg_n`` and ``cfg_f``) drives
       ``far_idle`` alone. ``far_drain`` reads ``STATUS.IDLE`` low during a
       demand far write, which the outstanding host burst also keeps low, so
       it does not tell the fix apart.
   * - DR-40
     - A far page is promoted from a heat candidate while a FAR_DRAIN walk
       reaches the same page. ``hic_mig`` matched the end events of its heat
       promotes by page, so the end event of the walker's move of that page
       could be taken for the heat promote, leaving the walker waiting for a
       move that had ended, and the heat promote's slot busy or freed early.
     - major
     - Every move start reports its context (``ms_ctx``) and every event its
       context (``md_ctx``), and a heat promote keeps only the events of its
       own context.
     - ``lock_heat_far_drain``, ``heat_far_promote_drain``; ``mig`` unit
       tests
   * - DR-41
     - ``lock_drain_error_page`` found a far page near after a FAR_DRAIN,
       where the page's entry write-back was meant to have failed twice. The
       case is not a fault of the design. A far write leaves the entry clean
       unless it is sampled for heat, so the eviction wrote nothing back, no
       injected failure was used, no entry was pinned, and the drain promoted
       a clean far page as HIC-CMD-11 requires.
     - minor
     - No RTL change. The test fetches the entry with a single-bit error, so
       the corrected copy is dirty, and keeps every write-back of its table
       line failing until the drain has ended. The drain then ends with
       status ERROR at its write-back step before any page moves
       (HIC-CMD-15), the page stays in the error state, and the periodic
       write-back stores the error state in DRAM once the failures stop.
     - ``lock_drain_error_page``
   * - DR-45
     - ``heat_far_promote`` read a far page twelve times in one epoch with
       ``PROMOTE_TH`` 8 and only FAR_PROMOTE enabled, and the page was still
       far two epochs later. Far candidates came only from the sweep, which
       reads the DRAM copy of the table. That copy holds the heat only after
       a write-back, and one pass over 4,096 pages takes 32,768 cycles, so by
       the time the sweep reached the page its heat had decayed below the
       threshold. No far page was promoted by heat.
     - major
     - The heat update that writes a far entry with a new heat at or above
       ``PROMOTE_TH`` reports the page to ``hic_heat`` (``hot_*``), which
       queues it beside the sweep's candidates.
     - ``heat_far_promote``; heat unit test ``hot``
   * - DR-46
     - A FAR_DRAIN never met a heat promote, because ``hic_mig`` dropped
       every heat candidate while the tier was draining, so the case of
       DR-40 could not occur and hot far pages waited for the walk.
     - minor
     - Heat candidates are dropped only while the tier is offline. The drain
       waits only for the far migrations in flight when it fenced, and its
       walk waits for a page locked by a heat promote (HIC-CMD-14).
     - ``heat_far_promote_drain``, ``lock_heat_far_drain``
   * - DR-47
     - Migration far write responses wait in ``hic_mig_copy`` for a cycle
       without a DRAM migration response. With the two-entry queue of
       ``hic_far`` full, a migration response held ``m_far_bready`` low, and
       a demand far response behind it at the far controller waited as long
       as the DRAM responses went on.
     - major
     - A migration far write is granted only while the migration writes in
       flight and the responses queued are fewer than the 16 places of the
       queue, so every response is taken when it is shown.
     - far unit test ``b_stall`` with the checker ``migration_b_taken``;
       ``far_write_starve``
   * - DR-48
     - A demand promote copies its page while host reads of copied lines are
       redirected to its frame. Its commit finds the dirty copy of the entry
       broken (or its set pinned), answers CHANGED (or PINNED), and the
       context falls back to a release whose free record skipped the grace
       period. The frame could go straight to a write that waited for one,
       whose zero promote could write lines that the redirected reads had
       not yet read.
     - critical
     - The free record of a release that follows a refused commit waits for
       a grace period, as the frame of any other aborted promote does.
     - ``lock_commit_pinned_release``, which fails on the RTL before the
       fix with 30 frame lines written while a redirected read of them was
       at DRAM
   * - DR-49
     - A RANGE_DISABLE walk reaches a compressed page whose dirty SRAM copy
       has a double error. The walker's ACQUIRE turned it into the error
       entry but got CHANGED, reported the page skipped, and the command
       ended OK where HIC-CMD-15 asks for ERROR.
     - major
     - The lock lane answers an ACQUIRE that finds a broken dirty copy with
       PINNED, which the walker reports as an error, so the walk stops and
       the command ends with status ERROR. A commit that finds one is
       released instead, as HIC-MD-09 states, and its walker move reports
       an error as before.
     - ``mc_sram_double_walk``, which ends OK with count 39 on the RTL
       before the fix
   * - DR-50
     - A host write reaches a page whose demote has offered its compressor
       job while every engine is busy. The demote was meant to abort
       (HIC-MIG-05), but an offered job could not be cancelled, so the write
       was held until an engine had taken the job and finished it, at least
       one job time (512 cycles of input) and a wait that no bound states.
     - major
     - The copier withdraws an offered job that no engine has taken when
       its demote is cancelled, and cancels a job until it starts. The
       write then waits only for the release. A job that has started still
       runs to its end.
     - ``lock_write_offered_demote``, whose longest write wait is 88 cycles
       and was 1,411 cycles on the RTL before the fix
   * - DR-51
     - A promote's entry is evicted during its copy, and the write-backs of
       the eight entries that then fill its set fail twice, so every way is
       pinned. Full-line host writes have been redirected to the frame. The
       commit answers PINNED and the promote is released, so the page stays
       compressed in DRAM and, once a way is unpinned, reads return the data
       from before those writes.
     - critical
     - Once the lock table records a host write into a promote's frame, the
       lock lane answers such a commit ``HIC_OS_WAIT`` instead of PINNED.
       The lock stays, the page is served at its frame whenever its entry
       can be cached, and the context issues the commit again when a
       write-back in that bank makes a way clean. A failed promote answers
       its held requests with SLVERR at once. While DRAM keeps failing the
       write-backs the promote stays locked, an error condition reported by
       the META_WB records and interrupt of the pinned entries (HIC-MD-10).
       Found by reading the code.
     - lock unit test ``test_pinned_commit`` (``make test-lock``), which
       fails on the RTL before the fix with status PINNED for the commit;
       ``mig commit_wait`` unit test (seeds 1 and 2); the
       ``written_promote_commits`` assertion of the lock checker;
       ``lock_pinned_redirect_write``
   * - DR-53
     - 64 reads of compressed pages wait for frames that a slow refill hands
       out one at a time. The time-out ran on the allocator's head and every
       arriving frame restarted it, so a read that lost each frame waited
       past ``ALLOC_TIMEOUT`` without a bound (3,877 cycles seen with 32
       promotes).
     - major
     - Every request parked for a frame has its own deadline of
       ``ALLOC_TIMEOUT`` cycles from its first park for a frame, and no
       request waits for a frame longer than ``ALLOC_TIMEOUT + 16`` cycles
       (HIC-PG-04).
     - ``lock_burst_comp_promote`` (64 promotes, one frame per refill) and
       the ``frame_wait_bound`` assertion of the hold checker
   * - DR-54
     - During a shrink under full traffic, demand promotes and
       decompress-only jobs shared the engines, the copier and the migration
       class with walker evacuations of the same priority, whether or not a
       host request waited on them, and a background job in the job start
       register blocked it until two engines were free. The bound of
       HIC-PRF-04 was met by six cycles (3,994). A grouping that kept walker
       work behind demand work regardless of held requests moved the wait
       to the range disable (5,926 cycles, 5,495 of them for an engine),
       because walker promotes that hold host reads lost the decompressors.
     - major
     - A migration is urgent while a host request is held on it, and demand
       promotes and decompress-only jobs are always urgent. Urgent work goes
       first at the copier, the claims and the job start within the shares
       of DR-23, and a background job is offered to the decompressors only
       while two engines are free.
     - ``reconfig_bound``, which logs where the cycles of the longest host
       line of each operation went
   * - DR-55
     - A shrink RESIZE walks the DRAM copy of the table. A page that the
       walk reads with a chunk above the new limit is promoted and demoted
       again into chunks below it before its evacuate takes the lock. The
       evacuate allocated new chunks and moved the page once more, so the
       count of pages moved was too high and a shrink with little room below
       the limit could end with NO_SPACE although every page fits.
     - major
     - An evacuate whose page holds no used chunk at or above ``bnd_chunk``
       when its lock is taken is released as skipped, as a frame compact is
       for DR-32.
     - ``mig evacuate_left`` unit test (seeds 1 and 2)
   * - DR-56
     - A promote's entry is evicted dirty during its copy and both of its
       write-backs fail. A commit that reaches the bank after the failed
       retry and before the pin puts the entry back in a way is dispatched
       with the error entry of the write-back buffer and no way. The lock
       lane did not look at the state of the entry, so it wrote the new
       entry into the way chosen as victim, which can hold another page's
       entry, and two pages could name one frame. Once the entry was pinned
       in a way, a commit also wrote over the error entry and revived a page
       that META_WB had reported.
     - critical
     - A commit that finds its page in the error state answers CHANGED,
       writes nothing and is followed by a release (HIC-MD-11). Found by
       reading the code.
     - lock unit test ``test_pinned_commit``, whose error-entry case ends
       with status OK and the entry written on the RTL before the fix; no
       top-level test drives the window between the failed retry and the pin
   * - DR-57
     - ``ALLOC_TIMEOUT`` reset to 2,048 cycles, below the 4,000-cycle bound of
       HIC-MIG-13. A write to a compressed or zero page that waits between
       2,048 and 4,000 cycles for a frame or lock entry during a
       reconfiguration under the conditions of HIC-PRF-04 answered SLVERR
       with ``HIC_EC_ALLOC_TO``, an error the host did not cause, although
       its wait stayed within the bound.
     - major
     - The reset value is 4,096 cycles (``0x0000_1000``), above the bound, in
       the register table, ``hic_cfg``, the register header and the reference
       model (HIC-REG-06).
     - ``cfg reset_values`` unit test, ``resize_grow`` TC-HIC-40
   * - DR-58
     - A grow fences frames of the frame pool. The free frame count kept the
       fenced frames that were free, because their bitmap bits are not read
       back, so after a grow ``al_frames`` exceeded the frames the pool
       held. The walker's frame reserve (HIC-MIG-12) could then fail to pause
       it, and a read of a compressed page could wait for a frame that the
       pool did not hold instead of being served decompress-only
       (HIC-PG-04).
     - major
     - A bound move that shrinks the frame pool starts the count scan of the
       frame bitmap, which holds frame refills, bit clears, walker frames and
       further bound moves until the count is exact again.
     - ``alloc grow`` unit test (count checked after the fence),
       ``resize_grow`` TC-HIC-40
   * - DR-59
     - A walker promote of a RANGE_DISABLE starts its decompressor job as
       background work, and a host read of the page then comes to wait on it.
       The copier made the task urgent, but the decompressor ranked output
       lines by the flag the job had at its start, and the job start register
       kept the flag it was loaded with, so the held read waited behind the
       output of other walker jobs and for two free engines.
     - minor
     - The copier gives the decompressors its urgent set (``xj_urgent``), and
       an engine whose job becomes urgent is raised for the rest of the job.
       A job in the start register is raised the same way. Demand work and
       walker work that holds host requests now go ahead of background work
       at the decompressors, the copier and the migration class, with the
       3:1 turns of DR-23 kept. Compressor jobs are all heat demotes, so
       their round robin is unchanged and so is ``K`` of HIC-MIG-14.
     - ``decomp_unit`` ``raised_order``, and the ``urgent_first`` and
       ``urgent_raised`` assertions of the decompressor checker
   * - DR-60
     - FAR_DRAIN under the traffic of HIC-PRF-04 in variant F. The walk keeps
       the four held moves of HIC-MIG-11, and each far promote takes 900 to
       2,100 cycles, most of it in its copy, so the drain moves about 2.7 far
       pages per 1,000 cycles. POLICY_EN keeps its reset value, so nothing is
       demoted while demand promotes of compressed pages take about 58 frames
       per 20,000 cycles. From bring-up the 1,536 far pages must move at 5.1
       pages per 1,000 cycles to finish before the free frames fall to
       ``FRAME_LOW_WM``. After the shrink and range disable of one sequential
       run they must move at about 10, above the 7.8 that the far port's two
       beats a line allow. The drain had moved 1,100 pages when its 400,000
       cycles ran out. The walk does not hang: no end event is lost and every
       started move ends.
     - major
     - The limits were found later and are DR-64 to DR-67: copier slots held
       through the write latency, the migration class's quarter of the AW
       issues, the 16-entry far table and the four holding moves. With all
       four fixed the drain moves 4.87 far pages per 1,000 cycles on F seed
       1, but it still ends NO_SPACE after 1,518 of the 1,536 pages. Closed
       by DR-76, after which the drain completes on F seeds 1 to 3.
     - ``reconfig_bound_drain`` and ``reconfig_bound``
   * - DR-61
     - With the far port ready 85% of the time, a range disable of 256
       pages that promotes far pages runs beside heat promotes and demotes
       to and from the far tier and random demand bursts to far pages. The
       migration engine's far request is withdrawn or changed while it is
       stalled (checker rule ``fq_hold``), two to seven times a run.
     - major
     - The copier's far request keeps its kind while it is stalled, so a
       far write that reaches the head of the write queue behind a stalled
       far read waits until the read is taken.
     - ``random_reset_mig`` on F, seeds 1 to 3, where the ``fq_hold``
       assertion fired two to seven times a run before the fix
   * - DR-62
     - Writes in every cycle, over all 64 lines, to a near page that a pool
       grow frame compacts (DRAM latency 30). No write reaches the source
       frame between the first copy read and the first write to the
       destination (about 180 writes are issued in that time), every line is
       copied once, and the RESIZE completes only when the writes stop, 19,000
       cycles later. Section 6.2 serves such writes at the source and copies
       their lines again (HIC-MIG-05), so that path is never exercised, and
       the command waits on the host traffic without a stated bound. In F a
       promote from far under writes to one line also copies every line
       once, with no write reaching a near frame before the commit.
     - major
     - Found at the ports and closed by DR-69.
     - ``lock_recopy_bound`` on both variants
   * - DR-63
     - The 25% shrink of HIC-PRF-04 under full traffic in variant N, seeds 2,
       4 and 5. The longest host wait is 5,132, 5,097 and 4,206 cycles, over
       the bound of 4,000. On seed 2 the longest read waited 4,853 cycles
       behind a lock, and the longest lock holds were about 9,500 cycles (a
       promote and an evacuate).
     - critical
     - The merged RTL of the far drain work (DR-64 to DR-67), the re-copy
       rule (DR-69, DR-70) and the lock timing changes (DR-71) passes on
       seeds 1 to 5 of both variants, with longest waits of 1,506 to 2,457
       cycles on N and 1,449 to 2,520 on F. The change that brought the
       shrink under the bound was not isolated. Copier slots freed at the
       write issue (DR-64) and the metadata position given to migration
       (DR-65) shorten every copy, so fewer commits meet the full free queue
       of DR-68, which stays as it was.
     - ``reconfig_bound_resize`` on seeds 1 to 5 of both variants (``make
       test-seeds``); seed 1 of both variants in ``make test``
   * - DR-64
     - The far promotes of DR-60 (FAR_DRAIN, HIC-PRF-04, F seed 1). A copier
       slot held its line from the read until the write response, so every
       line also kept its slot for the DRAM write latency, about 120 cycles
       in all. The other migrations held up to 39 of the 64 slots in the same
       way, the free slots sat at the read reserve of 18 in about 70% of the
       cycles, and the far port held 4 to 10 reads. Far reads and chunk reads
       also shared one read queue, so a far read that ``hic_far`` held back
       stalled the urgent chunk reads behind it.
     - major
     - A line leaves its slot when its write is issued. The write keeps one
       of 64 write tags, with a copy of its data for the retry, until its
       final response, and the tag is the write's downstream ID. DRAM and far
       reads wait in queues of their own. Found with counters on the copier
       queues in a run of the test.
     - ``reconfig_bound_drain``, the per-direction slot assertions of the
       migration checker, ``mig`` unit tests
   * - DR-65
     - The same run with DR-64 fixed. The migration class issued 0.44 DRAM
       writes a cycle, its one AW position in four on both master ports while
       demand writes took the rest, and its writes waited for the arbiter in
       27% of the cycles. Demand promotes of compressed and zero pages used
       about 0.26 lines a cycle of it, so the drain copied about 0.2 lines a
       cycle (3.1 pages per 1,000 cycles) against the 5.1 of DR-60.
     - major
     - The metadata position of the AR and AW issue order goes to migration
       when metadata has no request (HIC-DN-07), so migration can take half
       of a channel that demand keeps busy. Demand keeps its two positions,
       and the bound of HIC-MIG-14 still counts one position in four.
     - ``reconfig_bound_drain``, ``arb_issue_order`` and the ``ar_mig_slot``
       and ``aw_mig_slot`` assertions of the arbiter checker
   * - DR-66
     - The same run with DR-64 and DR-65 fixed. The far port's in-flight
       table of 16 entries was full in 29 to 36% of the cycles while it
       held 10 on average, because reads granted together return together
       and take two beats each on the read data channel. The drain moved
       3.8 to 4.1 pages per 1,000 cycles.
     - major
     - The table holds 32 entries, enough to keep the read data channel busy
       for a round trip of up to 64 cycles. The four holding moves of
       HIC-MIG-11 and the 3:1 turns are kept.
     - ``reconfig_bound_drain``, ``far`` unit tests at 32 entries
   * - DR-67
     - The same run with DR-64 and DR-65 fixed and 16 far entries. The drain
       kept the four holding moves of HIC-MIG-11, and each far promote spent
       about a quarter of its 960 cycles in its grace period, its fill and
       its commit, when it issues no copy read. The drain moved 4.15 pages
       per 1,000 cycles and ended NO_SPACE after 1,436 of 1,536 pages, when
       the demand promotes beside it had taken the free frames down to
       ``FRAME_LOW_WM``.
     - major
     - A far promote serves host reads and writes at its source and holds no
       host request before a final pass, as a frame compact does, so it no
       longer counts toward the four of HIC-MIG-11. The walker's limit of
       eight moves bounds it. Its final pass holds writes without the cap,
       as a frame compact's does.
     - ``reconfig_bound_drain``, ``lock_heat_far_drain``,
       ``heat_far_promote_drain``
   * - DR-68
     - The shrink of DR-63. A context writes the free record of its lock at
       the commit and may take a new lock as soon as the result arrives, but
       its next commit waits until the old record has entered the free queue
       of ``hic_mig_ctx``. The queue holds eight records, and each leaves
       only after two grace periods. While it is full, demand promotes, zero
       promotes and evacuates that reuse a context wait at their commit for
       the frees of other pages, with their held host requests. The lock
       timeline of ``hic_tb_wait`` (``+trace_hold=4000``) on seed 2 shows a
       zero promote that ended its copy 895 cycles after its lock and then
       waited 8,060 cycles before its commit was issued, a promote that
       waited 5,654 cycles there, and a grace period of 4,388 cycles. The
       same run shows an evacuate that took 9,150 cycles to copy 21 lines
       while no host request was held on it.
     - critical
     - Not fixed. A queue of 128 records (four a context, in a RAM behind
       ``hic_ram_1r1w``) removed the wait. On N seed 2 the lock holds fell
       to 2,756 cycles (promote) and 778 (zero promote). Seeds 2, 3 and 4
       then passed with longest waits of 2,065, 3,609 and 3,403 cycles
       (5,132, 2,490 and 5,097 before), but seed 1 failed with 5,285 (2,861
       before) and seed 5 with 6,950 (4,206), so the change was withdrawn.
       Without the commit wait the longest wait moved to the decompressor
       job start (a read with 6,484 cycles for an engine on seed 5). On seed
       2 the copier then often had at most one free line slot of 64, with 25
       to 40 lines in its write queue and all four decompressors busy, so a
       running job could not issue its chunk reads and kept its engine. A
       fix needs the larger queue together with a limit on that load, which
       was not designed in time. The shrink passes its bound after the
       changes of DR-64 and DR-65 (DR-63). Closed by DR-77, which keeps
       each record in the record RAM until it is ripe, so a commit no longer
       waits for the frees of other pages. ``reconfig_bound_resize`` seed 1
       then passed with longest waits of 1,689 cycles (N) and 2,520 (F).
     - ``reconfig_bound_resize`` on N seeds 1 to 5 (``make test-seeds``)
   * - DR-69
     - Closes DR-62. Writes in every cycle over all 64 lines of a page that a
       pool grow frame compacts. Every line was written during the grace
       period after the lock, and a claim of the first pass skipped a dirty
       line. A re-copy claim went only while no source write of the whole
       page was in flight, which a page written in every cycle never reaches,
       so the second pass skipped every line as well. Two commits were
       cancelled with no line copied, and the final pass copied all 64 lines
       while host writes were held.
     - major
     - Each source write tag also records its line, and a claim goes once no
       write to its own line is in flight. The first pass claims dirty lines
       too, and every claim that goes clears the line's dirty bit. The count
       per page still cancels the commit and starts the final pass. The
       RESIZE itself completed near cycle 10,200 while the writes went on.
       The test read its completion only after its 20,000 writes, which made
       the command look as if it waited for them, and it now polls the
       completion beside the writes.
     - ``lock_recopy_bound`` on both variants, seeds 1 to 3; lock unit test
       ``test_copy_line``; the ``never_clean_when_written`` assertion of the
       lock checker and the ``dirty`` proof of ``make formal-lock``, both
       with a line counted as copied only after a claim with no write to that
       line in flight; fault 6 of the copy protocol model
   * - DR-70
     - A pool grow under writes. Walker frame compacts in their final pass
       hold host writes but were not counted among the four walker
       migrations of HIC-MIG-11 that may hold requests, so up to eight could
       hold at once (in a first grow on N, 51 of 208 frame compacts ran a
       third pass). Found by reading the code.
     - major
     - The commit that can start a walker frame compact's final pass first
       takes one of the four places, round robin among waiting commits and
       ahead of new walker moves that hold requests. The wait is added to
       the bound of HIC-MIG-14.
     - ``walker_hold_cap`` assertion of the migration checker, in every
       top-level test; ``resize_grow``, ``compact``,
       ``lock_grow_redirected`` and ``lock_grow_early_promote`` on both
       variants. The assertion was not run against the RTL before the fix.
   * - DR-71
     - ``make synth UNIT=hic_lock`` at the slow corner. A host line in the
       dispatch stage reads the failed and expired flags of its tag over all
       192 held-request slots, decides a promote start and wins the start
       arbitration. The action context of the lane then waits on that
       decision, so the release it carries is decoded late and wakes the
       requests held on the entry through a context match over every tag.
       The path from ``dp_tag`` into the wake bits missed 3.0 ns by 981 ps,
       and the path from ``dp_tag`` to ``fd_pop`` by 312 ps. Once those were
       cut, the line state view and the lane's action context made about
       3,000 registers of the table miss by up to 223 ps.
     - major
     - The flags are read in the compare stage by ``cq_tag`` and registered.
       A release or failure is decoded from the operation's own ``dp_ctx``
       and registered per lane, so held requests wake one cycle after the
       release. The lane chooses its action context from the operation, the
       registered compare result and the spare entry, and the fields of an
       install before the arbitration. ``fd_pop`` is taken from the start
       requests, the frame page sums are formed outside the lane, and the
       line state view selects the row before the line. The
       forwarding of DR-01 is unchanged, because installs and releases still
       act in the dispatch stage and are folded into the compare result, and
       the pipeline model already lets a held request replay at any time
       after the release.
     - ``make synth UNIT=hic_lock`` (Hualpen-IMC Timing, Section 4); the lock
       checker rules ``host_tag_from_compare``, ``flag_failed_of_tag``,
       ``flag_expired_of_tag`` and ``release_on_op_entry`` in every top-level
       test; ``make test-lock``, ``make formal-lock`` and the ``lock_*``
       tests on both variants
   * - DR-72
     - ``make synth UNIT=hic_alloc`` at the slow corner. ``aq_ready`` took the
       answer of the pending request, whose empty check compares the refill
       hint with the pool's end line, and the free frame count took a frame
       taken by the bitmap engine after the engine's index add and bound
       checks and then added its own sums.
     - minor
     - A request is accepted only into an empty request register, so a new
       request is taken at most every second cycle, which is far above the
       rate of migrations. The count is formed for both cases and the take
       only selects one.
     - ``make synth UNIT=hic_alloc`` (Hualpen-IMC Timing, Section 5);
       ``make test-alloc`` and ``make formal-alloc``; ``alloc_timeout`` on
       both variants
   * - DR-75
     - A 25% RESIZE shrink of 2,048 pages under random bursts of one to
       eight beats, 40% of them spread over every page, while
       ``PROMOTE_TH`` is 8 and only promotion is enabled, so most reads of
       compressed pages are served by decompress-only jobs. The shrink
       completes OK, moving 63 to 83 pages, but it takes about 155,000 to
       160,000 cycles on N and 62,000 to 77,000 on F (seeds 1 to 3), while
       every other walk of the same runs (COMPACT, RANGE_DISABLE, a grow and
       a second shrink) takes 10,000 to 20,000 cycles. No rule bounds the
       time of a walk, and no host request or started migration broke a
       rule.
     - minor
     - Fixed with DR-125. An evacuate's commit waited for the chunk record
       of the previous evacuate of its context, which waited for grace
       periods of every demand access (up to 7,678 cycles under these
       bursts) while the evacuate held one of the four places of
       HIC-MIG-11. Records now leave their context for a grace queue, so no
       commit waits for them. On N the first shrink moves 167 to 189 pages
       in 37,745 to 42,050 cycles (4.0 to 5.0 pages per 1,000 cycles), where
       the RTL before the fix moved 116 to 131 pages in 86,675 to 93,290
       cycles (1.3 to 1.4) in the same testbench. On F it moves 83 to 91
       pages in 21,540 to 24,760 cycles (3.6 to 3.9), against 68 to 83
       pages in 37,955 to 46,390 cycles (1.8 to 1.9) before the fix.
     - ``cmd_under_traffic`` on both variants, seeds 1 to 3, which reports
       ``MEASURE walk_rate_shrink``
   * - DR-88
     - Variant F. A RANGE_DISABLE of 128 of 1,024 pages runs under random
       bursts over every tier while, with the reset policy, reads of most
       compressed pages start demand promotes. About 30,000 to 40,000 cycles
       after the push, five walker migrations hold host requests, one more
       than HIC-MIG-11 allows (``walker_hold_cap`` of the migration
       checker): for 295 cycles in a disable that follows a reset in mid
       walk, and for over 1,000 cycles in a disable pushed right after
       bring-up. Every read, completion and table check of the first run
       passes.
     - minor
     - A fault of the checker, not of the design. A far promote started from
       a heat candidate can take a context that last ran a walker move, and
       the checker kept the context's walker mark, so the promote counted as
       a fifth holding walker move. The checker now clears the mark when a
       heat far promote starts, as it already did for a heat demote. Both
       runs pass with no assertion error.
     - ``random_reset_mig`` on F, seed 1, and ``random_mig`` on F, seed 3
   * - DR-91
     - Variant F, ``random_reset_mig`` seed 3 on the merged design. A
       RANGE_DISABLE pushed right after bring-up walks for about 39,600
       cycles while reads of most compressed pages start demand promotes.
       The quiet point after it counts 197 promotes and no demote in 40,425
       cycles of active policy. Walker moves and demotes share the reserve
       of lock entries of HIC-MIG-11, so while the walker holds its eight
       moves and demand promotes are at their cap no entry is left for a
       demote. The seed passed before the lock entry sharing of DR-78.
     - major
     - Fixed as DR-102 and DR-103.
     - ``random_reset_mig`` seed 3
   * - DR-92
     - Default sizes, block enabled, tables loaded directly. One line is
       written to each of 17 zero pages in 17 metadata sets, and DRAM then
       answers SLVERR to every write of their table lines. FLUSH pins 16
       entries, which fill the write-back buffer, and its step for the 17th
       dirty way waits for a free buffer entry in the retry slot of its bank
       for as long as DRAM keeps failing. No completion comes in 120,000
       cycles and no later command starts. The reduced block (``MC_WBUF``
       4) hangs in the same way with 5 entries. An INIT step, a miss with
       a dirty victim and a COMMIT with a dirty victim waited in the same way.
     - major
     - While every buffer entry is pinned, a FLUSH or INIT step that needs
       one ends its command with status ERROR and leaves the entry dirty, a
       miss whose victims are all dirty answers PINNED, and a dirty copy
       with a double error dispatches as UNCORR without being marked
       (HIC-MD-06, HIC-CMD-13).
     - ``wbuf_stuck`` of ``make test-mcache``, at the default sizes and at
       the cache sizes of the reduced block
   * - DR-93
     - Reduced block (``MC_SETS`` 32, ``MC_MSHRS`` 4, ``MC_WBUF`` 4), nine
       single-line writes to zero pages of one metadata set. The COMMIT of
       one promote misses and fills the only clean way of the set. When that
       fill is written, the COMMIT of another promote, which waited in the
       retry slot for a handler or a buffer entry for its dirty victim,
       replays first and takes the clean way as its victim, and the first
       COMMIT then does the same to it. The two pages are read in turn every
       50 cycles for ever and ``STATUS.IDLE`` never returns to 1.
     - major
     - A written fill is kept out of the victim choice until a host line,
       ACQUIRE or COMMIT of its page hits it, for 1,024 to 2,047 cycles
       (HIC-MD-07). An operation that finds its set pinned except for
       protected ways answers PINNED instead of holding the retry slot.
       A waiter held for longer than the protection, for example behind
       an operation that waits over 1,024 cycles for a buffer entry, can
       still find its fill evicted once.
     - ``fill_protect`` of ``make test-mcache``, seeds 1 and 2, at the
       default sizes and at the cache sizes of the reduced block; the
       top-level case was not run
   * - DR-89
     - Variant F timed from its unit netlists at the slow corner, with four
       units left out. The frame head of ``hic_alloc`` was read from its
       cache by the read pointer and checked against the frame pool bounds,
       and ``hic_lock`` decided a promote start from it in the dispatch stage
       and woke held requests from that decision. The path through 30 cells
       of ``hic_alloc`` and 50 of ``hic_lock`` into the wake bits of
       ``hic_lock_hold`` missed 3.0 ns by 497 ps, although each unit met
       its own run, because each run gave the other unit's half a 900 ps
       port budget.
     - major
     - ``hic_alloc`` offers the head from registers. An offer is registered
       only in a cycle in which the head is not popped and neither a bound
       nor a geometry input moves, so the offered frame is still the head
       when it is taken. After a take the next frame is offered one cycle
       later, so a second demand promote in the next cycle waits one cycle
       for its frame.
     - ``make sta-top VARIANT=f`` (Hualpen-IMC Timing, Section 3), where
       ``fd_valid`` and ``fd_frame`` leave ``hic_alloc`` from flops; the
       ``demand_is_head`` assertion of the allocator checker; ``make
       test-alloc``, ``make formal-alloc``; ``promote_read``,
       ``promote_write``, ``lock_burst_comp_promote`` and
       ``lock_promote_partial_write`` on both variants
   * - DR-90
     - ``make synth-top VARIANT=f`` at the slow corner. A read line from a
       master port (900 ps input budget) was routed by ``hic_arb``, whose
       lane valid waited for the compare of the two ports' return IDs, and
       ``hic_port`` started its burst from the return lane, released the
       burst from its ID list and read the list for the next head in the
       same cycle. 709 endpoints of ``hic_port`` missed 3.0 ns, the worst
       (``head_of_id``) by 332 ps, although each unit met its own run.
     - major
     - The lane valid of ``hic_arb`` is the OR of the two returns, because
       one of two ports that return to one lane always passes, and the slot
       select is formed apart from the data select. ``hic_port`` releases a
       finished burst from its ID list one cycle after its last beat and
       shows the list heads with the release applied, so the heads and the
       response order are unchanged. The burst's entry is not reused until
       the release is done. No cycle of the read latency changes.
     - ``make synth-top VARIANT=f`` (Hualpen-IMC Timing, Section 3);
       ``rd0_release_done`` and ``rd1_release_done`` and the response order
       rules of the port checker; ``make test-port-rd`` and ``make
       test-arb-mig``; ``latency``, ``throughput``, ``id_order``,
       ``outstanding``, ``hazard`` and ``random`` on both variants
   * - DR-76
     - FAR_DRAIN under the traffic of HIC-PRF-04 with DR-64 to DR-67 fixed
       (F seeds 1 to 3). At bring-up 2,560 frames are free, the drain needs
       1,536 and ``FRAME_LOW_WM`` is 64, so 960 are left for demand promotes.
       Nothing is demoted, and demand promotes of compressed and zero pages,
       by reads and writes, took about 3.1 frames per 1,000 cycles on seed
       1, so the free frames reached the watermark first and the drain ended
       NO_SPACE after 1,473 to 1,523 pages, although it had frames for every
       far page at its start. A read promote is optional, because the read
       can be served by a decompress-only job.
     - major
     - While ``STATUS.FAR`` is 2, a read of a compressed page starts no
       promote and is served by a decompress-only job (HIC-PG-04,
       HIC-CMD-11). Writes still promote, and heat promotes of far pages
       still start. A reserve of ``FRAME_LOW_WM`` plus the far pages left
       was considered instead. It lets reads promote until the margin is
       spent, after which every write promote takes a frame that the drain
       needs, so at the rates above it would still end a few pages short.
       That estimate comes from the figures above and was not run. The
       drain now promotes every far page on seeds 1 to 3, at 5.31 to 5.37
       pages per 1,000 cycles, with longest host waits of 1,732 to 1,758
       cycles. Demand promotes took 592 frames in the 344,111 cycles of
       seed 1, with reads promoting only before and after the drain.
     - ``reconfig_bound_drain`` on F seeds 1 to 3 (seed 1 in ``make
       test``), ``reconfig_bound`` (F seed 1, where the drain follows the
       shrink and the range disable and moves 5.41 pages per 1,000 cycles),
       ``far_drain_read_job``, ``make test-lock`` (drain job), the
       ``read_start_in_drain`` assertion of the lock checker
   * - DR-77
     - ``random_mig_sched``, seed 1 of both variants. Random bursts over all
       8,192 pages with 40% writes and ``PROMOTE_TH`` 0 run beside the
       first command (a RESIZE shrink on N, COMPACT on F), which had not
       completed after 400,000 cycles. In every sample all 32 contexts were
       busy and all 32 had a free record waiting, and 10 to 29 of them sat
       at their commit. A context's next commit waited until its previous
       record had entered the eight-record free queue, where each record
       waited for two grace periods of about 1,300 cycles, so about seven
       frees left per two grace periods and every commit waited for the
       frees of other pages (the coupling of DR-68).
     - critical
     - A record waits for its grace period in the record RAM, against a
       stamp kept by its own context, and enters the free queue only when
       ripe, so the queue drains at the allocator's rate. A commit waits at
       most for its own context's previous record. Found with a monitor of
       the command sequencer, walker and contexts in a run of the test.
     - ``random_mig_sched`` on both variants (pending);
       ``reconfig_bound_resize`` on N seeds 1 to 5 and F seed 1; the
       ``free_after_grace`` assertion of the migration checker, which counts
       the grace periods itself; ``make test-mig``
   * - DR-78
     - The run of DR-77. Demand promotes took every lock entry that came
       free, so the free count never rose above the eight of
       ``LOCK_RESERVE``. The walker's next move waited with ``ms_ready``
       low from cycle 45,510 to the end of the run (5 pages moved), no
       demote started, and the free frames fell from 2,033 to 987 on N.
     - critical
     - The two sides share the lock entries (HIC-MIG-11). A walker move or
       demote also starts while background migrations hold fewer than
       ``LOCK_RESERVE`` entries and one is idle, and while such work waits, a
       demand promote starts only while demand promotes hold fewer than
       ``LOCK_ENTRIES - LOCK_RESERVE``. A refused read is served by a
       decompress-only job and a refused write waits as for a frame
       (HIC-PG-05). With DR-77 and this change the N shrink moved 505 pages
       and completed after 374,557 cycles and the F COMPACT moved 303 pages
       in 335,777 cycles, on seed 1.
     - ``random_mig_sched`` on both variants (pending); the
       ``start_on_idle`` assertion of the migration checker. Its
       ``acquire_unlocked`` assertion caught a first form of the start rule
       that read the registered idle count below the reserve
   * - DR-79
     - The runs of DR-78. Grace periods took about 3,700 cycles while the
       bursts ran, so a demote, which waits for a grace period after its
       lock and frees its frame two grace periods after its commit, kept its
       lock entry for over 10,000 cycles. Demand promotes of written zero and
       compressed pages took frames faster than demotion returned them, the
       free frames fell to 0 on both variants, the RANGE_DISABLE and the
       RESIZE grow ended NO_SPACE (HIC-MIG-12), and writes waited for a frame
       until the bursts stopped. The walks moved one page per 740 cycles (N
       shrink, 505 pages) and per 1,110 cycles (F COMPACT, 303 pages).
     - major
     - The grace periods were stretched by reads served by the
       decompressors, and frames now wait only for the accesses that reach
       frames (DR-109). A walker move refused a frame pauses the walk and
       starts frame recovery rather than ending it (DR-108). Before these
       changes, on seed 1 of both variants every command completed, both
       quiescent checks passed and every write completed OKAY, but the
       longest read waited 67,136 cycles on F.
     - ``random_mig_sched`` on both variants (pending)
   * - DR-80
     - The runs of DR-78, after the reset. The four walker promotes of a
       RANGE_DISABLE of 64 pages stayed in their copy for over 100,000
       cycles each under the bursts, and the walk moved 7 pages in 270,000
       cycles (N seed 1) before it ended NO_SPACE with 11. A walker promote
       holds no host request until one reaches its page, so its
       decompressor job is a background job, which HIC-ENG-12 offers only
       while two engines are free, and demand decompress jobs were many
       under these bursts.
     - major
     - The job start rule was the cause. A directed run of the same meeting
       held a walker promote for over 128,000 cycles with its job never
       started, and background starts now take the turns of DR-23 (DR-105).
     - ``mig_bg_decomp_starve`` TC-HIC-159; ``random_mig_sched`` on both
       variants (pending, not run with the fix)
   * - DR-108
     - FAR_DRAIN under the traffic of HIC-PRF-04 (F, one run in 16). Host
       writes to zero and compressed pages took the free frames to 28,
       below ``FRAME_LOW_WM`` of 64, while far promotes of the drain had
       started. The first such promote to ask for its frame was refused at
       the reserve, its context ended the move with NO_SPACE and the walker
       ended the whole walk on it, after 1,535 of 1,536 pages, without the
       pause of HIC-MIG-12. With ``POLICY_EN.DEMOTE`` off nothing returned
       frames, so a pause alone would have ended NO_SPACE at its fourth
       epoch tick.
     - major
     - A walker move refused a frame is released with its page unchanged
       and sent back to the walker as skipped, ahead of the table's moves,
       so the walker pauses on it. A pause starts frame recovery, in which
       the heat sweep and demote starts run whatever ``POLICY_EN.DEMOTE``
       holds, without the budget, until the free count reaches
       ``FRAME_HIGH_WM``. HIC-MIG-12 lists the two cases that end a command
       with NO_SPACE. The sweep reads the DRAM copy of the table, so pages
       made near by a promote are found only after their entry is written
       back.
     - ``far_drain_frame_reserve`` (F: completed NO_SPACE with 0 of 48
       pages moved before the change); ``reconfig_bound_drain`` and
       ``far_drain`` on F seed 1; ``test-cmd`` (frame recovery while paused)
   * - DR-109
     - The runs of DR-79. A grace period ends when every demand access
       dispatched before it has completed, and reads served by the
       decompressors (the triggering read of a promote and decompress-only
       reads) wait for an engine, which under bursts of compressed reads
       takes thousands of cycles. Every demote waited for two such periods
       after its lock and two after its commit before its frame was free.
     - major
     - ``hic_lock`` runs a second grace period that counts only the accesses
       that reach a frame or far frame (near, far and redirected), which
       the DRAM and far latencies bound. Copies from a frame and frees of
       frames and far frames wait for it, and frees of chunks, which the
       decompressor reads reach, still wait for the period of every access
       (HIC-MIG-03, HIC-MIG-14).
     - ``test-lock`` (a decompress-only read holds the first period and not
       the second); the ``free_after_grace`` assertion, which counts each
       record's own period; ``random_mig_sched`` F seed 1 (pending)
   * - DR-100
     - COMPACT of chunks 0 to 1,023 at the reduced sizes of Section 2.6 of
       the interface specification, under random bursts on both ports. A
       walker move presented its ACQUIRE to a bank that kept ``mo_ready``
       low for 1,636 cycles. Meanwhile a demand promote was given the same
       context, because ``hic_lock`` offered the lowest entry holding no
       lock, and it committed. The bank then took the stale ACQUIRE and
       locked the walker's page for an idle context, so no commit or release
       followed and host requests to the page were held for good.
     - critical
     - ``hic_mig`` reports its contexts that are not idle (``ctx_active``),
       and ``hic_lock`` offers a demand promote only an entry that holds no
       lock and whose context is idle (HIC-MIG-11). A COMMIT or RELEASE is
       issued only by a context that holds its lock, so it cannot outlive
       its context's life in the same way. The migration checker asserts
       that a promote never takes a context with an ACQUIRE presented or in
       flight (``promote_not_acquiring``).
     - ``acquire_reuse`` in ``make test-mig`` (page 0x10 left locked and the
       RANGE_DISABLE never completed before the fix); the spare choice in
       ``make test-lock``; ``compact``, ``random_mig``,
       ``random_reset_mig``, ``range_disable``, ``lock_burst_comp_promote``,
       ``cmd_under_traffic`` and ``random_mig_sched`` on both variants
   * - DR-101
     - ``compact`` on N seed 1 with the fix of DR-100 on an earlier state
       of the design. During the COMPACT of the whole pool every chunk is
       excluded from hand-out, and a chunk request of a compact move waited
       over 20,000 cycles (``answered_within_bound``). The refill scan of
       the chunk bitmap never reached its last line, because every chunk
       freed by a demand promote moved the hint back to its line although
       no refill could take it, and the frees came faster than one scan.
     - major
     - A free of a chunk inside the exclusion leaves the hint alone, and the
       end of the exclusion moves the hint back to its first line, so an
       excluded pool answers a chunk request with ``ar_ok`` low within one
       scan.
     - ``exclude_free`` in ``make test-alloc`` (the request stayed
       unanswered for 20,000 cycles of frees before the fix); ``make
       formal-alloc``; ``compact`` on N seeds 1 to 3
   * - DR-84
     - ``make synth UNIT=hic_lock`` maps the unit to 297,909 cells, about
       twice the aim of 150,000 a unit. The hold block keeps a 32-bit
       allocation deadline for each of the 192 tags (6,144 flops) and
       compares all of them with the cycle counter every cycle. The job and
       far line queues keep eight entries of 270 and 77 bits a lane in
       flops. Each of the four lanes selects a 128-bit line state row out of
       32 entries, and every row decodes the redirect and dirty marks of all
       four lanes.
     - minor
     - Each deadline is kept whole in a register file of its lane and read
       by a sweep of one tag a cycle. A tag within 256 cycles of its
       deadline compares only its low eight bits, and it expires in the same
       cycle as before. The lane queues are register files. Each entry
       registers the line of the request that hit it from ``cq_line``, so
       the view and the host marks select one line per entry. Held contexts
       are gathered over four cycles. The arbiters take the prefix of the
       grant from the prefix it came from.
     - ``make synth UNIT=hic_lock`` (Hualpen-IMC Timing, Section 4.1); the
       lock checker rules ``deadline_exact``, ``armed_park_lane``,
       ``line_marks_on_hit``, ``host_line_from_compare`` and
       ``merge_rules`` in every top-level test; ``make test-lock``
       with a time-out longer than one sweep; ``make formal-lock``, whose
       dirty proof now takes the line of a host write from the compare
       stage; the ``lock_*`` tests on both variants
   * - DR-85
     - A write held for a frame answers SLVERR some cycles before
       ``ALLOC_TIMEOUT`` has passed. The frame wait rule of the hold checker
       bounds a wait only from above (``ALLOC_TIMEOUT + 16``), so an early
       expiry passes every check. Found by reading the checker.
     - minor
     - The hold checker keeps a full-width copy of every deadline and
       asserts that an armed tag expires exactly in its cycle, unless a
       dispatch clears it first. No early expiry was seen in the design
       before or after the change of DR-84.
     - ``deadline_exact`` in ``make test-lock`` and every top-level test. A
       deliberately late near bit was caught by it and by the frame wait
       rule in ``make test-lock``.
   * - DR-104
     - An INCR read of 64 lines of a compressed page, served by
       decompress-only jobs with promotion off or no frame free. A job held
       four request slots, so the read opened a job for every four lines,
       each of which read and decoded the whole block. The chunk lines of a
       block of 37 lines were read 592 times, a WRAP read of 16 lines read
       its block four times, and a malformed block wrote 16
       ``HIC_EC_MALFORMED`` records for the one read, enough to fill the log
       (HIC-MIG-10, HIC-ERR-05).
     - major
     - ``hic_mig_dj`` keeps its requests by host read tag, each with its
       job and line, so a job takes any number of lines and every line of a
       read joins the job its first line opened. Every way into a
       decompress-only job (a read that falls back from a promote, a read
       during a far drain, a read after a frame wait) goes through it. The
       migration checker asserts that a tag is never accepted twice.
     - ``dj_read_burst`` TC-HIC-158 (each good chunk line read once, the
       malformed block twice with one record), ``mig dj_burst`` unit test
   * - DR-105
     - The runs of DR-80, and a RANGE_DISABLE of 64 compressed pages while
       single-line reads of other compressed pages keep decompress-only jobs
       waiting. The copier loaded a background job into the decompressor's
       start register only while two engines were free, which never happens
       while an urgent job is always waiting to take the engine that frees,
       so the turn of DR-23 was never offered. A walker promote held its lock
       for over 128,000 cycles with its job never started.
     - major
     - Decompressor job starts take the turns of DR-23 with the background
       group asking whether or not two engines are free. A background job
       loaded on its turn is offered as a demand job and takes the next free
       engine. With no urgent job asking, the two-engine rule still keeps a
       background job from waiting in the register. HIC-MIG-14 adds the
       start wait ``E`` and states the bound of every migration kind, and
       the copier checker asserts that the background group never sees more
       than three urgent loads in a row while it asks.
     - ``mig_bg_decomp_starve`` TC-HIC-159, ``background_start_turn`` of
       the copier task checker in every top-level test
   * - DR-112
     - The bound of HIC-MIG-14 was derived on paper and no check timed a
       lock. With the ``hold_bounded`` assertion of the migration checker,
       which times every lock from its ACQUIRE or promote start to its
       commit or release against the bound of its kind, variant N fails on
       ``random_mig`` seeds 2 and 3, ``random_reset_mig`` seeds 2 and 3 and
       ``random_mig_sched`` seed 1. In each, walker promotes of a
       RANGE_DISABLE (kind 0) under random bursts with demand promotes hold
       their locks past 29,206 cycles, one to four pages a run. Variant F
       passed the same seeds of ``random_mig`` and ``random_reset_mig``
       (seed 3 of ``random_reset_mig`` fails DR-91 first).
     - major
     - The assertion stays, with the figures of the specification as
       checker parameters (one pass 29,206, copy 87,300, demote 153,600, a
       walker frame compact or far promote 116,506 in N and 203,806 in F).
       The lock count restarts at a commit refused PINNED (HIC-MD-10). The
       failing runs show the starvation of DR-80, and the fix of DR-80
       closes them.
     - ``hold_bounded`` in every top-level test; ``random_mig`` seeds 2 and
       3 and ``random_reset_mig`` seed 2 (pending), ``random_mig_sched``
       (pending)
   * - DR-113
     - Five tests reported read waits with no bound stated:
       ``lock_burst_comp_promote`` (4,871 cycles), ``far_drain_read_job``
       (7,250), ``cmd_under_traffic`` (5,886), ``resize_shrink`` (6,716)
       and ``resize_grow`` (3,940). The waits also counted cycles in which
       the host held ``RREADY`` low.
     - minor
     - HIC-MIG-15 bounds a read outside the conditions of HIC-PRF-04 by its
       frame wait, its hold behind a one-pass migration, an urgent pass and
       its own decompressor job, and gives the figure of each traffic
       condition. The testbench leaves out the cycles in which the host
       withholds ``RREADY`` or ``BREADY`` from a valid response of the port.
       Each test fails above its bound and reports ``MEASURE
       max_read_wait``. A held write is bounded only through
       ``ALLOC_TIMEOUT``, which these tests raise, so writes are reported
       and not judged.
     - ``lock_burst_comp_promote``, ``far_drain_read_job``,
       ``cmd_under_traffic``, ``resize_shrink``, ``resize_grow`` and
       ``random_mig_sched`` on both variants
   * - DR-114
     - No test showed a walker frame compact waiting for one of the four
       hold places of HIC-MIG-11 before its final pass (DR-70).
     - minor
     - ``walker_hold_wait`` frame compacts 20 pages in a grow while three
       writers a page keep writes in flight (DR-161). The migration checker
       counts a wait when the commit that can start a final pass is issued
       within 8 cycles of a place leaving after the context saw all four
       places taken, so a count is evidence of a wait and not a measurement
       of it.
       ``walker_hold_place`` (a grow) and ``walker_hold_wait_far`` (a
       FAR_DRAIN) show the wait at the ports. The DRAM model withholds
       the responses to the third copies of lines, which only a final pass
       makes, so four moves keep their places for 4,000 cycles, and every
       other move that has had a commit cancelled must keep serving writes
       at its source without committing or starting a final pass until the
       responses are given. Over seeds 1 to 3 of both variants three or
       four moves waited in each run, the longest 4,437 cycles against
       ``W``.
     - ``walker_hold_place`` on both variants, ``walker_hold_wait_far`` on
       F, ``walker_hold_wait`` on both variants, with
       ``walker_hold_cap`` and ``hold_bounded`` active
   * - DR-118
     - ``rst_n`` drove the synchronous reset and the port gates of every unit
       as one net from the chip port. In the linked netlists of variant F,
       with four units as port-only models, it had 317 loads (174 fF) and
       took 559 ps after its 900 ps input budget, and the paths from it
       missed 3.0 ns by 713 ps with -1,566 ns of total negative slack. The
       timing runs had declared a false path from ``rst_n``, so no run
       showed it.
     - major
     - The false path is removed. Each unit takes its reset from a gate of
       its own in ``hic_core`` (``hic_reset``), which releases it one cycle
       after ``rst_n``. The net of ``rst_n`` has 24 loads, and the worst
       path from it misses by 216 ps, through ``rr_valid`` of ``hic_arb``
       into the read return of ``hic_port`` (Hualpen-IMC Timing, Section
       3.7). Not fixed further.
     - ``make synth-top VARIANT=f`` with ``TOP_BLACKBOX``; ``first_cycle``,
       ``disabled``, ``reset_mid``, ``reset_mid_drain``, ``reset_mid_mig``
       and ``random_reset_mig`` on both variants
   * - DR-102
     - The run of DR-91, traced. During the RANGE_DISABLE the walker
       presents its next move for the whole walk while its four holding
       moves are in flight, and a demote candidate was offered
       an entry only while no walker move was presented, so no demote
       started until the walk ended. With the walker at its eight moves and
       demand promotes at their cap, no entry was left for a demote either.
     - major
     - Demotion has one entry of its own (HIC-MIG-11). While a candidate
       waits and no demote is in flight, the demote takes the next free
       entry ahead of walker moves, within the 24 entries of the background
       side, and demand promotes keep one entry fewer. The counts of
       HIC-MIG-14 are unchanged.
     - ``demote_during_walk`` on both variants, which fails without the
       fix, and ``random_reset_mig`` seed 3 on both variants, which no
       longer fails without it, because its first quiet point now falls
       within 40,000 cycles of active policy.
   * - DR-103
     - Variant N, ``random_reset_mig`` seed 3 with the entry of DR-102
       alone. The quiet point after the RANGE_DISABLE counts 237 promotes
       and no page compressed in 41,582 cycles of active policy, and
       the test fails. The entry serves one demote at a time, and every
       other candidate still waited while the walker presented a move, which
       it did while its move waited for a hold place.
     - major
     - A walker move that waits for a hold place no longer holds back
       demote candidates (HIC-MIG-11). They start ahead of it under the
       usual entry rules, from one cycle after the wait is seen.
     - ``random_reset_mig`` seed 3 on both variants
   * - DR-120
     - The INCR read of 64 lines of DR-104 on an idle block of 36 chunk
       lines, with every near frame in use. Its line requests reach the
       decompress-only jobs in the order of the metadata banks, and line 0
       arrives after the job of line 27 has started but before it has sent
       a line. A running job took only a line above the next one it would
       produce, so line 0 opened a second job, both jobs read the 36 chunk
       lines, and a block with a zero match offset wrote two
       ``HIC_EC_MALFORMED`` records (HIC-PG-04, HIC-MIG-10). A request for
       the next line of a running job, and a line of a malformed block's
       first attempt requested before the retry produced it again, opened a
       job in the same way.
     - major
     - A running job takes every line from the next one it will produce. A
       request for the line on the decompressor output in the same cycle
       is put in the reply queue with that line, and a failing job end sets
       the next line back to 0 for the retry of HIC-MIG-08.
     - ``mig dj_join`` unit test TC-HIC-170, and ``dj_read_order``
       TC-HIC-175 on seeds 1 and 2 of both variants, whose reads a few
       hundred cycles after the enable ran two jobs on seven of eight
       seed and variant runs before the fix. ``dj_read_burst`` TC-HIC-158
       passes before and after it.
   * - DR-121
     - ``make synth UNIT=hic_mig`` after DR-104: every decompressor output
       line was compared with the 128 request tags, and a 128-wide prefix
       and a priority encoder decided ``xo_ready`` in the same cycle. The
       unit missed 3.0 ns by 919 ps from ``xo_line`` to ``xo_ready``, and
       ``hic_mig_dj`` alone missed by 762 ps on that path, by 188 ps from
       ``xo_line`` into the forward FIFO and by 68 ps on the drain search
       into ``tag_valid``.
     - major
     - The forward FIFO is a two-slot reply queue whose slots hold a line
       and the vector of tags it answers, so the tag search ends at the slot
       write and ``xo_ready`` is the free-slot flag. A draining job moves
       all its tags into one slot. A line is offered on ``fr_*`` in the
       cycle after it leaves the decompressor, so no cycle is added.
       Figures in Hualpen-IMC Timing, Section 5.4.
     - ``make synth UNIT=hic_mig_dj``, ``make synth UNIT=hic_mig``; ``make
       test-mig``
   * - DR-122
     - Linked netlists of both variants with the reply queue of DR-121,
       whose lowest tag was encoded from the head slot: the 128-wide prefix
       and priority encoder ran from ``u_dj.fq_tags_reg`` through ``fr_tag``
       into the read completion lanes of ``hic_port`` and missed 3.0 ns by
       462 ps (N) and 473 ps (F). The unit runs gave the path more than
       400 ps against the output budget.
     - major
     - Each slot holds the index of its lowest tag, encoded by a tree of
       pairs when the slot is written, so ``fr_tag`` leaves ``hic_mig_dj``
       from a register. A take loads the index of the head's next tag and a
       pop that of the second slot, so one tag still leaves a cycle and no
       cycle is added to a forwarded line. Figures in Hualpen-IMC Timing,
       Section 5.4.
     - ``make synth UNIT=hic_mig_dj``, ``make synth UNIT=hic_mig``; ``make
       test-mig`` with the checker's ``fv_head_lowest``; ``dj_read_order``,
       ``dj_read_burst``, ``promote_read``, ``latency`` on both variants.
       The linked netlists were not timed again.
   * - DR-125
     - 400 pages (10% near, 60% compressed, 30% zero), the DRAM model at a
       fixed 100 cycles, a RANGE_DISABLE of pages 300 to 399 and one
       single-beat read or write of every compressed and zero page on both
       ports. A context commits a demand promote of a compressed page, and
       its chunk record waits for two grace periods of every demand access,
       each over 13,000 cycles because reads waiting for decompressor jobs
       count in them. Five cycles later a host write starts a zero-page
       promote in the same context, which looked idle, and its commit waits
       for that record, so the lock is held 31,003 cycles against the
       29,206 of HIC-MIG-14. Reads held behind such promotes waited up to
       61,733 cycles on the reduced block.
     - major
     - A free record leaves its context as soon as the migration ends, to
       the return queue when its grace period is over and otherwise to a
       grace queue of 32 records for its class with its stamp. A context
       keeps its record only while that queue is full, and is then neither
       idle nor a spare entry for demand promotes (HIC-MIG-03, HIC-MIG-11).
       No commit or release waits for an earlier record, and no lock time
       holds a grace period of chunks. The migration checker asserts that
       a commit and a demand promote start never find a record pending, and
       follows every record through the grace queues to its return.
     - ``mig_record_wait`` (unit test), which fails without the fix;
       ``promote_load_grace`` on seeds 1 to 4 of both variants, with
       zero-page promotes holding their lock at most 4,082 cycles (16,138
       before the fix); ``cmd_under_traffic`` seeds 1 to 3 (DR-75)
   * - DR-126
     - HIC-MIG-15 took the start of a read's decompressor job within one
       urgent pass (12,468 cycles at a latency of 90), while HIC-MIG-14
       gives the urgent group's start wait as up to 528,470 cycles for 64
       jobs on four engines. A read whose job waited longer than one pass
       for its engine broke HIC-MIG-15 and no rule of HIC-MIG-14.
     - minor
     - HIC-MIG-15 adds the start wait ``D`` of HIC-MIG-14 to a read's bound
       and shows that a read held by a compressed promote stays within it.
       The bound table, the verification plan and the testbench's bound
       functions follow it. No RTL change.
     - ``lock_burst_comp_promote``, ``resize_shrink``, ``cmd_under_traffic``
       and ``random_mig_sched`` on both variants
   * - DR-130
     - The runs of DR-79 on the fixes of DR-108 and DR-109. During a walk's
       frame recovery, reads of compressed pages still promoted whenever the
       head of the frame pool held a frame, so frames that demotion freed
       could go to demand promotes ahead of the paused walk, which needs
       more than ``FRAME_LOW_WM`` of them. The specification gave no state
       from which a NO_SPACE for want of frames could be predicted, and its
       margin left out the frees waiting in the allocator's free queue.
     - major
     - While a walk recovers frames, reads of compressed pages start no
       promote and reads parked for a frame are released to decompress-only
       jobs (HIC-PG-04), so recovered frames go only to the walk and to
       writes, which are still served first. HIC-MIG-12 states both NO_SPACE
       cases from a quiet point: for want of frames only when the free
       frames there, less one for every page that can have taken a frame
       since, are at most ``FRAME_LOW_WM + 73``. The migration checker
       asserts that no read promote starts once recovery has run for 16
       cycles. A walk stays paused, and can end NO_SPACE, while writes to
       compressed and zero pages take frames as fast as demotion frees them.
     - ``random_mig_sched_full`` N seed 1 (passes, with two RANGE_DISABLE
       commands and a grow ending NO_SPACE, each predicted). A run of the
       same test with the change and one without it, on N seed 1 of an
       earlier form, went cycle for cycle alike, most likely because
       recovery there ran with no frame free, when no read can promote. A copy without the change
       (planted, F seed 1) passed with ``no_read_promote_in_recovery``
       silent, so no run yet drives that rule into its error path.
       ``frame_shortage`` N seed 1 passes (a RANGE_DISABLE of 200 pages
       moves 160 and a grow none, both ending NO_SPACE as predicted).
   * - DR-131
     - ``frame_shortage`` N seed 1, in a first form with demotion off. A
       RESIZE grow ends NO_SPACE and keeps its fence (HIC-CMD-08), writes to
       zero and compressed pages take the frames left above it, and nothing
       frees a frame again. The writes are held until ``ALLOC_TIMEOUT``
       (1,000,000 in the test, HIC-PG-05), and reads of other pages stay
       pending behind them with the port taking no AR for over 20,000
       cycles.
     - major
     - The reads did not wait for frames but for the port. A read of a line
       that a held write covers waited for it in the hazard table, at the
       head of the in-order queue of its read channel, so every later read of
       the port waited behind it and the queue filled. A burst that waits for
       an older burst to its lines now takes one of 8 hazard places of its
       channel and later bursts of other IDs pass it (HIC-ORD-11, which also
       states the bound of a read that meets a held write and of one that
       finds every place taken). The held writes still follow HIC-PG-05, and
       a failed grow keeps its frames out of the frame pool until a later
       RESIZE ends OK.
     - TC-HIC-220, ``make test-port-rd`` (``hazard``, failed before the
       change with reads of other IDs answered after 7,596 cycles),
       ``read_behind_held_write`` TC-HIC-235 (near reads answered within
       641 cycles, 19,960 before), ``frame_shortage``
   * - DR-165
     - ``read_behind_held_write`` N seed 1. Every frame is held by a near
       page and demotion is off. Eight single-line writes to zero and
       compressed pages on port 0 are held for a frame, and one read on each
       port of a line that a held write reaches waits for it (HIC-ORD-01).
       Each port then takes four more AR and none for about 19,450 cycles,
       until the held writes time out, and reads of near pages on both
       ports are answered 19,608 to 19,960 cycles after they are offered.
       Without the two same-line reads every near read is answered within
       586 cycles.
     - major
     - Fixed with DR-131 (hazard places, HIC-ORD-11).
     - ``read_behind_held_write`` on both variants
   * - DR-166
     - ``frame_shortage`` N seed 1. The table check of the mark after a
       RANGE_DISABLE that ended NO_SPACE finds 8 chunks and 8 frames used in
       the bitmaps and named by no page. The test kept background demotion
       on through the mark, so the FLUSH did not complete on an idle block
       and HIC-MEM-05 did not apply.
     - minor
     - Each mark turns demotion off before the FLUSH and the check and
       turns it back on after them.
     - ``frame_shortage`` seeds 1 to 3 of both variants (built)
   * - DR-167
     - ``lock_fenced_promote_write`` accepted NO_SPACE from its RESIZE grow
       on any run, so a grow that ended NO_SPACE with frames to spare
       would pass.
     - minor
     - The model takes the table at bring-up as its space mark and accepts
       NO_SPACE only where the worst case of HIC-MIG-12 runs out. The other
       tests that accept NO_SPACE from a RESIZE or RANGE_DISABLE either have
       the model judge it (``random_mig_sched``, ``random_mig_sched_full``,
       ``frame_shortage``) or force it (``resize_fail`` shrinks to 0 chunks,
       ``range_disable`` sets ``FRAME_LOW_WM`` above every frame count). The
       model has no prediction for COMPACT, whose NO_SPACE
       ``random_mig_sched`` accepts unjudged.
     - ``lock_fenced_promote_write`` on both variants, seed 1 (passes; the
       first promote takes the top frame, so the grow fences every frame
       and its NO_SPACE is predicted)
   * - DR-160
     - ``held_line_writes`` on both variants, seeds 1 to 3. While a frame compact in its
       final pass holds host writes, two writes to one line of its page are
       sent on port 1. Every later write of port 1 to eight near pages that
       no migration holds is answered only after those two, about 8,100
       cycles later, when the DRAM model gives the final pass its
       responses. Reads on both ports and writes on port 0, which also
       holds single writes of pages in a final pass, are answered within
       4,000 cycles. The specification does not say whether a request to
       another page may wait behind a held write, and HIC-MIG-15 bounds
       reads only.
     - major
     - Fixed with DR-150 (hazard places, HIC-ORD-11).
     - ``held_line_writes`` on both variants
   * - DR-161
     - ``walker_hold_wait`` on F, seeds 1 to 3. One stream of writes over
       12 pages, each write to the next page, brought no frame compact
       commit to a wait for a hold place of HIC-MIG-11, so its F run was
       pending. With the two writers a page of ``walker_hold_place`` on the
       same 12 pages, seeds 1 and 2 saw one wait each and seed 3 none.
     - minor
     - The grow moves 20 pages, each written by three writers with one
       write in flight, which keeps 30 writes of each port in flight and
       every move in flight with its commits cancelled. No response is
       withheld.
     - ``walker_hold_wait`` on both variants, seeds 1 to 3, with
       ``walker_hold_cap`` and ``hold_bounded`` active: 4, 4 and 4 waits
       in N (the longest 308 cycles, frame compact locks up to 2,498
       cycles against 116,506), 5, 5 and 4 in F (the longest 347 cycles,
       locks up to 2,450 against 203,806)
   * - DR-150
     - A second write to a line that a final pass holds (HIC-MIG-05). With
       two writes in flight to one line of a page whose final pass was
       stretched, the second waited for the first in the hazard table, at the
       head of the write channel's in-order line queue, and writes to five
       other pages of port 1 went unanswered for over 1,000 cycles.
     - major
     - Lines of a write channel are presented from the write buffer by slot,
       round robin, once their burst is clear of the hazard table, and a
       burst that waits takes one of 8 hazard places (HIC-ORD-11). A write
       that waits keeps its buffered lines, so W beats of later bursts wait
       only while the whole write buffer holds such lines.
     - TC-HIC-221, ``make test-port-wr`` (``hazard``, failed before the
       change with writes of other IDs answered after 7,570 cycles)
   * - DR-170
     - ``random_mig_sched_full`` N seed 3. A RESIZE grow ended NO_SPACE and
       kept its fence with ``STATUS.GAP`` set, and a RANGE_DISABLE that
       ended NO_SPACE after it cleared ``STATUS.GAP`` while the two pool
       bounds still differed. The migration checker's
       ``split_only_in_resize_or_gap`` stopped the run.
     - minor
     - A failed command sets ``STATUS.GAP`` from the two bounds, whatever
       its opcode, so a command that moves no bound keeps the gap of an
       earlier RESIZE.
     - ``make test-cmd`` (``fenced_error`` now follows its failed grow with
       a failed RANGE_DISABLE and a failed flush, and failed before the
       change)
   * - DR-176
     - Heat candidates wait in a two-entry buffer in ``hic_mig``, so that
       ``hc_demote_ready`` and ``hc_promote_ready`` come from flops. A
       candidate taken in the cycle before ``CTRL.ENABLE`` clears would
       start its demote or far promote after the clear, while the heat
       queues behind it are already emptied (HIC-POL-04).
     - minor
     - The buffers are emptied while ``cfg_enable`` is 0 and offer nothing
       to the contexts in those cycles.
     - ``mig_demote_disabled`` TC-HIC-245 (fails with the buffer kept
       through the clear); ``heat_demote``, ``heat_far_promote`` and
       ``demote_during_walk`` on both variants
   * - DR-177
     - The grace counts ``gp_count`` and ``gp_frame_count`` are registered
       in ``hic_mig_ctx`` to keep them out of the free picks. A stamp taken
       from the registered count would be one cycle old. If the count
       stepped in that cycle, the record would be stamped one period early
       and could return its locations while an access dispatched before
       the commit is still in flight (HIC-MIG-03).
     - major
     - Stamps take the counts as they arrive, and only the waits compare
       with the registered counts. A record stamped in one cycle sees a
       difference of zero in the next, and its wait ends at most one cycle
       after its second period.
     - migration checker (``free_after_grace``, ``free_frame_grace``,
       ``free_chunk_grace``) in every unit and top-level run;
       ``mig_record_wait`` TC-HIC-180, ``promote_load_grace`` on both
       variants

The status of every test named above (built and run in ``make test``,
pending, or planned) is given in the Hualpen-IMC Verification Plan,
Section 3. Where the table says "unit test", the run is part of ``make
test`` through the unit testbench named.

4 Compressor rate
=================

The compressor was measured at about half its required rate, and the change
that fixed it alters the engine's structure. It has not yet had an
independent review. The following table gives the fault and what the change
introduced.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-42
     - Back-to-back demotes on one engine: the match choice of a page runs
       only after its input pass, and every 63rd job clears the hash table
       for 512 cycles, so an engine takes 519 cycles for a zero page and up
       to 1,083 for a text page, about 4 bytes a cycle.
     - major
     - Two page slots in the history and candidate rows, so the next page is
       taken in while the previous one is parsed. Tagged hash entries with
       one row scrubbed a job replace the clear. A two-link parse and an
       encoder that sends two short sequences a cycle keep the output side
       within one page time. The two-link parse loop first missed the clock
       and is closed by DR-52.
     - ``comp_unit`` TC-HIC-54 rate runs on one and four engines (built),
       ``make synth UNIT=hic_comp`` (meets 3.0 ns)
   * - DR-43
     - An entry written by job ``t`` survives until its tag comes round
       again and gives a later job a false candidate.
     - major
     - A tag repeats only after 1,024 jobs, and word 0 of every job rewrites
       one row of each bank, so every row is rewritten within 512 jobs.
     - ``comp_unit`` TC-HIC-54 ``wrap``: 1,100 jobs on one engine, built from
       eight pages, every block predicted by the reference model (built)
   * - DR-44
     - A job handed to the output side in the first idle cycle after the
       previous status finds the encoder still stopped from that job, and
       the engine hangs.
     - major
     - The output side is reset in the cycle of every job end as well as
       while it is idle.
     - ``comp_unit`` TC-HIC-54 ``text`` and ``back_to_back`` (built)
   * - DR-52
     - The two-link parse reads four candidate rows, searches them for the
       first candidate from the cursor, searches again from the end of that
       match and adds the next row address after both. The loop from the
       candidate row macros back to their address takes 4,122 ps against
       2,900 ps, so the engine would need two cycles a step and fall to
       about 4 bytes a cycle on pages of short matches.
     - major
     - Both links are found by log-depth scans of the window that do not
       depend on the cursor, and the cursor offset or the end of a long match
       only selects a result. The next row address is selected among sets
       formed from the registered base row, and the sequence fields are
       formed a cycle after the choice, with one more queue entry kept free
       for it. The parse itself is unchanged, so the reference model still
       predicts every block. The loop now takes 1,692 ps (Hualpen-IMC
       Timing, Section 5).
     - ``comp_unit`` TC-HIC-54, every run on one and four engines, with
       518 cycles a page on every class and a corpus ratio of 1.0499;
       ``demote``, ``demote_3584``, ``demote_3585`` and
       ``write_mid_compress`` on both variants; ``make synth UNIT=hic_comp``
       (meets 3.0 ns with 326 ps)
   * - DR-86
     - The compressor's output lines leave the four-entry flop queue of each
       engine for a line RAM of four slots, read in the cycle in which
       ``hic_comp`` loads the line into its output register. The macro
       returns unknown data for a read of a slot written in the same cycle,
       and a read register that changed under a waiting ``co_valid`` would
       change ``co_data``.
     - major
     - The encoder writes a slot only while the line queue has room, so the
       slot being written never holds a queued line. An engine's line RAM is
       read only at a take, which comes only with a load of the output
       register. The engine checker asserts that a take never reads the
       slot being written, and the unit checker that ``co_data`` holds while
       ``co_valid`` waits.
     - ``comp_unit`` TC-HIC-54, every run on one and four engines, with the
       same rate, latency and corpus figures as before the change;
       ``demote``, ``promote_read`` and ``compact`` on both variants
   * - DR-87
     - The decompressor's output lines leave the three-entry flop queue and
       the three-word line register of each engine for a line RAM of three
       slots in four 128-bit columns, written a word at a time. A word
       written into a slot that still holds a queued line, or into the slot
       read in the same cycle, would corrupt a page line.
     - major
     - A step issues only while at most one line is queued, so at most two
       lines are queued when a word is written and the slot being built is
       free. The exec checker asserts both rules, and the unit checker that
       ``xo_data`` holds while ``xo_valid`` waits.
     - ``make test-decomp``, every run, with the same cycle figures as
       before the change; ``promote_read`` and ``compact`` on both variants
