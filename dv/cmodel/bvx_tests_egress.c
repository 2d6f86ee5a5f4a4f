/* Top-level tests of the egress credit scheduler and the egress rate */
#include <math.h>
#include <string.h>

#include "bvx_env.h"
#include "bvx_perf.h"

enum {
  REG_ECS_SCHED = 0x006C,
  REG_ECS_PORT_QUANTUM = 0x0070,
  REG_ECS_FLOW_QUOTA = 0x0090,
  REG_ECS_OVERSPEED = 0x00A0,
  REG_ECS_PORT_RATE = 0x01C0,
  REG_ECS_SOURCE = 0x0400,
  ECS_SCHED_RESET = 0x04000000,
  QUANTUM_RESET = 0x400,
  QUEUE_THRESHOLD_RAISED = 0x1000,
  QUOTA_MOST = 0xffff,
  OVERSPEED_DOUBLE = 32,
  SHAPER_CREDITS = 40,
  GLOBAL_BURST_CELLS = 128,
  LOOP_MARGIN = 256,
  PLANE_BASE = 40
};

/* Credit loop period of the throughput rule: twice the slowest plane plus the schedulers, links and reorder */
static double loop_cycles(const test_t *t) { return 2.0 * (PLANE_BASE + t->skew) + LOOP_MARGIN; }

/* Rate of a port rate field in bytes per cycle */
static double field_bytes(unsigned field) { return field / 16.0; }

static int peers_of_device(int *peers) {
  int n = 0;
  for (int a = 0; a < env.cfg.adapters; a++)
    if (a != env.cfg.dut_id && env.peer[a]) peers[n++] = a;
  return n;
}

static void inject(int src, int port, int tclass, int length) {
  packet_t *p = sb_new_packet(src, -1, port, tclass, length);
  p->verdict = VERDICT_GOOD;
  sb_offer(p);
  adapter_enqueue(env.peer[src], p);
}

/* Top up one peer's queue toward a device port to count packets not yet started */
static void keep_queued(int src, int lane, int tclass, int count, int low, int high) {
  int port = global_port(env.cfg.dut_id, lane);
  if (port < 0) return;
  const voq_t *v = env.peer[src]->voq[port * MAX_CLASSES + tclass];
  for (int have = v ? v->packets : 0; have < count; have++) inject(src, port, tclass, rng_range(&env.rng, low, high));
}

static uint64_t htx_class_bytes(int lane, int tclass) { return env.host_stats[1][lane * MAX_CLASSES + tclass][1]; }

static void end_traffic(test_t *t) { t->traffic_cycles = (int)env_traffic_cycle() + 1; }

/* Traffic cycles that a test allows for every link to come into service */
enum { GATE_CYCLES = 8000 };

/* One-beat packets between the device and seven peers */

/* Egress stages of the short window, read at its edges in the order of the steady-state rule */
static const int short_counters[] = {CNT_EOQ_CELLS, CNT_EOQ_PACKETS, CNT_EPS_PACKETS};
#define SHORT_COUNTERS ((int)(sizeof short_counters / sizeof short_counters[0]))

static struct {
  uint32_t at[2][SHORT_COUNTERS];
  uint64_t time[2];
  int taken;
} beat;

static void one_beat_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  if (t->steady || cycle < 0 || beat.taken == 2) return;
  int edge = cycle == t->traffic_cycles / 2 ? 0 : cycle == t->traffic_cycles - 1 ? 1 : -1;
  if (edge < 0) return;

  /* Read the stage counters at the edges of the window of host receive and transmit */
  for (int k = 0; k < SHORT_COUNTERS; k++)
    apb_read_to(REG_COUNTERS + 4u * (unsigned)short_counters[k], &beat.at[edge][k]);
  beat.time[edge] = env.now;
  beat.taken = edge + 1;
}

static int stage_check(const test_t *t, const char *stage, const char *unit, double rate, double floor) {
  int ok = rate >= floor;
  tb_note("%s: %s %.4f %s, floor %.4f: %s", t->name, stage, rate, unit, floor, ok ? "met" : "missed");
  if (!ok) tb_error("%s: %s carried %.4f %s, below %.4f", t->name, stage, rate, unit, floor);
  return !ok;
}

/* Every egress stage must carry one cell (one packet) per cycle, with the window rule of the other
   throughput tests: the steady-state error under +steady, else 0.99 over the second half of traffic */
static int one_beat_seven_finish(test_t *t) {
  int failed = 0;
  double admission, queues, transmit, floor;
  if (t->steady) {
    failed |= perf_finish(t);
    floor = perf_floor();
    admission = perf_stage_rate(PERF_ADMISSION);
    queues = perf_stage_rate(PERF_OUTPUT_QUEUES);
    transmit = perf_stage_rate(PERF_HOST_TRANSMIT);
  } else {
    uint64_t cycles = env.window_start;
    double rx = cycles ? (double)env.window_packets[0] / cycles : 0.0;
    double tx = cycles ? (double)env.window_packets[1] / cycles : 0.0;
    floor = 0.99;
    int ok = rx >= floor && tx >= floor;
    printf("make top-test %s: 64-byte packets, host receive %.4f packets per cycle delivered, host transmit %.4f "
           "packets per cycle, target 1 packet per cycle, over %llu cycles: %s\n",
           t->name, rx, tx, (unsigned long long)cycles, ok ? "met" : "missed");
    failed |= !ok;
    if (beat.taken != 2) {
      tb_error("%s: the stage counters were not read at both edges of the window", t->name);
      return 1;
    }
    double span = (double)(beat.time[1] - beat.time[0]);
    admission = (double)(uint32_t)(beat.at[1][0] - beat.at[0][0]) / span;
    queues = (double)(uint32_t)(beat.at[1][1] - beat.at[0][1]) / span;
    transmit = (double)(uint32_t)(beat.at[1][2] - beat.at[0][2]) / span;
  }
  if (env.model_device) return failed;
  failed |= stage_check(t, "egress admission (EOQ_CELLS)", "cells per cycle", admission, floor);
  failed |= stage_check(t, "output queues (EOQ_PACKETS)", "packets per cycle", queues, floor);
  failed |= stage_check(t, "host transmit (EPS_PACKETS)", "packets per cycle", transmit, floor);
  return failed;
}

/* Eight 50G ports at the device and at each peer, 64-byte packets in one 128-byte cell each. The peers keep
   16,000 packets pending, so that each of them always has packets queued for the device. */
static void tput_one_beat_seven_peers(test_t *t) {
  memset(&beat, 0, sizeof beat);
  t->adapters = 8;
  t->cell_size = 128;
  t->credit_size = 2048;
  t->classes = 4;
  t->breakout = 0x7f;
  t->peer_breakout = 0x7f;
  t->ports_per_peer = 8;
  t->min_size = t->max_size = 64;
  t->host_load = 1.2;
  t->peer_load = 1.2;
  t->peer_backlog = 16000;
  t->loopback = 0.0;
  t->htx_ready = 1.0;
  t->link_ready = 1.0;
  t->skew = 100;
  t->skew_timeout = 0x200;
  t->traffic_cycles = 30000;
  t->steady = 1;
  t->step = one_beat_events;
  t->finish = one_beat_seven_finish;
}

/* Port shaper from the first cycle of traffic */
enum { SHAPE_PORTS = 2, SHAPE_QUEUE = 8, SHAPE_TRAFFIC = 12000, SHAPE_RATE_LOW = 120, SHAPE_RATE_HIGH = 220 };
static const int shape_lane[SHAPE_PORTS] = {0, 2};

static struct {
  unsigned rate[SHAPE_PORTS];
  int size;
  double low[SHAPE_PORTS];
  int64_t low_cycle[SHAPE_PORTS];
  double excess[SHAPE_PORTS];
  int64_t from[SHAPE_PORTS];
  int64_t to[SHAPE_PORTS];
  uint64_t arrived[SHAPE_PORTS];
  int64_t cycles;
} shape;

static void shape_config(test_t *t) {
  memset(&shape, 0, sizeof shape);
  shape.size = rng_range(&env.rng, t->min_size, t->max_size);
  uint32_t word[NUM_LANES / 2] = {0};
  for (int k = 0; k < SHAPE_PORTS; k++) {
    shape.rate[k] = (unsigned)rng_range(&env.rng, SHAPE_RATE_LOW, SHAPE_RATE_HIGH);
    word[shape_lane[k] / 2] |= shape.rate[k] << (16 * (shape_lane[k] % 2));
  }
  for (unsigned r = 0; r < NUM_LANES / 2; r++) apb_write(REG_ECS_PORT_RATE + 4u * r, word[r]);
  tb_note("ports at lanes %d and %d shaped at rate fields %u and %u, %d-byte packets, %d queued per peer and port",
          shape_lane[0], shape_lane[1], shape.rate[0], shape.rate[1], shape.size, SHAPE_QUEUE);
}

/* Follow the largest excess over rate x w of any window, as the running value less its lowest earlier value */
static void shape_events(test_t *t) {
  int64_t cycle = env_stimulus_cycle();
  int peers[MAX_ADAPTERS];
  if (cycle < 0) return;
  if (env.generate)
    for (int k = 0, n = peers_of_device(peers); k < n; k++)
      for (int p = 0; p < SHAPE_PORTS; p++)
        keep_queued(peers[k], shape_lane[p], 0, SHAPE_QUEUE, shape.size, shape.size);
  for (int p = 0; p < SHAPE_PORTS; p++) {
    double value = (double)env.lane_arrived[shape_lane[p]] - field_bytes(shape.rate[p]) * (double)cycle;
    if (cycle == 0 || value < shape.low[p]) {
      shape.low[p] = value;
      shape.low_cycle[p] = cycle;
    }
    if (value - shape.low[p] > shape.excess[p]) {
      shape.excess[p] = value - shape.low[p];
      shape.from[p] = shape.low_cycle[p];
      shape.to[p] = cycle;
    }
    shape.arrived[p] = env.lane_arrived[shape_lane[p]];
  }
  shape.cycles = cycle + 1;
  if (shape.cycles == SHAPE_TRAFFIC) end_traffic(t);
}

/* The bound is 40 credits plus one overdrawing packet per source, and one cell because a cell is counted
   whole when it enters its link */
static int shape_finish(test_t *t) {
  int failed = 0;
  int peers[MAX_ADAPTERS];
  int flows = peers_of_device(peers);
  double limit = (double)SHAPER_CREDITS * env.cfg.credit_size + (double)flows * shape.size + env.cfg.cell_size;
  if (shape.cycles < SHAPE_TRAFFIC) {
    tb_error("%s: traffic ran %lld cycles of %d", t->name, (long long)shape.cycles, SHAPE_TRAFFIC);
    return 1;
  }
  for (int p = 0; p < SHAPE_PORTS; p++) {
    double rate = field_bytes(shape.rate[p]);
    int ok = shape.excess[p] <= limit;
    printf("make top-test %s: port at lane %d (rate field %u, %.2f bytes per cycle), largest excess of arrivals over "
           "rate x w %.0f bytes in cycles %lld to %lld of the stimulus, limit %.0f bytes (40 credits, %d packets of %d "
           "bytes, one cell): %s\n",
           t->name, shape_lane[p], shape.rate[p], rate, shape.excess[p], (long long)shape.from[p],
           (long long)shape.to[p], limit, flows, shape.size, ok ? "met" : "missed");
    if (!ok) {
      tb_error("%s: %.0f bytes arrived for the port at lane %d in cycles %lld to %lld of the stimulus, %.0f above "
               "its rate times the window, limit %.0f",
               t->name, shape.excess[p] + rate * (double)(shape.to[p] - shape.from[p]), shape_lane[p],
               (long long)shape.from[p], (long long)shape.to[p], shape.excess[p], limit);
      failed = 1;
    }

    /* Check that the stimulus kept the port busy, so the bound was tested under load */
    double floor = 0.5 * rate * (double)shape.cycles;
    tb_note("%s: %llu bytes arrived for the port at lane %d over %lld cycles, %.0f at the rate", t->name,
            (unsigned long long)shape.arrived[p], shape_lane[p], (long long)shape.cycles, rate * (double)shape.cycles);
    if ((double)shape.arrived[p] < floor) {
      tb_error("%s: only %llu bytes arrived for the port at lane %d, so it was not loaded", t->name,
               (unsigned long long)shape.arrived[p], shape_lane[p]);
      failed = 1;
    }
  }
  return failed;
}

