# Hermanus-RDMA

Hermanus-RDMA is a reliable transport engine for RDMA and NVMe-over-fabric
traffic, delivered as synthesizable SystemVerilog for a NIC ASIC. It runs on
one 533 MHz core clock on ASAP7 and ships in two builds.

| Build           | Line rate  | Connections | Descriptor pool | Data window | Request window | Datapath  |
|-----------------|------------|-------------|-----------------|-------------|----------------|-----------|
| `hrm_top_large` | 400 Gb/s   | 16,384      | 4,096           | 256         | 64             | 1,024 bit |
| `hrm_top_small` | 100 Gb/s   | 1,024       | 1,024           | 128         | 32             | 256 bit   |

Every size is a parameter of `hrm_top`, and the tests run it at small sizes
as well.

## Block diagram

```
             ULP initiator               ULP target                AXI4-Lite
      push  pull   cpl  pdata       req   rsp   rel                    |
        |     |     ^     ^          ^     |     ^              +-----------+
        v     v     |     |          |     v     |              | hrm_regs  |--> config, setup,
      +----------------------+     +-------------------+        +-----------+    teardown, events
      |     hrm_init_tl      |     |    hrm_tgt_tl     |
      +----------------------+     +-------------------+        +-------------+
         | append    ^ pull data       ^ target class           | hrm_timer_  |
         v           |                 |                        | mgr: wheel, |
   +-----------+   +--------------------------------+  RX AXIS  | free list,  |
   |  tx_ctx   |   |          hrm_rx_parse          |<----------| references  |
   | (context  |   | window check, admission,       |           +-------------+
   |  store)   |   | class buffers       <-> rx_ctx |
   +-----------+   +--------------------------------+
      ^     ^            | ACK/NACK class      | ACK requests
      |     |            v                     v
      |  +---------------------+         +-------------+        +-------------+
      |  |    hrm_ack_proc     |-------->|   hrm_rue   |        | hrm_ack_gen |
      |  | release, retransmit |         +-------------+        +-------------+
      |  +---------------------+               | results              | control packets
      |        | retransmissions               v                      v
   +--------------------+   commands   +------------------------+   TX AXIS
   |    hrm_tx_sched    |------------->|       hrm_tx_fmt       |---------->
   | ring, pacer, WRR   |              | AXI4 read, realignment |<--------- host memory
   +--------------------+              +------------------------+
        descriptors: hrm_desc_store (static, PSN, time, marks, links)
```

## Features

The features below are built and run in the top-level tests.

- Push and pull transactions numbered by RSN, on ordered and unordered
  connections, with three sliding windows per direction (request, push data
  and pull data) and 24-bit wraparound-safe sequence arithmetic. A PULL_DATA
  is acknowledged when it is admitted, so refused pushes never hold back the
  pull data that a storage target waits for.
- Two-bank context stores with a context cache, read-modify-write forwarding
  and locks, two updates per cycle.
- Receive parser with window check, admission credits and per-class buffers,
  so the parser never waits on a ULP. A packet is admitted at its last beat,
  so a security failure signalled on any beat never marks, acknowledges or
  delivers it.
- Coalesced BACK and EACK generation for the three windows, immediate ACKs on
  duplicates and gaps, NACK generation with per-window rate limits.
- Receiver-not-ready for push and pull with one refusal slot per window: only
  the kept packet is sent again after the delay, the rest of its window
  follows through the connection's own scheduling, and refusals are no
  congestion signal.
- Selective retransmission: EACK bitmaps mark descriptors and complete pushes,
  RACK loss detection per window with a reorder timer, a tail-loss probe timed
  from the departure of the newest packet and a second probe before the RTO, a
  probe of a resent head that was lost again, and an ACK flag that reports a
  push held by the target ULP at the base. A window whose base stands still
  keeps its own probe and RTO deadline while ACKs of the other windows arrive.
- Whole-window resends (RTO expiry, NACK_OOS go-back, the answer to
  NACK_UNSYNC) set a resend cursor per window and leave through a resend ring
  of the scheduler ahead of new data, eight descriptors per pick, passing
  packets already acknowledged or queued. On an ordered connection the request
  and push-data walks are merged by RSN and stop before the other window's
  kept packet while it waits out a refusal. While a walk is under way or the
  other window is refused, an ordered connection's kept packets and fills
  are sent as steps of that merge. A NACK_UNSYNC restarts a walk
  under way at the base, so it fills every acknowledged packet. The serial
  engine's job ends within 16 cycles, the RTO does not expire while a walk
  is under way, and after the walks it runs from the departure of the last
  packet resent.
