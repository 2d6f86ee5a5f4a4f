/* Top-level tests */
#include <math.h>
#include <string.h>

#include "bvx_env.h"
#include "bvx_perf.h"

/* Settings shared by every test unless it changes them */
static void defaults(test_t *t) {
  t->adapters = 2;
  t->dut_id = -1;
  t->cell_size = 256;
  t->credit_size = 1024;
  t->classes = 8;
  t->breakout = 0x07;
  t->peer_breakout = 0x07;
  t->ports_per_peer = 4;
  t->lossless = 0xff;
  t->min_size = 64;
  t->max_size = 9216;
  t->host_load = 0.5;
  t->peer_load = 0.5;
  t->loopback = 0.25;
  t->htx_ready = 0.8;
  t->link_ready = 0.95;
  t->traffic_cycles = 20000;
  t->drain_cycles = 20000;
  t->skew = 200;
}

/* Unicast end to end */
static void uc_cell128(test_t *t) {
  t->cell_size = 128;
  t->credit_size = 512;
}

static void uc_cell192(test_t *t) {
  t->cell_size = 192;
  t->credit_size = 2048;
  t->breakout = 0x01;
  t->peer_breakout = 0x01;
}

static void uc_cell256_one_class(test_t *t) {
  t->cell_size = 256;
  t->credit_size = 4096;
  t->classes = 1;
  t->breakout = 0x00;
  t->peer_breakout = 0x7f;
}

static void uc_8x50g(test_t *t) {
  t->cell_size = 192;
  t->classes = 1;
  t->breakout = 0x7f;
  t->peer_breakout = 0x00;
  t->htx_ready = 0.5;
}

static void uc_mixed_breakout(test_t *t) {
  t->cell_size = 128;
  t->breakout = 0x0b;
  t->peer_breakout = 0x05;
  t->min_size = 64;
  t->max_size = 1500;
}

static void uc_128_adapters(test_t *t) {
  t->adapters = 128;
  t->cell_size = 128;
  t->ports_per_peer = 3;
  t->peer_breakout = 0x7f;
  t->loopback = 0.05;
  t->traffic_cycles = 15000;
}

static void uc_backpressure(test_t *t) {
  t->cell_size = 192;
  t->htx_ready = 0.3;
  t->link_ready = 0.6;
  t->pause_rate = 0.0005;
  t->max_size = 4000;
}

static void uc_skew(test_t *t) {
  t->cell_size = 128;
  t->skew = 800;
  t->max_size = 2000;
  t->seq_start = 0xfe70;
}

/* Cell loss in the planes */
static int plane_loss_finish(test_t *t) {
  int failed = 0;
  uint32_t skipped = env_counter(CNT_ERO_SKIPPED);
  uint32_t drops = env_counter(CNT_ERO_PACKET_DROPS);
  (void)t;
  if (env.model_device) return 0;
  tb_note("planes lost %llu data cells toward the device, ERO_SKIPPED %u, ERO_PACKET_DROPS %u, ERO_LATE %u",
          (unsigned long long)env.lost_to_dut, skipped, drops, env_counter(CNT_ERO_LATE));
  uint64_t low, high;
  rebase_skips(&low, &high);
  if (skipped < env.lost_to_dut + low || skipped > env.lost_to_dut + high) {
    tb_error("ERO_SKIPPED is %u, the planes lost %llu cells toward the device and rebasing skips %llu to %llu",
             skipped, (unsigned long long)env.lost_to_dut, (unsigned long long)low, (unsigned long long)high);
    failed = 1;
  }
  if (drops > (uint32_t)env.lost_to_dut) {
    tb_error("ERO_PACKET_DROPS is %u, more than the %llu lost cells", drops, (unsigned long long)env.lost_to_dut);
    failed = 1;
  }
  if (env_counter(CNT_ERO_LATE)) {
    tb_error("ERO_LATE is %u with skew below the timeout", env_counter(CNT_ERO_LATE));
    failed = 1;
  }
  return failed;
}

static void plane_loss(test_t *t) {
  t->cell_size = 128;
  t->max_size = 1500;
  t->loss = 0.002;
  t->control_loss = 0.02;
  t->traffic_cycles = 24000;
  t->finish = plane_loss_finish;
}

/* Sixteen sources onto one 100G port */
static int incast_finish(test_t *t) {
  uint64_t total = 0;
  int sources = 0;
  double worst = 0.0;
  (void)t;
  for (int a = 0; a < env.cfg.adapters; a++)
    if (a != env.cfg.dut_id) {
      total += env.window_source_bytes[a];
      sources++;
    }
  double mean = sources ? (double)total / sources : 0.0;
  for (int a = 0; a < env.cfg.adapters; a++)
    if (a != env.cfg.dut_id && mean > 0) {
      double share = (double)env.window_source_bytes[a] / mean - 1.0;
      if (fabs(share) > fabs(worst)) worst = share;
    }
  int ok = mean > 0 && fabs(worst) <= 0.05;
  printf("make top-test %s: %d sources onto one 100G port, %.1f Gb/s delivered, largest deviation from an equal "
         "share %.1f%%, target 5%%, over %llu cycles: %s\n",
         t->name, sources, gbps(total, env.window_start), 100.0 * worst, (unsigned long long)env.window_start,
         ok ? "met" : "missed");
  return !ok;
}

static void incast_fairness(test_t *t) {
  t->adapters = 17;
  t->cell_size = 128;
  t->credit_size = 512;
  t->classes = 1;
  t->breakout = 0x07;
  t->peer_breakout = 0x00;
  t->ports_per_peer = 1;
  t->min_size = 256;
  t->max_size = 1500;
  t->host_load = 0.0;
  t->peer_load = 0.4;
  t->incast = 1;
  t->htx_ready = 1.0;
  t->traffic_cycles = 200000;
  t->measure = 1;
  t->finish = incast_finish;
}

/* Host receive checks */
static void host_errors(test_t *t) {
  t->bad_rate = 0.25;
  t->max_size = 2000;
  t->traffic_cycles = 10000;
}

/* Reset in mid-traffic */
static void reset_mid_traffic(test_t *t) {
  t->reset_at = 6000;
  t->traffic_cycles = 16000;
  t->max_size = 3000;
}

/* Links going down and returning */
static uint64_t data_cells_at_return[MAX_LINKS];

static void link_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  (void)t;
  if (cycle == 3000) {
    tb_note("link 5 loses block lock");
    env.link[5].lock = 0;
  }
  if (cycle == 7000) {
    tb_note("link 5 regains block lock");
    env.link[5].lock = 1;
    env.link[5].reach_due = 1;
  }
  if (cycle == 10000) {
    tb_note("plane 3 loses block lock on links 6 and 7");
    env.link[6].lock = 0;
    env.link[7].lock = 0;
  }
  if (cycle == 14000) {
    tb_note("plane 3 regains block lock");
    for (int l = 6; l < 8; l++) {
      env.link[l].lock = 1;
      env.link[l].reach_due = 1;
    }
  }
  if (cycle == 20000)
    for (int l = 0; l < NUM_LINKS; l++) data_cells_at_return[l] = env.link[l].cells_out;
}

static int link_events_finish(test_t *t) {
  int failed = 0;
  uint32_t flushed = 0;
  (void)t;
  if (env.model_device) return 0;
  for (int l = 0; l < NUM_LINKS; l++) {
    uint32_t downs = env_link_counter(l, LCNT_DOWN);
    uint32_t expect = (l == 5 || l == 6 || l == 7) ? 1 : 0;
    flushed += env_link_counter(l, LCNT_FLUSHED);
    if (downs != expect) {
      tb_error("link %d: LNK_DOWN is %u, expected %u", l, downs, expect);
      failed = 1;
    }
    if (env.link[l].cells_out <= data_cells_at_return[l] + 2) {
      tb_error("link %d carried no cells after every link had returned", l);
      failed = 1;
    }
  }
  sb_allow_any(1, (int)flushed);
  return failed;
}

static void link_down_up(test_t *t) {
  t->cell_size = 128;
  t->traffic_cycles = 26000;
  t->max_size = 2000;
  t->step = link_events;
  t->finish = link_events_finish;
  t->link_faults = 1;
}

/* Corrupted cells toward the device */
static int link_errors_finish(test_t *t) {
  int failed = 0;
  (void)t;
  if (env.model_device) return 0;
  for (int l = 0; l < NUM_LINKS; l++) {
    dut_link_t *link = &env.link[l];
    uint32_t hec = env_link_counter(l, LCNT_HEC_ERRORS);
    uint32_t crc = env_link_counter(l, LCNT_CRC_ERRORS);
    if (crc != (uint32_t)link->crc_injected || hec != (uint32_t)link->hec_injected) {
      tb_error("link %d: %llu CRC and %llu header faults injected, LNK_CRC_ERRORS %u, LNK_HEC_ERRORS %u", l,
               (unsigned long long)link->crc_injected, (unsigned long long)link->hec_injected, crc, hec);
      failed = 1;
    }
  }
  return failed;
}

static void link_errors(test_t *t) {
  t->cell_size = 192;
  t->max_size = 1500;
  t->corrupt = 0.003;
  t->finish = link_errors_finish;
}

/* Breakout change on a drained lane group beside a loaded one */
static int breakout_state;
static uint64_t breakout_time;
static uint64_t lane4_at_change[2];

static void breakout_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  config_t *c = &env.cfg;
  int dut = c->dut_id;
  (void)t;
  if (cycle < 0) return;
  if (breakout_state == 0 && cycle == 3000) {
    tb_note("stopping traffic from and to the ports at lanes 4 and 6");
    env.quiet_lanes = 0x50;
    breakout_state = 1;
  } else if (breakout_state == 1 && cycle % 256 == 0 && sb_pending_lanes(0x50) == 0) {
    int old_port = global_port(dut, 6);
    tb_note("lanes 4 and 6 drained, joining them into one 200G port at lane 4");
    apb_write(REG_BREAKOUT, c->breakout[dut] | ((c->lane_enable[dut] & ~0x50u) << 8));
    apb_write(REG_BREAKOUT, 0x03u | ((c->lane_enable[dut] & ~0x50u) << 8));
    if (old_port >= 0) {
      apb_write(REG_PORT_MAP + 4u * (unsigned)old_port, 0);
      c->port_map[old_port].valid = 0;
    }
    apb_write(REG_BREAKOUT, 0x03u | (((c->lane_enable[dut] & ~0x50u) | 0x10u) << 8));
    breakout_state = 2;
  } else if (breakout_state == 2 && apb_idle()) {
    c->breakout[dut] = 0x03;
    c->lane_enable[dut] = (c->lane_enable[dut] & ~0x50u) | 0x10u;
    env.quiet_lanes = 0;
    lane4_at_change[0] = env.lane_received[4];
    lane4_at_change[1] = env.lane_delivered[4];
    breakout_time = env.now;
    tb_note("the 200G port at lane 4 carries traffic again");
    breakout_state = 3;
  }
}

