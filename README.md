# Beaverton-XBAR

Beaverton-XBAR is a 400 Gb/s cell-fabric adapter for the line card of a modular router,
written in SystemVerilog for ASAP7 at 533 MHz. It carves host packets into cells, holds them
in 4,096 unicast virtual output queues, releases them against credits that the destination
adapter grants, and sprays them over up to sixteen 128-bit fabric links in eight planes. On the
egress side it restores per-source order, reassembles packets and queues them per local port
and class.

```
 host rx --> bvx_hrx --> bvx_ibm ----------> bvx_dsp ---------> bvx_lnk x16 --> PCS tx
  AXI4-S     carving    16K cell slots  |    class select,     framing, HEC,
  1024 b     checks     4,096 VOQs      |    sequence numbers, CRC-32, link
                          |     ^       |    link deficit      flow control
                  enqueue |     | done  |       ^       ^
                          v     |       |token  |status |grants
                         bvx_vca -------+-------+       |
                         credit balance                  |
                            ^ grants                     |
 PCS rx --> bvx_lnk x16 --> bvx_msg_merge --> status --> bvx_ecs
              | data cells                              credit scheduler
              v                                           ^ arrivals, occupancy
            bvx_eoq  <-->  bvx_ero                        |
            8K slots       reorder and reassembly --------+
            64 queues
              |
 host tx <-- bvx_eps  port scheduler, pause in

 bvx_hlt: link state, reachability     bvx_reg: APB registers, port map, counters, interrupts
```

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, host bus rules, cell formats, registers, counters, collisions, errors, software sequences |
| doc/protocol.rst | Credit, reservation, restart and reorder release rules, and the cases the protocol models found |
| doc/design.rst | Microarchitecture of each unit |
| doc/design_review.rst | Faults found in the plan, their fixes and the tests that cover them |
| sw/bvx_regs.h | Register map for software |

## Build and test

The test command, which CI runs, is:

```
make lint test elab
```

CI then runs `make mutants` on the unit tests that have just passed.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design with the bound checkers. Waivers are in rtl/verilator_waivers.vlt, each with its reason |
| `make test` | Unit testbenches (dv/unit), then the top-level tests (dv/top.mk) |
| `make elab` | Yosys reads the design and fails on any latch, combinational loop, undriven or multiply driven net |
| `make model` | Murphi protocol models with rumur (outside CI) |
| `make synth` | Yosys and OpenSTA, unit by unit, for ASAP7 at 533 MHz at the slow corner, with the RAMs on the platform macros (outside CI, needs `FLOW_HOME`) |
| `make mutants` | Applies each deliberate RTL fault of dv/mutants/table.tsv to a copy of the tree and runs the test that must catch it |

Tools: Verilator 5.052, slang, Yosys with read_slang, gcc with zlib (`zlib1g-dev`), rumur
for `make model`, OpenSTA and the ASAP7 platform of the OpenROAD flow for `make synth`, and
Python 3 for `make mutants` (with eqy for `dv/mutants/prove.py`). `.ci/run` installs the Debian packages it needs.

Every test starts from random initial state (`--x-assign unique --x-initial unique`,
`+verilator+rand+reset+2`) with assertions on, a cycle watchdog and a fixed seed. The top-level
testbench checks every packet against a C transaction-level reference model, and further
instances of that model act as peer adapters behind behavioral plane models. Cell CRCs are
checked against zlib's `crc32` on every link.

## Features in this release

- Host receive on eight 50G lanes with any breakout of 1x400G, 2x200G, 4x100G, 8x50G or a
  mix, beats of different ports interleaved, packet checks with drop counters by reason, and
  cell carving for 128, 192 and 256-byte cells straight into four 64-byte banks.
- Ingress buffer of 16,384 slots with a free list, 4,096 linked-list VOQs (and eight
  multicast queue heads), one cell written and one read per cycle, and tables split by
  writer so that enqueue, service and grant meet in one cycle without a stall.
- VOQ credit accounting with running totals modulo 2^24, clamp at the balance limit,
  flow-status messages on the protocol's triggers and a refresh walker that repairs a lost
  flow status.
- Dispatcher with strict or weighted class selection, round robin over VOQs with a bounded
  burst, one sequence counter per destination adapter and per-link deficit round robin over
  the links that are up, enabled, not paused and reach the destination.
- Sixteen fabric links with HEC delineation and hunting, CRC-32, control-cell packing,
  idle refresh and link flow control both ways, and a health monitor that takes a link out
  on loss of block lock and returns it after lock, a reachability cell and a clean hold.
- Egress buffer of 8,192 slots with admission of one cell per cycle from sixteen receive
  buffers, per-source reorder windows of 1,024 entries with skew timeout, rebase and window
  overrun, reassembly that drops only a packet that lost a cell, 64 output queues, and a
  port scheduler with strict or WRR classes, pause in and beat interleaving by lane count.
- Egress credit scheduler over 8,192 flows with strict plus DWRR at port, class and source
  level, the slot reservation with its open, close, echo cap, write-off and poll rules, and
  throttling on occupancy plus reservation.
- APB registers, a 512-entry port map, 176 counters and a level interrupt.

## Measured results

