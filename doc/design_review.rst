.. ============================================================================
.. design_review.rst : design review findings and their fixes
.. ============================================================================

====================================
Hermanus-RDMA design review
====================================

The architecture was reviewed before design work started by working concrete
cases through it: operations that meet on the same state, full queues, errors
and resets in mid-operation, and the budgets. A second review of the revised
design checked the port structure and the error handling again. Every fault
below was shown with a failing case and is fixed in the design. DR rows come
from the first review and SR rows from the second. Section numbers refer to the
Hermanus-RDMA interface specification.

+-------+-----------------------------+----------+-------------------------------+-----------------+
| ID    | Failing case                | Severity | Fix                           | Covered by      |
+=======+=============================+==========+===============================+=================+
| DR-01 | A target ULP keeps its      | High     | The parser never waits for a  | Not yet covered |
|       | request stream stalled      |          | ULP. Admitted packets go to   |                 |
|       | until one of its own pulls  |          | per-class buffers, and a full |                 |
|       | completes. The parser waits |          | buffer makes admission refuse |                 |
|       | behind the next push, the   |          | with NACK_RNR or              |                 |
|       | pull data that would end    |          | NACK_RESOURCE (sections 9.6,  |                 |
|       | the stall is queued behind  |          | 11).                          |                 |
|       | it, and ACKs of every       |          |                               |                 |
|       | connection stop.            |          |                               |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| DR-02 | A pull times out and its    | High     | Stale pull data is            | Not yet covered |
|       | PULL_DATA arrives           |          | acknowledged and discarded    |                 |
|       | afterwards. The data is     |          | (section 9.10).               |                 |
|       | dropped without an          |          |                               |                 |
|       | acknowledgment, so the      |          |                               |                 |
|       | peer's data window stays    |          |                               |                 |
|       | pinned at that PSN until    |          |                               |                 |
|       | its retry limit.            |          |                               |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| DR-03 | A descriptor is freed while | High     | A descriptor is freed only    | Not yet covered |
|       | still in use: a pull        |          | when its list, transaction    |                 |
|       | completes before the ACK of |          | and send references have all  |                 |
|       | its request and leaves a    |          | ended, counted in one place.  |                 |
|       | freed entry on the request  |          | The first completion wins and |                 |
|       | list, a CIE'd push is       |          | later ones report nothing     |                 |
|       | reused before its RESYNC is |          | (sections 8.4, 10).           |                 |
|       | acknowledged, or a late ACK |          |                               |                 |
|       | frees a descriptor whose    |          |                               |                 |
|       | spurious retransmission is  |          |                               |                 |
|       | still queued. Lists         |          |                               |                 |
|       | corrupt, or another payload |          |                               |                 |
|       | is sent under the PSN.      |          |                               |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| DR-04 | A host-read error on an     | High     | A filling RESYNC carries the  | Not yet covered |
|       | ordered connection. The     |          | RSN it replaces, and the      |                 |
|       | filling RESYNC covers the   |          | ordered target advances past  |                 |
|       | PSN but not the RSN, so the |          | it. A request is never sent   |                 |
|       | target keeps waiting for    |          | again after its error         |                 |
|       | that RSN and drops every    |          | completion (sections 9.7,     |                 |
|       | later request as early      |          | 9.9).                         |                 |
|       | until the retry limit.      |          |                               |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| DR-05 | A full RESYNC hands over    | High     | The full RESYNC carries the   | Not yet covered |
|       | the oldest open RSN. When   |          | RSN of the oldest request     |                 |
|       | that is a pull whose        |          | packet not yet acknowledged,  |                 |
|       | request was already         |          | or the next RSN (section      |                 |
|       | acknowledged, nobody sends  |          | 9.8).                         |                 |
|       | it again and the ordered    |          |                               |                 |
|       | receiver waits forever.     |          |                               |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| DR-06 | A pull request is marked    | High     | Admission credits are checked | Not yet covered |
|       | received, and possibly      |          | in the same rx_ctx update     |                 |
|       | acknowledged, before the    |          | that marks the packet and     |                 |
|       | target finds it has no      |          | advances the expected RSN     |                 |
|       | descriptor. A later         |          | (section 9.6).                |                 |
|       | NACK_RESOURCE cannot undo   |          |                               |                 |
|       | the mark, so the pull times |          |                               |                 |
|       | out on a loss-free network, |          |                               |                 |
|       | and on an ordered           |          |                               |                 |
|       | connection the next RSN has |          |                               |                 |
|       | already been admitted.      |          |                               |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| DR-07 | At one packet per two       | High     | Two banks per store give two  | Not yet covered |
|       | cycles with random          |          | updates per cycle. The        |                 |
|       | connections a push needs    |          | rate-update engine and the    |                 |
|       | 1.5 rx_ctx updates per      |          | completion order keep their   |                 |
|       | cycle and the sending side  |          | own RAMs, and the updates per |                 |
|       | about 2.5 tx_ctx updates    |          | packet are budgeted.          |                 |
|       | per packet, against one     |          |                               |                 |
|       | update per cycle of a 1R1W  |          |                               |                 |
|       | RAM.                        |          |                               |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| DR-08 | With one NACK_OOS per gap   | High     | NACK_OOS repeats once per     | Not yet covered |
|       | on an ordered connection, a |          | interval, so the next early   |                 |
|       | lost NACK or a lost resend  |          | arrival or probe draws it     |                 |
|       | draws nothing from later    |          | again. The loss target is     |                 |
|       | early arrivals and costs an |          | measured on ordered and       |                 |
|       | RTO, about 2% of losses at  |          | unordered connections         |                 |
|       | 1% drop against at most 1%. |          | (section 9.5).                |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| DR-09 | 32 outstanding bursts of 4  | Medium   | Up to 64 bursts and a byte    | Not yet covered |
|       | KB payloads cover about 700 |          | credit of 128 KB (large) or   |                 |
|       | cycles of read latency,     |          | 32 KB (small) (section 4.4).  |                 |
|       | about 200 Gb/s at a latency |          |                               |                 |
|       | of 1,400 cycles.            |          |                               |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| DR-10 | A second ACK of a           | Medium   | The engine owns its state,    | Not yet covered |
|       | connection whose rate       |          | its pipeline is at most 32    |                 |
|       | update is in flight waits   |          | cycles, and its result goes   |                 |
|       | for it, and with            |          | straight to the scheduler's   |                 |
|       | arbitration on three tx_ctx |          | parameter RAM and wakes a     |                 |
|       | passes its result can take  |          | blocked connection.           |                 |
|       | more than 100 cycles. A     |          |                               |                 |
|       | connection blocked on its   |          |                               |                 |
|       | congestion window is never  |          |                               |                 |
|       | woken when the window       |          |                               |                 |
|       | grows.                      |          |                               |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| DR-11 | With one lazily re-armed    | Medium   | Doubly linked slot lists, so  | Not yet covered |
|       | entry per timer, a timer    |          | an entry moved earlier is     |                 |
|       | moved earlier (a probe      |          | moved at once.                |                 |
|       | before the RTO, a backoff   |          |                               |                 |
|       | reset) fires late or never. |          |                               |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| DR-12 | A target pull waiting for   | Medium   | Every descriptor is on a      | Not yet covered |
|       | its ULP is on no list, so   |          | connection list or has a live |                 |
|       | teardown cannot find it and |          | timer (section 9.12).         |                 |
|       | the target reserve leaks.   |          |                               |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| DR-13 | After a reset, generations  | Medium   | SETUP supplies the generation | Not yet covered |
|       | and handles start again     |          | and the initial sequence      |                 |
|       | from constants, so a stale  |          | numbers (section 6.1).        |                 |
|       | PULL_DATA from the peer can |          |                               |                 |
|       | match a new pull.           |          |                               |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| SR-1  | The target ULP cannot tell  | High     | A release is presented once   | Not yet covered |
|       | when a pull response buffer |          | per accepted pull response,   |                 |
|       | is free. If it reuses the   |          | after its PULL_DATA is        |                 |
|       | buffer early, a             |          | data-acknowledged or          |                 |
|       | retransmission rereads it   |          | abandoned and its last read   |                 |
|       | and sends other data under  |          | has ended (section 5.5).      |                 |
|       | a valid PSN.                |          |                               |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| SR-2  | On an ordered connection a  | High     | Refused pulls are parked by   | Not yet covered |
|       | push is refused with RNR    |          | RSN, the expected RSN returns |                 |
|       | and the pull after it is    |          | to the refused request, and a |                 |
|       | refused too. The push is    |          | parked pull is delivered      |                 |
|       | admitted again, but the     |          | again only when the expected  |                 |
|       | pull was already            |          | RSN reaches it and its delay  |                 |
|       | acknowledged and is never   |          | has passed (section 9.3).     |                 |
|       | sent again, so the expected |          |                               |                 |
|       | RSN stops at it. A          |          |                               |                 |
|       | re-delivery timer could     |          |                               |                 |
|       | also deliver the pull       |          |                               |                 |
|       | before the push.            |          |                               |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| SR-3  | A receiver loses its state  | High     | After NACK_UNSYNC the sender  | Not yet covered |
|       | and is resynchronized to    |          | fills every acknowledged PSN  |                 |
|       | the sender's oldest         |          | above the values with a       |                 |
|       | unacknowledged values. PSNs |          | RESYNC and clears the         |                 |
|       | above them that the old     |          | received marks of the rest    |                 |
|       | state had acknowledged are  |          | (section 9.8).                |                 |
|       | never sent again and leave  |          |                               |                 |
|       | holes, and packets it had   |          |                               |                 |
|       | reported received are never |          |                               |                 |
|       | resent.                     |          |                               |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| SR-4  | Pulls to slow targets hold  | High     | Separate push and pull        | Not yet covered |
|       | every descriptor, and a     |          | streams, and a cap on         |                 |
|       | stalled pull at the head of |          | descriptors held by pulls     |                 |
|       | a shared request stream     |          | (REG_PULL_CAP, default half   |                 |
|       | also blocks pushes, so the  |          | the pool). Pushes stall only  |                 |
|       | data window stops while     |          | at the target reserve         |                 |
|       | pull requests are stalled.  |          | (sections 4.2, 11).           |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| SR-5  | A descriptor's timer entry  | High     | A descriptor entry of an old  | Not yet covered |
|       | from before a teardown      |          | generation releases its       |                 |
|       | expires after the           |          | descriptor silently, and      |                 |
|       | connection is reused, and   |          | per-connection entries of an  |                 |
|       | re-delivers an old pull or  |          | old generation are dropped    |                 |
|       | sends a response under the  |          | (section 9.10).               |                 |
|       | new generation. A           |          |                               |                 |
|       | per-connection entry of the |          |                               |                 |
|       | old generation retransmits  |          |                               |                 |
|       | on the new connection.      |          |                               |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
| SR-6  | With one CIE slot per       | High     | Each admitted push reserves a | Not yet covered |
|       | connection, a second CIE    |          | push slot that becomes its    |                 |
|       | while the slot is busy is   |          | CIE record, from a pool whose |                 |
|       | turned into an RNR. The     |          | size REG_STATUS shows. A push |                 |
|       | push is retried, the ULP    |          | sent again for a CIE'd PSN is |                 |
|       | may accept it, and the      |          | answered from its record      |                 |
|       | initiator reports success   |          | (section 9.4).                |                 |
|       | for a push the target       |          |                               |                 |
|       | refused.                    |          |                               |                 |
+-------+-----------------------------+----------+-------------------------------+-----------------+
