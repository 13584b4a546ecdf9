.. ==========================================================================
.. protocol_model.rst : rumur models of retry, NACK and tx_ctx pipeline
.. ==========================================================================

==============
Protocol Model
==============

1. Design
=========

The retry and NACK protocol is checked with two Murphi models before its RTL
is written. ``model/hrm_msg.m`` holds the messages of one connection between
an initiator and a target over a lossy channel. ``model/hrm_pipe.m`` holds the
``tx_ctx`` update pipeline cycle by cycle, with the scheduler's append and
pick, the acknowledgment processor's list walks and the descriptor reference
drops. Both are checked by exhaustive search with rumur. A message or a state
that the protocol does not expect is an error in both models.

Each model keeps its sizes as constants at the top of the file. Some
constants switch off a rule that the model found necessary, so that the
counterexample behind that rule can be seen again (section 7).

2. Running
==========

``model/run.sh`` generates the C verifier with rumur (one thread, stuck-state
detection), compiles it with ``cc -O2 -mcx16``, runs it under a limit of 300 s
and exits non-zero on a missing tool, an error, a counterexample, a cover
that was not reached, a liveness failure or the time limit. Constants can be
overridden on the command line. ``MODEL_BUILD_DIR`` sets the build folder
(default ``/tmp/hrm_model``) and ``MODEL_TIMEOUT`` the limit in seconds.

The three runs that make up the check are listed below.

.. list-table::
   :header-rows: 1

   * - Run
     - Command
   * - Messages, two transactions
     - ``model/run.sh hrm_msg``
   * - Messages, three transactions on an ordered connection
     - ``model/run.sh hrm_msg TXNS=3 CHAN=1 PROGRESS=0 ORD_LO=1``
   * - Pipeline
     - ``model/run.sh hrm_pipe``

rumur is the Debian package ``rumur`` (version 2025.02.02 was used).

3. Message Model
================

3.1 Scope
---------

The model holds one connection. The initiator issues push and pull
transactions, and the target answers them. The target's own transactions
toward the initiator are not modeled, but its pull data travel in the
target's pull-data window with their own acknowledgments and NACKs. The
initiator's push-data and request windows and the target's pull-data window
make up the three windows of the interface specification.

The initiator keeps one descriptor per transaction with its PSN, list
membership, acknowledged and fill flags and the completed flag, the oldest
unacknowledged and next PSN of each window, an RNR slot per window, the
receive side of the pull-data window (synchronized flag, base and one
position) and a pending full RESYNC. The target keeps the receive context
(synchronized flag, push-data window positions with their CIE records,
request window positions, expected RSN, settled RSN, recorded run of fills,
OOS rate limit), one
transaction-layer record per request (with the ULP, parked, parked and ready,
answered, whether its answer is reported to the receive context, and for a
pull response its PSN, selective acknowledgment and fill flags), the ULP
delivery FIFO, the send window of its pull data with its RNR
slot and a pending full RESYNC.

Each RNR slot holds the kept packet of its window and whether the window is
refused. A NACK_RNR or NACK_RESOURCE that matches an outstanding packet makes
the slot keep the earlier of its packet and the one already kept, and marks
the window refused. While the window is refused, its packets from the kept
packet on are never sent again, and once the base has passed the kept packet
that holds for the whole window. The delay ends at any step, and the kept
packet alone is then sent again if it is still unacknowledged. The slot is
emptied at that point. A pull data packet is acknowledged when the initiator
admits it. The initiator's ACK carries the cumulative point of the pull-data
window and one selective bit.

Both directions share one channel of ``CHAN`` packets, held as a multiset, so
packets are reordered freely. Any packet can be lost at any step, and a packet
that finds the channel full is lost. Duplication is a rare event (below).

Timers are nondeterministic. The initiator may resend any outstanding,
unacknowledged packet at any step, except a packet that a refusal exempts.
This covers the RTO, the tail-loss probe, RACK, the OOS resend,
bitmap-driven retransmission and the scheduler's resend of a window after its
kept packet alike. A delay ends at any step, and so does the OOS interval.
The target treats its pull data the same way. An ACK leaves in the step that
makes it due, and a coalesced ACK is covered by the loss of earlier ones. An
ACK carries the cumulative point of each window and one selective bit per
window, which is the whole bitmap for a window of two.

