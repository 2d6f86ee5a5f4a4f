/* Ingress scheduling, lane group, flow status and link tests */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bvx_env.h"

enum {
  REG_ING_CLASS_WEIGHT = 0x0034,
  QUANTUM_BYTES = 16384,
  BIG_VCA_LIMIT = 0x100000,
  PAUSE_XOFF = 300,
  PAUSE_XON = 200,
  FAST_GRANTS = 16
};

/* Credit far ahead of every queue, so only the links and the ingress choice set the shares */
static void deep_credit(void) {
  env.cfg.balance_limit = BIG_VCA_LIMIT;
  apb_write(REG_VCA_LIMIT, BIG_VCA_LIMIT);
  apb_read(REG_VCA_LIMIT, BIG_VCA_LIMIT, 0x1fffff, "VCA_LIMIT");
}

static uint32_t ing_sched_word(unsigned strict, unsigned uc, unsigned mc, unsigned burst) {
  return (strict & 0xffu) | ((uc & 0xffu) << 8) | ((mc & 0xffu) << 16) | ((burst & 0xffu) << 24);
}

/* Share of one part of the bytes that the device sent to the links over a window */
typedef struct {
  uint64_t start;
  uint64_t cycles;
  uint64_t part[MAX_CLASSES];
  uint64_t kind[2];
  int closed;
} share_t;

static void share_open(share_t *w) {
  memset(w, 0, sizeof *w);
  w->start = env.now;
  memcpy(w->part, env.class_cell_bytes[0], sizeof w->part);
  w->kind[0] = env.cell_bytes[0];
  w->kind[1] = env.cell_bytes[1];
}

static void share_close(share_t *w) {
  w->cycles = env.now - w->start;
  for (int c = 0; c < MAX_CLASSES; c++) w->part[c] = env.class_cell_bytes[0][c] - w->part[c];
  w->kind[0] = env.cell_bytes[0] - w->kind[0];
  w->kind[1] = env.cell_bytes[1] - w->kind[1];
  w->closed = 1;
}

static int share_report(const test_t *t, const char *name, double seen, double low, double high) {
  int ok = seen >= low && seen <= high;
  printf("make top-test %s: %s share %.4f, allowed %.4f to %.4f: %s\n", t->name, name, seen, low, high,
         ok ? "met" : "missed");
  if (!ok) tb_error("%s share %.4f outside %.4f to %.4f", name, seen, low, high);
  return !ok;
}

/* Strict class, then weighted classes, with one VOQ per class */
enum {
  STRICT_CLASS = 1,
  STRICT_SETTLE = 3000,
  STRICT_WINDOW = 16000,
  STRICT_GAP = 3000,
  STRICT_QUEUE = 6,
  WEIGHT_LOW = 1,
  WEIGHT_HIGH = 4
};

/* Class 1 may lose a service only while it has no packet or credit, which deep credit and a backlog rule out */
static const double strict_least = 0.95;

static struct {
  int state;
  uint64_t mark;
  unsigned burst;
  share_t window[2];
} sc;

/* Keep every host lane backlogged, one class per lane so that pause of one class holds up no other */
static void backlog_lanes(unsigned lanes, int (*class_of)(int lane), int queue) {
  int dut = env.cfg.dut_id;
  int peer = dut == 0 ? 1 : 0;
  int port = global_port(peer, 0);
  for (int lane = 0; lane < NUM_LANES; lane++) {
    if (!((lanes >> lane) & 1) || env.host[lane].count >= queue) continue;
    int length = rng_range(&env.rng, env.test->min_size, env.test->max_size);
    host_send(lane, sb_new_packet(dut, lane, port, class_of(lane), length));
  }
}

static int class_by_parity(int lane) { return lane & 1; }

static void strict_config(test_t *t) {
  (void)t;
  memset(&sc, 0, sizeof sc);
  sc.burst = (unsigned)rng_range(&env.rng, 1, 32);
  deep_credit();
  apb_write(REG_ING_XOFF, PAUSE_XOFF | (PAUSE_XON << 16));
  apb_write(REG_ING_CLASS_WEIGHT, 0x0101u);
  apb_write(REG_ING_SCHED, ing_sched_word(1u << STRICT_CLASS, 1, 1, sc.burst));
  apb_read(REG_ING_SCHED, ing_sched_word(1u << STRICT_CLASS, 1, 1, sc.burst), 0xffffffff, "ING_SCHED");
  tb_note("class %d strict, burst %u, both classes toward one port of one peer", STRICT_CLASS, sc.burst);
}

static void strict_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  if (cycle < 0) return;
  if (env.generate) backlog_lanes(0xff, class_by_parity, STRICT_QUEUE);
  if (sc.state == 0 && cycle >= STRICT_SETTLE) {
    share_open(&sc.window[0]);
    sc.mark = env.now;
    sc.state = 1;
  } else if (sc.state == 1 && env.now >= sc.mark + STRICT_WINDOW) {
    share_close(&sc.window[0]);
    tb_note("no strict class, class weights %d:%d", WEIGHT_LOW, WEIGHT_HIGH);
    apb_write(REG_ING_CLASS_WEIGHT, (unsigned)WEIGHT_LOW | ((unsigned)WEIGHT_HIGH << 8));
    apb_write(REG_ING_SCHED, ing_sched_word(0, 1, 1, sc.burst));
    sc.mark = env.now;
    sc.state = 2;
  } else if (sc.state == 2 && env.now >= sc.mark + STRICT_GAP) {
    share_open(&sc.window[1]);
    sc.mark = env.now;
    sc.state = 3;
  } else if (sc.state == 3 && env.now >= sc.mark + STRICT_WINDOW) {
    share_close(&sc.window[1]);
    t->traffic_cycles = (int)cycle + 1;
    sc.state = 4;
  }
}

static int strict_finish(test_t *t) {
  int failed = 0;
  if (sc.state != 4) {
    tb_error("the strict and weighted windows did not complete (state %d)", sc.state);
    return 1;
  }
  for (int k = 0; k < 2; k++) {
    const share_t *w = &sc.window[k];
    uint64_t total = w->part[0] + w->part[1];
    tb_note("window %d over %llu cycles: class 0 %llu bytes, class 1 %llu bytes, %.1f Gb/s in all", k,
            (unsigned long long)w->cycles, (unsigned long long)w->part[0], (unsigned long long)w->part[1],
            gbps(total, w->cycles));
    if (!total) {
      tb_error("window %d carried no unicast", k);
      failed = 1;
    }
  }
  if (failed) return 1;
  const share_t *s = &sc.window[0];
  failed |= share_report(t, "strict class 1", (double)s->part[1] / (double)(s->part[0] + s->part[1]), strict_least,
                         1.0);

  /* A deficit round robin keeps each weight unit within one quantum and one packet of its due */
  const share_t *w = &sc.window[1];
  double total = (double)(w->part[0] + w->part[1]);
  double due = (double)WEIGHT_HIGH / (WEIGHT_LOW + WEIGHT_HIGH);
  double error = (double)(QUANTUM_BYTES + t->max_size) * (WEIGHT_LOW + WEIGHT_HIGH) / total;
  failed |= share_report(t, "weighted class 1", (double)w->part[1] / total, due - error, due + error);
  return failed;
}

