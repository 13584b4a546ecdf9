.. ============================================================================
.. architecture.rst : units, pipelines, RAMs and budgets
.. ============================================================================

====================================
Hermanus-RDMA architecture
====================================

The block is built around two per-connection context stores, ``tx_ctx`` for the
sending side and ``rx_ctx`` for the receiving side, and a pool of packet
descriptors. Every decision about a connection is a read-modify-write of its
entry in one of the stores, and the stores serialize those updates, so units
never hold private copies of connection state. Descriptors carry a packet from
allocation to release and sit on linked lists whose heads and tails live in
``tx_ctx``. Payload is never stored. The transmit formatter reads it from host
memory for every send, and receive buffers hold it only until the ULP takes it.

This document describes the design. The ports, wire format and behaviour are
specified in the Hermanus-RDMA interface specification, whose section numbers
are cited below as "spec".

1 Block diagram
===============

The units and their main paths are shown below. Arrows carry packets, commands
or events. Every unit reaches the context stores, the descriptor store and the
timer manager through arbitrated client ports, drawn as one box.

::

          initiator ULP                                  target ULP
    push   pull   completion   pull payload     request   response   release
     |      |         ^             ^              ^          |          ^
     v      v         |             |              |          v          |
   +-----------------------------------+       +------------------------------+
   | hrm_init_tl                       |       | hrm_tgt_tl                   |
   | intake, RSN, completion order,    |       | delivery, push slots, CIE    |
   | pull data match                   |       | records, parked pulls        |
   +-----------------------------------+       +------------------------------+
     | append      ^ completion  ^ pull data      ^ target       | pull
     |             | events      | class          | class        | responses
     v             |             |                |              v
   +--------------------------------------------------------------------------+
   |  tx_ctx and rx_ctx (hrm_ctx_store)    hrm_desc_store    hrm_timer_mgr      |
   +--------------------------------------------------------------------------+
     | wake, pick         ^ release, walk                     ^ admission
     v                    |                                   |
   +-----------------+  +-----------------+  ACK, NACK  +-------------------+
   | hrm_tx_sched    |<-| hrm_ack_proc    |<------------| hrm_rx_parse      |<-- RX
   | ring, pacer,    |  | release, RACK,  |             | checks, admission,|
   | retx queue, WRR |  | RTO, NACK, sync |             | class buffers     |
   +-----------------+  +-----------------+             +-------------------+
     |         ^              | events                      | ACK and NACK
     |         |              v                             | requests
     |         |        +-----------------+                 v
     |         +--------| hrm_rue         |           +-------------------+
     |         results  | windows, pacing |           | hrm_ack_gen       |
     | tx_cmd           +-----------------+           | BACK, EACK, NACK  |
     v                                                +-------------------+
   +-----------------+       control packets                |
   | hrm_tx_fmt      |<-------------------------------------+
   | reads, headers, |
   | timestamps      |<-- AXI4 read data (host memory)
   +-----------------+
     |
     v
     TX

   hrm_regs (AXI4-Lite, commands, events, statistics) reaches the stores,
   the scheduler, the rate-update engine and the timer manager.

2 Units
=======

The units are listed below. Each unit may be split into submodules past about
600 lines of logic.

=============================  ==============  =====================================================
Unit                           Module          Job
=============================  ==============  =====================================================
Connection context store       hrm_ctx_store   Generic store, instantiated as tx_ctx and rx_ctx. Two
                                               banks by connection bit 0, each a 1R1W RAM with its
                                               own pipeline and a 32-entry write-through cache,
                                               client arbitration, read-modify-write with
                                               forwarding, a per-connection lock, and the init
                                               sweep.
Descriptor store               hrm_desc_store  POOL descriptors in RAMs split by writer (static,
                                               PSN, send time, ack marks), the link RAM and the kind
                                               RAM.
Initiator transaction layer    hrm_init_tl     Intake from the push and pull streams, request
                                               checks, RSN assignment, queue append, pull cap, pull
                                               data matching, completion ordering in its own RAM,
                                               error completions.
Target transaction layer       hrm_tgt_tl      Delivery to the target ULP, push slots and CIE
                                               records, pull responses, parked pulls and
                                               re-delivery, target timer, releases.
Transmit scheduler             hrm_tx_sched    Eligible ring, pacer wheel, window, congestion and
                                               pacing checks per window, PSN assignment,
                                               retransmission queue with strict priority, resends
                                               after a refusal, weighted round robin, parameter
                                               RAM.
Transmit formatter             hrm_tx_fmt      AXI4 read engine, payload realignment, headers of
                                               every type, send and hold timestamps, control-packet
                                               queue, flow label and abort on TUSER.
Receive parser                 hrm_rx_parse    Header decode, generation and window checks, bitmaps
                                               of three windows, ordered admission, admission
                                               credits, pull-data acknowledgment at admission,
                                               dispatch to three class buffers.
Acknowledgment generator       hrm_ack_gen     Coalescing by count and timer, BACK or EACK build,
                                               NACK build with per-window rate limits.
Acknowledgment processor       hrm_ack_proc    Pipelined cumulative release of three windows, EACK
                                               marks, RACK-TLP per window, RTO with backoff, NACK
                                               handling with an RNR slot per window, go-back,
                                               resynchronization, retry limit, delay samples,
                                               teardown walk.
Timer and reclamation manager  hrm_timer_mgr   Three-level timer wheel, descriptor free list with
                                               the target reserve, reference counting and freeing.
Rate-update engine             hrm_rue         Event queue, per-connection state RAM, delay-based
                                               window computation, pacing gap, repathing.
Register block                 hrm_regs        AXI4-Lite slave, configuration, connection commands,
                                               error-event queue and interrupt, statistics.
=============================  ==============  =====================================================

3 Pipelines
===========

3.1 Clock budget
----------------

A pipeline stage holds at most one 32-bit add or compare (1.1 ns at the slow
corner) or one 16x16 multiply (1.5 ns) within the 1.876 ns period. RAM reads
take a full stage for the address and one for the data. Every read-modify-write
loop that must sustain back-to-back updates of one connection closes in at most
two cycles with forwarding (CTX_RMW_GAP = 2). A longer modify takes the
connection's lock, and a request to a locked connection waits.

3.2 Context store
-----------------

A request enters the bank selected by connection bit 0. The bank arbiter grants
one client per cycle, the lower client number first, with age-based promotion so
no client starves. A granted request checks the bank's 32-entry cache and the
in-flight write queue in one stage, reads the RAM in the next two, and returns
the newest value (forwarded from a write in flight if one matches). The client
writes back exactly two cycles after the response, or takes a lock and writes
back later. Another client's request for a connection with an update in flight
is held in the bank and granted no earlier than the cycle after the write, so
updates to one connection never overlap. Each bank sustains one update per
cycle, so a store sustains two.

A lock takes one of the bank's LOCK_SLOTS slots (4 by default and 16 in
``tx_ctx``), and the slot stays taken after the release until the released
value has been written to the RAM. A CTX_LOCK waits while every slot of its
bank is taken. The sixteen slots of ``tx_ctx`` cover the ACK jobs of the
acknowledgment processor, the scheduler's picks and the intake's locks at the
header rate, whose connections can all fall on one bank.

The store gives its clients the guarantees below.

* Each client has a two-entry request queue, and its ready is registered.
* A response comes 3 cycles after the grant.
* A response holds every write made before its cycle. It lacks only the
  client's own write-backs due in the response cycle and the next, and the
  client forwards those itself.
* Requests of different clients for one connection take effect in the order
  of their grants.

3.3 Receive path
----------------

The parser accepts one beat per cycle. It extracts the header from the first
beats (one beat for every header in the large build, up to three for an EACK in
the small build) and takes the byte count the packet must have from the type
and length in its first beat. The security engine may reject a packet as late
as its last beat, so ``sec_err`` is taken on every beat and a packet reaches
admission only when its last beat has arrived. Its payload waits in the hold
FIFO meanwhile. A rejected packet therefore never updates ``rx_ctx``, is never
marked or acknowledged and never enters a class buffer. It counts ST_SEC_DROP
and queues EVT_SEC_ERR. A packet whose byte count differs from the one its
header announces is dropped at its last beat as malformed, and no beat past the
announced length enters the hold FIFO. The window field is checked against the
type in the same stage, and a mismatch (a PULL_DATA flagged WIN_DATA, for
example) also counts as malformed, so the packet never reaches the window check.

The hold FIFO holds one packet of the largest MTU, two beats for the tail of
the payload realignment, and 32 beats for the next packet that arrives while
the first waits for admission, rounded up to a power of two. Back-to-back
packets of 9,216 bytes therefore stream with no idle beat. The sizes are listed
below.

=========  ========  ===========  =========
Datapath   MTU       Depth        Bits
=========  ========  ===========  =========
256 bit    9,216 B   512 beats    131,584
1,024 bit  9,216 B   128 beats    131,200
=========  ========  ===========  =========

Beats enter through a two-entry input FIFO, and the packets whose ``rx_ctx``
updates are in flight wait in an eight-entry queue. Both are built as
``hrm_fifo_head``, which keeps the oldest entry in a head register and the
others in a ring behind it. The decode and the modify stage therefore start
from flops and not from a read select, and neither FIFO adds a cycle.

At the last beat the parser issues the ``rx_ctx`` read-modify-write. The modify
stage applies the generation check, the window and duplicate checks in the
packet's window, the ordered RSN rule, the RNR block and the admission
credits, marks the bitmap and advances the base in the same update. A packet
of an open connection that carries another generation also queues
EVT_STALE_GEN. Each direction has three windows, listed below. A base
advances over the run of acknowledged PSNs that starts at it, found in two
stages by ``hrm_win_advance``, and clears the marks it passes.

=========  =========================  ==========  =================  =================
Window     Packets                    Base        Bitmaps            Acknowledged
=========  =========================  ==========  =================  =================
Push data  PUSH_DATA and its fills    data_base   data_rx, data_ack  At ULP acceptance
Request    PULL_REQ and its fills     req_base    req_rx             At admission (1)
Pull data  PULL_DATA and its fills    pdata_base  pdata_ack          At admission
=========  =========================  ==========  =================  =================

(1) On an ordered connection a PULL_REQ that finds a push received and not yet
accepted is received but not acknowledged. ``rx_ctx`` then holds a wait record:
the PSN of the first waiting PULL_REQ, the push-data base that ends the wait and
whether a waiting PULL_REQ asked for an ACK. The base is taken from
``data_next``, the PSN after the last push admitted, so a PULL_REQ that arrives
while one waits moves the end of the wait to the pushes ahead of it. Every
update that advances the push-data base (a ULP acceptance or CIE fill in the
target layer, a fill at admission) clears the record when the base reaches
that PSN, and queues an immediate ACK when one was asked for. The ACK generator
reports req_cum at the waiting PULL_REQ and no request bits while the record is
set, and req_base itself advances at admission as for any connection.

An admitted packet draws an immediate ACK when a PSN of its window between the
base and its own PSN has not been received (for the push-data window, whose
base waits for acceptance, a PSN without its data_rx bit). The modify stage
masks the window's bitmap from the base up to the packet's PSN with two
thermometer codes and reduces the result, so the check adds no stage.

A push-data PSN that is received but not data-acknowledged is either with the
target ULP or held by a CIE record, and only the target layer knows which. A
PUSH_DATA that arrives again for such a PSN counts ST_DUP_DROP and draws its
immediate ACK as any duplicate does, and a filling RESYNC for it is not applied
by the parser. In the same update either packet is passed to the target class
as a lookup, a record without payload flagged beside the class stream. A lookup
takes a target packet entry but no beats and no push slot. When no packet entry
is free the lookup is not made, and a fill dropped this way counts
ST_ADMIT_REFUSE and arrives again with the sender's retransmission.

A PULL_DATA is acknowledged when it is admitted because its payload is then in
the block's own pull-data buffer. Pull data and its fills take part in no RSN
comparison. A full RESYNC at an unsynchronized receiver sets the three
bases and the expected RSN and clears every bitmap.

Every admitted data or request packet writes the echo fields (send time, PSN,
window and arrival), so an ACK that covers only pull requests echoes one of
them. The target layer writes the echo of a push again when the ULP accepts it
and leaves the window field alone, so a packet of another window does not
write the echo while a push of the connection awaits its answer. Admission
refusals draw NACK_RNR or NACK_RESOURCE at most once per REG_NACK_IVL in each
window, and NACK_OOS at most once per REG_OOS_IVL per connection. The parser
filters with the stamps it reads, and the acknowledgment generator makes the
final decision.

A packet that arrives one cycle after an update of its connection is checked
against the base that update read, which matters only for a PSN the sender
could not have sent. An admitted data or request packet then streams from the
hold FIFO into its class buffer, through a dispatch queue that the drain serves
one beat per cycle. A packet drains from its last beat on, for as many cycles
as it took to arrive, and the packets that arrive meanwhile wait in the queue.
The queue has an entry for each class record (2 x 32), because an admitted
packet holds its record until it has drained, so it never fills. A refused
packet holds no record and takes no entry. Each entry instead carries the
number of refused packets ahead of it, whose beats the drain discards first,
and a counter holds the refusals after the last entry. An ACK or NACK goes to
the ACK class at its
last beat without touching ``rx_ctx``, and the acknowledgment processor
validates it. A new packet can start every two cycles for every class, and a
packet longer than two beats (an EACK in the small build) is taken at wire
rate.

3.4 Transmit path
-----------------

