# cps_engine

`cps_engine` is an InfiniBand transport engine in SystemVerilog for one 100 Gb/s port. It carries
RC, UC and UD queue pairs between a 512-bit link packet interface and host memory, for up to 65,536
QPs whose contexts live in host memory, on one 333 MHz clock. The target library is ASAP7.

```
   AXI4-Lite ──► dbc ──► sch ──────────────► txb ──► link TX
                  │       │  ▲               ▲  ▲
                  │       │  └── rqc ◄───────┼──┼─── rxp ◄── link RX
                  ▼       ▼        │         │  │     │
                 ctx ◄── mtt       ▼         │ rdr ◄──┤
                  │       │       cqe ◄──────┴────── rsp
                  ▼       ▼        ▼                  │
               ┌──────────────────────────────────────────┐
               │                   dma                    │──► AXI4 host memory
               └──────────────────────────────────────────┘
```

## Features

Built and tested at the top level in this version:

- RC SEND, SEND with immediate, RDMA WRITE and WRITE with immediate, from doorbell to CQE, between
  two engines back to back; UC and UD SENDs, completed once their last packet has been built, and
  the GRH of a UD packet placed ahead of its payload.
- Segmentation into First, Middle, Last and Only packets for MTUs from 256 to 4,096 B, 24-bit PSN
  wrap, AckReq on the last packet and every 64th, inline SENDs of up to 64 B.
- A context cache of QP, CQ and SRQ lines with per-line locks and write-back, ports that answer
  several requests in flight in order with posted writes and unlocks, an address-handle
  cache, an active-QP table with pinning, a residency quantum and a deferred send ring.
- ICRC generation and checking, DLID with LMC, GRH DGID, P_Key and membership, and Q_Key checks,
  with every drop counted by reason.
- Responder PSN checks with one sequence-error NAK per gap, RNR NAKs on an empty RQ or SRQ,
  duplicate detection, SEND and WRITE placement with key checks on every packet, coalesced ACKs.
- Key checks and page translation for 4 KB and 2 MB pages through a translation cache, with four
  lookups in flight on the scheduler's port so that hits pass misses, the responder's checks
  started from its intake, and invalidation by
  deregistration, SEND with Invalidate or a local invalidate WQE, reported once the accesses
  translated before it have finished.
- A DMA engine with 32 read tags, a 24 KB landing buffer, a CQE-after-data write fence that lets a
  CQE wait only for the data writes it must follow, priority for retransmission reads, and a count
  of every host response other than OKAY.
- Requester completion as a pipeline of two locking lanes, and requester recovery: go-back-N rewinds
  to the WQE and byte offset of a sequence-error NAK or a timeout, a path of its own through the
  scheduler for the retransmission, RNR waits and long transport timer waits that give up the QP's
  scheduler entry (RNR waits past the 16-entry wake list wait in the deferred send ring), the end of
  a retransmission kept across such a wait, retry and RNR retry counts, a 32-bucket timer wheel
  over the active QPs, and error NAKs taken up to the highest PSN sent, at once past a rewound
  QP's send point, and for a QP without a scheduler entry once it is admitted again and has
  fetched its WQEs (some cases of the latter fail, see the known issues).
- RDMA READ and atomics at the requester: requests under the QP's initiator depth and fence, READ
  responses placed at their offset with the L_Key and the length checked on every packet, the
  atomic's original value written back, and implicit NAKs that rewind to an unanswered READ or
  atomic once per gap.
- CQ arming for the next or the next solicited completion, four event queues in host memory,
  chosen by each CQ's `eqn`, with completion, CQ error, QP-fatal, SQ drained, SRQ limit and
  last-WQE-reached events, and an MSI write per queue, issued after the B responses of the entries
  it follows, with the queue's MSI registers as they stand when its address goes out.
- The flush of a QP that enters ERR (both queues) or SQE (send queue), with flush-error CQEs in
  queue order for outstanding and posted WQEs, SQD with its drained event, and an epoch that
  survives re-creation of a QP.
