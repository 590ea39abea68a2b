# Tellurite-MCE

Tellurite-MCE is an in-memory page compression engine. It compresses and
decompresses 4 KB and 16 KB pages in the LZ4 block format for a kernel that
moves cold pages into a compressed memory tier. Software posts 32-byte
descriptors on 16 submission rings in host memory and rings doorbells over
APB; the engine runs each job on one of four compression lanes or four
decompression lanes, moves all data over one 256-bit AXI4 manager port, and
writes a 16-byte completion record per job.

```
        APB                                                   AXI4 manager
         |                                                  AR R      AW W B
   +-----v------+   +-----------+   +-----------+         +-------+  +-------+
   | regs       |-->| queue mgr |-->| desc fetch|-------->|axi_rd |  |axi_wr |
   +------------+   +-----------+   +-----+-----+         +---+---+  +---+---+
         ^               ^                |                   |          ^
         |               |          +-----v------+            |          |
         |               |          | dispatch + |--job------>+---+------+--- 4 x clane
         |               |          | job table  |--job------>+---+------+--- 4 x dlane
         |               |          +-----+------+                       |
   +-----+------+        |                |                              |
   |  ras       |<-------+-------- events from every unit                |
   +------------+        |          +-----v------+                       |
                         +----------| cpl writer |-----------------------+
                                    +------------+
```

## Features

- LZ4 block-format compression in byte mode (greedy hash search over byte
  positions) and word mode (word-aligned probes and whole-word matches), with
  an output that is a fixed function of the page and the mode.
- Decompression of any conforming LZ4 block, with every field checked before
  use and a decode cause reported for corrupt input.
- Zero and same-filled pages reported as a pattern with no data written.
- CRC-32 of every page and of every compressed stream; optional verify mode.
- SECDED on page buffers, parity on hash tables, per-job watchdog, error log.
- 16 queues with weighted round-robin, enable, drain and abort, and interrupt
  coalescing by count and by time.
- A completion writer that keeps several records of a queue in flight and
  joins records of one queue into bursts.
- RAM arrays over 4,096 bits mapped onto the ASAP7 fakeram and fakeregfile
  macros, with simulation models of those macros in `rtl/macros`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL; `rtl/tmc_top.f` lists the shipped build (written by `dv/gen_filelist.sh`) |
| `dv/` | reference model, testbench, unit and top-level tests, test runner, seed sweep, coverage and mutant scripts, gate-level testbench |
| `formal/` | SymbiYosys proofs, their simulation twins, and one mutant equivalence proof (eqy) |
| `doc/` | interface specification, architecture, unit notes, design review, verification and formal records |
| `syn/` | timing constraints, the macro list, the layout configuration and the layout report script |
| `include/` | C register header for software |
| `tools/` | bindings of the simulator, synthesis, layout and equivalence tools |

## Use

`make ci` is the test command. It runs lint (Verilator `-Wall` and slang),
the elaboration check of synthesis, the formal proofs and their simulation
twins, the unit and top-level tests, line, branch and cover-point coverage of
the same tests in Verilator, and the mutant runs, and ends with a line
`N passed, N failed`. `make test` runs the tests alone (`ONLY=regex` selects
some), `make coverage` runs the coverage step alone, and `make seeds
TEST=abort FIRST=1 COUNT=20` runs one top-level test over a range of seeds.
`make synth` and `make synth-units` synthesize the top and each unit. Outside
CI, `make pnr` lays out each child of `tmc_top` alone (the whole top, about
1.3 million cells, is not laid out), `make pnr-report` prints their figures,
`make equiv` proves each routed unit equal to its RTL, and `make gate-smoke`
and `make gate-reset` run the synthesized top in the simulator. Which tool
runs each step is listed in `tools/README.rst`. The build needs the lz4
library and zlib (Debian packages `liblz4-dev` and `zlib1g-dev`).

## Measured results

