Registers
=========

The register block is an APB4 slave with a 12-bit byte address and 32-bit
data. Every transfer completes without wait states: PREADY is high in every
access phase. Address bits [1:0] are ignored, so a register answers at any
byte address inside its word. PPROT is ignored.

Write strobes are honoured per byte. A byte lane whose PSTRB bit is clear
keeps its old contents, and a write with no strobe bit set changes nothing.

A transfer ends with PSLVERR high in two cases:

- the address decodes to no register (reads then return 0),
- the transfer writes a read-only register (the write has no effect).

A write to reserved bits of a read-write register is not an error. Those bits
read as 0. Offsets that the map below does not list answer with PSLVERR.

All read-write registers are reset to 0 by the block reset.

Register map
------------

======  ======================  ======  ===========================================
Offset  Name                    Access  Reset
======  ======================  ======  ===========================================
0x000   ID                      RO      0x48444348
0x004   VERSION                 RO      0x00010000
0x008   BUILD                   RO      build dependent
0x00C   TRACKERS                RO      build dependent
0x010   CONTROL                 RW      0x00000000
0x014   STATUS                  RO      INIT_DONE as driven, other bits 0
0x020   DEVMEM_BASE_LO          RW      0x00000000
0x024   DEVMEM_BASE_HI          RW      0x00000000
0x028   DEVMEM_SIZE_LO          RW      0x00000000
0x02C   DEVMEM_SIZE_HI          RW      0x00000000
0x030   BIAS_TABLE_BASE_LO      RW      0x00000000
0x034   BIAS_TABLE_BASE_HI      RW      0x00000000
0x038   SCRUB_INTERVAL          RW      0x00000000
0x100   MAINT_CMD               RW      0x00000000
0x104   MAINT_STATUS            RW      0x00000000
0x108   MAINT_BASE_LO           RW      0x00000000
0x10C   MAINT_BASE_HI           RW      0x00000000
0x110   MAINT_SIZE_LO           RW      0x00000000
0x114   MAINT_SIZE_HI           RW      0x00000000
0x120   DONE_IRQ_ENABLE         RW      0x00000000
0x140   FLIP_ADDR_LO            RW      0x00000000
0x144   FLIP_ADDR_HI            RW      0x00000000
0x148   FLIP_CMD                WO      none, reads 0
0x14C   FLIP_STATUS             RW      0x00000000
0x180   ERR_STATUS              RW      0x00000000
0x184   ERR_IRQ_ENABLE          RW      0x00000000
0x188   ERR_COUNT_CORR          RW      0x00000000
0x18C   ERR_COUNT_UNCORR        RW      0x00000000
0x190   ERR_COUNT_FATAL         RW      0x00000000
0x194   ERR_COUNT_POISON        RW      0x00000000
0x1A0   ERR_FIRST_INFO          RW      0x00000000
0x1A4   ERR_FIRST_ADDR_LO       RO      0x00000000
0x1A8   ERR_FIRST_ADDR_HI       RO      0x00000000
0x1B0   ERR_LAST_INFO           RW      0x00000000
0x1B4   ERR_LAST_ADDR_LO        RO      0x00000000
0x1B8   ERR_LAST_ADDR_HI        RO      0x00000000
======  ======================  ======  ===========================================

Identification
--------------

ID reads 0x48444348 and VERSION reads 0x00010000 (version 1.0).

BUILD describes the cache geometry of the build.

=======  ======  =================================  ==========  ==========
Bits     Field   Meaning                            Large       Small
=======  ======  =================================  ==========  ==========
[7:0]    WAYS    ways per set                       16          8
[11:8]   BANKS   banks                              8           2
[15:12]  PORTS   accelerator ports                  4           2
[31:16]  SETS    sets in the whole cache            1024        256
=======  ======  =================================  ==========  ==========

The whole word reads 0x04004810 in the large build and 0x01002208 in the
small build.

TRACKERS gives the sizes of two tables.

=======  ======  =================================  ==========  ==========
Bits     Field   Meaning                            Large       Small
=======  ======  =================================  ==========  ==========
[15:0]   HOST    host trackers                      256         64
[31:16]  BIAS    bias cache entries                 1024        256
=======  ======  =================================  ==========  ==========

The whole word reads 0x04000100 in the large build and 0x01000040 in the
small build.

Control and status
------------------

CONTROL

=======  ========  ======  =====  =============================================
Bits     Field     Access  Reset  Meaning
=======  ========  ======  =====  =============================================
[0]      SCRUB_EN  RW      0      patrol scrubber enabled
[31:1]   reserved  RO      0
=======  ========  ======  =====  =============================================

The patrol scrubber runs while SCRUB_EN is 1 and SCRUB_INTERVAL is not 0.

STATUS

