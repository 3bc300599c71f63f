Verification
============

Horntail-DCOH is verified in simulation at two levels. The hardest units have
testbenches of their own, and the whole block runs under one top-level C++
harness with a transaction-level reference model. Both the models and the
tests are written from the interface specification, and expected values come
from the models, never from the RTL. The host-port and bias protocol is
model-checked in Murphi before its RTL is written, and one-line RTL faults
(mutants) show that the tests catch what they claim to catch.

The library, ingress, bank, host memory engine and top-level testbenches are
built with assertions on, so the concurrent assertions in the RTL (handshake
and FIFO checks, wait-buffer and tracker overflow, and the like) stop a test
that breaks them. Random tests run on fixed seeds.

Every testbench starts from a random state drawn from its test's seed. The
flops of the design get random values before reset (``+verilator+rand+reset+2``
and the seed in the builds driven from C++, a two-state random start of the
unit in the simulator's own runs), and an explicit X is given a random value
(``--x-assign unique``). The RAM models fill their rows from the RAM hook's
pattern of the same seed. A register that depends on its initial value instead
of its reset can then fail a test, and a seed that fails does so again.

Running the tests
-----------------

The tests are kept in two tiers. ``make regress`` runs every test listed in
``TESTS``: every unit and top-level test, in both builds and with every seed.
``make test``, which CI runs, takes the part of that list in ``TESTS_CI``, so
that CI stays inside its time limit on a two-core machine. The top level of
the large build simulates about 100 cycles per second of CPU time and the
small build about 350, so the CI tier keeps fewer large-build cycles rather than fewer checks:

- every unit test in both builds;
- every directed top-level test in the small build;
- in the large build, the tests that run in the large build only, the tests
  of targets that name the large build (four ports, eight banks or the large
  build itself), and reset under traffic;
- in each build, a seed of each of the six random mixes: light, stalled,
  harsh, hot bank, the stalled mix with snoops and host memory traffic
  (standing for the three such mixes), and the stalled flip mix (standing for
  both flip mixes).

Back-pressure, poisoned lines and reset under traffic therefore run in both
builds in CI. The idle read hit and idle snoop targets name no build, so CI
measures them in the small build, and ``make regress`` in both.

``make test`` runs the unit tests and the small top-level tests of its list
on the coverage builds (Coverage), so that one run gives both the verdict of
each test and its counts, and ``make coverage`` then takes those counts
instead of running the tests again. The large top level runs in the
simulator, and so do ``top_selftest``, the snoop engine's bench and two
small-build random mixes (Continuous integration). ``make regress`` and ``make
test-NAME`` run every test in the simulator, so the simulator still runs
every test outside CI.

``dv/tiers.mk`` holds the large-build tests kept in CI, each with its reason,
and the small-build seeds left to ``make regress``. A new unit test, a new
top-level test of the small build and a new large-only test join the CI tier
by themselves, and the large-build copy of a top-level test joins it only when
it is listed. A test that fails in ``make regress`` is a failure like one in
``make test``: it is mended or listed in ``dv/known_failures.txt``, never moved
out of a tier. We run ``make regress`` in the background after every change
to the RTL, and before a release.

Both targets run the tests in parallel (``JOBS``, one a core by default),
print one line per test with its wall and CPU seconds, and end with the line
``N passed, N failed`` and the run's wall and CPU time. A
single test runs as ``make test-NAME``, and ``make test TESTS="a b"`` runs a
chosen list. A test that fails and is listed in ``dv/known_failures.txt``,
with its reason, is reported and does not fail the run. A listed name that is
no test at all fails the run, and a listed test outside the tier being run is
only named. Tests that run in both builds are written below as
``NAME-{large,small}`` or ``NAME_{large,small}``, and the make name carries the
build.

The runner starts the longest tests first. It orders them by the CPU seconds
each test took when this checkout last ran it (``build/logs/times.txt``,
written by the runner after every test), or else by ``dv/test_times.txt``
where one is kept (``SAVE_TIMES`` and ``TIMES_NOTE`` have the runner write
such a file). No such file is kept yet, because only part of the CI tier has
been timed on one machine, and untimed tests would then start first. CPU seconds are used because a loaded
machine stretches the wall time of a test several times over. A test with no time
yet may be long, so it starts ahead of the timed ones, in the order of
``TESTS_FIRST`` and then ``TESTS``. ``TESTS_FIRST`` puts the large tests with
the eviction drain first, then the large-only tests, the large random tests,
the other large tests and the small random tests. The run ends with its wall
time. ``make -s print-top-tests`` lists every top-level test of both builds,
and ``make -s print-tiers`` counts the tests of each tier.

=====================  =================================================
Target                 What it runs
=====================  =================================================
``make test``          The CI tier of unit and top-level tests, in CI
``make regress``       Every unit and top-level test, outside CI
``make model``         The protocol models, outside CI
``make mutants``       The mutant table, each row against its own test
=====================  =================================================

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

CI runs ``.ci/run`` on a clean clone with an empty HOME. It installs the
Debian packages that the scripts use, stops if a tool of the flow is missing,
and then runs ``make lint elab formal``, ``make test``, ``make mutants`` and
``make coverage`` in that order, with one job a core. Lint, elaboration and
the proofs share one call of make, because the lint of the large build holds
one core for over two minutes. Every target runs even after one fails. The script prints the wall and
CPU seconds of each target and of the whole run. A CI machine may have two
cores and stops a run after 120 minutes, so the run must end within 100
minutes on two cores, and we aim at 30 minutes on eight.

The simulator spends nearly all of a top-level test's time evaluating the
design (Simulation speed), so CI's time is cut by running fewer cycles or
running them faster, never by taking checks out of a test:

- The tiers above keep large-build cycles in CI only where a rule needs them.
- Each unit test and each small top-level test of CI runs once, on its
  coverage build, and gives both its verdict and its counts (Coverage). The
  coverage builds keep every assertion of the simulator's builds, the snoop
  engine's protocol assertions included.
- The coverage builds of the C++ benches compile the model's evaluation at
  ``-O1``, which runs the small top level about four times as fast as at
  ``-O0`` for about the same build time (Coverage, Build options).
- A mutant row with an equivalence proof is decided by the proof, and its
  tests run only when the proof fails (Mutants).

The large top level runs in the simulator, and so do ``top_selftest``,
which holds no design, the snoop engine's bench and two small-build random
mixes (``random_stall_mixed`` seed 41 and ``random_stall_flips`` seed 31),
so that the protocol properties bound in the small build also run in the
four-state simulator in CI. ``make coverage`` runs the snoop engine's bench
and the two mixes again on their coverage builds for their counts.

The last ``.ci/run`` ran on a clean clone of the final tree with an empty
HOME on an 8-core machine. Its wall and CPU seconds are below, with the run
before the small top level moved to its coverage build.

==================  =================  ==================
Target              Before the move    Final tree
==================  =================  ==================
lint, elab, formal  143 s, 465 s CPU   99 s, 330 s CPU
test                1,147 s, 8,795 s   511 s, 3,962 s
mutants             291 s, 2,134 s     180 s, 1,356 s
coverage            400 s, 708 s       28 s, 108 s
all                 33 minutes,        818 s (14 minutes),
                    12,102 s           5,756 s
==================  =================  ==================

At two jobs the final tree's 5,756 s of CPU come to about 48 minutes before
any loss to scheduling. No two-core run of this tree has been made.

Unit testbenches
----------------

We give a testbench of its own to the library, the port ingress with the
crossbar, the bank, the four units of the host link area, the snoop engine,
the host memory engine, the maintenance engine and the error log. The bank,
the ingress and the host memory engine are driven from C++ and checked
against their own reference models. The other units are checked by
SystemVerilog testbenches with scoreboards.
Every error test flips bits in the RAM models at run time through the RAM
hook, which every RAM wrapper registers with.

Library
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``lib_secded``
     - Encoders and decoders of the 36-, 38- and 64-bit word codes, the
       (72,64) line code and the line code with poison as the 65th data bit
       of granule 0, against a C++ code built by the same construction rule
     - Hsiao properties of each matrix, every single error corrected, every
       double error in a granule flagged, errors in two granules corrected,
       every single and double error of a 577-bit entry with poison
     - Errors inside the block, first review row 18, second review row 7
     - Passes
   * - ``lib_ram``, ``lib_ram_tiled``
     - RAM wrappers under random traffic, on the simulation models and on
       the synthesis arrays over behavioural macro models, including a
       272-row RAM of three macro row groups
     - Read data against a reference, bit flips landing and cancelling, the
       start state repeating for one seed and changing with the seed
     - RAM hook used by the error tests
     - Passes
   * - ``lib_flow``
     - FIFO, skid buffer, round-robin arbiter and reset synchronizer under
       random valid and ready
     - Order and contents, one item per cycle when both sides are ready,
       grant order, synchronized release
     - Library
     - Passes
   * - ``lib_regs``, ``lib_regs_small``
     - APB transfers to the register block, back to back and across a reset
     - Reset values with an access in the first cycle after reset, PSLVERR
       and no change for unmapped and read-only writes, byte strobes, window
       outputs at the ends of the page space, sticky FATAL
     - Registers, Reset and initialization step 2, HP-X-07 (sticky status)
     - Passes

Port ingress and crossbar
~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench holds the ingress of every port and the crossbar. C++ AXI
masters drive the ports, and each bank is replaced by a model with random
latency, request back-pressure and write-data pulls. An ingress model keeps
the versions of every line and checks each R beat, each B and each line that
reaches a bank.

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``ingress_random_{large,small}``
     - Four phases of random FIXED, WRAP and INCR bursts up to 256 beats,
       narrow sizes, sparse strobes, WUSER poison on 2% of beats, the
       exclusive bit set, random stalls on R, B and the bank side, the last
       phase on four lines. Then reads under containment.
     - Every R beat against the versions the read may see (same-ID order,
       read-after-write hazards), RRESP and RUSER, B after every line is
       written, mask, data, poison and partial flag of every bank write, a
       bank response crossing within one turn per bank, and every R beat
       SLVERR under containment
     - Order at one port, Flow control, Poison in and out, HP-X-08, HP-X-11
     - Passes
   * - ``ingress_reset_{large,small}``
     - Three resets in mid-traffic, with new bursts waiting on the pins
       through reset
     - No ready while disabled or in reset, every waiting address accepted
       in the first enabled cycle, the bank image after each reset
     - Reset and initialization, HP-E-17 at the ports
     - Passes
   * - ``ingress_latency_{large,small}``
     - One full-line read on an idle port against banks that answer in 7
       cycles, then full-width streaming reads and writes on every port
     - AR to first R beat at most 12 cycles, 2 cycles in the ingress and 2
       in the crossbar, at least 0.9 beats per cycle per port
     - First review row 12 (ingress and crossbar share)
     - Passes
   * - ``ingress_ecc_{large,small}``
     - Bit flips in reorder-buffer rows held behind a frozen R channel (data
       bit, check bit, poison bit on clean and poisoned lines, two bits of one
       granule, poison with a bit of granule 0) and in write-line-buffer rows
       held behind frozen pulls (data bit, mask bit, poison bit, mask check
       bit, two mask bits, two data bits)
     - Single flips change nothing. Two bits of one code word give SLVERR on
       R or a poisoned bank write, and two mask bits a poisoned full-line
       write. One error event per line with its class, source and address.
     - Errors inside the block (other line RAMs, byte mask), first review row
       18, second review row 7
     - Passes
   * - ``ingress_hold_{large,small}``
     - Twelve rounds of random traffic, each with a flip hold raised on one
       of a port's two pages for 400 to 1,600 cycles
     - While held, a line of the page reaches a bank only if it was issued
       before the hold, every such line performed before the hold drops,
       held lines released afterwards, and the bank image
     - Bias flips (Hold at the split stage), BI-E-01, BI-T-06
     - Passes
   * - ``ingress_poison_{large,small}``
     - Every W beat of every write poisoned with no idle W cycles, then
       random traffic with 10% poisoned beats
     - One poisoned-write event per line, none lost while the write line
       buffer waits for room in the event queue, and the bank image
     - Poison in, Error log
     - Passes

Bank
~~~~

One bank (bank 5 large, bank 1 small) runs in ``dv/bank/hdc_bank_tb.sv``.
The C++ environment drives its port requests and write data and stands in
for the host link (GO and data in either order, random latencies), the
receive pool, HBM, the bias lookup and the victim buffer. It also stands in
for the three engines that send passes to the bank: the snoop engine, the
host memory engine and the maintenance engine. A bank model keeps the order
of operations on each line, the expected data and poison of every response,
and the state of every line (I, S, E or M as the host port sees it for a
host-owned line, the held state for a device-bias line).

The host model poisons some fills in memory when the request is sent. The
bank model then replays the line's pending operations over the poisoned
line from the operation the request serves, the first pending one of the
request's kind. Operations ahead of it were performed from earlier data,
and a read among them keeps its value while its R beats wait on the port.
The bank test ``bank-model-fill-poison`` checks this rule without the
design.

The engine models keep the rules of the bank pass ports:

- The snoop engine keeps at most two snoops in the bank and one per line,
  issues a snoop again after ``SNR_RETRY``, parks it after ``SNR_WAIT`` until a
  release of the named tracker in the answer's cycle or later, and asks its
  own victim-buffer model after ``SNR_VICTIM``. The host model holds back a GO
  while a snoop of its line is outstanding.
- The host memory engine sends self-snoops of device-bias lines, at most two
  in the bank and one per line, merges a write over the returned M line or
  the memory image, and sends the unlock 1 to 40 cycles after the answer.
- The maintenance engine keeps one pass in flight.

A pass is accepted at its port handshake and may wait in the bank's input
buffer before the arbiter takes it into stage 1. The environment sees the
take through a probe and orders a self-snoop or maintenance pass among the
port requests of its line there, and takes the line's state for its checks
there, because a port request accepted after the handshake can enter stage 1
first.

Every bank test checks, besides its own checks:

- the data and poison of every response, in the order of its line;
- that every host request is legal for the line's home and state, that none
  is sent while a request of the line is open or the line is in the victim
  buffer, and that no request is sent for a device-bias line (HP-E-04,
  HP-E-05);
- that HBM is read only for a pending operation, for a host-bias line only
  after GO-E, and never for a full-line write, and that the pool is read only
  after GO (HP-L-06);
- the kind of every victim allocation (HP-E-06) and the data of every victim;
- outputs low in reset, progress within a watchdog (20,000 cycles unless the
  test sets less), and at the end every line read back, the cache flushed and
  the memory images compared;
- exactly one answer for every snoop, self-snoop and data message, and one
  ``maint_done_o`` for every pass, each only after the pass was taken into
  stage 1;
- no take of a pass that was not accepted, and at most one accepted pass of
  each kind not yet taken;
- a snoop answer against the snoop table for the model's line state when
  nothing else is in flight on the line (an S line may also answer
  RspIHitI), RspIHitI for every device-bias line, and the data and poison of
  a forwarded line;
- ``SNR_WAIT`` only while a tracker of the line holds GO-S, GO-E or GO-M and
  installs, or a write lock is possible, and never an answer
  from the cache while a tracker of the line has had GO since an earlier
  cycle and not yet its data (HP-E-14);
- ``SNR_VICTIM`` only for an entry that holds the line in the victim view, or
  that retired it after the snoop was accepted, and no answer from the cache
  for a line that was a victim entry before the snoop;
- ``m_data`` of a self-snoop against the line state, its data, ``locked`` for
  writes only, no answer while a victim entry of the line that existed at the
  request remains, no host request or HBM read of a locked line, and a
  release within 200 cycles of every unlock;
- the victim entries a flush or invalidate pass makes by the eviction rules
  of the line's memory and state.

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``bank-miss-hit-{large,small}``
     - Read misses of a host memory, a device-bias and a host-bias line, then
       hits from every port
     - One RdShared, one HBM read, or RdOwnNoData and one HBM read, and an
       idle hit in 7 cycles from accept to response
     - Read requests, HP-E-05, first review row 12 (bank share)
     - Passes
   * - ``bank-write-{large,small}``
     - Full and partial write misses of each home, hits in M from every
       port, writes to S and E lines
     - RdOwn or RdOwnNoData as the home requires, an HBM read only for a
       partial write, RdOwn for S, a silent upgrade for E
     - HP-E-05, HP-L-01, HP-T-04, first review row 2 (fill and write merged)
     - Passes
   * - ``bank-evict-{large,small}``
     - One set filled past its ways with M, E and S lines of each home
     - DirtyEvict for host-owned M, a clean-evict notice for host-owned E,
       S and device-bias E silent, device-bias M written to HBM
     - HP-E-06, HP-T-04, BI-L-02
     - Passes
   * - ``bank-noalloc-{large,small}``
     - No-allocate reads of each home, mixed with allocating reads and a
       write of the same line
     - RdCurr for host memory, no install, one RdShared after them
     - HP-T-02, order of no-allocate and allocating reads
     - Passes
   * - ``bank-two-writes-{large,small}``
     - Overlapping partial writes to one line from two ports 0 to 4 cycles
       apart, with reads and a third write, on M, S or E, device-bias M and
       host-bias M lines, then 64 operations on one line from every port
     - Data of every read and the final image
     - Writes, and a read and a write, to one line from two ports, first
       review row 1 (writes only)
     - Passes
   * - ``bank-stride-{large,small}``
     - Host and HBM latency 150 to 260 cycles, three times as many
       operations as trackers to one set, four times as many over
       consecutive sets, then every tracker busy and a tail of requests to
       waiting lines
     - No hang (5,000-cycle watchdog), the wait-buffer overflow assertions,
       every response
     - Shared resources, first review row 3 (port requests)
     - Passes
   * - ``bank-install-race-{large,small}``
     - A second request 8 to 47 cycles after a miss, with fixed latencies so
       that the install pass falls inside the sweep, in four variants
     - Every request answered within a 3,000-cycle watchdog, with its data
     - HP-T-03, first review row 4
     - Passes
   * - ``bank-merge-{large,small}``
     - 2 to 8 reads of one missing line from different ports, for each home
     - One fill request per line (RdOwnNoData and its HBM read for
       host-bias)
     - Reads of one missing line, first review row 11 (merge only)
     - Passes
   * - ``bank-poison-{large,small}``
     - Poisoned fills of each home, poisoned partial and full writes, a
       poisoned dirty line evicted and read again
     - Poison of every read, poison kept by a partial write and cleared by a
       full write without poison, poison of the victim in memory
     - HP-X-01, HP-X-02, HP-X-03, HP-X-06
     - Passes
   * - ``bank-data-ecc-{large,small}``
     - One and two flipped bits in the data row of host M, E and S,
       device-bias E and M, and host-bias E lines
     - A corrected read hit in 7 cycles and a correctable event. A dirty
       line is not fetched again and returns poisoned, a clean line is
       fetched again once, with CleanEvict for a host-owned E line.
     - Errors inside the block (data rows), HP-X-04, HP-X-05
     - Passes
   * - ``bank-ecc-granule-{large,small}``
     - Two flipped bits in granule 5 of each line kind, then a partial write
       to granule 0 or 7, reads, and a full-line write
     - A dirty line stays poisoned without a refetch, a clean line replays
       as a miss (CleanEvict for host-owned E), the full write clears poison
     - HP-X-04, HP-X-05, HP-X-06, first review row 6
     - Passes
   * - ``bank-ecc-full-wait-{large,small}``
     - 64 reads with responses stalled for 500 cycles, a third of them to six
       clean lines with two flipped bits in one granule each
     - Each clean line fetched again once, six uncorrectable events, every
       read answered, the wait-buffer assertions
     - Shared resources, first review row 17
     - Passes
   * - ``bank-tag-ecc-{large,small}``
     - One flipped bit in each way's tag word followed by five same-set
       requests in one cycle, then two flipped bits in every way of a set and
       300 random requests
     - A correctable event, the row rewritten, no fatal. For two bits,
       ``fatal_o`` raised and held, a tag error event, every request answered
       and poisoned after containment.
     - Tag rows of the error table, HP-X-07, HP-X-08, HP-X-09
     - Passes
   * - ``bank-reset-{large,small}``
     - Three resets in mid-traffic, with a request presented in the first
       cycle after each
     - Init done within 200 cycles, the request taken after it, traffic
       after reset
     - Reset and initialization
     - Passes
   * - ``bank-random-{large,small}-s{1,2,3}``
     - 6,000 random reads, no-allocate reads and writes on hot sets and
       spread lines of each home, 2% poisoned writes, 1% poisoned fills,
       random readiness and latency on every interface
     - The common checks above
     - All the above
     - Passes
   * - ``bank-snoop-states-{large,small}``
     - SnpData, SnpInv and SnpCur of host memory, host-bias and device-bias
       lines in I, S, E and M, one case per line
     - The table response and state change, a read afterwards that hits
       exactly when the line is kept, device-bias lines untouched
     - Snoops (table and device bias)
     - Passes
   * - ``bank-write-snoop-same-line-{large,small}``
     - A partial write to an M line and each snoop kind from one cycle ahead
       to seven cycles behind it
     - The snoop forwards the line with or without the write, and a snoop
       that took the old line makes the write ask the host again
     - Snoop and write to an E or M line, first review row 1 (snoop case)
     - Passes
   * - ``bank-snoop-after-go-{large,small}``
     - Read and partial write misses of host memory and host-bias lines with
       the data held back, and a snoop accepted one cycle after the GO
     - The snoop parks, and after the install answers from the installed
       line, which for a write miss contains the write
     - HP-E-14, first review row 2 (snoop case), second review row 17
     - Passes
   * - ``bank-snoop-no-go-{large,small}``
     - Snoops of a line whose read or write miss has no GO yet, and of a line
       whose RdCurr holds GO-I without data
     - RspIHitI from the cache without a wait
     - Snoop and device request before GO, second review row 13
     - Passes
   * - ``bank-snoop-victim-{large,small}``
     - Snoops of dirty and clean victims of each home with retirement held
       for 3,000 cycles
     - ``SNR_VICTIM`` with the entry index for a dirty host victim,
       ``SNR_VICTIM`` or RspIHitI for a notice and a device-bias victim
     - Snoop and DirtyEvict or CleanEvict of one line
     - Passes
   * - ``bank-snoop-contain-{large,small}``
     - Snoops of E and M lines after containment is raised
     - Every snoop answered, every read poisoned
     - Containment
     - Passes
   * - ``bank-snoop-poison-{large,small}``
     - Snoops of poisoned M lines of host memory and host-bias memory
     - Forwarded data poisoned, the poison kept in memory and in the line
     - Poison out
     - Passes
   * - ``bank-snoop-ecc-{large,small}``
     - Snoops of an M line with two flipped bits in one granule
     - Forwarded data poisoned, an uncorrectable event, the line I after
       RspIFwdM and kept poisoned after RspVFwdV
     - Snoop of an M line with an uncorrectable granule, first review row 6
       (snoop case)
     - Passes
   * - ``bank-snoop-dropped-lock-{large,small}``
     - A partial write to an E line with an uncorrectable granule and each
       snoop kind one to six cycles behind it
     - Every snoop answered and the write replayed as a miss. In our runs
       the snoop replays behind the write's data read and never parks on the
       lock.
     - Second review row 4
     - Passes
   * - ``bank-self-snoop-{large,small}``
     - Self-snoop reads and full and partial writes of device-bias lines in
       I, E and M
     - ``m_data`` and the line for M, the merged write in memory, a release
       after the unlock, the line kept by a read and removed by a write
     - Host memory port, device-bias lines
     - Passes
   * - ``bank-self-snoop-wait-{large,small}``
     - Self-snoops behind a 200-cycle device-bias fill, a partial write lock
       held by slow write data, and a dirty victim held for 300 cycles
     - Answered after the install, after the write (with its data), and after
       the victim retired (from memory)
     - Host memory access and a fill in flight, first review row 5
     - Passes
   * - ``bank-self-snoop-busy-{large,small}``
     - Every port tracker waiting for GO, a device-bias read parked for a
       tracker, then nine self-snoops
     - Every self-snoop performed while the GOs are held, and the parked read
       returns the host write that passed it
     - BI-E-10, first review rows 3 and 8 (self-snoops)
     - Passes
   * - ``bank-self-snoop-stream-{large,small}``
     - A read parked behind a partial write lock, then eight host writes of
       the line
     - The read returns the device write and is not passed by the stream
     - BI-E-10, second review row 10
     - Passes
   * - ``bank-self-snoop-parked-{large,small}``
     - A self-snoop parked behind a read that waits on a write lock, the
       lock released while every tracker of the bank is busy on slow fills
     - The self-snoop answered before any tracker frees, and the case shown
       to have occurred
     - BI-E-08, BI-E-10
     - Passes
   * - ``bank-fixup-full-{large,small}``
     - SnpCur of dirty lines with uncorrectable granules while the fix-up
       queue is full, the bad bits mended afterwards
     - Every line reads back poisoned, so no poison mark was dropped
     - HP-X-04, snoop of an M line with an uncorrectable granule
     - Passes
   * - ``bank-replay-younger-write-{large,small}``
     - A read hit of an E or M line with an uncorrectable granule, and a
       full-line write from the same port one to four cycles behind it, on
       host and device-bias lines
     - E line: the read returns the old line, fetched again once, before
       the write. M line: the read returns poisoned, the poison mark is
       written first, and the line then reads back as the write's data
     - HP-X-04, HP-X-05, HP-X-10, second review row 3
     - Passes
   * - ``bank-snoop-parked-lock-drop-{large,small}``
     - A partial write hit of a clean line with a bad granule, and each
       snoop kind one to ten cycles behind it, 60 timings per build
     - That every snoop is answered, and that none parks on the write's
       lock before the lock is dropped, which ``lockdrop-prove`` shows
       cannot happen: the lock replays every younger operation of its set,
       and the write finds its error two cycles later
     - HP-T-10, second review row 4
     - Passes (0 of 60 snoops parked in each build)
   * - ``bank-maint-line-{large,small}``
     - Flush and invalidate by line of every home in every state, and a flush
       of a line whose miss waits for GO
     - Victim entries by the eviction rules, none for invalidate, the line
       missing afterwards, the pass done only after the install
     - Maintenance
     - Passes
   * - ``bank-maint-way-{large,small}``
     - A set filled with lines of every home and state, then flush and
       invalidate of every way
     - A victim entry for exactly the E and M lines that need one, every
       line missing afterwards
     - Maintenance (whole cache)
     - Passes
   * - ``bank-maint-own-{large,small}``
     - ``MOP_OWN`` of host-bias lines, with snoops after the GO-E and before
       it
     - One RdOwnNoData, no HBM read, done after the GO-E, nothing installed,
       snoops answered RspIHitI without a wait
     - Flip step 4, second review row 5
     - Passes
   * - ``bank-scrub-{large,small}``
     - One flipped bit in a tag row and in two lines, two patrols of the set,
       then two flipped bits in a granule of each line
     - Correctable events from TAG and DATA, nothing left for the second
       patrol, a CleanEvict for the clean line and poison for the dirty one
     - Patrol scrubber
     - Passes
   * - ``bank-random-mix-{large,small}-s{1,2,4,7}``
     - The random traffic with snoops, self-snoops of quiet device-bias
       lines, flushes by line and by way, and scrub passes mixed in
     - The common checks above
     - All the above
     - Passes
   * - ``bank-fill-depth-{large,small}``
     - Device-bias read misses to distinct sets until every tracker that
       may take one is busy, with HBM answers held back, then host misses
     - 30 HBM reads in flight at once, the host misses complete while the
       fills wait, every fill's data and poison
     - Device memory fill
     - Passes
   * - ``bank-fill-reserve-{large,small}``
     - Partial write misses and read misses to device memory mixed so that
       read fills reach the head of the bank's return order while write
       misses hold line buffers, HBM data returned in issue order
     - Every access completes, at most six line buffers held by write
       misses, every datum
     - Device memory fill, the line-buffer reserve
     - Passes
   * - ``bank-park-next-cycle-{large,small}``
     - An operation parked behind a write that holds its line, behind a fill
       in flight or for a free tracker, and a younger read, full write,
       partial write or read of another line of the set 0 to 6 cycles
       behind it, 84 pairs
     - Completion in line order, every read against the writes before it,
       the parked operation taken before its holder finished, and no miss
       done while the port trackers wait for GO
     - Ordering and races, Shared resources
     - Passes
   * - ``bank-park-release-insert-{large,small}``
     - A read and a partial write parked behind a full write whose data
       comes late, and a read of the line, a write of a line held longer
       and a read of another line of the set sent at 41 offsets around the
       parked read's release. Then the same around a tracker release, the
       GOs let go 6 cycles before to 6 cycles after the inserts
     - Completion in line order and every datum
     - Ordering and races
     - Passes
   * - ``bank-park-full-{large,small}``
     - Every port tracker waits for GO while 24 misses (three of them to one
       line) arrive with a hit after every second one, and a host
       self-snoop of a quiet line, in two rounds
     - The self-snoop completes while the GOs are held, no miss completes
       before them, everything completes in line order after them. Hits
       done while the GOs are held printed (FIGURE), no target
     - Shared resources (the entries and trackers kept for self-snoops)
     - Passes
   * - ``bank-selftest-{large,small}``
     - Six faults planted in the environment's own agents (corrupt host
       fill, corrupt HBM fill, corrupt write data, lost write-back, corrupt
       snoop data, withheld response)
     - Each fault raises at least one error
     - The testbench
     - Passes
   * - ``bank-park-free-next-{large,small}``
     - Every port tracker waits for GO while requests of three lines, more
       than the wait buffer holds, park behind each other. The GOs then come
       and 60 more requests of the lines arrive one or two cycles apart, in
       eight rounds. Then, 96 times, every port tracker but one waits for a
       GO due 400 cycles later, a read parks for the last tracker, and a read
       and a write of its line arrive 16 to 39 cycles after that tracker's
       request (GO and data 20 to 23 cycles), so that one of them takes
       stage 1 a cycle before the released read
     - Completion in line order and every datum, nothing done before the
       GOs, and in the cycle after a stage-5 free at least one dropped
       link, one lookup of the freed line, one reuse of the freed entry and
       one insert linked to an entry freeing in the insert cycle
     - Wait-buffer insert (the registered stage-5 free)
     - Passes (inserts beside the free at 5 of the 96 runs in the large
       build and 3 in the small build)
   * - ``bank-wait-key-lookup-{large,small}``
     - A cached device-bias line under a host write's lock, every other
       port tracker held by a miss whose GO the host holds, a port write of
       the line 10 to -2 cycles ahead of the unlock with misses of other
       lines one a cycle behind it, then three port reads and three host
       reads of the line, 13 rounds
     - The host reads complete within 3,000 cycles while the GOs are held,
       then every request in line order and every datum, and at least one
       port request at stage 5 whose looked-up tracker had let the line go
     - Ordering and races, Shared resources (BI-E-10)
     - Passes
   * - ``bank-wait-key-offer-{large,small}``
     - As ``bank-wait-key-lookup`` with the port write parked 40 cycles
       ahead of the unlock, and two snoops of other lines sent 0 to 6
       cycles after it, 7 rounds
     - As ``bank-wait-key-lookup``, and at least one cycle with a parked
       entry whose tracker let go and was taken again before its release
     - Ordering and races, Shared resources (BI-E-10)
     - Passes
   * - ``bank-lb-wait-self-snoop-{large,small}``
     - Eight full-line write hits of device-bias lines hold every line
       buffer while their write data is held back for 1,500 cycles. A
       partial write hit of a cached device-bias line parks for a line
       buffer with a read of the line behind it, and a self-snoop of the
       line follows, a read in one round and a write in the other
     - The self-snoop answered within 600 cycles with no line buffer free
       and both requests still parked, the answer leaving stage 5 while
       the oldest parked entry of the line waits for a line buffer (probe),
       then the write and the read completing in line order after it, the
       read with the self-snoop write under the port write
     - BI-E-10 (the line-buffer wait)
     - Passes
   * - ``bank-model-point-{large,small}``
     - The bank model alone: a self-snoop write passes parked writes of its
       line, and a write behind its order point completes, or the write the
       point follows completes and then one behind it, with a younger write
       still pending
     - A second self-snoop read or write of the prior of the oldest pending
       request is taken, and one of the first self-snoop's value, older
       than the completed write, or of a stray line is refused
     - BI-E-08, BI-E-10
     - Passes
   * - ``bank-order-curr-alloc-{large,small}``
     - A read of a missing host memory line, allocating or not, and a
       second read of the line 1, 4, 13 or 30 cycles after the first one's
       host request, with GO and data 60 cycles after each request, then a
       third read
     - The host requests, the install and the third read's hit or miss
       against the reference model's merge rule (an allocating read never
       takes a RdCurr's data), the second read after the first when it does
       not merge, and every datum
     - Ordering and races (no-allocate and allocating reads of one line)
     - Passes
   * - ``bank-snoop-wake-busy-set-{large,small}``
     - A snoop parks on the tracker of its line, which holds its GO with the
       data held back, while port hits, write locks and reads that
       allocate no way keep the set busy. The data then comes and the
       install wakes the snoop, in twelve rounds of all three snoop kinds
     - Every woken snoop sent back at most once, and its bank answer
       within 55 cycles of the release (the 64 cycles of HP-T-08 less the
       pulse's lag and the engine's issue, response and link cycles)
     - HP-T-08, Pipeline rules (the marked snoop's set drain)
     - Passes
   * - ``bank-pass-buf-snoop-{large,small}``
     - Snoops of quiet lines in every state sent every third cycle among
       the installs of a stream of read misses, up to eight rounds of
       twelve, and a snoop sent 12 to 22 cycles after a flush that waits
       behind a stream of port reads
     - Every answer against the snoop table for the model's state, at least
       one snoop accepted in a cycle in which stage 1 was held and one in a
       cycle in which the aged flush went first (probes)
     - Bank pass ports (input buffers)
     - Passes
   * - ``bank-pass-buf-self-snoop-{large,small}``
     - A snoop sent back by a write hit of its set comes again while port
       reads keep the set busy, and a self-snoop of a device-bias line of
       the set is sent with it, until four such self-snoops. Then eight
       self-snoops each sent in the cycle of a snoop of another set
     - Snoop answers against the snoop table, self-snoop reads against the
       model's line at the take, at least one self-snoop accepted while its
       set drained, and each of the eight taken one cycle after the snoop
     - Bank pass ports (input buffers), Pipeline rules (set drain)
     - Passes
   * - ``bank-pass-buf-maint-{large,small}``
     - Flushes and invalidations of E and M lines sent while port reads
       are queued in every cycle, then flushes sent among the installs of
       a stream of read misses
     - The victim entry that the model's state asks for and the line gone,
       every pass of the first part held behind port reads for at most 16
       cycles, and at least one flush accepted in a cycle in which stage 1
       was held
     - Bank pass ports (input buffers), Maintenance
     - Passes
   * - ``bank-pass-buf-back-to-back-{large,small}``
     - Two snoops, two self-snoops and two flushes sent together to a free
       bank, four rounds. Then two snoops sent together 12 to 22 cycles
       after an invalidation that waits behind port reads
     - On a free bank each pass taken in its handshake cycle and the second
       accepted in the next cycle, the second flush accepted in the cycle
       after the first one's ``maint_done_o``, a snoop behind a held one
       accepted in the cycle after the held one's take, and every answer
     - Bank pass ports (input buffers)
     - Passes
   * - ``bank-pass-buf-reset-{large,small}``
     - A reset taken while a flush, then a self-snoop, then a snoop waits in
       its buffer, then snoops and self-snoops after the resets
     - Every ready low until ``init_done_o`` and high in the cycle after, no
       take and no answer of a dropped pass, and the answers after the
       resets
     - Bank pass ports (input buffers), Reset and initialization
     - Passes

Host link area
~~~~~~~~~~~~~~

The host link interface, the victim buffer, the device memory interface and
the bias lookup with the flip command queue and sequencer each run alone in a
SystemVerilog testbench, in phases of random traffic with changing rates,
stalls and a phase under containment. The host link and victim buffer
testbenches also send snoops. The host link testbench matches every error
event within a deadline and in any order, because the unit queues its events
and two sources can report in one cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``link_credits_{large,small}``
     - D2H requests from every bank and the victim buffer, EVICT data, D2H
       credit stalls, H2D responses and data, slow pool reads, flips in
       receive pool entries (one bit, two bits of a granule, the poison bit
       alone, with a bit of granule 0 and with a bit of another granule, on
       clean and poisoned lines)
     - No credit before enable, initial H2D credits one per cycle, snoop
       credits included, D2H messages and snoop responses only with a
       credit, snoops at the snoop engine one cycle after the host sent them
       with their payload, a snoop's response and data in either order,
       every snoop answered and its credit returned, per-source request order,
       responses routed to their owner, data credits plus held entries never
       above the pool, pool data and poison, D2H data poisoned under
       containment, error counts
     - Credits, Snoops, HP-E-01, HP-E-02, HP-E-14, HP-X-02, HP-X-08, first
       review rows 9 and 18, second review rows 7 and 16
     - Passes
   * - ``link_victim_{large,small}``
     - Dirty and notice allocations from every bank, host answers before and
       after the data arrives, HBM write-back of device-bias victims, flips in
       victim data (same kinds as above), snoops of dirty, device-bias and
       notice entries, some before the line has arrived
     - Grants per bank, message sequence per kind, EVICT data once per
       WritePull, full-strobe HBM writes, retirement only after the answer,
       the entry view, poison under containment, error counts, each snoop's
       answer, data and poison, WritePullDrop after a forwarding snoop
     - HP-E-06, HP-E-07, HP-T-05, HP-T-06, HP-L-07, HP-X-02, HP-X-08, second
       review rows 7 and 18
     - Passes
   * - ``link_victim_queue_{large,small}``
     - Dirty victims pulled while the D2H data credit is held back, single
       and double flips in the two EVICT queue entries (data, check and
       poison bits, two granules, a RAM flip with a queue flip), clean and
       poisoned lines, containment
     - Each entry against the test's own encoding, corrected data, poison,
       event class, source, syndrome and address of each line, no line sent
       without a credit, retirement
     - Errors inside the block, second review row 7
     - Passes
   * - ``link_dmi_ecc_{large,small}``
     - Single and double flips of data, check, strobe and poison bits in
       return RAM rows (through the RAM hook) and in W queue entries (by
       force), while a bank or HBM holds the data back
     - Corrected data, poison, and each event's class, source, syndrome and
       HBM address against the test's own Hsiao code
     - Errors inside the block (device memory interface)
     - Passes
   * - ``link_victim_hbm_queue_{large,small}``
     - Device-bias dirty victims held in the HBM write-back queue while HBM
       holds its ready low, with single and double flips of the queue
       entries, and containment raised while the head line is shown
     - Corrected data, poison in WUSER (a line shown before containment
       rose keeps its poison), and each event's class, source, syndrome
       and address against the test's own Hsiao code
     - Errors inside the block (victim data)
     - Passes
   * - ``link_victim_err_wait_{large,small}``
     - A write-back line with a single or double RAM flip leaves while the
       victim buffer's error queue is held without room (its room signal
       forced low), its HBM write is answered and the entry retires. In two
       rounds of three new victims fill entries until one takes the failing
       entry, in the third the entry stays empty, and then the queue frees.
     - One event per round, with the failing line's address (not the new
       victim's), class, source and syndrome against the test's own Hsiao
       code
     - Errors inside the block (victim data)
     - Passes
   * - ``link_dmi_{large,small}``
     - Random reads and writes from every client against an AXI4 slave model
       with latency up to 200 cycles, responses in any order, poisoned
       reads and write errors. Then one reader holds its response ready low
       while another streams reads.
     - One 64-byte beat per transaction, ID mapping and routing, read data
       and poison, write errors reported, every WUSER bit set under
       containment, the streaming reader never waiting four times the
       longest latency behind the stalled one, 32 reads in flight for one
       bank reader and 8 for the host memory engine
     - Device memory, HP-X-03, HP-X-08
     - Passes
   * - ``link_bias_{large,small}``
     - Cold and repeated lookups, lookups of one word from every bank, more
       cold words than table reads allowed, flips in a cached entry, random
       traffic, poisoned table reads. Then, from a fresh reset, the flip
       command queue and sequencer: flips each way and to the bias a page
       already has, pages outside the window, eight flips queued behind a
       maintenance engine that takes no pass, flips under lookups of their
       words, busy ports and victim traffic, a pinned entry that goes bad
       while another word of its entry is read, and a failed table write.
     - One table read per word, the hit latency, four reads outstanding at
       most, a single flip corrected, a double flip dropped and read again,
       fatal raised, held and reported once. The flip steps in order, no
       victim of the page made once its flush is asked for, no table read
       of a word while its write is open, the pinned entry rebuilt from the
       flip's copy without a table read, and a failed table write fatal
       with the flip still finished.
     - Bias cache, Bias flips, BI-T-02, BI-T-05, BI-E-09, BI-X-01, BI-X-02,
       BI-X-05, second review row 2
     - Passes

