# Hualpen-IMC

Hualpen-IMC is an inline memory compression and tiering controller for one
DDR5-5600 channel. It sits between the last-level cache and the DDR5
controller and keeps each 4 KiB host page near (uncompressed), compressed as
an LZ4 block in up to seven 512-byte chunks, as a zero page, or (variant F) in
a far tier behind a CXL or die-to-die link. A translation table in DRAM, 32
bytes per page with SECDED, records where every page lives. Software sees the
block as added capacity and a set of APB registers.

The RTL is Verilog-2005 on one 333 MHz clock. Variant N (`hic_top_n`) serves
the near, compressed and zero tiers, and variant F (`hic_top_f`) adds the far
port. The ports, registers and every rule that verification checks are given
in the Hualpen-IMC Interface Specification.

## Block diagram

```
           s0_ AXI4 512b        s1_ AXI4 512b           APB         irq
                |                    |                   |           ^
          +-----v--------------------v-----+     +-------v-----------+---+
          |            hic_port            |     |        hic_cfg        |
          |   line split, hazard table,    |     |  registers, policy,   |
          |   read and write buffers       |     |  commands, error log  |
          +---------------+----------------+     +-----------------------+
                          | 4 lookup streams
          +---------------v----------------+     +-----------------------+
          |           hic_mcache           |<--->|        hic_heat       |
          |   4 banks, 4,096 entries,      |     |  sampling, sweep      |
          |   16 miss handlers, SECDED     |     +-----------------------+
          +---------------+----------------+
                          | dispatch
          +---------------v----------------+     +-----------------------+
          |            hic_lock            |<--->|        hic_mig        |
          |   dispatch, 32-entry page      |     |  walker, copier,      |
          |   lock table, grace periods    |     |  commit, commands     |
          +------+-----------------+-------+     +-----------+-----------+
                 | demand          | far                     |
                 |                 |             +-----------v-----------+
                 |                 |             | hic_comp   4 x LZ4    |
                 |                 |             | hic_decomp 4 x LZ4    |
                 |                 |             | hic_alloc  pools      |
                 |                 |             +-----------------------+
          +------v-------+  +------v------+
          |   hic_arb    |  |   hic_far   |
          |  3 classes   |  |     (F)     |
          +--+--------+--+  +------+------+
             |        |            |
            m0_      m1_         m_far_
         AXI4 512b AXI4 512b   AXI4 256b
```

## Features

The following are in the RTL and pass their tests at the top level of both
variants (`make test`).

- Two AXI4 512-bit host ports, INCR and WRAP bursts of 64-byte beats, 64
  read and 32 write lines outstanding per port, ID-ordered responses and
  same-line hazard checking across both ports.
- Metadata cache of 4,096 translation entries, 8-way, write-back, with 16 miss
  handlers and SECDED on the SRAM copy and on entries in DRAM.
- Near pages pass through with one metadata lookup, and zero pages are read
  without a DRAM access.
- Promotes of compressed and zero pages on demand reads and writes through
  the 32-entry page lock table (`hic_lock`), with the waiting line forwarded
  from the decompressor, partial writes held until their line is in the frame,
  and the two-epoch grace period before a frame is reused.
- Background demotion of cold near pages by the heat sweep (`hic_heat`),
  compressed by the four LZ4 engines of `hic_comp` into 512-byte chunks from
  `hic_alloc`, with pages of exactly 3,584 bytes stored in seven chunks and
  pages one byte longer left near and flagged incompressible. Each engine
  holds two jobs, one taking input while the other chooses matches and
  encodes, and compresses pages back to back at 8 bytes a cycle less a
  6-cycle turnaround. A host write aborts a demote, and a compressor job
  that the demote has offered and no engine has taken is withdrawn. Heat
  decay over skipped epochs and the promote threshold work as specified.
- The commands INIT and FLUSH with their completion records, and a command
  that needs an all-pinned set ending ERROR. RANGE_DISABLE with its walker
  promotes, ending ERROR when its walk meets a broken dirty entry in the
  metadata SRAM, a pool shrink while chunks are handed out, and FAR_DRAIN
  with a far error during the drain.
- RESIZE in both directions under traffic (`resize_grow`, two grows with
  frame compacts of hot pages, and `resize_shrink`, two shrinks with
  evacuates) and in the cases of `lock_resize_error_page`,
  `lock_grow_redirected`, `lock_grow_early_promote` and
  `lock_shrink_decomp_read`, COMPACT alone (`compact`) and beside a stream
  of compressed-page reads (`mig_share_starve`). A shrink skips the
  evacuate of a page that has already left the fenced chunks, and a grow
  recounts the free frames of the frame pool it fences.
- Dirty-line re-copy of copy migrations under continuous writes: every line
  is copied once no source write of that line is in flight, so a frame
  compact, or a promote from far, whose page is written in every cycle
  copies its dirty lines again and commits
  (`lock_recopy_bound`, seeds 1 to 3 of both variants). Walker frame
  compacts and far promotes take one of the four hold places of HIC-MIG-11
  for their final pass, which holds host writes. A move that finds the four
  places taken keeps serving writes at its source until one is freed
  (`walker_hold_place` on both variants, `walker_hold_wait_far` on F).
- Every command kind pushed while random bursts run on both ports, two
  policy commits among them, with the tables checked at two quiet points
  (`cmd_under_traffic`, seeds 1 to 3 of both variants).
- Every command kind of the variant, RANGE_ENABLE and FAR_ONLINE included,
  run once per seed in a seeded order under random bursts with background
  demotion and promotion, host and memory backpressure and injected errors,
  with the tables and the tier moves checked at every quiet point
  (`random_mig`, seeds 1 to 3, and `random_reset_mig`, which resets the
  block in the middle of a walker command and runs on, seeds 1 to 3 of
  both variants in `make test`).
  `random_mig_sched` runs every command kind and a reset under bursts over
  4,096 pages on seed 1 of both variants in `make test`, and accepts a
  NO_SPACE only where the reference model's worst case of HIC-MIG-12 runs
  short of frames.
- The migration checker times every lock from its ACQUIRE or promote start
  to its commit or release against the bound of its kind in HIC-MIG-14
  (`hold_bounded`, in every top-level test), and HIC-MIG-15 bounds a host
  read's wait outside the conditions of HIC-PRF-04, which
  `lock_burst_comp_promote`, `resize_shrink`, `resize_grow`,
  `cmd_under_traffic`, `far_drain_read_job` and `random_mig_sched` check.
- The free record of a finished migration leaves its context for a grace
  queue of its class (frames or chunks) with its stamp, so no commit or
  release waits for the frees of an earlier migration of its context, and
  a context that keeps its record while that queue is full takes no new
  migration (HIC-MIG-03, `record_wait` of `make test-mig`, DR-125). Lock
  entries are shared between demand promotes and
  the other migrations with `LOCK_RESERVE` entries kept for each side
  (Hualpen-IMC Interface Specification, HIC-MIG-11). A demand promote takes
  only the entry of an idle context, so an ACQUIRE still on its way to the
  table never locks a page for a later migration (`acquire_reuse` of `make
  test-mig`, DR-100). While a demote candidate waits, one demote takes an
  entry ahead of walker moves, and a walker move that waits for a hold
  place does not hold demotes back, so demotion runs during every walk
  (`demote_during_walk`, DR-102, DR-103).
