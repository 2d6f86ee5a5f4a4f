/* Top-level tests of lossless multicast permits */
#include <string.h>

#include "bvx_env.h"

/* Times for the recovery tests, in ticks of 256 cycles */
enum {
  RECOVER_UNBOUND = 16,
  RECOVER_SEND = 16,
  RECOVER_LEASE = 96,
  RECOVER_HOME = 160,
  RECOVER_HOLD_DOWN = 0x800,
  RECOVER_REASSEMBLY = 0x2000,
  PEER_HOME = 3,
  LOAD_CYCLES = 12000,
  TICK = 256,
  ASK_REPEAT_LATEST = 131072,
  ANY_ADAPTER = -1,
  THE_DEVICE = -2
};

typedef struct {
  unsigned drop_type;
  int drop_from;
  int drop_to;
  int home_is_dut;
  uint32_t free_word;
  uint32_t status_word;
  uint32_t counters[3];
  uint32_t given;
  uint32_t unmatched;
  int plane_failed;
} permit_test_state_t;

static permit_test_state_t pt;

/* Mixed unicast and multicast among eight adapters, with every class lossless */
static void permit_traffic(test_t *t) {
  t->adapters = 8;
  t->cell_size = 256;
  t->credit_size = 1024;
  t->classes = 4;
  t->lossless = 0x0f;
  t->max_size = 3000;
  t->groups = 8;
  t->dut_member = 0.5;
  t->mc_share = 0.2;
  t->peer_mc_share = 0.1;
  t->host_load = 0.5;
  t->peer_load = 0.3;
  t->loopback = 0.0;
  t->htx_ready = 0.9;
  t->pause_allowed = 1;
  t->drain_cycles = 40000;
}

/* Recovery times that cover this fabric, and the settings they depend on */
static void recovery_times(void) {
  permit_times.unbound = RECOVER_UNBOUND;
  permit_times.send = RECOVER_SEND;
  permit_times.lease = RECOVER_LEASE;
  permit_times.home = RECOVER_HOME;
  apb_write(REG_DSP_HOLD_DOWN, RECOVER_HOLD_DOWN);
  apb_write(REG_ERO_REASSEMBLY, RECOVER_REASSEMBLY);
}

static void permit_common_config(int home) {
  recovery_times();
  pt.home_is_dut = home == env.cfg.dut_id;
  permits_setup(home, PERMIT_POOL_RESET, env.reset_count == 1);
  if (pt.drop_type) permit_drop_set(pt.drop_type, 1, 0.0, pt.drop_from, pt.drop_to);
}

static void permit_home_dut_config(test_t *t) {
  (void)t;
  permit_common_config(env.cfg.dut_id);
}

static void permit_home_peer_config(test_t *t) {
  (void)t;
  permit_common_config(PEER_HOME);
}

/* Stop offering traffic after the load period, and run on until the permit times have passed */
static void permit_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  if (cycle == LOAD_CYCLES) {
    tb_note("traffic off, the permit times run out");
    t->host_load = 0.0;
    t->peer_load = 0.0;
  }
  if (cycle > 0 && cycle % 20000 == 0)
    tb_note("permit test at cycle %lld: %d packets pending", (long long)cycle, sb_pending());
}

/* Read the pool, the permit state and the permit counters */
static void permit_read(test_t *t) {
  (void)t;
  apb_read_to(REG_MCP_FREE, &pt.free_word);
  apb_read_to(REG_MCP_STATUS, &pt.status_word);
  apb_read_to(REG_COUNTERS + 4u * CNT_MCP_GIVEN, &pt.given);
  apb_read_to(REG_COUNTERS + 4u * CNT_MCP_UNMATCHED, &pt.unmatched);
  apb_read_to(REG_COUNTERS + 4u * CNT_MCP_EXPIRED, &pt.counters[0]);
  apb_read_to(REG_COUNTERS + 4u * CNT_MCP_TAKEN_BACK, &pt.counters[1]);
  apb_read_to(REG_COUNTERS + 4u * CNT_MCP_CUTS, &pt.counters[2]);
}

static int check_range(const char *name, uint32_t seen, uint64_t low, uint64_t high) {
  if (seen >= low && seen <= high) {
    tb_note("  %-16s %8u  model %llu to %llu", name, seen, (unsigned long long)low, (unsigned long long)high);
    return 0;
  }
  tb_error("%s reads %u, the model expects %llu to %llu", name, seen, (unsigned long long)low,
           (unsigned long long)high);
  return 1;
}