The ULP at the target answers the requests in delivery order. It accepts,
refuses (RNR) or fails (CIE) each one, and it obeys the refusal contract: after
a refusal it also refuses every request already handed to it whose RSN is not
below the expected RSN. A push answer always updates the receive context, and
a pull answer does so only when the pull was admitted while a run of fills was
recorded or was delivered again, as in the RTL.

Rare events are limited to ``RARE`` per run (one by default). They are: a
duplicated packet, an admission refusal for lack of credit (RESOURCE for a
pull request, RNR for a push or for pull data at the initiator), a host-read
error at the initiator on any send of a push, a host-read error at the target
on any send of pull data, a pull transaction timeout, the loss of the
target's receive context and the loss of the initiator's receive context. The
target's loss happens only while its transaction layer is idle and, by rule 1
of section 6, while no target packet and no full RESYNC is in flight. After
the loss the target answers every packet with NACK UNSYNC until a full RESYNC
arrives. The initiator's loss, which takes the receive side of the pull-data
window, happens only while no initiator packet and no full RESYNC is in
flight. The initiator then answers pull data and their fills with NACK UNSYNC,
and the target sends a full RESYNC with its pull-data base, turns
selectively acknowledged pull data into fills and sends the rest again.

3.2 Sizes
---------

Each constant of the message model is listed below with its default.

.. list-table::
   :header-rows: 1

   * - Constant
     - Default
     - Meaning
   * - ``TXNS``
     - 2
     - transactions, each push or pull, and the connection ordered or not
   * - ``WIN``
     - 2
     - data window, request window and pull data window (must stay 2,
       because an ACK carries one selective bit per window)
   * - ``SEQ``
     - 8
     - RSN and PSN space, compared with serial arithmetic
   * - ``RSN_INIT``, ``DPSN_INIT``, ``RPSN_INIT``, ``TPSN_INIT``
     - 6, 7, 6, 7
     - first RSN and PSNs, so that every run wraps
   * - ``TRSN_INIT``
     - 3
     - next RSN of the target, which sends no request of its own
   * - ``CHAN``
     - 2
     - packets in flight, both directions together
   * - ``RARE``
     - 1
     - rare events in one run
   * - ``DUPS``, ``REFUSALS``, ``HOSTERR_I``, ``HOSTERR_T``, ``TIMEOUTS``,
       ``RXLOSS``, ``RXLOSS_I``
     - 1
     - enable each kind of rare event
   * - ``ORD_LO``, ``ORD_HI``
     - 0, 1
     - connections checked, from ``ORD_LO`` to ``ORD_HI`` (0 unordered, 1
       ordered)
   * - ``PROGRESS``
     - 1
     - 0 leaves out the progress proof
   * - ``QUIET``, ``FILLSTEP``, ``ACKORDER``, ``PDRSN``
     - 2, 1, 1, 1
     - rules 1, 2, 3 and 25 of section 6, lowered only to show their
       counterexamples

The start states cover every mix of pushes and pulls on each connection
that ``ORD_LO`` and ``ORD_HI`` select (8 start states for two transactions on
both kinds of connection, and 8 for three transactions on an ordered one).

A field that no rule reads in a state is undefined there, so that states
which differ only in such a field are counted once. The request PSN and the
report flag of a target record are undefined once its pull is answered, and
an OOS NACK carries only its RSN. Undefining them removes no behaviour.

3.3 Checks
----------

The properties of the message model are listed below.