- A chunk freed inside the exclusion of a COMPACT does not restart the
  allocator's refill scan, so a request against an excluded pool is
  answered NO_SPACE within one scan (`exclude_free` of `make test-alloc`,
  DR-101).
- A 25% RESIZE shrink, a RANGE_DISABLE and (variant F) a FAR_DRAIN, each
  under the traffic of the reconfiguration bound, with the longest host
  wait within 4,000 cycles (`reconfig_bound_resize` and
  `reconfig_bound_disable` on seeds 1 to 4 of both variants,
  `reconfig_bound_drain` on seed 1 of F, and `reconfig_bound`, which runs
  the three in turn, on seed 1 of both variants; figures in Measured
  results).
- Every read or write that waits for a frame has its own deadline of
  `ALLOC_TIMEOUT` cycles from its first wait (4,096 cycles at reset, above
  the 4,000-cycle bound of HIC-MIG-13). A read of a compressed page
  waits for a frame while the pool holds one, and a write to a compressed
  page with no frame ends SLVERR at its deadline.
- Urgent migration work (demand promotes, decompress-only jobs and every
  migration with a host request held on it) takes three of every four
  turns at the copier's line reads, claims and decompressor starts, and
  background work the fourth, so neither starves the other (DR-23). A
  decompressor job that becomes urgent while it runs has its output lines
  raised for the rest of the job. A background decompressor job takes its
  start turn while urgent jobs wait (`mig_bg_decomp_starve`, DR-105).
- Every line of one decompress-only read that reaches its job before the
  job has produced it joins that job, also once the job is running, so a
  64-line read of a block of 37 chunk lines reads it once, or twice with the
  retry, and a malformed block writes one MALFORMED record (`dj_read_burst`,
  `dj_read_order`, which also reads a few hundred cycles after the enable,
  DR-120, and the migration unit test `dj_join`).
- The decompress-only jobs answer through a two-slot reply queue whose
  slots hold a line and the tags it answers, so the tag search is off the
  decompressor's `xo_ready` (DR-121). Each slot also holds the index of
  its lowest tag, encoded when the slot is written, so `fr_tag` leaves the
  unit from a register (DR-122).
- A walker move that is refused its frame at the reserve of HIC-MIG-12 is
  put back and the walk pauses, while frame recovery runs background
  demotion without its budget until the free count reaches
  `FRAME_HIGH_WM` (`far_drain_frame_reserve`). During recovery reads of
  compressed pages are served by decompress-only jobs, so the frames it
  frees go to the walk and to writes. Frees of frames wait for a
  grace period that counts only the accesses that reach a frame, so reads
  waiting for a decompressor do not hold frames back (HIC-MIG-03).
- A promote whose chunk read or frame write fails, or whose block is
  malformed, is retried once and then aborted with the page unchanged, or
  committed in the error state once a host write has reached its frame. A
  promote whose frame is fenced by a RESIZE commits only if a host write
  reached the frame, which the dispatch stage decides, so a write redirected
  after the copy has ended is kept. A release that follows a commit refused
  with PINNED or CHANGED frees its frame only after the grace period
  (`lock_commit_pinned_release`, `lock_commit_pinned_release_pinned`). A
  promote whose frame holds a host write keeps its lock when its commit
  finds every way of its set pinned, and commits once a write-back makes a
  way of that bank clean (HIC-MD-10, `lock_pinned_redirect_write`). A commit
  never replaces an entry in the error state (HIC-MD-11).
- A host write in the middle of a page's compression, before and after the
  demote's lock, and the metadata eviction of a page being promoted.
- Interrupts from every source of the specification, masking and clearing,
  and the ERROR interrupt when the error log is full.
- Errors in the metadata SRAM copy, flipped by the testbench through hooks of
  the RAM simulation models (compiled only with `HIC_SIM_HOOKS`, which the
  product build never defines). A single error is corrected and counted, a
  double error in a clean entry is refetched, and one in a dirty entry puts
  the page in the error state with a META_UNC record, whether a host line, a
  migration or FLUSH finds it. A record with no host request carries no ID.
- The policy set, committed whole at the epoch tick, with thresholds moved
  mid-traffic taking effect at the tick after the commit.
- Variant F: demand reads and writes of far pages through the `m_far_`
  master, far drains (under full traffic too, where reads of compressed
  pages are served by decompress-only jobs while the tier drains, so the
  drain keeps its frames), demotion to far during a drain, a drain that meets an
  error far page, and reset in the middle of a far drain. The host B of a
  far write follows its far response within 3 cycles whatever the DRAM
  write traffic (HIC-PRF-06), and `STATUS.IDLE` includes the far master.
  A heat update that lifts a far page to `PROMOTE_TH` queues it for
  promotion beside the sweep's candidates, also while a FAR_DRAIN runs, and
  `m_far_bready` never waits for a migration far write response. A stalled
  migration far request keeps its kind until it is taken.
- Two AXI4 512-bit master ports carrying demand, metadata and migration
  traffic in three classes with reserved credits. Every write line is held
  once, host writes in the write buffer of `hic_port` and metadata and
  migration writes in two 16-line buffers of `hic_arb`, and the arbiter's
  queues carry buffer indices. A metadata issue position that metadata does
  not use goes to migration before demand.
- The copier frees a line's slot when its write is issued and keeps the
  line under a write tag until the write response, DRAM and far line reads
  wait in separate queues, and the far master keeps 32 transactions in
  flight. Each line is written once into a 64-line buffer, the copier's
  queues carry slot numbers, and its addresses, task pages and slot queues
  sit in register files. The lock table keeps its deadlines and job queues
  in register files, and the compressor and decompressor keep their output
  lines in line RAMs. Idle compressor and decompressor stages hold their
  data and skip their wide logic.
- APB registers for geometry, enable, status, the shadow and active policy
  sets, the epoch, the command and completion queues, interrupts, an error
  log of 16 records and ten event counters.
- Top-level parameters for the reset epoch length and, for layout trials of
  a reduced block, the host line slots, the cache sets, miss handlers and
  write-back buffer entries, the engine counts, the lock entries and their
  demand reserve (`LOCK_ENTRIES`, `LOCK_RESERVE`, which also size the
  migration contexts), the copier's tasks and slots (`COPY_TASKS`,
  `COPY_SLOTS`) and the decompress-only jobs (`DJ_JOBS`) (Hualpen-IMC
  Interface Specification, Section 2.6). `make reduced` lints and
  elaborates a reduced block, and `make reduced-test` runs `smoke`,
  `promote_read`, `demote` and `long_bursts` on N with `RD_SLOTS=16
  WR_SLOTS=8` and reduced lock and copier sizes. A read burst of more
  lines than `RD_SLOTS` starts its beats once its first line has data.
