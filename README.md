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
- Selective retransmission: EACK bitmaps mark descriptors and complete
  pushes, RACK loss detection per window with a reorder timer, a tail-loss
  probe timed from the departure of the newest packet and a second probe
  before the RTO, a probe of a resent head that was lost again, and an ACK
  flag that reports a push held by the target ULP at the base.
- Whole-window resends (RTO expiry, NACK_OOS go-back, the answer to
  NACK_UNSYNC) set a resend cursor per window and leave through a resend ring
  of the scheduler ahead of new data, eight descriptors per pick, passing
  packets already acknowledged or queued. On an ordered connection the
  request and push-data walks are merged by RSN. The serial engine's job ends
  within 16 cycles, the RTO does not expire while a walk is under way, and
  after the walks it runs from the departure of the last packet resent.
- Completion-in-error records at the target, error PULL_DATA, RESOURCE
  refusals, host-read errors with filling RESYNC, the full RESYNC in answer
  to NACK_UNSYNC, transaction and target timeouts, retransmission timeout
  with backoff and the retry limit. Refused pulls of an ordered connection
  wait in an RSN-ordered list at the target, and an ordered fill admitted
  while an earlier request may still be refused is recorded and stepped over.
- Teardown and the retry limit close a connection in one context update and
  hand its lists to a background release walk that yields to ACK processing,
  so rx_tready_o stays high.
- Pipelined acknowledgment processor: sixteen jobs of different connections
  under their context locks, lock requests, ACK application and write-back at
  one ACK per cycle with round-robin grants, one release path for the three
  windows, and the rate-update event sent ahead of the release walk.
- Transmit scheduler with an eligible ring, weighted round robin, a
  timing-wheel pacer, a retransmission queue with strict priority, a
  congestion window on each data window and a mark RAM that wakes a
  connection blocked on cwnd when its rate-update result arrives.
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
`make test`), on the simulator, at seed 1, in the CI run of this tree. The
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
| Header rate, BACK, large / small                    | `perf_hdr_back_*`         | 0.5 packet/cycle    | 0.762 / 0.837                    |
| Header rate, EACK, large / small (wire rate)        | `perf_hdr_eack_*`         | 0.5 / 0.333         | 0.762 / 0.333                    |
| Rate-update result after the triggering ACK         | `perf_rue`                | within 100 cycles   | 51 cycles worst                  |
| The same for an ACK releasing 100 or more packets   | `perf_rue_release`        | within 100 cycles   | 49 cycles worst                  |
| First ACK beat after its trigger                    | `perf_rue`                | 16 cycles           | 15 cycles                        |
| Losses recovered without an RTO, 1% drop, large     | `perf_loss_large`         | at least 99%        | 99.2% unordered (1,121 losses), 100% ordered (1,105) |
| Goodput with 1% drop against the lossless run, large| `perf_loss_large`         | at least 90%        | 97.5% unordered, 92.4% ordered  |
| Losses recovered without an RTO, 1% drop, small     | `perf_loss_small`         | at least 99%        | 99.4% unordered (1,025 losses), 99.9% ordered (1,028) |
| Goodput with 1% drop against the lossless run, small| `perf_loss_small`         | at least 90%        | 93.6% unordered, 90.6% ordered  |
| Transmit rate, zero-length / 64-byte pushes, large  | `perf_txrate_large`       | 0.5 packet/cycle    | 0.516 / 0.521                    |
| Transmit rate, zero-length / 64-byte pushes, small  | `perf_txrate_small`       | 0.366 / 0.183 (wire)| 0.366 / 0.183                    |
| Goodput, 256-byte pushes and pulls, large / small   | `perf_tput256_*`          | none set            | 279.4 / 124.1 Gb/s               |

The header-rate cases also pass at seeds 2 and 3 (BACK 0.771 and 0.758
large, 0.853 and 0.862 small), run outside CI with `make perf SEED=N`.
`perf_tput256_small` is limited by the wire (its links 99% and 94% busy) and
`perf_tput256_large` by the timer manager (see the known issues).

