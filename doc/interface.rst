.. ============================================================================
.. interface.rst : ports, wire format, semantics and registers
.. ============================================================================

=====================================
Hermanus-RDMA interface specification
=====================================

Hermanus-RDMA is a reliable transport engine for RDMA and NVMe-over-fabric
traffic. It sits between upper-layer protocol (ULP) logic and the packet
security engine of a NIC and carries transactions over connections to a peer
instance. A transaction is a push (the initiator sends data) or a pull (the
initiator asks the target for data), and it is numbered by a request sequence
number (RSN). A transaction is one request packet and, for a pull, one response
packet. Packets are numbered by packet sequence numbers (PSN) in three sliding
windows per direction: the push-data window carries push data, the request
window carries pull requests and the pull-data window carries pull data, so a
stalled or refused packet of one window never blocks the others. The receiver
acknowledges with coalesced basic ACKs and extended ACKs that carry bitmaps, and
refuses packets with NACKs. The sender retransmits selectively and is paced per
connection by a delay-based rate-update engine. The
block keeps no payload copy and reads payload from host memory for every
transmission, first or repeated.

This document specifies everything seen at the ports and registers of
``hrm_top``. The design is described in the Hermanus-RDMA architecture document.
The protocol follows the transaction and packet-delivery sublayers summarized in
the Transport overview article. Field layouts, opcodes and bitmap widths are
this design's own.

1 Overview
==========

1.1 Boundaries
--------------

The block has three boundaries, shown below. All ports are in the ``clk_i``
domain.

::

      ULP logic (RDMA, NVMe)                       Control
   +---------------------------+           +-------------------+
   | initiator     | target    |           | AXI4-Lite, irq_o  |
   | push, pull    | request   |           | ts_i (64-bit ns)  |
   | completion    | response  |           +---------+---------+
   | pull payload  | release   |                     |
   +-------+-------+-----+-----+                     |
           |             |                           |
   +-------+-------------+---------------------------+-------+
   |                         hrm_top                         |
   |   transaction layer (initiator, target)                 |
   |   packet-delivery layer (windows, ACK, retransmission,  |
   |   rate update, scheduler)                               |
   +-------+-----------------------------+-------------------+
           |                             |
   +-------+-------+            +--------+------------------+
   | AXI4 read     |            | AXI4-Stream TX and RX     |
   | host memory   |            | security engine, MAC      |
   +---------------+            +---------------------------+

1.2 Terms
---------

The following terms have a fixed meaning in this document.

==================  ================================================================================
Term                Meaning
==================  ================================================================================
initiator           The end of a connection that issues a transaction.
target              The end that serves it. Each instance is initiator and target at once.
push-data window    The window of PUSH_DATA and of the fills that replace a PUSH_DATA (WIN_DATA).
request window      The window of PULL_REQ and of the fills that replace a PULL_REQ (WIN_REQ).
pull-data window    The window of PULL_DATA, error PULL_DATA included, and of the fills that
                    replace a PULL_DATA (WIN_PDATA).
data window         The push-data window or the pull-data window.
data packet         A packet that occupies a PSN: PUSH_DATA, PULL_REQ, PULL_DATA or a filling
                    RESYNC.
received            A data packet that passed the receive checks and admission. It is marked in a
                    bitmap of its window (section 7.8).
data-acknowledged   A received packet of a data window that is finished at the receiver: a push
                    accepted by the target ULP, a PULL_DATA at its admission, or a filled PSN.
                    It is marked in the ack bitmap of its window.
acknowledged        For a request-window packet, received, and on an ordered connection also
                    every earlier request acknowledged (section 6.3). For a data-window packet,
                    data-acknowledged.
request packet      A PUSH_DATA or a PULL_REQ, the packets that consume an RSN.
descriptor          One of POOL entries that holds a packet from allocation until all references to
                    it have ended.
refusal             A NACK_RNR or NACK_RESOURCE. The refused packet is sent again after a delay.
kept packet         The earliest outstanding packet of a window named by a refusal, which the
                    sender sends again alone when the delay ends (section 9.1).
filling RESYNC      A RESYNC that takes the place of one PSN (and the RSN it carried) with no
                    delivery to a ULP.
full RESYNC         A RESYNC that gives an unsynchronized receiver the sender's window bases and
                    RSN.
ordered connection  A connection whose target delivers requests in RSN order and whose initiator
                    completes them in RSN order.
packet lifetime     The longest time a packet can stay in the network. The network and software
                    bound it, and the block relies on the bound (sections 6.2, 9.8).
==================  ================================================================================

2 Parameters and builds
=======================

All sizes are parameters of ``hrm_top``, listed below. NUM_CONN, POOL, DATA_WIN
and REQ_WIN must be powers of two.

=============  ================  =======  ======  ==================================================
Parameter      Range             Large    Small   Meaning
=============  ================  =======  ======  ==================================================
NUM_CONN       64 to 16,384      16,384   1,024   Connections.
POOL           64 to 4,096       4,096    1,024   Packet descriptors, pending and in flight.
DATA_WIN       64 to 1,024       256      128     Largest push-data and pull-data window, packets.
REQ_WIN        32 to 256         64       32      Largest request window, packets.
DATA_W         256, 512, 1,024   1,024    256     Width of AXI4-Stream, AXI4 read data and ULP
                                                  payload, bits.
MTU            128 to 9,216      9,216    9,216   Largest packet including its 64-byte header,
                                                  bytes. A multiple of 32.
READ_CREDIT_B  4,096 to 131,072  98,304   24,576  Bytes of packets committed to the formatter
                                                  ahead of the wire (section 10), and bytes of
                                                  AXI4 read data outstanding.
READ_BURSTS    4 to 512          320      128     AXI4 read bursts outstanding. The build values
                                                  cover 590 cycles of read latency at the wire
                                                  rate of 64-byte pushes.
TGT_SLOTS      16 to 255         64       64      Push slots at the target, which are also the CIE
                                                  records (section 9.4).
=============  ================  =======  ======  ==================================================

Only the two builds are shipped, as the wrappers ``hrm_top_large`` and
``hrm_top_small``. They have the ports of ``hrm_top`` and fix the parameters as
listed. The large build carries 400 Gb/s per direction and the small build 100
Gb/s. The largest payload of one packet is MTU - 64 bytes (9,152 bytes in both
builds). Message fields on the ULP ports have the width of the largest build
(CONN_W = 14 connection bits, DESC_W = 12 descriptor bits). A connection index
at or above NUM_CONN is treated as a closed connection.

3 Clock, reset and time
=======================

``clk_i`` is the only clock. It runs at 533 MHz (period 1.876 ns). At that clock
the 1,024-bit datapath carries 546 Gb/s raw and the 256-bit datapath 136 Gb/s.

``rst_ni`` is an asynchronous active-low reset. It asserts the internal reset at
once and is released through a two-stage synchronizer, so the internal reset
ends at the second rising edge of ``clk_i`` after ``rst_ni`` rises. Section 13
gives the behaviour after reset.

``ts_i`` is a 64-bit count of nanoseconds in the ``clk_i`` domain. It must never
decrease and is expected to follow real time. The block registers it once at
its input. Every time it writes into a packet or uses internally is therefore
the value of ``ts_i`` one cycle earlier. Send times in packets carry all 64 bits, and
internal times use the low 32 bits, so each configured interval must be shorter
than 2^31 ns (2.1 s). Times in the two instances of a connection need not be
related.

4 Ports
=======

All streams are valid/ready. A transfer happens in a cycle in which valid and
ready are both high. Once valid is high, it stays high and the payload stays
stable until the transfer. Ports of a struct type carry the types of the package
``hrm_pkg``, whose fields are listed in section 4.7 in declaration order, most
significant first.

4.1 Clock, reset and time
-------------------------

The global inputs are listed below.

======  ===  =====  ===============================
Port    Dir  Width  Description
======  ===  =====  ===============================
clk_i   in   1      Core clock, 533 MHz.
rst_ni  in   1      Asynchronous reset, active low.
ts_i    in   64     Time in nanoseconds.
======  ===  =====  ===============================

4.2 Initiator streams
---------------------

The initiator ULP issues pushes and pulls on two separate request streams, so a
pull that cannot be accepted never blocks a push at the port. It receives one
completion record per transaction and the payload of each successful pull.

=================  ===  ================  ==============================================
Port               Dir  Width             Description
=================  ===  ================  ==============================================
ini_push_valid_i   in   1                 Push request valid.
ini_push_ready_o   out  1                 Push request accepted.
ini_push_i         in   ini_req_t         Push request.
ini_pull_valid_i   in   1                 Pull request valid.
ini_pull_ready_o   out  1                 Pull request accepted.
ini_pull_i         in   ini_req_t         Pull request. The address field is ignored.
ini_cpl_valid_o    out  1                 Completion record valid.
ini_cpl_ready_i    in   1                 Completion record taken.
ini_cpl_o          out  ini_cpl_t         Completion record.
ini_pdata_valid_o  out  1                 Pull payload beat valid.
ini_pdata_ready_i  in   1                 Pull payload beat taken.
ini_pdata_data_o   out  DATA_W            Payload. Byte 0 of a beat is bits 7:0.
ini_pdata_keep_o   out  DATA_W/8          Valid bytes of the beat.
ini_pdata_last_o   out  1                 Last beat of one pull's payload.
ini_pdata_meta_o   out  ini_pdata_meta_t  Connection and tag, constant over the payload.
=================  ===  ================  ==============================================

4.3 Target streams
------------------

The target ULP receives each delivered push (with its payload) and pull request
on one stream, answers each on the response stream, and learns on the release
stream when the host buffer of a pull response may be reused.

===============  ===  ==============  ==============================================================
Port             Dir  Width           Description
===============  ===  ==============  ==============================================================
tgt_req_valid_o  out  1               Target request beat valid.
tgt_req_ready_i  in   1               Target request beat taken.
tgt_req_data_o   out  DATA_W          Push payload. Byte 0 of a beat is bits 7:0.
tgt_req_keep_o   out  DATA_W/8        Valid bytes of the beat. All zero for a pull request or an
                                      empty push.
tgt_req_last_o   out  1               Last beat of one request.
tgt_req_meta_o   out  tgt_req_meta_t  Request description, constant over the request.
tgt_rsp_valid_i  in   1               Target response valid.
tgt_rsp_ready_o  out  1               Target response accepted.
tgt_rsp_i        in   tgt_rsp_t       Target response.
tgt_rel_valid_o  out  1               Release valid.
tgt_rel_ready_i  in   1               Release taken.
tgt_rel_o        out  tgt_rel_t       Handle and connection of a pull response whose buffer may be
                                      reused.
===============  ===  ==============  ==============================================================

A payload of n bytes occupies ceil(n / (DATA_W/8)) beats. All beats but the last
have all keep bits set, and the last has keep bits 0 to k-1 set for the k bytes
it holds. A pull request and a push of length 0 are one beat with keep all zero
and last set. The pull payload stream carries nothing for a pull of length 0 or
a pull that completes in error. The beats of one pull's payload are presented
contiguously, first to last, and never interleave with those of another pull.

4.4 Host-memory read port
-------------------------

The block reads payload through an AXI4 read master with one ID. Write channels
are absent.

===============  ===  ======  ======================================================================
Port             Dir  Width   Description
===============  ===  ======  ======================================================================
m_axi_arvalid_o  out  1       Read address valid.
m_axi_arready_i  in   1       Read address accepted.
m_axi_arid_o     out  1       Read ID, always 0.
m_axi_araddr_o   out  64      Byte address, aligned down to DATA_W/8 bytes.
m_axi_arlen_o    out  8       Beats in the burst minus one.
m_axi_arsize_o   out  3       log2(DATA_W/8).
m_axi_arburst_o  out  2       INCR (01).
m_axi_rvalid_i   in   1       Read data valid.
m_axi_rready_o   out  1       Read data taken. May be low while the TX port is stalled.
m_axi_rid_i      in   1       Read ID. Ignored.
m_axi_rdata_i    in   DATA_W  Read data.
m_axi_rresp_i    in   2       SLVERR (10) or DECERR (11) on any beat is a host-read error (section
                              9.9).
m_axi_rlast_i    in   1       Last beat of a burst.
===============  ===  ======  ======================================================================

A read of n bytes at address a covers the beats from a aligned down to DATA_W/8
bytes up to the beat that holds byte a + n - 1. It is split into bursts that
never cross a 4 KB boundary. At most READ_BURSTS bursts (320 large, 128 small)
and at most READ_CREDIT_B bytes of burst data (96 KB large, 24 KB small) are
outstanding, and the byte credit of a beat returns when that R beat is
received. Reads are further limited by the commitment of section 10. Data
returns in order because all bursts have ID 0. A packet of length 0 reads
nothing.

4.5 Network ports
-----------------

Packets leave and arrive on AXI4-Stream ports of DATA_W bits toward the packet
security engine. The packet starts at byte 0 of its first beat, and keep marks
contiguous low bytes on the last beat and all bytes on the other beats. The
first four bytes are the destination connection ID, which the security engine
leaves in cleartext.

===========  ===  ==========  ======================================================================
Port         Dir  Width       Description
===========  ===  ==========  ======================================================================
tx_tvalid_o  out  1           Transmit beat valid.
tx_tready_i  in   1           Transmit beat taken.
tx_tdata_o   out  DATA_W      Packet bytes, byte k of a beat on bits 8k+7:8k.
tx_tkeep_o   out  DATA_W/8    Valid bytes.
tx_tlast_o   out  1           Last beat of the packet.
tx_tuser_o   out  tx_tuser_t  Flow label of the connection, constant over the packet, and abort on
                              the last beat.
rx_tvalid_i  in   1           Receive beat valid.
rx_tready_o  out  1           Receive beat taken.
rx_tdata_i   in   DATA_W      Packet bytes.
rx_tkeep_i   in   DATA_W/8    Valid bytes.
rx_tlast_i   in   1           Last beat of the packet.
rx_tuser_i   in   rx_tuser_t  Security engine error flag (section 4.7).
===========  ===  ==========  ======================================================================

A transmitted packet with abort set on its last beat must be discarded by the
security engine or the MAC. The error flag of a received packet is taken on
every beat up to and including its last beat, and a packet with the flag set on
any beat is discarded by the block (section 7.10). The network must deliver
exactly the bytes that were sent, with any padding removed.

The transmit port is shared by data packets (PUSH_DATA, PULL_REQ, PULL_DATA and
filling RESYNC) and control packets (BACK, EACK, NACK and full RESYNC). At each
packet boundary a waiting control packet goes first, except that a waiting data
packet is passed over by at most four control packets in a row.

4.6 Register port and interrupt
-------------------------------

Software reaches the registers of section 12 through an AXI4-Lite slave with
16-bit byte addresses and 32-bit data. Protection signals are absent.

================  ===  =====  ========================================
Port              Dir  Width  Description
================  ===  =====  ========================================
s_axil_awvalid_i  in   1      Write address valid.
s_axil_awready_o  out  1      Write address accepted.
s_axil_awaddr_i   in   16     Write byte address.
s_axil_wvalid_i   in   1      Write data valid.
s_axil_wready_o   out  1      Write data accepted.
s_axil_wdata_i    in   32     Write data.
s_axil_wstrb_i    in   4      Byte strobes.
s_axil_bvalid_o   out  1      Write response valid.
s_axil_bready_i   in   1      Write response taken.
s_axil_bresp_o    out  2      OKAY, or SLVERR for an unmapped address.
s_axil_arvalid_i  in   1      Read address valid.
s_axil_arready_o  out  1      Read address accepted.
s_axil_araddr_i   in   16     Read byte address.
s_axil_rvalid_o   out  1      Read data valid.
s_axil_rready_i   in   1      Read data taken.
s_axil_rdata_o    out  32     Read data.
s_axil_rresp_o    out  2      OKAY, or SLVERR for an unmapped address.
irq_o             out  1      Interrupt, active high, level.
================  ===  =====  ========================================

4.7 Stream fields
-----------------

An initiator request (``ini_req_t``, 260 bits) has the following fields. Push
and pull requests have the same layout.