- Both host ports share the port-answered path in round robin
  (`answered_both_ports`: 503 and 502 bursts in 3,000 cycles), `irq`
  leaves a flop behind the reset gate (checked by `make elab`), and the
  checkers hold through a reset of one edge (`reset_one_cycle`).
- A FLUSH, an INIT step or a miss that needs a write-back buffer entry
  while every entry is pinned ends ERROR or answers PINNED rather than
  waiting, and a fetched entry is kept from eviction until its waiter has
  used it or 1,024 to 2,047 cycles have passed (`make test-mcache`,
  `wbuf_stuck` and `fill_protect`, at default and reduced cache sizes).
- Each unit takes its synchronous reset through a gate of its own, which
  releases it one edge after `rst_n` is sampled high, and every path from
  `rst_n` is timed (Hualpen-IMC Timing, Section 3.7). The gated reset holds
  only the block's port valids and readies low, and handshakes between
  units carry no reset term (`reset_release` checks every port at each
  edge of its resets).

`make formal-lock` proves `hic_lock`'s table, dirty-line and hold logic
without a depth bound, and the exact expiry of a held request's deadline to
a depth of 24 cycles on a harness of four tags. All four passed on the
merged RTL of this landing.
`make formal-alloc` proves that `hic_alloc`
hands out no index twice and none outside a bound, to a depth of 10.

## Build and test

```
make lint test elab
```

`lint` runs Verilator `-Wall` and slang on both variants, `test` runs the
self-checking unit and top-level tests and ends with a line of the form
"N passed, N failed", and `elab` reads the design into Yosys and checks for
latches, combinational loops and undriven or multiply driven nets. The unit
testbenches are in `dv/<unit>/`, each a make fragment that adds its target to
`test`. The corpus run of `test-comp` (also `make test-corpus` alone) builds
the page corpus at test time from the installed files listed in
`dv/tests/cases/corpus.list` and fails if one is missing.
CI (`.ci/run`) runs the same three targets and then `make mutants`, which
applies each one-line fault of `dv/mutants/mutants.tsv` to a copy of the RTL
and runs the test named for it. The tools are Verilator 5.052, slang and
Yosys with `read_slang`, which the machine image provides, and liblz4 (Debian
package `liblz4-dev`), which `.ci/run` installs.

`make test` runs every top-level test on seed 1 of both variants, and
`random` also on seeds 2 and 3. Outside CI, `make test-seeds TEST=<test>
VARIANT=<n|f> SEEDS="1 2 3"` runs one top-level test over a list of seeds,
`make test-top-pending` runs the top-level tests that do not
pass yet (listed in the known issues), `make formal-alloc` and `make formal-lock` run the
SymbiYosys proofs, `make formal-equiv` the equivalence proofs of waived
mutants, `make model` checks the Murphi protocol models with rumur
(Debian package `rumur`), `make synth UNIT=<module>` synthesizes one unit
with Yosys and times it with OpenSTA on ASAP7 (10 to 45 minutes a unit),
and `make synth-top VARIANT=<n|f>` synthesizes every unit to a netlist
and times the whole variant with OpenSTA reading them all.

The two sign-off targets run outside CI. `make synth` synthesizes every unit
of both variants at full size (`SYN_JOBS` at a time, 3 unless given), links
each variant, times it at the slow corner and fails on negative setup slack
(Hualpen-IMC Timing, Sections 1.2 and 3.6). `make pnr` lays out every unit
of both variants alone in the OpenROAD flow for ASAP7 (`FLOW_HOME`), from
one configuration (`syn/pnr_config.mk`) and `syn/hic.sdc`. The units with
size parameters are laid out at the smallest sizes of the Interface
Specification, Section 2.6, the others at full size, because every unit but
`hic_heat` and `hic_cfg` is past 40,000 cells. A layout passes when every net
is routed, the router leaves no DRC violation, setup and hold slack at the
WC and BC corners are not negative, and its routed netlist passes both
gate-level checks below. `make pnr-<layout>` runs one layout, and
Hualpen-IMC Timing, Section 3.8, lists them.

The gate-level checks of the unit netlists are make targets that the layout
run calls for every layout. They need Icarus Verilog and `FLOW_HOME` for the
cell models, and they are not part of `make test`.

| Target | Check |
|---|---|
| `make gls-reset-<layout>` | the netlist, started from X in Icarus, leaves reset with every control output known |
| `make gls-reset` | the same for every layout of `GLS_LAYOUTS` |
| `make gls-top-<layout>` | one top-level test with the netlist in place of the unit's RTL |
| `make gls-top` | the same for every layout of `GLS_TOP_LAYOUTS` |

A layout's netlist is `build/pnr/results/asap7/hic/<layout>/6_final.v`,
or the file that `GLS_NETLIST_<layout>` names. The Hualpen-IMC Verification
Plan, Section 7, gives the rules and the test of each layout.

### CI time

CI has to run `make lint test elab` in ten minutes and the whole of `.ci/run`
in thirty on 8 cores, and a later machine may have only 2 cores, where the
run must stay inside its 120-minute limit (aim 100 minutes). This landing's
RTL and tests (commit 509bcc9; the commits after it change documents, the
layout configuration and the make targets of layout) passed `.ci/run` on a
clean clone with an empty HOME, CI=true and an empty compiler cache in
3,338 s on 8 cores, while six layout runs and gate-level builds shared the
host (load 15 to 22): 483 passed and 0 failed, lint and elaboration clean,
and 27 of 30 mutants killed with the three waived survivors. The run before
it, on a host shared with fewer jobs, took 1,876 s. Neither its CPU time nor
its 2-core time was measured; the last 2-core measurement (`taskset -c 0,1`)
took 6,055 s of wall time for 11,972 s of CPU time.

The savings come from three changes. The random migration tests were
rewritten to cover every command kind per seed in 180,000 to 270,000
cycles (76 to 134 s of CPU a run) instead of 430,000 to 630,000. The idle
stages of the compressor and decompressor no longer evaluate their wide
logic (Simulation speed below). The unit testbenches other than those of
the allocator and the compressor compile their fast path at `-O0`, because
a mutant rebuilds its flattened testbench in full: a migration mutant took
85.6 s of CPU against 149.3 s, and a metadata cache mutant 108.0 s against
234.9 s (host load 14 to 28 on 8 cores). At `-O0` the allocator runs took
twenty times as long and the compressor's `rate` run timed out, so those
two stay at `-O1`.

The compressor's one-engine testbench builds in `build/comp_one`, beside
the four-engine build rather than inside it, where Verilator's makefile had
found the parent's precompiled header. The corpus run is part of
`test-comp`: as a target of its own it built the same testbench in the
same folder at the same time as `test-comp`, and the last landing's CI run
failed on that race with a corpus run that gave no result.

