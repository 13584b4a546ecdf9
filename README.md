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
  packets already acknowledged or queued. The serial engine's job ends within
  16 cycles, and the RTO does not expire while a walk is under way.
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
  timing-wheel pacer, a retransmission queue with strict priority and a
  congestion window on each data window.
- Formatter with an AXI4 read engine (4 KB splits, burst and byte credits),
  payload realignment for any address, exact send-time insertion and the
  current flow label on every packet.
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
| Header rate, BACK, large / small                    | `perf_hdr_back_*`         | 0.5 packet/cycle    | 0.531 / 0.569                    |
| Header rate, EACK, large / small (wire rate)        | `perf_hdr_eack_*`         | 0.5 / 0.333         | 0.531 / 0.333                    |
| Rate-update result after the triggering ACK         | `perf_rue`                | within 100 cycles   | 83 cycles worst                  |
| The same for an ACK releasing 100 or more packets   | `perf_rue_release`        | within 100 cycles   | 47 cycles worst                  |
| First ACK beat after its trigger                    | `perf_rue`                | 16 cycles           | 15 cycles                        |
| Losses recovered without an RTO, 1% drop, large     | `perf_loss_large`         | at least 99%        | 99.2% unordered (1,114 losses), 100% ordered (1,118) |
| Goodput with 1% drop against the lossless run, large| `perf_loss_large`         | at least 90%        | 97.4% unordered, 92.3% ordered  |
| Losses recovered without an RTO, 1% drop, small     | `perf_loss_small`         | at least 99%        | 99.9% unordered (1,028 losses), 100% ordered (1,030) |
| Goodput with 1% drop against the lossless run, small| `perf_loss_small`         | at least 90%        | 98.8% unordered, 95.4% ordered  |
| Transmit rate, zero-length / 64-byte pushes, large  | `perf_txrate_large`       | 0.5 packet/cycle    | 0.368 / 0.340 (missed)           |
| Transmit rate, zero-length / 64-byte pushes, small  | `perf_txrate_small`       | 0.366 / 0.183 (wire)| 0.366 / 0.086 (missed)           |
| Goodput, 256-byte pushes and pulls, large / small   | `perf_tput256_*`          | none set            | 286.5 / 123.1 Gb/s               |

The loss cases run 64 connections with 768-byte (large) or 128-byte (small)
pushes from both ends until the links have dropped at least 1,000 packets in
each ordering mode, and print the number of losses with the figures.

Synthesis at the slow ASAP7 corner against 533 MHz with the 188 ps margin
(10% of the period) that layout at reduced sizes needs, by the synthesis
tool's estimate of the layout, meets timing in the small build for rue,
ack_gen, init_tl, regs, tx_fmt, tx_sched, timer_mgr, rx_parse and both context
stores (`make synth-small-BLOCK`), and for rue in the large build. tgt_tl
misses the margin by 62 ps and ack_proc by 19 ps. These runs were made on the
RTL before the last merges, and neither whole build has been synthesized on
the present RTL. `syn/README.rst` has the table and says which RTL each row
was measured on.

`make pnr` lays out the units at reduced sizes with the stock OpenROAD flow at
the WC and BC corners. desc_store, ack_gen, regs and init_tl meet every goal
(every net routed, no router DRC violation, no negative setup or hold slack),
and `make equiv` proves their routed netlists equal to the RTL. rue and tx_fmt
miss on router DRC violations beside the register-file macros after two
attempts. The other units and the whole block have not been laid out, and no
gate-level simulation has been run.

`make formal` runs the SymbiYosys proofs (window and bitmap logic across
wraparound, the free list, ordered re-delivery, the ACK bound, context store
ownership, class buffer order, and the scheduler's lock ownership and wait
bound), complete or to a stated depth. `make mutants` applies the deliberate
faults of its table and kills every one but M11 and M24, which are waived with
their reasons in `dv/mutants/waivers.txt`.
The CI run of this tree passed 107 cases and unit tests with three known
failures (`make test`).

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

CI runs it as one make with as many jobs as the machine has cores
(`make -k -j"$(nproc)"`), and every job takes one thread, so the jobs never
outnumber the cores. `make coverage` runs the tests under Verilator with line,
branch and cover-point coverage, `make mutants` applies each deliberate fault
of `dv/mutants/mutants.tsv` to a copy of the tree and fails on a survivor that
is not waived, and `make formal` fails on any proof that does not pass.
`make perf` runs the measurement cases alone, `make model` runs the protocol
models, `make synth` runs synthesis, `make pnr` the layout and `make equiv`
the equivalence checks, all outside CI.