.. list-table::
   :header-rows: 1

   * - Property
     - Checked as
   * - Completion exactly once
     - assertion at every completion that the completed flag is clear
   * - Right status
     - OK needs the target ULP to have accepted, CIE a ULP error, host error
       a read error at the initiator, remote host error one at the target,
       TIMEOUT a fired timeout
   * - Delivery to the target ULP
     - a request is consumed at most once (a second time only after the
       receive context was lost), and on an ordered connection every earlier
       RSN was consumed or filled first
   * - Windows
     - every new packet falls inside the receiver's window, in both
       directions, and no sender holds more than ``WIN`` PSNs
   * - Expected messages
     - no ACK beyond the next PSN, no selective bit for an unsent PSN, no
       NACK for an unsent request or with a wrong RSN, no RNR for a pull
       request, no CIE for a pull, no OOS on an unordered connection, no pull
       data for a push, no new PSN whose RSN is already passed, no queued push
       missing from the window, no pull-data fill without a loss of the
       initiator's receive context
   * - Refusals
     - a kept packet is still on its window when its delay ends, and a full
       RESYNC of the pull-data sender names the next RSN of its own requests,
       never the RSN of pull data or of a fill that replaces it
   * - Progress
     - liveness: from every reachable state a state is reachable in which
       every transaction is completed and its descriptor released
   * - Expected RSN
     - invariant: on an ordered connection whose receiver is synchronized,
       once every transaction is completed and released and the target holds
       no request, the expected RSN is the next new RSN
   * - No stuck state
     - rumur's stuck-state detection, with the finished state marked legal
   * - Reached
     - 19 covers, among them an OOS NACK, a RESOURCE NACK, an UNSYNC NACK,
       error pull data, an RNR NACK racing a retransmission that was already
       admitted, a held CIE record, a held pull request acknowledgment, a
       parked pull waiting for the expected RSN, the expected RSN back at the
       request that a recorded run of fills follows, a host-read error fill, an
       acknowledged push turned into a fill by a full RESYNC, late pull data
       after a timeout, a resynchronized receiver at either end, the
       push-data and request windows refused at once, a refused pull-data
       window, a kept packet acknowledged before its delay ended and a
       pull-data fill

3.4 Cuts
--------

The following is left out of the message model or cut to fit the time limit:

* Three transactions are checked only with one packet in flight, which
  removes reordering and any race between two packets. Three transactions
  with two packets in flight had not finished after 28.7 million states and
  586 s, even without the liveness check.
* Three transactions are checked only on an ordered connection
  (``ORD_LO=1``). With both kinds of connection the run took 1,377 s for
  16.9 million states, beyond the limit of 300 s. An unordered connection
  with a third transaction that waits for window space behind the first two
  is therefore not checked. There the target delivers each request on
  arrival and keeps no expected RSN, so no rule of RSN order is left out
  with it. An unordered connection is checked with two transactions.
* The three-transaction run checks safety only (``PROGRESS=0``). With the
  settled RSN and the run of fills its search reached 16.9 million states in
  724 s, and 14 minutes after the start its liveness proof still had 15.9
  million states to prove at about 7,000 a second. Progress is proved with
  two transactions.
* At most one rare event happens in a run, so a host-read error is never
  combined with a state loss, a duplicate or a timeout. With two rare events
  an initiator ACK can outlive two state losses, which the packet lifetime
  forbids, and it then aliases (section 7).
* The receive context is lost only while the target transaction layer is
  idle. A full node reset, with the transaction layer and the ULP lost too,
  is not modeled.
* Completion ordering at the initiator, coalescing timers and counts, the
  data-rx bitmap, handles reused by another transaction, generations,
  teardown, the retry limit, the error state and the reclamation of target
  pulls that the ULP never answers are not modeled.
* How quickly OOS, RACK, the tail-loss probe and the resend after a refusal
  recover is not checked, because any retransmission outside an exemption
  may happen at any step. The resend of a window through the scheduler's
  picks, its end at the list tail, and the rule that no descriptor is queued
  twice for it are therefore not modeled as steps of their own. Sends leave
  at once, so the model has no retransmission queue.
* The RACK exemption that lasts until the window's resend has ended is not
  told apart from the probe and RTO exemption, which ends with the delay,
  because a retransmission at any step stands for the RTO as well.
* The slot forgets its kept packet when the delay ends, so a later refusal
  keeps its own packet even while an earlier kept packet is still
  unacknowledged. That only narrows the exemption, and every send it then
  allows is one the retransmission rule allows anyway.
* Admission NACKs are not rate-limited, so every refusal draws its NACK.
  A NACK silenced by the limit is covered by the loss of the NACK.
* The congestion window, pacing, delay samples and Karn's rule are not
  modeled, so the rule that refusals give no congestion signal is not
  checked here.
* Target timeouts of pulls are not modeled, so every pull is answered by the
  ULP. Interface section 9.3 lets the expected RSN pass a pull that the
  target timer answered, and the model does not check that rule.
* The target sends no requests of its own, so the RSN of its full RESYNC is
  checked only against its next RSN, and the initiator keeps no expected RSN
  for the target's requests.

4. Pipeline Model
=================

4.1 Tables and Clients
----------------------