### Simulation speed

The following table gives the ten costliest blocks of a `random_mig` run on
N in the last landing (seed 1, the earlier form of the test, 145 s of
`perf` samples on the normal build). Verilator
flattens the design into about 30 generated functions, so each function's
share was split over the modules whose signals it names, in proportion to
the count of names. The split is an estimate, not a per-module time.

| Block | Share |
|---|---|
| `hic_comp` engines, mostly the hash pipeline, evaluated while idle | 21.9% |
| `hic_lock_hold` | 8.6% |
| `hic_mcache` banks | 5.8% |
| `hic_alloc_engine` | 5.7% |
| `hic_mig_copy` | 5.5% |
| `hic_port_rd` | 5.3% |
| Verilator's assertion control | 5.2% |
| `hic_decomp` | 4.9% |
| `hic_lock_table` | 3.3% |
| `hic_arb` ports | 2.4% |

The compressor's share was cost of idle stages, which this landing
removed: every stage of the compressor and decompressor loads its data
registers only with valid work and forms its wide logic in the enabled
path. `valgrind --tool=callgrind` counts 535,700 instructions a simulated
cycle of `random` (N, seed 1) on the merged design of this landing against
626,600 on the last one (524,900 on the branch of the compressor change
alone, and 661,200 on the branch of the lock table change alone, whose
deadline sweep and checker rules added about 5%). The compressor unit's
`rate` run takes 53% fewer instructions. A `perf` profile of `random_mig`
on N (the base binary of this landing, capped at 150,000 cycles) put 92.6%
of the time in the flattened model (design, bound checkers and testbench
modules), 2.2% in Verilator's assertion control, 0.4% in the testbench
classes and 0.2% in the C reference model, so the testbench's own code is
not worth speeding up. On the last landing `random` ran at about 3,600
cycles a CPU-second on a loaded host (4.63 s for 16,562 cycles); scaled by
the instruction counts this landing's design runs at about 4,200, above the
aim of 3,000 (derived, not measured on a quiet host). The generated C++ of the fast path was built
at `-O2` as well as the current `-O1`: it compiled in 2.5 times the time and
ran no faster (`random` 4.3 to 6.4 s against 4.3 to 5.4 s, `range_disable`
36 to 40 s against 26 s, run in alternate pairs), so `-O1` stays. Verilator's
`-O3` generates the same C++ as its default. `--threads 2` was not measured.

The build and run steps keep the measures of earlier landings: both
testbenches are built by one make, the runs of over 30,000 cycles start
first (`TOP_TESTS_LONG`), every Verilator build compiles through ccache
(Debian package `ccache`) into `build/ccache`, mutants run against the unit
testbench of their unit where it kills them and reuse the builds of the test
run, and mutants against a top-level test start first. The make job
counts, the simulation jobs and the compile jobs of each testbench now
follow `nproc` (half of it for each of the two testbench builds).

## Measured results

The following table gives the targets of the specification and the values
measured in this landing, with the make target that measured each.

| Target | Required | Measured | Target that measured it |
|---|---|---|---|
| added latency of a near read with a metadata hit | at most 6 cycles | 6 cycles (both variants) | `make test-top`, test `latency` |
| throughput, random 64-byte reads and writes to near pages | at least 1.8 lines a cycle | 2.48 (N), 2.48 (F) | `make test-top`, test `throughput` |
| compressed size against liblz4's default compressor | within 115% | 105.0% (1,536 chunks against 1,463 over 291 corpus pages) | `make test-corpus` |
| largest host wait during shrink, range disable and far drain | at most 4,000 cycles | shrink: 2,206 (N) and 2,520 (F), the largest over seeds 1 to 4 (seed 5 ran but its results were not read); range disable: 1,957 (N) and 2,221 (F) over seeds 1 to 4; far drain: 1,738 (F seed 1), every far page moved (1,732 and 1,758 on seeds 2 and 3 on the branch of the drain rule); `reconfig_bound` (the three in turn, seed 1): 1,689 (N, shrink) and 2,520 (F, shrink) | `make test-top`, tests `reconfig_bound_resize`, `reconfig_bound_disable`, `reconfig_bound_drain` and `reconfig_bound` (seed 1); other seeds by the binary of `make test` run with the arguments of `make test-seeds TEST=<test> VARIANT=<n\|f> SEEDS="2 3 4"` |
| compressor rate, pages of one class back to back on one engine | 8 bytes a cycle less a 6-cycle turnaround (518 cycles a page) | 518 cycles a page (7.91 bytes a cycle) on every class, one engine and four | `make test-comp`, test `rate` |
| host B of a far write after its far response, under saturating near writes | at most 3 cycles (HIC-PRF-06) | 3 cycles (F) | `make test-top`, test `far_write_starve` |
| setup timing at 3.0 ns, slow corner, before placement, with every path from `rst_n` timed | no negative slack | linked, every unit mapped, on this landing's RTL: variant N meets (+44.5 ps, from the master R channel through `hic_arb` into `hic_port`); variant F misses by 71.6 ps at 4 endpoints, from a data macro of `hic_mcache` through its dispatch into the grace counts of `hic_lock`; no path from `rst_n` misses; every unit meets alone, the least `hic_alloc` (+54.1 ps with the variant F parameters) | `make synth` (which runs `make synth-top VARIANT=f` and `VARIANT=n`), Hualpen-IMC Timing, Sections 2, 3.6 and 3.7 |
| frame wait of a read or write, 64 promotes against one-frame refills | at most `ALLOC_TIMEOUT` plus 16 cycles (1,016) | 1,000 cycles (both variants) | `make test-top`, test `lock_burst_comp_promote`, MEASURE `max_frame_wait` |
| wait of a walker frame compact or far promote for a hold place, with the four holders' final passes stretched by 4,000 cycles | within `W` of HIC-MIG-14 (29,206 cycles in N, 116,506 in F) | frame compact 4,437 (N) and 4,395 (F), far promote 4,350 (F), the largest over seeds 1 to 3, with three or four moves waiting in each run | `make test-seeds TEST=walker_hold_place VARIANT=<n\|f> SEEDS="1 2 3"` and `make test-seeds TEST=walker_hold_wait_far VARIANT=f SEEDS="1 2 3"`, MEASURE `hold_place_port_wait_max` (seed 1 also in `make test-top`) |
| lock time of a COMPACT move beside a stream of compressed-page reads | within the bound of HIC-MIG-14 (29,206 cycles) | 821 (N) and 788 (F), from its first chunk read to its last write response | `make test-top`, test `mig_share_starve`, MEASURE `mig_span_max` |
| longest host read wait outside HIC-PRF-04, not counting host backpressure | within HIC-MIG-15 | seed 1 on the RTL of the grace queues: `lock_burst_comp_promote` 4,712 (N) and 5,104 (F) against 541,017; `resize_shrink` 9,014 and 6,683 against 571,641; `cmd_under_traffic` 7,315 and 5,134 and `random_mig_sched` 10,686 and 10,275 against 573,041. Not rerun on it: `resize_grow` 3,035 and 2,740 against 571,641 and `far_drain_read_job` 3,405 (F) against 570,241, from an earlier run | `make test-top-n-<test>`, `make test-top-f-<test>`, MEASURE `max_read_wait` |
| layout of every unit at 333 MHz in the ASAP7 flow, both variants | every net routed, no DRC, no negative setup or hold slack at WC and BC, gate-level checks pass | `heat_n` passes (setup +392.1 ps WC and +807.2 ps BC, hold +78.3 ps WC and +15.3 ps BC, no DRC, no unrouted net, both gate-level checks); no other layout has passed, see the known issues | `make pnr`, `make pnr-heat_n`, Hualpen-IMC Timing, Section 3.8 |

