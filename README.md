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
| `rtl/` | SystemVerilog RTL; `rtl/tmc_top.f` lists the shipped build |
| `dv/` | reference model, testbench, unit and top-level tests, test runner |
| `doc/` | interface specification, architecture, unit notes, design review |
| `include/` | C register header for software |
| `tools/` | bindings of the simulator, synthesis, layout and equivalence tools |

## Use

`make ci` is the test command: it runs lint, the tests, the elaboration check
and the mutant runs, and ends with a line `N passed, N failed`. `make test`
runs the tests alone (`ONLY=regex` selects some). The tools each step uses are
listed in `tools/README.rst`.

## Measured results

Not measured yet.

## Known issues

None listed yet.