The scheduler runs sixteen picks at once, each on its own connection. A pick
of a short push on a random connection sends one packet and lasts about 19
cycles, so eight picks held the transmit path below 0.4 packets per cycle.
A pick locks the connection in ``tx_ctx``, reads its scheduler parameters and
its pace word, checks each window, cwnd and the pacing time, assigns PSNs for up
to its weight in packets, pops the pending queue, appends to the outstanding
list of the packet's window, takes the send reference and issues one
``tx_cmd_t`` per packet. The PSN write, the pending-queue pop, the list append
and the reference are one job of a shared job unit, and the command goes to the
command queue as soon as its job is done, so the formatter never sees a packet
whose send reference is not yet taken. A pick starts only with a slot of the
scheduler's command queue reserved for its next packet, so it never holds its
lock while the formatter is busy. The queue has eight slots, so at most eight
picks wait for their first packet at once. Running picks are given slots first,
in turn, and a new pick starts in the same cycle when a second slot is free. A
slot taken for a next packet that does not come goes back as soon as the pick
has no candidate left. After four packets, or when no slot is free, it writes
the context back and locks the connection again with what is left of its
weight, so that the acknowledgment processor never waits for a whole weight.

Retransmissions from the acknowledgment processor enter a queue of two and go
ahead of the command queue, each once the commands queued before it have left,
because a packet's first transmission can still wait there. While a
retransmission waits in that queue or at its port, no slot is given, so the
command queue drains to it rather than filling again ahead of it, and a burst
of retransmissions waits only for the commands queued before its first.

The eligible ring keeps two rounds. Picks pop the current round, wakes and
pacer slots append to the next one, and a pick's requeue joins the round after
its own. The ring moves to the next round when the current one is empty and no
pick taken from the eligible ring in an earlier round is still running or has
a requeue not yet applied. Picks of at most two rounds therefore run at once,
and the picks of the earlier round are given command slots first.
Because the picks share the command slots in turn, a light connection could
otherwise start its next round while a heavy one still sends its weight, and
the slots rather than the weights would set the shares of a busy port. Picks
taken from the resend ring are not counted.

Each window is checked on its own, so a closed window holds back only its own
packets. A connection is parked in SCH_BLOCKED only when no pending queue has a
packet that its window lets out. The windows of a new packet are listed below,
where the data limit is min(data_win, max(1, floor(cwnd))) packets outstanding
in the window.

=========  ==========================  ==========  =====
Window     Packets                     Limit       Paced
=========  ==========================  ==========  =====
WIN_DATA   PUSH_DATA                   Data limit  Yes
WIN_REQ    PULL_REQ                    req_win     No
WIN_PDATA  PULL_DATA, error PULL_DATA  Data limit  Yes
=========  ==========================  ==========  =====

A pick serves, in order, a resend walk, the target responses of ``pdata_q``,
the head of ``push_q`` and the head of ``pull_q``. A paced connection sends one
data packet per visit, and PULL_DATA takes part in no RSN ordering.

Whole-window resends (an RTO expiry, the answer to NACK_OOS or NACK_UNSYNC, and
the rest of a window after a refusal) are walks of a window's outstanding list
from a cursor, kept in ``tx_ctx`` with the fields below. The acknowledgment
processor sets a cursor and leaves the walk to the scheduler, so its own job
ends in a bound that does not depend on the window (section 7.2).

=====================  ====  ===========================================================
Field                  Bits  Description
=====================  ====  ===========================================================
win[w].resend          1     A walk of window w is active.
win[w].resend_desc     12    Cursor, the next descriptor of the walk. It is always on
                             the window's outstanding list.
win[w].resend_psn      24    PSN of the cursor. A cursor at the list head has PSN
                             ``una``, and this field is then not used.
win[w].resend_rsn      24    RSN of the cursor, valid while ``resend_rsn_ok`` is set.
win[w].resend_rsn_ok   1     ``resend_rsn`` holds the RSN of this cursor, read by the
                             scheduler or written with a walk of one packet (section
                             7.3). Every unit that moves a cursor to a list head
                             clears it.
win[w].resend_cut      1     The walk ends before ``resend_end``. Otherwise it ends
                             at the list tail.
win[w].resend_end      24    First PSN past a cut walk.
kept_rsn[w]            24    RSN of the kept packet of the push-data (0) or request (1)
                             window, written with the refusal that sets the slot.
rs_ring                1     The connection is on the resend ring or in a pick taken
                             from it.
rs_last_valid          1     A walk has sent a packet since the last RTO expiry taken
                             or the last ACK that advanced a base.
rs_last_desc           12    Descriptor of the last packet a walk sent.
rs_last_win            2     Window of that packet.
rs_last_psn            24    PSN of that packet.
rs_last_at             32    Time of the pick that sent that packet.
=====================  ====  ===========================================================

The scheduler keeps a resend ring with its own head, tail and link RAM of
NUM_CONN entries, apart from the eligible ring and the pacer slots. The
acknowledgment processor links a connection on it, through the ring's operation
port, only in the ``tx_ctx`` update that finds ``rs_ring`` clear and sets it, so
a second NACK or expiry during a walk never links a connection twice. A free
pick takes the resend ring's head whenever the ring has members, ahead of the
eligible ring. Within the resend ring connections are served in turn.

A pick taken from the resend ring sends resends only. It visits at most eight
descriptors (WALK_VISITS) and then writes the context back and appends the
connection to the resend ring again if a walk is still live. The pick with the
last step of the connection's walks clears ``rs_ring``. It moves the connection
to SCH_RING when it was idle or blocked and has new packets pending, and arms
the retransmission timer for the current RTO. The resent copies can wait behind
the transmit backlog for thousands of cycles, so this arm only stands in for the
RTO after the last resend's departure, which the acknowledgment processor checks
at the expiry (section 7.2). Each resend records its descriptor, window, PSN and
pick time in ``rs_last_desc``, ``rs_last_win``, ``rs_last_psn`` and
``rs_last_at`` and sets ``rs_last_valid``. An ACK that advances a base clears
``rs_last_valid``, because it arms the timer again itself. So does a refusal of
``rs_last_desc``, because the kept packet is sent again after every delay and its
send times would otherwise put the RTO off for as long as the refusals go on.
For the same reason a pick arms no timer at the end of the walks when its last
resend was the kept packet of its window, which on an ordered connection is the
resend whose RSN equals ``kept_rsn`` of the window. This is the case when a kept
packet takes a walk of one packet after its delay (section 7.3). An arm moves
the expiry later, and the refusal that follows could not move it back, so the
expiry stays where the acknowledgment processor set it and checks the copy
there. A pick taken from the
eligible ring serves walks only while ``rs_ring`` is clear, which is the case
for the rest of a refused window. On a paced connection the resend-ring pick
sends one resend, then clears ``rs_ring`` and leaves the rest of the walk to the
connection's own picks, putting the connection on a pacer slot if it was idle or
blocked.

The lowest live window is walked first. On an ordered connection with live walks
in both the push-data and the request window, the pick serves both and merges
them by RSN (see below). A walk is live while its cursor is on
the list and its PSN is below ``resend_end`` for a cut walk. A walk that ends
at the tail also waits while its window is refused. Each step takes one cycle
to look up the cursor in two flop vectors of POOL bits, the data-acknowledged
marks exported by the acknowledgment processor and the scheduler's own marks of
descriptors in its retransmission queue. A marked packet is passed with a link
read alone. Any other packet is sent with the retx and ack_req flags, keeps its
PSN (the PSN RAM is not written), takes its send reference and is paced like
new data of its window, but is not limited by the window or cwnd. Each resend
raises the window's Karn mark to its PSN, and each step advances
``resend_desc`` by the link read and ``resend_psn`` by one. The step onto
``resend_end`` or the list tail clears ``resend``, so no descriptor is queued
twice for one walk. A walk that runs to the tail starts with the window's loss
cursor (``rack_cnt``, ``rack_desc``) past every outstanding packet and
``rack_wait`` clear, written by the acknowledgment processor in the context
update that sets the cursor (section 7.1). The pick that sends the tail repeats
the move. The resent copies may wait in the formatter for several hundred
cycles with their earlier send times in the descriptor store, and the loss
search would otherwise declare them lost. The move is made at the start because
a walk can also end by passing a data-acknowledged tail, which leaves no pick to
make it.

While a window has a live walk, no pick sends a new packet of that window. On an
ordered connection a walk of the request or the push-data window holds the new
packets of both until both walks have ended. A cursor off the list head whose
PSN is not between ``una`` and ``next`` names a released packet, and the pick
then ends the walk. The ACK job moves a released cursor to the new list head in
the same context update (section 7.1), so this is a guard.

First transmissions of an ordered connection leave in RSN order, so each of the
two lists is in RSN order and a merge of them by RSN gives the order of the
whole window. Before each step of a merged pick, a turn state compares the two
cursors' ``resend_rsn`` by serial comparison and the lower one is looked up
next, which adds one cycle per step. The link read of a step returns the RSN of
the next descriptor with the link (section 4.2), and the step writes it to
``resend_rsn`` with ``resend_rsn_ok``. A cursor whose ``resend_rsn_ok`` is clear
has its own RSN read first, by a self read on the scheduler's link port that
returns the kind and RSN of the descriptor read rather than of its successor.
This happens once per cursor placed at a list head by the acknowledgment
processor, at most twice per walk start. A walk of one packet that the
acknowledgment processor sets for a kept packet or a fill (section 7.3) comes
with its RSN and needs no self read. When one of the merged walks ends, the
pick goes on with the other. PULL_DATA takes part in no RSN comparison, and the
pull-data walk waits until the other two have ended. A merged pick still visits
at most WALK_VISITS descriptors, and each window's own walk still sends each
packet once.

On an ordered connection a push-data or request walk also takes a turn while
the other window is refused, reading its own RSN first where it is not known.
When the cursor's RSN is at or after ``kept_rsn`` of the refused window, the
pick stops serving the walk and leaves ``resend`` set, and the decision stage
skips such a walk until the refusal ends. The walk still holds the new packets
of both windows. The RNR expiry that sends the kept packet moves an idle or
blocked connection back to the ring so that the walk goes on.

The pace word of each connection, cleared at SETUP, holds the fields below (33
bits).

=============  ====  ===========================================
Field          Bits  Description
=============  ====  ===========================================
pace_valid     1     A paced packet has left.
pace_next      32    Earliest time of the next paced packet.
=============  ====  ===========================================

The formatter reads the static descriptor fields, issues AXI4 bursts against
its credit, realigns the read data from its host offset to byte 64 of the
packet, and merges the header. Up to READ_BURSTS bursts are outstanding. The
read engine keeps no state per burst, because bursts return in order and two
counters (bursts and beats) carry the credit. The job queues between the header
build and the stream keep command order and hold READ_BURSTS + READ_BURSTS / 2
packets, because a packet without payload waits there behind the packets whose
reads are outstanding. A descriptor read is issued only with room reserved in
every queue and while the commitment count is below READ_CREDIT_B.

The commitment count bounds the data queued in the formatter ahead of the wire
(interface section 10). A descriptor read adds MTU bytes. When the packet is
built, the count drops to its wire bytes, and it drops by those in the cycle of
the send time write, the first cycle in which the packet's first beat is
presented. The wire bytes travel with the packet's beats to the output register,
so no separate queue of sizes is kept. Both returns reach the count one cycle
late through a register, and the read gate is registered too. A return can
therefore hold back the next read by two cycles, and the count is never below
the bytes it stands for.

The window flag is taken from the descriptor's kind, so a packet sent again and
a fill carry the window of the packet they stand for. The packet type follows
the conversion record that comes with the static fields, whatever the command
names. A descriptor marked ``fill`` is sent as a filling RESYNC, and a pull
response marked ``host_err`` as an error PULL_DATA of kind 0x00 and code 0x01.
Neither reads host memory, and both carry ``retx``. ST_RETX counts the
``retx`` flag of the header as built, so such a packet counts also when its
command is a first send. The ordered flag of a fill
is that of the command unless the fill stands for a PULL_DATA. Every send of a
PSN whose static read follows the conversion is therefore the fill or the error
response, whether it comes from a walk, a probe, a loss, a refusal resend or
the serial engine. Control packets take the
port at packet boundaries ahead of data, but a waiting data packet is passed
over by at most four control packets in a row. A control packet that finds its
buffer empty at an idle boundary is chosen straight from its port, so its first
beat is presented two cycles after the cycle in which its valid is first high. A
data packet with payload competes only once its first host beat has entered the
realigner. It therefore never holds the port while its read is outstanding. A
read error replaces the payload from the failing beat on with zeros, sets
``pkt_abort`` on the last beat and queues one EVT_HOST_READ event with the
descriptor and its kind.

The send time t1 and the hold time are inserted as a first beat enters the
output register, from the time the block's input register will hold in the next
cycle, which is the cycle in which the beat is first presented. The value stays
in the register while ``tx_tready_i`` is low, and the time RAM is written with
the same value. The formatter keeps a copy of the label field of the
scheduler's parameter RAM, written in the same cycle as the parameter RAM, and
reads it as each packet is chosen. Data and control packets therefore leave
with their connection's current flow label, and labels never step back on the
wire.

The formatter drops the send reference once the packet's last host read has
returned and its send time has been written, or after the descriptor read for a
packet without payload. Waiting for the time write keeps a freed descriptor from
taking a late write.

Only a packet with a read error is reported to the acknowledgment processor, as
``tx_done_t``. The formatter never waits for that report, because the
acknowledgment processor's retransmissions wait for the formatter. The report
moves at once into a queue of POOL entries that holds one report per descriptor
and keeps the packet's send reference until the report is taken, so the
descriptor cannot be reused meanwhile. A read error on a descriptor that already
waits there drops its reference and joins the waiting report.

3.5 Rate-update engine
----------------------

The engine takes one event per cycle. Its pipeline of 18 stages compares both
delays with their targets, looks up the reciprocals of the delay and the window
in the constant table (generated by ``rtl/gen/gen_recip.py``), reads the
connection's state, applies the additive or multiplicative step with 16x16
multiplies split over stages, clamps, writes the state back and computes the
pacing gap. An event whose connection is between the state read and the write
waits at the issue stage, and an event for a connection already waiting ahead of
the issue stage is not accepted. A result therefore leaves 19 cycles after its
event is accepted, and at most 23 cycles after it when the event waits behind
one of its own connection. SETUP writes the state but gives no result. The
result goes to the scheduler's parameter RAM in two cycles and wakes the
connection when it is blocked on cwnd.