=======  ====  ===============================================================================
Field    Bits  Description
=======  ====  ===============================================================================
conn     14    Connection index.
gen      8     Generation of the connection as the ULP knows it.
tag      32    Tag chosen by the ULP, returned in the completion record and with pull payload.
ulp_hdr  128   Opaque ULP header, sent in the request packet.
addr     64    Host byte address of the push payload. Any alignment. Ignored for a pull.
len      14    Push payload bytes, or requested pull bytes. At most MTU - 64.
=======  ====  ===============================================================================

A completion record (``ini_cpl_t``, 73 bits) has the following fields.

=======  ====  =====================================================================================
Field    Bits  Description
=======  ====  =====================================================================================
conn     14    Connection index.
tag      32    Tag of the request.
is_pull  1     Set for a pull.
status   4     ``cpl_status_e`` (section 8.4).
code     8     Error code for CPL_CIE and CPL_REMOTE_ERR, else 0.
len      14    Push: the request length. Pull: payload bytes delivered, 0 unless the status is
               CPL_OK.
=======  ====  =====================================================================================

The pull payload sideband (``ini_pdata_meta_t``) holds ``conn`` (14 bits) and
``tag`` (32 bits).

A target request description (``tgt_req_meta_t``, 214 bits) has the following
fields.

=======  ====  ===================================================
Field    Bits  Description
=======  ====  ===================================================
conn     14    Connection index.
kind     1     ``tgt_req_kind_e``: TREQ_PUSH (0) or TREQ_PULL (1).
ordered  1     Set on an ordered connection.
rsn      24    RSN of the request.
ulp_hdr  128   ULP header from the request packet.
len      14    Push payload bytes, or requested pull bytes.
handle   32    ``tgt_handle_t``, to be returned in the response.
=======  ====  ===================================================

A target handle (``tgt_handle_t``, 32 bits) holds 2 reserved bits, ``kind`` (1
bit, equal to the request kind) and ``index`` (29 bits). For a push the index
is a push slot. For a pull it holds the descriptor in its low 12 bits and the
low 17 bits of the RSN above them. The ULP treats the handle as opaque.

A target response (``tgt_rsp_t``, 150 bits) has the following fields.

========  ====  =============================================================================
Field     Bits  Description
========  ====  =============================================================================
handle    32    Handle of the request answered.
conn      14    Connection of the request answered.
status    2     ``tgt_rsp_e``: TRSP_ACCEPT (0), TRSP_RNR (1) or TRSP_CIE (2).
code      8     CIE code, used with TRSP_CIE.
delay_us  16    Retry delay in microseconds, used with TRSP_RNR.
addr      64    Host byte address of the pull response data, used with TRSP_ACCEPT of a pull.
len       14    Pull response bytes, at most MTU - 64, used with TRSP_ACCEPT of a pull.
========  ====  =============================================================================

A release (``tgt_rel_t``, 46 bits) holds the ``handle`` (32 bits) and ``conn``
(14 bits) of the pull it reports.

The network sideband types are listed below.

==========  ==========  ====  =================================================================
Type        Field       Bits  Description
==========  ==========  ====  =================================================================
tx_tuser_t  flow_label  20    Flow label of the connection (bits 20:1).
tx_tuser_t  pkt_abort   1     Discard this packet (bit 0). Valid on the last beat.
rx_tuser_t  sec_err     1     The security engine rejected this packet. It may be raised on any
                              beat and is taken on every beat up to and including the last.
==========  ==========  ====  =================================================================

5 ULP contract
==============

The block relies on the following rules at the ULP side. A ULP that breaks one
gets undefined results on the connection concerned, and simulation assertions
report the breach.

5.1 Handles and tags
--------------------

The initiator tag is the ULP's own. The block returns it unchanged in the
completion record and with each beat of pull payload, and does not require it to
be unique.

The target handle is assigned by the block when it delivers a request. The ULP
answers every delivered request exactly once, with the handle and connection it
received. A pull re-delivered after RNR carries the same handle again and is
answered again. A response whose handle no longer names a delivered, unanswered
request of that connection (because the connection was torn down or the request
was reclaimed) is stale. It is taken and dropped, and if it is TRSP_ACCEPT of a
pull, its release is presented at once.

5.2 Segmentation and lengths
----------------------------

A transaction is one request packet, and the ULP segments larger messages
itself. A push length, a pull request length and a pull response length are at
most MTU - 64 bytes. A request longer than that, or for a connection that is not
open, or with a generation other than the connection's, completes with
CPL_BAD_REQ (section 8.4). The block does not compare the length of a pull
response with the length requested.

5.3 Request order
-----------------

The block accepts at most one request per cycle across the two request streams,
and alternates between them when both are valid. RSNs are assigned per
connection in the order of acceptance. On an ordered connection a ULP that needs
one request to precede another presents the later request only after the earlier
one has been accepted.

5.4 Target responses
--------------------

On an ordered connection the target ULP answers requests in the order they were
delivered. Once it answers the request with RSN r with TRSP_RNR, it also answers
with TRSP_RNR every request of that connection with an RSN after r that is
delivered before r is delivered again (ordered-RNR rule). The rule ends when r
is delivered again. A TRSP_RNR for a pull given later than REG_TGT_TIMEOUT plus
two timer ticks (REG_TIMER) after the pull was last presented is stale and binds
nothing, because the block has then answered the pull itself (section 9.10).
The ULP must not answer a pull with TRSP_RNR between REG_TGT_TIMEOUT and
REG_TGT_TIMEOUT plus two timer ticks after its presentation, because it cannot
tell whether the answer or the target timer was taken first (section 10). On an
unordered connection responses may come in any order.

A push must be answered promptly. A push left unanswered for longer than the
peer's retry budget (section 6.4) makes the peer's connection reach its retry
limit.

5.5 Buffer lifetime
-------------------

The initiator ULP keeps the payload of a push unchanged at its address until the
completion record of the push has been taken. A retransmission that was already
queued when the push was acknowledged can still read the payload after the
completion record, so the address must stay readable until the connection is
torn down or the ULP reuses it for a later push. The receiver discards the data
of such a read, because its PSN is already acknowledged.

The target ULP keeps the data of a pull response readable until the release for
its handle has been taken. A release is presented exactly once for every
TRSP_ACCEPT of a pull, once the pull-data base of the connection has passed its
PULL_DATA or the pull has been abandoned (teardown, connection error, retry
limit, stale response), and no read of its data is in progress or queued. A
bitmap bit that data-acknowledges the PULL_DATA above the base does not present
the release. No release is presented for TRSP_RNR or
TRSP_CIE. The descriptor is freed before its release is taken. Releases wait
in a queue of POOL entries. While POOL releases are owed (accepted pull answers
whose release the ULP has not taken), the block holds ``tgt_rsp_ready_o`` low
for the next pull acceptance, and target responses behind it wait too. The ULP
must therefore never make taking a release depend on its responses being
taken.

6 Connections
=============

6.1 States and generation
-------------------------

Each connection index has a state on the send side and on the receive side. The
states are those of ``conn_state_e`` below.

===========  =====  ================================================================================
State        Value  Meaning
===========  =====  ================================================================================
CONN_CLOSED  0      Not set up, or torn down. Requests complete with CPL_BAD_REQ and packets are
                    dropped.
CONN_OPEN    1      In service.
CONN_UNSYNC  2      Receive side only. Set up without knowledge of the peer's sequence numbers
                    (section 9.8).
CONN_ERROR   3      The retry limit was reached (section 9.11). Nothing is sent, packets are
                    dropped, and requests complete with CPL_BAD_REQ.
===========  =====  ================================================================================

Software sets a connection up with the SETUP command (section 12.5), which gives
the generation, the peer's connection ID, ordering, windows, scheduling weight,
flow label and the initial RSN and PSNs of both directions. Teardown increments
the generation. A packet carries the connection index and generation of the
receiver in its destination connection ID, and a packet whose generation differs
from that of the connection is dropped. Both ends of a connection are set up
with the same ordering, the same windows and matching sequence numbers (the
transmit values of each end equal the receive values of the other).

6.2 Sequence spaces and windows
-------------------------------

Each direction of a connection has four 24-bit sequence spaces: the RSN of
requests and the PSNs of the push-data, request and pull-data windows. Every
comparison uses serial-number arithmetic modulo 2^24, in which a precedes b when
(a - b) mod 2^24 has bit 23 set. The sender assigns RSNs at acceptance and PSNs
at first transmission. A PUSH_DATA takes its PSN from the push-data window, a
PULL_REQ from the request window and a PULL_DATA from the pull-data window of
the target that sends it. A PULL_DATA carries the RSN of the pull it answers and
consumes no RSN. A filling RESYNC keeps the window of the packet it replaces.

The window sizes set at SETUP bound both ends. ``data_win`` (1 to DATA_WIN)
sizes the push-data window and the pull-data window alike, and ``req_win`` (1
to REQ_WIN) sizes the request window. The sender sends a new packet only when
its PSN is less than the oldest unacknowledged PSN of its window plus the
window size. Packets of the data windows are also bounded by the congestion
window (section 6.5). The receiver keeps a base for each window: the lowest
push-data PSN not yet data-acknowledged, the lowest request PSN not yet
acknowledged and the lowest pull-data PSN not yet received. It accepts a PSN p
when 0 <= (p - base) mod 2^24 < window, treats a PSN below the base as a
duplicate, and drops a PSN beyond the window. Retransmissions and filling
RESYNCs reuse PSNs already inside the window. Apart from the RSN order of first
transmissions on an ordered connection (section 8.3), no window holds back a
packet of another.

No RSN or PSN is used twice within the packet lifetime, so a serial comparison
never meets values more than half the space apart. The windows ensure this
within one use of a connection. Across a teardown or a reset, software must
choose the sequence numbers given at SETUP to keep it.

6.3 Acknowledgment
------------------

A push-data packet is acknowledged when it is data-acknowledged: a push when its
target ULP accepts it, and a filling RESYNC when it is applied. A pull-data
packet is data-acknowledged when it is admitted, because its payload is then in
the block's own pull-data buffer. This holds for an error PULL_DATA and for a
PULL_DATA that turns out to be stale, and a fill of a pull-data PSN is
data-acknowledged when it is applied. The pull-data base therefore advances at
admission, and the initiator ULP taking the payload adds nothing. A
request-window packet is acknowledged when it is received. On an ordered
connection a PULL_REQ is acknowledged only once every request with an earlier
RSN is acknowledged, so it waits for each earlier push to be accepted or filled.
Until then it is received but not acknowledged, and a copy that arrives again is
a duplicate. A PULL_REQ that arrives while another waits also waits, and it
extends the wait of both to the last push received before it, so the waiting
PULL_REQs are acknowledged together. Meanwhile every ACK reports req_cum at the
first waiting PULL_REQ and no req_rx bits. Each acknowledgment is an ack event,
except that a waiting PULL_REQ counts as one when it arrives. Its ack-request
flag takes effect when it becomes acknowledged. The receiver sends one ACK for
several ack events, at the first of the following:

* The count of ack events since the last ACK reaches REG_ACK_THR. A value of 0
  or 1 acknowledges every event.
* REG_ACK_DELAY ns have passed since the first ack event not yet acknowledged.
* A packet with the ack-request flag becomes acknowledged, a duplicate arrives,
  or a packet is received above a PSN of its window that is still missing. The
  ACK is then sent at once.

The ACK is an EACK when any PSN above a base is marked in the receiver's
bitmaps, and a BACK otherwise. It reports all three windows. Its echo fields
name one data packet, giving its send time t1, its PSN and window, and its hold
time (the send time of the ACK minus the arrival of the packet). The echo fields
are written at every admitted data packet, at every push accepted by the target
ULP and at every fill that frees a CIE record. While a received push awaits its
ULP answer, packets of the request and pull-data windows leave them unchanged,
so the ACK echoes the held push and its hold time is the end-host delay. The
first beat of the ACK is presented on TX within 16 cycles after the event that
triggers it, not counting the cycles in which the transmit port is busy ahead of
it: cycles with ``tx_tready_i`` low, the remaining beats of a packet already
started, control packets queued before it and a data packet that goes first
under the rule of section 4.5.

The sender processes an ACK as follows. PSNs below the three reported bases are
acknowledged. Bitmap bits mark further outstanding PSNs as data-acknowledged
(``data_ack``, ``pdata_ack``) or received (``data_rx``, ``req_rx``, and
``pdata_ack``, which reports both). A reported base that precedes the sender's
own base of that window or passes its next PSN is ignored together with the
bitmaps of that window, and marks are only ever added, so an ACK overtaken by a
newer one changes nothing. The ``base_rx`` flag marks the push-data PSN at
data_cum as received. A push completes with CPL_OK exactly once, when its PSN is
first data-acknowledged, by a bitmap bit or by the base. The descriptor of a
packet stays on its window until the cumulative base passes it. Every BACK or
EACK of an open connection is an event of the rate-update engine (section 6.5).

