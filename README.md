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
  poison in and SLVERR with RUSER out. The crossbar keeps one queue per bank
  for each port, so a bank that cannot take a request holds back only that
  port's requests to it.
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
| host data channel share, large build, four ports streaming missing reads, host latency 400 ns | at least 85% | 99.6% | make test (top_host_bandwidth_large) |
| snoop response with no conflicting tracker, idle | 16 cycles | 12 cycles, both builds | make test (top_snoop_latency_idle_large, _small) |
| snoop response, 99th percentile, all ports saturated, large build | 48 cycles | 18 cycles | make test (top_snoop_latency_loaded_large) |
| flip time, large build, idle page, to device and to host bias | reported | 836 and 132 cycles | make test (top_flip_time_large) |
| flip time, large build, page with 64 dirty lines, to device and to host bias | reported | 1,014 and 388 cycles | make test (top_flip_time_large) |
| device-memory read bandwidth, four ports streaming device-bias misses, HBM latency 100 cycles | reported | large 54.6 bytes a cycle (85% of the HBM read channel's 64), 101 reads in flight; small 24.6 bytes a cycle, 60 in flight | make test (top_devmem_read_bandwidth_large, _small) |
| one port piling device-memory misses on one bank, large build: hits of another port to that bank, and reads of the same port to other banks, lines per 1,000 cycles | reported | 42.7 (1,000 without the misses) and 557 (500 without) | make test (top_admission_device_misses_other_port_large, _same_port_large) |
| worst setup slack at 1876 ps, slow corner, tool's estimate before layout | 0 ps | large -87 ps, small -42 ps | make synth |
| worst setup slack of the netlist, wires by fan-out, before layout | 0 ps | large -352.1 ps (7,316 failing endpoints), small -313.8 ps (1,643) | make synth |
| cells and area, macros included, before layout | reported | large 2,034,526 cells, 768,824 um2; small 636,478 cells, 182,542 um2 | make synth |
| proofs of the trackers, stage 5 and the snoop engine at 4 trackers and 2 sets | every run proved | 3 of 4 runs proved by induction (704 assertions), 1 listed as a known failure | make formal |

The synthesis figures are the synthesis tool's estimate before layout, with
10% of the period held back for layout (`syn/README.rst`). Both builds miss
the clock, listed below. Line, branch and cover-point coverage
(`make coverage`) was run only in part, listed below.

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint/waivers.vlt` |
| `make test` | every unit and top-level test (`dv/*/rules.mk`), summary line at the end |
| `make elab` | the synthesis tool reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make formal` | the proofs of the trackers, stage 5 and the snoop engine at 4 trackers and 2 sets (`dv/formal`) |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree, and the equivalence proofs of the rows that survive their test |
| `make coverage` | every test of `make test` again on Verilator builds with line, branch and cover-point coverage, report in `build/coverage` (outside CI) |
| `make synth` | both builds through synthesis at the slow corner, reports in `build/synth/<build>/report.md` (outside CI) |
| `make model` | the Murphi protocol models (outside CI) |
| `make test-NAME` | one test |

CI runs `.ci/run`, which calls `make lint test elab formal mutants`. On a
clean clone on an 8-core machine it took 59 minutes: lint 3 minutes, the
460 tests 44 minutes, elab and formal 2 minutes, and the 56 mutant rows with
their proofs 11 minutes. The
tools and their versions are listed in `tools/README.rst`.

## Documents

- `doc/interface.rst`: the specification of the ports, registers and protocol
  rules.
- `doc/registers.rst`: the register map.
- `doc/microarchitecture.rst`: design notes.
- `doc/design_review.rst`: the reviews of the plan and their fixes.
- `doc/verification.rst`: the test plan.
- `doc/protocol_models.rst`: the protocol models and what they found.

## Known issues

Every test of `make test` passes except the ones listed in
`dv/known_failures.txt`, which run, are reported, and do not fail
`make test`:

- `bank-snoop-parked-lock-drop-large` and `-small` look for a snoop parked
  on a partial write's lock when the write drops the lock after a data
  error (rule HP-T-10). In 60 timings per build the case never occurs,
  because taking the lock replays every younger operation of the set and
  the write finds its error two cycles later. We hold the case unreachable
  on that argument. A bound assertion that follows every snoop told to wait
  on a write lock never fired in the bank and top-level tests, but the case
  has no formal proof, because the proof would need the whole bank.

`make formal` lists one proof as a known failure in
`dv/formal/known_failures.txt`:

- `tracker-release`. A bank picks the release pulses of its freed trackers
  by fixed priority, lowest number first, so a freed tracker can wait
  without bound while lower-numbered trackers keep freeing (a trace of 12
  steps at 4 trackers). The specification gives no bound for the pulse
  itself. The 64-cycle bound for a parked snoop's answer (HP-T-08) is not
  proved either: it does not close by induction and is too deep for a
  bounded run.

Targets missed and features not complete:

- Timing. Both builds still miss 1876 ps at the slow corner in synthesis.
  This release moved the wait buffer's park insert a cycle behind stage 5,
  registered the data RAM's write data, the bank's error queue, the AXI
  address fields, the host memory port's request valids, the bias unit's
  answer and the maintenance engine's done, and split the round-robin
  arbiters. The layout estimate improved from -264 ps to -87 ps in the large
  build and from -127 ps to -42 ps in the small one, and the netlist from
  -373 ps to -352.1 ps (failing endpoints from 25,281 to 7,316) and from
  -369 ps to -313.8 ps (`make synth`). The worst paths left are the wait buffer's leave index to
  its tail, predecessor and ahead registers, the tag pipeline's stage 3 to
  its stage-4 predecessor register, the reorder buffer's order list, the
  host memory engine and the bias unit's answer register. Results move by
  tens of picoseconds between runs after small unrelated edits.
- Read hits to a bank still wait behind that bank's misses. With one port
  piling device-memory misses on one bank, another port's hits to the same
  bank run at the bank's fill rate (158 lines per 1,000 cycles against 1,000,
  `top_devmem_one_bank_backlog_large`). A bound on parked misses with a
  retry answer to the port was designed and reviewed, and left out, because
  its review found that a retried operation can be overtaken by a younger
  operation of its port to the same line (`doc/design_review.rst`, review of
  the wait-buffer insert and port admission, row 1). The port side needs to
  learn which of its operations have passed stage 5 first.
- The crossbar's per-bank queues let a port's reads to other banks pass a
  congested bank. A read whose line has an older write still in flight
  still waits at the head of the port's read split, so a write held by a
  congested bank still holds that port's later reads to other banks.
- `make coverage` is not part of CI. Its one run, of 83 tests before the
  drain was changed to range flushes, gave lines 87.5% and branches 83.7%
  over `rtl/`, with 18 of the 35 cover points not hit, against 90% each and
  every point. The Verilator builds compile at -O0 (at -O2 the top level did
  not finish compiling within an hour) and then run at about the
  simulator's speed, so the whole list would push CI past its limit. No
  exclusion has been written yet.
- Verilator and the simulator disagree on `range_ascends_a` in the
  maintenance engine. Under Verilator it fires on range flushes in the
  maintenance unit test and in the top-level tests, which the drain now
  ends with, while the simulator passes every one of them. The property
  holds by the RTL (the cursor steps by one after every range pass it
  issues), and a small case of the same shape passes under Verilator, so
  which tool is right is not yet settled.
- `.ci/run` took 59 minutes on 8 cores against its half-hour aim, and
  was not timed on 2 cores, where it would take several times longer than
  the 100-minute bound. The top-level tests of the large build take most of
  it. The protocol assertions bound into the trackers and the snoop engine
  run in the small build's top level only, because in the large build they
  double the simulator's time per cycle.
- Mutant rows 36 and 33 are waived on written arguments, the two waivers
  the table allows. The proof that made row 33 equivalent closed on the
  wait buffer before its park register was added and no longer closes
  (`doc/verification.rst`, Mutants).
- The mutant rows were not drawn again over the units that this release
  changed (the wait buffer, crossbar, ingress, host memory engine, bias
  unit, arbiters and maintenance engine).
- Layout, equivalence of the netlist and gate-level simulation
  (`make pnr`) are not run yet.

Weaknesses found and not yet mended:

- The victim write-back test at the top level cannot show at the ports
  that the error log's input queue was full when the write-back error was
  logged. The victim unit test holds the queue full by force and checks the
  logged address.
- The return path's output queues of the device memory interface (four
  lines per reader) hold corrected lines without a code while a bank holds
  its ready low, and the RAM that keeps the HBM address of each open read
  has no code, so a flip there changes only the address of a logged event.
- The snoop engine's unit test accepts either poison value on the data of a
  snoop whose life spans a change of containment, because the engine takes
  containment when the line enters its output queue. The host link poisons
  D2H data at its output register, and the top-level tests check that.
- `rtl/top/hdc_top.sv` has about 1,100 lines, past the 600-line split
  guide. Nearly all of them are declarations, port connections of the
  units and the assertions of the block's own ports.
- The crossbar grew to about 197,000 cells in the large build (crossbar
  synthesized alone) with its per-bank queues and response hold registers.
