.. ============================================================================
.. verification.rst : top-level testbench and test plan
.. ============================================================================

==================================
Hermanus-RDMA verification plan
==================================

The top-level testbench connects two instances of ``hrm_top`` (A and B) back to
back through a network model, with a ULP, host-memory and security-engine model
at each end. A transaction-level reference model, written from the
Hermanus-RDMA interface specification alone, predicts every ULP outcome, and a
scoreboard checks each one against it. Monitors on the ports and on the wire
check the invariants of the specification, and every case has a cycle
watchdog. The testbench runs in the simulator and in Verilator, which measures
line, branch and functional coverage. Section numbers below refer to the
interface specification.

1 Environment
=============

1.1 Structure
-------------

The components and their connections are shown below. Each end has its own
models, and the two links are independent.

::

     +-----------+  +-----------+                 +-----------+  +-----------+
     | initiator |  | target    |                 | initiator |  | target    |
     | ULP A     |  | ULP A     |                 | ULP B     |  | ULP B     |
     +-----+-----+  +-----+-----+                 +-----+-----+  +-----+-----+
           |              |                             |              |
     +-----+--------------+------+             +--------+--------------+---+
     |        hrm_top A          |             |        hrm_top B          |
     +--+--------+--------+------+             +--+--------+--------+------+
        |        |        |   TX +--> network A->B --> RX  |        |
        |        |        |   RX <-- network B->A <--+ TX  |        |
     AXI4-Lite  AXI4     ts_i                    AXI4-Lite  AXI4     ts_i
     driver     host                             driver     host
                memory A                                    memory B

     reference model and scoreboard: fed by every port of both ends
     wire monitor: fed by both links

1.2 Components
--------------

The components are SystemVerilog classes in ``hrm_tb_pkg``, driven through a
virtual interface per end (``hrm_tb_if``, which also holds the port
assertions). Build parameters, the error log and the white-box probe record
are in ``hrm_tb_base_pkg``. The components are listed below.

========================  ==========================================================================
Component                 Behaviour
========================  ==========================================================================
Initiator ULP             Issues pushes and pulls on the two request streams from a traffic profile
                          (connection, kind, length, host offset, ordered share, bad requests, a cap
                          on open pushes). RSN order is taken from acceptance order. Completion and
                          pull payload ready follow a pattern.
Target ULP                Takes each request with a ready pattern, answers after a random latency
                          with TRSP_ACCEPT, TRSP_RNR or TRSP_CIE by percentage, answers in delivery
                          order on ordered connections and follows the ordered-RNR rule (section
                          5.4). Pull responses come from a pool of its own buffers, and a buffer is
                          reused only after its release has been taken (section 5.5). It can answer
                          late to provoke the target and transaction timers, hold a share of push
                          answers for a set time, and in the storage pattern it holds its request
                          ready low until its own pull completes. It can also hold its request
                          ready low for a set time, and answer every push of one connection with
                          TRSP_RNR until a set time. A list of delays makes it answer its next
                          requests TRSP_RNR, one delay each.
Host memory and AXI4      Returns read data after a configurable latency (1,000 cycles or more in
slave                     the throughput cases), in order, with SLVERR on an address range. Each
                          buffer sits in its own 16 KB slot. A push buffer stays readable until its
                          connection is torn down or its end is reset, and a pull response buffer
                          until its release is taken (section 5.5). A read of a slot outside that
                          time is an error. Contents are a hash of the address and a salt that
                          changes on reuse, so a late read also fails the payload check.
Network link              Paces each direction at line rate (400, 200 or 100 Gb/s by datapath, as a
                          byte budget per 1.876 ns cycle), delays packets by a fixed time plus
                          jitter, stalls TX ready and RX valid by pattern, and can drop, reorder and
                          duplicate packets. It can also hold a share of packets back for up to
                          NET_LATE_MAX cycles while later packets pass them, drop the first packets
                          of one type (and NACK kind), drop the n-th packet of every class on each
                          link, and duplicate, reorder and hold back the first packet of every class
                          from the n-th on that it can. It can hold one ACK back while later
                          packets pass it, hold every ACK until a case lets them through, drop the
                          next copies of one PSN, lose every packet while a case has cut the link,
                          and mark a duplicate copy as rejected. The classes are the five packet types other than
                          RESYNC, the five NACK kinds and the filling and full RESYNC. Each knob
                          has its own plusarg, and the seed is fixed (RAND_SEED where a case sets
                          its own).
Security engine           Checks the cleartext connection ID of every packet, discards packets with
                          TUSER abort, and can set ``sec_err`` on every beat of a delivered packet,
                          or on the last beat only of one first transmission of a push of MTU - 64
                          bytes.
Timestamp source          ``ts_i`` follows simulated time at 1.876 ns per cycle, with its own
                          offset at each end.
Register driver           AXI4-Lite transfers, connection commands (SETUP, TEARDOWN, QUERY), event
                          and statistics reads.
========================  ==========================================================================

1.3 Parameters
--------------

The build under test is chosen by defines, listed below. Without a define the
testbench builds the sweep size: NUM_CONN 64, POOL 64, DATA_WIN 64, REQ_WIN 32,
DATA_W 256, MTU 2048, READ_CREDIT_B 32,768 and TGT_SLOTS 64.

========================  ==================================================================
Define                    Effect
========================  ==================================================================
``HRM_BUILD_LARGE``       Parameters of the large build (section 2).
``HRM_BUILD_SMALL``       Parameters of the small build.
``HRM_NUM_CONN`` and the  One sweep parameter each: ``HRM_POOL``, ``HRM_DATA_WIN``,
others                    ``HRM_REQ_WIN``, ``HRM_DATA_W``, ``HRM_MTU``, ``HRM_READ_CREDIT_B``,
                          ``HRM_TGT_SLOTS``.
========================  ==================================================================

2 Reference model
=================

The model keeps one record per accepted request and one per connection pair.
A pair holds the sequence numbers of its SETUP for each end: RSN, request PSN,
push-data PSN and pull-data PSN. The transmit values of one end are written as
the receive values of the other (REG_CMD_ARG4 to REG_CMD_ARG11), and in some
cases all of them start within 40 of the 24-bit wrap. At acceptance the model
decides whether the request is bad (closed connection, wrong generation,
length over MTU - 64), and otherwise assigns the next RSN of the connection.
The target ULP reports every delivery and answer, the initiator ULP every
completion and pull payload beat, and the wire monitor the PSN of every push
and PULL_DATA and the ACKs that cover them. The model predicts from these what
each port must show next.

The predictions are listed below.

==========================  ========================================================================
Outcome                     Prediction
==========================  ========================================================================
Delivery to the target      Connection, kind, ordered flag, RSN, ULP header and length of a request
                            that was issued. The push payload equals host memory at the push
                            address. A request is delivered again only after a TRSP_RNR, and a pull
                            delivered again carries its first handle.
Delivery order              On an ordered connection each delivery continues the RSN sequence, skips
                            only RSNs that may be filled (a push whose payload read fails, or a pull
                            not yet delivered whose transaction timer has fired, also while its
                            completion record waits) and pulls that the target timer may have
                            answered, or restarts at the lowest RSN refused with TRSP_RNR and not yet
                            delivered again (section 9.3). Unordered connections may deliver in any
                            order.
Completion status           From the target's final answer: TRSP_ACCEPT gives CPL_OK, TRSP_CIE gives
                            CPL_CIE with the code, a failed host read gives CPL_HOST_ERR (push) or
                            CPL_REMOTE_ERR 0x01 (pull response), and a pull unanswered
                            REG_TGT_TIMEOUT after its request was presented gives CPL_REMOTE_ERR
                            0x02. A pull whose first payload beat was presented completes with
                            CPL_OK, and CPL_TIMEOUT is allowed only for a pull with no beat
                            presented REG_TXN_TIMEOUT after acceptance (section 9.10). A push
                            completes with CPL_OK only after an ACK data-acknowledged its PSN.
Completion content          Connection, tag, kind, code, and the length (the request length for a
                            push, the payload bytes for a pull, 0 for a failed pull).
Completion order            RSN order per ordered connection, except CPL_BAD_REQ. The CPL_CLOSED
                            records of a teardown in RSN order on every connection.
Pull payload                The bytes of the target's buffer at the time of its answer, contiguous
                            beats per pull, all before the completion record, the first beat
                            before the transaction timer has fired.
Release                     Exactly one per TRSP_ACCEPT of a pull, after an ACK covering the
                            PULL_DATA reached the target, unless the response was abandoned. The
                            PULL_DATA is acknowledged at its admission, so the release may come
                            before the initiator ULP has taken the payload.
Pull cap                    No pull is accepted while REG_PULL_CAP pulls of the end are open.
Statistics and queries      Counters that the ports determine (ST_TX_PKTS, ST_RX_PKTS, ST_RETX,
                            ST_NACK_TX, ST_NACK_RX after the receive checks, ST_SEC_DROP,
                            ST_ACK_TX, ST_CPL_ERR), the states, generations, expected RSN (ordered
                            connections) and the three bases of every connection at rest
                            (REG_QUERY2 to REG_QUERY4), and the free descriptor count. In
                            stats_count also the other eight counters (section 5.2).
==========================  ========================================================================

Where the specification leaves the outcome free (section 10), the model keeps
a set of allowed statuses per transaction. A reset of one end loses that end's
transactions, which must then never complete, lets the peer's open ones end
with CPL_RETRY_EXC, CPL_CLOSED or, for pulls, CPL_TIMEOUT, and lets the peer
release its pull responses without an ACK. A teardown lets the open
transactions of the connection end with CPL_CLOSED, and a request accepted
while it runs may also end with CPL_BAD_REQ.

Outcomes decided by a timer are accepted within the timer's tolerance: two
timer ticks (REG_TIMER) after expiry, plus 64 cycles for the transaction timer
and 512 cycles for the target timer, whose start the model takes from the
first cycle the request was presented.

3 Checks
========

3.1 Ports and wire
------------------

Every case runs the checks below.

=============================================  ================================================  =========
Check                                          Where                                             Section
=============================================  ================================================  =========
Payload stays stable while valid waits         Concurrent assertions, every stream both ways     4
Keep contiguous, all-ones on inner beats       Assertions on TX, pull payload, target requests   4.3, 4.5
At most one request accepted per cycle         Assertion on the two request streams              5.3
AXI4 read: ID 0, INCR, size, alignment, no     Assertions and AXI4 slave, credit returned per    4.4
4 KB crossing, 64 bursts, READ_CREDIT_B        R beat
No read of a push buffer after teardown or     Host memory slot state                            5.5
reset, nor of a pull response buffer after
its release was taken
All valid, ready and irq outputs low during    Assertion against the internal reset, which       13.1
reset                                          ends at the second edge after ``rst_ni`` rises
Readies only after init, by 3 x NUM_CONN +     Environment, for transfers presented during       13.2
POOL + 64 cycles for a waiting transfer        init
No unknown control output out of reset         Assertions (four-state runs)                      13
Headers: size by type and length, reserved     Wire monitor on every sent packet                 7
fields zero, flags, handle and src_handle
width, NACK fields, the window flag of each
type (PUSH_DATA WIN_DATA, PULL_REQ WIN_REQ,
PULL_DATA WIN_PDATA), never window 3
Send time t1 equals ``ts_i`` of the cycle      Wire monitor, exact in send_time_exact and        7.3
before the first beat was first presented      within two cycles elsewhere
retx on every filling RESYNC and on the error  Wire monitor                                      7.4
PULL_DATA that replaces an aborted one,
ack_req on every data packet sent again and
on a first transmission that takes the last
place of its window
A packet sent again keeps its type, RSN and    Wire monitor                                      6.4, 9.7
handle, a fill keeps the RSN
PULL_DATA carries the handle of its PULL_REQ,  Wire monitor                                      7.3, 7.9
a NACK echoes the src_handle and RSN of a
transmission of the PSN it names
An ACK echoes a packet that arrived, with its  Wire monitor                                      6.3, 7.7
t1, and a hold no longer than the time since
that arrival
Aborted packets only from failing reads, with  Wire monitor                                      9.9
the payload zero
Destination names an open connection with      Security-engine check in the wire monitor         6.1, 9.12
the peer's generation
No packet beyond any window                    Wire monitor, per window: a new PSN is the next   6.2
                                               one and lies below the sender's base (from the
                                               ACKs it received) plus data_win or req_win, a
                                               resent PSN was sent before. A filling RESYNC at
                                               the next PSN is the first send of that PSN, as
                                               for a pull that timed out before its PULL_REQ
                                               left, and counts as a new packet of the window
A timed-out pull is filled, not requested      Wire monitor and scoreboard: the first PULL_REQ   9.10
                                               of a pull presented with CPL_TIMEOUT starts no
                                               later than the backlog bound of interface
                                               section 10 after that completion, plus the
                                               cycles in which TX ready was held low, because
                                               its PSN is then filled. A pull whose first
                                               PULL_REQ started later must not be delivered at
                                               the target
Each data window bounded by cwnd on its own    With CWND_CAP and cwnd held there by              6.5
                                               REG_RUE_CWND_MIN and REG_RUE_CWND_MAX, at most
                                               that many new PUSH_DATA and, separately,
                                               PULL_DATA outstanding from 200 cycles after the
                                               first ACK that advances a base
BACK and EACK bases never beyond what was      Wire monitor: data_cum, req_cum and pdata_cum     7.7
sent, a full RESYNC names bases within a       against the sender's next PSN of each window      7.6
window of the sender's next PSNs
A full RESYNC of an ordered connection names   Wire monitor: the model's open requests of the    9.8
no RSN past a request not sent yet             pair against the RSNs seen on the wire
EACK bits only for sent PSNs inside the        Wire monitor                                      7.8
window, data_ack implies data_rx, pdata_ack
likewise for the pull-data window
A refused window is sent again only after its  Wire monitor: a NACK_RNR or NACK_RESOURCE that    9.1, 10
delay, from the kept packet on                 names an unacknowledged PSN keeps the
                                               earliest PSN of its window and restarts the
                                               delay at retry_ns. No PSN at or after the kept
                                               one leaves again before the delay ends, except
                                               a send that starts within the backlog bound of
                                               interface section 10 after the NACK, which may
                                               have been queued before the NACK was processed.
                                               The bound takes MEM_LAT_MAX for L and the
                                               largest packet the end has sent for S, and adds
                                               the cycles in which the link held TX ready low
                                               since the NACK. With REFUSAL_ORDER set, no later
                                               PSN leaves again before the kept one is
                                               acknowledged, outside the same bound.
Every resend explained by a refusal            With RETX_REFUSAL_ONLY set, a packet with retx    9.1
                                               must lie at or after the kept PSN of a refused
                                               window and below the next PSN at its last NACK
                                               or at the kept packet's acknowledgment. A packet
                                               first sent within the backlog bound after that
                                               acknowledgment may have been picked before it
                                               was applied and also counts.
An ACK echoes a real packet                    With ECHO_STRICT set, echo_psn and the window     6.3
                                               flag name a transmission that arrived, with
                                               its t1
Flow label constant within a packet, and the   Network link and wire monitor (control packets    4.5, 6.5
connection's label or its repath steps         in ack_flow_label only). With LABEL_FIXED set,
                                               the label of SETUP only.
Resends in PSN order, and in RSN order on an   Wire monitor, while a case has cut both links     6.4, 9.5
ordered connection                             and no ACK can reach the sender: within a window
                                               each resent PSN, and on an ordered connection
                                               each resent request or push RSN, is above the
                                               one resent before, or equal to the first one
                                               resent during the cut, where every walk starts.
                                               A first fill at that PSN is a step of the walk,
                                               which sends it at its turn (section 9.1). The
                                               newest packet of a window (a probe) is exempt. A
                                               push-data or pull-data walk that starts again
                                               has sent every packet from the base to the one
                                               below the newest at its start, except those an
                                               ACK marked data-acknowledged before the cut.
RSN order of resends on an ordered             With RSN_WALK set, the resends of the push-data   6.4, 9.1, 9.5, 9.7
connection                                     and request windows are judged in walks and
                                               beside refusals. A walk opens when a NACK_OOS or
                                               NACK_UNSYNC reaches the sender, or at a resend
                                               of a window's base while none is open (an RTO
                                               walk), and starts with the resend of a base. No
                                               later first resend of a PSN in the walk has an
                                               RSN below one resent before from either window.
                                               A second resend of a base starts a new walk, and
                                               so does the first resend of the rest of a
                                               refused window once its kept packet is
                                               acknowledged. A NACK that arrived after that
                                               acknowledgment and within the backlog bound
                                               before that first resend joins the walk of the
                                               rest, whose sends the scheduler may have taken
                                               before the NACK. A NACK that arrives while a
                                               walk is open joins it, and a walk that it starts
                                               in a window with no resend since is judged
                                               against the resends after the NACK alone. A
                                               packet at or after the kept PSN of a refused
                                               window, until the kept packet has left again,
                                               and a filling RESYNC other than a later copy at
                                               its window's base are judged and raise their
                                               window's mark, but neither starts nor restarts a
                                               walk, and before the walk has started neither
                                               replaces the wait of 20,000 cycles for its first
                                               resend by WALK_GAP. A kept packet or a fill that
                                               leaves while no walk is open joins a walk that
                                               starts within WALK_GAP cycles of it and before a
                                               NACK arrives, and is judged against the kept
                                               packets and fills of that walk as below. A walk
                                               ends when WALK_GAP cycles (500) pass without a
                                               resend, or 20,000 cycles pass after the NACK
                                               without one, and is dropped when its first
                                               resend is not a base. A walk that ends so while
                                               the other window is refused, below its kept RSN
                                               and with packets above that RSN still to resend,
                                               waits at the kept packet. Its first resend
                                               within WALK_GAP cycles of the kept packet's
                                               departure continues it and is judged against the
                                               resends before the wait. Resends below the base,
                                               a second copy of a PSN and the newest packet of
                                               a window are not judged. A window is refused
                                               from its NACK_RNR or NACK_RESOURCE until its
                                               kept packet has left again, or until its delay
                                               ends if that packet was acknowledged. Meanwhile
                                               no resend of the other window with an RSN after
                                               the kept packet leaves, and of two kept packets
                                               the one with the later RSN leaves second. A send
                                               that starts within the backlog bound of the
                                               NACK, taken by a walk or the retransmission
                                               queue before it, and probes other than a kept
                                               packet are not judged, except a kept packet that
                                               only ends of its own delay more than 200 cycles
                                               after that NACK arrived can have queued, because
                                               it is queued only when its delay ends. A copy of
                                               a kept packet is matched to no end of its delay
                                               in particular. Every end of a delay that passed
                                               queues one copy, which leaves within the backlog
                                               bound of that end, and a refusal that cuts a
                                               delay before its end queues none. The ends a
                                               copy may have come from are those it can take
                                               while every earlier copy of the same kept packet
                                               still has an end of its own, and the latest end,
                                               or one that was the latest when an earlier copy
                                               left, is held until a copy takes it, because a
                                               kept packet may wait for the other window's kept
                                               packet. The copy is judged by the end of its own
                                               delay only when every such end came more than
                                               200 cycles after the other window's NACK
                                               arrived, and its due time runs from the earliest
                                               of those ends to the latest. A copy that leaves
                                               within the backlog bound of its own window's
                                               last NACK may also have been taken before that
                                               NACK by a walk, when a resend of the connection
                                               other than a kept packet left within the bound
                                               before that NACK or later. Its due time is then
                                               not known. A copy for which no end is left is
                                               judged as any other resend. A copy that leaves
                                               after its window has stopped being refused may
                                               as well be a resend of its PSN by a walk or a
                                               probe. Beside a refusal of the other window it
                                               is then reported only where both readings fail,
                                               and in walks it is judged as such a resend. A
                                               copy queued by a walk that sent nothing else, by
                                               a probe or by the loss rules is not foreseen.
                                               With QUEUED_FIRST set (the default), a kept
                                               packet, or the queued fill of a push or a pull
                                               request (below), that fell due before the start
                                               of a walk is not judged against that walk's
                                               resends, in either order. Against any other
                                               earlier send it is judged only when that send
                                               cannot have been taken for sending before the
                                               packet fell due, at the latest, and a send may
                                               have been taken up to the backlog bound of
                                               interface section 10 before it left. This covers
                                               a kept packet or fill that falls due after its
                                               own window's walk has passed it, which interface
                                               section 6.4 exempts from the resends that walk
                                               took before it fell due. The rule is applied to
                                               every kept packet and fill, because the ports do
                                               not show the position of a walk, and a packet
                                               given to a walk of one packet (interface section
                                               9.1) also leaves after the resends taken before
                                               it fell due. Of two kept packets or fills, the
                                               one that leaves second with the earlier RSN is
                                               judged only when it fell due, at the latest,
                                               before the other fell due at the earliest,
                                               because a kept packet or fill that falls due
                                               while no walk is under way and the other window
                                               is not refused leaves through the retransmission
                                               queue at once (interface section 9.1). A fill
                                               made while its own window is refused, from the
                                               first NACK of the refusal until the kept packet
                                               has left again, is not judged against that
                                               window's kept packet in either order (interface
                                               section 6.4). A kept copy whose due time is not
                                               known is exempt from every walk. A copy of a PSN
                                               taken for sending before its fill was made
                                               leaves as the fill when the formatter reads its
                                               descriptor after that (interface section 9.7).
                                               The queued fill is therefore the first fill copy
                                               of the PSN on the wire, or a later one as long
                                               as every fill copy before it may have been taken
                                               before the latest cycle at which the fill was
                                               made. Such a later copy may as well be a step of
                                               a walk, so it is judged only against the sends
                                               it would be judged against both as the queued
                                               fill and as a walk step. Every other later fill
                                               copy is a step of a walk, which sends a filled
                                               PSN as its fill, so a kept packet or fill that
                                               fell due before that walk started is not judged
                                               against it either. A send other than a kept
                                               packet or fill that leaves after the NACK of a
                                               walk, within the backlog bound of it and before
                                               the walk has sent a base, may have been taken
                                               before the NACK (interface section 6.4). It
                                               raises no mark, and the walk drops it once it
                                               sends a base. A later resend of a dropped base
                                               starts a new walk, because the dropped copy may
                                               have been the walk's own. A non-base resend in
                                               that time does not end the walk. A walk opened
                                               by a NACK starts when the NACK reaches the
                                               sender. A walk
                                               opened by a resend of a base is taken to follow
                                               an RTO expiry, which is not seen at the ports.
                                               That expiry lies no later than the departure of
                                               the walk's first resend and at most the backlog
                                               bound of interface section 10 before it. Such a
                                               walk therefore starts, for this rule, when its
                                               first resend leaves. A packet that fell due
                                               before then cannot be shown to break RSN order
                                               and is not judged, and one that fell due at or
                                               after it is judged. A packet that fell due
                                               between the expiry and that first resend is not
                                               judged, although section 6.4 orders it. A base
                                               resent alone, by the loss rules or a probe
                                               expiry, cannot be told apart from an RTO walk at
                                               the ports and gets the same exemption. A kept
                                               packet falls due at the end of its refusal
                                               delay, less the two cycles by which the end may
                                               round early, and a fill of a pull when its
                                               transaction timeout has passed since the pull
                                               was accepted. Both are taken at the expiry
                                               itself, the earliest a timer may fire, because a
                                               timer that fires up to two ticks (REG_TIMER)
                                               late is not seen at the ports. A fill of a push
                                               falls due at the first beat of its payload
                                               answered in error on the read port, or at the
                                               arrival of its NACK_CIE. The log names each pair
                                               left unjudged, and the case summary counts those
                                               in walks opened by a base and the later fill
                                               copies judged both ways.
                                               Once the kept packet of a refused window has
                                               left again, the first copy of each later packet
                                               of that window (its rest) is judged against the
                                               resends of the other window since then, until
                                               the rest has been sent again up to the list tail
                                               at the kept packet's acknowledgment, or
                                               acknowledged. A resend counts when the packet
                                               lay after the slot's kept packet as it left and
                                               had not been sent since, because a refusal that
                                               names an earlier packet puts packets already
                                               sent again back into the rest. None of those
                                               resends may have a later RSN. Three are exempt.
                                               A resend that starts within the backlog bound of
                                               interface section 10 after the NACK of the
                                               refusal may have been taken before it. The bound
                                               is counted with the packets the end started in
                                               between, because a packet queued at the NACK
                                               waits for those alone. A kept packet or fill of
                                               the other window that fell due before a
                                               NACK_OOS, a NACK_UNSYNC or the first resend of a
                                               base of a walk, all before the rest copy, is
                                               exempt against that walk. The newest packet of
                                               the other window is exempt while REG_TLP is not
                                               0, because it may be a probe. The case summary
                                               counts the copies judged and the pairs left
                                               unjudged.