Each window has its own retransmission mark, the highest PSN of the window ever
sent with the retx flag, which lapses once the window's base passes it. The
sender takes a delay sample from the ACK unless the echoed PSN is at or below
the mark of the echoed window (Karn's rule), or the echoed packet is no longer
outstanding when the ACK arrives (its PSN below the window's base or not below
its next PSN). An echo below the base can be that of a copy sent before a resend
whose mark has lapsed since. With t4 the ACK's arrival time, the fabric delay is
(t4 - t1) - hold, clamped at 0, and the end-host delay is hold.

6.4 Loss detection and retransmission
-------------------------------------

Loss is detected per window in the manner of RACK-TLP. Each window keeps the
send time of the newest packet reported received, which is the echoed send time
t1 of every ACK whose base of the echoed window is accepted (section 6.3). A
packet that has not been reported received is declared lost when a packet of its
window sent at least REG_REORDER ns after it has been reported received, or when
REG_REORDER ns have passed since a packet of its window sent after it was
reported received. The push at data_cum counts as reported received when the
ACK sets ``base_rx``, so a push that the target ULP holds at the base while it
accepts later ones is not sent again. At a reorder expiry the push at data_cum
is declared lost only when a later push is marked data-acknowledged.

The sender examines the outstanding packets of each window in PSN order, up to
the highest PSN that the ACK reports received. It passes a packet reported
received or marked data-acknowledged, declares lost and passes a packet that the
first rule makes lost, and stops at any other packet, where the next ACK
resumes. When a window stops at a packet last sent before the newest packet
reported received, and no other window of its connection waits, the
retransmission timer is armed for REG_REORDER ns. At its expiry the packet at
which each waiting window stopped is declared lost, and the timer is armed again
for the probe or the RTO. An ACK that advances a base re-arms the timer as
described below and ends every wait. An ACK whose search passes the packet at
which the last waiting window stopped ends that wait too, and re-arms the timer
for the probe, if it is armed and due first, or for the current RTO. A packet is
declared lost by these rules at most once, so a packet whose second transmission
is lost is recovered by the probe or the RTO. Each ACK or reorder expiry that
declares packets lost gives the rate-update engine one Retransmission event.

Neither the bitmaps nor the loss search make the sender pass over the whole
window for an ACK. Over its life an outstanding packet is examined at most once
by the loss search, once at a reorder expiry and once by the walk that applies
the data-acknowledged bits. That walk restarts at the base only for an ACK that
data-acknowledges a packet of its window that the walk has already passed while
the packet was received or missing, and it then examines each packet up to the
highest one data-acknowledged once more.

When packets are outstanding and the timer expires while it is armed for the
probe, the newest outstanding packet of each window is sent again as a probe
with the ack-request flag set. The probe is timed from the departure of the
newest outstanding packet, its send time t1 (section 7.3). A kept packet
(section 9.1) that is the newest outstanding packet of its window is left out
of this timing, because it is sent again after each refusal delay. An expiry
that comes before that packet has been on the wire for REG_TLP ns sends no probe and arms the timer again for REG_TLP ns
after its departure, or for REG_TLP ns from the expiry while the packet still
waits to leave. Such an expiry counts neither as a probe nor as a retry. After
the first probe the timer is armed for REG_TLP ns again, under the same timing
rule, and its expiry sends a second probe of the newest outstanding packet. The
timer is then armed for the current RTO. An expiry is taken as the second probe
when the newest outstanding packet of every window it would probe has already
been sent again. Both probes count in ST_TLP. The second probe recovers a packet
whose ACK and the ACK of its first probe were both lost without an RTO.

Every expiry of the timer armed for the probe, whether or not the timing rule
lets it send a probe, also sends the oldest outstanding packet of a window again
when that packet has been sent again before, no later packet of the window has,
and a packet of the window that left after its latest copy has been reported
received. This holds from the arrival of that report, with no REG_REORDER wait.
A lost packet and a probe are sent again through the retransmission queue,
which has strict priority over new packets and is not limited by the windows or
by pacing. On an ordered connection request packets that are sent again leave in
RSN order. The exception is a kept packet or a fill (sections 9.1 and 9.7) that
falls due before the NACK_OOS or NACK_UNSYNC that starts a resend walk reaches
the sender, or before the RTO expiry that starts the walk. It falls due when its
refusal delay ends, or when the sender takes the host-read error, the NACK_CIE
or the transaction timeout that makes the fill. The sender queues it for sending
then, and a packet queued for sending is not called back, so it may leave from
the transmit backlog of section 10 after the walk has started and ahead of the
walk's resends of earlier RSNs. It is exempt from RSN order against those
resends alone, and the walk's resends keep RSN order among themselves. A kept
packet or a fill that falls due while the walk of its own window is under way
and has already passed it is sent through the retransmission queue (section
9.1). It may leave after the resends that the walks of its connection took
for sending before it fell due, and it is exempt from RSN order against those
resends alone. A fill made while its own window is refused also leaves
through the retransmission queue (section 9.1), and it is exempt from RSN
order against that window's kept packet. The target drops it unreceived
during its RNR block (section 9.3), and it is sent again with the rest of
the window. A packet that the scheduler has taken for sending before a
refusal of the other window or a NACK reaches the sender, or before an RTO
expiry, is not recalled (section 10) and may leave after that event, within
the bound of section 10 while TX takes data at the line rate.

The retransmission timeout (RTO) is REG_RTO_MIN x 2^b, at most REG_RTO_MAX,
where b counts consecutive expiries and returns to 0 when an ACK advances any
base or marks a new PSN. At expiry each window starts a resend walk, described
below, so all outstanding packets that are not data-acknowledged are sent
again, including packets reported received but not data-acknowledged. The
retry count equals b. The expiry that would make it exceed REG_RETRY_LIMIT
instead puts the connection into the error state (section 9.11). Timers fire no
earlier than their expiry and at most two timer ticks (REG_TIMER) after it, also
when commands take two of every three issue slots of the timer wheel at full
load. The bound holds for tick_shift 1 (a 2 ns tick) and above, and smaller
values are not supported. The wheel passes at most one tick per cycle (1.876
ns), so with a 1 ns tick it lags time more with every cycle.

A resend walk sends a window's outstanding packets again in PSN order, from
its base to the window's next PSN. In a refused window it ends below the kept
packet, whose delay is still running. An RTO expiry starts walks in all three
windows, NACK_OOS in the push-data and request windows (section 9.5), and
NACK_UNSYNC in all three (section 9.8). Only windows with packets to resend and
no walk under way start one, so an RTO or NACK_OOS never restarts a walk. A
parked walk (section 9.1) is not under way and starts again at the base.
NACK_UNSYNC is the exception. In every window with packets to resend it starts
the walk again at the base, so the packets that a walk under way has already
passed are sent again or filled. The walks follow these rules.

* A walk passes packets marked data-acknowledged and packets that wait in the
  retransmission queue. It sends every other packet once, with the retx and
  ack_req flags, paced like new data but not limited by the window or cwnd. A
  walk started by NACK_UNSYNC sends the acknowledged packets as fills instead
  (section 9.8). A packet once sent as such a fill is no longer passed as
  data-acknowledged. Until its window's base passes it, every later walk, the
  probe and the loss rules above treat it as not acknowledged, and it is sent
  again as the fill.
* These walks go ahead of new packets of every connection, and connections
  with walks take turns, each turn passing or sending at most 8 packets. A
  paced connection continues its walk through its own picks, and so does the
  rest of a refused window (section 9.1).
* While a window's walk is under way, no new packet of that window is sent. On
  an ordered connection a walk of the push-data or the request window holds
  the new packets of both, and the two walks are merged by RSN. Each step
  sends the packet with the lower RSN of the two positions, so resends of
  both windows leave in RSN order. Kept packets and fills given to the walks
  (section 9.1) are steps of the same merge. Neither walk passes the RSN of
  a packet of the other window that a refusal holds back, as section 9.1
  describes. The pull-data walk takes part in no RSN comparison and follows
  the other two.
* An ACK that moves the base past a walk's position moves the walk to the new
  base. A refusal accepted in the window during a walk cuts the walk at the new
  kept packet.
* While a walk of the connection is under way the RTO does not expire. An
  expiry in that time re-arms the timer for the current RTO, with no retry, no
  change of b and no rate-update event. When the connection's last walk ends,
  the RTO runs from the departure of the last packet the walks sent, unless
  a refusal has named that packet since. An expiry
  that comes before that packet has been on the wire for the current RTO
  re-arms the timer for the current RTO after its departure, or for the
  current RTO from the expiry while the packet still waits to leave, again
  with no retry, no change of b and no rate-update event. An ACK that advances
  a base re-arms the timer as described below, and from then on the last
  resent packet no longer delays the RTO.

The acknowledgment processor's job for an RTO expiry, NACK_OOS or NACK_UNSYNC
takes at most 16 cycles, whatever the window size, the wire or host reads, and
so does its job for a teardown or a retry limit, which leaves the connection's
lists to a background walk (section 9.12, architecture section 7.2).

A refusal makes the packets of its window from the kept packet on exempt from
the probe and the RTO until the window's delay has ended, so an RTO walk of the
window ends below the kept packet. They stay exempt from
RACK until the kept packet has been acknowledged and the window's resend of
section 9.1 has ended, so the kept packet sent again never makes RACK declare
the packets after it lost. When the resend ends, the loss search of the window
resumes after its last outstanding packet, so a copy sent by the resend that is
lost again is recovered by the probe or the RTO, within the bound given below
for a stalled window. An exempt packet is neither declared lost, nor sent as a
probe, nor sent again at an RTO expiry.

When a packet is sent for the first time while nothing of the connection is
outstanding, the retransmission timer is armed for the probe, REG_TLP ns, if
REG_TLP is not 0 and shorter than REG_RTO_MIN (at most REG_RTO_MAX), and for
that RTO otherwise. ACK processing re-arms it by the same
rule whenever an ACK advances a base, re-arms it for the current RTO after the
second probe and after each RTO expiry, and cancels it when nothing remains
outstanding.

A window is stalled when an ACK re-armed the timer while the window had packets
outstanding and was neither refused nor resending, and no ACK has advanced its
base since. A later refusal or walk in the window does not end the stall. The
push-data window does not stall on an ACK that sets ``base_rx``, because the
target ULP holds the push at its base. The expiry set by that re-arm, or by a
later probe or RTO of the connection, is the expiry of the stalled window. While
a window of the connection is stalled, a re-arm by an ACK, and a re-arm at the
end of a reorder wait or after a reorder expiry of another window, sets the
earlier of its own expiry and that of the stalled window, and keeps the kind
(probe or RTO) of the one it sets. An ACK that would arm the probe keeps the
expiry of the stalled window when that is for the RTO, because a probe sends
only the newest packets and a packet below them may need the RTO. While any
window with packets to probe is stalled, the timing rule of the probe looks at
the newest outstanding packets of the stalled windows only, and the probe still
sends the newest packet of every window. The ACKs of one window therefore never
put off the probe or the RTO that another window waits for. A window whose
packets no rule of the loss search can declare lost is served by the probe, or
by the RTO when no probe is armed, no later than one timer period (REG_TLP, or
the current RTO) after the first ACK that re-arms the timer while its base
stands still, plus REG_REORDER when another window of the connection arms the
reorder timer in that time.

A packet sent again carries the retransmission flag. It keeps its PSN, RSN and
handle and rereads its payload from host memory, unless it has been turned
into a fill or an error PULL_DATA (sections 9.7 and 9.9).

6.5 Congestion control and pacing
---------------------------------

The rate-update engine keeps for each connection a fabric window, an end-host
window, a round-trip estimate, the time of the last decrease, the state of the
current round and a count of congested rounds. Windows are unsigned 12.10 fixed
point in packets and are written below as raw integers W, in which one packet
is 1,024. Every step of the arithmetic rounds down. Where a rule compares a time
with the round-trip estimate, an ACK with a delay sample uses its new estimate.
The engine uses the reciprocal table and the functions below.

=========  =========================================================================================
Term       Definition
=========  =========================================================================================
lead(x)    Position of the leading one of x, and 0 for x = 0.
R[i]       Reciprocal table, R[i] = min(round(2^24 / (256 + i)), 65,535) for i = 0 to 255.
r(x)       R[i] with i = floor(x x 2^(8 - lead(x))) - 256, the eight bits below the leading one.
clamp(W)   W limited to [REG_RUE_CWND_MIN, REG_RUE_CWND_MAX].
=========  =========================================================================================

The engine takes the events listed below, one at a time per connection. In the
table, d is a window's delay and T its target (the fabric delay against
REG_RUE_FABRIC for the fabric window, the end-host delay against REG_RUE_HOST
for the end-host window). A decrease is allowed when at least one round-trip
estimate has passed since the time of the last decrease.

=======================  ===========================================================================
Event                    Effect
=======================  ===========================================================================
SETUP                    Both windows are set to clamp(data_win x 1,024), the round-trip estimate to
                         REG_RUE_FABRIC + REG_RUE_HOST, the count and the time of the last decrease
                         to 0, with no round yet. The flow label is taken from the command. SETUP
                         produces no result, and the scheduler starts with cwnd equal to that window
                         and no pacing gap. The limits in force when SETUP is written apply.
ACK with a delay sample  For each window, if d < T the window is increased. Otherwise, if a decrease
                         is allowed, it is decreased with factor f = min(floor(REG_RUE_BETA x ratio
                         / 2^16), REG_RUE_MD_MAX). The round-trip estimate becomes the sum of the
                         fabric and end-host delays, at most 2^32 - 1.
ACK without a sample     Windows and round-trip estimate are unchanged.
Retransmission           If a decrease is allowed, the fabric window is decreased with f =
                         REG_RUE_MD_MAX.
RTO                      Both windows are decreased with f = REG_RUE_MD_MAX, whether or not a
                         decrease is allowed.
=======================  ===========================================================================

Refusals are not congestion signals. A NACK_RNR or NACK_RESOURCE gives the
engine no event, and a packet sent again after a refusal delay (section 9.1) is
no retransmission event.

The steps are computed as follows.

==========  ========================================================================================
Step        Result
==========  ========================================================================================
Increase    W' = clamp(W + floor(REG_RUE_AI x acked x r(c) / 2^(4 + p))), where c = max(W, 1,024),
            p = lead(c) and acked is the sum of the advances of the push-data and pull-data
            bases that the ACK reports, at most 4,095. The increment saturates at 2^22 - 1.
Ratio       ratio = min(floor(floor((d - T) / 2^s) x r(d) / 2^(lead(d) - s)), 65,535), where s =
            max(lead(d) - 15, 0). It is about 2^16 x (d - T) / d.
Decrease    W' = clamp(W - floor(W x f / 2^16)). Any decrease records the event time as the time of
            the last decrease.
cwnd        The smaller of the two windows.
Pacing gap  0 when cwnd is at least 1,024. Otherwise floor(rtt x r(e) / 2^(6 + lead(e))) ns, at
            most 2^32 - 1, where e = max(cwnd, 1) and rtt is the new round-trip estimate.
==========  ========================================================================================

Each event other than SETUP also counts rounds. The first event after SETUP
opens a round, and the first event at least one round-trip estimate after the
start of a round closes it and opens the next. A round is congested when an
event in it is an ACK with a fabric delay at or above REG_RUE_FABRIC, a
retransmission or an RTO. When a round closes, the congested-round count is
incremented if the round was congested and cleared otherwise, so an event that
decreases both windows counts once. When the count
reaches REG_RUE_REPATH (0 disables repathing), the flow label of the connection
steps once and the count is cleared. A step shifts the label left by one and
fills bit 0 with bit 19 XOR bit 16 (an LFSR with taps 20 and 17), and a result
of 0 is replaced by 1. The packets of the connection carry the new flow label in
TUSER from then on.

Each event other than SETUP gives a result, the cwnd and the pacing gap, which
is written into the scheduler's parameter RAM within 100 cycles of the last beat
of the triggering ACK on RX, however many descriptors the ACK releases.

The congestion window bounds each data window on its own. A new PUSH_DATA or
PULL_DATA is sent only while next - una of its window (the packets sent and not
yet below the base) is less than min(data_win, max(1, floor(cwnd))), with cwnd
in packets. A connection that sends pushes and pull data at once can therefore
have up to twice cwnd in flight. Pacing applies to every data packet of the
push-data and pull-data windows that the scheduler picks, new packets and the
resends of section 9.1 alike. A connection with a pacing gap sends one packet
per visit, and its paced packets are spaced by at least the gap. When the gap
changes, the next packet keeps the slot booked at the previous departure, and
the new gap spaces the packets after it. Pull requests are neither limited by
cwnd nor paced. A paced connection waits in a wheel of 128 slots of 64 ns, and a
gap longer than the wheel laps it.

Connections are served in rounds. In each round every connection on the ring is
visited once and sends up to its weight (REG_CMD_ARG2, 0 counts as 1) in
packets. A connection woken during a round joins the next round.

7 Wire format
=============

7.1 Framing and byte order
--------------------------

A packet starts with a header whose size is 32, 64 or 96 bytes and includes the
4-byte destination connection ID. Payload follows the header at byte 64 in the
packets that have one. The header is the image of a packed struct of
``hrm_pkg``: fields in declaration order are in wire order, byte 0 first, and a
multi-byte field is big-endian (its most significant byte first). Within a byte,
bit 7 is the most significant. Byte k of the packet travels on bits 8k+7:8k of
the beat that holds it. Reserved fields are sent as zero and ignored on receipt.

7.2 Packet types
----------------

The packet types are listed below with their type value (``pkt_type_e``), their
header size and the window they occupy.

=========  =====  ============  ===================  ===============================================
Type       Value  Bytes         Window               Purpose
=========  =====  ============  ===================  ===============================================
PUSH_DATA  0x01   64 + payload  push-data            Push request with its payload.
PULL_REQ   0x02   64            request              Pull request.
PULL_DATA  0x03   64 + payload  pull-data            Pull response with its payload, or with no
                                                     payload and an error.
RESYNC     0x04   32            any of three, or     Fill of one PSN, or full resynchronization.
                                none
BACK       0x05   32            none                 Cumulative acknowledgment of the three
                                                     windows.
EACK       0x06   96            none                 BACK followed by bitmaps.
NACK       0x07   32            none                 Refusal of one packet, or a request for
                                                     resynchronization.
=========  =====  ============  ===================  ===============================================

7.3 Common header
-----------------

PUSH_DATA, PULL_REQ and PULL_DATA begin with the 32-byte base header
(``hdr_base_t``) shown below.

=====  =============  ====  ========================================================================
Bytes  Field          Bits  Description
=====  =============  ====  ========================================================================
0      dst_cid.gen    8     Generation of the receiver's connection.
1-3    dst_cid.index  24    Receiver's connection index.
4      pkt_type       8     Packet type.
5      flags          8     Flags (section 7.4).
6      kind           8     0, except in an error PULL_DATA (section 7.5).
7      code           8     0, except in an error PULL_DATA.
8      rsvd0          8     Reserved.
9-11   psn            24    PSN in the packet's window.
12     rsvd1          8     Reserved.
13-15  rsn            24    RSN of the request. PULL_DATA: RSN of the pull it answers.
16-23  timestamp      64    Send time t1, the time of the cycle in which the first beat is first
                            presented (section 3). It stays stable while tx_tready_i is low.
24-27  handle         32    PUSH_DATA, PULL_REQ: sender's descriptor index (low 12 bits, rest zero).
                            PULL_DATA: the handle of the PULL_REQ it answers.
