/* Top-level tests */
#include <math.h>
#include <string.h>

#include "bvx_env.h"

/* Settings shared by every test unless it changes them */
static void defaults(test_t *t) {
  t->adapters = 2;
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
static uint64_t data_cells_at_return[NUM_LINKS];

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

/* One plane disabled by software under load */
static uint64_t data_cells_at_disable[NUM_LINKS];

static void plane_disable_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  (void)t;
  if (cycle == 2000) {
    tb_note("disabling plane 3 under load");
    apb_write(REG_LINK_ENABLE, 0xffffu | (0xf7u << 16));
    env.plane[3].disabled = 1;
  }
  if (cycle == 4000)
    for (int l = 0; l < NUM_LINKS; l++) data_cells_at_disable[l] = env.link[l].data_out;
}

static int plane_down_finish(test_t *t) {
  int failed = throughput_finish(t);
  if (env.model_device) return failed;
  for (int l = 6; l < 8; l++)
    if (env.link[l].data_out != data_cells_at_disable[l]) {
      tb_error("link %d sent %llu data cells after plane 3 was disabled and drained", l,
               (unsigned long long)(env.link[l].data_out - data_cells_at_disable[l]));
      failed = 1;
    }
  return failed;
}

static void tput_1500_plane_down(test_t *t) {
  throughput(t, 1500);
  t->step = plane_disable_events;
  t->finish = plane_down_finish;
}

static void tput_256(test_t *t) { throughput(t, 256); }
static void tput_257(test_t *t) { throughput(t, 257); }
static void tput_281(test_t *t) { throughput(t, 281); }
static void tput_282(test_t *t) { throughput(t, 282); }
static void tput_512(test_t *t) { throughput(t, 512); }
static void tput_1500(test_t *t) { throughput(t, 1500); }
static void tput_9216(test_t *t) { throughput(t, 9216); }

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

static void tput_one_beat(test_t *t) {
  throughput(t, 64);
  t->host_load = 1.2;
  t->peer_load = 1.2;
  t->finish = one_beat_finish;
}

static void tput_one_beat_single_voq(test_t *t) {
  tput_one_beat(t);
  t->adapters = 2;
  t->classes = 1;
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
    {0x00AC, 0x01010101, 0xffffffff}, {0x00C4, 0x00000000, 0x000001ff}, {0x0100, 0x00000000, 0xffffffff},
    {0x0104, 0x00000000, 0xffffffff}, {0x0108, 0x00000000, 0xffffffff}, {0x010C, 0x00000000, 0xffffffff},
    {0x0110, 0x00000000, 0x000000ff},
};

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
  tb_note("checking reset values, read after write and restore of %d registers and 512 port-map entries", count);
  apb_read(REG_ID, ID_VALUE, 0xffffffff, "ID");
  apb_read(REG_STATUS, 1, 0xffffffff, "STATUS");
  apb_read(REG_IRQ_STATUS, 0x4, 0x5, "IRQ_STATUS after the dropped first packet");
  apb_read(0x0044, 0, 0xffffffff, "unused 0044");
  apb_read(0x0ffc, 0, 0xffffffff, "unused 0ffc");
  for (int i = 0; i < count; i++) {
    snprintf(what, sizeof what, "reset value at %04x", registers[i].addr);
    apb_read(registers[i].addr, registers[i].reset, 0xffffffff, what);
  }
  for (int i = 0; i < count; i++) {
    uint32_t v = legal_value(registers[i].addr, registers[i].mask);
    snprintf(what, sizeof what, "written value at %04x", registers[i].addr);
    apb_write(registers[i].addr, v | ~registers[i].mask);
    apb_read(registers[i].addr, v, 0xffffffff, what);
    apb_write(registers[i].addr, registers[i].reset);
  }
  apb_write(REG_ID, 0x12345678);
  apb_read(REG_ID, ID_VALUE, 0xffffffff, "ID after a write");
  for (int port = 0; port < NUM_PORTS; port++) {
    uint32_t v = (uint32_t)rng_next(&env.rng) & 0x7ff;
    apb_write(REG_PORT_MAP + 4u * (unsigned)port, v | 0xfffff800u);
    apb_read(REG_PORT_MAP + 4u * (unsigned)port, v, 0xffffffff, "port-map entry");
    apb_write(REG_PORT_MAP + 4u * (unsigned)port, 0);
  }
}

static void reg_readback(test_t *t) {
  t->traffic_cycles = 6000;
  t->max_size = 1500;
  t->config = register_sequence;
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
};

test_t *test_find(const char *name) {
  for (size_t i = 0; i < sizeof tests / sizeof tests[0]; i++)
    if (!strcmp(tests[i].name, name)) {
      test_t *t = &tests[i];
      void (*setup)(test_t *) = t->setup;
      defaults(t);
      setup(t);
      return t;
    }
  return NULL;
}

void test_list(void) {
  for (size_t i = 0; i < sizeof tests / sizeof tests[0]; i++) printf("  %s\n", tests[i].name);
}
