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

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL; `rtl/tmc_top.f` lists the shipped build (written by `dv/gen_filelist.sh`) |
| `dv/` | reference model, testbench, unit and top-level tests, test runner, mutant script |
| `formal/` | SymbiYosys proofs and their simulation twins |
| `doc/` | interface specification, architecture, unit notes, design review, verification and formal records |
| `syn/` | timing constraints and the layout configuration |
| `include/` | C register header for software |
| `tools/` | bindings of the simulator, synthesis, layout and equivalence tools |

## Use

`make ci` is the test command. It runs lint (Verilator `-Wall` and slang),
the elaboration check of synthesis, the formal proofs, the unit and top-level
tests, and the mutant runs, and ends with a line `N passed, N failed`.
`make test` runs the tests alone (`ONLY=regex` selects some), `make
test-top-verilator` runs the top-level tests in Verilator, and `make synth`
and `make synth-units` synthesize the top and each unit. Which tool runs each
step is listed in `tools/README.rst`. The build needs the lz4 library and
zlib (Debian packages `liblz4-dev` and `zlib1g-dev`).

## Measured results

Targets are those of the requirements. The memory model runs at a fixed
latency of 80 cycles for the throughput and latency figures.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Compression throughput, word mode, 4 lanes, 512 corpus pages | at least 26 input bytes a cycle | 29.38 | `make test`, test `top_throughput` |
| Compression throughput, byte mode, 4 lanes, 512 corpus pages | at least 12 input bytes a cycle | 13.44 | `make test`, test `top_throughput` |
| Decompression latency, 4 KB page at about half size, doorbell to completion B | at most 700 cycles | 661 (worst of 6 pages) | `make test`, test `top_latency` |
| Byte-mode size against the lz4 library's default compressor, 512 corpus pages | within 8% | 6.6% larger | `make test`, test `top_ratio` |
| Corrupted pages flagged, of 20,000 | at least 99.9% | 100% | `make test`, test `top_detect` |
| Clock, ASAP7 slow corner, each unit alone | 2,353 ps | met by every unit | `make synth-units` |
| Clock, ASAP7 slow corner, whole top | 2,353 ps | missed by 25 ps (see known issues) | `make synth` |

Details of the test plan are in `doc/verification.rst`, of the proofs in
`doc/formal.rst`, and of synthesis in `doc/implementation.rst`.

## Known issues

Each line is a missed target, a feature not yet built or a weakness found,
with its reason.

- The whole top misses the 2,353 ps clock at the slow corner by 25 ps by the
  synthesis estimate (`make synth`; worst path from the compression lane's
  packer to the write engine's AW input, next the dispatcher's lane
  reservation). Two rounds of fixes brought it from -323 ps; every unit alone
  meets the clock (`make synth-units`).
- The RAM wrappers do not yet map their arrays to ASAP7 macros. Synthesis
  keeps them as black boxes with guessed read timing, and areas exclude the
  RAMs.
- `make pnr` and the equivalence check are not built. One unit
  (`tmc_axi_rd`) was taken through the layout flow by hand; no routed netlist
  of the block exists.
- The coverage target (90% of lines and branches in Verilator, with the test
  plan's cover points) is not built, so CI measures no coverage.
- Formal proofs cover the FIFO, register slice, both AXI engines and the job
  table. The decompression bounds and exactly-once completion across the
  whole block are not proved, and the write engine's proofs are bounded at
  10 cycles (`doc/formal.rst`).
- Hash-table parity errors and page-buffer SECDED errors are injected only in
  the unit tests of the match finder and the copy engine; the top-level
  testbench has no way to inject them.
- Byte mode reaches about 2.3 input bytes a cycle per lane on text-like
  pages, below the 3 a lane that the corpus average needs; the corpus target
  is met.
- The completion writer keeps one record in flight per queue, which limits a
  single busy queue to one completion per write round trip.
- `o_ecc_corr` pulses once per corrected word per line read, so
  `CNT_ECC_CORR` can count one bad word more than once.
- A page-buffer fill assertion of the match finder fired once in a top-level
  drain run and could not be reproduced since.
- Two of the 30 mutants survive (`dv/mutants.tsv`): M01 changes a reset
  value that is read only under a valid that is low after reset, and is not
  yet proved equivalent; M12 only slows the match finder's literal reads, and
  no test checks that rate. Two more survivors (M05, M10) are waived as
  equivalent, with the reasons in `dv/mutants_units.txt`.
- The top-level tests run in the simulator in CI; their Verilator build
  (`make test-top-verilator`) is not part of CI.