/* Two of four 100G ports shaped, with 512-byte credits, fed by four peers from the first cycle of the stimulus
   with packets of one size, which the bound needs */
static void ecs_shaper_startup(test_t *t) {
  t->adapters = 5;
  t->cell_size = 256;
  t->credit_size = 512;
  t->classes = 1;
  t->lossless = 0x1;
  t->breakout = 0x07;
  t->peer_breakout = 0x07;
  t->ports_per_peer = 4;
  t->min_size = 600;
  t->max_size = 1500;
  t->host_load = 0.0;
  t->peer_load = 0.0;
  t->loopback = 0.0;
  t->htx_ready = 1.0;
  t->link_ready = 1.0;
  t->skew = 100;
  t->traffic_cycles = GATE_CYCLES + SHAPE_TRAFFIC;
  t->config = shape_config;
  t->step = shape_events;
  t->finish = shape_finish;
}

/* Strict class of one port against a backlogged weighted class */
enum {
  STRICT_QUEUE = 20,
  STRICT_BURST = 40,
  STRICT_SIZE = 1024,
  STRICT_RATE = 200,
  STRICT_SETTLE = 4000,
  STRICT_LIMIT = 20000
};

static struct {
  int strict_class;
  int weighted_peer;
  int burst_peer;
  int state;
  uint64_t start;
  uint64_t cycles;
  uint64_t base;
  uint64_t weighted_base;
  uint64_t weighted;
} strict;

static void strict_config(test_t *t) {
  int peers[MAX_ADAPTERS];
  (void)t;
  memset(&strict, 0, sizeof strict);
  peers_of_device(peers);
  strict.weighted_peer = peers[0];
  strict.burst_peer = peers[1];
  strict.strict_class = (int)rng_below(&env.rng, 2);
  apb_write(REG_ECS_PORT_RATE, STRICT_RATE);
  apb_write(REG_ECS_FLOW_QUOTA, QUOTA_MOST);
  apb_write(REG_ECS_SCHED, ECS_SCHED_RESET | (1u << (8 + strict.strict_class)));
  tb_note("class %d strict at the port (rate field %d), class %d weighted", strict.strict_class, STRICT_RATE,
          1 - strict.strict_class);
}

static void strict_events(test_t *t) {
  int64_t cycle = env_stimulus_cycle();
  int c = strict.strict_class;
  if (cycle < 0) return;
  if (env.generate) keep_queued(strict.weighted_peer, 0, 1 - c, STRICT_QUEUE, 900, 1100);
  switch (strict.state) {
    case 0:
      /* Send one packet ahead, because reorder holds the first cell of a new source for the skew timeout */
      tb_note("one packet from adapter %d, so that reorder has rebased on it before the burst", strict.burst_peer);
      inject(strict.burst_peer, global_port(env.cfg.dut_id, 0), c, STRICT_SIZE);
      strict.state = 1;
      return;
    case 1:
      if (cycle < STRICT_SETTLE) return;
      if (htx_class_bytes(0, c) < STRICT_SIZE) {
        tb_error("%s: the packet before the burst was not delivered within %d cycles", t->name, STRICT_SETTLE);
        strict.state = 4;
        end_traffic(t);
        return;
      }
      strict.base = htx_class_bytes(0, c);
      strict.weighted_base = htx_class_bytes(0, 1 - c);
      strict.start = env.now;
      for (int k = 0; k < STRICT_BURST; k++) inject(strict.burst_peer, global_port(env.cfg.dut_id, 0), c, STRICT_SIZE);
      tb_note("burst of %d packets of %d bytes in class %d from adapter %d", STRICT_BURST, STRICT_SIZE, c,
              strict.burst_peer);
      strict.state = 2;
      return;
    case 2:
      if (htx_class_bytes(0, c) - strict.base >= (uint64_t)STRICT_BURST * STRICT_SIZE) {
        strict.cycles = env.now - strict.start;
        strict.weighted = htx_class_bytes(0, 1 - c) - strict.weighted_base;
        strict.state = 3;
        end_traffic(t);
      } else if (env.now - strict.start > STRICT_LIMIT) {
        strict.state = 4;
        end_traffic(t);
      }
      return;
    default:
      return;
  }
}

/* The burst is granted at the port rate once its flow status is in, so it takes its bytes over the rate plus
   one credit loop, and two credits at the rate for a weighted grant picked before the status arrived and the
   credit being spent */
static int strict_finish(test_t *t) {
  double rate = field_bytes(STRICT_RATE);
  double ideal = (double)STRICT_BURST * STRICT_SIZE / rate;
  double limit = ideal + loop_cycles(t) + 2.0 * env.cfg.credit_size / rate;
  if (strict.state != 3) {
    tb_error("%s: the burst of class %d was not delivered within %d cycles", t->name, strict.strict_class,
             STRICT_LIMIT);
    return 1;
  }
  int ok = strict.cycles <= limit;
  printf("make top-test %s: burst of %d x %d bytes in strict class %d delivered in %llu cycles, %.0f at the port "
         "rate, limit %.0f (one credit loop and two credits), weighted class %d delivered %llu bytes meanwhile: %s\n",
         t->name, STRICT_BURST, STRICT_SIZE, strict.strict_class, (unsigned long long)strict.cycles, ideal, limit,
         1 - strict.strict_class, (unsigned long long)strict.weighted, ok ? "met" : "missed");
  if (!ok)
    tb_error("%s: the strict class burst took %llu cycles, limit %.0f", t->name, (unsigned long long)strict.cycles,
             limit);
  return !ok;
}

static void ecs_strict_class(test_t *t) {
  t->adapters = 3;
  t->cell_size = 128;
  t->credit_size = 1024;
  t->classes = 2;
  t->lossless = 0x3;
  t->breakout = 0x00;
  t->peer_breakout = 0x00;
  t->ports_per_peer = 1;
  t->min_size = 900;
  t->max_size = 1100;
  t->host_load = 0.0;
  t->peer_load = 0.0;
  t->loopback = 0.0;
  t->htx_ready = 1.0;
  t->link_ready = 1.0;
  t->skew = 100;
  t->traffic_cycles = GATE_CYCLES + STRICT_SETTLE + STRICT_LIMIT + 1;
  t->config = strict_config;
  t->step = strict_events;
  t->finish = strict_finish;
}

/* Strict port against a backlogged port, where the global cell shaper binds */
enum {
  PORT_STRICT_LANE = 0,
  PORT_LOADED_LANE = 4,
  PORT_BURST = 1600,
  PORT_BACKLOG = 300,
  PORT_START = 1000,
  PORT_SETTLE = 4000,
  PORT_LIMIT = 30000,
  PORT_PEERS = 4
};

static struct {
  int state;
  uint64_t start;
  uint64_t base;
  uint64_t bytes;
  uint64_t mark;
  uint64_t cycles[2];
} sp;

/* Spread a burst over four peers, whose flows toward the strict port have not been granted before, so that
   no flow of it reaches ECS_FLOW_QUOTA in its opening */
static void port_burst(int first) {
  int peers[MAX_ADAPTERS];
  peers_of_device(peers);
  int port = global_port(env.cfg.dut_id, PORT_STRICT_LANE);
  sp.base = env.lane_arrived[PORT_STRICT_LANE];
  sp.bytes = 0;
  for (int k = 0; k < PORT_BURST; k++) {
    int length = rng_range(&env.rng, env.test->min_size, env.test->max_size);
    inject(peers[first + k % PORT_PEERS], port, 0, length);
    sp.bytes += (uint64_t)length;
  }
  sp.start = env.now;
}

static void strict_port_config(test_t *t) {
  (void)t;
  memset(&sp, 0, sizeof sp);
  apb_write(REG_ECS_OVERSPEED, OVERSPEED_DOUBLE);
  apb_write(REG_ECS_FLOW_QUOTA, QUOTA_MOST);
  apb_write(REG_ECS_SCHED, ECS_SCHED_RESET | (1u << PORT_STRICT_LANE));
}

static void strict_port_events(test_t *t) {
  int64_t cycle = env_stimulus_cycle();
  int peers[MAX_ADAPTERS];
  if (cycle < 0) return;
  if (env.generate && sp.state >= 2)
    for (int k = 0, n = peers_of_device(peers); k < n && k < PORT_PEERS; k++)
      keep_queued(peers[k], PORT_LOADED_LANE, 0, PORT_BACKLOG, t->min_size, t->max_size);
  int done = env.lane_arrived[PORT_STRICT_LANE] - sp.base >= sp.bytes;
  switch (sp.state) {
    case 0:
      if (cycle < PORT_START) return;
      tb_note("burst of %d packets toward the strict port at lane %d alone", PORT_BURST, PORT_STRICT_LANE);
      port_burst(PORT_PEERS);
      sp.state = 1;
      return;
    case 1:
    case 3:
      if (done) {
        sp.cycles[sp.state / 2] = env.now - sp.start;
        tb_note("burst arrived in %llu cycles", (unsigned long long)sp.cycles[sp.state / 2]);
        sp.mark = env.now;
        sp.state++;
        if (sp.state == 4) end_traffic(t);
      } else if (env.now - sp.start > PORT_LIMIT) {
        sp.state = 9;
        end_traffic(t);
      }
      return;
    case 2:
      if (env.now < sp.mark + PORT_SETTLE) return;
      tb_note("burst of %d packets toward the strict port at lane %d, the port at lane %d backlogged", PORT_BURST,
              PORT_STRICT_LANE, PORT_LOADED_LANE);
      port_burst(0);
      sp.state = 3;
      return;
    default:
      return;
  }
}

/* The strict port takes every grant while it has demand, so the backlogged port changes its burst only by the
   global shaper burst that the idle device had saved (128 cells and one credit), the grants of the other port
   already picked when the demand appears (taken as four credits of K = credit / 64 cells), and 5% for the
   packet sizes and plane latencies that differ between the two bursts */
