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
| `make test` | Unit testbenches (dv/unit), then the top-level tests (dv/top.mk) of the full-size and the reduced configuration |
| `make elab` | Yosys reads the design and fails on any latch, combinational loop, undriven or multiply driven net |
| `CONFIG=reduced` | Makes `lint`, `elab` and `synth` read the reduced configuration (rtl/bvx_top_reduced.f). CI runs lint and elab in both |
| `make model` | Murphi protocol models with rumur (outside CI) |
| `make synth` | Yosys and OpenSTA, unit by unit, for ASAP7 at 533 MHz at the slow corner, with the RAMs on the platform macros (outside CI, needs `FLOW_HOME`) |
| `make pnr` | The OpenROAD flow on one unit of the reduced configuration, chosen by `PNR_UNIT` (outside CI, needs `FLOW_HOME`) |
| `make mutants` | Applies each deliberate RTL fault of dv/mutants/table.tsv to a copy of the tree and runs the test that must catch it |

Tools: Verilator 5.052, slang, Yosys with read_slang, gcc with zlib (`zlib1g-dev`), rumur
for `make model`, OpenSTA and the ASAP7 platform of the OpenROAD flow for `make synth`, and
Python 3 for `make mutants` (with Yosys for `dv/mutants/prove.py`). `.ci/run` installs the Debian packages it needs.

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
  tables split by writer. Admission at the first beat of a packet against the buffer, the
  class limits that scale with free buffer and the lossless headroom (a refused packet
  takes no slot), the queue limit at the packet end, a global lossless reserve that lossy
  packets cannot take, and pause out per source lane and class for lossless classes with
  XOFF, XON, headroom and a shared pause level on free slots. Pause rises in the cycle
  after the beat that crosses XOFF. One queue is served back to back with credit top-ups,
  and occupancy and its high-water mark can be read.
- VOQ credit accounting with running totals modulo 2^24, the balance charged at packet
  start, clamp at the balance limit, credit aging of drained VOQs, flow-status messages on
  the protocol's triggers, a refresh walker that repairs a lost flow status, and the
  source echo rule (a VOQ spends credit only on cells that the destination had seen
  reported before its grant).
- Dispatcher with strict or weighted class selection, the unicast/multicast split, a single
  multicast sequence, multicast only on links that reach every adapter of the group (a
  group no link covers is dropped after a hold-down), one sequence counter per destination
  adapter and per-link deficit round robin over the usable links. Unicast cells toward an
  adapter that no link has reached for a programmable hold-down are dropped and counted,
  the buffer manager drops the queued packets toward it whole, and credit accounting
  charges them to their VOQs, while traffic to other adapters keeps its rate.
- Lossless multicast permits (off after reset): a source starts a lossless multicast
  packet only with a permit from a pool per class held by one home adapter, every member
  of the group reports the packet done when reassembly completes or drops it, and every
  egress keeps one maximum packet per permit out of the room for unicast, so 127 sources of
  9,216-byte lossless multicast into one adapter all complete (mc_incast_127).
- Sixteen fabric links with HEC delineation, CRC-32, control-cell packing, idle refresh and
  link flow control both ways. The health monitor takes a link out on loss of block lock,
  on an error rate over a threshold or when reachability ages out, returns it after a clean
  hold, and removes and returns a link or plane hitlessly on software request with a
  drained status. Multicast backpressure cells are carried and honored per class.
- Restart handshake with epochs (off after reset): every unicast and control cell carries
  the pair of restart numbers, cells and messages of another epoch are dropped and counted,
  and a new restart number from a peer resets the sequence counter, VOQ totals, flows and
  reorder contexts that belong to that peer. A peer reset that a unit does not answer
  within `RESTART_LIMIT` ends and is counted.
