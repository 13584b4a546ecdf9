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
  probe timed from the departure of the newest packet, and an ACK flag that
  reports a push held by the target ULP at the base.
- Completion-in-error records at the target, error PULL_DATA, RESOURCE
  refusals, host-read errors with filling RESYNC, the full RESYNC in answer
  to NACK_UNSYNC, transaction and target timeouts, retransmission timeout
  with backoff and the retry limit. Refused pulls of an ordered connection
  wait in an RSN-ordered list at the target.
- Pipelined acknowledgment processor: jobs of several connections under
  their context locks, one release path for the three windows, and the
  rate-update event sent ahead of the release walk.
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
  with interrupt and 64-bit statistics. The software header is
  `sw/hrm_regs.h`.

## Measured results

Each figure below was printed by the named case of `make perf` (also part of
`make test`), on the simulator, at seed 1. The limits are the requirements'
targets and, for the ACK latency, the specification's.

| Target                                              | Case                      | Requirement         | Measured                         |
|-----------------------------------------------------|---------------------------|---------------------|----------------------------------|
| Goodput, 4 KB pushes, 1,024 connections, large      | `perf_tput_large`         | at least 380 Gb/s   | 393.9 Gb/s                       |
| Goodput, 4 KB pushes, 1,024 connections, small      | `perf_tput_small`         | at least 95 Gb/s    | 98.5 Gb/s                        |
| Header rate, PUSH_DATA, large / small               | `perf_hdr_large`, `_small`| 0.5 packet/cycle    | 0.500 / 0.500                    |
| Header rate, PULL_REQ, large / small                | `perf_hdr_pullreq_*`      | 0.5 packet/cycle    | 0.500 / 0.500                    |
| Header rate, PULL_DATA, large / small               | `perf_hdr_pdata_*`        | 0.5 packet/cycle    | 0.500 / 0.500                    |
| Header rate, BACK, large / small                    | `perf_hdr_back_*`         | 0.5 packet/cycle    | 0.498 (missed) / 0.500           |
| Header rate, EACK, large / small (wire rate)        | `perf_hdr_eack_*`         | 0.5 / 0.333         | 0.498 (missed) / 0.333           |
| Rate-update result after the triggering ACK         | `perf_rue`                | within 100 cycles   | 51 cycles worst                  |
| The same for an ACK releasing 100 or more packets   | `perf_rue_release`        | within 100 cycles   | 47 cycles worst                  |
| First ACK beat after its trigger                    | `perf_rue`                | 16 cycles           | 15 cycles                        |
| Losses recovered without an RTO, 1% drop, large     | `perf_loss_large`         | at least 99%        | 96.9% unordered, 95.8% ordered (missed) |
| Goodput with 1% drop against the lossless run, large| `perf_loss_large`         | at least 90%        | 98.3% unordered, 93.9% ordered   |
| Losses recovered without an RTO, 1% drop, small     | `perf_loss_small`         | at least 99%        | 100% unordered, 100% ordered     |
| Goodput with 1% drop against the lossless run, small| `perf_loss_small`         | at least 90%        | 97.6% unordered, 92.4% ordered   |
| Goodput, 256-byte pushes and pulls, large / small   | `perf_tput256_*`          | none set            | 65.2 / 64.2 Gb/s                 |

Synthesis at the slow ASAP7 corner against 533 MHz, by the synthesis tool's
estimate of the layout, meets timing for the whole small build with +5 ps
(782,044 cells, `make synth-small-top`) and for the whole large build with
+13 ps (1,243,787 cells, `make synth-large-top`). The table per unit is in
`syn/README.rst`, where some unit rows predate the last RTL changes. No layout
has been run.

`make formal` runs 15 SymbiYosys tasks (window and bitmap logic across
wraparound, the free list, ordered re-delivery, the ACK bound, context store
ownership, class buffer order, and the scheduler's lock ownership and wait
bound). All pass, complete or to a stated depth, in 1 minute 54 seconds at
three proofs at a time. `make mutants` kills 28 of the 29 planted faults of its
table, and the last is waived as equivalent, in 1 minute 9 seconds at four at a
time. `make coverage` runs every test under Verilator. Its last full run
reported 98.6% of lines and 99.0% of branches of the RTL from the 75 cases that
passed, before the acknowledgment processor was split and the probe timing,
the wheel's command slots and the target's delivery changed, so the figure is
not of the current RTL (see `doc/verification.rst`, section 12).