static int strict_port_finish(test_t *t) {
  double cells_per_credit = env.cfg.credit_size / 64.0;
  if (sp.state != 4) {
    tb_error("%s: the bursts did not complete (state %d)", t->name, sp.state);
    return 1;
  }
  double limit = 1.05 * (double)sp.cycles[0] + GLOBAL_BURST_CELLS + 5.0 * cells_per_credit;
  int ok = (double)sp.cycles[1] <= limit;
  printf("make top-test %s: burst of %d one-cell packets toward the strict port arrived in %llu cycles alone and "
         "%llu cycles beside a backlogged port, limit %.0f: %s\n",
         t->name, PORT_BURST, (unsigned long long)sp.cycles[0], (unsigned long long)sp.cycles[1], limit,
         ok ? "met" : "missed");
  if (!ok)
    tb_error("%s: the strict port's burst took %llu cycles beside the backlogged port, %llu alone, limit %.0f",
             t->name, (unsigned long long)sp.cycles[1], (unsigned long long)sp.cycles[0], limit);
  return !ok;
}

static void two_ports_one_cell(test_t *t) {
  t->adapters = 5;
  t->cell_size = 128;
  t->credit_size = 1024;
  t->classes = 1;
  t->lossless = 0x1;
  t->breakout = 0x01;
  t->peer_breakout = 0x00;
  t->ports_per_peer = 1;
  t->min_size = 64;
  t->max_size = 120;
  t->host_load = 0.0;
  t->peer_load = 0.0;
  t->loopback = 0.0;
  t->htx_ready = 1.0;
  t->link_ready = 1.0;
  t->skew = 100;
}

static void ecs_strict_port(test_t *t) {
  two_ports_one_cell(t);
  t->adapters = 1 + 2 * PORT_PEERS;
  t->traffic_cycles = GATE_CYCLES + PORT_START + PORT_SETTLE + 2 * PORT_LIMIT;
  t->config = strict_port_config;
  t->step = strict_port_events;
  t->finish = strict_port_finish;
}

/* Shares of weighted deficit round robin over a window of backlogged traffic */
typedef struct {
  int count;
  unsigned quantum[MAX_ADAPTERS];
  uint64_t start[MAX_ADAPTERS];
  uint64_t bytes[MAX_ADAPTERS];
  int state;
  uint64_t mark;
  uint64_t cycles;
  uint32_t high_water;
} share_t;

static share_t share;

/* Deficit round robin in units of one credit C keeps every deficit within a range of C + q, and at each edge of
   the window a child may be one quantum ahead of the round, so over k rounds child i takes k q_i within
   C + 2 q_i and the total k Q within the sum of C + 2 q_j; the share error follows */
static int share_finish(test_t *t, const char *level, const char *child) {
  int failed = 0;
  double total = 0, quanta = 0, slack = 0;
  if (share.state != 2) {
    tb_error("%s: the share window did not complete", t->name);
    return 1;
  }
  for (int k = 0; k < share.count; k++) {
    total += (double)share.bytes[k];
    quanta += share.quantum[k];
    slack += env.cfg.credit_size + 2.0 * share.quantum[k];
  }
  if (total <= 0) {
    tb_error("%s: no credit granted in the window", t->name);
    return 1;
  }
  for (int k = 0; k < share.count; k++) {
    double seen = share.bytes[k] / total;
    double due = share.quantum[k] / quanta;
    double error = ((double)env.cfg.credit_size + 2.0 * share.quantum[k] + due * slack) / total;
    int ok = fabs(seen - due) <= error;
    printf("make top-test %s: %s %s %d (quantum %u) granted %llu bytes over %llu cycles, share %.4f against %.4f, "
           "error %.4f: %s\n",
           t->name, level, child, k, share.quantum[k], (unsigned long long)share.bytes[k],
           (unsigned long long)share.cycles, seen, due, error, ok ? "met" : "missed");
    if (!ok) {
      tb_error("%s: %s %s %d took a share of %.4f, %.4f due within %.4f", t->name, level, child, k, seen, due, error);
      failed = 1;
    }
  }
  return failed;
}

/* Source quanta q, 2q, 3q and 4q in one shaped output queue */
enum { SOURCE_QUANTUM = 593, SOURCE_QUEUE = 30, SOURCE_RATE = 375, SHARE_SETTLE = 4000, SHARE_WINDOW = 20000 };

static int source_peers[MAX_ADAPTERS];

static void source_config(test_t *t) {
  (void)t;
  memset(&share, 0, sizeof share);
  share.count = peers_of_device(source_peers);
  apb_write(REG_ECS_PORT_RATE, SOURCE_RATE);
  apb_write(REG_ECS_FLOW_QUOTA, QUOTA_MOST);
  for (int k = 0; k < share.count; k++) {
    share.quantum[k] = (unsigned)(k + 1) * SOURCE_QUANTUM;
    apb_write(REG_ECS_SOURCE + 4u * (unsigned)source_peers[k], share.quantum[k]);
    apb_read(REG_ECS_SOURCE + 4u * (unsigned)source_peers[k], share.quantum[k], 0x1ffffu, "ECS_SOURCE");
  }
}

static void source_events(test_t *t) {
  int64_t cycle = env_stimulus_cycle();
  if (cycle < 0) return;
  if (env.generate)
    for (int k = 0; k < share.count; k++) keep_queued(source_peers[k], 0, 0, SOURCE_QUEUE, t->min_size, t->max_size);
  if (share.state == 0 && cycle >= SHARE_SETTLE) {
    for (int k = 0; k < share.count; k++) share.start[k] = env.grant_source_bytes[source_peers[k]];
    share.mark = env.now;
    share.state = 1;
  } else if (share.state == 1 && env.now >= share.mark + SHARE_WINDOW) {
    for (int k = 0; k < share.count; k++) share.bytes[k] = env.grant_source_bytes[source_peers[k]] - share.start[k];
    share.cycles = env.now - share.mark;
    share.state = 2;
    end_traffic(t);
  }
}

static int source_finish(test_t *t) { return share_finish(t, "output queue", "source"); }

static void ecs_source_quanta(test_t *t) {
  t->adapters = 5;
  t->cell_size = 128;
  t->credit_size = 4096;
  t->classes = 1;
  t->lossless = 0x1;
  t->breakout = 0x00;
  t->peer_breakout = 0x00;
  t->ports_per_peer = 1;
  t->min_size = 500;
  t->max_size = 1500;
  t->host_load = 0.0;
  t->peer_load = 0.0;
  t->loopback = 0.0;
  t->htx_ready = 1.0;
  t->link_ready = 1.0;
  t->skew = 100;
  t->traffic_cycles = GATE_CYCLES + SHARE_SETTLE + SHARE_WINDOW + 1000;
  t->config = source_config;
  t->step = source_events;
  t->finish = source_finish;
}

/* Source quanta with 512-byte credits, where the backlog left after the window must also drain */
enum { SMALL_CREDIT = 512, DRAIN_POLL = 16 };

static struct {
  int state;
  uint64_t start;
  uint64_t cycles;
  uint64_t bytes;
  int packets;
  int left;
} drain;

static uint64_t drain_bytes;

/* Count a pending packet toward the device and add up its bytes */
static int toward_device(const packet_t *p) {
  if (p->dst_adapter != env.cfg.dut_id) return 0;
  drain_bytes += (uint64_t)p->length;
  return 1;
}

static int pending_toward_device(uint64_t *bytes) {
  drain_bytes = 0;
  int n = sb_pending_where(toward_device);
  if (bytes) *bytes = drain_bytes;
  return n;
}

/* End the drain once nothing toward the port is pending */
static void drain_poll(void) {
  drain.left = pending_toward_device(NULL);
  if (drain.left) return;
  drain.cycles = env.now - drain.start;
  drain.state = 2;
  tb_note("backlog drained in %llu cycles", (unsigned long long)drain.cycles);
}

static void source_drain_config(test_t *t) {
  memset(&drain, 0, sizeof drain);
  source_config(t);
}

static void source_drain_events(test_t *t) {
  if (share.state < 2) {
    source_events(t);
    if (share.state < 2) return;
  }
  switch (drain.state) {
    case 0:
      /* Take the backlog once the peers stop topping up */
      drain.packets = pending_toward_device(&drain.bytes);
      drain.start = env.now;
      drain.state = 1;
      tb_note("window over, %d packets of %llu bytes toward the port left to drain", drain.packets,
              (unsigned long long)drain.bytes);
      return;
    case 1:
      if ((env.now - drain.start) % DRAIN_POLL == 0) drain_poll();
      return;
    default:
      return;
  }
}

/* The port takes its rate while any source has demand, so the backlog drains in its bytes at the rate, plus one
   credit loop for the last grant and one credit per source that its last grant may leave unused */
static int source_drain_finish(test_t *t) {
  double rate = field_bytes(SOURCE_RATE);
  int failed = share_finish(t, "output queue", "source");
  if (drain.state == 0) {
    tb_error("%s: the share window did not end, so the drain was not checked", t->name);
    return 1;
  }
  if (drain.state == 1) drain_poll();
  double limit = (double)drain.bytes / rate + loop_cycles(t) + (double)share.count * env.cfg.credit_size / rate;
  if (drain.state != 2) {
    printf("make top-test %s: backlog of %d packets (%llu bytes) toward the port, %d still pending when the drain "
           "stopped, limit %.0f cycles: missed\n",
           t->name, drain.packets, (unsigned long long)drain.bytes, drain.left, limit);
    tb_error("%s: %d of %d packets toward the port were not delivered after the window, limit %.0f cycles", t->name,
             drain.left, drain.packets, limit);
    return 1;
  }
  int ok = (double)drain.cycles <= limit;
  printf("make top-test %s: backlog of %d packets (%llu bytes) toward the port drained in %llu cycles, limit %.0f "
         "(bytes at the rate, one credit loop, one credit per source): %s\n",
         t->name, drain.packets, (unsigned long long)drain.bytes, (unsigned long long)drain.cycles, limit,
         ok ? "met" : "missed");
  if (!ok)
    tb_error("%s: the backlog toward the port took %llu cycles to drain, limit %.0f", t->name,
             (unsigned long long)drain.cycles, limit);
  return failed | !ok;
}

static void ecs_source_quanta_512(test_t *t) {
  ecs_source_quanta(t);
  t->credit_size = SMALL_CREDIT;
  t->config = source_drain_config;
  t->step = source_drain_events;
  t->finish = source_drain_finish;
}

/* One backlogged source of a port shaped at 100 Gb/s, with a small quantum beside an idle source of the largest.
   Seeds 1, 2 and 3 (and on, in turn) give the backlogged source quanta 3, 7 and 62. */
enum { LONE_QUEUE = 30, LONE_IDLE_QUANTUM = 4095, LONE_SETTLE = 8000, LONE_WINDOW = 12000 };
static const unsigned lone_quanta[] = {3, 7, 62};

static struct {
  int active;
  int idle;
  unsigned quantum;
  int state;
  uint64_t mark;
  uint64_t start;
  uint64_t bytes;
  uint64_t cycles;
} lone;

static void lone_config(test_t *t) {
  int peers[MAX_ADAPTERS];
  (void)t;
  memset(&lone, 0, sizeof lone);
  peers_of_device(peers);
  lone.active = peers[0];
  lone.idle = peers[1];
  lone.quantum = lone_quanta[((env_seed() % 3) + 2) % 3];
  apb_write(REG_ECS_PORT_RATE, SOURCE_RATE);
  apb_write(REG_ECS_FLOW_QUOTA, QUOTA_MOST);
  apb_write(REG_ECS_SOURCE + 4u * (unsigned)lone.active, lone.quantum);
  apb_write(REG_ECS_SOURCE + 4u * (unsigned)lone.idle, LONE_IDLE_QUANTUM);
  apb_read(REG_ECS_SOURCE + 4u * (unsigned)lone.active, lone.quantum, 0x1ffffu, "ECS_SOURCE");
  apb_read(REG_ECS_SOURCE + 4u * (unsigned)lone.idle, LONE_IDLE_QUANTUM, 0x1ffffu, "ECS_SOURCE");
  tb_note("adapter %d keeps %d packets queued toward the port at lane 0 (rate field %d) with quantum %u, adapter %d "
          "sends nothing with quantum %d",
          lone.active, LONE_QUEUE, SOURCE_RATE, lone.quantum, lone.idle, LONE_IDLE_QUANTUM);
}