- Egress buffer of 8,192 slots in 32 row sub-banks of one-port macros, with admission of
  one cell per cycle and read counts kept by the transmit side. Per-source unicast and
  multicast reorder windows with skew timeout, rebase, idle rebase for multicast and a
  bounded timer stop. Reassembly that drops only a packet that lost a cell or timed out, 64
  output queues with local multicast replication, multicast admission, and a port
  scheduler with strict or WRR classes, pause in and beat interleaving by lane count.
- Egress credit scheduler over 8,192 flows with strict plus DWRR at port, class and source
  level (per-source quanta and strict bits), port-rate shaping, a global cell shaper that
  keeps grants under one cell per cycle, both charged with the bytes and cells each grant
  is expected to bring, the slot reservation sized by the flow's bytes per cell with its
  open, close, echo cap, write-off and poll rules, and throttling on occupancy plus
  reservation and on the number of link receive buffers in XOFF.
- APB registers, a 512-entry port map, a 4,096-entry multicast group table, 64-bit host
  statistics per lane and class in both directions, 64-bit reorder event counters per
  source (late, skipped, timed out, overrun), 223 event counters (credit events among them), the egress high-water
  mark, eleven interrupt causes with a first-error record and a level interrupt.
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
| tput_256 | 256 bytes | 400.7 Gb/s | 400.7 Gb/s | 400 Gb/s | met |
| tput_257 | 257 bytes | 365.0 Gb/s | 365.3 Gb/s | 365.3 Gb/s, host-bus bound | met |
| tput_281 | 281 bytes | 399.6 Gb/s | 399.4 Gb/s | 399.4 Gb/s, host-bus bound | met |
| tput_282 | 282 bytes | 399.7 Gb/s | 400.8 Gb/s | 400 Gb/s | met |
| tput_512 | 512 bytes | 399.5 Gb/s | 400.1 Gb/s | 400 Gb/s | met |
| tput_1500 | 1,500 bytes | 399.1 Gb/s | 400.0 Gb/s | 400 Gb/s | met |
| tput_9216 | 9,216 bytes | 400.8 Gb/s | 400.8 Gb/s | 400 Gb/s | met |
| tput_1500_plane_down | 1,500 bytes, one plane disabled under load | 399.5 Gb/s | 400.0 Gb/s | 400 Gb/s | met |
| tput_one_beat | 64 bytes, many VOQs | 1.000 packets per cycle | 0.999 packets per cycle | 1 packet per cycle | met |
| tput_one_beat_single_voq | 64 bytes, one VOQ | 0.998 packets per cycle | 0.725 packets per cycle | 1 packet per cycle | missed |
| loop_256_cell128_16 | 16 adapters, 128-byte cells | 402.4 Gb/s | 398.4 Gb/s | 400 Gb/s | met |
| loop_512_cell128_16 | 16 adapters, 128-byte cells | 398.5 Gb/s | 399.2 Gb/s | 400 Gb/s | met |
| loop_1500_cell128_16 | 16 adapters, 128-byte cells | 399.5 Gb/s | 396.1 Gb/s | 400 Gb/s | met |
| loop_9216_cell128_16 | 16 adapters, 128-byte cells | 400.8 Gb/s | 399.5 Gb/s | 400 Gb/s | met |
| loop_256_cell256_16 | 16 adapters, 256-byte cells | 401.1 Gb/s | 399.5 Gb/s | 400 Gb/s | met |
| loop_512_cell256_16 | 16 adapters, 256-byte cells | 401.0 Gb/s | 400.1 Gb/s | 400 Gb/s | met |
| loop_1500_cell256_16 | 16 adapters, 256-byte cells | 402.9 Gb/s | 397.0 Gb/s | 400 Gb/s | met |
| loop_9216_cell256_16 | 16 adapters, 256-byte cells | 398.2 Gb/s | 400.8 Gb/s | 400 Gb/s | met |
| loop_256_cell128_128 | 128 adapters, four ports and eight classes each, 128-byte cells | 392.0 Gb/s | 392.7 Gb/s | 400 Gb/s | missed |
| loop_512_cell128_128 | as above | 400.2 Gb/s | 398.2 Gb/s | 400 Gb/s | met |
| loop_1500_cell128_128 | as above | 401.2 Gb/s | 403.4 Gb/s | 400 Gb/s | met |
| loop_9216_cell128_128 | as above | 403.4 Gb/s | 399.5 Gb/s | 400 Gb/s | met |
| loop_256_cell256_128 | 128 adapters, 256-byte cells | 400.2 Gb/s | 398.4 Gb/s | 400 Gb/s | met |
| loop_512_cell256_128 | as above | 401.7 Gb/s | 397.3 Gb/s | 400 Gb/s | met |
| loop_1500_cell256_128 | as above | 402.1 Gb/s | 398.3 Gb/s | 400 Gb/s | met |
| loop_9216_cell256_128 | as above | 400.8 Gb/s | 407.4 Gb/s | 400 Gb/s | met |
| loop_1500_plane_down | one plane disabled under load | 402.1 Gb/s | 398.3 Gb/s | 400 Gb/s | met |
| loop_1500_plane_fail | one plane losing block lock under load | 404.2 Gb/s | 402.1 Gb/s | 400 Gb/s | met |
| loop_one_beat | 64 bytes | 0.999 packets per cycle | 0.993 packets per cycle | 1 packet per cycle | met |
| incast_fairness | 16 sources onto one 100G port | largest share deviation 0.5% | 136.4 Gb/s | 5% | met |
| mc_split_cell128 | unicast/multicast weights 3:1 | multicast share 0.257 | | 0.250 within 5% | met |
| mc_split_cell192_one_class | as above, one class | multicast share 0.235 | | 0.250 within 5% | missed |
| mc_split_cell256 | as above | multicast share 0.254 | | 0.250 within 5% | met |

