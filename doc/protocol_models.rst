=================================
Hualpen-IMC Protocol Models
=================================

1 Models
========

The lock table decides, for every demand request to a page in transition,
whether the request is served, held, redirected or replayed. These rules are
checked with three Murphi models before the lock table RTL is written. The
models are run by the explicit-state checker rumur from the target
``make model``, which runs outside CI.

The following table lists the models.

=======================  ===============================================================
Model                    Contents
=======================  ===============================================================
``hic_msg_copy.m``       message model of copy migrations: demote (to chunks or zero,
                         with abort), demote to far, promote from far with dirty-line
                         re-copy, evacuate, FAR_DRAIN, grace periods, metadata
                         write-back with errors
``hic_msg_promote.m``    message model of promotes from compressed and zero pages,
                         redirects, chunk read and frame write errors, decompress-only
                         reads, pool shrink and grow
``hic_pipe.m``           one bank pipeline, cycle by cycle, with the entry, the lock
                         table, fills, lock acquisition, commit and heat updates
=======================  ===============================================================

Each model is at the smallest size at which requests collide. Two pages let a
location freed by one page be reused by the other, two lines let a held or
redirected line meet a line still being copied, two host requests may be
outstanding, and the pipeline has its three stages. The target needs the
Debian package rumur.

Each message model has a constant ``SCENARIO`` that selects one group of
migrations, so each run stays small. Every model has a constant ``FAULT``.
Zero is the design as specified, and every other value is a deliberate test
fault (Section 7).

2 Message model of copy migrations
==================================

2.1 Contents
------------

Two pages of two lines each are modelled. Page 0 starts near in frame 0 and
page 1 starts compressed in chunk 0. Each migration kind can start once, on any
page whose state allows it, so the checker tries every order and every page.
Line data takes two values, and a host write always changes the line.

Host requests are demand dispatches. A dispatch reads the entry and the lock in
one step, which is what the bank pipeline guarantees (Section 4 checks that
guarantee). A dispatched access is then a message to DRAM. It is performed at
memory in a later step and answered in a step after that, and any other step
may fall in between, so the two master ports and the DRAM controller may
reorder accesses in every way. A migration copies a line (read and write) in
one step, and a demote or evacuate writes its chunk in another. Commit, lock
release, write-back and the write-back response are messages of the lock table
and the metadata cache.

A handler that receives a message its state does not expect stops the run with
an assertion. Examples are a demand access to a free location, the completion
of a counted source write after its lock was released, a fill while the same
entry is still being written back, a far access after the tier is offline and
a commit cancelled after the final pass.

The following table lists the scenarios.

==========  ================================================================================
Scenario    Migrations and events
==========  ================================================================================
1           demote of a near page (compressible, all-zero or incompressible outcome, abort
            by a host write), evacuate of a compressed page, two dirty entry evictions, up
            to two SLVERR answers on a metadata write-back
2           demote to far, promote from far, FAR_DRAIN with its own promotes from far
==========  ================================================================================

2.2 Size
--------

The following table gives the size of the copy model.

=====================================  =======
Item                                   Size
=====================================  =======
pages                                  2
lines per page                         2
frames, chunks, far frames             2, 2, 1
host requests outstanding              2
line values                            2
migrations of each kind                1
pending frees                          2
copy passes before writes are held     2
=====================================  =======

3 Message model of promotes and resize
======================================

3.1 Contents
------------

Page 0 starts compressed and page 1 starts as a zero page. A read of the
compressed page either starts a promote or is served by a decompress-only read
of its chunk. A write to a compressed or zero page starts a promote, or is
answered SLVERR with nothing written when no frame is free. The decompressor
output of each line is a separate step, and each copy write to the new frame is
sent and performed in two steps, so a host write can meet a copy write in
flight.

Line data has two halves of one bit each, so a write can set all strobes or
only the first half. A redirected write is recorded at its dispatch, and a
chunk read or a frame write may fail. A failure is retried once, and a second
failure aborts the promote or commits the page in the error state.

The managed region has one location B, which is chunk 2 while it lies below
the pool limit and frame 0 while it lies above it. A shrink hands B from the
chunk pool to the frame pool, and a grow hands it from the frame pool to the
chunk pool. Each resize fences the shrinking side, waits for migrations
that were locked before the fence, walks both pages, moves any page in B with a
held move, waits a grace period and then moves the other pool's bound.

The following table lists the scenarios.

