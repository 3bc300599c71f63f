Protocol models
===============

Two Murphi models check the host-port and bias protocol and the bank pipeline
before the tracker and snoop RTL is written. ``make model`` builds them with
rumur and runs them outside CI. Each run must end with no failed invariant,
assertion or liveness property, no deadlock and every cover point reached, and
the make target fails otherwise.

What the models found is written as rules under Decisions, and the interface
specification states each of them. Every counterexample became a directed case
under ``dv/tests/cases``, except the deadlock of decision 5, which needs every
tracker of a bank busy and is met instead by the bank tests
``bank-park-leave-same-cycle``, ``bank-park-leave-two`` and
``bank-park-leave-two-write``.

Message model
-------------

``model/host_port.m`` holds the host and the device as two agents joined by the
six coherence channels and the host memory port.

The host side contains a cache, a home and a directory. The home serves one
transaction per line at a time, its own accesses included, and each of its
host memory port accesses stays open until its completion arrives. The home
takes no device request, eviction or flip request while any of its host
memory port accesses is open, which is the most that the interface
specification lets the host hold. A host
memory line has its memory at the host. A device memory line has its memory in
HBM, which the host reaches only through the host memory port. The host
snoops the device when its directory shows a device copy, writes a dirty copy
back over the host memory port before it answers an ownership request, and
installs a host memory port read only when the keep flag is set.

The device side contains the cache with its stored bias bit, the trackers,
one victim entry, the snoop rules of the microarchitecture, the host memory engine with one
read and one write slot and their self-snoops, HBM, and the flip sequencer of
one page with its five steps. Accelerator reads, no-allocate reads, full and
partial writes and evictions may happen at any time. A flip may start whenever
none is running, so both directions are taken with host reads and writes in
flight.

Each channel slot is delivered in any order against every other slot, except
for the ordering rule of decision 6. The channel may damage one data message
per run (host data, snoop data, eviction data, host memory read completion or
host memory write data), which replaces the data and sets its poison bit. A
message that the receiving state does not expect fails an assertion.

Each run of the first two start states exercises one line, and the start
states are searched in the same run. One line is a host memory line. The
other is a device memory line of the flipping page. One tracker is enough
there, because a second request to a line parks behind the first.

The third start state (parked requests) checks decision 5. The device
memory line is device-bias and no flip runs. Accelerator requests of the
host memory line take the one tracker and wait for the host. Reads, full
writes and partial writes of the device memory line park in arrival order
in two entries, and the oldest leaves when the line is free and, if it needs
one, a tracker is free. A write always needs a tracker (a fill or the lock
of a hit), and a read needs one only on a miss. The host reads and writes
the device memory line over the host memory port, so its self-snoops meet
the parked requests while the tracker waits for a GO that the host holds
until those accesses complete.

Data is modelled as the last written value. A write takes the other of two
values, so any stale copy differs from the current one.

.. list-table:: Checks of the message model
   :header-rows: 1

   * - check
     - meaning
   * - one writer per line
     - a device copy in E or M, a host copy in M and an unsnooped dirty victim
       exclude every other copy
   * - poison never lost
     - every damaged copy in a cache, memory, HBM, tracker, victim entry or
       host memory write slot carries poison
   * - cached copies are current
     - every valid copy holds the last written value or is poisoned, and the
       same is asserted for every fill, read hit and host read at the point
       where it samples the data
   * - no device-bias line held by the host
     - while the page bit is device, the host holds no copy of its line
   * - stored bias matches the page
     - a valid device copy carries the bit of the page
   * - progress (liveness)
     - from every reachable state a state is reachable in which the tracker,
       the home transaction and its snoop, the victim entry, the flip and the
       host memory slots are idle, and no device request is parked

Rumur checks a liveness property by showing that from every reached state a
state that satisfies it can be reached. The graph is finite, so under strong
fairness, which delivers every message that stays deliverable, every tracker,
snoop and flip retires within a bounded number of steps.

Sixteen cover points show that the runs reach the races that matter, among
them a snoop parked behind a GO, a snoop served from a dirty victim, a host
write and a host read in flight during a flip, poisoned data in each
memory, a host read and a host write behind two parked requests while the
host holds the tracker's answer, and a host write that passed two parked
requests.

Bank pipeline model
-------------------