One step of the model is one clock cycle. Inputs chosen freely in each cycle
are a ULP request, an ACK that advances the cumulative point by 1 to ``WIN``
transmitted PSNs, a loss event that starts a go-back walk, and the formatter
finishing its head command.

The tables of the model are listed below.

.. list-table::
   :header-rows: 1

   * - Table
     - Contents
   * - ``tx_ctx`` entry
     - pending queue head and tail, outstanding data-window list head and
       tail, next PSN, oldest unacknowledged PSN, scheduler state (idle, on
       the ring, blocked)
   * - Link RAM
     - one link per descriptor, used by whichever list holds it
   * - Descriptor
     - PSN
   * - Reference flags
     - list and transaction flags and a send count per descriptor
   * - Free list
     - FIFO of free descriptors
   * - Drop queue
     - reference drops toward the reclamation manager, one served a cycle
   * - Formatter queue
     - send commands (first sends and retransmissions)
   * - Completion queue
     - released transactions toward the initiator layer
   * - Eligible ring
     - membership of the one connection

The three clients of the store are listed below.

.. list-table::
   :header-rows: 1

   * - Client
     - Access
     - Work
   * - Intake (``hrm_init_tl``)
     - RMW, up to two back to back
     - allocates a descriptor, appends it to the pending queue, puts an idle
       connection on the ring
   * - Pick (``hrm_tx_sched``)
     - RMW with a dependent link read at the response
     - pops the pending head into the outstanding list, assigns the PSN,
       takes the list and send references, queues the send, sets the
       scheduler state
   * - Walker (``hrm_ack_proc``)
     - LOCK
     - release walk (pops the head while its PSN is below the ACK, drops the
       list reference, reports the transaction) or go-back walk (queues a
       retransmission of every outstanding descriptor), one descriptor a
       cycle

The store grants one request a cycle (one bank), with the walker first, then
the pick, then intake. A response comes one cycle after the grant and holds
the entry as it was at the grant. An RMW writes the whole entry exactly two
cycles after the response. A lock ends with the walker's write in any later
cycle. A request of another client is held while an RMW or a lock is open, up
to and including its write cycle. Intake forwards its own write that has not
landed when its next access is granted.

4.2 Sizes
---------

Each constant of the pipeline model is listed below with its default.

.. list-table::
   :header-rows: 1

   * - Constant
     - Default
     - Meaning
   * - ``POOL``
     - 4
     - descriptors
   * - ``NREQ``
     - 8
     - ULP requests in a run, so every descriptor is reused
   * - ``WIN``
     - 3
     - data window
   * - ``SEQ``
     - 8
     - PSN space
   * - ``FMTQ``
     - 5
     - formatter queue
   * - ``DROPQ``
     - 2
     - drop queue
   * - ``SENDREF``
     - ``FMTQ``
     - largest send count (1 makes it a flag)
   * - ``HOLDWRITE``, ``FWDWRITE``, ``FMTCHECK``
     - 1
     - rules 18, 19 and 21 of section 6, lowered only to show their
       counterexamples

4.3 Checks
----------

The properties of the pipeline model are listed below.

.. list-table::
   :header-rows: 1

   * - Property
     - Checked as
   * - Ownership
     - no reference dropped that is not held, no descriptor freed while on a
       list or with a send queued, none allocated while in use, no
       formatter access to a descriptor freed or reused since its command
       was queued
   * - Never lost
     - the free list holds exactly the free descriptors, and liveness
   * - List integrity
     - whenever no RMW or lock is open, each list runs from its head to its
       tail, ends in null there and holds exactly the descriptors in that
       state. The pick takes only pending descriptors, the walks only
       outstanding ones
   * - Order
     - first sends leave in PSN order
   * - Scheduler
     - the connection is never put on the ring twice, nor while in a pick
   * - Queues
     - no overflow of the formatter or drop queue
   * - Progress
     - liveness: from every reachable state a state is reachable in which
       every request was sent, acknowledged and freed
   * - Reached
     - 8 covers: back-to-back appends with forwarding, a pick held behind
       an append, a blocked window, a release that reopens it, two sends of
       one descriptor queued, a reused descriptor, a release over two
       descriptors and a full drop queue

4.4 Cuts
--------

The following is left out of the pipeline model:

* One connection, so one bank and one ring member. The two banks split by
  connection bit 0 and the context cache are covered by the store contract
  only.