==========  ================================================================================
Scenario    Migrations and events
==========  ================================================================================
1           promotes of both pages, full and partial writes, up to two chunk read or frame
            write errors, reuse of an aborted promote's frame by the other page
2           pool shrink with page 0 compressed in B, decompress-only reads and promotes in
            flight
3           pool grow with B a free frame, promotes into B in flight, up to two chunk read
            or frame write errors
==========  ================================================================================

3.2 Size
--------

The following table gives the size of the promote model.

=====================================  =========================================
Item                                   Size
=====================================  =========================================
pages                                  2
lines per page                         2
locations                              4 (B, frame 1, chunk 0, chunk 1)
host requests outstanding              2
line values                            2 halves of 1 bit
chunk read and frame write errors      2 (scenarios 1 and 3), 0 (scenario 2)
host lines driven                      both (scenario 1), line 0 (scenarios 2, 3)
write strobes                          full or half (scenario 1), full (2, 3)
=====================================  =========================================

4 Bank pipeline model
=====================

4.1 Contents
------------

The pipeline model follows one bank for one page, one cycle per rule. The tag
stage reads the tag, the compare stage compares it and reads the entry and the
lock table, and the dispatch stage resolves the operation. Every rule enters at
most one operation into the tag stage and advances every stage by one.

The operations are a host read or write of either line, a demote lock
acquisition, a commit, a heat update and a fill. A host request to a
compressed page installs a promote lock in the dispatch stage. Writes are
redirected to the new frame, and reads are held until the commit. A demote
lock serves reads and writes at the frame, and a write sets its abort bit. The
commit reads the abort bit in the dispatch stage. A heat update writes back
the whole entry it read. A request or commit that misses waits for the fill,
and every waiter re-enters the pipeline when the fill is written. The entry
may be evicted whenever the pipeline is empty. Held requests replay after the
lock is released.

Only the bypasses that the microarchitecture states are present. The entry and
lock written in the dispatch stage are forwarded to the operation in the
compare stage. A fill written in the dispatch stage is matched by set and way
against the operations in the compare stage and in the tag stage. A RAM read
of an address written in the same cycle is undefined, so a tag read in the
cycle of a fill that is not matched stops the run.

4.2 Size
--------

The following table gives the size of the pipeline model.

=====================================  =======
Item                                   Size
=====================================  =======
pages, sets, ways                      1, 1, 1
lines                                  2
frames, chunks                         1, 1
operations in flight                   3 stages
line values                            2
=====================================  =======

5 Properties
============

Every model checks the same properties. The following table gives how each is
checked.

==============================================  ================================================
Property                                        Check
==============================================  ================================================
every page has exactly one valid location       invariant: each used location has exactly one
                                                owner (an entry, a lock's destination or a
                                                pending free), and a free location has none
no chunk or frame has two owners or an owner    same invariant, plus location B in one pool at
and a free-list place                           a time (promote model)
every read returns the last write accepted      assertion when a demand read is performed,
before it                                       when a line is forwarded from the decompressor
                                                and when a zero page read completes
no write is lost                                invariant: a page that is not locked and has
                                                no write outstanding holds the reference data
                                                at its location
every migration ends                            liveness: a state with no lock, no pending
                                                free, no command in progress and no host
                                                request is reachable from every state, and a
                                                commit is never cancelled after the final pass
no deadlock                                     rumur deadlock detection (stuttering) and the
                                                same liveness property
==============================================  ================================================

A request is checked against the reference data of its own line. The hazard
table keeps at most one request to a line outstanding, so the reference cannot
change between acceptance and completion.

6 Results
=========

The results below are measured by ``make model`` on 8 cores, with the C output
of rumur compiled with ``-O2 -mcx16``. The time covers the state search and the
liveness proof, not the compile. Every run must finish within 300 seconds, and
a run that does not counts as a failure. A run is named after its model file,
scenario and fault, so ``hic_msg_copy_s1_f0`` is the copy model in scenario 1
with no fault. State counts are the same on every run, and times vary from run
to run by up to about a quarter.

================================  ==========  ========
Run                               States      Time (s)
================================  ==========  ========
``hic_msg_copy_s1_f0``            531,506     17
``hic_msg_copy_s2_f0``            730,854     34
``hic_msg_promote_s1_f0``         240,008     10
``hic_msg_promote_s2_f0``         44,899      2
``hic_msg_promote_s3_f0``         654,338     36
``hic_pipe_s0_f0``                556,264     10
================================  ==========  ========