static void ingress_common(test_t *t) {
  t->adapters = 2;
  t->dut_id = 0;
  t->cell_size = 128;
  t->credit_size = 4096;
  t->breakout = 0x7f;
  t->peer_breakout = 0x00;
  t->ports_per_peer = 1;
  t->host_load = 0.0;
  t->peer_load = 0.0;
  t->loopback = 0.0;
  t->htx_ready = 1.0;
  t->link_ready = 1.0;
  t->grant_scale = FAST_GRANTS;
  t->traffic_cycles = 60000;
  t->drain_cycles = 20000;
}

static void ing_strict_class(test_t *t) {
  ingress_common(t);
  t->classes = 2;
  t->lossless = 0x3;
  t->min_size = 1024;
  t->max_size = 2048;
  t->pause_allowed = 1;
  t->config = strict_config;
  t->step = strict_events;
  t->finish = strict_finish;
}

/* Unicast on lanes 0 to 3 and multicast on lanes 4 to 7 toward one peer, split 1:1 and then 3:1 */
enum { SPLIT_GROUP = 1, SPLIT_HELD = 24, SPLIT_SETTLE = 3000, SPLIT_WINDOW = 12000, SPLIT_GAP = 3000 };

static const int split_weights[2][2] = {{1, 1}, {3, 1}};

static struct {
  int state;
  uint64_t mark;
  uint64_t made[2];
  share_t window[2];
} sp;

static void split_config(test_t *t) {
  (void)t;
  int peer = env.cfg.dut_id == 0 ? 1 : 0;
  group_t *g = &env.cfg.group[SPLIT_GROUP];
  memset(&sp, 0, sizeof sp);
  memset(g, 0, sizeof *g);
  g->adapters[peer / 32] = 1u << (peer % 32);
  g->lanes[peer] = (uint8_t)group_lanes(-1, peer);
  env.group_list[0] = SPLIT_GROUP;
  env.group_count = 1;
  deep_credit();
  apb_read(REG_ING_SCHED, ing_sched_word(0, 1, 1, 16), 0xffffffff, "ING_SCHED at reset");
}

/* Keep each kind at its number of packets taken and not yet sent, counting the last cells on the links */
static void split_generate(void) {
  int dut = env.cfg.dut_id;
  int peer = dut == 0 ? 1 : 0;
  for (int kind = 0; kind < 2; kind++)
    while (sp.made[kind] - env.tally.packets[kind] < SPLIT_HELD) {
      int lane = 4 * kind + (int)rng_below(&env.rng, 4);
      int length = rng_range(&env.rng, env.test->min_size, env.test->max_size);
      packet_t *p = kind ? sb_new_mc_packet(dut, lane, SPLIT_GROUP, 0, length)
                         : sb_new_packet(dut, lane, global_port(peer, 0), 0, length);
      host_send(lane, p);
      sp.made[kind]++;
    }
}

/* Hold the traffic until every link reads as in service, as software would, since flow status sent before then
   finds no link toward the peer and waits for the refresh */
static void split_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  int64_t stimulus = env_stimulus_cycle();
  if (stimulus < 0) return;
  if (env.generate) split_generate();
  if (sp.state == 0 && stimulus >= SPLIT_SETTLE) {
    share_open(&sp.window[0]);
    sp.mark = env.now;
    sp.state = 1;
  } else if (sp.state == 1 && env.now >= sp.mark + SPLIT_WINDOW) {
    share_close(&sp.window[0]);
    tb_note("unicast to multicast weights %d:%d", split_weights[1][0], split_weights[1][1]);
    apb_write(REG_ING_SCHED, ing_sched_word(0, (unsigned)split_weights[1][0], (unsigned)split_weights[1][1], 16));
    env.cfg.uc_weight = split_weights[1][0];
    env.cfg.mc_weight = split_weights[1][1];
    sp.mark = env.now;
    sp.state = 2;
  } else if (sp.state == 2 && env.now >= sp.mark + SPLIT_GAP) {
    share_open(&sp.window[1]);
    sp.mark = env.now;
    sp.state = 3;
  } else if (sp.state == 3 && env.now >= sp.mark + SPLIT_WINDOW) {
    share_close(&sp.window[1]);
    t->traffic_cycles = (int)cycle + 1;
    sp.state = 4;
  }
}

static int split_finish(test_t *t) {
  int failed = 0;
  if (sp.state != 4) {
    tb_error("the split windows did not complete (state %d)", sp.state);
    return 1;
  }
  for (int k = 0; k < 2; k++) {
    const share_t *w = &sp.window[k];
    double total = (double)(w->kind[0] + w->kind[1]);
    int uc = split_weights[k][0];
    int mc = split_weights[k][1];
    char name[64];
    tb_note("window %d over %llu cycles: unicast %llu bytes, multicast %llu bytes", k, (unsigned long long)w->cycles,
            (unsigned long long)w->kind[0], (unsigned long long)w->kind[1]);
    if (!total) {
      tb_error("window %d carried no data", k);
      failed = 1;
      continue;
    }

    /* Within one quantum and one packet per weight unit over the window */
    double due = (double)uc / (uc + mc);
    double error = (double)(QUANTUM_BYTES + t->max_size) * (uc + mc) / total;
    snprintf(name, sizeof name, "unicast at %d:%d", uc, mc);
    failed |= share_report(t, name, (double)w->kind[0] / total, due - error, due + error);
  }
  return failed;
}

static void ing_split_uc_mc(test_t *t) {
  ingress_common(t);
  t->classes = 1;
  t->lossless = 0x0;
  t->min_size = 1024;
  t->max_size = 2048;
  t->groups = 0;
  t->config = split_config;
  t->step = split_events;
  t->finish = split_finish;
}

/* Lane group taken out with packets toward it still in the fabric, then split anew */
enum {
  GROUP_STOP_AT = 3000,
  GROUP_HOLD = 3000,
  GROUP_RUN = 10000,
  GROUP_MARKED = 4096,
  GROUP_POLL = 256,
  GROUP_POLL_LIMIT = 10000,
  LANE_BUSY_ADDRESS = 0x00E4
};

/* A port may still start a packet 9 unstalled cycles after the write that clears its first lane; the
   test allows 64 cycles, and none of the group's lanes may start one again until the new first lanes
   have been set for 2 cycles */