Snoop engine
~~~~~~~~~~~~

The snoop engine runs alone in ``dv/snoop/tb_snoop.sv``. Models of the banks
and of the victim buffer answer its passes with every result (answer, victim,
wait and retry) at random latencies, and wake parked snoops by tracker
releases, some in the cycle of the wait answer. A host model sends snoops of
64 lines spread over every bank.

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``snoop_engine_{large,small}``
     - Ten phases of random snoops with changing readiness, bank latency,
       retries, locks and containment. In some phases the host holds D2H
       data while bits flip in the snoop data buffer (one bit, two bits of
       a granule, the poison bit alone, with a bit of granule 0 and with a
       bit of another granule). Then 200 single snoops at fixed bank timing.
       Then 72 rounds that hold one forwarded M line in the output queue,
       with single and double flips of the queue entry (data, check and
       poison bits, two granules, a RAM flip with a queue flip), clean and
       poisoned lines, containment before and during the wait.
     - Each pass sent to the line's bank, victim snoops naming the right
       entry, every snoop answered once with the expected response, data
       and poison (poisoned under containment), error events by class,
       credits and frees balanced at the end, at most 14 cycles from an
       idle snoop to its response and 62 from a release to the response,
       the queue entry against the test's own encoding, and each queue
       event's class, source, syndrome and address
     - Snoops, HP-E-12, HP-T-10, Errors inside the block (snoop data
       buffer), first review row 18, second review rows 7 and 8
     - Passes