- Completion-in-error records at the target, error PULL_DATA, RESOURCE
  refusals, host-read errors with filling RESYNC, the full RESYNC in answer to
  NACK_UNSYNC, transaction and target timeouts, retransmission timeout with
  backoff and the retry limit. A descriptor turned into a filling RESYNC or an
  error PULL_DATA is sent in that form, with no host read, by every later
  send, and the answer to NACK_UNSYNC fills the packets already acknowledged
  above the values it names. Refused pulls of an ordered connection wait in an
  RSN-ordered list at the target, and an ordered fill admitted while an
  earlier request may still be refused is recorded and stepped over. A pull
  answered by the target timer waits on the same list until the requests
  before it are settled, so the expected RSN passes it also after later
  refusals.
- BACK, EACK and NACK of another generation are dropped and counted like data
  packets of another generation.
- Teardown and the retry limit close a connection in one context update and
  hand its lists to a background release walk that yields to ACK processing,
  so rx_tready_o stays high. TEARDOWN stays busy until the packets of the
  connection taken for sending, ACKs and NACKs built before the close among
  them, have left the TX port.
- Pipelined acknowledgment processor: sixteen jobs of different connections
  under their context locks, lock requests, ACK application and write-back at
  one ACK per cycle with round-robin grants, one release path for the three
  windows, and the rate-update event sent ahead of the release walk.
- Transmit scheduler with an eligible ring, weighted round robin in rounds
  whose command slots go to the picks of the earlier round first, so
  backlogged connections share the port by weight, a timing-wheel pacer, a
  retransmission queue with strict priority, a congestion window on each data
  window and a mark RAM that wakes a connection blocked on cwnd when its
  rate-update result arrives.
- Formatter with an AXI4 read engine (4 KB splits, burst and byte credits), a
  limit on the bytes committed ahead of the wire, payload realignment for any
  address, exact send-time insertion and the current flow label on every
  packet.
- Hierarchical timer wheel, descriptor free list with target reserve and
  reference tracking.
- Delay-based rate-update engine with fabric and end-host windows, pacing
  below one packet and repathing.
- Register block with connection setup, teardown and query, error-event queue
  with interrupt, 64-bit statistics and read-only levels of every reclaimed
  resource. The software header is `sw/hrm_regs.h`.

## Measured results

Each figure below was printed by the named case of `make perf` (also part of
`make test`), on the simulator, at seed 1, in the last CI run (below). The
limits are the requirements' targets and, for the ACK latency, the
specification's. Host reads take 480 to 590 cycles (about 1 us) in the
throughput, transmit-rate and loss cases.

| Target                                              | Case                      | Requirement         | Measured                         |
|-----------------------------------------------------|---------------------------|---------------------|----------------------------------|
| Goodput, 4 KB pushes, 1,024 connections, large      | `perf_tput_large`         | at least 380 Gb/s   | 393.9 Gb/s                       |
| Goodput, 4 KB pushes, 1,024 connections, small      | `perf_tput_small`         | at least 95 Gb/s    | 98.5 Gb/s                        |
| Header rate, PUSH_DATA, large / small               | `perf_hdr_large`, `_small`| 0.5 packet/cycle    | 0.500 / 0.500                    |
| Header rate, PULL_REQ, large / small                | `perf_hdr_pullreq_*`      | 0.5 packet/cycle    | 0.500 / 0.500                    |
| Header rate, PULL_DATA, large / small               | `perf_hdr_pdata_*`        | 0.5 packet/cycle    | 0.500 / 0.500                    |
| Header rate, BACK, large / small                    | `perf_hdr_back_*`         | 0.5 packet/cycle    | 0.765 / 0.647                    |
| Header rate, EACK, large / small (wire rate)        | `perf_hdr_eack_*`         | 0.5 / 0.333         | 0.765 / 0.333                    |
| Rate-update result after the triggering ACK         | `perf_rue`                | within 100 cycles   | 55 cycles worst                  |
| The same for an ACK releasing 100 or more packets   | `perf_rue_release`        | within 100 cycles   | 49 cycles worst                  |
| First ACK beat after its trigger                    | `perf_rue`                | 16 cycles           | 15 cycles                        |
| Losses recovered without an RTO, 1% drop, large     | `perf_loss_large`         | at least 99%        | 99.7% unordered (1,110 losses), 100% ordered (1,114) |
| Goodput with 1% drop against the lossless run, large| `perf_loss_large`         | at least 90%        | 97.6% unordered, 92.5% ordered  |
| Losses recovered without an RTO, 1% drop, small     | `perf_loss_small`         | at least 99%        | 99.7% unordered (1,027 losses), 100% ordered (1,032) |
| Goodput with 1% drop against the lossless run, small| `perf_loss_small`         | at least 90%        | 93.8% unordered, 90.5% ordered  |
| Transmit rate, zero-length / 64-byte pushes, large  | `perf_txrate_large`       | 0.5 packet/cycle    | 0.540 / 0.521                    |
| Transmit rate, zero-length / 64-byte pushes, small  | `perf_txrate_small`       | 0.366 / 0.183 (wire)| 0.366 / 0.183                    |
| Goodput, 256-byte pushes and pulls, large / small   | `perf_tput256_*`          | none set            | 321.8 / 123.0 Gb/s               |