A packet of 257 to 281 bytes takes three host beats, so the host bus itself cannot carry
400 Gb/s of them. Those rows are measured against that bound. The ordering and lossless
targets are checked in every top-level test by the scoreboard, which fails a test on any
misordered packet per source, port and class and on any drop in a lossless class. At 1.5 us
of skew that holds in the `loop_*` tests above, in `loop_skew_lossless`, in the
sequence-wrap test `loop_seq_wrap` (device and peer counters wrap while skew is 800
cycles) and in `loop_incast_120` (about 120 sources of 9,216-byte lossless packets into
the device, 128-byte cells, 512-byte credits). With lossless multicast permits enabled,
`mc_incast_127` delivers all 127 of its 9,216-byte lossless multicast packets into the
device as the home, and `mc_permit_pool_one` and `mc_permit_source` pass with the device as
the home and as a source.

`make model` runs the three Murphi models of doc/protocol.rst and the rule variants that
each must fail. All checks pass. The largest run, the credit message model with liveness,
explores 1,365,914 states.

`make mutants` applies the 29 rows of dv/mutants/table.tsv (deliberate test bugs, each on a
copy of the tree) and runs the unit test named in each row. Ten rows left the table because
the lines they were drawn on were rewritten (m06, m07, m09, m10, m16, m18, m24, m28, m29, and m32 of host receive in this release),
and nine rows (m31 to m39) were drawn in their place from the host receive, health monitor
and register units, the units whose lines were not being rewritten at the time of the
draw. A test stops at its first failure line, which counts as the kill. The survivors are
listed with their reasons in dv/mutants/survivors.txt, and only an unlisted survivor or a
time-out fails the step. In the `.ci/run` of this release 25 rows were killed and the four
listed rows m17, m27, m31 and m33 survived:

