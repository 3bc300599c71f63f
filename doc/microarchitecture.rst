Microarchitecture
=================

Horntail-DCOH is a banked, set-associative write-back cache. Every operation
on a line passes through the tag pipeline of the line's bank, and that
pipeline is the one ordering point for the line. Misses, write locks, host
self-snoops and flip steps hold a tracker in the same bank, so a bank sees
every operation in flight on its lines with one local lookup. The whole block
runs on one 533 MHz clock with one asynchronous active-low reset.

The build is chosen by the top-level parameter ``BUILD``, which selects a
parameter set from the configuration package. No other file differs between
the builds.

=====================================  =====================  =====================
Parameter                              Large                  Small
=====================================  =====================  =====================
Sets, ways, banks                      1024, 16, 8            256, 8, 2
Sets per bank                          128                    128
Bank select                            addr[8:6]              addr[6]
Set in bank                            addr[15:9]             addr[13:7]
Tag                                    addr[47:16], 32 bits   addr[47:14], 34 bits
Host trackers (32 per bank)            256                    64
Host-memory trackers                   64                     16
Dirty victims, clean-evict notices     16, 16                 4, 4
Snoops in flight                       32                     16
Receive pool entries                   32                     16
Wait buffer, line buffers, per bank    16, 8                  16, 8
Accelerator ports, data width          4, 512 bits            2, 256 bits
Bias cache entries                     1024                   256
=====================================  =====================  =====================

Units
-----

=========================  =========  ==============================================
Unit                       Instances  Job
=========================  =========  ==============================================
Request ingress            Per port   AXI4 slave, bursts split into line operations,
                                      read reorder buffer, write line buffer, same-ID
                                      order, read-after-write hazards, poison and
                                      SLVERR
Port crossbar              One        Line requests to bank input queues, read data
                                      back to ports, write-data pulls from banks
Bank arbiter               Per bank   Picks the next operation for the tag pipeline
Tag pipeline               Per bank   Five stages, tag RAM, pseudo-LRU, tracker and
                                      victim lookups, wait buffer, line buffers
Tag ECC and containment    Per bank,  SECDED over the tag word, in-line correction
                           and one    and rewrite, fatal containment, patrol
                           scrubber   scrubber
Data array                 Per bank   Data RAM, (72,64) code per granule, two fixed
                                      stages, full-line reads and writes
Host trackers              32 per     Miss, upgrade, write lock, self-snoop and flip
                           bank       step, each a line lock
Snoop engine               One        Host snoops in, bank lookups, conflict
                                      parking, responses and snoop data
Victim buffer              One        Dirty victims, clean-evict notices,
                                      write-pull, HBM write-back, snoops served from
                                      the buffer
Bias unit                  One        Bias cache, table reads and writes, flip queue
                                      and flip sequencer
Host memory engine         One        Host memory port, host-memory trackers,
                                      per-line order, self-snoops, HBM access
Device memory interface    One        AXI4 master to HBM, client arbitration, ID
                                      mapping, poison
Host link interface        One        The six coherence channels, credits, D2H
                                      arbitration, receive pool, routing by tag
Error log                  One        Records, counters, interrupts
Registers and maintenance  One        APB4 register file, flush and invalidate
=========================  =========  ==============================================

Shared code sits in the configuration and type packages and in small library
modules: the two Hsiao codes, FIFOs, arbiters, the RAM wrappers and the
reset synchronizer.

Read path
---------

The ingress splits a burst into line operations and gives each read a
reorder-buffer slot. A line operation crosses the crossbar in its own
registered cycle into a two-entry input queue of its bank, which is bypassed
when empty. The bank arbiter picks it, and the tag pipeline runs five
stages:

1. Arbitrate. The winner drives the tag RAM address.
2. SRAM read. The whole set is read, one SECDED word per way.
3. Syndrome. Syndromes for every way, and the tracker and victim lookups.
4. Correct and compare. Corrected tags are compared, and the victim way is
   chosen in parallel from the raw state bits, the pseudo-LRU flops and the
   ways that trackers reserve.