`perf_tput256_small` is limited by the wire (its links 98% and 92% busy) and
`perf_tput256_large` by the timer manager (see the known issues).

The loss cases run 64 connections with 768-byte (large) or 128-byte (small)
pushes from both ends until the links have dropped at least 1,000 packets in
each ordering mode, and print the number of losses with the figures. In the
small build the lossless run reaches 64.4 Gb/s per direction, close to the
wire limit of 128-byte pushes, and the run with drops 60.5 Gb/s (unordered).
With 50 read bursts the two runs reached 45.9 and 45.3 Gb/s, so the ratio
fell while both figures rose.

Synthesis runs at the slow ASAP7 corner against 533 MHz. Every path must
leave the setup uncertainty of `syn/constraints.sdc` (60 ps, of which 30 ps is
assumed clock jitter and 30 ps margin) and a further 188 ps (10% of the
period) that layout at reduced sizes needs. The figures are the synthesis
tool's estimate of the layout (`make synth-BUILD-BLOCK`), and every unit is
built with the parameters that `hrm_top` gives its instance, read from
`rtl/top`, at the default array limit of 4,096 bits. Each row of
`syn/README.rst` names the commit it was measured on: every unit of both
builds and the whole small build on commit 8ca25ef, and since then the units
whose RTL changed. ctx_tx, ctx_rx, desc_store, timer_mgr, tx_fmt, ack_gen,
rue, regs, init_tl, tgt_tl and rx_parse meet in both builds, rx_parse in the
large build with less than 1 ps to spare, and tx_sched (+3 ps, commit
cf8afe8) and ack_proc (+6 ps, commit 13403ce) meet in one build only.
tx_sched misses by 29 ps in the large build (commit e19d876), ack_proc by
1 ps in the small build, and the whole small build (1,320,124 cells, commit
8ca25ef) by 409 ps. The whole large build was not
run. tgt_tl meets by 4 ps (small) and 5 ps (large) on commit f3c5c48. The row
of the whole small build describes RTL older than this tree.

`make pnr` lays out the units with the stock OpenROAD flow at the WC and BC
corners. A block meets its goals when every net is routed, the router ends
with no DRC violation, no setup, hold, recovery or removal slack is negative
with the clock uncertainty applied (60 ps setup, 20 ps hold), and every port
has a minimum and a maximum delay. Each row of `syn/README.rst` section 5.1
names the commit it was laid out on, and the RTL of each unit there is that
of this tree. tx_sched (reduced sizes, 184,979 cells, +13.4 ps of setup slack
at WC), ctx_rx (reduced sizes, +118.1 ps), tgt_tl (reduced sizes, +23.8 ps),
init_tl (reduced sizes, +66.0 ps), regs and ack_gen (small sizes) meet every
goal, and `make equiv` proves their routed netlists equal to their RTL.
ctx_tx (reduced sizes, 338,506 cells) misses hold at BC by 3.4 ps at its
response output on the second attempt, and ack_proc (reduced sizes) misses
setup at WC by 60.6 ps at its link read port, with every path between
registers met. Both route without a fault, and their routed netlists are
proved equal to their RTL.
rx_parse (reduced sizes), tx_fmt and desc_store (small sizes) end with 558,
1,785 and 8,367 router DRC violations at the pins of their
`fakeregfile_128x64` tiles, and timer_mgr and rue missed the same way on
older RTL and under the earlier constraints. No ECO or metal-change script or
patch exists in the tree, since no layout needs one.
The whole block has not been laid out. `make gate` runs `smoke_4state` on the synthesized netlist of the whole
block at the reduced sizes, started from X, which passes with every valid,
ready and interrupt output known on leaving reset, and `make gate-fault`
shows that the reset check fails on a netlist with a register's reset
removed. `syn/README.rst` (sections 5 and 6) has the figures.