/* Every pool full, nothing held or asked, and the device's permit counts as the model expects */
static int permit_end_check(void) {
  int failed = 0;
  uint64_t out_at_end = 0;
  for (int c = 0; c < MAX_CLASSES; c++) {
    if (!((env.cfg.lossless >> c) & 1) || c >= env.cfg.num_classes) continue;
    for (int a = 0; a < env.cfg.adapters; a++) {
      adapter_t *p = env.peer[a];
      if (!p || (a == env.cfg.dut_id && !env.model_device)) continue;
      if (p->bound_count[c] || p->permit_asking[c] || p->permits[c]) {
        tb_error("adapter %d class %d: %d packets still bound, %d permits held, ask outstanding %d", a, c,
                 p->bound_count[c], p->permits[c], p->permit_asking[c]);
        failed = 1;
      }
      if (a == env.permit_home && p->permit_free[c] != env.permit_pool) {
        tb_error("class %d: the pool of home adapter %d holds %d permits at the end, expected %d", c, a,
                 p->permit_free[c], env.permit_pool);
        failed = 1;
      }
    }
    if (!pt.home_is_dut && !env.model_device && (permit_dut_held(c) || permit_dut_asking(c))) {
      tb_error("class %d: the device still holds %d permits, ask outstanding %d", c, permit_dut_held(c),
               permit_dut_asking(c));
      failed = 1;
    }
    if (pt.home_is_dut) out_at_end += (uint64_t)permit_dut_out(c);
    if (env.model_device) continue;

    /* Read the pool back at the device, which holds the full pool whether it is the home or not */
    unsigned free_count = (pt.free_word >> (4 * c)) & 15u;
    if (free_count != (unsigned)env.permit_pool) {
      tb_error("MCP_FREE class %d reads %u, expected the full pool of %d", c, free_count, env.permit_pool);
      failed = 1;
    }
  }
  if (env.model_device) return failed;
  tb_note("pool read back: MCP_FREE %08x, MCP_STATUS %08x", pt.free_word, pt.status_word);
  if ((pt.status_word & 7u) != 1u) {
    tb_error("MCP_STATUS reads %08x, expected permits on with no refusal and no reset wait", pt.status_word);
    failed = 1;
  }

  /* Compare the permit counters with the events the model followed at the links */
  const permit_tally_t *y = &permit_tally;
  uint64_t expired = 0, taken = 0, cuts = 0, unmatched = 0;
  for (int a = 0; a < env.cfg.adapters; a++) {
    adapter_t *p = env.peer[a];
    if (!p || a == env.cfg.dut_id) continue;
    expired += p->permit_expired;
    taken += p->permit_taken_back;
    cuts += p->permit_cuts;
    unmatched += p->permit_unmatched;
  }
  tb_note("permit counters against the model (peers: %llu expired, %llu taken back, %llu cut, %llu unmatched):",
          (unsigned long long)expired, (unsigned long long)taken, (unsigned long long)cuts,
          (unsigned long long)unmatched);
  failed |= check_range("MCP_GIVEN", pt.given, y->dut_gives_out, y->dut_gives_out);
  failed |= check_range("MCP_UNMATCHED", pt.unmatched, y->dut_unmatched, y->dut_unmatched + y->free_late);
  failed |= check_range("MCP_EXPIRED", pt.counters[0], y->dut_expired, y->dut_expired);
  failed |= check_range("MCP_TAKEN_BACK", pt.counters[1], y->home_taken_back + out_at_end,
                        y->home_taken_back + out_at_end + y->free_late);
  failed |= check_range("MCP_CUTS", pt.counters[2], 0, 0);
  tb_note("device: %llu asks repeated, %llu done reports sent", (unsigned long long)y->dut_repeats,
          (unsigned long long)env.dut_dones_out);
  return failed;
}

/* The planes must have dropped the message the test asked for */
static int drop_check(void) {
  uint64_t dropped = permit_dropped(pt.drop_type);
  if (dropped) {
    tb_note("the planes dropped %llu permit messages of type %u", (unsigned long long)dropped, pt.drop_type);
    return 0;
  }
  tb_error("no permit message of type %u was dropped, so the loss case did not run", pt.drop_type);
  return 1;
}

static int multicast_delivered(void) {
  tb_note("multicast: %llu copies delivered at peers, %llu at the device host", (unsigned long long)env.mc_delivered[0],
          (unsigned long long)env.mc_delivered[1]);
  if (env.mc_delivered[0]) return 0;
  tb_error("multicast carried no traffic");
  return 1;
}

static int permit_loss_finish(test_t *t) {
  (void)t;
  return permit_end_check() | drop_check() | multicast_delivered();
}

