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
  mix, beats of different ports interleaved, packet checks with drop counters by reason,
  multicast tagging with a group check, and cell carving for 128, 192 and 256-byte cells.
  Each lane holds its open cell in flops and writes whole cells.
- Ingress buffer of 16,384 slots in 64 row sub-banks of one-port macros, with free slots
  kept per sub-bank and an allocator that never writes the sub-bank being read. 4,096
  linked-list VOQs and eight multicast queues, one cell written and one read per cycle,
  tables split by writer. Dynamic admission of lossy packets against queue and class
  limits that scale with free buffer, and pause out per source lane and class for lossless
  classes with XOFF, XON and headroom.
- VOQ credit accounting with running totals modulo 2^24, the balance charged at packet
  start, clamp at the balance limit, credit aging of drained VOQs, flow-status messages on
  the protocol's triggers and a refresh walker that repairs a lost flow status.
- Dispatcher with strict or weighted class selection, the unicast/multicast split, a single
  multicast sequence, multicast only on links that reach every adapter of the group (a
  group no link covers is dropped after a hold-down), one sequence counter per destination
  adapter and per-link deficit round robin over the usable links.
- Sixteen fabric links with HEC delineation, CRC-32, control-cell packing, idle refresh and
  link flow control both ways. The health monitor takes a link out on loss of block lock,
  on an error rate over a threshold or when reachability ages out, returns it after a clean
  hold, and removes and returns a link or plane hitlessly on software request with a
  drained status. Multicast backpressure cells are carried and honored per class.
- Egress buffer of 8,192 slots in 32 row sub-banks of one-port macros, with admission of
  one cell per cycle and read counts kept by the transmit side. Per-source unicast and
  multicast reorder windows with skew timeout, rebase, idle rebase for multicast and a
  bounded timer stop. Reassembly that drops only a packet that lost a cell or timed out, 64
  output queues with local multicast replication, multicast admission, and a port
  scheduler with strict or WRR classes, pause in and beat interleaving by lane count.
- Egress credit scheduler over 8,192 flows with strict plus DWRR at port, class and source
  level, the slot reservation with its open, close, echo cap, write-off and poll rules, and
  throttling on occupancy plus reservation.
- APB registers, a 512-entry port map, a 4,096-entry multicast group table, 64-bit host
  statistics per lane and class in both directions, 176 event counters, the egress
  high-water mark, nine interrupt causes with a first-error record and a level interrupt.
- Every RAM sits behind one of three wrappers that map onto the ASAP7 one-port SRAM and
  register-file macros, with a bound checker on every one-port macro.

## Measured results

Each figure below was printed by `make top-test` (dv/top.mk) with seed 1. Throughput is
measured over 15,000 cycles of steady traffic (30,000 for 9,216-byte packets) between the
device and its peer models, with all-to-all random destinations and all planes up unless
the test says otherwise. The `tput_*` tests use planes of 40 cycles. The `loop_*` tests set
plane latency for a 2 us grant-to-cell round trip (1,066 cycles) with 800 cycles of skew
between the fastest and the slowest plane. A throughput target counts as met at 396 Gb/s
or more.