``model/bank_pipe.m`` steps one bank pipeline cycle by cycle. A single clock
rule moves every stage at once, and the inputs (port requests, a host snoop,
fill data from the host or HBM, the retirement of the dirty victim and one
uncorrectable data error) arrive between clock edges in any order.

The bank has one set of one way in use and 3 trackers. Lines 0 and 1 share
the set, so misses evict. The port issues 3 line operations, each a read or a
full-line write of either line. Line 0 is a host-bias line, filled from the
host, and line 1 a device-bias line, filled from HBM. A run takes either one
host SnpInv to line 0 and one data error, or one host memory access (a read or
a full-line write) of line 1 as its self-snoop. The host may hold the fill of
line 0 while its access is open, as the specification lets it. Keeping the
snoop and the host access apart keeps the run within five minutes.

The model contains the following:

- The five tag stages and the two data stages. An operation reads the tag row
  on entering stage 2 and looks up the trackers, the victim and the wait buffer
  on entering stage 3, and it acts at stage 5 on what it saw.
- The arbiter order of the microarchitecture: snoop, fix-up and tracker passes, wait-buffer
  release, port.
- The wait buffer (2 entries) in arrival order. A port operation reserves an
  entry at stage 1 and is not admitted without one. It parks behind a matching
  tracker, the victim or an older entry of its line, and it gives the entry
  back at stage 5 otherwise. The oldest parked entry of a line is released
  when the line has no tracker or victim, and a released entry keeps its slot.
- The park register. Stage 5 decides to park, and the entry is written into
  the buffer in the next cycle (the insert cycle). Until the insert the
  arbiter cannot offer it and its reservation is still counted. The stage-3
  lookup and the stage-5 bypass see the register as the newest entry of its
  line. A released operation that parks again stays in flight until the
  insert writes its new record.
- The stage-1 hold. In the cycle that stage 5 writes the tag row, stage 1
  keeps its operation and the arbiter picks nothing.
- Trackers as fill trackers for misses and locks for write hits, the install
  pass and the write pass, each of which writes the tag row and stops the
  tracker matching at stage 5. The tracker frees when its pass leaves the data
  correct stage.
- Misses that reserve the way (a second miss to a set with a tracker parks) and
  move a dirty line to the victim entry, which retires later.
- Every stage-5 action that changes a lookup updates the lookups of younger
  same-set operations in stages 2 to 4. This is the bypass that the
  microarchitecture allows in place of a replay.
- Decision 5, the self-snoop pass. Each parked entry keeps whether it waits
  for a bank resource that no operation of its line holds (a free tracker, or
  a way or victim entry of its set). A self-snoop waits for a tracker, lock or
  victim entry of its line, and for the entries of its line that are older
  than it unless the oldest waits for a bank resource and none is in flight.
  Then it passes them. A parked self-snoop is offered ahead of its line once
  that holds, and the entries it passes are not released until it has gone. A
  self-snoop write locks the line (its dirty data is first written back) until
  the host's write reaches HBM, and a self-snoop read takes the line as the
  bank or HBM holds it. Port operations younger than a self-snoop queue
  behind it.
- Decision 4: a read that goes to the data array keeps its entry until the
  data correct stage. A clean line with an uncorrectable error sends a fix-up
  pass, and the read parks in its own entry and replays. A dirty line returns
  the data poisoned.

.. list-table:: Checks of the bank model
   :header-rows: 1

   * - check
     - meaning
   * - one tracker per line
     - no two matching trackers hold the same line
   * - a filling line is not in the tag array
     - ownership of a miss stays with its tracker until the install
   * - a locked line stays in the tag array
     - nothing evicts or invalidates a line under a write lock
   * - cached lines are current
     - every valid tag row holds the last written value
   * - memory is current
     - memory holds the last written value of every line that is neither dirty
       in the bank nor in the victim entry
   * - wait buffer within its size
     - reserved and held entries never exceed the buffer
   * - stale read, stale fill, stale snoop data (assertions)
     - the data that a read returns, a fill installs or a snoop takes is the
       last written value, unless the read returns poison
   * - same-line order (assertion)
     - a write never completes ahead of, or behind, an older operation to its
       line that has not completed, and reads of one line may pass each other
   * - stale host read (assertion)
     - a self-snoop read takes the last written value
   * - progress (liveness)
     - every port operation completes, every tracker frees, the wait buffer
       drains and the host memory access completes