The scheduler takes one result per cycle. It keeps one mark per connection in
a RAM of NUM_CONN bits, which every scheduler write-back that parks the
connection in SCH_BLOCKED sets, and which the wake path's own write-back and
SETUP clear. The mark is looked up with the parameter write, and a result for
an unmarked connection costs no ``tx_ctx`` access. A marked connection is
locked and moved to the ring if it is still blocked and open. A pick that holds
the connection when its result arrives may have read the old parameters, so it
requeues the connection on the ring instead of parking it. Units other than the
scheduler only move a connection out of SCH_BLOCKED, which leaves a stale mark
and costs one LOCK at the next result. Before SETUP a parked connection has no
pending packets, so the cleared mark loses no wake.

4 State and RAMs
================

4.1 Context words
-----------------

A ``tx_ctx`` entry (``tx_ctx_t``) is 1,229 bits in both builds. It holds the
connection state and generation, the peer's connection ID, flow label, weight
and windows, the next RSN, the heads and tails of the three pending queues
(pushes, unordered pulls, pull responses), the pull count, the scheduler state,
the RTO backoff and retry count, the probe state, the expiry that stalled
windows wait for (``retx_at``) and the oldest unacknowledged RSN, the RSNs of
the kept packets of the push-data and request windows, whether the connection
is on the resend ring and the last packet sent by a resend walk. Each of the
three windows has its own ``tx_win_t`` of 279 bits in the entry: the next and
oldest unacknowledged PSN, the outstanding list, the retransmission mark used
by Karn's rule, the RACK time, the cursors of the bitmap walk and the loss
search (section 7.1), the reorder wait, the stalled flag, the refusal state,
the resend cursor of section 3.4 and whether that walk fills acknowledged
packets.

An ``rx_ctx`` entry holds ``rx_ctx_t`` (607 bits) followed by the request rx
bitmap (REQ_WIN bits), the push-data ack and rx bitmaps and the pull-data ack
bitmap (DATA_WIN bits each): 1,439 bits in the large build and 1,023 in the
small build. The bitmaps are circular, PSN p being bit p mod WIN, and the unit
that advances a base clears the bits it passes. ``rx_ctx_t`` holds the state and
generation, the peer's connection ID, windows, the three bases, the expected
RSN, the RNR block and its highest refused RSN, the settled RSN and the
recorded run of ordered fills, the wait record of ordered pull requests with
the PSN after the last push admitted, the count of CIE records held,
the coalescing count, the echo fields with the echoed window, the NACK_OOS
rate-limit time and one admission NACK rate-limit time per window. Both widths
are taken from the package by elaboration (``$bits(tx_ctx_t)`` and
``rx_word_bits(REQ_WIN, DATA_WIN)``).

4.2 Descriptor store
--------------------

A descriptor's fields are split by writer, so each RAM has one write port:
static fields written at allocation (``desc_static_t``, 343 bits), PSN and
window written by the scheduler at a pick (26 bits) and the send time written by
the formatter (32 bits). The acknowledged marks are not in the store,
because the acknowledgment processor keeps them in a flop vector of POOL bits.
The link RAM holds each descriptor's next pointer for whichever list it is on,
and a kind RAM returns the kind of the next descriptor with every link read, so
a list pop learns the new head's kind without a second read. The link and kind
RAMs are kept in three copies, written together, so that the scheduler, the
acknowledgment processor and its release walk each read one of their own. The
scheduler's kind RAM is 26 bits wide and also returns the RSN of the next
descriptor, so a resend step learns the RSN of its next cursor. A self read of
the scheduler's link port addresses that kind RAM with the descriptor read
instead. A read accepted after a write to the same index returns the written
value.

The kind of a descriptor never changes. When a packet is turned into a filling
RESYNC or a pull response into an error PULL_DATA, the unit that decides it
sets a conversion record (``desc_conv_t``: ``fill`` and ``host_err``), which is
cleared when the descriptor is allocated again. The records are two flops per
descriptor, so that the acknowledgment processor and the scheduler can set them
in the same cycle as an allocation. Every answer of the static port carries the
record of the descriptor read, taking account of sets and clears up to the
cycle of the read.

The PSN RAM still holds the word of a descriptor's previous use until the
scheduler's first pick writes it. A flop per descriptor marks that write and is
cleared at allocation. A PSN read of a descriptor without the mark answers with
window code 3 (``WIN_UNSENT``), which no window test accepts. The mark is taken
as the read is accepted, before the writes of that cycle.

4.3 RAM sizes
-------------

The RAMs of each build are listed below. Widths marked "about" are set by the
unit that owns the RAM. Arrays over 4,096 bits sit behind ``hrm_ram_1r1w`` or
``hrm_ram_1p``. ASAP7 provides 1R1W only as small register-file macros, so the
full-size arrays are synthesized with macros as black boxes for timing and laid
out at reduced sizes.

+-----------------------+-------------------+-----------------+-------------------+----------------+
| RAM                   | Entries x bits,   | Bits, large     | Entries x bits,   | Bits, small    |
|                       | large             |                 | small             |                |
+=======================+===================+=================+===================+================+
| tx_ctx (2 banks)      | 16,384 x 1,229    | 20,135,936      | 1,024 x 1,229     | 1,258,496      |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| rx_ctx (2 banks)      | 16,384 x 1,439    | 23,576,576      | 1,024 x 1,023     | 1,047,552      |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Descriptor static     | 4,096 x 343       | 1,404,928       | 1,024 x 343       | 351,232        |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Descriptor PSN, time, | 4,096 x 88        | 360,448         | 1,024 x 88        | 90,112         |
| kind (3 copies), RSN  |                   |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Descriptor link (3    | 4,096 x 36        | 147,456         | 1,024 x 30        | 30,720         |
| copies)               |                   |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Completion order, per | 16,384 x 25       | 409,600         | 1,024 x 21        | 21,504         |
| connection            |                   |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Completion order, per | 4,096 x 25        | 102,400         | 1,024 x 23        | 23,552         |
| descriptor            |                   |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Completion backlog    | 4,096 x 12        | 49,152          | 1,024 x 10        | 10,240         |
| links                 |                   |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Timer entries (3 per  | 53,248 x about 74 | 3,940,352       | 4,096 x about 66  | 270,336        |
| connection, 1 per     |                   |                 |                   |                |
| descriptor)           |                   |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Rate-update state     | 16,384 x about    | 2,162,688       | 1,024 x about 132 | 135,168        |
|                       | 132               |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Scheduler parameters  | 16,384 x about    | 1,703,936       | 1,024 x about 104 | 106,496        |
|                       | 104               |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Scheduler flow labels | 16,384 x 20       | 327,680         | 1,024 x 20        | 20,480         |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Scheduler blocked     | 16,384 x 1        | 16,384          | 1,024 x 1         | 1,024          |
| marks                 |                   |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Scheduler ring and    | 16,384 x 14       | 229,376         | 1,024 x 10        | 10,240         |
| pacer links           |                   |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Scheduler resend-ring | 16,384 x 14       | 229,376         | 1,024 x 10        | 10,240         |
| links                 |                   |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Parked-pull lists,    | 16,384 x 33       | 540,672         | 1,024 x 29        | 29,696         |
| per connection        |                   |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Parked-pull links,    | 4,096 x 12        | 49,152          | 1,024 x 10        | 10,240         |
| per descriptor        |                   |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Target timeout queue  | 4,096 x 71        | 290,816         | 1,024 x 69        | 70,656         |
| and live table        |                   |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Formatter read-error  | 4,096 x 26        | 106,496         | 1,024 x 20        | 20,480         |
| reports               |                   |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Formatter job queues  | 479 x 459 and     | 244,717         | 191 x 459 and     | 97,169         |
| (stream order, read   | 478 x 52          |                 | 190 x 50          |                |
| order)                |                   |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Receive hold FIFO and | 516,096           | 516,096         | 516,096           | 516,096        |
| three class buffers   |                   |                 |                   |                |
| (7 MTU)               |                   |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Receive dispatch      | 62 x 446          | 27,652          | 62 x 446          | 27,652         |
| queue                 |                   |                 |                   |                |
+-----------------------+-------------------+-----------------+-------------------+----------------+
| Total                 |                   | about 56.6 Mbit |                   | about 4.2 Mbit |
+-----------------------+-------------------+-----------------+-------------------+----------------+

Small structures live in flops: the acknowledged marks (POOL bits), the
descriptors' conversion records (2 x POOL bits) and their PSN marks (POOL
bits), the
scheduler's marks of descriptors in its retransmission queue (POOL bits), the
64-entry caches, the TGT_SLOTS push slots
with their CIE records (connection, generation, PSN, code), the heads and
tails of the timer wheel's slot lists (256 of each per level and four of each
for the parked lists), the 64-entry event queue, the statistics counters and
one bit per descriptor that marks a waiting read-error report. On the transmit
path, the 32 ``tx_ctx`` lock slots, the copies of the sixteen scheduler picks
and the intake's eight LOCK answers hold 56 context words of 1,229 bits in flops
(about 69 kbit).

The initiator's pull-data beat buffer (8 x 1,153 bits in the large build), the
receive dispatch queue (64 x 446 bits) and the target layer's queue of send
contexts (4 x 1,229 bits) are the three FIFOs over 4,096 bits.
They are built as ``hrm_fifo_ram``, which keeps the two oldest entries in
output registers and the rest in ``hrm_ram_1r1w``. An entry that arrives while
the RAM is empty goes straight to the output registers, so the FIFO passes one
entry a cycle with the latency of a register FIFO.

5 Lists, references and freeing
===============================

``tx_ctx`` holds per connection the heads and tails of six lists, three pending
queues and three outstanding lists. Pushes wait in ``push_q``. On an ordered
connection pulls wait there as well, so first transmissions stay in RSN order,
and a flag in the entry tells whether the head is a pull. Pulls of unordered
connections wait in ``pull_q``, and target pull responses in ``pdata_q``. Sent
packets sit in PSN order on the outstanding list of their window,
``win[WIN_DATA].out`` for pushes, ``win[WIN_REQ].out`` for pull requests and
``win[WIN_PDATA].out`` for pull responses, and a fill stays on the list of the
packet it replaces. An append or a pop is done under the connection's lock, with
the link write or read completed before the unlock. Only the scheduler pops
pending queues and appends to outstanding lists, and only the acknowledgment
processor pops outstanding lists. Walks of an outstanding list are made by the
acknowledgment processor and, for the resend after a refusal, by the scheduler,
which only reads the links from its resend position.

A descriptor is allocated with two references, its list place and its open
transaction, and a send reference is counted up for every queued send or
retransmission. The list reference is dropped by the cumulative release (or by
teardown, or by the target layer for a pull descriptor that never reaches
``pdata_q``). The transaction reference is dropped by the initiator layer when
it emits the completion record, and by the target layer once its ULP has
answered, or for a timed-out pull of an ordered connection once the pull has
left its list of parked pulls (section 6.2). The send count falls when the
formatter is done with the packet. The timer manager keeps the reference state
in four banks, split by the two lowest bits of the descriptor index. Each bank
applies one message per cycle in a
read-modify-write pipeline, so messages of different banks are taken in one
cycle, and a descriptor is freed, exactly once, when both references are
dropped and the send count is zero. Freed descriptors wait in a four-entry
queue per bank for the free list, which takes one per cycle. A bank takes a
drop only while its queue has a place for it and for every drop ahead of it. The
send count holds up to 127, because retransmissions of one descriptor can queue
behind its earlier sends in the scheduler's queues and the formatter's pipeline,
which hold about a hundred commands. A free of a
descriptor that carried a pull response produces the release on the target
release stream. Reference drops reach the timer manager through a bounded
queue. A producer stalls while it is full, and the release walk holds its
current descriptor until the drop is taken. A descriptor freed in one cycle can
be allocated from the next, and its link is set to null at allocation.

The free list hands out never-used indices from a counter before recycled ones,
so it needs no sweep after reset. Initiator allocations stop when the free count
reaches the target reserve, and initiator pulls stop at the pull cap. The free
count is the one REG_STATUS reports, in which the descriptors that the
initiator layer and admission hold prefetched count as free. The free list's
target offers and admission's descriptors are kept below the reserve, because
more would be out of the initiator's reach once the list runs dry and the
initiator would stall above the reserve. Offers fetched under a larger reserve
are taken back for the initiator when the list is dry. A target offer is shown
only while admission can take it, so an offer taken back was never presented.
When the list is dry and admission holds more descriptors than the reserve
(after the reserve was lowered), the free list asks admission for one, and the
parser hands its oldest back in the next cycle unless a PULL_REQ takes it. The
descriptor goes straight to the initiator's offers, and no other offer can
enter them in that cycle.

6 Transaction layers
====================

6.1 Initiator layer
-------------------

The initiator layer checks each request against ``tx_ctx`` (open state,
generation, length), answers a failed check at once with CPL_BAD_REQ, and
otherwise allocates a descriptor, writes its static fields and appends it under
the lock with the next RSN. It takes at least one request every two cycles,
and none while REG_CTRL.enable is 0.
Up to eight LOCKs are in flight, because a LOCK waits in ``tx_ctx`` behind the
scheduler's and the acknowledgment processor's requests of its bank. Sixteen
free descriptors are prefetched, one for each request between acceptance and
commit and for the refill loop, and the free list refills them one per cycle. Its
own completion-order RAM keeps each connection's open transactions in RSN order
(head and tail per connection, a link and a record per descriptor). A completion
event writes the record, and on an ordered connection records leave from the
head only, so a later transaction that completes first waits. Records leave
through a four-entry queue, and the transaction reference of a descriptor is
dropped when the ULP takes its record. A pull therefore counts against
REG_PULL_CAP until its record has been taken. A record released while that
queue is full, or while older records wait, is linked into a backlog by a link
per descriptor and re-enters the pipeline to join the queue, in release order,
at most every second cycle. The inputs of the completion-order pipeline
therefore never wait for ``ini_cpl_ready_i``, and records the ULP leaves
untaken hold only their descriptors.