* The pull request and pull data queues and the request-window and
  pull-data outstanding lists, which use the same append, pick and walk as
  the push queue and the push-data list.
* The scheduler's resend after a refusal, which reads the links of an
  outstanding list from its resend position during a pick.
* The pipelined acknowledgment processor, which holds several connections'
  jobs at once. The model has one connection and one walker.
* Pacer slots, weights above one packet a pick, the congestion window and the
  rate-update engine.
* The timer wheel, teardown and the loss-detection walk that stops at the
  first packet sent after the newest delivered one. The go-back walk covers
  the walk mechanics.
* The target reserve that stalls intake.

5. Results
==========

The message model runs below were measured with the commands of section 2
after the idle fields were undefined and the three-transaction run was limited
to an ordered connection, with one verifier thread, on an 8-core machine that
other jobs kept at a load average of 12 to 18. The user time and the wall time
are those that ``time`` gave for the whole of ``model/run.sh``, generation and
compilation (about 14 s) included, and the check time is what the verifier
reports. The machine was not idle, so the user time is the better guide to a
run on one free core. Peak memory was not measured. The pipeline model was not
changed. Its row is the check time of one thread in ``make model``, with the
peak memory of an earlier run with two threads.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Check
     - User time
     - Wall time
   * - ``model/run.sh hrm_msg``
     - 5,047,245
     - 35,520,074
     - 246 s
     - 249 s
     - 261 s
   * - ``model/run.sh hrm_msg TXNS=3 CHAN=1 PROGRESS=0 ORD_LO=1``
     - 7,219,583
     - 44,072,969
     - 158 s
     - 163 s
     - 168 s
   * - ``model/run.sh hrm_pipe``
     - 99,379
     - 3,180,128
     - 48 s
     - not measured
     - not measured (122 MB)

Every run ended with no error and every cover reached, and the liveness
property was proved where it is checked. Each message run ends within the
limit of 300 s that ``model/run.sh`` sets. ``make model`` on the same files
checked the two message runs in 225 s and 160 s with the same counts, and took
465 s of wall time and 460 s of user time for all three runs.
``model/run.sh hrm_msg FILLSTEP=0`` still ends with the counterexample of
``msg_fill_lost_by_rnr_rollback`` (the invariant of the expected RSN fails
after 82,682 states). Before the cut, with two verifier
threads and a load average near 50, the two-transaction run had taken 491 s
and 996 s for 6,055,760 states, and the three-transaction run on both kinds
of connection 1,377 s for 16,932,424 states.

6. Decisions for the Specification
==================================

The rules below were decided while building the models and are not stated
elsewhere. Rules 1 to 3 and 25 were forced by counterexamples. The
specification must state each of them.

1. Setup leaves a receiver unsynchronized only after a quiet time of at least
   the packet lifetime, during which it sends nothing on that connection. No
   ACK or NACK of its earlier state and no full RESYNC of an earlier
   resynchronization can then still be in flight.
2. On an ordered connection the receiver keeps a settled RSN, below which the
   ULP has answered every request other than with RNR, and one run of fills
   recorded behind the request before it. A filling RESYNC with the expected
   RSN is admitted when the expected RSN is settled, when no run is recorded
   (it starts one) or when it lies just after the run or carries the RSN the
   run follows (it joins the run). Otherwise it is dropped unreceived, and the
   sender's retransmission brings it again. Admitting or re-delivering the
   request a run follows steps the expected RSN past the run. An answer other
   than RNR settles its RSN and every earlier one and frees a run behind a
   settled request. A refusal that moves the expected RSN back to r settles
   every RSN below r. A pull answer updates the receiver only when the pull was
   admitted while a run was recorded or was re-delivered.
3. On an ordered connection, a pull request is acknowledged only when every
   request with an earlier RSN is acknowledged (a push accepted by the ULP,
   or its CIE record filled). Until then it is received but unacknowledged,
   so a retransmission of it is a duplicate. On an unordered connection it
   is acknowledged on arrival.
4. A filling RESYNC passes the same RSN check as a request on an ordered
   connection. With the expected RSN it marks its PSN and steps past the
   RSN, with a later RSN it is dropped as early (OOS rules apply). A filling
   RESYNC that finds a CIE record marks the PSN accepted and frees the
   record, leaving the expected RSN alone. It needs no admission credit.