| Test | Setup | Host receive | Host transmit | Target | Result |
|---|---|---|---|---|---|
| tput_256 | 256 bytes | 399.7 Gb/s | 400.2 Gb/s | 400 Gb/s | met |
| tput_257 | 257 bytes | 365.4 Gb/s | 365.3 Gb/s | 365.3 Gb/s, host-bus bound | met |
| tput_281 | 281 bytes | 399.5 Gb/s | 399.4 Gb/s | 399.4 Gb/s, host-bus bound | met |
| tput_282 | 282 bytes | 399.5 Gb/s | 400.8 Gb/s | 400 Gb/s | met |
| tput_512 | 512 bytes | 400.2 Gb/s | 399.8 Gb/s | 400 Gb/s | met |
| tput_1500 | 1,500 bytes | 400.4 Gb/s | 400.4 Gb/s | 400 Gb/s | met |
| tput_9216 | 9,216 bytes | 398.2 Gb/s | 403.4 Gb/s | 400 Gb/s | met |
| tput_1500_plane_down | 1,500 bytes, one plane disabled under load | 401.2 Gb/s | 400.0 Gb/s | 400 Gb/s | met |
| tput_one_beat | 64 bytes, many VOQs | 0.999 packets per cycle | 0.998 packets per cycle | 1 packet per cycle | met |
| tput_one_beat_single_voq | 64 bytes, one VOQ | 0.933 packets per cycle | 0.683 packets per cycle | 1 packet per cycle | missed |
| loop_256_cell128_16 | 16 adapters, 128-byte cells | 401.6 Gb/s | 399.9 Gb/s | 400 Gb/s | met |
| loop_512_cell128_16 | 16 adapters, 128-byte cells | 399.5 Gb/s | 397.9 Gb/s | 400 Gb/s | met |
| loop_1500_cell128_16 | 16 adapters, 128-byte cells | 403.8 Gb/s | 400.4 Gb/s | 400 Gb/s | met |
| loop_9216_cell128_16 | 16 adapters, 128-byte cells | 399.5 Gb/s | 402.1 Gb/s | 400 Gb/s | met |
| loop_256_cell256_16 | 16 adapters, 256-byte cells | 401.6 Gb/s | 399.2 Gb/s | 400 Gb/s | met |
| loop_512_cell256_16 | 16 adapters, 256-byte cells | 397.2 Gb/s | 401.8 Gb/s | 400 Gb/s | met |
| loop_1500_cell256_16 | 16 adapters, 256-byte cells | 405.9 Gb/s | 399.1 Gb/s | 400 Gb/s | met |
| loop_9216_cell256_16 | 16 adapters, 256-byte cells | 395.6 Gb/s | 403.4 Gb/s | 400 Gb/s | missed |
| loop_256_cell128_128 | 128 adapters, four ports and eight classes each, 128-byte cells | 387.9 Gb/s | 377.7 Gb/s | 400 Gb/s | missed |
| loop_512_cell128_128 | as above | 396.9 Gb/s | 397.8 Gb/s | 400 Gb/s | met |
| loop_1500_cell128_128 | as above | 398.3 Gb/s | 400.8 Gb/s | 400 Gb/s | met |
| loop_9216_cell128_128 | as above | 400.8 Gb/s | 400.8 Gb/s | 400 Gb/s | met |
| loop_256_cell256_128 | 128 adapters, 256-byte cells | 401.3 Gb/s | 399.6 Gb/s | 400 Gb/s | met |
| loop_512_cell256_128 | as above | 396.5 Gb/s | 400.5 Gb/s | 400 Gb/s | met |
| loop_1500_cell256_128 | as above | 397.0 Gb/s | 397.8 Gb/s | 400 Gb/s | met |
| loop_9216_cell256_128 | as above | 398.2 Gb/s | 404.8 Gb/s | 400 Gb/s | met |
| loop_1500_plane_down | one plane disabled under load | 403.4 Gb/s | 397.4 Gb/s | 400 Gb/s | met |
| loop_1500_plane_fail | one plane losing block lock under load | 406.8 Gb/s | 398.7 Gb/s | 400 Gb/s | met |
| loop_one_beat | 64 bytes | 0.995 packets per cycle | 0.992 packets per cycle | 1 packet per cycle | met |
| incast_fairness | 16 sources onto one 100G port | largest share deviation -14.5% | 159.9 Gb/s | 5% | missed |
| mc_split_cell128 | unicast/multicast weights 3:1 | multicast share 0.240 | | 0.250 within 5% | met |
| mc_split_cell192_one_class | as above, one class | multicast share 0.138 | | 0.250 within 5% | missed |
| mc_split_cell256 | as above | multicast share 0.281 | | 0.250 within 5% | missed |

A packet of 257 to 281 bytes takes three host beats, so the host bus itself cannot carry
400 Gb/s of them. Those rows are measured against that bound. The ordering and lossless
targets are checked in every top-level test by the scoreboard, which fails a test on any
misordered packet per source, port and class and on any drop in a lossless class. At 1.5 us
of skew that holds in the `loop_*` tests above, in `loop_skew_lossless`, in the
sequence-wrap test `loop_seq_wrap` (device and peer counters wrap while skew is 800
cycles) and in `loop_incast_120` (about 120 sources of 9,216-byte lossless packets into
the device, 128-byte cells, 512-byte credits).

`make model` runs the three Murphi models of doc/protocol.rst and the rule variants that
each must fail. All checks pass. The largest run, the credit message model with liveness,
explores 1,365,914 states.

`make mutants`, as `.ci/run` runs it, applied the 30 rows of dv/mutants/table.tsv (deliberate
test bugs, each on a copy of the tree) to the final tree of this release. 21 were killed by
their unit tests, 3 survived and 6 are gone, because the lines they were drawn on were
rewritten by the RAM and multicast changes (m07, m16, m18, m24, m28, m29). The survivors
are listed with their reasons in dv/mutants/survivors.txt, and only an unlisted survivor or
a time-out fails the step:

| Row | Unit | Fault | Status |
|---|---|---|---|
| m17 | lnk | The payload masking loop runs one byte past `LINK_BYTES` | Waived as equivalent, because the extra iteration writes outside the beat. eqy did not finish the CRC partition in 15 minutes |
| m19 | vca | `enqueue_status` needs a positive balance for a needy queue at its step | Needs a check of the status events of the enqueue lane in tb_vca |
| m27 | eoq | Upper half of a one-chunk host beat filled with ones | Waived as equivalent at the ports, because it changes only bytes with `htx_tkeep` low, which the interface specification leaves undefined |