- A reaction to every host response other than `OKAY`, apart from the read responder's resource
  ring slots (see the known issues): failed read data is never used, the WQE
  involved completes in error and its QP leaves RTS, or an event is raised, with every failure
  counted. A failed write of a READ response or atomic result completes its WQE with a local
  protection error, a failed page-table read fails the lookups that waited for it, a lost
  deferred ring entry raises an event that names its index and its QP is queued again
  (`REQUEUE_QP` after a failed read), a deferred request ring entry whose write or read failed is
  dropped unused, with its QP moved to ERR or a `DEFER_READ_RING_ERROR` event that names its
  index, and a failed event entry or MSI write is flagged in its queue's `EQ_CTRL`.
- Send CQEs posted after the QP unlock, and SEND with Invalidate handed to a queue of its own, so
  no unit waits on another while it holds a QP lock. A WQE that fails its local checks behind
  unacknowledged RC WQEs completes after them, in SQ order.
- Every timeout code and RNR delay given its full time, sixteen READs and atomics outstanding per
  QP, ACKs for packets sent before a rewind applied, and a repeated sequence-error NAK taken once.
- The responder side of RDMA READ and atomics (`cps_rdr`): responder resources counted per QP,
  READ responses cut to the MTU and interleaved packet by packet across QPs, duplicate READs
  restarted from their own PSN, atomics under an 8-entry address lock with a replay cache for
  duplicates, ACKs kept behind pending responses (a duplicate READ's included) and folded there,
  and later SENDs and WRITEs of a QP held behind its open atomics while the placement of other QPs
  passes them.
- Receive CQEs of a message whose placement write the host failed written with a local protection
  error, also when the failure comes after the CQE has left the responder, and SENDs of other QPs
  no longer refused while a SEND with Invalidate waits for its invalidation.

Requests that the read responder cannot sort at once wait in a deferred request ring in host
memory, so its intake waits only for host memory. What is not built yet, with every failing test
and missed target, is in [doc/known_issues.rst](doc/known_issues.rst).

## Using it

| Command | What it does |
|---|---|
| `make ci` | lint, elab, test with coverage, formal, coverage and mutants, as CI runs them |
| `make lint` | Verilator `-Wall` and slang on the default, minimum and maximum builds |
| `make elab` | synthesis lint of the three builds: no latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level cocotb tests on Verilator |
| `make perf` | the throughput and message-rate measurements |
| `make model` | the Murphi protocol models |
| `make formal` | the SymbiYosys proofs, then the same properties as SVA in two unit tests on the simulator with assertions |
| `make coverage` | line and branch coverage of `rtl/` and the checkers' cover points, from a `make test` run with `CPS_COVERAGE=1` |
| `make synth`, `make synth-units` | synthesis at the ASAP7 slow corner, with timing and the RAM report |
| `make timing` | the synthesized netlist timed for setup at the slow corner (WC) and hold at the fast corner (BC) |
| `make pnr`, `make pnr-<unit>` | each unit synthesized, placed, routed, timed at WC and BC, and proved equal to its RTL |
| `make gate-reset` | the synthesized engine in the simulator from unknown register values, every valid and ready known after reset |
| `make test-sva` | the unit tests on the simulator with assertions, every checker bound |
| `make mutants` | the planted test bugs of `dv/mutants/mutants.csv`, each against its unit test |

CI runs `bash .ci/run`, which installs the Python packages and tshark, checks its tools with
`make tools-check`, and then runs `make lint`, `make elab`, `make test` with coverage, `make formal`,
`make coverage` and `make mutants`. `make timing`, `make pnr` and `make gate-reset` run outside CI,
as part of a release. The engine is laid out unit by unit, because it is far past the size of one
layout: `make pnr` synthesizes each of the eleven units alone from the engine's SDC, whose border
delays then apply to the unit's own ports, and takes it through the flow with one config
(`syn/pnr/config.mk`). The config moves each RAM macro onto the routing grid
(`syn/pnr/snap_macros.tcl`), bounds the clock tree's skew and lets hold repair pad the border
inputs past the flow's own cap on buffers (`syn/pnr/hold_repair.tcl`). `make pnr` runs the units
one after another and stops at the first that fails, and `make -k -j3 pnr` runs three at once and
goes on past a failure (about 80 minutes on 8 cores). The tools behind the synthesis, simulation,
layout and equivalence steps are listed in [tools/README.rst](tools/README.rst).

## Documents

- [doc/design.rst](doc/design.rst): the design as built.
- [doc/interface.rst](doc/interface.rst): ports, registers, commands and host-memory layouts.
- [doc/design_review.rst](doc/design_review.rst): review findings and the tests that cover them.
- [doc/known_issues.rst](doc/known_issues.rst): what is missing, failing or short of target.
- `include/cps_regs.h`: the register and layout header for software.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| RDMA WRITE payload throughput, A to B and B to A at once | 95 Gb/s | 99.07 and 99.09 Gb/s | `make perf` |
| 64 B inline RC SENDs over 64 QPs, packets sent | 25 Mpps | 14.88 Mpps | `make perf` |
| The same with payload read from host memory | none | 5.84 Mpps | `make perf` |
| Inline, one SRQ and one receive CQ on the receiver | none | 9.82 Mpps | `make perf` |
| First retransmission after a sequence-error NAK, 4 KB packet under the 8-QP WRITE load | 64 cycles + one host read (397) | 459 cycles for one NAK (`make perf`). 457, 459, 521 and 522 cycles for four NAKs of four QPs in turn, from a run of an earlier version outside the repository's targets | `make perf` (`perf_recovery`) |
| First retransmission after a lost ACK, past the programmed timeout | one tick (4.095 µs) | 2.44 µs | `make perf` |
| Worst setup slack, whole engine, slow corner | 0 ps | -0.7 ps (missed), at one register of the scheduler's admission note queue. The run one commit before, whose RTL differed only in the width of the scheduler's WQE store, gave +66.2 ps, so the figure moves by more than its margin between runs (see the known issues) | `make synth` |
| Worst hold slack, whole engine, fast corner, before layout | 0 ps | -23.1 ps, at 2,850 endpoints: RAM macro input pins, and two doorbell registers (-1.6 and -0.8 ps) | `make timing` |
| Units laid out and signed off: every net routed, no router DRC violation, no negative setup slack at WC or hold slack at BC, routed netlist proved equal to the RTL | 11 | 10 (per unit in the known issues). The context cache meets timing and routes clean, but the equivalence check of its routed netlist ends with no answer, so `make pnr-ctx` fails | `make pnr` |
| Synthesized engine from unknown values, valids and readies after reset | all known | all known | `make gate-reset` |
| Top-level test on the synthesized netlist | passes | not built | none |
| SRAM at default parameters | 640 Kbit | 639.2 Kbit | `make synth` |
| Flop arrays at default parameters | 40 Kbit | 148.3 Kbit | `make synth` |
| SRAM and flop arrays together | none | 787.5 Kbit | `make synth` |
| Lines of `rtl/` run by `make test` | 90% | 98.8% | `make coverage` |
| Branches of `rtl/` taken by `make test` | 90% | 97.1% | `make coverage` |

Every figure that misses its target is listed in the known issues. The `make synth`, `make timing`
and `make gate-reset` figures are from this version's final RTL, and the coverage figures from a
`.ci/run` of it. The layouts are of the final RTL too (see below). `make perf` was not run again
after this version's changes to the context cache, the scheduler, requester completion, the read
responder and the command unit, so its figures are of commit 0f90e80.
One checker cover point is not hit (a full placement queue in the responder) and is listed.

Worst setup slack of each unit at the slow corner, in the same whole-engine run (`make synth`):

| Unit | Slack | Unit | Slack |
|---|---|---|---|
| Doorbell and command (`cps_dbc`) | +334.7 ps | Responder (`cps_rsp`) | +145.1 ps |
| Context cache (`cps_ctx`) | +205.7 ps | Read and atomic responder (`cps_rdr`) | +137.9 ps |
| Send scheduler (`cps_sch`) | -0.7 ps | Translation (`cps_mtt`) | +183.3 ps |
| Requester completion (`cps_rqc`) | +91.9 ps | DMA (`cps_dma`) | +53.6 ps |
| Packet builder (`cps_txb`) | +544.8 ps | Completions and events (`cps_cqe`) | +451.8 ps |
| Receive parser (`cps_rxp`) | +597.1 ps | | |