5. When the ULP refuses a request on an ordered connection, the expected RSN
   becomes the lower of itself and the refused RSN. A refused push has its
   PSN unmarked and draws NACK RNR. A refused pull is parked with its
   request still marked received.
6. A parked pull is delivered again after its delay. On an ordered
   connection it also waits until the expected RSN equals its RSN, and the
   expected RSN then steps past it.
7. A packet whose PSN is below the receive window or already marked is a
   duplicate and draws an ACK of the current state, except a push that finds
   its CIE record, which draws NACK CIE again with no delivery.
8. A NACK RNR or RESOURCE is accepted only when handle, PSN and RSN match an
   outstanding, unacknowledged descriptor, one already turned into a filling
   RESYNC included, and it then refuses the descriptor's window (rule 26). A
   NACK CIE completes the push and turns its descriptor
   into a filling RESYNC only when it matches an outstanding push that is
   not yet one. Any other NACK reports nothing.
9. An ACK whose cumulative point is below the oldest unacknowledged PSN is
   stale and ignored. One beyond the next PSN is a protocol error. A
   selective bit is applied when its PSN is outstanding, and it completes a
   push at once.
10. A pull whose data arrive before its request is acknowledged completes at
    once. Its request stays on the request list until acknowledged and may
    be sent again, and the target drops it as a duplicate.
11. A host-read error on a retransmission completes the push in error even
    when the target accepted an earlier copy. The error completion means that
    the outcome at the target is unknown.
12. A pull that times out with its request unacknowledged has the request
    PSN filled with its RSN. With the request acknowledged nothing is filled,
    and any pull data that arrive later are acknowledged and discarded.
13. A host-read error on pull data at the target, on the first send or a
    retransmission, turns the response into zero-length error PULL_DATA at
    the same PSN.
14. Every NACK UNSYNC makes the sender send a full RESYNC built at that
    moment. In the same step every descriptor acknowledged above the oldest
    unacknowledged PSN of its window becomes a filling RESYNC. A filling
    RESYNC that replaces a request packet counts as one when the RSN of the
    full RESYNC is chosen.
15. Pull data refused at initiator admission draw NACK RNR in the pull-data
    window, and the target sends them again as in rule 26.
16. After a loss of the receive context, a request that the lost state had
    accepted but not yet acknowledged is delivered to the ULP again.
17. No RSN or PSN is used twice within the packet lifetime, so serial
    comparison never sees more than half the space in use.
18. A store request held behind another client's RMW or lock is granted no
    earlier than the cycle after that client's write.
19. A client's forwarding covers each of its own writes that has not landed
    at the start of the grant cycle, including one that lands in that cycle.
20. The send reference is a count per descriptor, wide enough for every
    send that can be queued at once.
21. The pick checks formatter queue space at its response. Without space it
    picks nothing and the connection returns to the ring.
22. Reference drops pass through a bounded queue. A producer stalls while the
    queue is full, and the release walk holds its current descriptor until
    the drop is taken.
23. A descriptor freed in one cycle can be allocated from the next, and its
    link is set to null at allocation.
24. The store serves the walker before the pick and the pick before intake.
    No check depends on this order.
25. Pull data and the fills that replace them never supply the RSN of a full
    RESYNC. A sender with no request packet outstanding sends its next RSN.
26. Each window has its own RNR slot. A refusal keeps the earliest
    outstanding packet of its window that a refusal named, marks the window
    refused and restarts its delay, and leaves the other windows alone.
    While the window is refused, none of its packets from the kept packet on
    is sent again. When the delay ends, the kept packet alone is sent again,
    and the rest of the window follows once the kept packet is acknowledged.
27. Pull data are acknowledged when the initiator admits them, so the
    pull-data window needs one position per PSN and no acceptance by the
    initiator ULP.

7. Counterexamples
==================

Each counterexample found while the models were built is listed below with
the rule that removed it and the command that shows it again. Each becomes a
directed top-level test under the name given.