No run of the design as specified finds an error, and every deliberate test
fault of Section 7 ends in a counterexample within 20 seconds. The whole target,
with the code generation and C compile of all 29 runs, takes about 8 minutes.

7 Deliberate test faults
========================

Each model keeps deliberate test faults that show that its checks can fail.
They are not part of the design. ``make model`` runs every one of them and
fails if any of them ends without a counterexample. The search runs on 8
threads, so the first counterexample found for a fault can differ from run to
run. The following table lists the faults and the counterexamples they
produced.

=====================  ========  =====  ==============================================  ============================================
Model                  Scenario  Fault  Change                                          Counterexample
=====================  ========  =====  ==============================================  ============================================
``hic_msg_copy``       1         1      commit ignores the abort bit, dirty mask and    a write to a page being demoted sets the
                                        source writes in flight                         abort bit, the demote commits and the write
                                                                                        is lost
``hic_msg_copy``       2         1      as above                                        a counted source write completes after its
                                                                                        far copy committed and released the lock
``hic_msg_copy``       1         2      a source is freed at commit                     a read dispatched before the demote commit
                                                                                        reaches the freed frame
``hic_msg_copy``       1         3      no grace period before the first copy read      a write dispatched before the lock lands
                                                                                        after the frame was copied, and is lost
``hic_msg_copy``       2         3      as above                                        the same, for a demote to far
``hic_msg_copy``       1         4      an entry whose write-back failed twice is       the stale DRAM entry names the chunk freed
                                        dropped                                         by the evacuate, so the chunk has two owners
``hic_msg_copy``       2         5      FAR_DRAIN leaves the far pool open              a demote to far starts after the walk has
                                                                                        passed the page, and the tier goes offline
                                                                                        with a far page
``hic_msg_copy``       2         6      a line is copied while a source write to it is  a page that is no longer moving does not
                                        in flight                                       hold its last write
``hic_msg_promote``    1         1      a partial write is redirected before its line   the frame line is read with its other half
                                        is in the frame                                 never written
``hic_msg_promote``    3         2      a promote outside the frame bound aborts after  the acknowledged write is lost when the
                                        a redirected write                              page stays compressed
``hic_msg_promote``    1         3      a failed chunk read aborts after a redirected   the acknowledged write is lost
                                        write
``hic_msg_promote``    1         4      an aborted promote frees its frame at once      a read redirected to the frame reaches it
                                                                                        after it was freed
``hic_msg_promote``    3         5      the resize does not wait for earlier            a promote locked before the fence commits
                                        migrations                                      into B after the walk, and B is handed to
                                                                                        the chunk pool in use
``hic_msg_promote``    2         6      the resize frees and hands over B at once       a decompress-only read of B is performed
                                                                                        after B was freed
``hic_msg_promote``    3         7      the resize walk passes over a page in the       B is handed to the chunk pool while the
                                        error state                                     page still owns it (CE-2)
``hic_pipe``           none      1      no forwarding to the operation behind           a two-line read burst to a compressed page
                                                                                        installs a second lock
``hic_pipe``           none      2      a fill is not matched                           a tag read in the cycle of a fill is used
``hic_pipe``           none      3      a fill is matched against the compare stage     as above, for the operation in the tag
                                        only                                            stage
``hic_pipe``           none      4      held requests are not replayed                  liveness fails with a request held forever
``hic_pipe``           none      5      entry writes are not forwarded                  a heat update or a write behind a promote
                                                                                        commit uses the old entry, which names a
                                                                                        freed chunk
``hic_pipe``           none      6      lock releases are not forwarded                 a write behind a commit is redirected by a
                                                                                        lock that no longer exists
``hic_pipe``           none      7      lock installs and updates are not forwarded     a request behind a lock install starts a
                                                                                        second promote, or a commit behind a
                                                                                        redirected write copies the chunk over
                                                                                        the written line
``hic_pipe``           none      8      entry writes are not forwarded to a heat        a heat update behind a promote commit
                                        update                                          writes back the compressed entry, which
                                                                                        names a freed chunk
=====================  ========  =====  ==============================================  ============================================

8 Decisions
===========

The architecture left the following points open, and each was decided for the
models. The Hualpen-IMC Interface Specification states the host-visible rules
and the Hualpen-IMC Microarchitecture the internal ones. Items 10, 11 and 15
say where the models differ from those documents.

