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
  buffer. Freed trackers send their release pulses round robin, each within
  the tracker count of cycles.
- The host memory port: reads and full or byte-masked writes of device
  memory, self-snoops of device-bias lines with a line lock until HBM has
  the write or, for a read of a line that is not M, until the read's HBM
  data has arrived, per-line order, completions with poison, keep and error
  flags.
  A self-snoop never waits for a bank resource that waits for the host: it
  passes the parked device requests of its line once the oldest of them
  waits for a free tracker, a way, a victim entry or a line buffer, and the
  requests it passes see it.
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
| snoop response, 99th percentile, all ports saturated, large build | 48 cycles | 18 cycles (median 12, worst 21) | make test (top_snoop_latency_loaded_large) |
| flip time, large build, idle page, to device and to host bias | reported | 836 and 132 cycles | make test (top_flip_time_large) |
| flip time, large build, page with 64 dirty lines, to device and to host bias | reported | 1,014 and 388 cycles | make test (top_flip_time_large) |
| device-memory read bandwidth, four ports streaming device-bias misses, HBM latency 100 cycles | reported | large 54.6 bytes a cycle (85% of the HBM read channel's 64), 101 reads in flight; small 24.9 bytes a cycle, 60 in flight | make test (top_devmem_read_bandwidth_large, _small) |
| one port piling device-memory misses on one bank, large build: hits of another port to that bank, and reads of the same port to other banks, lines per 1,000 cycles | reported | 42.7 (1,000 without the misses) and 424 (500 without) | make test (top_admission_device_misses_other_port_large, _same_port_large) |
| worst setup slack at 1876 ps, slow corner, tool's estimate before layout | 0 ps | small -56 ps, large -86 ps | make synth |
| worst setup slack of the netlist, wires by fan-out, before layout | 0 ps | small -102.7 ps (139 failing endpoints), large -288.2 ps (5,495) | make synth |
| cells and area, macros included, before layout | reported | small 675,803 cells, 187,513 um2; large 2,103,453 cells, 778,074 um2 | make synth |
| proofs of stage 5, the trackers, the release pulses and the snoop engine at 4 trackers and 2 sets, and of one bank's lock drop | every run proved | 5 of 5 runs proved by induction | make formal |
| line and branch coverage of `rtl/`, and the test plan's cover points | 90%, 90%, every point | lines 98.6%, branches 98.1%, 30 of 35 points, over every unit test of CI's tier in both builds and 17 small top-level tests | make coverage |
| mutant rows killed or proved equivalent | every row, at most two waived | 73 rows: 65 killed, 7 proved, 1 waived | make mutants |

The synthesis figures are the synthesis tool's estimate before layout, with
10% of the period held back for layout (`syn/README.rst`). The small
and large builds' figures are from the final RTL (2.6 and 5.6 minutes on
8 threads). Both builds miss the clock,
listed below. The latency, bandwidth, coverage, proof and mutant figures
are from the `.ci/run` described under Running, with row 33's proof from
its run on the final tree.

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint/waivers.vlt` |
| `make test` | CI's tier (`TESTS_CI`, 360 tests): every unit test in both builds, every directed top-level test in the small build, and the large-build tests named in `dv/tiers.mk`, each with the reason it needs the large build. Summary line at the end |
| `make regress` | every unit and top-level test of both builds with every seed (`TESTS`, 494 tests), outside CI |
| `make elab` | the synthesis tool reads both builds and refuses latches, loops, undriven and multiply driven nets |
| `make formal` | the proofs of stage 5, the trackers, the release pulses and the snoop engine at 4 trackers and 2 sets, and the lock-drop proof of one bank (`dv/formal`) |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree, and the equivalence proofs of the rows that survive their test |
| `make coverage` | every unit test of CI's tier in both builds and a stated set of small top-level tests again on Verilator builds, with line, branch and cover-point coverage, report in `build/coverage` |
| `make synth` | both builds through synthesis at the slow corner, reports in `build/synth/<build>/report.md` (outside CI) |
| `make synth-unit UNIT=<module> BUILD_NAME=<build>` | one unit of one build through the same synthesis script and constraints (outside CI) |
| `make model` | the Murphi protocol models (outside CI) |
| `make test-NAME` | one test |

CI runs `.ci/run`, which calls `make lint test elab formal mutants coverage`
with one job a core and prints the time of each target. On a clean clone
with an empty HOME on an 8-core machine it took 43 minutes: lint 138 s, the 360 tests of CI's tier
1,455 s (9,033 s of CPU), elab 6 s, formal 65 s, the 73 mutant rows with
their proofs 376 s, and coverage 546 s (3,635 s of CPU). That run was made
before the last fixes: it listed the two lock-drop tests as known failures,
failed `top_snoops_behind_delayed_responses_small` (now listed below) and
failed mutant row 33, whose proof then lacked a register of the wider
self-snoop pass. After it, the lock-drop test, the known-failure list, that
proof and the documents changed, and the two lock-drop tests, the snoop
test, row 33 with its proof and the lock-drop tests' coverage were run
again alone. `.ci/run` was not timed on two cores.
The tools and their versions are listed in `tools/README.rst`.

## Documents

- `doc/interface.rst`: the specification of the ports, registers and protocol
  rules.
- `doc/registers.rst`: the register map.
- `doc/microarchitecture.rst`: design notes.
- `doc/design_review.rst`: the reviews of the plan and their fixes.
- `doc/verification.rst`: the test plan.
- `doc/protocol_models.rst`: the protocol models and what they found.

## Known issues

Every test of `make test` passes except the one listed in
`dv/known_failures.txt` (with its large-build copy of `make regress`),
which runs, is reported, and does not fail `make test`. The two lock-drop
tests that asked for a snoop parked on a partial write's lock before its
drop (HP-T-10) now check that none parks, the case that `lockdrop-prove`
in `make formal` proves unreachable by induction for one bank at the
formal configuration, and they left the list.

- `top_snoops_behind_delayed_responses_small`, and its large-build copy in
  `make regress`. The snoop engine's new wake bound (HP-T-08: a woken
  snoop answered within 64 cycles, counted from its tracker's release pulse
  in cycles with D2H credits) fires. The test sends snoops of 48 lines
  behind port traffic, and one woken snoop counts past 64 (at cycle 7,265
  in the small build and 1,157 in the large one). Before the self-snoop
  pass and the reorder buffer changes were merged, the largest count in
  this test was 56. The cause is not yet analysed, and the specification's
  bound is not met in this test.

`make formal` has no known failure.

Targets missed and features not complete:

- Timing. Neither build is shown to meet 1876 ps at the slow corner. The
  third round cut the reorder buffer's ready loop (a line pushed as its
  list empties becomes head a cycle later), shared one order list between
  the reorder buffer and the B channel, registered the pick's outcomes and
  the buffer's read address, and added `make synth-unit`. `make synth-small`
  on the tree of that round gave a netlist slack of -80.2 ps with 66 failing
  endpoints (-610.0 ps with 434 before). On the final RTL, with the fair
  release pulses and the wider self-snoop pass, it gives -102.7 ps with 139
  failing endpoints and a layout estimate of -56 ps. The worst paths left
  are the tag pipeline's free index into its stage-5 register and set
  address (-102.7 ps), the maintenance engine (-100.7 ps), the host memory
  engine (-78.5 ps), the release pulses' round-robin priority (-64.6 ps)
  and the wait buffer's predecessor flags (-57.1 ps). The B order list's
  head and non-empty flags reached -53.9 ps on the third-round tree, their
  best figure after two attempts. The ingress alone meets in both builds
  (`make synth-unit`, +8.1 ps small, +95.1 ps large). The large build on
  the final RTL gives -288.2 ps with 5,495 failing endpoints (-606.4 ps
  with 2,359 before the round) and a layout estimate of -86 ps (-63 ps
  before). Its worst paths are the banks' stage-5 register and data
  syndrome into the wait buffer's predecessor, tail and line-order flags
  (-279.0 ps) and into the tag RAM's inputs (-170.9 ps). Results move by
  up to 100 ps between runs after small unrelated edits.
- Read hits to a bank still wait behind that bank's misses. With one port
  piling device-memory misses on one bank, another port's hits to the same
  bank run at the bank's fill rate (158 lines per 1,000 cycles against
  1,000, `top_devmem_one_bank_backlog_large`, now in `make regress`). A
  bound on parked misses with a retry answer to the port was designed and
  reviewed, and left out, because its review found that a retried operation
  can be overtaken by a younger operation of its port to the same line
  (`doc/design_review.rst`, review of the wait-buffer insert and port
  admission, row 1).
- The crossbar's per-bank queues let a port's reads to other banks pass a
  congested bank. A read whose line has an older write still in flight
  still waits at the head of the port's read split, so a write held by a
  congested bank still holds that port's later reads to other banks.
- CI time. `.ci/run` took 43 minutes on 8 cores against its half-hour
  aim, and was not timed on two cores. From its CPU times it would take
  about 130 minutes there, past the 100-minute bound and CI's 120-minute
  limit: the tests of CI's tier use about 9,000 s of CPU (75 minutes on two
  cores), of which the 19 large-build top-level tests take about 3,000 s,
  coverage about 3,600 s (30 minutes), and the mutants about 20 minutes.
  Letting the coverage build serve as the test build of the unit benches,
  so they are not simulated twice, is the next step.
- `make coverage` collects over every unit test of both builds and
  17 small top-level tests, not the whole small top level, because the
  whole list does not fit CI's time. Five cover points are not hit:
  `cp_wait_buffer_full`, `cp_pull_before_data`,
  `cp_containment_waiting_beat`, `cp_snoop_go_same_cycle` and
  `cp_snoop_dropped_lock` (the lock-drop case, proved unreachable). The
  line and branch goals are met and now fail the run if missed; the
  cover-point goal is printed and does not fail it yet. The snoop engine's
  bound assertions are left out of the coverage builds of the small top
  level and the snoop bench, because under Verilator a `$past` in a
  generate loop keeps one copy of its state and fires falsely.
- `make regress` has not been run in full on this tree. Its large-build
  tests outside CI's tier last ran in the previous tree's CI run.
- Mutant row 36 is waived on a written argument, the one waiver in use of
  the two allowed: its fault changes only the order of dirty-victim grants
  among banks, for which the specification gives no order or bound. Rows
  37 and 45, dropped earlier while their loops stayed in the design, came
  back as rows 101 and 102: row 101 is killed and row 102 proved.
  No row has been drawn yet over the units that this round changed (the
  wait buffer, the order list, the reorder buffer and the tracker slice).
- The 64-cycle bound of HP-T-08 on a woken snoop's answer is checked in
  simulation only, as 64 cycles from the tracker's release pulse
  (assertion `hp_t_08_wake_bound_a`, in every top-level test of both
  builds). The pulse follows the install by up to 33 cycles, so the bound
  from the install is not checked in full. The largest count seen was 56
  cycles from the pulse (`top_snoops_behind_delayed_responses_small`), and
  a count held to 31 cycles, which would have checked the bound from the
  install, fired in that test, so the specification's 64 cycles from the
  install may be missed there. No snoop was woken in
  `top_snoop_latency_loaded_large`.
- Layout, equivalence of the netlist and gate-level simulation
  (`make pnr`) are not run yet.

Weaknesses found and not yet mended:

- A passed host read and a passed device write. BI-E-08 says a host read
  never sees a device write that it passes, but the host memory engine
  reads HBM after the self-snoop answers, and the device memory interface
  does not order that read behind a later write of the same line. A passed
  write that is performed and evicted to HBM before the host read reaches
  HBM would be seen. No case has been built.
- No test holds a bank's line buffers while a self-snoop waits, so the
  line-buffer wait of the self-snoop pass is asserted but never exercised.
- The top-level reference model orders a host write after every device
  write of a device-bias line accepted before it, which is wrong when the
  device write is parked and passed. The random tests avoid the
  combination, and the self-snoop order tests declare the order they set
  up.
- The bank bench's lock check counts a self-snoop write's lock from the
  cycle it is sent, not from its answer, so it can report a read under a
  lock that the bank has not yet given.
- A younger entry freeing at stage 5 in the cycle a reader replays is
  argued unreachable (`doc/microarchitecture.rst`), checked by the
  assertion `replay_beside_younger_free_a` and the bank test
  `park-replay-younger`, and not proved formally.
- The bank pipeline's Murphi model follows the self-snoop pass and the
  parked self-snoop's offer, but decides the pass on the state of the stage-5
  cycle rather than the RTL's stage-3 lookup with its bypass, leaves out the
  wait-buffer links, and never runs a self-snoop together with a snoop or a
  data error (`doc/protocol_models.rst`, `make model`).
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
- `rtl/top/hdc_top.sv` has about 1,100 lines, and `rtl/bank/hdc_tag_pipe.sv`
  and `rtl/bank/hdc_wait_buf.sv` are past the 600-line split guide.
- The crossbar grew to about 197,000 cells in the large build (crossbar
  synthesized alone) with its per-bank queues and response hold registers.