28-29  length         16    PUSH_DATA, PULL_DATA: payload bytes. PULL_REQ: requested bytes.
30-31  rsvd2          16    Reserved.
=====  =============  ====  ========================================================================

A handle is interpreted only by the end that issued it. The other end echoes all
32 bits unchanged, in the handle field of a PULL_DATA or a NACK.

7.4 Flags
---------

The flags byte (``pkt_flags_t``) is used by all packet types. Its bits are
listed below.

===  ===========  ==================================================================================
Bit  Field        Set when
===  ===========  ==================================================================================
7    ordered      PUSH_DATA, PULL_REQ and PULL_DATA of an ordered connection. In a filling RESYNC:
                  the filled packet was a request of an ordered connection, so its RSN counts.
6    ack_req      The receiver is to acknowledge at once. Set on a first transmission that takes
                  the last place the window (and for a data window, cwnd) allows, on a probe and
                  on every packet sent again.
5    retx         The packet is sent again. Also set on a filling RESYNC and on the error PULL_DATA
                  that replaces an aborted PULL_DATA.
4    full_resync  RESYNC: a full resynchronization.
3-2  window       ``win_e`` of the packet: WIN_DATA (0, push-data), WIN_REQ (1, request) or
                  WIN_PDATA (2, pull-data). Value 3 is reserved. BACK, EACK: window of the echoed
                  PSN. NACK: window of the packet it answers. Full RESYNC: 0.
1    error        PULL_DATA: an error response with no payload.
0    base_rx      BACK, EACK: the push-data PSN at data_cum has been received and is not yet
                  data-acknowledged, because the target ULP holds it or because it was answered
                  TRSP_CIE and its fill has not arrived. Reserved in other types.
===  ===========  ==================================================================================

The window of a PUSH_DATA, PULL_REQ or PULL_DATA is the one its type names
(section 7.2).

7.5 PUSH_DATA, PULL_REQ and PULL_DATA
-------------------------------------

The 64-byte data header (``hdr_data_t``) is the base header followed by the
fields below.

=====  ==========  ====  ===========================================================================
Bytes  Field       Bits  Description
=====  ==========  ====  ===========================================================================
0-31   base        256   Base header (section 7.3).
32-47  ulp_hdr     128   ULP header. PUSH_DATA, PULL_REQ: from the request. PULL_DATA: the ULP
                         header of the pull request, echoed.
48-51  src_handle  32    Sender's own descriptor index (low 12 bits, rest zero). A NACK of the
                         packet echoes it.
52-63  rsvd        96    Reserved.
=====  ==========  ====  ===========================================================================

An error PULL_DATA has the error flag set, length 0 and no payload. Its ``kind``
and ``code`` bytes give the error as listed below.

+------+----------+----------------------------------------------------+---------------------------+
| kind | code     | Meaning                                            | Initiator status          |
+======+==========+====================================================+===========================+
| 0x02 | ULP code | The target ULP answered TRSP_CIE.                  | CPL_CIE with the code     |
+------+----------+----------------------------------------------------+---------------------------+
| 0x00 | 0x01     | Host-read error at the target.                     | CPL_REMOTE_ERR, code 0x01 |
+------+----------+----------------------------------------------------+---------------------------+
| 0x00 | 0x02     | The target ULP did not answer within               | CPL_REMOTE_ERR, code 0x02 |
|      |          | REG_TGT_TIMEOUT.                                   |                           |
+------+----------+----------------------------------------------------+---------------------------+

7.6 RESYNC
----------

The 32-byte RESYNC header (``hdr_resync_t``) is shown below.

+-------+-----------+------+---------------------------------+-------------------------------------+
| Bytes | Field     | Bits | Filling RESYNC                  | Full RESYNC                         |
+=======+===========+======+=================================+=====================================+
| 0-3   | dst_cid   | 32   | Receiver's connection ID.       | Receiver's connection ID.           |
+-------+-----------+------+---------------------------------+-------------------------------------+
| 4     | pkt_type  | 8    | 0x04                            | 0x04                                |
+-------+-----------+------+---------------------------------+-------------------------------------+
| 5     | flags     | 8    | full_resync 0, window of the    | full_resync 1, other flags 0.       |
|       |           |      | filled PSN, ordered as in       |                                     |
|       |           |      | section 7.4.                    |                                     |
+-------+-----------+------+---------------------------------+-------------------------------------+
| 6-8   | pdata_psn | 24   | Reserved.                       | Sender's oldest unacknowledged      |
|       |           |      |                                 | pull-data PSN (its next pull-data   |
|       |           |      |                                 | PSN if none).                       |
+-------+-----------+------+---------------------------------+-------------------------------------+
| 9-11  | psn       | 24   | Filled PSN.                     | Sender's oldest unacknowledged      |
|       |           |      |                                 | push-data PSN (its next push-data   |
|       |           |      |                                 | PSN if none).                       |
+-------+-----------+------+---------------------------------+-------------------------------------+
| 12    | rsvd2     | 8    | Reserved.                       | Reserved.                           |
+-------+-----------+------+---------------------------------+-------------------------------------+
| 13-15 | rsn       | 24   | RSN of the replaced packet.     | RSN chosen as in section 9.8.       |
+-------+-----------+------+---------------------------------+-------------------------------------+
| 16-23 | timestamp | 64   | Send time t1.                   | Send time t1.                       |
+-------+-----------+------+---------------------------------+-------------------------------------+
| 24    | rsvd3     | 8    | Reserved.                       | Reserved.                           |
+-------+-----------+------+---------------------------------+-------------------------------------+
| 25-27 | req_psn   | 24   | Reserved.                       | Sender's oldest unacknowledged      |
|       |           |      |                                 | request PSN (its next request PSN   |
|       |           |      |                                 | if none).                           |
+-------+-----------+------+---------------------------------+-------------------------------------+
| 28-31 | rsvd4     | 32   | Reserved.                       | Reserved.                           |
+-------+-----------+------+---------------------------------+-------------------------------------+

A filling RESYNC occupies its PSN in its window and is retransmitted like any
packet until acknowledged. A full RESYNC occupies no PSN and is not
retransmitted by loss detection. Each NACK_UNSYNC draws a new one.

7.7 BACK
--------

The 32-byte BACK header (``hdr_ack_t``) is shown below. An EACK begins with the
same 32 bytes.

=====  =========  ====  ============================================================================
Bytes  Field      Bits  Description
=====  =========  ====  ============================================================================
0-3    dst_cid    32    Receiver's connection ID (the data sender's connection).
4      pkt_type   8     0x05 (BACK) or 0x06 (EACK).
5      flags      8     window gives the window of echo_psn, and base_rx is set as in section 7.4.
                        Other flags are 0.
6-8    pdata_cum  24    Pull-data base: the lowest pull-data PSN not yet received.
9-11   data_cum   24    Push-data base: the lowest push-data PSN not yet data-acknowledged.
12     rsvd2      8     Reserved.
13-15  req_cum    24    Request base: the lowest request PSN not yet acknowledged.
16-23  echo_t1    64    Send time t1 of the echoed packet.
24     rsvd3      8     Reserved.
25-27  echo_psn   24    PSN of the echoed packet.
28-31  hold_ns    32    ACK send time minus the echoed packet's arrival, in ns, with the send time
                        taken as for t1 (section 7.3).
=====  =========  ====  ============================================================================

7.8 EACK and bitmap encoding
----------------------------

The 96-byte EACK (``hdr_eack_t``) appends four bitmaps to the BACK header, as
listed below.

=====  =========  ====  ==============================================================
Bytes  Field      Bits  Bit i set means
=====  =========  ====  ==============================================================
0-31   ack        256   BACK header with pkt_type 0x06.
32-47  data_ack   128   Push-data PSN (data_cum + 1 + i) mod 2^24 is data-acknowledged.
48-63  data_rx    128   Push-data PSN (data_cum + 1 + i) mod 2^24 is received.
64-71  req_rx     64    Request PSN (req_cum + 1 + i) mod 2^24 is received.
72-87  pdata_ack  128   Pull-data PSN (pdata_cum + 1 + i) mod 2^24 is received, and so
                        data-acknowledged.
88-95  rsvd       64    Reserved.
=====  =========  ====  ==============================================================

Each bitmap is one big-endian field, so bit i is bit (i mod 8) of byte (last
byte of the field) - floor(i / 8). For ``data_ack``, bit 0 (PSN data_cum + 1) is
bit 0 of byte 47 and bit 127 (PSN data_cum + 128) is bit 7 of byte 32.
``data_rx``, ``req_rx`` and ``pdata_ack`` are laid out in bytes 48 to 63, 64 to
71 and 72 to 87 in the same way. A data-acknowledged push-data PSN has both its
data_ack and data_rx bits set. The pull-data window has one bitmap, because a
PULL_DATA is data-acknowledged at admission. Bits for PSNs at or beyond the
receiver's base plus its window are zero. The bitmaps have the same width in all
builds.

The PSN of a bit is computed modulo 2^24, so a bitmap may straddle the wrap of
the sequence space. With data_cum = 0xFFFFFE, for example, data_ack bit 0 stands
for PSN 0xFFFFFF, bit 1 for PSN 0x000000 and bit 2 for PSN 0x000001.

7.9 NACK
--------

The 32-byte NACK header (``hdr_nack_t``) is shown below. A NACK answers one
packet and echoes its PSN, RSN and source handle, except where the table says
otherwise.

=====  ========  ====  =======================================================
Bytes  Field     Bits  Description
=====  ========  ====  =======================================================
0-3    dst_cid   32    Receiver's connection ID (the refused packet's sender).
4      pkt_type  8     0x07.
5      flags     8     window of the packet answered. Other flags are 0.
6      kind      8     NACK kind, listed below.
7      code      8     CIE: the ULP code. Otherwise 0.
8      rsvd0     8     Reserved.
9-11   psn       24    PSN of the refused packet.
12     rsvd1     8     Reserved.
13-15  rsn       24    RSN of the refused packet. OOS: the expected RSN.
16-19  retry_ns  32    RNR and RESOURCE: the retry delay in ns. Otherwise 0.
20-23  rsvd2     32    Reserved.
24-27  handle    32    src_handle of the refused packet (0 for a RESYNC).
28-31  rsvd3     32    Reserved.
=====  ========  ====  =======================================================

The NACK kinds (``nack_kind_e``) are listed below.

+---------------+-------+-------------------------------------+------------------------------------+
| Kind          | Value | Sent when                           | Sender's action                    |
+===============+=======+=====================================+====================================+
| NACK_RNR      | 0x01  | The target ULP answered a push with | After the delay, sends the kept    |
|               |       | TRSP_RNR, admission refused a       | packet of the window again, and    |
|               |       | PUSH_DATA or PULL_DATA, or the RNR  | once it is acknowledged the rest   |
|               |       | block refused a PUSH_DATA (sections | of the window in PSN order         |
|               |       | 9.3, 9.6).                          | (section 9.1).                     |
+---------------+-------+-------------------------------------+------------------------------------+
| NACK_CIE      | 0x02  | The target ULP answered a push with | Completes the push with CPL_CIE    |
|               |       | TRSP_CIE, or a push for a CIE'd PSN | and fills its PSN (section 9.4).   |
|               |       | arrives again.                      |                                    |
+---------------+-------+-------------------------------------+------------------------------------+
| NACK_OOS      | 0x03  | An ordered connection received a    | Sends every outstanding packet of  |
|               |       | request ahead of the expected RSN.  | the push-data and request windows  |
|               |       |                                     | again (section 9.5).               |
+---------------+-------+-------------------------------------+------------------------------------+
| NACK_RESOURCE | 0x04  | Admission or the RNR block refused  | As for NACK_RNR.                   |
|               |       | a PULL_REQ.                         |                                    |
+---------------+-------+-------------------------------------+------------------------------------+
| NACK_UNSYNC   | 0x05  | The receive side is unsynchronized. | Sends a full RESYNC (section 9.8). |
+---------------+-------+-------------------------------------+------------------------------------+

A NACK is accepted by the sender only when it matches an outstanding packet of
the connection that is not yet acknowledged, in generation, window, PSN, RSN and
handle. Any other NACK (OOS and UNSYNC excepted) is stale and dropped. NACK_RNR
and NACK_RESOURCE delay a packet that has already become a filling RESYNC like
any other. NACK_CIE completes a push only while the push has not yet become a
fill. Because the NACK echoes the refused packet's src_handle, a NACK of a
PULL_DATA names the target's own descriptor, and a refused PULL_DATA is handled
in the pull-data window as a refused push is in the push-data window.

Refusals by admission and by the RNR block are answered at most once per
REG_NACK_IVL per window of a connection, so a refusal in one window never
silences one in another. NACK_OOS is sent at most once per REG_OOS_IVL per
connection. Every other NACK is sent for each packet or answer that causes it,
so NACK_RNR and NACK_CIE that answer the target ULP always go out. A packet
refused without a NACK is still dropped, and the sender recovers it by loss
detection or by the resend of section 9.1.

7.10 Receive checks
-------------------

The receiver applies the checks below, in order, to each packet. A packet that
fails one is dropped with the counter given and has no other effect.

+-----------------------------------------------+--------------------------------------------------+
| Check                                         | Counter                                          |
+===============================================+==================================================+
| ``sec_err`` is set on any beat of the packet, | ST_SEC_DROP                                      |
| up to and including its last beat. An         |                                                  |
| EVT_SEC_ERR event is also queued.             |                                                  |
+-----------------------------------------------+--------------------------------------------------+
| Unknown type, a byte count that disagrees     | ST_STALE_DROP                                    |
| with the type and length, a window field that |                                                  |
| is 3 or disagrees with the type (section      |                                                  |
| 7.4), or a connection index not below         |                                                  |
| NUM_CONN.                                     |                                                  |
+-----------------------------------------------+--------------------------------------------------+
| The connection is closed or in the error      | ST_STALE_DROP                                    |
| state, or dst_cid.gen differs from its        |                                                  |
| generation. An EVT_STALE_GEN event is queued  |                                                  |
| for a generation mismatch on an open          |                                                  |
| connection.                                   |                                                  |
+-----------------------------------------------+--------------------------------------------------+
| The PSN is beyond the window.                 | ST_WIN_DROP                                      |
+-----------------------------------------------+--------------------------------------------------+
| The PSN is below the base, or already         | ST_DUP_DROP                                      |
| received. The packet draws an immediate ACK   |                                                  |
| (and a NACK_CIE for a CIE'd push, section     |                                                  |
| 9.4).                                         |                                                  |
+-----------------------------------------------+--------------------------------------------------+
| Ordered connection: a request or ordered      | ST_WIN_DROP, or ST_ADMIT_REFUSE during the RNR   |
| filling RESYNC whose RSN is after the         | block                                            |
| expected RSN (sections 9.3, 9.5).             |                                                  |
+-----------------------------------------------+--------------------------------------------------+
| Admission (section 9.6).                      | ST_ADMIT_REFUSE                                  |
+-----------------------------------------------+--------------------------------------------------+

The security check covers the whole packet, its last beat included. A packet
that fails it is never marked, acknowledged or delivered, in whole or in part,
and a BACK, EACK or NACK that fails it has no effect at the sender. Each
dropped packet counts once and queues one event.

The parser applies the first two checks to a BACK, EACK or NACK. The third
check meets it in the acknowledgment processing of the sender, which compares
dst_cid.gen with the generation of the connection's send context once it holds
that context. A BACK, EACK or NACK of another generation is dropped there,
counts in ST_STALE_DROP and queues EVT_STALE_GEN when the connection is open.
One of the connection's own generation is ignored without a counter when the
connection is not open (sections 6.3 and 7.9). A full RESYNC is subject to the
first three checks and is then handled as in section 9.8.

8 Transactions
==============

8.1 Push
--------

A push runs as follows on a loss-free network.

#. The initiator ULP presents the push on ``ini_push_*``. The block accepts it,
   assigns the next RSN and queues it on the connection.
#. The scheduler assigns the next push-data PSN when the push-data window, the
   congestion window and pacing allow. The block reads the payload over AXI4
   and sends PUSH_DATA.