`make formal` runs the SymbiYosys proofs (window and bitmap logic across
wraparound, the free list, ordered re-delivery, the ACK bound, context store
ownership, class buffer order, and the scheduler's lock ownership and wait
bound), complete or to a stated depth. `make mutants` applies the deliberate
faults of its table and kills every one but M11, which is waived by reasoning.
`make coverage` runs the top-level cases and the unit testbenches under
Verilator and fails below 90% of the RTL's lines or branches.
The last CI run (`.ci/run` from a fresh clone with an empty HOME, 8 cores,
no other load) was made on commit 89f6c1c and passed in 2,274 s of wall time.
`make test` passed 262 cases and unit tests and reported the two listed
failures (`lossy_mix_s4` and `lossy_mix_s5`). The later commits of this tree
change documents only. `make mutants` killed 28 of 29 mutants, with M11
waived. All 15 proofs of `make formal` passed. `make coverage` passed its 90%
line and branch floor (98.8% of lines and 98.3% of branches), with 167 of 182
cover bins of the test plan hit and the rest listed with their reasons. It
left out, each with its reason, the sweeps, the cases with build parameters
of their own, `nack_stamp_alias` and the cases of
`dv/coverage/known_failures.txt`.

## Documents

The specification is in `doc/`: `interface.rst` (ports, wire format,
semantics, registers), `architecture.rst` (units, pipelines, RAMs, budgets),
`design_review.rst`, `verification.rst` (test plan, proofs, coverage, mutants)
and `protocol_model.rst` (the rumur models). The tools each target calls, and
their versions, are listed in `tools/README.rst`.

## Use

The test command, which CI runs, is:

```
make lint test elab coverage mutants formal
```

`.ci/run` runs it as one make with `-k` and a job limit of the number of
cores, so every goal runs and no more simulator, compiler or solver threads
run than there are cores. `make coverage` builds one Verilator model per
build and per unit testbench and fails below 90% of the RTL's lines or
branches. `make mutants` applies each deliberate fault of
`dv/mutants/mutants.tsv` to a copy of the tree and fails on a survivor that is
not waived, and `make formal` fails on any proof that does not pass.
`make perf` runs the measurement cases alone, `make model` runs the protocol
models, `make synth` runs synthesis, `make pnr` the layout, `make equiv` the
equivalence checks and `make gate` the gate-level run with its reset check,
all outside CI. The tools each target calls are listed in `tools/README.rst`.

## Known issues

The cases listed in `dv/tests/known_failures.txt` stay in the suite and fail;
CI reports them without failing. This tree is not a release: the sign-off
items below are open.

