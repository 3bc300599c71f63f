Horntail-DCOH interface specification
=====================================

Horntail-DCOH is a coherent device cache that sits between the accelerator
clusters, the host CPU and the device's HBM. Accelerator clusters read and
write host memory and device memory through AXI4 ports. The host sees the
block as a caching agent on its coherence port, and reads and writes device
memory through the host memory port. Device memory is owned page by page,
either by the host (host bias) or by the device (device bias). Every line
carries a poison bit, so corrupted data always leaves the block marked.

This document specifies what is seen at the block's ports and registers. The
reference model and the tests are written from it alone, and where it and
the RTL disagree, this document decides which one is fixed. The rules that
formal properties and tests cite are collected and numbered in
`Protocol rules`_.

Conventions
-----------

- Every signal is sampled on the rising edge of ``clk_i``. "Cycle *t*" is the
  clock period that ends with edge *t*, and a transfer "in cycle *t*" means
  that its valid (and ready, where the channel has one) was high at edge *t*.
- Addresses are 48-bit physical byte addresses. A line is 64 bytes, and a
  line address is address bits [47:6] (42 bits). A page is 4 KiB.
- A line is carried as 512 bits. Byte *b* of the line (address offset *b*)
  is bits [8b+7:8b], and granule *g* is bits [64g+63:64g]. Bit *b* of a
  64-bit byte mask or strobe belongs to byte *b*.
- "Host memory" is every address outside the device memory window.
  "Device memory" is every address inside it. "Host-owned" lines are the
  lines of host memory and of host-bias pages of device memory.
- Reserved encodings are never sent by the block. An agent that sends one
  to the block breaks this specification, and the block's behaviour is then
  undefined.
- Where a rule says that an order is free, the reference model must accept
  every order, and tests must not depend on one.

Builds
~~~~~~

The block is built in one of two sizes, chosen by the top-level parameter
``BUILD``. The parameters that are seen at the ports are:

=============================================  ==========  ==========
Parameter                                      Large       Small
=============================================  ==========  ==========
Capacity, sets, ways                           1 MiB,      128 KiB,
                                               1024, 16    256, 8
Banks                                          8           2
Accelerator ports (P)                          4           2
Accelerator data width (D)                     512 bits    256 bits
AXI IDs per port                               16          16
Line reads, line writes outstanding per port   64, 32      64, 32
Host trackers                                  256         64
Dirty victims, clean-evict notices             16, 16      4, 4
Snoop credits (snoops in flight)               32          16
H2D data credits (receive pool entries)        32          16
H2D response credits                           8           8
Host-memory trackers                           64          16
Host-memory trackers kept for writes           16          4
Bias cache entries (64 pages each)             1024        256
=============================================  ==========  ==========

The host coherence port, the host memory port and the HBM master are 512
bits wide in both builds, so a line is one beat there.

Clock and reset
~~~~~~~~~~~~~~~

There is one clock, ``clk_i``, at 533 MHz (period 1876 ps), for the cache and
all of its ports. The link controller and the HBM controller deliver their
channels in this domain.

``rst_ni`` is the one reset, asynchronous and active low. It can be asserted
in any cycle. Its release is synchronized inside the block, so the block
leaves reset at most three cycles after ``rst_ni`` rises. The block is a
single reset domain, and the link controller and the HBM controller must be
reset together with it, because every credit and every outstanding
transaction of every port is lost. While the block is in reset, every valid,
ready and credit output is low. `Reset and initialization`_ gives the
sequence after reset.

Top-level ports
~~~~~~~~~~~~~~~

Widths use the build parameters: *P* ports, *D* data bits per accelerator
port. Accelerator port signals are packed arrays with one element per port
(``acc_arvalid_i[p]`` belongs to port *p*).

.. table:: Clock and reset

   ============  =====  =====  ==========================================
   Signal        Dir    Width  Description
   ============  =====  =====  ==========================================
   ``clk_i``     in     1      Clock, 533 MHz
   ``rst_ni``    in     1      Asynchronous reset, active low
   ============  =====  =====  ==========================================

.. table:: Accelerator ports, AXI4 slave, per port

   ===================  =====  ========  ===================================
   Signal               Dir    Width     Description
   ===================  =====  ========  ===================================
   ``acc_awvalid_i``    in     1         Write address valid
   ``acc_awready_o``    out    1         Write address ready
   ``acc_awid_i``       in     4         Write ID
   ``acc_awaddr_i``     in     48        Write start address
   ``acc_awlen_i``      in     8         Beats minus one
   ``acc_awsize_i``     in     3         Bytes per beat, log2
   ``acc_awburst_i``    in     2         FIXED 0, INCR 1, WRAP 2
   ``acc_awlock_i``     in     1         Exclusive, ignored
   ``acc_awcache_i``    in     4         Ignored
   ``acc_awprot_i``     in     3         Ignored
   ``acc_awqos_i``      in     4         Ignored
   ``acc_wvalid_i``     in     1         Write data valid
   ``acc_wready_o``     out    1         Write data ready
   ``acc_wdata_i``      in     D         Write data
   ``acc_wstrb_i``      in     D/8       Byte strobes
   ``acc_wlast_i``      in     1         Last beat of the burst
   ``acc_wuser_i``      in     D/64      Poison, one bit per 64-bit granule
   ``acc_bvalid_o``     out    1         Write response valid
   ``acc_bready_i``     in     1         Write response ready
   ``acc_bid_o``        out    4         Write response ID
   ``acc_bresp_o``      out    2         Always OKAY
   ``acc_arvalid_i``    in     1         Read address valid
   ``acc_arready_o``    out    1         Read address ready
   ``acc_arid_i``       in     4         Read ID
   ``acc_araddr_i``     in     48        Read start address
   ``acc_arlen_i``      in     8         Beats minus one
   ``acc_arsize_i``     in     3         Bytes per beat, log2
   ``acc_arburst_i``    in     2         FIXED 0, INCR 1, WRAP 2
   ``acc_arlock_i``     in     1         Exclusive, ignored
   ``acc_arcache_i``    in     4         Bits [3:2] clear: no-allocate read
   ``acc_arprot_i``     in     3         Ignored
   ``acc_arqos_i``      in     4         Ignored
   ``acc_rvalid_o``     out    1         Read data valid
   ``acc_rready_i``     in     1         Read data ready
   ``acc_rid_o``        out    4         Read ID
   ``acc_rdata_o``      out    D         Read data
   ``acc_rresp_o``      out    2         OKAY, or SLVERR for a poisoned line
   ``acc_rlast_o``      out    1         Last beat of the burst
   ``acc_ruser_o``      out    D/64      Poison, one bit per 64-bit granule
   ===================  =====  ========  ===================================

.. table:: Host coherence port, device to host

   ============================  =====  =====  ==============================
   Signal                        Dir    Width  Description
   ============================  =====  =====  ==============================
   ``host_d2h_req_valid_o``      out    1      Request, one cycle
   ``host_d2h_req_op_o``         out    3      Request opcode
   ``host_d2h_req_tag_o``        out    9      Device request tag
   ``host_d2h_req_addr_o``       out    42     Line address
   ``host_d2h_req_credit_i``     in     1      One request credit per pulse
   ``host_d2h_rsp_valid_o``      out    1      Snoop response, one cycle
   ``host_d2h_rsp_op_o``         out    3      Snoop response opcode
   ``host_d2h_rsp_tag_o``        out    8      Snoop tag
   ``host_d2h_rsp_credit_i``     in     1      One response credit per pulse
   ``host_d2h_data_valid_o``     out    1      Data, one cycle
   ``host_d2h_data_kind_o``      out    1      EVICT 0, SNOOP 1
   ``host_d2h_data_tag_o``       out    9      Victim tag or snoop tag
   ``host_d2h_data_poison_o``    out    1      Line is poisoned
   ``host_d2h_data_data_o``      out    512    Line data
   ``host_d2h_data_credit_i``    in     1      One data credit per pulse
   ============================  =====  =====  ==============================

.. table:: Host coherence port, host to device

   ============================  =====  =====  ==============================
   Signal                        Dir    Width  Description
   ============================  =====  =====  ==============================
   ``host_h2d_snp_valid_i``      in     1      Snoop, one cycle
   ``host_h2d_snp_op_i``         in     2      Snoop opcode
   ``host_h2d_snp_tag_i``        in     8      Snoop tag, chosen by the host
   ``host_h2d_snp_addr_i``       in     42     Line address
   ``host_h2d_snp_credit_o``     out    1      One snoop credit per pulse
   ``host_h2d_rsp_valid_i``      in     1      Response, one cycle
   ``host_h2d_rsp_op_i``         in     3      Response opcode
   ``host_h2d_rsp_tag_i``        in     9      Device request tag
   ``host_h2d_rsp_credit_o``     out    1      One response credit per pulse
   ``host_h2d_data_valid_i``     in     1      Data, one cycle
   ``host_h2d_data_tag_i``       in     9      Device request tag
   ``host_h2d_data_poison_i``    in     1      Line is poisoned
   ``host_h2d_data_data_i``      in     512    Line data
   ``host_h2d_data_credit_o``    out    1      One data credit per pulse
   ============================  =====  =====  ==============================

.. table:: Host memory port

   =========================  =====  =====  ==================================
   Signal                     Dir    Width  Description
   =========================  =====  =====  ==================================
   ``hm_rd_req_valid_i``      in     1      Read request valid
   ``hm_rd_req_ready_o``      out    1      Read request ready
   ``hm_rd_req_tag_i``        in     8      Read tag
   ``hm_rd_req_addr_i``       in     42     Line address
   ``hm_wr_req_valid_i``      in     1      Write request valid
   ``hm_wr_req_ready_o``      out    1      Write request ready
   ``hm_wr_req_tag_i``        in     8      Write tag
   ``hm_wr_req_addr_i``       in     42     Line address
   ``hm_wr_req_poison_i``     in     1      Write data is poisoned
   ``hm_wr_req_mask_i``       in     64     Byte mask
   ``hm_wr_req_data_i``       in     512    Write data
   ``hm_rd_cpl_valid_o``      out    1      Read completion valid
   ``hm_rd_cpl_ready_i``      in     1      Read completion ready
   ``hm_rd_cpl_tag_o``        out    8      Read tag
   ``hm_rd_cpl_keep_o``       out    1      Host may keep a copy
   ``hm_rd_cpl_poison_o``     out    1      Line is poisoned
   ``hm_rd_cpl_data_o``       out    512    Line data
   ``hm_wr_cpl_valid_o``      out    1      Write completion valid
   ``hm_wr_cpl_ready_i``      in     1      Write completion ready
   ``hm_wr_cpl_tag_o``        out    8      Write tag
   ``hm_wr_cpl_error_o``      out    1      HBM answered the write with an
                                            error
   =========================  =====  =====  ==================================