#. The target checks and admits the packet, marks it received and delivers it on
   ``tgt_req_*`` with a push handle.
#. The target ULP answers TRSP_ACCEPT. The target marks the PSN
   data-acknowledged and acknowledges it (section 6.3).
#. The initiator receives the ACK and completes the push with CPL_OK.

8.2 Pull
--------

A pull runs as follows on a loss-free network.

#. The initiator ULP presents the pull on ``ini_pull_*``. The block accepts it,
   assigns the next RSN, holds a descriptor for it and starts its transaction
   timer (REG_TXN_TIMEOUT).
#. The scheduler assigns the next request PSN when the request window allows,
   and the block sends PULL_REQ.
#. The target admits the packet, which needs a free descriptor, marks it
   received and acknowledges it (on an ordered connection once every earlier
   request is acknowledged, section 6.3). It delivers the pull on ``tgt_req_*`` with a
   pull handle and starts the target timer (REG_TGT_TIMEOUT).
#. The target ULP answers TRSP_ACCEPT with the address and length of the data.
   The block queues the response and assigns the next PSN of its own pull-data
   window when that window, the congestion window and pacing allow. It reads
   the data over AXI4 and sends PULL_DATA.
#. The initiator admits the PULL_DATA into its pull-data buffer, which marks
   the PSN data-acknowledged (section 6.3). It matches the packet to the pull
   by its handle and RSN and passes the payload on ``ini_pdata_*``. When the
   last beat is taken, the pull has completed with CPL_OK.
#. The target receives the ACK for the PULL_DATA and presents the release for
   the pull's handle.

8.3 Ordered connections
-----------------------

On an ordered connection the initiator sends first transmissions of request
packets in RSN order across the push-data and request windows, so a pull that
waits for the request window also holds back the pushes after it. The target
admits a request only when its RSN equals the expected RSN and then advances
the expected RSN, so requests reach the target ULP in RSN order. PULL_DATA and
its fills take part in no RSN comparison at either end. Completion records reach
the initiator ULP in RSN order per connection. Pull payload is passed on as it
is admitted, and only the pull's completion record waits for the records before
it.

On an unordered connection requests are delivered in the order they are
admitted, and completion records are presented as transactions complete. Pulls
wait in their own queue, so a closed request window delays no push.

8.4 Completion status
---------------------

Each accepted request yields one completion record. The statuses
(``cpl_status_e``) are listed below.

+----------------+-------+-------------------------------------+-----------------------------------+
| Status         | Value | Push                                | Pull                              |
+================+=======+=====================================+===================================+
| CPL_OK         | 0x0   | Data-acknowledged by the target.    | Payload delivered.                |
+----------------+-------+-------------------------------------+-----------------------------------+
| CPL_CIE        | 0x1   | NACK_CIE received. Code from the    | Error PULL_DATA of kind 0x02.     |
|                |       | target ULP.                         | Code from the target ULP.         |
+----------------+-------+-------------------------------------+-----------------------------------+
| CPL_TIMEOUT    | 0x2   | Not used.                           | No payload begun within           |
|                |       |                                     | REG_TXN_TIMEOUT of acceptance.    |
+----------------+-------+-------------------------------------+-----------------------------------+
| CPL_CLOSED     | 0x3   | Connection torn down first.         | Connection torn down first.       |
+----------------+-------+-------------------------------------+-----------------------------------+
| CPL_HOST_ERR   | 0x4   | Host-read error on the payload.     | Not used.                         |
+----------------+-------+-------------------------------------+-----------------------------------+
| CPL_RETRY_EXC  | 0x5   | Retry limit reached on the          | Retry limit reached on the        |
|                |       | connection.                         | connection.                       |
+----------------+-------+-------------------------------------+-----------------------------------+
| CPL_BAD_REQ    | 0x6   | Closed or error-state connection,   | The same.                         |
|                |       | wrong generation or length.         |                                   |
+----------------+-------+-------------------------------------+-----------------------------------+
| CPL_REMOTE_ERR | 0x7   | Not used.                           | Error PULL_DATA of kind 0x00,     |
|                |       |                                     | with the code of section 7.5.     |
+----------------+-------+-------------------------------------+-----------------------------------+

The first event that fixes the status of a transaction wins, and later events
for it report nothing. The status of a pull is fixed when the first beat of its
payload is presented on ``ini_pdata_*``, when its PULL_DATA arrives with no
payload or in error, or when its transaction timer fires, whichever comes
first. Its completion record follows the last beat of its payload. A
transaction holds its descriptor until its completion record has been taken. A
CPL_BAD_REQ record consumes no RSN and no descriptor, and its order relative to
other records of the connection is free. All other records of an ordered
connection follow RSN order.

9 Errors and special cases
==========================

9.1 RNR on a push and recovery from refusals
--------------------------------------------

When the target ULP answers a push with TRSP_RNR, the target clears the PSN's
received mark and sends NACK_RNR with retry_ns equal to 1,000 x delay_us, or
REG_RNR_MIN if that is larger. The initiator sends the push again as described
below, and the target delivers it as a new request with a new handle. If the
NACK is lost, the initiator's RTO sends the push again. A duplicate that results
from both is dropped by the target as already received, or delivered once if it
arrives after the mark was cleared. The target ULP sees a push delivered again
after each TRSP_RNR and accepts it at most once.

The sender handles refusals per window, and each of its three windows has an
RNR slot with its own delay. The slot keeps the kept packet, the earliest
outstanding packet of the window named by an accepted NACK_RNR or
NACK_RESOURCE. Each such NACK restarts the window's delay at its retry_ns and
marks the window refused. A kept packet that is acknowledged during the delay
stays in the slot when a later refusal of the window arrives, because packets
refused before that one may lie below it. A refusal in one window never changes
the slot or the delay of another. The sender then recovers the window in two
steps.

#. When the delay has passed, the kept packet alone is sent again through the
   retransmission queue with the ack_req flag, if it is still outstanding, and
   the window is no longer refused. On an ordered connection the resend walks
   may send it instead, as described at the end of this section.
#. Once the kept packet is acknowledged (the window's base passes it) and the
   window is not refused, the packets that remain outstanding after it are sent
   again by the scheduler, in PSN order from the first of them to the list
   tail, with the retx and ack_req flags. These resends go through the
   connection's own picks ahead of its new packets of that window. Each takes
   one packet place of the weight and is paced like new data, but the window
   and cwnd do not limit it, because its PSN is already inside both. The resend
   ends at the list tail, or earlier when the packet at which it stands is no
   longer outstanding. A walk of the window to its list tail (section 6.4)
   that starts after the kept packet has been sent again, or is under way
   when the kept packet is acknowledged, sends these packets itself, and no
   resend of this step follows.

A refusal accepted in a window while its resend runs cuts that resend at the
new kept packet, and step 2 starts again once that packet is acknowledged. A resend sends each packet once,
and a refusal never queues the rest of its window, so no descriptor is ever
queued twice for a resend of this section. A resend after a refusal delay
yields no delay sample and no rate-update event (sections 6.3 and 6.5).

On an ordered connection the push-data and request windows keep RSN order
between them. While one of the two is refused, a resend walk of the other
(section 6.4) stops before its first packet with an RSN after the refused
window's kept packet. Such a walk counts as under way, so the RTO is put off
until the refusal's delay ends at most. When both windows are refused, the
kept packet with the later RSN is not sent again before the other kept packet
has been, even when its own delay has passed.

When a walk has sent a kept packet that has packets of its window after it,
these packets wait for its acknowledgment (step 2), and a walk of the other
window stops before its first packet with an RSN after the first of them.
When the kept packet was sent again through the retransmission queue, the
walk stops before its first packet with an RSN after the kept packet, for as
long as the kept packet is outstanding and its window has no walk. Such a
walk is parked. It is not under way, so it does not put off the RTO,
and an RTO or NACK_OOS starts the walks of both windows again at their bases.
A parked walk goes on from where it stopped once the other window has a walk
(the resend of step 2 among them), is refused or has nothing outstanding,
and the two walks are then merged by RSN. While a walk with packets left is
parked, new packets of both windows are held.

On an ordered connection the kept packet of the push-data or request window,
and a fill of a push or a pull request in either window (section 9.7), are
handled by the rules below, in order, when a walk of either window is under
way or the other window is refused at the moment the sender would queue them.

#. When the walk of the packet's own window has not yet passed it, that walk
   sends it at its turn. A walk cut below the packet is extended to end just
   past it, except for a fill in a window that is still refused.
#. When its own window has no walk under way and is not refused, the packet
   takes a walk of one packet in its window. The merge sends it after every
   resend of the other window with an earlier RSN, and not while the other
   window is refused and its kept packet has an earlier RSN, or while a packet
   of the other window with an earlier RSN waits for its kept packet's
   acknowledgment.
#. In every other case, as when the walk of its own window has already passed
   it, it is sent through the retransmission queue.

A kept packet given to a walk counts as sent again for step 1, so the window is
no longer refused and waits for the kept packet's acknowledgment. When no walk
is under way and the other window is not refused, the packet leaves through the
retransmission queue at once.

9.2 RNR on a pull
-----------------

When the target ULP answers a pull with TRSP_RNR, the pull request stays
acknowledged and the target keeps its descriptor. The target delivers the pull
again, with the same handle, after max(1,000 x delay_us, REG_RNR_MIN) ns. The
pull delivered again waits until every request admitted before its re-delivery
has been delivered. On an ordered connection the rules of section 9.3 also
apply. Nothing is sent to the initiator.

9.3 RNR on an ordered connection
--------------------------------

On an ordered connection the following rules hold when the target ULP answers a
request with RSN r with TRSP_RNR.

#. The expected RSN returns to r if r precedes it. The connection enters the RNR
   block, which lasts until the expected RSN passes the highest RSN answered
   with TRSP_RNR.
#. A refused push is handled as in section 9.1. A refused pull is parked at the
   target in RSN order with its re-delivery delay.
#. During the block, a request that arrives with an RSN after the expected RSN
   is dropped unreceived and draws the NACK of an admission refusal (section
   9.6). A filling RESYNC in the same position is dropped without a NACK.
#. A request that arrives with the expected RSN is admitted and delivered, and
   the expected RSN advances past it and past the run of fills recorded behind
   it, if there is one (section 9.7).
#. Parked pulls wait in RSN order. When the delay of the first has passed and
   its RSN equals the expected RSN, the target delivers it again locally and
   steps the expected RSN past it and past its recorded run of fills. A delay
   that ends while its RSN is not yet expected delivers nothing and is extended
   by REG_RNR_MIN. A pull behind it goes out again once the pulls before it
   have been answered and its own delay has passed, so a pull is never
   re-delivered out of RSN order.
#. A pull that the target timer has answered (section 9.10) is neither sent
   nor delivered again, so the expected RSN passes its RSN without it. If the
   expected RSN equals that RSN when the timer answers, it steps past it and
   past the run of fills recorded behind it. If the settled RSN (section 9.7)
   equals that RSN, the settled RSN moves past it and past the run recorded
   behind it, which is then freed. Otherwise the RSN is recorded in the run
   of fills where a fill with that RSN would start or join the run, and the
   expected RSN then steps past it as soon as the request before it is
   admitted or delivered again.
#. Such a pull also waits among the parked pulls, in RSN order, until the
   settled RSN is known to have passed it, because until then a refusal below
   it can return the expected RSN below it again. It is checked at once and
   every REG_RNR_MIN after, wherever it stands among them, and each check
   applies the rule above again. Nothing is delivered or sent for it. The
   expected RSN therefore passes every pull the timer answers, also when
   refused requests lie between two such pulls (pulls r + 1 and r + 3
   answered by the timer while r and r + 2 are refused), at the latest
   REG_RNR_MIN after reaching it. The parked pulls behind it go out again
   only after it has left. Beyond their own delays they wait only until
   every request before it has been answered other than with TRSP_RNR, by the
   ULP or by the timer, and for the next check of each pull that the timer
   answered. No answer is awaited for a fill (section 9.7).

By the ordered-RNR rule every request after r that is delivered before r is
delivered again is refused as well, so the target ULP sees the requests from r
on again in RSN order. A parked pull is not subject to the target timer while it
is parked.

9.4 Completion in error (CIE)
-----------------------------

A pull answered with TRSP_CIE is answered on the wire by an error PULL_DATA of
kind 0x02 with the ULP's code. It travels reliably in the target's pull-data
window, and the initiator completes the pull with CPL_CIE and that code.

A push answered with TRSP_CIE keeps its PSN received but not data-acknowledged.
The target records the connection, PSN and code in a CIE record and sends
NACK_CIE with the code. Each admitted push holds one of TGT_SLOTS push slots
from admission. The slot returns to the pool when the ULP answers TRSP_ACCEPT or
TRSP_RNR, and a push answered with TRSP_CIE keeps its slot as the CIE record, so
a record is always available and a CIE is never turned into an RNR. The record
lives until a filling RESYNC for its PSN arrives or the connection is torn down.
A PUSH_DATA that arrives again for a recorded PSN is answered with NACK_CIE from
the record and is not delivered again.

The initiator, on NACK_CIE, completes the push with CPL_CIE and the code, and
turns its descriptor into a filling RESYNC for the same PSN and RSN, sent
through the retransmission queue. If the NACK is lost, the RTO sends the push
again and the target answers from the record. A push is never sent again after
its completion record, and a later NACK_CIE for it is dropped.

9.5 Out-of-sequence requests (OOS)
----------------------------------

On an ordered connection outside the RNR block, a request or ordered filling
RESYNC whose RSN is after the expected RSN is dropped unreceived and draws
NACK_OOS carrying the expected RSN, at most once per REG_OOS_IVL. The sender
then sends the outstanding packets of its push-data and request windows again
by resend walks (section 6.4), the push-data window first, and the receiver
drops those it already holds. A window whose walk is under way is not walked
again for the NACK. The pull-data window is not sent again, because its
packets take part in no RSN comparison. Later early arrivals or probes repeat
the NACK after the interval, so a lost NACK or a lost resend costs one interval
rather than an RTO.

The receiver keeps, per connection, the time of its last NACK_OOS and of its
last refusal NACK in each window (section 9.6) as the low 32 bits of ``ts_i``,
each with a valid bit. A new connection holds none, so its first NACK of each
kind goes out whatever the time. The acknowledgment generator visits the
connections in turn, one every 2,048 cycles, in a cycle with no other request
or, once a visit has waited another 2,048 cycles, ahead of a request of the
target layer or a timer expiry. A visit clears every kept time that is 2^31 ns
old or older. A pass over all connections takes at most 4 x 2,048 x NUM_CONN
cycles (252 ms at NUM_CONN 16,384) while the formatter takes control packets, so
no kept time reaches an age of 2^32 ns and none reads as recent again after the
time wraps. Clearing a time of that age changes no decision, because REG_OOS_IVL
and REG_NACK_IVL, like every interval, must be below 2^31 ns (section 3). A
testbench that moves ``ts_i`` faster than real time must advance it by less than
2^31 ns over any pass.

9.6 Admission and RESOURCE
--------------------------

A packet that passes the window checks is admitted only if the resources it
needs are available, and the decision is made in the same step that marks it
received and advances the expected RSN. The needs and refusals are listed below.

+----------------+-----------------------------------------------+---------------------------------+
| Packet         | Needs                                         | Refusal                         |
+================+===============================================+=================================+
| PULL_REQ       | A free descriptor and room in the target      | NACK_RESOURCE with REG_RNR_MIN. |
|                | request buffer.                               |                                 |
+----------------+-----------------------------------------------+---------------------------------+
| PUSH_DATA      | Room for its payload in the target request    | NACK_RNR with REG_RNR_MIN.      |
|                | buffer and a free push slot.                  |                                 |
+----------------+-----------------------------------------------+---------------------------------+
| PULL_DATA      | Room for its payload in the pull-data buffer. | NACK_RNR with REG_RNR_MIN.      |
+----------------+-----------------------------------------------+---------------------------------+
| Filling RESYNC | Nothing.                                      | None.                           |
+----------------+-----------------------------------------------+---------------------------------+