A metadata fill behind a stream of demand reads that all map to one master
port completed in 114 cycles (118 in variant F) (`make test-top`, test
`starvation`). A compressor job takes 519 (zero page) to 894 (text) cycles
from start to status, and the four engines compress the corpus at 31.1 bytes
a cycle including fill and drain (`make test-comp`, test `latency`, and `make
test-corpus`). Each decompressor engine stays within the bound of HIC-ENG-02
on every page class, and the four together give 18.1 bytes a cycle (`make
test-decomp`, test `throughput`). A metadata miss whose victim is dirty
dispatches 62 cycles after its lookup with a 40-cycle DRAM, because the
victim's write-back and the fill are issued together (`make test-mcache`,
test `dirty_victim`). Under traffic, RANGE_DISABLE walks 5.65 pages per
1,000 cycles on N and 6.03 on F, COMPACT 9.05 on N and 10.25 on F, a shrink
RESIZE 6.90 and then 4.92 on N and 6.76 and then 4.44 on F, and a grow
RESIZE 4.43 and then 4.31 on N and 4.70 and then 4.70 on F (seed 1, MEASURE
`walk_rate_*` of `make test-top`, tests `range_disable`, `compact`,
`resize_shrink` and `resize_grow`, on 4,096 pages), against 5.29 and 4.61,
10.04 and 9.89, 6.82 and 6.57, and 4.62 and 4.92 (first walk, N and F) in
the last landing. FAR_DRAIN moves all 1,536 far pages under the traffic of
HIC-PRF-04 at 5.48 far pages per 1,000 cycles on F seed 1 (MEASURE
`walk_rate_far_drain` of `make test-top`, test `reconfig_bound_drain`),
against 4.82 before, when it ended NO_SPACE. A host write that aborts a demote
whose compressor job was offered but not taken completes 88 cycles after
it is issued (`make test-top`, test `lock_write_offered_demote`).

## Known issues

Every top-level test passes on both variants, and none is pending. Two
forms of one random test stay partly outside CI. Unless a line says
otherwise, the figures come from the binaries of this landing's design or of
the branch that brought the change, run one by one outside make on a loaded
host.

- `random_mig_sched` runs in `make test` in a shortened form: 4,096 pages
  rather than 8,192, a COMPACT of chunks 0 to 1,023 rather than 0 to 4,095,
  and no RESIZE after the reset, with every command kind and the
  reset kept (429,896 cycles on N and 358,118 on F, seed 1). Seeds 2 and 3
  run outside CI with `make test-seeds` and passed on both variants on this
  landing's tree (MEASURE `max_read_wait` 10,618 and 9,838 cycles on N,
  8,683 and 11,322 on F).
- The full form, `random_mig_sched_full`, takes 1.10 to 1.42 million cycles
  and several minutes a run on a loaded host, more than a top-level run
  in CI may, so it runs only with `make test-seeds
  TEST=random_mig_sched_full VARIANT=<n|f> SEEDS="1 2 3"
  TB_RUN_TIMEOUT=3600`. On this landing's design it passed on seeds 1 to 3
  of both variants with no checker failure (N seed 3 after the fix of
  DR-170, which its first run found). Eight RESIZE and RANGE_DISABLE
  commands ended NO_SPACE (one, two and three on N seeds 1 to 3, one on F
  seeds 1 and 3), every one predicted by the reference model. The longest
  read waits were 9,931 to 14,338 cycles, except 85,741 on N seed 1,
  against 573,041 (MEASURE `max_read_wait`). That wait was not traced. A
  read of a line that a held write reaches waits for it (HIC-ORD-11), and
  no earlier run of the test, before the hazard places, waited over
  12,897 cycles. Held writes waited up to
  299,398 cycles (MEASURE `max_write_wait`), which only `ALLOC_TIMEOUT`,
  raised to 1,000,000 by the test, bounds.

Review findings and weaknesses that are open (Hualpen-IMC Design Review,
Section 3, where a finding has a number):

- While DRAM keeps failing the write-backs of a pinned set, a promote held
  by HIC-MD-10 stays locked: `STATUS.IDLE` stays low, lines of its page
  answer SLVERR (PINNED), and INIT or a walk that reaches the page waits
  for it. The waiting commit retries on a clean way of its bank, not of its
  set. DR-56 (a commit between a failed write-back retry and the pin) is
  driven by the lock unit test only.
- `walker_hold_wait` infers the wait of a walker frame compact for a hold
  place of HIC-MIG-11 (DR-70, DR-161) from a commit issued within 8 cycles
  of a place leaving, so its count is evidence of a wait and not a
  measurement of it. `walker_hold_place` (both variants) and
  `walker_hold_wait_far` (F) show the wait at the ports.
- Those two tests stretch the final passes of the four holders by
  withholding their DRAM write responses for 4,000 cycles, which lies
  outside the DRAM latency of HIC-PRF-04, so the measured waits of about
  4,000 cycles are checked against `W` of HIC-MIG-14 as stated and not
  against a bound for that latency. No wait for a place has been measured
  at the ports under unstretched traffic, and the migration checker's
  count of such waits (a commit within 8 cycles of a place leaving) found
  two of the four waits seen at the ports on N seed 2.
- A burst that waits for an older burst to its lines takes one of 8
  hazard places of its channel, and so does every later read of its ID
  (HIC-ORD-11). A host that keeps more than 8 such bursts on one channel,
  for example many reads of one ID behind a write held for a frame, stops
  that channel's address handshakes until one of them completes, which
  HIC-PG-05 bounds only by `ALLOC_TIMEOUT`. The hazard compare takes the
  low 12 bits of the page number, so pages 4,096 apart can wait for each
  other. Neither case is driven at the top level yet.
- A metadata issue position that metadata does not use now goes to
  migration before demand (DR-65), so demand gets two positions of four
  rather than three while migration queues requests. The throughput target
  is measured without migration and is unchanged. The reconfiguration
  tests passed with it on seeds 1 to 5 in the last landing and on seeds 1
  to 4 in this one.