.. table:: Device memory, AXI4 master to the HBM controller

   ===================  =====  =====  ========================================
   Signal               Dir    Width  Description
   ===================  =====  =====  ========================================
   ``hbm_awvalid_o``    out    1      Write address valid
   ``hbm_awready_i``    in     1      Write address ready
   ``hbm_awid_o``       out    10     {client[1:0], local[7:0]}
   ``hbm_awaddr_o``     out    48     HBM byte address, 64-byte aligned
   ``hbm_awlen_o``      out    8      Always 0
   ``hbm_awsize_o``     out    3      Always 6
   ``hbm_awburst_o``    out    2      Always INCR
   ``hbm_wvalid_o``     out    1      Write data valid
   ``hbm_wready_i``     in     1      Write data ready
   ``hbm_wdata_o``      out    512    Line data
   ``hbm_wstrb_o``      out    64     Byte strobes
   ``hbm_wlast_o``      out    1      Always 1
   ``hbm_wuser_o``      out    8      Poison, the line's poison on every bit
   ``hbm_bvalid_i``     in     1      Write response valid
   ``hbm_bready_o``     out    1      Write response ready
   ``hbm_bid_i``        in     10     Write response ID
   ``hbm_bresp_i``      in     2      Write response
   ``hbm_arvalid_o``    out    1      Read address valid
   ``hbm_arready_i``    in     1      Read address ready
   ``hbm_arid_o``       out    10     {client[1:0], local[7:0]}
   ``hbm_araddr_o``     out    48     HBM byte address, 64-byte aligned
   ``hbm_arlen_o``      out    8      Always 0
   ``hbm_arsize_o``     out    3      Always 6
   ``hbm_arburst_o``    out    2      Always INCR
   ``hbm_rvalid_i``     in     1      Read data valid
   ``hbm_rready_o``     out    1      Read data ready
   ``hbm_rid_i``        in     10     Read ID
   ``hbm_rdata_i``      in     512    Line data
   ``hbm_rresp_i``      in     2      Read response
   ``hbm_rlast_i``      in     1      Expected 1
   ``hbm_ruser_i``      in     8      Poison, one bit per 64-bit granule
   ===================  =====  =====  ========================================

.. table:: Registers, APB4 slave

   ===================  =====  =====  ========================================
   Signal               Dir    Width  Description
   ===================  =====  =====  ========================================
   ``apb_psel_i``       in     1      Select
   ``apb_penable_i``    in     1      Access phase
   ``apb_pwrite_i``     in     1      Write
   ``apb_paddr_i``      in     12     Byte address
   ``apb_pwdata_i``     in     32     Write data
   ``apb_pstrb_i``      in     4      Write byte strobes
   ``apb_pprot_i``      in     3      Ignored
   ``apb_prdata_o``     out    32     Read data
   ``apb_pready_o``     out    1      Ready
   ``apb_pslverr_o``    out    1      Error
   ===================  =====  =====  ========================================

.. table:: Interrupts and containment, level, active high

   =========================  =====  =====  ====================================
   Signal                     Dir    Width  Description
   =========================  =====  =====  ====================================
   ``irq_correctable_o``      out    1      Correctable error logged
   ``irq_uncorrectable_o``    out    1      Uncorrectable error logged
   ``irq_fatal_o``            out    1      STATUS.FATAL is set
   ``irq_done_o``             out    1      Maintenance or flip finished
   ``containment_o``          out    1      Fatal containment, to the link
   =========================  =====  =====  ====================================

Accelerator ports
-----------------

Each accelerator port is an AXI4 slave with 16 IDs. The large build has four
512-bit ports, and the small build has two 256-bit ports. A burst is split
into line operations, and each line operation is looked up in the cache and
performed on one line as a whole. Consecutive beats of one burst that fall
in the same line form one line operation. Because an AXI4 beat never crosses
its own size-aligned container, every beat lies inside exactly one line.

Supported transfers
~~~~~~~~~~~~~~~~~~~

- INCR, WRAP and FIXED bursts of 1 to 256 beats.
- Narrow transfers (AxSIZE below the data width) and unaligned start
  addresses, as AXI4 defines them.
- AxBURST = 3 (reserved) is performed as INCR.
- AxLOCK is ignored. Exclusive accesses are not supported, so an exclusive
  read or write is performed as a normal one and answered OKAY, which AXI4
  defines as exclusive failure for a read. An exclusive write updates memory.
- AxPROT, AxQOS and AWCACHE are ignored. ARCACHE[3:2] = 0 marks a
  no-allocate read. Any other ARCACHE value allocates.

The master must keep to AXI4: no INCR burst crosses a 4 KiB boundary, a WRAP
burst has 2, 4, 8 or 16 beats and an aligned start, AxSIZE never exceeds
the data width, and WLAST marks the last beat. The block does not check
these.

Reads
~~~~~

- R data of one ID is returned in AR order. Data of different IDs can
  interleave, but only at line boundaries, so the beats of one line of one
  burst are returned without a beat of another burst between them.
- A line that is not poisoned returns RRESP = OKAY and RUSER = 0 on each of
  its beats.
- A poisoned line returns RRESP = SLVERR and every RUSER bit set on each of
  its beats. Other lines of the same burst are not affected.
- EXOKAY and DECERR are never returned.
- Byte lanes of a narrow or unaligned beat outside the bytes it transfers
  carry unspecified values.
- A read returns the whole line as it stood at one point in time. A burst
  over several lines is not atomic as a whole.
- A read line operation is performed when its data has been read from the
  cache or from memory. Its R beats can leave much later.
- A no-allocate read that hits is served from the cache. A no-allocate read
  of host memory that misses is fetched with RdCurr and not installed. A
  no-allocate read of device memory is performed as an allocating read.

Writes
~~~~~~

- A line operation writes the bytes whose strobes are set. It is a
  full-line write when the strobes of its beats cover all 64 bytes of the
  line.
- A line is poisoned by a write when any WUSER bit is set on any beat of the
  burst that falls in that line, whatever the strobes of that beat.
- The two visits of a WRAP burst to its first line are two line operations,
  performed in burst order, and a WUSER bit on either is one poisoned-input
  event.
- A partial write leaves a poisoned line poisoned. A full-line write
  without poison clears the poison of the line.
- B is sent after every line of the burst has been performed, in AW order
  per ID. BRESP is always OKAY, also for poisoned writes and under
  containment.
- A line operation is performed when every later read of the line, from any
  port or from the host, sees it.
- A line write is issued into the cache only when every W beat that falls
  in the line has been received. Until then it holds no resource that
  another port's operation or a host access can need.

Order at one port
~~~~~~~~~~~~~~~~~

Line operations of one port to one line are performed in the order of their
AR and AW handshakes. In particular:

- A read whose AR handshake is in a later cycle than the AW handshake of a
  write from the same port returns the write's data for every line the two
  share. The read waits for the write's W beats, so the master must send the
  W data of a write without waiting for R data of a later read.
- A read whose AR handshake is in an earlier cycle than such an AW handshake
  does not see the write.
- Two writes from one port to one line are performed in AW handshake order.
- When AR and AW handshakes of one port fall in the same cycle, the write is
  ordered first.

Line operations of different ports to one line are performed in a free
order, but each one is atomic. A read that starts (AR handshake) after the B
handshake of a write from another port sees that write.

Flow control
~~~~~~~~~~~~

Each port keeps at most 64 line reads and 32 line writes outstanding in the
cache. A burst longer than that is accepted and issued line by line as slots
free. AWREADY, WREADY and ARREADY can be low in any cycle, and are low until
STATUS.INIT_DONE is set. RREADY and BREADY can be held low by the master for
any time. This stalls the port's own responses and, once its slots are full,
its own requests, but never another port or the host.

Host coherence port
-------------------

The host coherence port joins the block to the host's home agent through the
link controller. It has six channels:

- Device to host (D2H): requests, snoop responses and data.
- Host to device (H2D): snoops, responses to device requests, and data.

Every message takes one cycle on its channel, with valid high for that cycle
and no ready. At most one message is sent on a channel per cycle. The
sender of a message must hold a credit of that channel, and a credit is
given by a one-cycle pulse on the channel's credit signal, one credit per
pulse.

Messages
~~~~~~~~

.. table:: D2H requests (``host_d2h_req_op_o``)

   ====  ===============  ===============================  ====================
   Code  Name             Sent for                         Host answer
   ====  ===============  ===============================  ====================
   0     RdShared         Allocating read miss of host     GO-S or GO-E, and
                          memory                           one data message
   1     RdOwn            Write to a host-memory line      GO-E or GO-M, and
                          held in I or S                   one data message
   2     RdCurr           No-allocate read miss of host    GO-I and one data
                          memory                           message
   3     RdOwnNoData      Read or write miss of a          GO-E, no data
                          host-bias device line, and
                          step 4 of a host-to-device flip
   4     CleanEvict       An E line of host-owned memory   GO-I
                          leaves the cache
   5     DirtyEvict       An M line of host-owned memory   WritePull or
                          leaves the cache                 WritePullDrop
   6, 7  Reserved
   ====  ===============  ===============================  ====================

.. table:: H2D responses (``host_h2d_rsp_op_i``)

   ====  ===============  =====================================================
   Code  Name             Meaning
   ====  ===============  =====================================================
   0     GO-I             RdCurr is ordered, or a CleanEvict is complete
   1     GO-S             Line may be kept in S
   2     GO-E             Line is owned clean
   3     GO-M             Line is owned and dirty with respect to memory
   4     WritePull        Send the DirtyEvict data
   5     WritePullDrop    The eviction is complete, send no data
   6, 7  Reserved
   ====  ===============  =====================================================

