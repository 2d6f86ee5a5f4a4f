/* Random configurations */
#include <string.h>

#include "bvx_env.h"

enum {
  RANDOM_TRAFFIC_MIN = 8000,
  RANDOM_TRAFFIC_MAX = 16000,
  RANDOM_DRAIN = 12000,
  RANDOM_GROUPS_MAX = 24,
  RESERVED_GROUP = 4095,
  FAULT_LINK_START = 2000,
  LINK_WAIT_LIMIT = 16000,
  LINK_POLL = 256
};

/* Payload a plane carries per cycle, after cell headers and trailers, with margin for control cells */
#define PLANE_BYTES 24.0
#define HOST_BUS_BYTES 128.0
#define TARGET_BYTES (400e9 / 8.0 / 533e6)

/* What the seed draws, and where the run stands */
typedef struct {
  int size_mode;
  double host_share;
  double peer_share;
  double rate_share;
  double host_load;
  double peer_load;
  int traffic;
  int started;
  uint32_t link_status;
  int plane_count;
  unsigned planes;
  unsigned ing_sched;
  uint32_t ing_class_weight[2];
  uint32_t ing_xoff;
  uint32_t ing_headroom;
  uint32_t ing_reserve;
  uint32_t ing_shared_xoff;
  uint32_t vca_limit;
  uint32_t vca_step;
  uint32_t lnk_config;
  uint32_t lnk_xoff;
  uint32_t hlt_reach_timeout;
  uint32_t hlt_return_hold;
  uint32_t ero_reassembly;
  uint32_t ecs_sched;
  uint32_t ecs_port_quantum[4];
  uint32_t ecs_class_quantum[4];
  uint32_t ecs_flow_quota;
  uint32_t ecs_queue_threshold;
  uint32_t ecs_slow_threshold;
  uint32_t ecs_stop_threshold;
  uint32_t ecs_overspeed;
  uint32_t ecs_port_rate[4];
  uint32_t ecs_source[MAX_ADAPTERS];
  uint32_t eps_strict;
  uint32_t eps_class_weight[2];
  uint32_t mc_pause;
  uint32_t eoq_mc_admit;
  int max_packet;
  int refresh_time;
  int groups;
  int fault_link;
  int fault_down;
  int fault_up;
} random_draw_t;

static random_draw_t draw;

static void random_apply(test_t *t);
static void random_events(test_t *t);
static int random_finish(test_t *t);

static int range(int lo, int hi) { return rng_range(&env.rng, lo, hi); }

static double uniform(double lo, double hi) {
  return lo + (hi - lo) * (double)(rng_next(&env.rng) >> 11) / 9007199254740992.0;
}

static int chance(double p) { return rng_chance(&env.rng, p); }

/* Draw a legal split tree: pairs split only below a split half */
static unsigned random_breakout(void) {
  unsigned b = 0;
  if (!chance(0.8)) return 0;
  b |= 1;
  if (chance(0.6)) b |= 2;
  if (chance(0.6)) b |= 4;
  for (int pair = 0; pair < 4; pair++)
    if (((b >> (pair < 2 ? 1 : 2)) & 1) && chance(0.5)) b |= 8u << pair;
  return b;
}

static uint32_t byte_weights(void) {
  uint32_t v = 0;
  for (int k = 0; k < 4; k++) v |= (uint32_t)range(1, 255) << (8 * k);
  return v;
}

static uint32_t quantum_pair(int lo) { return (uint32_t)range(lo, 4095) | ((uint32_t)range(lo, 4095) << 16); }