Pull data passes through the in-order stages below, so the match of one packet
overlaps the streaming of the packets ahead of it.

=======  ======================================================================
Stage    Work
=======  ======================================================================
Intake   Beats enter an eight-beat buffer, and each packet's header enters the
         match.
Read     The echoed handle is range-checked and its static fields are read.
Claim    Connection, generation, RSN and kind are compared. A packet that
         matches claims its record, which fixes the status of the pull. Only
         a record that is open (appended and not yet completed) can be
         claimed.
Stream   The payload of a claim won goes to the ULP, any other payload is
         dropped, and after the last beat the finish marks the record ready.
=======  ======================================================================

Claims and finishes share the one operation a cycle of the completion-order
pipeline, so one-beat pull data is handled at one packet every two cycles. The
parser data-acknowledges pull data at admission, so the layer sends no
acceptance for it, and stale pull data is dropped. The descriptor store keeps
its contents through a reset, so the static fields of a pull lost by the reset
still match the pull data that the peer sends for it. The init sweep of the
completion-order RAM therefore writes every record as completed, and such a
packet loses its claim. A claim can be made while up to eight beats of earlier
packets still wait for the ULP, so the status of a pull is fixed that much ahead
of its first beat. A pull record carries length 0 unless its status is CPL_OK.

Expiries enter a two-entry queue, and the mark check and the completion-order
pipeline take them from its head. An expiry is therefore handled one cycle
after its handshake at the earliest, and the ready of the expiry port follows
the queue's count alone. The mark that an arm carries is read when the commit
stage loads the arm, so the timer command leaves from registers.

On TEARDOWN the layer walks the connection's open transactions in the
completion-order RAM and completes each one not yet completed with CPL_CLOSED,
in RSN order. Other inputs resume when the walk ends. The walk's records are
then the newest in the output queue and its backlog, so the layer counts the
records in both at that point and signals the end of the teardown once the ULP
has taken that many. Records of an ordered connection held behind a pull whose payload is
still passing stay in the connection's list and leave at that pull's finish.
The layer then waits until the list is empty before it counts the queue, so
these records are counted too.

6.2 Target layer
----------------

The target layer delivers the target class buffer in order. A push is given a
push slot (its handle) from TGT_SLOTS, which the parser has already reserved as
an admission credit. The slot holds the connection, generation, PSN and echo
fields of the push and returns to the pool with a TRSP_ACCEPT or TRSP_RNR
answer. The NACK_RNR of a push and the re-delivery timer of a refused pull take
their delay from one function, max(1,000 x delay_us, REG_RNR_MIN) ns. A pull is
given a descriptor at admission. Pull events take the
separate paths listed below, and each path sustains one event every two cycles
while the others run.

================  ================================  ===========================================
Path              Events                            Work
================  ================================  ===========================================
Delivery          Pull at the head of the class     Static fields and the descriptor's match
                  buffer                            word, which reserves the target timer, in one
                                                    cycle when the ports allow.
Match             ULP answer, head of the timeout   Read-modify-write of the match word in two
                  queue, timer-wheel expiry, new    stages, one event a cycle. A refusal arms
                  head of a list of parked pulls    the re-delivery timer.
Response queuing  TRSP_ACCEPT, TRSP_CIE, target     Static read and LOCK, response image, append
                  timeout                           to ``pdata_q``, write-back and wake, then
                                                    timer cancel when the timer is on the
                                                    wheel, release mark and reference drop.
Release           Free of a descriptor that         Release queue of POOL entries.
                  carried an accepted response
================  ================================  ===========================================

The match word of a descriptor holds its state (at the ULP, parked, or in the
re-delivery engine), the connection, generation, RSN and ordered flag of the
pull, the serial and place of its target timer, and an answered flag for a
timed-out pull that is kept on its list. It orders a ULP answer against a
target-timer expiry of the same pull. The first of the two to reach
the match finds the pull at the ULP and decides it, an answer as a response and
an expiry as an error PULL_DATA. An answer that comes second is stale and
dropped, and if it is TRSP_ACCEPT its release is presented at once. An expiry
that comes second is ignored. An answer must also name the pull that the
descriptor holds now.

Every delivery has the same timeout, so target timers expire in the order they
start and are kept in a queue of POOL entries (descriptor, serial and deadline)
instead of the timer wheel, which could not take an arm and a cancel for every
pull at the header rate. The match-word write that puts a pull at the ULP
reserves its entry and stores the entry's serial, a count of reservations that
is unique among the entries the queue holds or has reserved. The layer's output
queue marks the first beat of each pull, and the entry is pushed in the first
cycle that beat is presented on ``tgt_req_*``. A re-delivered pull can pass
first deliveries reserved before it, so the reservations of first deliveries and
of re-deliveries wait apart (four and eight entries), each kind in the order it
is presented. The first beat of a two-beat pull request can be presented before
its delivery writes the match word, and its start time is then kept until the
reservation comes. A live table of POOL entries mirrors every match-word write
with the serial of a pull at the ULP, so the queue checks its head without the
match path. A head whose pull has been answered is dropped at once, one a cycle.
A head whose pull is still at the ULP goes to the match at its deadline and
becomes an error PULL_DATA if the match finds the same serial. When the queue is
full, a live head moves to the timer wheel instead, due or not: the match marks
the pull spilled and arms TMR_TGT for the same deadline, and an answer to a
spilled pull cancels that timer. A move needs no room in the re-delivery
engine's job queue, so a re-delivery that waits for room in the full queue never
blocks it. A refusal arms the re-delivery timer on the same wheel object, which
replaces a spilled timer. A new value of REG_TGT_TIMEOUT applies to deliveries
after the write, and after a write that shortens it a timer can fire late by up
to the difference, while pulls delivered before the write wait at the head. The
deadline of an entry is computed in the cycle of its presentation and written to
the queue a cycle after its push, and the head is compared with the time of the
cycle before, so a target timeout can come one cycle after its deadline.

A push answered TRSP_CIE keeps its slot as its CIE record, and the parser's
push-slot credit stays taken with it. The records (connection, generation, PSN
and code) sit in flops, and a lookup from the class stream compares its
connection, generation and PSN with all of them in one cycle. The outcomes are
listed below.

==============  ============================================  ================================
Lookup          Record found                                  No record
==============  ============================================  ================================
PUSH_DATA       NACK_CIE with the recorded code, no delivery  Nothing more
Filling RESYNC  PSN data-acknowledged, record freed           Immediate ACK, ST_DUP_DROP
==============  ============================================  ================================

Lookup results update ``rx_ctx`` through the same path as the ULP answers, and
a fill is applied only while the PSN is received and not data-acknowledged in a
connection of the record's generation. A record is also freed by the teardown
of its connection, at the end of the teardown walk, and when the update made
for its TRSP_CIE answer finds the connection closed or of another generation.
The register block closes the receive side only after the walk, so an update
made in between still finds the connection open. After the walk the layer
therefore reads the receive state of the connection through the same path until
it is closed or of another generation, and then frees every record of the
connection that this state rules out.
Freed records return their slots to the pool one per cycle, behind the slots of
TRSP_ACCEPT and TRSP_RNR answers. A record whose generation check is still in
flight keeps its slot, so the check never lands on a slot given out again.

Response queuing holds up to four responses between the LOCK and the commit. A
response for the connection of the youngest waiting response joins its lock, up
to four in a run, and the context is written back once at the end of the run.
The timer cancel, release mark and reference drop of a response wait until its
run is written back. The release mark is set and the timer cancelled before the
transaction reference goes, so a free that follows always finds the mark and no
live timer. A connection torn down since delivery takes no response. Its list
and transaction references are dropped, and an accepted answer is released at
once. When a target timer made the response and the connection's generation has
changed, ST_TMR_STALE counts the release, as it does for a re-delivery check
that finds another generation. Delivery and response queuing take turns at the
static write port, which a pull uses twice, so a pull costs two cycles. A pull
whose timer stays in the queue sends no timer command. A delivery that loses a
port on the first beat of its pull request finishes on a later beat of the same
request, and ULP answers are not matched until it has finished. The match stage
skips a read while a first-beat write of the match word could lose to the
write of that read.

A pull refused with RNR keeps its descriptor. The match parks it, and the
refusal path then arms its re-delivery timer for max(1,000 x delay_us,
REG_RNR_MIN) ns, counted from the cycle in which the timer manager takes the
command. Timer commands leave the layer through a queue of two registers, and
a re-delivery timer carries its delay through it, to which the time is added
at the output. On an ordered connection the refusal first issues the rewind of
the expected RSN and the RNR block, and arms the timer after it, so the rewind
reaches ``rx_ctx`` ahead of any re-delivery check. Re-delivery expiries go
through one engine, one at a time, because each needs a static read and a
receive-context check. On an unordered connection the expiry re-delivers the
pull. A re-delivered pull waits until every request admitted before its
re-delivery was granted has been delivered. The check has already advanced the
expected RSN, so the requests admitted after it are held at the class buffer
until the pull has gone out. Releases are produced only for accepted pull
responses, and they leave through a queue of POOL entries in RAM. The count of
releases owed throttles pull acceptances at POOL, so the queue cannot overflow.

The refused pulls of an ordered connection wait on the connection's list of
parked pulls. The ULP answers an ordered connection in delivery order, and a
pull is delivered there only when its RSN is expected, so a pull refused at its
first delivery has a later RSN than every pull on the list and is appended at
the tail, before its timer is armed. Only the head is delivered again, and it
stays at the head until it is answered, so a head refused again keeps its place.
The list record of each connection (valid, generation, head and tail) and a link
per descriptor sit in two RAMs of the target layer, and one list operation runs
at a time as a read-modify-write of the record. The list operations are listed
below.

================================  ===========================================================
Event                             List operation
================================  ===========================================================
Refusal at the first delivery     Append at the tail, or start a list of the generation.
Target timeout, ordered pull      Append at the tail as an answered entry, unless the pull
                                  heads the list after a re-delivery.
Expiry of the head                Re-delivery check. Not yet expected: the timer is re-armed
                                  for REG_RNR_MIN.
Expiry of an answered pull        Pass check. Pop at the head when the settled RSN is past
                                  the pull. Otherwise the timer is re-armed for REG_RNR_MIN.
Expiry of a pull behind the head  The match word is marked due, and nothing is delivered. An
                                  answered pull of an old generation is marked due as well.
Head answered other than by RNR   Pop. A new head marked due goes to the match again and
                                  then to the re-delivery or pass check.
Pull of an old generation         Released at its check, then popped.
================================  ===========================================================

A pull of an ordered connection that its target timer answers is kept on the
list as an answered entry, so that the expected RSN passes it whatever lies
between it and other timed-out pulls. The match parks it with the answered flag
set and queues its error response, and the refusal path reports the timeout to
``rx_ctx`` (TOP_PULL_TMO), appends the pull unless it already heads the list,
and arms its re-delivery timer with no delay. The append keeps RSN order for the
reason a refusal does, because the timer fires before the ULP has answered the
pull and so before any later pull can be refused. The response leaves the
descriptor's transaction reference to the entry, so the descriptor stays
allocated while it is listed. Every expiry of an answered entry makes a pass
check (TOP_PULL_PASS) instead of a re-delivery, at the head or behind it,
because the check delivers nothing. The check applies the rules of the timeout
again. It steps the expected RSN past the pull and past the run of fills
recorded behind it when the expected RSN equals its RSN, records the pull in
the run where the run allows otherwise, and moves a settled RSN that equals its
RSN past it, and past the run of fills that follows it, since no answer comes
for a fill. A ULP answer moves the settled RSN past such a run in the same
way. An entry leaves only from the head and only once the check finds
the settled RSN known and past it, because a refusal below it can move the
expected RSN back below it until then. Between checks its timer is re-armed for
REG_RNR_MIN. The timer armed with no delay lets the entry of a pull that the
settled RSN has already passed, which is the usual case without refusals,
leave at once. Every ULP answer of an ordered pull other than TRSP_RNR is
reported to ``rx_ctx`` (TOP_PULL_ANS), so the settled RSN keeps moving on a
connection that carries only pulls. An entry that leaves, or whose generation
has gone, drops only the transaction reference and is popped. Its list
reference is held by the error response on ``pdata_q`` and goes with the
cumulative release or the teardown walk. A ULP answer that comes for an
answered entry is stale, and a target-timer expiry finds no pull at the ULP.

A connection set up again starts a new list at its first refusal. A pull of a
list whose record now holds another generation is checked as a head, released
at its expiry or answer, and its link names the next pull of the old chain,
which goes to the match as a new head. A stale link of the old tail names a
pull that the match leaves alone unless it is parked and due, and such a pull
is only checked again.

An append that finds a list of another generation in the record waits for the
result of the refusal's own receive-context operation, which tells whether the
connection still has the pull's generation, and takes the record over only if
it does. A pull of an old generation therefore never takes over the list of a
new one. Left out, it gets a link that names itself, and its first check finds
no list of its generation and releases it with no delivery and no response.
While the record holds no list, such a pull can still start one, which the next
refusal of the new generation takes over like any old list. The link of every
new head names the head itself until a pull is appended behind it.

7 Acknowledgment and retransmission
===================================