## Documents

The specification is in `doc/`: `interface.rst` (ports, wire format,
semantics, registers), `architecture.rst` (units, pipelines, RAMs, budgets),
`design_review.rst`, `verification.rst` (test plan, proofs, coverage, mutants)
and `protocol_model.rst` (the rumur models). The tools each target calls, and
their versions, are listed in `tools/README.rst`.

## Use

The test command, which CI runs, is:

```
make lint test elab mutants formal
```

`make mutants` applies each deliberate fault of `dv/mutants/mutants.tsv` to a
copy of the tree and fails on a survivor that is not waived, and `make formal`
fails on any proof that does not pass. `make perf` runs the measurement cases
alone, `make model` runs the protocol models, `make coverage` runs the tests
under Verilator with coverage and `make synth` runs synthesis, all outside CI.

## Known issues

The cases listed in `dv/tests/known_failures.txt` stay in the suite and fail;
CI reports them without failing.

| Item | Reason |
|------|--------|
| `perf_loss_large` fails | 96.9% of losses on unordered connections and 95.8% on ordered ones are recovered without an RTO, against 99%, after two attempts (RACK with EACK marking, then the probe timed from the departure of the newest packet). Each phase has one RTO expiry of 24 to 32 losses, in both cases after the packet's ACK and then the ACK of its probe were dropped. `perf_loss_small` passes at 100%. |
| `lossy_mix_s1` fails | In the small build, random loss of every packet class with resynchronization, refusals and ULP backpressure makes the RTO and NACK_UNSYNC answers send whole windows again through the retransmission queue, which drains at the wire rate. A job of the serial engine of `ack_proc` then lasts thousands of cycles, and a NACK that waits for it at the head of the ACK class fills that buffer, so rx_tready stays low most of the time at both ends and 755 of 800 transactions are still open at cycle 1,000,000. A variant that handed whole-window resends to the scheduler's resend walk passed the case but raised the RTO expiries of `perf_loss_large`, and was not kept. |
| `lossy_mix_s2` fails | On an ordered connection a filling RESYNC admitted after a pull was delivered but before the target ULP answered it with TRSP_RNR is lost when the answer returns the expected RSN to the pull, and the receiver ends one RSN behind. The rule of interface section 9.7 that makes such a fill wait is not built: built as written, it held ordered pushes behind the fill while pulls stalled (`sweep_req_win` failed), so it needs another form, such as the target stepping over fills it consumed after the pull. |
| `perf_hdr_back_large`, `perf_hdr_eack_large` fail | 0.498 ACKs per cycle against 0.5 after two attempts (reference tracker at two messages a cycle, then eight lock slots per bank of `tx_ctx`). Each of the eight job entries of the acknowledgment processor lives about 16 cycles per ACK, and the lock requests and the application of ACKs each take at most one ACK every two cycles, so a lost cycle is never made up. `perf_hdr_back_small` passes at 0.500 with no margin (0.499 at seed 2). |
| Refused sends already queued | A send of a refused window that was queued at the formatter before the NACK still leaves during the delay, up to about 850 cycles after the NACK when host reads are slow (interface section 10). The testbench allows 1,500 cycles. |
| Descriptor mark RAM | The descriptor store keeps a mark RAM of 2 bits per descriptor with its ports, but the acknowledgment processor keeps the data-acknowledged marks in its own flops and never uses it. |
| Stale timer count | ST_TMR_STALE counts stale expiries of the acknowledgment processor and the target layer, but not of the ACK generator's coalescing timer or the initiator's pull timer. |
| File sizes | `hrm_ack_proc_rel.sv` (1,181 lines that are not blank or comments) and `hrm_ack_proc_seq.sv` (748) are past the 600-line split rule. |
| Not run | No layout (`make pnr`), no equivalence check and no gate-level test have been run. |