/* Draw the fabric, traffic and plane models of one seed */
void random_config(test_t *t) {
  random_draw_t *d = &draw;
  memset(d, 0, sizeof *d);

  /* Fabric size and the device's own number */
  int size_class = (int)rng_below(&env.rng, 10);
  t->adapters = size_class < 5 ? range(2, 16) : size_class < 8 ? range(17, 64) : range(65, MAX_ADAPTERS);
  t->dut_id = range(0, t->adapters - 1);

  /* Cells, credits and classes */
  static const int cells[] = {128, 192, 256};
  t->cell_size = cells[rng_below(&env.rng, 3)];
  t->credit_size = 512 << rng_below(&env.rng, 4);
  t->classes = range(1, MAX_CLASSES);
  t->lossless = (unsigned)rng_below(&env.rng, 256);
  t->breakout = random_breakout();
  t->groups = 0;

  /* Packet sizes */
  d->size_mode = (int)rng_below(&env.rng, 4);
  switch (d->size_mode) {
    case 0: t->min_size = MIN_PACKET; t->max_size = range(MIN_PACKET, 300); break;
    case 1: t->min_size = MIN_PACKET; t->max_size = range(512, 1500); break;
    case 2: t->min_size = range(MIN_PACKET, 1500); t->max_size = MAX_PACKET; break;
    default: t->min_size = range(MIN_PACKET, MAX_PACKET); t->max_size = MAX_PACKET; break;
  }
  d->max_packet = chance(0.7) ? MAX_PACKET : range(t->max_size, MAX_PACKET);

  /* Active planes, at least one */
  while (!d->planes) d->planes = (unsigned)rng_below(&env.rng, 256);
  for (int p = 0; p < NUM_PLANES; p++) d->plane_count += (d->planes >> p) & 1;

  /* Host buses and pause */
  t->htx_ready = chance(0.4) ? 1.0 : uniform(0.3, 1.0);
  t->link_ready = chance(0.5) ? 1.0 : uniform(0.6, 1.0);
  t->pause_rate = chance(0.25) ? uniform(0.0001, 0.001) : 0.0;
  t->pause_allowed = 1;
  t->bad_rate = chance(0.2) ? uniform(0.01, 0.1) : 0.0;

  /* Multicast share and groups */
  if (chance(0.6)) {
    d->groups = range(1, RANDOM_GROUPS_MAX);
    t->mc_share = uniform(0.0, 0.4);
    t->peer_mc_share = uniform(0.0, 0.3);
    t->dut_member = uniform(0.0, 1.0);
  }

  /* Load as a share of capacity, which is known once the ports are drawn */
  d->host_share = uniform(0.05, 1.0);
  d->peer_share = uniform(0.05, 1.0);
  d->rate_share = chance(0.5) ? uniform(0.5, 1.0) : 0.0;
  t->loopback = t->adapters > 2 ? uniform(0.0, 0.3) : uniform(0.0, 0.6);

  /* Plane latency, skew, loss and a link failure */
  t->base_latency = range(20, 533);
  t->skew = range(0, 800);
  t->skew_timeout = range(t->skew + 1024, 0x2000);
  t->seq_start = range(0, SEQ_MASK);
  if (chance(0.25)) {
    t->loss = uniform(0.0005, 0.003);
    t->control_loss = uniform(0.0, 0.02);
  }
  d->fault_link = -1;
  if (chance(0.2)) {
    t->link_faults = 1;
    do d->fault_link = (int)rng_below(&env.rng, NUM_LINKS);
    while (!((d->planes >> (d->fault_link / 2)) & 1));
    d->fault_down = range(FAULT_LINK_START, 6000);
    d->fault_up = d->fault_down + range(1000, 5000);
  }

  /* Keep room for the wait until the links are in service, and let the drain outlast a refresh period */
  d->refresh_time = range(0x400, 0x8000);
  d->traffic = range(RANDOM_TRAFFIC_MIN, RANDOM_TRAFFIC_MAX);
  t->traffic_cycles = d->traffic + LINK_WAIT_LIMIT;
  t->drain_cycles = RANDOM_DRAIN + d->refresh_time;
  t->config = random_apply;
  t->step = random_events;
  t->finish = random_finish;
}