| Row | Unit | Fault | Status |
|---|---|---|---|
| m17 | lnk | The payload masking loop runs one byte past `LINK_BYTES` | Waived as equivalent, because the extra iteration writes outside the beat |
| m27 | eoq | Upper half of a one-chunk host beat filled with ones | Waived as equivalent at the ports, because it changes only bytes with `htx_tkeep` low, which the interface specification leaves undefined |
| m31 | reg | `setup_phase` also true in access and idle cycles | Equivalent under the APB protocol, because every access phase follows a setup phase that captures the read first. Not proved, and beyond the two waivers |
| m33 | reg | The counter loop runs one pass past the last counter | Proved equivalent by `dv/mutants/prove.py m33` (118,084 signal pairs, none unproven) |
| m37 | hrx | The port map is read on every beat, not only on a first beat | Killed by unit-hrx, which now changes the sideband of every beat after the first |

`dv/mutants/prove.py <row>` checks a survivor for equivalence with the Yosys equivalence
commands (`equiv_make`, `equiv_struct`, `equiv_simple`, `equiv_induct`), on one flat
miter rather than in eqy's partitions. It keeps the instances that the row needs, the
register unit for m33, and turns every other unit and every RAM array into a black box that
the product and the mutant share. The proof must then show that the inputs of each black
box match in every cycle, so a difference that reaches one is reported, not hidden. As a
check of the flow, the killed row m39 is reported as not equivalent (one pair unproven).
Both copies are assumed to start from the same state. For m31 the proof also keeps the
reorder statistics and assumes that every access phase follows a setup phase (APB with
`pready` always high). That proof is not conclusive. In the last run 124,673 of 124,674
pairs were proven, but the structural merge paired `setup_phase` of the product with that of
the mutant although the row leaves it unmatched, and that pair, which really differs, stays
unproven. The other pairs were proven with that merge in place, so they prove nothing for
m31.

`.ci/run` caches compiled testbench objects with ccache (inside the build folder, so every
run starts cold). It starts `make lint` and `make elab` at once beside the unit tests,
builds the top-level testbench while the unit tests run, starts the longest top-level tests
first, and runs the mutants beside the top-level tests as soon as the unit tests have
passed. A mutant's test stops at its first failure line. With the cache, a mutant rebuild
of the health monitor testbench took 15 s instead of 138 s. At the previous release
`.ci/run` took 912 s from a fresh clone with an empty environment on an 8-core machine
(`make test` passed at 485 s). In this release it took 1,353 s (about 23 minutes) on the same
machine with nothing else running: the unit tests passed at 637 s, of which the build of
the buffer manager's unit testbench took 424 s, and the top-level tests, lint, elab
and the mutants all ended at 1,353 s.

`make synth` synthesizes the design unit by unit for ASAP7 and times it at 533 MHz at the slow
corner. Of the fourteen units timed, bvx_hrx, bvx_dsp, bvx_lnk, bvx_msg_merge, bvx_mcp,
bvx_hlt, bvx_rst, bvx_mc_pause, bvx_eps and bvx_reg meet 533 MHz, and bvx_ibm (-5,307 ps),
bvx_ero (-2,028 ps), bvx_ecs (-847 ps) and bvx_vca (-753 ps) miss. bvx_eoq was not timed.
The figures, the runs they come from and the failing paths are in doc/design.rst
(Synthesis).
It times data pins only and leaves `rst_n` untimed, because reset is unbuffered before
placement and its delay there would say nothing about the layout.

## Reduced configuration and layout

The reduced configuration is the same RTL with 4 links in 2 planes, 32 adapters, 64
destination ports, 256 multicast groups, 8,192 ingress and 2,048 egress slots and reorder
windows of 256. The define `BVX_REDUCED`, set by rtl/bvx_top_reduced.f, selects it, and
doc/design.rst (Reduced configuration) lists every value with its reason. `make lint
CONFIG=reduced` and `make elab CONFIG=reduced` pass, and `make top-test` builds the
testbench of the reduced configuration in build/top_reduced and runs five tests on it, all
passing with seed 1: uc_cell128, mc_cell128, mc_plane_down_cell128 (plane 0 of 2 disabled
under load), restart_device_alone and reg_readback. Four links carry less than the host
rate, so the reduced configuration is not measured for throughput.