static void lone_events(test_t *t) {
  int64_t cycle = env_stimulus_cycle();
  if (cycle < 0) return;
  if (env.generate) keep_queued(lone.active, 0, 0, LONE_QUEUE, t->min_size, t->max_size);
  if (lone.state == 0 && cycle >= LONE_SETTLE) {
    lone.start = htx_class_bytes(0, 0);
    lone.mark = env.now;
    lone.state = 1;
  } else if (lone.state == 1 && env.now >= lone.mark + LONE_WINDOW) {
    lone.bytes = htx_class_bytes(0, 0) - lone.start;
    lone.cycles = env.now - lone.mark;
    lone.state = 2;
    end_traffic(t);
  }
}

/* A backlogged port takes its rate within the shaping bound of ECS_PORT_RATE (40 credits and one overdrawing packet
   per flow), and host transmit adds one packet at each window edge, as the cfg tests allow on both sides */
static int lone_finish(test_t *t) {
  double rate = field_bytes(SOURCE_RATE);
  int flows = (env.cfg.adapters - 1) * env.cfg.num_classes;
  double error = (double)SHAPER_CREDITS * env.cfg.credit_size + (double)(flows + 2) * t->max_size;
  if (lone.state != 2) {
    tb_error("%s: the window did not complete", t->name);
    return 1;
  }
  double expect = rate * (double)lone.cycles;
  double seen = (double)lone.bytes;
  int ok = fabs(seen - expect) <= error;
  printf("make top-test %s: lone source of quantum %u beside an idle source of quantum %d, port at lane 0 delivered "
         "%.2f bytes per cycle against %.2f (rate field %d), %.0f bytes against %.0f within %.0f, over %llu cycles: "
         "%s\n",
         t->name, lone.quantum, LONE_IDLE_QUANTUM, seen / (double)lone.cycles, rate, SOURCE_RATE, seen, expect, error,
         (unsigned long long)lone.cycles, ok ? "met" : "missed");
  if (!ok)
    tb_error("%s: the port delivered %.0f bytes over %llu cycles with source quantum %u, %.0f expected within %.0f",
             t->name, seen, (unsigned long long)lone.cycles, lone.quantum, expect, error);
  return !ok;
}

static void ecs_source_lone_quantum(test_t *t) {
  ecs_source_quanta(t);
  t->adapters = 3;
  t->breakout = 0x07;
  t->traffic_cycles = GATE_CYCLES + LONE_SETTLE + LONE_WINDOW + 1000;
  t->config = lone_config;
  t->step = lone_events;
  t->finish = lone_finish;
}

/* Window overrun with the runner's first cell below the target, beside a waiter of the same release group (sources
   0 to 15) whose head is due a few cycles later. The waiter's one packet and the runner's first window less one cell
   rebase their contexts and wait the skew timeout. The plane holds back the runner's next cell, so the cell after it
   overruns the window, and it is timed to arrive a planned number of cycles before the waiter's head is due. */
enum {
  OVERRUN_PAIRS = 7,
  OVERRUN_BACKGROUND = 14,
  OVERRUN_DEVICE = 15,
  OVERRUN_TIMEOUT = 0x1000,
  OVERRUN_SKEW = 100,
  OVERRUN_SPARE_CELLS = 8,
  OVERRUN_BACKGROUND_QUEUE = 2,
  OVERRUN_SETTLE = 300,
  OVERRUN_SECOND = 1000,
  OVERRUN_START_LIMIT = 4000,
  OVERRUN_ARRIVAL_LIMIT = 200,
  OVERRUN_LEAD = 16,
  OVERRUN_EPISODE_LIMIT = 8000,
  OVERRUN_OFFSETS = 7,
  OVERRUN_OFFSET_LOW = 1,
  OVERRUN_OFFSET_STEP = 3,
  OVERRUN_PARK_LIMIT = 256
};

enum { OV_START, OV_WAITER, OV_RUNNER, OV_FIRST, OV_HOLD, OV_OVERRUN, OV_DRAIN, OV_DONE };

typedef struct {
  int waiter;
  int runner;
  int offset;
  int reached;
  int waiter_waiting;
  int64_t measured;
  uint64_t overrun_at;
  uint64_t done_at;
  int stalled;
  int missed;
} overrun_run_t;

static struct {
  int state;
  int pair;
  int offset_start;
  unsigned first_seq;
  uint64_t due;
  uint64_t mark;
  int parking;
  int parked;
  int overrun_index;
  int seen;
  cell_t *park_cell[OVERRUN_PARK_LIMIT];
  int park_plane[OVERRUN_PARK_LIMIT];
  int park_side[OVERRUN_PARK_LIMIT];
  uint32_t occupancy;
  overrun_run_t runs[OVERRUN_PAIRS];
} ov;

static overrun_run_t *overrun_current(void) { return ov.state == OV_DONE ? NULL : &ov.runs[ov.pair]; }

/* Keep back the runner's cells from one window less one above its first cell */
static int overrun_park(int plane, int side, cell_t *c) {
  const overrun_run_t *e = overrun_current();
  if (!e || !ov.parking || c->h.type != CELL_UNICAST || (int)c->h.src_adapter != e->runner) return 0;
  unsigned offset = (c->h.seq - ov.first_seq) & SEQ_MASK;
  if (offset < (unsigned)WINDOW - 1 || offset >= 0x8000 || ov.parked == OVERRUN_PARK_LIMIT) return 0;
  if (offset == (unsigned)WINDOW) ov.overrun_index = ov.parked;
  ov.park_cell[ov.parked] = c;
  ov.park_plane[ov.parked] = plane;
  ov.park_side[ov.parked] = side;
  ov.parked++;
  return 1;
}

/* Let the kept cells go in the order they came, each to its own link */
static void overrun_unpark_all(void) {
  for (int k = 0; k < ov.parked; k++)
    if (ov.park_cell[k]) plane_unpark(ov.park_plane[k], ov.park_side[k], ov.park_cell[k], env.now, 0);
  ov.parked = 0;
  ov.parking = 0;
  ov.overrun_index = -1;
}

/* Note the runner's overrun and whether the waiter's head still waited at that moment */
static void overrun_seen(int src, int mc, unsigned seq, int below_target) {
  overrun_run_t *e = overrun_current();
  if (!e || ov.state != OV_OVERRUN || mc || src != e->runner || ov.seen) return;
  ero_view_t w;
  ero_model_view(e->waiter, 0, &w);
  ov.seen = 1;
  e->overrun_at = env.now;
  e->reached = below_target && seq == ((ov.first_seq + (unsigned)WINDOW) & SEQ_MASK);
  e->waiter_waiting = w.waiting && ov.due > env.now;
  e->measured = (int64_t)ov.due - (int64_t)env.now;
}

static int overrun_pair_source(const packet_t *p) {
  const overrun_run_t *e = overrun_current();
  return e && p->dst_adapter == env.cfg.dut_id && (p->src_adapter == e->waiter || p->src_adapter == e->runner);
}

static void overrun_config(test_t *t) {
  (void)t;
  memset(&ov, 0, sizeof ov);
  ov.overrun_index = -1;
  ov.offset_start = (int)rng_below(&env.rng, OVERRUN_OFFSETS);
  plane_park = overrun_park;
  ero_overrun_hook = overrun_seen;
  apb_write(REG_ECS_PORT_RATE, SOURCE_RATE);
  apb_write(REG_ECS_FLOW_QUOTA, QUOTA_MOST);
  for (int k = 0; k < OVERRUN_PAIRS; k++) {
    overrun_run_t *e = &ov.runs[k];
    e->waiter = 2 * k + (k & 1);
    e->runner = 2 * k + 1 - (k & 1);
    e->offset = OVERRUN_OFFSET_LOW + (ov.offset_start + k * OVERRUN_OFFSET_STEP) % OVERRUN_OFFSETS;
    apb_write(REG_ECS_SOURCE + 4u * (unsigned)e->waiter, SOURCE_QUANTUM);
    apb_write(REG_ECS_SOURCE + 4u * (unsigned)e->runner, 4u * SOURCE_QUANTUM);
  }
  apb_write(REG_ECS_SOURCE + 4u * OVERRUN_BACKGROUND, 2u * SOURCE_QUANTUM);
}

/* Give up on a pair whose stimulus could not be set up, and let its cells go */
static void overrun_miss(overrun_run_t *e, const char *why) {
  tb_error("pair %d (waiter %d, runner %d): %s", ov.pair, e->waiter, e->runner, why);
  e->missed = 1;
  overrun_unpark_all();
  ov.mark = env.now;
  ov.state = OV_DRAIN;
}

/* Queue packets of exactly the given cells for the runner, or of at least that many */
static void overrun_runner_packets(const test_t *t, int runner, int cells, int exact) {
  int port = global_port(env.cfg.dut_id, 0);
  int size = env.cfg.cell_size;
  while (cells > 0) {
    int length = rng_range(&env.rng, t->min_size, t->max_size);
    if (exact && cells * size <= t->max_size) {
      int shortest = (cells - 1) * size + 1;
      length = rng_range(&env.rng, shortest < MIN_PACKET ? MIN_PACKET : shortest, cells * size);
    }
    inject(runner, port, 0, length);
    cells -= (length + size - 1) / size;
  }
}

static int adapter_idle_toward(int src, int port) {
  const adapter_t *a = env.peer[src];
  const voq_t *v = a->voq[port * MAX_CLASSES];
  return !a->current && (!v || !v->packets);
}

/* Send the runner's cell one window up once it will reach the device the planned cycles before the waiter is due */
static void overrun_hold(const test_t *t, overrun_run_t *e) {
  ero_view_t w, r;
  uint64_t timeout = (uint64_t)env.cfg.skew_timeout;
  ero_model_view(e->waiter, 0, &w);
  ero_model_view(e->runner, 0, &r);
  if (!w.waiting) {
    overrun_miss(e, "the waiter's head left before the runner's overrun");
    return;
  }
  uint64_t aim = w.stamp + timeout - (uint64_t)e->offset;

  /* Queue the cells past the window once the first ones have left the runner */
  if (ov.state == OV_FIRST) {
    if (!adapter_idle_toward(e->runner, global_port(env.cfg.dut_id, 0)) || env.now + OVERRUN_SECOND < aim) return;
    overrun_runner_packets(t, e->runner, OVERRUN_SPARE_CELLS + 2, 0);
    ov.state = OV_HOLD;
    return;
  }
  if (ov.overrun_index < 0 || r.waiting != WINDOW - 1) {
    if (env.now > aim) overrun_miss(e, "the runner's first window of cells had not arrived by the planned overrun");
    return;
  }
  if (r.stamp + timeout <= aim + OVERRUN_ARRIVAL_LIMIT) {
    overrun_miss(e, "the runner's first cell would be due before the planned overrun");
    return;
  }

  /* Put it at the front of a link that is free by then, held until the cycle that makes it arrive on time */
  cell_t *c = ov.park_cell[ov.overrun_index];
  uint64_t beats = (uint64_t)c->beats + 1;
  if (env.now + OVERRUN_LEAD + beats < aim) return;
  int chosen = -1;
  int earliest = 0;
  for (int l = 0; l < NUM_LINKS; l++) {
    const dut_link_t *link = &env.link[l];
    const cell_t *control = env.plane[l / 2].out_ctrl[env.cfg.dut_id][l % 2].head;
    uint64_t free_at = env.now + (uint64_t)(link->rx_count - link->rx_pos);
    if (!link->lock || link->dut_xoff || link->reach_due || (control && control->ready <= aim)) continue;
    if (chosen < 0 || free_at < env.now + (uint64_t)earliest) {
      chosen = l;
      earliest = (int)(free_at - env.now);
    }
  }
  if (chosen < 0 || env.now + (uint64_t)earliest + beats > aim) {
    overrun_miss(e, "no link was free to bring the runner's cell one window up on time");
    return;
  }
  plane_unpark(chosen / 2, chosen % 2, c, aim - beats, 1);
  ov.park_cell[ov.overrun_index] = NULL;
  ov.due = w.stamp + timeout;
  ov.mark = env.now;
  ov.state = OV_OVERRUN;
}

