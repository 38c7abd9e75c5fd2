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

- Two AXI4 512-bit host ports, INCR and WRAP bursts of 64-byte beats, 64
  read and 32 write lines outstanding per port, ID-ordered responses and
  same-line hazard checking across both ports.
- Metadata cache of 4,096 translation entries, 8-way, write-back, with 16 miss
  handlers and SECDED on the SRAM copy and on entries in DRAM.
- Near pages pass through with one metadata lookup, and zero pages are read
  without a DRAM access.
- Two AXI4 512-bit master ports carrying demand and metadata traffic.
- APB registers for geometry, enable, status, an error log of 16 records and
  ten event counters.

Only the features above are in the RTL of this landing. The known-issues list
below names the specified features that are not built yet.

## Build and test

```
make lint test elab
```

`lint` runs Verilator `-Wall` and slang on both variants, `test` runs the
self-checking unit and top-level tests and ends with a line of the form
"N passed, N failed", and `elab` reads the design into Yosys and checks for
latches, combinational loops and undriven or multiply driven nets. CI
(`.ci/run`) runs the same three targets and then `make mutants`, which applies
each one-line fault of `dv/mutants/mutants.tsv` to a copy of the RTL and runs
the test named for it. The tools are Verilator 5.052, slang and Yosys with
`read_slang`, which the machine image provides.

Outside CI, `make model` checks the Murphi protocol models with rumur (Debian
package `rumur`), and `make synth UNIT=<module>` synthesizes one unit with
Yosys and times it with OpenSTA on ASAP7 (about 20 minutes a unit).

## Measured results

The following table gives the targets of the specification and the values
measured in this landing, with the make target that measured each.

| Target | Required | Measured | Target that measured it |
|---|---|---|---|
| added latency of a near read with a metadata hit | at most 6 cycles | 6 cycles (both variants) | `make test-top`, test `latency` |
| throughput, random 64-byte reads and writes to near pages | at least 1.8 lines a cycle | 2.50 (variant N), 2.51 (variant F) | `make test-top`, test `throughput` |
| compressed size against liblz4's default compressor | within 115% | not measured, compressor not built | |
| largest host wait during shrink, range disable and far drain | at most 4,000 cycles | not measured, migration not built | |
| setup timing at 3.0 ns, slow corner, before placement | no negative slack | `hic_port` +122 ps, `hic_mcache` +39 ps | `make synth UNIT=hic_port`, `make synth UNIT=hic_mcache` |
| layout at 333 MHz in the ASAP7 flow | no negative slack, no DRC | not run | |

A metadata fill behind a stream of demand reads that all map to one master
port completed in 114 cycles (`make test-top`, test `starvation`). The
synthesis figures and worst paths are in the Hualpen-IMC Timing document.

## Known issues

The following features are specified but not built in this landing.

- Migration engine (promote, demote, compact, evacuate) and the table walker.
- LZ4 compression and decompression.
- Chunk, frame and far-frame allocator.
- Heat tracking and candidate queues.
- Far port (`m_far_` in variant F) and far-tier page handling. The far port
  stays idle in variant F.
- Lock table entries. The lock unit dispatches requests but holds no page
  locks.
- Grace-period counters. Nothing requests a grace period before the migration
  engine exists.
- Commands (INIT, RESIZE, RANGE_DISABLE, RANGE_ENABLE, COMPACT, FAR_DRAIN,
  FAR_ONLINE, FLUSH) and the command and completion queues. Tests load the
  translation table into the DRAM model directly.
- Policy shadow and active sets, the epoch sequencer and `ALLOC_TIMEOUT`.
  Their registers read 0 and answer PSLVERR.
- Interrupts. `IRQ_STATUS` and `IRQ_ENABLE` read 0 and answer PSLVERR, and
  `irq` stays low.
- A write to a zero or compressed page, a read of a compressed page and any
  access to a far page answer SLVERR with error log code `HIC_EC_NOT_IMPL`,
  because the units that serve them are not built.

The following checks and weaknesses are open.

- Coverage, the formal proofs, `make pnr` and the gate-level test have not
  been run. Synthesis was run unit by unit before placement only.
- A CI run (`.ci/run` on a clean clone, 8 cores) takes about 23 minutes, over
  the 10-minute aim. The mutant runs take about 17 of them, because every
  mutant rebuilds the top-level testbench.
- Before placement the worst hold slack of `hic_port` is -35 ps, on host
  write data into the write buffer macros against the 50 ps minimum input
  delay, with an ideal clock. The layout flow's hold repair has not been run
  to confirm it closes.
- 14 of the 30 mutants are drawn, for the units built so far. Mutant M09 (the
  reset value of `pc_tag` in `hic_lock`) is waived by argument, not by an
  equivalence proof.
- Errors in the metadata SRAM copy cannot be injected from any testbench, so
  their correction, refetch and pinning paths are untested.
- The planned tests of the verification plan, including every protocol-model
  counterexample test, wait for the lock table and migration engine.
- `hic_mcache` wakes requests that wait for a retry every 64 cycles in
  addition to the event that should wake them. No test has shown the event
  alone to be insufficient, and the extra wake-up has not been removed.
- A fill occupies two bank pipeline slots, and a miss whose victim is dirty
  waits for the write-back before its fill.
- `hic_arb` keeps write data staging in flops (about 18,000 flops), and
  `hic_port` has about 43,000 flops, mostly per-ID order tables, the hazard
  table and wait vectors.