.. table:: H2D snoops (``host_h2d_snp_op_i``)

   ====  ===============  =====================================================
   Code  Name             Meaning
   ====  ===============  =====================================================
   0     SnpData          Host wants a copy, the device may keep S
   1     SnpInv           Host wants the line, the device must invalidate
   2     SnpCur           Host wants current data, the device state is kept
   3     Reserved
   ====  ===============  =====================================================

.. table:: D2H snoop responses (``host_d2h_rsp_op_o``)

   ====  ===============  =====================================================
   Code  Name             Meaning
   ====  ===============  =====================================================
   0     RspIHitI         Line not held, now I
   1     RspIHitSE        Line was S or E, now I, no data
   2     RspSHitSE        Line was S or E, now S, no data
   3     RspIFwdM         Line was M, now I, data follows
   4     RspSFwdM         Not sent by this device
   5     RspVHitV         Line was S or E and is kept, no data
   6     RspVFwdV         Line was M and is kept in M, data follows
   7     Reserved
   ====  ===============  =====================================================

D2H data (``host_d2h_data_kind_o``) is either EVICT (0), the data of a
DirtyEvict sent after WritePull, tagged with the victim tag, or SNOOP (1),
the data of a snoop response that forwards data, tagged with the snoop tag
zero-extended to 9 bits. H2D data carries no kind. It always carries the
data of a RdShared, RdOwn or RdCurr and is tagged with the request tag.

Tags
~~~~

A device request tag has 9 bits. It is treated by the host as an opaque
value, returned on the response and data of that request, but its format is
fixed so that tests can name the source:

- A tracker tag is {0, bank[2:0], index[4:0]}. It is used by RdShared,
  RdOwn, RdCurr and RdOwnNoData. The small build uses banks 0 and 1 only.
- A victim tag is {1, 000, index[4:0]}. It is used by CleanEvict and
  DirtyEvict. Dirty victims use indices from 0 (0 to 15 large, 0 to 3
  small), and clean-evict notices use indices from 16 (16 to 31 large, 16 to
  19 small).

A tag is in use from its request until the host's last message for it
(the GO or data that completes a read, or the answer to an eviction) has been received and, for WritePull, the evict data has been
sent. The device never has two requests outstanding with one tag.

Snoop tags are the host's own 8-bit tags. The host must not reuse a snoop
tag until it has received the snoop's response and, where the response
forwards data, its data.

Credits
~~~~~~~

The device keeps one credit counter for each D2H channel. The counters start
at zero after reset, each credit pulse adds one, and each message sent takes
one. The device never sends a message on a channel whose counter is zero.
The host gives D2H credits at any rate and at any time, but must never give
more than 255 credits that the device has not used on one channel.

The host keeps one credit counter for each H2D channel, starting at zero
after reset. After STATUS.INIT_DONE is set, the device returns its initial
credits one per cycle per channel:

==================  =====  =====  =============================================
H2D channel         Large  Small  A credit is returned when
==================  =====  =====  =============================================
Snoop               32     16     The snoop has sent its response and, where it
                                  forwards data, its data
Response            8      8      The response has been passed to its owner,
                                  one cycle after it arrives
Data                32     16     The receive pool entry holding the data is
                                  freed
==================  =====  =====  =============================================

The block accepts every H2D message that arrives with a credit in hand. The
host must never send without one.

Snoop and response credits are never shared with requests. D2H data credits
are shared by EVICT and SNOOP data.

Read requests
~~~~~~~~~~~~~

A read request (RdShared, RdOwn, RdCurr) is answered by exactly one GO and
exactly one data message, in either order and at any distance from each
other. A RdOwnNoData is answered by exactly one GO and no data. The GO
permitted for each request is given in the request table, and any other GO
is a host error.

The tracker that sent the request completes when it has both its GO and its
data, or for RdOwnNoData when it has its GO and the HBM read that follows.
The line is then installed in the state given by the GO:

==================  ==========  ================================================
Request             GO          Result in the cache
==================  ==========  ================================================
RdShared            GO-S        S
RdShared            GO-E        E
RdOwn               GO-E, GO-M  M, with the write merged into the host data
RdCurr              GO-I        Nothing installed, data returned to the port
RdOwnNoData, read   GO-E        E, data read from HBM after the GO
RdOwnNoData, write  GO-E        M, write merged into HBM data read after the
                                GO (no HBM read for a full-line write)
RdOwnNoData, flip   GO-E        Nothing installed
==================  ==========  ================================================

A poisoned H2D data message installs the line poisoned.

The device sends a read request for a line only when the line is not held in
a state that serves the access, no other request or eviction of the line is
outstanding, and no victim entry of the line is waiting to retire.

A write to an S line sends RdOwn for host memory and RdOwnNoData for a
host-bias device line. The write is merged into the H2D data of the RdOwn,
or into HBM data read after the GO-E of the RdOwnNoData, and the old S copy
is never reused. A snoop that arrived before the GO may have invalidated
that copy, and the host may have written the line since.

Evictions
~~~~~~~~~

A line of host-owned memory leaves the cache as follows:

- S is dropped without a message.
- E sends CleanEvict. The host answers GO-I.
- M sends DirtyEvict. The host answers WritePull, and the device then sends
  the line as EVICT data with the line's poison, or the host answers
  WritePullDrop and no data is sent.

The victim entry is retired when the host's answer has been received and,
for WritePull, the data has been sent. Until then no request for the line is
sent.

Device-bias lines never cause a message on this port.

Snoops
~~~~~~

A snoop is answered with exactly one response, and with one SNOOP data
message when the response forwards data (RspIFwdM, RspVFwdV). The
response and data are sent in either order. The answer depends on where the
line is held in the device:

============================  ===================  ===================  ===================
Line in the device            SnpData              SnpInv               SnpCur
============================  ===================  ===================  ===================
Not held, or device bias      RspIHitI             RspIHitI             RspIHitI
S                             RspSHitSE, to S      RspIHitSE, to I      RspVHitV, stays S
E                             RspSHitSE, to S      RspIHitSE, to I      RspVHitV, stays E
M                             RspIFwdM, to I       RspIFwdM, to I       RspVFwdV, stays M
Dirty victim, not forwarded   RspIFwdM, forwarded  RspIFwdM, forwarded  RspVFwdV, unchanged
Dirty victim, forwarded       RspIHitI             RspIHitI             RspIHitI
Clean-evict notice            RspIHitI             RspIHitI             RspIHitI
============================  ===================  ===================  ===================

A dirty victim is a DirtyEvict entry whose data has not been sent as EVICT
data. When it answers SnpData or SnpInv with RspIFwdM it becomes forwarded,
and it still waits for the host's answer to its DirtyEvict, which must then
be WritePullDrop.

SnpData takes an M line away from the device (RspIFwdM) rather than leaving
it shared, so RspSFwdM is never sent.

Snoops that meet a device request of the same line are resolved as follows:

- The tracker has sent its request and has no GO: the snoop acts on the
  current state of the line in the cache, whether or not the data has
  arrived.
- The tracker has received GO-S, GO-E or GO-M and has not installed the line:
  the snoop waits until the install, then acts on the installed line. For a
  write miss the install already contains the write. This includes a
  RdOwnNoData tracker that holds GO-E and is still waiting for its HBM read.
- The tracker has received GO-I (RdCurr): the snoop acts on the current state
  of the line, which is I.
- The tracker is a flip's RdOwnNoData, which installs nothing: it stops
  matching lookups when its GO-E arrives, and the snoop acts on the line as
  the cache holds it. Flush has already removed the line, so the answer is
  RspIHitI.
- The line is locked for a write to an E or M line: the snoop waits until the
  write has been performed, then acts on the line. If the write gives up its
  lock to replay after an uncorrectable data error, the snoop acts on the
  line as it then stands.
- A GO is presented in the same cycle as, or in an earlier cycle than, a
  snoop of the same line: the snoop is handled after the GO. A snoop
  presented in an earlier cycle than the GO is handled before it.

The host must therefore never let a snoop of a line overtake an H2D response
(a GO, WritePull or WritePullDrop) that it sent earlier for the same line.
The H2D channels are not ordered against each other, and a snoop that
overtakes the GO of a RdOwn would be answered RspIHitI from the old state.
The device would then install the line in M while the host reads stale
memory.

A snoop of a line whose stored bias is device, or whose only trace in the
device is a clean-evict notice, is answered RspIHitI and changes nothing in
the device. The host answers such a CleanEvict with GO-I even though its
record already shows the line as not held.

A snoop never waits for a D2H request credit, an H2D message other than
those named above, or an accelerator port.

A snoop that waits for an install or a write is answered within 64 cycles
of the install or write, given D2H response and data credits. A snoop that
waits for nothing is answered within 16 cycles of its arrival when the
block is idle, given credits. Snoops of other lines never wait behind a
waiting snoop.

The host's duties
~~~~~~~~~~~~~~~~~

The host (the link controller and the home agent behind it, a testbench
model here) must:

- Send an H2D message only with a credit of its channel, at most one per
  channel per cycle.
- Give its first D2H credit no earlier than the cycle after it receives the
  first H2D credit pulse of any channel, and from then on give D2H credits
  without waiting for any device message. The block leaves reset a few
  cycles after ``rst_ni`` rises, and a credit pulse before then is lost.
- Once it has sent the GO of a request, send the request's data without
  waiting for a snoop response or a D2H credit. A snoop that meets the GO
  waits for that data, as described in `Snoops`_.
- Answer every request exactly as the request table allows.
- Keep at most one snoop per line in flight, and use a snoop tag once until
  its answer is complete.
- Never deliver a snoop of a line ahead of a GO, WritePull or WritePullDrop
  that it sent earlier for that line.
- Before sending GO-E for a RdOwnNoData, remove the line from every host
  cache, write any dirty copy to device memory over the host memory port,
  and receive that write's completion.
- Access a host-bias device line over the host memory port only when its own
  record shows that the device holds no E or M copy of the line.