Twelve cover points show that operations park, the buffer fills, the buffer
fills with an entry in the park register, an operation of the parked line
follows one stage behind, a released operation parks again, a read replays
after a data error, the snoop meets a lock, a dirty victim is in flight,
same-set operations share stages 2 to 5, a self-snoop parks, a self-snoop
goes ahead of an older parked request, and the host holds a fill while its
access is open.

Results
-------

.. list-table:: ``make model`` results
   :header-rows: 1

   * - model
     - states
     - rules fired
     - run time
     - result
   * - host_port
     - 1,874,713
     - 7,673,629
     - 97 s
     - no error, 16 of 16 covers
   * - bank_pipe
     - 1,533,779
     - 2,450,948
     - 106 s
     - no error, 12 of 12 covers

The figures were measured by one run of ``make model MODEL_THREADS=2`` with
rumur 2025.02.02, on a machine that other jobs kept loaded (a load average
of about 50 on eight cores), so the run times are upper bounds. The
one-line start states alone reach 29,285 states, and the parked-request
start state makes up the rest. The state and rule counts do not depend on
the thread count. The bank model is generated with rumur's deadlock check
off, because its last state is idle with no rule enabled. A hang shows as a
failed liveness property.

Each check was shown to fail by a broken copy of the model, run by hand and not
kept in the project. Covers were removed from the copies in which a missed
cover would have been reported ahead of the check. Two liveness properties
of the message model (victim entry retires, host memory accesses complete)
were not seen failing on their own: a victim entry or a host memory write
that never retires also holds the home, and that property fails first.

.. list-table:: Broken variants of the message model
   :header-rows: 1

   * - change
     - failed check
   * - a snoop may pass an earlier GO to its line
     - stale data at the home after the snoop (case model-01)
   * - host reads of the page held from Hold to step 5, as first specified
     - deadlock (case model-02)
   * - step 5 does not wait for host writes looked up under the old bit
     - cached copies are current (case model-03)
   * - step 5 does not wait for host reads looked up under the old bit
     - stale host memory read (case model-04)
   * - a partial write drops the poison of the old line
     - poison never lost
   * - the host keeps its copy when it answers RdOwnNoData
     - one writer per line
   * - the host answers RdOwnNoData before its write-back completes
     - stale fill
   * - host read completions keep the flag of the bit during a flip
     - no device-bias line held by the host
   * - drain does not wait for trackers of the page
     - stored bias matches the page
   * - the host never serves the flip ownership request
     - liveness, flip completes
   * - the host never answers RdShared
     - liveness, tracker retires
   * - the device never answers SnpCur
     - liveness, host transaction and snoop retire
   * - a self-snoop passes parked requests only while each of them waits
       for a free tracker itself, the previous form of decision 5
     - deadlock (decision 5)
   * - requests that a host write passed do not wait for its HBM write
     - cached copies are current
   * - parked writes never leave
     - deadlock

Three changes to the message model failed nothing. With the previous form
of decision 5 and a host that never holds an answer for its own accesses,
the model reaches about 2.2 million states with no error, so the hang of
decision 5 needs that hold. Without the wait before step 4 for host reads
accepted before Hold, the home still orders its own read ahead of the
ownership request. Snoops and evictions that use the page bit instead of the stored bit
also pass, because the flush empties the page before the bit changes.

.. list-table:: Broken variants of the bank model
   :header-rows: 1

   * - change
     - failed check
   * - a read gives its wait entry back at stage 5, as first specified
     - same-line order (case model-05)
   * - a later write does not queue behind the kept entry of a read
     - same-line order (case model-05)
   * - no bypass of stage-5 results into stages 2 to 4
     - a read that hit at stage 2 reads a row that an older snoop invalidated
   * - lookups ignore matching trackers
     - one tracker per line
   * - the install pass does not stop its tracker matching
     - a filling line is not in the tag array
   * - snoops ignore write locks
     - a locked line stays in the tag array
   * - the write pass does not write the data
     - cached lines are current
   * - a snoop drops the data of a dirty line
     - memory is current
   * - a miss may take a way that a tracker has reserved
     - memory is current
   * - port admission counts reserved entries only (run with one entry)
     - wait buffer within its size
   * - parked writes are never released
     - liveness, every operation completes
   * - the stage-3 lookup and the stage-5 bypass do not see the park register
     - same-line order
   * - a self-snoop never passes parked requests, the first form of BI-E-10
       (``SELF_PASS`` false, its cover taken out)
     - liveness: a read of line 0 takes a tracker whose fill the host holds, a
       write of line 1 parks for the way, and the host's read of line 1 waits
       behind it