static void permit_loss_test(test_t *t, unsigned type, int home_is_dut, int traffic_cycles) {
  permit_traffic(t);
  memset(&pt, 0, sizeof pt);
  pt.drop_type = type;
  pt.drop_from = ANY_ADAPTER;
  pt.drop_to = ANY_ADAPTER;
  t->traffic_cycles = traffic_cycles;
  t->config = home_is_dut ? permit_home_dut_config : permit_home_peer_config;
  t->step = permit_events;
  t->read = permit_read;
  t->finish = permit_loss_finish;
}

/* The device's first ask is lost, and its repeat after a whole period of its ask timer brings the permit */
static void mc_permit_lost_ask(test_t *t) {
  permit_loss_test(t, MSG_PERMIT_ASK, 0, LOAD_CYCLES + 4000);
  t->drain_cycles = ASK_REPEAT_LATEST + 10000;
  t->dut_member = 0.0;
  t->peer_mc_share = 0.05;
  pt.drop_from = THE_DEVICE;
}

/* A give of the device as home is lost, the home takes it back and the peer's repeated ask gets another */
static void mc_permit_lost_give(test_t *t) {
  permit_loss_test(t, MSG_PERMIT_GIVE, 1, LOAD_CYCLES + 4000);
  t->drain_cycles = ASK_REPEAT_LATEST + 10000;
  t->mc_share = 0.0;
}

/* A done report to the device as source is lost, so the permit returns when its lease ends */
static void mc_permit_lost_done(test_t *t) {
  permit_loss_test(t, MSG_MC_DONE, 0, LOAD_CYCLES + (RECOVER_UNBOUND + RECOVER_SEND + RECOVER_LEASE + 8) * TICK);
  t->dut_member = 0.0;
  t->peer_mc_share = 0.05;
  pt.drop_to = THE_DEVICE;
}

/* A free to the device as home is lost, so the home takes the permit back when its home lease ends */
static void mc_permit_lost_free(test_t *t) {
  permit_loss_test(t, MSG_PERMIT_FREE, 1, LOAD_CYCLES + (RECOVER_HOME + 8) * TICK);
  t->mc_share = 0.0;
  pt.drop_to = THE_DEVICE;
}

/* Name the device as the sender or receiver of the lost message, once the configuration is known */
static void fix_drop_targets(void) {
  if (pt.drop_from == THE_DEVICE) pt.drop_from = env.cfg.dut_id;
  if (pt.drop_to == THE_DEVICE) pt.drop_to = env.cfg.dut_id;
}

static void lost_config_dut(test_t *t) {
  fix_drop_targets();
  permit_home_dut_config(t);
}

static void lost_config_peer(test_t *t) {
  fix_drop_targets();
  permit_home_peer_config(t);
}

static void mc_permit_lost_ask_setup(test_t *t) {
  mc_permit_lost_ask(t);
  t->config = lost_config_peer;
}

static void mc_permit_lost_give_setup(test_t *t) {
  mc_permit_lost_give(t);
  t->config = lost_config_dut;
}

static void mc_permit_lost_done_setup(test_t *t) {
  mc_permit_lost_done(t);
  t->config = lost_config_peer;
}

static void mc_permit_lost_free_setup(test_t *t) {
  mc_permit_lost_free(t);
  t->config = lost_config_dut;
}

/* The device in its own lossless multicast group, with a peer as the home */
static int self_group_finish(test_t *t) {
  int failed = permit_end_check() | multicast_delivered();
  uint64_t starts = 0;
  (void)t;
  for (int c = 0; c < MAX_CLASSES; c++) starts += env.dut_starts[c];
  tb_note("the device started %llu lossless multicast packets, %llu copies reached its own host", (unsigned long long)starts,
          (unsigned long long)env.mc_delivered[1]);
  if (!env.model_device && (!starts || !env.mc_delivered[1])) {
    tb_error("the device sent no lossless multicast to a group of its own");
    failed = 1;
  }
  return failed;
}

static void mc_permit_self_group(test_t *t) {
  permit_traffic(t);
  memset(&pt, 0, sizeof pt);
  t->dut_member = 1.0;
  t->mc_share = 0.25;
  t->traffic_cycles = LOAD_CYCLES + 20000;
  t->config = permit_home_peer_config;
  t->step = permit_events;
  t->read = permit_read;
  t->finish = self_group_finish;
}

/* Resets in mid-traffic with permits in flight, with the restart handshake on */
enum { PERMIT_RESET_AT = 6000, PERMIT_RESTART_REFRESH = 0x400, PERMIT_INIT_CYCLES = 16400 };