The rest of a refused window sent once         With REST_ONCE set, a PSN after the kept packet   9.1
                                               that a walk resent after the kept packet left
                                               again is not sent again by the resend that
                                               follows the kept packet's acknowledgment, when
                                               that walk was still under way then (it had not
                                               resent the list tail). With RSN_STEPS set also
                                               when that walk had reached the list tail, as a
                                               walk set while the window waits for the
                                               acknowledgment ends the wait. A new refusal of
                                               the window allows another copy, and so does a
                                               NACK_OOS or NACK_UNSYNC that arrives after the
                                               earlier copy started or after the
                                               acknowledgment, because its walk may follow a
                                               resend of the rest. A copy more than
                                               REG_RTO_MIN or REG_TLP, whichever is shorter,
                                               after the acknowledgment or the earlier copy
                                               is allowed too. The newest packet of the window
                                               is not judged.
No resend below the base                       With BASE_RESEND_SLACK set, no PSN leaves again   6.4, 10
                                               later than that many cycles after the ACK that
                                               moved its window's base past it.
=============================================  ================================================  =========

The formatter's unit testbench counts the wire bytes of every data packet from
its descriptor read to the cycle in which its first beat is presented. A
descriptor read issued while READ_CREDIT_B bytes or more are counted fails the
test. With TX stalled behind 4 KB packets, the count must also reach
READ_CREDIT_B and stay below READ_CREDIT_B + MTU (interface section 10).

3.2 Transactions
----------------

The scoreboard checks the invariants below.

=================================================  ==================================================
Invariant                                          Check
=================================================  ==================================================
Every transaction completes exactly once, with     Completion by tag, never twice, never after a
data or an error                                   reset lost it, and none left open at the end
Delivery content, count and order                  Section 2
Pull payload content and completion after it       Section 2
Exactly one release per accepted pull response,    Release by handle, after an ACK covering the
never before its PULL_DATA is acknowledged         PULL_DATA, none left at the end
The data windows progress while pull requests      No push accepted, sent or completed for
are stalled                                        PROGRESS_LIMIT cycles (40,000 by default) while
                                                   the pull stream is stalled and pushes wait is an
                                                   error. With PUSH_WAIT_MAX set, no push waits at
                                                   the port longer than that while pulls stall. In
                                                   the refusal cases PULL_DATA leaves and the
                                                   peer's pulls complete while the push-data window
                                                   is refused.
Push completion follows its acknowledgment         With ACK_CPL_BOUND set, the record of a push is
                                                   presented within that many cycles of the ACK
                                                   that data-acknowledged its PSN
A push arriving at a CIE record draws NACK_CIE     With CIE_RECORD set, one NACK_CIE per answer and
                                                   per arrival of the PSN before its fill
Parked pulls come back with their delays and       In the parked_old cases (section 5.9) each
never after their teardown                         refused pull of the new generation is presented
                                                   again no earlier than max(1,000 x delay_us,
                                                   REG_RNR_MIN) after its TRSP_RNR, less two cycles
                                                   for the registered time, and within REG_RNR_MIN
                                                   plus two ticks and 564 cycles of the later of
                                                   that time and the final answer to the request
                                                   before it. No pull of a torn-down generation is
                                                   delivered again.
No descriptor leak                                 REG_STATUS free equals POOL at rest and after
                                                   teardown
Every resource back at its reset level             Once every connection is torn down at the end
                                                   of a case, REG_STATUS.free and the resource
                                                   levels of section 12.8 (timer objects, RNR
                                                   slots, push slots, CIE records, push-slot
                                                   credits, target-class and pull-data-class
                                                   buffer space) are polled every 1,000 cycles
                                                   until they read their reset values, for at most
                                                   the longest timer delay in use plus two ticks
                                                   (RECLAIM_WAIT_NS overrides it). Where that delay
                                                   is beyond RECLAIM_BUDGET (5,000 cycles unless a
                                                   case sets it), the other levels are polled for
                                                   that budget, and timer objects still armed are
                                                   printed and not waited for, because stale
                                                   entries leave the wheel only at their expiry.
                                                   The cases of section 5.7 set their timer delays
                                                   and budget so that the timer objects are waited
                                                   for.
No unexpected error event                          EVT_HOST_READ, one per aborted packet,
                                                   EVT_SEC_ERR, one per rejected packet, and
                                                   EVT_STALE_GEN, one per packet of another
                                                   generation written by the testbench and one
                                                   per packet of an earlier generation, control
                                                   packets included, that reaches a connection
                                                   set up again
A hang                                             Cycle watchdog (MAX_CYCLES) in every case, which
                                                   prints the open transactions, the window
                                                   state of their connections and the valid and
                                                   ready of every port. With RX_STALL_LIMIT set,
                                                   ``rx_tready_o`` held low that many cycles with
                                                   a packet waiting is an error (section 11)
=================================================  ==================================================

4 Running
=========

A case is a file of simulator arguments in ``dv/tests/cases`` (defines and
plusargs, one per line), run on ``tb`` with seed 1. Cases start from a random
register state in ``hrm_top`` unless listed in ``dv/tests/four_state.txt``. A
case prints ``TEST PASSED`` and calls ``$finish``, or prints ``TEST FAILED:``
with the first error and calls ``$fatal``. Assertion failures of the testbench
and of the design count as errors. The case's flow is chosen by ``+TEST``
(``traffic``, ``regs``, ``reg_reset``, ``reset_first``, ``reset_alone``,
``reset_mid``, ``reset_unsync``, ``teardown_busy``, ``teardown_rnr_pull``, ``rnr_storage``,
``refusal``, ``karn``, ``perf_tput``, ``perf_tput_mix``, ``perf_hdr``,
``perf_rue``, ``perf_loss``, ``cut_link``, ``walk_nacks``, ``late_acks``,
``refused_rto``, ``drain``, ``unsync_repeat``, ``resend_wait``, ``dup_push``,
``release_retx``, ``rnr_push_floor``, ``tgt_timer_redelivery``,
``order_stale_rnr``, ``tgt_timer_refused``, ``tgt_timer_refused_rnr``,
``tgt_timer_two_runs``, ``tgt_timer_stress``, ``tgt_timer_runs``, ``tgt_timer_script``,
``tgt_timer_parked``, ``tgt_timer_at_expected``, ``tgt_timer_teardown``, ``tgt_timer_late_rnr``,
``tgt_timer_fill_parked``, ``nack_time_wrap``, ``nack_resource_wrap``, ``nack_stamp_alias``,
``retry_limit_rx``, ``oos_win_drop``,
``admit_refuse_stall``, ``enable_holds_requests``, ``reserve_stall``, ``cpl_hold_stall``,
``delay_sample_echo``, ``teardown_busy_cpl``, ``teardown_pull_cpl``, ``ordered_pullreq_ack``,
``fill``, ``unsync_fill``, ``unsync_walk_under_way``, ``ack_other_gen``, ``refusal_resend_lost``,
``wrr_shares``, ``parked_old_gen``, ``parked_old_gen_sweep``, ``parked_old_head``, ``parked_old_buffered``,
``tgt_timer_fresh``, ``teardown_blocked_query``). The ``fill`` flow takes its input from ``+FILL_KIND``
(``push_host_err``, ``pull_timeout``, ``push_cie`` or ``pdata_host_err``).
``+TRACE_CONN=n`` prints every packet of the pair whose A index is n (65535 for
all), for debugging a hang.

Cases whose subject is not congestion control set REG_RUE_CWND_MIN to one
packet. Long ULP stalls and retransmissions otherwise shrink the congestion
window to 1/64 packet, and the pacing gap of 64 round trips that follows is
correct but outlasts the watchdog.

Under Verilator (section 12) the same file list is built once per build, with
the build's define, and each case passes its plusargs to the model of its
build: ``verilator --binary --timing --assert --coverage-user -f dv/tb/tb.f
+define+HRM_BUILD_LARGE --top-module tb``, then ``obj_dir/Vtb $(grep -v
'^+define' CASE.args)``.

Besides the RTL lint, ``make lint`` runs ``sw/check_regs.py``, which compares
the register header and the package's register offsets, fields and codes with
the tables of the interface specification, section 12, and compiles the header
with the C compiler. A mismatch, an unread table row or a missing compiler fails
the target.

5 Cases
=======

5.1 Traffic and errors
----------------------

All cases below run on a lossless network with delay, jitter and stalls. Unless
a case says otherwise, traffic runs in both directions, connections are
ordered with probability one half, windows are the largest or random, payload
lengths run from 0 to MTU - 64 with the edges weighted, and push addresses take
every offset within a 4 KB page. The cases are listed below.

======================  ============================================================================
Case                    Covers
======================  ============================================================================
smoke                   A short mix on four connections.
smoke_4state            The same from the four-state start, for X checks on the outputs.
send_time_exact         The smoke mix with the send time checked to the cycle.
ack_flow_label          The smoke mix with the flow label checked on ACK and NACK packets too.
mix_unordered           Push and pull mix on unordered connections.
mix_ordered             Push and pull mix on ordered connections: delivery and completion order.
mix_seq_wrap            All sequence numbers start within 40 of the 24-bit wrap.
mix_time_wrap           The low 32 bits of ``ts_i`` wrap during traffic at both ends.
mix_lengths             Edge lengths (0, 1, a beat and either side of it, 4 KB, MTU - 64) at offsets
                        through every byte of a beat and across 4 KB, pull responses longer or
                        shorter than requested.
bad_requests            CPL_BAD_REQ for a wrong generation, a closed connection and an overlong
                        request, mixed with good traffic.
rnr_push                TRSP_RNR on pushes: NACK_RNR, resend, delivery again with a new handle.
rnr_pull                TRSP_RNR on pulls: local re-delivery with the same handle.
rnr_mixed_ordered       RNR on pushes and pulls of ordered connections: ordered-RNR rule, parked
                        pulls, expected RSN returning to the refused request.
cie                     TRSP_CIE on pushes (NACK_CIE, filling RESYNC) and pulls (error PULL_DATA).
host_read_err           SLVERR on push payload (CPL_HOST_ERR, fill) and on pull responses
                        (CPL_REMOTE_ERR 0x01), on ordered connections too, and EVT_HOST_READ.
pull_timeout            Target answers after REG_TXN_TIMEOUT: CPL_TIMEOUT, stale PULL_DATA
                        acknowledged and discarded, window not pinned.
tgt_timeout             Target answers after REG_TGT_TIMEOUT: CPL_REMOTE_ERR 0x02, stale answer,
                        release at once.
admit_refuse            Target request, pull payload, completion and release ready held low for long
                        bursts: admission refusals (NACK_RNR, NACK_RESOURCE) and the reserve.
nvme_target             Storage-target pattern: B's ULP holds its request ready low until its own
                        pull from A completes, with the largest windows so that the PULL_DATA finds
                        room behind the held pushes.
nvme_target_ordered     The same on ordered connections only.
nvme_target_pool        The same on 32 connections sharing the 64 descriptors of the sweep build.
ack_echo_req            Pulls only, answers held 3,000 cycles, so that B's ACKs acknowledge only
                        PULL_REQs: every ACK echoes a transmission that arrived (ECHO_STRICT), and
                        at least one ACK reaching A echoes a PULL_REQ in WIN_REQ.
cwnd_per_window         cwnd held at 4 packets by REG_RUE_CWND_MIN and REG_RUE_CWND_MAX, data_win
                        32, pushes and pulls both ways with slow answers: each data window is
                        bounded by cwnd on its own (CWND_CAP), more than 4 PULL_REQs are outstanding
                        at some time, and at one end pushes and pull data together exceed 4.
sec_err_last_beat       The third push of MTU - 64 bytes from A is rejected on its last beat in
                        mid-traffic: no ACK covers its PSN before a later copy arrives, the push is
                        delivered once and from that copy, ST_SEC_DROP counts it and one
                        EVT_SEC_ERR is queued.
pull_stall              REG_PULL_CAP of 4 and slow pull answers: the pull stream stalls, pushes
                        flow.
pull_stall_push_flow    One connection, REG_PULL_CAP of 4, pull answers held 3,000 cycles, pushes
                        capped at 16 open in a data window of 16 so that descriptors never reach
                        the reserve: no push waits more than 32 cycles at the port while the pull
                        stream stalls, the data window keeps moving, and most pushes are taken
                        while pulls stall (none fails the case).
pull_release_after_ack  Pulls only, ACKs coalesced up to 32 events or 8 us, release ready 70%: each
                        release comes once, after an ACK covering its PULL_DATA reached the target.
backpressure            Ready low about half the time on every port, including AXI4, AXI4-Lite and
                        both network directions.
======================  ============================================================================

5.2 Registers, reset and teardown
---------------------------------

The register, reset and teardown cases are listed below.

===========================  =================================================================================
Case                         Covers
===========================  =================================================================================
reg_rules                    A zero written to REG_RESERVE and REG_PULL_CAP reads back as POOL/8 and POOL/2,
                             a REG_CMD write without byte 0 starts nothing, command refusals at the write
                             (reasons 2 and 4) leave busy, done and op alone and queue EVT_CMD_ERR with
                             ARG0's connection, a TEARDOWN keeps the arguments captured at its start and
                             stays busy until its CPL_CLOSED record is taken, a SETUP of an open connection
                             ends with reason 3, 64 queued events read without the overflow bit, the 65th
                             event is dropped and flags the overflow in REG_IRQ_STATUS and REG_EVT_COUNT,
                             the flag outlasts the drain and a write without byte 0, IRQ bit 0 follows the
                             queue and bits 1 and 2 are cleared by writing one, then traffic.
