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
| Header rate, PULL_REQ, large / small                | `perf_hdr_pullreq_*`      | 0.5 packet/cycle    | 0.500 / 0.500                    |
| Header rate, PULL_DATA, large / small               | `perf_hdr_pdata_*`        | 0.5 packet/cycle    | 0.500 / 0.500                    |
| Header rate, BACK, large / small                    | `perf_hdr_back_*`         | 0.5 packet/cycle    | 0.407 / 0.421 (missed)           |
| Header rate, EACK, large / small (wire rate)        | `perf_hdr_eack_*`         | 0.5 / 0.333         | 0.407 (missed) / 0.333           |
| Rate-update result after the triggering ACK         | `perf_rue`                | within 100 cycles   | 54 cycles worst                  |
| The same for an ACK releasing 100 or more packets   | `perf_rue_release`        | within 100 cycles   | 51 cycles worst                  |
| First ACK beat after its trigger                    | `perf_rue`                | 16 cycles           | 15 cycles                        |
| Losses recovered without an RTO, 1% drop, large     | `perf_loss_large`         | at least 99%        | 76.5% unordered, 86.4% ordered   |
| Goodput with 1% drop against the lossless run, large| `perf_loss_large`         | at least 90%        | 97.4% unordered, 92.0% ordered   |
| Losses recovered without an RTO, 1% drop, small     | `perf_loss_small`         | at least 99%        | 75.0% unordered, ordered hangs   |
| Goodput, 256-byte pushes and pulls, large / small   | `perf_tput256_*`          | none set            | 64.5 / 64.0 Gb/s                 |

Synthesis at the slow ASAP7 corner against 533 MHz meets timing for the
whole small build by the synthesis tool's estimate of the layout, with a
worst slack of +7 ps (732,418 cells, `make synth-small-top`). The whole large
build misses by 38 ps (1,150,940 cells, `make synth-large-top`), and the
acknowledgment processor synthesized alone misses in both builds, each time
in its release path (see the known issues). Every other unit meets the clock
alone. The table per unit is in `syn/README.rst`. No layout has been run.

`make formal` runs 15 SymbiYosys tasks (window and bitmap logic across
wraparound, the free list, ordered re-delivery, the ACK bound, context store
ownership, class buffer order, and the scheduler's lock ownership and wait
bound). All pass, complete or to a stated depth, in about five minutes at three
proofs at a time on a loaded machine. `make coverage` runs every test under Verilator and
reported 97.0% of lines and 96.1% of branches of the RTL from the 41 cases
that passed in a run that had not finished (see `doc/verification.rst`,
section 12). `make mutants` kills
26 of the 29 planted faults of its table, with one waived as equivalent.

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
| `perf_loss_large`, `perf_loss_small` fail | With RACK, 76% of losses on unordered connections and 86% on ordered ones in the large build are recovered without an RTO, against 99%. The remaining RTOs come from connections that send again after being idle: the scheduler arms the timer for REG_RTO_MIN without a probe, so a lost packet with no later one waits for the RTO. With 1% loss on ordered connections the small build's end A holds rx_tready low for the last 300,000 cycles of the case, a hang not yet analysed. |
| `lossy_mix_s1`, `lossy_mix_s2` fail | In the small and the large build, random loss of every packet class with resynchronization, refusals and ULP backpressure ends in a hang: a receiver holds rx_tready low for good while its block holds a host read response untaken with TX idle (interface section 11). The same traffic passes in the sweep build (`lossy_mix_s3`). Not analysed. |
| `perf_hdr_back_*`, `perf_hdr_eack_large` fail | 0.41 to 0.42 ACKs per cycle against 0.5. Each job entry of the acknowledgment processor holds a lock of `tx_ctx` for about 15 cycles per ACK, and the store has four lock slots per bank, so lock requests wait. With eight slots per bank the small build reached 0.500 and the large 0.498, where the eight job entries were the next limit. |
| `stats_count` fails | A packet whose window field disagrees with its type is counted as a duplicate, not a stale drop. The case also expects ST_RUE_EVT to equal the ACKs received and ST_TLP to stay 0, but pushes refused without a NACK are found lost by RACK, which adds Retransmission events and a probe. |
| `tlp_probe` fails | A push that the target ULP holds at the push-data base while it accepts later pushes is declared lost by RACK, because the receipt of the base packet is not reported (interface section 6.4). The case counts that retransmission as a probe of a packet other than the newest. |
| Refused sends already queued | A send of a refused window that was queued at the formatter before the NACK still leaves during the delay, up to about 850 cycles after the NACK when host reads are slow (interface section 10). The testbench allows 1,500 cycles. |
| CIE record after teardown | A TRSP_CIE answer that lands between the end of the teardown walk and the close write keeps its record and push slot until the connection is torn down again. |
| Release path timing | The worst paths of the acknowledgment processor's release path miss the 533 MHz clock: by 38 ps in the whole large build (`make synth-large-top`, from the held ACK of the application stage into the fabric delay of its rate-update event), and by 308 ps and 653 ps when `ack_proc` is synthesized alone in the small and the large build (`make synth-small-ack_proc`, `make synth-large-ack_proc`). The whole small build meets the clock by 7 ps, and its worst path runs from the timestamp register into the release path's RACK expiry. |
| Initiator intake rate | For some connection sequences the intake measures 0.475 to 0.48 requests per cycle against one every two cycles (seen at seed 12, and under Verilator). |
| Verilator results | Under Verilator `init_tl` (above), `perf_tput256_large` (formatter assertion `a_stamped_range`) and `reset_first` fail while they pass on the simulator, with other random traffic. `make coverage` takes over 35 minutes, so it is not in CI. |
| Not run | No layout (`make pnr`), no equivalence check and no gate-level test have been run. |