- `hic_alloc` takes a new request at most every second cycle (DR-72), and a
  request held on a lock wakes one cycle after the release (DR-71). No
  target covers the allocation rate.
- In the second phase of `cmd_under_traffic` demand promotes pages back
  as fast as they are demoted, so its second shrink and FAR_DRAIN move no
  page and its RANGE_DISABLE 0 to 7 pages (seeds 1 to 3, both variants),
  and it injects no errors.
- The shrink's longest wait (2,040 of 2,861 cycles on N seed 1) is a wait
  for a free decompressor while all four run urgent work. Raising a running
  job's output lines when it becomes urgent (DR-59) did not change it. Reads
  fed by the decompressors and the copier are queued in order, so one slow
  read holds up the rest. The page layout of
  HIC-PRF-04 is close to running out of frames once the shrink leaves every
  non-zero page near.
- The walker has eight table reads in flight (metadata sources 48 to 55),
  and its table reads wait on full move queues most of the time, so copy
  bandwidth sets the pace of a shrink, a grow and COMPACT. A chunk compact
  that finds its page already moved is not skipped, because the context
  does not know the compact range.
- DR-25: a forwarded line that waits 16 cycles behind downstream returns
  stops the issue of new read lines on its port until it is taken. The wait
  is bounded by the returns in flight.
- `promote_load_grace` (TC-HIC-185) sends one burst to each of 360
  compressed and zero pages at once beside a RANGE_DISABLE. It does not
  fail on the design before the grace queues: seeds 1 to 24 of both
  variants at DRAM latencies of 100 and 90 passed there with
  `hold_bounded` silent (zero-page promotes held their lock up to 16,138
  cycles, under the 29,206 of HIC-MIG-14), so the commit wait behind an
  earlier life of a context is shown only by the unit test
  `mig_record_wait`. On the grace queues the same 96 runs pass, with lock
  holds up to 24,185 cycles and read waits up to 27,983 against 572,107
  (`make test-seeds TEST=promote_load_grace`, `TB_PLUSARGS=+dram_latency=90`
  for the second latency).
- On the reduced block (`BUILD_DIR=build/reduced` with the sizes of
  `REDUCED_TB_PARAMS`, outside CI) `promote_load_grace` passed seeds 1 to
  24 on the grace queues, with the longest read wait 47,217 cycles (seed
  3). Before them, seed 17 waited 43,731 cycles, over the bound HIC-MIG-15
  then gave (43,211).
- In `lock_burst_comp_promote` (64 promotes against a pool that returns
  frames one at a time) every frame wait stays within its bound (1,000
  cycles against 1,016), and the longest read wait is 4,871 cycles on N and
  4,660 on F. The test is outside the conditions of HIC-PRF-04, so the
  4,000-cycle bound of HIC-MIG-13 does not apply, but no bound is stated for
  it.
- A write to a line whose copy is in flight waits for the copy write, not
  only the copy read. A demote whose compressor job has started runs it to
  its end before the host write that aborted it completes.
- A burst finished by a far completion can delay the near B responses of
  its port, with no stated bound.
- `far_drain` reads `STATUS.IDLE` low during a far write, but the
  outstanding host burst keeps it low as well, so only the `cmd` unit test
  tells the far idle term apart.
- A compressed page's demand promote compares the stored heat, not the
  decayed heat, with `PROMOTE_TH`. A hot far page is offered for promotion
  again on every heat update, and each extra offer costs a lock acquisition
  that finds the page near. Each heat lane keeps only its latest hot page.
- The compressor's rate is shown on the tested page classes only. A crafted
  page whose parse or encoding takes over 512 cycles delays the next page on
  its engine by the excess (HIC-ENG-01). Each sequence queue takes five of
  its eight entries before the parse waits.
- After a frame write fails, the copier drops the promote's remaining
  decompressor lines, and held requests wait for the release. Completions
  without memory access are not counted in grace periods. A demote released
  because its page turned hot still uses one unit of `DEMOTE_BUDGET`.
- `hic_alloc` counts the free frames of a directly loaded bitmap once after
  the enable, and holds frame hand-outs from the bitmap until the count is
  known. The scan waits for the free queue to drain, and neither the
  allocator checker nor `make formal-alloc` (which ties the enable low)
  covers it.
- The reference model accepts a PINNED record in every window that allows a
  record, expects one META_UNC record per burst where HIC-ERR-01 gives one
  per fill, and checks a COMPACT's range against the pool limit when the
  command is pushed. It does not follow the frame a page occupies, so a
  downstream demand write is attributed to a waiting host write by line
  offset, strobes and strobed bytes, and where several fit, the choice is
  left open until a host B or an error log record names one of them
  (`make test-refattrib`). A write placed in the wrong frame with the right
  bytes is therefore caught only by a later read of its line, and a B sent
  before its own line's write only if no equal write's frame write can
  stand in for it. The SRAM error hooks find a page's way by the default
  cache geometry, so a reduced configuration needs the testbench changed.
- Test gaps: the far unit test `b_stall` was not run against the earlier
  `hic_far`. The folded assertions of the compressor and lock table checkers
  had no negative test run. `lock_grow_early_promote` and `resize_grow`
  place their promotes' frames above the new limit, so only
  `lock_fenced_promote_write` drives a fenced frame. `random_mig` runs
  with host backpressure and a
  raised `ALLOC_TIMEOUT`, outside the conditions of HIC-PRF-04. The random
  tests inject errors on host traffic only, and `random_reset_mig` ends
  with almost every page near, so it drives few demotes. The reference
  model decides a PINNED answer when a request is accepted, so a miss that
  races the pinning is allowed through a window rather than checked
  exactly. The host read and write channel testbenches do not cover
  forwarded lines or reset under traffic, and drive hazard waits only as
  held entries that the testbench releases. No directed test frees a line
  buffer slot of `hic_arb` and reuses it in the next cycle (the arbiter
  checker and the W data checks of random runs cover it).
- `hic_alloc` offers a frame to demand promotes from registers (DR-89), and
  holds the offer while a frame request of `hic_mig` is pending, also one
  that waits out a count scan, so a demand promote can wait that long.
- Frame recovery (HIC-MIG-12) finds pages through the DRAM copy of the
  table, so a page made near by a promote is not found until its entry is
  written back, and it demotes whatever `POLICY_EN.DEMOTE` would while a
  walk is paused. `reconfig_bound_drain` ran on seeds 1 to 3
  only on the walker change. While a walk recovers frames, reads of
  compressed pages no longer promote (DR-130), but writes to compressed and
  zero pages still take frames first, so a walk stays paused, and ends
  NO_SPACE after four epoch ticks, while such writes take frames as fast as
  demotion frees them. Under the bursts of `random_mig_sched_full` RESIZE
  grows and RANGE_DISABLE commands still end NO_SPACE this way, where the
  near pages outnumber the frames (two RANGE_DISABLE commands and a grow on
  N seed 1, each predicted by the model). No run has yet shown a read
  promote that the change withheld: a copy without it passed
  `random_mig_sched_full` F seed 1 with the checker rule
  `no_read_promote_in_recovery` silent. The model's NO_SPACE prediction
  follows HIC-MIG-12 and is exercised by `random_mig_sched_full` and
  `frame_shortage`. Under bursts over every page it predicts a shortage for
  nearly every command, so there it rejects only a NO_SPACE that comes
  within three epochs of the push.