reset_first                  Both ends, then A alone: register accesses presented from the cycle ``rst_ni``
                             rises are taken within 4 cycles, a command during init (reason 1, EVT_CMD_ERR
                             with ARG0's connection, irq within 2 cycles of its cause and of its enable), a
                             push, a pull and a packet presented from that cycle (CPL_BAD_REQ, dropped as
                             closed), readies low through init and high by the init bound, traffic
                             afterwards.
reset_alone                  A is reset alone while B holds open connections, then teardown at B, SETUP at
                             both with new generations, traffic again.
reset_mid                    A is reset alone with traffic in flight both ways: A's transactions never
                             complete, B's end by timeout or retry limit with one EVT_RETRY_LIMIT per
                             connection, releases still come once, then recovery as above.
reset_unsync                 A is reset alone with traffic in flight both ways. Once its packets have left
                             the network, each connection is queried at B. A connection whose receive side
                             B reports idle is set up again at A with ``unsync``, its transmit values taken
                             from the QUERY (REG_QUERY1 on ordered connections, A's next RSN otherwise).
                             B's requests that A had taken are delivered to A's ULP again, and B's
                             transactions complete normally, its pulls possibly with CPL_TIMEOUT. Every
                             other connection is torn down at B and set up afresh at both ends, and B's
                             transactions on it complete with CPL_CLOSED, CPL_TIMEOUT or CPL_RETRY_EXC
                             (section 13.4). A's lost transactions never complete. Until B's transactions
                             of the reset have finished, the push progress limit is raised by the pull
                             timeout, because B's ordered completions wait behind the pulls A lost and
                             their descriptors can bring the pool down to REG_RESERVE. The case fails
                             unless B had transactions open at the reset, at least one connection took
                             the unsynchronized path, and B received NACK_UNSYNC and sent a full RESYNC.
reset_unsync_refused         As reset_unsync in the large build, with B's ULP refusing every request of A
                             (TRSP_RNR, 300 us) in the cycles before the reset, so refused pushes and
                             parked pulls of ordered connections are outstanding at it. B must report
                             every ordered connection with a parked pull not idle, and at least one
                             connection must take the teardown path. The traffic after the restore
                             starts once the refusal delays are over, so that the refused pulls have been
                             delivered again or released. ``_small`` runs it in the small build.
reset_unsync_parked_small    As reset_unsync_refused in the small build, on one ordered connection: B's
                             ULP refuses a pull of A for 2 us and the push and pull behind it for 300 us,
                             and accepts the first pull when it is delivered again. At the reset the
                             lowest refused RSN has been delivered again while the pull behind the
                             refused push is still parked, and B must report the connection not idle.
teardown_busy                Teardown at both ends with traffic in flight and pulls held by the target ULP,
                             no descriptor left behind, reuse while old timer entries expire.
teardown_rnr_pull            A pull answered TRSP_RNR with a 20 us delay, then teardown at both ends while it
                             waits: B's free count returns to POOL by the end of the delay plus two ticks,
                             the pull is never delivered again, and the reused connection carries traffic.
reg_reset_values             Every register of the map at both ends: reset value, then its access type (a
                             read-write word takes ones only in its fields and reads back zero and its reset
                             value, a read-only word ignores a write, REG_IRQ_STATUS clears by writing one,
                             REG_CMD reads zero and starts nothing without byte 0, REG_RESERVE and
                             REG_PULL_CAP read the value in effect), the statistics read zero and ignore
                             writes, unlisted words (0x054 among them) answer SLVERR on both channels, and
                             after a reset of A alone A reads its reset values while B keeps its own.
stats_count                  Pushes and pulls on unordered connections with TRSP_RNR on 10% of answers, 3%
                             of packets duplicated by the link and 30% of the copies rejected, and eight
                             stray packets written to B (another generation, an unknown type, a wrong
                             length, an index out of range, a closed index, a window field that disagrees
                             with the type, a PSN beyond the push-data and the request window). Every
                             counter of section 12.7 matches the model at rest: duplicates from the
                             receiver's marks (cleared by TRSP_RNR on a push), window and stale drops from
                             the strays, one ST_RUE_EVT per ACK received, and zero RTO expiries, probes,
                             admission refusals and stale timer entries.
enable_holds_requests        With REG_CTRL.enable at 0 for 2,000 cycles, a waiting push and pull see
                             ini_push_ready_o and ini_pull_ready_o low throughout, and both complete with
                             CPL_OK once enable is 1 again (sections 11 and 12.3).
enable_holds_requests_small  The same in the small build.
reserve_stall                A's link to B is cut, REG_RESERVE is 5 and REG_PULL_CAP 10. The pull stream
                             stalls after exactly REG_PULL_CAP pulls, and the push stream after
                             POOL - REG_RESERVE - REG_PULL_CAP pushes with REG_STATUS.free at REG_RESERVE
                             (section 11).
reserve_stall_small          The same in the small build.
reserve_lowered              As reserve_stall with REG_RESERVE first 8, so admission holds its descriptors for
                             PULL_REQs, then written to 1. The push stream stalls after POOL - 1 - REG_PULL_CAP
                             pushes with REG_STATUS.free at 1 (section 11).
reserve_lowered_small        The same in the small build.
cpl_hold_stall_small         A pushes to B on one unordered connection of the small build while A's ULP holds
                             ini_cpl_ready low. The push stream stalls after POOL - REG_RESERVE pushes with
                             REG_STATUS.free at REG_RESERVE, not before, and every push completes once the
                             records are taken (section 11).
cpl_hold_ordered_small       The same on an ordered connection.
teardown_busy_cpl            TEARDOWN at A with three requests open toward a silent B and ini_cpl_ready low.
                             REG_CMD_STATUS.busy stays set for 3,000 cycles while a CPL_CLOSED record waits,
                             and clears with done and without error only after the ULP has taken every record
                             (sections 9.12 and 11).
teardown_busy_cpl_small      The same in the small build.
teardown_pull_cpl            TEARDOWN at A on an ordered connection while ini_pdata_ready is held low under the
                             payload of a pull and three pushes after it are open toward a silent B.
                             REG_CMD_STATUS.busy stays set for 3,000 cycles, and once the payload is taken it
                             clears with done and without error only after the ULP has taken the pull's CPL_OK
                             record and every CPL_CLOSED record (section 9.12).
teardown_pull_cpl_small      The same in the small build.
===========================  =================================================================================

5.3 Parameter sweep
-------------------

Each sweep case changes one parameter of the sweep build and runs a traffic mix
sized to stress it. They are listed below.

==================  ==================  ==========================================================
Case                Parameter           Traffic
==================  ==================  ==========================================================
sweep_conn          NUM_CONN 256        48 connections at random indices.
sweep_pool          POOL 256            16 connections, back-to-back requests.
sweep_data_win      DATA_WIN 256        Full windows, short pushes back to back.
sweep_req_win       REQ_WIN 128         Full windows, mostly pulls back to back.
sweep_dw256         DATA_W 256          Offsets through every byte of a beat.
sweep_dw512         DATA_W 512          The same.
sweep_dw1024        DATA_W 1,024        The same.
sweep_mtu           MTU 9,216           Payloads up to 9,152 bytes over three 4 KB pages.
sweep_mtu_min       MTU 128             Payloads up to 64 bytes, edge lengths.
==================  ==================  ==========================================================

5.4 Features on a lossless network
----------------------------------

The cases below reach loss recovery, EACK processing, resynchronization, CIE
records, the receive checks and acknowledgment, pacing and scheduling rules
without dropping a packet. In several of them the testbench plays one end and
writes that end's packets itself. They are listed below.

=========================  ====================================================================================
Case                       Covers
=========================  ====================================================================================
eack_complete              Unordered pushes, 5% of answers held 8,000 cycles: the pushes after a held one are
                           marked in EACK bitmaps and must complete within 2,000 cycles of that ACK (section
                           6.3), not when the base passes.
cie_record                 TRSP_CIE on half the pushes, answers after 300 to 600 cycles and REG_RTO_MIN of 1
                           us, below the round trip: spurious RTO resends reach the target after its CIE
                           answer and must each draw NACK_CIE from the record (section 9.4), completions stay
                           CPL_CIE.
unsync_resync              A's receive sides set up with ``unsync`` and unrelated receive values: B's first
                           packets draw NACK_UNSYNC, the full RESYNC synchronizes A, and all traffic completes
                           with both bases at rest (section 9.8). The case fails unless B received a
                           NACK_UNSYNC and sent a full RESYNC.
tlp_probe                  One connection, 30% of push answers held 12,000 cycles, REG_TLP of 4 us and an RTO
                           far away: probes are sent (ST_TLP), each the newest packet of its window with
                           ack_req (section 6.4).
dup_push                   One connection, two pushes that B's target ULP answers after 6,000 cycles, REG_TLP
                           0, REG_ACK_THR 255 and REG_ACK_DELAY 100 us, so B acknowledges only at once
                           (section 6.3). The testbench writes a copy of the first push onto B's receive
                           port while its answer is pending, and a copy of the second 500 cycles after its
                           acceptance. Each copy must draw an ACK within 100 cycles (sections 7.10 and
                           10). Neither copy is delivered again, and ST_DUP_DROP at B reads 2.
unsync_fill                The testbench plays A. B sends pushes p0 to p3 and pulls r0 and r1 on one unordered
                           connection, and an EACK with both bases at p0 and r0 marks p2 data-acknowledged and
                           p3 and r1 received. After a NACK_UNSYNC naming p0, the full RESYNC names p0, r0 and
                           the RSN of p0, p2 and r1 leave only as fills, and the others are sent again and
                           never filled (section 9.8).
unsync_fill_ordered        The same on an ordered connection, where r1 is not acknowledged by its receipt
                           because p0 and p1 precede it in RSN order, so it is sent again.
unsync_fill_small          The same in the small build.
unsync_walk_under_way      The testbench plays A. B sends 48 pushes of 1,984 bytes on one unordered connection,
                           and an EACK with the base at p0 marks p2 data-acknowledged. With B's TX held, an
                           RTO walk passes p2 and stops in the transmit path, and a NACK_UNSYNC naming p0
                           arrives while it is under way. Once TX opens, the full RESYNC names p0, p2 leaves
                           only as a fill and the others are never filled. A then acknowledges in PSN order
                           what arrives after the full RESYNC, and every push must be covered within 40,000
                           cycles and complete CPL_OK (sections 6.4 and 9.8). A probe of the sequencer
                           confirms that the NACK met a walk past the base of its window.
                           ``unsync_walk_under_way_small`` runs the same in the small build.
ack_other_gen              The testbench plays A. A NACK_CIE, an EACK, a BACK past B's three open pushes and a
                           NACK_UNSYNC, each of another generation, are dropped, each counted in ST_STALE_DROP
                           with one EVT_STALE_GEN, and draw no completion and no packet. The same BACK of the
                           connection's generation then completes the pushes
                           (sections 6.1, 7.9, 7.10 and 9.12).
ack_other_gen_small        The same in the small build.
delay_sample_echo          A fills a window of 8 pushes toward a silent B. Four BACKs 16 us apart each move the
                           base by one and echo the newest push, the first with a fabric delay above
                           REG_RUE_FABRIC. Its delay sample halves the fabric window, so at most one new push
                           leaves within 200 cycles of the first BACK and none later (sections 6.3 and 6.5).
ordered_pullreq_ack        Ordered connection with req_win 1, and REG_ACK_THR 255 and REG_ACK_DELAY 1 ms at B.
                           While B's ULP holds push p0, every ACK of B reports req_cum at the PULL_REQ r1
                           behind it, and a copy of r1 draws an ACK within 100 cycles. The acceptance of p0
                           draws within 100 cycles an ACK that acknowledges p0 and r1 (section 6.3).
ordered_pullreq_ack_small  The same in the small build.
oos_win_drop               The testbench plays A on an ordered connection and writes five pushes whose RSNs lie
                           after B's expected RSN, with no RNR block. Each counts in ST_WIN_DROP and none in
                           ST_ADMIT_REFUSE, and exactly one NACK_OOS names the expected RSN
                           (sections 7.10 and 9.5).
oos_win_drop_small         The same in the small build.
admit_refuse_stall         The testbench writes 300 packets back to back onto B's receive port, one PUSH_DATA
                           to seven PULL_REQs, while B's target request and pull payload readies stay low, so
                           admission refuses. With no ACK or NACK arriving, rx_tready_o falls only to keep
                           first beats two cycles apart (sections 9.6 and 11).
admit_refuse_stall_small   The same in the small build.
wrr_shares                 The testbench plays A. B queues 28 pushes of 1,984 bytes on each of two unordered
                           connections of weights 9 and 1 with TX held, then TX takes data 30% of the time.
                           While both are backlogged, any n picks hold from w x (floor(n / R) - 1) to
                           w x (ceil(n / R) + 1) packets of a connection of weight w, with R the sum of the
                           weights. The packets that can have been queued ahead of TX when it opened are left
                           out, and the shares are printed on a MEASURED line (section 6.5).
wrr_shares_small           The same in the small build with 128 pushes of 0 bytes on each connection.
=========================  ====================================================================================

5.5 Refusals
------------

The cases below check the refusal rules of sections 9.1 to 9.3, and the target
timer and stale answers around a refusal, on a lossless network. They are
listed below.

==========================  =============================================================================
Case                        Covers
==========================  =============================================================================
rnr_storage_window          Sweep build with DATA_WIN 256, DATA_W 1,024 and MTU 4,224. B's ULP answers
                            every push of one connection with TRSP_RNR (2 us) for 60,000 cycles while A
                            fills that connection's window of 256 pushes of 4 KB and B pulls 32 times 4
                            KB from A on it. The refused window is sent again at most data_win + the
                            refusal time over the delay times, B's pulls complete during the refusals,
                            and 4 KB pushes on three other connections keep at least 90% of the goodput
                            they reach alone. Each figure is printed on a MEASURED line. REG_RTO_MIN is
                            200 us, beyond the refusals, because an RTO that expires between the end of a
                            delay and the next NACK may send the window again.
refusal_no_congestion       B's target ULP is held for 40,000 cycles (about 50 round trips) while A
                            pushes 48 times 1 KB and B pulls 80 times 1 KB from A on the same
                            connection, one request every 500 to 600 cycles, so that pull data and its
                            ACKs flow throughout. REG_NACK_IVL is below REG_RNR_MIN, so every refused
                            resend draws a NACK. Delay targets far above the delays, REG_RUE_AI 0 and
                            REG_RUE_REPATH 1 make any congestion signal visible: no packet is sent again
                            that the refusal rules do not explain, the flow label never changes on TUSER,
                            each pull of B taken 5,000 cycles before the hold ends has completed by then,
                            ST_RTO and ST_TLP stay zero, and afterwards, with B's target ULP held for
                            half of REG_TLP, a full window of 16 pushes is outstanding at once, so cwnd
                            was not decreased.
rnr_push_floor              B's ULP answers one push TRSP_RNR with delay_us 0, 1 and 2, then accepts it.
                            Each NACK_RNR carries max(1,000 x delay_us, REG_RNR_MIN) ns with
                            REG_RNR_MIN 2.5 us, and the push is delivered four times and completes with
                            CPL_OK (section 9.1).
rnr_push_floor_small        The same in the small build.
tgt_timer_redelivery        B's ULP answers a pull TRSP_RNR (2 us), and B's target request ready is then
                            held low for 12,000 cycles while three pushes queue ahead of the pull
                            delivered again, which the ULP holds. The target timer (REG_TGT_TIMEOUT 5 us)
                            runs from that second presentation, so its one error PULL_DATA leaves no
                            earlier than the timeout after it, and the pull completes with CPL_REMOTE_ERR
                            (section 9.10).
tgt_timer_redelivery_small  The same in the small build.
order_stale_rnr             Ordered pull r and push r + 1 from A. B's ULP holds r past REG_TGT_TIMEOUT
                            and then answers r and r + 1 with TRSP_RNR. The answer to r is stale and
                            dropped, so r is delivered once and completes with CPL_REMOTE_ERR, while
                            r + 1 draws a NACK_RNR, is delivered again and completes with CPL_OK
                            (sections 5.1 and 9.3).
order_stale_rnr_small       The same in the small build.
tgt_timer_refused           Large build. Ordered push r, pull r + 1 and push r + 2 from A, all three
                            presented at B. B's ULP answers r TRSP_RNR (1 us), holds r + 1 past
                            REG_TGT_TIMEOUT (4 us) until its error PULL_DATA has reached A, then answers
                            r + 1 TRSP_ACCEPT (stale) and r + 2 TRSP_RNR. The link drops A's copies of r
                            until that answer. Once r is accepted again the expected RSN must pass r + 1,
                            which the block answered itself, and r + 2 sent again must be delivered:
                            QUERY1 at B reads r + 3 within 20,000 cycles of the second delivery of r, and
                            r and r + 2 complete with CPL_OK and r + 1 with CPL_REMOTE_ERR (sections 5.4,
                            9.3 and 9.10). REG_RTO_MIN and REG_TLP are 100 us.
tgt_timer_refused_small     The same in the small build.
tgt_timer_refused_rnr       tgt_timer_refused with r + 1 answered TRSP_RNR late. Its variant
                            tgt_timer_refused_rnr_small runs in the small build.
tgt_timer_two_runs          Large build. Ordered push r, pull r + 1, push r + 2, pull r + 3 and push
                            r + 4 from A, all five presented at B. B's ULP answers r TRSP_RNR (1 us)
                            and holds both pulls past REG_TGT_TIMEOUT (4 us) until both error PULL_DATA
                            have reached A. It then answers each pull TRSP_ACCEPT (stale), and r + 2 and
                            r + 4 TRSP_RNR. The link drops A's copies of r until those answers. The two
                            timed-out RSNs are separated by a refused push and cannot form one run of
                            fills. QUERY1 at B must read r + 5 within 20,000 cycles of the second
                            delivery of r, r + 2 and r + 4 must be delivered again, the pushes must
                            complete with CPL_OK and the pulls with CPL_REMOTE_ERR (sections 9.3 and
                            9.10). Its variant tgt_timer_two_runs_small runs in the small build.
tgt_timer_stress_s1         Random stress of the target timer beside refusals (flow tgt_timer_stress),
                            large build. Eight pairs, 75% of them ordered, carry 150 pushes and pulls of
                            up to 2 KB from each end. The target ULPs answer in delivery order on ordered
                            pairs, pushes after up to 200 cycles and pulls after up to 2,600 cycles
                            against a REG_TGT_TIMEOUT of 4 us (2,133 cycles), and 8% of the pulls at
                            twice the timeout, so their answers are stale. They answer 15% of the
                            requests TRSP_RNR with 0 to 2 us, and put off a refusal of a pull that would
                            fall between 300 cycles before its timer expires and two timer ticks plus 512
                            cycles after, past that span (interface section 5.4). Beside the model's
                            checks of every completion, delivery and ordered RSN, no connection may send
                            NACK_OOS at less than REG_OOS_IVL from its last one (less two ticks and the
                            wire time of two MTU packets), at most three NACK_OOS may name one expected
                            RSN, and a run with transactions open and no completion for 60,000 cycles
                            fails at once. The case must see two ordered pulls answered by the timer that
                            the refusal of an earlier RSN bound by the ordered-RNR rule, before or after
                            the timer fired, a stale answer, and refused pushes and pulls.
tgt_timer_stress_s2         The same with another seed.
tgt_timer_stress_small_s1   The same in the small build. tgt_timer_stress_small_s2 runs it with another
                            seed.
tgt_timer_stress_unordered  tgt_timer_stress_s1 with unordered pairs alone and another seed.
tgt_timer_fill_stress_s1    The flow of tgt_timer_stress_s1 in the sweep build with ordered pairs alone,
                            two pairs and 300 pushes and pulls from each end. One push in ten reads its
                            payload with a host-read error, the ULPs answer pulls 800 to 1,000 cycles
                            after their delivery and 8% of them at twice REG_TGT_TIMEOUT (6 us), and
                            refuse a third of the requests with 0 to 2 us. Every transaction must
                            complete. tgt_timer_fill_stress_s2 runs it with another seed.
tgt_timer_fill_stress_s3    The same mix on eight pairs with 150 requests from each end.
                            tgt_timer_fill_stress_s4 runs it with another seed.
tgt_timer_three_runs        tgt_timer_two_runs with three timed-out pulls (flow tgt_timer_runs): push r,
                            pulls r + 1, r + 3 and r + 5, and pushes r + 2, r + 4 and r + 6 between and
                            after them. QUERY1 at B must read r + 7, and B must send no NACK_OOS from the
                            NACK_RNR of r until r + 6 is delivered again, because the connection is in
                            its RNR block then (section 9.3). Its variant tgt_timer_three_runs_small runs
                            in the small build.
tgt_timer_refuse_after      tgt_timer_refused (flow tgt_timer_runs) with r held at B's ULP as well until
                            the target timer has answered the pull, so the pull times out while no
                            request is refused and r is refused after it.
tgt_timer_refuse_after_two  The same with the two timed-out pulls of tgt_timer_two_runs.
tgt_timer_prior_run         Scripted answers (flow tgt_timer_script). Ordered push r, pull r + 1, push r
                            + 2, push r + 3, pull r + 4 and push r + 5 from A, all held at B's ULP until
                            the target timer has answered both pulls. The ULP then accepts r and r + 2,
                            answers both pulls late (stale) and refuses r + 3 (1 us) and r + 5. When the
                            pulls time out no request is refused, and the first pull fills the one
                            recorded run. Once r + 3 is accepted again the expected RSN must pass r + 4,
                            r + 5 must be delivered again and QUERY1 at B must read r + 6 within 20,000
                            cycles of the last answer (sections 9.3 and 9.7). Its variant
                            tgt_timer_prior_run_small runs in the small build.
tgt_timer_parked            Ordered pull r, pull r + 1 and push r + 2 from A. B's ULP refuses r for 8 us,
                            which parks it at the target beyond REG_TGT_TIMEOUT, holds r + 1 until the
                            target timer has answered it, then accepts r + 1 (stale) and refuses r + 2 by
                            the ordered-RNR rule. The expected RSN must pass r + 1 once r comes back, and
                            r + 2 must be delivered again within 20,000 cycles of the later of the second
                            delivery of r and the refusal of r + 2 (sections 9.2, 9.3 and 9.10). Its
                            variant tgt_timer_parked_small runs in the small build.
tgt_timer_parked_back       tgt_timer_parked with r refused for 1 us, so r comes back while r + 1 is
                            still at the ULP. r then waits behind r + 1 at the ULP and may be answered by
                            its own timer.
tgt_timer_expected          Ordered push r, pull r + 1 and push r + 2 from A, all refused by B's ULP (r
                            for 1 us, the others by the ordered-RNR rule). r comes back and the parked r
                            + 1 is delivered again, then r is refused once more and comes back again,
                            which returns the expected RSN to r + 1 while r + 1 is at the ULP and the
                            block still holds r + 2. QUERY1 at B must read r + 1 before the target timer
                            answers r + 1, r + 2 or r + 3 after it, and r + 3 within 20,000 cycles of the
                            error PULL_DATA, once r + 2 is delivered again (section 9.3). The ULP's late
                            TRSP_RNR for r + 1 is stale. Its variant tgt_timer_expected_small runs in the
                            small build.
tgt_timer_teardown          The stimulus of tgt_timer_two_runs, torn down at both ends after the late
                            answers while A's copies of r are still dropped, so B still holds the timed-
                            out pulls as passed or recorded. The pulls complete with CPL_REMOTE_ERR and
                            the pushes with CPL_CLOSED, each exactly once. Every resource returns to its
                            reset level, stale timer entries included (REG_TXN_TIMEOUT 50 us, REG_RTO_MAX
                            100 us), and the pair set up again carries 40 requests from each end
                            (sections 9.10 and 9.12).
tgt_timer_teardown_held     The same, torn down while both timed-out pulls are still at B's ULP, which
                            answers them after the teardown.
tgt_timer_late_rnr_before   Ordered pull r and push r + 1 from A. B's ULP answers r TRSP_RNR 300 cycles
                            before REG_TGT_TIMEOUT after its presentation. The refusal binds: no error
                            PULL_DATA leaves, r is delivered again and completes with CPL_OK, and r + 1
                            is refused by the ordered-RNR rule, sent again and completes with CPL_OK
                            (sections 5.4 and 9.10).
tgt_timer_late_rnr_after    The same with the TRSP_RNR given 300 cycles after REG_TGT_TIMEOUT plus two
                            timer ticks and 512 cycles. The refusal is stale and binds nothing: exactly
                            one error PULL_DATA leaves, r completes with CPL_REMOTE_ERR after one
                            delivery, and r + 1 is accepted at its first delivery with no NACK. A refusal
                            between the two times is not run, because section 5.4 forbids it.
tgt_timer_fill_parked       Ordered pull r, push r + 1, pulls r + 2 and r + 3 from A. The push reads its
                            payload with a host-read error, and r + 2 is issued once the fill of r + 1
                            has left A, so B admits the fill behind r while r waits at its ULP. The ULP
                            answers r TRSP_RNR (1 us) and r + 2 and r + 3 by the ordered-RNR rule,
                            accepts r when it comes back, which leaves the settled RSN at the fill, and
                            holds r + 2 after its second delivery past REG_TGT_TIMEOUT (4 us). 200 cycles
                            after the error PULL_DATA it answers r + 2 TRSP_ACCEPT (stale). r + 3 must be
                            delivered again within 20,000 cycles of the error PULL_DATA, QUERY1 at B must
                            read r + 4 once r + 3 is answered, and four later pushes and pulls must each
                            be delivered once. r and r + 3 complete with CPL_OK, the push with
                            CPL_HOST_ERR and r + 2 with CPL_REMOTE_ERR (sections 9.3, 9.7 and 9.10). Its
                            variant tgt_timer_fill_parked_small runs in the small build.
==========================  =============================================================================

5.6 Loss recovery
-----------------

The cases below need packet loss, a late packet or a cut link. Those up to
lossy_cwnd were written ahead of the loss-recovery features. They are listed
below.

=========================  ===========================================================================
Case                       Covers
=========================  ===========================================================================
lost_rnr_rto               The first two NACK_RNR from B are dropped while A's RTO (4 us) is shorter
                           than the RNR delay (20 us): a push is accepted by the target ULP at most
                           once, and the refused windows are not sent again during their delay. The
                           case fails unless both NACKs were dropped, A counted an RTO expiry, and
                           each push named by a dropped NACK was sent again before any later
                           NACK_RNR for it arrived, delivered again and completed with CPL_OK.
spurious_retx_karn         cwnd held at 1/2 packet, so the pacing gap follows the round-trip
                           estimate. The ACK of one push is held 20,000 cycles, the RTO sends the push
                           again, and the late ACK arrives after the duplicate's: the next pacing gap
                           stays within four times the gap before plus 2,000 cycles, so the late ACK
                           gave no delay sample. The case fails unless the held ACK acknowledges the
                           push and echoes its first transmission, and the second copy left before
                           the held ACK arrived.
teardown_reuse_inflight    teardown_busy with a link delay of 8,000 cycles, and the connections are
                           set up again as soon as the teardown has finished, with packets of the old
                           generation still on the links. Each packet of the old generation, BACK,
                           EACK and NACK included, that reaches a connection set up again queues one
                           EVT_STALE_GEN (section 7.10), and the case fails unless at least one did.
                           REG_RTO_MIN is 60 us and REG_TLP 50 us, above the round trip of about
                           35 us.
eack_wrap                  Sequence numbers within 40 of the wrap and 10% of push answers held 3,000
                           cycles: at least one EACK sets a data_ack, req_rx or pdata_ack bit for a
                           PSN past the wrap, counted from the base of that bitmap, and each push
                           completes within 2,000 cycles of the ACK that acknowledged it.
lossy_unordered            Pushes and pulls on unordered connections with 1% drop, 0.5% duplication,
                           1% reordering, jitter, 0.2% rejection by the security engine and stalls
                           on the link, with ULP, completion and host-memory backpressure.
lossy_ordered              The same on ordered connections.
lossy_mix_s1               Small build, seed 1101. Pushes and pulls on eight connections, half of
                           them ordered, with the drop, duplication, reordering, rejection and
                           stalls of lossy_unordered, 0.5% of packets held back up to 3,000 cycles,
                           and the second packet of every class dropped on each link. Both receive
                           sides start unsynchronized, 5% of answers are TRSP_RNR and 3% TRSP_CIE,
                           2% of push payloads fail their host read, and the target request and
                           pull payload readies are low 30% of the time in bursts of up to 600
                           cycles, with read latency of 50 to 400 cycles. The case fails unless a
                           packet of every class was dropped on both links and both ends sent a full
                           RESYNC. RX_STALL_LIMIT is 100,000 cycles.
lossy_mix_s2               The same in the large build, seed 2202, with half of the requests pulls
                           and the first packet of every class dropped on each link, because B
                           can send a single NACK_CIE.
lossy_mix_s3               The same as lossy_mix_s1 in the sweep build, seed 3303.
lossy_mix_s4               The same as lossy_mix_s1 at seed 4141, with the first packet of every
                           class dropped, the third duplicated and reordered and the fourth held
                           back, or the next one that can be. Both target ULPs hold their request
                           ready low from cycle 40,000 for 20,000 cycles, so the target class
                           buffers fill and each end refuses pulls with NACK_RESOURCE. The bursts
                           of up to 600 cycles never fill them, and at this seed no PULL_REQ from A
                           arrives in one of B's RNR blocks. The case also fails unless every class
                           was duplicated, reordered and delayed on one of the links.
lossy_mix_s5               lossy_mix_s4 in the large build, seed 5252, with the target request
                           ready low half of the time in bursts of up to 1,500 cycles, so that
                           NACK_RESOURCE is sent often enough in both directions, and the second
                           packet of every class held back, because a link can carry as few as
                           three NACK_RESOURCE.
lossy_mix_s6               lossy_mix_s4 at seed 6363.
lossy_cwnd                 Sweep build, seed 4404, the traffic and network of lossy_mix_s3 without
                           resynchronization or host-read errors, data_win 32 and cwnd held at 8
                           packets by REG_RUE_CWND_MIN and REG_RUE_CWND_MAX: each data window is
                           bounded by cwnd on its own under loss (CWND_CAP), and the case fails unless
                           a new packet took the last place of cwnd.
fill_push_host_err         One unordered connection, the link from B cut, and A's push fails its host
                           read, so its PSN leaves as a filling RESYNC. Through five RTO expiries
                           (REG_RTO_MIN 3 us, REG_TLP 2 us) every later send of the PSN is the fill
                           with the push's RSN and reads no host memory, and the fill is acknowledged
                           once the link is restored (sections 9.7, 9.9 and 10).
fill_push_host_err_small   The same in the small build.
fill_pull_timeout          The same for a PULL_REQ whose REG_TXN_TIMEOUT (2 us) fires while the link
                           to B is cut. The request PSN leaves only as its fill, and the pull is never
                           delivered after its CPL_TIMEOUT (sections 9.7 and 9.10).
fill_pull_timeout_small    The same in the small build.
fill_pull_unsent           One unordered connection with req_win 4 and the link to B cut. A pulls
                           six times, so the last two wait for the window and complete with
                           CPL_TIMEOUT (2 us) before their PULL_REQs can be taken. Once the link is
                           restored, neither is sent as a PULL_REQ or delivered at B, each leaves as
                           its fill, and ST_RETX counts these fills (sections 9.7, 9.10 and 12.7).
fill_pull_unsent_small     The same in the small build.
fill_pull_unsent_ordered   The same on an ordered connection, whose pulls wait on the push queue.
fill_push_cie              The same for a push answered TRSP_CIE, with the link to B cut once the push
                           has been delivered (sections 9.4 and 9.7).
fill_push_cie_small        The same in the small build.
fill_pdata_host_err        The same for a pull from B whose response fails its host read at A, with
                           the link from B cut once the pull has been delivered at A. The pull-data
                           PSN leaves only as the error PULL_DATA (kind 0, code 1, no payload), and
                           the response buffer is not read again (section 9.9).
fill_pdata_host_err_small  The same in the small build.
refusal_resend_lost        The testbench plays A and pulls twice from B. It refuses B's first
                           PULL_DATA with NACK_RNR and acknowledges it once sent again, and loses the
                           copy of the second PULL_DATA that this sends. While A acknowledges B's
                           pushes every 700 ns with the pull-data base held below that copy, it must
                           leave again within REG_RTO_MAX + REG_TLP + 4 us, which is printed on a
                           MEASURED line (section 9.1).
refusal_resend_lost_small  The same in the small build.
retry_limit_rx             A's push and pull are never acknowledged (link to B cut,
                           REG_RETRY_LIMIT 2). At the retry limit both sides of A's connection read
                           CONN_ERROR, and a PUSH_DATA written to A then counts once in ST_STALE_DROP,
                           is not delivered and draws no packet (sections 7.10 and 9.11).