.. list-table::
   :header-rows: 1

   * - Test
     - Counterexample
     - Fixed by
     - Shown by
   * - ``msg_stale_ack_after_full_resync``
     - The target accepts a push, loses its receive context and answers the
       next packet with UNSYNC. The initiator sends a full RESYNC, and only
       then the ACK sent before the loss arrives. Its cumulative point moves
       the initiator's window past the base the target adopts, so the next
       push lands beyond the receive window. With a selective bit instead,
       the PSN is never filled and the connection hangs
     - rule 1
     - ``model/run.sh hrm_msg QUIET=0``
   * - ``msg_stale_full_resync_second_loss``
     - A full RESYNC from the first resynchronization is still in flight when
       the target loses its context again. It synchronizes the target with
       old values, no UNSYNC follows, and a PSN acknowledged selectively
       before the second loss is never filled
     - rule 1
     - ``model/run.sh hrm_msg RARE=2 QUIET=1``
   * - ``msg_fill_lost_by_rnr_rollback``
     - Ordered push, push. The first push is with the ULP when the second
       completes with a host-read error, and its filling RESYNC steps the
       expected RSN past it. The ULP then refuses the first push, and the
       expected RSN returns to it. Once the push is accepted again the target
       waits for the filled RSN, which the sender never sends again, so every
       later request is dropped as early
     - rule 2
     - ``model/run.sh hrm_msg FILLSTEP=0``
   * - ``msg_fill_lost_after_pull_rnr``
     - The same with a pull in the first place. The fill is admitted while the
       pull is with the ULP, the ULP refuses the pull, and the pull is parked
       and delivered again. The target then waits for the filled RSN. The run
       above reports the push case first, and this one was found with the
       start states narrowed to a pull followed by a push
     - rule 2
     - ``model/run.sh hrm_msg FILLSTEP=0``
   * - ``msg_resync_rsn_hole_after_lost_cie``
     - Ordered push, pull, push. The ULP fails the first push and its NACK
       CIE is lost, while the pull is acknowledged on arrival and completes.
       The target loses its context, and the full RESYNC carries the RSN of
       the first push. After the push is delivered again the target waits for
       the pull's RSN, which the initiator never sends again, and the last
       push is dropped as early for ever
     - rule 3
     - ``model/run.sh hrm_msg TXNS=3 CHAN=1 ACKORDER=0``
   * - ``msg_resync_rsn_from_pull_data_fill``
     - Two pulls. The target sends both PULL_DATA, and the initiator admits
       and selectively acknowledges the second while the first is still on
       its way. The initiator loses its receive context and answers the
       first with UNSYNC. The target turns the acknowledged PULL_DATA into a
       fill, and its full RESYNC takes the RSN of that fill, which is an RSN
       of the initiator's own requests. An ordered receiver would then wait
       for RSNs the target never sends
     - rule 25
     - ``model/run.sh hrm_msg PDRSN=0``
   * - ``msg_pull_data_ack_outlives_two_losses``
     - Unordered pull, pull with two losses of the receive context. Each pull
       is answered three times, so their pull data use six of the eight
       PSNs. An initiator ACK of pull data sent before the first loss arrives
       after the second and reads as one beyond the next PSN. The packet
       lifetime forbids a packet to outlive a quiet time, but the model
       enforces the quiet time only for target packets and full RESYNCs
     - rules 1 and 17, no protocol change (a limit of the model)
     - ``MODEL_TIMEOUT=600 model/run.sh hrm_msg RARE=2``
   * - ``pipe_grant_in_other_write_cycle``
     - Two back-to-back appends. The pick is granted in the cycle in which
       the second append writes, reads the tail as the first descriptor,
       empties the queue and loses the second descriptor
     - rule 18
     - ``model/run.sh hrm_pipe HOLDWRITE=0``
   * - ``pipe_forward_own_write_in_grant_cycle``
     - The second of two appends is granted in the cycle in which the first
       writes and does not forward it. It reads an empty queue and an idle
       connection, overwrites the head and puts the connection on the ring a
       second time while a pick is pending
     - rule 19
     - ``model/run.sh hrm_pipe FWDWRITE=0``
   * - ``pipe_two_retransmissions_send_flag``
     - Two go-back walks queue two retransmissions of one descriptor. With a
       send flag the first finished send clears it and the second drops it
       again, so the descriptor could be freed while the formatter still
       holds a command for it
     - rule 20
     - ``model/run.sh hrm_pipe SENDREF=1``
   * - ``pipe_pick_formatter_full``
     - Go-back walks fill the formatter queue, and a pick then queues a
       first send into the full queue
     - rule 21
     - ``model/run.sh hrm_pipe FMTCHECK=0``