The loss cases run 64 connections with 768-byte (large) or 128-byte (small)
pushes from both ends until the links have dropped at least 1,000 packets in
each ordering mode, and print the number of losses with the figures. In the
small build the lossless run reaches 64.3 Gb/s per direction, close to the
wire limit of 128-byte pushes, and the run with drops 60.2 Gb/s (unordered).
With 50 read bursts the two runs reached 45.9 and 45.3 Gb/s, so the ratio
fell while both figures rose.

Synthesis at the slow ASAP7 corner against 533 MHz with the 188 ps margin
(10% of the period) that layout at reduced sizes needs, by the synthesis
tool's estimate of the layout, was run on every unit and both whole builds
(`make synth-BUILD-BLOCK`). On the RTL of commit eb020bc, ctx_tx, ctx_rx,
desc_store, timer_mgr, tx_fmt, tgt_tl, ack_gen, rue and regs meet the margin
in both builds and rx_parse in the small build. rx_parse misses it by 24 ps in
the large build, tx_sched by 80 ps (small) and 41 ps (large), ack_proc by
295 ps and 467 ps (commit 1be9cad), and the whole builds by 42 ps and 5 ps.
The rows were measured before the transmit-rate, resend-walk and formatter
changes, so none of them describes the present RTL exactly.
`syn/README.rst` has the table, with the commit that each row was measured
on.