retry_limit_rx_small       The same in the small build.
=========================  ===========================================================================

In every case of this section up to lossy_cwnd the scoreboard checks each
outcome against the reference model, every transaction completes exactly once,
the wire monitor checks that no new packet lies beyond its request or data
window, and the data windows must keep moving while pull requests stall
(section 3).
lossy_ordered and lossy_mix_s1 to lossy_mix_s6 also check the RSN order of the
resends of ordered connections (RSN_WALK, section 3.1). Each of them fails
unless one walk resent packets of both the request and the push-data window of
an ordered connection.

5.7 Resend walks, teardown and release
--------------------------------------

The cases below load the whole-window resends, the retry limit and teardown of
busy connections. Each ends with the reclamation check of section 3.2, which
the drain cases make at B alone because A is never set up there. They are
listed below.

==================  ================================================================================
Case                Covers
==================  ================================================================================
cut_link            Sweep build with POOL 4,096, DATA_W 1,024 and MTU 4,224, 64 connections, half
                    of them ordered, data_win 8, A pushes three windows of 4 KB on each. Once a third are delivered both links lose every
                    packet until A has counted three RTO expiries per connection (REG_RTO_MIN 10
                    us, below the retry limit of 8), then the links are restored. Every
                    transaction completes once with CPL_OK, and the resends during the cut keep
                    PSN and RSN order (section 3.1). Each walk that starts again must have sent
                    every packet of its window that was outstanding and not data-acknowledged.
                    The case fails unless half of the windows were full during the cut and one
                    window was sent again at least twice.
cut_link_mixed      cut_link with eight pulls of 4 KB from A on each pair besides the pushes, so
                    the walks of an ordered connection resend its request and push-data windows
                    together, and their resends must leave in RSN order across the two windows
                    (section 3.1). The case fails unless an ordered pair resent both windows
                    during the cut.
cut_link_retry      cut_link with REG_RETRY_LIMIT 2 and the links cut until every transaction of A
                    has completed. Each one open at the cut completes with CPL_RETRY_EXC and each
                    connection queues exactly one EVT_RETRY_LIMIT. Teardown at both ends, the
                    reclamation check, SETUP again and traffic follow.
walk_nacks          Small build, four ordered connections, data_win 32, 4 KB pushes from A. The
                    second push of the first connection is dropped twice, so the go-back walk after
                    NACK_OOS draws another NACK_OOS (REG_OOS_IVL 1 us). After teardown, B's receive
                    sides are set up unsynchronized and A pushes a window of pushes without payload
                    (UNSYNC_LEN 0) on each connection. All of them are on the link when the first
                    NACK_UNSYNC reaches A, so the later ones draw NACK_UNSYNC while A answers the
                    first. With 4 KB pushes the packets already taken by the transmit path keep A's
                    first resend about 5,000 cycles behind that NACK, while the full RESYNC ends the
                    NACK_UNSYNC about one round trip after it. The case fails unless a NACK_OOS and
                    a NACK_UNSYNC each reached A within 500 cycles before or after one of A's
                    resends on that connection.
unsync_repeat       Two connections, one ordered, 12 pushes of 512 bytes from A on each. B's
                    receive sides start unsynchronized and the link loses every full RESYNC from
                    A, so B answers the pushes and then the resends of A's first walk with
                    NACK_UNSYNC. REG_OOS_IVL is 20 us, REG_TLP 0 and REG_RTO_MIN 100 us, so only
                    the NACKs start walks. From the first NACK_UNSYNC until the first one after
                    the interval, every push is sent again exactly once and in PSN order. 500
                    cycles after the interval one more push per pair draws a NACK_UNSYNC, whose
                    full RESYNC is let through, and each push, the new one included, must be
                    sent again within the interval after it. Every transaction completes once
                    with CPL_OK. The case fails unless A counted no RTO expiry, a full RESYNC
                    was lost, and a NACK_UNSYNC reached A after the first walk had ended and
                    within the interval.
release_retx        Eight connections, one at a time: B pulls 1,536 bytes from A while the link
                    holds every ACK from B, so A's probe (REG_TLP 2 us) sends the PULL_DATA again
                    and rereads it with host reads of 500 to 533 cycles. The held ACKs are let
                    through from 200 cycles before the probe is due, 100 cycles later on each
                    connection, so that some reach A while the resend reads. The release must
                    wait for that read (section 10), which the host memory checks, because a read
                    of a response buffer after its release was taken is an error. The case fails
                    unless a PULL_DATA was sent again after the ACK covering it reached A.
late_acks           Small build, two connections, data_win 32, 4 KB pushes from A while the link
                    holds every ACK from B. 1,500 cycles after A's RTO has started sending the first
                    window again, the held ACKs are let through and move the bases past the resends,
                    and two more windows per connection take the freed descriptors. No PSN is sent
                    again later than BASE_RESEND_SLACK cycles after the ACK that moved the base past
                    it. That knob holds the bound of the interface specification (section 10) for 4
                    KB payloads and host reads of up to 60 cycles. The case fails unless an ACK
                    moved a base past a resend that left within 500 cycles before it.
refused_rto         Small build, one connection, data_win 32. B's ULP refuses every push for
                    60,000 cycles with a delay of 40 us, while A sends a window of 4 KB pushes and
                    B pulls 16 times 4 KB on the same connection. The first push is dropped twice,
                    so only the RTO (10 us) can send it again. No packet from the kept one on
                    leaves again before the refusal delay ends (section 3.1), and B's pulls
                    complete during the refusals. The case fails unless A counted an RTO expiry
                    and the first push left at least three times during the refusals.
drain_teardown      Sweep build with NUM_CONN 128, POOL 4,096 and DATA_W 1,024, which keeps the
                    init sweep short. B holds 3,000 zero-length pushes on one connection, a window of
                    them sent to a silent A and the rest queued, and the injector plays A and
                    answers 1,000 pushes of B on 64 other connections with BACKs back to back,
                    followed by seven copies of them, which change nothing but keep the stream
                    going. 400 cycles into that stream the busy connection is torn down at B. With a
                    BACK waiting, ``rx_tready_o`` of B is low for at most 64 cycles at a time.
                    The busy connection's transactions complete with CPL_CLOSED, the others with
                    CPL_OK. The case fails unless the first of the busy connection's records was
                    presented while the stream ran.
drain_retry         drain_teardown with the busy connection reaching its retry limit (REG_RETRY_LIMIT
                    1, REG_RTO_MIN 20 us) instead: the stream starts 1,000 cycles before its
                    second expiry is due, its transactions complete with CPL_RETRY_EXC and it
                    queues one EVT_RETRY_LIMIT.
teardown_in_flight  teardown_busy with 2% drop on both links, REG_RTO_MIN of 5 us, ordered and
                    unordered connections, 20% of answers TRSP_CIE and answers held up to 3,000
                    cycles. The teardown waits for a cycle in which a packet was sent again within
                    the last 200 cycles, a push answered with TRSP_CIE has not completed, and a
                    pull waits at a target ULP. The reclamation check runs before the connections
                    are set up again and at the end.
==================  ================================================================================

5.8 RSN order of resends
------------------------

The cases below provoke one situation each on a single ordered connection, on
which A pushes and pulls 4 KB in turn, each request accepted before the next is
presented. RSN_WALK and REST_ONCE are set, so the wire monitor judges the RSN
order of every resend of the push-data and request windows and that the rest of
a refused window is not sent twice (section 3.1), and every transaction must
complete once as the reference model predicts. QUEUED_FIRST is on, so a kept
packet or a fill that fell due before the NACK of a walk reached A, or before the
first resend of a walk opened by a base left A, is not judged against that
walk's resends, and no kept packet or fill is judged against a resend that A may
have taken for sending before it fell due. The fill queued when it fell due may
leave behind an earlier copy of its PSN that left as the fill, and such a later
copy is judged as section 3.1 states. Each case fails unless its situation was
provoked.
A case name ending in _small runs the same in the small build, in which the
walks take four times as long on the wire. The cases are listed below.

======================================  ======================================================================
Case                                    Covers
======================================  ======================================================================
rsn_order_refused_walk                  24 requests, a push first. The first PULL_REQ is lost once, so the
                                        push after it draws NACK_OOS and both windows are walked. B's ULP
                                        answers the pushes delivered in the next 4,000 cycles with TRSP_RNR
                                        (10 us), which refuses the push-data window while the request walk
                                        runs (sections 9.1 and 9.5). The case fails unless a NACK_OOS and a
                                        push-data refusal reached A and a request resend was judged while the
                                        push-data window was refused.
rsn_order_refused_walk_small            The same in the small build.
rsn_order_rto_kept                      A push and 11 pulls, the first copy of every PULL_REQ lost. B's ULP
                                        answers the push with TRSP_RNR (20 us), and the RTO (REG_RTO_MIN 4 us,
                                        REG_TLP 0) expires while the kept push waits out its delay, so the
                                        request walk must wait for it (section 9.1). The case fails unless an
                                        RTO expiry came before the kept push left again.
rsn_order_rto_kept_small                The same in the small build.
rsn_order_both_refused                  A push, and 11 pulls issued once B's ULP has answered the push with
                                        TRSP_RNR (20 us). The pulls arrive in the RNR block and draw
                                        NACK_RESOURCE with REG_RNR_MIN 1 us, so the kept PULL_REQ must not
                                        leave before the kept push (section 9.1). The case fails unless a kept
                                        packet left while the other window was refused.
rsn_order_both_refused_small            The same in the small build.
rsn_order_fill_walk                     24 requests. The first PULL_REQ is lost until its pull times out
                                        (REG_TXN_TIMEOUT 30 us), so its filling RESYNC leaves while the walks
                                        after NACK_OOS (REG_OOS_IVL 1 us) repeat (sections 9.5 and 9.10). The
                                        case fails unless a fill of the request window left and a walk resent
                                        both windows.