A refused packet is not marked and, on an ordered connection, does not advance
the expected RSN. An admitted PULL_DATA is marked data-acknowledged in the same
step. The buffers hold at least two MTU-sized packets each, so a refusal happens
only while a ULP holds its ready low. The sender handles NACK_RESOURCE like
NACK_RNR. Target pulls may use the target reserve of descriptors (REG_RESERVE),
which initiator requests may not.

9.7 Filling RESYNC
------------------

The initiator fills a PSN with a RESYNC after a push completes with CPL_CIE or
CPL_HOST_ERR and after a pull whose PULL_REQ is not yet acknowledged completes
with CPL_TIMEOUT. Either end fills PSNs after an UNSYNC (section 9.8), which is
the only case in which a pull-data PSN is filled. The fill keeps the PSN, the
RSN and the window of the packet it replaces. It is sent through the
retransmission queue, and the fills made after an UNSYNC leave with the resend
walks. On an ordered connection a fill of a push or a pull request can also
leave with the walks, by the rules at the end of section 9.1. Every later send of a filled PSN is the fill and reads no host memory.
So is a copy queued before the fill was made whose descriptor the formatter
reads after that, so the first fill of a PSN on the wire may be such a copy.
The exceptions of section 6.4 for a fill apply to the copy queued when the
fill is made.
The receiver handles a fill as follows.

* A PSN that is not received is marked received and data-acknowledged (data
  windows) or received (request window), with no delivery. On an ordered
  connection an ordered fill is admitted only at the expected RSN, which it then
  advances like a request, and only as the rules below allow. A fill ahead of
  the expected RSN is handled as a request ahead of it (sections 7.10 and 9.5).
  A fill at the expected RSN that the rules below refuse is dropped unreceived
  without a NACK and arrives again with the sender's retransmission.
* A PSN that holds a CIE record is marked data-acknowledged, and the record is
  freed. The expected RSN is left as it is.
* A PSN that is received and awaits its target ULP answer is left as it is and
  is acknowledged when the ULP answers. The fill counts as a duplicate.
* A PSN below the base, or already acknowledged, draws an immediate ACK.

A NACK_RNR or NACK_CIE that names the PSN of a fill makes the sender send the
fill again.

A TRSP_RNR for a request that is still with the target ULP returns the expected
RSN below every fill admitted after that request, and the sender never sends an
acknowledged fill again. The receiver of an ordered connection therefore keeps
two more values: the settled RSN, below which the ULP has answered every request
other than with TRSP_RNR, and one recorded run of fills with the RSN of the
request that the run follows. An ordered fill that arrives with the expected RSN
is handled by the first rule that applies.

#. If the expected RSN equals the settled RSN, no earlier request can still be
   refused. The fill is admitted, and the settled RSN moves with the expected
   RSN.
#. If no run is recorded, the fill is admitted and starts a run behind the RSN
   before it.
#. If the fill lies just after the run, or carries the RSN that the run follows
   (a refused push turned into a fill), it is admitted and joins the run.
#. Otherwise the fill is dropped unreceived without a NACK.

When the request that a run follows is admitted or delivered again with the
expected RSN, the expected RSN steps past the whole run. Because the ULP answers
in delivery order (section 5.4), a TRSP_ACCEPT or TRSP_CIE for RSN x settles
every RSN up to x. It moves the settled RSN to x + 1 if that is later, or to the
RSN after the run if the run follows x, and frees the run when x is not before
the RSN the run follows. No answer comes for a fill, so the settled RSN never
stops at one. A TRSP_RNR that returns the expected RSN to r sets the settled
RSN to r. SETUP sets the settled RSN to the receive RSN and records no run, and
a full RESYNC clears both values. A fill is therefore held back only when a
second run would be needed, and a pull that waits for its ULP answer holds back
neither the fill after it nor the requests behind the fill. Every answer other than TRSP_RNR updates the
receive context, a pull answer as well as a push answer.

9.8 Resynchronization after state loss
--------------------------------------

A connection set up with ``unsync`` has its receive side in CONN_UNSYNC. It
admits nothing and answers each data and request packet with NACK_UNSYNC.
Software may set a receive side up with ``unsync`` only after a quiet time of
at least the packet lifetime in which the connection has sent nothing, so that
no ACK or NACK of its earlier state and no full RESYNC of an earlier
resynchronization can still be in flight.

The sender answers every NACK_UNSYNC as follows, using its state at the moment
it processes the NACK.

#. It sends a full RESYNC with the oldest unacknowledged PSN of each of its
   three windows and the RSN of its oldest request packet not yet
   acknowledged. Where no request packet is outstanding, the RSN is that of
   its oldest request still queued, because RSNs are given as requests are
   queued (and its next values where nothing is outstanding or queued). A
   filling RESYNC that replaces a PUSH_DATA or a PULL_REQ, including one made
   in step 2, counts as a request packet for this choice. PULL_DATA and the fills that replace it
   never supply the RSN.
#. It turns each outstanding packet that is already acknowledged, with a PSN
   above the value sent for its window, into a filling RESYNC for the same PSN
   and RSN.
#. It clears the received marks of the remaining outstanding packets, so that
   they are sent again.
#. It sends these packets again, and the fills of step 2, by resend walks
   (section 6.4), each window in PSN order, at most once per REG_OOS_IVL for a
   connection. A fill of step 2 that is lost is sent again as the fill by a
   later walk or probe, as for any packet not yet acknowledged. The interval starts again at every NACK_UNSYNC that arrives
   after it has run out, whether or not the walks find a packet to send.

An unsynchronized receiver adopts the values of the first full RESYNC: the
push-data, request and pull-data bases and the expected RSN, with empty bitmaps
and no RNR block. Its receive side becomes CONN_OPEN. A full RESYNC that
arrives at a synchronized receiver is dropped.

Transactions of the sender that were acknowledged keep their completions.
Requests that the lost state had received but not yet acknowledged are delivered
to the target ULP again. A pull whose PULL_REQ
had been acknowledged is lost with the receiver's state and completes with
CPL_TIMEOUT.

9.9 Host-read errors
--------------------

A host-read error is an AXI4 read response of SLVERR or DECERR on any beat of a
packet's payload. The packet is still sent to its full length, the payload read
from the failing beat on is sent as zeros, and TUSER abort is set on its last
beat. One EVT_HOST_READ event is queued for each packet with an error. For a
push, the transaction completes with CPL_HOST_ERR and its PSN is filled with a
RESYNC. For a pull response, the target then sends an error PULL_DATA of kind
0x00 and code 0x01 at the same PSN, and the initiator completes the pull with
CPL_REMOTE_ERR. Every later send of that PSN is the error PULL_DATA. An error on a retransmission has the same effect. In that case
the target may already have received and accepted the push, so a CPL_HOST_ERR
push may or may not have been delivered.

9.10 Timeouts
-------------

The transaction timer of a pull expires REG_TXN_TIMEOUT after its acceptance.
If it fires before the first beat of the payload is presented and before a
PULL_DATA with no payload or in error arrives, the pull completes with
CPL_TIMEOUT. A pull whose first beat has been presented completes with CPL_OK
after its last beat. If the PULL_REQ of a timed-out pull is not yet
acknowledged, the PSN is filled with a RESYNC. A pull that times out before its
PULL_REQ is sent still takes the next request PSN when the request window
allows, and every send of that PSN, the first included, is the fill, so the
target never receives the PULL_REQ. A PULL_DATA that arrives later
is stale, and it is acknowledged and discarded. So is a PULL_DATA for a pull
that a reset of the initiator has lost (section 13.4), even when the connection
has been set up again with the same generation.

A target pull that its ULP has not answered within REG_TGT_TIMEOUT is answered
with an error PULL_DATA of kind 0x00 and code 0x02. The target timer runs from
the first cycle in which the request is presented on ``tgt_req_*`` (valid high),
at each delivery. An answer taken after the timer has fired is stale. A push
has no transaction timer at either end. A write to REG_TGT_TIMEOUT applies to
deliveries after it. After a write that shortens the timeout, a target timer may
fire late by up to the difference while pulls delivered before the write are
still at the ULP.

A per-connection timer entry of an old generation is dropped. A descriptor timer
entry of an old generation that expires releases its descriptor silently, with
no re-delivery and no response. Both count in ST_TMR_STALE.

9.11 Retry limit
----------------

When an RTO expiry would make the retry count exceed REG_RETRY_LIMIT, the
connection enters CONN_ERROR on its send and receive sides. All open
transactions complete with CPL_RETRY_EXC, the descriptors of the connection are
released, pull responses in progress are abandoned and released, and an
EVT_RETRY_LIMIT event is queued. The completions and releases come from the
release walk of section 9.12 and may follow the event. While seven connections
or more wait for their release walk, an expiry that would reach the retry limit
re-arms the timer for the current RTO instead, with no retry counted, and the
limit is taken at a later expiry. In the error state nothing is sent, received
packets are dropped, and requests complete with CPL_BAD_REQ. Teardown returns
the connection to CONN_CLOSED.

9.12 Teardown and reuse
-----------------------

TEARDOWN increments the generation of the connection, sets both sides to
CONN_CLOSED, releases all descriptors of the connection and frees its CIE
records. Every open transaction of the connection that has not completed yet
completes with CPL_CLOSED, in RSN order. REG_CMD_STATUS busy stays set until the
release walk of the connection has ended, the ULP has taken these completion
records and the packets of the connection already taken for sending have left
the TX port. These include every BACK, EACK and NACK built before the receive
side closed. A MAC that holds ``tx_tready_i`` low therefore holds the command.
On an ordered connection these records follow the record of a pull whose
payload is being presented, so a ULP that holds ``ini_pdata_ready_i`` low also
holds the command.
Pull responses in progress are abandoned and released. Parked pulls and
pulls waiting for their ULP are released with no delivery and no response, at
the latest when their timer entries expire. From the command's completion
(REG_CMD_STATUS busy clear) on, the connection sends no packet of the old
generation, and packets and timer entries of the old generation are dropped and
counted. Target requests already buffered may still be delivered, and their
responses are stale.

A teardown and a retry limit close the connection in one context update and hand
its pending queues and outstanding lists to a background release walk. The walk
holds up to 8 connections and walks them one at a time in the order they were
closed. It drops the list reference of each descriptor and, after a retry limit,
completes each open push and pull with CPL_RETRY_EXC. It reads the descriptor
store only when the serial engine of the acknowledgment processor has no read
waiting, and sends a reference drop or a completion only when no other source of
the processor has one to send. While the processor is otherwise idle, a walk
takes at most 20 cycles plus 6 per descriptor. Because a teardown finishes only
after its own walk, and so after every walk queued before it, a connection can
be set up again only once its old lists have been released.

A connection set up again after teardown uses the generation given at SETUP,
which must differ from every generation the peer may still send, and fresh
sequence numbers. A packet of the previous use then fails the generation check,
and a stale PULL_DATA that still matches a connection index fails the handle and
RSN match and is acknowledged and discarded.

9.13 Summary
------------

The table below summarizes, for each case, what is sent, what is marked at the
receiver and how the transaction completes.

+-------------------+------------------------+---------------------------+-------------------------+
| Case              | Wire                   | Receiver marks            | Completion              |
+===================+========================+===========================+=========================+
| Push, ULP RNR     | NACK_RNR, push sent    | Received mark cleared     | Later outcome           |
|                   | again after the delay  |                           |                         |
+-------------------+------------------------+---------------------------+-------------------------+
| Pull, ULP RNR     | Nothing                | Request stays             | Later outcome           |
|                   |                        | acknowledged              |                         |
+-------------------+------------------------+---------------------------+-------------------------+
| Push, ULP CIE     | NACK_CIE, then filling | Received, then            | CPL_CIE                 |
|                   | RESYNC                 | data-acknowledged by the  |                         |
|                   |                        | fill                      |                         |
+-------------------+------------------------+---------------------------+-------------------------+
| Pull, ULP CIE     | Error PULL_DATA, kind  | PULL_DATA                 | CPL_CIE                 |
|                   | 0x02                   | data-acknowledged         |                         |
+-------------------+------------------------+---------------------------+-------------------------+
| Early RSN         | NACK_OOS, requests     | Nothing                   | Later outcome           |
|                   | sent again from the    |                           |                         |
|                   | expected RSN           |                           |                         |
+-------------------+------------------------+---------------------------+-------------------------+
| Admission refused | NACK_RNR or            | Nothing                   | Later outcome           |
|                   | NACK_RESOURCE, kept    |                           |                         |
|                   | packet sent again,     |                           |                         |
|                   | then the rest of its   |                           |                         |
|                   | window                 |                           |                         |
+-------------------+------------------------+---------------------------+-------------------------+
| UNSYNC            | NACK_UNSYNC, full      | Bases adopted             | Acknowledged ones kept, |
|                   | RESYNC, fills and      |                           | others later            |
|                   | resends                |                           |                         |
+-------------------+------------------------+---------------------------+-------------------------+
| Host-read error,  | Aborted PUSH_DATA,     | Data-acknowledged by the  | CPL_HOST_ERR            |
| push              | filling RESYNC         | fill                      |                         |
+-------------------+------------------------+---------------------------+-------------------------+
| Host-read error,  | Aborted PULL_DATA,     | PULL_DATA                 | CPL_REMOTE_ERR          |
| pull response     | error PULL_DATA        | data-acknowledged         |                         |
+-------------------+------------------------+---------------------------+-------------------------+
| Pull timeout      | Filling RESYNC if the  | Request received by the   | CPL_TIMEOUT             |
|                   | PULL_REQ is            | fill                      |                         |
|                   | unacknowledged         |                           |                         |
+-------------------+------------------------+---------------------------+-------------------------+
| Target timeout    | Error PULL_DATA, kind  | PULL_DATA                 | CPL_REMOTE_ERR          |
|                   | 0x00 code 0x02         | data-acknowledged         |                         |
+-------------------+------------------------+---------------------------+-------------------------+
| Retry limit       | Nothing more           | Nothing                   | CPL_RETRY_EXC           |
+-------------------+------------------------+---------------------------+-------------------------+
| Teardown          | Nothing more           | Old generation dropped    | CPL_CLOSED              |
+-------------------+------------------------+---------------------------+-------------------------+

10 Concurrent events
====================

Where two events meet on one connection, descriptor, timer or resource, the
outcome is as listed below. Where the order is free, either outcome is correct
and the reference model must accept both.

========================================================  ==========================================
Events that meet                                          Outcome
========================================================  ==========================================
Push and pull request, same cycle                         One is accepted per cycle. RSN order is
                                                          acceptance order.
Requests, descriptors at the target reserve               Both request streams stall. Target pulls
                                                          still get descriptors.
Pull request, pull cap reached                            The pull stream stalls. The push stream is
                                                          unaffected.
ACK and a scheduler pick of one connection                Serialized per connection, order free. A
                                                          pick sees the window before or after the
                                                          ACK and never sends beyond it. A window
                                                          opened by the ACK always wakes a blocked
                                                          connection.
ACK and a queued retransmission of the same packet        The retransmission may still be sent. It
                                                          is a duplicate at the receiver, yields no
                                                          delay sample and does not delay the
                                                          completion beyond its last read.
ACK and RTO expiry                                        Order free. If the ACK is first, the timer
                                                          is re-armed and nothing is resent. If the
                                                          expiry is first, packets are resent and
                                                          the ACK then releases them.
NACK_RNR and RTO expiry (or a lost NACK_RNR)              The push may be sent twice. The target
                                                          delivers it once per admission and the ULP
                                                          accepts it at most once.
NACK_RNR or NACK_RESOURCE and a packet of its window      A packet whose send was queued for the
already queued for sending                                transmit port before the NACK was
                                                          processed still leaves, also during the
                                                          delay. It is a duplicate or a new
                                                          refusal at the receiver. Sends queued
                                                          after the NACK wait for the delay.
Refusals in two windows of one connection                 Each window keeps its own packet and
                                                          delay, and the delays end in either
                                                          order. Neither refusal delays or resends
                                                          a packet of the other window.
ACK of a kept packet and a new refusal in its window      Order free. ACK first: the resend starts
                                                          and the refusal cuts it. Refusal first:
                                                          the resend starts when the new delay has
                                                          ended.