Decisions
---------

Each decision is a rule that the interface specification must state, and
the rules that state it are named at its end.

1. Host reads of a page that is being flipped are never held. From Hold until
   the end of step 5 they are looked up under the bit as it stands and complete
   with the keep flag clear. Step 4 starts only when every host read of the
   page accepted before Hold has completed. The first architecture held these
   reads, and the model deadlocks: a device RdOwnNoData accepted before Hold
   waits at the home behind the host's own read of the line, the read is held,
   and drain waits for the tracker. The wait before step 4 is not needed while
   the host keeps its per-line order, and it is kept because it costs one check
   of the read slots. (BI-E-02, BI-E-04, BI-E-11)
2. The bias of a line is stored in its tag word at install, and in its tracker
   and victim entry. Snoops, evictions and self-snoops act on the stored bit
   and never look up the bias cache. (BI-L-02)
3. Step 5 releases the held device requests only after every host read and
   every host write of the page that was looked up under the old bit has
   completed (writes acknowledged by HBM). Without the write wait, a host
   write looked up under host bias lands in HBM after a device-bias fill of the
   line, and the write is lost. Without the read wait, a host read looked up
   under host bias returns data older than a device write that completed
   first, which the reference model cannot order. (BI-T-04, BI-T-07, BI-T-08)
4. An operation that reads the data array keeps its wait-buffer entry until the
   data correct stage shows that it needs no replay, and the kept entry counts
   as an entry of its line, so a later write to the line queues behind it.
   Later reads of the line may pass it. As first specified, the read gave its
   entry back at stage 5, a write to the same line one cycle behind takes the
   line lock, the read finds an uncorrectable error in the clean line and
   replays, and the write completes first. (HP-X-10)
5. A host self-snoop never waits for a free tracker, directly or behind
   parked port requests of its line. It passes every parked port request of
   its line once the oldest of them waits for a free tracker of its bank,
   and passes none while the oldest waits behind a fill, lock or victim
   entry of the line, which never waits for the host on a device-bias line.
   The passed requests keep their order and are performed after the
   self-snoop, so a passed read returns the line with a host write, and a
   host read does not see a passed device write. The host may hold its
   answers to device requests until its own host memory port accesses
   complete, as a link controller with ordered queues does. The previous
   form of the rule let a self-snoop pass only requests that themselves
   waited for a free tracker, and the model deadlocks: the host line's
   request holds the tracker, two reads of a device-bias line park (the
   second behind the first), a host read of that line waits behind the
   second, and the host holds the tracker's GO until its read completes.
   A stream of host writes still cannot hold a parked request back for
   longer than the bank's trackers stay busy, because each write's lock
   makes the oldest request wait behind the lock, so the next self-snoop
   queues behind it. (BI-E-08, BI-E-10)
6. An H2D snoop is never delivered ahead of an H2D response (GO or write-pull)
   that the host sent earlier for the same line. With the two channels
   unordered, a snoop overtakes the GO of a RdOwn, the device answers RspIHitI
   from its old state, then installs M, and the host reads stale memory. The
   message set needs no change, and the rule binds the host and the link.
   (HP-E-26, with HP-E-14 for the device)
7. A snoop to a line whose tracker holds its GO parks until the install pass,
   and this includes a RdOwnNoData tracker that is waiting for its HBM read. A
   snoop never parks behind a RdCurr tracker. (HP-E-11, HP-E-12, HP-L-08)
8. A snoop that hits a dirty victim awaiting write-pull is answered RspIFwdM
   with the victim data for SnpData and SnpInv, and the entry then holds no
   ownership. SnpCur is answered RspVFwdV and leaves the entry as it is. The
   host answers the DirtyEvict with WritePullDrop when its directory no longer
   shows the device as owner, and with WritePull otherwise. A WritePull after a
   snoop took the data, or a WritePullDrop without one, is a protocol error.
   (HP-T-05, HP-T-09, HP-E-07, HP-E-22, HP-L-04)
