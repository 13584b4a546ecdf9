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
- Completion-in-error records at the target, error PULL_DATA, RESOURCE
  refusals, host-read errors with filling RESYNC, the full RESYNC in answer
  to NACK_UNSYNC, transaction and target timeouts, retransmission timeout
  with backoff, a tail-loss probe and the retry limit.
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
| Header rate, PULL_REQ, large / small                | `perf_hdr_pullreq_*`      | 0.5 packet/cycle    | missed: refusals (known issues)  |
| Header rate, PULL_DATA, large / small               | `perf_hdr_pdata_*`        | 0.5 packet/cycle    | 0.500 / 0.500                    |
| Header rate, BACK, large / small                    | `perf_hdr_back_*`         | 0.5 packet/cycle    | 0.405 / 0.412 (missed)           |
| Header rate, EACK, large / small (wire rate)        | `perf_hdr_eack_*`         | 0.5 / 0.333         | 0.405 (missed) / 0.333           |
| Rate-update result after the triggering ACK         | `perf_rue`                | within 100 cycles   | 52 cycles worst                  |
| The same for an ACK releasing 100 or more packets   | `perf_rue_release`        | within 100 cycles   | 47 cycles worst                  |
| First ACK beat after its trigger                    | `perf_rue`                | 16 cycles           | 15 cycles                        |
| Losses recovered without an RTO, 1% drop, large     | `perf_loss_large`         | at least 99%        | 34.2% unordered, 91.7% ordered   |
| Goodput with 1% drop against the lossless run, large| `perf_loss_large`         | at least 90%        | 92.4% unordered, 92.3% ordered   |
| Losses recovered without an RTO, 1% drop, small     | `perf_loss_small`         | at least 99%        | 33.3% unordered, ordered hangs   |
| Goodput, 256-byte pushes and pulls, large / small   | `perf_tput256_*`          | none set            | 64.1 / 64.2 Gb/s                 |

Synthesis of every unit and of the whole design at the slow ASAP7 corner
against 533 MHz meets timing by the synthesis tool's estimate of the layout,
with a worst slack of +7 ps for the small build (616,327 cells,
`make synth-small-top`) and +8 ps for the large build (1,009,091 cells,
`make SYNTH_MEMORY_LIMIT=9224 synth-large-top`). The table per unit is in
`syn/README.rst`. No layout has been run.

`make formal` runs 13 SymbiYosys proofs (window and bitmap logic across
wraparound, the free list, ordered re-delivery, the ACK bound, context store
ownership and class buffer order). Twelve pass, complete or to a stated
depth, in about three minutes. The induction of the ordered re-delivery proof
no longer closes since the CIE records changed the target layer's context
unit, so the target fails (see the known issues). `make coverage` runs every test under Verilator and
reported 98.6% of lines and 99.0% of branches of the RTL from the 75 cases
that passed (see `doc/verification.rst`, section 12). `make mutants` kills
25 of the 29 planted faults of its table, with one waived as equivalent.

## Documents

The specification is in `doc/`: `interface.rst` (ports, wire format,
semantics, registers), `architecture.rst` (units, pipelines, RAMs, budgets),
`design_review.rst`, `verification.rst` (test plan, proofs, coverage, mutants)
and `protocol_model.rst` (the rumur models). The tools each target calls, and
their versions, are listed in `tools/README.rst`.

## Use

The test command is:

```
make lint test elab
```

`make perf` runs the measurement cases alone, `make model` runs the protocol
models, `make formal` runs the proofs, `make coverage` runs the tests under
Verilator with coverage, `make mutants` runs the mutant table and `make synth`
runs synthesis, all outside CI.

## Known issues

The cases listed in `dv/tests/known_failures.txt` stay in the suite and fail;
CI reports them without failing.

| Item | Reason |
|------|--------|
| `eack_complete`, `eack_wrap` fail | The sender does not yet mark descriptors from EACK bitmaps, so a push completes only when the cumulative base passes it. |
| `perf_loss_large`, `perf_loss_small` fail | RACK loss detection is not built, so most losses wait for the probe or the RTO (34% recovered without an RTO on unordered connections against 99%). With 1% loss on ordered connections the small build's end A holds rx_tready low for the last 300,000 cycles of the case, a hang not yet analysed. |
| `perf_hdr_back_*`, `perf_hdr_eack_large` fail | 0.41 to 0.42 ACKs per cycle against 0.5. The timer manager takes one reference message per cycle and each released push needs two. |
| `perf_hdr_pullreq_*` fail | PULL_REQs at the header rate are refused with NACK_RESOURCE while the target ULP is ready (about 1 in 3). Not analysed. |
| `cwnd_per_window` fails | With cwnd held at 4 packets, a push and a PULL_DATA leave with 6 of their window outstanding. |
| `stats_count` fails | ST_RUE_EVT counts only ACKs that advance a base, and a packet whose window field disagrees with its type is counted as a duplicate, not a stale drop. |
| `reg_rules` fails | The overflow bit of REG_EVT_COUNT reads set after a write to REG_CMD without byte 0, with no event dropped. |
| Refused sends already queued | A send of a refused window that was queued at the formatter before the NACK still leaves during the delay, up to about 850 cycles after the NACK when host reads are slow (interface section 10). The testbench allows 1,500 cycles. |
| Parked pulls | Refused pulls of an ordered connection are not kept in an RSN-ordered list. The target re-checks the expected RSN at each delay end, which keeps re-delivery in RSN order. |
| CIE record after teardown | A TRSP_CIE answer that lands between the end of the teardown walk and the close write keeps its record and push slot until the connection is torn down again. |
| Pull-data beat buffer | The initiator's beat buffer (8 x 1,153 bits in the large build) is built from registers, over the 4,096-bit limit of arrays outside a RAM wrapper, so `make synth-large` needs `SYNTH_MEMORY_LIMIT=9224`. |
| Verilator results | Under Verilator `cie_record` fails while it passes on the simulator: with other random traffic a descriptor is queued for a fourth send while three are still in the formatter, and the timer manager's 2-bit send count is full (assertion `a_legal_msg`). `stats_count` fails there on the assertion `a_rdlv_room` of the target's re-delivery walk, not analysed. `make coverage` took 47 minutes building its models on a loaded machine and 9 minutes with the top-level models built, so it is not in CI. |
| `make formal` fails | The ordered re-delivery proof (`hrm_fv_order_prove`) ends undecided: its induction fails on the wrapper's model of the context unit's operation queue, which the fourth operation source of the CIE records changed. The base case holds to depth 12. The target is kept out of CI until the wrapper follows the unit. |
| Mutants | M06, M26 and M28 of `dv/mutants/mutants.tsv` survive their tests, so `make mutants` fails and is not in CI. |
| Not run | No layout (`make pnr`), no equivalence check and no gate-level test have been run. |