/* Give every adapter its breakout and enabled ports, and number the ports in a shuffled order */
static void draw_ports(void) {
  config_t *c = &env.cfg;
  int dut = c->dut_id;
  int order[NUM_PORTS];
  for (int i = 0; i < NUM_PORTS; i++) order[i] = i;
  for (int i = NUM_PORTS - 1; i > 0; i--) {
    int j = (int)rng_below(&env.rng, (uint32_t)(i + 1));
    int x = order[i];
    order[i] = order[j];
    order[j] = x;
  }
  memset(c->port_map, 0, sizeof c->port_map);
  int peer_cap = (NUM_PORTS - NUM_LANES) / (c->adapters - 1);
  if (peer_cap > NUM_LANES) peer_cap = NUM_LANES;
  int next = 0;
  for (int a = 0; a < c->adapters; a++) {
    if (a != dut) c->breakout[a] = random_breakout();
    c->lane_enable[a] = 0;
    int lanes[NUM_LANES];
    int n = 0;
    for (int lane = 0; lane < NUM_LANES; lane++)
      if (port_first_lane(c->breakout[a], lane) == lane) lanes[n++] = lane;
    int keep = a == dut ? n : n < peer_cap ? n : peer_cap;
    for (int k = 0; k < n; k++) {
      int lane = lanes[k];
      int enabled = keep > 0 && (k == 0 || chance(0.85));
      if (!enabled) continue;
      keep--;
      c->lane_enable[a] |= 1u << lane;
      port_entry_t *e = &c->port_map[order[next++]];
      e->valid = 1;
      e->adapter = a;
      e->lane = lane;
    }
  }
}

/* Draw multicast groups over the enabled ports, never the reserved all-adapters group */
static void draw_groups(test_t *t) {
  config_t *c = &env.cfg;
  double member = c->adapters > 16 ? 6.0 / c->adapters : 0.4;
  env.group_count = 0;
  for (int k = 0; k < draw.groups; k++) {
    int g;
    do g = (int)rng_below(&env.rng, RESERVED_GROUP);
    while (!group_empty(&c->group[g]));
    group_t *e = &c->group[g];
    for (int a = 0; a < c->adapters; a++)
      if (chance(a == c->dut_id ? t->dut_member : member)) e->adapters[a / 32] |= 1u << (a % 32);
    if (group_empty(e)) {
      int a = (int)rng_below(&env.rng, (uint32_t)c->adapters);
      e->adapters[a / 32] |= 1u << (a % 32);
    }
    for (int a = 0; a < c->adapters; a++) {
      int ports = group_lanes(-1, a);
      if (!group_member(e, a) || !ports) continue;
      while (!(e->lanes[a] & ports)) e->lanes[a] = (uint8_t)(rng_next(&env.rng) & (unsigned)ports);
    }
    env.group_list[env.group_count++] = g;
  }
}