enum { GROUP_START_LATE = 64, GROUP_START_AGAIN = 2 };

static struct {
  int state;
  unsigned lanes;
  unsigned new_split;
  unsigned new_first;
  uint64_t mark;
  uint64_t cleared_at;
  int marked;
  const packet_t *toward[GROUP_MARKED];
  uint64_t received_at_change;
  uint64_t delivered_at_change;
  uint32_t occupancy;
  uint32_t busy;
  int busy_polls;
  int busy_clear;
  int busy_refused;
  uint64_t next_poll;
  uint64_t clear_access;
  uint64_t set_access;
  uint64_t starts_at_clear[NUM_LANES];
  int quiet_checked;
  int late_starts;
} lg;

/* Packets that a lane of the device has started toward its host */
static uint64_t lane_starts(int lane) {
  uint64_t n = env.monitor[lane].active ? 1 : 0;
  for (int c = 0; c < MAX_CLASSES; c++) n += env.host_stats[1][lane * MAX_CLASSES + c][0];
  return n;
}

static void group_cleared(uint32_t value, int slverr, uint64_t access) {
  (void)value;
  (void)slverr;
  lg.clear_access = access;
}

static void group_set(uint32_t value, int slverr, uint64_t access) {
  (void)value;
  (void)slverr;
  lg.set_access = access;
}

static void group_busy_seen(uint32_t value, int slverr, uint64_t access) {
  (void)access;
  lg.busy_polls++;
  if (slverr) lg.busy_refused++;
  else if (!(value & lg.lanes)) lg.busy_clear = 1;
}

/* No lane of the group starts a packet from the allowance after the clear until the new first lanes are set */
static void group_starts_check(void) {
  if (!lg.clear_access || env.now < lg.clear_access + GROUP_START_LATE) return;
  if (lg.set_access && env.now >= lg.set_access + GROUP_START_AGAIN) return;
  if (!lg.quiet_checked) {
    lg.quiet_checked = 1;
    for (int lane = 0; lane < NUM_LANES; lane++) lg.starts_at_clear[lane] = lane_starts(lane);
    return;
  }
  for (int lane = 0; lane < NUM_LANES; lane++) {
    if (!((lg.lanes >> lane) & 1) || lane_starts(lane) == lg.starts_at_clear[lane]) continue;
    if (lg.late_starts++ < 5)
      tb_error("host transmit started a packet on lane %d in cycle %llu, %llu cycles after its first lane was cleared",
               lane, (unsigned long long)env.now, (unsigned long long)(env.now - lg.clear_access));
    lg.starts_at_clear[lane] = lane_starts(lane);
  }
}

static int toward_group(const packet_t *p) {
  if (p->mc || p->dst_adapter != env.cfg.dut_id || p->dst_lane < 0 || !((lg.lanes >> p->dst_lane) & 1)) return 0;
  if (lg.marked < GROUP_MARKED) lg.toward[lg.marked++] = p;
  return 1;
}

/* Every source of the group has stopped once the host lanes are empty and no peer holds a packet for it */
static int group_sources_empty(void) {
  int dut = env.cfg.dut_id;
  for (int lane = 0; lane < NUM_LANES; lane++)
    if (((lg.lanes >> lane) & 1) && env.host[lane].head) return 0;
  for (int lane = 0; lane < NUM_LANES; lane++) {
    if (!((lg.lanes >> lane) & 1)) continue;
    int port = global_port(dut, lane);
    for (int a = 0; a < env.cfg.adapters && port >= 0; a++) {
      adapter_t *peer = env.peer[a];
      if (!peer || a == dut) continue;
      if (peer->current && peer->current->dst_adapter == dut && ((lg.lanes >> peer->current->dst_lane) & 1)) return 0;
      for (int c = 0; c < MAX_CLASSES; c++) {
        voq_t *v = peer->voq[port * MAX_CLASSES + c];
        if (v && v->head) return 0;
      }
    }
  }
  return 1;
}

static void group_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  config_t *c = &env.cfg;
  int dut = c->dut_id;
  if (cycle < 0) return;
  group_starts_check();
  if (lg.state == 0 && cycle == GROUP_STOP_AT) {
    tb_note("host and peers stop sending on and toward lanes %02x", lg.lanes);
    env.quiet_lanes = lg.lanes;
    lg.state = 1;
  } else if (lg.state == 1 && group_sources_empty()) {
    int in_flight = sb_pending_where(toward_group);
    lg.marked = 0;
    sb_mark_optional(toward_group);
    tb_note("lanes %02x cleared in LANE_ENABLE with %d packets toward them in the fabric and the egress", lg.lanes,
            in_flight);
    apb_write(REG_BREAKOUT, c->breakout[dut] | ((c->lane_enable[dut] & ~lg.lanes) << 8));
    apb_then(group_cleared);
    lg.cleared_at = env.now;
    lg.next_poll = env.now + (uint64_t)c->skew_timeout + GROUP_HOLD;
    lg.state = 2;
  } else if (lg.state == 2 && !lg.busy_clear && env.now >= lg.next_poll &&
             env.now < lg.cleared_at + (uint64_t)c->skew_timeout + GROUP_HOLD + GROUP_POLL_LIMIT) {
    apb_read_to(LANE_BUSY_ADDRESS, &lg.busy);
    apb_then(group_busy_seen);
    lg.next_poll = env.now + GROUP_POLL;
  } else if (lg.state == 2 && env.now >= lg.next_poll) {
    if (!lg.busy_clear)
      tb_error("EGR_LANE_BUSY did not read zero for lanes %02x in %d polls (%d refused), last %02x", lg.lanes,
               lg.busy_polls, lg.busy_refused, lg.busy & 0xff);
    else
      tb_note("EGR_LANE_BUSY reads zero for lanes %02x after %d polls", lg.lanes, lg.busy_polls);
    unsigned others = c->lane_enable[dut] & ~lg.lanes;
    tb_note("lanes %02x split anew: BREAKOUT %02x, first lanes %02x", lg.lanes, lg.new_split, lg.new_first);
    apb_write(REG_BREAKOUT, lg.new_split | (others << 8));
    for (int lane = 0; lane < NUM_LANES; lane++) {
      int port = global_port(dut, lane);
      if (!((lg.lanes >> lane) & 1) || ((lg.new_first >> lane) & 1) || port < 0) continue;
      apb_write(REG_PORT_MAP + 4u * (unsigned)port, 0);
      c->port_map[port].valid = 0;
    }
    apb_write(REG_BREAKOUT, lg.new_split | ((others | lg.new_first) << 8));
    apb_then(group_set);
    lg.state = 3;
  } else if (lg.state == 3 && apb_idle()) {
    c->breakout[dut] = lg.new_split;
    c->lane_enable[dut] = (c->lane_enable[dut] & ~lg.lanes) | lg.new_first;
    env.quiet_lanes = 0;
    lg.received_at_change = 0;
    lg.delivered_at_change = 0;
    for (int lane = 0; lane < NUM_LANES; lane++)
      if ((lg.new_first >> lane) & 1) {
        lg.received_at_change += env.lane_received[lane];
        lg.delivered_at_change += env.lane_delivered[lane];
      }
    lg.mark = env.now;
    lg.state = 4;
  } else if (lg.state == 4 && env.now >= lg.mark + GROUP_RUN) {
    t->traffic_cycles = (int)cycle + 1;
    lg.state = 5;
  }
}