| Item | Reason |
|------|--------|
| Early RTO after a stalled window | While a window is stalled its own expiry stays where it was armed, and walks move the connection's timer past it. An ACK that then advances the other window's base re-arms the timer for the earlier of the two expiries (interface section 6.4), which has passed, and the same ACK ends the hold of the last resend, so the RTO expires at once and walks both windows again, as the text allows. It was seen in `rsn_order_fill_walk` at seed 3. |
| RSN order beside a waiting rest | `lossy_mix_s4` and `lossy_mix_s5` fail the RSN order check. In s5 a kept PULL_REQ that the acknowledgment processor sends through the retransmission queue, because no walk is under way and the push-data window is not refused, leaves ahead of a push of that window's rest, which waits for its own kept packet's acknowledgment (interface sections 6.4 and 9.1). Handing such a kept packet to a walk of one packet ordered it, but the held walk put off the RTO that the waiting rest needs, and three other cases hung, so that change was not kept. The failure of s4 (a request resend 15,000 cycles ahead of the push rest) is not traced. |
| Pass check ahead of the settled RSN | A pass check of the target timer can record, as the start of a run of fills, a pull that the settled RSN has already passed. The settled RSN then passes that run only at the next answer of the connection. No case shows a stall from it. A mend lengthens a path of the target layer that meets by a few picoseconds. |
| Stale kept RSN at the walk gate | The scheduler reads the other window's kept packet as outstanding from its RSN, which stays in the context after the packet is acknowledged. When the connection's RSNs come round to that value (once in 2^24 requests) while the window's retransmission mark is set, a walk of the other window waits at it until the next ACK of that window or the RTO. |
| Fills sent twice | A copy of a PSN queued before its fill was made leaves in fill form when the formatter reads its descriptor after the fill (interface section 9.7), and the fill queued for the conversion is sent as well, so the target receives the fill twice and drops the second as a duplicate. |
| RSN order check scope | With RSN_WALK set the wire monitor judges the RSN order of the push-data and request resends of an ordered connection in walks, beside a refusal of the other window, and for the rest of a refused window against the other window's resends from the refusal until that rest has been sent again (verification section 3.1). It leaves out what interface section 6.4 exempts: a send the scheduler may have taken before the NACK, refusal or RTO expiry it follows, and a kept packet or fill against the resends that section names. The ports show neither when the scheduler took a packet, nor an RTO expiry, nor which end of a refusal delay queued a kept copy, so the check reads each in the sender's favour within the backlog bound of interface section 10 and the two ticks by which a timer may fire late, and a send out of RSN order within that slack is not reported. For the same reason the newest packet of a window, which may be a probe, is not judged (beside the rest of a refused window only while REG_TLP is not 0), nor a resend below the base, a second copy of a PSN in one walk, or a resend more than WALK_GAP cycles after the last one of a walk. |
| Timed-out pulls held after a full RESYNC | A full RESYNC leaves the settled RSN of an ordered receive side unknown (interface section 9.7) until the ULP next answers a request of the connection. A pull answered by the target timer before that answer stays on the list of parked pulls, holding its descriptor, until a later answer or the teardown, and is checked again every REG_RNR_MIN. Until it leaves, a request that arrives at its RSN can draw one NACK_OOS (interface section 9.3). |
| Lost resend as the last packet | A resent head that is lost again while it is the last packet its window sent is not found lost by the probe, because no later packet is reported received after its copy. The probe then resends the tail, which moves the Karn mark off the base, and the head waits for the RTO. `perf_loss_small` shows one such RTO in about 1,000 losses. A duplicate's send time is not echoed, so the probes' own ACKs do not help. The probe also counts a resent head as lost as soon as a packet sent after its copy is reported received, without waiting REG_REORDER (interface section 6.4), so reordering longer than REG_TLP - REG_REORDER can send it again spuriously. |
| 256-byte goodput held by the timer | `perf_tput256_large` reaches 321.8 Gb/s with its links 61% busy, and names the timer manager as its limit: its command port waits in 45% of the cycles at A. The acknowledgment processor re-arms the retransmission timer on every ACK that makes progress, and a re-arm moves the timer's list entry. The small-packet row of interface section 14 (256-byte packets at line rate) is met in the small build only. |
| Transmit backlog | The formatter holds at most READ_CREDIT_B bytes (96 KB large, 24 KB small, about 1,050 cycles of line-rate data) committed ahead of the wire. The scheduler's queued packets and the formatter's intake queue come on top, so with 4 KB payloads and 1 us host reads a resend waits up to 2,852 cycles (large) or 4,714 cycles (small) behind new data by the bound of interface section 10, where the plan aims at about 1,200 cycles of line-rate data. `resend_wait_4k` measured 4,707 cycles against its bound. |
| Shared ports at capacity | The static RAM's read port and the timer wheel's issue slot are not split. At the transmit target the static read port is full, and the issue slot is full at two timer commands per packet (architecture section 9.3). |
| Constant ports | Every context-store client drives its write data to zero (CTX_WRITE is never used), the initiator's PSN read port is idle, its acceptance port to the target layer is tied to zero, and `rx_ack_req_i` of the initiator is not read. Removing them changes logic inside the context store, the descriptor store and the target layer. |
| Flop area | Sixteen picks, sixteen ACK job entries and 32 `tx_ctx` lock slots each hold a 1,229-bit context in flops, the descriptor store holds two conversion bits and a sent mark per descriptor in flops, each with a POOL-to-one read, and the initiator layer holds one timer mark per descriptor in flops with two POOL-to-one reads. Their area and timing have not been measured. |
| Coverage run gaps | `make coverage` does not run the nine sweep cases or the eight cases with build parameters of their own (cut_link, cut_link_retry, drain_retry, drain_teardown, perf_rue_release, refusal_no_congestion, rnr_storage_window, stats_count), which run in `make test`, nor `nack_stamp_alias`, whose 1.1 million cycles take about 9 minutes under Verilator (`dv/coverage/test_only.txt`). Under Verilator `rsn_order_kept_lost` (the RSN order check of the rest of a refused window), `lossy_mix_s5`, both `perf_loss` cases (with the coverage run's shorter traffic), `lossy_mix_s2`, `rsn_order_fill_both_small` (RSN order check), `msg_fill_lost_after_pull_rnr` (no push progress for 40,000 cycles, a possible stall), `rsn_order_kept_again_pull_short_small` and `teardown_blocked_query_small` (their own checks of the stimulus) fail, each listed with its reason in `dv/coverage/known_failures.txt`. They pass in the simulator at seed 1, except `lossy_mix_s5`. `rsn_order_kept_lost` and the last five are not traced there, and `msg_fill_lost_after_pull_rnr` was listed before the stall mends of the acknowledgment processor and has not been run under Verilator on this tree. The unit test of the acknowledgment processor stops under Verilator in its case of a NACK beside queued read-error reports, which waits for three reports queued behind a held fill, and is listed there too. Since only passing cases are counted, `make coverage` runs none of the listed cases, so it does not show whether they still fail there. |
| Timing margin | By the synthesis estimate with the clock uncertainty, tx_sched misses the 188 ps margin by 29 ps in the large build on the RTL of commit e19d876, and rx_parse meets it in the large build with less than 1 ps to spare on commit f5f6e65. The scheduler's miss runs from `init_done_i` to `label_wr_conn_o`, port to port, and needs the label write to the formatter registered. The whole small build misses by 409 ps on commit 8ca25ef. ack_proc misses by 1 ps in the small build and meets by 6 ps in the large build on commit 13403ce, after two attempts at its paths. The whole large build has not been synthesized. |
| Layout incomplete | ctx_tx misses hold at BC by 3.4 ps at `rsp_data_o` (6.5 ps on the first attempt). ack_proc misses setup at WC by 60.6 ps at its link read port `rl_rd_desc_o`, and every path between its registers meets. rx_parse (558 violations), tx_fmt (1,785) and desc_store (8,367) miss on router DRC violations at the pin edges of the `fakeregfile_128x64` tiles, and so did timer_mgr and rue, whose layouts describe older RTL and the earlier constraints. The whole block (1.1 million cells at the reduced sizes) has not been laid out. |
| Top-level reset tree untimed | The reset port of the whole block is cut by a false path, because it is released through the reset synchronizer. The tree from the synchronizer to the clear pins of every unit is built only in layout, and no layout of the whole block has been run, so its recovery and removal are not yet timed. Each unit times recovery and removal on its own reset port. |
| Clock jitter assumed | The setup uncertainty includes 30 ps of clock jitter (1.6% of the period), an assumed budget that must be confirmed against the PLL that drives `clk_i`. |
| M11 waived | The mutant is waived by reasoning. Proof attempts with SMT induction and with the equivalence checker ended undecided. |
| Message model run time | The runs of `make model` check 5.0 and 7.2 million states in 225 s and 160 s and the pipeline model in 48 s, measured under a load of 9 to 25, not on an idle machine. The three-transaction run covers an ordered connection only (`doc/protocol_model.rst`). |
| Thin margins | Some figures sit close to their targets: the small build's ordered goodput with drops (90.5% against 90%) and the wait of `resend_wait_4k` (4,707 cycles against 4,714). Under the coverage run's shorter traffic the loss cases missed 99% without an RTO on earlier RTL and are not run there. |
| Long cases | `perf_loss_large` and `perf_loss_small` take about 10 and 5 minutes of simulation. |