- A RESIZE that ends NO_SPACE keeps its fence (HIC-CMD-08), so a failed grow
  leaves its frames out of the frame pool until a later RESIZE completes
  with status OK (DR-131).
- The bounds of HIC-MIG-14 and HIC-MIG-15 are loose: a demand promote's
  bound is 545,388 cycles because the decompressor start wait takes one
  background pass as the longest job, and a read's bound in HIC-MIG-15
  (about 571,000 cycles) takes that same start wait for its own job
  (DR-126). Measured lock holds stay under 20,000 cycles and read waits
  under 28,000 (`promote_load_grace`, seeds 1 to 4), so the checks are far
  from their bounds and would pass a doubling of read waits. A grace period of chunks has no bound of its own below
  that read bound, and it is no longer part of any lock time.
- In `promote_load_grace` on the RTL of the grace queues, promotes of zero
  pages hold their lock 2,115 to 4,082 cycles (13,028 to 16,138 before),
  but promotes of compressed pages hold it 16,157 to 19,094 cycles (13,551
  to 16,657 before) and reads wait up to 27,983 cycles (18,709 before),
  seeds 1 to 4 of both variants. The cause of the longer compressed holds
  and read waits was not traced, and it was not measured how often a
  context keeps its record because its grace queue is full.
  `hold_bounded` takes a migration's kind at its ACQUIRE, and checks every
  compressed promote against the urgent figure, because it does not see
  whether a host request reached the page before its job started
  (`mig_bg_decomp_starve` checks the background figure). Writes are
  reported by the HIC-MIG-15 tests but not judged.
- In `mig_bg_decomp_starve` (24 single-line compressed reads a port with
  promotion off) host reads wait up to 11,230 cycles on N, 7,552 before
  background jobs took one start in four, with no bound stated for that
  overload.
- The copier's write stage, decompressor and compressor stages and forward
  FIFO still hold 512-bit lines in 2-deep flop FIFOs, and each written line
  is copied into the tag RAM for its retry. An entry of a register-file FIFO
  (`hic_fifo_ram`) is visible two cycles after its push.
- `hic_lock` reads the line state of an entry through the line of the last
  request that hit it, which relies on every page belonging to one bank
  lane. That is asserted in simulation and assumed by the proof harnesses.
  The held-context flags gather a quarter of the tags a cycle and can lag
  by up to 8 cycles.
- The quiet-stage gating of the compressor adds about 900 cells an engine
  and lowered its setup slack from 277 to 151 ps.
- The random migration tests count net tier moves at their quiet points,
  and few demotes happen in the first 40,000 cycles after bring-up, while
  the demand promotes run. A COMPACT pushed then moved 13 to 32 pages in
  70,000 to 85,000 cycles on N (as DR-75).

- Host port and registers: a read burst of more lines than `RD_SLOTS`
  (reduced block only) holds the R channel of its port until its last
  beat. The finish checks of the top-level tests read the event counters 8
  cycles after the last host response rather than at `STATUS.IDLE`, which
  read `CNT_WR_LINES` short once after long writes. The bound of 8 cycles
  from `STATUS.IDLE` to a visible error record (Section 8.2) was derived
  from the RTL and not simulated, and `STATUS.IDLE` does not cover the
  per-source record holds of `hic_cfg`. The port bounds of HIC-ENG-02 and
  HIC-REG-06 were measured once by a probe build, and no test checks them.
  The protocol checker of the top-level testbench checks the outputs in
  reset only from the second reset cycle, and only `reset_release` checks
  them at the first edge in reset and the first edge after it.
- Metadata cache: a fetched entry is protected for 1,024 to 2,047 cycles,
  so a waiter held up longer can lose its fill once more. While every
  write-back buffer entry is pinned, a dirty SRAM copy with a double error
  is not turned into an error entry, and an ACQUIRE or COMMIT that finds
  its set pinned except for protected fills answers PINNED (a walker move
  then ends ERROR); neither path has a test, and no top-level test fills
  the buffer with pinned entries or drives two waiters on the reduced
  block (`wbuf_stuck` and `fill_protect` of the unit testbench only).
  `CNT_ECC_CORR` counts a fill that corrects an entry again when the entry
  is fetched once more after its first fill was dropped, which the
  specification does not settle. The cache unit testbench cannot tell
  from the bus which page of a table line a fill is for, and scores the
  worse half when both pages wait. With the reset gates and without the
  cache changes of this landing, `mc_sram_double_flush` on F fired the
  checker's `a_wait_has_event`; with both it passes, and the cause was not
  traced.
- `demote_during_walk` (demotes in the first half of a RANGE_DISABLE of
  128 pages) fails without the demote entry and passes with it on seed 1
  of both variants, but it was not run with the entry alone, so it does
  not show that the DR-103 rule is needed, and it does not check that the
  walker's hold places were full. `random_reset_mig` seed 3 passes with
  and without the change. A demote candidate that a demand promote
  displaces from a context in the same cycle is dropped rather than
  offered again, as read in the RTL; no test shows it.
Figures and checks that are missed or not run:

- Area before placement (Hualpen-IMC Timing, Sections 2 and 3.6, the unit
  step of `make synth-top VARIANT=f` within `make synth` on this landing's
  RTL): `hic_comp` 329,962 cells, `hic_mcache` 303,694, `hic_mig` 268,956,
  `hic_decomp` 248,936, `hic_port` 209,990, `hic_lock` 208,793, `hic_alloc`
  84,770, `hic_arb` 58,790, `hic_far` 47,761, `hic_cfg` 24,697, `hic_heat`
  9,150 and the top level 24,645, 1,820,144 cells and 199,997 flops in all
  for variant F. Six units miss the aim of 150,000 cells a unit, and variant F
  misses its aims of 900,000 cells and 120,000 flops, after the storage
  changes of the last two landings. `hic_port` and `hic_mcache` also miss
  the earlier aim of 120,000 after two attempts. What remains is mostly
  logic searched or written in parallel every cycle: the lock table's line
  states and hold planes, the migration contexts, the copier's task table,
  the compressor's hash, encoder and parse scans, and the hazard table of
  `hic_port`. In area the eleven units of variant F hold 227,702 um2 of
  standard cells and 211,669 um2 of RAM macros (439,371 um2, the macros
  48%); `hic_comp` holds 127,240 um2 of macros (448 `fakeregfile_128x64`)
  beside 39,035 um2 of cells, and `hic_mcache` 49,064 beside 38,775. The
  macro area is the macro count of each unit times the Liberty area of its
  macro, and the top level's cells are not in these area figures.