The acknowledgment generator builds an ACK on a threshold, an immediate request
or a coalescing-timer expiry. It reads ``rx_ctx`` and, in the cycle of the
response, resets the count, rotates the circular bitmaps of the three windows
into the EACK layout starting at base + 1 and queues a header image for the
formatter, which inserts the hold time as the first beat leaves. The ACK carries
the three bases, and its window flag names the window of the echoed PSN. While
an ordered PULL_REQ waits (section 3.3), req_cum is the waiting PULL_REQ and the
request bitmap is empty, so the sender sees no hole to resend. The ACK sets
``base_rx`` when the received bit of the push-data base is set and its
data-acknowledged bit is clear. NACK requests carry their fields and pass the
rate limit in the same cycle. The limit compares the stamp with interval bounds
registered a cycle ahead, so it takes one compare. The write-back follows two
cycles after the response. A packet is offered to the formatter one cycle after
the response. The time is registered where it enters the generator, because the
timestamp reaches many units. A coalescing-timer arm therefore takes the time
of the previous cycle. The bounds are subtracted in two 16-bit halves over two
cycles, so the stamps and bounds take the time of three cycles before.

Each stamp carries a valid bit, clear on a new connection. A slow sweep keeps
the 32-bit circular compare exact: every SWEEP_GAP cycles (2,048) the generator
reads one connection's context in a cycle with no other request, or after a
further SWEEP_GAP cycles in the turn of the target layer or the timer, and
clears the valid bit of every stamp 2^31 ns old or older. The parser's
threshold requests are never put off by a sweep visit.

The acknowledgment processor has two engines that share its ``tx_ctx`` client
port and its outputs. The release path handles BACK and EACK in a pipeline. The
serial engine handles NACKs, timer expiries, formatter read-error reports and
teardown, one job at a time. Both take the connection's ``tx_ctx`` entry with
CTX_LOCK, and a connection is never held by both at once. The configuration
is registered at the boundary of the acknowledgment processor, so a register
write takes effect there one cycle later.

The ACK class, the teardown commands and the timer expiries enter through
queues of two entries, so that their readies come from registers. An intake
stage decodes the ACK class and chooses the next serial job, and an
output stage merges the completions, references, events, timer commands and
wakes of both engines and the loss queue. The processor registers the time
where it enters, so every time that its engines stamp or compare is one cycle
old. The serial engine is built as a job sequencer with the submodules listed
below.

================  ============================================================
Submodule         Contents
================  ============================================================
Slot RAM          RNR slots and the last NACK_UNSYNC resend time, the clearing
                  sweep after reset, and the kept packets for the release path
Job windows       The slot word held for the job, the windows an RNR expiry,
                  a reorder expiry and a probe still have to serve, and the
                  count of the job bound (``hrm_ack_proc_job_wins``)
Resend starts     The job windows, the windows that take a resend cursor, the
                  order of the kept packets of two refused windows, and the
                  hand-over of an ordered connection's kept packets and fills
                  to the walks (``hrm_ack_proc_resend``)
Checks            NACK validation and window tests
Updates           Window and slot updates of a refusal, an RNR expiry, the
                  resend cursors and the Karn mark after a send
RSN scan          Oldest request RSN and the full RESYNC of a NACK_UNSYNC
Probe gate        Send time of the newest packet of each probed window, the
                  Karn mark test of a second probe and the heads lost again,
                  and the send time of the last resend of the walks
Timers            RTO shift and cap, and the earliest RNR expiry
Release walk      Queue of closed connections and the walk of their lists
                  (``hrm_ack_proc_drain``)
Reads             Static, PSN and link reads of one descriptor
Output registers  Completion, reference, retransmission, wake, rate-update,
                  timer and RESYNC outputs
================  ============================================================

7.1 Release path
----------------

The release path keeps JOBS job entries (16 by default), each holding one
connection's context under its lock. An ACK of a connection that an entry
already holds joins that entry, which buffers one ACK besides the one it
applies. Any other ACK takes a free entry. One entry at a time presents its
lock request, and the next one is chosen round robin in the cycle the store
takes the request, so a lock is requested every cycle. An entry allocated while
no other entry waits presents its request in the next cycle. The release path
therefore takes an ACK every cycle while entries are free, holds up to JOBS
connections, and takes only one lock while ACKs of one connection follow each
other.

An ACK is applied to the held context in three stages, and a new ACK enters
every cycle. The bases set by the second stage are read by the first stage of
the next ACK of the same entry, so an entry waits a cycle after its own ACK
enters. The entry whose ACK enters is chosen round robin in the cycle before,
among the entries with a waiting ACK and those that take an ACK or their lock
in that cycle, leaving out the entry whose ACK enters now. The choice is
checked again as the ACK enters, and the round robin moves past the entry whose
ACK entered.
The first stage computes the advance of each window
(reported base minus ``win[w].una``), the outstanding count, the round trip, the
Karn test on ``win[echo window]``, where the echo window is ``flags.window`` of
the ACK, the offset of the echoed PSN from the echo window's base, and the
highest PSN of each window that the bitmaps report received and
data-acknowledged. The second stage ignores an advance beyond the outstanding
count, sets the new bases, moves the cursors of the bitmap walk and the loss
search back by the advance, takes the echoed send time as the RACK time of the
echo window when it is newer, lets a retransmission mark lapse once its base
passes it, clears the backoff, the retry count and the reorder waits when a base
moved, and moves a connection blocked on its window to the ring. It also counts
the data-acknowledged bits behind the bitmap cursor. The third stage adds the
advances to the release walks, sends the rate-update event of every ACK of an
open connection and, when a base moved, the timer command. The event carries the
sum of the advances of the two data windows as ``acked``, and the retransmission
timer is re-armed, or cancelled when every window is empty. It is re-armed for
REG_TLP with ``tlp_armed`` set when REG_TLP is not 0 and shorter than
REG_RTO_MIN (at most REG_RTO_MAX), and for that RTO otherwise. Both leave before
any descriptor is released.

The first stage also compares the ACK's ``dst_cid.gen`` with the context's
generation. An ACK of another generation is treated as one of a connection that
is not open, so it changes nothing, and the third stage reports it for
ST_STALE_DROP and, on an open connection, EVT_STALE_GEN.

The second stage also keeps the stalled windows (``win[w].stalled``) and the
expiry they wait for (``retx_at``). When a base moved and no stalled window is
left whose base stands still, the timer is re-armed as above, ``retx_at`` takes
the new expiry and every window outstanding that is neither refused nor
resending becomes stalled, except the push-data window of an ACK that sets
``base_rx``. Otherwise the expiry is the earlier of the new one and ``retx_at``,
``tlp_armed`` keeps its value when ``retx_at`` is the earlier, and only the
windows still standing stay stalled. ``retx_at`` is kept as well when it is
armed for the RTO (``tlp_armed`` clear) and the new expiry would be a probe. A
refusal or a walk does not end a stall, so a stalled window that is refused or
resending still counts. The compare takes ``retx_at`` as an offset from the
current time against the timer period, so it runs beside the sum for the timer
command rather than behind it. The re-arm that ends a reorder wait and the
re-arm of the serial engine after a reorder expiry take the same earlier expiry
when a stalled window is left other than those that waited, and every other arm
of the serial engine writes its expiry to ``retx_at``, so the ACKs of one window
never put off the probe or the RTO that a stalled window needs. This costs no
timer command, since each of these re-arms sends one command as before.

The advances are then released by one walk per entry and window, the same logic
for the three windows. A walk reads the link and the kind of the window's head
from a private copy of the link RAM in the descriptor store, which takes every
link write and answers in two cycles. The answer releases the head: it drops
the list reference, sends CPL_OK for a push that no bitmap has completed, and
makes the link the new head, or empties the list when the head was the tail.
The same cycle can grant the read of the new head, so a walk releases one
descriptor every two cycles. The link of the answer reaches the read address
only through the last multiplexer, after the grant, so the answer port drives
the read port over one level. The port takes one read per cycle, and walks of
all entries and windows share it in round robin, so an ACK that releases one
descriptor takes one grant. The walk that takes the port is chosen a cycle
ahead, among the walks that request and were not chosen, the walks whose
link answer arrives next and steps on at it, and the walks that request from
the next cycle on. The choice is checked against the request as it is taken,
and the port idles for a cycle when the chosen walk no longer requests. A
release read is granted only while the reference and completion queues have
room for every release answer in flight, because
the answer pushes to them without a grant. A completion of the bitmap walk
waits for a cycle without a release answer. A new ACK of a held connection
adds its advance to the walk in progress.

A walk that releases the descriptor named by ``win[w].resend_desc`` while
``win[w].resend`` is set moves the cursor to the new head in the same write-back
and clears ``resend_rsn_ok``, or clears ``resend`` when the list is empty. A
cursor at the head stands for PSN ``win[w].una``, so ``resend_psn`` is not
written. A resend cursor therefore never names a freed descriptor. A cut walk
(``resend_cut``) whose end ``resend_end`` the base has reached is cleared in the
write-back, and the resend that an acknowledged kept packet starts clears
``resend_cut``. The held context drops ``resend`` of such a walk as soon as the
ACK is applied and keeps the cut, so the later ACKs under the same lock find the
window no longer resending when they decide whether it is stalled.

Once a window's release has ended, the same walk applies the ACK's bitmaps from
its mark cursor (``win[w].mark_cnt`` packets from the base, the last of them
``win[w].mark_desc``) up to the highest acknowledged PSN. The bits that
acknowledge are ``data_ack``, ``pdata_ack`` and, on an unordered connection
only, ``req_rx``, because there a request is acknowledged once received. A step
reads the next link, sets the descriptor's acknowledged mark and sends CPL_OK
for a push whose bit is set and whose mark is clear. A step at its link answer
passes only a packet whose bit is clear, and a packet whose bit is set is
stepped a cycle later, so that no step waits for the lookup of the answer's
mark. The marks are POOL flops in the acknowledgment processor, set by these steps and cleared when the list
reference of the descriptor is dropped. A walk takes the mark of a descriptor with the
link answer that names it, which is safe because only the walk of its own window
marks a descriptor, and never while it is the head. ``win[w].mark_acked`` counts
the marked packets behind the cursor. When the second stage counted more
data-acknowledged bits behind the cursor than that, a packet the walk passed
while only received has since been data-acknowledged, and the walk starts again
at the base.

The walk then searches for losses from its loss cursor (``win[w].rack_cnt`` and
``win[w].rack_desc``) up to the highest PSN reported received, unless the window
is refused, resending, or waiting for a kept packet that is still outstanding. A
packet with its received bit or its mark is passed, unless the mark belongs to
a descriptor with a ``fill`` record, and so is the push at the push-data base
when the ACK sets ``base_rx``. For any other packet the walk
reads the send time from the descriptor store and compares it with the window's
RACK time in the cycle after the answer. An answer to the loss search starts
the next step in its own cycle only for a packet that the bitmaps report
received, and otherwise one cycle later. A packet sent at least REG_REORDER ns
before the RACK time is lost. A lost packet goes to a four-entry loss queue,
which takes the send reference, sends the packet through the retransmission
queue with ``retx`` and ``ack_req`` set, and sends one RUE_RETX event per ACK.
Its Karn mark is raised when it is queued. The walk stops at the first packet
that is neither. When that packet was last sent before the RACK time, the walk
sets ``win[w].rack_wait`` and, when no other window of the connection waits,
queues a timer command for REG_REORDER ns behind the ACK's own. A walk that
passes the packet at which the last waiting window of its connection stopped
leaves the reorder timer armed with no wait, and its expiry would count as an
RTO. The entry therefore queues a timer command for the probe or the current
RTO once its scans have ended, unless a later stop armed the reorder timer
again, and holds its next ACK and its write-back until the command has left. A
scan read of an entry holds back the application of its next ACK, and the
application holds back the scans of its entry, so a scan always sees the
cursors and bases of the last ACK applied.

The entry writes the context back once its walks have ended and no ACK waits.
The entries ready to write back are granted round robin, one per cycle. The
write leaves from a register, and the entry is free as the register takes
it. A new lock of the connection waits in the store until the write arrives.
An entry whose ACK finds the event queues full writes back as well and locks
again later, because the scheduler locks the connection to take a rate-update
result, and waiting under the lock could deadlock.

The job entries are sized by Little's law for the header rate of one ACK every
two cycles. An entry that holds one ACK releasing one descriptor lives 16
cycles from its intake to its write-back when nothing stalls (measured by
``make build/test/unit_ack_proc.log`` with a store that answers in four
cycles). At 0.5 ACKs per cycle, 16 cycles keep 8 entries busy on average.
The 16 entries cover a life of 32 cycles, twice that need, which leaves margin
for store stalls, bank conflicts and walks that wait for the link port. The
count is a power of two so that every entry index selects an entry without a
range check.

The release path is split into six modules. The entry module holds the intake
and the application. The lock module holds the lock requests, the read of the
kept packets and the write-back. The walk module holds the state and the step
requests of the release, bitmap and loss walks. The link module grants the
steps, issues the link reads, carries their answers back to the walks and
holds the reference, completion and loss outputs. The send-time module
presents the reads of the loss search from a register and keeps their send
times. The context module holds the entries' contexts, the write-back images
and the reorder-timer arms.

7.2 Serial engine
-----------------

The serial engine takes teardowns first, then timer expiries, NACKs and
read-error reports. A NACK leaves the ACK class for a register of its own, and
the class waits behind it until its job is taken, so the job choice reads no
input port and the ACKs after the NACK keep their order. A NACK in that register
goes ahead of the expiries once one expiry job has been taken while it waits,
because it holds every ACK behind it and ACKs that wait let more timers expire.
A read-error report that waited while a NACK was taken goes next, so the two
take turns. A report that sends a fill waits while the retransmission register
still holds an earlier command, and a NACK_OOS taken after several reports
would find the walk that was under way at its arrival already ended, and would
walk the windows again.