9. A snoop to a line that has a clean-evict notice outstanding, or whose stored
   bias is device, is answered RspIHitI and leaves the line untouched.
   (HP-E-09, HP-E-10)
10. The host answers CleanEvict with GO-I whatever its directory shows, because
    the notice can cross a snoop that the device already answered with
    RspIHitI. It answers RdOwnNoData whatever its directory shows, because a
    device-bias eviction leaves the directory stale. (HP-E-27)
11. An ownership request for a line held in S (a partial write to a host-bias
    device line) reads HBM after GO-E and never reuses the S data, because a
    snoop that arrived before the GO may have invalidated it and the host may
    have written the line since. (HP-L-09)
12. The host link model of the testbench must keep these host duties
    (HP-E-21, HP-E-22, BI-E-15):

    - The home serves one transaction per line at a time, and its own host
      memory port accesses count until their completions arrive.
    - A dirty host copy is written back, and the write acknowledged, before
      GO-E is sent for RdOwnNoData.
    - The host drops its own copy before that GO-E.
    - A completion without the keep flag is never installed.

What the models leave out
-------------------------

The message model leaves out the following:

- Two lines active at once, except in the parked-request run, where the
  host memory line only holds the tracker. Elsewhere a tracker or the victim
  entry held by another line never delays the line of the run.
- More than two parked requests, more than one tracker and a second
  self-snoop of one line at a time. The home serves one transaction per
  line, so one host access of the line is open at a time. The lock of a
  parked write that hits is taken and given back in one step.
- More than one channel error per run, and HBM read errors.
- Credits. Every channel slot holds one message and its sender waits for the
  slot, so credit starvation is not modelled.
- The read of a device-bias host access. The self-snoop and its HBM read are
  one step in the model. In the RTL the HBM read follows the self-snoop, so a
  host read can return data older than a device write that completes before
  the read does, and the order of the two is free (rule BI-E-14). A fill of
  the line in flight at the self-snoop is still ordered first (rule
  BI-E-13), and the model checks that order.
- Merged reads, reorder slots and port order, which the bank model covers.
- The bias cache and the table write of step 5, which are taken as one step.

The bank model leaves out the following, and the run time rules out more
operations or entries:

- Maintenance, flip and scrub passes, and more than one host memory access
  in a run. A self-snoop decides at stage 5 on the state of that cycle, where
  the RTL decides on its stage-3 lookup with the stage-5 bypass, and its
  kept tracker and entry are always free. Its links in the wait buffer are
  not modelled, and the self-snoop with a snoop or a data error in one run
  is not checked.
- Partial writes and the old-line read of a partial write hit, merged reads,
  response slots and the reorder buffer. Writes are full lines.
- Tag errors and their replay, poison values (a dirty line with a data error
  returns poison and is not checked further) and more than one data error.
- A second set. With line 2 alone in set 1 the model reached about 2.9
  million states with no failed invariant or assertion and every cover, but
  its liveness check did not finish within five minutes, so that line was
  taken out. Operations of another set share only the pipeline stages and
  the wait buffer with the set in use, and the two lines of set 0 still meet
  on every table.
- Tracker exhaustion and set ways beyond one. With 3 operations and 3
  trackers no operation waits for a free tracker, so a full wait buffer with
  every tracker busy is not covered here.
- The lag of the wake flops. The wait buffer samples each entry's wake
  condition into a flop, so an entry is offered a cycle after its condition
  holds, and a stale wake costs one more pass through stage 5. The model
  offers an entry in the cycle its condition holds. With ``WAKE_LAG`` set it
  samples the condition a cycle earlier as the RTL does, and that run (with
  the second set) reached about 3 million states with no failed invariant,
  assertion or missed cover, and was cut off in its liveness check at five
  minutes.
- The links of the wait buffer. Entries are kept in arrival order, and the
  predecessor links, their substitution when a predecessor leaves, and the
  masks of the park register's entry are not modelled. The model checks the
  order that the links must give.

Cases
-----