/* Draw the scheduler, admission, credit, link and reorder registers within their stated limits */
static void draw_registers(test_t *t) {
  random_draw_t *d = &draw;
  config_t *c = &env.cfg;

  /* Ingress scheduling and pause levels */
  d->ing_sched = (unsigned)rng_below(&env.rng, 256) | ((unsigned)range(1, 255) << 8) |
                 ((unsigned)range(1, 255) << 16) | ((unsigned)range(1, 255) << 24);
  d->ing_class_weight[0] = byte_weights();
  d->ing_class_weight[1] = byte_weights();
  int xoff = range(256, 0x3000);
  d->ing_xoff = (uint32_t)xoff | ((uint32_t)range(xoff / 4, xoff) << 16);
  d->ing_headroom = (uint32_t)range(476, 2048);
  int reserve = range(832, 2048);
  int shared_xoff = range(reserve + 64, reserve + 1024);
  d->ing_reserve = (uint32_t)reserve;
  d->ing_shared_xoff = (uint32_t)shared_xoff | ((uint32_t)range(shared_xoff + 256, shared_xoff + 2048) << 16);

  /* Credit accounting, shared with the peer models */
  c->max_packet = d->max_packet;
  c->balance_limit = range(d->max_packet + c->credit_size, 0x40000);
  c->status_step = range(64, 0x4000);
  c->aging_time = range(0x100, 0xffff);
  c->refresh_time = d->refresh_time;
  d->vca_limit = (uint32_t)c->balance_limit;
  d->vca_step = (uint32_t)c->status_step;

  /* Links, health monitor and reassembly */
  d->lnk_config = (uint32_t)range(16, 4095) | ((uint32_t)range(1, 63) << 16);
  int lnk_xoff = range(40, 56);
  d->lnk_xoff = (uint32_t)lnk_xoff | ((uint32_t)range(lnk_xoff + 1, lnk_xoff + 8) << 8);
  d->hlt_reach_timeout = chance(0.2) ? 0 : (uint32_t)range(0x2000, 0x40000);
  d->hlt_return_hold = (uint32_t)range(0x100, 0x2000);
  d->ero_reassembly = (uint32_t)range(0x10000, 0xfffff);

  /* Credit scheduler at port, class and source level */
  d->ecs_sched = (uint32_t)rng_below(&env.rng, 256) | ((uint32_t)rng_below(&env.rng, 256) << 8) |
                 ((uint32_t)range(64, 4095) << 16);
  for (int r = 0; r < 4; r++) {
    d->ecs_port_quantum[r] = quantum_pair(64);
    d->ecs_class_quantum[r] = quantum_pair(64);
  }
  for (int a = 0; a < c->adapters; a++)
    d->ecs_source[a] = (chance(0.3) ? (uint32_t)range(64, 4095) : 0) | (chance(0.1) ? 1u << 16 : 0);
  d->ecs_flow_quota = (uint32_t)range(2 * c->credit_size, 0xffff);
  d->ecs_queue_threshold = (uint32_t)range(256, 4096);
  int slow = range(2048, 7168);
  d->ecs_slow_threshold = (uint32_t)slow;
  d->ecs_stop_threshold = (uint32_t)range(slow + 256, 8000);
  d->ecs_overspeed = (uint32_t)range(16, 32);

  /* Port rates as a share of each port's lanes, or the lane rate itself */
  if (d->rate_share > 0)
    for (int lane = 0; lane < NUM_LANES; lane++) {
      unsigned breakout = c->breakout[c->dut_id];
      if (port_first_lane(breakout, lane) != lane) continue;
      uint32_t rate = (uint32_t)(port_lane_count(breakout, lane) * 256 * d->rate_share);
      d->ecs_port_rate[lane / 2] |= rate << (16 * (lane % 2));
    }

  /* Host transmit classes and multicast backpressure */
  d->eps_strict = (uint32_t)rng_below(&env.rng, 256);
  d->eps_class_weight[0] = byte_weights();
  d->eps_class_weight[1] = byte_weights();
  int refresh = range(100, 1000);
  d->mc_pause = (uint32_t)refresh | ((uint32_t)range(refresh + t->skew + 64, 4 * refresh + t->skew + 2000) << 16);
  d->eoq_mc_admit = 0x2000u | ((uint32_t)range(1024, 0x2000) << 16);
}

/* Print each drawn register value as it is queued, so the case can be rebuilt from the log */
static void set_register(uint32_t addr, uint32_t value) {
  tb_note("random: register %04x = %08x", addr, value);
  apb_write(addr, value);
}