rsn_order_fill_walk_small               The same in the small build.
rsn_order_fill_host                     24 requests. The first PULL_REQ is lost once, and the seventh request,
                                        a push, reads its payload with a host-read error, so its filling
                                        RESYNC meets the walks after NACK_OOS (section 9.9). The case fails
                                        unless a fill of the push-data window left and a walk resent both
                                        windows.
rsn_order_fill_host_small               The same in the small build.
rsn_order_kept_lost                     12 requests. The first push is answered with TRSP_RNR (4 us) and the
                                        link loses its kept copy, while the requests after it are refused in
                                        the RNR block. The lost copy is recovered by the probe or the RTO
                                        (section 6.4). The case fails unless the kept copy was lost while the
                                        request window was refused.
rsn_order_kept_lost_small               The same in the small build.
rsn_order_kept_again                    A pull, then pushes and pulls in turn, issued once B's ULP has answered
                                        the pull with TRSP_RNR (20 us). They arrive in the RNR block and draw
                                        refusals of REG_RNR_MIN (4 us) in both windows throughout the delay,
                                        so each kept packet is refused again while the other window is refused
                                        (sections 9.1 and 9.3). The kept push has the earlier RSN. The case
                                        fails unless each window was refused twice and two kept packets left
                                        while the other window was refused.
rsn_order_kept_again_small              The same in the small build.
rsn_order_kept_again_pull               The same with two pulls first, so the kept PULL_REQ has the earlier
                                        RSN.
rsn_order_kept_again_pull_small         The same in the small build.
rsn_order_kept_again_short              rsn_order_kept_again with REG_RNR_MIN 1 us, so each delay ends within
                                        the backlog bound of the other window's NACK and a kept packet is
                                        judged only by the end of its own delay (section 3.1).
rsn_order_kept_again_short_small        The same in the small build.
rsn_order_kept_again_pull_short         rsn_order_kept_again_pull with REG_RNR_MIN 1 us.
rsn_order_kept_again_pull_short_small   The same in the small build.
rsn_order_rto_wait                      A push, two pulls, a push answered with TRSP_RNR (20 us), then pulls
                                        and pushes in turn whose first copies are lost. B's ACKs are held
                                        until the kept push has left again, so the RTO walk (REG_TLP 0,
                                        REG_RTO_MIN 4 us) resends the requests before the refused push, waits
                                        at it through further expiries and goes on after it (sections 6.4 and
                                        9.1). REG_RETRY_LIMIT is 2, so an expiry during the wait that counted
                                        as a retry would end the connection. The case fails if a PSN left
                                        twice before the kept push, and unless an RTO expiry came first and
                                        the walk went on after the kept push.
rsn_order_rto_wait_small                The same in the small build.
rsn_order_unsync_refused                The same requests and losses, with a NACK_UNSYNC injected towards A
                                        once the push-data window is refused and no RTO (REG_RTO_MIN 50 us).
                                        The walks restart at the bases and wait at the kept push (section
                                        9.8). The case fails unless A sent a full RESYNC and the walk went on
                                        after the kept push.
rsn_order_unsync_refused_small          The same in the small build.
rsn_order_fill_both                     rsn_order_fill_walk, and the seventh request, a push, reads its
                                        payload with a host-read error, so fills of both windows meet the
                                        walks after NACK_OOS (sections 9.7, 9.9 and 9.10). The case fails
                                        unless fills of both windows left and a walk resent both windows.
rsn_order_fill_both_small               The same in the small build.
rsn_order_kept_rest                     Seven requests, pushes and pulls in turn, whose first copies are all
                                        lost, with REG_TLP 0 and REG_RTO_MIN 400 us. Once all have left, a
                                        NACK_RNR for the second push (3,000 ns) and then a NACK_OOS at the
                                        first RSN are injected towards A, and B's ACKs are held until the kept
                                        push sent again reaches B. No exception of interface section 6.4
                                        applies, so the first copies after the NACK_OOS must leave in RSN
                                        order, the rest of the push-data window among the pulls (sections 6.4
                                        and 9.1). The case fails unless the kept push waited out its delay and
                                        every request was sent again after the NACK_OOS.
rsn_order_kept_rest_small               The same in the small build.
======================================  ======================================================================

The kept_again, rto_wait, unsync_refused and fill_both cases also set
RSN_STEPS (section 3.1), so the rest of a refused window is judged by the
stricter rule as well.

The check sees the wire alone. The ports show neither which end of a refusal
delay queued a copy of a kept packet nor when the scheduler took that copy, so
a kept copy taken after the other window's NACK is passed while an earlier end
of its own delay lies within the backlog bound of interface section 10. An end
whose copy never left likewise lets a later copy of the same kept packet pass
for up to that bound. A walk that leaves out of RSN order is still reported,
and so is a kept packet that leaves ahead of the other window's kept packet
with an earlier RSN later than the bound after that window's NACK, or when no
end of its own delay that could have queued it came before that NACK (section
13.3).

5.9 Parked pulls across teardown
--------------------------------

The cases below run on one ordered connection of a lossless network. They
check the parked pulls of B's target when the connection is torn down and set
up again, and the first target-timer answer after a SETUP. An answer to a
request of a torn-down generation is stale (interface section 5.1), so where a
case says so B's ULP answers the new generation ahead of such a request.
REG_NACK_IVL is 200 ns in the parked_old cases, so that every copy of a refused
request that arrives in the RNR block draws its NACK and no RTO is needed. Each large-build case below has a
variant with the suffix _small that runs in the small build. Every case ends
with the reclamation check of section 3.2. The cases are listed below.

=============================  ===============================================================================
Case                           Covers
=============================  ===============================================================================
parked_old_gen                 Old pulls r, r + 1 and r + 2 from A, all presented at B. B's ULP refuses r for
                               20 us and holds the others, and both ends tear the pair down. The ULP answers
                               r + 1 TRSP_RNR 300 cycles before its target timer (REG_TGT_TIMEOUT 12 us), the
                               timer of r + 2 expires before the ULP answers it TRSP_RNR, and the SETUP of the
                               new generation follows 200 cycles later. The new generation sends pull n, pull
                               n + 1, push n + 2 and pull n + 3, all presented at B before its ULP refuses n,
                               for long enough that the delay of r ends at least 2,000 cycles before n comes
                               back. The others are refused by the ordered-RNR rule. No old pull may be
                               delivered again, every new request must be delivered again in RSN order, and
                               each new pull no earlier than its delay and within REG_RNR_MIN plus two ticks
                               and 564 cycles of the later of its delay and the final answer to the request
                               before it. B must send no NACK_OOS, the old transactions must complete with
                               CPL_CLOSED and the new ones with CPL_OK (sections 9.2, 9.3 and 9.12).
parked_old_gen_after           The same with both old events just after the SETUP, before the new requests
                               arrive.
parked_old_gen_answered        The same with both old pulls answered TRSP_RNR just after the SETUP, so their
                               target timers run out while the new pulls are parked.
parked_old_gen_parked          The same with both old events once the new pulls are parked. B's ULP answers
                               the new generation ahead of the old pulls.
parked_old_gen_sweep           Sixteen rounds on one pair with REG_TGT_TIMEOUT 4 us, each with old pulls r and
                               r + 1, r refused for 8 us. The old event comes at an offset of -64, -16, -4, 0,
                               4, 16, 64 and 200 cycles from the TEARDOWN write at B, once as a TRSP_RNR of the
                               ULP for r + 1 and once as the expiry of its target timer, and the SETUP of the
                               next generation follows the teardown at once. Each round then runs the new
                               generation and the checks of parked_old_gen, and r + 1 may complete with
                               CPL_REMOTE_ERR when its timer fired before the teardown.
parked_old_head_rnr            Old pulls r and r + 1, r refused for 2 us and r + 1 by the ordered-RNR rule.
                               B's ULP holds r when it is delivered again, so r heads the old list at the ULP
                               when both ends tear the pair down and set it up again. The new generation runs
                               as in parked_old_gen with B's ULP answering it ahead of r, and once the new
                               pulls are parked the ULP answers r TRSP_RNR before its target timer
                               (REG_TGT_TIMEOUT 6 us). Neither old pull may be delivered again.
parked_old_head_timer          The same with the target timer of r expiring first and the ULP answering r
                               late.
parked_old_buffered            Old pulls r and r + 1 reach B while its target request ready is held low, so
                               they wait in the target buffer when both ends tear the pair down and set it up
                               again. Once the ready rises B delivers them, and its ULP holds them and answers
                               the new generation ahead of them (REG_TGT_TIMEOUT 6 us). Once the new pulls are
                               parked the ULP answers r TRSP_RNR before its target timer, and r + 1 after its
                               timer has expired. Each old pull may be delivered once after the teardown and
                               never again (section 9.12), and the new generation is checked as in
                               parked_old_gen.
tgt_timer_fresh                Ordered pull r is the first request after SETUP, and B's ULP holds it until the
                               target timer (REG_TGT_TIMEOUT 4 us) has answered it, so no request has been
                               answered on the connection. A sends push r + 1 as the error PULL_DATA leaves B.
                               REG_STATUS.free at B must read POOL within REG_RNR_MIN (2 us) plus two ticks and
                               96 cycles of the later of the error PULL_DATA and the arrival at B of the ACK
                               that covers it, while the ULP still holds r. r + 1 must then be delivered once
                               and complete with CPL_OK, r must complete with CPL_REMOTE_ERR after one error
                               PULL_DATA, B must send no NACK_OOS and QUERY1 at B must read r + 2 (sections
                               9.3 and 9.10).
tgt_timer_fresh_late           The same with r + 1 a pull, sent once the descriptor check has ended and the
                               ULP has answered r late.
tgt_timer_fresh_reuse          tgt_timer_fresh after the pair has carried 12 pushes and pulls from A, all
                               answered, and was torn down and set up again with new sequence numbers, so the
                               settled RSN of r must come from the new SETUP.
teardown_blocked_query         Ordered pull r, push r + 1 and pull r + 2 from A, all presented at B. B's ULP
                               refuses r for 20 us and the others by the ordered-RNR rule, and QUERY at B must
                               read rx_idle 0. Both ends tear the pair down and set it up again. QUERY at both
                               ends must then read both sides open with the new generation, rx_idle and
                               tx_idle 1 and the receive values of the SETUP, at once and again once the delay
                               of r has passed, and no old pull may be delivered again. The pair then carries
                               40 requests from each end (sections 9.3, 9.12, 12.5 and 13.4). The QUERY of
                               the closed connection is printed and not judged, because section 13.4 reads
                               rx_idle of open connections only.
=============================  ===============================================================================

5.10 NACK intervals across the time wrap
----------------------------------------

The cases below check the NACKs that are limited per interval (interface
section 7.9) on fresh connections around a wrap of the low 32 bits of B's
``ts_i``. B's time starts 250 us below 5 x 2^32 ns (``+TS_OFFSET_B``), and A
holds its transmit port while the packets of a round are queued, so that they
reach B within 2 us after the time of the round. Each case runs a control
round 40 us before the wrap on two fresh connections and the same round just
after the wrap on two others, and each round must draw its NACKs. A case that
sees a packet of a round arrive outside its 2 us fails as proving nothing.
nack_stamp_alias instead moves B's time faster than real time, which
interface section 4.1 does not allow. It keeps to less than 2^31 ns over
4 x 2,048 x NUM_CONN cycles (a bound on a pass of the receiver's sweep of old
NACK times), and REG_TIMER 12 gives a tick longer than the step, because the
timer wheel passes at most one tick per cycle. It shows that a NACK_OOS goes
out 2^32 ns after the last one of its connection while time moves that way,
and says nothing of a run at real time. The cases are listed below.

=========================  ===============================================================================
Case                       Covers
=========================  ===============================================================================
nack_time_wrap             Large build, four ordered pairs, REG_OOS_IVL 5 us, REG_NACK_IVL 3 us, REG_RNR_MIN
                           1 us. On the second pair of a round B's ULP answers push r TRSP_RNR, which puts
                           the pair in its RNR block, and B's packets of the pair are lost until that
                           NACK_RNR has left, so A goes on sending. In the round the link loses A's push
                           r on the first pair, whose push r + 1 then arrives one RSN ahead, and push
                           r + 1 of the second pair arrives in the block, 300 ns after the time of the
                           round. Within
                           REG_OOS_IVL B must send exactly one NACK_OOS naming r on the first pair, and
                           within REG_NACK_IVL exactly one NACK_RNR naming r + 1 with retry_ns
                           REG_RNR_MIN on the second (sections 9.3, 9.5 and 9.6). Every transaction then
                           completes. Its variant nack_time_wrap_small runs in the small build.
nack_resource_wrap         Sweep build, three unordered pairs, REG_NACK_IVL 3 us. B pushes on the first
                           pair and leaves the completions untaken until its push stream stalls, and
                           A's pulls on that pair, which B's ULP holds, then take every free descriptor
                           at B until one is refused. In each round a PULL_REQ of a fresh pair arrives
                           90 ns after the time of the round and must be refused, counted in
                           ST_ADMIT_REFUSE and answered within REG_NACK_IVL by exactly one NACK_RESOURCE
                           with retry_ns REG_RNR_MIN (section 9.6). B's ULPs then answer and take
                           everything and every transaction completes. Its variant
                           nack_resource_wrap_small runs in the small build with REG_PULL_CAP 960.
nack_stamp_alias           Sweep build, one ordered pair, REG_OOS_IVL 5 us. A push one RSN ahead draws a
                           NACK_OOS. B's ``ts_i`` then runs 3,900 ns per cycle faster than the clock
                           until 20 us before 2^32 ns plus 300 ns have passed since that NACK, and at the
                           clock's rate after. A second push one RSN ahead arrives at that time and
                           must draw one new NACK_OOS within REG_OOS_IVL (section 9.5).
=========================  ===============================================================================

6 Measurements
==============

Each measurement case prints a line starting ``MEASURED`` with its figure and
target, and passes only when the target is met. They are listed below.

================  ======  =============================================  ==================================
Case              Build   Figure                                         Target
================  ======  =============================================  ==================================
perf_tput_large   Large   Push payload delivered at B between 10% and    380 Gb/s (95% of 400)
                          90% of 4,096 pushes of 4 KB on 1,024
                          connections, read latency 480 to 590
                          cycles (about 1 us), no stalls
perf_tput_small   Small   The same with 2,048 pushes                     95 Gb/s (95% of 100)
perf_hdr_small    Small   Packets accepted per cycle on RX, 4,096        0.5, and every packet
                          zero-length pushes back to back to all 1,024   delivered
                          connections in random order, first and last
                          sixteenth excluded
perf_hdr_large    Large   The same on 1,024 of 16,384 connections at     0.5, and every packet
                          random indices                                 delivered
perf_rue          Sweep   Cycles from the last beat of each ACK on A's   100 cycles (section 6.5)
                          RX to the next write of A's connection into
                          the scheduler's parameter RAM, over all ACKs
                          of 400 empty pushes, and cycles from the
                          target ULP's acceptance to the first beat of
                          its ACK, not counting TX stalls                16 cycles (section 6.3)
perf_rue_release  Sweep   As perf_rue, over the ACKs that release 100    100 cycles (section 6.5)
                          or more descriptors, with DATA_WIN 256, POOL
                          512 and REG_ACK_THR 128
perf_hdr_pullreq  Both    Packets accepted per cycle on B's RX, as       0.5, and every request delivered
_large, _small            perf_hdr with PULL_REQ (3,072 and 768)
perf_hdr_pdata    Both    The same with empty PULL_DATA answering B's    0.5, and every pull completed
_large, _small            own pulls (1,920 and 480)
perf_hdr_back     Both    The same with BACKs, each releasing one push   0.5, and every push completed
_large, _small            of B (3,072 and 768)
perf_hdr_eack     Both    The same with EACKs                            0.5 large, 1/3 small (three beats
_large, _small                                                           back to back), every push
                                                                         completed
perf_tput256      Both    Goodput of 256-byte pushes and pulls on 1,024  None. The line names the limit.
_large, _small            connections (4 and 2 per connection), links
                          busy and packets per cycle, read latency 480
                          to 590 cycles
perf_txrate       Both    Packets per cycle on A's link between the      0.5, or the line rate where a
_large, _small            first and the last eighth of 4,096 pushes to   packet takes longer on the wire
                          uniformly random connections of 1,024,         (0.366 for zero-length and 0.183
                          offered at one a cycle, once with zero-length  for 64-byte pushes in the small
                          and once with 64-byte payloads, read latency   build)
                          480 to 590 cycles
perf_loss_large   Large   64 connections, 768-byte pushes from both      99% without an RTO, 90% of the
                          ends, 1% drop of every packet in both          lossless goodput, at least 1,000
                          directions, host reads of 480 to 590 cycles,   losses in each mode
                          unordered then ordered: losses recovered
                          without an RTO (1 - RTO expiries / losses)
                          and goodput per direction against a run
                          without loss. The lossy run is fed until the
                          links have dropped 1,000 packets, and the
                          lossless one delivers 16 pushes per
                          connection and end. Both are measured after
                          8 pushes per connection and end. REG_RTO_MAX
                          is 100 us, so that a loss left to the RTO
                          ends within the case
perf_loss_small   Small   The same with 128-byte pushes                  The same
resend_wait_4k    Small   Cycles from the last beat of a NACK_OOS on     The bound of interface section 10
                          A's RX to the first beat of the first resend   for S = 4,160 and L = 533, plus
                          of its connection, on six ordered              one packet time for the resend
                          connections of 16 that push 4 KB at line       itself
                          rate, with host reads of 500 to 533 cycles.
                          A drops one push of each, and the next one
                          draws the NACK
resend_wait_256   Small   The same with 256-byte pushes                  The same for S = 320
resend_wait_kept  Small   Cycles from the end of the refusal delay of a  The bound of resend_wait_4k plus
_4k                       kept packet to its first beat on A's TX, as    two timer ticks
                          resend_wait_4k, where B's target ULP refuses
                          the pushes of one unordered connection for
                          20,000 cycles instead of a drop
resend_wait       Large   resend_wait_4k and resend_wait_256 in the      As resend_wait_4k and
_large_4k,                large build, the 256-byte case with 400        resend_wait_256
_large_256                pushes per connection offered back to back
================  ======  =============================================  ==================================

When deliveries stop for 50,000 cycles before 90% of the pushes, the
throughput cases print the figure over what was delivered and fail.

The resend_wait cases compute the bound from READ_CREDIT_B and READ_BURSTS of
the build, and fail unless half of the dropped pushes drew a NACK_OOS and A's
link carried 90% of the line rate in the 2,000 cycles before each NACK. A pair
whose next push leaves only after a probe has sent the dropped one again draws
no NACK_OOS. On the present formatter, with READ_CREDIT_B of 32 KB and 50 read
bursts in the small build, the longest wait was 5,944 cycles against a bound of
5,069 with 4 KB pushes (``make build/test/top_resend_wait_4k.log``), a known
failure, and 1,201 cycles against 2,395 with 256-byte pushes
(``make build/test/top_resend_wait_256.log``). A kept packet left 1,507 cycles
after its delay, against 5,139 (``make build/test/top_resend_wait_kept_4k.log``).
In the large build, with READ_CREDIT_B of 128 KB and 200 read bursts, a resend
waited 2,465 cycles against 3,207 with 4 KB pushes
(``make build/test/top_resend_wait_large_4k.log``) and 749 cycles against 2,241
with 256-byte pushes (``make build/test/top_resend_wait_large_256.log``).

The loss-recovery share counts every dropped packet as a loss, ACKs included,
and one RTO expiry as one loss not recovered without it. The expiries are
counted on the links. A copy of a data or request packet was sent by an RTO
when it left more than (REG_TLP + REG_RTO_MIN) / 2 after the copy before it and
more than REG_RTO_MIN / 2 after the last ACK or NACK of its connection reached
the sender. Such copies of one connection less than REG_TLP apart belong to one
expiry. A probe leaves REG_TLP after the newest send, and loss detection and
the resend after a NACK_OOS follow the ACK or NACK that caused them within a
round trip and REG_REORDER. With REG_TLP at half and REG_REORDER at a tenth of
REG_RTO_MIN, neither meets both conditions, but a head that a probe sends again
after a long wait can meet them and is then counted as an expiry. The case
fails if ST_RTO, read at both ends, counts more expiries than the links show.
An expiry sends every outstanding packet again and may recover several losses,
which the share counts as one. perf_loss therefore also prints the sent and
dropped packets of each class in the lossy run, and how many lost data and
request packets were first sent again more than REG_RTO_MIN after the lost
copy.

