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
variants.

- Two AXI4 512-bit host ports, INCR and WRAP bursts of 64-byte beats, 64
  read and 32 write lines outstanding per port, ID-ordered responses and
  same-line hazard checking across both ports.
- Metadata cache of 4,096 translation entries, 8-way, write-back, with 16 miss
  handlers and SECDED on the SRAM copy and on entries in DRAM.
- Near pages pass through with one metadata lookup, and zero pages are read
  without a DRAM access.
- Two AXI4 512-bit master ports carrying demand, metadata and migration
  traffic in three classes with reserved credits.
- APB registers for geometry, enable, status, the shadow and active policy
  sets, the epoch, the command and completion queues, interrupts, an error
  log of 16 records and ten event counters.

The following units are in the RTL, wired into the core and pass their own
unit testbenches, but the paths through them are not yet enabled or not yet
passing at the top level (see the known issues).

- `hic_lock`: 32-entry page lock table with per-line copy state, holding and
  replay of all 192 host line slots, two-epoch grace periods and
  `ALLOC_TIMEOUT`. Its table, dirty-line and hold logic are proved without a
  depth bound by `make formal-lock`.
- `hic_mig`: 32 migration contexts, the line copier on the migration class,
  decompress-only jobs, and the command block with the table walker (INIT,
  RESIZE, RANGE_DISABLE, RANGE_ENABLE, COMPACT, FLUSH, FAR_DRAIN, FAR_ONLINE).
- `hic_comp`: four LZ4 block compressors, 8 bytes a cycle each, with the
  parse stated in the interface specification and predicted byte for byte by
  the reference model.
- `hic_decomp`: four LZ4 block decompressors, up to 16 output bytes a cycle,
  with malformed-block detection.
- `hic_alloc`: chunk, frame and far-frame pools with free caches refilled
  from the bitmaps, bounds checked at hand-out. `make formal-alloc` proves no
  double hand-out and no hand-out outside a bound to a depth of 10.
- `hic_heat` (sampling, sweep, candidate queues) and, in variant F, `hic_far`
  (the `m_far_` master).

## Build and test

```
make lint test elab
```

`lint` runs Verilator `-Wall` and slang on both variants, `test` runs the
self-checking unit and top-level tests and ends with a line of the form
"N passed, N failed", and `elab` reads the design into Yosys and checks for
latches, combinational loops and undriven or multiply driven nets. The unit
testbenches are in `dv/<unit>/`, each a make fragment that adds its target to
`test`. `test-corpus` builds the page corpus at test time from the installed
files listed in `dv/tests/cases/corpus.list` and fails if one is missing.
CI (`.ci/run`) runs the same three targets and then `make mutants`, which
applies each one-line fault of `dv/mutants/mutants.tsv` to a copy of the RTL
and runs the test named for it. The tools are Verilator 5.052, slang and
Yosys with `read_slang`, which the machine image provides, and liblz4 (Debian
package `liblz4-dev`), which `.ci/run` installs.

Outside CI, `make test-top-pending` runs the top-level tests of the features
that do not pass yet, `make formal-alloc` and `make formal-lock` run the
SymbiYosys proofs, `make formal-equiv` the equivalence proofs of waived
mutants, `make model` checks the Murphi protocol models with rumur
(Debian package `rumur`), and `make synth UNIT=<module>` synthesizes one unit
with Yosys and times it with OpenSTA on ASAP7 (10 to 30 minutes a unit).

## Measured results

The following table gives the targets of the specification and the values
measured in this landing, with the make target that measured each.