static void reset_config(test_t *t, int home) {
  (void)t;
  if (env.reset_count > 1) {
    env.cfg.restart_number = (env.cfg.restart_number + 1) & 0xff;
    tb_note("software writes restart number %u after the reset", env.cfg.restart_number);
  }
  permit_common_config(home);
}

static void reset_source_config(test_t *t) { reset_config(t, PEER_HOME); }

static void reset_home_config(test_t *t) { reset_config(t, env.cfg.dut_id); }

static void reset_events(test_t *t) {
  if (env_traffic_cycle() >= 0) env.restart_live = 1;
  permit_events(t);
}

static int reset_finish(test_t *t) {
  (void)t;
  if (env.reset_count < 2) {
    tb_error("the device was never reset");
    return 1;
  }
  return permit_end_check() | multicast_delivered();
}

static void permit_reset_test(test_t *t, int home_is_dut) {
  permit_traffic(t);
  memset(&pt, 0, sizeof pt);
  t->reset_at = PERMIT_RESET_AT;
  t->dut_member = 0.0;
  t->traffic_cycles = PERMIT_RESET_AT + PERMIT_INIT_CYCLES + (RECOVER_LEASE + 16) * TICK;

  /* An ask that reaches the home before the home sees the reset is lost, and only its repeat brings a permit */
  t->drain_cycles = ASK_REPEAT_LATEST + 10000;
  t->config = home_is_dut ? reset_home_config : reset_source_config;
  t->step = reset_events;
  t->read = permit_read;
  t->finish = reset_finish;
  env.restart_on = 1;
  env.restart_refresh = PERMIT_RESTART_REFRESH;
}

/* The device as a source is reset, and the peer home takes back what it held */
static void mc_permit_reset_source(test_t *t) {
  permit_reset_test(t, 0);
  t->peer_mc_share = 0.05;
}

/* The device as the home is reset, waits a home lease, and gives again */
static void mc_permit_reset_home(test_t *t) {
  permit_reset_test(t, 1);
  t->mc_share = 0.0;
}

/* 127 sources of maximum lossless multicast into the device as home after a plane failed */
enum { INCAST_FAIL_AT = 50, INCAST_SEND_AT = 3000, INCAST_FAILED_PLANE = 3, INCAST_GROUP = 4095 };

static void incast_fail_config(test_t *t) {
  (void)t;
  group_t *g = &env.cfg.group[INCAST_GROUP];
  memset(g, 0, sizeof *g);
  g->adapters[env.cfg.dut_id / 32] |= 1u << (env.cfg.dut_id % 32);
  g->lanes[env.cfg.dut_id] = 1;
  env.group_list[0] = INCAST_GROUP;
  env.group_count = 1;
  pt.home_is_dut = 1;
  permits_setup(env.cfg.dut_id, PERMIT_POOL_RESET, 1);
}

static void incast_fail_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  (void)t;
  if (cycle == INCAST_FAIL_AT) {
    tb_note("plane %d loses block lock on both device links", INCAST_FAILED_PLANE);
    env.link[2 * INCAST_FAILED_PLANE].lock = 0;
    env.link[2 * INCAST_FAILED_PLANE + 1].lock = 0;
    pt.plane_failed = 1;
  }
  if (cycle != INCAST_SEND_AT) return;
  tb_note("every peer sends one 9216-byte lossless multicast packet to group %d", INCAST_GROUP);
  for (int a = 0; a < env.cfg.adapters; a++) {
    if (a == env.cfg.dut_id) continue;
    packet_t *p = sb_new_mc_packet(a, -1, INCAST_GROUP, a % env.cfg.num_classes, MAX_PACKET);
    p->verdict = VERDICT_GOOD;
    sb_offer(p);
    adapter_enqueue(env.peer[a], p);
  }
}

static int incast_fail_finish(test_t *t) {
  int failed = permit_end_check();
  (void)t;
  tb_note("multicast: %llu of %d packets delivered at the device host with plane %d failed",
          (unsigned long long)env.mc_delivered[1], env.cfg.adapters - 1, INCAST_FAILED_PLANE);
  if (!pt.plane_failed || env.mc_delivered[1] != (uint64_t)(env.cfg.adapters - 1)) {
    tb_error("lossless multicast incast after a plane failure: %llu packets delivered, expected %d",
             (unsigned long long)env.mc_delivered[1], env.cfg.adapters - 1);
    failed = 1;
  }
  if (!env.model_device && (env_counter(CNT_ERO_PACKET_DROPS) || env_counter(CNT_ERO_LATE))) {
    tb_error("ERO_PACKET_DROPS %u and ERO_LATE %u in a lossless incast", env_counter(CNT_ERO_PACKET_DROPS),
             env_counter(CNT_ERO_LATE));
    failed = 1;
  }
  return failed;
}