Resend of a window and a retransmission of its packet     A packet waiting in the retransmission
                                                          queue is passed. One that has left it
                                                          may be sent twice. The receiver drops
                                                          the second copy as a duplicate.
Resend of a window and an ACK that passes its position    The resend goes on from the new base.
                                                          Packets it handed to the transmit path
                                                          before the ACK still leave, within the
                                                          bound given below.
NACK_CIE and a retransmission of the push                 A retransmission already reading its
                                                          payload finishes, and the completion
                                                          record follows it. Later sends of the PSN
                                                          are the fill.
A push and a duplicate of that push                       The copy processed first is admitted. The
                                                          other is a duplicate (section 7.10) and
                                                          draws an immediate ACK, also while the
                                                          target ULP has not yet accepted the push.
Filling RESYNC and a pending ULP answer for its PSN       The fill is a duplicate. The answer
                                                          decides the PSN (section 9.7).
PULL_DATA before the ACK of its PULL_REQ                  The pull completes from the data. The
                                                          PULL_REQ stays on the request window
                                                          until acknowledged and may be sent again,
                                                          and the target drops it as a duplicate.
PULL_DATA and the pull's transaction timeout              Order free. Data first (its first beat
                                                          presented): CPL_OK and the timer is
                                                          cancelled. Timeout first: CPL_TIMEOUT, and
                                                          the data is acknowledged and discarded.
Target ULP answer and the target timer                    Answer first: normal. Timer first: error
                                                          PULL_DATA, and the answer is stale (a
                                                          release follows for an ACCEPT).
Completion and descriptor release                         A descriptor is freed only after its
                                                          window place, its open transaction and
                                                          every send in progress have ended. It is
                                                          never reused before its completion record
                                                          is taken.
Target release and a retransmission of the PULL_DATA      The release waits until the
                                                          retransmission's last read.
Target release and teardown                               Exactly one release per TRSP_ACCEPT of a
                                                          pull.
Parked pull and the expected RSN                          The pull is re-delivered at the end of a
                                                          delay that finds the expected RSN equal
                                                          to its RSN (section 9.3).
Teardown and requests of the ULP                          A request accepted before the teardown
                                                          takes effect completes with CPL_CLOSED,
                                                          and one accepted after it with
                                                          CPL_BAD_REQ.
Teardown and packets in flight                            Packets processed before the teardown are
                                                          handled. Later ones fail the generation
                                                          check.
Teardown and a completion in progress                     Exactly one record. A transaction whose
                                                          status was fixed keeps it.
Retry limit and an arriving ACK                           Order free. If the ACK is processed first
                                                          the retry count clears. Otherwise the
                                                          connection enters the error state and the
                                                          ACK is dropped.
SETUP and packets arriving                                Packets processed before the SETUP are
                                                          dropped as closed.
Connection command during init or during another command  Refused (section 12.5).
Event queue full and a new event                          The event is dropped and the overflow flag
                                                          is set.
Statistics read and an increment                          The 64-bit value read is one snapshot.
Rate-update result and a pick                             Order free. The pick uses the old or the
                                                          new parameters.
Two ACKs of one connection, reordered in the network      The older one changes nothing (section
                                                          6.3).
Packet one cycle after a base update of its connection    The window check uses the base before
                                                          that update. Only a PSN the sender was
                                                          not allowed to send can be judged
                                                          differently.
Pull re-delivery timer and teardown                       The entry has an old generation and
                                                          releases the descriptor silently (section
                                                          9.10).
========================================================  ==========================================

The formatter commits a packet when it issues the read of the packet's static
descriptor fields, and the packet stays committed until its first beat is
presented on the TX port. A packet counts its bytes on the wire (header and
payload), and a descriptor read still in flight counts MTU bytes. A descriptor
read is issued only while the committed bytes are below READ_CREDIT_B, so at
most READ_CREDIT_B + MTU - 1 bytes are committed. For packets that all carry S
bytes on the wire, at most ceil(READ_CREDIT_B / S) packets are committed, which
is 1,065 cycles of line-rate data with 4 KB payloads and 1,051 cycles with
256-byte payloads in either build.

The resend cursor moves in the same context update as the ACK, but packets that
the scheduler has already taken for sending are not recalled. At that moment at
most N packets of all connections are queued between the scheduler and TX, and
they are counted as follows:

* 8 in the command queue of the scheduler and 2 in its retransmission queue,
* 2 in the formatter's command queue, ahead of their descriptor reads,
* min(ceil(READ_CREDIT_B / S), J + 1) committed to the formatter, where J =
  READ_BURSTS + READ_BURSTS / 2 is the depth of its job queues,
* one on the wire.

N is therefore 13 + min(ceil(READ_CREDIT_B / S), J + 1). The last of them starts
on TX at most 100 + 2 x L + N x S / R cycles after the last beat of the ACK,
where 100 cycles cover the processing of the ACK (section 6.5), L is the
host-read latency in cycles, S the packet size on the wire in bytes and R the
line rate in bytes per cycle (23.45 small, 93.8 large). The bound holds while TX
takes data at the line rate. Retransmissions and control packets queued after
the ACK add their own wire time. The table below gives the bound for host reads
of up to 60 cycles and of 1 us (533 cycles).

=====  =========  =====  ===  ================  ================
Build  Payload    S      N    Bound, L = 60     Bound, L = 533
=====  =========  =====  ===  ================  ================
Large  4 KB       4,160  37   1,861 cycles      2,807 cycles
Large  256 bytes  320    321  1,316 cycles      2,262 cycles
Small  4 KB       4,160  19   3,591 cycles      4,537 cycles
Small  256 bytes  320    90   1,449 cycles      2,395 cycles
=====  =========  =====  ===  ================  ================

11 Flow control
===============

The parser never waits for a ULP. Admitted packets go to one of three buffers
(ACK and NACK, target requests, pull data), and each ULP-bound buffer holds at
least two MTU-sized packets. Backpressure reaches the ports as listed below.

=============================================  =====================================================
Port                                           Stalls when
=============================================  =====================================================
ini_push_ready_o                               Free descriptors (REG_STATUS.free) are at or below
                                               REG_RESERVE, REG_CTRL.enable is 0, or in reset and
                                               init.
ini_pull_ready_o                               As for pushes, or descriptors held by initiator pulls
                                               are at or above REG_PULL_CAP.
tgt_rsp_ready_o                                The target's internal queue is full. It never waits
                                               for a descriptor or the network.
ini_pdata_ready_i, tgt_req_ready_i (held low)  The buffer behind the port fills, and admission then
                                               refuses (section 9.6). The refusals hold back only
                                               the refused packets' own windows at the sender
                                               (section 9.1). A teardown of an ordered connection
                                               whose pull payload waits at ini_pdata stays busy
                                               (section 9.12).
ini_cpl_ready_i (held low)                     Untaken records keep their descriptors, so the free
                                               count falls and the request streams stall at
                                               REG_RESERVE. Pull requests from the peer are then
                                               refused for want of a descriptor. A teardown stays
                                               busy (section 9.12).
tgt_rel_ready_i (held low)                     Releases collect in the release queue. At POOL owed
                                               releases, pull acceptances on tgt_rsp wait (section
                                               5.5).
rx_tready_o                                    The parser is at its header rate (one packet per two
                                               cycles), the ACK and NACK buffer is full, or packets
                                               of one connection arrive while that connection's
                                               context is updated for the target layer's answers
                                               or for its ACKs and NACKs (a few cycles).
tx_tvalid_o                                    The MAC holds tx_tready_i low, and the block then
                                               holds m_axi_rready_o low. A teardown of a
                                               connection with packets taken for sending stays
                                               busy (section 9.12).
m_axi_arvalid_o                                READ_BURSTS bursts or READ_CREDIT_B bytes are
                                               outstanding. Packets wait for their descriptor
                                               reads while READ_CREDIT_B bytes are committed to
                                               the formatter (section 10).
=============================================  =====================================================

A teardown or a retry limit holds the ACK and NACK buffer for at most 20 cycles
after its connection's context is locked, plus the time its timer cancel and
error event wait for their ports, whatever the number of descriptors the
connection holds. Its lists are released in the background (section 9.12), so
the ACK and NACK buffer fills only when ACKs and NACKs arrive faster than the
acknowledgment processor takes them.

Admission keeps up to four free descriptors at hand for PULL_REQs, never more
than REG_RESERVE. If REG_RESERVE is then written below the number it holds,
admission gives the excess back to the request streams as they need it.

12 Register map
===============

12.1 Access rules
-----------------

Registers are 32 bits wide at word-aligned byte addresses, and the two low
address bits are ignored. Byte strobes apply per byte to read-write registers.
A write to a read-only register is ignored and answered with OKAY. An address
that is neither listed in section 12.2 nor in the statistics range (0x400 to
0x47C) answers SLVERR, and a read of it returns 0. Reads and writes are
independent channels, and their order is free. Reset values apply after every
reset. Times are in nanoseconds, and every time register uses all 32 bits.

12.2 Map
--------

The registers are listed below. Fields start at bit 0 unless a bit range is
given, and unused bits read as zero.

======  ================  =======  ==========  =====================================================
Offset  Name              Access   Reset       Description
======  ================  =======  ==========  =====================================================
0x000   REG_ID            RO       0x48524D01  Block identifier.
0x004   REG_BUILD         RO       build       Build parameters (section 12.3).
0x008   REG_CTRL          RW       0x1         Bit 0 enable.
0x00C   REG_STATUS        RO       see 12.3    Init state and free descriptors.
0x010   REG_IRQ_STATUS    RO, W1C  0           Interrupt causes (section 12.6).
0x014   REG_IRQ_ENABLE    RW       0           Enables for REG_IRQ_STATUS bits 2:0.
0x018   REG_TIMER         RW       6           Bits 4:0 tick_shift, at least 1 (section 6.4). Timer
                                               tick is 2^tick_shift ns.
0x01C   REG_ACK_THR       RW       8           Bits 7:0 ack events per ACK.
0x020   REG_ACK_DELAY     RW       2,000       Coalescing delay.
0x024   REG_OOS_IVL       RW       8,000       NACK_OOS interval.
0x028   REG_NACK_IVL      RW       2,000       Interval of NACKs for admission refusals.
0x02C   REG_RNR_MIN       RW       1,000       Minimum retry delay.
0x030   REG_RTO_MIN       RW       20,000      First RTO.
0x034   REG_RTO_MAX       RW       1,000,000   Largest RTO.
0x038   REG_TLP           RW       10,000      Probe timeout.
0x03C   REG_REORDER       RW       2,000       Reorder window.
0x040   REG_TXN_TIMEOUT   RW       1,000,000   Initiator pull timeout.
0x044   REG_TGT_TIMEOUT   RW       1,000,000   Target ULP answer timeout.
0x048   REG_RETRY_LIMIT   RW       8           Bits 7:0 RTO expiries allowed.
0x04C   REG_RESERVE       RW       POOL/8      Bits 12:0 descriptors kept for target pulls. 0
                                               selects POOL/8.
0x050   REG_PULL_CAP      RW       POOL/2      Bits 12:0 descriptors initiator pulls may hold. 0
                                               selects POOL/2.
0x080   REG_RUE_FABRIC    RW       5,000       Fabric delay target.
0x084   REG_RUE_HOST      RW       2,000       End-host delay target.
0x088   REG_RUE_AI        RW       0x0100      Bits 15:0 additive increase, 8.8 packets per round
                                               trip.
0x08C   REG_RUE_BETA      RW       0x0010      Bits 15:0 gain on the relative excess delay, 0.16.
0x090   REG_RUE_MD_MAX    RW       0x8000      Bits 15:0 largest decrease fraction, 0.16.
0x094   REG_RUE_CWND_MIN  RW       0x000010    Bits 21:0 smallest window, 12.10 packets.
0x098   REG_RUE_CWND_MAX  RW       0x100000    Bits 21:0 largest window, 12.10 packets.
0x09C   REG_RUE_REPATH    RW       4           Bits 7:0 congested rounds before repathing. 0
                                               disables.
0x100   REG_CMD_ARG0      RW       0           Connection, generation, flags (section 12.5).
0x104   REG_CMD_ARG1      RW       0           Peer connection ID.
0x108   REG_CMD_ARG2      RW       0           Flow label, weight.
0x10C   REG_CMD_ARG3      RW       0           Windows.
0x110   REG_CMD_ARG4      RW       0           Bits 23:0 transmit RSN.
0x114   REG_CMD_ARG5      RW       0           Bits 23:0 transmit request PSN.
0x118   REG_CMD_ARG6      RW       0           Bits 23:0 transmit push-data PSN.
0x11C   REG_CMD_ARG7      RW       0           Bits 23:0 receive RSN.
0x120   REG_CMD_ARG8      RW       0           Bits 23:0 receive request PSN.
0x124   REG_CMD_ARG9      RW       0           Bits 23:0 receive push-data PSN.
0x128   REG_CMD_ARG10     RW       0           Bits 23:0 transmit pull-data PSN.
0x12C   REG_CMD_ARG11     RW       0           Bits 23:0 receive pull-data PSN.
0x140   REG_CMD           WO       none        Bits 1:0 command. A write with byte 0 strobed starts
                                               it. Reads as 0.
0x144   REG_CMD_STATUS    RO       0           Busy, done, error, reason, command.
0x150   REG_QUERY0        RO       0           States, flags and generations of the queried
                                               connection.
0x154   REG_QUERY1        RO       0           Bits 23:0 expected RSN of the receive side.
0x158   REG_QUERY2        RO       0           Bits 23:0 request base of the receive side.
0x15C   REG_QUERY3        RO       0           Bits 23:0 push-data base of the receive side.
0x160   REG_QUERY4        RO       0           Bits 23:0 pull-data base of the receive side.
0x200   REG_EVT_COUNT     RO       0           Bits 6:0 events queued. Bit 31 overflow, a copy of
                                               REG_IRQ_STATUS bit 1.
0x204   REG_EVT_DATA      RO, pop  0           Oldest event. A read removes it.
0x300   REG_RES_TIMER     RO       0           Bits 15:0 armed timer objects.
0x304   REG_RES_RNR       RO       0           Bits 15:0 RNR slots in use.
0x308   REG_RES_TGT       RO       see 12.8    Bits 7:0 free push slots. Bits 15:8 CIE records.
                                               Bits 23:16 push-slot credits.
0x30C   REG_RES_TGT_BUF   RO       see 12.8    Bits 10:0 free target-class beats. Bits 21:16 free
                                               target-class packets.
0x310   REG_RES_PD_BUF    RO       see 12.8    Bits 10:0 free pull-data-class beats. Bits 21:16
                                               free pull-data-class packets.
0x400   REG_STAT_BASE     RO       0           16 counters of 64 bits (section 12.7).
======  ================  =======  ==========  =====================================================

12.3 Identification and status
------------------------------

REG_BUILD describes the build as listed below. Each log2 field is rounded up.

=====  =============  ======================================
Bits   Field          Value
=====  =============  ======================================
3:0    conn_log2      log2(NUM_CONN)
7:4    pool_log2      log2(POOL)
11:8   data_win_log2  log2(DATA_WIN)
15:12  req_win_log2   log2(REQ_WIN)
17:16  data_w         0 for 256 bits, 1 for 512, 2 for 1,024
31:18  mtu            MTU in bytes
=====  =============  ======================================

REG_STATUS has the fields below.

=====  =============  ====================================================================
Bits   Field          Description
=====  =============  ====================================================================
0      init_busy      1 from reset until the init sweep has ended (section 13.2).
1      tx_init_done   The ``tx_ctx`` store has ended its sweep.
2      rx_init_done   The ``rx_ctx`` store has ended its sweep.
3      tmr_init_done  The timer manager has ended its sweep.
4      rue_init_done  The rate-update engine has ended its sweep.
15:5   rsvd           Reserved, read as zero.
28:16  free           Free descriptors, held by no request, pull or response. Those
                      prefetched by the initiator and by admission count as free.
31:29  rsvd           Reserved, read as zero.
=====  =============  ====================================================================

