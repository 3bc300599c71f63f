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
| snoop response, 99th percentile, all ports saturated, large build | 48 cycles | 20 cycles | make test (top_snoop_latency_loaded_large) |
| flip time, large build, idle page, to device and to host bias | reported | 836 and 132 cycles | make test (top_flip_time_large) |
| flip time, large build, page with 64 dirty lines, to device and to host bias | reported | 1,014 and 388 cycles | make test (top_flip_time_large) |
| device-memory read bandwidth, four ports streaming device-bias misses, HBM latency 100 cycles | reported | large 54.6 bytes a cycle (85% of the HBM read channel's 64), 101 reads in flight; small 24.6 bytes a cycle, 60 in flight | make test (top_devmem_read_bandwidth_large, _small) |
| one port piling device-memory misses on one bank, large build: hits of another port to that bank, and reads of the same port to other banks, lines per 1,000 cycles | reported | 42.7 (1,000 without the misses) and 535 (500 without) | make test (top_admission_device_misses_other_port_large, _same_port_large) |
| worst setup slack at 1876 ps, slow corner, tool's estimate before layout | 0 ps | large -63 ps, small -16 ps | make synth |
| worst setup slack of the netlist, wires by fan-out, before layout | 0 ps | large -606.4 ps (2,359 failing endpoints), small -610.0 ps (434) | make synth |
| cells and area, macros included, before layout | reported | large 2,091,356 cells, 776,045 um2; small 672,127 cells, 186,451 um2 | make synth |
| proofs of the trackers, stage 5 and the snoop engine at 4 trackers and 2 sets, and a bounded check of one bank | every run proved | 3 of 5 runs proved by induction (704 assertions), the bank check passed to depth 20, 1 run listed as a known failure | make formal |
| line and branch coverage of `rtl/`, and the test plan's cover points | 90%, 90%, every point | partial runs only: 83 tests gave lines 87.5%, branches 83.7% and 17 of 35 points; 10 tests after the maintenance checks were mended gave 87.9%, 81.5% and 6 points | make coverage |

The synthesis figures are the synthesis tool's estimate before layout, with
10% of the period held back for layout (`syn/README.rst`). Both builds miss
the clock, listed below. Line, branch and cover-point coverage
(`make coverage`) was run only in part, listed below. The latency and
bandwidth figures are from the `make test` run of the final RTL.

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint/waivers.vlt` |
| `make test` | every unit and top-level test (`dv/*/rules.mk`), summary line at the end |
| `make elab` | the synthesis tool reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make formal` | the proofs of the trackers, stage 5 and the snoop engine at 4 trackers and 2 sets, and the bounded check of one bank (`dv/formal`) |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree, and the equivalence proofs of the rows that survive their test |
| `make coverage` | every test of `make test` again on Verilator builds with line, branch and cover-point coverage, report in `build/coverage` (outside CI) |
| `make synth` | both builds through synthesis at the slow corner, reports in `build/synth/<build>/report.md` (outside CI) |
| `make model` | the Murphi protocol models (outside CI) |
| `make test-NAME` | one test |

CI runs `.ci/run`, which calls `make lint test elab formal mutants`. On a
clean clone on an 8-core machine it took 76 minutes: lint 3 minutes, the
478 tests 55 minutes, elab and formal 2 minutes, and the 71 mutant rows with
their proofs 17 minutes. Synthesis runs shared the machine during the first
20 minutes of the tests. That run failed `make formal` alone, because the
bank check could not read a `$onehot` in the wait buffer, and after the fix
`make formal` passed on its own on the final tree. The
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
  error (rule HP-T-10). In 60 timings per build the case never occurs. The
  bounded check `lockdrop-bmc` of `make formal` (one bank at the formal
  configuration, depth 20) finds no such snoop either: the lock is busy for
  only the two cycles before its drop, so a snoop that sees it at stage 3
  reaches stage 5 after the drop. The check is bounded, and a side check of
  one of its abandoned invariants failed in a way not yet explained
  (`doc/verification.rst`, Formal), so the case is not proved unreachable.
- `bank-park-leave-same-cycle-large` and `-small`. With every port tracker
  waiting for GO, a port read of a line parks for a free tracker, then a
  self-snoop read of the line and a second port read arrive in one cycle.
  The port read reaches stage 5 first and parks behind the older read, and
  the self-snoop, which BI-E-10 lets pass only requests that wait for a
  free tracker themselves, then waits until the trackers free. The test
  expects it to answer while they are held. A change that let the
  self-snoop pass requests parked behind a tracker waiter made these pass,
  and was withdrawn, because with a self-snoop write it handed passed reads
  the new data where the model, following BI-E-10, expects the old line.
  Whether the rule can hang the block when the held trackers wait on the
  host is not settled.
- `bank-park-leave-two-large` and `-small`, and `bank-park-leave-two-write`
  of both builds: two self-snoops of one line sent in one cycle, with port
  requests of the line 0 to 16 cycles later. One self-snoop does not answer
  while the port trackers are held, at every offset. The cause is not yet
  found.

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

- Timing. Both builds still miss 1876 ps at the slow corner in synthesis,
  after the second round of changes to the microarchitecture. This round
  took the wait buffer's leave from registers stored a cycle early, moved
  the tag pipeline's wait-buffer tail lookup into stage 4, made the
  reorder buffer pick by ID from ready flags worked out a cycle ahead with
  a registered fill mask and a ready head slot per ID, computed the B
  order list's empty test from the one-hot grant, registered the host
  memory engine's window base, allocator outcome, line buffer write port
  and self-snoop bank decode, selected its and the bias unit's answer
  fields one-hot, offered the trackers their line buffer from flops,
  registered the maintenance range compare and gave the write line buffer
  an issue queue. `make synth` on the final RTL gives a layout estimate of -63 ps in the large build and -16 ps in the small one (-87 ps and -42 ps before the round), and a netlist slack of -606.4 ps with 2,359 failing endpoints and -610.0 ps with 434 (-352.1 ps with 7,316 and -313.8 ps with 1,643 before). Trees in the middle of the round reached -224.5 ps (2,731) and -107.4 ps (356) in the netlist. The
  worst paths left are the reorder buffer's per-ID ready look-ahead, from its ready flags back to themselves and to its head-slot registers (-610 ps small, -606 ps large), the host memory engine's line-buffer event queue into its read tracker register (-269 ps small) and its per-line order compare into the trackers (-238 ps large), the bank's stage-5 register into the tag RAM's write data and the wait buffer's predecessor flags (-220 ps large), and the B order list from the BREADY pins (-144 ps large). Results move by up to 100 ps between runs
  after small unrelated edits, so a single path fix is not always visible
  in one run.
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
- `make coverage` is not part of CI, and no run has taken the whole list.
  Its runs so far: 83 tests before the drain was changed to range flushes
  (lines 87.5%, branches 83.7% over `rtl/`, 18 of 35 cover points not hit),
  and 10 maintenance, error log and top-level tests (lines 87.9%, branches
  81.5%, 29 points not hit), against 90% each and every point. The
  Verilator builds compile at -O0 and then run at about the simulator's
  speed. A large top-level build at -O1 with split output had not finished
  after 40 minutes, so the whole list would still push CI past its limit.
  No exclusion has been written yet.
- `.ci/run` took 76 minutes on 8 cores against its half-hour aim, and
  was not timed on 2 cores. Its tests alone added up to 24,071 seconds of
  wall time per test on 8 jobs, which on 2 cores would be about 200 minutes,
  twice the 100-minute bound. The top-level tests of the large build take
  most of it. The protocol assertions bound into the trackers and the snoop
  engine run in the small build's top level only, because in the large
  build they double the simulator's time per cycle.
- Mutant rows 36 and 33 are waived on written arguments, the two waivers
  the table allows. The proof that made row 33 equivalent closed on the
  wait buffer before its park register was added and no longer closes
  (`doc/verification.rst`, Mutants). Row 76 left the table when its line
  left the host memory allocator.
- The mutant draw over the crossbar, arbiters, line buffers, host memory
  order and trackers, victim read side and memory return (rows 85 to 100)
  is done, but no row has been drawn over the units this timing round
  changed: the wait buffer, tag pipeline, reorder buffer and its order
  lists, host memory engine, bias unit, write line buffer and maintenance
  engine.
- Layout, equivalence of the netlist and gate-level simulation
  (`make pnr`) are not run yet.

Weaknesses found and not yet mended:

- The reference model of the bank tests is thought to move expected data
  only for earlier port writes that a self-snoop write passes, and not for
  earlier reads it passes under BI-E-10. This is not yet confirmed.
- No test lands a passed self-snoop's leave in the same cycle as a reader's
  replay from the data stages. When a younger entry frees at stage 5 in the
  cycle a reader replays, the entry behind it is left as a head with the
  reader in its line-order set and might be released ahead of the reader.
  This predates the timing round, and whether stage 5 makes it unreachable
  is not proved (`doc/design_review.rst`, review of the second timing
  round).
- The host memory unit test `land` catches a stale registered bank decode
  of a self-snoop when the copy lags about 10 cycles, not 3, because
  self-snoop asks come later than that.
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