static void mc_permit_incast_127_plane_fail(test_t *t) {
  memset(&pt, 0, sizeof pt);
  t->adapters = 128;
  t->cell_size = 128;
  t->credit_size = 512;
  t->ports_per_peer = 1;
  t->peer_breakout = 0x00;
  t->host_load = 0.2;
  t->peer_load = 0.2;
  t->max_size = 1500;
  t->loopback = 0.0;
  t->htx_ready = 1.0;
  t->skew_timeout = 0x3000;
  t->link_faults = 1;
  t->traffic_cycles = 15000;
  t->drain_cycles = 40000;
  t->config = incast_fail_config;
  t->step = incast_fail_events;
  t->read = permit_read;
  t->finish = incast_fail_finish;
}

/* A pool over half the egress buffer keeps permits off, and lossless multicast runs without them */
enum { REFUSED_POOL = 8, IRQ_PERMIT_REFUSED = 11, STATUS_SLOTS_SHIFT = 16 };

static uint32_t refused_irq;

static void refused_config(test_t *t) {
  (void)t;
  int slots = permit_pool_slots(REFUSED_POOL);
  tb_note("MC_PERMIT enabled with a pool of %d, which takes %d slots of the egress buffer", REFUSED_POOL, slots);
  apb_write(REG_MC_PERMIT, 1u | ((uint32_t)env.cfg.dut_id << 8) | ((uint32_t)REFUSED_POOL << 16) | (1u << 20));
}

static void refused_read(test_t *t) {
  permit_read(t);
  apb_read_to(REG_IRQ_STATUS, &refused_irq);
}

static int refused_finish(test_t *t) {
  int failed = multicast_delivered();
  uint32_t slots = (uint32_t)permit_pool_slots(REFUSED_POOL);
  uint32_t expect = 2u | (slots << STATUS_SLOTS_SHIFT);
  (void)t;
  if (env.model_device) return failed;
  tb_note("MCP_STATUS %08x, IRQ_STATUS %08x, MCP_GIVEN %u, MCP_UNMATCHED %u", pt.status_word, refused_irq, pt.given,
          pt.unmatched);
  if ((pt.status_word & 0x3fff0003u) != expect) {
    tb_error("MCP_STATUS reads %08x, expected permits off, the pool refused and %u slots (%08x)", pt.status_word,
             slots, expect);
    failed = 1;
  }
  if (!((refused_irq >> IRQ_PERMIT_REFUSED) & 1)) {
    tb_error("IRQ_STATUS reads %08x, cause %d of the refused pool is not set", refused_irq, IRQ_PERMIT_REFUSED);
    failed = 1;
  }
  if (pt.given || pt.unmatched) {
    tb_error("permit traffic with the pool refused: MCP_GIVEN %u, MCP_UNMATCHED %u", pt.given, pt.unmatched);
    failed = 1;
  }
  return failed;
}

static void mc_permit_pool_refused(test_t *t) {
  permit_traffic(t);
  memset(&pt, 0, sizeof pt);
  t->cell_size = 128;
  t->credit_size = 512;
  t->classes = 8;
  t->lossless = 0xff;
  t->traffic_cycles = LOAD_CYCLES + 4000;
  t->config = refused_config;
  t->step = permit_events;
  t->read = refused_read;
  t->finish = refused_finish;
}

/* Test table */
static test_t permit_tests[] = {
    {.name = "mc_permit_lost_ask", .setup = mc_permit_lost_ask_setup},
    {.name = "mc_permit_lost_give", .setup = mc_permit_lost_give_setup},
    {.name = "mc_permit_lost_done", .setup = mc_permit_lost_done_setup},
    {.name = "mc_permit_lost_free", .setup = mc_permit_lost_free_setup},
    {.name = "mc_permit_self_group", .setup = mc_permit_self_group},
    {.name = "mc_permit_reset_source", .setup = mc_permit_reset_source},
    {.name = "mc_permit_reset_home", .setup = mc_permit_reset_home},
    {.name = "mc_permit_incast_127_plane_fail", .setup = mc_permit_incast_127_plane_fail},
    {.name = "mc_permit_pool_refused", .setup = mc_permit_pool_refused},
};

test_t *permit_test_find(const char *name) {
  for (size_t i = 0; i < sizeof permit_tests / sizeof permit_tests[0]; i++)
    if (!strcmp(permit_tests[i].name, name)) return &permit_tests[i];
  return NULL;
}

void permit_test_list(void) {
  for (size_t i = 0; i < sizeof permit_tests / sizeof permit_tests[0]; i++) printf("  %s\n", permit_tests[i].name);
}