Each counterexample is kept as a case file ``dv/tests/cases/model-NN.txt``,
written to be replayed as a directed test through the top-level harness. The
harness replays a case file and refuses, with a failure, any line whose
channel the present design cannot take, so only the cases it can run are in
``make test``.

The first line is a comment, starting with ``#``, that states the case. Every
other line is an event, an expectation or a further comment. An event line
reads ``<step> <channel> <field>=<value> ...``, and the events are applied in
step order. Lines with the same step number may be applied in the same cycle
or in any order.

.. list-table:: Event channels
   :header-rows: 1

   * - channel
     - meaning
     - fields
   * - acc_read
     - AXI read of one line on port 0
     - ``line``, ``alloc`` (0 or 1)
   * - acc_write
     - AXI write of one line on port 0
     - ``line``, ``bytes`` (``full`` or ``partial``), ``data``
   * - host_snoop
     - the host link model sends a snoop
     - ``op`` (SnpData, SnpInv, SnpCur), ``line``
   * - host_rsp
     - the host link model sends a response to a device request
     - ``op`` (GO-I, GO-S, GO-E, GO-M, WritePull, WritePullDrop), ``to``
   * - host_data
     - the host link model sends data for a device request
     - ``to``, ``data``, ``poison`` (0 or 1)
   * - hm_read
     - host memory port line read
     - ``line``
   * - hm_write
     - host memory port write
     - ``line``, ``bytes``, ``data``, ``poison``
   * - flip
     - APB flip command for the page of the line
     - ``line``, ``to`` (host or device)

Lines are named, not numbered. ``A`` is a host memory line, and ``P0`` is a
line of a device memory page that starts in the bias given by the case.
``init`` lines before the first step give the starting state: the bias of a
page (``init bias line=P0 value=host``), the contents of host memory or HBM
(``init hbm line=P0 data=d0``), and the HBM model latencies in cycles
(``init hbm_write_latency=400``), a line already in the cache
(``init cached line=P0 state=E data=d0``), and bits flipped in the data RAM of
a cached line (``init data_error line=P0 granule=3 bits=2``). Data values ``d0``, ``d1`` and so on are
distinct line patterns chosen by the test, and ``d0+d1`` is ``d0`` with the
bytes of a partial write of ``d1`` merged in. A field value written as a list
(``op=RspIFwdM,RspSFwdM``) accepts any of its members.

An expectation reads ``expect <channel> <field>=<value> ...``. The channels are
the outputs of the block: ``d2h_req``, ``d2h_rsp``, ``d2h_data``,
``hm_read_cpl``, ``hm_write_cpl``, ``acc_rdata``, ``acc_bresp`` and
``flip_done``. Before the next event is applied, every expectation above it
must have been seen, in any order among themselves, within 2,000 cycles. An
expectation may name the message it matched with ``as=<name>``, and later
events refer to it with ``to=<name>``. ``before=<channel>`` requires the
expectation to be met before the named output appears. ``expect none
<channel>`` means that no such output appears until the next event is applied,
200 cycles at the least.

The cases that the models produced are listed below. Model-01 replays a race
that decision 6 forbids the host to create, so the host link model sends the
GO first and the case checks the parking of decision 7. The host link model
flags any snoop it delivers ahead of an earlier response to the same line.

.. list-table:: Cases from the models
   :header-rows: 1

   * - case
     - found by
     - decision
     - replayed by
   * - model-01
     - message model, snoop passing a GO
     - 6, 7
     - ``top_model_case_01``
   * - model-02
     - message model, host reads held during a flip
     - 1
     - ``top_model_case_02``
   * - model-03
     - message model, host write across step 5
     - 3
     - ``top_model_case_03``
   * - model-04
     - message model, host read across step 5
     - 3
     - ``top_model_case_04``
   * - model-05
     - bank model, data error replay behind a write
     - 4
     - ``top_model_case_05``

Each replay runs in both builds. The host link model still sends its own
messages during a replay. The replay holds the H2D responses of every line
named in a ``d2h_req`` expectation and lets one through at each
``host_rsp`` step, and it keeps the H2D data credits from the host until
the first ``host_data`` step. In model-03 every HBM write has the case's
400-cycle latency, so the host write is acknowledged before the bias table
write and the replay cannot tell the two release conditions of BI-T-04
apart. ``top_flip_host_write_in_flight`` separates them with its jittered
latencies.