| Target | Required | Measured | Target that measured it |
|---|---|---|---|
| added latency of a near read with a metadata hit | at most 6 cycles | 6 cycles (both variants) | `make test-top`, test `latency` |
| throughput, random 64-byte reads and writes to near pages | at least 1.8 lines a cycle | 2.49 (both variants) | `make test-top`, test `throughput` |
| compressed size against liblz4's default compressor | within 115% | 105.0% (1,536 chunks against 1,463 over 291 corpus pages) | `make test-corpus` |
| largest host wait during shrink, range disable and far drain | at most 4,000 cycles | not measured, the migration path does not pass its tests yet | `make test-top-pending`, test `reconfig_bound` |
| setup timing at 3.0 ns, slow corner, before placement | no negative slack | every unit synthesized alone meets it but `hic_lock`, which misses by 103 ps on one input path | `make synth UNIT=<unit>`, Hualpen-IMC Timing, Section 2 |
| layout at 333 MHz in the ASAP7 flow | no negative slack, no DRC | not run | |

A metadata fill behind a stream of demand reads that all map to one master
port completed in 114 cycles (`make test-top`, test `starvation`). Each
compressor engine takes 519 to 1,083 cycles a page alone, and the four
together 17.6 bytes a cycle over the corpus (`make test-comp`, test
`throughput`, and `make test-corpus`). Each decompressor engine stays within
the bound of HIC-ENG-02 on every page class, and the four together give 18.1
bytes a cycle (`make test-decomp`, test `throughput`). A metadata miss whose
victim is dirty dispatches 61 cycles after its lookup with a 40-cycle DRAM,
because the victim's write-back and the fill are issued together (`make
test-mcache`, test `dirty_victim`; 105 cycles when the fill waited for the
write-back).

## Known issues

Features specified but not working in this landing:

- Promotes and decompress-only reads are built but not enabled
  (`MigEnable` in `hic_core`), because the promote tests do not pass in the
  integrated block. The copier deadlock that stopped `promote_write` and
  `compact` (zero-page fills in the go queue holding back claims of
  decompressed lines) and an ACQUIRE issued for a context that a demand
  promote had taken are fixed; with promotes enabled, `compact` then runs to
  its completion and ends with 704 pages moved where the model expects 850,
  `alloc_timeout` answers a write SLVERR where the model expects OKAY, and
  `promote_write`, `promote_err` and `write_mid_compress` did not finish
  within the 600-second run limit on a loaded machine, so their result is
  not known. Reads of compressed pages and writes to zero or compressed
  pages therefore answer as HIC-TMP-01 of the specification says, and
  background demotion is held off with them.
- Demand accesses to far pages: `hic_lock` has no path to `hic_far`. Far
  pages answer HIC-TMP-01. Far-page promotion candidates of `hic_heat` have
  no consumer. `hic_port` takes far write completions (`fb_*`), tied idle
  until the lock path exists.
- Commands do not pass their top-level tests. `commands` expects a queued
  FLUSH to complete within about 20 cycles, while a FLUSH walks 128 sets a
  bank first. `init_flush` expects INIT to free the locations of an error
  page, which HIC-MD-08 forbids. `pinned_command` runs INIT before anything
  pins the set. `resize_fail` completes a RESIZE with no room as OK after
  1,291 moves where NO_SPACE is expected (cause not found), and
  `resize_shrink` and `resize_grow` need promotes. The end-of-test table
  check still reads DRAM without a FLUSH (HIC-TMP-03), because `apb_regs`
  writes an invalid command into CMD_PUSH whose completion the final FLUSH
  then reads as its own.
- Every test of `make test-top-pending` fails or runs out of time: the
  promote, demote, allocation time-out, resize, range, compact, command,
  heat, policy, interrupt, far and reconfiguration-bound tests, and the
  protocol-model counterexample tests. Every test that commits a policy
  waits for the first epoch tick at 1,000,000 cycles, which takes about 20
  minutes of simulation on a loaded machine, past the run limit.
- A META_UNC record of an uncorrectable entry found in the SRAM copy by a
  migration or a FLUSH carries tag 0, which `hic_port` resolves to the ID of
  the burst in read slot 0 of port 0, where the specification gives ID 0.
  No testbench can inject errors into the SRAM copy, so this is untested.

Review findings and weaknesses that are open (Hualpen-IMC Design Review,
Section 3):

- DR-23 and DR-24: the priority group of the migration class has no cap on
  its share, and the bound of HIC-MIG-14 leaves out decompress-only jobs and
  the compressor's time.
- DR-25: a forwarded line that waits 16 cycles behind downstream returns
  stops the issue of new read lines on its port until it is taken. The wait
  is bounded by the returns in flight, and no top-level test produces
  forwarded lines while promotes are held off, so the path is untested.
- DR-30: a host write to a line whose copy read is in flight is served at the
  source, so a read and a write of one DRAM line are in flight together.
- A line whose frame write fails stays in flight, so its held requests wait
  for the commit or release. Completions without memory access are not
  counted in grace periods.
- `hic_alloc`'s free-frame count is exact only after an INIT that clears the
  bitmaps, so with tables loaded directly walker frame requests can be
  refused at the reserve.

Figures and checks that are missed or not run:

- Area: `hic_port` is 225,839 cells and `hic_mcache` 290,885 cells before
  placement, against the aim of 120,000 each, the best figures after two
  attempts. The second attempt on `hic_port` got per-submodule figures only
  (the read channels' transaction and slot tables, the hazard table's 512
  range compares, failed-line tables and write queues held in flops). The
  second on `hic_mcache` moved the fill and write-back payloads into
  register-file macros and removed four flag read ports a bank, but the unit
  has not been synthesized again. `hic_decomp` (280,960), `hic_mig`
  (247,762) and `hic_comp` (210,303, with 208 register-file macros for three
  history copies and the hash tables of each engine) are also far larger
  than a production block would carry.
- Whole-design synthesis did not finish: `make synth UNIT=hic_top_n` was
  still in generic optimization after 48 minutes when the shared host ran out
  of memory, so every figure comes from a unit synthesized alone (Hualpen-IMC
  Timing, Sections 2 and 3). `hic_lock` alone maps to 259,431 cells and
  misses 3.0 ns by 103 ps on paths from its `dp_tag` input, which select a
  held request and add its line address in one cycle (Hualpen-IMC Timing,
  Section 5; the fix is not made). Hold slack before placement is
  -35 ps on host write data into the `hic_port` buffer macros, -21 ps on
  `hic_lock`'s `dq_ready` to `dp_ready` and -14 ps on the `hic_alloc`
  geometry inputs; the layout flow's hold repair has not been
  run. No size of the block (outstanding requests, lock entries, migration
  contexts, cache sets, engines) is a parameter of the top level yet, so a
  reduced layout cannot be run from the same RTL.
- Coverage, `make pnr` and the gate-level test have not been run. The
  formal proofs are not part of CI. The allocator proof is bounded at depth
  10 and does not prove progress.
- Errors in the metadata SRAM copy cannot be injected from any testbench, so
  their correction, refetch and pinning paths are untested.
- `hic_mig_copy.v`, `hic_mig_ctx.v`, `hic_mcache_bank.v`, `hic_alloc.v`,
  `hic_lock.v`, `hic_port.v` and `hic_port_rd.v` are past the 600-line split
  guideline.
- Mutants: M24 is proved equivalent in both variants by `make
  formal-equiv`, and the killed mutant M25 fails the same proof. M07 and M29
  stay waived by argument (reasons in `dv/mutants/waived.tsv`): M07's miter
  was run on an earlier `hic_lock` only, and the M29 proof of `hic_mig_ctx`
  did not finish in 20 minutes, so `make formal-equiv` fails on its rows.
  `make mutants` fails if any other row survives.
- CI time is over its aims. On a clean clone `.ci/run` took 43 minutes
  (aim 30), of which `make lint test elab` took 18 minutes (aim 10), while
  other builds shared the machine. The two top-level testbenches take about
  15 minutes to build side by side with the unit tests, and each top-level
  mutant (M01, M03, M12, M14) rebuilds one of them.