static int breakout_finish(test_t *t) {
  (void)t;
  if (breakout_state != 3) {
    tb_error("the lane group never drained for the breakout change (state %d)", breakout_state);
    return 1;
  }
  uint64_t in = env.lane_received[4] - lane4_at_change[0];
  uint64_t out = env.lane_delivered[4] - lane4_at_change[1];
  tb_note("after the change the port at lane 4 took %llu packets and delivered %llu", (unsigned long long)in,
          (unsigned long long)out);
  if (!in || !out) {
    tb_error("the new 200G port at lane 4 carried no traffic after the change");
    return 1;
  }
  return 0;
}

static void breakout_change(test_t *t) {
  t->cell_size = 192;
  t->breakout = 0x07;
  t->max_size = 3000;
  t->traffic_cycles = 24000;
  t->step = breakout_events;
  t->finish = breakout_finish;
}

/* One plane disabled by software under load, plane 3 of eight or plane 0 of two */
static uint64_t data_cells_at_disable[MAX_LINKS];

static int disabled_plane(void) { return NUM_PLANES / 2 - 1; }

static void plane_disable_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  int p = disabled_plane();
  (void)t;
  if (cycle == 2000) {
    tb_note("disabling plane %d under load", p);
    apb_write(REG_LINK_ENABLE, ((1u << NUM_LINKS) - 1) | ((((1u << NUM_PLANES) - 1) & ~(1u << p)) << 16));
    env.plane[p].disabled = 1;
  }
  if (cycle == 4000)
    for (int l = 0; l < NUM_LINKS; l++) data_cells_at_disable[l] = env.link[l].data_out;
}

static int plane_drained(void) {
  int failed = 0;
  int p = disabled_plane();
  if (env.model_device) return 0;
  for (int l = 2 * p; l < 2 * p + 2; l++)
    if (env.link[l].data_out != data_cells_at_disable[l]) {
      tb_error("link %d sent %llu data cells after plane %d was disabled and drained", l,
               (unsigned long long)(env.link[l].data_out - data_cells_at_disable[l]), p);
      failed = 1;
    }
  return failed;
}

/* Throughput */
static double bus_bound(int size) {
  int beats = (size + HOST_BYTES - 1) / HOST_BYTES;
  return (double)size * 8.0 * 0.533 / beats;
}

static int throughput_finish(test_t *t) {
  int size = t->min_size;
  double bound = bus_bound(size);
  double target = bound < 400.0 ? bound : 400.0;
  uint64_t cycles = env.window_start;
  double rx = gbps(env.window_bytes[0], cycles);
  double tx = gbps(env.window_bytes[1], cycles);
  int ok = rx >= 0.99 * target && tx >= 0.99 * target;
  printf("make top-test %s: %d-byte packets, host receive %.1f Gb/s delivered (%.1f offered), host transmit %.1f "
         "Gb/s (%.1f offered), target %.1f Gb/s%s, over %llu cycles: %s\n",
         t->name, size, rx, gbps(env.window_offered[0], cycles), tx, gbps(env.window_offered[1], cycles), target,
         bound < 400.0 ? " (host-bus bound, one packet segment per beat)" : "", (unsigned long long)cycles,
         ok ? "met" : "missed");
  return !ok;
}

static void throughput(test_t *t, int size) {
  double bound = bus_bound(size);
  double load = bound < 400.0 ? bound / 400.0 : 1.0;
  t->adapters = 16;
  t->cell_size = 256;
  t->credit_size = 2048;
  t->breakout = 0x00;
  t->peer_breakout = 0x00;
  t->ports_per_peer = 1;
  t->min_size = t->max_size = size;
  t->host_load = load;
  t->peer_load = load;
  t->loopback = 0.0;
  t->htx_ready = 1.0;
  t->link_ready = 1.0;
  t->skew = 100;
  t->skew_timeout = 0x200;
  t->traffic_cycles = 30000;
  t->measure = 1;
  t->finish = throughput_finish;
}

static int one_beat_finish(test_t *t) {
  uint64_t cycles = env.window_start;
  double rx = cycles ? (double)env.window_packets[0] / cycles : 0.0;
  double tx = cycles ? (double)env.window_packets[1] / cycles : 0.0;
  int ok = rx >= 0.99 && tx >= 0.99;
  printf("make top-test %s: 64-byte packets, host receive %.3f packets per cycle delivered, host transmit %.3f "
         "packets per cycle, target 1 packet per cycle, over %llu cycles: %s\n",
         t->name, rx, tx, (unsigned long long)cycles, ok ? "met" : "missed");
  return !ok;
}

/* Throughput in steady state, sized by perf_plan once the setup is complete */
static void steady_throughput(test_t *t, int size) {
  throughput(t, size);
  t->measure = 0;
  t->steady = 1;
  t->finish = perf_finish;
}

static int rate_finish(test_t *t) { return t->steady ? perf_finish(t) : throughput_finish(t); }

static int plane_down_finish(test_t *t) { return rate_finish(t) | plane_drained(); }

static void tput_1500_plane_down(test_t *t) {
  steady_throughput(t, 1500);
  t->step = plane_disable_events;
  t->finish = plane_down_finish;
}

static void tput_256(test_t *t) { steady_throughput(t, 256); }
static void tput_257(test_t *t) { steady_throughput(t, 257); }
static void tput_281(test_t *t) { steady_throughput(t, 281); }
static void tput_282(test_t *t) { steady_throughput(t, 282); }
static void tput_512(test_t *t) { steady_throughput(t, 512); }
static void tput_1500(test_t *t) { steady_throughput(t, 1500); }
static void tput_9216(test_t *t) { steady_throughput(t, 9216); }

/* One-beat packets over the 2 us loop need about 4,000 packets in flight and in reorder alone, so the peers may
   hold four times the default backlog. Otherwise their queues run dry and the test measures its own traffic. */
static void tput_one_beat(test_t *t) {
  steady_throughput(t, 64);
  t->host_load = 1.2;
  t->peer_load = 1.2;
  t->peer_backlog = 16000;
}

static void tput_one_beat_single_voq(test_t *t) {
  tput_one_beat(t);
  t->adapters = 2;
  t->classes = 1;
}

/* 128 adapters, eight 50G device ports and eight classes, 256-byte packets */
enum { WIDE_SETTLE = 6500, WIDE_WINDOW = 9000, WIDE_SAMPLES = 256, WIDE_BACKLOG = 1 << 30 };

static struct {
  int start;
  int length;
  int taken;
  uint64_t time[2];
  uint32_t status[2];
  uint32_t dropped[2][MAX_LINKS];
  uint32_t occupancy[WIDE_SAMPLES];
  int samples;
  uint64_t starved;
  uint64_t peer_cycles;
} wide;

/* Read the counters at the window edges and sample the egress buffer and the peers' credit inside it */
static void wide_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  int dut = env.cfg.dut_id;
  if (cycle < 0 || wide.taken == 2) return;
  if (!wide.length) {
    wide.start = WIDE_SETTLE;
    wide.length = WIDE_WINDOW;
    if (t->steady) perf_window(&wide.start, &wide.length);
  }
  if (cycle < wide.start) return;

  int64_t offset = cycle - wide.start;
  int edge = offset == 0 ? 0 : offset == wide.length - 1 ? 1 : -1;
  if (edge >= 0) {
    wide.time[edge] = env.now;
    wide.taken = edge + 1;
    if (!env.model_device) {
      apb_read_to(REG_COUNTERS + 4u * CNT_ECS_STATUS, &wide.status[edge]);
      for (int l = 0; l < NUM_LINKS; l++)
        apb_read_to(REG_LINK_COUNTERS + LINK_COUNTER_STRIDE * (unsigned)l + 4u * LCNT_MSG_DROPPED,
                    &wide.dropped[edge][l]);
    }
    if (edge) return;
  }

  int interval = wide.length / WIDE_SAMPLES;
  if (!env.model_device && offset % interval == 0 && wide.samples < WIDE_SAMPLES)
    apb_read_to(REG_EGR_OCCUPANCY, &wide.occupancy[wide.samples++]);
  for (int a = 0; a < env.cfg.adapters; a++)
    if (a != dut && env.peer[a]) {
      wide.peer_cycles++;
      wide.starved += (uint64_t)adapter_starved(env.peer[a], dut);
    }
}

/* The rate rule of the other throughput tests, with the figures that show where a miss comes from */
static int wide_finish(test_t *t) {
  if (wide.taken != 2) {
    tb_error("%s: the window of %d cycles after %d did not complete", t->name, wide.length, wide.start);
    return 1;
  }
  double span = (double)(wide.time[1] - wide.time[0]);
  double starved = wide.peer_cycles ? (double)wide.starved / wide.peer_cycles : 0.0;
  tb_note("%s: the peers held packets for the device and no credit for them in %.1f%% of their cycles", t->name,
          100.0 * starved);
  if (!env.model_device) {
    uint32_t dropped = 0, largest = 0;
    double mean = 0.0;
    for (int l = 0; l < NUM_LINKS; l++) dropped += wide.dropped[1][l] - wide.dropped[0][l];
    for (int k = 0; k < wide.samples; k++) {
      uint32_t slots = wide.occupancy[k] & 0x3fffu;
      mean += (double)slots / wide.samples;
      if (slots > largest) largest = slots;
    }
    tb_note("%s: egress occupancy %.0f slots on average and %u at most of %d, %.3f flow statuses received per "
            "cycle (ECS_STATUS), %.3f messages dropped per cycle for a full message buffer (LNK_MSG_DROPPED)",
            t->name, mean, largest, sizes.egress_slots, (double)(wide.status[1] - wide.status[0]) / span,
            dropped / span);
  }
  return rate_finish(t);
}

/* Every peer keeps what it has not been granted in its own VOQs, with no shared limit on the backlog, and offers
   2% more than the device can take. The credit scheduler registers keep their reset values. */
static void tput_128_adapters(test_t *t) {
  memset(&wide, 0, sizeof wide);
  steady_throughput(t, 256);
  t->adapters = 128;
  t->cell_size = 128;
  t->credit_size = 2048;
  t->classes = 8;
  t->breakout = 0x7f;
  t->peer_breakout = 0x7f;
  t->ports_per_peer = 3;
  t->host_load = 1.0;
  t->peer_load = 1.02;
  t->peer_backlog = WIDE_BACKLOG;
  t->skew = 100;
  t->skew_timeout = 700;
  t->traffic_cycles = WIDE_SETTLE + WIDE_WINDOW;
  t->measure_from = WIDE_SETTLE;
  t->step = wide_events;
  t->finish = wide_finish;
}

/* Multicast mixed with unicast */
static void multicast(test_t *t, int cell, int classes) {
  t->adapters = 16;
  t->cell_size = cell;
  t->credit_size = cell == 128 ? 512 : cell == 192 ? 2048 : 1024;
  t->classes = classes;
  t->max_size = 3000;
  t->groups = 24;
  t->dut_member = 0.5;
  t->mc_share = 0.25;
  t->peer_mc_share = 0.2;
  t->host_load = 1.0;
  t->peer_load = 0.5;
  t->loopback = 0.0;
  t->htx_ready = 0.9;
  t->traffic_cycles = 20000;
}