static void write_registers(void) {
  random_draw_t *d = &draw;
  set_register(REG_ING_SCHED, d->ing_sched);
  set_register(0x0034, d->ing_class_weight[0]);
  set_register(0x0038, d->ing_class_weight[1]);
  set_register(REG_ING_XOFF, d->ing_xoff);
  set_register(REG_ING_HEADROOM, d->ing_headroom);
  set_register(REG_ING_RESERVE, d->ing_reserve);
  set_register(REG_ING_SHARED_XOFF, d->ing_shared_xoff);
  set_register(REG_VCA_LIMIT, d->vca_limit);
  set_register(REG_VCA_STEP, d->vca_step);
  set_register(REG_LNK_CONFIG, d->lnk_config);
  set_register(REG_LNK_XOFF, d->lnk_xoff);
  set_register(REG_HLT_REACH_TIMEOUT, d->hlt_reach_timeout);
  set_register(REG_HLT_RETURN_HOLD, d->hlt_return_hold);
  set_register(REG_ERO_REASSEMBLY, d->ero_reassembly);
  set_register(0x006C, d->ecs_sched);
  for (int r = 0; r < 4; r++) {
    set_register(0x0070 + 4u * (unsigned)r, d->ecs_port_quantum[r]);
    set_register(0x0080 + 4u * (unsigned)r, d->ecs_class_quantum[r]);
    set_register(0x01C0 + 4u * (unsigned)r, d->ecs_port_rate[r]);
  }
  for (int a = 0; a < env.cfg.adapters; a++) set_register(0x0400 + 4u * (unsigned)a, d->ecs_source[a]);
  set_register(0x0090, d->ecs_flow_quota);
  set_register(0x0094, d->ecs_queue_threshold);
  set_register(0x0098, d->ecs_slow_threshold);
  set_register(0x009C, d->ecs_stop_threshold);
  set_register(0x00A0, d->ecs_overspeed);
  set_register(0x00A4, d->eps_strict);
  set_register(0x00A8, d->eps_class_weight[0]);
  set_register(0x00AC, d->eps_class_weight[1]);
  set_register(REG_MC_PAUSE, d->mc_pause);
  set_register(REG_EOQ_MC_ADMIT, d->eoq_mc_admit);
}

/* Set the offered loads from what the planes, the enabled ports and host transmit can carry */
static void set_loads(test_t *t) {
  random_draw_t *d = &draw;
  config_t *c = &env.cfg;
  unsigned breakout = c->breakout[c->dut_id];
  double lanes = 0;
  for (int lane = 0; lane < NUM_LANES; lane++)
    if (port_first_lane(breakout, lane) == lane && ((c->lane_enable[c->dut_id] >> lane) & 1))
      lanes += port_lane_count(breakout, lane);
  double fabric = d->plane_count * PLANE_BYTES;
  double ports = lanes * HOST_BUS_BYTES / NUM_LANES * (d->rate_share > 0 ? d->rate_share : 1.0);
  double egress = HOST_BUS_BYTES * t->htx_ready;
  double toward = fabric < egress ? fabric : egress;
  if (ports < toward) toward = ports;
  double away = fabric < TARGET_BYTES ? fabric : TARGET_BYTES;
  double copies = 1.0 + 2.0 * t->peer_mc_share;
  d->host_load = d->host_share * away / TARGET_BYTES;
  d->peer_load = d->peer_share * toward / TARGET_BYTES / copies;
  t->host_load = 0.0;
  t->peer_load = 0.0;
}