A job ends without waiting for the scheduler to take its retransmission
command, which names its own connection. A later job of the same connection
locks its context only once the command has been taken, so a walk it starts
passes the packet, which is then marked in the scheduler's queue, and a
teardown or retry limit never releases a descriptor that a command still
names. Jobs of other connections go on meanwhile. An expiry
whose generation differs from the context's is dropped and counted in
ST_TMR_STALE. A NACK is validated by reading the static and PSN fields of the
descriptor its handle names. It must match the connection, generation, window
(NACK ``flags.window``), PSN and RSN, and lie between ``win[w].una`` and
``win[w].next``. A NACK whose ``dst_cid.gen`` differs from the context's
generation is dropped at dispatch and counted in ST_STALE_DROP, and only the
NACKs that pass this test count in ST_NACK_RX. A NACK of a PULL_DATA names the
target's own descriptor and is handled in WIN_PDATA like any other.

A read-error report completes a push with CPL_HOST_ERR and sends a filling
RESYNC, or sends a pull response again as an error PULL_DATA
(``tx_cmd_t.host_err``) in its own window. NACK_CIE completes a push with
CPL_CIE and fills its PSN, and so does the report of a pull that timed out
while its PULL_REQ is outstanding. In the cycle in which it decides, the engine
sets the descriptor's conversion record (section 4.2), so every later send of
the PSN is built as the fill or the error PULL_DATA. A pull that timed out
before the scheduler took its PULL_REQ answers its PSN read with
``WIN_UNSENT``. The engine then only sets the record and sends nothing, and the
pull's first send takes the next request PSN as usual and is built as the
fill. On an ordered connection
a fill may be given to the walks instead of the retransmission queue (section
7.3). NACK_OOS, an RTO expiry
and the answer to NACK_UNSYNC send nothing themselves. Each sets a resend
cursor (section 3.4) in every window it covers that has packets to resend and,
except for NACK_UNSYNC, no walk under way, and links the connection on the
scheduler's resend ring when
``rs_ring`` is clear.
The cursor starts at the list head with PSN ``una``. It ends at ``win[w].next``,
or, in a refused window, at the PSN of the kept packet (``resend_cut`` set), so
a refused window is covered only when packets lie below its kept packet. The
Karn mark is raised to the last PSN of the walk, and a cursor that ends at
``win[w].next`` also moves the window's loss cursor past every outstanding
packet (section 3.4). A window whose walk is already
under way keeps its cursor for an RTO expiry or NACK_OOS, so these never
restart a walk. NACK_UNSYNC sets the cursor of such a window again at the list
head. NACK_OOS covers the push-data and request windows, and an RTO expiry and
NACK_UNSYNC cover all three.

An RTO expiry that finds a walk under way in any window only re-arms the timer
for the current RTO, with no retry, backoff or rate-update event. Otherwise,
when no window has packets to resend, it re-arms the timer likewise. Else it
counts a retry, sets the cursors, raises the backoff, sends RUE_TIMEOUT and arms
the timer for the new RTO. The scheduler arms the timer again for the current
RTO when the last walk of the connection ends, so a long walk is never cut short
by the next expiry, unless the walks ended with a kept packet (section 3.4).
That arm is taken as the pick ends, before the resent copies leave, so the
expiry checks the last of them. An expiry that finds
``rs_last_valid`` set, with no walk under way and no probe due, shifts and caps
the current RTO and has the probe gate read the send time of ``rs_last_desc``.
When that packet is still outstanding (``rs_last_psn`` between ``una`` and
``next`` of ``rs_last_win``) and left less than the current RTO ago, the timer
is re-armed for the current RTO after that send, and a packet that has not left
yet re-arms it for the current RTO from now. The resend has not left while the
send time in the store is older than ``rs_last_at``, because the store still
holds the send time of an earlier copy. Such an expiry counts no retry, leaves
the backoff alone and sends no rate-update event. Any other expiry clears
``rs_last_valid`` and goes on as described above, with a second read of the RNR
slots because the first answer is no longer held. An expiry that finds
``tlp_armed`` set, with a window outstanding that is not refused, first reads
the send time of the newest packet of each window that is not refused, or of
each stalled window among them when there is one (``win[w].stalled``). It shares
the time port of the descriptor store with the release path, which goes first.
A window that is still acknowledged can have a fresh newest packet at every
expiry, so it is left out of the timing while another window is stalled. A
kept packet at the tail of its window (the slot's PSN one below ``next``) is
read for the Karn mark test but not timed, because it leaves again after each
refusal delay.
When the newest of these packets left less than REG_TLP ns ago, the timer is
re-armed for REG_TLP after that send and ``tlp_armed`` stays set. A packet
picked for its first send that has not left yet re-arms it for REG_TLP from now.
The acknowledgment processor keeps one flop per descriptor for this, set by the
PSN write of the pick and cleared by the send time write. Otherwise the expiry
is a tail-loss probe. The newest packet of each window that is not refused goes
again and ST_TLP counts it, with no retry and no rate-update event. While it
reads the send times, the gate also compares the Karn mark of each such window
with its newest PSN (``win[w].retx_hi`` against ``win[w].next`` - 1, the
decrement and the compare in separate states). When the mark of every window
stands at its newest packet, that packet has already been sent again and the
probe is the second. A first probe leaves ``tlp_armed`` set and re-arms the
timer for REG_TLP, so a probe whose ACK is lost as well is followed by another.
A second probe clears ``tlp_armed`` and re-arms the timer for the current RTO.
When a window holds more than one packet and its Karn mark stands at its base
(``win[w].retx_hi`` equal to ``win[w].una``), its head has been sent again and
no later packet has. The gate then also reads the send time of the head and
compares it with ``win[w].rack_sent``. A head that left before the newest packet
reported received is lost, and sets a flag of its window in the gate. The
context keeps no arrival time of that report, so REG_REORDER is not run from
it. After the newest packets the sequencer takes these flags lowest window
first and sends each head as a walk of one packet. An expiry that the gate puts
off sends the flagged heads as well and then re-arms the timer, because a window
that sends a packet within REG_TLP of every expiry puts off every probe. The
loss search never returns to a packet it has declared lost, so a head whose
second copy was lost would otherwise wait for the RTO.

An expiry that finds a window with ``rack_wait`` set ends the reorder window
instead. It reads the RNR slots, clears every wait, sends the packet at
the loss cursor of each waiting window again unless the window is refused,
resending or waiting for a kept packet, or the packet is marked, and advances
that cursor. A push-data window stopped at its base is skipped unless a later
push is marked data-acknowledged. One RUE_RETX event follows, and the timer is
re-armed for REG_TLP when the probe is armed and shorter, and for the current
RTO otherwise, without a retry. Teardown and the retry limit hand the pending
queues and the outstanding lists of the three windows to the release walk
(section 7.5).

A NACK_UNSYNC is answered with a full RESYNC on the control-packet port. It
carries ``win[w].una`` of the three windows and the RSN of the oldest request
packet outstanding. The RSN comes from the head of the request window and the
first packet of the push-data window that is not a pull response, because pull
responses and their fills take part in no RSN comparison. When neither gives
an RSN, the heads of ``push_q`` and ``pull_q`` are read, and ``next_rsn`` is
taken only when both queues are empty. The intake numbers a request when it is
queued, so ``next_rsn`` lies past every queued request, and a RESYNC that named
it would make the receiver drop the queued requests as duplicates. An ordered
connection sends its requests in RSN order, so a queued request is never older
than an outstanding one. A scan that finds both queues empty takes no more
cycles than one of the windows alone. The cursors of the three windows are
then set, but at most once per REG_OOS_IVL for a connection, because the
receiver answers every packet with NACK_UNSYNC until the full RESYNC arrives.
The time of the last such resend is kept with the RNR slots. Assertion
``a_queued_rsn`` of the scan fails when ``next_rsn`` is named while a request
is queued.

The cursors of a NACK_UNSYNC also set ``win[w].resend_fill``. A walk under
way whose window takes no new cursor (nothing left below its kept packet)
keeps going with the flag set. Every packet above the
full RESYNC's value of its window that carries an acknowledged mark is turned
into a fill by that walk rather than in the job, which keeps the job within its
bound. The walk sends such a packet instead of passing it, and the scheduler
sets the descriptor's ``fill`` record as the packet's job is taken. The formatter then builds the fill, and every later send of the PSN is
the fill too. The acknowledged marks stay set for the completion rule, but the
marks that the walks and the loss search pass leave out descriptors with a
``fill`` record. The fill may be lost, and the receiver has applied nothing
of it, so it stays outstanding for them until the base passes it. Every later
walk sends it again as the fill, and the probe and the RACK rule treat it like
any packet not yet reported received. A request of an ordered connection carries no mark above the request base, so on
such a connection only push-data and pull-data packets are filled. The walks of
an RTO expiry, NACK_OOS, a refusal and an RNR expiry clear ``resend_fill``.

Every packet that the serial engine sends again (a probe, a loss at a reorder
expiry, a kept packet, a fill or an error PULL_DATA) takes its send reference
before its command leaves, carries ``retx`` and ``ack_req``, goes through the
retransmission queue and raises the Karn mark of its window. The scheduler
marks each descriptor in that queue, and a walk passes it.

An RTO, NACK_OOS, NACK_UNSYNC, teardown or retry-limit job takes at most 16
cycles from its context answer to its write-back, not counting the cycles of the
RSN scan of NACK_UNSYNC, whose reads wait for the descriptor store, or of the
check of the last resend's send time at an RTO expiry, which waits for the
time port behind the release path. An expiry
that ends a reorder window or sends a probe is not such a job. The bound does
not depend on the window size, the wire or host reads. Assertion
``a_job_bound`` of the serial engine counts the cycles of every such job
against it, and ``a_resend_job_bound`` of the sequencer checks the resend jobs
from their dispatch (RESEND_JOB_CYCLES). The unit test of the acknowledgment
processor measures the RTO and the teardown against the same bound.

7.3 Refusals
------------

NACK_RNR and NACK_RESOURCE are no congestion signal and send no rate-update
event. Each connection has an RNR slot per window in a RAM of the serial
engine, holding the kept packet (PSN and descriptor), its expiry and its state.

* A refusal keeps the earlier of the slot's packet, while still outstanding, and
  the refused packet. A refused slot whose packet was acknowledged during the
  delay keeps that packet. The refusal restarts the window's delay at
  ``retry_ns`` and sets ``win[w].refused``. A walk under way is cut at the kept
  packet (``resend_cut`` set and ``resend_end`` lowered to the kept PSN), so it
  still resends what lies below it. A refusal with no walk under way clears
  ``resend_cut``. The connection's TMR_RNR object is armed for the earliest
  expiry of the refused windows.
* At a TMR_RNR expiry every refused window whose delay has passed sends its
  kept packet alone again, clears ``refused`` and waits for the kept packet's
  acknowledgment. A kept packet that is no longer outstanding starts the resend
  of its window at once. On an ordered connection the kept packet of the
  push-data or request window is given to the walks instead when one of them
  is under way or the other window is refused (see below).
* The release path reads the slots of a connection when it takes the lock. When
  an ACK passes a waiting kept packet and packets remain outstanding after it,
  and no walk of the window to its list tail is under way, the write-back sets
  ``win[w].resend`` with ``resend_desc`` at the new head,
  raises the Karn mark to ``win[w].next`` - 1, moves the loss cursor past every
  outstanding packet, and moves an idle or blocked connection to the ring with
  a wake. A kept packet acknowledged during the delay starts the resend in the
  same way at the TMR_RNR expiry. An RTO, NACK_OOS or NACK_UNSYNC job that
  sets a cursor to the list tail in a window whose slot waits marks the slot
  passed (SLOT_PASSED). That walk sends the rest of the window, so the kept
  packet's acknowledgment starts no resend, and the slot still keeps the
  packet for a later refusal of the window. A walk that releases the resend
  cursor moves it to the new head, or clears ``resend`` when the list is
  empty.
* Until its delay has ended, a refused window is skipped by the probe, and the
  RTO and NACK_OOS resend only the packets below its kept packet.
* On an ordered connection a refusal that sets a slot's packet writes the RSN
  of that packet to ``kept_rsn``. While both the push-data and the request
  slots are refused, the one whose kept packet has the later RSN is not due at
  its expiry and is left out of the TMR_RNR arm. Its kept packet leaves in the
  expiry job that sends the other one, or in the next.
* On an ordered connection the sequencer gives a kept packet at its expiry,
  and a fill of a push or a pull request (section 7.2), to the walks when a
  push-data or request walk is under way or the other window is refused. It
  compares the packet's PSN with the cursor of its own window (``una`` for a
  cursor at the list head). A walk under way that has not passed the packet
  sends it, with ``resend_end`` raised to the PSN after it when the walk is
  cut below it. A window with no walk takes a walk of one packet, with the
  cursor on the packet's descriptor, ``resend_rsn`` and ``resend_rsn_ok`` set
  from the static read and ``resend_cut`` set one PSN past it. The merge of
  section 3.4 then orders it by RSN. A fill in a window that is still refused
  extends no walk and takes no walk of its own, and such a fill, like a
  packet that the walk of its window has passed, goes through the
  retransmission queue. Pull responses are never given to a walk. The job raises the Karn mark
  to the packet's PSN, sets ``rs_ring`` and links the connection on the
  resend ring when the bit was clear. No send reference is taken, because
  the pick takes it.

The scheduler then sends the rest of the window again from ``resend_desc``.

7.4 Ordering and bounds
-----------------------

A NACK waits for the release path to finish every ACK of its connection that
arrived before it, and an ACK that arrives while the serial engine holds or
waits for its connection waits in its entry. A serial job that does not come
from the ACK class closes the entries of its connection to further ACKs, so it
waits for at most the ACKs already taken. A serial job starts only after the
release path's rate-update and timer queues are empty, so events of one
connection leave in order.

The serial engine holds up ACKs of other connections only when a NACK waits in
its register, or when two ACKs of the connection it holds arrive
during its job. The hold-up is then at most the job in progress and one expiry
job, plus 20 cycles for the lock and the application of the waiting ACK. ACKs of
connections that an entry already holds or that find a free entry go on
meanwhile. The longest jobs take, with ready outputs, the cycles listed below.