static int multicast_finish(test_t *t) {
  (void)t;
  uint64_t late = 0;
  for (int a = 0; a < env.cfg.adapters; a++)
    if (env.peer[a] && (a != env.cfg.dut_id || env.model_device)) late += env.peer[a]->mc_late_cells;
  tb_note("multicast: %llu copies delivered at peers, %llu at the device host, %llu late multicast cells in the models",
          (unsigned long long)env.mc_delivered[0], (unsigned long long)env.mc_delivered[1], (unsigned long long)late);
  if (!env.mc_delivered[0] || (!env.model_device && !env.mc_delivered[1])) {
    tb_error("multicast carried no traffic");
    return 1;
  }
  return 0;
}

static void mc_cell128(test_t *t) {
  multicast(t, 128, 8);
  t->finish = multicast_finish;
}

static void mc_cell192(test_t *t) {
  multicast(t, 192, 8);
  t->finish = multicast_finish;
}

static void mc_cell256(test_t *t) {
  multicast(t, 256, 8);
  t->finish = multicast_finish;
}

static void mc_cell128_one_class(test_t *t) {
  multicast(t, 128, 1);
  t->finish = multicast_finish;
}

static void mc_cell192_one_class(test_t *t) {
  multicast(t, 192, 1);
  t->finish = multicast_finish;
}

static void mc_cell256_one_class(test_t *t) {
  multicast(t, 256, 1);
  t->finish = multicast_finish;
}

static int mc_plane_down_finish(test_t *t) { return multicast_finish(t) | plane_drained(); }

static void mc_plane_down_cell128(test_t *t) {
  multicast(t, 128, 8);
  t->step = plane_disable_events;
  t->finish = mc_plane_down_finish;
}

static void mc_plane_down_cell256_one_class(test_t *t) {
  multicast(t, 256, 1);
  t->step = plane_disable_events;
  t->finish = mc_plane_down_finish;
}

/* Unicast and multicast split under saturation */
static int split_finish(test_t *t) {
  uint64_t uc = env.window_cell_bytes[0];
  uint64_t mc = env.window_cell_bytes[1];
  double programmed = (double)t->mc_weight / (t->uc_weight + t->mc_weight);
  double share = uc + mc ? (double)mc / (double)(uc + mc) : 0.0;
  double deviation = share / programmed - 1.0;
  int ok = uc && mc && fabs(deviation) <= 0.05;
  printf("make top-test %s: unicast %.1f Gb/s, multicast %.1f Gb/s sent to the links, multicast share %.3f against "
         "%.3f programmed (weights %d:%d), deviation %.1f%%, target 5%%, over %llu cycles: %s\n",
         t->name, gbps(uc, env.window_start), gbps(mc, env.window_start), share, programmed, t->uc_weight,
         t->mc_weight, 100.0 * deviation, (unsigned long long)env.window_start, ok ? "met" : "missed");
  return !ok;
}

static void split(test_t *t, int cell, int classes) {
  t->adapters = 16;
  t->cell_size = cell;
  t->credit_size = 2048;
  t->classes = classes;
  t->breakout = 0x00;
  t->peer_breakout = 0x00;
  t->ports_per_peer = 1;
  t->lossless = 0x00;
  t->min_size = 256;
  t->max_size = 1500;
  t->groups = 16;
  t->dut_member = 0.0;
  t->mc_share = 0.5;
  t->host_load = 1.0;
  t->peer_load = 0.2;
  t->loopback = 0.0;
  t->htx_ready = 1.0;
  t->link_ready = 0.25;
  t->uc_weight = 3;
  t->mc_weight = 1;
  t->traffic_cycles = 30000;
  t->measure = 1;
  t->finish = split_finish;
}

static void mc_split_cell128(test_t *t) { split(t, 128, 8); }
static void mc_split_cell192_one_class(test_t *t) { split(t, 192, 1); }
static void mc_split_cell256(test_t *t) { split(t, 256, 8); }

/* Enable lossless multicast permits on the device and every peer, with one home and no reset wait at the start */
static void permits_enable(int home, int pool) { permits_setup(home, pool, env.reset_count == 1); }

/* Check that every permit went back to its pool and every bound packet was reported done */
static int permit_finish(void) {
  int failed = 0;
  uint64_t asks = 0, starts = 0, waits = 0, wait_cycles = 0;
  for (int c = 0; c < MAX_CLASSES; c++) {
    if (!((env.cfg.lossless >> c) & 1) || c >= env.cfg.num_classes) continue;
    asks += env.dut_asks[c];
    starts += env.dut_starts[c];
    if (env.permit_home == env.cfg.dut_id && env.permit_gives[c] != env.permit_frees[c]) {
      tb_error("class %d: the device as home gave %llu permits and got %llu back", c,
               (unsigned long long)env.permit_gives[c], (unsigned long long)env.permit_frees[c]);
      failed = 1;
    }
    if (env.permit_home != env.cfg.dut_id && !env.model_device &&
        (env.dut_frees[c] != env.dut_starts[c] || permit_dut_held(c))) {
      tb_error("class %d: the device started %llu lossless multicast packets, freed %llu permits and holds %d", c,
               (unsigned long long)env.dut_starts[c], (unsigned long long)env.dut_frees[c], permit_dut_held(c));
      failed = 1;
    }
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
  }
  for (int a = 0; a < env.cfg.adapters; a++)
    if (env.peer[a]) {
      waits += env.peer[a]->permit_waits;
      if (env.peer[a]->permit_wait_cycles > wait_cycles) wait_cycles = env.peer[a]->permit_wait_cycles;
    }
  int peak = 0;
  for (int c = 0; c < MAX_CLASSES; c++)
    if (env.permit_peak[c] > peak) peak = env.permit_peak[c];
  if (!env.model_device) {
    uint64_t given = 0;
    for (int c = 0; c < MAX_CLASSES; c++) given += env.permit_gives[c];
    if (env.permit_home != env.cfg.dut_id) given = 0;
    if (env_counter(CNT_MCP_GIVEN) != (uint32_t)given || env_counter(CNT_MCP_UNMATCHED)) {
      tb_error("MCP_GIVEN reads %u and MCP_UNMATCHED %u, the peers received %llu permits from the device and sent "
               "nothing it could not match",
               env_counter(CNT_MCP_GIVEN), env_counter(CNT_MCP_UNMATCHED), (unsigned long long)given);
      failed = 1;
    }
  }
  tb_note("permits: device asked %llu times and started %llu lossless multicast packets, sent %llu done reports; "
          "peers waited %llu times, longest wait %llu cycles, at most %d permits of one class out from the device",
          (unsigned long long)asks, (unsigned long long)starts, (unsigned long long)env.dut_dones_out,
          (unsigned long long)waits, (unsigned long long)wait_cycles, peak);
  return failed;
}

/* Lossless multicast of maximum size from every peer into the device */
static int incast_group;

static void mc_incast_config(test_t *t) {
  (void)t;
  group_t *g = &env.cfg.group[incast_group];
  memset(g, 0, sizeof *g);
  g->adapters[env.cfg.dut_id / 32] |= 1u << (env.cfg.dut_id % 32);
  g->lanes[env.cfg.dut_id] = 1;
  env.group_list[0] = incast_group;
  env.group_count = 1;
  permits_enable(env.cfg.dut_id, PERMIT_POOL_RESET);
}

static void mc_incast_events(test_t *t) {
  (void)t;
  if (env_traffic_cycle() != 100) return;
  tb_note("every peer sends one 9216-byte lossless multicast packet to group %d", incast_group);
  for (int a = 0; a < env.cfg.adapters; a++) {
    if (a == env.cfg.dut_id) continue;
    packet_t *p = sb_new_mc_packet(a, -1, incast_group, a % env.cfg.num_classes, MAX_PACKET);
    p->verdict = VERDICT_GOOD;
    sb_offer(p);
    adapter_enqueue(env.peer[a], p);
  }
}

static int mc_incast_finish(test_t *t) {
  int failed = permit_finish();
  (void)t;
  tb_note("multicast: %llu of %d packets delivered at the device host", (unsigned long long)env.mc_delivered[1],
          env.cfg.adapters - 1);
  if (env.mc_delivered[1] != (uint64_t)(env.cfg.adapters - 1)) {
    tb_error("lossless multicast incast: %llu packets delivered, expected %d", (unsigned long long)env.mc_delivered[1],
             env.cfg.adapters - 1);
    failed = 1;
  }
  if (env.model_device) return failed;
  tb_note("device: ERO_PACKET_DROPS %u, ERO_LATE %u, EOQ_STALLS %u", env_counter(CNT_ERO_PACKET_DROPS),
          env_counter(CNT_ERO_LATE), env_counter(CNT_EOQ_STALLS));
  if (env_counter(CNT_ERO_PACKET_DROPS) || env_counter(CNT_ERO_LATE) || env_counter(CNT_EOQ_STALLS)) {
    tb_error("lossless multicast incast dropped or stalled at the device");
    failed = 1;
  }
  return failed;
}

static void mc_incast_127(test_t *t) {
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
  t->traffic_cycles = 12000;
  t->drain_cycles = 40000;
  t->config = mc_incast_config;
  t->step = mc_incast_events;
  t->finish = mc_incast_finish;
  incast_group = 4095;
}

/* The device as a lossless multicast source beside unicast, with a peer as the home */
enum { PERMIT_PEER_HOME = 3 };

static void mc_permit_source_config(test_t *t) {
  (void)t;
  permits_enable(PERMIT_PEER_HOME, PERMIT_POOL_RESET);
}

static int mc_permit_source_finish(test_t *t) {
  int failed = permit_finish();
  uint64_t starts = 0;
  (void)t;
  for (int c = 0; c < MAX_CLASSES; c++) starts += env.dut_starts[c];
  tb_note("multicast: %llu copies delivered at peers", (unsigned long long)env.mc_delivered[0]);
  if (!env.mc_delivered[0] || (!env.model_device && !starts)) {
    tb_error("the device started %llu lossless multicast packets, the peers received %llu copies",
             (unsigned long long)starts, (unsigned long long)env.mc_delivered[0]);
    failed = 1;
  }
  return failed;
}

static void mc_permit_source(test_t *t) {
  multicast(t, 256, 8);
  t->dut_member = 0.0;
  t->mc_share = 0.15;
  t->peer_mc_share = 0.05;
  t->traffic_cycles = 15000;
  t->drain_cycles = 30000;
  t->config = mc_permit_source_config;
  t->finish = mc_permit_source_finish;
}

/* One permit per class in the pool, so that the sources queue at the device as the home */
static void mc_permit_pool_one_config(test_t *t) {
  (void)t;
  permits_enable(env.cfg.dut_id, 1);
}