5. Way select. Hit way, state action, pseudo-LRU update, tracker allocation
   and the tag row write.

The data array follows with two stages, the SRAM read with the syndrome,
then correction. Correction always takes its stage, so corrected and clean
data have the same latency. Read data returns over the crossbar, bypasses
the reorder buffer when it is the oldest for its ID, and leaves on R. The
containment poison of a line is sampled with its first R beat and held for
the second beat in the small build, so both beats of a line agree.

A miss allocates a tracker at stage 5 and reserves the victim way. A dirty
victim moves into the victim buffer in the same pass, since the data stages
read it anyway. Each bank holds one victim-buffer entry granted in advance,
so stage 5 never has to ask across the die. The tracker sends its host
request, or reads HBM for a device-bias line. Host data lands in the receive
pool, and when the tracker has GO and data the line moves into one of the
bank's line buffers. An install pass then writes the tag row and the line and
delivers the data to the request that missed and to up to three merged
reads. Other requests to the line park in the wait buffer and replay in
order after the install.

The pseudo-LRU bits of a set are read for stage 4 and updated at stage 5,
and the victim choice skips the ways that trackers reserve. Misses to one
set that overlap in the pipeline therefore evict in no fixed order.

Write path
----------

Every data-array write is a full line taken from a line buffer. The ingress
issues a line write to its bank only when every W beat that falls in the
line is in the write line buffer. A write that entered its bank earlier
could hold a lock and a line buffer while waiting on the master, who may in
turn wait for a read that needs them. A write takes
a tracker in its lookup pass, as a lock on an E or M hit or as a miss. A
partial write hit also reads the old line into a line buffer in that pass,
so an uncorrectable error is known before anything is written. The tracker
pulls the write data from the port's write line buffer and merges it under
the byte mask, and a write pass writes the line and the tag state together.
On a write miss the fill and the write data are merged in the line buffer,
and the install pass performs the write. The port frees its write slot when
that pass completes, and sends B when every line of the burst is done.

Pipeline rules
--------------

- The tag and data RAMs are single-port macros without write masks. A tag
  write rewrites the whole row from the corrected values of stage 4, and the
  arbiter leaves stage 1 empty in the cycle of the write. A data write uses
  a fixed slot reserved at issue.
- Every stage-5 action that changes what a later lookup sees (tag write,
  tracker or victim allocation, lock release, parking) replays every younger
  operation to the same set in stages 2 to 4. A bypass into stages 3 and 4
  can replace the replay where timing allows.
- A tracker stops matching lookups in the cycle its last pass writes the tag
  row.
- After stage 1 the pipeline never stalls. An operation that cannot finish
  leaves stage 5 into the wait buffer, back to the snoop engine for a snoop,
  or back to its tracker for an install.
- The wait buffer releases the entries of one line in arrival order, and a
  new operation to a line with entries in the buffer queues behind them. A
  host self-snoop is the exception: it passes parked port requests to its
  line that wait for a free tracker. It never passes one that waits behind
  another operation on the line, such as a lock, because a stream of host
  writes to one line would otherwise starve that request. Passing is needed
  only to break the cycle where every tracker waits for the host and the
  host waits for a host-memory tracker held by a self-snoop.
- Every operation that can park reserves a wait-buffer entry at stage 1 and
  gives it back at stage 5 if it does not park. A released entry keeps its
  slot until it leaves stage 5 without parking, and an operation that reads
  the data array keeps it until the correct stage shows no replay is needed.