static void group_read(test_t *t) {
  (void)t;
  apb_read_to(REG_EGR_OCCUPANCY, &lg.occupancy);
}

static int group_finish(test_t *t) {
  int failed = 0;
  (void)t;
  if (lg.state != 5) {
    tb_error("the lane group sequence did not complete (state %d)", lg.state);
    return 1;
  }
  int delivered = 0, pending = 0, lost = 0;
  for (int k = 0; k < lg.marked; k++) {
    int state = lg.toward[k]->state;
    if (state == PKT_DELIVERED) delivered++;
    else if (state == PKT_PENDING) pending++;
    else lost++;
  }
  uint64_t received = 0, sent = 0;
  for (int lane = 0; lane < NUM_LANES; lane++)
    if ((lg.new_first >> lane) & 1) {
      received += env.lane_received[lane];
      sent += env.lane_delivered[lane];
    }
  received -= lg.received_at_change;
  sent -= lg.delivered_at_change;
  tb_note("%d packets were toward lanes %02x when they were cleared: %d delivered, %d never delivered, %d overtaken",
          lg.marked, lg.lanes, delivered, pending, lost);
  tb_note("after the split the new ports took %llu host packets and sent %llu to the host", (unsigned long long)received,
          (unsigned long long)sent);
  printf("make top-test %s: EGR_OCCUPANCY %u slots after the drain, expected 0\n", t->name, lg.occupancy);
  if (lg.occupancy & 0x3fff) {
    tb_error("EGR_OCCUPANCY reads %u after every packet has drained, expected 0", lg.occupancy & 0x3fff);
    failed = 1;
  }
  if (!received || !sent) {
    tb_error("the new ports at lanes %02x carried no traffic after the split", lg.new_first);
    failed = 1;
  }

  /* Report the drops here, and compare them with the model's count among the counter checks */
  printf("make top-test %s: EPS_DROPS %u, %d packets toward the cleared lanes not delivered\n", t->name,
         env_counter(CNT_EPS_DROPS), pending + lost);
  if (lg.late_starts) failed = 1;
  return failed;
}

static void group_config(test_t *t) {
  (void)t;
  int high = rng_chance(&env.rng, 0.5);
  int one_port = rng_chance(&env.rng, 0.5);
  unsigned split = env.cfg.breakout[env.cfg.dut_id];
  lg.lanes = high ? 0xf0u : 0x0fu;
  if (!high) {
    lg.new_split = one_port ? split & ~0x1au : split & ~0x18u;
    lg.new_first = one_port ? 0x01u : 0x05u;
  } else {
    lg.new_split = one_port ? split & ~0x64u : split & ~0x60u;
    lg.new_first = one_port ? 0x10u : 0x50u;
  }
  tb_note("lane group %02x will become %s", lg.lanes, one_port ? "one 200G port" : "two 100G ports");
}

static void cfg_lane_group_drain(test_t *t) {
  t->adapters = 3;
  t->cell_size = 128;
  t->credit_size = 1024;
  t->classes = 2;
  t->lossless = 0x3;
  t->breakout = 0x7f;
  t->peer_breakout = 0x7f;
  t->ports_per_peer = 8;
  t->min_size = 64;
  t->max_size = 1500;
  t->host_load = 0.8;
  t->peer_load = 0.8;
  t->loopback = 0.0;
  t->htx_ready = 0.6;
  t->link_ready = 1.0;
  t->base_latency = 300;
  t->skew = 400;
  t->traffic_cycles = 60000;
  t->drain_cycles = 8000;
  memset(&lg, 0, sizeof lg);
  t->config = group_config;
  t->step = group_events;
  t->read = group_read;
  t->finish = group_finish;
}

/* Sent totals of flow status against the packets whose last cell left the device */
enum { STATUS_DELAY = 256, SENT_HISTORY = 8192, STATUS_TRAFFIC = 16000, STATUS_QUEUE = 6, STATUS_LEAST = 20 };

static struct {
  int port;
  uint64_t sent;
  uint64_t history_time[SENT_HISTORY];
  uint64_t history_sent[SENT_HISTORY];
  int history_head;
  int history_count;
  uint64_t checked;
  uint64_t short_count;
  uint64_t worst_short;
  uint64_t worst_at;
  uint32_t frozen_value;
  uint64_t frozen_since;
  uint64_t frozen_longest;
} vs;

/* Sent bytes of the packets whose last cell ended at or before a cycle */
static uint64_t sent_before(uint64_t cycle) {
  uint64_t sent = 0;
  for (int k = 0; k < vs.history_count; k++) {
    int i = (vs.history_head - 1 - k + SENT_HISTORY) % SENT_HISTORY;
    if (vs.history_time[i] <= cycle) {
      sent = vs.history_sent[i];
      break;
    }
  }
  return sent;
}

static void status_check(const message_t *m) {
  uint64_t due = sent_before(env.now - STATUS_DELAY);
  uint32_t seen = m->total[2] & TOTAL_MASK;
  uint32_t due_total = (uint32_t)due & TOTAL_MASK;
  vs.checked++;
  if (seen != vs.frozen_value) {
    vs.frozen_value = seen;
    vs.frozen_since = env.now;
  } else if (env.now - vs.frozen_since > vs.frozen_longest) {
    vs.frozen_longest = env.now - vs.frozen_since;
  }
  if (!total_ahead(due_total, seen)) return;
  uint64_t shortfall = total_sub(due_total, seen);
  vs.short_count++;
  if (shortfall > vs.worst_short) {
    vs.worst_short = shortfall;
    vs.worst_at = env.now;
  }
  if (vs.short_count <= 5)
    tb_error("flow status of port %d in cycle %llu carries sent %u bytes, %llu short of the %llu bytes whose last "
             "cell left %d cycles or more before",
             vs.port, (unsigned long long)env.now, seen, (unsigned long long)shortfall, (unsigned long long)due,
             STATUS_DELAY);
}