`make pnr PNR_UNIT=<unit>` lays out one unit of the reduced configuration with the stock
OpenROAD flow for ASAP7 at 533 MHz, from syn/config.mk and syn/constraints.sdc, and prints
setup slack at WC, hold slack at BC, cell area, utilization, macros, routing DRC count and
power. `make synth CONFIG=reduced` gave these cell counts for the smaller units: bvx_hlt
3,796, bvx_rst 5,889, bvx_msg_merge 9,761, bvx_mcp 26,318 and bvx_mc_pause 276, all meeting
533 MHz at the slow corner before placement. The other units were not synthesized at reduced
size, so there is no cell count of the reduced top.

No unit has been laid out through routing yet, so the layout figures are not in. bvx_msg_merge
reached the clock tree (after detailed placement 9,717 cells, 1,234 um2, 31.6% utilization,
worst setup slack 530 ps and hold slack 50 ps over both corners), where hold repair of its
input-to-flop paths stopped at the buffer limit, because the minimum input delay of the
constraints leaves out the clock insertion delay of the neighboring unit. bvx_hlt passed the
clock tree (4,629 cells, 559 um2, 35.4% utilization, worst setup slack 878 ps and hold slack
0.03 ps over both corners) and was in detailed routing when this release was cut, and
bvx_rst stopped in synthesis on an extraction fault that is now fixed but not run again.
doc/design.rst (Layout) has the details.

## Known issues