The push sizes keep the packet rate near the limit of the host reads, 64 bursts
over about 1 us, so that 1,000 losses take few enough cycles.

The header-rate classes other than PUSH_DATA reach B as follows. PULL_REQs are
written to B like the pushes. For PULL_DATA, BACK and EACK, B first issues its
own empty pulls or pushes to random connections, which the link captures
instead of delivering to A. The testbench then writes one answer per captured
packet onto B's RX, in a random order of connections and in PSN order within
one, so that each ACK releases exactly one descriptor. The target is one packet
every two cycles, or the wire rate where a packet takes more than two beats.

perf_tput256 has no target. It prints the goodput, the share of each link in
use and the packet rate, and names the first limit that applies: the line rate
of a link that is 90% busy, the header rate at 0.45 packets per cycle, the
acknowledgment path when a push completes more than 1,000 cycles after the ACK
that acknowledged it, the descriptor pool when the open transactions average
three quarters of the descriptors above the reserve, the transmit scheduler
when connections wait on its ring for a pick or a command slot in a quarter of
the cycles at either end, the timer manager when its command port waits in a
quarter of the cycles at either end, and the host reads when READ_BURSTS
bursts were outstanding. Where none applies, the line says so and gives the
open transactions, the read bursts and the time from ACK to completion. The
case also prints the transmit probe's counts of both ends.

The header-rate packets are written onto B's receive port by the testbench,
which never resends, so an admission refusal shows as a packet never
delivered. Since the target ULP holds its ready high, no refusal is allowed
(section 9.6).

perf_rue observes the parameter-RAM write through one white-box probe, the
write port of ``u_dut.u_tx_sched.u_prm`` (``we_i`` and ``waddr_i``), sampled in
``tb.sv``. The probe gives the time only.

The transmit probe (``hrm_tb_tx_probe``, placed beside each instance in
``tb.sv``) reads the scheduler, the ``tx_ctx`` banks, the initiator's intake,
the descriptor store and the timer manager by hierarchical names. Each cycle it
counts, per pick and for the intake, the cycles spent waiting for a ``tx_ctx``
bank grant (by reason: a lock held by another client, full lock slots, a
release still draining, aged requests, or the arbitration), a command slot, a
free-list offer and each descriptor-store port, and the uses of every shared
port of architecture section 9.3. perf_txrate prints the counts of A per packet
and per cycle after each figure, and perf_tput256 uses them to name its limit.
The counts check nothing, and a netlist run leaves the probe out. REG_RUE_REPATH is 1 and both delay
targets are 0, so every round is congested, and the case also checks that the
flow label of A's data packets steps as the LFSR of section 6.5.

The run times depend on the load of the machine. On a shared machine, three
cases at a time, ``make -j3 top`` ran the 75 top-level cases in 4 minutes 43
seconds of wall time and 15 minutes of processor time. The longest cases were
perf_loss_small (61 seconds, to its watchdog), perf_loss_large (49 seconds),
perf_tput_small (35 seconds), perf_tput_large (32 seconds), perf_tput256_large
(24 seconds) and pull_stall (23 seconds). The other cases took 1 to 22
seconds. A later run of the 80 cases, with the loss cases of section 5.6 and
reset_unsync added, took 16 minutes of wall time and 24 minutes of processor
time on the same machine under a heavier load. Both runs came before the loss
cases were made to run until 1,000 losses in each mode. perf_loss_large now
simulates about 980,000 cycles and perf_loss_small about 965,000. With the
simulator at two threads on a machine with a load average of about 40 on 8
cores, they took 10 and 5 minutes of wall time.

7 Design-review coverage
========================

The rows of the Hermanus-RDMA design review map to cases as listed below.

=====  ==========================================  ================================================
Row    Case                                        What is checked
=====  ==========================================  ================================================
DR-01  nvme_target, nvme_target_ordered,           Pull data and ACKs flow while a target ULP holds
       nvme_target_pool, rnr_storage_window,       its request stream, all transactions complete,
       refusal_no_congestion, admit_refuse         and a refused window sends no congestion signal.
DR-02  pull_timeout                                Stale pull data is acknowledged (bases at rest),
                                                   later traffic completes.
DR-03  cie, pull_timeout, cie_record, all traffic  Free count equals POOL at rest, payload checks
       cases                                       catch a reused descriptor, spurious RTO resends
                                                   in cie_record.
DR-04  host_read_err                               Ordered delivery skips the filled RSN, later
                                                   requests complete.
DR-05  unsync_resync, reset_unsync                 Full RESYNC after an unsynchronized SETUP. In
                                                   reset_unsync B's pulls that A acknowledged before
                                                   its reset are open at the resynchronization.
DR-06  admit_refuse                                Refused pull requests complete with CPL_OK, no
                                                   CPL_TIMEOUT on a lossless network.
DR-07  perf_hdr_small, perf_hdr_large and the      Header rate with random connections, per packet
       perf_hdr cases of each packet class         class.
DR-08  lossy_unordered, lossy_ordered,             Recovery with random loss of every packet type,
       lossy_mix_s1, lossy_mix_s2, lossy_mix_s3,   a lost NACK_OOS in each direction
       perf_loss_large, perf_loss_small            (lossy_mix cases).
DR-09  perf_tput_large, perf_tput_small            Goodput at 480 to 590 cycles of read latency,
                                                   burst and byte credit limits.
DR-10  perf_rue, perf_rue_release                  Rate-update result within 100 cycles of every
                                                   ACK, and of an ACK that releases 100 or more
                                                   descriptors.
DR-11  tlp_probe                                   Probes ahead of a distant RTO. Backoff reset by
                                                   an ACK is not covered.
DR-12  teardown_busy, teardown_rnr_pull            Free count equals POOL after teardown with pulls
                                                   held by the target ULP or waiting out an RNR
                                                   delay.
DR-13  reset_alone, reset_mid, reset_unsync        New generations after reset, no stale match. In
                                                   reset_unsync the generation is kept, and B's
                                                   pull data for pulls that A lost reaches neither
                                                   ini_pdata nor ini_cpl.
DR-14  nvme_target, nvme_target_ordered,           PULL_DATA leaves in its own window while the
       nvme_target_pool                            pushes of the same connection are refused, all
                                                   transactions complete.
DR-15  perf_hdr cases of each packet class,        Header rate of PULL_REQ, PULL_DATA, BACK and EACK
       perf_tput256_large, perf_tput256_small      with one release per ACK, and the goodput of
                                                   256-byte transfers with its limit.
DR-16  rnr_storage_window                          Resends of a refused window of 256 pushes stay
                                                   bounded, PULL_DATA leaves, other connections
                                                   keep their goodput.
DR-17  refusal_no_congestion                       No resend but the refusal rules allow, no flow
                                                   label step, no cwnd decrease.
DR-18  unsync_resync                               Resynchronization of connections with pull data
                                                   outstanding.
DR-19  perf_rue_release                            Rate-update result within 100 cycles of an ACK
                                                   that releases 100 or more descriptors.
DR-20  perf_hdr_pullreq_large, _small,             Pulls and their data at the header rate, every
       perf_hdr_pdata_large, _small                PULL_REQ delivered and every pull completed.
DR-21  cut_link, cut_link_retry, lossy_mix_s1      Whole windows sent again after RTO expiries and
       to lossy_mix_s6                             NACK_UNSYNC with every transaction complete, no
                                                   hang.
DR-22  perf_hdr_back_large, _small,                BACKs and EACKs at the header rate at seeds 1, 2
       perf_hdr_eack_large, _small, ack_proc unit  and 3. The unit test takes one ACK a cycle of
       test                                        different connections, makes up store grants
                                                   lost to bank conflicts, and lets other
                                                   connections' ACKs pass a long release.
DR-23  perf_txrate_large, perf_txrate_small,       Transmit packet rate of short pushes on random
       perf_tput256_large, perf_tput256_small,     connections, and goodput with host reads of
       perf_tput_large, perf_tput_small            about 1 us.
DR-24  walk_nacks, unsync_repeat,                  A second NACK_OOS and a NACK_UNSYNC during a
       unsync_walk_under_way                       walk, every connection served to the end.
                                                   Repeated NACK_UNSYNC walk the windows at most
                                                   once per REG_OOS_IVL (unsync_repeat). A
                                                   NACK_UNSYNC restarts a walk under way, so the
                                                   packets it passed are filled or sent again
                                                   (unsync_walk_under_way).
DR-25  late_acks                                   ACKs that move the base past a walk under way,
                                                   no resend below the base, freed descriptors
                                                   reused.
DR-26  refused_rto, cut_link, cut_link_mixed,      No exempt packet sent again by an RTO, PULL_DATA
       lossy_ordered, lossy_mix_s1 to              leaves during a walk, RSN order of ordered
       lossy_mix_s6                                resends across the request and push-data
                                                   windows.
DR-27  perf_txrate_large, perf_txrate_small,       The shared ports at the transmit rate, as the
       perf_tput256_large, timer_mgr unit test     transmit probe counts them, and the four
                                                   reference banks against the model.
DR-28  drain_teardown, drain_retry,                ``rx_tready_o`` low at most 64 cycles while a
       teardown_in_flight                          busy connection is released, resources
                                                   reclaimed.
SR-1   pull_release_after_ack, all pull cases      Release once, after the ACK of its PULL_DATA, no
                                                   read after release, buffer reuse changes data.
SR-2   rnr_mixed_ordered                           Ordered-RNR restart with parked pulls.
SR-3   unsync_resync, reset_unsync                 Resynchronization with nothing acknowledged
                                                   before it (unsync_resync), and after a reset of
                                                   A in mid-traffic (reset_unsync).
SR-4   pull_stall, pull_stall_push_flow            Pushes taken at the port and the data window
                                                   moving while pulls stall at the pull cap.
SR-5   teardown_busy, teardown_rnr_pull            No delivery or packet from an old generation,
                                                   no re-delivery of a torn-down pull.
SR-6   cie, cie_record                             Concurrent CIE records, no CIE reported as
                                                   success, a CIE'd push sent again answered from
                                                   its record.
=====  ==========================================  ================================================

8 Protocol-model counterexamples
================================

Each counterexample that the protocol model found while it was built is to
become a directed top-level case under the name below, once the loss recovery
and resynchronization features are built. The fixing rule is given by its
section of the interface specification, or of the Hermanus-RDMA architecture
where marked. The model runs (``make model``) check every rule with the model's
switches at their defaults. The counterexamples are listed below.

=====================================  ==============================  ========================  ==============
Test                                   Counterexample                  Fixed by                  State
=====================================  ==============================  ========================  ==============
msg_stale_ack_after_full_resync        An ACK sent before the target   Quiet time of at least    Not yet a test
                                       lost its state arrives after    the packet lifetime
                                       the full RESYNC and moves the   before an unsynchronized
                                       sender's window past the base   SETUP (section 9.8).
                                       the target adopted.
msg_stale_full_resync_second_loss      A full RESYNC of the first      The same quiet time       Not yet a test
                                       resynchronization arrives       (section 9.8).
                                       after a second state loss and
                                       synchronizes the target with
                                       old values, so a selectively
                                       acknowledged PSN is never
                                       filled.
msg_fill_lost_by_rnr_rollback          On an ordered connection a      An ordered fill is        Not yet a test
                                       fill steps the expected RSN     admitted only while no
                                       past a host-read error, then a  earlier request is with
                                       TRSP_RNR for an earlier push    the target ULP (section
                                       returns it below the fill,      9.7).
                                       which is never sent again.
msg_resync_rsn_hole_after_lost_cie     A pull acknowledged on arrival  An ordered PULL_REQ is    Not yet a test
                                       behind a push whose NACK_CIE    acknowledged only after
                                       was lost completes, and after   every earlier request
                                       a state loss the target waits   (section 6.3).
                                       for the pull's RSN, which is
                                       never sent again.
msg_resync_rsn_from_pull_data_fill     After the initiator loses its   Pull data and their       Not yet a test
                                       receive context, the target     fills never supply the
                                       turns selectively acknowledged  RSN of a full RESYNC
                                       pull data into a fill, and its  (section 9.8).
                                       full RESYNC takes the RSN of
                                       that fill, an RSN the target
                                       never sends.
msg_pull_data_ack_outlives_two_losses  An ACK of pull data outlives    No protocol change. The   Not yet a test
                                       two state losses and reads as   packet lifetime forbids
                                       beyond the next PSN.            it (section 6.2), and
                                                                       the model does not
                                                                       enforce that bound for
                                                                       every packet.
pipe_grant_in_other_write_cycle        A pick granted in the cycle in  A held request is         Not yet a test
                                       which an append writes reads    granted no earlier than
                                       the old tail, empties the       the cycle after the
                                       queue and loses the appended    other client's write
                                       descriptor.                     (architecture 3.2).
pipe_forward_own_write_in_grant_cycle  A second append granted in the  A client forwards its     Not yet a test
                                       cycle in which the first        own write-backs due in
                                       writes does not forward it,     the response cycle and
                                       overwrites the queue head and   the next (architecture
                                       puts the connection on the      3.2).
                                       ring twice.
pipe_two_retransmissions_send_flag     Two go-back walks queue two     The send reference is a   Not yet a test
                                       resends of one descriptor, and  count per descriptor
                                       a send flag lets it be freed    (architecture 5).
                                       while the formatter still
                                       holds a command for it.
pipe_pick_formatter_full               Go-back walks fill the          A pick starts only with   Not yet a test
                                       formatter queue, and a pick     a command-queue slot
                                       then queues a first send into   reserved (architecture
                                       it.                             3.4).
=====================================  ==============================  ========================  ==============

The ctx_store unit test checks the store rules behind the two pipeline
counterexamples of section 3.2 of the architecture: the grant order of
different clients and the forwarding of a client's own write-backs.

It also fills the lock table of bank 0 from one client, and expects a lock of
another client on that bank to wait for a release while a lock on bank 1 is
granted. The unit test ``ctx_store_tx_locks`` runs the same testbench with the
eight lock slots per bank of ``tx_ctx``, and ``ctx_store`` with the default
four.

9 Functional coverage
=====================

The covergroups are in ``hrm_tb_cov`` and are sampled by the models. Coverage
closure must hit every bin below, over the whole suite.

===============  ===============================================================================
Group            Cover points and crosses
===============  ===============================================================================
cg_request       Kind, ordered, bad. Length: 0, below a beat, one beat, between, MTU - 64, over
                 MTU - 64. Offset in the beat: 0, 1 to 3, middle, last byte. Push crossing a 4 KB
                 boundary. Crosses kind by ordered and kind by length.
cg_answer        Kind, ordered, status (ACCEPT, RNR, CIE), forced by the ordered-RNR rule. Crosses
                 kind by status and kind by ordered by status.
cg_cpl           Kind, ordered, every ``cpl_status_e`` value. Cross kind by status (push timeout
                 and remote error and pull host error are unreachable and excluded).
cg_packet        Every packet type, retx flag, window (WIN_DATA, WIN_REQ, WIN_PDATA), ack_req.
                 Crosses type by retx and type by window.
cg_nack          Every NACK kind.
cg_backpressure  Valid waiting for ready on each of the eleven streams.
cg_event         Ordered restart, push and pull delivered again, forced RNR, reset in traffic,
                 reset idle, first access after reset, PSN window across the wrap, RSN wrap,
                 EACK bitmap across the wrap, pull buffer reuse, storage-target hold, stale
                 target answer, teardown with traffic open, push arriving at a CIE record,
                 teardown during an RNR delay, unsynchronized SETUP, PULL_DATA refused,
                 pull-data PSN across the wrap.
cg_build         DATA_W 256, 512, 1,024. MTU smallest, middle, largest. NUM_CONN smallest,
                 middle, largest.
===============  ===============================================================================

NACK_OOS is reached only with packet loss (lossy_ordered). NACK_UNSYNC and full
RESYNC need unsync_resync, probes need tlp_probe, and the EACK bins need the
held answers of eack_complete and cie_record. A refused PULL_DATA needs the
held pull payload of admit_refuse.

10 Status
=========

The cases that fail against the current design are listed, each with its
reason, in ``dv/tests/known_failures.txt``. The last
full run of ``make test`` (seed 1, the CI run on commit ``89f6c1c``) passed
every top-level case and unit test except ``lossy_mix_s4`` and
``lossy_mix_s5``, which are listed there. With the two
operands of the scheduler's RSN compare of the walk merge swapped in a copy of
the design, lossy_ordered, rsn_order_both_refused, rsn_order_kept_again,
rsn_order_refused_walk and rsn_order_fill_walk fail on the RSN order check.
Line, branch and cover-bin figures
from Verilator, and the cases whose result differs between the simulator and
Verilator, are given in section 12.

11 Formal proofs
================

The properties that simulation misses most easily are proved with SymbiYosys
at small sizes. Each proof has a wrapper in ``formal/`` that instantiates one
unit, drives its inputs freely within the rules of its ports and states the
property as immediate assertions, which the proof front end accepts. The same
properties are written as concurrent assertions in checker modules under
``dv/props/``, which ``dv/props/hrm_props_bind.sv`` binds into the units for
simulation. ``make formal`` runs each proof as a make job of its own, the
longest first, and fails unless each one passes. A failed or undecided proof, and a proof that runs past 600
seconds, fails the target.

11.1 Results
------------

The proofs and their results are listed below. A complete proof holds for
every reachable state, and the depth given is that of the k-induction (PDR
needs none). A bounded proof covers every trace from reset up to its depth. A
reachability run shows that the states the properties are about occur, and its
depth is the bound of the search. Times are those of one
``make BUILD=build formal`` run, three proofs at a time, on eight cores that
other jobs shared (load average 31 to 49), 5 minutes 4 seconds in all. A later
run on the current RTL, also three at a time, passed every task in 1 minute 54
seconds, and a run of ``formal/run.sh`` one proof at a time passed every task in
417 seconds on the shared machine (section 12.3). The free-list proof was run
again alone, under a shared load, once admission could give descriptors back,
and its time is from that run. ``make formal`` is part of CI.

====================================  =======================  ===============  ==================  =====
Property                              Unit                     Engine           Result              Time
====================================  =======================  ===============  ==================  =====
``seq_lt`` and the in-window test     ``hrm_pkg``,             smtbmc bitwuzla  Complete, depth 4   5 s
agree with the distance from the      ``hrm_win_advance``
base for every base and operand. A    (WIN 8)
run of set bits is passed exactly:
the base stops at the first unset
bit, bits passed are cleared, the
rest are kept, and no bit outside
[base, base + window) is ever set
The same at WIN 64, with two groups   ``hrm_win_advance``      smtbmc bitwuzla  Complete, depth 4   134 s
                                      (WIN 64)
The base wraps past 0xFFFFFF, also    ``hrm_win_advance``      smtbmc bitwuzla  Reached at steps 3  2 s
after a run of three bits             (WIN 8)                                   and 7 of 12
No descriptor is handed out again     ``hrm_timer_mgr_free``   abc pdr          Complete            101 s
before it is freed or given back,     (POOL 4)
the two offers never hold one
descriptor, and the free count
equals POOL less the descriptors
owned and the initiator offers held
A parked pull is re-delivered only    ``hrm_tgt_tl_ctx``       smtbmc bitwuzla  Complete, depth 6   38 s
when its RSN is the expected one,     (NUM_CONN 2, DATA_WIN
every delivery continues the RSN      8, REQ_WIN 8, four
sequence unless a refusal came in     operation sources)
between, and the stored expected
RSN, RNR block and refused RSN match
a one-at-a-time reference
A re-delivery after a refusal, one    ``hrm_tgt_tl_ctx``       smtbmc bitwuzla  Reached at steps    9 s
that continues the sequence, and a                                              6, 5 and 3 of 14
record lookup issued behind another
operation
A threshold request on the parser     ``hrm_ack_gen``          smtbmc bitwuzla  Complete, depth 8   76 s
port is followed by a BACK or EACK    (NUM_CONN 2, DATA_WIN
of its connection leaving the         8, REQ_WIN 8, L 2)
generator within L + 3 = 5 cycles of
the cycle it is first presented and
within L + 1 = 3 cycles of the cycle
it is taken, with the readies held
high
The same within 12 and 7 cycles,      ``hrm_ack_gen``          smtbmc bitwuzla  Complete, depth 16  146 s
with each ready low for at most one
cycle in a row
An ACK that leaves 5 cycles after     ``hrm_ack_gen``          smtbmc bitwuzla  Reached at steps 9  99 s
its request, and one that leaves 3                                              and 6 of 16
cycles after the request is taken
An RMW or LOCK of a connection is     ``hrm_ctx_store``        abc bmc3         Bounded, depth 17   98 s
never answered while another          (NUM_CONN 8, 2 clients,
client's RMW awaits its write-back    CACHE_SIZE 4,
or another client holds the lock,     LOCK_SLOTS 2, WIDTH 2)
every response carries the last
value written, and no two clients
write one connection in one cycle
A lock and an RMW answered in one     ``hrm_ctx_store``        smtbmc bitwuzla  Reached at step 10  7 s
cycle                                                                           of 17
Beats and packet records leave in     ``hrm_rx_class_buf``     smtbmc bitwuzla  Bounded, depth 12   63 s
the order written, each once, with    (DATA_W 16, DEPTH 4,
the data, record, length and last     MDEPTH 2)
keep written
Both RAM pointers wrap                ``hrm_rx_class_buf``     smtbmc bitwuzla  Reached at steps    2 s
                                                                                10 and 7 of 12