static int mc_permit_pool_one_finish(test_t *t) {
  int failed = multicast_finish(t) | permit_finish();
  uint64_t waits = 0;
  int peak = 0;
  for (int a = 0; a < env.cfg.adapters; a++)
    if (env.peer[a]) waits += env.peer[a]->permit_waits;
  for (int c = 0; c < MAX_CLASSES; c++)
    if (env.permit_peak[c] > peak) peak = env.permit_peak[c];
  if (!waits || (!env.model_device && peak != 1)) {
    tb_error("with one permit per class, %llu asks found the pool empty and %d permits were out at the peak", 
             (unsigned long long)waits, peak);
    failed = 1;
  }
  return failed;
}

static void mc_permit_pool_one(test_t *t) {
  multicast(t, 128, 2);
  t->dut_member = 1.0;
  t->groups = 8;
  t->mc_share = 0.0;
  t->peer_mc_share = 0.15;
  t->host_load = 0.5;
  t->peer_load = 0.3;
  t->traffic_cycles = 15000;
  t->drain_cycles = 40000;
  t->config = mc_permit_pool_one_config;
  t->finish = mc_permit_pool_one_finish;
}

/* Multicast after a long idle gap, its first cell on the slowest plane */
enum { REBASE_SOURCE = 1, REBASE_PEER = 3, REBASE_ADVANCE = 36000 };

static int rebase_state;
static unsigned rebase_start_seq;
static uint64_t rebase_last_time;

static void mc_rebase_config(test_t *t) {
  (void)t;
  int dut = env.cfg.dut_id;
  group_t *near = &env.cfg.group[100];
  group_t *far = &env.cfg.group[200];
  memset(near, 0, sizeof *near);
  memset(far, 0, sizeof *far);
  near->adapters[0] = (1u << dut) | (1u << REBASE_PEER);
  near->lanes[dut] = 1;
  near->lanes[REBASE_PEER] = (uint8_t)group_lanes(-1, REBASE_PEER);
  far->adapters[0] = 1u << REBASE_PEER;
  far->lanes[REBASE_PEER] = near->lanes[REBASE_PEER];
  env.group_list[0] = 100;
  env.group_list[1] = 200;
  env.group_count = 2;
}

static void send_mc(int group, int length, int tclass) {
  packet_t *p = sb_new_mc_packet(REBASE_SOURCE, -1, group, tclass, length);
  p->verdict = VERDICT_GOOD;
  sb_offer(p);
  adapter_enqueue(env.peer[REBASE_SOURCE], p);
}

static void mc_rebase_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  adapter_t *a = env.peer[REBASE_SOURCE];
  int tclass = env.cfg.num_classes - 1;
  (void)t;
  if (cycle < 0) return;
  if (rebase_state == 0 && cycle == 200) {
    tb_note("adapter %d sends one multicast packet to the device", REBASE_SOURCE);
    send_mc(100, 3 * env.cfg.cell_size, tclass);
    rebase_state = 1;
  } else if (rebase_state == 1 && cycle == 1000) {
    tb_note("adapter %d starts %d multicast cells to a group without the device", REBASE_SOURCE, REBASE_ADVANCE);
    rebase_start_seq = a->mc_seq;
    rebase_state = 2;
  } else if (rebase_state == 2) {
    unsigned advanced = (a->mc_seq - rebase_start_seq) & SEQ_MASK;
    if (advanced >= REBASE_ADVANCE) {
      tb_note("multicast sequence of adapter %d advanced by %u", REBASE_SOURCE, advanced);
      rebase_last_time = env.now;
      rebase_state = 3;
    } else if (!a->mc_head[tclass]) {
      send_mc(200, MAX_PACKET, tclass);
    }
  } else if (rebase_state == 3 && !a->current && env.now >= rebase_last_time + 2000) {
    tb_note("adapter %d sends a two-cell multicast packet to the device, first cell on plane 7, second on plane 0",
            REBASE_SOURCE);
    a->force_plane = 7;
    a->force_cells = 2;
    send_mc(100, env.cfg.cell_size + 16, tclass);
    rebase_state = 4;
  }
}

static int mc_rebase_finish(test_t *t) {
  int failed = multicast_finish(t);
  if (rebase_state != 4) {
    tb_error("the idle multicast sequence did not complete (state %d)", rebase_state);
    failed = 1;
  }
  if (env.model_device) return failed;
  tb_note("device: ERO_LATE %u, ERO_PACKET_DROPS %u", env_counter(CNT_ERO_LATE), env_counter(CNT_ERO_PACKET_DROPS));
  if (env_counter(CNT_ERO_LATE) || env_counter(CNT_ERO_PACKET_DROPS)) {
    tb_error("multicast after an idle gap was dropped as late or partial");
    failed = 1;
  }
  return failed;
}

static void mc_idle_rebase(test_t *t, int cell, int classes) {
  t->adapters = 4;
  t->cell_size = cell;
  t->credit_size = 1024;
  t->classes = classes;
  t->skew = 800;
  t->max_size = 1500;
  t->host_load = 0.2;
  t->peer_load = 0.2;
  t->traffic_cycles = 70000;
  t->config = mc_rebase_config;
  t->step = mc_rebase_events;
  t->finish = mc_rebase_finish;
}

static void mc_idle_rebase_cell128(test_t *t) { mc_idle_rebase(t, 128, 8); }
static void mc_idle_rebase_cell256_one_class(test_t *t) { mc_idle_rebase(t, 256, 1); }

/* Group table writes under traffic */
static void group_write_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  (void)t;
  if (cycle != 6000 && cycle != 10000 && cycle != 14000) return;
  int dut = env.cfg.dut_id;

  /* Take the device out of a group at the first and last write and into one at the second */
  int g = env.group_list[(cycle / 4000) % env.group_count];
  for (int k = 0; k < env.group_count; k++) {
    int candidate = env.group_list[(cycle / 4000 + k) % env.group_count];
    if (group_member(&env.cfg.group[candidate], dut) == (cycle != 10000)) {
      g = candidate;
      break;
    }
  }
  group_t next = env.cfg.group[g];
  for (int k = 0; k < 3; k++) {
    int a = k == 0 ? dut : (int)rng_below(&env.rng, (uint32_t)env.cfg.adapters);
    next.adapters[a / 32] ^= 1u << (a % 32);
    next.lanes[a] = 0;
    if (group_member(&next, a))
      while (!next.lanes[a]) next.lanes[a] = (uint8_t)(rng_next(&env.rng) & (unsigned)group_lanes(-1, a));
  }
  if (group_empty(&next)) return;
  tb_note("rewriting multicast group %d under traffic, the device is %s member", g,
          group_member(&next, dut) ? "now a" : "no longer a");
  group_write(g, next.adapters, next.lanes);
  write_group(g);
}

static void mc_group_write(test_t *t) {
  multicast(t, 192, 8);
  t->groups = 6;
  t->mc_share = 0.4;
  t->step = group_write_events;
  t->finish = multicast_finish;
}

/* Credit loop of 2 us and 800 cycles of plane skew */
enum { LOOP_LATENCY = 533, LOOP_SKEW = 800 };

static void long_loop(test_t *t) {
  t->base_latency = LOOP_LATENCY;
  t->skew = LOOP_SKEW;
  t->skew_timeout = 0;
}

static void loop_throughput(test_t *t, int size, int adapters, int cell) {
  steady_throughput(t, size);
  long_loop(t);
  t->adapters = adapters;
  t->cell_size = cell;
  t->classes = 8;
  t->breakout = 0x07;
  t->peer_breakout = 0x07;
  t->ports_per_peer = 4;

  /* Measure 9216-byte packets over twice the short window, since one packet is 0.65% of 15,000 cycles */
  if (size == MAX_PACKET) t->traffic_cycles = 60000;
}

static void loop_256_cell128_16(test_t *t) { loop_throughput(t, 256, 16, 128); }
static void loop_512_cell128_16(test_t *t) { loop_throughput(t, 512, 16, 128); }
static void loop_1500_cell128_16(test_t *t) { loop_throughput(t, 1500, 16, 128); }
static void loop_9216_cell128_16(test_t *t) { loop_throughput(t, 9216, 16, 128); }
static void loop_256_cell256_16(test_t *t) { loop_throughput(t, 256, 16, 256); }
static void loop_512_cell256_16(test_t *t) { loop_throughput(t, 512, 16, 256); }
static void loop_1500_cell256_16(test_t *t) { loop_throughput(t, 1500, 16, 256); }
static void loop_9216_cell256_16(test_t *t) { loop_throughput(t, 9216, 16, 256); }
static void loop_256_cell128_128(test_t *t) { loop_throughput(t, 256, 128, 128); }
static void loop_512_cell128_128(test_t *t) { loop_throughput(t, 512, 128, 128); }
static void loop_1500_cell128_128(test_t *t) { loop_throughput(t, 1500, 128, 128); }
static void loop_9216_cell128_128(test_t *t) { loop_throughput(t, 9216, 128, 128); }
static void loop_256_cell256_128(test_t *t) { loop_throughput(t, 256, 128, 256); }
static void loop_512_cell256_128(test_t *t) { loop_throughput(t, 512, 128, 256); }
static void loop_1500_cell256_128(test_t *t) { loop_throughput(t, 1500, 128, 256); }
static void loop_9216_cell256_128(test_t *t) { loop_throughput(t, 9216, 128, 256); }

static void loop_1500_plane_down(test_t *t) {
  loop_throughput(t, 1500, 16, 256);
  t->step = plane_disable_events;
  t->finish = plane_down_finish;
}

/* Plane 3 loses block lock on both links under load and stays down */
static void plane_fail_events(test_t *t) {
  (void)t;
  if (env_traffic_cycle() != 2000) return;
  tb_note("plane 3 loses block lock on links 6 and 7 under load");
  env.link[6].lock = 0;
  env.link[7].lock = 0;
}

static int plane_fail_finish(test_t *t) {
  int failed = rate_finish(t);
  uint32_t flushed = 0;
  if (env.model_device) return failed;
  for (int l = 0; l < NUM_LINKS; l++) {
    uint32_t downs = env_link_counter(l, LCNT_DOWN);
    uint32_t expect = l == 6 || l == 7;
    flushed += env_link_counter(l, LCNT_FLUSHED);
    if (downs != expect) {
      tb_error("link %d: LNK_DOWN is %u, expected %u", l, downs, expect);
      failed = 1;
    }
  }
  sb_allow_any(1, (int)flushed);
  return failed;
}

static void loop_1500_plane_fail(test_t *t) {
  loop_throughput(t, 1500, 16, 256);
  t->link_faults = 1;
  t->step = plane_fail_events;
  t->finish = plane_fail_finish;
}

static void loop_one_beat(test_t *t) {
  tput_one_beat(t);
  long_loop(t);
}