REG_CTRL.enable at 0 holds both initiator request streams' ready low and stops
first transmissions of new requests. Acknowledgments, retransmissions, pull
responses and target traffic continue. REG_RESERVE and REG_PULL_CAP read back
the value in effect, so a 0 written to either reads as POOL/8 or POOL/2.

12.4 Rate-update registers
--------------------------

The rate-update registers at 0x080 to 0x09C take effect for events processed
after the write. Section 6.5 gives their use. The fixed-point formats are
unsigned: 8.8 has 8 fractional bits, 0.16 has 16 fractional bits and no integer
part, and 12.10 has 10 fractional bits. The reset values of the windows are 1/64
packet and 1,024 packets.

12.5 Connection commands
------------------------

Software writes the argument registers and then REG_CMD. The arguments are laid
out as listed below.

=================  =====  ================  ========================================================
Register           Bits   Field             Description
=================  =====  ================  ========================================================
REG_CMD_ARG0       13:0   conn              Connection index, below NUM_CONN.
REG_CMD_ARG0       23:16  gen               Generation.
REG_CMD_ARG0       24     ordered           Ordered connection.
REG_CMD_ARG0       25     unsync            Receive side starts in CONN_UNSYNC.
REG_CMD_ARG1       31:24  remote gen        Peer's generation, sent in dst_cid.
REG_CMD_ARG1       23:0   remote index      Peer's connection index, sent in dst_cid.
REG_CMD_ARG2       19:0   flow_label        Initial flow label.
REG_CMD_ARG2       27:24  weight            Packets per scheduler visit.
REG_CMD_ARG3       10:0   data_win          Size of each data window, 1 to DATA_WIN.
REG_CMD_ARG3       24:16  req_win           Request window, 1 to REQ_WIN.
REG_CMD_ARG4 to 6  23:0   transmit          Transmit RSN, request PSN and push-data PSN.
REG_CMD_ARG7 to 9  23:0   receive           Receive RSN, request PSN and push-data PSN.
REG_CMD_ARG10      23:0   tx_pdata_psn      Transmit pull-data PSN.
REG_CMD_ARG11      23:0   rx_pdata_psn      Receive pull-data PSN.
=================  =====  ================  ========================================================

The commands (``conn_cmd_e``) are listed below. TEARDOWN and QUERY use only the
connection index of REG_CMD_ARG0. The arguments are captured when the command
starts, and software may write the next command's arguments while one is busy.

============  =====  ===============================================================================
Command       Value  Effect
============  =====  ===============================================================================
CMD_SETUP     0      Sets both sides up from the arguments if both are CONN_CLOSED, and is refused
                     with reason 3 otherwise. The scheduler state of the connection is kept, and a
                     connection still on the ring from its previous use is not queued twice.
CMD_TEARDOWN  1      Section 9.12. If both sides are CONN_CLOSED, it only increments the generation
                     of both sides.
CMD_QUERY     2      Loads REG_QUERY0 to REG_QUERY4 with a snapshot of the connection.
============  =====  ===============================================================================

SETUP starts each of the three send windows with its next PSN and its oldest
unacknowledged PSN both at the transmit PSN of that window, an empty
outstanding list, no retransmission mark, no RACK time, and no refusal or
resend pending. The receive side starts with its request, push-data and
pull-data bases at the receive PSNs and all bitmaps clear. Its echo fields name
the push-data window and the PSN before the receive push-data PSN, with send
time and arrival 0.

REG_CMD_STATUS has the fields below.

=====  ======  =====================================================================================
Bits   Field   Description
=====  ======  =====================================================================================
0      busy    1 from the write that starts a command until the command has taken full effect.
1      done    The last command started has finished, with or without a refusal.
2      error   The last command written was refused.
7:4    reason  Reason of the refusal: 0 none, 1 init busy, 2 command busy, 3 wrong state, 4
               argument out of range.
9:8    op      Command last started.
=====  ======  =====================================================================================

A command is refused at its write with reason 1 during init and with reason 2
while another command is busy. Reason 4 refuses an opcode above 2, a connection
index at or above NUM_CONN, and for SETUP a data_win outside 1 to DATA_WIN or a
req_win outside 1 to REQ_WIN. A refusal at the write sets error and reason and
leaves busy, done and op unchanged. A SETUP refused for the state of the
connection finishes with done, error and reason 3. Each refusal queues an
EVT_CMD_ERR event.

REG_QUERY0 has the fields below. REG_QUERY1 to REG_QUERY4 hold the receive
side's expected RSN, request base, push-data base and pull-data base. The
expected RSN is kept on ordered connections only, so REG_QUERY1 is unspecified
on an unordered one. The request window of the send side is not reported.

=====  =========  ==================================================================================
Bits   Field      Description
=====  =========  ==================================================================================
1:0    tx_state   State of the send side (``conn_state_e``).
3:2    rx_state   State of the receive side.
4      ordered    Ordered connection.
5      rx_idle    No bit is set in the four bitmaps of the receive side (requests received, push
                  data acknowledged, push data received and pull data acknowledged), and the
                  connection is not in the RNR block of section 9.3.
6      tx_idle    The six lists of the send side are empty: the push, pull and pull-response queues
                  and the outstanding lists of the three windows.
7      rsvd       Reserved, read as zero.
10:8   sched      Scheduler state (``sched_state_e``): 0 idle, 1 ring, 2 pacer, 3 blocked, 4 pick.
15:11  rsvd       Reserved, read as zero.
23:16  tx_gen     Generation of the send side.
31:24  rx_gen     Generation of the receive side.
=====  =========  ==================================================================================

12.6 Error events and interrupt
-------------------------------

Error events are queued in a 64-entry queue. A read of REG_EVT_DATA returns the
oldest event and removes it, and returns 0 when the queue is empty. An event
(``err_evt_t``) holds ``kind`` in bits 31:28, ``conn`` in bits 27:14 and
``info`` in bits 13:0. The kinds (``err_evt_e``) are listed below.

+-----------------+-------+-----------------------------------+------------------------------------+
| Kind            | Value | Queued when                       | info                               |
+=================+=======+===================================+====================================+
| EVT_RETRY_LIMIT | 0x1   | A connection reaches its retry    | 0                                  |
|                 |       | limit.                            |                                    |
+-----------------+-------+-----------------------------------+------------------------------------+
| EVT_HOST_READ   | 0x2   | A packet had a host-read error.   | Bits 11:0 descriptor, bits 13:12   |
|                 |       |                                   | descriptor kind (0 push, 2 pull    |
|                 |       |                                   | response).                         |
+-----------------+-------+-----------------------------------+------------------------------------+
| EVT_SEC_ERR     | 0x3   | A received packet carries         | 0                                  |
|                 |       | sec_err.                          |                                    |
+-----------------+-------+-----------------------------------+------------------------------------+
| EVT_STALE_GEN   | 0x4   | A packet for an open connection   | Bits 7:0 the packet's generation.  |
|                 |       | carries another generation.       |                                    |
+-----------------+-------+-----------------------------------+------------------------------------+
| EVT_CMD_ERR     | 0x5   | A command is refused. conn is the | Bits 1:0 command, bits 5:2 reason. |
|                 |       | connection index in REG_CMD_ARG0  |                                    |
|                 |       | at the write of REG_CMD.          |                                    |
+-----------------+-------+-----------------------------------+------------------------------------+

REG_IRQ_STATUS has the bits below. Bit 0 is a level, and a write has no effect
on it. Bits 1 and 2 are set by their cause and cleared when software writes 1
to them (with byte strobe 0). ``irq_o`` is high while any bit is set together
with its bit in REG_IRQ_ENABLE, and follows its cause within 2 cycles.

===  =========  ========================================================================
Bit  Field      Set when
===  =========  ========================================================================
0    event      The event queue is not empty.
1    overflow   An event is dropped because 64 events are queued.
2    command    A command finishes or is refused.
===  =========  ========================================================================

12.7 Statistics
---------------

Sixteen 64-bit counters (``stat_e``) start at REG_STAT_BASE, counter n at 0x400
+ 8n with its low word first. A read of the low word captures the high word,
which the next read of the high word returns. Counters wrap at 2^64 and are
cleared only by reset. They are listed below.

==  ======  ===============  =======================================================================
n   Offset  Counter          Counts
==  ======  ===============  =======================================================================
0   0x400   ST_TX_PKTS       Packets sent, all types.
1   0x408   ST_RX_PKTS       Packets received, before any check.
2   0x410   ST_RETX          Packets sent with the retx flag.
3   0x418   ST_RTO           RTO expiries.
4   0x420   ST_TLP           Probes.
5   0x428   ST_NACK_TX       NACKs sent.
6   0x430   ST_NACK_RX       NACKs that passed the first two receive checks and carry the generation
                             of their connection, whatever its state (section 7.10).
7   0x438   ST_DUP_DROP      Duplicates dropped.
8   0x440   ST_WIN_DROP      Packets beyond the window or ahead of the expected RSN.
9   0x448   ST_STALE_DROP    Malformed packets, data packets and RESYNCs for a closed or
                             error-state connection, packets of another generation, and stale
                             PULL_DATA (section 9.10). A BACK, EACK or NACK of the
                             connection's own generation is not counted here when the connection
                             is closed or in the error state (section 7.10).
10  0x450   ST_SEC_DROP      Packets with sec_err.
11  0x458   ST_ADMIT_REFUSE  Admission refusals and refusals by the RNR block.
12  0x460   ST_ACK_TX        BACKs and EACKs sent.
13  0x468   ST_CPL_ERR       Completion records with a status other than CPL_OK.
14  0x470   ST_RUE_EVT       Events taken by the rate-update engine.
15  0x478   ST_TMR_STALE     Timer entries of an old generation dropped or released silently,
                             coalescing-timer expiries of a connection that is not open, and
                             pull-timer expiries of a pull that has already completed.
==  ======  ===============  =======================================================================

12.8 Resource levels
--------------------

The registers at 0x300 to 0x310 report how much of each shared resource is in
use or free. Once every connection has been torn down, every command has
finished and the block has been idle for longer than the largest timer delay in
use, each level is back at its value after reset. The values after reset are
listed below, and REG_STATUS.free is the level of the descriptors. A read
returns a level that may lag the event that changed it by up to 4 cycles.

===============  =================================================  ==========  ==========
Register         Level                                              Large       Small
===============  =================================================  ==========  ==========
REG_STATUS       Free descriptors (bits 28:16).                     4,096       1,024
REG_RES_TIMER    Armed timer objects, linked in a slot list of the  0           0
                 wheel or parked while the queue of their owner is
                 full.
REG_RES_RNR      RNR slots of the send side that hold a refusal or  0           0
                 a kept packet.
REG_RES_TGT      Free push slots (TGT_SLOTS), CIE records (0) and   0x00400040  0x00400040
                 the parser's push-slot credits (TGT_SLOTS).
REG_RES_TGT_BUF  Target-class buffer space that admission has not   0x00200100  0x00200400
                 reserved, in beats and packets (32).
REG_RES_PD_BUF   Pull-data-class buffer space that admission has    0x00200100  0x00200400
                 not reserved, in beats and packets (32).
===============  =================================================  ==========  ==========

Each class buffer holds 2^ceil(log2(2 x (MTU - 64) / (DATA_W / 8))) beats,
which is 256 in the large build and 1,024 in the small build. A CIE record
keeps its push slot and its push-slot credit until its fill or teardown, so
each record held lowers the free push slots and the credits by one.

13 Reset and initialization
===========================

13.1 Reset
----------

While the internal reset is asserted, all valid and ready outputs are low,
``irq_o`` is low, and no port accepts a transfer. Each register takes its reset
value and all control state is cleared. RAM contents are not trusted after
reset.

13.2 Init sweep
---------------

After the internal reset ends, the block writes the closed state into every
connection entry, and the timer manager clears the entry of every timer object.
REG_STATUS.init_busy stays 1 and all ULP and network ports hold ready low until
the sweep ends, at most 3 x NUM_CONN + POOL + 64 cycles after ``rst_ni`` rises
(53,312 cycles large, 4,160 cycles small). Descriptors are handed out from a
counter before any freed one is reused, so the free list needs no sweep.

13.3 First access after reset
-----------------------------

A transfer may be presented on any port from the first cycle after ``rst_ni``
rises and held until it is taken. The AXI4-Lite readies rise within 4 cycles of
``rst_ni`` rising. The ULP and network ports take transfers from the end of
the init sweep. Most of their readies rise then, but ``ini_push_ready_o`` and
``ini_pull_ready_o`` rise only with their valid. The transfer is then handled
like any later one. Registers read their reset
values, writes take effect, and a connection command during init is refused
with reason 1. A request completes with CPL_BAD_REQ, since all connections are
closed, and each received packet is dropped as closed until software sets its
connection up.

13.4 Reset of the block alone
-----------------------------

The block has one reset domain, so a reset always resets the whole block. Its
AXI4 and AXI4-Stream partners must be reset with it, as AXI requires. A reset
loses all connections, transactions, descriptors and queued events, with no
completion record, release or packet for any of them. The ULP must treat every
transaction it gave to the block, and each target request it holds, as lost. A
packet cut by the reset ends without TLAST, and the partners discard it.

The peer instance sees its packets to the reset block go unanswered, because the
block drops them as closed until software sets the connection up again. The
peer's pulls complete with CPL_TIMEOUT where REG_TXN_TIMEOUT is shorter than its
retry budget, and its connection then reaches the retry limit. Its remaining
transactions complete with CPL_RETRY_EXC, its pull responses are released, and
EVT_RETRY_LIMIT is queued.

Software restores the connection in one of two ways.

* Teardown at the peer, then SETUP at both ends with a new generation and
  matching sequence numbers. This is always correct.
* SETUP at the reset end, before the peer reaches its retry limit, with the
  generation and peer connection ID the peer still uses, ``unsync`` set, and
  transmit values equal to the peer's receive values read by QUERY (REG_QUERY1
  to REG_QUERY4). The peer then resynchronizes as in section 9.8 and its
  transactions complete normally, except pulls whose requests the reset end had
  acknowledged, which complete with CPL_TIMEOUT. This is correct only if the
  QUERY reports the peer's receive side idle (REG_QUERY0 bit 5) after packets
  sent before the reset have left the network.

On an ordered connection, a request of the reset end that the peer's ULP
refused holds the peer's receive side in the RNR block, and a parked pull keeps
the block on until the peer delivers it again (section 9.3). The QUERY reports
such a receive side not idle, because the unsynchronized SETUP would give the
reset end the expected RSN as its next RSN, and its new requests would then
take the RSNs of the refused ones. The connection is restored by teardown at
the peer instead. The peer's open transactions complete with CPL_CLOSED at the
teardown, unless a timeout or the retry limit has completed them before, and
its parked pulls are released with no delivery (section 9.12).

14 Performance
==============

The block meets the targets below in both builds, except where a row says
otherwise. Line rate is 400 Gb/s in the
large build and 100 Gb/s in the small build.

=============  =====================================================================================
Item           Target
=============  =====================================================================================
Goodput        At least 95% of line rate with 4 KB payloads across 1,024 active connections and no
               loss.
Header rate    One received packet every two cycles with uniformly random connection IDs, for
               each packet class alone: PUSH_DATA, PULL_REQ, PULL_DATA, BACK and EACK. Each BACK
               or EACK releases one descriptor. A class whose packets are longer than two beats
               (the EACK of the small build) is received back to back at the wire rate.
Small packets  Packets of 256 bytes at line rate (about 0.37 packets per cycle in the large
               build), on which the descriptor pool is sized, are received, acknowledged and
               released at that rate. The load is 1,024 connections with all their
               transactions posted at once by one end, 4 per connection in the large build and
               2 in the small build, half of them pushes and half pulls. The large build
               misses this row, because every ACK that makes progress re-arms the
               retransmission timer and the timer manager's command port is then busy.
Loss recovery  With 1% independent random drop on 64 connections, at least 99% of losses recovered
               without an RTO, and goodput at least 90% of the lossless run.
Release rate   An ACK that advances a base releases at least one descriptor every two cycles,
               and ACKs of different connections are taken at one every two cycles.
Rate update    A result reaches the scheduler within the bound of section 6.5.
ACK bound      The first beat of an ACK leaves within the bound of section 6.3.
=============  =====================================================================================