static void status_cell(int l, const cell_t *c) {
  (void)l;
  if (c->h.type == CELL_UNICAST && c->h.last && (int)c->h.dst_port == vs.port && c->h.tclass == 0) {
    vs.sent += (uint64_t)c->h.cell_index * (uint64_t)env.cfg.cell_size + c->h.length;
    int i = vs.history_head;
    vs.history_time[i] = env.now;
    vs.history_sent[i] = vs.sent;
    vs.history_head = (i + 1) % SENT_HISTORY;
    if (vs.history_count < SENT_HISTORY) vs.history_count++;
    return;
  }
  if (c->h.type != CELL_CONTROL) return;
  for (int b = 0; b < c->beats; b++) {
    message_t m;
    message_unpack(bytes_to_beat(c->payload + 16 * b), &m);
    if (m.type == MSG_STATUS && (int)m.port == vs.port && m.tclass == 0) status_check(&m);
  }
}

static int class_zero(int lane) {
  (void)lane;
  return 0;
}

static void status_config(test_t *t) {
  (void)t;
  int peer = env.cfg.dut_id == 0 ? 1 : 0;
  memset(&vs, 0, sizeof vs);
  vs.port = global_port(peer, 0);
  deep_credit();
  apb_write(REG_ING_XOFF, PAUSE_XOFF | (PAUSE_XON << 16));
  dut_cell_hook = status_cell;
}

static void status_events(test_t *t) {
  (void)t;
  if (env_traffic_cycle() >= 0 && env.generate) backlog_lanes(0x7f, class_zero, STATUS_QUEUE);
}

static int status_finish(test_t *t) {
  printf("make top-test %s: %llu flow status messages checked, %llu short of the sent bytes due, worst %llu bytes in "
         "cycle %llu, longest unchanged sent total %llu cycles, %llu bytes sent\n",
         t->name, (unsigned long long)vs.checked, (unsigned long long)vs.short_count,
         (unsigned long long)vs.worst_short, (unsigned long long)vs.worst_at, (unsigned long long)vs.frozen_longest,
         (unsigned long long)vs.sent);
  if (vs.checked < STATUS_LEAST) {
    tb_error("only %llu flow status messages of the queue were seen, at least %d expected",
             (unsigned long long)vs.checked, STATUS_LEAST);
    return 1;
  }
  return vs.short_count != 0;
}

static void vca_sent_total(test_t *t) {
  ingress_common(t);
  t->classes = 1;
  t->lossless = 0x1;
  t->min_size = 64;
  t->max_size = 128;
  t->pause_allowed = 1;
  t->traffic_cycles = STATUS_TRAFFIC;
  t->config = status_config;
  t->step = status_events;
  t->finish = status_finish;
}

/* Plane xoff that arrives while the PCS holds link_tx_ready low */
enum { STALL_GAP_LOW = 100, STALL_GAP_HIGH = 300, STALL_LEAST = 30, STALL_LAST = 2000 };

static struct {
  int state;
  int link;
  uint64_t start;
  uint64_t xoff_at;
  uint64_t end;
  uint64_t release;
  uint64_t next;
  int errors_before;
  int stalls;
  int with_xoff;
  int violated;
  uint64_t data_before;
  uint64_t data_after;
} xs;

static void stall_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  if (cycle < 0) return;
  dut_link_t *link = &env.link[xs.link];
  switch (xs.state) {
    case 0: {
      if (cycle + STALL_LAST >= t->traffic_cycles || env.now < xs.next) break;
      int length = rng_range(&env.rng, 30, 150);
      xs.link = (int)rng_below(&env.rng, (uint32_t)NUM_LINKS);
      link = &env.link[xs.link];
      xs.start = env.now;
      xs.end = env.now + (uint64_t)length;
      xs.xoff_at = env.now + (uint64_t)rng_range(&env.rng, 2, length - 16);
      xs.errors_before = env.errors;
      xs.data_before = link->data_out;
      link->ready_prob = 0.0;
      xs.state = 1;
      break;
    }
    case 1:
      if (env.now == xs.xoff_at) plane_xoff_forced |= 1u << xs.link;
      if (env.now < xs.end) break;
      link->ready_prob = t->link_ready;
      xs.release = env.now + (uint64_t)rng_range(&env.rng, 20, 200);
      if (link->plane_xoff && link->plane_xoff_time >= xs.start && link->plane_xoff_time < xs.end) xs.with_xoff++;
      xs.state = 2;
      break;
    case 2:
      if (env.now < xs.release) break;
      plane_xoff_forced &= ~(1u << xs.link);
      xs.stalls++;
      if (env.errors > xs.errors_before) xs.violated++;
      xs.data_after += link->data_out - xs.data_before;
      xs.next = env.now + (uint64_t)rng_range(&env.rng, STALL_GAP_LOW, STALL_GAP_HIGH);
      xs.state = 0;
      break;
    default:
      break;
  }
}

static int stall_finish(test_t *t) {
  int failed = 0;
  printf("make top-test %s: %d stalls, %d with the plane's xoff header inside the stall, %d with a data cell started "
         "late, %llu data cells on the stalled links: %s\n",
         t->name, xs.stalls, xs.with_xoff, xs.violated, (unsigned long long)xs.data_after,
         xs.violated ? "missed" : "met");
  if (xs.with_xoff < STALL_LEAST) {
    tb_error("only %d stalls had the plane's xoff header inside them, at least %d expected", xs.with_xoff,
             STALL_LEAST);
    failed = 1;
  }
  if (xs.violated) failed = 1;
  return failed;
}

static void lnk_xoff_stall(test_t *t) {
  t->adapters = 3;
  t->cell_size = 128;
  t->credit_size = 2048;
  t->classes = 2;
  t->lossless = 0x0;
  t->breakout = 0x07;
  t->peer_breakout = 0x07;
  t->min_size = 256;
  t->max_size = 1500;
  t->host_load = 1.6;
  t->peer_load = 0.2;
  t->loopback = 0.0;
  t->htx_ready = 1.0;
  t->link_ready = 1.0;
  t->traffic_cycles = 40000;
  memset(&xs, 0, sizeof xs);
  plane_xoff_forced = 0;
  t->step = stall_events;
  t->finish = stall_finish;
}

/* Dispatcher under random load, scheduler rewrites under traffic and link disturbances */
enum {
  STRESS_TRAFFIC = 40000,
  STRESS_WRITE_LOW = 200,
  STRESS_WRITE_HIGH = 2000,
  STRESS_STALL_LOW = 30,
  STRESS_STALL_HIGH = 150,
  STRESS_GAP_LOW = 100,
  STRESS_GAP_HIGH = 1500,
  STRESS_PULSE_LOW = 20,
  STRESS_PULSE_HIGH = 200,
  STRESS_QUIET = 1000,
  REG_ECS_SCHED = 0x006C,
  REG_ECS_PORT_QUANTUM = 0x0070,
  REG_ECS_CLASS_QUANTUM = 0x0080,
  REG_ECS_SOURCE = 0x0400
};