/* No misorder and no lossless drop at 1.5 us of skew */
static int skew_finish(test_t *t) {
  (void)t;
  if (env.model_device) return 0;
  tb_note("device: ERO_LATE %u, ERO_SKIPPED %u, ERO_PACKET_DROPS %u, ERO_OVERRUNS %u", env_counter(CNT_ERO_LATE),
          env_counter(CNT_ERO_SKIPPED), env_counter(CNT_ERO_PACKET_DROPS), env_counter(CNT_ERO_OVERRUNS));
  if (env_counter(CNT_ERO_LATE) || env_counter(CNT_ERO_PACKET_DROPS)) {
    tb_error("cells dropped as late or packets dropped with skew below the timeout and no loss");
    return 1;
  }
  return 0;
}

static void loop_skew_lossless(test_t *t) {
  long_loop(t);
  t->adapters = 16;
  t->cell_size = 128;
  t->credit_size = 1024;
  t->host_load = 0.9;
  t->peer_load = 0.9;
  t->loopback = 0.1;
  t->traffic_cycles = 30000;
  t->finish = skew_finish;
}

/* Sequence numbers of the device and of its peer wrap at the largest skew */
static int seq_wrap_finish(test_t *t) {
  int failed = skew_finish(t);
  int peer = env.cfg.dut_id == 0 ? 1 : 0;
  uint64_t sent = env.model_device ? env.peer[env.cfg.dut_id]->cells_sent : env.dut_cells_to[peer];
  unsigned received = env.peer[peer]->seq_to[env.cfg.dut_id];
  tb_note("the device sent %llu unicast cells to adapter %d, the peer's counter toward the device stands at %u "
          "after starting at %u", (unsigned long long)sent, peer, received, (unsigned)t->seq_start);
  if (sent <= SEQ_MASK + 1) {
    tb_error("the device sent %llu cells to its peer, too few for its sequence number to wrap",
             (unsigned long long)sent);
    failed = 1;
  }
  return failed;
}

static void loop_seq_wrap(test_t *t) {
  long_loop(t);
  t->adapters = 2;
  t->cell_size = 128;
  t->credit_size = 2048;
  t->classes = 8;
  t->min_size = 129;
  t->max_size = 256;
  t->host_load = 1.0;
  t->peer_load = 0.8;
  t->loopback = 0.0;
  t->htx_ready = 1.0;
  t->link_ready = 1.0;
  t->seq_start = 0xff00;
  t->traffic_cycles = 95000;
  t->finish = seq_wrap_finish;
}

/* About 120 sources of maximum-size lossless packets into one device port */
static int loop_incast_finish(test_t *t) {
  int failed = skew_finish(t);
  uint64_t total = 0;
  for (int a = 0; a < env.cfg.adapters; a++) total += env.source_bytes[a];
  tb_note("%llu bytes from %d sources delivered at the device host", (unsigned long long)total,
          env.cfg.adapters - 1);
  return failed;
}

static void loop_incast_120(test_t *t) {
  long_loop(t);
  t->adapters = 121;
  t->cell_size = 128;
  t->credit_size = 512;
  t->classes = 1;
  t->breakout = 0x00;
  t->peer_breakout = 0x00;
  t->ports_per_peer = 1;
  t->min_size = t->max_size = MAX_PACKET;
  t->host_load = 0.0;
  t->peer_load = 1.0;
  t->incast = 1;
  t->htx_ready = 1.0;
  t->traffic_cycles = 30000;
  t->drain_cycles = 30000;
  t->finish = loop_incast_finish;
}

/* Credit left in drained queues ages out and is granted again */
enum { AGING_STOP = 8000, AGING_CHECK = 22000 };

static int aging_flows;
static int aging_unaged;

static void credit_aging_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  int dut = env.cfg.dut_id;
  if (cycle == AGING_STOP) {
    tb_note("stopping host traffic so that every queue of the device drains");
    t->host_load = 0.0;
  }
  if (cycle != AGING_CHECK) return;

  /* Check that every flow from the device has its unused credit reported as aged */
  for (int a = 0; a < env.cfg.adapters; a++) {
    if (a == dut || !env.peer[a]) continue;
    for (int lane = 0; lane < NUM_LANES; lane++)
      for (int c = 0; c < MAX_CLASSES; c++) {
        flow_t *f = env.peer[a]->flow[(dut * NUM_LANES + lane) * MAX_CLASSES + c];
        if (!f || !f->granted_bytes) continue;
        aging_flows++;
        uint32_t unused = total_sub(f->granted_bytes, total_add(f->sent_bytes, f->aged_bytes));
        if (unused == 0) continue;
        if (aging_unaged++ < 5)
          tb_error("adapter %d lane %d class %d: %u bytes granted to the drained device queue are neither sent nor "
                   "reported aged after %d idle cycles (totals queued %u, sent %u, aged %u, granted %u, last grant "
                   "in cycle %llu)",
                   a, lane, c, unused, AGING_CHECK - AGING_STOP, f->queued_bytes, f->sent_bytes, f->aged_bytes,
                   f->granted_bytes, (unsigned long long)f->grant_time);
      }
  }
  tb_note("%d flows from the device checked, %d hold credit that did not age; host traffic starts again",
          aging_flows, aging_unaged);
  t->host_load = 0.6;
}

static int credit_aging_finish(test_t *t) {
  (void)t;
  if (!aging_flows) {
    tb_error("no flow from the device was granted credit");
    return 1;
  }
  return aging_unaged != 0;
}

static void credit_aging(test_t *t) {
  t->adapters = 16;
  t->cell_size = 256;
  t->credit_size = 1024;
  t->max_size = 1500;
  t->host_load = 0.6;
  t->peer_load = 0.3;
  t->loopback = 0.0;
  t->traffic_cycles = 30000;
  t->step = credit_aging_events;
  t->finish = credit_aging_finish;
}

/* Software removal and return of a plane and of a link at full load */
static uint64_t data_cells_at_end[MAX_LINKS];
static uint64_t removed_cells[2][MAX_LINKS];
static uint32_t sw_irq_status;

/* A removed link may still send what its transmit buffer held, at most four data cells */
enum { SW_DRAIN_CYCLES = 1000 };

static void sw_remove_snapshot(int k) {
  for (int l = 0; l < NUM_LINKS; l++) removed_cells[k][l] = env.link[l].data_out;
}

static void sw_remove_read(test_t *t) {
  (void)t;
  apb_read_to(REG_IRQ_STATUS, &sw_irq_status);
}

static void sw_remove_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  (void)t;
  if (cycle == 2000 + SW_DRAIN_CYCLES) sw_remove_snapshot(0);
  if (cycle == 7990) {
    sw_remove_snapshot(1);
    for (int l = 6; l < 8; l++)
      if (removed_cells[1][l] != removed_cells[0][l])
        tb_error("link %d of removed plane 3 sent %llu data cells more than %d cycles after the removal", l,
                 (unsigned long long)(removed_cells[1][l] - removed_cells[0][l]), SW_DRAIN_CYCLES);
  }
  if (cycle == 12000 + SW_DRAIN_CYCLES) sw_remove_snapshot(0);
  if (cycle == 17990) {
    sw_remove_snapshot(1);
    if (removed_cells[1][9] != removed_cells[0][9])
      tb_error("removed link 9 sent %llu data cells more than %d cycles after the removal",
               (unsigned long long)(removed_cells[1][9] - removed_cells[0][9]), SW_DRAIN_CYCLES);
  }
  if (cycle == 2000) {
    tb_note("software removes plane 3 at full load");
    apb_write(REG_LINK_ENABLE, 0xffffu | (0xf7u << 16));
    env.plane[3].disabled = 1;
  } else if (cycle == 8000) {
    tb_note("software returns plane 3");
    apb_write(REG_LINK_ENABLE, 0xffffu | (0xffu << 16));
    env.plane[3].disabled = 0;
  } else if (cycle == 12000) {
    tb_note("software removes link 9 at full load");
    apb_write(REG_LINK_ENABLE, (0xffffu & ~(1u << 9)) | (0xffu << 16));
  } else if (cycle == 18000) {
    tb_note("software returns link 9");
    apb_write(REG_LINK_ENABLE, 0xffffu | (0xffu << 16));
  } else if (cycle == 24000) {
    for (int l = 0; l < NUM_LINKS; l++) data_cells_at_end[l] = env.link[l].data_out;
  }
}

static int sw_remove_finish(test_t *t) {
  int failed = throughput_finish(t);
  if (env.model_device) return failed;

  /* A software removal is not a fault, and every removed link came back into service */
  tb_note("IRQ_STATUS %03x after the removals", sw_irq_status);
  if ((sw_irq_status & 1) || !(sw_irq_status & 2)) {
    tb_error("IRQ_STATUS reads %03x, expected bit 0 clear (no fault) and bit 1 set (links returned)", sw_irq_status);
    failed = 1;
  }
  for (int l = 0; l < NUM_LINKS; l++)
    if (env.link[l].data_out <= data_cells_at_end[l]) {
      tb_error("link %d carried no data cell after the plane and the link had returned", l);
      failed = 1;
    }
  return failed;
}

static void sw_remove_return(test_t *t) {
  throughput(t, 1500);
  t->step = sw_remove_events;
  t->read = sw_remove_read;
  t->finish = sw_remove_finish;
}

/* A plane fails mid-packet at full load and returns */
static void plane_fail_return_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  (void)t;
  if (cycle == 3000) {
    tb_note("plane 3 loses block lock on links 6 and 7 with cells in flight");
    env.link[6].lock = 0;
    env.link[7].lock = 0;
  } else if (cycle == 11000) {
    tb_note("plane 3 regains block lock");
    for (int l = 6; l < 8; l++) {
      env.link[l].lock = 1;
      env.link[l].reach_due = 1;
    }
  }
}

static int plane_fail_midpacket_finish(test_t *t) {
  int failed = plane_fail_finish(t);
  uint32_t partial = 0, any = 0;
  for (int i = 0; i < LOST_SLOTS; i++) {
    if (!env.lost_key[i]) continue;
    any++;
    if (env.lost_cells[i] == LOST_LATER) partial++;
  }
  if (env.model_device) return failed;
  uint32_t drops = env_counter(CNT_ERO_PACKET_DROPS);
  tb_note("%u packets toward the device lost cells in the plane, %u of them only later cells; ERO_PACKET_DROPS %u, "
          "ERO_LATE %u",
          any, partial, drops, env_counter(CNT_ERO_LATE));
  if (!any) {
    tb_error("the plane failure lost no cell toward the device");
    failed = 1;
  }
  if (drops < partial || drops > any) {
    tb_error("ERO_PACKET_DROPS is %u, expected %u to %u for the packets that lost a cell", drops, partial, any);
    failed = 1;
  }
  if (env_counter(CNT_ERO_LATE)) {
    tb_error("ERO_LATE is %u, no cell may arrive late when a plane fails", env_counter(CNT_ERO_LATE));
    failed = 1;
  }
  return failed;
}