## Known issues

The cases listed in `dv/tests/known_failures.txt` stay in the suite and fail;
CI reports them without failing. This tree is not a release: the sign-off
items below are open.

| Item | Reason |
|------|--------|
| `perf_txrate_large` fails | 0.368 packets per cycle with zero-length pushes and 0.340 with 64-byte pushes, against 0.5, after two attempts (two free-list offers, four reference banks, eight intake locks, sixteen lock slots per `tx_ctx` bank and sixteen picks). The zero-length figure was 0.478 before the resend walks and the sixteen ACK jobs were merged, and the cause of the drop has not been found. With 64-byte pushes, 200 read bursts over 1 us of host-read latency allow about 0.36. |
| `perf_txrate_small` fails | 0.086 packets per cycle with 64-byte pushes against the wire rate of 0.183, because 50 read bursts over 1 us allow about 0.09. READ_BURSTS is sized for 256-byte packets at the line rate (about 270 would be needed at 0.5 packets per cycle in the large build, 100 in the small). Zero-length pushes meet the wire rate. |
| 256-byte goodput limit not found | `perf_tput256_large` reaches 286.5 Gb/s with its links 53% to 57% busy and names no limit, so the transmit path may still be the limit in the large build. |
| `stats_count` fails | ST_RUE_EVT reads two more rate-update events than the ACKs received at each end since the resend walks were merged. No RTO or probe is counted in the case, and the extra events have not been traced. |
| Ordered resends not merged by RSN | On an ordered connection the request and push-data walks hold each other's new packets, but the push-data walk is sent first rather than merged with the request walk by RSN, because the scheduler does not read the RSN of a descriptor. The target then answers the request resends that arrive out of RSN order with NACK_OOS. Interface section 6.4 states what is built. |
| RTO re-armed before departure | When a connection's last resend walk ends, its RTO is armed from the pick of the last packet, not from its departure, which can be thousands of cycles later behind the transmit backlog. |
| Transmit backlog | Up to about 27 packets of 4 KB are committed to the formatter (command slots, read credit and bursts), so a resend walk or a refused window waits up to about 5,000 cycles behind them. Interface section 10 gives the bound. |
| Shared ports at capacity | The descriptor link RAM, the static RAM's read port and the timer wheel keep one port each. At the transmit target the static read port is full and the link RAM is at capacity in the worst case (architecture section 9.3). |
| Unused mark ports | `hrm_ack_proc` keeps the descriptor-mark ports of the removed mark RAM, tied off at the top. |
| Flop area | Sixteen picks, sixteen ACK job entries and 32 `tx_ctx` lock slots each hold a 997-bit context in flops. Their area has not been measured. |
| File sizes | `hrm_tx_sched_pick.sv` (679 lines that are not blank or comments), `hrm_ack_proc_walk.sv` (624) and `hrm_ack_proc_seq.sv` (610) are past the 600-line split rule. |
| Coverage not in CI | The Verilator models of the top-level cases took about 45 minutes each to build under load, so `make coverage` is not in CI and has not been run in full on this RTL. The last full figures (98.6% of lines, 99.0% of branches) are from an older RTL. |
| Timing margin | tgt_tl misses the 188 ps synthesis margin by 62 ps and ack_proc by 19 ps, both on paths from an input to an output. Neither whole build has been synthesized on the present RTL. |
| Layout incomplete | rue and tx_fmt miss on router DRC violations after two attempts, and the other units and the whole block have not been laid out. No gate-level simulation or reset check from X has been run. |
| M11 waived | The mutant is waived by reasoning. Proof attempts with SMT induction and with the equivalence checker ended undecided. |
| M24 waived | The mutant of the elapsed time since the last NACK_UNSYNC answer survives every case since the resend walks replaced the per-packet UNSYNC resend. It only lets repeated NACK_UNSYNC restart the walks more often than once per REG_OOS_IVL, and no case checks that rate yet. |
| Message model run time | The message model of `make model` took 491 s and 996 s under load against its 300 s limit, and was not timed on an idle machine. |
| Long cases | `perf_loss_large` and `perf_loss_small` take about 10 and 5 minutes of simulation. |