static void overrun_events(test_t *t) {
  int64_t cycle = env_stimulus_cycle();
  int dut = env.cfg.dut_id;
  if (cycle < 0) return;
  if (env.generate && ov.state != OV_DONE)
    keep_queued(OVERRUN_BACKGROUND, 0, 0, OVERRUN_BACKGROUND_QUEUE, t->min_size, t->max_size);
  overrun_run_t *e = overrun_current();
  int port = global_port(dut, 0);
  switch (ov.state) {
    case OV_START:
      tb_note("pair %d: waiter %d starts, runner %d to overrun %d cycles before the waiter's head is due", ov.pair,
              e->waiter, e->runner, e->offset);
      inject(e->waiter, port, 0, rng_range(&env.rng, t->min_size, t->max_size));
      ov.mark = env.now;
      ov.state = OV_WAITER;
      return;
    case OV_WAITER:
      if (!adapter_idle_toward(e->waiter, port)) {
        if (env.now > ov.mark + OVERRUN_START_LIMIT) overrun_miss(e, "the waiter did not send its packet");
        return;
      }
      ov.mark = env.now;
      ov.state = OV_RUNNER;
      return;
    case OV_RUNNER:
      if (env.now < ov.mark + OVERRUN_SETTLE) return;
      ov.first_seq = env.peer[e->runner]->seq_to[dut];
      ov.parking = 1;
      ov.seen = 0;
      overrun_runner_packets(t, e->runner, WINDOW - 1, 1);
      tb_note("pair %d: runner %d queues %d cells from sequence number %u", ov.pair, e->runner, WINDOW - 1,
              ov.first_seq);
      ov.state = OV_FIRST;
      return;
    case OV_FIRST:
    case OV_HOLD:
      overrun_hold(t, e);
      return;
    case OV_OVERRUN:
      if (!ov.seen) {
        if (env.now > ov.mark + OVERRUN_ARRIVAL_LIMIT) overrun_miss(e, "the runner's cell one window up did not arrive");
        return;
      }
      tb_note("pair %d: runner %d overran with its first cell below the target, %lld cycles before the waiter's head "
              "is due", ov.pair, e->runner, (long long)e->measured);
      overrun_unpark_all();
      ov.state = OV_DRAIN;
      return;
    case OV_DRAIN:
      if (sb_pending_where(overrun_pair_source)) {
        if (env.now > (e->overrun_at ? e->overrun_at : ov.mark) + OVERRUN_EPISODE_LIMIT) {
          e->stalled = 1;
          tb_error("pair %d: %d packets of waiter %d and runner %d not delivered %d cycles after the overrun", ov.pair,
                   sb_pending_where(overrun_pair_source), e->waiter, e->runner, OVERRUN_EPISODE_LIMIT);
          ov.state = OV_DONE;
          end_traffic(t);
        }
        return;
      }
      e->done_at = env.now;
      if (++ov.pair < OVERRUN_PAIRS) {
        ov.state = OV_START;
        return;
      }
      ov.state = OV_DONE;
      end_traffic(t);
      return;
    default:
      return;
  }
}

static void overrun_read(test_t *t) {
  (void)t;
  apb_read_to(REG_EGR_OCCUPANCY, &ov.occupancy);
}

static int overrun_finish(test_t *t) {
  int failed = 0;
  int reached = 0;
  for (int k = 0; k < OVERRUN_PAIRS; k++) {
    const overrun_run_t *e = &ov.runs[k];
    int ok = e->reached && e->waiter_waiting && !e->stalled && !e->missed && e->done_at;
    if (!e->overrun_at) {
      printf("make top-test %s: pair %d, runner %d and waiter %d (planned %d cycles): not reached\n", t->name, k,
             e->runner, e->waiter, e->offset);
      failed = 1;
      continue;
    }
    printf("make top-test %s: pair %d, runner %d overran %s, waiter %d %s, head due %lld cycles after the overrun "
           "(planned %d), pair %s: %s\n",
           t->name, k, e->runner, e->reached ? "below the target" : "with no cell below the target", e->waiter,
           e->waiter_waiting ? "waiting on the timer" : "not waiting", (long long)e->measured, e->offset,
           e->done_at ? "drained" : "never drained", ok ? "met" : "missed");
    if (!e->reached) tb_error("pair %d: the runner's overrun found no waiting cell below the target", k);
    if (!e->waiter_waiting) tb_error("pair %d: the waiter's head was not waiting at the overrun", k);
    reached += ok;
    failed |= !ok;
  }
  printf("make top-test %s: %d of %d pairs released below the overrun target and drained, EGR_OCCUPANCY %u slots "
         "after the drain, expected 0\n",
         t->name, reached, OVERRUN_PAIRS, ov.occupancy & 0x3fff);
  if (ov.occupancy & 0x3fff) {
    tb_error("EGR_OCCUPANCY reads %u after every packet has drained, expected 0", ov.occupancy & 0x3fff);
    failed = 1;
  }
  return failed;
}

static void ero_overrun_release(test_t *t) {
  ecs_source_quanta(t);
  t->adapters = OVERRUN_DEVICE + 1;
  t->dut_id = OVERRUN_DEVICE;
  t->credit_size = SMALL_CREDIT;
  t->skew = OVERRUN_SKEW;
  t->skew_timeout = OVERRUN_TIMEOUT;
  t->traffic_cycles = GATE_CYCLES + OVERRUN_PAIRS * (OVERRUN_START_LIMIT + OVERRUN_TIMEOUT + OVERRUN_EPISODE_LIMIT);
  t->config = overrun_config;
  t->step = overrun_events;
  t->read = overrun_read;
  t->finish = overrun_finish;
}

/* Short bursts from every source of one release group (sources 0 to 15), with their heads made releasable in the
   same few cycles. The planes keep back every cell of a round and then send the later cells of all sources
   together, so the heads of the contexts fall due together. The first cell of each source is then lost, sent at
   once, held until a planned number of cycles before its context's head is due, or sent in order. */
enum {
  BURST_SOURCES = 16,
  BURST_DEVICE = 16,
  BURST_ROUNDS = 14,
  BURST_TIMEOUT = 1024,
  BURST_SKEW = 20,
  BURST_MOST_PACKETS = 4,
  BURST_MOST_CELLS = 1 + 2 * (BURST_MOST_PACKETS - 1),
  BURST_COLLECT_LIMIT = 20000,
  BURST_DRAIN_LIMIT = BURST_TIMEOUT + 8000,
  BURST_ROUND_LIMIT = BURST_COLLECT_LIMIT + BURST_DRAIN_LIMIT,
  BURST_TIMED_MARGIN = 16,
  BURST_TIMED_SPACING = 4,
  BURST_LEAD_CLOSE = 8,
  BURST_LEAD_FAR = 40,
  BURST_GAP = 300,
  BURST_TOGETHER = 8,
  BURST_TOGETHER_LEAST = 3,
  BURST_SOURCE_LATE = 0,
  BURST_IDLE_INTERVAL = 200
};

enum { ROLE_PLAIN, ROLE_EARLY, ROLE_TIMED, ROLE_LOST, ROLES };

enum { BR_START, BR_COLLECT, BR_WAIT, BR_DONE };

typedef struct {
  int active;
  int role;
  int cells;
  unsigned first_seq;
  cell_t *cell[BURST_MOST_CELLS];
  int lead;
  uint64_t due;
  int head_sent;
  uint64_t late_mark;
  uint64_t released_at;
  int released;
} burst_source_t;

static struct {
  int state;
  int round;
  uint64_t mark;
  int planned;
  int parked;
  int link_next;
  uint64_t link_reserved[MAX_LINKS];
  uint64_t aims[BURST_SOURCES];
  int aim_count;
  burst_source_t source[BURST_SOURCES];
  int roles[ROLES];
  int late_heads;
  int given_up;
  int late_source[BURST_SOURCES];
  int lead_low;
  int lead_high;
  int close_leads;
  int most_together;
  int failed_rounds;
  uint32_t occupancy;
  uint32_t events[BURST_SOURCES][4][2];
} br;

static int burst_port(void) { return global_port(env.cfg.dut_id, 0); }

/* Keep back every cell of the round toward the device */
static int burst_park(int plane, int side, cell_t *c) {
  (void)plane;
  (void)side;
  if (br.state != BR_COLLECT || c->h.type != CELL_UNICAST || c->h.src_adapter >= BURST_SOURCES) return 0;
  burst_source_t *s = &br.source[c->h.src_adapter];
  unsigned offset = (c->h.seq - s->first_seq) & SEQ_MASK;
  if (!s->active || offset >= (unsigned)s->cells || s->cell[offset]) return 0;
  s->cell[offset] = c;
  br.parked++;
  return 1;
}

/* Give up a kept cell as the plane would lose it, so the scoreboard expects its packet to be missing */
static void burst_lose(cell_t *c) {
  sb_allow_loss((int)c->h.src_adapter, (int)c->h.dst_adapter, (int)c->h.dst_lane, (int)c->h.tclass);
  env.lost_to_dut++;
  note_lost_to_dut(&c->h);
  cell_free(c);
}

static int burst_link_usable(int l) { return env.link[l].lock && !env.link[l].dut_xoff; }

/* Queue a kept cell at the back of the next usable link, so the cells spread over every link */
static void burst_send(cell_t *c) {
  for (int k = 0; k < NUM_LINKS; k++) {
    int l = (br.link_next + k) % NUM_LINKS;
    if (!burst_link_usable(l)) continue;
    plane_unpark(l / 2, l % 2, c, env.now, 0);
    br.link_next = (l + 1) % NUM_LINKS;
    return;
  }
  plane_unpark(0, 0, c, env.now, 0);
}