static void plane_fail_midpacket(test_t *t) {
  throughput(t, 1500);
  t->cell_size = 128;
  t->credit_size = 1024;
  t->link_faults = 1;
  t->step = plane_fail_return_events;
  t->finish = plane_fail_midpacket_finish;
}

/* A lossless class at buffer full while a lossy class floods */
enum { FLOOD_RESTORE = 25000, FLOOD_WINDOW = 30000 };

static uint64_t flood_bytes_at_window[MAX_CLASSES];
static uint64_t flood_bytes_at_end[MAX_CLASSES];

static void flood_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  if (cycle == FLOOD_RESTORE) {
    tb_note("peers grant at full port rate again, pause_out has been %016llx at some time",
            (unsigned long long)env.pause_seen);
    t->grant_scale = 1.0;
  }
  if (cycle == FLOOD_WINDOW) memcpy(flood_bytes_at_window, env.class_bytes, sizeof flood_bytes_at_window);
  if (cycle == t->traffic_cycles - 1) memcpy(flood_bytes_at_end, env.class_bytes, sizeof flood_bytes_at_end);
}

static int flood_finish(test_t *t) {
  int failed = 0;
  uint64_t cycles = (uint64_t)(t->traffic_cycles - 1 - FLOOD_WINDOW);
  double lossless = gbps(flood_bytes_at_end[1] - flood_bytes_at_window[1], cycles);
  double lossy = gbps(flood_bytes_at_end[0] - flood_bytes_at_window[0], cycles);
  tb_note("after the grants return: lossless class 1 %.1f Gb/s, lossy class 0 %.1f Gb/s delivered from the device; "
          "HRX_DROP_BUFFER %u; pause_out seen %016llx, now %016llx",
          lossless, lossy, env_counter(CNT_HRX_DROP_BUFFER), (unsigned long long)env.pause_seen,
          (unsigned long long)env.pause_out);
  if (lossless < 100.0) {
    tb_error("lossless throughput did not resume after the buffer drained (%.1f Gb/s)", lossless);
    failed = 1;
  }
  if (env.model_device) return failed;
  if (!env_counter(CNT_HRX_DROP_BUFFER)) {
    tb_error("the lossy flood was never dropped, so the buffer never filled");
    failed = 1;
  }
  if (!(env.pause_seen & 0x2) || (env.pause_seen & ~0x2ull)) {
    tb_error("pause_out seen %016llx, expected only bit 1 (lane 0, lossless class 1)", (unsigned long long)env.pause_seen);
    failed = 1;
  }
  if (env.pause_out) {
    tb_error("pause_out still %016llx after the buffer drained", (unsigned long long)env.pause_out);
    failed = 1;
  }
  return failed;
}

static void lossless_at_buffer_full(test_t *t) {
  t->adapters = 4;
  t->cell_size = 128;
  t->credit_size = 512;
  t->classes = 2;
  t->lossless = 0x2;
  t->breakout = 0x00;
  t->min_size = t->max_size = 64;
  t->host_load = 1.2;
  t->peer_load = 0.1;
  t->loopback = 0.0;
  t->htx_ready = 1.0;
  t->grant_scale = 0.02;
  t->pause_allowed = 1;
  t->traffic_cycles = 40000;
  t->step = flood_events;
  t->finish = flood_finish;
}

/* Errors over the threshold take a link out, errors below it do not */
enum { ERROR_WINDOW = 4096, ERROR_THRESHOLD = 8 };

static uint64_t crc_cells_at_return[MAX_LINKS];
static uint32_t crc_irq_status;

static void crc_rate_read(test_t *t) {
  (void)t;
  apb_read_to(REG_IRQ_STATUS, &crc_irq_status);
}

static void crc_rate_config(test_t *t) {
  (void)t;
  apb_write(REG_HLT_ERROR, ERROR_WINDOW | ((uint32_t)ERROR_THRESHOLD << 24));
}

static void crc_rate_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  (void)t;
  if (cycle == 3000) {
    tb_note("corrupting every cell toward the device on link 4, and one cell in 500 on link 5");
    env.link_corrupt[4] = 1.0;
    env.link_corrupt[5] = 0.002;
  } else if (cycle == 4600) {
    tb_note("link 4 is clean again");
    env.link_corrupt[4] = 0.0;
  } else if (cycle == 16000) {
    for (int l = 0; l < NUM_LINKS; l++) crc_cells_at_return[l] = env.link[l].data_out;
  }
}

static int crc_rate_finish(test_t *t) {
  int failed = 0;
  uint32_t flushed = 0;
  (void)t;
  if (env.model_device) return 0;
  tb_note("link 4: %llu CRC and %llu header faults injected; link 5: %llu and %llu",
          (unsigned long long)env.link[4].crc_injected, (unsigned long long)env.link[4].hec_injected,
          (unsigned long long)env.link[5].crc_injected, (unsigned long long)env.link[5].hec_injected);
  for (int l = 0; l < NUM_LINKS; l++) {
    uint32_t downs = env_link_counter(l, LCNT_DOWN);
    uint32_t expect = l == 4;
    flushed += env_link_counter(l, LCNT_FLUSHED);
    if (downs != expect) {
      tb_error("link %d: LNK_DOWN is %u, expected %u", l, downs, expect);
      failed = 1;
    }
    if (env.link[l].data_out <= crc_cells_at_return[l]) {
      tb_error("link %d carried no data cell after link 4 had time to return", l);
      failed = 1;
    }
  }
  sb_allow_any(1, (int)flushed);

  /* Expect the link-out, link-in and link-error causes */
  if ((crc_irq_status & 0x13) != 0x13) {
    tb_error("IRQ_STATUS is %08x, expected the link taken out, link returned and link error causes (0x13)",
             crc_irq_status);
    failed = 1;
  }
  return failed;
}

static void crc_rate_fault(test_t *t) {
  t->cell_size = 192;
  t->max_size = 1500;
  t->traffic_cycles = 24000;
  t->link_faults = 1;
  t->config = crc_rate_config;
  t->read = crc_rate_read;
  t->step = crc_rate_events;
  t->finish = crc_rate_finish;
}

/* Software removal of a plane by the documented sequence, polling LINK_STATUS */
enum { STATUS_POLL = 64, DRAIN_LIMIT = 4000, RETURN_LIMIT = 10000 };

static int status_state;
static int64_t status_since;
static uint32_t link_status;
static uint64_t status_reads;
static uint64_t status_cells_at_return[MAX_LINKS];

static void sw_status_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  (void)t;
  if (cycle < 0) return;
  if (status_state == 0 && cycle == 2000) {
    tb_note("software removes plane 3 and polls LINK_STATUS for links 6 and 7 drained");
    apb_write(REG_LINK_ENABLE, 0xffffu | (0xf7u << 16));
    env.plane[3].disabled = 1;
    status_state = 1;
    status_since = cycle;
  } else if ((status_state == 1 || status_state == 2) && cycle % STATUS_POLL == 0 && apb_idle()) {
    uint32_t want = status_state == 1 ? 0x00c00000u : 0x000000c0u;
    if (status_reads && (link_status & want) == want) {
      tb_note("LINK_STATUS %08x after %lld cycles", link_status, (long long)(cycle - status_since));
      if (status_state == 1) {
        tb_note("software returns plane 3 and polls LINK_STATUS for links 6 and 7 in service");
        apb_write(REG_LINK_ENABLE, 0xffffu | (0xffu << 16));
        env.plane[3].disabled = 0;
        status_state = 2;
        status_since = cycle;
        status_reads = 0;
      } else {
        for (int l = 0; l < NUM_LINKS; l++) status_cells_at_return[l] = env.link[l].data_out;
        status_state = 3;
      }
    } else if (cycle - status_since > (status_state == 1 ? DRAIN_LIMIT : RETURN_LIMIT)) {
      tb_error("LINK_STATUS is %08x %lld cycles after plane 3 was %s", link_status, (long long)(cycle - status_since),
               status_state == 1 ? "removed, links 6 and 7 never drained" : "returned, links 6 and 7 never in service");
      status_state = 4;
    } else {
      apb_read_to(REG_LINK_STATUS, &link_status);
      status_reads++;
    }
  }
}

static int sw_status_finish(test_t *t) {
  int failed = throughput_finish(t);
  if (env.model_device) return failed;
  if (status_state != 3) {
    tb_error("the removal and return of plane 3 did not complete (state %d)", status_state);
    return 1;
  }
  for (int l = 6; l < 8; l++)
    if (env.link[l].data_out <= status_cells_at_return[l]) {
      tb_error("link %d carried no data cell after LINK_STATUS showed it in service", l);
      failed = 1;
    }
  return failed;
}

static void sw_remove_status(test_t *t) {
  throughput(t, 1500);
  t->step = sw_status_events;
  t->finish = sw_status_finish;
}

/* Host statistics per lane and class */
static uint32_t stats_read[2][NUM_LANES * MAX_CLASSES][4];

static void host_stats_read(test_t *t) {
  (void)t;
  for (int side = 0; side < 2; side++)
    for (int entry = 0; entry < NUM_LANES * MAX_CLASSES; entry++)
      for (int word = 0; word < 4; word++)
        apb_read_to((side ? REG_HTX_STATS : REG_HRX_STATS) + 16u * (unsigned)entry + 4u * (unsigned)word,
                    &stats_read[side][entry][word]);
}

static int host_stats_finish(test_t *t) {
  int mismatches = 0;
  uint64_t packets[2] = {0, 0};
  (void)t;
  if (env.model_device) return 0;
  for (int side = 0; side < 2; side++)
    for (int entry = 0; entry < NUM_LANES * MAX_CLASSES; entry++) {
      uint64_t *expect = env.host_stats[side][entry];
      uint32_t *seen = stats_read[side][entry];
      uint64_t seen_packets = (uint64_t)seen[0] | ((uint64_t)seen[1] << 32);
      uint64_t seen_bytes = (uint64_t)seen[2] | ((uint64_t)seen[3] << 32);
      packets[side] += expect[0];
      if (seen_packets == expect[0] && seen_bytes == expect[1]) continue;
      if (mismatches++ < 8)
        tb_error("%s statistics of lane %d class %d: %llu packets and %llu bytes, the model counts %llu and %llu",
                 side ? "host transmit" : "host receive", entry / MAX_CLASSES, entry % MAX_CLASSES,
                 (unsigned long long)seen_packets, (unsigned long long)seen_bytes, (unsigned long long)expect[0],
                 (unsigned long long)expect[1]);
    }
  tb_note("host statistics: %llu packets received and %llu sent over 128 counters, %d mismatches",
          (unsigned long long)packets[0], (unsigned long long)packets[1], mismatches);
  return mismatches != 0;
}

static void host_statistics(test_t *t) {
  t->breakout = 0x0b;
  t->bad_rate = 0.1;
  t->max_size = 3000;
  t->traffic_cycles = 12000;
  t->read = host_stats_read;
  t->finish = host_stats_finish;
}

/* Register reset values and read back after write */
typedef struct {
  uint32_t addr;
  uint32_t reset;
  uint32_t mask;
} reg_t;