| Issue | Reason |
|---|---|
| tput_one_beat_single_voq misses one packet per cycle | One VOQ of 64-byte packets now reaches 0.998 packets per cycle at host receive (0.933 before), because the buffer manager continues a queue without an idle cycle, applies credit top-ups and serves a lone queue without a packet bound. Host transmit stays at 0.725: the dispatcher sent all but one of the packets offered, so the limit is on the egress side for a single flow, most likely the grant rate of the credit scheduler for one flow, which has not been raised. Listed in dv/known_failures.txt. |
| loop_256_cell128_128 misses 400 Gb/s | 128 adapters with four 100G ports and eight classes, 256-byte packets and 128-byte cells reach 392.0 Gb/s at host receive and 392.7 Gb/s at host transmit (395.3 and 394.6 in the previous release; the extra issue stage of credit accounting and the first-beat admission came in between, and which one costs the difference was not measured). The limit is the rate at which the credit scheduler works through flow statuses and grants. Listed in dv/known_failures.txt. |
| mc_split_cell192_one_class regressed | This test passed in the previous release at -4.0% and now gives a multicast share of 0.235 against 0.250 (-6.0%, target 5%). Credit top-ups make unicast services longer, and the one multicast service that the dispatcher keeps in flight against unicast waits behind them in the service engine. A fix that drops a top-up while a request for another queue waits in the engine brought it back to -4.0% on a copy, but the buffer manager's unit test then failed in its flush phase, so it is not in this release. Listed in dv/known_failures.txt. |
| restart_multicast loses lossless multicast | New test: after the device's own reset in mid-traffic, lossless multicast packets that the device sends to its own group (source adapter 2 to its own lanes) are missing or overtaken, so this is a data-loss bug. It passed with seed 1 on the tree before this release's dispatcher, reorder and credit accounting changes were merged, and it fails with seed 2 also with credit accounting taken back to its earlier version, so the fault depends on timing. The cause has not been found. Listed in dv/known_failures.txt. |
| Lossless multicast permit limits | A lost permit message (ask, give, done or free) takes a permit out of the pool or keeps it bound, and only disabling and enabling the permits on every adapter recovers it. Peer reset and unreachable flush release no permit. A packet none of whose cells reaches reassembly is never reported done, so its permit stays bound. Nothing checks that the pool (T x lossless classes x cells of one maximum packet) fits the egress buffer. Permit messages toward a peer that no link reaches wait on the grant lane of the dispatcher for up to `DSP_HOLD_DOWN` and hold the grants behind them. The reference model's peers never repeat an ask. |
| Not built | A link receive-buffer fill level for the credit scheduler's throttle (it counts links in XOFF instead), per-source credit event counters (the credit counters are global), and an interrupt cause for a peer reset that hits `RESTART_LIMIT` (it is counted in RESTART_TIMEOUTS only). |
| Peer restart edges | After a peer reset ends at `RESTART_LIMIT`, the late unit may still hold state of the old epoch for that peer, so the document tells you to reset the device. A restart message offered in the cycle in which `RESTART_CONFIG` [0] is cleared is dropped without a count. The reference model applies a peer's new restart number at the trailer of its restart cell, where the design may take it up to six cycles later. |
| Reference model | Adding one field to a tally structure of the C model changed the outcome of stats_readback (two multicast packets that must be dropped at the hold-down were delivered) with the same RTL, which points to undefined behaviour in the model that AddressSanitizer did not find. A check of VCA_AGED against the model was withdrawn after it read 69 against 53 in one run, and the cause was not found. |
| 9,216-byte tests at the floor | tput_9216 and loop_9216_cell256_16 measure whole packets in their window, so their figures move by one 9,216-byte packet (2.6 Gb/s in 15,000 cycles) with the phase of the credit loop. Both pass with seed 1, but other seeds and earlier states fell one packet short of 396 Gb/s. |
| Reorder timer stop bound off by default | ERO_STOP_LIMIT resets to 65,535 cycles. The value that the window covers at 1.5 us of skew (224 cycles) loses lossless packets in tput_one_beat, where admission stalls and link flow control hold cells longer. |
| Timing not met or not measured | Four units miss 533 MHz (`make synth`, doc/design.rst, Synthesis). bvx_ibm misses by 5,307 ps at 53,664 endpoints from the append queue number to the macro addresses of a two-bank table copy in the service engine, and no fix has been tried. bvx_ero misses by 2,028 ps at 107,170 endpoints after one attempt (from -5,221 ps), now from the reassembly initialization flag through the two-bank wrapper of the age table. bvx_vca misses by 753 ps at 16,866 endpoints after one attempt (from -13,823 ps), on a 59-stage path from the enqueue lane's s3 queue register into the token bits. bvx_ecs misses by 847 ps at 10,936 endpoints after two attempts. bvx_eoq has not been timed, because its runs were killed for lack of memory. The synthesis flow does not buffer nets that end at macro pins, which accounts for much of the bvx_ero and bvx_vca paths. The pause path from host receive into the buffer manager crosses two units and is timed only up to their ports. |
| Layout not complete | `make pnr` exists for units of the reduced configuration, but no unit has been routed. bvx_msg_merge fails hold repair after the clock tree, because the minimum input delay of syn/constraints.sdc (40 ps) leaves out the clock insertion delay of the neighboring unit. The larger units were not synthesized at reduced size, so the reduced top has no cell count, and the gate-level test and reset check of the requirement's layout sign-off were not run. |
| Mutant survivors | m31 survives and is argued equivalent under the APB protocol, but its proof is not conclusive, so together with the waived m17 and m27 it exceeds the two waivers. `dv/mutants/prove.py` uses the Yosys equivalence commands rather than eqy or mcy, and assumes that both copies start in the same state. |
| CI time | `.ci/run` took 1,353 s from a fresh clone with an empty environment, more than twice the ten-minute aim. The build of the buffer manager's unit testbench alone took 424 s of it. |
| Not tested | The high words of the 64-bit statistics at the top level (counts stay below 2^32), APB accesses in consecutive cycles right after reset (the testbench's APB driver cannot issue them), the return time of a link taken out by CRC errors, the round-robin order of permits at the home, and the device in its own lossless multicast group with permits enabled. |