- Timing at 3.0 ns before placement with every unit linked (Hualpen-IMC
  Timing, Section 3.6, `make synth` on this landing's RTL): variant F misses
  by 71.6 ps with -141.4 ps of total negative slack at 4 endpoints, and
  `make synth` fails for it. The paths start at a data macro of a
  `hic_mcache` bank, leave the unit on its dispatch (`dp_valid`, about
  1,290 ps after the clock) and end in the grace counts of `hic_lock`
  (`u_grace_frame` and `u_grace`). Variant N meets with 44.5 ps, and the
  same path there has 113.1 ps. The unit runs cannot see the path because
  their port budgets (900 ps on each side) do not add up to one cycle.
- Unit runs at 3.0 ns (Hualpen-IMC Timing, Section 2, the unit steps of
  `make synth` on this landing's RTL): every unit meets the clock, the
  least `hic_alloc` with 54.1 ps on the variant F parameters. `hic_lock`
  meets with 104.2 ps (F) and 327.4 ps (N), short in F of the 250 ps kept
  as a margin for wires, on a path from `dp_tag` into the grace counts of
  `u_grace_frame`. `hic_mig` meets with 319.2 ps (F) and 257.4 ps (N).
  Mapping module by module gives no optimization across module boundaries,
  and ABC runs with no delay target. Hold slack before placement is -35 ps
  in `hic_port`, `hic_mig`, `hic_arb` and the linked variants, -34 ps in
  `hic_far`, -33 ps in `hic_lock` and -14 ps in `hic_alloc`, all from
  inputs into RAM macros or flops against the 50 ps minimum input delay
  with an ideal clock.
- `make pnr` fails (Hualpen-IMC Timing, Section 3.8). Of its 16 layouts
  only `heat_n` has passed. `hic_arb` stops in clock tree
  synthesis: hold repair leaves -653.8 ps at the write data pins of its
  register file macros and detailed placement cannot place 23 hold buffers
  (DPL-0036); the cause of the macro hold miss is not traced. `hic_heat` F
  stops in clock tree synthesis at the repair's buffer limit (RSZ-0060,
  11,295 buffers, 100% of the instances, the most the repair accepts) with
  every hold path met but the worst 0.2 ps short of the 20 ps repair margin. `hic_port` and `hic_far` were still in global
  routing and `hic_cfg` (both variants) in detailed routing when this
  landing closed, so they have no result. `hic_alloc` (both variants, about 85,000 cells) was stopped in
  placement to free the host. `hic_mcache` (201,486 cells at 2 sets),
  `hic_comp` (178,277 at 2 engines), `hic_mig` (167,981 at 4 contexts),
  `hic_decomp` (131,714 at 2 engines) and `hic_lock` (121,454 at 4 entries)
  were synthesized by the flow and not laid out: most of their logic does not
  scale with the size parameters, and a layout of 60,000 cells took about
  two hours here. Hold repair needs a buffer chain on nearly every input,
  because the 50 ps minimum input delay is timed from the ideal edge and the
  flops capture 100 to 200 ps after it (10,243 buffers to 9,493 cells in
  `hic_heat`).
- Sizes as top-level parameters: a reduced configuration (16 lock entries
  with 4 reserved, 32 copier tasks and slots, 2 decompress-only jobs) is
  linted and elaborated by `make reduced`, and `make reduced-test` runs
  `smoke`, `promote_read` and `demote` on N with it. The limits
  between the parameters (for example `COPY_TASKS` at least twice
  `LOCK_ENTRIES`) are not checked at elaboration, the walker checker keeps
  its bound of 32 contexts, and the testbench cannot take reduced host slot
  or cache sizes because it reaches into the cache macros.
- Simulation speed: `valgrind --tool=callgrind` counts 535,700 instructions
  a simulated cycle of `random` (N, seed 1, 16,088 cycles) on the merged
  design of this landing, against 626,600 on the last one, after the idle
  compressor and decompressor stages were made quiet (524,900 on that
  branch alone) and the lock table's checker and deadline sweep added about
  5%. `random_mig_sched` and `reconfig_bound` on F run close to or over the
  600-second limit of a top-level run on a loaded host. `--threads 2` was
  not measured.
- Coverage has not been run. The gate-level checks (`make gls-reset-<layout>`,
  `make gls-top-<layout>`) ran on a routed netlist only for `heat_n`, where both passed; on
  Yosys netlists of the layout sizes the reset check passed for all 16
  layouts and the top-level check for 11, while `comp`, `decomp` and
  `mcache` do not build (the testbench top has no engine or cache size
  parameters) and `port` failed `smoke` at 8 read and 4 write slots on the
  grace checker's `even_count` assertion, not traced; the layout now uses 2
  and 2, not run. A netlist with a heat candidate output tied low still
  passed `heat_promote`, so the top-level check is not shown to catch a
  broken netlist. The
  formal proofs are not part of CI. The allocator proof is bounded at depth
  10 and does not prove progress.
- `hic_core.v` (mostly wiring), `hic_mig_ctx.v`, `hic_mcache_bank.v`,
  `hic_alloc.v`, `hic_mig_copy.v` (its logic is about 500 lines, the rest
  instance wiring), `hic_lock.v`, `hic_mcache.v`, `hic_mig.v`,
  `hic_mig_copy_task.v`, `hic_alloc_engine.v`, `hic_port_rd.v`, `hic_cfg.v`
  and `hic_port_wr.v` are past 600 lines; the copier was split into four
  modules in this landing.
- Mutants: M24 is proved equivalent in both variants by `make
  formal-equiv` (run before the changes of `hic_heat` that moved its heat
  decay into `hic_heat_decay` and added the hot-page lanes, and not run
  since), and the killed mutant M25 fails the same proof. M07 and M29 stay
  waived by argument (reasons in `dv/mutants/waived.tsv`): M07's miter was
  run on an earlier `hic_lock` only, and the M29 proof of `hic_mig_ctx` did
  not finish in 20 minutes, so `make formal-equiv` fails on its rows. `make
  mutants` fails if any other row survives. M30's line left the copier
  with its restructuring, so M36 was drawn in its task table by
  `dv/mutants/draw.sh`, which keeps the table at 30 rows. M36 first
  survived the migration unit test, which now checks the info field of
  every error record against the Interface Specification and kills it.
  The other rows follow their lines into the merged RTL, and all 30 were
  run on it (27 killed, M07, M24 and M29 survived as waived). No mutant
  has been drawn for the promote, demote and far paths of `hic_mig`.
- CI time: the 2-core time of this landing was not measured. On 8 cores
  the clean-clone run took 1,876 s on a shared host against the aim of
  1,800, and the last landing's run took 739 s on a quieter one. The two
  testbench builds and the 264 top-level runs take most of it. A top-level
  run is stopped at 600 s of wall time, which a loaded host can reach with
  far less CPU time.