==============================================  ==========================================
Job                                             Cycles at most
==============================================  ==========================================
RTO, NACK_OOS or NACK_UNSYNC                    20 + RESEND_JOB_CYCLES
Teardown or retry limit                         20
NACK, RNR expiry, reorder expiry or             20 + 12 per packet sent again (at most 3)
read-error report
Probe                                           44 + 12 per packet sent again (at most 6)
==============================================  ==========================================

The unit test of the acknowledgment processor (``make
build/test/unit_ack_proc.log``, seed 1) checks the RTO and teardown rows. It
measured a teardown of 58 descriptors that held the serial engine for 14
cycles, and whose release walk ended 279 cycles after the command was taken.

Over its life an outstanding descriptor is visited once by the release walk,
at most once by the loss search and once at a reorder expiry, once by the
bitmap walk and once more for each ACK that restarts that walk, once by the
scheduler's walk of each RTO expiry, NACK_OOS or NACK_UNSYNC resend, once by
each probe that finds it newest, once by each NACK that names it, once by each
RNR expiry that finds it kept, and once by a teardown or retry-limit walk. ACK
processing costs one pass through the application stages per ACK, one walk
step per released descriptor and one per descriptor a cursor passes, never a
pass over the window.

The latency of a rate-update result after an ACK does not depend on the
descriptors it releases: the ACK waits one cycle in its queue and one for its
entry, the lock takes the store latency (about 5 cycles), the application 3 cycles, and the engine
and the parameter write 21 cycles, about 36 cycles after parsing.

7.5 Release walk
----------------

A teardown or retry-limit job offers the connection's six lists (the push, pull
and pull-response queues and the three outstanding lists) to the release walk
in the cycle after it dispatches, together with the connection and the
completion status. The walk's queue takes the offer in that cycle. The next
cycle clears the lists, the refusal and resend flags and the RNR slots in the
context, closes the connection or sets CONN_ERROR, and cancels the
retransmission timer. The write-back follows one cycle later. The job never
waits for the walk, and an assertion in the sequencer checks these two cycles.

The receive side of a retry limit is closed apart from the job. The
write-back of the job queues the connection and its generation in an 8-entry
queue, and a small sequencer locks each queued connection in ``rx_ctx`` on the
lowest-priority client, sets CONN_ERROR and writes the context back in the
cycle after the answer. It leaves the context unchanged when the receive side
is closed already or carries another generation, which happens only when a
teardown has overtaken the queue. The parser, the target layer and the
acknowledgment generator then treat the connection as they treat a closed
one, so received packets are dropped and counted in ST_STALE_DROP and no ACK
is sent.

The queue holds 8 connections. The register block runs one teardown at a time,
and a retry limit is taken only while two entries are free, so the teardown
always finds room. A retry limit that finds fewer than two entries free takes
the path of an RTO expiry with only refused windows outstanding. It re-arms the
timer for the current RTO without a retry and is taken again at a later
expiry.

The walk takes the queue head and visits each list from head to tail. It reads
the static fields of the head of the push-data and pull-data windows for their
kind, and every link read returns the kind of the next descriptor. Each step
drops the list reference and, for a retry limit, completes a push or pull with
CPL_RETRY_EXC. After a teardown the initiator layer emits the CPL_CLOSED
records itself, in RSN order. The walk of a teardown signals the initiator
layer once its last reference drop has been taken, and the register command
stays busy until the initiator layer has then ended its own walk and the ULP
has taken the records of it (section 6.1).

The walk shares the static and link read ports of the serial engine. A read of
the sequencer always goes first, and a walk read that has been presented keeps
the port until it is taken. A one-bit owner queue per port returns each answer
to the side that asked, since each side has at most one read in flight. The
walk's reference drops and completions leave through a priority stage behind
the output merges, so they take the ports only when no other source of the
acknowledgment processor has one to send. The walk therefore never delays the
release path, and delays the serial engine by at most one store access per
read. Descriptors on a closed list are reached by nothing but the walk,
because the context no longer names them and their list reference keeps them
off the free list until the walk drops it.

8 Timers
========

The timer manager runs a three-level wheel with 256 slots per level and a tick
of 2^tick_shift ns, so the wheel spans 2^24 ticks. Each timer object has one
entry in doubly linked slot lists with separate next and prev RAMs, so an entry
is unlinked and relinked in one operation. Every list is first in, first out.
Its head and tail are kept in flops, an entry is appended behind the tail, and
pops take the head, so the entries of a slot expire in the order they were
linked and a cascade moves them to the lower level in that order. An append
writes the next link of the old tail and the prev link of the new entry, and
leaves the new entry's next link as it was, because a list ends at its tail.
An object moved to an earlier time is
moved at once. One moved to a later time stays where it is, and when it fires
early its owner re-arms it for the current expiry, which keeps moves rare on the
per-ACK path. Objects per connection are the retransmission timer (earliest of
RTO, probe and reorder), the RNR retry timer and the coalescing timer. The
scheduler arms the retransmission timer when it sends a packet of a connection
with nothing outstanding, for the probe under the rule that the acknowledgment
processor applies after progress, and the acknowledgment processor re-arms or
cancels it. The three windows share the one RNR retry timer. Each window's RNR slot
keeps its own delay expiry, and the timer is armed for the earliest of them, so
its expiry ends every delay that has passed and re-arms the timer for the next.
Each descriptor has one object, used for the pull transaction timeout, the
re-delivery delay or the target timer of a pull moved out of the target layer's
own timeout queue (section 6.2). Entries carry the generation. Expiries
reach their owners one per cycle and cascading moves one entry per cycle. A
per-connection expiry whose generation differs from the context is ignored by
its owner, and a descriptor expiry of an old generation makes the target layer
release the descriptor silently. An expiry whose owner queue is full waits on
a parked list of that owner, and while that list holds entries every later
expiry of the owner parks behind them. Each owner therefore receives its
expiries in the order of their ticks, and those of one tick in the order they
were linked. Pulls of one connection are armed in RSN order with one timeout,
so their timeouts reach the initiator layer in RSN order. Entries of one tick
that were filed on different levels meet in the order of their cascades
instead. For timers of one delay this happens only when the delay lies within
about a tick of 256 or 65,536 ticks. A pull transaction timer carries a mark in
place of the generation. The initiator layer flips a descriptor's mark at every
arm and drops an expiry with the other mark, because the expiry of a completed
pull can still be queued when the next pull on the same descriptor arms the
timer, since the manager takes a command a few cycles after its port. An
expiry waits while an arm of its descriptor is pending.

Commands and wheel work share one issue slot per cycle. When both wait,
commands take two slots for each slot of the wheel, because a waiting command
holds up the ACK generator and then admission, while wheel work only delays an
expiry.

9 Budgets
=========

9.1 Context-store updates
-------------------------

The receive path must sustain one packet every two cycles with random
connections for every packet class, and each store sustains two updates per
cycle. The demand of a stream of each class at that rate is shown below.

+--------------------------------+-----------------------------------+-----------------------------+
| Store                          | Updates per push                  | Per cycle at one packet per |
|                                |                                   | two cycles                  |
+================================+===================================+=============================+
| rx_ctx (target)                | Admission 1, ULP acceptance 1,    | 1.06 to 1.5 of 2            |
|                                | ACK build 1/REG_ACK_THR (1 when   |                             |
|                                | immediate)                        |                             |
+--------------------------------+-----------------------------------+-----------------------------+
| tx_ctx (initiator)             | Intake 1, pick at most 1, ACK     | 1.06 to 1.5 of 2            |
|                                | processing 1/REG_ACK_THR (1 when  |                             |
|                                | immediate)                        |                             |
+--------------------------------+-----------------------------------+-----------------------------+
| tx_ctx (target, pull response) | Append 1, pick at most 1, ACK     | At most 1.5 of 2            |
|                                | processing at most 1              |                             |
+--------------------------------+-----------------------------------+-----------------------------+
| rx_ctx (initiator, pull data)  | Admission 1, which also marks the | 0.56 to 1 of 2              |
|                                | PSN acknowledged, ACK build       |                             |
|                                | 1/REG_ACK_THR (1 when immediate)  |                             |
+--------------------------------+-----------------------------------+-----------------------------+
| rx_ctx (target, pull request)  | Admission 1, ACK build            | 0.56 to 1 of 2              |
|                                | 1/REG_ACK_THR (1 when immediate)  |                             |
+--------------------------------+-----------------------------------+-----------------------------+

Register commands and timer-driven ACKs share the remaining quarter. The
rate-update engine and the completion order use their own RAMs and add nothing
to either store.

9.2 Acknowledgment path
-----------------------

The acknowledgment path keeps the header rate for every packet class, so BACKs
and EACKs that each release one descriptor arrive at one every two cycles. The
acknowledgment processor is pipelined and holds jobs of several connections at
once, each under its connection's ``tx_ctx`` lock. It accepts an ACK every two
cycles while connections differ, and within one connection it releases at least
one descriptor every two cycles by interleaving the link reads of the walks in
flight. One release path, parameterized by window, serves the three windows.
Pull data at the same rate needs the initiator's pull-data matcher to overlap
the match of the next packet with the streaming of the current one, and the
target's pull events (delivery, ULP answer, queuing of the response, release)
to sustain one event every two cycles each, so a pull costs two cycles of each
path. The small build's EACK is three beats long, so EACKs there arrive at the
wire rate, one every three cycles.

The rate-update event of an ACK leaves from the job's first ``tx_ctx`` read,
ahead of the release walk. The delay sample needs only the echo fields, the
retransmission mark of the echoed window and its base and next PSN, which tell
whether the echoed packet is still outstanding, and the acknowledged count is
the sum of the advances of the push-data and pull-data bases, so the latency of
the result does not depend on how many descriptors the ACK releases.

9.3 Transmit path
-----------------

The transmit path sends one data packet every two cycles with short payloads
on random connections, or packets back to back at the line rate where a packet
takes longer than two cycles on the wire. Every packet then passes the shared
ports below. The counts are per packet of a short push whose pick sends it
alone and whose ACK acknowledges it alone, which is the worst case, at 0.5
packets per cycle on one end. The last column gives the uses per packet at A
that the transmit probe of the testbench counted in ``perf_txrate_large`` with
zero-length pushes at 0.512 packets per cycle
(``make build/test/top_perf_txrate_large.log``). There a pick sent about 1.3
packets and an ACK acknowledged about two. The three timer rows were counted
in a later run of that case, which sent 0.528 packets per cycle.

+----------------------+----------------+--------------------------------+-------------+------------------+
| Port                 | Capacity per   | Uses per packet                | Per cycle   | Measured per     |
|                      | cycle          |                                |             | packet           |
+======================+================+================================+=============+==================+
| Free list, initiator | 1 fetch        | 1                              | 0.5 of 1    | 1.00             |
| offers               |                |                                |             |                  |
+----------------------+----------------+--------------------------------+-------------+------------------+
| tx_ctx grants        | 1 per bank, 2  | Intake LOCK 1, pick LOCK at    | 1.5 of 2    | 2.35 (intake     |
|                      | in all         | most 1, ACK job LOCK 1, wake   |             | 1.00, picks      |
|                      |                | LOCK only for a marked         |             | 0.79, ACK jobs   |
|                      |                | connection                     |             | 0.57)            |
+----------------------+----------------+--------------------------------+-------------+------------------+
| Scheduler tx_ctx     | 1 request      | Pick LOCK at most 1, wake LOCK | 0.5 of 1    | 0.79             |
| client               |                | only for a marked connection   |             |                  |
+----------------------+----------------+--------------------------------+-------------+------------------+
| Rate-update results  | 1              | 1 per ACK                      | 0.5 of 1    | 0.53             |
| into the scheduler   |                |                                |             |                  |
+----------------------+----------------+--------------------------------+-------------+------------------+
| Reference messages   | 1 per bank, 4  | Send take 1, send drop 1, list | 2 of 4      | 3.62             |
|                      | in all         | drop 1, transaction drop 1     |             |                  |
+----------------------+----------------+--------------------------------+-------------+------------------+
| Descriptor static    | 1              | Formatter 1, completion record | 1 of 1      | 1.00             |
| RAM, reads           |                | 1                              |             |                  |
+----------------------+----------------+--------------------------------+-------------+------------------+
| Descriptor link RAM, | 1 (every copy  | Pending-queue append 1 when    | At most 1   | 0.85             |
| writes               | takes it)      | the queue is not empty,        | of 1        |                  |
|                      |                | outstanding-list append 1 when |             |                  |
|                      |                | the list is not empty          |             |                  |
+----------------------+----------------+--------------------------------+-------------+------------------+
| Descriptor link RAM, | 1              | Pending-queue pop 1 when the   | 0.5 of 1    | 0.25             |
| scheduler copy,      |                | queue holds more than one,     |             |                  |
| reads                |                | resend-walk step 1 per         |             |                  |
|                      |                | descriptor resent or passed,   |             |                  |
|                      |                | with the RSN of the next       |             |                  |
|                      |                | descriptor in the answer, self |             |                  |
|                      |                | read 1 per merged-walk cursor  |             |                  |
|                      |                | placed at a list head          |             |                  |
+----------------------+----------------+--------------------------------+-------------+------------------+
| Descriptor link RAM, | 1              | Loss search at most 1, bitmap  | 0.5 of 1    | 0                |
| acknowledgment copy, |                | walk 1 per EACK that passes    | with BACKs  |                  |
| reads                |                | the descriptor                 |             |                  |
+----------------------+----------------+--------------------------------+-------------+------------------+
| Descriptor link RAM, | 1              | Outstanding-list pop 1 at      | 0.5 of 1    | 0.81             |
| release copy, reads  |                | release                        |             |                  |
+----------------------+----------------+--------------------------------+-------------+------------------+
| Timer wheel issue    | 1 command or   | Retransmission timer arm at a  | 1 of 1      | 0.92 (0.73       |
| slot                 | wheel step     | send from idle 1, cancel at    |             | commands and     |
|                      |                | the ACK 1, a re-arm that moves |             | wheel steps,     |
|                      |                | 2                              |             | 0.19 second      |
|                      |                |                                |             | cycles of moves) |
+----------------------+----------------+--------------------------------+-------------+------------------+
| Timer slot lists,    | 1              | Append to a list that is not   | 1 of 1      | 0.57             |
| next RAM, writes     |                | empty 1, unlink of an entry    |             |                  |
|                      |                | between head and tail 1, move  |             |                  |
|                      |                | 2 over two cycles              |             |                  |
+----------------------+----------------+--------------------------------+-------------+------------------+
| Timer slot lists,    | 1              | Append to a list that is not   | 1 of 1      | 0.57             |
| prev RAM, writes     |                | empty 1, unlink of an entry    |             |                  |
|                      |                | between head and tail 1, move  |             |                  |
|                      |                | 2 over two cycles              |             |                  |
+----------------------+----------------+--------------------------------+-------------+------------------+