/* Raw capacity of the links toward 400 Gb/s, to which the env scales host and peer loads */
#define LINK_CAPACITY (16.0 * BEAT_BYTES * 533e6 * 8.0 / 400e9)

static struct {
  uint64_t next_write;
  uint64_t next_stall;
  uint64_t next_pulse;
  uint64_t stall_end;
  uint64_t pulse_end;
  int stall_link;
  int pulse_link;
  uint64_t quiet_from[MAX_LINKS];
  int writes;
  int stalls;
  int pulses;
} st;

static int draw_between(int low, int high) { return rng_range(&env.rng, low, high); }

/* Draw a legal lane split: pairs split only below a split half */
static unsigned draw_breakout(void) {
  unsigned b = 0;
  if (!rng_chance(&env.rng, 0.8)) return 0;
  b |= 1;
  if (rng_chance(&env.rng, 0.6)) b |= 2;
  if (rng_chance(&env.rng, 0.6)) b |= 4;
  for (int pair = 0; pair < 4; pair++)
    if (((b >> (pair < 2 ? 1 : 2)) & 1) && rng_chance(&env.rng, 0.5)) b |= 8u << pair;
  return b;
}

static uint32_t draw_bytes(int low) {
  uint32_t v = 0;
  for (int k = 0; k < 4; k++) v |= (uint32_t)draw_between(low, 255) << (8 * k);
  return v;
}

static uint32_t draw_quanta(void) {
  return (uint32_t)draw_between(64, 4095) | ((uint32_t)draw_between(64, 4095) << 16);
}

/* Rewrite one scheduling register of the ingress or the credit scheduler */
static void rewrite_scheduler(void) {
  int r = (int)rng_below(&env.rng, 4);
  switch (rng_below(&env.rng, 6)) {
    case 0: {
      uint32_t value = ing_sched_word(rng_below(&env.rng, 256), (unsigned)draw_between(1, 255),
                                      (unsigned)draw_between(1, 255), (unsigned)draw_between(1, 255));
      tb_note("stress: ING_SCHED = %08x", value);
      apb_write(REG_ING_SCHED, value);
      break;
    }
    case 1: {
      uint32_t value = draw_bytes(1);
      tb_note("stress: ING_CLASS_WEIGHT%d = %08x", r & 1, value);
      apb_write(REG_ING_CLASS_WEIGHT + 4u * (unsigned)(r & 1), value);
      break;
    }
    case 2: {
      uint32_t value =
          rng_below(&env.rng, 256) | (rng_below(&env.rng, 256) << 8) | ((uint32_t)draw_between(64, 4095) << 16);
      tb_note("stress: ECS_SCHED = %08x", value);
      apb_write(REG_ECS_SCHED, value);
      break;
    }
    case 3: {
      uint32_t value = draw_quanta();
      tb_note("stress: ECS_CLASS_QUANTUM%d = %08x", r, value);
      apb_write(REG_ECS_CLASS_QUANTUM + 4u * (unsigned)r, value);
      break;
    }
    case 4: {
      uint32_t value = draw_quanta();
      tb_note("stress: ECS_PORT_QUANTUM%d = %08x", r, value);
      apb_write(REG_ECS_PORT_QUANTUM + 4u * (unsigned)r, value);
      break;
    }
    default: {
      int source = (int)rng_below(&env.rng, (uint32_t)env.cfg.adapters);
      uint32_t value = (rng_chance(&env.rng, 0.7) ? (uint32_t)draw_between(0, 4095) : 0) |
                       (rng_chance(&env.rng, 0.2) ? 1u << 16 : 0);
      tb_note("stress: ECS_SOURCE of adapter %d = %08x", source, value);
      apb_write(REG_ECS_SOURCE + 4u * (unsigned)source, value);
      break;
    }
  }
  st.writes++;
}

/* Disturb a link only after a quiet time, so no cell waits on it beyond the skew timeout */
static int link_quiet(int l) { return env.now >= st.quiet_from[l]; }

/* Rewrite registers and disturb the links under traffic, and release the links when traffic ends */
static void stress_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  if (cycle < 0) {
    if (st.stall_link >= 0) env.link[st.stall_link].ready_prob = t->link_ready;
    st.stall_link = -1;
    plane_xoff_forced = 0;
    return;
  }

  /* Rewrite the scheduler registers at random times */
  if (env.now >= st.next_write && cycle + STRESS_GAP_HIGH < t->traffic_cycles) {
    rewrite_scheduler();
    st.next_write = env.now + (uint64_t)draw_between(STRESS_WRITE_LOW, STRESS_WRITE_HIGH);
  }

  /* Stall one link's transmit side */
  if (st.stall_link >= 0 && env.now >= st.stall_end) {
    env.link[st.stall_link].ready_prob = t->link_ready;
    st.stall_link = -1;
    st.next_stall = env.now + (uint64_t)draw_between(STRESS_GAP_LOW, STRESS_GAP_HIGH);
  } else if (st.stall_link < 0 && env.now >= st.next_stall) {
    int l = (int)rng_below(&env.rng, (uint32_t)NUM_LINKS);
    uint64_t end = env.now + (uint64_t)draw_between(STRESS_STALL_LOW, STRESS_STALL_HIGH);
    st.next_stall = env.now + (uint64_t)draw_between(STRESS_GAP_LOW, STRESS_GAP_HIGH);
    if (link_quiet(l)) {
      st.stall_link = l;
      st.stall_end = end;
      st.quiet_from[l] = end + STRESS_QUIET;
      env.link[l].ready_prob = 0.0;
      st.stalls++;
      tb_note("stress: link %d stalled for %llu cycles", l, (unsigned long long)(end - env.now));
    }
  }

  /* Hold the plane's xoff on one link */
  if (st.pulse_link >= 0 && env.now >= st.pulse_end) {
    plane_xoff_forced &= ~(1u << st.pulse_link);
    st.pulse_link = -1;
    st.next_pulse = env.now + (uint64_t)draw_between(STRESS_GAP_LOW, STRESS_GAP_HIGH);
  } else if (st.pulse_link < 0 && env.now >= st.next_pulse) {
    int l = (int)rng_below(&env.rng, (uint32_t)NUM_LINKS);
    uint64_t end = env.now + (uint64_t)draw_between(STRESS_PULSE_LOW, STRESS_PULSE_HIGH);
    st.next_pulse = env.now + (uint64_t)draw_between(STRESS_GAP_LOW, STRESS_GAP_HIGH);
    if (link_quiet(l)) {
      st.pulse_link = l;
      st.pulse_end = end;
      st.quiet_from[l] = end + STRESS_QUIET;
      plane_xoff_forced |= 1u << l;
      st.pulses++;
      tb_note("stress: plane xoff on link %d for %llu cycles", l, (unsigned long long)(end - env.now));
    }
  }
}