Host memory engine
~~~~~~~~~~~~~~~~~~

The host memory engine runs alone in ``dv/hostmem/hdc_hostmem_tb.sv``. The
C++ environment drives the host memory port and stands in for the banks
(self-snoops of device-bias lines, some held M), the bias lookup and HBM.
Its model keeps every line of both homes and checks each completion's data,
keep, poison and error, each HBM write and the error events.

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``hostmem-bias-{large,small}``
     - Reads and writes of a host-bias line, a device-bias M line, a
       device-bias line not held and a line outside the window
     - The completions and exactly one merge over an M line
     - Host memory port, BI-E-07
     - Passes
   * - ``hostmem-merge-{large,small}``
     - Partial, full and poisoned writes over clean and poisoned M lines,
       and over a poisoned host-bias line in HBM
     - Poison kept by a partial write and cleared by a full one, four
       merges
     - Writes, Poison in, HP-X-06
     - Passes
   * - ``hostmem-order-{large,small}``
     - 300 random reads and writes of eight lines of both homes, slow HBM
       and self-snoops
     - Every completion against the order of the handshakes
     - Order and flow control
     - Passes
   * - ``hostmem-pair-{large,small}``
     - A read and a write of one line presented together, 32 times
     - At least 16 pairs accepted in one cycle, the write ordered first
     - Order and flow control
     - Passes
   * - ``hostmem-hbm-errors-{large,small}``
     - Failed HBM reads and writes on lines of both homes alongside
       poisoned host writes, then reads of the lines written poisoned
     - Poison and the error bit of every completion, one event per failed
       or poisoned HBM read (poisoned input), per failed HBM write
       (uncorrectable) and per poisoned host write
     - HP-X-03
     - Passes
   * - ``hostmem-hbm-logged-{large,small}``
     - HBM reads of lines of both homes answered poisoned with the device
       memory interface's logged flag (a return RAM error it logged),
       beside host-bias reads that HBM itself poisons
     - Every completion of a flagged read poisoned, and poisoned-input
       events only for the reads that HBM poisoned
     - Error log (return RAM errors logged once)
     - Passes
   * - ``hostmem-lb-flips-{large,small}``
     - Bit flips in line buffer rows that hold a host write or a read's
       line: a data bit, two data bits, a mask bit, a mask bit with the
       poison bit, the poison bit alone
     - Single flips corrected, double flips poison the line, one event per
       line with its class
     - Errors inside the block (host memory line buffer), first review row
       18, second review rows 7 and 8
     - Passes
   * - ``hostmem-backpressure-{large,small}``
     - 400 accesses with every ready and the HBM responses stalled
     - The completions, and a write completing while a read completion is
       held
     - Order and flow control
     - Passes
   * - ``hostmem-limits-{large,small}``
     - Twice as many reads as trackers with the read completions held, then
       a write per tracker
     - Reads hold exactly their share of trackers, and every write completes
       behind them
     - Shared resources, first review row 8
     - Passes
   * - ``hostmem-flip-contain-{large,small}``
     - Reads of a page while it flips each way, then under containment
     - keep and poison of every completion
     - BI-E-11, HP-X-08
     - Passes
   * - ``hostmem-reset-{large,small}``
     - Three resets in mid-traffic
     - The completions after each reset and the final memory images
     - Reset and initialization
     - Passes
   * - ``hostmem-window-{large,small}``
     - The device memory window moved while the engine is idle, with reads
       and writes of both homes presented in the cycle of the move and a
       read of a line the move left outside
     - Every HBM address, bias lookup and completion against the new window
     - Device memory window and bias
     - Passes
   * - ``hostmem-random-{large,small}-s{1,2,3}``
     - 3,000 random accesses of both homes and outside the window, random
       rates and readiness, failed HBM accesses
     - The common checks
     - All the above
     - Passes
   * - ``hostmem-ss-credit-{large,small}``
     - Reads and writes of device-bias lines of one bank, whose self-snoops
       the bank takes at once and answers only after 120 cycles
     - The bank holds exactly as many self-snoops as its staging queue
       has lines, never more, though each send is counted a cycle late
     - Self-snoop credits
     - Passes

Maintenance engine
~~~~~~~~~~~~~~~~~~

``dv/maint/tb_maint.sv`` drives the maintenance engine's command and flip
pass inputs and models the banks and the victim buffer view.

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``maint_{large,small}``
     - Range and whole-cache flushes and invalidates under bank backpressure
       and victim entries, flip passes alone and during a command, and the
       patrol scrubber at fast banks, with interval zero or SCRUB_EN clear,
       under backpressure and commands, and at interval 1
     - Nothing sent before enable, one pass in flight per bank, each line
       or way passed once, busy and done, done only when no victim of the
       range remains, one flip done per 64 passes, exactly one scrub pass
       per bank per interval through the wrap, none while stopped
     - Maintenance, Patrol scrubber, Bias flips (step passes)
     - Passes

Error log
~~~~~~~~~

``dv/errlog/tb_err_log.sv`` presents error events from every source (25 in
the large build, 11 in the small) and reads the registers over APB.

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``errlog_{large,small}``
     - Reset, unmapped and read-only accesses, single events of each class,
       interrupt enables, W1C of status bits and records, counter writes,
       random traffic with several events in most cycles, clears under
       traffic, and every source firing until the counters saturate
     - Reset values, PSLVERR, the latency of each class, FATAL and POISON
       never interrupting, enables gating CORR and UNCORR, the first and
       last records, no event lost even in the cycle of a clear, counters
       saturating at 0xFFFF with OVERFLOW
     - Error log, Registers
     - Passes

Top level
---------

The top-level harness (``dv/top``) drives the block in each build:

=====================  ==========================================================
Agent                  What it does and checks
=====================  ==========================================================
AXI masters            Bursts on every port with random stalls on every channel.
                       Interleaving, RLAST and B order are checked.
Host link model        Home agent and link controller. Grants lines, sends GO and
                       data in either order under credit stalls, answers
                       evictions, snoops, writes host-bias lines back over the
                       host memory port, and checks every D2H message against
                       its own record of the line (HP-E-01, HP-E-04, HP-E-05,
                       HP-E-06, HP-E-07, HP-E-08, HP-L-04, HP-L-05).
HBM model              Programmable latency, responses in any order, poisoned
                       and failed reads. Checks one-beat transactions and WUSER.
APB master             Register reads and writes.
Host memory driver     Host memory port reads and writes with completion
                       stalls. Checks tags and stable completions.
RAM hook               Bit flips in the tag and data arrays at run time.
Reference model        Data and poison of every line as a list of versions, both
                       memory images and the bias of every page. Checks every R
                       beat (data, RRESP, RUSER), every B, every host memory
                       completion (data, poison, keep, error), every HBM access
                       and, after a drain, the final images.
=====================  ==========================================================

Every top-level test also checks that every output is low in reset, that
``irq_fatal_o`` equals ``containment_o``, that STATUS.INIT_DONE is seen
within 208 cycles of reset release by APB polling, and progress within a
watchdog. A drain at the end empties the cache, checks that the device owns no
line and compares the image of every touched line in host memory and HBM
with the reference model, data and poison. Most tests drain by flushing
through MAINT_CMD, as software would, and then check that the device owns no
line that the host granted it. The drain flushes the touched lines by range,
with touched lines fewer than 64 lines apart joined into one range, and
flushes the whole cache instead where the ranges would pass more lines than
the cache has ways. Only touched lines can be cached, so either way the cache
ends empty. Six tests in each build keep the
eviction drain, which evicts every touched set by conflicting reads, so that
write-back by eviction stays checked at the end of a full cache:
``device_miss_device_bias``, ``device_miss_host_bias``, ``random_light``
seed 11, ``random_harsh`` seed 1, ``random_light_mixed`` seed 31 and
``random_stall_flips`` seed 31 (``TOP_EVICTION_DRAIN`` in
``dv/top/rules.mk``). Tests that measure a target print a ``FIGURE``
line with the value and the target.

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``top_read_miss_hit_{large,small}``
     - A read miss of host memory, then a hit from another port
     - One RdShared in all
     - Read requests
     - Passes
   * - ``top_idle_read_hit_latency_{large,small}``
     - Eight 8-byte reads of an installed line, one at a time, over every
       port
     - Worst AR to first R beat at most 12 cycles (FIGURE)
     - Performance targets, first review row 12
     - Passes
   * - ``top_write_miss_hit_{large,small}``
     - Full and partial write misses, then write hits on M lines and reads
     - Two RdOwn in all
     - HP-E-05, HP-L-01
     - Passes
   * - ``top_evictions_{large,small}``
     - A set filled with M and E lines, then conflicting reads
     - At least as many DirtyEvict and as many CleanEvict messages as ways,
       EVICT data only after WritePull
     - HP-E-06, HP-E-07, HP-T-05, HP-T-06
     - Passes
   * - ``top_no_allocate_read_{large,small}``
     - No-allocate reads, an allocating read, a no-allocate hit
     - Two RdCurr, then one RdShared
     - HP-T-02
     - Passes
   * - ``top_device_miss_device_bias_{large,small}``
     - Read, no-allocate read, full and partial write misses on four
       device-bias pages
     - No host request, at least three HBM reads, and two HBM writes when
       the drain evicts the two M lines
     - HP-E-05, Device memory window and bias
     - Passes
   * - ``top_device_miss_host_bias_{large,small}``
     - The same on host-bias pages
     - Four RdOwnNoData, at least three HBM reads, and two DirtyEvict and
       two CleanEvict in the drain, whose data the host writes back with two
       host memory port writes and no victim write
     - HP-E-05, HP-E-06, HP-L-06, HP-E-21
     - Passes
   * - ``top_poison_host_fill_{large,small}``
     - A host line poisoned in host memory and in its H2D data, read twice
     - SLVERR and every RUSER bit on each beat
     - HP-X-01
     - Passes
   * - ``top_poison_hbm_read_{large,small}``
     - A line poisoned in HBM and a line whose reads get SLVERR
     - Both lines return poisoned, twice
     - HP-X-03
     - Passes
   * - ``top_poison_write_rules_{large,small}``
     - A partial write with WUSER poison, a clean partial write, a clean
       full write, on host and device memory
     - Poison kept by the partial write and cleared by the full write
     - Poison in, HP-X-06
     - Passes
   * - ``top_first_access_after_init_{large,small}``
     - Reads on every port and a write, presented while in reset
     - No ready before STATUS.INIT_DONE, which is seen within 210 cycles of
       release by APB polling, then every access completes
     - Reset and initialization, HP-E-17
     - Passes
   * - ``top_reset_mid_traffic_seed5_{large,small}``
     - Two resets during random bursts, then more traffic
     - Everything after each reset against the model, HBM taken as it stands
     - Reset and initialization
     - Passes
   * - ``top_random_light_seed{11,12}_{large,small}``
     - 1,500 random bursts over six crowded host sets and twelve device pages
       of both biases, 2% poisoned writes, GO and data in either order up to
       30 cycles apart, 4 to 31 D2H request credits
     - The common checks
     - Ordering and races between ports, Poison
     - Passes
   * - ``top_random_stall_seed{21,22}_{large,small}``
     - The same with 30% stalls on ports, credits, H2D sends and HBM
     - The common checks
     - As above, with back-pressure
     - Passes
   * - ``top_random_light_seed20_{large,small}``, ``top_random_stall_seed20_{large,small}``
     - As above. In the small build a WRAP burst visits one line twice and
       carries WUSER only on its last beat, which poisons both visits
     - The common checks
     - Writes (poison of a line by any beat of the burst in it), HP-X-02
     - Passes
   * - ``top_random_harsh_seed{1,3}_{large,small}``
     - 1,200 random bursts with 40 to 70% stalls on every accelerator
       channel, W ahead of AW on some ports, 60% D2H credit stalls with one
       to three request and one or two data credits, 40% H2D send stalls,
       host latency 300 to 550 cycles with data ahead of GO in 80% of
       requests up to 80 cycles apart, HBM latency 120 to 300 cycles with
       50% stalls, six lines poisoned in the memory images, 3% poisoned
       writes
     - The common checks, and ``containment_o`` low throughout. The drain
       runs with plain timing and the same credits.
     - Credits, Poison, HP-T-08
     - Passes
   * - ``top_one_d2h_credit_{large,small}``
     - The host keeps one D2H credit of each channel with the device from
       its first H2D credit on, then a read miss of host memory and four
       dirty lines of one set drained
     - RdShared sent with the one credit, EVICT data sent with one data
       credit, the common checks
     - Credits, HP-E-01, HP-E-28, HP-T-08
     - Passes
   * - ``top_tag_single_bit_replay_{large,small}``
     - One bit flipped in every tag row, then a read and a partial write to
       one set from every port
     - No containment, every access against the model
     - Single-bit tag error and a younger access to the same set
     - Passes
   * - ``top_tag_uncorrectable_{large,small}``
     - Two bits flipped in every tag row, then a read, then reads and writes
       on every port
     - ``containment_o`` within 40 cycles of the read and held, STATUS.FATAL
       and CONTAINMENT, every later transfer poisoned, every port answering
     - HP-X-07, HP-X-08, HP-X-09
     - Passes
   * - ``top_data_single_bit_{clean,dirty}_{large,small}``
     - One bit flipped in every data row, then reads of a clean or dirty line
     - Data unchanged
     - Errors inside the block
     - Passes
   * - ``top_data_uncorrectable_{clean,dirty}_{large,small}``
     - Two bits of one granule flipped in every data row, then reads
     - A clean line fetched again, a dirty line returned poisoned
     - HP-X-04, HP-X-05
     - Passes
   * - ``top_partial_write_uncorrectable_{clean,dirty}_{large,small}``
     - As above with a 4-byte write to the line before the reads
     - A clean line replays as a miss, a dirty line stays poisoned
     - HP-X-04, HP-X-05, first review row 6
     - Passes
   * - ``top_host_bandwidth_large``
     - Four ports stream 2,048 missing one-line reads each, host latency 213
       cycles (400 ns), GO-S with data up to 2 cycles after GO
     - H2D data share over the middle 80% of messages at least 85% (FIGURE)
     - Performance targets, first review row 9
     - Passes
   * - ``top_host_bandwidth_data_first_large``
     - The same with data up to 28 cycles ahead of GO
     - Share printed (FIGURE), no target
     - First review row 9
     - Passes
   * - ``top_host_bandwidth_two_share_large``, ``_four_share_large``
     - The same with two or four ports reading the same lines
     - Share printed (FIGURE), no target
     - First review row 11
     - Passes
   * - ``top_devmem_read_bandwidth_{large,small}``
     - Four ports (two in the small build) stream full-line reads of new
       device-bias lines, 80 pending per port, HBM latency 100 cycles with
       no jitter, 2,000 cycles of warm-up and a 6,000-cycle window
     - Every datum, no host request, one HBM fill per read, data moved in
       the window. Bandwidth, share of the ports' peak and most HBM reads
       in flight printed (FIGURE), no target
     - Device memory fill
     - Passes
   * - ``top_devmem_one_bank_backlog_{large,small}``
     - Bank 0 takes hits of cached lines, then also a pile of misses in its
       own sets, while the other banks stream misses at a fixed depth
     - Every datum, every bank completes reads while bank 0 is backlogged.
       Per-bank rates printed (FIGURE), no target
     - Device memory return paths
     - Passes
   * - ``top_admission_{device,host}_misses_{other,same}_port_{large,small}``
     - Port 0 keeps 80 misses of new lines of bank 0 outstanding (48 when it
       also sends the other reads), device-bias lines with an HBM latency of
       500 cycles or host-memory lines with a host latency of 800 cycles.
       Hits of lines cached in bank 0 and reads of lines cached in the other
       banks come from other ports or from port 0, with IDs of their own. A
       2,000-cycle baseline without the misses, then a 3,000-cycle window
     - Every datum, one fill per miss, and misses, hits and other-bank reads
       all completing in the window. Rates in lines per 1,000 cycles printed
       (FIGURE), no target
     - Shared resources, Flow control
     - Passes
   * - ``top_random_hot_bank_seed51_{large,small}``
     - Random bursts on every port, 45% writes, about half of them starting
       on lines of bank 0 in host memory and in pages of both biases
     - The common checks, and bank 0 taking at least twice the bursts of an
       average other bank
     - Ordering and races, Shared resources
     - Passes
   * - ``top_selftest``
     - The harness models without the design: AXI loopback, planted faults
       in messages, HBM and APB behaviour, reference model versions, and a
       port read open across a host write with a port write accepted after
       its AR
     - Each planted fault is reported, legal traffic raises nothing. The
       open read may return the host write ahead of the later port write,
       and a line without the port write completed before its AR is refused
     - The harness
     - Passes

Snoops and the host memory port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host link model snoops as a home agent does. It sends SnpData, SnpInv and
SnpCur under credit stalls, keeps one snoop per line in flight, never
presents a snoop ahead of a GO, WritePull or WritePullDrop it sent earlier for
the line (HP-E-26), and holds a response that falls due after a snoop of its
line until the snoop is answered (HP-E-22). It records the device's state of
every host-owned line from its own grants and checks each answer against the
snoop table. A line granted in M or for a RdOwn must be answered with
RspIFwdM or RspVFwdV, except under containment or for a flip's record
(HP-E-25). Forwarded and EVICT data are checked against the reference model.
Data of a host-bias line goes back to device memory as a host memory port
write, and the host holds its GO-E for a RdOwnNoData until that write has
completed (HP-E-21). The tests send no host memory read of such a line
while its write-back is queued or open, because a read accepted ahead of it
returns device memory as it was. A test can make the host keep such dirty lines until the
device asks for them again. At the end of a drain the host writes back what
it holds, and the model checks that no line has two writers and that the
host keeps no copy of a device-bias line. A test can also make the host
hold every H2D response and data while any of its host memory accesses is
queued or open, as a link controller with ordered queues does.

The host memory driver keeps a valid request stable until its handshake,
reuses a tag only after its completion, and checks that a completion stays
on its channel until taken. The reference model makes a version of a line at
each host write's request handshake. A read may return any version from the
newest host write accepted before it, or in its cycle, up to the newest
version at its completion, less versions made by later host writes. keep,
poison (also under containment and after injected HBM errors) and the error
bit are checked for every completion, and every host write must complete only
after HBM has acknowledged a write of its line (HP-E-16). An HBM write of the
host memory engine must leave the line as a version of the model. Random
traffic never has an accelerator write and a host write of one line in flight
together, because their order is free. The directed tests that race them
check the order that the specification fixes (BI-E-13, HP-E-21).