No two requesters hold a LOCK of      ``hrm_tx_sched_lock``    abc pdr          Complete            15 s
one connection, and no LOCK is        (NUM_CONN 4, NUM_REQ 3,
taken on a connection another         TAGS 4)
requester holds. Each response goes
to the requester of the oldest
request taken, and each write-back
carries its holder's connection.
With the store ready, a request on
a free connection is taken within
NUM_REQ + 1 = 4 cycles
Every requester holding a lock, the   ``hrm_tx_sched_lock``    smtbmc bitwuzla  Reached at steps    1 s
reader's READs all in flight, a                                                 4 to 6 of 12
lock taken again in its write-back
cycle, and a request that waits the
whole bound
====================================  =======================  ===============  ==================  =====

The free count holds the initiator offers from their fetch, so a free always finds
room in the recycle queue once the count matches. Since the proof assumes that
only an owned descriptor is freed, a free of a free descriptor cannot occur
while the ports keep that rule. A descriptor given back by admission is assumed
owned and to arrive only in the cycle after the free list asked for it.

11.2 Models around the units
----------------------------

The window proof holds the base and bitmap of one connection and updates them
as the receive parser does. A packet is marked only inside the window,
``hrm_win_advance`` computes the run over the two cycles of the update, and the
next packet waits until the update is written. The start base and the window
length (1 to WIN) are free, so every base, the wrap included, is covered. The
forwarding between back-to-back updates of one connection in the parser is not
part of this proof.

The target layer is too large for a proof. Delivery order is decided in its
context update, ``hrm_tgt_tl_ctx``, which admits a parked pull again only when
its RSN equals the expected RSN and rewinds the expected RSN on a refusal, so
the proof is made there. The context store is a model that keeps the
connection state, generation, ordered flag, expected RSN, RNR block and
refused RSN of each connection, and answers every read-modify-write two
cycles after the request. The other fields of the word are free. Admissions by
the receive parser are an event of the model that takes the expected RSN on an
open ordered connection with no update in flight, as the parser's ordered RSN
rule does. The four operation sources of the unit (pull engine, push answers,
pull data acceptances and CIE record lookups) are free and hold an operation
until it is taken. Any source may carry any defined operation, because the
round robin treats the sources alike. Operations other than a re-delivery and
the two refusals leave the ordering fields as they are, and the reference
model passes them. The class buffer and the ULP port are outside the proof,
and simulation checks the order there.

The acknowledgment proof uses a store model that keeps the ACK count and due
flag of each connection and answers two cycles after each request (L = 2). The
parser's count update is an event of the model, which comes with the tracked
threshold request and never falls inside another update of the same
connection. Requests on both ports and timer expiries are free, and the request
ports hold their requests until taken. The store and formatter readies are held
high in one proof and may drop for one cycle at a time in the other. A
threshold request that finds a zero count sends nothing, but then an ACK built
after it has already cleared the count, so the bound covers that case too.

Each ACK bound is the tightest that holds in its proof. With each bound lowered
by one cycle, a bounded check found a trace that exceeds it: at step 9 for the
bound from presentation and at step 6 for the bound from acceptance with the
readies high, and at steps 19 and 13 with the readies dropping. The bound from
acceptance is the L + 1 cycles of the architecture. The bound from presentation
adds two cycles, in which the round robin serves the request port of the
target layer and a timer expiry first.

The context store proof has two clients that issue READ, RMW and LOCK
requests freely. A client writes an RMW back two cycles after its response or
skips the write, holds at most one lock, releases it by a write in any later
cycle that is not an RMW write-back slot, and never sends an RMW or LOCK for
the connection it holds, as the store requires. Blind writes are left out. A
reference array takes every write, and a client's own pending write-backs are
excluded from the value check, because the clients forward them. The init
sweep takes four cycles of the depth. abc pdr did not finish this proof in 7
minutes, so the store is proved to a bound.

The lock proof instantiates the scheduler's ``tx_ctx`` client,
``hrm_tx_sched_lock``, with three requesters, four connections and four tags.
Each requester raises a LOCK and holds it until it is taken. The last one
stands for the rate-update wake, which also issues READs, up to two in flight,
and locks only when none is in flight, so the tags never run out. A holder
keeps its connection and requests nothing before the cycle in which its
write-back is granted, and may lock the connection again in that cycle. It
asks for the write-back only once its response has arrived and holds the
request until granted. The store takes requests when it chooses and answers
them in order, never with nothing owed. The response order is checked against
a shift register of requester indices that is kept apart from the unit's tag
FIFO.

The wait bound counts the cycles in which a request is presented, the store is
ready and no other requester holds its connection, and restarts at any other
cycle. The unit takes such a request within NUM_REQ cycles, as round robin
gives, because the arbiter moves past the request that went out, also when that
request was held from a cycle in which the store was not ready. With NUM_REQ 3
the bound of three cycles (BOUND 2) is proved, and the cover of a request that
waits the whole bound is reached.

The class buffer proof follows one beat and one packet, chosen freely by
index, through the buffer. The writer keeps to the credits, gives each record
the number of beats written since the last one, and varies only the
connection and RSN of a record, so that the solver finishes. Both RAMs wrap
within the depth.

The order and acknowledgment wrappers also assert invariants on the unit's
operation queue and stage registers, named by hierarchical reference, because
k-induction cannot otherwise exclude queue entries that have no store response
behind them. A renamed register in those units must be renamed in the wrapper.
The acknowledgment wrapper names ``s1_valid_q``, ``s1_wr_q``, ``s1_conn_q``,
``s1_word_q``, their stage 2 counterparts, ``held_q``, ``infl_q`` and the
pointers and counts of ``u_op_q`` and ``u_out_q``. The order wrapper names the
register that holds the oldest operation (``op_q`` and ``head_v_q``) and the
pointers, count and head entry of ``u_op_q`` behind it. It takes the
operation issued from the source that the unit's one-hot ready selects, so a
source added to ``hrm_tgt_tl_ctx`` must be added to the wrapper as well. When
the fourth source was left undriven, a held choice of that source issued an
operation the wrapper did not record, and the induction failed on the queue
invariant.

11.3 Simulation checkers
------------------------

The checkers are listed below. The file list ``formal/props.f`` holds the
checkers and their bind file, and is included by the top-level testbench and by
the unit testbenches of ``ack_gen``, ``ctx_store``, ``rx_parse``, ``tgt_tl``,
``timer_mgr`` and ``tx_sched``. A bind to a unit that a testbench does not hold
is skipped with a warning.

========================  =======================  ==================================================
Checker                   Bound into               Assertions
========================  =======================  ==================================================
``hrm_win_props``         ``hrm_win_advance``      The run covers set bits only, stops at the first
                                                   unset bit and equals a bit-by-bit reference, and
                                                   the carry is consistent. Cycles with unknown
                                                   inputs are skipped, because the units feed the
                                                   advance every cycle.
``hrm_ctx_window_props``  ``hrm_rx_parse_admit``,  A written context of an open connection has no bit
                          ``hrm_tgt_tl_ctx``       set outside either window and a clear bit at each
                                                   base.
``hrm_free_props``        ``hrm_timer_mgr_free``   Only owned descriptors are freed or given back, no
                                                   descriptor is handed out while owned, the offers
                                                   differ, and the free count matches.
``hrm_order_props``       ``hrm_tgt_tl``           On an ordered connection each delivery to the ULP
                                                   continues the RSN sequence, skips ahead, or
                                                   restarts at the lowest RSN refused with TRSP_RNR
                                                   since. A new generation restarts the record. A
                                                   connection whose ULP accepts a later request
                                                   while an earlier one stands refused is not checked
                                                   until its next generation. An answer to a request
                                                   already answered, by the ULP or by its target
                                                   timer, is stale and changes nothing, and so is an
                                                   answer to a request of an earlier generation. The
                                                   first packet of a new generation closes the open
                                                   handles of its connection, and an ordered delivery
                                                   of the old generation still in flight after it
                                                   opens none.
``hrm_ack_props``         ``hrm_ack_gen``          A threshold request is followed by an ACK of its
                                                   connection within 64 cycles, and within 16 cycles
                                                   of being taken, not counting cycles in which the
                                                   formatter or the store holds ready low. A request
                                                   whose context read finds the connection not open
                                                   or the count at zero owes no ACK.
``hrm_ctx_props``         ``hrm_ctx_store``        Every response was owed, and an RMW or LOCK is
                                                   never answered while another client's RMW awaits
                                                   its write-back or another client holds the lock.
``hrm_class_props``       ``hrm_rx_class_buf``     Beats and records leave in the order written, each
                                                   once, with the length written.
``hrm_lock_props``        ``hrm_tx_sched_lock``    No two requesters hold one connection, no LOCK is
                                                   taken on a held connection, each response goes to
                                                   the requester of the oldest request taken, each
                                                   write-back comes from a holder and carries its
                                                   connection, a holder keeps its connection, and a
                                                   request on a free connection waits at most NUM_REQ
                                                   cycles in which the store is ready.
========================  =======================  ==================================================

The simulation bounds of the ACK checker are larger than the proved ones
because the context store of the design answers later than the proof's model.
A request whose read finds the count at zero is released because the unit
testbench of ``ack_gen`` offers threshold requests on connections with no ack
event pending. Under the interface specification, section 6.3, a threshold
request follows an ack event, and with REG_ACK_THR at 0 or 1 every event is
acknowledged. A zero count therefore means that no event is left
unacknowledged, and the generator rightly sends nothing. The unit testbench of
``tgt_tl`` answers an ordered connection in delivery order and refuses every
request delivered after a refused one until that one is delivered again, as
section 5.4 of the interface specification requires, because the list of parked
pulls relies on both rules. The order checker leaves a connection whose ULP
breaks the ordered-RNR rule alone rather than flag the deliveries that follow.

The order checker admits a skip ahead, which a push whose payload read fails
causes, so it catches a delivery that goes back without a refusal.

The unit test ``order_props`` drives the order checker alone, with its
assertion switched off, and counts the deliveries that fail its condition on
four connections. A delivery that skips the lowest refused RSN must be counted
once within one generation and once in a generation that follows a stale
TRSP_RNR of the earlier one. A stale TRSP_RNR of the earlier generation must
not count as a refusal, whether the request was delivered before the first
packet of the new generation or is still in flight after it.

With the checkers bound, the unit tests of ``ack_gen``, ``ctx_store``,
``rx_parse``, ``tgt_tl`` and ``timer_mgr`` and the top-level cases smoke,
mix_ordered, rnr_pull and perf_hdr_small passed, and no checker fired. A
threshold ACK that is not sent while the count is 1 made both ACK assertions
fire in the ``ack_gen`` unit test. A re-delivery of a parked pull that ignores
the expected RSN made the order checker fire in the rnr_pull case. A planted
fault that lets an RMW through a lock held by another client was missed by the
smoke and rnr_mixed_ordered cases and found by the context store proof at step
11.

The lock checker was added later. The ``tx_sched`` unit test and the top-level
cases smoke and mix_unordered passed with it bound, in the simulator and, for
the unit test, under Verilator, and it did not fire. With the conflict check of
``hrm_tx_sched_lock`` taken out, a_lock_take_free and a_lock_one_holder fired
in the ``tx_sched`` unit test, and the lock proof failed at step 4. A grant
that passes over requester 0 whenever another one requests made
a_lock_progress fire in the same test. The design has nine requesters
(NUM_REQ 9), and the simulation bound of nine cycles extends the proved one
without a proof at that size.

12 Coverage
===========

12.1 Flow
---------

``make coverage`` runs the unit tests and the top-level cases under Verilator
with line, branch and user coverage (the covergroups of section 9 and the
cover properties of the RTL), with the seed and plusargs of ``make test``.
``dv/coverage/vl_case.sh`` first writes the make rules. One model is built for
each unit testbench and one for each build of the top-level testbench, listed
below. Every case of a build runs on the model of that build, and its plusargs
select its traffic when the model starts. A define that sets a build
parameter to its default is ignored.

===============  ===================================  ============================
Model            Defines                              Cases
===============  ===================================  ============================
``top_large``    ``HRM_BUILD_LARGE``                  The cases of the large build
``top_small``    ``HRM_BUILD_SMALL``                  The cases of the small build
``top_default``  None (section 1.3)                   The cases without a define
``unit_NAME``    Those of ``dv/unit/NAME/files.f``    The unit test NAME
===============  ===================================  ============================

Cases with other defines set build parameters that no model holds, and they
run in ``make test`` only, as do the cases that fail under Verilator alone.
They are listed below.

==========================  ==================================================================
Cases                       Reason
==========================  ==================================================================
``sweep_*``                 A parameter sweep (section 5.3). Code reached only by its
                            parameters is listed among the exclusions.
``cut_link``,               A parameter set of its own (POOL, DATA_W and MTU, or NUM_CONN,
``cut_link_retry``,         POOL and DATA_W, or DATA_WIN and POOL). Each set would need a
``drain_retry``,            model of its own, which costs as much to build as the model of a
``drain_teardown``,         build (section 12.2).
``perf_rue_release``,
``refusal_no_congestion``,
``rnr_storage_window``,
``stats_count``
Those of                    They fail under Verilator alone, each for the reason given in the
``dv/coverage/``            file, and only cases that pass are counted, so their runs would
``known_failures.txt``      add no coverage. Their models are not built when they are unit
                            tests.
==========================  ==================================================================

A model is built again only when its command or one of its sources has
changed. Verilation runs on one thread. The C++ is then compiled by a make of
its own, which takes its jobs from the job server of the calling make, so a
model build uses the cores that the other jobs leave free and never more than
the job limit. Each C++ file is compiled as a unit of its own
(``VM_PARALLEL_BUILDS=1`` and ``--output-groups 0``), because the
acknowledgment unit test once joined its files into one unit of 263 MB, which
ran the compiler out of memory. The C++ of a top-level model is compiled at
``-O1``, which ran the cases about ten times as fast as ``-O0`` for twice the
compile time. A unit model is compiled at ``-O0``, because Verilator inlines
every task call into the one function of a unit testbench's main process.

The longest cases run shorter traffic under coverage, because their figures
are measured by ``make test``. ``dv/coverage/short.txt`` gives, for each of
them, the plusargs that replace the case's own. Only the amount of traffic
changes, and the case makes every check it makes in ``make test``. The cases
and their traffic are listed below.

======================  ==========================================  ==============================
Case                    In ``make test``                            Under coverage
======================  ==========================================  ==============================
perf_loss_large, small  1,000 losses, 16 clean pushes per pair       250 losses, 4 clean pushes
perf_tput_large         4 pushes per connection                     2
perf_tput_small         2 pushes per connection                     1
perf_tput256_large      4 transactions per connection               2
perf_tput256_small      2 transactions per connection               1
tgt_timer_fill_stress   300 transactions (each of s1 to s4)         100
======================  ==========================================  ==============================

``nack_stamp_alias`` is not run under coverage at all. It moves the time of one
end ahead over 1.1 million cycles, which take about 9 minutes under Verilator,
and ``dv/coverage/test_only.txt`` lists it with that reason.

Unit tests start from zero, because they start from X in the simulator.
Top-level cases start from a random state, except those listed in
``dv/tests/four_state.txt``. Each case leaves a log in ``build/vl/log`` and a
coverage file in ``build/vl/cov``. ``dv/summarize.sh`` then counts passes and
failures as for ``make test``, with the known failures of
``dv/tests/known_failures.txt``.
``dv/coverage/report.py`` merges the coverage files of the cases that passed
into ``build/vl/coverage.txt``. A line or branch point counts as hit when any
instance of its module hit it, and the points listed in
``dv/coverage/exclusions.txt`` are left out, each with its reason. The report
gives the line and branch figures of each unit and of the whole RTL, every
bin of section 9 that was not hit with its reason, the RTL cover properties
not hit, every case not counted and why, and the build time of each model.

The target fails in each of the cases below.

==========================================================  ==================================
Condition                                                   Seen as
==========================================================  ==================================
A case fails that is not a known failure                    ``FAIL`` in the summary
A model fails to build                                      Each of its cases fails
A case passes without writing its coverage file             The case fails
An expected case leaves no log                              ``no log`` in the report
Lines or branches of the whole RTL below 90%                ``COVERAGE FAILED``
A bin of section 9 neither hit nor listed with its reason   ``NO REASON`` in the report
An exclusion or a listed bin without a reason               The report stops
An unparsed line in a coverage file                         The report stops
==========================================================  ==================================

The bins that the coverage run does not hit are listed with their reasons in
``dv/coverage/unhit_bins.txt`` and below.

===========================================  ======================================================
Bin                                          Reason
===========================================  ======================================================
``cg_cpl.kind_status``, push timeout         A push never completes with CPL_TIMEOUT
``cg_cpl.kind_status``, push remote error    A push never completes with CPL_REMOTE_ERR
``cg_cpl.kind_status``, pull host error      A pull never completes with CPL_HOST_ERR
``cg_build.cp_data_w``, 512                  Only ``sweep_dw512`` builds DATA_W 512
``cg_build.cp_mtu``, smallest                Only ``sweep_mtu_min`` builds MTU 128
``cg_packet.type_retx``, BACK, EACK and      These are sent once and never carry the retx flag
NACK with retx                               (interface section 7.4)
``cg_packet.type_win``, PUSH_DATA, PULL_REQ  Each belongs to its own window (interface section 7.4)
or PULL_DATA in another window (six bins)
``cg_packet.type_win``, RESYNC in the        A pull-data PSN is filled only after an UNSYNC
pull-data window                             (interface section 9.7), and no passing case of the
                                             coverage run fills one
===========================================  ======================================================

Verilator's ``$urandom`` gives another sequence than the simulator's for the
same seed, and its random start state differs as well. A case therefore runs
other traffic in the two simulators, and its result can differ with neither
simulator at fault.