static void burst_start(const test_t *t) {
  int port = burst_port();
  int dut = env.cfg.dut_id;
  br.planned = 0;
  br.parked = 0;
  br.aim_count = 0;
  int counts[ROLES] = {0, 0, 0, 0};
  for (int k = 0; k < BURST_SOURCES; k++) {
    burst_source_t *s = &br.source[k];
    memset(s, 0, sizeof *s);
    s->active = br.round == 0 || rng_chance(&env.rng, 0.85);
    if (!s->active) continue;
    int draw = (int)rng_below(&env.rng, 100);
    s->role = br.round == 0 ? ROLE_PLAIN
              : draw < 30   ? ROLE_LOST
              : draw < 65   ? ROLE_TIMED
              : draw < 85   ? ROLE_EARLY
                            : ROLE_PLAIN;
    s->first_seq = env.peer[k]->seq_to[dut];
    s->late_mark = env.tally.source_events[k][BURST_SOURCE_LATE];

    /* Give the head a one-cell packet of its own and put one to three packets behind it */
    int packets = s->role == ROLE_PLAIN && br.round == 0 ? 1 : rng_range(&env.rng, 2, BURST_MOST_PACKETS);
    for (int p = 0; p < packets; p++) {
      int length = p == 0 ? rng_range(&env.rng, t->min_size, env.cfg.cell_size)
                          : rng_range(&env.rng, t->min_size, 2 * env.cfg.cell_size);
      inject(k, port, 0, length);
      s->cells += (length + env.cfg.cell_size - 1) / env.cfg.cell_size;
    }
    br.planned += s->cells;
    counts[s->role]++;
  }
  tb_note("round %d: %d cells from %d sources, heads %d in order, %d early, %d timed and %d lost", br.round, br.planned,
          counts[ROLE_PLAIN] + counts[ROLE_EARLY] + counts[ROLE_TIMED] + counts[ROLE_LOST], counts[ROLE_PLAIN],
          counts[ROLE_EARLY], counts[ROLE_TIMED], counts[ROLE_LOST]);
  for (int r = 0; r < ROLES; r++) br.roles[r] += counts[r];
  br.mark = env.now;
  br.state = BR_COLLECT;
}

/* Send the later cells of every source in turns of one cell each, then the heads that go at once */
static void burst_release_bodies(void) {
  int order[BURST_SOURCES];
  for (int k = 0; k < BURST_SOURCES; k++) order[k] = k;
  for (int k = BURST_SOURCES - 1; k > 0; k--) {
    int j = (int)rng_below(&env.rng, (uint32_t)k + 1);
    int swap = order[k];
    order[k] = order[j];
    order[j] = swap;
  }
  for (int index = 0; index < BURST_MOST_CELLS; index++)
    for (int k = 0; k < BURST_SOURCES; k++) {
      burst_source_t *s = &br.source[order[k]];
      if (!s->active) continue;
      if (index == 0 && s->role == ROLE_LOST) {
        burst_lose(s->cell[0]);
        s->cell[0] = NULL;
        s->head_sent = 1;
        continue;
      }
      if (index == 0 && s->role == ROLE_PLAIN) s->head_sent = 1;
      if (index == 0 && s->role != ROLE_PLAIN) continue;
      if (index < s->cells) burst_send(s->cell[index]);
    }
  for (int k = 0; k < BURST_SOURCES; k++) {
    burst_source_t *s = &br.source[order[k]];
    if (!s->active || s->role != ROLE_EARLY) continue;
    burst_send(s->cell[0]);
    s->head_sent = 1;
  }
}

static int burst_aim_taken(uint64_t aim) {
  for (int k = 0; k < br.aim_count; k++)
    if (aim + BURST_TIMED_SPACING > br.aims[k] && br.aims[k] + BURST_TIMED_SPACING > aim) return 1;
  return 0;
}

/* Put a held head at the front of a free link so its trailer arrives the planned cycles before its context is due */
static void burst_timed(burst_source_t *s, int src) {
  ero_view_t v;
  ero_model_view(src, 0, &v);
  unsigned body = (s->first_seq + 1) & SEQ_MASK;
  if (!s->due) {
    if (!v.waiting || v.lowest != body) return;
    s->due = v.stamp + (uint64_t)env.cfg.skew_timeout;
    s->lead = rng_chance(&env.rng, 0.6) ? rng_range(&env.rng, 1, BURST_LEAD_CLOSE)
                                         : rng_range(&env.rng, BURST_LEAD_CLOSE + 1, BURST_LEAD_FAR);
  }
  cell_t *c = s->cell[0];
  uint64_t beats = (uint64_t)c->beats + 1;
  uint64_t aim = s->due - (uint64_t)s->lead;
  if (env.now + BURST_TIMED_MARGIN + beats < aim) return;
  while (burst_aim_taken(aim)) aim--;

  /* Choose a link that is idle from the start of the cell to its trailer */
  int chosen = -1;
  for (int l = 0; l < NUM_LINKS && chosen < 0; l++) {
    const dut_link_t *link = &env.link[l];
    const plane_t *plane = &env.plane[l / 2];
    const cell_t *control = plane->out_ctrl[env.cfg.dut_id][l % 2].head;
    const cell_t *data = plane->out_data[env.cfg.dut_id][l % 2].head;
    uint64_t free_at = env.now + (uint64_t)(link->rx_count - link->rx_pos);
    if (free_at < br.link_reserved[l]) free_at = br.link_reserved[l];
    if (!burst_link_usable(l) || link->reach_due || (control && control->ready <= aim) || (data && data->ready <= aim))
      continue;

    /* Skip a link whose plane would send a reachability or idle cell first */
    if (plane->next_reach <= aim + 1 || link->rx_last_cell + BURST_IDLE_INTERVAL <= aim) continue;
    if (free_at + beats <= aim && aim >= env.now + beats) chosen = l;
  }
  s->cell[0] = NULL;
  s->head_sent = 1;

  /* Lose a head that no quiet link can bring on time, because an arrival near the deadline by another path could
     fall on either side of it */
  if (chosen < 0 || aim <= env.now + beats) {
    burst_lose(c);
    s->role = ROLE_LOST;
    br.roles[ROLE_TIMED]--;
    br.roles[ROLE_LOST]++;
    br.given_up++;
    tb_note("round %d: source %d loses its head, no link was quiet for the planned arrival", br.round, src);
    return;
  }
  plane_unpark(chosen / 2, chosen % 2, c, aim - beats, 1);
  br.link_reserved[chosen] = aim + 1;
  s->lead = (int)(s->due - aim);
  if (br.aim_count < BURST_SOURCES) br.aims[br.aim_count++] = aim;
}

/* Note the cycle in which the model's release point passes the head of a source */
static void burst_follow(burst_source_t *s, int src) {
  ero_view_t v;
  if (s->released || !s->head_sent) return;
  ero_model_view(src, 0, &v);
  unsigned passed = (v.release - s->first_seq) & SEQ_MASK;
  if (!v.synced || !passed || passed >= 0x8000) return;
  s->released = 1;
  s->released_at = env.now;
}

static int burst_group_packet(const packet_t *p) {
  return p->dst_adapter == env.cfg.dut_id && p->src_adapter < BURST_SOURCES;
}

/* Count the sources of the round whose heads became releasable within the same few cycles */
static void burst_round_figures(void) {
  int together = 0;
  for (int k = 0; k < BURST_SOURCES; k++) {
    const burst_source_t *s = &br.source[k];
    if (!s->active || !s->released) continue;
    int n = 0;
    for (int j = 0; j < BURST_SOURCES; j++) {
      const burst_source_t *o = &br.source[j];
      if (o->active && o->released && o->released_at >= s->released_at &&
          o->released_at < s->released_at + BURST_TOGETHER)
        n++;
    }
    if (n > together) together = n;
  }
  if (together > br.most_together) br.most_together = together;
  for (int k = 0; k < BURST_SOURCES; k++) {
    const burst_source_t *s = &br.source[k];
    if (!s->active || s->role != ROLE_TIMED) continue;
    if (s->lead < br.lead_low) br.lead_low = s->lead;
    if (s->lead > br.lead_high) br.lead_high = s->lead;
    if (s->lead <= BURST_LEAD_CLOSE) br.close_leads++;
  }
  tb_note("round %d: up to %d heads released within %d cycles, drained %llu cycles after the round started", br.round,
          together, BURST_TOGETHER, (unsigned long long)(env.now - br.mark));
}

static void burst_config(test_t *t) {
  (void)t;
  memset(&br, 0, sizeof br);
  br.lead_low = BURST_LEAD_FAR;
  plane_park = burst_park;
}

static void burst_events(test_t *t) {
  int64_t cycle = env_stimulus_cycle();
  if (cycle < 0) return;
  switch (br.state) {
    case BR_START:
      if (env.now < br.mark) return;
      burst_start(t);
      return;
    case BR_COLLECT:
      if (br.parked < br.planned) {
        if (env.now > br.mark + BURST_COLLECT_LIMIT) {
          tb_error("round %d: %d of %d cells reached the planes in %d cycles", br.round, br.parked, br.planned,
                   BURST_COLLECT_LIMIT);
          br.state = BR_DONE;
          end_traffic(t);
        }
        return;
      }
      memset(br.link_reserved, 0, sizeof br.link_reserved);
      burst_release_bodies();
      br.state = BR_WAIT;
      return;
    case BR_WAIT: {
      int waiting = 0;
      for (int k = 0; k < BURST_SOURCES; k++) {
        burst_source_t *s = &br.source[k];
        if (!s->active) continue;
        if (!s->head_sent && s->role == ROLE_TIMED) burst_timed(s, k);
        burst_follow(s, k);

        /* A head that the model finds late is dropped by the release rules, so its packet may be missing */
        if (s->head_sent && s->role == ROLE_TIMED && env.tally.source_events[k][BURST_SOURCE_LATE] > s->late_mark) {
          tb_note("round %d: the head of source %d arrived after its context was due (lead %d), dropped as late",
                  br.round, k, s->lead);
          sb_allow_loss(k, env.cfg.dut_id, 0, 0);
          s->late_mark = env.tally.source_events[k][BURST_SOURCE_LATE];
          br.late_source[k]++;
          br.late_heads++;
        }
        waiting += !s->head_sent || !s->released;
      }
      int pending = sb_pending_where(burst_group_packet);
      if (waiting || pending) {
        if (env.now > br.mark + BURST_ROUND_LIMIT) {
          tb_error("round %d: %d packets of the group not delivered and %d heads not released %d cycles after the "
                   "round started",
                   br.round, pending, waiting, BURST_ROUND_LIMIT);
          br.failed_rounds++;
          br.state = BR_DONE;
          end_traffic(t);
        }
        return;
      }
      burst_round_figures();
      if (++br.round < BURST_ROUNDS) {
        br.mark = env.now + rng_below(&env.rng, BURST_GAP);
        br.state = BR_START;
        return;
      }
      br.state = BR_DONE;
      end_traffic(t);
      return;
    }
    default:
      return;
  }
}

static void burst_read(test_t *t) {
  (void)t;
  apb_read_to(REG_EGR_OCCUPANCY, &br.occupancy);
  for (int a = 0; a < BURST_SOURCES; a++)
    for (int event = 0; event < 4; event++)
      for (int word = 0; word < 2; word++)
        apb_read_to(REG_SOURCE_STATS + 8u * (4u * (unsigned)a + (unsigned)event) + 4u * (unsigned)word,
                    &br.events[a][event][word]);
}

static int burst_expect(const char *name, uint64_t seen, uint64_t expect) {
  if (seen == expect) return 0;
  tb_error("%s reads %llu, the reorder model expects %llu", name, (unsigned long long)seen, (unsigned long long)expect);
  return 1;
}