Snoop latency is taken from the snoop's handshake at the block to its
response, for snoops of lines that no tracker holds.

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``top_snoop_line_states_{large,small}``
     - Every snoop of host memory and host-bias lines held I, S, E and M
     - The answer of the snoop table, the data, the line read back
     - Snoops, HP-L-04, HP-L-05, HP-T-09
     - Passes
   * - ``top_snoop_device_bias_line_{large,small}``
     - Every snoop of device-bias lines held E and M
     - RspIHitI, no data, the line still cached and not written back
     - HP-E-09, BI-L-02, first review row 15
     - Passes
   * - ``top_snoop_after_go_{read,write}_miss_{large,small}``
     - Case ``model-01``: GO, then each snoop, then the data 150 cycles later,
       for read misses (GO-S, GO-E) and partial write misses (GO-M)
     - The answer comes after the data and fits the installed line, the
       write merged into forwarded data
     - HP-E-12, HP-E-14, HP-L-08, first review row 2
     - Passes
   * - ``top_snoop_rdownnodata_{hbm_read,write}_{large,small}``
     - The same on host-bias lines, the snoop during a 300-cycle HBM read
       after GO-E
     - The answer comes after the HBM data and fits the installed line
     - HP-E-12, second review row 17
     - Passes
   * - ``top_snoop_dirty_victim{,_poisoned,_host_bias}_{large,small}``
     - Each snoop of a DirtyEvict whose WritePull the host holds, on clean,
       poisoned and host-bias victims
     - RspIFwdM or RspVFwdV with the victim's data and poison, then
       WritePullDrop or WritePull, EVICT data only after WritePull
     - HP-T-05, HP-E-07, HP-E-08, HP-X-02, second review row 18
     - Passes
   * - ``top_snoop_clean_evict_notice_{large,small}``
     - Each snoop of a line whose CleanEvict waits for GO-I
     - RspIHitI, the notice retired by GO-I
     - HP-E-10, HP-E-27, second review row 19
     - Passes
   * - ``top_write_snoop_m_line_{large,small}``
     - A partial write to an M line, and each snoop 0 to 15 cycles after
       its AW handshake, on host memory and host-bias lines
     - RspIFwdM or RspVFwdV, the write neither lost nor performed beside a
       second owner
     - HP-E-13, HP-T-10, first review row 1
     - Passes
   * - ``top_snoop_poisoned_line_{large,small}``
     - Snoops of M lines poisoned by a write and of E lines poisoned in memory
     - Forwarded data poisoned, clean answers without data
     - HP-X-02, HP-X-13
     - Passes
   * - ``top_snoop_containment_{large,small}``
     - Two flipped bits in every tag row, then a snoop of each cached line
     - Every snoop answered, forwarded data poisoned, containment held
     - HP-X-08, HP-X-09
     - Passes
   * - ``top_snoop_data_error_{large,small}``
     - Two flipped bits in granule 5 of the only cached line, an M line with
       and without a partial write after the error, and an E line, then
       SnpCur and SnpData
     - RspVFwdV and RspIFwdM with poisoned data from the M line, the line
       read back poisoned
     - HP-X-05, HP-X-14, first review row 6
     - Passes
   * - ``top_partial_write_s_line_host_bias_{large,small}``
     - A partial write to a host-bias S line. The host snoops the line away
       and writes it over the host memory port before GO-E.
     - The write merged into the host's data read after GO-E
     - HP-L-09, HP-E-21, second review row 21
     - Passes
   * - ``top_self_snoop_line_states_{large,small}``
     - Host reads and writes of device-bias lines held M, E and not held, of
       host-bias lines not held and held S, and outside the window
     - Data, keep and poison, M served from the cache, the line's state kept
       by a read, strobes of the HBM write (all for a merged M line, the mask
       otherwise), nothing written outside the window
     - Host memory port, BI-E-07, HP-E-15
     - Passes
   * - ``top_host_write_merge_modified_{large,small}``
     - Host writes under eight masks into M lines, clean and poisoned, with
       and without host poison
     - One HBM write with every strobe set and the poison the specification
       gives, the merged line read back
     - Host memory port, Writes
     - Passes
   * - ``top_host_write_poisoned_line_{large,small}``
     - Partial and full clean host writes to poisoned device-bias M lines,
       and to poisoned lines in HBM of both biases
     - Poison kept by a partial write, cleared by a full one
     - Poison in, HP-X-06
     - Passes
   * - ``top_host_read_write_same_line_{large,small}``
     - Twelve reads and writes of one line in flight together, device-bias
       (held and not) and host-bias, long HBM write latency
     - Handshake order of every completion's data
     - Host memory port, Order and flow control
     - Passes
   * - ``top_host_read_write_same_cycle_{large,small}``
     - A read and a write of one line presented in one cycle, 16 times
     - The write ordered first, at least one pair accepted in one cycle
     - Host memory port, Order and flow control
     - Passes
   * - ``top_host_write_racing_device_miss_{large,small}``
     - A host write accepted while a device read or write miss of the line
       waits for its 400-cycle fill
     - The device access ordered first, the read returning the line from
       before the host write
     - BI-E-13
     - Passes
   * - ``top_host_hbm_errors_{large,small}``
     - SLVERR and DECERR on HBM reads and writes, RUSER poison, for both
       biases, and a failing HBM read of a cached M line
     - Read completions poisoned, the write error bit, the M line served
       without poison
     - HP-X-03, Host memory port, Writes
     - Passes
   * - ``top_host_access_first_cycle_{large,small}``
     - A read and a write presented in the first cycle after reset, before
       the window is programmed, then an access inside it
     - No ready before STATUS.INIT_DONE, outside-window completions
     - Reset and initialization, HP-E-17
     - Passes
   * - ``top_host_reset_mid_traffic_seed3_{large,small}``
     - Two resets during host reads and writes and accelerator bursts
     - Everything after each reset against the model, HBM taken as it
       stands
     - Reset and initialization
     - Passes
   * - ``top_host_access_after_evict_{large,small}``
     - A host read and partial write of a device-bias M line while its
       eviction's HBM write (1,500 cycles) is in flight
     - The read returns the M data, the host write survives the victim write
     - First review row 5
     - Passes
   * - ``top_self_snoop_behind_port_requests_{large,small}``
     - Every tracker of a bank on a slow fill, port reads of a line waiting
       for a tracker while the host reads and writes it, then a read from
       another port parked behind a write miss of its line and, 100 cycles
       later, a stream of 24 host writes
     - Every access completes, the parked read returns the line from before
       or after the write miss but never a host write, and finishes before
       the stream
     - BI-E-08, BI-E-10, second review row 10
     - Passes
   * - ``top_self_snoop_between_merged_reads_{large,small}``
     - Twelve reads of one missing line with a host write during the fill
     - Each read returns the line before or after the write
     - Second review row 14
     - Passes
   * - ``top_buffer_upsets_host_memory_snoop_{large,small}``
     - One and then two flipped bits in every row of the host memory line
       buffer behind a low completion ready, and of the snoop data buffer
       behind withheld D2H data credits
     - One bit corrected, two bits in a granule poison every completion and
       forwarded line presented after the flips
     - Errors inside the block, second review row 8
     - Passes
   * - ``top_random_{light,stall,harsh}_mixed_{large,small}``, seeds 31 and
       32, 41 and 42, 5 and 7
     - The random tests with random snoops of host memory and host-bias
       lines (a fifth of them before the GO) and host reads and writes of
       device lines mixed in, completion stalls as the test's stalls
     - The common checks, every snoop answer and completion, more than 50
       snoops and 20 host reads and writes
     - Ordering and races, HP-T-08
     - Passes
   * - ``top_snoop_latency_idle_{large,small}``
     - One snoop at a time of lines held I, S, E, M in every home
     - Worst response at most 16 cycles (FIGURE)
     - Performance targets
     - Passes
   * - ``top_snoop_latency_loaded_large``
     - Every port streaming bursts and the host memory port streaming
       device-bias reads, while 1,200 snoops go to 192 other lines
     - 99th percentile at most 48 cycles over at least 1,000 snoops (FIGURE)
     - Performance targets
     - Passes
   * - ``top_stress_host_bias_ownership_large``
     - The host holds 48 dirty host-bias lines of one bank, the device asks
       for all of them at once, and 64 device-bias reads of that bank fill
       the read channel with completion stalls
     - Every request done within 200,000 cycles, data of every line
     - HP-T-08, BI-E-08, BI-E-10, first review rows 8 and 19
     - Passes
   * - ``top_random_stall_mixed_open_writes_{large,small}``, seed 43
     - The stalled mixed random test, with host writes also sent to
       device-bias lines that have port writes in flight
     - The common checks against every order of each line's host and port
       writes that the specification allows, at least 20 such host writes
     - Ordering and races (host memory write and device access), BI-E-08,
       BI-E-14
     - Passes in the small build, the large build not run
   * - ``top_self_snoop_read_passed_write_evicted_{large,small}``
     - A full-line write parked for a free tracker, a host read that passes
       it and whose HBM read address is held, then the write performed and
       its line evicted to HBM by writes of the same set before the address
       is taken
     - The host read returns the line without the write
     - BI-E-08
     - Known failure in the small build, the read returns the write, and
       the large build not run
   * - ``top_snoop_with_go_same_cycle_{large,small}``
     - Each snoop kind queued by the host behind the held GO of a read or
       write miss of its line, so both are presented in one cycle
     - Every snoop presented with its line's GO, its answer from the
       granted state, and the data of every line
     - HP-E-14, HP-E-26, ``cp_snoop_go_same_cycle``
     - Passes in the small build, the large build not run
   * - ``top_dirty_evictions_pulled_at_once_{large,small}``
     - The host answers every DirtyEvict in the next cycle. Each port
       streams full-line writes into one set of its bank (in the small
       build 32 each, host memory lines with a device-bias line every third),
       then a set of M lines (eight in the small build), each with a
       double-bit error in one granule, are evicted one at a time
     - At least 2 x ways DirtyEvicts in the first part, the EVICT data
       of every victim (poisoned in the second part), and the final images
     - HP-E-07, HP-X-05, meant for ``cp_pull_before_data``, which it does
       not reach
     - Passes in the small build, the large build not run
   * - ``top_containment_under_held_read_beat_{large,small}``
     - A read hit held on RREADY, then a double-bit error in every tag row
       met by a read hit of the other port
     - Containment rises while the first beat waits, and the held line is
       returned as it was first presented
     - HP-X-08, HP-X-11, ``cp_containment_waiting_beat``
     - Passes in the small build, the large build not run
   * - ``top_wait_buffer_full_behind_fills_{large,small}``
     - Every port tracker of a bank on a 3,000-cycle device memory fill,
       24 reads of new lines of the bank, two host reads and a range flush
       of lines whose fills are in flight
     - Every read and host read done, the flush done, and the final images
     - Shared resources, ``cp_wait_buffer_full``
     - Passes in the small build, the large build not run
   * - ``top_hold_host_write_at_12_{large,small}``
     - The host holds its H2D answers while its host memory accesses are
       open. A full host write of a cached device-bias line of bank 0 and
       40 port read misses of bank 0, then 12 cycles later a full port
       write and three port reads of the line and three host reads of it,
       at HBM write latencies 12 to 28, each run from reset
     - Every host access completes while the host holds its answers and
       every port request once it answers, a hang being 2,000 cycles
       without a handshake, and the data of every read
     - BI-E-10, The host's duties
     - Known failure in both builds, two latencies hang in each
   * - ``top_hold_host_write_at_18_{large,small}``
     - As above with the port write 18 cycles after the host write and
       the host reads 12 cycles after the port write
     - As above
     - BI-E-10, The host's duties
     - Known failure in both builds, two latencies hang in each
   * - ``top_hold_host_sweep_{large,small}``
     - As above at HBM write latency 24, with the port write 6 to 30 cycles
       after the host write in steps of 2 and the host reads 0, 6 or 12
       cycles after it, 39 pairs each from reset
     - No pair hangs, the data of every read, and the hanging pairs named
     - BI-E-10, The host's duties
     - Known failure in both builds
   * - ``top_hold_host_random_{large,small}``, seeds 3 and 7
     - The host holds its answers while its host memory accesses are open.
       Random port bursts of three device-bias lines of bank 0 and port read
       misses of host memory lines of bank 0 for 6,000 cycles, with host
       reads and writes of the three lines in the first 60 cycles of every
       300, host and port writes of a line in flight together
     - Every port request and host access completes, at least 20 host
       accesses, the data of every read against every order of the line's
       writes that the specification allows, and the final images
     - BI-E-10, The host's duties
     - Known failure with seed 3 in the small build and seed 7 in the large
       build, the other two pass
   * - ``top_snoop_wake_busy_set_{large,small}``
     - Random port bursts of host memory and device-bias lines of one set
       of bank 0, six in flight per port, the host answering in 2 to 60
       cycles, HBM in 5 to 60, and D2H credits every cycle. 40 times a port reads a
       new host memory line of the set and the host sends SnpData of it as
       the GO arrives, ahead of the data
     - At least 40 snoops reach the block before their line's data and
       are answered, every answer and datum against the model, and the
       snoop engine's ``hp_t_08_wake_bound_a`` (64 cycles from the
       install) holds. The worst count from the later of the GO and the
       data is reported
     - HP-T-08 (woken snoops)
     - Passes

The reference model keeps, for a device-bias line with host writes and port
writes open at once, one list of versions for every order of those writes
that the ports leave open. A host write goes after the host writes before it
and after every write that has completed, and may go ahead of any open port
write, and a port write likewise against open host writes. A host read, an
HBM write and the final image must each fit at least one order, and the
orders they do not fit are dropped. A port read is checked against the
values that any order still allows, but does not drop orders itself.

The install of a line is not visible at the ports either, so the bound of
``top_snoop_wake_busy_set`` is checked by the snoop engine's
``hp_t_08_wake_bound_a``, which counts from the install. The test reports
the count from the later of the GO and the H2D data of the line's request,
as the block sees them. That count also holds the time the line waited for
its install, so it can pass 64 cycles while the rule holds (76 cycles in the
small build, where the bound check held).

The row layout of the host memory line buffer and of the snoop data buffer
is not visible at the ports. The double-bit round of
``top_buffer_upsets_host_memory_snoop`` therefore flips bits 4, 13, 277 and
332 of every row, which put two errors, and never three, in at least one code
word whether a row keeps its words whole (72 or 73 bits), puts the data
first, or interleaves eight or nine words bit by bit.

Flips, maintenance, scrubber and error log
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run every cycle through a small bench on top of the harness
(``dv/top/hdc_tests_units.*``), so its monitors see each edge. It adds three
checkers, all written from the interface specification and the register
description:

- The flip model (``dv/model/hdc_ref_flip.*``) follows each flip from its
  FLIP_CMD push to the FLIP_STATUS count that reports it done. It checks the
  table write of every flip (address, the strobes of one word, the word with
  only the page bit changed, poison exactly under containment), that a flip
  to device bias sends a RdOwnNoData for each of the 64 lines before its
  table write, that a flip outside the window writes nothing, and LEVEL,
  FULL and BUSY against the flips still open.
- For host reads of a flipping page the flip model sets the expected keep
  flag. It is 0 where the rules fix it (from the first RdOwnNoData of a flip
  to device bias, before the table write of a flip to host bias) and free
  elsewhere. A keep = 1 completion must be presented before the flip's first
  RdOwnNoData (BI-E-11), and when a flip to device bias is done the host
  model must hold no copy of a device-bias line. The host model answers a
  flip's RdOwnNoData with GO-E whatever its record shows, and the flip model
  drops the E records of the page when the flip is reported done (HP-E-25,
  HP-E-27).
- A flushed line must be in memory with its current data and not owned by
  the device. An invalidated line takes memory as its value again and the
  host record of it is dropped.
- The error model counts the events a test causes by class and checks the
  four counters (saturating at 0xFFFF), ERR_STATUS and both records. Class
  and source are checked for every event, and address, unit and a nonzero
  syndrome wherever the register description defines them.

The RAM hook has a read watch for the containment timing test. A RAM model
reports every row it reads with ``hdc_ram_row_read()`` in the edge that
updates its output, and a test watches the rows it flipped.

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``top_flip_idle_page_{large,small}``
     - An idle host-bias page flipped to device bias and back, then misses
       of the page
     - 64 RdOwnNoData and one table write, none back to host bias, FLIP_STATUS
       DONE, COUNT and BUSY, DONE cleared by W1C, ``irq_done_o`` only with
       DONE_IRQ_ENABLE.FLIP
     - Bias flips, BI-T-01, BI-T-03, BI-E-05
     - Passes
   * - ``top_flip_time_{large,small}``
     - An idle page and a page of 64 dirty lines flipped each way
     - 64 DirtyEvict or 64 victim writes in Flush, the time from push to
       ``irq_done_o`` (FIGURE)
     - BI-T-02, DONE_IRQ_ENABLE
     - Passes
   * - ``top_flip_cached_lines_{large,small}``
     - 32 E and 32 M lines of a host-bias page flipped to device bias, then
       E and M lines under device bias flipped back
     - 32 CleanEvict and 32 DirtyEvict, then no host message and one HBM
       write per M line, then a RdOwnNoData for every line
     - BI-T-02, BI-L-02
     - Passes
   * - ``top_flip_window_ends_{large,small}``
     - The first and last page of the window with dirty lines, each way,
       and two flips outside the window
     - Outside the window nothing is written or sent and the flip is done
     - Bias flips
     - Passes
   * - ``top_flip_queue_full_{large,small}``
     - Eight flips pushed behind a slow host, a ninth push, a push after the
       queue drained
     - LEVEL 8, FULL and BUSY, PSLVERR and no change for the ninth, flips
       done in push order, COUNT 8
     - Flip command queue
     - Passes
   * - ``top_flip_device_traffic_{large,small}``, seeds 1 and 2
     - Random bursts on three pages and host memory with 12 flips pushed
       while traffic runs
     - Every access against the model, the flip model, the drain
     - BI-E-01, BI-T-06, BI-E-06
     - Passes
   * - ``top_flip_drain_split_burst_{large,small}``
     - 16-line bursts to the end of a page with Hold landing in them
     - Lines of one burst under both biases, data and final images
     - Second review row 6
     - Passes
   * - ``top_flip_drain_input_queue_{large,small}``
     - Reads of the page queued in one bank behind slow misses when the flip
       is pushed, four flips
     - After a flip to host bias every line is owned again by RdOwnNoData,
       after a flip to device bias none is requested
     - First review row 7
     - Passes
   * - ``top_flip_drain_r_stall_{large,small}``
     - One port holds RREADY low over reads of the page, another port waits
       on the page
     - The flip finishes while the stalled reads are still open
     - Second review row 11, BI-T-06
     - Passes
   * - ``top_flip_drain_other_page_{large,small}``
     - A device read miss and a partial line write on two other pages,
       whose fills take 1,500 cycles, issued before the Hold of a flip of an
       idle page to host bias
     - The flip ends within 652 cycles, a bound taken from its steps and the
       HBM latencies, and before the slow operations, and every access and
       the final images match the model
     - BI-T-06
     - Passes
   * - ``top_flip_to_device_host_reads_{large,small}``, ``_stalled``, and
       ``top_flip_to_host_host_reads_{large,small}``
     - Host reads of the page before the push, through the flip and after,
       with slow HBM reads, and with completion ready held low. The host
       keeps at most two reads per read tracker of the host memory engine
       outstanding, because its GO to a RdOwnNoData waits for every read of
       the line it has queued (HP-E-22)
     - Every keep flag and its order against RdOwnNoData, no host copy of a
       device-bias line
     - First review rows 13 and 14, second review row 15, BI-E-02, BI-E-04,
       BI-E-11, BI-E-12, BI-T-08
     - Passes
   * - ``top_flip_host_recache_during_own_{large,small}``
     - During Own the host reads each line whose RdOwnNoData has not come
     - Every such read completes with keep = 0
     - First review row 13, BI-E-11, BI-L-03
     - Passes
   * - ``top_flip_host_write_in_flight_{large,small}``
     - Host writes of the page with slow HBM write responses before the push
       and through steps 4 and 5, device reads held at Hold
     - The held reads return the host writes, final images
     - First review row 16, BI-T-04, HP-E-16
     - Passes
   * - ``top_flip_to_host_prior_victim_{large,small}``
     - A dirty device-bias line evicted by misses, its HBM write answered
       after 3,000 cycles, then a flip to host bias and host accesses
     - No table write while the victim write is open, host reads see it
     - Second review row 1, BI-T-02
     - Passes
   * - ``top_flip_bias_entry_pinned_{large,small}``
     - A slow table write, lookups of other pages of the word meanwhile, and
       two flipped bits in every bias cache row
     - No table read of the word while its write is open, the page device
       bias after release
     - Second review row 2, BI-T-05, BI-E-09, BI-X-05
     - Passes
   * - ``top_snoop_flip_tracker_go_{large,small}``
     - Snoops of lines whose flip RdOwnNoData has its GO-E
     - Each answered RspIHitI
     - Second review row 5, HP-T-11
     - Passes
   * - ``top_flip_round_trip_rdownnodata_{large,small}``
     - The host keeps its E records after a flip to device bias, the page
       is cached, flipped back and missed
     - 64 RdOwnNoData answered with GO-E
     - Second review row 20, HP-E-27
     - Passes
   * - ``top_flip_during_containment_{large,small}``
     - Two flips after an uncorrectable tag error
     - Both finish, each table write poisoned
     - BI-X-04, HP-X-09
     - Passes
   * - ``top_random_stall_flips_{large,small}`` (seed 31, and 32 large),
       ``top_random_harsh_flips_{large,small}`` (seed 33)
     - The random stall and harsh traffic with flips of the traffic pages
     - As the random tests, and the flip model
     - All the above
     - Passes
   * - ``top_maint_flush_range_{large,small}``
     - M, E and S lines of each home in two ranges, traffic on other sets,
       a flush of each range, a flush of size 0
     - DirtyEvict, CleanEvict and HBM writes per line kind, every line in
       memory and not owned, lines outside untouched, BUSY and DONE, PSLVERR
       while busy, ``irq_done_o``
     - Maintenance, MAINT_STATUS
     - Passes
   * - ``top_maint_flush_whole_{large,small}``
     - The same lines, a whole-cache flush with traffic
     - Every static line flushed, the range registers ignored
     - Maintenance
     - Passes
   * - ``top_maint_invalidate_range_{large,small}``, ``_whole_``
     - Dirty and clean lines of each home, invalidated by range with
       traffic, or all at once
     - No message and no HBM write, each line misses and returns memory as
       it was, lines outside kept
     - Maintenance
     - Passes
   * - ``top_scrub_tag_patrol_{large,small}``, ``top_scrub_data_patrol_{large,small}``
     - One flipped bit in every tag row, or in the data of 40 clean lines,
       scrubber at interval 4 or 3
     - Every error found and logged within one patrol and no faster than the
       interval allows, no new event in a second patrol or on later reads
     - Patrol scrubber
     - Passes
   * - ``top_scrub_gating_{large,small}``
     - SCRUB_EN clear, interval 0, interval 500, SCRUB_EN cleared again
     - Nothing found while off, no more passes than the interval allows
     - CONTROL, SCRUB_INTERVAL
     - Passes
   * - ``top_errlog_poison_inputs_{large,small}``
     - Poisoned accelerator write, H2D data, HBM read and host memory writes
     - One poison event each with its source, no error interrupt
     - Error log
     - Passes
   * - ``top_errlog_hbm_errors_{large,small}``
     - A fill, a victim write and a host memory write answered with errors
     - Uncorrectable events with their sources, ``irq_uncorrectable_o``
       within 20 cycles, the completion error bit
     - Error log
     - Passes
   * - ``top_errlog_data_single``, ``_uncorrectable_clean``,
       ``_uncorrectable_dirty``, ``top_errlog_tag_single`` (each
       ``{large,small}``)
     - One or two flipped bits in the data or tag rows, then a read
     - The event with bank, address and a syndrome, the interrupt within 20
       cycles, a clean line fetched once and a dirty one not at all
     - Errors inside the block, clean versus dirty
     - Passes
   * - ``top_errlog_fatal_{large,small}``,
       ``top_errlog_bias_table_write_failed_{large,small}``
     - A poisoned bias table read, an uncorrectable tag error, a failed
       table write
     - Fatal events, STATUS, no log interrupt
     - Containment, error log
     - Passes
   * - ``top_errlog_two_sources_{large,small}``
     - Poisoned writes from two ports together, and with a host write
     - Every event counted, OVERFLOW
     - Error log
     - Passes
   * - ``top_errlog_saturation_{large,small}``
     - Over 65,536 poisoned line writes
     - ERR_COUNT_POISON stops at 0xFFFF, a write clears it
     - Error log
     - Passes
   * - ``top_errlog_clear_{large,small}``
     - Events of two classes, then W1C of status bits and records and
       writes of the counters
     - Each bit, record and counter clears alone, OVERFLOW goes with VALID,
       read-only addresses refuse writes
     - Error log
     - Passes
   * - ``top_tag_uncorrectable_containment_time_{large,small}``
     - Two flipped bits in every tag row, watched by the RAM hook, then a
       read
     - ``containment_o`` within 4 cycles of the tag row read
     - HP-X-07, Interrupts and containment
     - Passes
   * - ``top_reset_units_alone_{large,small}``,
       ``top_reset_first_cycle_unit_access_{large,small}``
     - A reset with the unit registers written, and an APB read and an AXI
       read in the first cycle after reset
     - Every unit register 0 and the interrupts low after reset
     - Reset and initialization
     - Passes
   * - ``top_reset_mid_flip_maint_scrub_{large,small}``
     - Two resets with traffic, a flip, a whole-cache flush and the
       scrubber running, then a flip and a flush
     - Registers after each reset, the model taken from HBM, the drain
     - Reset and initialization
     - Passes

