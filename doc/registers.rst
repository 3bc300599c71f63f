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
read as 0. Offsets from 0x100 up are kept for later units and answer with
PSLVERR until those units are added.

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

The block presents SCRUB_INTERVAL to the scrubber as 0 while SCRUB_EN is 0,
and an interval of 0 stops the patrol.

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
the fatal interrupt follow FATAL.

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
so it changes one clock after they do. The sum
is taken modulo 2^36 pages, so a window that runs past the top of the 48-bit
address space wraps and matches nothing. Software must program the window
while no accelerator or host traffic is in flight, because the four registers
are written one at a time.

SCRUB_INTERVAL holds the number of clocks between two patrol scrub passes.