static const reg_t registers[] = {
    {0x0008, 0x00000000, 0x0000ff7f}, {0x0010, 0x24000086, 0x3fff00ff}, {0x0014, 0x00000000, 0x0000ff7f},
    {0x0018, 0x00000000, 0x000000ff}, {0x001C, 0x00000000, 0x00ffffff}, {0x0020, 0x00000000, 0xffffffff},
    {0x0024, 0x00000000, 0xffffffff}, {0x0028, 0x00000000, 0xffffffff}, {0x002C, 0x00000000, 0xffffffff},
    {0x0030, 0x10010100, 0xffffffff}, {0x0034, 0x01010101, 0xffffffff}, {0x0038, 0x01010101, 0xffffffff},
    {0x003C, 0x00000012, 0x000000ff}, {0x0040, 0x28003000, 0x7fff7fff}, {0x0048, 0x00004000, 0x001fffff},
    {0x004C, 0x00000400, 0x0000ffff}, {0x0050, 0x20001000, 0xffffffff}, {0x0054, 0x00080100, 0x003f0fff},
    {0x0058, 0x00003028, 0x0000ffff}, {0x005C, 0x00010000, 0x000fffff}, {0x0060, 0x00000400, 0x000fffff},
    {0x0064, 0x00000800, 0x0000ffff}, {0x0068, 0x00010000, 0x000fffff}, {0x006C, 0x04000000, 0x0fffffff},
    {0x0070, 0x04000400, 0x0fff0fff}, {0x0074, 0x04000400, 0x0fff0fff}, {0x0078, 0x04000400, 0x0fff0fff},
    {0x007C, 0x04000400, 0x0fff0fff}, {0x0080, 0x04000400, 0x0fff0fff}, {0x0084, 0x04000400, 0x0fff0fff},
    {0x0088, 0x04000400, 0x0fff0fff}, {0x008C, 0x04000400, 0x0fff0fff}, {0x0090, 0x00004000, 0x0000ffff},
    {0x0094, 0x00000800, 0x00003fff}, {0x0098, 0x00001800, 0x00003fff}, {0x009C, 0x00001E00, 0x00003fff},
    {0x00A0, 0x00000010, 0x000000ff}, {0x00A4, 0x00000000, 0x000000ff}, {0x00A8, 0x01010101, 0xffffffff},
    {0x00AC, 0x01010101, 0xffffffff}, {0x00C4, 0x00000000, 0x00001fff}, {0x0100, 0x00000000, 0xffffffff},
    {0x0104, 0x00000000, 0xffffffff}, {0x0108, 0x00000000, 0xffffffff}, {0x010C, 0x00000000, 0xffffffff},
    {0x0110, 0x00000000, 0x000000ff},
};

/* Narrow the fields whose width or reset value follows the sizes of the configuration */
static reg_t sized_register(reg_t r) {
  uint32_t slot_mask = 2u * (uint32_t)sizes.egress_slots - 1;
  switch (r.addr) {
    case REG_ADAPTER: r.mask = 0xff00u | ((1u << sizes.adapter_bits) - 1); break;
    case REG_LINK_ENABLE: r.mask = ((1u << NUM_LINKS) - 1) | (((1u << NUM_PLANES) - 1) << 16); break;
    case REG_ING_XOFF:
      r.reset = ((uint32_t)sizes.ingress_slots * 5 / 8) << 16 | (uint32_t)sizes.ingress_slots * 3 / 4;
      break;
    case REG_ECS_QUEUE_THRESHOLD: r.reset = (uint32_t)sizes.egress_slots / 4; r.mask = slot_mask; break;
    case REG_ECS_SLOW_THRESHOLD: r.reset = (uint32_t)sizes.egress_slots * 3 / 4; r.mask = slot_mask; break;
    case REG_ECS_STOP_THRESHOLD: r.reset = (uint32_t)sizes.egress_slots * 15 / 16; r.mask = slot_mask; break;
    default: break;
  }
  if ((r.addr >= REG_ACTIVE_ADAPTERS && r.addr < REG_ACTIVE_ADAPTERS + 16) ||
      (r.addr >= REG_MC_ADAPTERS && r.addr < REG_MC_ADAPTERS + 16))
    if ((int)(r.addr & 0xf) / 4 >= sizes.adapters / 32) r.mask = 0;
  return r;
}

/* Draw a legal value for a register with rules on its fields */
static uint32_t legal_value(uint32_t addr, uint32_t mask) {
  uint32_t v = (uint32_t)rng_next(&env.rng) & mask;
  if (addr == REG_CELL_CONFIG)
    v = (uint32_t)rng_below(&env.rng, 3) | ((uint32_t)rng_below(&env.rng, 4) << 2) |
        ((uint32_t)rng_range(&env.rng, 1, 8) << 4) | ((uint32_t)rng_range(&env.rng, 64, 9216) << 16);
  if (addr == REG_ING_SCHED && (v >> 24) == 0) v |= 1u << 24;
  return v;
}

static void register_sequence(test_t *t) {
  (void)t;
  char what[48];
  int count = (int)(sizeof registers / sizeof registers[0]);
  uint32_t entry_mask = 0x400u | (((1u << sizes.adapter_bits) - 1) << 3) | 7u;
  tb_note("checking reset values, read after write and restore of %d registers and %d port-map entries", count,
          NUM_PORTS);
  apb_read(REG_ID, ID_VALUE, 0xffffffff, "ID");
  apb_read(REG_STATUS, 1, 0xffffffff, "STATUS");
  apb_read(REG_IRQ_STATUS, 0x4, 0x5, "IRQ_STATUS after the dropped first packet");
  apb_read(0x0044, 0, 0xffffffff, "unused 0044");
  apb_read(0x0ffc, 0, 0xffffffff, "unused 0ffc");
  for (int i = 0; i < count; i++) {
    reg_t r = sized_register(registers[i]);
    snprintf(what, sizeof what, "reset value at %04x", r.addr);
    apb_read(r.addr, r.reset, 0xffffffff, what);
  }
  for (int i = 0; i < count; i++) {
    reg_t r = sized_register(registers[i]);
    uint32_t v = legal_value(r.addr, r.mask);
    snprintf(what, sizeof what, "written value at %04x", r.addr);
    apb_write(r.addr, v | ~r.mask);
    apb_read(r.addr, v, 0xffffffff, what);
    apb_write(r.addr, r.reset);
  }
  apb_write(REG_ID, 0x12345678);
  apb_read(REG_ID, ID_VALUE, 0xffffffff, "ID after a write");
  for (int port = 0; port < NUM_PORTS; port++) {
    uint32_t v = (uint32_t)rng_next(&env.rng) & entry_mask;
    apb_write(REG_PORT_MAP + 4u * (unsigned)port, v | ~entry_mask);
    apb_read(REG_PORT_MAP + 4u * (unsigned)port, v, 0xffffffff, "port-map entry");
    apb_write(REG_PORT_MAP + 4u * (unsigned)port, 0);
  }
}

static void reg_readback(test_t *t) {
  t->traffic_cycles = 6000;
  t->max_size = 1500;
  t->config = register_sequence;
}

/* Host statistics per lane and class against the testbench tallies */
enum {
  STATS_ENTRY_STRIDE = 16,
  REG_EGR_HIGH_WATER = 0x00D4,
  STATS_SETTLE_CYCLES = 100
};

typedef struct {
  uint64_t packets;
  uint64_t bytes;
} stats_tally_t;

static stats_tally_t stats_expect[2][NUM_LANES * MAX_CLASSES];
static uint32_t stats_words[2][NUM_LANES * MAX_CLASSES][4];
static uint32_t stats_high_water;
static uint64_t stats_first_id;
static int stats_have_id;
static uint64_t stats_delivered[NUM_LANES];
static uint64_t stats_signature;
static uint64_t stats_quiet_since;
static int counters_read;
static int stats_traffic_seen;

/* Fold every host beat the testbench saw into one number that moves with each beat */
static uint64_t host_activity(void) {
  uint64_t sum = env.hrx_packets_accepted * 1000003u + (uint64_t)env.hrx_valid;
  for (int lane = 0; lane < NUM_LANES; lane++)
    sum = sum * 31u + (uint64_t)env.host[lane].beat + ((uint64_t)env.host[lane].count << 16) +
          ((uint64_t)env.monitor[lane].length << 24) + ((uint64_t)env.monitor[lane].active << 40) +
          (env.lane_delivered[lane] << 44);
  return sum;
}

static void stats_queue_reads(void) {
  tb_note("host statistics: reading %d receive and %d transmit entries, 64-bit packets and bytes, low word first",
          NUM_LANES * MAX_CLASSES, NUM_LANES * MAX_CLASSES);
  for (int dir = 0; dir < 2; dir++)
    for (int entry = 0; entry < NUM_LANES * MAX_CLASSES; entry++) {
      uint32_t base = (dir ? REG_HTX_STATS : REG_HRX_STATS) + STATS_ENTRY_STRIDE * (uint32_t)entry;
      for (int word = 0; word < 4; word++) apb_read_to(base + 4u * (uint32_t)word, &stats_words[dir][entry][word]);
    }
  apb_read_to(REG_EGR_HIGH_WATER, &stats_high_water);
  counters_read = 1;
}

static void host_stats_events(test_t *t) {
  (void)t;

  /* Note the first packet so every record can be walked at the end */
  for (int lane = 0; lane < NUM_LANES && !stats_have_id; lane++)
    if (env.host[lane].head) {
      stats_first_id = env.host[lane].head->id;
      stats_have_id = 1;
    }

  /* Tally each packet the monitor took off host transmit */
  for (int lane = 0; lane < NUM_LANES; lane++) {
    if (env.lane_delivered[lane] == stats_delivered[lane]) continue;
    if (env.lane_delivered[lane] != stats_delivered[lane] + 1)
      tb_error("host statistics: lane %d delivered %llu packets in one cycle", lane,
               (unsigned long long)(env.lane_delivered[lane] - stats_delivered[lane]));
    stats_delivered[lane] = env.lane_delivered[lane];
    stats_tally_t *e = &stats_expect[1][8 * lane + env.monitor[lane].tclass];
    e->packets++;
    e->bytes += (uint64_t)env.monitor[lane].length;
  }

  /* Read once both host buses have been quiet long enough */
  uint64_t signature = host_activity();
  if (signature != stats_signature) {
    stats_signature = signature;
    stats_quiet_since = env.now;
  }
  if (env_traffic_cycle() >= 0) stats_traffic_seen = 1;
  int drained = stats_traffic_seen && !env.generate && sb_pending() == 0;
  int idle = !env.hrx_valid;
  for (int lane = 0; lane < NUM_LANES; lane++)
    if (env.host[lane].head || env.monitor[lane].active) idle = 0;
  if (!counters_read && drained && idle && env.now >= stats_quiet_since + STATS_SETTLE_CYCLES) stats_queue_reads();
}