1. A host write changes the line only when it is bound to a location (sent,
   redirected or served at the source). A write answered SLVERR, because the
   page is in the error state or no frame was free before ``ALLOC_TIMEOUT``,
   writes nothing.
2. A page in the error state keeps the location named by its entry until an
   INIT of the page. The error state changes the state field only, so no
   location is freed twice or reused under a stale entry.
3. A promote that fails after a redirected write commits the page in the error
   state with the new frame as its location, and its chunks are freed after a
   grace period.
4. The triggering read of a promote is answered SLVERR when the promote fails
   before that read's line was produced.
5. Every freed location waits for a grace period that began after the event
   that unpublished it, and this includes the frame of an aborted promote,
   because held reads may have been redirected to it. A demote or demote-to-far
   destination that was never published (abort, all-zero page, incompressible
   page, drain abort) is freed at once, because no demand request can reach
   it.
6. During a promote, a host write to a line whose copy write has not been sent
   replaces the copy only if all 64 strobes are set. A partial write, and any
   write to a line whose copy write is in flight, is held until the copy write
   has completed and is then redirected to the frame.
7. During a promote from a zero page, a read returns zeros until the copy
   write of its line has completed, including while that write is in flight.
8. During a promote from a compressed page, a read other than the trigger is
   held until its line is in the frame, either by the copy write or by a
   redirected write, and is then redirected there.
9. A migration whose destination lies outside its pool's bound at commit is
   aborted only if no host write has been redirected to it. A promote with a
   redirected write commits, and the resize walk then moves the page.
10. When the resize walk cannot move a page (no free destination), the command
    completes with status NO_SPACE and the limit stays. When the page is in
    the error state, it completes with status ERROR in the same way. The
    models then lift the fence, which allows more allocations than the
    specification does (it keeps the fenced space closed until a RESIZE
    succeeds), so the checked behaviour includes the specified one.
11. In the models, moves made by the resize walk (evacuate and frame compact)
    hold every host request to the page. For frame compact this is a
    simplification of the models (held moves only), listed in Section 11.
    The specification keeps frame compact a copy migration. A frame compact
    waits for a grace period after lock acquisition before its first copy
    read, like every copy from a frame.
12. FAR_DRAIN skips pages in the error state, because they never access
    memory. Their far frames stay allocated until INIT.
13. A counted source write must complete while its lock is still held. The
    commit of a copy migration therefore requires zero source writes in
    flight as well as an empty dirty mask.
14. A miss waits for a write-back of the same entry that is in flight before
    it fills, and a commit whose entry was evicted fills it first.
15. In the bank pipeline, a fill written in the dispatch stage is matched by
    set and way against the operations in both the compare stage and the tag
    stage. The tag stage reads the tag RAM in the cycle of the fill write, so
    its own result is undefined. The built cache avoids that cycle instead,
    as listed in Section 11.
16. Every request or commit waiting on a fill re-enters the pipeline when the
    fill is written. If the entry has been evicted again by then, it misses
    and waits for the next fill.
17. A heat update or a demote lock acquisition that misses, or that finds the
    page changed, is dropped. A commit that misses is parked and replays.

9 Counterexamples and rule changes
==================================

The runs of the design as first modelled found three counterexamples. Each one
changed a rule, and each rule is in Section 8.

The following table lists them.

=====  ================================  ====================================================  ==============================
ID     Model                             Counterexample                                        Rule change
=====  ================================  ====================================================  ==============================
CE-1   ``hic_msg_copy``, scenario 2      a far page's entry write-back fails twice, so the     decision 12, which allows it
                                         page is pinned in the error state while still far.
                                         FAR_DRAIN skips it and takes the tier offline with a
                                         far page.
CE-2   ``hic_msg_promote``, scenario 3   a promote fails after a redirected write and leaves   decision 10 (status ERROR),
                                         the page in the error state in frame B. The grow      kept as fault 7
                                         walk skips it and hands B to the chunk pool while
                                         the page still owns it.
CE-3   ``hic_pipe``                      two requests miss and wait for a fill. The fill is    decision 16
                                         written and the entry is evicted again before they
                                         replay, so they wait for ever on a fill that has
                                         already happened.
=====  ================================  ====================================================  ==============================

10 Planned top-level tests
==========================

Every counterexample, from Sections 7 and 9, becomes a top-level test. They are
planned until the lock table RTL exists. The following table lists them.

