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
  connections, with separate request and data windows and 24-bit
  wraparound-safe sequence arithmetic.
- Two-bank context stores with a context cache, read-modify-write forwarding
  and locks, two updates per cycle.
- Receive parser with window check, admission credits and per-class buffers,
  so the parser never waits on a ULP.
- Coalesced BACK and EACK generation, NACK generation with rate limits.
- Receiver-not-ready for push and pull, completion-in-error NACKs and error
  PULL_DATA, RESOURCE refusals, host-read errors with filling RESYNC,
  transaction and target timeouts, retransmission timeout with backoff and
  the retry limit.
- Transmit scheduler with an eligible ring, weighted round robin, a
  timing-wheel pacer, a retransmission queue with strict priority and the
  congestion window.
- Formatter with an AXI4 read engine (4 KB splits, burst and byte credits),
  payload realignment for any address and timestamp insertion.
- Hierarchical timer wheel, descriptor free list with target reserve and
  reference tracking.
- Delay-based rate-update engine with fabric and end-host windows, pacing
  below one packet and repathing.
- Register block with connection setup, teardown and query, error-event queue
  with interrupt and 64-bit statistics. The software header is
  `sw/hrm_regs.h`.

## Measured results

Each figure below was printed by the named case of `make perf` (also part of
`make test`), on the simulator, at seed 1.

| Target                                        | Case              | Requirement       | Measured        |
|-----------------------------------------------|-------------------|-------------------|-----------------|
| Goodput, 4 KB pushes, 1,024 connections, large | `perf_tput_large` | at least 380 Gb/s | 393.9 Gb/s      |
| Goodput, 4 KB pushes, 1,024 connections, small | `perf_tput_small` | at least 95 Gb/s  | 98.5 Gb/s       |
| Receive header rate, random connections, large | `perf_hdr_large`  | 0.5 packet/cycle  | 0.500           |
| Receive header rate, random connections, small | `perf_hdr_small`  | 0.5 packet/cycle  | 0.500           |
| Rate-update result after the triggering ACK    | `perf_rue`        | within 100 cycles | 68 cycles worst |

Synthesis of the whole design at the slow ASAP7 corner against 533 MHz
(`make synth-small-top`, `make synth-large-top`) gives a worst slack of +6 ps
(484,184 cells, small build) and +5 ps (763,333 cells with 6,227 macro tiles,
large build), by the synthesis tool's estimate of the layout; see
`syn/README.rst`. No layout has been run. The loss-recovery target (1% random
drop on 64 connections) is not measured yet; see the known issues.

## Documents

The specification is in `doc/`: `interface.rst` (ports, wire format,
semantics, registers), `architecture.rst` (units, pipelines, RAMs, budgets),
`design_review.rst`, `verification.rst` (test plan) and `protocol_model.rst`
(the rumur models).

## Use

The test command is:

```
make lint test elab
```

`make perf` runs the measurement cases alone, `make model` runs the protocol
models and `make synth` runs synthesis, all outside CI. The tools each target
calls, and their versions, are listed in `tools/README.rst`.

## Known issues

The cases listed in `dv/tests/known_failures.txt` stay in the suite and fail;
CI reports them without failing.

| Item | Reason |
|------|--------|
| `nvme_target` fails | The receive side of DR-01 works: pull data is admitted and delivered while the target request stream is held. The sender side deadlocks: pushes refused with RNR stay outstanding, pin the data-window base and shrink the congestion window, so the PULL_DATA behind them cannot leave, and the pinned base keeps target descriptors from being freed. Closing it needs an architecture decision (PULL_DATA outside the congestion window with its own window, or RNR'd pushes that stop pinning the base). |
| Delay sample from request-only ACKs | An ACK that acknowledges only PULL_REQs echoes the setup values of the data window, which gives one delay sample of about 1.7 s; the receive context has no echo-window field yet. |
| `admit_refuse` fails | A pull can be accepted with REG_PULL_CAP pulls already open, because the initiator layer drops a transaction reference when a completion record enters its output queue rather than when the ULP takes it. |
| `perf_rue` fails | The first ACK beat leaves 18 cycles after its trigger against the specification's limit of 16. The rate-update figure itself is met. |
| `reg_rules` fails | With a full event queue the next event is kept and the overflow flag is never set. |
| `send_time_exact` fails | The send time t1 is taken one cycle before the first beat is presented. |
| `ack_flow_label` fails | BACK, EACK and NACK packets carry flow label 0. |
| `eack_complete`, `tlp_probe`, `unsync_resync`, `cie_record` fail | EACK selective acknowledgment and retransmission, RACK-TLP loss detection, the full RESYNC in reply to NACK_UNSYNC, the CIE record and the parked-pull list of the ordered RNR rule are specified but not built. Losses are recovered by the retransmission timeout only. |
| Loss-recovery target not measured | No case runs 1% random drop yet, and without RACK-TLP the target of 99% recovery without a timeout is expected to be missed. |
| Serial engines | The acknowledgment processor handles one connection at a time, and the target layer's pull events and the initiator's pull-data path handle one request at a time. |
| Security flag timing | Admission happens at the header, so TUSER.sec_err must be set by the last header beat of a failed packet. |
| Formal proofs, coverage, mutants, layout | Not run yet: no SymbiYosys proofs, no coverage closure, no mutant table, no `make pnr`. |
| Timing margin | The synthesis estimate meets 533 MHz by only 5 to 6 ps, and no layout (`make pnr`) or hold check at the fast corner has been run. |