/* A timed head that the model finds late reached the links within a few cycles of its deadline, where the wait of
   the earlier cells at egress admission decides the outcome. Taken in order, it is neither late nor skipped and its
   successor did not time out, so each such head may lower those three counts of its source by one. */
static int burst_finish(test_t *t) {
  static const char *const event_names[4] = {"late", "skipped", "timed out", "overrun"};
  int failed = br.round < BURST_ROUNDS || br.failed_rounds;
  uint64_t total[4] = {0, 0, 0, 0};
  uint64_t in_order = 0;
  ero_settle();

  /* Check the events of every source of the group */
  for (int a = 0; a < BURST_SOURCES; a++) {
    uint64_t seen[4];
    for (int event = 0; event < 4; event++) {
      seen[event] = (uint64_t)br.events[a][event][0] | ((uint64_t)br.events[a][event][1] << 32);
      total[event] += seen[event];
    }
    uint64_t late = env.tally.source_events[a][0];
    uint64_t taken = late >= seen[0] && late - seen[0] <= (uint64_t)br.late_source[a] ? late - seen[0] : 0;
    in_order += taken;
    for (int event = 0; event < 4; event++) {
      uint64_t expect = env.tally.source_events[a][event] - (event < 3 ? taken : 0);
      if (seen[event] == expect) continue;
      tb_error("reorder statistics of source %d: %s reads %llu, the model expects %llu", a, event_names[event],
               (unsigned long long)seen[event], (unsigned long long)expect);
      failed = 1;
    }
  }

  /* Check the global counts, which only the group moves */
  failed |= burst_expect("ERO_LATE", env_counter(CNT_ERO_LATE), (uint32_t)(env.tally.ero_late - in_order));
  failed |= burst_expect("ERO_SKIPPED", env_counter(CNT_ERO_SKIPPED), (uint32_t)(env.tally.ero_skipped - in_order));
  failed |= burst_expect("ERO_OVERRUNS", env_counter(CNT_ERO_OVERRUNS), (uint32_t)env.tally.ero_overruns);
  failed |= burst_expect("ERO_PACKET_DROPS", env_counter(CNT_ERO_PACKET_DROPS), 0);
  if (br.occupancy & 0x3fff) {
    tb_error("EGR_OCCUPANCY reads %u after every packet has drained, expected 0", br.occupancy & 0x3fff);
    failed = 1;
  }

  /* Fail a run whose stimulus never brought several heads due together */
  if (br.most_together < BURST_TOGETHER_LEAST || !br.close_leads) {
    tb_error("up to %d heads released within %d cycles and %d timed heads within %d cycles of their deadline, expected "
             "at least %d and 1",
             br.most_together, BURST_TOGETHER, br.close_leads, BURST_LEAD_CLOSE, BURST_TOGETHER_LEAST);
    failed = 1;
  }

  printf("make top-test %s: %d of %d rounds drained, heads %d in order, %d early, %d timed and %d lost (%d of them "
         "timed heads with no quiet link), timed leads %d to %d cycles (%d within %d), up to %d heads released within "
         "%d cycles\n",
         t->name, br.round, BURST_ROUNDS, br.roles[ROLE_PLAIN], br.roles[ROLE_EARLY], br.roles[ROLE_TIMED],
         br.roles[ROLE_LOST], br.given_up, br.lead_low, br.lead_high, br.close_leads, BURST_LEAD_CLOSE,
         br.most_together, BURST_TOGETHER);
  printf("make top-test %s: reorder events of sources 0 to 15: late %llu, skipped %llu, timed out %llu, overrun %llu, "
         "%d timed heads late by the model (%llu taken in order), EGR_OCCUPANCY %u: %s\n",
         t->name, (unsigned long long)total[0], (unsigned long long)total[1], (unsigned long long)total[2],
         (unsigned long long)total[3], br.late_heads, (unsigned long long)in_order, br.occupancy & 0x3fff,
         failed ? "failed" : "met");
  return failed;
}

static void ero_group_bursts(test_t *t) {
  ecs_source_quanta(t);
  t->adapters = BURST_DEVICE + 1;
  t->dut_id = BURST_DEVICE;
  t->credit_size = SMALL_CREDIT;
  t->lossless = 0;
  t->min_size = 64;
  t->max_size = 256;
  t->skew = BURST_SKEW;
  t->skew_timeout = BURST_TIMEOUT;
  t->traffic_cycles = GATE_CYCLES + BURST_ROUNDS * BURST_ROUND_LIMIT;
  t->config = burst_config;
  t->step = burst_events;
  t->read = burst_read;
  t->finish = burst_finish;
}

/* Port quanta 1:3 on two ports that together exceed the global cell shaper */
/* Egress occupancy runs high for the first few thousand cycles of traffic, so the window starts later */
enum { QUANTA_BACKLOG = 300, QUANTA_SETTLE = 10000 };
static const int quanta_lane[2] = {0, 4};
static const unsigned port_quanta[2] = {786, 2358};

static void port_quanta_config(test_t *t) {
  (void)t;
  memset(&share, 0, sizeof share);
  share.count = 2;
  apb_write(REG_ECS_OVERSPEED, OVERSPEED_DOUBLE);
  apb_write(REG_ECS_FLOW_QUOTA, QUOTA_MOST);
  apb_write(REG_ECS_QUEUE_THRESHOLD, QUEUE_THRESHOLD_RAISED);
  for (int k = 0; k < share.count; k++) {
    share.quantum[k] = port_quanta[k];
    uint32_t word = port_quanta[k] | ((unsigned)QUANTUM_RESET << 16);
    apb_write(REG_ECS_PORT_QUANTUM + 4u * (unsigned)(quanta_lane[k] / 2), word);
  }
}

static void port_quanta_events(test_t *t) {
  int64_t cycle = env_stimulus_cycle();
  int peers[MAX_ADAPTERS];
  if (cycle < 0) return;
  if (env.generate)
    for (int k = 0, n = peers_of_device(peers); k < n; k++)
      for (int p = 0; p < 2; p++) keep_queued(peers[k], quanta_lane[p], 0, QUANTA_BACKLOG, t->min_size, t->max_size);
  if (share.state == 0 && cycle >= QUANTA_SETTLE) {
    apb_write(REG_EGR_HIGH_WATER_ADDR, 0);
    for (int k = 0; k < share.count; k++) share.start[k] = env.grant_lane_bytes[quanta_lane[k]];
    share.mark = env.now;
    share.state = 1;
  } else if (share.state == 1 && env.now >= share.mark + SHARE_WINDOW) {
    for (int k = 0; k < share.count; k++) share.bytes[k] = env.grant_lane_bytes[quanta_lane[k]] - share.start[k];
    apb_read_to(REG_EGR_HIGH_WATER_ADDR, &share.high_water);
    share.cycles = env.now - share.mark;
    share.state = 2;
    end_traffic(t);
  }
}

/* Host transmit interleaves the two ports beat by beat and the one-beat packets load it fully, so check that no
   output queue reached ECS_QUEUE_THRESHOLD (raised to 4,096 slots), where buffer-aware throttling and not the
   port quanta would set the shares */
static int port_quanta_finish(test_t *t) {
  unsigned high = share.high_water & 0x3fffu;
  int failed = share_finish(t, "device", "port");
  tb_note("%s: egress occupancy peaked at %u slots in the window, output-queue threshold %u", t->name, high,
          QUEUE_THRESHOLD_RAISED);
  if (high >= QUEUE_THRESHOLD_RAISED) {
    tb_error("%s: egress occupancy reached %u slots, so throttling may have set the shares", t->name, high);
    failed = 1;
  }
  return failed;
}

static void ecs_port_quanta(test_t *t) {
  two_ports_one_cell(t);
  t->credit_size = 4096;
  t->traffic_cycles = GATE_CYCLES + QUANTA_SETTLE + SHARE_WINDOW + 1000;
  t->config = port_quanta_config;
  t->step = port_quanta_events;
  t->finish = port_quanta_finish;
}

/* Host transmit beat shares of backlogged ports, which must follow their lane counts */
/* One lane's share of the 440 cycles up to the end of the window is 55 beats, so 80 one-beat packets per lane, or
   four packets of 72 beats per port, leave every port backlogged through the window at its due share */
enum {
  LANE_SHARE_PACKETS = 4,
  LANE_SHARE_BEAT_QUEUE = 80,
  LANE_SHARE_POLL = 64,
  LANE_SHARE_FILL_LIMIT = 40000,
  LANE_SHARE_SKIP = 40,
  LANE_SHARE_WINDOW = 400,
  LANE_SHARE_ROUND = 8
};

enum { LS_QUEUE, LS_FILL, LS_OPEN, LS_DONE, LS_FAILED };

static struct {
  int state;
  int ports;
  int lane[NUM_LANES];
  int width[NUM_LANES];
  int queued[NUM_LANES];
  int total;
  int reading;
  uint32_t eoq_packets;
  uint64_t fill_start;
  uint64_t fill_cycles;
  uint64_t open;
  uint64_t progress[NUM_LANES];
  uint64_t early[NUM_LANES];
  uint64_t skipped[NUM_LANES];
  uint64_t beats[NUM_LANES];
  int waiting[NUM_LANES];
  int doubled;
} lane_share;

static int lane_share_lane;

static int toward_lane(const packet_t *p) {
  return !p->mc && p->dst_adapter == env.cfg.dut_id && p->dst_lane == lane_share_lane;
}

/* Bytes that host transmit has carried on one tdest, the packet in progress included, so every beat moves it */
static uint64_t htx_progress(int lane) {
  uint64_t bytes = env.monitor[lane].active ? (uint64_t)env.monitor[lane].length : 0;
  for (int c = 0; c < MAX_CLASSES; c++) bytes += env.host_stats[1][lane * MAX_CLASSES + c][1];
  return bytes;
}

static void lane_share_config(test_t *t) {
  unsigned breakout = t->breakout;
  memset(&lane_share, 0, sizeof lane_share);
  for (int lane = 0; lane < NUM_LANES; lane++) {
    if (port_first_lane(breakout, lane) != lane) continue;
    lane_share.lane[lane_share.ports] = lane;
    lane_share.width[lane_share.ports] = port_lane_count(breakout, lane);
    lane_share.ports++;
  }
  tb_note("%d ports under BREAKOUT %02x, %d-byte packets in %d-byte cells, htx_tready low until every packet is in "
          "an output queue",
          lane_share.ports, breakout, t->min_size, t->cell_size);
}

/* Queue the packets of every port, each from a host lane drawn at random */
static void lane_share_queue(const test_t *t) {
  int dut = env.cfg.dut_id;
  int rounds = 0;
  for (int k = 0; k < lane_share.ports; k++) {
    int lane = lane_share.lane[k];
    lane_share.queued[k] = t->min_size > HOST_BYTES ? LANE_SHARE_PACKETS : LANE_SHARE_BEAT_QUEUE * lane_share.width[k];
    if (lane_share.queued[k] > rounds) rounds = lane_share.queued[k];
    lane_share.total += lane_share.queued[k];
    tb_note("port at lane %d (%d lanes): %d packets of %d bytes", lane, lane_share.width[k], lane_share.queued[k],
            t->min_size);
  }
  for (int r = 0; r < rounds; r++)
    for (int k = 0; k < lane_share.ports; k++) {
      if (r >= lane_share.queued[k]) continue;
      int source = lane_share.lane[rng_below(&env.rng, (uint32_t)lane_share.ports)];
      host_send(source, sb_new_packet(dut, source, global_port(dut, lane_share.lane[k]), 0, t->min_size));
    }
}