The rate was held at 0.368 packets per cycle by the scheduler's wake of
connections blocked on cwnd. It read ``tx_ctx`` for every rate-update result to
find whether the connection was blocked, through the scheduler's one client
port, which the sixteen picks share. The results waited at the scheduler in 68%
of the cycles, and the rate-update engine refused events in 66%. The ACK jobs
then found no room for their events and gave their locks up to lock again
later, 3.7 LOCKs per ACK, so ``tx_ctx`` took 4.1 grants per packet, more than
the store can give at 0.5 packets per cycle. The mark RAM of section 3.5
removed the READs, and the rate rose to 0.487. The rest came from the command
slots, which a picked packet kept until its pick chose the next packet or
ended. A packet now leaves when its job is done, and a slot taken for a packet
that does not come goes back at once, which gave 0.509. A new pick may also
start in the cycle a running pick is given a slot, which gives 0.512. The
intake, at one LOCK per push on the lowest-priority client of ``tx_ctx``, then
supplies connections no faster than they leave, and is the next limit.

Four of the ports were changed to meet the rate. The reference state is kept
in four banks, because four messages per packet filled the two banks it had.
The free list keeps two initiator offers and refills one in the cycle it is
taken, because one offer gave a descriptor every third cycle. The rate-update
wake reads a mark RAM of its own in place of ``tx_ctx``. The link RAM has a copy
for each reader, so the scheduler's pops and resend walks never share a read
port with the acknowledgment processor's walks.

A resend step takes the place of a new packet on the transmit path and reads
the link port once, as a pending pop does. The RSN that orders merged walks
comes with that answer from the kind RAM, so it uses no read of the static RAM,
whose port is full. The self reads of a merged walk come at most twice per walk
start and once more for each cursor the release path moves to a list head.

The static RAM and the timer wheel are not split. The static RAM's read port is
full at the rate, because the formatter and the completion path each read
every descriptor once. The link RAM's write port is full in the worst case,
and the acknowledgment processor's copy is passed when EACKs restart the bitmap
walk on every packet, which then slows only that processor's walks. Each issue
slot of the timer wheel writes at most one row of the next RAM and one of the
prev RAM, and a move takes two issue slots, so the slot lists never pass their
ports. The issue slot itself is full at two commands per packet, and wheel
work then waits behind commands (section 8). In ``perf_tput256_large`` the
slot was busy in about 90% of the cycles at A and timer commands waited in 42%
of them. That case names the timer manager as its limit.

9.4 Other budgets
-----------------

The remaining budgets are listed below.

=======================  ===========================================================================
Item                     Figure
=======================  ===========================================================================
Transmit goodput, large  4 KB payload and a 64-byte header are 33 beats of 128 bytes, at most 529
                         Gb/s against 380 Gb/s (95% of 400).
Transmit goodput, small  130 beats of 32 bytes, at most 134 Gb/s against 95 Gb/s.
AXI4 read                READ_CREDIT_B (96 KB large, 24 KB small) is 1,048 cycles of line-rate
                         data. The data committed to the formatter then covers a host read of
                         590 cycles, the descriptor read and the MTU bytes held for a descriptor
                         read in flight. READ_BURSTS covers 590 cycles at the wire rate of
                         64-byte pushes, one burst each: 0.5 x 590 is 295 (320 bursts) in the
                         large build and 0.183 x 590 is 108 (128 bursts) in the small build.
Rate-update latency      Parse 6, the ACK job's first tx_ctx read about 5 (grant and a response 3
                         cycles later), building the event 1, engine 19 and parameter write 2 make
                         about 33 cycles, and about 37 for an event that waits behind one of its
                         own connection, against 100. Descriptors released by the ACK add nothing.
Descriptor pool          4,096 x 256 B = 1 MB against 400 KB for 8 us at 400 Gb/s. Small build 256
                         KB against 100 KB.
ACK bound                A threshold ACK leaves the generator L + 3 cycles after its request, where
                         L is the store response latency of 3 cycles, against 16 cycles to the first
                         beat on a free port. The bound holds for an ACK requested by the admission
                         of a PULL_DATA, which is an ack event in the same update.
Init sweep               NUM_CONN / 2 writes per bank, in parallel in both stores, and NUM_CONN
                         writes of the rate-update state. 16,384 cycles large.
=======================  ===========================================================================

10 Context-store and RAM updates per packet
===========================================

The accesses made for each step of a push and a pull are listed below, for every
store and RAM. I is the initiator, T the target. RMW is a read-modify-write,
LOCK a locked update, R a read and W a write.

+----------------------+-----------------+--------+-----------------------+------------------------+
| Step                 | tx_ctx          | rx_ctx | Descriptor RAMs       | Other RAMs             |
+======================+=================+========+=======================+========================+
| Push or pull intake  | 1 LOCK          | none   | static W, link W when | order RAM 1 RMW and    |
| (I)                  |                 |        | the queue is not      | link W. Pull: timer    |
|                      |                 |        | empty, kind W         | arm                    |
+----------------------+-----------------+--------+-----------------------+------------------------+
| Pick (I or T)        | 1 LOCK per pick | none   | PSN W per packet,     | scheduler parameters   |
|                      |                 |        | link R (pop), link W  | R, ring link W         |
|                      |                 |        | (append)              |                        |
+----------------------+-----------------+--------+-----------------------+------------------------+
| Resend after a       | 1 LOCK per pick | none   | link R per packet     | scheduler parameters R |
| refusal (I or T)     |                 |        |                       |                        |
+----------------------+-----------------+--------+-----------------------+------------------------+
| Send (I or T)        | none            | none   | static R, time W      | none                   |
+----------------------+-----------------+--------+-----------------------+------------------------+
| PUSH_DATA admission  | none            | 1 RMW  | none                  | push slot W (flops)    |
| (T)                  |                 |        |                       |                        |
+----------------------+-----------------+--------+-----------------------+------------------------+
| Push acceptance (T)  | none            | 1 RMW  | none                  | push slot free (flops) |
+----------------------+-----------------+--------+-----------------------+------------------------+
| PULL_REQ admission   | none            | 1 RMW  | none                  | free list pop, timer   |
| (T)                  |                 |        |                       | arm at delivery        |
+----------------------+-----------------+--------+-----------------------+------------------------+
| Pull response (T)    | 1 LOCK          | none   | static W, link W      | timer cancel           |
+----------------------+-----------------+--------+-----------------------+------------------------+
| PULL_DATA admission  | none            | 1 RMW  | none                  | none                   |
| (I)                  |                 |        |                       |                        |
+----------------------+-----------------+--------+-----------------------+------------------------+
| Pull data handover   | none            | none   | static R              | order RAM 1 RMW, timer |
| (I)                  |                 |        |                       | cancel                 |
+----------------------+-----------------+--------+-----------------------+------------------------+
| ACK build (T or I)   | none            | 1 RMW  | none                  | timer arm or cancel    |
+----------------------+-----------------+--------+-----------------------+------------------------+
| ACK processing       | 1 LOCK          | none   | per descriptor        | rate-update state RMW, |
| (sender)             |                 |        | walked: PSN R, link   | scheduler parameters   |
|                      |                 |        | R, time R, ack R and  | W, timer move          |
|                      |                 |        | W                     |                        |
+----------------------+-----------------+--------+-----------------------+------------------------+
| NACK processing      | 1 LOCK          | none   | static R, PSN R       | RNR slot W, timer arm  |
| (sender)             |                 |        |                       | (RNR)                  |
+----------------------+-----------------+--------+-----------------------+------------------------+
| Completion (I)       | none            | none   | static R              | order RAM 1 RMW        |
+----------------------+-----------------+--------+-----------------------+------------------------+
| Descriptor free      | none            | none   | none                  | free list push         |
+----------------------+-----------------+--------+-----------------------+------------------------+

The admission of a PULL_DATA marks its PSN acknowledged in the same update, so
the handover of its payload to the ULP touches no store.

11 Internal interfaces
======================

11.1 Conventions
----------------

Every internal channel is valid/ready, with the payload held stable while valid
is high and valid never waiting for ready. Message structs come from ``hrm_pkg``
and use the widest legal widths (14 connection bits, 12 descriptor bits). A unit
uses only the build's own low bits and asserts that the rest are zero. Internal
times are the low 32 bits of ``ts_i``. Configuration reaches every unit as one
``cfg_t`` from the register block. Each unit reports statistics as one-cycle
increment strobes per counter and error events as one-cycle strobes with an
``err_evt_t``, and the register block counts and queues them. Every ULP and
network port holds ready low until the init sweep of all stores has ended.

11.2 Context stores
-------------------

A client issues one of four operations on a connection. CTX_READ returns the
entry. CTX_RMW returns it and the client writes back exactly two cycles after
the response, or skips the write in that cycle. CTX_LOCK returns it and holds
the connection until the client's write, in any later cycle. CTX_WRITE writes
without a response. Responses come back in request order per client with no
backpressure, and the client forwards its own writes as in section 3.2. Clients
of ``tx_ctx`` are, in priority order, the acknowledgment processor, the
scheduler, the target layer, the initiator layer and the register block. Clients
of ``rx_ctx`` are the parser, the target layer, the acknowledgment generator,
the register block and the acknowledgment processor, which uses its client
only for the receive side of a retry limit.

11.3 Descriptor store
---------------------

The static RAM has two writers (initiator and target layer) and four readers
(formatter, initiator layer, target layer, acknowledgment processor), each with
a request and an in-order response. The PSN RAM has the scheduler as its only
writer, which is never stalled. The time RAM is written by the formatter and
read by the acknowledgment processor, and the ack RAM is private to the
acknowledgment processor. The link RAM has four writers (both transaction
layers, scheduler, acknowledgment processor) and two readers (scheduler and
acknowledgment processor) that never wait, each on a copy of its own, and each
link read also returns the kind of the descriptor it points to.

11.4 Scheduler, formatter and acknowledgment loop
-------------------------------------------------

A unit that adds work to an idle or blocked connection, or opens its window,
sets the connection's scheduler state to the ring in its own ``tx_ctx`` update
and sends a wake message to the scheduler, which appends the connection to its
ring. Only the scheduler moves a connection off the ring. Retransmissions arrive
from the acknowledgment processor as complete commands (``retx_req_t``) with the
send reference already taken and are forwarded ahead of new picks. The resend
after a refusal is not sent this way. The acknowledgment processor sets
``win[w].resend`` and ``win[w].resend_desc`` in its ``tx_ctx`` update and wakes
the connection, and the scheduler's pick sends one descriptor per packet place
from that position, takes the send reference for each and clears ``resend`` at
the list tail or at a descriptor that is no longer outstanding. The formatter
takes ``tx_cmd_t`` for data-path packets and ``ctrl_pkt_t`` header images for
BACK, EACK, NACK and full RESYNC. The ``host_err`` flag of ``tx_cmd_t`` makes a
pull response go out as an error PULL_DATA with the host-read code. The
formatter reports each packet with a read error as ``tx_done_t`` (section 3.4).

The parser sends admitted packets to the target class and the pull data class
(``rx_pkt_meta_t`` per beat, which carries the header's handle and src_handle
fields for a NACK raised after delivery) and to the ACK class (``rx_ctrl_t``
with the arrival time). The target layer reports push acceptances (``accept_t``)
that set ack bits in ``rx_ctx``. The initiator layer sends none, because pull
data is acknowledged at admission. Requests to the acknowledgment
generator (``ack_req_t``) carry a reason: threshold, immediate, timer, arm (the
first unacknowledged packet, which starts the coalescing timer) or NACK with its
fields. The acknowledgment processor sends completion events (``cpl_evt_t``) to
the initiator layer, rate-update events (``rue_evt_t``) to the engine for ACKs,
retransmissions and RTO expiries but never for a refusal, and
reference messages (``ref_msg_t``) to the timer manager, which answers with
``freed`` pulses. Timer commands (``tmr_cmd_t``) arm, move or cancel an object
by kind, index and generation, and expiries (``tmr_exp_t``) return to the owner.

11.5 Register block
-------------------

SETUP locks both context entries. If both sides are closed it writes them from
the command arguments, keeping the scheduler state of ``tx_ctx``, and then sets
the scheduler parameters and the rate-update state with cwnd equal to data_win,
clamped to REG_RUE_CWND_MIN and REG_RUE_CWND_MAX as they stand when the command
is written.
Otherwise it writes both entries back unchanged and finishes with a refusal.
TEARDOWN is handed to the acknowledgment processor's list walker, which passes
it on to the initiator layer's walk. When both walks have ended, the register
block writes the closed receive state with the next generation. QUERY reads
both entries. Commands are refused at the write while the init sweep runs,
while another command is busy, or for an argument out of range.

12 Implementation status
========================

The units implement the design of this document with the exception below.

* A send of a refused window that was queued at the formatter before the
  NACK still leaves (interface specification, section 10).
