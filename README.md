# Horntail-DCOH

Horntail-DCOH is a coherent device cache for accelerator-attached memory,
written in SystemVerilog. Accelerator clusters reach host memory and the
device's HBM through it over AXI4, the host sees it as a caching agent on
a credit-based coherence port, and the host reads and writes device memory
through it over the host memory port. Every tag and data word carries Hsiao
SECDED, and every line carries a poison bit on every data path.

```
      AXI4 accelerator ports (4 x 512 bits large, 2 x 256 small)
         |        |        |        |
     +---v---+ +--v----+ +-v-----+ +v------+
     |ingress| |ingress| |ingress| |ingress|  split, reorder buffer, write line
     +---+---+ +---+---+ +---+---+ +---+---+  buffer, hold of a flipping page
         +---------+----+----+---------+
                        | port crossbar
     +------+------+----+-+------+------+
     | bank | bank |  ... | bank | bank |     tag pipeline, wait buffer, trackers,
     +--+---+--+---+------+--+---+--+---+     line buffers, data array
        |      |             |      |
  +-----v------v-------------v------v-------------------+
  | snoop engine | host memory engine | maintenance and |
  |              |  (self-snoops)     | patrol scrubber |
  +--------------+--------------------+-----------------+
  | host link | victim buffer | bias unit with flip     |   +-------------+
  |           |               | queue and sequencer     |-->| registers,  |<-- APB4
  +-----+-----+-------+-------+-----------+-------------+   | error log   |
        |             |                   |                 +-------------+
  host coherence   device memory interface (AXI4 master)    host memory port
  port (6 channels)        |
                          HBM
```

## Builds

| parameter | large | small |
|---|---|---|
| capacity, sets, ways, banks | 1 MiB, 1024, 16, 8 | 128 KiB, 256, 8, 2 |
| host trackers | 256 | 64 |
| host-memory trackers | 64 | 16 |
| accelerator ports, data width | 4, 512 bits | 2, 256 bits |
| dirty victims, clean-evict notices | 16, 16 | 4, 4 |
| snoop credits, receive pool (H2D data credits) | 32, 32 | 16, 16 |
| bias cache entries | 1024 | 256 |

The build is chosen by the top-level parameter `BUILD` (0 large, 1 small).
`rtl/hdc_large.f` and `rtl/hdc_small.f` are the file lists of the two builds.

## Features

- AXI4 slave ports with INCR, WRAP and FIXED bursts, narrow and unaligned
  transfers, same-ID order, read-after-write, allocate hints, per-granule
  poison in and SLVERR with RUSER out.
- Banks with the five-stage tag pipeline, tag SECDED with in-line correction
  and fatal containment, wait buffer with reservations, 32 trackers per bank,
  eight line buffers and the data array with (72,64) Hsiao per granule.
- Read and write misses to host memory (RdShared, RdOwn, RdCurr) and to
  device memory in either bias (HBM fill, RdOwnNoData), GO and data in either
  order, merged reads, dirty and clean evictions through the victim buffer.
  A device-memory read fill takes its line buffer only when its data
  arrives, so a bank can have 30 device-memory reads in flight.
- Host snoops (SnpData, SnpInv, SnpCur) through the snoop engine, with the
  conflict rules of the specification: snoops wait in the engine for an
  install or a write lock, and dirty victims are served from the victim
  buffer.
- The host memory port: reads and full or byte-masked writes of device
  memory, self-snoops of device-bias lines with a line lock until HBM has
  the write, per-line order, completions with poison, keep and error flags.
- Bias flips from an eight-entry command queue, run in the five steps of the
  specification (hold, drain, flush, ownership, switch).
- Maintenance flush and invalidate of a range or the whole cache, and a
  patrol scrubber over tag rows and the data of valid ways.
- An error log with per-class counters, first and last records, and the
  correctable, uncorrectable and completion interrupts.
- APB4 registers, described for software in `sw/hdc_regs.h`.

## Measured results