/* Poll EOQ_PACKETS and raise htx_tready once every packet has been appended to its output queue */
static void lane_share_fill(test_t *t) {
  if (lane_share.reading) {
    if (!apb_idle()) return;
    lane_share.reading = 0;
    if (lane_share.eoq_packets > (uint32_t)lane_share.total) {
      tb_error("%s: EOQ_PACKETS reads %u, only %d packets were sent", t->name, lane_share.eoq_packets,
               lane_share.total);
      lane_share.state = LS_FAILED;
      end_traffic(t);
      return;
    }
    if (lane_share.eoq_packets == (uint32_t)lane_share.total) {
      lane_share.fill_cycles = env.now - lane_share.fill_start;
      lane_share.open = env.now + 1;
      lane_share.state = LS_OPEN;
      t->htx_ready = 1.0;
      tb_note("EOQ_PACKETS reads %u after %llu cycles, htx_tready high from cycle %llu", lane_share.eoq_packets,
              (unsigned long long)lane_share.fill_cycles, (unsigned long long)lane_share.open);
    }
    return;
  }
  if (env.now - lane_share.fill_start > LANE_SHARE_FILL_LIMIT) {
    tb_error("%s: EOQ_PACKETS reads %u of %d packets %d cycles after they were offered", t->name,
             lane_share.eoq_packets, lane_share.total, LANE_SHARE_FILL_LIMIT);
    lane_share.state = LS_FAILED;
    end_traffic(t);
    return;
  }
  if ((env.now - lane_share.fill_start) % LANE_SHARE_POLL == 0 && apb_idle()) {
    apb_read_to(REG_COUNTERS + 4u * CNT_EOQ_PACKETS, &lane_share.eoq_packets);
    lane_share.reading = 1;
  }
}

static void lane_share_events(test_t *t) {
  int64_t cycle = env_stimulus_cycle();
  if (cycle < 0) return;

  /* Find the tdest of this cycle's beat, if any */
  int beat = -1;
  for (int lane = 0; lane < NUM_LANES; lane++) {
    uint64_t progress = htx_progress(lane);
    if (progress == lane_share.progress[lane]) continue;
    lane_share.progress[lane] = progress;
    if (beat >= 0) lane_share.doubled++;
    beat = lane;
  }

  switch (lane_share.state) {
    case LS_QUEUE:
      lane_share_queue(t);
      lane_share.fill_start = env.now;
      lane_share.state = LS_FILL;
      return;
    case LS_FILL:
      if (beat >= 0) lane_share.early[beat]++;
      lane_share_fill(t);
      return;
    case LS_OPEN: {
      uint64_t offset = env.now - lane_share.open;
      if (beat >= 0 && offset < LANE_SHARE_SKIP) lane_share.skipped[beat]++;
      if (beat >= 0 && offset >= LANE_SHARE_SKIP) lane_share.beats[beat]++;
      if (offset + 1 < LANE_SHARE_SKIP + LANE_SHARE_WINDOW) return;

      /* Count what each port still holds after the last cycle of the window */
      for (int k = 0; k < lane_share.ports; k++) {
        lane_share_lane = lane_share.lane[k];
        lane_share.waiting[k] = sb_pending_where(toward_lane);
      }
      lane_share.state = LS_DONE;
      end_traffic(t);
      return;
    }
    default:
      return;
  }
}

/* A port of n lanes owns n of the eight beat slots of one round of the lane rotation. A window that starts and
   ends at an arbitrary phase of the rotation can hold up to n beats more or fewer than n/8 of its beats at each
   edge, at most 8 for a port of four lanes, so every share must lie within one round (8 beats) of n/8. With
   htx_tready high and every port holding queued packets, the shares add up to the whole bus, so every cycle of the
   window must carry a beat. */
static int lane_share_finish(test_t *t) {
  int failed = 0;
  uint64_t total = 0;
  if (lane_share.state != LS_DONE) {
    tb_error("%s: the window was not reached", t->name);
    return 1;
  }
  for (int lane = 0; lane < NUM_LANES; lane++) {
    total += lane_share.beats[lane];
    if (lane_share.early[lane]) {
      tb_error("%s: %llu beats left on tdest %d while htx_tready was low", t->name,
               (unsigned long long)lane_share.early[lane], lane);
      failed = 1;
    }
  }
  if (lane_share.doubled) {
    tb_error("%s: host transmit moved two tdests in one cycle %d times", t->name, lane_share.doubled);
    failed = 1;
  }
  double tolerance = (double)LANE_SHARE_ROUND / LANE_SHARE_WINDOW;
  for (int k = 0; k < lane_share.ports; k++) {
    int lane = lane_share.lane[k];
    double due = lane_share.width[k] / (double)NUM_LANES;
    double seen = total ? (double)lane_share.beats[lane] / (double)total : 0.0;
    int ok = total && fabs(seen - due) <= tolerance;
    printf("make top-test %s: port at lane %d (%d lanes) carried %llu of %llu beats in cycles %d to %d after "
           "htx_tready rose (%llu before), share %.3f against %.3f within %.3f: %s\n",
           t->name, lane, lane_share.width[k], (unsigned long long)lane_share.beats[lane], (unsigned long long)total,
           LANE_SHARE_SKIP, LANE_SHARE_SKIP + LANE_SHARE_WINDOW - 1, (unsigned long long)lane_share.skipped[lane],
           seen, due, tolerance, ok ? "met" : "missed");
    if (!ok) {
      tb_error("%s: the port at lane %d took a share of %.3f of the host transmit beats, %.3f due within %.3f",
               t->name, lane, seen, due, tolerance);
      failed = 1;
    }
    tb_note("%s: port at lane %d still held %d of its %d packets after the window", t->name, lane,
            lane_share.waiting[k], lane_share.queued[k]);
    if (!lane_share.waiting[k]) {
      tb_error("%s: the port at lane %d ran out of packets inside the window, so it was not backlogged throughout",
               t->name, lane);
      failed = 1;
    }
  }
  for (int lane = 0; lane < NUM_LANES; lane++)
    if (port_first_lane(t->breakout, lane) != lane && lane_share.beats[lane]) {
      tb_error("%s: %llu beats on tdest %d, which is not the first lane of a port", t->name,
               (unsigned long long)lane_share.beats[lane], lane);
      failed = 1;
    }
  int full = total == LANE_SHARE_WINDOW;
  printf("make top-test %s: host transmit carried %llu beats in the %d cycles of the window, %d required: %s\n",
         t->name, (unsigned long long)total, LANE_SHARE_WINDOW, LANE_SHARE_WINDOW, full ? "met" : "missed");
  if (!full) {
    tb_error("%s: host transmit left %lld cycles of the window without a beat", t->name,
             (long long)LANE_SHARE_WINDOW - (long long)total);
    failed = 1;
  }
  return failed;
}

static void lane_shares(test_t *t, int cell_size, unsigned breakout, int length) {
  t->adapters = 2;
  t->cell_size = cell_size;
  t->credit_size = 1024;
  t->classes = 2;
  t->lossless = 0x3;
  t->breakout = breakout;
  t->peer_breakout = 0x00;
  t->ports_per_peer = 1;
  t->min_size = length;
  t->max_size = length;
  t->host_load = 0.0;
  t->peer_load = 0.0;
  t->loopback = 0.0;
  t->htx_ready = 0.0;
  t->link_ready = 1.0;
  t->skew = 100;
  t->traffic_cycles = GATE_CYCLES + LANE_SHARE_FILL_LIMIT + LANE_SHARE_SKIP + LANE_SHARE_WINDOW + 1000;
  t->config = lane_share_config;
  t->step = lane_share_events;
  t->finish = lane_share_finish;
}

/* One 200G port and two 100G ports (BREAKOUT 0x05), or one 200G, one 100G and two 50G ports (0x45) */
enum { THREE_PORTS = 0x05, FOUR_PORTS = 0x45 };

static void htx_lane_shares(test_t *t) { lane_shares(t, 128, THREE_PORTS, MAX_PACKET); }
static void htx_lane_shares_four_ports(test_t *t) { lane_shares(t, 128, FOUR_PORTS, MAX_PACKET); }
static void htx_lane_shares_cell192(test_t *t) { lane_shares(t, 192, THREE_PORTS, MAX_PACKET); }
static void htx_lane_shares_cell192_four_ports(test_t *t) { lane_shares(t, 192, FOUR_PORTS, MAX_PACKET); }
static void htx_lane_shares_cell256(test_t *t) { lane_shares(t, 256, THREE_PORTS, MAX_PACKET); }
static void htx_lane_shares_cell256_four_ports(test_t *t) { lane_shares(t, 256, FOUR_PORTS, MAX_PACKET); }
static void htx_lane_shares_one_beat(test_t *t) { lane_shares(t, 128, THREE_PORTS, MIN_PACKET); }
static void htx_lane_shares_one_beat_four_ports(test_t *t) { lane_shares(t, 128, FOUR_PORTS, MIN_PACKET); }
static void htx_lane_shares_one_beat_cell256(test_t *t) { lane_shares(t, 256, THREE_PORTS, MIN_PACKET); }

/* Test table */
static test_t egress_tests[] = {
    {.name = "tput_one_beat_seven_peers", .setup = tput_one_beat_seven_peers},
    {.name = "ecs_shaper_startup", .setup = ecs_shaper_startup},
    {.name = "ecs_strict_class", .setup = ecs_strict_class},
    {.name = "ecs_strict_port", .setup = ecs_strict_port},
    {.name = "ecs_source_quanta", .setup = ecs_source_quanta},
    {.name = "ecs_source_quanta_512", .setup = ecs_source_quanta_512},
    {.name = "ecs_source_lone_quantum", .setup = ecs_source_lone_quantum},
    {.name = "ecs_port_quanta", .setup = ecs_port_quanta},
    {.name = "ero_overrun_release", .setup = ero_overrun_release},
    {.name = "ero_group_bursts", .setup = ero_group_bursts},
    {.name = "htx_lane_shares", .setup = htx_lane_shares},
    {.name = "htx_lane_shares_four_ports", .setup = htx_lane_shares_four_ports},
    {.name = "htx_lane_shares_cell192", .setup = htx_lane_shares_cell192},
    {.name = "htx_lane_shares_cell192_four_ports", .setup = htx_lane_shares_cell192_four_ports},
    {.name = "htx_lane_shares_cell256", .setup = htx_lane_shares_cell256},
    {.name = "htx_lane_shares_cell256_four_ports", .setup = htx_lane_shares_cell256_four_ports},
    {.name = "htx_lane_shares_one_beat", .setup = htx_lane_shares_one_beat},
    {.name = "htx_lane_shares_one_beat_four_ports", .setup = htx_lane_shares_one_beat_four_ports},
    {.name = "htx_lane_shares_one_beat_cell256", .setup = htx_lane_shares_one_beat_cell256},
};

test_t *egress_test_find(const char *name) {
  for (size_t i = 0; i < sizeof egress_tests / sizeof egress_tests[0]; i++)
    if (!strcmp(egress_tests[i].name, name)) return &egress_tests[i];
  return NULL;
}

void egress_test_list(void) {
  for (size_t i = 0; i < sizeof egress_tests / sizeof egress_tests[0]; i++) printf("  %s\n", egress_tests[i].name);
}