=======  ===========  ======  =====  ==========================================
Bits     Field        Access  Reset  Meaning
=======  ===========  ======  =====  ==========================================
[0]      INIT_DONE    RO      0      tag arrays initialized after reset
[1]      FATAL        RO      0      a fatal error was seen
[2]      CONTAINMENT  RO      0      containment asserted, equals FATAL
[31:3]   reserved     RO      0
=======  ===========  ======  =====  ==========================================

FATAL is set in the clock after any unit reports a fatal error and stays set
until the block is reset. Writes do not clear it. The containment output and
the fatal interrupt rise in the cycle the unit reports, one clock before
FATAL reads 1, and stay high with it.

Address windows
---------------

A 48-bit address is held in a pair of registers. The LO register holds
address bits [31:0] and the HI register holds address bits [47:32] in its bits
[15:0]. Bits below the granularity of the address read as 0 and ignore
writes, and HI bits [31:16] are reserved.

=================  ============  ================  ==============================
Pair               Granularity   LO writable bits  Meaning
=================  ============  ================  ==============================
DEVMEM_BASE        4 KiB page    [31:12]           first byte of device memory
DEVMEM_SIZE        4 KiB page    [31:12]           size of device memory in bytes
BIAS_TABLE_BASE    64-byte line  [31:6]            HBM address of the bias table
=================  ============  ================  ==============================

An address belongs to device memory when its page number is at least the base
page and below the limit page, where the limit is base plus size in pages.
The limit is held in a register that is loaded from the stored base and size,
so it changes one clock after they do. A window may end exactly at 2^48, and
then covers every page from the base to the top of the 48-bit address space.
Only a window that runs past the top wraps and matches nothing. Software must
program the window while no accelerator or host traffic is in flight, because
the four registers are written one at a time.

SCRUB_INTERVAL

=======  ========  ======  =====  =============================================
Bits     Field     Access  Reset  Meaning
=======  ========  ======  =====  =============================================
[31:0]   INTERVAL  RW      0      clocks between two patrol passes
=======  ========  ======  =====  =============================================

Maintenance
-----------

A maintenance command flushes (writes back and invalidates) or invalidates
every line of an address range, or of the whole cache. Writing MAINT_CMD
starts a command, with the range taken from MAINT_BASE and MAINT_SIZE as they
stand. A write of MAINT_CMD while MAINT_STATUS.BUSY is 1 ends with PSLVERR
and starts nothing.

MAINT_CMD

=======  ========  ======  =====  =============================================
Bits     Field     Access  Reset  Meaning
=======  ========  ======  =====  =============================================
[0]      INVAL     RW      0      1 invalidates, 0 flushes
[1]      WHOLE     RW      0      1 covers the whole cache and ignores the range
[31:2]   reserved  RO      0
=======  ========  ======  =====  =============================================

MAINT_STATUS

=======  ========  ======  =====  =============================================
Bits     Field     Access  Reset  Meaning
=======  ========  ======  =====  =============================================
[0]      BUSY      RO      0      a command is running
[1]      DONE      W1C     0      a command has finished since DONE was cleared
[31:2]   reserved  RO      0
=======  ========  ======  =====  =============================================

MAINT_BASE and MAINT_SIZE are address pairs of 64-byte granularity (LO bits
[31:6] and HI bits [15:0] writable). The range is every line from MAINT_BASE
up to, not including, MAINT_BASE + MAINT_SIZE. A size of 0 covers no line.
A range may end exactly at 2^48, and only a range that runs past the top of
the address space covers no line.

DONE_IRQ_ENABLE

=======  ========  ======  =====  =============================================
Bits     Field     Access  Reset  Meaning
=======  ========  ======  =====  =============================================
[0]      MAINT     RW      0      ``irq_done_o`` follows MAINT_STATUS.DONE
[1]      FLIP      RW      0      ``irq_done_o`` follows FLIP_STATUS.DONE
[31:2]   reserved  RO      0
=======  ========  ======  =====  =============================================

``irq_done_o`` is high while an enabled DONE bit is set.

Flip command queue
------------------

A write of FLIP_CMD pushes a flip of the page at FLIP_ADDR into the
eight-entry flip command queue. FLIP_ADDR is an address pair of 4 KiB
granularity (LO bits [31:12] and HI bits [15:0] writable). A write of
FLIP_CMD while the queue is full ends with PSLVERR and pushes nothing.

FLIP_CMD

=======  ========  ======  =====  =============================================
Bits     Field     Access  Reset  Meaning
=======  ========  ======  =====  =============================================
[0]      TO        WO      none   new bias: 1 device, 0 host
[31:1]   reserved  WO      none
=======  ========  ======  =====  =============================================

FLIP_STATUS