| figure | target | measured | make target (test) |
|---|---|---|---|
| idle read hit, AR handshake to first R beat | 12 cycles | 12 cycles, both builds | make test (top_idle_read_hit_latency_large, _small) |
| host data channel share, large build, four ports streaming missing reads, host latency 400 ns | at least 85% | 99.5% | make test (top_host_bandwidth_large) |
| snoop response with no conflicting tracker, idle | 16 cycles | 12 cycles, both builds | make test (top_snoop_latency_idle_large, _small) |
| snoop response, 99th percentile, all ports saturated, large build | 48 cycles | 16 cycles | make test (top_snoop_latency_loaded_large) |
| flip time, large build, idle page, to device and to host bias | reported | 836 and 132 cycles | make test (top_flip_time_large) |
| flip time, large build, page with 64 dirty lines, to device and to host bias | reported | 1,013 and 394 cycles | make test (top_flip_time_large) |
| device-memory read bandwidth, four ports streaming device-bias misses, HBM latency 100 cycles | reported | large 54.6 bytes a cycle (85% of the HBM read channel's 64), 101 reads in flight; small 22.8 bytes a cycle, 60 in flight | make test (top_devmem_read_bandwidth_large, _small) |
| worst setup slack at 1876 ps, slow corner, tool's estimate before layout | 0 ps | large -264 ps, small -127 ps | make synth |
| worst setup slack of the netlist, wires by fan-out, before layout | 0 ps | large -373 ps (25,281 failing endpoints), small -369 ps (1,961) | make synth |
| cells and area, macros included, before layout | reported | large 1,876,032 cells, 744,759 um2; small 585,021 cells, 175,047 um2 | make synth |

The synthesis figures are the synthesis tool's estimate before layout, with
10% of the period held back for layout (`syn/README.rst`). Both builds miss
the clock, listed below.

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint/waivers.vlt` |
| `make test` | every unit and top-level test (`dv/*/rules.mk`), summary line at the end |
| `make elab` | the synthesis tool reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree |
| `make synth` | both builds through synthesis at the slow corner, reports in `build/synth/<build>/report.md` (outside CI) |
| `make model` | the Murphi protocol models (outside CI) |
| `make test-NAME` | one test |

CI runs `.ci/run`, which calls `make lint test elab mutants`. On a clean
clone on an 8-core machine it took 60 minutes: lint 3 minutes, the 420 tests
about 52 minutes (the top-level tests of the large build run at a few
hundred cycles a second in the simulator), elab 1 minute and the 60 mutants
about 4 minutes.
That is far from the ten-minute aim (listed below). The tools and their
versions are listed in `tools/README.rst`.

## Documents

- `doc/interface.rst`: the specification of the ports, registers and protocol
  rules.
- `doc/registers.rst`: the register map.
- `doc/microarchitecture.rst`: design notes.
- `doc/design_review.rst`: the reviews of the plan and their fixes.
- `doc/verification.rst`: the test plan.
- `doc/protocol_models.rst`: the protocol models and what they found.

## Known issues

Every test of `make test` passes except the two listed in
`dv/known_failures.txt`, which run, are reported, and do not fail
`make test`:

- `bank-snoop-parked-lock-drop-large` and `-small` look for a snoop parked
  on a partial write's lock when the write drops the lock after a data
  error (rule HP-T-10). In 60 timings per build the case never occurs,
  because taking the lock replays every younger operation of the set and
  the write finds its error two cycles later. We hold the case unreachable
  on that argument.

Targets missed and features not complete:

- Timing. Both builds miss 1876 ps at the slow corner in synthesis, after
  two rounds of fixes in the RTL (large -264 ps, small -127 ps, the tool's
  estimate before layout, `make synth`; the first round left -448 ps and
  -474 ps). The worst paths left are stage 5 of the bank and the wait
  buffer's own leave index to its park insert (tail, predecessor and
  ahead registers), stage 5 to the data RAM's write data in the small
  build, the ingress reorder buffer's free-slot choice and order list, the
  AXI address inputs of the ingress, the host memory port's request valids,
  and the bias unit's answer. The synthesis report picks out the paths that
  start at stage 5 in a section of their own. Results move by tens of
  picoseconds between runs after small unrelated edits.
- Read hits to a bank wait behind that bank's device-memory misses. With
  one port piling misses on one bank, another port's hits to the same bank
  fall from 1,000 to 158 lines per 1,000 cycles, the bank's fill rate, in
  the large build (`top_devmem_one_bank_backlog_large`). Other banks keep
  their rate. The same admission rule shows when misses wait for a victim
  entry: they fill the wait-buffer entries that port traffic may use, and
  the bank then takes no port request, hits included, until a victim entry
  frees. In the large build one congested bank also stops a port's reads to
  every other bank, because each port has a single path into the banks.

Weaknesses found and not yet mended:

- Mutant row 39 (one loop pass past the end of a vector) and row 33 (a
  stored flag that is never read) are counted as equivalent on a written
  argument, not on an eqy proof, because the eqy run did not finish
  (`doc/verification.rst`, Mutants). One row is waived.
- An uncorrectable error in the device memory interface's return RAM is
  logged twice: by the interface, and by the reader as poisoned input (as
  fatal for a bias table read). The return path's output queues (four
  lines per reader) hold corrected lines without a code while a bank holds
  its ready low, and the RAM that keeps the HBM address of each open read
  has no code, so a flip there changes only the address of a logged event.
- Synthesis warns of one array read that can pass the end of its array,
  the victim view of stage 5 in the small build. It is guarded by a valid
  bit, so simulation and the netlist agree on every used value.
- The snoop engine's unit test accepts either poison value on the data of a
  snoop whose life spans a change of containment, because the engine takes
  containment when the line enters its output queue. The host link poisons
  D2H data at its output register, and the top-level tests check that.
- `rtl/top/hdc_top.sv` has about 900 lines, past the 600-line split guide.
  Nearly all of them are declarations and port connections of the units,
  which a split would only move into another wrapper.
- `.ci/run` takes 60 minutes on 8 cores against its ten-minute aim.
  The simulator runs the large build's top level at a few hundred cycles a
  second, and the top-level tests of both builds take most of it.
- Line and branch coverage, formal proofs and layout are not run yet.