`make pnr` lays out the units at reduced sizes with the stock OpenROAD flow at
the WC and BC corners. On the RTL of commit bf2446b, tx_sched, tgt_tl,
ctx_rx and ctx_tx meet every goal (every net routed, no router DRC violation,
no negative setup or hold slack, a minimum and a maximum delay on every port),
and `make equiv` proves their routed netlists equal to the RTL. desc_store,
ack_gen, regs and init_tl met every goal on earlier RTL. ack_proc routes
cleanly but misses setup at WC by 424 ps. timer_mgr and rx_parse, like rue
and tx_fmt before them, miss on router DRC violations at the pins of the
`fakeregfile_128x64` register-file tiles. The whole block has not been laid
out. `make gate` runs `smoke_4state` on the synthesized netlist of the whole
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
The CI run of this tree (`.ci/run` from a fresh clone with an empty HOME, 8
cores) took 28 minutes. `make test` passed 118 cases and unit tests with one
known failure, `make mutants` killed 28 of 29 mutants with M11 waived, every
proof of `make formal` passed, and `make coverage` measured 98.3% of the RTL's
lines and 98.6% of its branches, every unit at 94.7% or more, with 166 of 182
cover bins of the test plan hit and the rest listed with their reasons.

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
| `lossy_mix_s1` fails | The RSN order check of ordered walks sees push-data PSN ee0cf6 (RSN 4d5efe) of one connection sent again after request RSN 4d5eff, where both had left in RSN order some 1,000 cycles earlier. It has not been traced whether a second walk began there or one walk sent the packet twice. Every transaction of the case completes. |
| 256-byte goodput held by the timer | `perf_tput256_large` reaches 279.4 Gb/s with its links 55% and 57% busy, and names the timer manager as its limit: its command port waits in 46% of the cycles at A. The acknowledgment processor re-arms the retransmission timer on every ACK that makes progress, and a re-arm moves the timer's list entry. The plan's aim that the wire or the pool limit this case is met in the small build only. |
| Transmit backlog | The formatter holds at most READ_CREDIT_B bytes (96 KB large, 24 KB small, about 1,050 cycles of line-rate data) committed ahead of the wire. The scheduler's queued packets and the formatter's intake queue come on top, so with 4 KB payloads and 1 us host reads a resend waits up to 2,852 cycles (large) or 4,714 cycles (small) behind new data by the bound of interface section 10, where the plan aims at about 1,200 cycles of line-rate data. `resend_wait_4k` measured 4,707 cycles against its bound. |
| Ordered resends beside a refusal | On an ordered connection a push-data or request walk waits before the RSN of the other window's kept packet until that packet has been sent, and of two refused windows the kept packet with the earlier RSN goes first. The rest of a refused window is still sent again only once its own kept packet is acknowledged, while the other window's walk goes on as soon as that kept packet has left. A kept packet can also leave just before an RTO walk resends earlier RSNs of the other window, and a filling RESYNC can leave from the retransmission queue ahead of a walk. Packets may then leave out of RSN order and be refused or dropped again at the target, and lossy_mix_s1, s2, s4, s5 and s6 fail the RSN order check of ordered walks. |
| Shared ports at capacity | The static RAM's read port and the timer wheel's issue slot are not split. At the transmit target the static read port is full, and the issue slot is full at two timer commands per packet (architecture section 9.3). |
| Constant ports | Every context-store client drives its write data to zero (CTX_WRITE is never used), the initiator's PSN read port is idle, its acceptance port to the target layer is tied to zero, and `rx_ack_req_i` of the initiator is not read. Removing them changes logic inside the context store, the descriptor store and the target layer. |
| Flop area | Sixteen picks, sixteen ACK job entries and 32 `tx_ctx` lock slots each hold a 1,229-bit context in flops. Their area has not been measured. |
| File sizes | `hrm_ack_proc_serial.sv` (629 lines that are not blank or comments), `hrm_rue.sv` (616), `hrm_ack_proc_rel.sv` (602) and `hrm_ack_proc_seq.sv` (601) are past the 600-line split rule. |
| Coverage run gaps | `make coverage` does not run the nine sweep cases or the eight cases with build parameters of their own (cut_link, cut_link_retry, drain_retry, drain_teardown, perf_rue_release, refusal_no_congestion, rnr_storage_window, stats_count), which run in `make test`. Under Verilator `reset_unsync`, `lossy_mix_s5`, both `perf_loss` cases (with the coverage run's shorter traffic) and the `tgt_tl` unit test fail, each listed with its reason in `dv/coverage/known_failures.txt`. The `reset_unsync` failure (a receive side not idle after the traffic, and an EACK bit of a request never sent) and the `tgt_tl` count have not been traced. |
| Timing margin | By the synthesis estimate ack_proc misses the 188 ps margin by 295 ps (small) and 467 ps (large) after two attempts, on paths from the held contexts through the grant of the release walks to the link read port. rx_parse misses it by 24 ps in the large build after two attempts, tx_sched by 80 ps and 41 ps on paths from a pick's state to the timer command output (not yet attempted), and the whole builds by 42 ps and 5 ps. None of these rows was measured on the present RTL. |
| Layout incomplete | rue, tx_fmt, timer_mgr and rx_parse miss on router DRC violations, all at the pin edges of the `fakeregfile_128x64` tiles. ack_proc misses setup at WC by 424 ps. The whole block (1.1 million cells at the reduced sizes) has not been laid out, and the units were laid out on the RTL of commit bf2446b, before the transmit-rate, resend-walk and formatter changes. |
| M11 waived | The mutant is waived by reasoning. Proof attempts with SMT induction and with the equivalence checker ended undecided. |
| Message model run time | The runs of `make model` check 5.0 and 7.2 million states in 225 s and 160 s and the pipeline model in 48 s, measured under a load of 9 to 25, not on an idle machine. The three-transaction run covers an ordered connection only (`doc/protocol_model.rst`). |
| Thin margins | Some figures sit close to their targets: the small build's ordered goodput with drops (90.6% against 90%), the large transmit rate with zero-length pushes (0.516 against 0.5) and the wait of `resend_wait_4k` (4,707 cycles against 4,714). Over the first 345 and 266 losses of the coverage run the loss cases recovered 98.3% (large) and 98.5% (small) of the unordered losses without an RTO, below the 99% that the full runs of `make test` meet. |
| Long cases | `perf_loss_large` and `perf_loss_small` take about 10 and 5 minutes of simulation. |