- A replay decided at the data correct stage must not put an operation
  behind younger operations to its line that have already passed stage 5.
  Stage 4 therefore compares its line against a read of the line in stage 5
  and in either data stage (a partial write's read of the old line counts),
  and against every poison mark not yet written. On a match, every kind of
  operation except a read and a fix-up parks or replays until the read has
  passed the correct stage. The stage-5 compare is needed because an
  operation one cycle behind the read would otherwise slip through. A
  younger read hit goes on, because it reads the same granules and replays
  on the same error.
- A replaying reader is linked in the wait buffer behind older replaying
  readers of its line and ahead of every younger entry. Younger entries of
  the line that were already released park again.
- The poison mark of a dirty line with an uncorrectable granule is not
  written from the correct stage. The tag RAM rewrites whole rows from
  stage-4 values, and a row written from the correct stage could overwrite
  a newer one. The mark is queued instead as a fix-up pass, which the
  arbiter issues ahead of every other tracker pass. A pending mark holds
  back writers to its line, as above, until its tag write is done. When the
  four-entry fix-up queue is full the read replays, and the mark is never
  dropped. The invalidation of a clean line goes through the same queue and
  is dropped when it is full, because the replayed read finds the error
  again.
- Two entries and two trackers per bank are kept for host self-snoops, and
  one entry for maintenance and flip passes.
- Arbiter priority is snoops, then fix-ups, installs and tracker passes,
  wait-buffer releases, host self-snoops, port requests in round-robin, and
  last maintenance, flip steps and scrub. An age counter lets any waiting class
  through after 16 cycles.
- Each bank reserves a response slot for every operation that will return
  data to a port, so read data always has somewhere to go.

Snoops and the victim buffer
----------------------------

The snoop engine takes a snoop in, sends it through the line's bank, and
parks it when stage 5 finds a tracker that holds GO-S, GO-E or GO-M and will
install its line, or a write lock. A RdOwnNoData tracker parks snoops from
its GO-E on, while its HBM read is still in flight. A RdCurr tracker with
GO-I and a flip tracker never hold a snoop. A parked snoop replays at snoop
priority whenever the tracker it parked on is released. That includes a write lock
dropped because its write replays after a data error, which never reaches a
write pass. A snoop that finds a dirty victim awaiting write-pull is served
by the victim buffer, which keeps the entry's data until the host's
WritePull or WritePullDrop. A snoop that finds a clean-evict notice answers
RspIHitI. The bias bit is stored in the tag word, the tracker and the victim
entry, so a snoop of a device-bias line answers at once without the bias
cache.

A device request or a self-snoop to a line that is in the victim buffer waits
until the entry retires.

Bias and flips
--------------

A bias-cache entry holds one 64-bit word of the table (64 pages),
direct-mapped, with up to four table reads outstanding. Banks ask the bias
unit only on device-memory misses and upgrades, and the host memory engine
asks on every access. The cache is write-through and its entries carry
SECDED.

Flip commands wait in an eight-entry queue and run one at a time through
Hold, Drain, Flush, Own (host to device only) and Switch. Hold is applied
per line at each port's split stage, so a burst accepted before Hold stops
at its first unissued line of the page and that line is held like a new
request. Drain takes a snapshot at Hold of the slots that hold an issued
operation on the page, wherever it is. It waits until each of them is
performed (read data in the reorder buffer, or the write pass done), not
until the slot frees, because a slot can wait on the port's R or B for as
long as the master likes.

Flush uses maintenance passes. It ends only when the page matches no entry
of the victim buffer, which compares the page against every entry and not
only the entries the flush made. A line of the page can have been evicted
earlier by a miss to another page, and its HBM write may still be on its
way.

Own uses flip trackers that send RdOwnNoData and install nothing. A flip
tracker is freed in the cycle its GO-E arrives, so it stops matching lookups
there and a snoop of the line goes on to the cache state.

Switch writes the table word and releases the held requests once the table
write is acknowledged, every host write to the page looked up under the old
bit is acknowledged by HBM, and every host read of the page looked up under
the old bit has presented its completion. In the cycle the bit changes, the
host memory engine snapshots its trackers that hold an access to the page,
and Switch waits for all of them. The snapshot can include an access that
was in fact looked up under the new bit, which only costs time. Host reads
are never held.

Switch pins the entry of the flipping word from the bit change until the
table write's B response. A lookup of another word that would replace a
pinned entry waits until the pin is released. No table read of a word is
issued while a write of that word is outstanding, and a read of the word
that is already in flight at the bit change is discarded when it returns,
because AXI does not order it against the write and it can carry the old
word. The flip sequencer keeps its own copy of the new word, and a pinned
entry that shows an uncorrectable error is rebuilt from that copy rather
than dropped.

Host memory engine
------------------

The host memory engine has separate read and write request queues and
separate completion queues, and keeps a quarter of its trackers for writes.
It orders host accesses per line in handshake order. A host-bias access goes
straight to HBM. A device-bias access is a self-snoop pass through the bank,
which holds a tracker as a lock until the HBM write is acknowledged, so a
device miss cannot read HBM early. A read's self-snoop takes the cached line
when it is M. Otherwise it issues the HBM read after the pass and holds
nothing, so a device write performed after the pass may or may not be seen
by the read. A self-snoop that meets a device-bias fill in flight parks on
its tracker and runs after the install.

Flow control
------------

- The host link interface holds the D2H credit counters and arbitrates the
  trackers and the victim buffer onto the request channel. The response
  channel carries only snoop responses.
- Host data lands in one receive pool (32 entries, small 16), and one data
  credit is returned for each entry freed. The pool tells the tracker's bank
  where the data is, and the data moves to a bank line buffer only when the
  tracker has GO, so a pool entry never waits for a bank.
- A miss, read or write, takes its bank line buffer only when its fill can
  be read. For a host-owned line that is when the tracker has GO and the
  pool's note. For a device line it is when the bias is known, and also
  GO-E where ownership has to be requested. A write miss that held a buffer
  across the host round trip could let the pool fill with read data that
  had no buffer to go to, and the block would hang.
- A write lock on a hit takes its line buffer at stage 5, because it never
  waits on the host.
- A device-memory fill takes its line buffer when its HBM read is issued.
  Device fills are therefore limited to eight in flight per bank.
- The ingress holds at most 64 line reads and 32 line writes per port, one
  per reorder or write slot.

Memories
--------

The tag word is the tag, the MESI state, the poison bit and the bias bit: 36
bits large and 38 small, with 7 check bits. Host memory lines are stored
with the bias bit reading host.

=============================  ====================  ====================  =====
Memory                         Large, per instance   Small, per instance   Ports
=============================  ====================  ====================  =====
Tag array, per bank            128 x 688             128 x 360             1
Data array, per bank           2048 x 576            1024 x 576            1
Reorder buffer, per port       64 x 577              64 x 577              1R1W
Write line buffer, per port    32 x 649              32 x 649              1R1W
Victim data                    16 x 577              4 x 577               1R1W
Receive pool                   32 x 577              16 x 577              1R1W
Host memory line buffer        64 x 649              16 x 649              1R1W
Snoop data buffer              32 x 577              16 x 577              1R1W
Bias cache                     1024 x 64 plus tag,   256 x 64 plus tag,    1
                               SECDED                SECDED
=============================  ====================  ====================  =====

A line RAM entry outside the data array holds 512 data bits, 64 check bits
and the poison bit (577 bits). Poison is the 65th data bit of granule 0,
whose code still has 8 check bits, so a flipped poison bit is corrected and
a double-bit error poisons the line. A write line buffer entry holds the
data and its check bits, the 64-bit byte mask and the poison bit, with 8
SECDED check bits over mask and poison (649 bits). The host memory line
buffer has one entry per host-memory tracker, laid out like the write line
buffer, and holds a host write until it is performed or a read's line until
its completion is taken. The snoop data buffer has one entry per snoop in
flight and holds forwarded data until a D2H data credit sends it. Arrays
over 4096 bits go through the RAM wrappers to the ASAP7 fakeram macros.
Smaller arrays, the pseudo-LRU bits and the bank line buffers (8 lines per
bank with byte masks, merged byte by byte) are flops.

Bank RAMs
---------

The bank testbench flips bits in the two bank RAMs and reads them back, so
their layouts are fixed here. The tag RAM (``u_tag_pipe.u_tag_ram`` in the
bank) has one row per set of the bank. Way *w* holds its codeword at bits
[w*43 +: 43] in the large build and [w*45 +: 45] in the small build. The
data RAM (``u_data.u_ram``) has one row per line, at set * ways + way, with
each granule's check bits placed above its data.

=============================  ===============  ===============
Field                          Large            Small
=============================  ===============  ===============
Tag word, bias                 bit 0            bit 0
Tag word, poison               bit 1            bit 1
Tag word, MESI state           [3:2]            [3:2]
Tag word, tag                  [35:4]           [37:4]
Tag word, check bits           [42:36]          [44:38]
Data row, granule *g* data     [72g +: 64]      [72g +: 64]
Data row, granule *g* check    [72g+64 +: 8]    [72g+64 +: 8]
=============================  ===============  ===============

The state is encoded I = 0, S = 1, E = 2, M = 3, and a bias bit of 1 means
device. An all-zero word has all-zero check bits, so it is a clean invalid
entry and a zero row is a clean row.

Bank handshakes
---------------

The bank and the shared units it talks to keep these timings:

===========================================  ==================================
Event                                        Timing
===========================================  ==================================
``vb_alloc`` after the grant is used         1 cycle (grant used at stage 5)
``vb_data`` after ``vb_alloc``               2 cycles
Receive pool note after the H2D data         3 cycles
Pool data after the pool read handshake      2 cycles
H2D response at its owner                    1 cycle after arrival
Bias lookup hit, answer after the handshake  3 cycles, at most 16 in flight
===========================================  ==================================

- The bank masks the victim-buffer grant it has used until the grant drops
  or names another entry, so one grant is never used twice. The victim
  buffer gives a bank a new dirty grant only once the bank's last dirty line
  is written into its RAM.
- A request parked on a victim entry is woken when the entry's address
  leaves ``vb_view_i``. The retire pulse is not used.
- Pool data, write data and bias answers are matched by line buffer index or
  by tag, so they may come at any latency and in any order.
- ``hbm_rsp_ready_o`` is tied to 1, because a fill's line buffer is reserved
  when its HBM read is issued.
- A poisoned bias table read still answers every lookup that waits on the
  word, and the word is not cached.

Budgets
-------

============================  ================================================  ========
Target                        Path                                              Cycles
============================  ================================================  ========
Idle read hit, first R beat   AR at 0, ingress split 1, crossbar 2, tag stages  11 of 12
                              3 to 7, data stages 8 and 9, return crossbar 10,
                              R register 11
Snoop response, idle          Snoop in 0, snoop engine 1, tag stages 2 to 6,    8 of 16
                              response arbiter 7, D2H register 8
============================  ================================================  ========

Snoops win the arbiter, the pipeline never stalls after stage 1, and the
response channel carries only snoop responses, which is what the 48-cycle
99th-percentile figure rests on. For bandwidth, 400 ns of host latency is
213 cycles and a tracker lives about 235 cycles from allocation to install,
so 256 trackers and 256 port read slots keep about one line per cycle in
flight. The 32-entry receive pool covers a credit loop of about 9 cycles plus
up to 28 cycles of GO lag at 0.85 line per cycle. The 85% figure needs
RdShared to be answered GO-S, so streaming reads evict silently and the
request channel carries only reads.

Each stage is budgeted at about 1.6 ns of logic at the slow corner. For that
reason the tracker and victim lookups have a stage of their own, the victim
way is chosen in stage 4, and the data SRAM read shares its stage only with
the syndrome (0.22 ns clock-to-output plus about 0.6 ns of XOR tree).

These are planning figures. No measurement has been made, and the measured
results will come from ``make test`` and ``make synth``.