Targets are those of the requirements. The memory model runs at a fixed
latency of 80 cycles for the throughput and latency figures.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Compression throughput, word mode, 4 lanes, 512 corpus pages | at least 26 input bytes a cycle | 29.12 | `make test`, test `top_throughput` |
| Compression throughput, byte mode, 4 lanes, 512 corpus pages | at least 12 input bytes a cycle | 13.44 | `make test`, test `top_throughput` |
| Decompression latency, 4 KB page at about half size, doorbell to completion B | at most 700 cycles | 666 (worst of 6 pages) | `make test`, test `top_latency` |
| Byte-mode size against the lz4 library's default compressor, 512 corpus pages | within 8% | 6.6% larger | `make test`, test `top_ratio` |
| Corrupted pages flagged, of 20,000 | at least 99.9% | 100% (20,000) | `make test`, test `top_detect` |
| Completion records written while records wait, one queue | at least one every 4 cycles (250 per 1,000) | 875 per 1,000 cycles | `make test`, test `top_cpl_rate` |
| Line coverage of `rtl/`, CI test list in Verilator | at least 90% | 99.3% (878 of 884 points) | `make coverage` |
| Branch coverage of `rtl/`, CI test list in Verilator | at least 90% | 98.9% (1,135 of 1,148 points) | `make coverage` |
| Cover points of the test plan | every bin hit or given a reason | 138 of 210 hit, 72 empty, each with a reason | `make coverage` |
| Decompression stays in the page and the stated length, never idles 8 cycles in a row, ends within 4,240 cycles not spent waiting on memory (256-byte page, any input) | proof at a small size | proved without a depth bound (k-induction) | `make formal-ddecode`, `make formal-ddecode_time` |
| Exactly one completion per accepted descriptor (two queues, one lane of each kind, aborts, errors, watchdog) | proof at a small size | proved without a depth bound, in two parts | `make formal-once`, `make formal-cpl_once` |
| Page buffer filled in whole lines from the compression lane's ports | proof | proved without a depth bound (k-induction) | `make formal-fill` |
| CI wall time, `.ci/run` in a clean clone, 8 cores | about half an hour | 22 min 1 s (148 passed, 1 known failure) | `make ci` |
| Clock, ASAP7 slow corner, whole top, synthesis estimate | 2,353 ps | met, 2 ps to spare | `make synth` |
| Clock, ASAP7 slow corner, each unit alone, synthesis estimate | 2,353 ps | met by every unit | `make synth-units` |
| Layout at 2,353 ps: `tmc_axi_rd`, `tmc_axi_wr`, `tmc_sched`, `tmc_ctl` | routed, no DRC, no negative WC setup or BC hold slack | met by all four (worst setup 138 ps, worst hold 28 ps) | `make pnr`, `make pnr-report` |
| Layout at 2,353 ps: `tmc_clane`, `tmc_dlane` | as above | not routed (see known issues) | `make pnr` |
| Routed units equal to their RTL | proof | proved for the four routed units | `make equiv` |
| Synthesized top in the simulator | one top-level test passes; every control output known after reset from X | `top_smoke` and `top_verify` pass; reset check passes | `make gate-smoke`, `make gate-reset` |

Details of the test plan are in `doc/verification.rst`, of the proofs in
`doc/formal.rst`, and of synthesis and layout in `doc/implementation.rst`.

## Known issues

Each line is a missed target, a feature not yet built or a weakness found,
with its reason.

- `tmc_clane` and `tmc_dlane` do not route at 2,353 ps after two attempts
  each: about nine in ten router DRC faults are metal-4 spacing faults along
  the pin side of the `fakeregfile_128x64` macros (4,493 and 3,194 faults at
  the best attempts). No timing path failed. They have no equivalence proof.
  The whole top is laid out only as its units.
- The whole top meets the clock in synthesis with only 2 ps to spare. Three
  register-to-port segments of the lanes (one flip-flop and one inverter each)
  show -8, -5 and -1 ps against the lanes' own port budgets, although the
  whole paths through those ports meet the clock (`doc/implementation.rst`).
- `make pnr-report` and `make equiv` fail as a whole, because the two lanes
  have no routed netlist. Their layout was last attempted on earlier RTL and
  not repeated.
- The macros' Liberty files give one operating point, so their timing is the
  same at the slow and the fast corner.
- The decompression bounds are proved on a 256-byte page only, where literal
  runs of 270 bytes or more always overrun the page, so the second literal
  extension byte is checked in simulation on 4 KB pages only. The proved
  cycle bound counts only cycles that do not wait on memory, and the job
  watchdog covers memory that never answers.
- Exactly one completion per accepted descriptor is proved in two parts that
  meet at the completion writer's input. The fetcher part assumes the
  fetcher's own rule that it accepts a descriptor only into a free prefetch
  slot, which is checked in simulation only. After a record write error,
  later records of that queue are written but not published, the one stated
  exception.
- `ram_1r1w` fails in Verilator only, because its check that a same-address
  read and write returns X cannot hold in two-state values. The simulator
  runs the check.
- A page-buffer fill assertion of the match finder fired once in a top-level
  drain run and has not been reproduced (25 `cmf_unit`, 58
  `clane_cmf_unit` and over 100 `top_drain` seeds, seeds 1 to 20 of six other
  top-level tests, seeds 21 to 30 of eight, and seeds 5 to 34 of `top_random`, with
  `make seeds`). `make formal-fill` proves it unreachable from the compression
  lane's ports for any jobs, stops, read errors, halts and resets, assuming
  that 16 KB jobs go only to idle lanes and that read bursts return all their
  beats in order. A read port that returns a short or long burst, a break of
  the 16 KB rule by the dispatcher, or an X in simulation remain possible
  causes. The cause is not known.
- The decompression input buffer and the compression fill queue carry no
  protection. An error there is found only by the page CRC on decompression,
  or by verify mode.
- Records of different queues never share a burst, so with queues
  interleaved one record at a time the writer is limited to eight records per
  write round trip.
- Corrected words are not written back (no scrubbing), so a word with a
  single-bit error is corrected, counted in `CNT_ECC_CORR` and logged at every
  read (`doc/interface.rst`), and a second flip in it later becomes an
  uncorrectable error.
- The random mixed-traffic test rarely places a record in the cycle of a
  time-coalescing raise, so `top_irq` checks that rule directly.
- Mutant M01 survives its test. It is proved equivalent by eqy as the lane
  reads it (`make formal-m01`, about 30 minutes, outside CI). M05 and M10 are
  waived as equivalent by reasoning (`dv/mutants_units.txt`).