static void random_apply(test_t *t) {
  random_draw_t *d = &draw;
  config_t *c = &env.cfg;
  draw_ports();
  draw_groups(t);
  draw_registers(t);
  set_loads(t);

  /* Take inactive planes out of the fabric and out of the device's enables */
  c->plane_enable = d->planes;
  for (int p = 0; p < NUM_PLANES; p++) env.plane[p].disabled = !((d->planes >> p) & 1);

  tb_note("random: %d adapters, device %d, cell %d, credit %d, %d classes, lossless %02x, MAX_PACKET %d, planes %02x, "
          "device breakout %02x lanes %02x, %d groups",
          c->adapters, c->dut_id, c->cell_size, c->credit_size, c->num_classes, c->lossless, c->max_packet,
          d->planes, c->breakout[c->dut_id], c->lane_enable[c->dut_id], env.group_count);
  tb_note("random: packets %d to %d bytes, host load %.3f, peer load %.3f, loopback %.2f, multicast %.2f and %.2f "
          "from peers, device in groups %.2f, htx ready %.2f, link ready %.2f, pause in %.5f, bad packets %.3f",
          t->min_size, t->max_size, d->host_load, d->peer_load, t->loopback, t->mc_share, t->peer_mc_share,
          t->dut_member, t->htx_ready, t->link_ready, t->pause_rate, t->bad_rate);
  tb_note("random: plane latency %d plus up to %d of skew, skew timeout %d, loss %.4f, control loss %.4f, sequence "
          "start %04x, link %d fails at %d and returns at %d, traffic %d cycles",
          t->base_latency, t->skew, t->skew_timeout, t->loss, t->control_loss, t->seq_start, d->fault_link,
          d->fault_down, d->fault_up, d->traffic);
  tb_note("random: VCA_LIMIT %u, VCA_STEP %u, aging %d, refresh %d", d->vca_limit, d->vca_step, c->aging_time,
          c->refresh_time);
  for (int a = 0; a < c->adapters; a++)
    if (a != c->dut_id) tb_note("random: adapter %d breakout %02x lanes %02x", a, c->breakout[a], c->lane_enable[a]);
  write_registers();
}

static void random_events(test_t *t) {
  random_draw_t *d = &draw;
  int64_t cycle = env_traffic_cycle();
  if (cycle < 0) return;

  /* Offer traffic once every enabled link is in service, as software would wait for it */
  if (!d->started) {
    unsigned wanted = 0;
    for (int l = 0; l < NUM_LINKS; l++)
      if ((env.cfg.plane_enable >> (l / 2)) & 1) wanted |= 1u << l;
    if ((d->link_status & wanted) == wanted || env.model_device || cycle >= LINK_WAIT_LIMIT) {
      tb_note("random: links %04x in service after %lld cycles, traffic starts", d->link_status & 0xffff,
              (long long)cycle);
      if ((d->link_status & wanted) != wanted && !env.model_device)
        tb_error("links %04x of the active planes are not in service after %d cycles", wanted, LINK_WAIT_LIMIT);
      d->started = (int)cycle + 1;
      t->host_load = d->host_load;
      t->peer_load = d->peer_load;
      t->traffic_cycles = (int)cycle + d->traffic;
    } else if (cycle % LINK_POLL == 0) {
      apb_read_to(REG_LINK_STATUS, &d->link_status);
    }
    return;
  }
  cycle -= d->started - 1;
  if (d->fault_link < 0) return;
  dut_link_t *link = &env.link[d->fault_link];
  if (cycle == d->fault_down) {
    tb_note("link %d loses block lock", d->fault_link);
    link->lock = 0;
  }
  if (cycle == d->fault_up) {
    tb_note("link %d regains block lock", d->fault_link);
    link->lock = 1;
    link->reach_due = 1;
  }
}

static int random_finish(test_t *t) {
  int failed = 0;
  if (t->link_faults && !env.model_device) {
    uint32_t flushed = 0;
    for (int l = 0; l < NUM_LINKS; l++) flushed += env_link_counter(l, LCNT_FLUSHED);
    sb_allow_any(1, (int)flushed);
  }
  tb_note("random: %llu packets delivered from the device, %llu to its host, %llu multicast copies at peers and %llu "
          "at the device",
          (unsigned long long)env.delivered_packets[0], (unsigned long long)env.delivered_packets[1],
          (unsigned long long)env.mc_delivered[0], (unsigned long long)env.mc_delivered[1]);
  if (!env.delivered_packets[0] && !env.delivered_packets[1]) {
    tb_error("no packet was delivered");
    failed = 1;
  }

  /* Without loss or link faults, skew below the timeout drops no cell as late */
  if (!env.model_device && t->loss == 0 && !t->link_faults && env_counter(CNT_ERO_LATE)) {
    tb_error("ERO_LATE is %u with skew %d below the timeout %d and no loss", env_counter(CNT_ERO_LATE), t->skew,
             t->skew_timeout);
    failed = 1;
  }
  return failed;
}