Testbench code that runs in both simulators must avoid two constructs that
Verilator treats differently. A process that waits on an event must not make
two nonblocking assignments to one variable in one time step, because Verilator
keeps the first of them. Delays must be a whole number of the time precision,
because Verilator rounds a shorter delay to zero (its default precision is
1 ps on a unit of 1 ps, so ``#0.1`` lands on the clock edge). Verilator also
inlines a module task at every call, into the one function of the calling
process, so a unit testbench calls each large task from few places. The
register unit test leaves out its check of the carry into the high statistics
word under Verilator, because the check writes a register of the design from
the testbench.

12.2 Model build time
---------------------

The build time of a model is set by the size of the C++ that Verilator writes
for the design, by the optimization level and by the load on the machine. The
builds below were measured on the eight-core development machine with
``make -j N`` on the model's target. The first ran on an idle machine, and the
others while other jobs held the load average at 13 to 15.

=================  ==========  ================  =======  ====  =========================
Model              Verilation  C++               Compile  Jobs  Load average
=================  ==========  ================  =======  ====  =========================
``top_large``      35 s        98 MB, 202 files  185 s    3     Idle (501 CPU seconds)
``top_large``      39 s        98 MB, 202 files  392 s    2     13 to 15
``top_default``    38 s        93 MB, 199 files  367 s    2     13 to 15
``top_small``      36 s        92 MB, 199 files  566 s    1     13 to 15
``unit_ack_proc``  161 s       97 MB, 59 files   242 s    1     13 to 15, at ``-O0``
Other unit models  0 to 9 s    Up to 42 MB       24 to    1     13 to 15, at ``-O0``
                                                 107 s
=================  ==========  ================  =======  ====  =========================

The factors that were examined are listed below.

==========================  ======================================================================
Factor                      Finding
==========================  ======================================================================
Design and testbench        Of the 98 MB of ``top_large``, the design is 84 MB (one class serves
                            both instances of ``hrm_top``) and the testbench classes are 3 MB.
                            The size of the testbench classes does not drive the build time.
Datapath width              The models of 256 bits are 92 and 93 MB, about as large as the
                            model of 1,024 bits.
Line and branch coverage    9% of the C++ (84.5 MB without it for ``top_default``).
``--x-assign``              ``fast`` in place of ``unique`` saves 0.3% of the C++.
Module inlining             ``-fno-inline`` writes 79 MB in 852 files, 15% less. It was not
                            taken, because its compile time was not measured.
``-O0`` and ``-O1``         ``-O0`` compiles a file of 3.5 MB in 6.3 s, ``-O1`` in 13.5 s. The
                            cases run about ten times as fast at ``-O1`` (section 12.1).
One unit per file           Each file is compiled on its own (``VM_PARALLEL_BUILDS=1``), so a
                            build spreads over every job the job server gives it. It was so in
                            the earlier flow as well.
Number of models and load   The earlier flow built 14 top-level models, one per set of defines,
                            while make ran several simulator jobs of several threads each. The
                            load average reached 45 to 54 on eight cores, and a model took 45
                            minutes to build. A top-level model needs about 500 CPU seconds, so
                            the build time was set by the share of a core it was given.
==========================  ======================================================================

The flow now builds three top-level models in place of 14, about 1,500 CPU
seconds of compile and 2 minutes of verilation in all, and CI holds every job
to one thread (section 12.3), so that the load stays at the number of cores.

12.3 Jobs and threads in CI
---------------------------

CI runs ``make -k -j N lint test elab coverage mutants formal`` with N the
number of cores (``.ci/run``), as one make, so that the job limit bounds the
threads of the whole run. Every job is held to one thread, as listed below.

==========================  ==========================================================
Job                         Threads
==========================  ==========================================================
Simulator case              One, by the thread options of the simulator in the make
                            include of the tools, which also keep its build and
                            output work on the simulation thread
Lint and elaboration        One (``--verilate-jobs 1``, ``--threads 1``)
Verilator model build       One while verilating, then one per C++ file being compiled,
                            each taken from the job server
Verilator case              One
Mutant                      One, its lint and then its simulator case
Formal proof                One per solver, the second taken from the job server
==========================  ==========================================================

make starts the jobs of a goal in the order of its prerequisites, and every
job of one goal before those of the next, which would start the longest
chains last. With ``lint`` among the goals, the jobs below start first, in
the order given.

=====  =======================================  =================================================
Order  Jobs                                     Reason
=====  =======================================  =================================================
1      The three top-level models of the        Every coverage case waits for them
       coverage run
2      perf_loss_large and perf_loss_small in   The longest jobs of the run
       the simulator
3      The unit models of the coverage run,     The coverage cases start once every model is
       ack_proc first                           built, and ack_proc verilates the longest
4      The six longest proofs                   ``formal/run.sh`` lists the proofs longest first
5      The next ten simulator cases             Longest first
=====  =======================================  =================================================

The cases of ``make test`` start longest first, those of ``TOP_LONGEST`` in
the Makefile by their measured CPU time and then the others by their cycle
limit (``MAX_CYCLES``), which orders them only roughly. The coverage cases run in a
make of their own once every model exists, because make walks the
prerequisites of a target once per pass, and a case passed over while its
model was built would start only after every other case. Its jobs take turns
for the job slots with the rest of the run, and start in the order of
``VL_LONGEST`` and then that of ``make test``.

The CPU time of each kind of job is listed below for an earlier tree with
143 top-level cases. The jobs were measured one or two at a time on the eight-core machine while other runs held its load at
11 to 16, which adds to the figures, and the simulator ran at one thread. Each
figure is the sum of user and system time, and the sums over a kind of job are
estimates from the jobs measured.

==========================  =====  =============================================================
Job                         Count  CPU time
==========================  =====  =============================================================
Simulator, top-level case   143    4,900 s in all. perf_loss_large took 741 s, perf_loss_small
                                   569 s, perf_tput_small 128 s and perf_tput_large 108 s, and a
                                   sample of 28 other cases 24 s on average (4 to 67 s).
Simulator, unit test        15     75 s in all, 1 to 15 s each
Verilator model, top level  3      620 s (top_default) and 665 s (top_large), of which 63 s
                                   and 49 s of verilation
Verilator model, unit       13     1,600 s in all. tx_sched took 125 s and ack_proc 586 s,
                                   of which 234 s of verilation.
Verilator case, top level   120    5,000 s in all. Seven cases took 0.7 to 3.5 times their
                                   simulator time, twice on the whole (admit_refuse 152 s,
                                   teardown_in_flight 90 s, perf_hdr_eack_large 71 s).
Verilator case, unit        13     250 s in all. tx_sched took 33 s, 4.5 times its simulator
                                   time, since unit models are compiled at ``-O0``.
Mutant                      29     320 s in all (one at a time in 304 s), with a lint of a
                                   few seconds each
Formal proof                15     510 s in all, one at a time in 417 s. hrm_fv_free took 98
                                   to 149 s, the longest.
Lint and elaboration        5      60 s in all (15 s to lint one build, 2 s to elaborate one)
==========================  =====  =============================================================

At one thread per job that run needed about 14,600 CPU seconds, 30 minutes on
eight cores with every core busy. The last CI run, with 248 top-level cases,
took 17,630 CPU seconds (user and system time of ``.ci/run``) and 2,274 s of
wall time on an otherwise idle eight-core machine. The longest chain is shorter. perf_loss_large
takes 12 minutes in the simulator, and the coverage cases start once the
models are built, about 3,500 CPU seconds of work that the first jobs share
with the longest simulator cases and proofs, after which the longest coverage
case takes under 3 minutes. The coverage run takes about three fifths of the
CPU time and the simulator cases a third.

12.4 Results
------------

The figures below come from the coverage step of the CI run of this tree
(``.ci/run`` from a fresh clone, seed 1, eight cores, 2,274 s for the whole
run, 2,258 s of it in ``make coverage``).

All 235 cases and unit tests that the run started passed and were counted.
The run leaves out the cases of ``dv/coverage/known_failures.txt`` and of
``dv/coverage/test_only.txt`` (section 12.1). The sweeps and the cases with
build parameters of their own run in ``make test`` only.

The line and branch figures of each unit of the RTL are listed below. The
whole RTL is above the target of 90% of lines and of branches.

============  ===================  ===================
Unit          Lines                Branches
============  ===================  ===================
ack_gen       33/33 100.0%         56/56 100.0%
ack_proc      406/416 97.6%        801/822 97.4%
common        24/25 96.0%          65/66 98.5%
ctx_store     72/72 100.0%         64/64 100.0%
desc_store    26/26 100.0%         54/54 100.0%
init_tl       74/74 100.0%         207/208 99.5%
regs          155/159 97.5%        141/142 99.3%
rue           317/318 99.7%        81/82 98.8%
rx_parse      121/122 99.2%        209/216 96.8%
tgt_tl        187/190 98.4%        411/426 96.5%
timer_mgr     131/133 98.5%        176/176 100.0%
tx_fmt        81/81 100.0%         160/160 100.0%
tx_sched      197/198 99.5%        414/416 99.5%
All           1,824/1,847 98.8%    2,839/2,888 98.3%
============  ===================  ===================

The covergroups of section 9 hit 167 of 182 bins. The 15 bins not hit are
those of the table in section 12.1, each with its reason. The RTL cover
properties hit 55 of 59. The four not hit are ``c_job_retry_limit`` of
``hrm_ack_proc_serial`` in the large parameterization and ``c_cascade_l2`` of
``hrm_timer_mgr_wheel`` in three. The retry-limit cases have build parameters
of their own and are not in the coverage run. The other three were not looked
into.

The points missed are listed in ``build/vl/missed.txt``. The 61 points missed
in an earlier run were read line by line, and none was in code that only the
parameters of a sweep case reach, so no point is excluded. The points of this
run were not read again.

12.5 Differences between the simulators
---------------------------------------

The cases below failed under Verilator and pass in the simulator (``make
test``, seed 1). Each is listed, with its reason, in
``dv/coverage/known_failures.txt`` and is not run by ``make coverage``, so the
coverage run does not show whether it still fails there.

====================  ==========================================================================
Case                  Seen under Verilator
====================  ==========================================================================
``lossy_mix_s5``      The RSN order check sees a request resent after a later push-data RSN of
                      the same walk. This was seen before the later changes to that check and
                      has not been run under Verilator since.
``perf_loss_large``   With the shorter traffic of section 12.1, 6 RTO expiries over 345
                      unordered losses left 98.3% recovered without an RTO, against 99%, on
                      earlier RTL.
``perf_loss_small``   The same, 4 expiries over 266 losses, 98.5%, on earlier RTL.
====================  ==========================================================================

At seeds other than the coverage run's, some top-level cases stop at time 0
under Verilator on a ``unique case`` check in ``hrm_tgt_tl_pull`` that sees the
random start state before reset is applied. This has not been traced.

Before an earlier run, ``perf_loss_large`` stopped under Verilator on a null handle
in the testbench's count of RTO expiries. Verilator 5.052 reads null from a
queue indexed by the expression ``(k >> 27) & 23'h7F_FFFF`` when bit 40 or bit
50 of ``k`` is set (the two bits tried in a small test), as the epoch bits of a
sent-packet key are in the second round of the case. The simulator reads the
right element. The testbench
now takes the index into a variable first. A run of the full case under
Verilator also measured 98.6% of losses recovered without an RTO in its first
round, below the target of 99%, where the simulator measures 99.2% with its
own random traffic, so the figure has little margin.

12.6 Causes traced
------------------

Four cases failed under Verilator and passed in the simulator before the
changes below. Each was traced with probe modules bound into a Verilator build,
and the causes are listed below.

====================  ======================================================  ===============
Case                  Cause                                                   State
====================  ======================================================  ===============
init_tl (unit)        The intake took exactly one request every two cycles    Fixed in the
                      with no margin. Four prefetched descriptors bounded     design
                      the requests in flight over a loop of eight cycles
                      (acceptance, LOCK, commit, refill), so a conflict of
                      two requests of one connection dropped the step rate
                      many connections to 0.48. The simulator failed the
                      same way at seed 12. With eight prefetched descriptors
                      the step measures 0.57 to 0.67 over seeds 1 to 25.
perf_tput256_large    The formatter counts in 4 bits the jobs whose first     Fixed in the
                      beat has left and whose done message has not, and the   design
                      count overflowed. The stream runs ahead of the read
                      side over jobs without payload while the done queue is
                      full, by up to the job queue depth. The simulator
                      reached 13 at seed 3. The count now holds JOB_DEPTH +
                      DONE_DEPTH.
reset_first           Two testbench races at one clock edge. The early        Fixed in the
                      packet was queued before reset was seen, so the link    testbench
                      could take it in that time step and drop it at the
                      reset edge. The ready check ran 4 cycles after init
                      ended, before the init bound, and reported a pull
                      ready that rose 6 cycles after init as never high.
cie_record            End A's acknowledgment processor takes a fourth send    Fixed in the
                      reference of descriptor 10 at cycle 7,244 while its     design
                      count of 3 is full, and the assertion a_legal_msg of
                      ``hrm_timer_mgr_ref`` fires. The descriptor, a CIE'd
                      push, was queued again for itself and its filling
                      RESYNC at cycles 5,587, 5,741, 6,251 and 7,244
                      (REG_RTO_MIN is 1,000 ns). The formatter, whose done
                      messages trailed its commands by about 1,950 cycles,
                      had reported none of these sends done.
====================  ======================================================  ===============

The fourth retransmission of ``cie_record`` was queued while the earlier
sends still waited for slow host reads, which overflowed a two-bit send count.
The count now has seven bits, and the case passes under Verilator at seed 1.
``cwnd_per_window`` once failed in the simulator only, because a connection
sent at data_win until the first ACK with a delay sample. It passes there since
SETUP clamps the starting window, and it was not run again under Verilator.

13 Mutants
==========

13.1 Flow
---------

``dv/mutants/mutants.tsv`` holds one-line faults planted on purpose to test
the testbenches. They are deliberate test bugs, and each is applied to a copy
of the tree, never to the design. ``dv/mutants/draw.py`` drew the lines once
with ``shuf`` from the RTL of the units, half of them in control logic, and
chose each fault from a fixed list of operators. The table was committed
before any run.

``make mutants`` runs ``dv/mutants/run.sh`` on every row, each row as a make
job (section 12.3). The script copies the tree, finds the row's line, applies
the fault to the copy, lints the unit's RTL in the copy with ``verilator
--lint-only`` (the file list of the unit testbench without its testbench
files), and runs the unit test or top-level case named in the row under a
wall-clock limit of 900 seconds (``MUTANT_TIMEOUT``). Other
changes to the RTL move lines after a draw, so the line is found by its old
text. The drawn line is used while it still holds that text, and otherwise the
one line of the file that holds it. ``dv/mutants/score.sh`` then compares the
results with the table and the waivers. The target fails unless every row has a
verdict and every survivor is waived.

The verdicts are listed below.

=========  ==========================================================  =====================================
Verdict    Meaning                                                     Effect on ``make mutants``
=========  ==========================================================  =====================================
KILLED     The test failed by a check, an assertion or its cycle       None
           watchdog
SURVIVED   The test passed                                             Fails, unless the row is waived
LINE_GONE  The old text is on no line of the file or on several        Fails until the row is drawn again
NO_BUILD   The copy failed lint or the simulator's compile             Fails until the row leaves the table
TIMEOUT    The test reached the wall-clock limit                       Fails, the flow needs attention
NO_RUN     The test left no result                                     Fails, the flow needs attention
=========  ==========================================================  =====================================

A build error and a wall-clock time-out are never a kill. Only the
testbench's own cycle watchdog kills a mutant that hangs.
``dv/mutants/waivers.txt`` holds at most two waivers, each with its reason,
and ``score.sh`` fails on a third waiver or on one without a reason.

13.2 Results
------------

A first run on the table of 30 rows found that M25 did not build (the fault
broke an assignment), and that row was taken out of the table. Three rows
survived the first run of the other 29 and each then gained a check that kills
it. M06 keeps the old value of REG_IRQ_ENABLE out of a write without byte 0,
which the register test now writes with partial strobes. M26 leaves a receive
side in the RNR block after a full RESYNC, which a parser-test case now
catches. M28 requeues every connection the ring selects, which the scheduler
test now catches by checking every pop of the ring against a model of the two
round lists. Rows whose lines moved with later changes were pointed at the
line that holds their old text. The run of ``make BUILD=build MUTANT_JOBS=4
mutants`` on the current RTL gave the results below in 1 minute 9 seconds of
wall time on eight cores that other jobs shared. ``make mutants`` is part of
CI. A later run of ``make -j1 mutants``, with M09 and M23 against top-level
cases and each lint on the unit's RTL alone, gave the same results in 304
seconds.

=====================  =====  ===============================================================
Result                 Rows   Rows by name
=====================  =====  ===============================================================
Killed                 28     M01 to M10, M12 to M24, M26 to M30
Survived, waived       1      M11, equivalent by reasoning (``dv/mutants/waivers.txt``)
=====================  =====  ===============================================================

M24 lets a repeated NACK_UNSYNC start the resend walks again within
REG_OOS_IVL. It survived every unit test and case once the resend walks
replaced the per-packet resend of NACK_UNSYNC, and its row now names
unsync_repeat, which kills it. Only ``run.sh M24`` was run after that change,
not the whole table.

M09 and M23 are run against top-level cases, because the acknowledgment unit
test is a known failure without any mutant, so its failure proves no kill.
smoke kills M09 on the descriptor store's release-list range assertion, and
unsync_fill kills M23, whose windows are not sent again after NACK_UNSYNC.
Both cases pass without the mutant. refusal_resend_lost and oos_win_drop let
M23 survive.

M11 loads stage 0 of the rate-update engine whenever it may load, where the
design loads it only on an accepted event. Every reader of stage 0 is gated by
its valid bit, which a load without an accepted event clears, so the word
loaded is never read and no test can kill the mutant. Two attempts to prove
this ended undecided, and the waiver stays one of reasoning. An induction
proof in SymbiYosys, of the original and the mutant side by side from any
shared state, with every register equal but stage 0 while it is empty, ran
past 10 minutes with Yices and with bitwuzla. Neither solver proved even two
copies of a 32 by 32 bit multiplier equal from equal registers within 5
minutes, because they meet the two copies of the datapath as unrelated logic.
The equivalence checker, given the original RTL and the synthesized mutant at
two connections, found no difference and no proof within its budget, once in
1,107 seconds without a named reset and once in 900 seconds with ``rst_ni``
named.

13.3 Faults planted by hand
---------------------------

The faults below are not rows of the mutant table, which holds drawn lines
only. Each was applied once to a copy of the tree, never to the design, to
show that the named test fails on a breach of the rule, and it is not run by
``make mutants``.

============================  =======================================  ================================  ===============
File                          Fault                                    Rule                              Test that fails
============================  =======================================  ================================  ===============
``hrm_tx_sched_walk.sv``      The two RSNs of the walk merge compare   RSN order of the merged walks     lossy_ordered,
                              swapped                                  (interface 6.4)                   rsn_order_both_refused,
                                                                                                         rsn_order_kept_again,
                                                                                                         rsn_order_refused_walk,
                                                                                                         rsn_order_fill_walk
``hrm_timer_mgr_update.sv``   An expiry never parks behind parked      Expiry order per owner            unit timer_mgr
                              entries                                  (architecture section 8)
``hrm_timer_mgr_wheel.sv``    The issue's last mark held at 0          First-in first-out slot lists     unit timer_mgr
``hrm_timer_mgr_update.sv``   The tail write of an append turned off   First-in first-out slot lists     unit timer_mgr
``hrm_timer_mgr_owner.sv``    The parked list's last mark held at 0    First-in first-out parked lists   unit timer_mgr
``hrm_tgt_tl_plist.sv``       An append of a gone generation takes     Parked pull of a gone generation  unit tgt_tl
                              the list record                          (architecture section 6.2)
``hrm_tx_sched_pick_end.sv``  The end of a walk of one kept packet     The RTO after walks               unit tx_sched
                              arms the timer                           (interface 6.4)
============================  =======================================  ================================  ===============

14 Netlist checks
=================

Two checks run on netlists rather than on the RTL, both outside CI and
described with their targets in ``syn/README.rst``. ``make equiv`` proves each
routed netlist of ``make pnr`` equal to its RTL with the equivalence checker.
``make gate`` runs ``smoke_4state`` on the synthesized netlist of the whole
block at the reduced sizes, from X and with zero delay. The testbench is built
with ``HRM_GATE`` for it, and ``dv/gate`` holds the models of the memory
macros, which hold their read data until the next read, as the RAM wrappers
expect. The checker ``hrm_gate_reset_check`` of ``dv/gate`` is bound into the
testbench for this run and requires every valid, ready and interrupt output
of each end to be known at the first cycle out of reset, as does the
assertion ``a_known_ctrl`` of ``hrm_tb_if`` at every later cycle.
``make gate-fault`` runs the same case on a copy of the netlist with the reset
of one output register tied off, and passes only when the reset check fails.

The netlist of the whole block passed ``smoke_4state`` and the reset check,
and the planted reset fault was caught. The synthesis of the whole block
needs the array limit raised to 8,192 bits, because the LOCK response queue
of the initiator intake holds 7,976 bits in registers. The routed netlists of
the units that met their layout goals were proved equal to their RTL.
``syn/README.rst`` (sections 5 and 6) gives the figures and the blocks.