- Handle one transaction per line at a time. The host does not act on a
  device request or eviction of a line while a snoop of that line is
  outstanding, and does not snoop a line while it waits for the EVICT data
  of that line. Its own host memory port access of a line counts as a
  transaction until the access's completion has been received.
- Answer a CleanEvict with GO-I and a RdOwnNoData with GO-E whatever its
  record of the line shows. A CleanEvict can cross a snoop that the device
  has already answered with RspIHitI, and a device-bias line leaves the
  cache without a message, so the record can be stale in both cases.
- Answer a DirtyEvict with WritePull while its record shows the device as
  owner of the line, and with WritePullDrop once it has received RspIFwdM
  for the line since the device became owner. A WritePull to a forwarded
  dirty victim is a host error.
- Send GO and data only for a tag that has a request outstanding.
- Keep no copy of a line from a host memory read completion with keep = 0.
- Never hold an H2D response back for want of an H2D data credit. The
  receive pool can be full of data that waits for its GO, and that data
  leaves only when the GO arrives.
- Process D2H messages and host memory completions in the cycle order in
  which the block presents them.

The host may hold the H2D response or data of a device request or eviction
until its own open host memory port accesses have completed, as a link
controller with ordered queues does. The block never lets a host memory port
access wait for a tracker, victim entry or line buffer that waits for the
host (BI-E-10).

Device memory (HBM master)
--------------------------

Device memory is reached through one AXI4 master to the HBM controller. HBM
addresses are device memory offsets, so the address of a line of device
memory at physical address *A* is *A* - DEVMEM_BASE. The bias table lies in
the same address space at BIAS_TABLE_BASE.

Every transaction is one 64-byte beat: AxLEN = 0, AxSIZE = 6, AxBURST =
INCR, WLAST = 1, and a 64-byte aligned address. The block may present the W
beat of a write before, with or after its AW, as AXI4 allows.

IDs
~~~

The ID is {client[1:0], local[7:0]}. The block never has two transactions
with one ID outstanding on one channel, and the slave may return responses
of different IDs in any order.

======  ==================  =====================  ===========================
Client  Name                Reads                  Writes
======  ==================  =====================  ===========================
0       Bank fill           Line fills of device   Never
                            memory, local ID is
                            the tracker ID
1       Victim              Never                  Device-bias dirty victims,
                                                   local ID is the victim
                                                   index
2       Bias                Bias table lines,      Bias table words
                            local ID is the read
                            slot (0 to 3)
3       Host memory engine  Host memory port       Host memory port writes,
                            reads, local ID is     merged with a cached M
                            the host-memory        line or not, local ID is
                            tracker                the host-memory tracker

======  ==================  =====================  ===========================

Reads and writes
~~~~~~~~~~~~~~~~

- A line read is answered by one R beat with RLAST = 1. A beat with any
  RUSER bit set, or RRESP = SLVERR or DECERR, makes the line poisoned.
- A write carries WUSER with the line's poison on every bit. A line written
  from the cache has every strobe set. A host memory port write that is not
  merged with a cached line carries the host's byte mask as strobes.
- A bias table word is written with the 8 strobes of its word only.
- A write answered by SLVERR or DECERR is treated as done, and is reported as
  an uncorrectable error. For the bias table it is fatal.
- RREADY and BREADY can be low in any cycle.

The HBM controller, and the model that stands for it in the testbench, keeps
one poison bit per line. A write with WUSER set poisons the line, a write
with every strobe set and WUSER clear clears it, and any other write leaves
it. A read of a poisoned line returns every RUSER bit set. The model's
latency is programmable, and it can answer a read with poison or an error
response.

Host memory port
----------------

The host memory port carries the host's reads and writes of device memory.
Reads and writes use separate request channels and separate completion
channels, so writes never wait behind reads. Every channel is valid/ready:
the sender raises valid independently of ready and holds the payload stable
until the handshake. Requests are accepted in their own order per channel,
and completions can return in any order.

Tags are chosen by the host. Read tags and write tags are separate spaces,
and the host must not reuse a tag on a channel until its completion has been
received.

Reads
~~~~~

A read request names one line. Its completion carries the whole line, its
poison and the keep flag:

=================================  ================  =====  ==================
Line                               Data              keep   poison
=================================  ================  =====  ==================
Host-bias page                     HBM               1      From HBM
Device-bias page, cached in M      The cached line   0      The cached line's
Device-bias page, otherwise        HBM               0      From HBM
Outside the device memory window   All zero          0      1
=================================  ================  =====  ==================

A read of a device-bias line is a self-snoop. It passes through the line's
bank and leaves the cached line in its state. keep = 1 tells the host that
it may keep a copy, and is given only for host-bias lines. The host must not
keep a copy of a line whose completion has keep = 0. A read of a page whose
flip to device bias has started is answered with keep = 0 (see
`Bias flips`_).

Unless the line is M, the HBM read of a device-bias line is issued after the
self-snoop and is not ordered against device writes that follow the
self-snoop. The read can therefore return data older than a device write
whose B handshake precedes the read's completion. A device-bias fill of the
line that is in flight at the self-snoop is ordered first, and the
self-snoop acts on the installed line.

Writes
~~~~~~

A write request names one line and carries a 64-bit byte mask, the data and
a poison bit. The mask bytes are written, and a set poison bit poisons the
line whatever the mask. The completion is sent only after HBM has
acknowledged the write, so a later read or a device fill of the line sees
it.

- Host-bias line: the write goes to HBM with the mask as strobes.
- Device-bias line: a self-snoop invalidates the cached line. A modified line
  is merged under the mask (host bytes over cached bytes) and written to HBM
  with every strobe set, poisoned if the host write is poisoned, or the
  cached line is poisoned and the mask does not cover all 64 bytes.
  Otherwise the write goes to HBM with the mask as strobes.
- Outside the device memory window: nothing is written, and the completion
  is sent.

A device request of the line that arrives while a host write to it is in
progress waits until HBM has acknowledged the write.

A write completion carries ``hm_wr_cpl_error_o`` = 1 when HBM answered the
write with SLVERR or DECERR. The write is then treated as done, and the
error is logged as uncorrectable. A write outside the device memory window
completes with the error bit clear.

Order and flow control
~~~~~~~~~~~~~~~~~~~~~~

Host accesses to one line are performed in handshake order. When a read and
a write of one line are accepted in the same cycle, the write is ordered
first. A read returns the line with every write accepted before it.

The block has 64 host-memory trackers (16 small), and a quarter of them (16,
small 4) are kept for writes, so reads can hold at most 48 (12 small). A
request is accepted only when a tracker is free for it. Both ready signals
are low until STATUS.INIT_DONE is set. Completions wait for their ready for
as long as the host holds it low, and a held read completion never stops a
write from completing.

Coherence and line states
-------------------------

Device memory window and bias
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Device memory is the window from DEVMEM_BASE up to, not including,
DEVMEM_BASE + DEVMEM_SIZE. Both are byte values and multiples of 4 KiB. A size of
zero leaves no device memory, and every address is then host memory. The
window must lie below 2^48.

Each 4 KiB page of device memory has a bias bit in the bias table in HBM:

- The page index is (*A* - DEVMEM_BASE) / 4096 for a physical address *A*
  in the window.
- The bit of page *n* is bit (*n* mod 64) of the 64-bit word at HBM address
  BIAS_TABLE_BASE + 8 * (*n* / 64), little endian.
- 1 is device bias and 0 is host bias.

Software writes the table into HBM before the first access to device memory.
The table must lie outside HBM addresses 0 to DEVMEM_SIZE - 1, so that no
device memory line aliases it. After that only bias flips change it. The
block reads the table through a bias cache of 64-bit words (1024 words,
small 256), so a change made behind the block's back is never seen.

DEVMEM_BASE, DEVMEM_SIZE and BIAS_TABLE_BASE are written after reset and
before the first accelerator or host memory port access. They must not be
changed while any access is in flight or any line of device memory is
cached.

Who is home
~~~~~~~~~~~

Host memory and host-bias device memory have the host as home. The device
caches their lines under the host's control, by the messages of the host
coherence port. Device-bias device memory has the device as home. The device
caches those lines without any message, and the host reaches them only over
the host memory port, which looks in the cache first.

=================================  ====================  ====================  ====================
Access                             Host memory           Host-bias device      Device-bias device
                                                         line                  line
=================================  ====================  ====================  ====================
Accelerator read miss              RdShared, install S   RdOwnNoData, GO-E,    HBM read, install E
                                   (E on GO-E)           HBM read, install E
Accelerator no-allocate read miss  RdCurr, not           As allocating         As allocating
                                   installed
Accelerator write to I or S        RdOwn, install M      RdOwnNoData, HBM      HBM read unless
                                                         read unless full-     full-line, install M
                                                         line, install M
Accelerator write to E             E to M, no message    E to M, no message    E to M
Dirty eviction                     DirtyEvict, write-    DirtyEvict, write-    HBM write
                                   pull                  pull
Clean eviction                     S silent, E sends     E sends CleanEvict    Silent
                                   CleanEvict
Host snoop                         Snoop table           Snoop table           RspIHitI, line
                                                                               untouched
Host memory port access            Outside the window    Direct HBM access     Self-snoop, then HBM
=================================  ====================  ====================  ====================

A host-bias device line is only held in E or M by the device, except that
SnpData turns an E copy into S. A device-bias line is only held in E or M.

Bias of a cached line
~~~~~~~~~~~~~~~~~~~~~

The bias of a device memory line is looked up when the line misses, or when
a write needs ownership, and is stored with the line at install, in its
tracker and in its victim entry. Snoops, evictions and self-snoops act on
the stored bias. A flip removes every line of its page from the cache before
the page's bit changes, so the stored bias always equals the page's bias.
Hits never look up the bias. A host memory line is stored with its bias bit
reading host.

Line states as seen at the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each host-owned line the reference model keeps the device's state as
the host sees it (I, S, E or M), the data and the poison bit. The state
changes only as the request, snoop and eviction tables give. A line that the
host believes to be S or E may already have been dropped by the device
(silently from S, or with a CleanEvict still on its way from E), and a snoop
then returns RspIHitI. Data of an S or E line equals memory, and data of an
M line is newer than memory.