Each figure below was printed by `make top-test` (dv/top.mk) with seed 1. Throughput is
measured over 15,000 cycles of steady traffic between the device and its peer models, with
all-to-all random destinations and all planes up unless the test says otherwise.

| Test | Packets | Host receive | Host transmit | Target | Result |
|---|---|---|---|---|---|
| tput_256 | 256 bytes | 400.4 Gb/s | 399.7 Gb/s | 400 Gb/s | met |
| tput_257 | 257 bytes | 365.4 Gb/s | 365.3 Gb/s | 365.3 Gb/s, host-bus bound | met |
| tput_281 | 281 bytes | 399.5 Gb/s | 399.4 Gb/s | 399.4 Gb/s, host-bus bound | met |
| tput_282 | 282 bytes | 399.6 Gb/s | 400.8 Gb/s | 400 Gb/s | met |
| tput_512 | 512 bytes | 399.8 Gb/s | 399.4 Gb/s | 400 Gb/s | met |
| tput_1500 | 1,500 bytes | 400.4 Gb/s | 400.4 Gb/s | 400 Gb/s | met |
| tput_9216 | 9,216 bytes | 398.2 Gb/s | 400.8 Gb/s | 400 Gb/s | met |
| tput_1500_plane_down | 1,500 bytes, one plane disabled under load | 400.8 Gb/s | 400.0 Gb/s | 400 Gb/s | met |
| tput_one_beat | 64 bytes, many VOQs | 1.000 packets per cycle | 0.999 packets per cycle | 1 packet per cycle | met |
| tput_one_beat_single_voq | 64 bytes, one VOQ | 0.867 packets per cycle | 0.680 packets per cycle | 1 packet per cycle | missed |
| incast_fairness | 16 sources onto one 100G port | largest share deviation -14.5% | 159.9 Gb/s | 5% | missed |

A packet of 257 to 281 bytes takes three host beats, so the host bus itself cannot carry
400 Gb/s of them. Those rows are measured against that bound.

`make model` runs the three Murphi models of doc/protocol.rst and the rule variants that
each must fail. All checks pass. The largest run, the credit message model with liveness,
explores 1,365,914 states.

`make mutants` ran the 30 rows of dv/mutants/table.tsv, each against its unit test. 25 were
killed and 5 survived:

| Row | Unit | Fault | Status |
|---|---|---|---|
| m02 | dsp | `packet_sent` counts on `send \|\| header.last` | Needs a check of the `packet_out` event count in tb_dsp |
| m17 | lnk | The payload masking loop runs one byte past `LINK_BYTES` | Equivalent, because the extra iteration writes outside the beat. eqy did not finish the CRC partition in 15 minutes |
| m19 | vca | `enqueue_status` needs a positive balance for a needy queue at its step | Needs a check of the status events of the enqueue lane in tb_vca |
| m24 | ero | The window read generate loop runs one bank past `WINDOW_BANKS` | Equivalent in Verilator, which drops the out-of-range writes. slang rejects the mutant, so it does not pass `make lint` |
| m27 | eoq | Upper half of a one-chunk host beat filled with ones | Changes only bytes with `htx_tkeep` low, which the interface specification leaves undefined |

`make synth` synthesizes the design unit by unit for ASAP7 and times it at 533 MHz at the slow
corner. Its figures and failing paths are in doc/design.rst (Synthesis). It times data pins
only and leaves `rst_n` untimed, because reset is unbuffered before placement and its delay
there would say nothing about the layout. Layout (`make pnr`) does not exist in this release.

## Known issues

| Issue | Reason |
|---|---|
| tput_one_beat_single_voq misses one packet per cycle | Each VOQ service costs a token round trip of about 17 cycles through credit accounting, dispatcher and buffer manager, and the credit scheduler grants one flow about one credit every four cycles. The test is listed in dv/known_failures.txt. |
| incast_fairness misses 5% | Port and cell shaping are not built, so 16 sources onto one 100G port are not held to its rate. The test is listed in dv/known_failures.txt. |
| Source does not check the echo | A VOQ is eligible on a positive balance alone. The protocol also requires its head packet to be covered by the echoed cell total, so a source can send cells the destination has not reserved. Admission then stalls rather than drops. |
| Not built | Multicast end to end, dynamic ingress admission and pause out, credit aging, unreachable-destination flush, the restart handshake, CRC-rate link faults, hitless software removal of a link or plane, the reassembly timeout, port and cell shaping. |
| Reorder timer stop is unbounded | The credit protocol model shows that a timer stop longer than the window covers loses an in-time cell. The egress does not yet bound how long link flow control may stop the timers. |
| Reservation growth | Credit slots grow by credit/64 per grant while large cells take fewer slots, so a long-open flow can hold reservation up to the stop threshold and pause all grants until it closes or is written off. |
| Timing loops | The egress queues read a RAM and use the result as the next RAM address in the same cycle in three places (beat successor chase, back-to-back pops of one queue, chain walker). These paths are not timed. |
| Reset of one adapter | Without the restart handshake, peers must be reset with the adapter, as doc/interface.rst says. |
| Not tested | A port-map write under traffic at exact cycle timing, device-side sequence wrap, a lossless class at buffer full while a lossy class floods (dynamic admission is not built), and reset of a peer alone. |