/* Turn off the CRC-rate fault, so the corrupted idle cells never take a link out */
static void stress_config(test_t *t) {
  (void)t;
  apb_write(REG_HLT_ERROR, 0);
}

static int stress_finish(test_t *t) {
  int failed = 0;
  uint64_t injected = 0;
  uint32_t counted = 0;
  plane_xoff_forced = 0;
  if (!env.model_device)
    for (int l = 0; l < NUM_LINKS; l++) {
      uint32_t crc = env_link_counter(l, LCNT_CRC_ERRORS);
      injected += env.link[l].crc_injected;
      counted += crc;
      if (crc != (uint32_t)env.link[l].crc_injected) {
        tb_error("link %d: %llu idle cells with a CRC error, LNK_CRC_ERRORS %u", l,
                 (unsigned long long)env.link[l].crc_injected, crc);
        failed = 1;
      }
    }
  printf("make top-test %s: %d peers, %d classes, lossless %02x, packets to %d bytes, %d register rewrites, %d link "
         "stalls, %d plane xoff pulses, %llu idle cells with a CRC error (%u counted), %llu packets from the device "
         "and %llu to its host: %s\n",
         t->name, env.cfg.adapters - 1, env.cfg.num_classes, env.cfg.lossless, t->max_size, st.writes, st.stalls,
         st.pulses, (unsigned long long)injected, counted, (unsigned long long)env.delivered_packets[0],
         (unsigned long long)env.delivered_packets[1], failed ? "missed" : "met");
  if (!env.delivered_packets[0] || !env.delivered_packets[1]) {
    tb_error("no packets delivered from the device or to its host");
    failed = 1;
  }
  return failed;
}

/* One to seven peers, unicast and multicast at 20 to 60% of the link capacity */
static void dsp_stress_random(test_t *t) {
  static const int cells[] = {128, 192, 256};
  memset(&st, 0, sizeof st);
  st.stall_link = -1;
  st.pulse_link = -1;
  plane_xoff_forced = 0;
  t->adapters = draw_between(2, 8);
  t->cell_size = cells[rng_below(&env.rng, 3)];
  t->credit_size = 512 << rng_below(&env.rng, 4);
  t->classes = draw_between(1, MAX_CLASSES);
  t->lossless = rng_below(&env.rng, 256);
  t->breakout = draw_breakout();
  t->peer_breakout = draw_breakout();
  t->ports_per_peer = NUM_LANES;
  t->min_size = MIN_PACKET;
  t->max_size = draw_between(MIN_PACKET, MAX_PACKET);
  t->groups = draw_between(1, 24);
  t->mc_share = rng_chance(&env.rng, 0.5) ? 0.0 : 0.05 + 0.35 * (double)rng_below(&env.rng, 1000) / 1000.0;
  t->peer_mc_share = rng_chance(&env.rng, 0.5) ? 0.0 : 0.05 + 0.25 * (double)rng_below(&env.rng, 1000) / 1000.0;
  t->dut_member = (double)rng_below(&env.rng, 1000) / 1000.0;
  t->host_load = LINK_CAPACITY * (0.2 + 0.4 * (double)rng_below(&env.rng, 1000) / 1000.0);
  t->peer_load = LINK_CAPACITY * (0.2 + 0.4 * (double)rng_below(&env.rng, 1000) / 1000.0);
  t->loopback = 0.3 * (double)rng_below(&env.rng, 1000) / 1000.0;
  t->uc_weight = draw_between(1, 255);
  t->mc_weight = draw_between(1, 255);
  t->htx_ready = rng_chance(&env.rng, 0.4) ? 1.0 : 0.3 + 0.7 * (double)rng_below(&env.rng, 1000) / 1000.0;
  t->link_ready = rng_chance(&env.rng, 0.5) ? 1.0 : 0.6 + 0.4 * (double)rng_below(&env.rng, 1000) / 1000.0;
  t->base_latency = draw_between(20, 300);
  t->skew = draw_between(0, 400);
  t->skew_timeout = draw_between(t->skew + 2048, 0x2000);
  t->corrupt_idle = 0.05;
  t->pause_allowed = 1;
  t->traffic_cycles = STRESS_TRAFFIC;
  t->drain_cycles = 30000;
  tb_note("stress: %d adapters, cell %d, credit %d, %d classes, lossless %02x, breakout %02x and %02x at peers, "
          "packets to %d bytes, host load %.3f, peer load %.3f, multicast %.2f and %.2f, %d groups, htx ready %.2f, "
          "link ready %.2f, plane latency %d plus up to %d, skew timeout %d",
          t->adapters, t->cell_size, t->credit_size, t->classes, t->lossless, t->breakout, t->peer_breakout,
          t->max_size, t->host_load, t->peer_load, t->mc_share, t->peer_mc_share, t->groups, t->htx_ready,
          t->link_ready, t->base_latency, t->skew, t->skew_timeout);
  t->config = stress_config;
  t->step = stress_events;
  t->finish = stress_finish;
}

/* Every link stalled with xoff from every plane, while 64 credited queues of one class take one packet per service.
   The dispatcher keeps popping services that cannot end until the links return. */
enum { HOLD_EVERY = 1500, HOLD_LOW = 200, HOLD_HIGH = 900, HOLD_FIRST = 3000 };

static struct {
  uint64_t next;
  uint64_t end;
  int held;
  int holds;
} hold;

static void hold_config(test_t *t) {
  (void)t;
  deep_credit();
  apb_write(REG_ING_SCHED, ing_sched_word(0, 1, 1, 1));
  apb_read(REG_ING_SCHED, ing_sched_word(0, 1, 1, 1), 0xffffffff, "ING_SCHED");
}

static void hold_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  if (cycle < 0 || (hold.held && env.now >= hold.end)) {
    for (int l = 0; l < NUM_LINKS; l++) env.link[l].ready_prob = t->link_ready;
    plane_xoff_forced = 0;
    if (hold.held) hold.next = env.now + HOLD_EVERY;
    hold.held = 0;
    return;
  }
  if (hold.held || cycle < HOLD_FIRST || env.now < hold.next || cycle + HOLD_EVERY >= t->traffic_cycles) return;

  /* Hold every link and every plane's xoff for a while */
  for (int l = 0; l < NUM_LINKS; l++) env.link[l].ready_prob = 0.0;
  plane_xoff_forced = (1u << NUM_LINKS) - 1;
  hold.end = env.now + (uint64_t)rng_range(&env.rng, HOLD_LOW, HOLD_HIGH);
  hold.held = 1;
  hold.holds++;
}