static int host_counters_finish(test_t *t) {
  int mismatches = 0;
  uint64_t total[2][2] = {{0, 0}, {0, 0}};
  (void)t;
  if (env.model_device) return 0;
  if (!counters_read || !stats_have_id) {
    tb_error("host statistics were never read (read %d, packets seen %d)", counters_read, stats_have_id);
    return 1;
  }

  /* Tally each packet host receive took, good or dropped, from its record */
  uint64_t received[NUM_LANES] = {0};
  for (uint64_t id = stats_first_id; sb_find(id); id++) {
    packet_t *p = sb_find(id);
    if (p->src_adapter != env.cfg.dut_id || p->src_lane < 0) continue;
    if (p->state != PKT_DROPPED && p->flow < 0) continue;
    stats_tally_t *e = &stats_expect[0][8 * p->src_lane + p->tclass];
    e->packets++;
    e->bytes += (uint64_t)p->length;
    received[p->src_lane]++;
  }
  for (int lane = 0; lane < NUM_LANES; lane++)
    if (received[lane] != env.lane_received[lane])
      tb_error("host statistics: %llu packet records on lane %d, the driver counted %llu",
               (unsigned long long)received[lane], lane, (unsigned long long)env.lane_received[lane]);

  /* Compare every entry in both directions */
  for (int dir = 0; dir < 2; dir++)
    for (int entry = 0; entry < NUM_LANES * MAX_CLASSES; entry++) {
      const uint32_t *w = stats_words[dir][entry];
      uint64_t packets = (uint64_t)w[0] | ((uint64_t)w[1] << 32);
      uint64_t bytes = (uint64_t)w[2] | ((uint64_t)w[3] << 32);
      const stats_tally_t *e = &stats_expect[dir][entry];
      total[dir][0] += e->packets;
      total[dir][1] += e->bytes;
      if (packets == e->packets && bytes == e->bytes) continue;
      mismatches++;
      tb_error("host statistics: %s lane %d class %d at %04x reads %llu packets and %llu bytes, expected %llu and %llu",
               dir ? "transmit" : "receive", entry / 8, entry % 8,
               (dir ? REG_HTX_STATS : REG_HRX_STATS) + STATS_ENTRY_STRIDE * entry, (unsigned long long)packets,
               (unsigned long long)bytes, (unsigned long long)e->packets, (unsigned long long)e->bytes);
    }

  /* Check the egress high-water mark */
  uint32_t high_water = stats_high_water;
  if (!high_water || high_water > (uint32_t)sizes.egress_slots)
    tb_error("EGR_HIGH_WATER reads %08x, expected a non-zero level of at most %d slots", stats_high_water,
             sizes.egress_slots);

  tb_note("host statistics: %d of %d entries differ, receive %llu packets %llu bytes, transmit %llu packets %llu "
          "bytes, EGR_HIGH_WATER %u",
          mismatches, 2 * NUM_LANES * MAX_CLASSES, (unsigned long long)total[0][0], (unsigned long long)total[0][1],
          (unsigned long long)total[1][0], (unsigned long long)total[1][1], high_water);
  return mismatches != 0;
}

static void host_stats(test_t *t) {
  t->adapters = 3;
  t->cell_size = 192;
  t->classes = 3;
  t->breakout = 0x07;
  t->peer_breakout = 0x07;
  t->min_size = 64;
  t->max_size = 3000;
  t->loopback = 0.0;
  t->htx_ready = 0.7;
  t->bad_rate = 0.2;
  t->step = host_stats_events;
  t->finish = host_counters_finish;
}

/* Test table */
static test_t tests[] = {
    {.name = "uc_cell128", .setup = uc_cell128},
    {.name = "uc_cell192", .setup = uc_cell192},
    {.name = "uc_cell256_one_class", .setup = uc_cell256_one_class},
    {.name = "uc_8x50g", .setup = uc_8x50g},
    {.name = "uc_mixed_breakout", .setup = uc_mixed_breakout},
    {.name = "uc_128_adapters", .setup = uc_128_adapters},
    {.name = "uc_backpressure", .setup = uc_backpressure},
    {.name = "uc_skew", .setup = uc_skew},
    {.name = "plane_loss", .setup = plane_loss},
    {.name = "incast_fairness", .setup = incast_fairness},
    {.name = "link_errors", .setup = link_errors},
    {.name = "breakout_change", .setup = breakout_change},
    {.name = "host_errors", .setup = host_errors},
    {.name = "reset_mid_traffic", .setup = reset_mid_traffic},
    {.name = "link_down_up", .setup = link_down_up},
    {.name = "reg_readback", .setup = reg_readback},
    {.name = "host_stats", .setup = host_stats},
    {.name = "tput_256", .setup = tput_256},
    {.name = "tput_257", .setup = tput_257},
    {.name = "tput_281", .setup = tput_281},
    {.name = "tput_282", .setup = tput_282},
    {.name = "tput_512", .setup = tput_512},
    {.name = "tput_1500", .setup = tput_1500},
    {.name = "tput_9216", .setup = tput_9216},
    {.name = "tput_1500_plane_down", .setup = tput_1500_plane_down},
    {.name = "tput_one_beat", .setup = tput_one_beat},
    {.name = "tput_one_beat_single_voq", .setup = tput_one_beat_single_voq},
    {.name = "tput_128_adapters", .setup = tput_128_adapters},
    {.name = "mc_cell128", .setup = mc_cell128},
    {.name = "mc_cell192", .setup = mc_cell192},
    {.name = "mc_cell256", .setup = mc_cell256},
    {.name = "mc_cell128_one_class", .setup = mc_cell128_one_class},
    {.name = "mc_cell192_one_class", .setup = mc_cell192_one_class},
    {.name = "mc_cell256_one_class", .setup = mc_cell256_one_class},
    {.name = "mc_plane_down_cell128", .setup = mc_plane_down_cell128},
    {.name = "mc_plane_down_cell256_one_class", .setup = mc_plane_down_cell256_one_class},
    {.name = "mc_split_cell128", .setup = mc_split_cell128},
    {.name = "mc_split_cell192_one_class", .setup = mc_split_cell192_one_class},
    {.name = "mc_split_cell256", .setup = mc_split_cell256},
    {.name = "mc_incast_127", .setup = mc_incast_127},
    {.name = "mc_permit_source", .setup = mc_permit_source},
    {.name = "mc_permit_pool_one", .setup = mc_permit_pool_one},
    {.name = "mc_idle_rebase_cell128", .setup = mc_idle_rebase_cell128},
    {.name = "mc_idle_rebase_cell256_one_class", .setup = mc_idle_rebase_cell256_one_class},
    {.name = "mc_group_write", .setup = mc_group_write},
    {.name = "loop_256_cell128_16", .setup = loop_256_cell128_16},
    {.name = "loop_512_cell128_16", .setup = loop_512_cell128_16},
    {.name = "loop_1500_cell128_16", .setup = loop_1500_cell128_16},
    {.name = "loop_9216_cell128_16", .setup = loop_9216_cell128_16},
    {.name = "loop_256_cell256_16", .setup = loop_256_cell256_16},
    {.name = "loop_512_cell256_16", .setup = loop_512_cell256_16},
    {.name = "loop_1500_cell256_16", .setup = loop_1500_cell256_16},
    {.name = "loop_9216_cell256_16", .setup = loop_9216_cell256_16},
    {.name = "loop_256_cell128_128", .setup = loop_256_cell128_128},
    {.name = "loop_512_cell128_128", .setup = loop_512_cell128_128},
    {.name = "loop_1500_cell128_128", .setup = loop_1500_cell128_128},
    {.name = "loop_9216_cell128_128", .setup = loop_9216_cell128_128},
    {.name = "loop_256_cell256_128", .setup = loop_256_cell256_128},
    {.name = "loop_512_cell256_128", .setup = loop_512_cell256_128},
    {.name = "loop_1500_cell256_128", .setup = loop_1500_cell256_128},
    {.name = "loop_9216_cell256_128", .setup = loop_9216_cell256_128},
    {.name = "loop_1500_plane_down", .setup = loop_1500_plane_down},
    {.name = "loop_1500_plane_fail", .setup = loop_1500_plane_fail},
    {.name = "loop_one_beat", .setup = loop_one_beat},
    {.name = "loop_skew_lossless", .setup = loop_skew_lossless},
    {.name = "loop_seq_wrap", .setup = loop_seq_wrap},
    {.name = "loop_incast_120", .setup = loop_incast_120},
    {.name = "credit_aging", .setup = credit_aging},
    {.name = "sw_remove_return", .setup = sw_remove_return},
    {.name = "plane_fail_midpacket", .setup = plane_fail_midpacket},
    {.name = "lossless_at_buffer_full", .setup = lossless_at_buffer_full},
    {.name = "crc_rate_fault", .setup = crc_rate_fault},
    {.name = "host_statistics", .setup = host_statistics},
    {.name = "sw_remove_status", .setup = sw_remove_status},
    {.name = "stats_readback", .setup = stats_readback},
    {.name = "mc_backpressure", .setup = mc_backpressure},
    {.name = "pause_reaction_one_beat", .setup = pause_reaction_one_beat},
    {.name = "credit_after_drain", .setup = credit_after_drain},
    {.name = "restart_device_alone", .setup = restart_device_alone},
    {.name = "restart_multicast", .setup = restart_multicast},
    {.name = "restart_peer_alone", .setup = restart_peer_alone},
    {.name = "restart_stale_cell", .setup = restart_stale_cell},
    {.name = "restart_enable_edge", .setup = restart_enable_edge},
    {.name = "unreachable_flush", .setup = unreachable_flush},
    {.name = "unreachable_flush_traffic", .setup = unreachable_flush_traffic},
    {.name = "random_config", .setup = random_config},
};

test_t *test_find(const char *name) {
  test_t *t = NULL;
  for (size_t i = 0; i < sizeof tests / sizeof tests[0]; i++)
    if (!strcmp(tests[i].name, name)) t = &tests[i];
  if (!t) t = permit_test_find(name);
  if (!t) t = config_test_find(name);
  if (!t) t = reset_test_find(name);
  if (!t) t = egress_test_find(name);
  if (!t) t = ingress_test_find(name);
  if (!t) return NULL;
  void (*setup)(test_t *) = t->setup;
  defaults(t);
  setup(t);

  /* Size the steady-state window under +steady, else measure the short window that make test runs */
  if (t->steady && perf_steady_rule) {
    perf_plan(t);
  } else if (t->steady) {
    t->steady = 0;
    t->measure = 1;
    if (t->finish == perf_finish) t->finish = t->min_size <= HOST_BYTES / 2 ? one_beat_finish : throughput_finish;
  }
  return t;
}

void test_list(void) {
  for (size_t i = 0; i < sizeof tests / sizeof tests[0]; i++) printf("  %s\n", tests[i].name);
  permit_test_list();
  config_test_list();
  reset_test_list();
  egress_test_list();
  ingress_test_list();
}
