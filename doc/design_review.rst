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
below was shown with a failing case and is fixed in the design. DR-01 to DR-13
come from the first review and SR rows from the second. DR-14 to DR-20 concern
the design as it was first integrated. Their fixes give each direction a
pull-data window and keep the acknowledgment path at the header rate. DR-21,
DR-24 and DR-26 concern whole-window resends, which now leave through the
scheduler, DR-22 the headroom of the acknowledgment path, DR-23 and DR-27 the
transmit packet rate and the shared ports behind it, and DR-28 the release of a
closed connection's lists. Section numbers refer to the Hermanus-RDMA interface
specification unless a row names the architecture description.

The last column names the top-level case of the Hermanus-RDMA verification
plan, or the unit test, that checks each fix. A case that fails against the
current RTL (``make test``, seed 1) is marked as a known issue, and every case
named without a mark passes. The findings are listed below.

+-------+-----------------------------+----------+-----------------------------+--------------------------+
| ID    | Failing case                | Severity | Fix                         | Covered by               |
+=======+=============================+==========+=============================+==========================+
| DR-01 | A target ULP keeps its      | High     | The parser never waits for  | nvme_target,             |
|       | request stream stalled      |          | a ULP. Admitted packets go  | admit_refuse             |
|       | until one of its own pulls  |          | to per-class buffers, and a |                          |
|       | completes. The parser waits |          | full buffer makes admission |                          |
|       | behind the next push, the   |          | refuse with NACK_RNR or     |                          |
|       | pull data that would end    |          | NACK_RESOURCE (sections     |                          |
|       | the stall is queued behind  |          | 9.6, 11).                   |                          |
|       | it, and ACKs of every       |          |                             |                          |
|       | connection stop.            |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-02 | A pull times out and its    | High     | Stale pull data is          | pull_timeout             |
|       | PULL_DATA arrives           |          | acknowledged and discarded  |                          |
|       | afterwards. The data is     |          | (section 9.10).             |                          |
|       | dropped without an          |          |                             |                          |
|       | acknowledgment, so the      |          |                             |                          |
|       | peer's data window stays    |          |                             |                          |
|       | pinned at that PSN until    |          |                             |                          |
|       | its retry limit.            |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-03 | A descriptor is freed while | High     | A descriptor is freed only  | cie, pull_timeout,       |
|       | still in use: a pull        |          | when its list, transaction  | cie_record               |
|       | completes before the ACK of |          | and send references have    |                          |
|       | its request and leaves a    |          | all ended, counted in one   |                          |
|       | freed entry on the request  |          | place. The first completion |                          |
|       | list, a CIE'd push is       |          | wins and later ones report  |                          |
|       | reused before its RESYNC is |          | nothing (sections 8.4, 10). |                          |
|       | acknowledged, or a late ACK |          |                             |                          |
|       | frees a descriptor whose    |          |                             |                          |
|       | spurious retransmission is  |          |                             |                          |
|       | still queued. Lists         |          |                             |                          |
|       | corrupt, or another payload |          |                             |                          |
|       | is sent under the PSN.      |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-04 | A host-read error on an     | High     | A filling RESYNC carries    | host_read_err            |
|       | ordered connection. The     |          | the RSN it replaces, and    |                          |
|       | filling RESYNC covers the   |          | the ordered target advances |                          |
|       | PSN but not the RSN, so the |          | past it. A request is never |                          |
|       | target keeps waiting for    |          | sent again after its error  |                          |
|       | that RSN and drops every    |          | completion (sections 9.7,   |                          |
|       | later request as early      |          | 9.9).                       |                          |
|       | until the retry limit.      |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-05 | A full RESYNC hands over    | High     | The full RESYNC carries the | unsync_resync            |
|       | the oldest open RSN. When   |          | RSN of the oldest request   |                          |
|       | that is a pull whose        |          | packet not yet              |                          |
|       | request was already         |          | acknowledged, or the next   |                          |
|       | acknowledged, nobody sends  |          | RSN (section 9.8).          |                          |
|       | it again and the ordered    |          |                             |                          |
|       | receiver waits forever.     |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-06 | A pull request is marked    | High     | Admission credits are       | admit_refuse             |
|       | received, and possibly      |          | checked in the same rx_ctx  |                          |
|       | acknowledged, before the    |          | update that marks the       |                          |
|       | target finds it has no      |          | packet and advances the     |                          |
|       | descriptor. A later         |          | expected RSN (section 9.6). |                          |
|       | NACK_RESOURCE cannot undo   |          |                             |                          |
|       | the mark, so the pull times |          |                             |                          |
|       | out on a loss-free network, |          |                             |                          |
|       | and on an ordered           |          |                             |                          |
|       | connection the next RSN has |          |                             |                          |
|       | already been admitted.      |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-07 | At one packet per two       | High     | Two banks per store give    | perf_hdr_small,          |
|       | cycles with random          |          | two updates per cycle. The  | perf_hdr_large           |
|       | connections a push needs    |          | rate-update engine and the  |                          |
|       | 1.5 rx_ctx updates per      |          | completion order keep their |                          |
|       | cycle and the sending side  |          | own RAMs, and the updates   |                          |
|       | about 2.5 tx_ctx updates    |          | per packet are budgeted.    |                          |
|       | per packet, against one     |          |                             |                          |
|       | update per cycle of a 1R1W  |          |                             |                          |
|       | RAM.                        |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-08 | With one NACK_OOS per gap   | High     | NACK_OOS repeats once per   | lossy_ordered,           |
|       | on an ordered connection, a |          | interval, so the next early | lossy_mix_s3 (drops a    |
|       | lost NACK or a lost resend  |          | arrival or probe draws it   | NACK_OOS each way),      |
|       | draws nothing from later    |          | again. The loss target is   | perf_loss_large,         |
|       | early arrivals and costs an |          | measured on ordered and     | perf_loss_small          |
|       | RTO, about 2% of losses at  |          | unordered connections       |                          |
|       | 1% drop against at most 1%. |          | (section 9.5).              |                          |
|       |                             |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-09 | 32 outstanding bursts of 4  | Medium   | Up to 64 bursts and a byte  | perf_tput_large,         |
|       | KB payloads cover about 700 |          | credit of 128 KB (large) or | perf_tput_small          |
|       | cycles of read latency,     |          | 32 KB (small) (section      |                          |
|       | about 200 Gb/s at a latency |          | 4.4).                       |                          |
|       | of 1,400 cycles.            |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-10 | A second ACK of a           | Medium   | The engine owns its state,  | perf_rue                 |
|       | connection whose rate       |          | its pipeline is at most 32  |                          |
|       | update is in flight waits   |          | cycles, and its result goes |                          |
|       | for it, and with            |          | straight to the scheduler's |                          |
|       | arbitration on three tx_ctx |          | parameter RAM and wakes a   |                          |
|       | passes its result can take  |          | blocked connection.         |                          |
|       | more than 100 cycles. A     |          |                             |                          |
|       | connection blocked on its   |          |                             |                          |
|       | congestion window is never  |          |                             |                          |
|       | woken when the window       |          |                             |                          |
|       | grows.                      |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-11 | With one lazily re-armed    | Medium   | Doubly linked slot lists,   | timer_mgr unit test,     |
|       | entry per timer, a timer    |          | so an entry moved earlier   | tlp_probe                |
|       | moved earlier (a probe      |          | is moved at once.           |                          |
|       | before the RTO, a backoff   |          |                             |                          |
|       | reset) fires late or never. |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-12 | A target pull waiting for   | Medium   | Every descriptor is on a    | teardown_busy,           |
|       | its ULP is on no list, so   |          | connection list or has a    | teardown_rnr_pull        |
|       | teardown cannot find it and |          | live timer (section 9.12).  |                          |
|       | the target reserve leaks.   |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-13 | After a reset, generations  | Medium   | SETUP supplies the          | reset_alone, reset_mid   |
|       | and handles start again     |          | generation and the initial  |                          |
|       | from constants, so a stale  |          | sequence numbers (section   |                          |
|       | PULL_DATA from the peer can |          | 6.1).                       |                          |
|       | match a new pull.           |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| SR-1  | The target ULP cannot tell  | High     | A release is presented once | pull_release_after_ack   |
|       | when a pull response buffer |          | per accepted pull response, |                          |
|       | is free. If it reuses the   |          | after its PULL_DATA is      |                          |
|       | buffer early, a             |          | data-acknowledged or        |                          |
|       | retransmission rereads it   |          | abandoned and its last read |                          |
|       | and sends other data under  |          | has ended (section 5.5).    |                          |
|       | a valid PSN.                |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| SR-2  | On an ordered connection a  | High     | Refused pulls are parked by | rnr_mixed_ordered        |
|       | push is refused with RNR    |          | RSN, the expected RSN       |                          |
|       | and the pull after it is    |          | returns to the refused      |                          |
|       | refused too. The push is    |          | request, and a parked pull  |                          |
|       | admitted again, but the     |          | is delivered again only     |                          |
|       | pull was already            |          | when the expected RSN       |                          |
|       | acknowledged and is never   |          | reaches it and its delay    |                          |
|       | sent again, so the expected |          | has passed (section 9.3).   |                          |
|       | RSN stops at it. A re-      |          |                             |                          |
|       | delivery timer could also   |          |                             |                          |
|       | deliver the pull before the |          |                             |                          |
|       | push.                       |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| SR-3  | A receiver loses its state  | High     | After NACK_UNSYNC the       | unsync_resync,           |
|       | and is resynchronized to    |          | sender fills every          | reset_unsync             |
|       | the sender's oldest         |          | acknowledged PSN above the  |                          |
|       | unacknowledged values. PSNs |          | values with a RESYNC and    |                          |
|       | above them that the old     |          | clears the received marks   |                          |
|       | state had acknowledged are  |          | of the rest (section 9.8).  |                          |
|       | never sent again and leave  |          |                             |                          |
|       | holes, and packets it had   |          |                             |                          |
|       | reported received are never |          |                             |                          |
|       | resent.                     |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| SR-4  | Pulls to slow targets hold  | High     | Separate push and pull      | pull_stall,              |
|       | every descriptor, and a     |          | streams, and a cap on       | pull_stall_push_flow     |
|       | stalled pull at the head of |          | descriptors held by pulls   |                          |
|       | a shared request stream     |          | (REG_PULL_CAP, default half |                          |
|       | also blocks pushes, so the  |          | the pool). Pushes stall     |                          |
|       | data window stops while     |          | only at the target reserve  |                          |
|       | pull requests are stalled.  |          | (sections 4.2, 11).         |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| SR-5  | A descriptor's timer entry  | High     | A descriptor entry of an    | teardown_busy,           |
|       | from before a teardown      |          | old generation releases its | teardown_rnr_pull        |
|       | expires after the           |          | descriptor silently, and    |                          |
|       | connection is reused, and   |          | per-connection entries of   |                          |
|       | re-delivers an old pull or  |          | an old generation are       |                          |
|       | sends a response under the  |          | dropped (section 9.10).     |                          |
|       | new generation. A per-      |          |                             |                          |
|       | connection entry of the old |          |                             |                          |
|       | generation retransmits on   |          |                             |                          |
|       | the new connection.         |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| SR-6  | With one CIE slot per       | High     | Each admitted push reserves | cie, cie_record          |
|       | connection, a second CIE    |          | a push slot that becomes    |                          |
|       | while the slot is busy is   |          | its CIE record, from a pool |                          |
|       | turned into an RNR. The     |          | whose size REG_STATUS       |                          |
|       | push is retried, the ULP    |          | shows. A push sent again    |                          |
|       | may accept it, and the      |          | for a CIE'd PSN is answered |                          |
|       | initiator reports success   |          | from its record (section    |                          |
|       | for a push the target       |          | 9.4).                       |                          |
|       | refused.                    |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-14 | A storage target refuses    | High     | A pull-data window of its   | nvme_target,             |
|       | pushes with RNR while its   |          | own in each direction, cwnd | nvme_target_ordered,     |
|       | ULP waits for its own pull. |          | applied to each data window | nvme_target_pool         |
|       | With push and pull data in  |          | alone, and refusals that    |                          |
|       | one data window, the        |          | are no congestion signal    |                          |
|       | refused pushes pin the      |          | (sections 6.2, 6.5, 9.1).   |                          |
|       | sender's base and their     |          |                             |                          |
|       | retries shrink its cwnd, so |          |                             |                          |
|       | the PULL_DATA the ULP waits |          |                             |                          |
|       | for never leaves, and the   |          |                             |                          |
|       | pinned base also keeps      |          |                             |                          |
|       | pull-response descriptors   |          |                             |                          |
|       | from being freed.           |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-15 | Packets of 256 bytes at 400 | High     | A pipelined acknowledgment  | perf_hdr_pullreq_large,  |
|       | Gb/s arrive at about 0.37 a |          | processor, pull-data        | perf_hdr_pullreq_small,  |
|       | cycle. An ACK that releases |          | matcher and target          | perf_hdr_pdata_large,    |
|       | one descriptor takes 9 to   |          | pull-event path, and the    | perf_hdr_pdata_small,    |
|       | 11 cycles in a serial       |          | header rate required for    | perf_hdr_back_large,     |
|       | acknowledgment processor    |          | every packet class (section | perf_hdr_back_small,     |
|       | and a PULL_DATA about 7 in  |          | 14).                        | perf_hdr_eack_large,     |
|       | the pull-data matcher, so   |          |                             | perf_hdr_eack_small,     |
|       | ACKs and pull data back up  |          |                             | perf_tput256_large,      |
|       | while zero-length pushes    |          |                             | perf_tput256_small       |
|       | alone meet the header rate. |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-16 | A target refuses one push   | High     | After the delay only the    | rnr_storage_window       |
|       | of a full window of 4 KB    |          | kept packet is sent again.  |                          |
|       | pushes. After each delay    |          | The rest of its window      |                          |
|       | the sender queues the       |          | follows through the         |                          |
|       | refused push and every      |          | connection's own picks once |                          |
|       | later one at strict         |          | it is acknowledged, and no  |                          |
|       | priority, and each new      |          | descriptor is queued twice  |                          |
|       | NACK_RNR queues them again, |          | for a resend (section 9.1). |                          |
|       | so the retransmission queue |          |                             |                          |
|       | never drains and the        |          |                             |                          |
|       | PULL_DATA that would end    |          |                             |                          |
|       | the refusals never leaves.  |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-17 | While pushes are refused,   | Medium   | RACK state per window, a    | refusal_no_congestion    |
|       | an acknowledged PULL_DATA   |          | refused window exempt from  |                          |
|       | makes a RACK state shared   |          | RACK, the probe and the RTO |                          |
|       | by all windows declare them |          | from its kept packet on,    |                          |
|       | lost every round trip. cwnd |          | and admission NACKs         |                          |
|       | falls to its minimum and    |          | rate-limited per window     |                          |
|       | the flow label steps with   |          | (sections 6.4, 7.9).        |                          |
|       | nothing lost.               |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-18 | Ordered connection with     | High     | PULL_DATA and its fills     | unsync_resync, protocol  |
|       | none of its own requests    |          | take part in no RSN         | model                    |
|       | outstanding and two         |          | comparison, and NACK_OOS    |                          |
|       | PULL_DATA outstanding, the  |          | goes back in the push-data  |                          |
|       | later one acknowledged.     |          | and request windows only    |                          |
|       | After NACK_UNSYNC the later |          | (sections 8.3, 9.5, 9.8).   |                          |
|       | one becomes a fill, the     |          |                             |                          |
|       | full RESYNC takes the       |          |                             |                          |
|       | pull's RSN, and the         |          |                             |                          |
|       | receiver waits for RSNs     |          |                             |                          |
|       | that are never sent again.  |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-19 | An ACK after a recovered    | Medium   | The event leaves from the   | perf_rue_release         |
|       | loss releases about a       |          | ACK job's first context     |                          |
|       | hundred descriptors. With   |          | read, with the acknowledged |                          |
|       | the rate-update event sent  |          | count taken from the base   |                          |
|       | after the release walk, the |          | advances (section 6.5).     |                          |
|       | result reaches the          |          |                             |                          |
|       | scheduler about 240 cycles  |          |                             |                          |
|       | after the ACK.              |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-20 | Pulls at one every two      | Medium   | Each kind of target pull    | perf_hdr_pdata_large,    |
|       | cycles need four target     |          | event (delivery, ULP        | tgt_tl unit test         |
|       | events each. With one       |          | answer, response, release)  |                          |
|       | target event every two      |          | sustains one every two      |                          |
|       | cycles in all, the target   |          | cycles on its own path      |                          |
|       | finishes one pull in eight  |          | (section 14).               |                          |
|       | cycles and admission        |          |                             |                          |
|       | refuses three pulls in      |          |                             |                          |
|       | four.                       |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-21 | Random loss of every class  | High     | An RTO, NACK_OOS or         | lossy_mix_s1, ack_proc   |
|       | in the small build. An RTO  |          | NACK_UNSYNC sets a resend   | unit test                |
|       | or a NACK_UNSYNC answer     |          | cursor per window and puts  |                          |
|       | queues a whole window of 4  |          | the connection on the       |                          |
|       | KB pushes into the          |          | scheduler's resend ring,    |                          |
|       | retransmission queue, which |          | and the job ends within 16  |                          |
|       | drains at the wire rate.    |          | cycles. The RTO does not    |                          |
|       | The serial engine's job     |          | expire while a walk is      |                          |
|       | lasts thousands of cycles,  |          | under way (sections 6.4,    |                          |
|       | a NACK behind it fills the  |          | 9.5, 9.8).                  |                          |
|       | ACK and NACK class buffer,  |          |                             |                          |
|       | and rx_tready stays low at  |          |                             |                          |
|       | both ends with 755 of 800   |          |                             |                          |
|       | transactions open.          |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-22 | BACKs and EACKs at one      | Medium   | Lock requests, ACK          | perf_hdr_back_large,     |
|       | every two cycles in the     |          | application and write-back  | perf_hdr_eack_large,     |
|       | large build reach 0.498 a   |          | each take one ACK a cycle,  | perf_hdr_back_small,     |
|       | cycle. Eight job entries of |          | with round-robin grants. A  | perf_hdr_eack_small,     |
|       | about 16 cycles each, and   |          | release takes one link      | ack_proc unit test       |
|       | lock requests and ACK       |          | grant per descriptor.       |                          |
|       | application at one every    |          | Sixteen job entries cover a |                          |
|       | two cycles, give exactly    |          | life of 32 cycles at the    |                          |
|       | 0.5, so a cycle lost to a   |          | header rate (section 14).   |                          |
|       | bank conflict is never made |          |                             |                          |
|       | up.                         |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-23 | Pushes and pulls of 256     | Medium   | The free list refills the   | perf_txrate_large,       |
|       | bytes on 1,024 connections. |          | initiator offers every      | perf_txrate_small,       |
|       | The transmit path sends     |          | cycle, the reference state  | perf_tput256_large,      |
|       | 0.08 packets per cycle with |          | has four banks, the intake  | perf_tput256_small,      |
|       | its link 13% busy, where    |          | keeps eight LOCKs in        | perf_tput_large,         |
|       | the pool is sized for 0.37. |          | flight, tx_ctx has sixteen  | perf_tput_small          |
|       | The host memory answers in  |          | lock slots per bank and the |                          |
|       | 20 to 60 cycles, so 64      |          | scheduler sixteen picks.    |                          |
|       | outstanding bursts never    |          | READ_BURSTS (320 large, 128 |                          |
|       | limit, but at 1 us they cap |          | small) covers 590 cycles at |                          |
|       | 256-byte traffic near 130   |          | the wire rate of 64-byte    |                          |
|       | Gb/s.                       |          | pushes (sections 2, 4.4).   |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-24 | A connection on the         | High     | The resend ring has its own | lossy_mix_s1 (ring       |
|       | eligible ring is appended   |          | head, tail and link RAM,    | membership assertions),  |
|       | to a resend ring that       |          | and the tx_ctx bit rs_ring, | ack_proc unit test       |
|       | shares its link storage.    |          | set only when clear, admits |                          |
|       | Its link is overwritten and |          | a connection once (section  |                          |
|       | every later connection      |          | 6.4).                       |                          |
|       | falls off the eligible      |          |                             |                          |
|       | ring. A second NACK during  |          |                             |                          |
|       | the walk appends it twice.  |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-25 | An RTO sets the cursor at   | High     | The cursor keeps its        | late_acks, ack_proc unit |
|       | PSN 100, and a pick leaves  |          | descriptor and PSN in       | test                     |
|       | it at descriptor 104. Late  |          | tx_ctx. The ACK job that    |                          |
|       | ACKs move the base to 200,  |          | releases the cursor moves   |                          |
|       | descriptor 104 is freed and |          | it to the new head in the   |                          |
|       | reused by connection B, and |          | same context update, or     |                          |
|       | A's next pick follows its   |          | ends the walk when the list |                          |
|       | link into B's list. A pick  |          | empties. A pick passes at   |                          |
|       | that passes 199 packets     |          | most eight descriptors and  |                          |
|       | holds A's lock for about    |          | then requeues the           |                          |
|       | 200 cycles.                 |          | connection (section 6.4).   |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-26 | A storage target refuses    | Medium   | A refused window's walk     | ack_proc unit test       |
|       | pushes 102 to 355, and push |          | ends below its kept packet. |                          |
|       | 100 is lost twice. A cursor |          | A walk holds back only the  |                          |
|       | over 100 to 355 at the RTO  |          | new packets of its own      |                          |
|       | resends 254 exempt pushes,  |          | window, and on an ordered   |                          |
|       | and new data of every       |          | connection the push-data    |                          |
|       | window, including the       |          | and request walks hold each |                          |
|       | PULL_DATA the target waits  |          | other (sections 6.4, 9.1).  |                          |
|       | for, waits for the walk.    |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-27 | BACKs at one every two      | High     | The architecture            | perf_txrate_large and    |
|       | cycles each re-arm or       |          | description counts the uses | perf_txrate_small (fail  |
|       | cancel the retransmission   |          | of every shared port per    | with 64-byte pushes,     |
|       | timer, and a move in a      |          | packet at the transmit      | listed as known issues), |
|       | doubly linked slot list     |          | rate, with the counts       | perf_tput256_large,      |
|       | writes four rows. One       |          | measured by the transmit    | timer_mgr unit test      |
|       | packet every two cycles     |          | probe (section 9.3). The    |                          |
|       | also costs a pending-queue  |          | scheduler, the              |                          |
|       | pop and an outstanding-list |          | acknowledgment processor    |                          |
|       | pop, the whole read port of |          | and its release walk each   |                          |
|       | the link RAM, with nothing  |          | read a copy of the link RAM |                          |
|       | left for the walks.         |          | of their own, and the       |                          |
|       |                             |          | reference state moved to    |                          |
|       |                             |          | four banks. A slot-list     |                          |
|       |                             |          | write takes an issue slot   |                          |
|       |                             |          | of the timer wheel, so the  |                          |
|       |                             |          | lists never pass their      |                          |
|       |                             |          | ports. The static RAM and   |                          |
|       |                             |          | the wheel are not split,    |                          |
|       |                             |          | and their worst cases are   |                          |
|       |                             |          | stated there.               |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
| DR-28 | A peer resets while         | Medium   | Teardown and the retry      | teardown_busy,           |
|       | connection A has about      |          | limit close the connection  | teardown_reuse_inflight, |
|       | 3,000 pushes pending. A     |          | in one context update and   | ack_proc unit test       |
|       | reaches the retry limit and |          | hand its lists to a         |                          |
|       | the serial engine releases  |          | background release walk of  |                          |
|       | 3,300 descriptors over      |          | up to 8 connections, which  |                          |
|       | 3,300 to 10,000 cycles      |          | reads and sends only when   |                          |
|       | while a NACK of another     |          | the acknowledgment          |                          |
|       | connection waits behind it. |          | processor leaves its ports  |                          |
|       | The ACK and NACK buffer     |          | idle. Neither job holds the |                          |
|       | fills in about 100 cycles   |          | ACK and NACK buffer for     |                          |
|       | and rx_tready_o stays low   |          | more than 20 cycles         |                          |
|       | for 6 to 19 us on every     |          | (sections 9.11, 9.12, 11).  |                          |
|       | connection. Teardown of a   |          |                             |                          |
|       | busy connection does the    |          |                             |                          |
|       | same.                       |          |                             |                          |
+-------+-----------------------------+----------+-----------------------------+--------------------------+