static int hold_finish(test_t *t) {
  printf("make top-test %s: %d holds of every link, %llu packets from the device and %llu to its host: %s\n", t->name,
         hold.holds, (unsigned long long)env.delivered_packets[0], (unsigned long long)env.delivered_packets[1],
         hold.holds && env.delivered_packets[0] ? "met" : "missed");
  if (!hold.holds || !env.delivered_packets[0]) {
    tb_error("%d holds and %llu packets from the device", hold.holds, (unsigned long long)env.delivered_packets[0]);
    return 1;
  }
  return 0;
}

static void dsp_flight_hold(test_t *t) {
  memset(&hold, 0, sizeof hold);
  plane_xoff_forced = 0;
  t->adapters = 8;
  t->cell_size = 128;
  t->credit_size = 4096;
  t->classes = 1;
  t->breakout = 0x7f;
  t->peer_breakout = 0x7f;
  t->ports_per_peer = NUM_LANES;
  t->min_size = t->max_size = MIN_PACKET;
  t->host_load = 0.8;
  t->peer_load = 0.5;
  t->loopback = 0.1;
  t->htx_ready = 1.0;
  t->link_ready = 1.0;
  t->skew = 100;
  t->traffic_cycles = 16000;
  t->pause_allowed = 1;
  t->config = hold_config;
  t->step = hold_events;
  t->finish = hold_finish;
}

/* Peer resets that a RESTART_LIMIT of 1, 2 and 3 ends before the reorder has reported done */
enum {
  SHORT_QUIET_AT = 4000,
  SHORT_FIRST_RESET = 6000,
  SHORT_RESET_GAP = 8000,
  SHORT_SETUP_BEFORE = 1000,
  SHORT_READ_AFTER = 4000,
  SHORT_RESETS = 3,
  SHORT_RUN = 8000
};

static struct {
  int resumed;
  uint64_t delivered_at_resume[2];
  uint32_t before[SHORT_RESETS];
  uint32_t after[SHORT_RESETS];
  uint32_t status[SHORT_RESETS];
} rl;

static void short_limit_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  if (cycle < 0) return;
  env.restart_live = 1;
  if (cycle == SHORT_QUIET_AT) {
    tb_note("traffic stops before the peer resets");
    env.generate = 0;
  }
  for (int k = 0; k < SHORT_RESETS; k++) {
    int64_t reset_at = SHORT_FIRST_RESET + (int64_t)k * SHORT_RESET_GAP;
    uint32_t limit = (uint32_t)k + 1;
    if (cycle == reset_at - SHORT_SETUP_BEFORE) {
      tb_note("RESTART_LIMIT %u with the handshake of adapter 1 complete", limit);
      apb_write(REG_RESTART_LIMIT, limit);
      apb_read(REG_RESTART_LIMIT, limit, 0xffffffff, "RESTART_LIMIT");
      apb_write(REG_IRQ_STATUS, 1u << IRQ_RESTART_TIMEOUT);
      apb_read(REG_IRQ_STATUS, 0, 1u << IRQ_RESTART_TIMEOUT, "IRQ_STATUS before the peer reset");
      apb_read_to(REG_COUNTERS + 4u * CNT_RESTART_TIMEOUTS, &rl.before[k]);
    }
    if (cycle == reset_at) restart_peer_now(1);
    if (cycle == reset_at + SHORT_READ_AFTER) {
      apb_read_to(REG_COUNTERS + 4u * CNT_RESTART_TIMEOUTS, &rl.after[k]);
      apb_read_to(REG_IRQ_STATUS, &rl.status[k]);
    }
  }
  int64_t resume_at = SHORT_FIRST_RESET + (int64_t)SHORT_RESETS * SHORT_RESET_GAP;
  if (cycle == resume_at) {
    tb_note("traffic resumes after the peer resets");
    env.generate = 1;
    rl.resumed = 1;
    rl.delivered_at_resume[0] = env.delivered_packets[0];
    rl.delivered_at_resume[1] = env.delivered_packets[1];
  }
  if (cycle == resume_at + SHORT_RUN) t->traffic_cycles = (int)cycle + 1;
}

static int short_limit_finish(test_t *t) {
  int failed = restart_finish(t);
  uint64_t out = env.delivered_packets[0] - rl.delivered_at_resume[0];
  uint64_t in = env.delivered_packets[1] - rl.delivered_at_resume[1];
  for (int k = 0; k < SHORT_RESETS; k++) {
    uint32_t counted = rl.after[k] - rl.before[k];
    int cause = (int)((rl.status[k] >> IRQ_RESTART_TIMEOUT) & 1);
    printf("make top-test %s: RESTART_LIMIT %d, RESTART_TIMEOUTS rose by %u (expected 1), IRQ_STATUS [%d] %d "
           "(expected 1)\n",
           t->name, k + 1, counted, IRQ_RESTART_TIMEOUT, cause);
    if (counted != 1 || !cause) {
      tb_error("peer reset at RESTART_LIMIT %d: RESTART_TIMEOUTS rose by %u and IRQ_STATUS [%d] is %d", k + 1,
               counted, IRQ_RESTART_TIMEOUT, cause);
      failed = 1;
    }
  }
  printf("make top-test %s: after the resets %llu packets from the device and %llu to its host\n", t->name,
         (unsigned long long)out, (unsigned long long)in);
  if (!rl.resumed || !out || !in) {
    tb_error("traffic did not resume after the peer resets (%llu packets out, %llu in)", (unsigned long long)out,
             (unsigned long long)in);
    failed = 1;
  }
  return failed;
}

static void restart_short_limit(test_t *t) {
  restart_common(t);
  t->adapters = 2;
  t->dut_id = 0;
  t->cell_size = 128;
  t->traffic_cycles = 60000;
  memset(&rl, 0, sizeof rl);
  t->step = short_limit_events;
  t->finish = short_limit_finish;
}

static test_t ingress_tests[] = {
    {.name = "ing_strict_class", .setup = ing_strict_class},
    {.name = "ing_split_uc_mc", .setup = ing_split_uc_mc},
    {.name = "cfg_lane_group_drain", .setup = cfg_lane_group_drain},
    {.name = "vca_sent_total", .setup = vca_sent_total},
    {.name = "lnk_xoff_stall", .setup = lnk_xoff_stall},
    {.name = "restart_short_limit", .setup = restart_short_limit},
    {.name = "dsp_stress_random", .setup = dsp_stress_random},
    {.name = "dsp_flight_hold", .setup = dsp_flight_hold},
};

test_t *ingress_test_find(const char *name) {
  for (size_t i = 0; i < sizeof ingress_tests / sizeof ingress_tests[0]; i++)
    if (!strcmp(ingress_tests[i].name, name)) return &ingress_tests[i];
  return NULL;
}

void ingress_test_list(void) {
  for (size_t i = 0; i < sizeof ingress_tests / sizeof ingress_tests[0]; i++) printf("  %s\n", ingress_tests[i].name);
}