Device-bias lines are not visible on the host coherence port. The reference
model keeps one image of device memory, which is what the host memory port
and the accelerator ports must see. HBM itself may lag the image for lines
held in M in the cache.

Bias flips
~~~~~~~~~~

A flip changes the bias of one page. Flips are pushed into the eight-entry
flip command queue through the registers FLIP_ADDR and FLIP_CMD, and run one
at a time in push order. A flip to the bias that the page already has runs
every step all the same. A flip of a page outside the device memory window
changes nothing and is reported done. The steps are:

1. Hold. Every device line operation on the page that has not been issued
   to a bank is held at the head of its accelerator port, so that port's
   later requests wait behind it. This includes the remaining lines of a
   burst that was accepted before Hold. Host reads and host writes of the
   page are never held.
2. Drain. Every device line operation on the page that was issued before
   Hold is performed: a read has read its data, and a write has written the
   line. Drain does not wait for R or B handshakes.
3. Flush. Every line of the page is written back and invalidated by the rules
   of the old bias: for host bias by CleanEvict, DirtyEvict or silently from
   S, for device bias by an HBM write from M or silently. The step ends when
   no victim entry of a line of the page remains, whichever operation made
   it. A line of the page evicted earlier by a miss to another page can
   still have its HBM write or its write-pull in flight, and Flush must wait
   for it as well.
4. Own, in every flip to device bias, also of a page that already has
   device bias. The step starts when every host read of the page accepted
   before Hold has completed. One RdOwnNoData is sent for each
   of the 64 lines of the page, and nothing is installed.
5. Switch. The bit is changed in the bias cache and the table word is written
   to HBM. The held device requests are released when that write has been
   acknowledged, every host write to the page that was looked up under the
   old bit has been acknowledged by HBM, and every host read of the page that
   was looked up under the old bit has completed.

From the bit change until HBM has acknowledged the table write, the bias
cache holds the new word and cannot lose it. Every lookup of the page in
that time sees the new bit, and no table read of the word is sent to HBM,
because AXI does not order a read against an outstanding write of the same
address.

From Hold to the end of Switch, host reads of the page are looked up under
the bit as it stands and complete with keep = 0. Host writes of the page are
performed under the bit as it stands, because the host may need them to
answer the RdOwnNoData of step 4.

Neither Hold nor the bit change is seen at the ports, so the rules are tied
to handshakes as follows. These rules apply to host reads accepted after the
FLIP_CMD write that pushed the flip.

- A host access counts as looked up under the old bit when its request
  handshake is in a cycle before the bit changes. The bit changes before the
  AW handshake of the table write. An access accepted after that handshake
  is therefore looked up under the new bit, and one accepted earlier may be
  looked up under either.
- A host read has completed, for steps 4 and 5, in the cycle its completion
  is first presented. Its payload, keep included, is fixed from then on, and
  the host processes completions and D2H messages in the order they are
  presented, so a host that holds ``hm_rd_cpl_ready_i`` low does not hold up
  the flip.
- In a flip to device bias, every completion of the page with keep = 1 is
  presented before the flip's first RdOwnNoData. A read accepted before
  that RdOwnNoData may complete with either keep value (1 only if it was
  looked up before Hold), and a read accepted after it completes with
  keep = 0.
- In a flip to host bias, a read of the page accepted before the AW
  handshake of the table write completes with keep = 0. keep is free for a
  read accepted from that handshake until the flip command queue reports the
  flip done, and is 1 for a read accepted after that. In a flip to host bias
  of a page that already has host bias, keep is free for a read accepted
  before the AW handshake of the table write.

During a flip to device bias the host records the device as holding each
line in E from the GO-E of the line's RdOwnNoData. Nothing is installed, so
the device answers a later snoop of the line with RspIHitI, which drops the
record to I. A device request of the line also shows that the device holds
it in I. The host may drop the record at any time after the flip is reported
done, because the device then keeps no host-port state for the page.

Errors and poison
-----------------

Inside the block poison is one bit per line. It enters with data, travels
with the line through every buffer and channel, and leaves with it.

Poison in
~~~~~~~~~

A line is stored poisoned when:

- H2D data arrives with poison set.
- An HBM read returns any RUSER bit set, or RRESP = SLVERR or DECERR.
- An accelerator write has any WUSER bit set on a beat of the line.
- A host memory port write has poison set.

A partial write leaves a poisoned line poisoned, and a full-line write
without poison clears the poison.

Poison out
~~~~~~~~~~

=================================  ==========================================
Port                               A poisoned line is sent with
=================================  ==========================================
Accelerator R                      RRESP = SLVERR and every RUSER bit set, on
                                   each beat of the line
D2H data (EVICT and SNOOP)         ``host_d2h_data_poison_o`` = 1
Host memory read completion        ``hm_rd_cpl_poison_o`` = 1
HBM write                          Every WUSER bit set
=================================  ==========================================

Errors inside the block
~~~~~~~~~~~~~~~~~~~~~~~

Tags are protected by a Hsiao SECDED code over tag, state, poison and bias.
Data in the data array and in every other RAM that holds line data is
protected by a (72,64) Hsiao code per granule. These RAMs are the read
reorder buffer, the write line buffer, the victim data, the receive pool,
the host memory engine's line buffer (held host writes and read completions
waiting for ready), the snoop data buffer (forwarded data waiting for a
D2H data credit) and the device memory interface's return RAM (HBM read
data waiting for its reader).