=====================================  ==================================================================  =======
Test                                   Stimulus                                                            Status
=====================================  ==================================================================  =======
``lock_burst_comp_promote``            two-line INCR read of a compressed page, both lines back to back    planned
``lock_write_behind_commit``           write to a promoting page issued to reach the bank one cycle         planned
                                       after the promote commit
``lock_write_behind_demote``           write to a page one cycle behind its demote commit                  planned
``lock_heat_behind_commit``            sample rate 1, read of a page in the cycle after its promote        planned
                                       commit
``lock_fill_match``                    miss on an entry with a second request to it entering the bank      planned
                                       in the fill cycle and the cycle before
``lock_fill_waiter_evicted``           requests waiting on a fill while the set is forced to evict the     planned
                                       entry again before they replay
``lock_write_before_demote``           write to a page in each of the ten cycles before its demote         planned
                                       commit
``lock_write_before_copy``             write to a page in each of the ten cycles before the commit of a    planned
                                       demote to far and of a promote from far
``lock_write_before_lock``             write to a near page dispatched in the cycle before a demote        planned
                                       acquires its lock, DRAM write delayed
``lock_read_before_free``              read of a page dispatched just before its demote commit, DRAM       planned
                                       read delayed past the frame reuse
``lock_recopy_bound``                  writes in every cycle to a line after its copy in a promote from    planned
                                       far, and to every line of a frame compact in turn
``lock_promote_partial_write``         write with 32 of 64 strobes to a line of a page being promoted      planned
                                       before that line is copied
``lock_promote_err_after_write``       SLVERR on both reads of a chunk after a full write was redirected   planned
``lock_promote_err_no_write``          SLVERR on both reads of a chunk with reads of copied lines in       planned
                                       flight, then a promote of another page
``lock_grow_redirected``               pool grow while a promote into the handed-over frames holds a       planned
                                       redirected, acknowledged write
``lock_grow_early_promote``            pool grow while a promote locked before the fence is still          planned
                                       copying into the handed-over frames
``lock_shrink_decomp_read``            pool shrink with a decompress-only read of a chunk above the new    planned
                                       limit in flight, DRAM read delayed
``lock_resize_error_page``             pool grow with a page in the error state in the handed-over         planned
                                       frames
``lock_meta_wb_reuse``                 SLVERR on both write-backs of the entry of an evacuated page, then  planned
                                       reads of it and of the page that reused its chunk
``lock_drain_demote_far``              FAR_DRAIN while an incompressible cold page is demoted to far       planned
``lock_drain_error_page``              FAR_DRAIN with a far page whose entry write-back failed twice       planned
=====================================  ==================================================================  =======

11 What the models leave out
============================

The models are cut down so that each run ends well inside five minutes. The
following are not modelled.

* More than one request to a line at a time, and bursts of more than two
  lines. The hazard table orders same-line requests before the metadata
  cache.
* The metadata cache's sets, ways and miss handler count. The pipeline model
  has one page in one way, and the message models fill an entry in one step.
* Single-bit and double-bit errors in the entry, and the replay after a
  nonzero syndrome.
* Compaction of chunks, range disable and the table walker's rate and batch
  limits, so the 4,000-cycle wait bound is not checked here.
* A far error response during FAR_DRAIN, and FAR_ONLINE.
* Frame compact as a copy migration. The models simplify it to a held move,
  as for evacuate, which is the final-pass behaviour. The specification keeps
  frame compact a copy migration, served at the source with dirty lines copied
  again. Re-copy passes are checked on demote to far and promote from far,
  which follow the same rules.
* The fill timing of the built metadata cache. The built cache writes a fill's
  tag row from stage 2 while stage 1 admits nothing, so no tag read falls in
  the cycle of the write. The pipeline model keeps the fill in the dispatch
  stage with the matching of decision 15, so it does not check the built fill
  timing.
* Pages of seven chunks. A compressed page is one chunk, read in two parts.
* In the promote model's resize scenarios, partial writes and host traffic
  to line 1, and in the shrink scenario chunk read and frame write errors.
  Scenario 1 covers them without a resize.
* In the copy model, host writes to zero and compressed pages, which need a
  promote and are covered by the promote model.
* The pipeline model's write-back errors and eviction under traffic. An entry
  is evicted only while the pipeline is empty.
* Policy epochs, heat values and the candidate queues. A heat update is an
  entry read-modify-write with no effect on the data.
* Reset.