``top_flip_time`` reports the flip of an idle page and of a page with 64
dirty lines, each way, in cycles from the FLIP_CMD write to ``irq_done_o``.
In the small build, with the host answering after about 60 cycles, an idle
page took 2,795 cycles to device bias and 276 to host bias, and a page of 64
dirty lines 3,567 and 1,252 cycles. The large build's figures are in the
README.

The status above is from one run of both builds.

Review rows, model cases and logged errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests take the failing cases of the design review and of the
protocol models to the top level, and read the error log for errors that
other tests check only in the data.

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``top_two_port_partial_writes_{large,small}``
     - Two ports write random narrow parts of one M line with their AW
       handshakes one cycle apart, on host memory, device-bias and host-bias
       lines, with reads during and after the writes
     - Every read and the final line against every order the model allows
       between the ports
     - First review row 1
     - Passes
   * - ``top_write_slow_wdata_{large,small}``
     - A line write whose W beats are held 600 cycles, while other ports
       read the line and other lines, the host reads and snoops it
     - The other ports, host reads and snoops finish during the hold, the
       held line's read does not, and no ownership request leaves before
       the last beat while no other port's read of the line is open (a
       read miss of a host-bias device line asks for ownership itself)
     - Second review row 9
     - Passes
   * - ``top_line_ram_poison_upsets_{large,small}``
     - The poison bit of every row of the host memory line buffer and the
       snoop data buffer flipped alone, with a second bit of its code word
       and with a bit of another code word, while completions and D2H data
       credits are held
     - Poison of every host read, queued host write and forwarded snoop
       line, and the error log
     - HP-X-06, first review row 18, second review row 7
     - Passes
   * - ``top_model_case_01_{large,small}`` to
       ``top_model_case_04_{large,small}``
     - The protocol-model cases model-01 to model-04, replayed step by step
       (Protocol models below)
     - Every expectation of the case, then the drain
     - Second review rows 14 and 15, HP-E-26
     - Passes
   * - ``top_snoop_overtakes_go_flagged_{large,small}``
     - A write miss whose GO-M the link keeps 80 cycles and a snoop of the
       line sent after the GO, run in order and again with a testbench
       fault that lets the snoop pass the GO
     - In order, the snoop reaches the device with the GO and is answered
       RspIFwdM. With the fault, the host link model flags exactly that
       snoop (HP-E-26)
     - Second review row 16
     - Passes
   * - ``top_snoops_behind_delayed_responses_{large,small}``
     - Random traffic with snoops and every H2D response kept 60 cycles in
       the link
     - At least 30 snoops held behind an earlier response of their line,
       the HP-E-26 check quiet, the reference model and the drain
     - HP-E-26
     - Passes
   * - ``top_h2d_one_queue_flagged_{large,small}``
     - A host that keeps its H2D responses and data in one queue, with the
       receive pool full of data waiting for its GOs
     - The host link model flags the first GO that waits for a data credit
       (HP-E-24), nothing moves for 1,000 cycles, and every request
       completes once the host uses two queues again
     - Second review row 12
     - Passes
   * - ``top_h2d_pool_full_before_go_{large,small}``
     - The host sends data first and holds every GO until the receive pool
       is full, then releases the GOs
     - The pool held its full size of data and the host held no data
       credit when the first GO arrived, every request completes with the
       model's data
     - HP-E-24, second review row 12
     - Passes
   * - ``top_tag_single_bit_logged_{large,small}``
     - A single-bit tag error with a younger request to the same set, then
       the same error in an idle set found by a scrub pass
     - Data, the correctable counter, the record's address, source and
       syndrome, ``irq_correctable_o``, and the row read clean afterwards
     - Errors inside the block, Registers (scrub)
     - Passes
   * - ``top_snoop_data_error_logged_{large,small}``
     - Snoops of a clean and of a dirty line with an uncorrectable data
       error
     - Snoop data and poison, the uncorrectable counter, records and
       ``irq_uncorrectable_o``
     - HP-X-04, HP-X-05
     - Passes
   * - ``top_scrub_tag_uncorrectable_{large,small}``
     - An uncorrectable tag error met by a scrub pass
     - Fatal counter, record, ``irq_fatal_o``, and ``containment_o`` within
       4 cycles of the scrub's read of the row
     - Errors inside the block, containment
     - Passes
   * - ``top_errlog_host_read_hbm_error_{large,small}``
     - Host memory port reads of host-bias lines whose HBM reads are
       answered SLVERR and DECERR
     - Poisoned completions with keep = 1, one poisoned-input event of
       source HOSTMEM per read with the line's address
     - Error log
     - Passes
   * - ``top_errpath_victim_address_log_busy_{large,small}``
     - Dirty lines flushed while their victim entries are held (HBM ready
       low for device-bias lines, WritePull held back for host-memory
       lines), then two bits flipped in every victim data row. Each kind runs
       on a quiet log, and on a busy one where more lines of the range reuse
       the entries and every port sends a burst of reads of lines with
       single-bit data errors as the write-backs start. The device-bias
       rounds run in the large build only, because the small build's HBM
       write queue takes all four of its dirty victims
     - One uncorrectable VICTIM event per victim that leaves poisoned, no
       other uncorrectable, fatal or poisoned-input event, and every VICTIM
       record read (first and last, and polled during the write-backs) names
       a line that left poisoned, by its physical or HBM address. The
       records read on a busy log are printed (FIGURE)
     - Error log, Errors inside the block (victim data)
     - Passes
   * - ``top_errpath_dmi_return_ram_logged_once_{large,small}``
     - Partial write misses of bank 0 hold its line buffers on 3,000-cycle
       HBM reads, twelve read misses of that bank are answered at once and
       wait in the device memory interface's return RAM, and two bits are
       flipped in every row of it
     - SLVERR for the fills held in the RAM, and counters and records of
       the log: one DMI event with the HBM address per poisoned fill, and no
       poisoned-input event of the bank for it
     - Error log, Errors inside the block (return RAM)
     - Known failure, the bank logs each such fill again as a poisoned HBM
       read

Reset edges and the top of the address space
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reset edge tests hold ``rst_ni`` low for 1 to 12 cycles and drive the APB
pins themselves, so that a transfer's setup phase falls in the first cycle
after ``rst_ni`` rises, which the APB driver cannot do. From the fall of
``rst_ni`` until STATUS.INIT_DONE reads 1 they watch the AXI ready outputs,
the host memory port readies and the H2D credit outputs in every cycle, and
each of them must stay low. A transfer begun in the first cycle after the
release must complete by the fourth edge, because the block leaves reset
within three cycles and then answers without wait states.

The other tests in this table place a device memory window and a maintenance
range at the top of the 48-bit address space, send an allocating read behind
the RdCurr of a no-allocate read of the same line, and start a whole-cache
flush after a range flush.

.. list-table::
   :header-rows: 1
   :widths: 16 28 32 14 10

   * - Test
     - Stimulus
     - Checks
     - Covers
     - Status
   * - ``top_reset_edge_apb_held_low_{large,small}``
     - PSEL and PENABLE driven in setup, access and idle patterns in every
       cycle of resets of 1 to 12 cycles, reads on every port and a write
       presented from the release, and a read of ID in the first cycle
       after it
     - PREADY low in every cycle with ``rst_ni`` low, no ready or credit
       output high before INIT_DONE, the ID value, then every access against
       the model
     - Reset and initialization, steps 1, 2 and 4
     - Passes
   * - ``top_reset_edge_apb_write_{large,small}``
     - A write of SCRUB_INTERVAL whose setup phase is the first cycle after
       the release, after resets of 1 to 12 cycles
     - The write ends OKAY by the fourth edge, and SCRUB_INTERVAL reads the
       written value after INIT_DONE
     - Reset and initialization, step 2
     - Passes
   * - ``top_reset_edge_apb_read_{large,small}``
     - SCRUB_INTERVAL written, a reset, a read of it in the first cycle
       after the release, and at once a write and a read of it
     - The reset value 0 by the fourth edge, then the written value before
       and after INIT_DONE
     - Reset and initialization, step 2
     - Passes
   * - ``top_reset_edge_devmem_window_{large,small}``
     - DEVMEM_SIZE_LO written in the first cycle after resets of 1, 3, 6
       and 12 cycles, the rest of the window after INIT_DONE, then a port
       read and a host memory port read of device-bias lines
     - DEVMEM_SIZE_LO reads back, the port read is filled from HBM with no
       host request, and both reads return the model's data
     - Reset and initialization, Device memory window and bias
     - Passes
   * - ``top_devmem_window_at_top_{large,small}``
     - A host-bias window of the last MiB below 2^48. Port reads of its
       first line and of the first line of its last page, host memory port
       reads and a write of window lines, and a port read of the written
       line
     - Each port read sends one RdOwnNoData and no RdShared and is filled
       from its HBM address (0 for the first line). The host memory port
       reads reach HBM at their offsets. Data and keep against the model
     - Device memory window and bias
     - Passes
   * - ``top_maint_range_at_top_{large,small}``
     - Two E lines and one M line of host memory in the last 4 KiB below
       2^48 and one E line just below it, then a range flush of that 4 KiB
     - A CleanEvict of each E line and a DirtyEvict of the M line before
       DONE, no eviction of the line below, memory and host records after
       the flush, and a miss on the next read
     - Maintenance, the range of a command
     - Passes
   * - ``top_rdcurr_then_allocating_read_{large,small}``
     - A no-allocate read of a missing host memory line, answered 120
       cycles after its RdCurr, and an allocating read of the line from
       another port 13 cycles after the RdCurr
     - One RdCurr, and one RdShared after the RdCurr's GO-I and data, since
       the model lets no read join a RdCurr. The allocating read's data
       follows the RdShared, and later allocating and no-allocate reads hit
       without a request
     - Ordering and races, a no-allocate and an allocating read of one line
     - Passes
   * - ``top_maint_whole_after_range_seed7_{large,small}``
     - Random traffic with host snoops, a range flush of 232 host memory
       lines that finishes, then a whole-cache flush started under traffic
       with MAINT_BASE and MAINT_SIZE left as they were
     - Both commands end with DONE, the block's assertions stay quiet, and
       the drain
     - Maintenance
     - Passes

Protocol models
---------------

``make model`` runs the host-port message model, which passes with no failed
invariant, assertion, liveness property or missed cover. Its cover points
include a snoop parked behind a GO, a snoop served from a dirty victim, and a
host read and a host write in flight during a flip. ``make model`` also runs
the bank pipeline model, with the park register of the wait buffer, cut down
to one set of two lines (the protocol models notes give its states, run time
and what it leaves out). Each counterexample case
(``model-01`` to ``model-05`` in ``dv/tests/cases``) is replayed at the top
level by ``top_model_case_01`` to ``top_model_case_05`` in both builds.

Formal proofs
-------------

``make formal`` proves the protocol rules that stage 5, the trackers and the
snoop engine implement, and proves of one whole bank that no snoop is
parked on a dropped write lock, with SymbiYosys reading the RTL through ``read_slang``.
The units are built at the formal configuration of the configuration
package (``CFG_FORMAL``): four trackers in a bank, two sets in a bank, two
banks, two ways and four snoop slots. No shipped build uses it.

Each unit sits in a wrapper (``dv/formal/hdc_*_formal.sv``) whose neighbours
are free inputs, constrained by assumptions written beside the properties.
The prover takes only immediate assertions, so every property is written
against helper state in the wrapper, which follows each tracker, snoop tag
and unit from the ports alone. The snoop wrapper follows one snoop tag,
chosen freely by the prover and then fixed, so what it proves holds for every
tag. The trackers, the snoop engine and the bank are proved by k-induction.
The wrappers also hold invariants (``inv_*``) that tie the helper state to
the units' registers and queues, which make the induction close at depth 2
(3 for the bank and 8 for the release bound). They are proved with the
rules. Stage 5 is combinational and is proved over free
inputs in one step.

The lock-drop run (``lockdrop-prove``) needs a whole bank, because its argument
spans the tag stages, stage 5, the data stages and the tracker slice. The
bank is built at ``CFG_FORMAL`` with 34 tag bits instead of 40, because the
tag word holds no more. The tag RAM and the data array are cut, so every tag
row and every data syndrome the bank reads is free. Lines that differ only
above the 34 bits share a tag, which takes no case away. The prover's reader
has no ``$onehot``, so make gives it a copy of the tag pipeline with
``$countones`` in its place.
The wrapper reads the stage-5 snoop answers, the cancel of the data stages
and the trackers' registers through hierarchical names.