=========  ==========  ======  =====  ===========================================
Bits       Field       Access  Reset  Meaning
=========  ==========  ======  =====  ===========================================
[3:0]      LEVEL       RO      0      flips queued or running
[4]        FULL        RO      0      the queue holds eight flips
[5]        BUSY        RO      0      a flip is running
[8]        DONE        W1C     0      a flip has finished since DONE was cleared
[31:16]    COUNT       RO      0      flips finished since reset, modulo 2^16
=========  ==========  ======  =====  ===========================================

A running flip keeps its entry until it is finished, so LEVEL counts it
and FULL is set while one flip runs and seven wait. BUSY reads 0 for a
cycle between two queued flips. A flip is finished when
its Switch step has released the held requests
(see the interface specification, section Bias flips). COUNT and DONE change
in that cycle.

Error log
---------

Every error that the interface specification says is logged, and every
poisoned input, is an event with a class, a source, a unit number, an
address and a syndrome. An event sets the bit of its class in ERR_STATUS,
adds one to the counter of its class, and is recorded.

ERR_STATUS and ERR_IRQ_ENABLE

=======  ========  ======  =====  =============================================
Bits     Field     Access  Reset  Meaning
=======  ========  ======  =====  =============================================
[0]      CORR      W1C     0      a correctable error was logged
[1]      UNCORR    W1C     0      an uncorrectable error was logged
[2]      FATAL     W1C     0      a fatal error was logged
[3]      POISON    W1C     0      a poisoned input was logged
[31:4]   reserved  RO      0
=======  ========  ======  =====  =============================================

In ERR_IRQ_ENABLE the same bits are RW enables. ``irq_correctable_o`` is
high while ERR_STATUS.CORR and ERR_IRQ_ENABLE.CORR are both 1, and
``irq_uncorrectable_o`` while ERR_STATUS.UNCORR and ERR_IRQ_ENABLE.UNCORR
are. FATAL and POISON raise no interrupt of the log. ``irq_fatal_o`` follows
STATUS.FATAL.

The four counters ERR_COUNT_CORR, ERR_COUNT_UNCORR, ERR_COUNT_FATAL and
ERR_COUNT_POISON hold 16 bits in [15:0] and saturate at 0xFFFF. A write of
any value clears the counter. Events that arrive in the same cycle are all
counted.

ERR_FIRST_INFO and ERR_LAST_INFO

=========  =========  ======  =====  ===========================================
Bits       Field      Access  Reset  Meaning
=========  =========  ======  =====  ===========================================
[7:0]      SYNDROME   RO      0      syndrome, where the source has one
[11:8]     UNIT       RO      0      bank or port number, 0 for other sources
[19:16]    SOURCE     RO      0      source, table below
[25:24]    CLASS      RO      0      0 correctable, 1 uncorrectable, 2 fatal,
                                     3 poisoned input
[30]       OVERFLOW   RO      0      first record only: another event arrived
                                     while the record was valid
[31]       VALID      W1C     0      the record holds an event
=========  =========  ======  =====  ===========================================

The first record is written by an event that finds it not valid. The last
record is written by every event. Clearing VALID of a record clears its
OVERFLOW as well. When several events arrive in one cycle, every one of them
is counted, the first record (if not valid) takes one of them, the last
record takes another, and OVERFLOW is set. Which events the two records take
is not defined. ERR_FIRST_ADDR and ERR_LAST_ADDR hold a line address (LO
bits [31:6] and HI bits [15:0]). For TAG, DATA, WLB, HOST and HOSTMEM events
it is the physical line address of the access. For DMI events it is the HBM
address of the line's read or write on the AXI4 master. UNIT is the bank
number for TAG, DATA, RX_POOL and HBM events and the port number for ROB and
WLB events. SYNDROME is nonzero for an ECC event and holds its check-bit
syndrome, whose encoding this document does not fix. Where this paragraph
gives no value for a field of an event, the field is not defined.

=======  ================  ================================================
SOURCE   Name              Events
=======  ================  ================================================
0        TAG               tag array, by access or scrub
1        DATA              data array, by access or scrub
2        ROB               read reorder buffer of a port
3        WLB               write line buffer of a port, and poisoned AXI
                           writes
4        VICTIM            victim data, and HBM write errors of victims
5        RX_POOL           H2D receive pool, and poisoned H2D data
6        BIAS              bias cache entries
7        HBM               HBM read poison and error responses of fills
8        HOST              poisoned host memory port writes
9        SCRUB             reserved
10       BIAS_HBM          bias table reads and writes
11       SNOOP             snoop data buffer
12       HOSTMEM           host memory engine line buffer, and HBM errors
                           of host memory accesses
13       DMI               device memory interface return RAM and W queue
=======  ================  ================================================