`.ci/run` took 19 minutes from a fresh clone on an 8-core machine, of which the mutants
took about 6.

`make synth` synthesizes the design unit by unit for ASAP7 and times it at 533 MHz at the slow
corner. Its figures and failing paths are in doc/design.rst (Synthesis). It times data pins
only and leaves `rst_n` untimed, because reset is unbuffered before placement and its delay
there would say nothing about the layout. Layout (`make pnr`) does not exist in this release.

## Known issues

| Issue | Reason |
|---|---|
| tput_one_beat_single_voq misses one packet per cycle | About 16 cycles pass between the end of one VOQ service and the start of the next, the buffer manager needs about 4 idle cycles to restart the same queue, and the credit scheduler grants one flow too slowly for host transmit. Listed in dv/known_failures.txt. |
| incast_fairness misses 5% | Port-rate shaping and the global cell shaper are not built in this release, so 16 sources onto one 100G port are not held to its rate. A design that charges the port shaper a full credit per grant was tried and cut 128-adapter throughput to about 180 Gb/s, because sparse flows use a small part of each credit. Listed in dv/known_failures.txt. |
| loop_256_cell128_128 misses 400 Gb/s | 128 adapters with four 100G ports and eight classes, 256-byte packets and 128-byte cells reach 377.7 Gb/s at host transmit. The reservation of thousands of sparse open flows is the suspected limit. Listed in dv/known_failures.txt. |
| loop_9216_cell256_16 misses by 0.4 Gb/s | Host receive reaches 395.6 Gb/s against the 396 Gb/s floor. It meets the target (399.5 Gb/s) with credit aging alone and misses once the dispatcher's multicast service is added, although the test sends no multicast. The cause is not found. Listed in dv/known_failures.txt. |
| lossless_at_buffer_full loses lossless packets | With the lossy admission limits at their reset value (off) and the default XOFF level of 12,288 slots, a lossy flood fills the ingress buffer and lossless packets are lost. Until shown otherwise this is a data-loss bug. Listed in dv/known_failures.txt. |
| credit_aging leaves one VOQ unaged | One drained device VOQ keeps 1,024 bytes of granted credit that is neither sent nor reported aged. Listed in dv/known_failures.txt. |
| Unicast/multicast split off its ratio | mc_split_cell192_one_class gives a multicast share of 0.138 and mc_split_cell256 0.281 against 0.250. Listed in dv/known_failures.txt. |
| mc_group_write counter mismatch | After group table writes under traffic, EPS_PACKETS is one above the packets the host monitor saw. Listed in dv/known_failures.txt. |
| Lossless multicast can hang | The lossless multicast permits of the credit protocol are not built, so 127 sources of 9,216-byte lossless multicast packets stall the device (mc_incast_127, listed in dv/known_failures.txt). |
| Not built | The restart handshake with epochs (peers must be reset with the adapter), the unreachable-destination flush, the source echo rule (a VOQ is eligible on a positive balance alone), port and cell shaping, per-source weights and strict sources at the egress, and statistics per source and per reason beyond the counters listed in doc/interface.rst. |
| Admission decided at packet end | A lossy packet is admitted or refused whole when its last cell arrives, not at its first cell, so a refused packet holds slots while it arrives. |
| Reorder timer stop bound off by default | ERO_STOP_LIMIT resets to 65,535 cycles. The value that the window covers at 1.5 us of skew (224 cycles) loses lossless packets in tput_one_beat, where admission stalls and link flow control hold cells longer. |
| Reservation growth | Credit slots grow by credit/64 per grant while large cells take fewer slots, so a long-open flow can hold reservation up to the stop threshold and pause all grants until it closes or is written off. |
| Timing not met or not measured | make synth ran on an earlier state of this release. bvx_dsp (-3,280 ps), bvx_ecs (-1,341 ps), bvx_lnk (-1,179 ps, CRC path since rewritten and not re-timed) and bvx_reg (unbuffered run) fail 533 MHz, and bvx_ibm, bvx_vca, bvx_eoq and bvx_ero were not timed. See doc/design.rst (Synthesis). Layout (make pnr) does not exist yet. |
| Mutant survivors and gone rows | m19 (vca) survives its unit test and needs a new check. m17 (lnk) and m27 (eoq) are waived as equivalent. Six rows are gone with their lines, so only 24 of the 30 rows run until a new draw adds rows. |
| CI time | .ci/run takes about 19 minutes, above the ten-minute aim. The top-level suite has grown to 71 tests and the mutants add about 6 minutes. |
| Not tested | A grant arriving just after its VOQ drains as a directed top-level case (it occurs at random in credit_aging), the pause reaction time and headroom with one-beat packets, multicast backpressure end to end, reset of a peer alone, multicast sequence wrap, and the first-beat class rule of the host statistics at the top level. Host statistics high words are checked only in the register unit test. |