Every property is also written as a concurrent assertion in bind modules
(``dv/formal/*_sva.sv``, listed in ``dv/formal/sva.f``). They are bound into
every bank, tracker slice, tracker, stage 5 and snoop engine, and run with
assertions on in the bank and snoop unit tests and in the top-level tests of
the small build. The large build's top level runs without them, because
there, with eight banks of 32 trackers, they doubled the simulator's CPU
time per cycle (``flip_cached_lines``, 2,705 cycles, 77 s against 39 s, two
builds run side by side).
A few rules need the whole bank or the real banks and are checked only there.

Constraints
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Neighbour
     - Constraint
   * - Stage 5, for the trackers
     - Allocates a free tracker, for a line that no busy tracker holds, with
       the fields that stage 5 builds for each kind, and at most one write
       per port write slot. Merges only into a mergeable tracker. Takes a
       pass only when one is offered, and answers it done or replayed. Sends
       the old-line result or the cancel of a partial write lock only while
       it waits for its old line. Ends only self-snoop locks. Lines are drawn
       from eight, four in each of the two sets.
   * - Line buffers
     - Offer only a buffer that no tracker holds. The buffer of a write lock
       is another one than the tracker slice is offered in that cycle.
   * - Host, for the trackers
     - Sends a GO only for a request that was sent and has none, as the
       request table allows (HP-E-19). Notes data only for RdShared, RdOwn
       and RdCurr, once. A pool entry belongs to one tracker until it is
       read. Pool data and write data come only for a read or pull that was
       made.
   * - HBM and bias unit
     - Answer only requests they took. HBM holds a response until it is
       taken.
   * - Host, for the snoop engine
     - Sends a snoop only with a credit (HP-E-18), with a tag that has no
       snoop in flight and for a line that has none (HP-E-20). Eight tags and
       four lines, two in each bank, are used.
   * - Banks and victim buffer
     - Answer only a snoop taken in an earlier cycle, and send data only for
       an answer that forwards. Name only trackers that exist. Line data is
       zero, because the data buffer and its codes are cut. Readies, answer
       times and releases are free.
   * - Stage 5, for its own proof
     - A lookup names an existing victim entry. Every other input is free.
   * - Everything around the bank, for the lock-drop run
     - The host memory engine unlocks only a busy self-snoop tracker. Write
       data comes only for a pull, HBM data only for an HBM read and pool
       data only for a pool read, each once. Every other input is free, as
       are the tag rows and data syndromes of the cut RAMs.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 44 18 22

   * - Rule
     - Property
     - Unit
     - Result
   * - HP-T-01
     - ``hp_t_01_request_once``, ``hp_t_01_request_tag``, ``hp_t_01_request_line``, ``hp_t_01_bias_once``
     - Trackers
     - Proved by induction (depth 2)
   * - HP-T-02
     - ``hp_t_02_free_cause``, ``hp_t_02_freed``
     - Trackers
     - Proved by induction (depth 2)
   * - HP-T-03
     - ``hp_t_03_lookup_exact``, ``hp_t_03_lookup_sees_tracker``, ``hp_t_03_view_line``
     - Trackers
     - Proved by induction (depth 2)
   * - HP-T-04
     - ``hp_t_04_snoop_table`` (the snoop table only)
     - Stage 5
     - Proved (combinational, all inputs free)
   * - HP-T-07
     - ``hp_t_07_snoop_answered``
     - Stage 5
     - Proved (combinational, all inputs free)
   * - HP-T-07
     - ``hp_t_07_answer_entry``, ``hp_t_07_free_entry``, ``hp_t_07_victim_entry``, ``hp_t_07_bank_exit``, ``hp_t_07_one_unit_*``, ``hp_t_07_issue_as_sent``
     - Snoop engine
     - Proved by induction (depth 2)
   * - HP-T-07
     - ``hp_t_07_credit_count``, ``hp_t_07_credit_once``, ``hp_t_07_credit_bound``
     - Snoop engine
     - Proved by induction (depth 2)
   * - HP-T-08
     - ``hp_t_08_answer_bound``
     - Snoop engine
     - Left out (see Findings)
   * - HP-T-08
     - ``hp_t_08_wake_bound_a`` (install or write to last message, 64 cycles)
     - Snoop engine, every top-level test of both builds
     - Assertion only (see Findings)
   * - HP-T-09
     - ``hp_t_09_snpcur_keeps_state``
     - Stage 5
     - Proved (combinational, all inputs free)
   * - HP-T-10
     - ``hp_t_10_release_of_free``
     - Trackers
     - Proved by induction (depth 2)
   * - HP-T-10
     - ``hp_t_10_release_bound`` (free to release pulse within twice the tracker count of cycles, 8)
     - Trackers
     - Proved by induction (depth 12)
   * - HP-T-10
     - ``hp_t_10_wake``, ``hp_t_10_stay_parked``
     - Snoop engine
     - Proved by induction (depth 2)
   * - HP-T-10, HP-X-10
     - ``hp_x_10_lock_drop_unparked``
     - Bank
     - Proved by induction (depth 3)
   * - HP-T-10
     - ``hp_t_10_wait_not_early_a``
     - Bank
     - Assertion only, held in every run below
   * - HP-T-11
     - ``hp_t_11_flip_go``
     - Trackers
     - Proved by induction (depth 2)
   * - HP-E-01
     - ``hp_e_01_response_once``, ``hp_e_01_response_tag``
     - Snoop engine
     - Proved by induction (depth 2)
   * - HP-E-04
     - ``hp_e_04_one_tracker_per_line``
     - Trackers
     - Proved by induction (depth 2)
   * - HP-E-04
     - ``hp_e_04_tracker_or_victim_a``
     - Bank
     - Assertion only, held in every run below
   * - HP-E-05, BI-E-06
     - ``hp_e_05_rd_shared``, ``hp_e_05_rd_curr``, ``hp_e_05_rd_own``, ``hp_e_05_rd_own_no_data`` (``hp_e_05_request_opcode_a``)
     - Trackers
     - Proved by induction (depth 2)
   * - HP-E-08
     - ``hp_e_08_data_kind``, ``hp_e_08_data_tag``, ``hp_e_08_data_once``, ``hp_e_08_data_of_forward``, ``hp_e_08_forward_after_data``, ``hp_e_08_data_of_answer``
     - Snoop engine
     - Proved by induction (depth 2)
   * - HP-E-09
     - ``hp_e_09_device_bias``
     - Stage 5
     - Proved (combinational, all inputs free)
   * - HP-E-09, HP-E-10
     - ``hp_e_09_response_is_answer``
     - Snoop engine
     - Proved by induction (depth 2)
   * - HP-E-10
     - ``hp_e_10_not_held``, ``hp_e_10_victim_answers``
     - Stage 5
     - Proved (combinational, all inputs free)
   * - HP-E-11, HP-E-12, HP-L-08
     - ``hp_e_12_holds_snoop``
     - Trackers
     - Proved by induction (depth 2)
   * - HP-E-12, HP-E-13
     - ``hp_e_12_wait_on_holder``
     - Stage 5
     - Proved (combinational, all inputs free)
   * - HP-E-12, HP-E-13
     - ``hp_e_12_answer_while_waiting``, ``hp_e_12_issue_while_waiting``, ``hp_e_12_vb_while_waiting``
     - Snoop engine
     - Proved by induction (depth 2)
   * - HP-L-01, HP-L-02, HP-L-03
     - ``hp_l_01_install_state``
     - Trackers
     - Proved by induction (depth 2)
   * - HP-L-04
     - ``hp_l_04_forward_from_m``
     - Stage 5
     - Proved (combinational, all inputs free)
   * - HP-L-05
     - ``hp_l_05_hit_from_s_or_e``
     - Stage 5
     - Proved (combinational, all inputs free)
   * - HP-L-06, BI-E-05
     - ``hp_l_06_install_after_go``, ``hp_l_06_install_after_data``, ``hp_l_06_install_after_hbm_data``, ``hp_l_06_install_after_write_data``, ``hp_l_06_lock_after_old_line``, ``hp_l_06_no_pass``, ``hp_l_06_pass_*``
     - Trackers
     - Proved by induction (depth 2)
   * - HP-L-08
     - ``hp_l_08_wait_from_holder``
     - Stage 5
     - Proved (combinational, all inputs free)
   * - HP-L-08
     - ``hp_l_08_park_entry``, ``hp_l_08_park_tracker``
     - Snoop engine
     - Proved by induction (depth 2)
   * - HP-L-09
     - ``hp_l_09_hbm_after_go``, ``hp_l_09_hbm_once``
     - Trackers
     - Proved by induction (depth 2)
   * - HP-X-02, HP-X-06
     - ``hp_x_02_snoop_poison_kept_a``
     - Snoop engine
     - Assertion only, held in every run below
   * - HP-X-10
     - ``hp_x_10_lock_drop_unparked_a``
     - Bank
     - Assertion only, held in every run below
   * - BI-L-02
     - ``bi_l_02_stored_bias``
     - Trackers
     - Proved by induction (depth 2)

Assertions in simulation
~~~~~~~~~~~~~~~~~~~~~~~~

With the bind modules in, these runs passed and no bound assertion fired:

- ``snoop_engine_small`` and ``snoop_engine_large``.
- Every bank test of the large build (46), with
  ``bank-snoop-parked-lock-drop-large`` failing as listed. On a loaded
  machine ``bank-random-large-s3`` first stopped at its 300 s wall-clock
  limit and passed in 218 s when run again. The bank random tests took 130 s
  to 230 s there, so the limit is close under load.
- Every bank test of the small build (46) with the bind modules as they were
  before the stage-5 and stored-bias assertions were added, and 12 of them
  (the snoop, self-snoop, flip and random tests) again with all of them.
  ``bank-snoop-parked-lock-drop-small`` failed as listed in both runs.
- The top-level tests ``read_miss_hit``, ``snoop_line_states``,
  ``snoop_after_go_write_miss``, ``snoop_dirty_victim``,
  ``snoop_data_error``, ``snoop_latency_idle``, ``data_uncorrectable_dirty``,
  ``flip_device_traffic``, ``random_light_mixed`` (seed 31) and
  ``random_harsh_mixed`` (seed 5) in the small build, and ``read_miss_hit``,
  ``snoop_line_states``, ``snoop_dirty_victim`` and ``snoop_data_error`` in
  the large build.

After the release pulses became round robin and the wake bound moved into
the snoop engine, these runs passed with no assertion fired:

- ``snoop_engine_small`` and ``snoop_engine_large``.
- The snoop, self-snoop, park, merge, install-race, random and random-mix
  bank tests of the large build (23), and 12 of them in the small build.
  ``bank-snoop-victim-large`` first stopped at its 300 s wall-clock limit on
  a loaded machine and passed when run again. ``bank-snoop-parked-lock-drop``
  failed in both builds as listed.
- Nineteen top-level snoop and self-snoop tests of the small build and
  ``random_harsh_mixed`` (seed 5) while the wake count was held to 31
  cycles, and ``snoops_behind_delayed_responses``, ``random_harsh_mixed``
  (seed 5), ``random_stall_mixed`` (seed 41) and
  ``snoop_after_go_write_miss`` with it held to 64.

The largest wake counts the snoop engine printed were 56 cycles in
``top_snoops_behind_delayed_responses_small``, 22 in
``top_random_stall_mixed_seed41_small``, 16 in
``top_snoop_after_go_write_miss_small`` and 12 in
``top_random_harsh_mixed_seed5_small``.

In the large build, which runs the assertions of the RTL but not the bind
modules, ``top_snoop_latency_loaded_large`` passed in 29,873 cycles, with a
99th percentile of 20 cycles (median 12, worst 23, over 1,200 snoops), the
figure of the last full run before these changes. None of its snoops was
woken, because it snoops only lines with no request in flight, so it gives
no wake count. ``snoops_behind_delayed_responses`` woke 27 snoops there,
the longest count 51 cycles, ``snoop_after_go_write_miss`` woke 3 (16
cycles) and ``snoop_line_states`` none. All three passed.

``hp_t_08_wake_bound_a`` is written in the snoop engine itself, so every
top-level test of both builds checks it. The snoop engine's own testbench
answers from a bank model up to 30 cycles late and sends snoops back at
random, so it compiles the engine with ``HDC_SNOOP_MODEL_BANKS``, which
leaves this one assertion out.

Rules left out
~~~~~~~~~~~~~~

The other numbered rules are not implemented by these units and are checked
in simulation:

- HP-T-05, HP-T-06, HP-L-07 and HP-E-07 belong to the victim buffer, and
  HP-E-06 to the victim buffer and the link. The victim testbenches and the
  host link model check them.
- HP-E-01, HP-E-02, HP-E-03 and HP-E-17 are the link's credits and readies,
  checked by the link testbench and the host link model. The snoop engine's
  share of HP-E-01 (one response and one line a cycle, each once) is proved.
- HP-E-14 is kept by the link's arrival delay. The top-level snoop-after-GO
  tests check it.
- HP-E-15 and HP-E-16 belong to the host memory engine.
- HP-E-18 to HP-E-28 are duties of the host. HP-E-18, HP-E-19 and HP-E-20
  are assumptions here, and the host link model checks all of them.
- HP-T-04, HP-L-01 to HP-L-03 and HP-L-09 are proved only for the share that
  the trackers and the snoop pass of stage 5 decide. Installs, write hits and
  evictions change the tag array, which the reference model checks.
- HP-X-01, HP-X-03 to HP-X-05, HP-X-07 to HP-X-09 and HP-X-11 to HP-X-14 act
  on the data path, the tag ECC and containment, and are checked by the bank
  and top-level error tests. The proof cuts the snoop data buffer, so the
  poison rule of the snoop engine (HP-X-02, HP-X-06) is an assertion only.
- The bias rules belong to the bias unit and the flip sequencer, except
  BI-E-05, BI-E-06 and BI-L-02, which the trackers implement.

Findings
~~~~~~~~

- A freed tracker could wait without bound for its release pulse, while
  the slice picked the lowest-numbered pending pulse. The bounded run of
  ``tracker-release`` reached a pulse 7 cycles after its free at step 12,
  with trackers 0 and 1 taken and freed in turn. The slice now picks the
  pulse round robin (the library arbiter, with the priority moved past
  every pulse sent), so a pending pulse goes out within the tracker count
  of cycles. ``tracker-release`` proves this bound (4 cycles from the free
  to the pulse at four trackers) by induction at depth 8. Three invariants
  tie the wrapper's count to the slice (``inv_release``,
  ``inv_release_owed``, ``inv_release_age``), and without the last one the
  induction fails from a count left over from an earlier free. The run
  closes at depth 5 and is given 8. With the fixed-priority pick put back
  in a copy, the run fails, and a bounded run of the copy reaches a pulse
  past the bound at step 10. The slice also checks the bound in simulation
  (``release_bound_a``) at its full 32 trackers.
- The urgent pulses of trackers that held snoops and the other pulses now
  have a round-robin pick each and take turns while both wait, so the bound
  became twice the tracker count (8 cycles at four trackers). At depth 8
  the induction failed on the new bound, and at depth 12 it proves.
  ``inv_release`` now counts a tracker freed this cycle as pending, because
  the slice registers the free from its cause, and ``inv_plain_turn`` holds
  that a plain turn is taken only with a plain pulse waiting. With urgent
  pulses always first, in a copy, a bounded run reaches a plain pulse past
  the bound at step 14.
- No snoop is parked on a partial write's lock when the write drops it after
  a data error (``hp_x_10_lock_drop_unparked``, the case of
  ``bank-snoop-parked-lock-drop``). ``lockdrop-prove`` proves this by
  induction at depth 3. The data stages never stall, so the old-line read
  that can drop the lock is in the first data stage one cycle after stage 5
  takes the lock and in the second the cycle after. Taking the lock replays
  every operation of its set in stages 1 to 4, so while the read is in a
  data stage, every operation of the lock's set in stage 4 or stage 5 is
  replayed and a snoop there is answered RETRY, never WAIT. A snoop parked
  before the lock was taken waits on a tracker that was busy then, and the
  lock takes only a free tracker. The invariants (``inv_*`` of the bank
  wrapper) state these facts: an old-line read belongs to a busy write lock
  of its line that has no pass out and no snoop parked on it, the replay
  flags of stages 4 and 5, the set each tag stage carries, the passes in the
  tag stages and their owners, the kinds of operation the wait buffer holds,
  what a lock, a self-snoop and a flip may have read or pulled, and the
  tracker room behind every allocation. The property follows each park
  until its lock ends, because a freed tracker can be taken again before its
  release pulse. The bound assertion ``hp_x_10_lock_drop_unparked_a`` still
  follows a park to the pulse.
- With the replay of a write lock's allocation removed from a copy of
  stage 5, ``lockdrop-prove`` fails in its induction step on
  ``inv_old_stage4_replay``. An earlier bounded run without that replay
  still held the property to depth 20, because the lookup timing alone keeps
  the case away, so the fault shows that this proof rests on the replay and
  not that the case becomes reachable.
- The covers of ``lockdrop-cover`` (run by hand, 4 min 20 s under load)
  show that the lock-drop proof is not vacuous under its constraints. They
  reach a dropped lock at step 10, a snoop that found the lock in its lookup
  and was replayed at step 11, and a WAIT on a write lock at step 13. The
  bounded run ``lockdrop-bmc`` (depth 20) is kept for runs by hand and was
  not run again. The bank configuration writes its failure traces through
  the simulator of the prover (``vcd_sim``), which takes seconds where the
  solver took many minutes.
- The bank test ``bank-snoop-parked-lock-drop`` asks for the case that the
  proof rules out, so it stays a known failure. Reaching the case would take
  a stall in the data stages, which the design does not have.
- The tie that an earlier attempt at induction left out (the tracker of an
  old-line read in the second data stage is a busy write lock) fails at
  step 16 of a bounded run, and the trace explains it. A partial write
  takes tracker 0 as its lock at step 8. At step 9 the free inputs deliver
  an HBM fill with tracker 0's number and write data for the lock's line
  buffer, neither of which the lock asked for. At step 10 the lock looks
  filled and written, so it issues its write pass, and in the same cycle
  its old-line read finds the error and drops the lock. The pass is left in
  the tag stages with no owner. A second partial write takes tracker 0 at
  step 14, the orphaned pass reaches stage 5 at step 15 and frees the new
  lock, and its old-line read reaches the second data stage at step 16
  naming a free tracker. In the bank, write data answers only a pull, which
  a lock sends only after its old line is in, and HBM data answers only an
  HBM read, which a lock never sends. The failure therefore comes from the
  wrapper and not the design. The trace file holds each step twice, before
  and after the clock edge, which explains the earlier reading of tracker 0
  taken in two steps.
- The progress bound of HP-T-08 for snoops (``hp_t_08_answer_bound``, 64
  cycles from arrival to the last message) does not close by induction and
  is far deeper than a bounded run can reach here, so it is not part of
  ``make formal``. The wrapper keeps it under ``HDC_PROGRESS``, with the
  bank latencies, ready gaps and release times that it needs (8, 2 and 16
  cycles, and one WAIT or RETRY a snoop). We did not try it again after the
  release pulses became fair.
- The 64-cycle bound of HP-T-08 for a snoop that waits for an install or a
  write is therefore checked as an assertion in the snoop engine
  (``hp_t_08_wake_bound_a``). Each woken snoop counts the cycles up to its
  last message in which the link takes both a response and a line, and the
  count must stay below 64. The engine sees the release pulse and not the
  install, so the count starts at 4. The tracker slice asserts that the
  pulse of every free of a tracker that held snoops leaves within 4 cycles
  of its install pass or lock drop (``urgent_lag_a``), so the two
  assertions together check the bound of the specification from the install
  or write. Earlier versions counted from the pulse alone, which could come
  up to 33 cycles after the install. With the count from the pulse held to
  64, ``top_snoops_behind_delayed_responses_small`` failed at 65 cycles
  after the pulse, because the woken snoop went behind new snoops of its
  bank and was answered RETRY twice (the design review has the case). With
  woken snoops first and urgent pulses, the largest counts from the install
  were 47 cycles in ``top_snoops_behind_delayed_responses_small`` (50
  snoops woken) and 48 cycles in its large copy (20 woken), and no urgent
  pulse came later than 2 cycles after its install.
  ``top_snoop_latency_loaded_large`` woke no snoop. The engine and every slice print their largest figures at
  the end of a run.
- A reader that replays from the data stages into a new entry never meets
  a stage-5 free of an entry of its line that is not a replayed reader
  (``replay_beside_younger_free``, the case of row 3 of the review of the
  second timing round). The replay run (``hdc_replay_formal``) builds one
  bank as the lock-drop run does, under the same constraints, and reads the
  wait buffer, the tag stages, stage 5 and the data stages through
  hierarchical names. ``replay-bmc`` holds the property and every invariant
  below to depth 12, and is part of ``make formal``, where it took 123 s of
  the prover's time. It is a bounded check, not a proof.
- ``replay-prove`` tries k-induction at depth 3. Its invariants state the
  argument of the microarchitecture notes in register terms. A new port
  operation at stage 4 or 5 without a predecessor has no live entry of its
  line. A new reader in a data stage has no live entry of its line but
  replayed readers, and in the first data stage none in the park register
  either. A predecessor given at stage 4 or 5 is the tail of its line. These
  rest on the wait buffer's own order: one tail per line with every other
  entry of the line ahead of it, ordered line-order sets built from the
  predecessor's, entries in flight that head their line or passed it and
  stand in exactly one stage or the park register, passed entries that are
  self-snoops, replayed entries that are readers ahead of the rest, and
  reservations that match the operations holding them. Each was added for a
  failed induction step that started from a state breaking it, and each
  holds in ``replay-bmc``. With all of them, the step neither failed nor
  finished in 30 minutes at depth 3, with Bitwuzla or with Yices, nor in 10
  minutes at depth 5, on the shared machine under a load of 25 to 50. The
  run is kept for runs by hand.
- ``replay-wait`` proves the same property by k-induction at depth 3 in
  30 s, and is part of ``make formal``. It runs the wait buffer at full size
  (16 entries) under a model of stages 1 to 5 and the two data stages. The
  model holds one operation per stage, takes a release only when it is
  offered, lets a released operation at stage 5 free its entry, park again
  or read on, lets a reader in the last data stage replay or, if it was
  released, free its entry, and gives a new operation a free entry for its
  park or replay, as its reservation does. It assumes the tag stages'
  predecessor rule: a new operation that goes on at stage 5 has no live
  entry of its line and none in the park register. That rule is the
  invariant ``inv_stage5_alone`` of ``replay-bmc`` and is not proved. The
  induction needs five invariants: a released operation in a stage names a
  live entry of its line in flight that no other stage or the park
  register names, a new reader in a data stage has no live entry of its
  line but replayed readers that are not in flight (nor on offer, with an
  empty park register, in the first data stage), the offered entry is live
  and waiting, an insert writes a free entry or its own released entry, and
  the leave and insert masks decode their registers.
- ``replay-reach`` (cover, depth 20, 14 s, in ``make formal``) reaches a
  new reader's replay beside a stage-5 free at step 14, also with a
  replayed reader of its line waiting in the buffer.
- The covers of ``replay-cover`` (run by hand, 9 minutes under a load of
  about 25, with an earlier and smaller set of the invariants) reach a replay into a new entry in the cycle of a stage-5 free
  at step 16, and a replay three cycles after a stage-5 free of the
  reader's own line at step 19. Three cycles is the nearest the argument
  allows, because the free makes the reader's stage-4 predecessor invalid.

Runs
~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 30 22 14 16

   * - Run
     - Unit
     - Proof
     - Assertions
     - Result
   * - ``stage5-prove``
     - Snoop pass of stage 5
     - Induction, depth 1
     - 10
     - Proved
   * - ``tracker-prove``
     - Tracker slice, 4 trackers, 2 sets
     - Induction, depth 2
     - 399
     - Proved
   * - ``snoop-prove``
     - Snoop engine, 4 slots, 2 banks
     - Induction, depth 2
     - 303
     - Proved
   * - ``tracker-release``
     - Tracker slice, 4 trackers, 2 sets
     - Induction, depth 12
     - 21
     - Proved
   * - ``lockdrop-prove``
     - Whole bank, 4 trackers, 2 sets
     - Induction, depth 3
     - 79
     - Proved
   * - ``replay-bmc``
     - Whole bank, 4 trackers, 2 sets
     - Bounded, depth 12
     - 18
     - Passed

The assertion counts hold every loop instance and the invariants. Every
run but ``replay-bmc`` uses k-induction in the SMT engine, with Bitwuzla but for
``tracker-release``, which uses Yices. The prover's own times were 1 s,
23 s, 74 s, 8 s and 57 s, in the order of the table, in the run after the
release pulses got their urgent kind. ``make formal`` took about 9 minutes
of wall time with one job, on a shared 8-core machine beside other runs of
ours. It was not timed on a quiet machine. After the last change to the
urgent flag, ``stage5-prove``, ``tracker-prove`` and ``tracker-release``
proved again, while ``snoop-prove`` and ``lockdrop-prove`` reached the
600 s time-out with the machine under a load of about 50, so they are not
proved on the final tree. ``snoop-prove`` of the tree before these changes
was also still in its induction after 5 minutes under that load. Each run has a time-out
of 600 s in its configuration and 900 s in make, and ``formal_report.py``
fails ``make formal`` unless every run's status file reads PASS, or FAIL for
a run on the known list, which is now empty.

To show that the constraints leave the proofs something to prove, we broke
two lines in a copy of the RTL. With the snoop engine's wake skipped for
SnpInv, ``snoop-prove`` fails on ``hp_t_10_wake``. With the tracker's snoop
hold no longer waiting for the GO, ``tracker-prove`` fails on
``hp_e_12_holds_snoop``.

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds deliberate test bugs:
one-line faults drawn by ``dv/mutants/mutate.py draw`` with ``shuf`` on a fixed
seed, each with the tests that must catch it. ``make mutants`` applies every
row of the units in ``CI_MUTANT_UNITS`` to a copy of the committed tree,
elaborates both builds of the copy, and runs the row's tests in their order.
A row is killed when one of them fails. A build error or a wall-clock
time-out is never a kill.

A row leaves the table only when its mutant does not build
(``mutate.py prune --check-build``) or its line is gone (``mutate.py
prune``). A line is found by its number and text, or by its text alone
when that stands once in the file. A row may also name the line that
follows its own (column ``next``), and a line whose text stands several
times is then found by the pair. ``mutate.py relocate`` points a row at the
line its text moved to, which must hold the row's text exactly, and records
the line after it. Row 19 was pointed that way at the reset of the B
channel's split flag, whose text stands twice in its file and moved when the
order list was shared. ``mutate.py restore`` brings a row that
left back as a new row. It takes the row's last committed version, puts the
same fault (the text taken out and put in, placed where the surrounding
text matches best) on the line that now does that job, keeps its tests and
notes which row it restores. ``restore --trial`` runs the restored fault
against its tests on a copy and adds nothing.

Draws and departures
~~~~~~~~~~~~~~~~~~~~

Five draws gave rows 1 to 100 over every unit, half of each draw in
control logic. Since rows 56 and 71, the draw blanks every ``for`` header
before it looks for an operator, so no later draw moves a loop bound. Rows drawn
earlier keep their loop-bound faults (rows 14, 16, 29 and 39, and the
restored rows 101 and 102).

No row's fault was redrawn or rewritten. Every row keeps the file, text,
fault and line number it was drawn with, and only test lists changed:
``mutate.py addtest`` gave rows 12, 13, 32, 81 and 96 a test that kills
them, and ``mutate.py first`` reordered those of rows 12, 32, 81, 82, 86
and 96.

Of the 100 drawn rows, 29 left the table:

- Rows 56 and 71 moved a generate loop past its array and do not build.
- Rows 7, 8, 11 and 17 left when edits above moved their lines, because
  their text stands several times in their file and the script then took
  the line for gone. Their logic is still in the design.
- Rows 15, 21, 24 to 28, 30, 37, 38, 40 to 43, 45, 48, 57 to 59, 63, 67, 76
  and 83 left when the timing and protection work rewrote their lines.

Row 37 had been called equivalent on an argument when it left, and its loop
still stands in the device memory interface, only moved. Row 45 had been
called equivalent on an argument too, and its loop now sets the step
decode of every host memory tracker. Both are restored: row 101 restores
row 37 and row 102 restores row 45.

We looked for the line that now does the job of every other row that left,
and ran its fault on a copy with ``restore --trial``. Every trial was
killed, so none of these rows came back.

====  ====================================  =================================
Row   Line that does its job now            Trial outcome
====  ====================================  =================================
7     ``hdc_regs``, reset of the memory     killed by ``lib_regs``
      window limit
8     ``hdc_bank_stage5``, write hit park   killed by ``bank-random-large-s1``
      on a line buffer
11    ``hdc_bank_stage5``, read hit data    killed by ``bank-random-large-s1``
      operation
15    ``hdc_tracker``, HBM read request     killed by ``bank-random-large-s1``
17    ``hdc_tracker_slice``, reset of the   killed by ``bank-random-large-s1``
      pull request
21    ``hdc_rob``, free slot flag           killed by ``ingress_random_large``
25    ``hdc_victim_buf``, HBM write error   killed by ``link_victim_large``
      event
26    ``hdc_victim_buf``, request load      killed by ``link_victim_large``
27    ``hdc_dmi``, bias reader ready        killed by ``link_dmi_large``
28    ``hdc_dmi``, reset of the ready       killed by ``link_dmi_large``
      enable
30    ``hdc_bias_miss``, read sent flag     killed by ``link_bias_large``
41    ``hdc_snoop``, reset of the victim    killed by ``snoop_engine_large``
      buffer request
42    ``hdc_snoop``, reset of the response  killed by ``snoop_engine_large``
      register
43    ``hdc_hostmem_alloc``, read           killed by ``hostmem-random-large-s1``
      admission
57    ``hdc_snoop_data``, error event       killed by ``snoop_engine_large``
58    ``hdc_hostmem_order``, write order    killed by ``hostmem-random-large-s1``
      wait
59    ``hdc_hostmem``, busy reads of the    killed by ``hostmem-random-large-s1``
      flip view
63    ``hdc_dmi``, reset of the B register  killed by ``link_dmi_large``
67    ``hdc_bias``, fatal table read        killed by ``link_bias_large``
76    ``hdc_hostmem_alloc``, free trackers  killed by ``hostmem-limits-large``
      of the next pick
83    ``hdc_victim_read``, reset of the     killed by ``link_victim_hbm_queue_large``
      containment latch
====  ====================================  =================================

Rows 24, 38 and 48 were not tried: their fault already stands on the line
that now does their job, as rows 35, 72 and 64, which are killed. Row 40
set the snoop issue register on a load, and that register became the push
of a queue, so its fault has no line to go on.

The table holds 73 rows, 37 in control logic and 36 in data paths, and
every unit runs in CI. Row 16 was waived once and is killed since the tag
pipeline's way compare was rebuilt. Row 32 passed the bank's random tests
and is killed by ``bank-tag-ecc-small``, which now runs ahead of
``top_tag_uncorrectable_small``, the test that killed it before. Rows 81 and 82 passed the bank's random
tests and are killed by ``bank-ecc-granule-large`` and
``bank-tag-ecc-large``. Row 96 passed the host memory engine's random and
order tests and is killed by ``hostmem-backpressure-large``, where a later
access of the line waits on a tracker that has already performed. Row 89
is a fault of the two-level arbiter, which only the host memory engine
uses, so ``lib_flow`` does not reach it and ``hostmem-random-large-s1``
kills it.

The order list and the reorder buffer had no rows, and both changed in the
last timing round. A sixth draw (seed 6, eight rows) and a seventh (seed 7,
three rows) over ``hdc_order_list.sv`` and ``hdc_rob.sv`` gave rows 103 to
113, six in control logic and five in data paths. Each names
``ingress_rob_order_large`` first and ``ingress_random_large`` after it.
Three rows of the sixth draw fell in the checks. Row 103 is on a signal
that only an assertion reads, and rows 104 and 108 are on the second line of
an assertion, which the draw does not take for one. Each of the three is
killed by the assertion it breaks, so those kills say nothing of the tests.
The seventh draw was made to add three rows in the logic instead. The
eleven rows were run alone (``mutate.py run --ids``, two jobs), and every
one was killed by ``ingress_rob_order_large``, in 34 s to 74 s each. The
table now holds 84 rows.

====  ==========================================  ==============================
Row   Fault                                       What failed
====  ==========================================  ==============================
103   ``hdc_order_list``, same-ID flags of the    ``late_alone_a``, the check
      late entry, ``==`` to ``!=``                that reads them
104   ``hdc_order_list``, second line of          ``successor_same_id_a`` itself
      ``successor_same_id_a``, ``==`` to ``!=``
105   ``hdc_rob``, beat busy flag set at the      the testbench: an R beat with
      last beat instead of cleared                no read outstanding on its ID
106   ``hdc_rob``, grant slot taken on a pick     ``grant_slot_a``
      or an ID grant
107   ``hdc_rob``, first free slot searched in    ``free_slot_a``
      the busy slots
108   ``hdc_rob``, second line of                 ``head_slot_a`` itself
      ``head_slot_a``, ``==`` to ``!=``
109   ``hdc_rob``, free slot registers loaded     ``free_slot_a``
      in reset and reset out of it
110   ``hdc_rob``, kept slots masked to the       ``id_ready_a``
      bypassed slot instead of clearing it
111   ``hdc_rob``, second ready slot, ``&`` to    ``grant_ready_a``
      ``|``
112   ``hdc_rob``, ready slots, ``&`` to ``|``    ``id_ready_a``
113   ``hdc_rob``, free slot flag inverted when   ``free_slot_a``
      a slot opens
====  ==========================================  ==============================

Restored rows
~~~~~~~~~~~~~

Row 101 puts row 37's fault on the read pick of the device memory
interface, ``for (... reader <= READERS ...)``, whose extra pass ORs
``rd_req[READERS]`` into the winner when ``rd_grant[READERS]`` reads as 1.
Row 37 was argued equivalent because a 4-state simulator reads that bit as
x, which an ``if`` does not take. The testbench runs the interface in two
states from a random start, and there the branch was taken:
``link_dmi_large`` failed 7,383 checks and ``read_id_reused_a`` fired, so
row 101 is killed.

Row 102 puts row 45's fault on the step decode of the host memory engine,
whose loop now sets eight per-tracker vectors. The extra pass writes only
bit ``TRACKERS`` of each vector and entry ``TRACKERS`` of the two views,
past their ends, and those writes are dropped whatever the pass reads past
the end of the tracker registers. It passes the engine's tests and is
proved equivalent (below).

Survivors
~~~~~~~~~

Every other row is killed by its tests. The rows that survive them are
proved equivalent by a script that ``dv/mutants/equiv/proofs.tsv`` names, or
waived with a reason in the table. Every script runs SymbiYosys, the
ingress proofs with yices and the others with bitwuzla. The times are from
the last full run below, on a shared machine.

===========  ==========================================  ==========  =====================
Rows         Decided by                                  Builds      Outcome, time
===========  ==========================================  ==========  =====================
18, 19, 22   ``dv/ingress/mutants_equiv.sh``             both        proved, 66 s
33           ``dv/mutants/equiv/park_data_equiv.sh``     large       proved, 127 s
39           ``dv/mutants/equiv/snoop_data_equiv.sh``    both        proved, 384 s
99           ``dv/mutants/equiv/dmi_return_equiv.sh``    small       proved, 175 s
102          ``dv/mutants/equiv/hostmem_ask_equiv.sh``   both        proved, 116 s
36           reason in the table                                     waived
===========  ==========================================  ==========  =====================

- Rows 18, 19 and 22 are proved by k-induction on the crossbar with the
  write line buffers and on a miter of the B channel's split flags. The
  write data proof shows that write data is always taken in the cycle it
  is offered and that at most one port offers it to a bank.
- Row 39 moves the snoop data buffer's pick loop one pass past the end of
  ``read_grant``. The script proves the buffer against its mutant in both
  builds, with both copies starting from the same state, every register
  equal as the invariant, and the buffer RAM, line encoder and exit decoder
  as boxes. The proof reader gives the out-of-range bit as 0, as Verilator
  did on a small copy of the loop, and the 4-state simulator gives x, which
  the ``if`` does not take. A 1 there would change nothing in the large
  build (slot 32 truncates to 0) and would set bit 4 of the picked slot in
  the small build, so a synthesis tool that takes the x as 1 would build a
  different small block. The row is equivalent under the language's rules
  only.
- Row 99 reads the device memory interface's address RAM on every cycle
  out of reset. The error report takes the RAM's output only in the cycle
  after a return RAM read, so the extra reads are never seen. The script
  proves the return path in the small build, with the address RAM replaced
  by a model whose read data is free in each copy and taken as equal only
  after an edge at which both read the same row. It failed, as it must, on
  copies with the read enable tied low and with row 100's fault. The large
  build passed the same proof in 14 minutes when run by hand, and the
  script leaves it out.
- Row 102's script (``dv/mutants/equiv/hostmem_ask_equiv.sh``) is new. It
  instantiates the host memory engine and its mutant,
  gives the registers that the step decode reads (the tracker steps, tags,
  locks, write and log flags) the same values in both, and proves the eight
  vectors the decode sets equal, in both builds. The two copies differ in
  that one loop only, so equal decode outputs make equal engines. Run on a
  copy whose write request decode compares with ``!=``, the proof fails in
  its base case.
- Row 36 stops the victim buffer's dirty-grant pointer unless every bank
  waits, so the grant goes to the first waiting bank after a fixed pointer,
  and a bank late in that order can be passed over while an earlier one
  keeps asking. The specification gives no order or bound for dirty
  grants among banks, so a test in the host link bench would have no
  expected value to catch it with. The row is waived, and its reason in
  the table no longer claims that every bank is served, which nothing
  shows.
- Row 33 sets the response flag of an operation that parks from the data
  stages, a flag that the wait buffer clears on release and nothing else
  reads. ``dv/mutants/equiv/park_data_equiv.sh`` joins the data stages to
  the wait buffer, as the bank does, and proves by k-induction (depth 1)
  that the copy with the mutant gives the same outputs, with every register
  of the two copies equal except the response flag of a stored record. The
  proof had stopped closing when the wait buffer gained its park register,
  and its reader also stopped on the wait buffer's ``$onehot``. With the
  park register (its record, the response flag masked as for a stored
  record, and its other registers) and the leaving entry's mask in the
  invariant, and the wait buffer read through a one-count copy as ``make
  formal`` does, it closes again, so the row's waiver was taken off. Run on a copy whose data stages set the wait-reservation flag of the
  record instead, the base case passes and the induction step fails, so
  the script fails.

The run
~~~~~~~

``make mutants`` runs the proof scripts first, each once, then the rows
whose first test is a bank or top-level test, then the rest, with ``JOBS``
jobs. A row with a proof is decided by its proof alone when the proof
passes: a mutant proved equivalent behaves as the design does, so no test
can kill it, and its tests are not run. When the proof fails, runs out of
time or cannot start, the row's tests run, and the row passes only if one of
them kills it. A test has a wall-clock limit of 600 s and a proof of
1,800 s, and a proof counts only when its script exits 0. A survivor without
a proof counts only when its note says it is waived, and a waiver past the
limit of two fails.

Each row names its cheapest killing test first (``mutate.py first``, which
reorders a row's tests and leaves its fault alone). ``bank-tag-ecc-small``
was added to row 32 and put first, which kills it in the bank testbench
instead of the small top level. The killing tests of rows 12, 81, 82, 86
and 96 were moved ahead of the random tests that they followed.

Every copy compiles the same testbench sources, so the tests run with
``OBJCACHE=ccache`` and a cache under ``build/ccache`` where ccache is
installed (``.ci/run`` installs it). Each copy is elaborated in both
builds before its tests, which tells a build error from a kill. Since a
one-line fault can break only its own module, the check elaborates the top
level with the faulty file's area alone and the other areas' instances left
unknown, which takes about half the time of the whole design, and the whole
design for a fault in the library, the packages or the top level. On a
copy of the device memory interface with row 71's generate loop, the check
of the host link area fails as the whole design's does.

The run prints a line for each row (KILLED, PROVED, WAIVED or FAILED, with
the test or proof and the time taken), a count line, and
``N passed, N failed``.

We ran ``make JOBS=2 mutants`` on the final table, pinned to two cores of
the 8-core machine (``taskset -c 6,7``), which other jobs shared under a
load of 15 to 19. It took 21 min 50 s, with 39 minutes of processor time:
65 rows killed, 7 proved, 1 waived and none failed, ending in ``73 passed,
0 failed``. The proof scripts took 14.5 of those 39 minutes, row 39's
alone 6.4. By its processor time the run would take about 20 minutes on
two cores of its own, which is over the aim of about 15 minutes. Leaving
the large-build proofs of rows 39 and 102 to hand runs would save about 6
minutes of processor time. We have not done that, because CI would then
prove those rows in one build only. An earlier run of the same rows under
a load of 16 to 30, with row 33 still waived, took 30 min 33 s and 43
minutes of processor time.

Planned tests
-------------

Every test that the design review and the corner cases above name is now
written, and each is listed in the tables of its unit or of the top level.
The test of the second review's row 4, ``bank-snoop-parked-lock-drop``,
never gets a snoop parked on a write lock before the lock is dropped, and is
a known failure. We hold that case unreachable, because taking the lock
replays every younger operation of the set and the write finds its error two
cycles later.

The numbered rules that the trackers, stage 5 and the snoop engine implement
are proved and bound as concurrent assertions (Formal proofs).

Measured targets
----------------

.. list-table::
   :header-rows: 1
   :widths: 34 14 30 22

   * - Target
     - Figure
     - Measured by (``make test``)
     - Status
   * - Idle read hit, AR to first R beat
     - 12 cycles
     - ``top_idle_read_hit_latency_large``, ``_small``
     - Passes, 12 cycles in both builds
   * - Snoop response, idle, no conflicting tracker
     - 16 cycles
     - ``top_snoop_latency_idle_{large,small}``
     - Passes, 12 cycles in both builds
   * - Snoop response, every port saturated, 99th percentile
     - 48 cycles
     - ``top_snoop_latency_loaded_large``
     - Passes, 20 cycles
   * - H2D data share, four ports streaming misses, 400 ns
     - 85%
     - ``top_host_bandwidth_large``
     - Passes, 99.5%

Each of these tests prints a ``FIGURE`` line. The snoop tests take every
snoop's cycles from its H2D handshake to its response, with the 99th
percentile over at least 1,000 snoops.

Cover points
------------

Every point below must be hit at least once over the ``make test`` suite.
``make coverage`` counts them (Coverage), from cover properties in the RTL
(named in parentheses) and from bind modules in ``dv/coverage``.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Cover point
     - Event counted
   * - ``cp_data_before_go``
     - H2D data of a tracker arrives before its GO
   * - ``cp_receive_pool_full``
     - The receive pool has no free entry (``pool_full_c``)
   * - ``cp_d2h_credit_stall``
     - A D2H request waits for a credit (``req_stall_c``)
   * - ``cp_all_trackers_busy``
     - Every tracker of a bank is busy
   * - ``cp_wait_buffer_full``
     - The wait buffer of a bank holds its last entry
   * - ``cp_three_merged_reads``
     - A tracker holds three merged reads
   * - ``cp_lookup_after_install``
     - A lookup of a line in the cycle after its install pass wrote the tag
       row
   * - ``cp_same_set_replay``
     - A stage-5 action replays a younger operation to the same set
   * - ``cp_tag_single_with_younger``
     - A single-bit tag error while a younger operation to the set is in
       stages 2 to 4
   * - ``cp_data_error_clean_replay``
     - An uncorrectable data error in a clean line replays its operation
   * - ``cp_data_error_dirty_mark``
     - The poison mark of a dirty line is written from the correct stage
   * - ``cp_partial_write_over_error``
     - A partial write hit finds an uncorrectable granule in the old line
   * - ``cp_released_read_replay``
     - A read released from the wait buffer replays from the correct stage
   * - ``cp_victim_buffer_full``
     - Every dirty victim entry is busy (``buffer_full_c``)
   * - ``cp_pull_before_data``
     - A WritePull arrives before the victim's data (``pull_before_data_c``)
   * - ``cp_line_ram_double_error``
     - A double-bit error in a line RAM outside the data array poisons a line
   * - ``cp_containment_waiting_beat``
     - Containment rises while an R beat waits for RREADY
   * - ``cp_snoop_after_go``
     - A snoop parks on a tracker that holds GO and has not installed
   * - ``cp_snoop_on_write_lock``
     - A snoop parks on a write lock
   * - ``cp_snoop_dropped_lock``
     - A snoop is woken by a lock dropped after a data error
   * - ``cp_snoop_go_same_cycle``
     - A GO and a snoop of one line arrive in the same cycle
   * - ``cp_snoop_dirty_victim``
     - A snoop is served from a dirty victim awaiting write-pull
   * - ``cp_snoop_clean_notice``
     - A snoop meets a clean-evict notice
   * - ``cp_snoop_device_bias``
     - A snoop of a device-bias line
   * - ``cp_self_snoop_passes``
     - A self-snoop passes a parked port request that waits for a tracker
   * - ``cp_self_snoop_fill_in_flight``
     - A host access meets a device-bias fill of its line in flight
   * - ``cp_host_memory_reads_limited``
     - Host reads hold every host-memory tracker they may use
   * - ``cp_bias_reads_outstanding``
     - Four bias table reads are outstanding (``all_reads_out_c``)
   * - ``cp_flip_hold_in_burst``
     - Hold stops a burst at its first unissued line of the page
   * - ``cp_flip_host_read_keep0``
     - A host read of a flipping page completes with keep = 0
   * - ``cp_flip_switch_waits_write``
     - Switch waits for a host write looked up under the old bit
   * - ``cp_flip_prior_victim``
     - Flush waits for a victim entry of the page made by another operation
   * - ``cp_flip_pinned_lookup``
     - A bias lookup waits for a pinned entry
   * - ``cp_scrub_correct``
     - A scrub pass rewrites a tag row
   * - ``cp_maintenance_dirty``
     - A flush writes back a dirty line

Simulation speed
----------------

The top level spends nearly all of its time in the simulator. We profiled
``simv random_light --seed 11`` of the large build with ``perf record`` on
the CPU clock (hardware counters were not available) over 30 s of its
eviction drain, 14,723 samples in all:

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Code
     - Samples
   * - The simulator's engine
     - 69.3%
   * - The generated model of the design
     - 29.5%
   * - C++ harness, reference model, host link model and RAM hook
     - 1.1%
   * - Kernel and C++ library
     - 0.2%

The largest harness item is the eviction drain's scan of its read chains for
time-outs, at 0.3%. We then tried the RAM models and the build options, each
on ``read_miss_hit`` of the large build (12,958 cycles), run side by side
with the unchanged build at a load average of about 26 on 8 cores:

.. list-table::
   :header-rows: 1
   :widths: 44 22 22

   * - Change
     - Changed build
     - Unchanged build
   * - RAM models without the per-read report and the per-edge flip check
       (a trial build only)
     - 100.9 s CPU
     - 100.6 s CPU
   * - ``--threads 2`` in the build
     - 83.4 s CPU, 124 s wall
     - 80.0 s CPU, 116 s wall

Neither helps, so the RAM models keep their calls to the hook and the build
stays single-threaded. Options that change what the design does, such as
fixed X values, are not used. The cost per cycle is the design in the
simulator, so we cut cycles instead.

Drain cycles
~~~~~~~~~~~~

The eviction drain of a full cache is bound by its misses, about 27,000
cycles in the large build. Each touched set takes twice its ways of misses
one after another, so even one set costs about 8,200 cycles in the large
build. The whole-cache flush passes every way of every set with one pass in
flight per bank, about six cycles a way. It takes 12,300 cycles in the large
build and 6,160 in the small one on an empty cache, and longer when it has
dirty lines to write back. A test that touches only a few sets therefore
drains faster by eviction. For that reason the drain flushes by range where
it can (Top level). A range flush passes each line of the range in its own
bank, so a test that touched a few lines drains in tens of cycles (48 cycles
and 705 cycles in all for ``read_miss_hit`` in either build, against 12,958
and 6,814 with the whole-cache flush).

.. list-table::
   :header-rows: 1
   :widths: 26 10 22 22

   * - Test, seed
     - Build
     - Eviction drain
     - Whole-cache flush
   * - ``random_light``, 11
     - large
     - 26,606 (30,060)
     - 14,573 (18,238)
   * - ``random_light``, 11
     - small
     - 15,679 (21,621)
     - 13,405 (19,610)
   * - ``read_miss_hit``, 1
     - large
     - 8,191 (8,626)
     - 12,301 (12,958)
   * - ``read_miss_hit``, 1
     - small
     - 4,193 (4,630)
     - 6,157 (6,814)

Each entry gives the cycles of the drain and, in parentheses, of the whole
test.

Cycles per second
~~~~~~~~~~~~~~~~~

We ran the build from before these changes and the build after them side by
side on the same test, so both saw the same load. The two builds differ in
the drain and in ``--x-assign unique``. Rates are simulated cycles per second
of wall time and, in parentheses, per second of CPU time.

.. list-table::
   :header-rows: 1
   :widths: 8 30 12 22 22

   * - Build
     - Test
     - Load average
     - Before
     - After
   * - large
     - ``random_light`` seed 11, eviction drain in both
     - 40 to 50
     - 30,060 cycles in 2,387 s, 12.6 (98)
     - 30,060 cycles in 2,411 s, 12.5 (99)
   * - large
     - ``random_light`` seed 11, eviction drain before and flush after
     - 35 falling to 13
     - 30,060 cycles in 1,678 s, 17.9 (99.6)
     - 18,238 cycles in 1,238 s, 14.7 (100.2)
   * - small
     - ``random_light`` seed 11, eviction drain before and flush after
     - about 40
     - 21,621 cycles in 627 s, 34.5 (322)
     - 19,610 cycles in 544 s, 36.0 (348)

The rate per second of CPU time did not change, and the test time follows the
cycles. The flush drain takes 39% of the cycles off ``random_light`` seed 11
in the large build and 9% in the small one. The wall-time rates depend on the
load and are comparable only within a row. In the second large row the
shorter run ended first, and the longer one then ran on a lighter machine.

Coverage
--------

Coverage is counted over the unit tests of both builds and the small
top-level tests of CI's tier, run on Verilator builds with line and user
coverage (``--coverage-line --coverage-user``), because the simulator counts
no line or branch coverage. ``make test`` runs these tests on these builds
(Running the tests), and ``make coverage`` runs the tests of its list that
have no result yet from the same sources, which in CI are none. The counts of every run are merged with
``verilator_coverage --write`` and read by ``dv/coverage/cov_report.py``,
which prints the figures of each ``rtl/`` folder, the cover points and the
state of each goal. CI runs it after the mutants.

The results of each test are kept in ``build/coverage`` with a digest of the
files under ``rtl``, ``dv``, ``sw`` and ``tools`` and of the Makefile. A
change to any of them clears the folder at the next ``make test`` or
``make coverage``, so counts of older sources are never merged. Removing
``build/coverage`` starts a run afresh.

What runs
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Tests
   * - Unit tests
     - every unit test of CI's tier, in both builds (220 tests)
   * - Small top level
     - every small top-level test of CI's tier but ``random_hot_bank`` seed
       51 (132 tests)
   * - Large top level
     - none

The large top level is left out because its coverage build is the longest
of all, and its tests run in the simulator. ``make coverage COV_SET=regress``
takes every test of ``make regress``, and ``COV_TESTS`` names a list of its
own, whose figures judge no goal. No run over all of ``make regress`` has
been made.

How the builds are made:

- The C++ benches (library, ingress, bank, host memory engine, top level)
  are built by their own ``make test`` rules, with the build folder moved
  under ``build/coverage`` and the simulator's build command replaced by a
  Verilator build with coverage. One build serves every test of a bench and
  design build, as in ``make test``.
- The SystemVerilog benches (host link area, snoop engine, maintenance
  engine, error log) are built from the same source variables with
  ``verilator --binary --timing --assert``, with ``--x-assign unique
  --x-initial unique``, and run with ``+verilator+rand+reset+2
  +verilator+seed+N`` on the seed of the test, so the start state stays
  random. Each testbench gets one build for each set of parameters, shared
  under a lock by the tests that differ only in their seed, and each test
  keeps its own log and counts.
- The cover modules of ``dv/coverage`` are bound into the units, so the
  shipped RTL is unchanged. A writer bound into the top of every bench
  writes the counts of each run from a final block, or from Verilator's exit
  callback when an assertion stops the run.
- The models of the C++ benches are compiled at ``-O1`` for their
  evaluation and at ``-O0`` for their initial values and constructors, and
  the benches' own C++ at ``-O2``. The SystemVerilog benches are compiled at
  ``-O0`` (see Build options below). Verilator's runtime is
  compiled once for the benches with the timing scheduler and once for the
  others, and copied into every later build by ``dv/coverage/cov_verilate.sh``.
  This took ``errlog_small`` from 62 s to 38 s of CPU time.
- The small top level and the snoop engine's bench keep the snoop engine's
  protocol assertions, so that their coverage builds check what the
  simulator's builds check. Those of each slot read the previous cycle from
  registers rather than through ``$past`` or ``|=>``, which Verilator checks
  against one copy for every pass of a generate loop (see Verilator and the
  simulator below). Before that change ``hp_t_07_bank_exit_a`` of slot 1
  stopped ``line_ram_poison_upsets`` under Verilator, and both builds left
  the assertions out.
- Top-level tests get 3,600 s and unit tests 1,800 s.

How the figures are counted:

- Only points in files under ``rtl/`` count. The counts of every instance
  and of both builds are added, so a point counts once per source position.
  Banks 2 to 7 and ports 2 and 3 of the large build share their source
  positions with banks 0 and 1 and ports 0 and 1.
- A source line counts when a Verilator line point is attached to it (a
  block, or an arm of an ``if`` or ``case``), and it is covered when every
  point attached to it was hit at least once.
- A branch is an arm of a decision: the ``if``, ``elsif``, ``else`` and
  ``case`` line points, and Verilator's branch points (the implied ``else`` of
  an ``if`` without one, and both sides of ``?:``).
- Exclusions are listed in ``dv/coverage/exclusions.txt``, each with its
  reason, and an exclusion that matches no point fails the report.

The points of the test plan that the RTL does not hold as cover properties
are cover properties of the bind modules in ``dv/coverage``, each on the
signals of the unit that sees the event. ``dv/coverage/cover_points.txt``
names the property that counts each point, and a point's count is the sum
over every instance and both builds.

Goals and failures
~~~~~~~~~~~~~~~~~~

The goals are 90% of lines and 90% of branches over ``rtl/`` as a whole, and
every cover point of the test plan hit (Cover points). The figure of each
``rtl/`` folder is printed beside the whole. ``dv/coverage/goals.txt`` lists
the goals that a full run has met (``lines``, ``branches``, ``points``):

- A listed goal fails the run when its figure falls below it.
- A goal that is not listed is printed with its shortfall and does not fail
  the run.
- When a run meets a goal that is not listed, the report says so. The goal
  is then added to the file by hand, in a commit of its own, and is never
  taken off.

A cover point that a proof shows unreachable is listed in
``dv/coverage/point_exclusions.txt`` with that reason. It is printed with its
count and left out of the cover-point goal, and the run fails if it is ever
hit, because a hit would contradict the reason. ``cp_snoop_dropped_lock`` is
the one listed, on the strength of ``lockdrop-prove`` (Formal proofs).

The run also fails when a test fails that ``dv/known_failures.txt`` does not
list, a test was not run or left no data, the merged file is missing or a
line of it cannot be read, a cover point is missing from the data, or an
exclusion matches no point.

Exclusions
~~~~~~~~~~

No exclusion is listed. Code that only the large top level reaches would
need one, so we verilated the large top level with coverage and compared
its points with the data of the run. It declares no line or branch point in
``rtl/`` that the run's builds lack, other than eight points in package
functions that no build writes to its data, the small top level included.
All 39 lines and 44 branches that the run misses are also present in the
large top level, which may reach them. The large top level was not run with
coverage, so none of them is excluded on that ground.

Results
~~~~~~~

``make test JOBS=2`` ran the 352 tests of the coverage list on the coverage
builds, and ``make coverage`` then merged their counts. Of the 352 tests,
346 passed and the six known failures of ``dv/known_failures.txt`` among
them failed as listed. The line and branch goals are met, and are listed in
``dv/coverage/goals.txt``. The cover-point goal is not: one point was not
hit.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit (``rtl/``)
     - Lines
     - Branches
   * - ``bank``
     - 1,050 of 1,063 (98.8%)
     - 688 of 701 (98.1%)
   * - ``errlog``
     - 80 of 80 (100.0%)
     - 53 of 53 (100.0%)
   * - ``hostmem``
     - 318 of 321 (99.1%)
     - 227 of 228 (99.6%)
   * - ``ingress``
     - 392 of 392 (100.0%)
     - 357 of 360 (99.2%)
   * - ``lib``
     - 93 of 95 (97.9%)
     - 84 of 85 (98.8%)
   * - ``link``
     - 436 of 454 (96.0%)
     - 498 of 518 (96.1%)
   * - ``maint``
     - 87 of 87 (100.0%)
     - 77 of 77 (100.0%)
   * - ``regs``
     - 114 of 114 (100.0%)
     - 70 of 70 (100.0%)
   * - ``snoop``
     - 101 of 104 (97.1%)
     - 102 of 103 (99.0%)
   * - ``top``
     - 2 of 2 (100.0%)
     - 6 of 6 (100.0%)
   * - Whole RTL
     - 2,673 of 2,712 (98.6%)
     - 2,162 of 2,201 (98.2%)

.. list-table::
   :header-rows: 1
   :widths: 50 20

   * - Cover point
     - Count
   * - ``cp_data_before_go``
     - 72,990
   * - ``cp_receive_pool_full``
     - 28,444
   * - ``cp_d2h_credit_stall``
     - 31,393
   * - ``cp_all_trackers_busy``
     - 229
   * - ``cp_wait_buffer_full``
     - 2,598
   * - ``cp_three_merged_reads``
     - 11,589
   * - ``cp_lookup_after_install``
     - 42
   * - ``cp_same_set_replay``
     - 26,463
   * - ``cp_tag_single_with_younger``
     - 50
   * - ``cp_data_error_clean_replay``
     - 2,544
   * - ``cp_data_error_dirty_mark``
     - 112
   * - ``cp_partial_write_over_error``
     - 213
   * - ``cp_released_read_replay``
     - 1,984
   * - ``cp_victim_buffer_full``
     - 23,581
   * - ``cp_pull_before_data``
     - 0
   * - ``cp_line_ram_double_error``
     - 1,981
   * - ``cp_containment_waiting_beat``
     - 1
   * - ``cp_snoop_after_go``
     - 108
   * - ``cp_snoop_on_write_lock``
     - 148
   * - ``cp_snoop_dropped_lock``
     - 0
   * - ``cp_snoop_go_same_cycle``
     - 64
   * - ``cp_snoop_dirty_victim``
     - 476
   * - ``cp_snoop_clean_notice``
     - 881
   * - ``cp_snoop_device_bias``
     - 811
   * - ``cp_self_snoop_passes``
     - 205
   * - ``cp_self_snoop_fill_in_flight``
     - 148
   * - ``cp_host_memory_reads_limited``
     - 40,887
   * - ``cp_bias_reads_outstanding``
     - 130,133
   * - ``cp_flip_hold_in_burst``
     - 16,430
   * - ``cp_flip_host_read_keep0``
     - 515
   * - ``cp_flip_switch_waits_write``
     - 72,509
   * - ``cp_flip_prior_victim``
     - 4,014
   * - ``cp_flip_pinned_lookup``
     - 280
   * - ``cp_scrub_correct``
     - 261
   * - ``cp_maintenance_dirty``
     - 5,518

``cp_snoop_dropped_lock`` stays at zero, because ``lockdrop-prove`` shows
its case unreachable, and it is listed as excluded (Goals and failures).
``cp_pull_before_data`` is the one point not hit. A WritePull before the
victim's data needs the host to answer an eviction within a few cycles while
the bank's data is still on its way, which neither the victim bench nor the
host model does, and ``dirty_evictions_pulled_at_once`` did not reach it.

``reset_quiet_a`` (``rtl/top/hdc_top.sv``) is checked from the second edge
of every reset. The first edge of a run is left out, because a two-state
build starts its flops and its past values at random, and where the reset
synchronizer starts low the asynchronous reset sees no edge before that
first clock edge (``random_hot_bank`` seed 51 of the small build stopped
there on its coverage build before).

Run time
~~~~~~~~

``make test`` leaves a result for every test of the coverage list, so in CI
``make coverage`` only merges the counts and writes the report, in about
5 s. We ran the 352 tests with ``make test JOBS=2`` at a load average of 4
to 15 on 8 cores. They took 901 s of wall time and 2,340 s of CPU time, and
the SystemVerilog benches, run again at their present build settings, took
733 s where they had taken 765 s. The CPU time of each part, builds
included, is below.

.. list-table::
   :header-rows: 1
   :widths: 40 15 20

   * - Part
     - Tests
     - CPU time
   * - Bank
     - 132
     - 429 s
   * - Host link area (8 benches, 16 builds)
     - 16
     - 551 s
   * - Ingress and crossbar
     - 26
     - 245 s
   * - Library and registers
     - 6
     - 56 s
   * - Host memory engine
     - 34
     - 104 s
   * - Snoop engine, maintenance engine, error log
     - 6
     - 182 s
   * - Small top level (build about 370 s)
     - 132
     - 742 s

The builds take most of it. The 22 builds of the SystemVerilog benches take
25 s to 45 s each and run for a few seconds, and the host link area is now
the largest part. The small top level's 131 tests after its build take
about 370 s together, where the simulator took about 4,200 s for the small
top level with its build in the last CI run.

Build options
~~~~~~~~~~~~~

Verilator's generated makefile compiles three kinds of file: the model's
evaluation, its initial values and constructors (the ``__Slow`` files) and
the bench's own C++. A whole model at ``-O1`` or ``-O2`` did not finish in
half an hour, because each of the largest ``__Slow`` files took several
minutes. The evaluation alone at ``-O1`` builds in about the time of the
whole model at ``-O0`` and runs several times as fast.

We built the small top level with coverage at three settings, each from an
empty compiler cache with ``-j 2`` at a load average of 4 to 11 on 8 cores,
and ran ``random_light`` seed 20 (18,775 cycles) on each.

.. list-table::
   :header-rows: 1
   :widths: 14 14 14 30 28

   * - Evaluation
     - ``__Slow``
     - Bench C++
     - Build and ``read_miss_hit``, CPU
     - ``random_light`` seed 20, CPU
   * - ``-O0``
     - ``-O0``
     - ``-O0``
     - 234 s
     - 21.3 s and 24.5 s (two runs)
   * - ``-O0``
     - ``-O0``
     - ``-O2``
     - 200 s
     - 23.4 s
   * - ``-O1``
     - ``-O0``
     - ``-O2``
     - about 290 s (build alone, from its parts)
     - 6.0 s

The model's evaluation sets the rate, and the bench's C++ hardly counts. The
C++ benches are built at the third setting. In the run of all 352 tests the
bank's 66 small-build tests took 176 s against 352 s at ``-O0`` on the tree
before, and the ingress's small build 75 s against 104 s.
The host memory engine's small build took 44 s against 38 s, because its
tests are short and its build is the larger part.

The SystemVerilog benches run for a few seconds, so their build is nearly
all of their cost. At the third setting their 22 tests took 765 s, and
``errlog_large`` 60 s against 31 s at ``-O0``, so they stay at ``-O0``
throughout. Their builds at ``-O0`` take the same CPU time as on the tree
before (``errlog_large`` 48.8 s against 48.3 s, ``link_dmi_large`` 34.6 s
against 34.8 s, run side by side).

``COV_OPT``, ``COV_SV_OPT``, ``COV_SLOW_OPT``, ``COV_BENCH_OPT`` and
``COV_SPLIT`` in ``dv/coverage/rules.mk`` select other settings.

Coverage builds against the simulator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Whether the coverage build could serve as the test build, so that ``make
test``'s own runs gave the counts, was measured on one unit bench and on the
small top level. Each ran one job of three beside other work, at a load
average of 25 to 39 on 8 cores, so only CPU times are given. Rates are
simulated cycles per second of CPU time.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Bench and test
     - Simulator build
     - Coverage build (``-O0``)
     - Simulator rate
     - Coverage rate
   * - bank, small build, ``random`` seed 1 (63,281 cycles)
     - 62 s
     - 166 s
     - 940
     - 2,380
   * - top level, small build, ``random_light`` seed 11 (22,203 cycles)
     - 141 s
     - about 430 s
     - 187
     - 268

At ``-O0`` the coverage build took two to three times as long to build and
then ran 1.4 to 2.5 times as fast, and with the evaluation at ``-O1`` the
small top level runs about four times as fast again (Build options). Every
test of the coverage list runs on these builds for coverage anyway, so
``make test`` takes the verdicts of the unit tests and of the small top
level from those runs and no longer runs them in the simulator. The coverage
builds keep the snoop engine's protocol assertions and every other assertion
of the simulator's builds. The final CI run passed every test of its tier on these builds.

Verilator and the simulator
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``range_ascends_a`` of the maintenance engine used to fire under Verilator on
range flushes, in ``maint_large``, ``maint_small`` and the top-level tests
that end with a range flush, while the simulator passed them. A trace of
``maint_small`` showed the cursor of each bank stepping by one row after
every range pass it chose, as the RTL intends, and the assertion failing in
bank 1 at 725 ns. The model that Verilator 5.052 generates keeps one copy of
the sampled antecedent and of ``$past(row_q)`` for the whole generate loop,
written from bank 0, so bank 1 was checked against bank 0's row. It does so
when the property names a signal declared inside the loop. A signal declared
outside the loop and indexed by the genvar keeps one copy per pass. A
two-lane case of the first kind fails under Verilator, both with
``--timing`` and driven from C++, and passes in the simulator, so the
simulator is right and the RTL was never at fault.

The per-bank checks of the engine that look one cycle back
(``range_ascends_a``, ``scrub_step_order_a`` and ``pass_stable_a``) now read
registers of the previous cycle, loaded under the same condition as the
antecedent, in place of ``$past`` and ``|=>``. ``maint_large`` and
``maint_small`` pass with them in both tools. We checked that they still
fail on copies of the engine, each run in both tools:

.. list-table::
   :header-rows: 1
   :widths: 40 30

   * - Fault on the copy
     - Assertion that fired
   * - Range cursor never steps
     - ``range_ascends_a``, at 555 ns
   * - Range cursor steps in bank 0 only
     - ``range_ascends_a``, bank 1, at 555 ns
   * - Scrub set steps by two in bank 1
     - ``scrub_step_order_a``, bank 1
   * - Pass reloaded while it waits for ready
     - ``pass_stable_a``

A new check in a generate loop should index signals declared outside the
loop, or keep the previous cycle in a register, rather than apply ``$past``
or ``|=>`` to signals declared in the loop.

What has been run
-----------------

``.ci/run`` ran on a clean clone of the final tree with an empty HOME on an
8-core machine and passed in 818 s with 5,756 s of CPU. ``make lint``,
``make elab`` and ``make formal`` passed (six proofs closed by induction,
the cover of the replay proof reached, and the bounded replay check held to
depth 12). ``make test`` ran the 399 tests of CI's tier and all passed, with
no known failure listed. ``make mutants`` killed 76 rows, proved 7 and
waived 1 (84 rows). ``make coverage`` met the line and branch goals (98.7%
and 98.3%) with 33 of 34 cover points and one excluded. Before that run the
large-build copies of the new top-level tests (reset edges, address-space
edges, RdCurr, whole-cache command, hold-host forms, sweep and random seeds
3 and 7, woken snoop in a busy set) and of the bank tests that left the
known failures were run alone on the merged tree in the simulator, and all
passed. ``make synth`` ran on the final RTL (small build: layout estimate
-42 ps, netlist -77.8 ps with 186 failing endpoints; large build: -25 ps,
-312.4 ps with 1,822). All 558 tests of ``make regress`` then passed in the
simulator on the final RTL, run as two calls of ``make regress`` with the
list given (CI's 399 tests in 514 s with 3,518 s of CPU, and the other 159
in 1,016 s with 5,518 s, on 7 and 6 jobs). ``make model``, ``make
place-unit`` and ``make pnr`` were not run on this tree, so the placement
figures of the README are from an earlier tree. No two-core
run of this tree was made.