Outside the data array the poison bit is never stored without a code. Where
an entry holds a byte mask (the write line buffer and the host memory
engine's line buffer), mask and poison share one SECDED code of 65 data bits
and 8 check bits. In the other line RAMs, poison is the 65th data bit of
granule 0's code, which keeps 8 check bits. A single flipped bit is
corrected, and any double-bit error in the word poisons the line.

======================================  ==============================================
Error                                   Effect at the ports
======================================  ==============================================
Tag, single bit                         Corrected, the row rewritten, and the access
                                        and every younger access to the set replayed
                                        in order. Logged as correctable.
Tag, uncorrectable                      The way is rewritten invalid and its line is
                                        lost. FATAL is set and containment asserted.
Data array, single bit                  Corrected in a fixed stage, with the same
                                        latency as clean data. Logged as correctable.
Data array, uncorrectable, clean line   The line is invalidated (an E line of host-
                                        owned memory sends CleanEvict), and the access
                                        replays, misses and fetches the line again.
                                        Logged as uncorrectable.
Data array, uncorrectable, dirty line   The line is marked poisoned and its data goes
                                        out poisoned. Logged as uncorrectable.
Other line RAMs, single bit             Corrected. Logged as correctable.
Other line RAMs, uncorrectable          The line is poisoned. Logged as uncorrectable.
Byte mask, uncorrectable                The line is poisoned, and which of its bytes
                                        the write changes is not defined. No other
                                        line is written.
Bias cache entry, uncorrectable         The entry is dropped and the word read again
                                        from HBM. The entry of a word whose table
                                        write is outstanding is rebuilt from the
                                        flip's copy instead.
Bias table read poisoned or failed      FATAL is set and containment asserted. The
                                        lookup is answered as device bias, and the
                                        word is not cached.
HBM write answered SLVERR or DECERR     Logged as uncorrectable. For a bias table
                                        write, FATAL is set.
======================================  ==============================================

A partial accelerator write that finds an uncorrectable granule in the line
it writes follows the same rules before anything is written. A clean line is
invalidated and the write replays as a miss. A dirty line is written and
stays poisoned. The invalidation of a clean line acts only if the line is
still present and clean when it runs, so a snoop or an eviction that took
the line first is not undone.

An access that replays after an uncorrectable data error keeps its place in
the order of its line. It never sees an operation to the line that was
ordered after it, even one that had already been looked up when the error
was found. The poison mark of a dirty line is likewise written before any
later operation to the line, so a later full-line write decides the final
poison (clear for a write without poison).

A snoop of an M line whose read finds an uncorrectable granule answers as
the snoop table gives and sends its SNOOP data poisoned. RspIFwdM leaves the
line I, so the device keeps nothing of it, and RspVFwdV leaves it in M and
marked poisoned.

A clean line can be poisoned in the cache alone, for example when a
line-RAM error on its way in poisons an S or E fill. That poison lives only
in the cached copy. When the copy leaves without data (dropped silently,
evicted with CleanEvict, invalidated after an error, or snooped away) the
poison goes with it, and memory keeps its own data and poison. The reference
model leaves both memory images unchanged in that case. Because an S line or
a device-bias E line can be dropped without a message, a later device read
of such a line may return either the poisoned copy or the line from memory,
and the reference model accepts both.

The data of a poisoned line is not defined, whatever made it poisoned (an
input, a data error or a byte-mask error), and neither is the data of a
transfer that containment poisons. The reference model checks the poison of
every transfer and compares no data of a transfer that carries poison. A
full-line write without poison defines the line again.

A single-bit error never changes data, order or messages at the ports.

Containment
~~~~~~~~~~~

An uncorrectable tag error, a poisoned or failed bias table read, and a
failed bias table write set STATUS.FATAL and STATUS.CONTAINMENT. Both stay
set until reset. ``irq_fatal_o`` and ``containment_o`` follow them, and
``containment_o`` tells the link controller that the block's data can no
longer be trusted.

While ``containment_o`` is high, every data transfer that is first presented
carries poison: R beats with SLVERR and every RUSER bit set, D2H data with
poison, host memory read completions with poison, and HBM writes with every
WUSER bit set. A transfer that was already presented and waiting for ready
keeps its payload, as AXI4 and the host memory port require. In the small
build a line takes two beats on an accelerator R channel, and both carry the
same RRESP and RUSER, so containment applies to a line only if it was high
when the line's first beat was presented. Everything else
goes on as before. Every channel keeps its credits and handshakes, every
request is answered, and B responses stay OKAY.

.. _register interface:

Registers
---------

The registers are reached through an APB4 slave with 12-bit byte addresses
and 32-bit data. Every transfer completes without wait states once the block
is out of reset. PSLVERR is returned for an address that is not mapped and
for a write to a read-only register, and such a write changes nothing. Byte
strobes apply to writes of read-write registers, and PPROT is ignored.

.. include:: registers.rst

The registers behave as follows:

- ID, VERSION, BUILD and TRACKERS are constants of the build.
- STATUS.INIT_DONE is set when every bank has written its tag rows invalid
  after reset (see `Reset and initialization`_).
- STATUS.FATAL and STATUS.CONTAINMENT are set together by a fatal error and
  stay set until reset. Writing STATUS has no effect.
- DEVMEM_BASE, DEVMEM_SIZE and BIAS_TABLE_BASE define the device memory
  window and the bias table, as given in `Device memory window and bias`_.
  A 64-bit value is split into a LO and a HI register, and the block uses
  the value of both halves as they stand, so software writes both before
  the first access.
- CONTROL.SCRUB_EN turns the patrol scrubber on (see `Patrol scrubber`_).

Interrupts and containment
~~~~~~~~~~~~~~~~~~~~~~~~~~

All four outputs are levels, active high, and low during and after reset.

=========================  ====================================================
Output                     High while
=========================  ====================================================
``irq_correctable_o``      ERR_STATUS.CORR and ERR_IRQ_ENABLE.CORR are set
``irq_uncorrectable_o``    ERR_STATUS.UNCORR and ERR_IRQ_ENABLE.UNCORR are set
``irq_fatal_o``            STATUS.FATAL is set
``irq_done_o``             An enabled DONE bit of MAINT_STATUS or FLIP_STATUS
                           is set (DONE_IRQ_ENABLE)
``containment_o``          STATUS.CONTAINMENT is set
=========================  ====================================================

``containment_o`` rises within 4 cycles of the access that found the fatal
error, and ``irq_fatal_o`` rises in the same cycle. For a tag error the
access is the tag RAM read: when the row is read in cycle *t* (the RAM's
output is valid at edge *t*), ``containment_o`` is high at edge *t* + 4 at
the latest. For a bias table read or write, the access is its R or B
handshake, and ``containment_o`` rises within 16 cycles of it.

Reset and initialization
------------------------

The block has one clock domain, so a reset always resets the whole block.
The sequence is:

1. While ``rst_ni`` is low, every valid, ready and credit output is low, the
   interrupt and containment outputs are low, and ``apb_pready_o`` is low.
   Nothing is accepted on any port.
2. ``rst_ni`` rises. The block leaves reset at most three cycles later, when
   its synchronized reset is released. An APB transfer that starts in those
   cycles is held with ``apb_pready_o`` low until then, and then completes.
3. Each bank writes its 128 tag rows invalid with valid check bits and clears
   its replacement state. STATUS.INIT_DONE is set within 200 cycles of
   ``rst_ni`` rising.
4. From the cycle after STATUS.INIT_DONE is set, the accelerator ports and
   the host memory port may raise their ready signals, and the H2D credits
   are returned from zero, one per cycle per channel, until the initial
   counts of `Credits`_ have been given.

The registers hold their reset values after reset, as given in the register
table, so software must program the device memory window and the bias table
base before the first access to device memory. The D2H credit counters start
at zero, so the device sends nothing to the host before the host's first
credit pulses, which come only after the block's first H2D credit
(HP-E-28).

Everything in flight is lost in a reset: outstanding AXI transactions,
snoops, device requests, host memory accesses, HBM transactions, credits and
every cached line, dirty or not. The link controller and the HBM controller
must be reset with the block, and the host must then treat every line as
not held by the device. The contents of HBM are not changed by the reset,
but an HBM write that was in flight may or may not have been performed.
After a reset in mid-traffic the reference model therefore takes HBM as it
stands as the new image of device memory.

A transfer presented in the first cycle after ``rst_ni`` rises waits, with
ready low, until STATUS.INIT_DONE is set, except on APB, which completes as
described in step 2.


Maintenance
-----------

A maintenance command (registers MAINT_CMD to MAINT_SIZE) flushes or
invalidates every line of an address range or of the whole cache. It runs
in every bank side by side, one line (range) or one way of one set (whole
cache) at a time, ordered in the line's bank like any other operation.

- Flush writes back and invalidates each line by the eviction rules of its
  memory: CleanEvict from E, DirtyEvict and write-pull from M for host-owned
  lines, an HBM write from M for device-bias lines, and nothing from S or
  from E of a device-bias line.
- Invalidate drops each line without a message and without writing it back,
  also when it is M. Modified data is lost, the host is not told, and
  the reference model then takes the line as not held by the device, with
  memory unchanged.
- A line of the range with a miss or a write lock in flight is handled
  after that operation completes.
- MAINT_STATUS.DONE is set when every line of the command has been passed
  and every victim entry that the command made has retired (HBM write
  acknowledged, or the host's answer to the eviction received and, for
  WritePull, the data sent).

The command is not atomic against other traffic. Requests to lines outside
the range go on as usual. A request to a line in the range that is ordered
in its bank before the line's pass sees the line as it was, and one ordered
after it misses. A line that misses after its pass is cached again and stays
cached when the command finishes, so software that needs the range empty
stops traffic to it first. No request is refused or answered with an error
because of a command. No time is promised for a command.

Patrol scrubber
---------------

While CONTROL.SCRUB_EN is 1 and SCRUB_INTERVAL is not 0, the scrubber sends
one scrub pass to every bank every SCRUB_INTERVAL cycles. The passes step
through every way of every set: way 0 to the last way of set 0, then set 1,
up to set 127, and round again. A pass reads the set's tag row and the data
of the way when the way is valid.

- A single-bit tag error is corrected and the row rewritten, as for any
  access. An uncorrectable tag error is handled as any other (see
  `Errors inside the block`_).
- A single-bit data error is corrected and the line rewritten with the
  corrected data and its tag state unchanged.
- An uncorrectable data error follows the rules for the data array: a clean
  line is invalidated (CleanEvict from an E line of host-owned memory), and
  a dirty line is marked poisoned.
- Every error the scrubber finds is logged, with source TAG or DATA.

A patrol of every set of the large build takes 2048 times SCRUB_INTERVAL
cycles, or a little longer under traffic, since a pass waits for a free
slot in the bank and never delays a request. A bank takes one pass at a
time, so an interval under 8 cycles gives passes back to back, and on an
idle cache a patrol then takes at most 128 times the ways times 8 cycles. A pass changes nothing that
the ports can see other than a CleanEvict of a clean line with an
uncorrectable error and the error log.

Error log
---------

The error log counts and records events in the registers of
`Registers <register interface_>`_. The classes are:

- Correctable: every single-bit error that this document says is corrected,
  in any array or line RAM.
- Uncorrectable: an uncorrectable data error in the data array or a line
  RAM, an uncorrectable byte-mask error, and an HBM write answered SLVERR or
  DECERR (other than a bias table write).
- Fatal: an uncorrectable tag error, a poisoned or failed bias table read,
  and a failed bias table write.
- Poisoned input: H2D data with poison set, an HBM read of a fill or of a
  host memory access returning a RUSER bit set or an error response (the
  device memory interface passes both to the bank or the host memory engine
  as poison), an accelerator write with a WUSER bit set, and a host memory
  port write with poison set, one event per line. The completion of such a
  host memory read carries poison and is presented after its event is
  logged.

An uncorrectable error in the device memory interface's return RAM is
logged once, as uncorrectable under the interface's source (DMI), and the
bank, host memory engine or bias unit that receives the poisoned line logs
no event for it. A bias table read poisoned this way still sets FATAL and
asserts containment.

An uncorrectable bias cache entry is dropped and read again. It is logged as
uncorrectable, although no data is lost, because the entry's check bits
could not correct it.

Events are never lost. Every event is counted, also when several arrive in
one cycle. An event is counted and recorded within 16 cycles of the access
that found it, and ``irq_correctable_o`` or ``irq_uncorrectable_o`` rises
within 20 cycles of that access when enabled.

Ordering and races
------------------

Every operation on a line is ordered at one point in the block, the tag
pipeline of the line's bank, so every line has one order of operations that
the reference model can follow. Where two requests meet on one line or one
resource, the outcome is given below, or the order is stated to be free.

One line, two agents
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - Writes to one line from two ports
     - Performed in a free order, each one atomic. The line ends with the
       bytes of the later one over the earlier one.
   * - Read and write of one line from two ports
     - The read returns the line wholly before or wholly after the write. It
       returns it after if its AR handshake follows the write's B handshake.
   * - Reads of one missing line from several ports or IDs
     - One request leaves the block. Up to three later reads are merged into
       the tracker and return the installed line. The rest wait and hit
       after the install, and return the line with every write ordered
       between, such as a host write whose self-snoop passed them.
   * - No-allocate read and allocating read of one missing host memory line
     - The later one waits until the earlier one's tracker completes. If the
       RdCurr came first, the allocating read then misses and sends its own
       RdShared.
   * - Device request and the device's own eviction of one line
     - The request waits until the victim entry has retired, so the host
       never sees a request of a line whose eviction it has not answered.
   * - Snoop and device request of one line, before GO
     - The snoop acts on the line as the cache holds it. The request
       completes afterwards by its GO and data.
   * - Snoop and device request of one line, after GO-S, GO-E or GO-M
     - The snoop waits for the install and acts on the installed line. For a
       write miss it sees the write. A RdOwnNoData that holds GO-E and waits
       for its HBM read holds the snoop the same way. A RdCurr with GO-I
       holds no snoop.
   * - Snoop sent by the host after an H2D response of the line
     - Never delivered ahead of that response, a duty of the host and the
       link.
   * - GO and snoop of one line in one cycle
     - The GO is ordered first.
   * - Snoop and write to an E or M line
     - The snoop waits until the write is performed and sees it.
   * - Snoop and DirtyEvict of one line
     - Served from the victim entry by the snoop table. The host answers
       the eviction after the snoop, WritePullDrop if the snoop forwarded
       the data.
   * - Snoop and CleanEvict of one line
     - RspIHitI, and the notice is left as it is. The host answers the
       CleanEvict with GO-I whatever its record shows.
   * - Host memory read and device write, device-bias line
     - The read returns the line wholly before or wholly after the write. It
       sees every device write whose B handshake precedes the read's request
       handshake. For a write whose B handshake is later the order is free,
       even when that B handshake precedes the read's completion, because
       the HBM read follows the self-snoop.
   * - Host memory write and device access, device-bias line
     - Performed in a free order, each one atomic. A device access ordered
       after the host write waits until HBM has acknowledged the write.
   * - Host memory read and write of one line
     - Handshake order, the write first when both are accepted in one cycle.
   * - Host memory access and device port requests parked on one line
     - A host access is ordered ahead of every parked device request of its
       line once the oldest of them waits for a bank resource that no
       operation of the line holds (BI-E-10), and the passed requests see it. It waits behind a request
       that waits on a fill, lock or victim entry of the line, so a stream of
       host accesses to one line cannot hold a device request back for
       longer than the bank's trackers stay busy.
   * - Host memory access to a host-bias line and a device copy
     - Not resolved by the block. The host must first take the line back
       from the device by a snoop.
   * - Uncorrectable data error in a clean line and a snoop or eviction
     - Whichever acts first on the line wins. The invalidation of the line
       acts only if it is still present and clean.
   * - Uncorrectable error in a dirty line and a later full-line write
     - The line is marked poisoned first, and the write then leaves it with
       the write's own poison. The access that found the error returns or
       sends the line poisoned.
   * - Host memory access and a device-bias fill of the line in flight
     - The device request is ordered first. The self-snoop waits for the
       install and acts on the installed line, so a host read returns the
       filled line and a host write invalidates it.
   * - Snoop of an M line with an uncorrectable granule
     - Answered by the snoop table with poisoned data. After RspIFwdM the
       line is I, and after RspVFwdV it is M and poisoned.
   * - Single-bit tag error and a younger access to the same set
     - Both are replayed in order. Nothing is seen at the ports but latency.

Flips
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - Device line operation on the page issued before Hold
     - Performed under the old bias, and its line is then flushed.
   * - Device line operation on the page not issued at Hold
     - Held at its port until Switch has completed, then performed under the
       new bias. A burst that straddles Hold can therefore have some lines of
       the page performed under each bias.
   * - Host read of the page accepted before Hold
     - Completes under the old bias with its keep flag. In a flip to device
       bias, step 4 waits until it has completed.
   * - Host read of the page from Hold to the end of Switch
     - Looked up under the bit as it stands, keep = 0.
   * - Host write of the page during a flip
     - Performed under the bit as it stands. Held device requests are
       released only after every such write looked up under the old bit has
       been acknowledged by HBM, and every such read has completed.
   * - Snoop of a line of the page during a flip to device bias
     - Answered from the cache state, so RspIHitI once Flush has passed the
       line, also after the flip's RdOwnNoData for the line has received
       GO-E.

Shared resources
~~~~~~~~~~~~~~~~

- Trackers, wait-buffer entries, victim entries, receive pool entries and
  line buffers are shared by the ports and the host. A full resource delays
  the operations that need it and changes no outcome. Two trackers and two
  wait-buffer entries per bank are kept for host self-snoops, and one
  wait-buffer entry for maintenance and flip passes.
- An operation that reads the data array keeps its wait-buffer entry until
  the data has been checked, so a replay after an uncorrectable error always
  has an entry to return to.
- A snoop never waits for a resource that a device request holds, other than
  the GO-and-install and write-lock cases above, so snoops keep moving when
  every tracker waits on the host.
- Host memory reads can hold at most three quarters of the host-memory
  trackers, so host writes always find one.
- A port that stalls R or B stalls only itself.
- HBM responses may return in any order across IDs and change no outcome.

Replacement
~~~~~~~~~~~

A miss evicts a line of its set chosen by pseudo-LRU, and nothing more about
the choice is specified. When misses to one set overlap, no replacement
order is promised, so a test must not expect a burst of misses to evict a
given line. Misses to new lines of one set issued one at a time, each
completed before the next and with no other access to the set, evict every
line that was in the set within 2 x ways misses (32 large, 16 small).

Performance targets
-------------------

These are the specification's figures. They are measured by the top-level
tests under ``make test`` when those tests exist, and no measured result is
recorded in this document. For the bandwidth figure the host link model
answers every RdShared with GO-S, so streaming reads are dropped silently
and the request channel carries only reads.

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Target
     - Figure
   * - Idle read hit, AR handshake to first R beat
     - 12 cycles or fewer
   * - Snoop with no conflicting tracker, idle, snoop to response
     - 16 cycles or fewer
   * - Same, with every port saturated, 99th percentile
     - 48 cycles or fewer
   * - Large build, four ports streaming missing line reads, host latency
       400 ns, share of the H2D data channel used
     - 85% or more

Protocol rules
--------------

Every normative rule of the host coherence port (HP) and of bias (BI) is
restated here with a number, so that formal properties, assertions and tests
can cite it. The rules are grouped as follows:

- Transitions (T): how a tracker, snoop, victim entry, line state or flip
  step may move.
- Enables (E): what a state allows to be sent or accepted.
- Legal entry (L): from which states a state may be entered.
- Cross-unit error handling (X): what errors do to the protocol.

A rule whose subject is the host is a duty of the host model, and an
assumption for proofs of the device.

Host port transitions
~~~~~~~~~~~~~~~~~~~~~

HP-T-01
   A tracker moves from free to requested when its request is sent. It
   records GO and data in either order and completes when it has both, or
   for RdOwnNoData when it has GO and, except for a flip, the HBM read that
   follows.

HP-T-02
   A completed tracker installs its line in the state given by
   `Read requests`_ and is freed by that install pass. A RdCurr tracker and
   a flip's RdOwnNoData tracker install nothing and are freed when done.

HP-T-03
   A tracker stops matching later lookups in the cycle its install writes the
   tag row.

HP-T-04
   The device state of a host-owned line changes only by an install, by a
   write to an E line (E to M), by a snoop as the snoop table gives, by an
   eviction (S to I silently, E to I with CleanEvict, M to I with
   DirtyEvict), or by an uncorrectable data error in a clean line (S to I
   silently, E to I with CleanEvict).

HP-T-05
   A dirty victim moves from sent (DirtyEvict) to forwarded when it answers
   SnpData or SnpInv. It retires from sent on WritePull once its EVICT data
   has been sent, and from forwarded on WritePullDrop.

HP-T-06
   A clean-evict notice moves from sent (CleanEvict) to retired on GO-I.

HP-T-07
   A snoop moves from received to answered, through waiting only in the cases
   of HP-E-12 and HP-E-13. Its credit is returned after its last message.

HP-T-08
   Every snoop is answered, and every device request completes, as long as
   the host keeps its duties and HBM answers every transaction.

HP-T-09
   SnpCur changes no line state and no victim entry.

HP-T-10
   Every release of a tracker or a write lock wakes the snoops that wait on
   it, including a lock given up when its write replays after a data error.

HP-T-11
   A flip's RdOwnNoData tracker is done when its GO is received, and stops
   matching lookups in that cycle.

Host port enables
~~~~~~~~~~~~~~~~~

HP-E-01
   The device sends a D2H message only with a credit of its channel in hand,
   and at most one per channel per cycle.

HP-E-02
   The device returns H2D credits only after STATUS.INIT_DONE, at most one
   per channel per cycle, and never more than the channel's initial count
   less the credits the host holds unused.

HP-E-03
   Every H2D message that arrives with a credit is accepted in the cycle it
   is presented.

HP-E-04
   The device sends a request for a line only when no request or eviction of
   that line is outstanding and no victim entry of that line is waiting to
   retire.

HP-E-05
   RdShared and RdCurr are sent only for a host-memory line the device
   holds in I, RdOwn only for a host-memory line it holds in I or S, and
   RdOwnNoData only for a line of a host-bias page that it holds in I or S.
   No request is sent for a line of a device-bias page, other than the
   RdOwnNoData of a flip's Own step.

HP-E-06
   CleanEvict is sent only for an E line and DirtyEvict only for an M line of
   host-owned memory, and no eviction message is sent for a device-bias
   line.

HP-E-07
   EVICT data is sent exactly once for each WritePull, tagged with the
   victim tag, and never for a WritePullDrop or a CleanEvict.

HP-E-08
   SNOOP data is sent exactly once for each RspIFwdM and RspVFwdV,
   tagged with the snoop tag, and never for another response.

HP-E-09
   A snoop of a line whose stored bias is device is answered RspIHitI and
   leaves the line, its tracker and its victim entry unchanged.

HP-E-10
   A snoop of a line that is not held, or is held only by a clean-evict
   notice or a forwarded dirty victim, is answered RspIHitI and leaves the
   notice or the victim entry as it is.

HP-E-11
   A snoop of a line whose tracker has sent its request but has no GO, or
   has GO-I, acts on the line as the cache holds it.

HP-E-12
   A snoop of a line whose tracker holds GO-S, GO-E or GO-M and will install
   the line is answered only after the install, on the installed line. This
   includes a RdOwnNoData tracker that holds GO-E and waits for its HBM
   read.

HP-E-13
   A snoop of a line locked for a write is answered only after the write has
   been performed.

HP-E-14
   A GO presented in the same cycle as a snoop of the same line, or earlier,
   is seen by that snoop. A snoop presented earlier than the GO is not.

HP-E-15
   A host memory read completion has keep = 1 only for a host-bias line.

HP-E-16
   A host memory write completion is sent only after HBM has acknowledged
   the write, and a device fill of the line that is ordered after the write
   is issued only after that acknowledgement.

HP-E-17
   Until STATUS.INIT_DONE is set, no ready is raised on an accelerator port
   or the host memory port and no H2D credit is returned.

HP-E-18
   The host sends an H2D message only with a credit of its channel, at most
   one per channel per cycle.

HP-E-19
   The host answers each request with exactly the GO and data the request
   table allows. Once it has sent a GO, it sends the request's data without
   waiting for a snoop response or a D2H credit.

HP-E-20
   The host keeps at most one snoop per line in flight and does not reuse a
   snoop tag until the snoop's answer is complete.

HP-E-21
   The host sends GO-E for a RdOwnNoData only after removing the line from
   its caches and receiving the completion of every host memory port write
   of its dirty data.

HP-E-22
   The host handles one transaction per line at a time, and its own host
   memory port access of a line counts as one until its completion has been
   received. It answers a DirtyEvict with WritePull while the device owns the
   line by its record, and with WritePullDrop once it has received RspIFwdM
   for the line since the device became owner.

HP-E-23
   The host accesses a host-bias device line over the host memory port only
   while its record shows no E or M copy in the device.

HP-E-24
   The host sends an H2D response whenever it holds a response credit,
   whatever the state of its H2D data credits and data queue. It may still
   hold a response until its own open host memory port accesses have
   completed, as the host's duties allow.

HP-E-25
   From the GO-E of a flip's RdOwnNoData the host records the device as
   holding the line in E, until a snoop of the line is answered, the device
   requests the line, or the flip is reported done.

HP-E-26
   The host presents a snoop of a line no earlier than every GO, WritePull
   and WritePullDrop for that line that it sent before the snoop. The two
   may be presented in one cycle (HP-E-14).

HP-E-27
   The host answers CleanEvict with GO-I and RdOwnNoData with GO-E whatever
   its record of the line shows.

HP-E-28
   The host gives its first D2H credit pulse after a reset no earlier than
   the cycle after it receives the block's first H2D credit pulse. A D2H
   credit pulse before then is not counted by the block.

Host port legal entry
~~~~~~~~~~~~~~~~~~~~~

HP-L-01
   A line enters M only by the install of a RdOwn or of a RdOwnNoData for a
   write, by a write to an E line, or by the install of a device-bias write
   miss.

HP-L-02
   A host-owned line enters E only by an install on GO-E.

HP-L-03
   A host-owned line enters S only by an install on GO-S, or from E by
   SnpData.

HP-L-04
   RspIFwdM and RspVFwdV are sent only from an M line or from a
   dirty victim that has not forwarded.

HP-L-05
   RspIHitSE, RspSHitSE and RspVHitV are sent only from an S or E line.

HP-L-06
   A tracker is installed only after it has both its GO and its data (for
   RdOwnNoData, its GO and its HBM data).

HP-L-07
   A victim entry retires only from the host's answer to its eviction, and
   for WritePull only after its EVICT data has been sent.

HP-L-08
   A snoop waits only from a tracker that holds GO-S, GO-E or GO-M and will
   install its line but has not yet, or from a write lock.

HP-L-09
   A line held in S that a write upgrades is installed from the H2D data of
   its RdOwn, or from an HBM read issued after the GO-E of its RdOwnNoData
   (none for a full-line write), with the write merged in. The S copy is
   never reused.

Host port error handling
~~~~~~~~~~~~~~~~~~~~~~~~

HP-X-01
   A poisoned H2D data message installs its line poisoned, and every R beat
   that returns the line carries SLVERR and every RUSER bit set.

HP-X-02
   EVICT and SNOOP data of a poisoned line carry poison.

HP-X-03
   An HBM read with any RUSER bit set, or SLVERR or DECERR, makes the line
   poisoned wherever it goes next.

HP-X-04
   An uncorrectable data error in a clean host-owned line invalidates the
   line by the eviction rules (CleanEvict from E) before the access that
   found it requests the line again.

HP-X-05
   An uncorrectable data error in a dirty line poisons the line, and the
   line's data leaves the block poisoned on every channel.

HP-X-06
   Poison is never lost before a full-line write without poison, and never
   created on a line that no poisoned input or uncorrectable error reached.

HP-X-07
   An uncorrectable tag error sets STATUS.FATAL and STATUS.CONTAINMENT and
   raises ``irq_fatal_o`` and ``containment_o``, all held until reset.

HP-X-08
   While ``containment_o`` is high, every data transfer that is first
   presented on an accelerator R channel, the D2H data channel, the host
   memory read completion channel or the HBM W channel carries poison. The
   later beats of a line on an accelerator R channel follow its first beat
   (HP-X-11).

HP-X-09
   Containment changes no other rule. Credits, handshakes and answers go on
   as before.

HP-X-10
   An access replayed after an uncorrectable data error keeps its place in
   its line's order, and the poison mark of a dirty line precedes every
   later operation to the line.

HP-X-11
   Every beat of one line on an accelerator R channel carries the same
   RRESP and RUSER. Containment applies to a line if it is high when the
   line's first beat is presented.

HP-X-12
   The data of a poisoned line, and of any transfer that carries poison, is
   not defined. Its poison is checked and its data is not, until a full-line
   write without poison defines the line again.

HP-X-13
   Poison that only a clean cached copy carries leaves with that copy when
   it is dropped, evicted, invalidated or snooped away without data, and the
   memory images keep their own data and poison. This is not a loss under
   HP-X-06, because memory never held the corrupted data.

HP-X-14
   A snoop of an M line whose own read of the line finds an uncorrectable
   error answers by the snoop table and sends its data poisoned. After
   RspIFwdM the line is I, and after RspVFwdV it stays M and is poisoned.

Bias transitions
~~~~~~~~~~~~~~~~

BI-T-01
   A flip runs Hold, Drain, Flush, Own (every flip to device bias) and Switch, in
   that order, and one flip runs at a time.

BI-T-02
   Flush writes back and invalidates every line of the page by the rules of
   the old bias, and ends only when no victim entry of a line of the page
   remains, whichever operation made it.

BI-T-03
   Switch changes the bit in the bias cache, then writes the table word to
   HBM with the strobes of that word only.

BI-T-04
   Switch releases the held device requests only after the table write has
   been acknowledged, every host write to the page looked up under the old
   bit has been acknowledged by HBM, and every host read of the page looked
   up under the old bit has completed.

BI-T-05
   From the bit change on, every bias lookup of the page returns the new
   bit.

BI-T-06
   Drain ends when every device line operation on the page issued before
   Hold has been performed, and waits for nothing else.

BI-T-07
   A host access of the page is looked up under the old bit only if its
   request handshake precedes the bit change, and the bit changes before the
   AW handshake of the table write.

BI-T-08
   For BI-T-04 and BI-E-04, a host read has completed in the cycle its
   completion is first presented.

Bias enables
~~~~~~~~~~~~

BI-E-01
   From Hold until release, no device line operation on the page that was
   not issued before Hold is looked up.

BI-E-02
   Host reads of the page are never held. From Hold to the end of Switch
   they are looked up under the bit as it stands and complete with
   keep = 0.

BI-E-03
   Host writes of the page are never held, and are performed under the bit
   as it stands.

BI-E-04
   Own starts only when every host read of the page accepted before Hold
   has completed, so every keep = 1 completion of the page precedes the
   flip's first RdOwnNoData.

BI-E-05
   Own sends exactly one RdOwnNoData for each of the 64 lines of the page
   and installs nothing.

BI-E-06
   No D2H message concerns a line whose page is device-bias when it is
   sent, other than the RdOwnNoData of a flip's Own step.

BI-E-07
   A host memory access to a device-bias line is a self-snoop. A read
   returns the cached line when it is M and HBM data otherwise, and leaves
   the line's state. A write invalidates the line, merges an M line under the
   mask and writes HBM.

BI-E-08
   A self-snoop may be ordered ahead of device requests to its line that
   are parked without a tracker, within the limit of BI-E-10. The requests
   that it passes keep their order among themselves and are performed after
   it, so a device read that a host write passes returns the line with that
   write, and a host read never sees a device write that it passes.

BI-E-09
   No bias table read of a word is sent to HBM while a write of that word
   is outstanding.

BI-E-10
   A self-snoop never waits for a bank resource that no operation of its
   line holds (a free tracker, a way of its set, a victim entry for its
   set's eviction, or a line buffer), directly or behind parked device
   requests of its line. It is ordered ahead of every parked device request
   of its line once the oldest of them waits for such a resource, and it
   passes none while the oldest waits behind an operation of the line that
   holds a tracker, a lock or a victim entry. A host memory access therefore
   never waits for a tracker or victim entry that waits for the host.

BI-E-11
   In a flip to device bias, no host read completion of the page with
   keep = 1 is presented after the flip's first RdOwnNoData, and every host
   read of the page accepted after that RdOwnNoData completes with keep = 0.

BI-E-12
   In a flip to host bias, every host read of the page accepted after the
   FLIP_CMD write that pushed the flip and before the AW handshake of the
   table write completes with keep = 0, and every one accepted after the
   flip is reported done completes with keep = 1. In a flip to host bias of
   a page that already has host bias, keep is free for a read accepted
   before the AW handshake of the table write.

BI-E-13
   A host memory access to a device-bias line whose fill from HBM is in
   flight is ordered after that fill, and acts on the installed line.

BI-E-14
   A host memory read of a device-bias line sees every device write to the
   line whose B handshake precedes the read's request handshake, and returns
   the line wholly before or wholly after any other device write. The order
   against a device write whose B handshake is later is free, also when that
   B handshake precedes the read's completion.

BI-E-15
   The host keeps no copy of a line from a host memory read completion with
   keep = 0.

Bias legal entry
~~~~~~~~~~~~~~~~

BI-L-01
   Switch is entered only from Flush (device to host) or from Own (host to
   device).

BI-L-02
   A device memory line enters the cache only with the bias its page has at
   the lookup, and keeps that bias (stored with the line, its tracker and its
   victim entry) until it leaves. Snoops, evictions and self-snoops act on
   the stored bias.

BI-L-03
   A host memory read completion with keep = 1 is sent only for a read
   looked up under host bias before the Hold of any flip of its page.

BI-L-04
   A host memory line is stored with its bias bit reading host.

Bias error handling
~~~~~~~~~~~~~~~~~~~

BI-X-01
   A poisoned or failed bias table read sets STATUS.FATAL and
   STATUS.CONTAINMENT. The lookup is answered as device bias and the word is
   not cached.

BI-X-02
   An uncorrectable bias cache entry is dropped and read again from HBM,
   which is not an error at the ports. An entry that a flip holds is the
   exception given by BI-X-05.

BI-X-03
   A bias table write answered by SLVERR or DECERR sets STATUS.FATAL and
   STATUS.CONTAINMENT.

BI-X-04
   A flip that runs under containment completes as usual, and its table
   write carries every WUSER bit set.

BI-X-05
   An uncorrectable error in the bias cache entry of a flipping word, from
   the bit change until the table write is acknowledged, is corrected from
   the flip's own copy of the word. No table read is sent for it.
