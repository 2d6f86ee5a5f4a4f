/* Directed top-level tests */
#include <string.h>

#include "bvx_env.h"

static int cells_of(int length) { return (length + env.cfg.cell_size - 1) / env.cfg.cell_size; }

/* Compare one device count with the model, which may leave a few events to a free order */
static int expect_range(const char *name, uint32_t seen, uint64_t low, uint64_t high) {
  if (seen >= (uint32_t)low && seen <= (uint32_t)high) {
    tb_note("  %-20s %10u  model %llu to %llu", name, seen, (unsigned long long)low, (unsigned long long)high);
    return 0;
  }
  tb_error("%s reads %u, the model expects %llu to %llu", name, seen, (unsigned long long)low, (unsigned long long)high);
  return 1;
}

/* Compare one device count with the model and report it */
static int expect_count(const char *name, uint32_t seen, uint64_t expect) {
  if (seen == (uint32_t)expect) {
    tb_note("  %-20s %10u  model %llu", name, seen, (unsigned long long)expect);
    return 0;
  }
  tb_error("%s reads %u, the model expects %llu", name, seen, (unsigned long long)expect);
  return 1;
}

/* Send one packet from a peer into the fabric */
static packet_t *peer_send(int src, int port, int tclass, int length) {
  packet_t *p = sb_new_packet(src, -1, port, tclass, length);
  p->verdict = VERDICT_GOOD;
  sb_offer(p);
  adapter_enqueue(env.peer[src], p);
  return p;
}

static packet_t *peer_send_mc(int src, int group, int tclass, int length) {
  packet_t *p = sb_new_mc_packet(src, -1, group, tclass, length);
  p->verdict = VERDICT_GOOD;
  sb_offer(p);
  adapter_enqueue(env.peer[src], p);
  return p;
}

static void block_port(int port, int on) {
  if (on)
    env.blocked_ports[port / 32] |= 1u << (port % 32);
  else
    env.blocked_ports[port / 32] &= ~(1u << (port % 32));
}

/* Peers other than the device, in order */
static int peer_number(int k) {
  int n = 0;
  for (int a = 0; a < env.cfg.adapters; a++) {
    if (a == env.cfg.dut_id) continue;
    if (n++ == k) return a;
  }
  return -1;
}

/* Statistics after directed traffic */
enum {
  STATS_PRIME = 1500,
  STATS_LOAD_ON = 4500,
  STATS_LOAD_OFF = 13000,
  STATS_INJECT = 26000,
  STATS_CLAMP = 26200,
  STATS_ADMIT = 27000,
  STATS_ADMIT_SEND = 27100,
  STATS_ADMIT_END = 29000,
  STATS_HOLD = 31000,
  STATS_HOLD_SEND = 31300,
  STATS_HOLD_END = 36000,
  STATS_END = 50000,
  ADMIT_GUARANTEED = 20,
  ADMIT_VOQ_SHIFT = 15,
  ADMIT_CLASS_SHIFT = 8,
  ADMIT_XOFF = 16,
  ADMIT_XON = 8,
  ADMIT_HEADROOM = 40,
  ADMIT_LENGTH = 1000,
  ADMIT_GAP = 40,
  ADMIT_HELD = 44,
  LOSSY_ADMIT_CLASS = 5,
  LOSSLESS_ADMIT_CLASS = 6,
  HOLD_DOWN = 1500,
  UNHANDLED_MESSAGES = 3
};

typedef struct {
  int admitting;
  int voq_slots[MAX_PORTS * MAX_CLASSES];
  int class_slots[MAX_CLASSES];
  int source_slots[NUM_LANES * MAX_CLASSES];
  int ports[3];
  int clamp_sent;
  uint32_t global[2][NUM_COUNTERS];
  uint32_t stats[2][NUM_LANES * MAX_CLASSES][4];
  uint32_t source[MAX_ADAPTERS][4][2];
  uint32_t occupancy;
  uint32_t high_water[2];
  int largest_packet;
  int hold_group;
} stats_state_t;

static stats_state_t stats;

static int at_least(int a, int b) { return a > b ? a : b; }

/* Admit as the device must while nothing leaves, so slots only grow. Packets of one lane are sent far apart, so that
   every count has settled by the next first beat. */
static int stats_admit(test_t *t, packet_t *p) {
  (void)t;
  if (!stats.admitting || p->mc) return VERDICT_GOOD;
  int cells = cells_of(p->length);
  int voq = p->dst_port * MAX_CLASSES + p->tclass;
  int source = p->src_lane * MAX_CLASSES + p->tclass;
  int margin = cells_of(env.cfg.max_packet) + 4;
  int held = 0;
  for (int c = 0; c < MAX_CLASSES; c++) held += stats.class_slots[c];
  int free_slots = sizes.ingress_slots - held;

  /* Apply the first-beat rules, then the queue limit at the packet end */
  if ((env.cfg.lossless >> p->tclass) & 1) {
    if (stats.source_slots[source] > ADMIT_XOFF + ADMIT_HEADROOM - margin) return VERDICT_HEADROOM;
  } else {
    if (stats.class_slots[p->tclass] > at_least(ADMIT_GUARANTEED, free_slots >> ADMIT_CLASS_SHIFT) - margin)
      return VERDICT_ADMIT_CLASS;
    if (stats.voq_slots[voq] + cells > at_least(ADMIT_GUARANTEED, free_slots >> ADMIT_VOQ_SHIFT))
      return VERDICT_ADMIT_VOQ;
  }
  stats.voq_slots[voq] += cells;
  stats.class_slots[p->tclass] += cells;
  stats.source_slots[source] += cells;
  return VERDICT_GOOD;
}

static void stats_config(test_t *t) {
  (void)t;
  apb_write(REG_VCA_LIMIT, 0x1fffff);
  apb_write(REG_ERO_REASSEMBLY, 0x4000);
}

static void send_directed(int lane, int port, int tclass) {
  host_send(lane, sb_new_packet(env.cfg.dut_id, lane, port, tclass, ADMIT_LENGTH));
}

/* Cells that reach the device but are not for it, and messages it does not handle */
static void inject_bad_cells(void) {
  int dut = env.cfg.dut_id;
  int peer = peer_number(0);
  cell_t *c = cell_alloc();
  c->h.type = CELL_CONTROL;
  c->h.src_adapter = (unsigned)peer;
  c->h.dst_adapter = (unsigned)peer_number(1);
  c->h.length = 16;
  c->beats = 1;
  c->injected = INJECT_MISROUTED;
  inject_to_dut(2, c);

  c = cell_alloc();
  c->h.type = 7;
  c->h.src_adapter = (unsigned)peer;
  c->h.dst_adapter = (unsigned)dut;
  c->h.length = 16;
  c->beats = 1;
  c->injected = INJECT_MISROUTED;
  inject_to_dut(9, c);

  c = cell_alloc();
  c->h.type = CELL_CONTROL;
  c->h.src_adapter = (unsigned)peer;
  c->h.dst_adapter = (unsigned)dut;
  c->h.length = 16 * UNHANDLED_MESSAGES;
  c->beats = UNHANDLED_MESSAGES;
  unsigned types[UNHANDLED_MESSAGES] = {9, 12, 15};
  for (int k = 0; k < UNHANDLED_MESSAGES; k++) {
    message_t m = {0};
    m.type = types[k];
    m.port = 3;
    m.total[0] = 0x1234;
    beat_to_bytes(message_pack(&m), c->payload + 16 * k);
  }
  inject_to_dut(4, c);
  tb_note("a control cell for adapter %d on link 2, a cell of type 7 on link 9, and %d messages of unhandled types "
          "on link 4",
          peer_number(1), UNHANDLED_MESSAGES);
}

/* Give one drained device queue more credit than its balance limit allows */
static void send_clamp_grant(void) {
  int dut = env.cfg.dut_id;
  for (int k = 0; k < env.cfg.adapters - 1 && !stats.clamp_sent; k++) {
    adapter_t *a = env.peer[peer_number(k)];
    for (int i = 0; i < NUM_LANES * MAX_CLASSES && !stats.clamp_sent; i++) {
      flow_t *f = a->flow[dut * NUM_LANES * MAX_CLASSES + i];
      if (!f || !f->granted_bytes) continue;
      tb_note("adapter %d grants %d bytes beyond the balance limit to the device queue for port %d class %d", a->id,
              2048, f->port, f->tclass);
      adapter_grant_extra(a, f, 0x4000 + 2048);
      stats.clamp_sent = 1;
    }
  }
  if (!stats.clamp_sent) tb_error("no device queue had been granted credit, so no clamp could be provoked");
}

static void stats_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  int dut = env.cfg.dut_id;
  if (cycle < 0) return;

  /* Prime every reorder context with a lone cell */
  if (cycle == STATS_PRIME) {
    int group = env.group_list[0];
    for (int k = 0; k < env.cfg.adapters - 1; k++) {
      int a = peer_number(k);
      peer_send(a, global_port(dut, 0), 0, 64);
      peer_send_mc(a, group, 0, 64);
    }
    host_send(0, sb_new_packet(dut, 0, global_port(dut, 2), 0, 64));
    host_send(0, sb_new_mc_packet(dut, 0, group, 0, 64));
    tb_note("one lone unicast and multicast cell from every adapter, including the device to itself");
  }

  /* Run random traffic with bad packets, corrupted control cells and lost cells */
  if (cycle == STATS_LOAD_ON) {
    tb_note("random traffic on, with host faults, corrupted control cells and lost later cells toward the device");
    t->host_load = 0.35;
    t->peer_load = 0.3;
    for (int l = 0; l < NUM_LINKS; l++) env.link_corrupt[l] = 0.01;
    for (int p = 0; p < NUM_PLANES; p++) env.plane[p].loss = 0.01;
  }
  if (cycle == STATS_LOAD_OFF) {
    tb_note("traffic off, corruption and loss off");
    t->host_load = 0.0;
    t->peer_load = 0.0;
    for (int l = 0; l < NUM_LINKS; l++) env.link_corrupt[l] = 0.0;
    for (int p = 0; p < NUM_PLANES; p++) env.plane[p].loss = 0.0;
  }

  /* Inject bad cells and unhandled messages, then provoke a clamp */
  if (cycle == STATS_INJECT) {
    inject_bad_cells();
    apb_write(REG_VCA_LIMIT, 0x4000);
  }
  if (cycle == STATS_CLAMP) send_clamp_grant();

  /* Test admission limits on queues that receive no credit */
  if (cycle == STATS_ADMIT) {
    stats.ports[0] = global_port(peer_number(0), 0);
    stats.ports[1] = global_port(peer_number(0), 2);
    stats.ports[2] = global_port(peer_number(1), 0);
    for (int k = 0; k < 3; k++) block_port(stats.ports[k], 1);
    tb_note("admission limits on: guaranteed %d slots, XOFF %d, XON %d, headroom %d; ports %d, %d and %d get no "
            "credit",
            ADMIT_GUARANTEED, ADMIT_XOFF, ADMIT_XON, ADMIT_HEADROOM, stats.ports[0], stats.ports[1], stats.ports[2]);
    apb_read(REG_ING_OCCUPANCY, 0, 0x7fff, "ING_OCCUPANCY with the buffer drained");
    apb_write(REG_ING_ADMIT, ADMIT_VOQ_SHIFT | (ADMIT_CLASS_SHIFT << 4));
    apb_write(REG_ING_LIMITS, ADMIT_GUARANTEED | (1u << 15));
    apb_write(REG_ING_XOFF, ADMIT_XOFF | ((uint32_t)ADMIT_XON << 16));
    apb_write(REG_ING_HEADROOM, ADMIT_HEADROOM);
    t->ignore_pause = 1;
  }

  /* Send 8 lossy packets to one queue, 10 lossless packets from another lane, then 3 lossy packets to a second queue */
  if (cycle == STATS_ADMIT_SEND) stats.admitting = 1;
  for (int k = 0; k < 10; k++) {
    if (cycle != STATS_ADMIT_SEND + k * ADMIT_GAP) continue;
    if (k < 8) send_directed(0, stats.ports[0], LOSSY_ADMIT_CLASS);
    send_directed(4, stats.ports[2], LOSSLESS_ADMIT_CLASS);
  }
  for (int k = 0; k < 3; k++)
    if (cycle == STATS_ADMIT_SEND + 600 + k * ADMIT_GAP) send_directed(2, stats.ports[1], LOSSY_ADMIT_CLASS);
  if (cycle == STATS_ADMIT_END - 200) apb_read(REG_ING_OCCUPANCY, ADMIT_HELD, 0x7fff, "ING_OCCUPANCY under the limits");
  if (cycle == STATS_ADMIT_END) {
    tb_note("admission limits off, the blocked ports get credit again");
    stats.admitting = 0;
    t->ignore_pause = 0;
    for (int k = 0; k < 3; k++) block_port(stats.ports[k], 0);
    apb_write(REG_ING_LIMITS, 0);
    apb_write(REG_ING_ADMIT, 0x12);
    apb_write(REG_ING_XOFF, 0x28003000);
    apb_write(REG_ING_HEADROOM, 0x400);
  }

  /* Send multicast to a group with an adapter that no plane reaches */
  if (cycle == STATS_HOLD) {
    int lost = peer_number(2);
    tb_note("adapter %d becomes unreachable in every plane, hold-down %d cycles", lost, HOLD_DOWN);
    env.unreachable[lost / 32] |= 1u << (lost % 32);
    for (int l = 0; l < NUM_LINKS; l++) env.link[l].reach_due = 1;
    apb_write(REG_DSP_HOLD_DOWN, HOLD_DOWN);
    uint32_t adapters[4] = {0, 0, 0, 0};
    uint8_t lanes[MAX_ADAPTERS];
    memset(lanes, 0, sizeof lanes);
    adapters[lost / 32] |= 1u << (lost % 32);
    adapters[peer_number(0) / 32] |= 1u << (peer_number(0) % 32);
    lanes[lost] = 1;
    lanes[peer_number(0)] = 1;
    stats.hold_group = 4094;
    while (!group_empty(&env.cfg.group[stats.hold_group])) stats.hold_group--;
    group_write(stats.hold_group, adapters, lanes);
    write_group(stats.hold_group);
  }
  if (cycle == STATS_HOLD_SEND) {
    for (int k = 0; k < 2; k++) {
      packet_t *p = sb_new_mc_packet(dut, 6, stats.hold_group, 0, 300);
      host_send(6, p);
      p->verdict = VERDICT_MC_HOLD;
    }
  }
  if (cycle == STATS_HOLD_END) {
    int lost = peer_number(2);
    tb_note("adapter %d is reachable again", lost);
    env.unreachable[lost / 32] &= ~(1u << (lost % 32));
    for (int l = 0; l < NUM_LINKS; l++) env.link[l].reach_due = 1;
    apb_write(REG_DSP_HOLD_DOWN, 0x10000);
  }

  if (cycle > 0 && cycle % 5000 == 0) tb_note("statistics test at cycle %lld", (long long)cycle);
}

/* Read everything the counter section lists, twice for the global counters */
static void stats_read(test_t *t) {
  (void)t;
  tb_note("reading %d global counters twice, host statistics, occupancy and high-water", NUM_COUNTERS);
  for (int i = 0; i < NUM_COUNTERS; i++) apb_read_to(REG_COUNTERS + 4u * (unsigned)i, &stats.global[0][i]);
  for (int dir = 0; dir < 2; dir++)
    for (int entry = 0; entry < NUM_LANES * MAX_CLASSES; entry++)
      for (int word = 0; word < 4; word++)
        apb_read_to((dir ? REG_HTX_STATS : REG_HRX_STATS) + 16u * (unsigned)entry + 4u * (unsigned)word,
                    &stats.stats[dir][entry][word]);
  for (int a = 0; a < env.cfg.adapters; a++)
    for (int event = 0; event < 4; event++)
      for (int word = 0; word < 2; word++)
        apb_read_to(REG_SOURCE_STATS + 8u * (4u * (unsigned)a + (unsigned)event) + 4u * (unsigned)word,
                    &stats.source[a][event][word]);
  apb_read_to(REG_EGR_OCCUPANCY, &stats.occupancy);
  apb_read_to(REG_EGR_HIGH_WATER_ADDR, &stats.high_water[0]);
  apb_write(REG_EGR_HIGH_WATER_ADDR, 0);
  apb_read_to(REG_EGR_HIGH_WATER_ADDR, &stats.high_water[1]);
  for (int i = 0; i < NUM_COUNTERS; i++) apb_read_to(REG_COUNTERS + 4u * (unsigned)i, &stats.global[1][i]);
}

static int stats_finish(test_t *t) {
  int failed = 0;
  const port_tally_t *y = &env.tally;
  uint32_t *g = stats.global[0];
  (void)t;
  if (env.model_device) return 0;

  /* Check host drops and admission */
  uint64_t host_drops = 0;
  for (int v = 1; v < NUM_HOST_VERDICTS; v++) host_drops += env_verdicts(v);
  uint64_t refused = env_verdicts(VERDICT_ADMIT_VOQ) + env_verdicts(VERDICT_ADMIT_CLASS) + env_verdicts(VERDICT_HEADROOM);
  uint64_t accepted = g[CNT_HRX_PACKETS];
  tb_note("global counters against the model:");
  failed |= expect_count("HRX_DROP_BUFFER", g[CNT_HRX_DROP_BUFFER], 0);
  failed |= expect_count("IBM_ENQUEUED", g[CNT_IBM_ENQUEUED], accepted - host_drops - refused);
  failed |= expect_count("IBM_DISCARDED", g[CNT_IBM_DISCARDED], host_drops + refused);
  failed |= expect_count("IBM_DROP_VOQ", g[CNT_IBM_DROP_VOQ], env_verdicts(VERDICT_ADMIT_VOQ));
  failed |= expect_count("IBM_DROP_CLASS", g[CNT_IBM_DROP_CLASS], env_verdicts(VERDICT_ADMIT_CLASS));
  failed |= expect_count("IBM_DROP_HEADROOM", g[CNT_IBM_DROP_HEADROOM], env_verdicts(VERDICT_HEADROOM));
  failed |= expect_count("DSP_MC_DROPS", g[CNT_DSP_MC_DROPS], env_verdicts(VERDICT_MC_HOLD));

  /* Check messages both ways */
  dut_messages_settle(UINT64_MAX);
  failed |= expect_count("VCA_GRANTS", g[CNT_VCA_GRANTS], y->rx_grants);
  failed |= expect_range("VCA_GRANTS_STALE", g[CNT_VCA_GRANTS_STALE], y->rx_grants_stale,
                         y->rx_grants_stale + y->rx_grants_tied);
  failed |= expect_count("VCA_CLAMPED", g[CNT_VCA_CLAMPED], (uint64_t)stats.clamp_sent);
  failed |= expect_count("VCA_AGED", g[CNT_VCA_AGED], y->aged_advances - (uint64_t)stats.clamp_sent);
  failed |= expect_count("VCA_STATUS", g[CNT_VCA_STATUS], y->messages[MSG_STATUS]);
  failed |= expect_count("ECS_GRANTS", g[CNT_ECS_GRANTS], y->messages[MSG_GRANT]);
  failed |= expect_count("ECS_STATUS", g[CNT_ECS_STATUS], y->rx_status);
  failed |= expect_range("ECS_STATUS_STALE", g[CNT_ECS_STATUS_STALE], y->rx_status_stale,
                         y->rx_status_stale + y->rx_status_tied);
  failed |= expect_count("DSP_MESSAGES", g[CNT_DSP_MESSAGES], y->messages[MSG_GRANT] + y->messages[MSG_STATUS]);
  failed |= expect_count("MSG_DROPPED", g[CNT_MSG_DROPPED], y->rx_unhandled);

  /* Check data cells and packets */
  failed |= expect_count("DSP_CELLS", g[CNT_DSP_CELLS], y->data_cells[0] + y->data_cells[1]);
  failed |= expect_count("DSP_PACKETS", g[CNT_DSP_PACKETS], y->packets[0] + y->packets[1]);
  failed |= expect_count("EOQ_CELLS", g[CNT_EOQ_CELLS], y->rx_data[0] + y->rx_data[1]);
  failed |= expect_count("EOQ_PACKETS", g[CNT_EOQ_PACKETS], env.delivered_packets[1]);
  failed |= expect_count("EOQ_STALLS", g[CNT_EOQ_STALLS], 0);

  /* Check reorder against the release rules run on the arrivals at the links */
  ero_settle();
  uint64_t skip_low, skip_high;
  rebase_skips(&skip_low, &skip_high);
  tb_note("  reorder model: %llu numbers skipped, rebase skips seen at the links %llu to %llu",
          (unsigned long long)y->ero_skipped, (unsigned long long)skip_low, (unsigned long long)skip_high);
  failed |= expect_count("ERO_SKIPPED", g[CNT_ERO_SKIPPED], y->ero_skipped);
  failed |= expect_count("ERO_LATE", g[CNT_ERO_LATE], y->ero_late);
  uint64_t partial = 0;
  for (int i = 0; i < LOST_SLOTS; i++)
    if (env.lost_key[i] && env.lost_cells[i] == LOST_LATER) partial++;
  failed |= expect_count("ERO_PACKET_DROPS", g[CNT_ERO_PACKET_DROPS], partial);
  failed |= expect_count("ERO_OVERRUNS", g[CNT_ERO_OVERRUNS], y->ero_overruns);

  /* Check reorder events per source, 64-bit, low word first */
  const char *event_names[4] = {"late", "skipped", "timed out", "overrun"};
  int source_mismatches = 0;
  uint64_t source_total[4] = {0, 0, 0, 0};
  for (int a = 0; a < env.cfg.adapters; a++)
    for (int event = 0; event < 4; event++) {
      uint64_t seen = (uint64_t)stats.source[a][event][0] | ((uint64_t)stats.source[a][event][1] << 32);
      uint64_t expect = y->source_events[a][event];
      source_total[event] += expect;
      if (seen == expect) continue;
      source_mismatches++;
      tb_error("reorder statistics of source %d: %s reads %llu, the model expects %llu", a, event_names[event],
               (unsigned long long)seen, (unsigned long long)expect);
    }
  tb_note("reorder statistics of %d sources: late %llu, skipped %llu, timed out %llu, overrun %llu, %d differ",
          env.cfg.adapters, (unsigned long long)source_total[0], (unsigned long long)source_total[1],
          (unsigned long long)source_total[2], (unsigned long long)source_total[3], source_mismatches);
  failed |= source_mismatches != 0;

  /* Expect no handshake counts, since the handshake stays off */
  failed |= expect_count("RESTART_IN", g[CNT_RESTART_IN], 0);
  failed |= expect_count("RESTART_NEW", g[CNT_RESTART_NEW], 0);
  failed |= expect_count("RESTART_STALE", g[CNT_RESTART_STALE], 0);
  failed |= expect_count("RESTART_OUT", g[CNT_RESTART_OUT], 0);
  failed |= expect_count("DSP_FLUSHES", g[CNT_DSP_FLUSHES], 0);
  failed |= expect_count("IBM_FLUSHED", g[CNT_IBM_FLUSHED], 0);
  failed |= expect_count("MCP_GIVEN", g[CNT_MCP_GIVEN], 0);
  failed |= expect_count("MCP_UNMATCHED", g[CNT_MCP_UNMATCHED], 0);
  failed |= expect_count("RESTART_TIMEOUTS", g[CNT_RESTART_TIMEOUTS], 0);
  failed |= expect_count("VCA_FLUSH_CHARGES", g[CNT_VCA_FLUSH_CHARGES], 0);
  failed |= expect_count("VCA_RESTARTS", g[CNT_VCA_RESTARTS], 0);
  failed |= expect_count("MCP_EXPIRED", g[CNT_MCP_EXPIRED], 0);
  failed |= expect_count("MCP_TAKEN_BACK", g[CNT_MCP_TAKEN_BACK], 0);
  failed |= expect_count("MCP_CUTS", g[CNT_MCP_CUTS], 0);

  /* Check drops at host transmit, where no port leaves service */
  failed |= expect_count("EPS_DROPS", g[CNT_EPS_DROPS], y->eps_drops);

  /* Counters must not move once everything is quiet */
  for (int i = 0; i < NUM_COUNTERS; i++)
    if (stats.global[1][i] != g[i]) {
      tb_error("global counter %d moved from %u to %u between two reads with no traffic", i, g[i], stats.global[1][i]);
      failed = 1;
    }

  /* Check link counters */
  uint64_t hec = 0, crc = 0;
  for (int l = 0; l < NUM_LINKS; l++) {
    dut_link_t *link = &env.link[l];
    uint32_t seen[3] = {env_link_counter(l, LCNT_HEC_ERRORS), env_link_counter(l, LCNT_CRC_ERRORS),
                        env_link_counter(l, LCNT_MISROUTED)};
    uint64_t expect[3] = {link->hec_injected, link->crc_injected, link->misrouted_injected};
    const char *names[3] = {"LNK_HEC_ERRORS", "LNK_CRC_ERRORS", "LNK_MISROUTED"};
    hec += link->hec_injected;
    crc += link->crc_injected;
    for (int k = 0; k < 3; k++)
      if (seen[k] != (uint32_t)expect[k]) {
        tb_error("link %d: %s reads %u, the model expects %llu", l, names[k], seen[k], (unsigned long long)expect[k]);
        failed = 1;
      }
    if (env_link_counter(l, LCNT_EPOCH_CELLS) || env_link_counter(l, LCNT_EPOCH_MESSAGES)) {
      tb_error("link %d: LNK_EPOCH_CELLS %u and LNK_EPOCH_MESSAGES %u with the handshake off", l,
               env_link_counter(l, LCNT_EPOCH_CELLS), env_link_counter(l, LCNT_EPOCH_MESSAGES));
      failed = 1;
    }
    if (env_link_counter(l, LCNT_MSG_DROPPED)) {
      tb_error("link %d: LNK_MSG_DROPPED reads %u, no message buffer can fill at this load", l,
               env_link_counter(l, LCNT_MSG_DROPPED));
      failed = 1;
    }
  }
  tb_note("link counters: %llu header and %llu CRC faults injected, 2 cells misrouted, checked on 16 links",
          (unsigned long long)hec, (unsigned long long)crc);

  /* Check host statistics, 64-bit, low word first */
  int mismatches = 0;
  uint64_t totals[2] = {0, 0};
  for (int dir = 0; dir < 2; dir++)
    for (int entry = 0; entry < NUM_LANES * MAX_CLASSES; entry++) {
      const uint32_t *w = stats.stats[dir][entry];
      uint64_t packets = (uint64_t)w[0] | ((uint64_t)w[1] << 32);
      uint64_t bytes = (uint64_t)w[2] | ((uint64_t)w[3] << 32);
      const uint64_t *e = env.host_stats[dir][entry];
      totals[dir] += e[0];
      if (packets == e[0] && bytes == e[1]) continue;
      if (mismatches++ < 8)
        tb_error("host %s statistics of lane %d class %d: %llu packets and %llu bytes, the model counts %llu and %llu",
                 dir ? "transmit" : "receive", entry / MAX_CLASSES, entry % MAX_CLASSES, (unsigned long long)packets,
                 (unsigned long long)bytes, (unsigned long long)e[0], (unsigned long long)e[1]);
    }
  tb_note("host statistics: %llu packets received and %llu sent over 128 entries, %d entries differ",
          (unsigned long long)totals[0], (unsigned long long)totals[1], mismatches);
  failed |= mismatches != 0;

  /* Check egress occupancy and high-water */
  uint32_t high = stats.high_water[0] & 0x3fff;
  tb_note("EGR_OCCUPANCY %u, EGR_HIGH_WATER %u, after its restart %u; the largest packet took %d slots",
          stats.occupancy, high, stats.high_water[1], cells_of(stats.largest_packet));
  if (stats.occupancy != 0 || stats.high_water[1] != 0) {
    tb_error("egress occupancy %u and restarted high-water %u with every packet delivered, expected 0 and 0",
             stats.occupancy, stats.high_water[1]);
    failed = 1;
  }
  if (stats.high_water[0] >= 2u * (uint32_t)sizes.egress_slots || high > (uint32_t)sizes.egress_slots ||
      high < (uint32_t)cells_of(stats.largest_packet)) {
    tb_error("EGR_HIGH_WATER reads %08x, expected at least the %d slots of the largest packet and at most %d",
             stats.high_water[0], cells_of(stats.largest_packet), sizes.egress_slots);
    failed = 1;
  }
  return failed;
}

/* Note the largest packet the device delivered, one packet per cycle at most */
static void stats_track(test_t *t) {
  static uint64_t delivered_before;
  int length = (int)(env.delivered_bytes[1] - delivered_before);
  delivered_before = env.delivered_bytes[1];
  if (length > stats.largest_packet) stats.largest_packet = length;
  stats_events(t);
}

void stats_readback(test_t *t) {
  t->adapters = 4;
  t->cell_size = 256;
  t->credit_size = 1024;
  t->classes = 7;
  t->traffic_classes = 4;
  t->lossless = 0x4a;
  t->groups = 6;
  t->dut_member = 1.0;
  t->mc_share = 0.15;
  t->peer_mc_share = 0.15;
  t->max_size = 1500;
  t->bad_rate = 0.15;
  t->host_load = 0.0;
  t->peer_load = 0.0;
  t->htx_ready = 0.9;
  t->corrupt_control_only = 1;
  t->loss_later_only = 1;
  t->pause_allowed = 1;
  t->traffic_cycles = STATS_END;
  t->config = stats_config;
  t->admit = stats_admit;
  t->step = stats_track;
  t->read = stats_read;
  t->finish = stats_finish;
}

/* Multicast backpressure in both directions */
enum {
  MCB_THRESHOLD = 48,
  MCB_REFRESH = 300,
  MCB_EXPIRY = 1200,
  MCB_LOSSLESS = 1,
  MCB_LOSSY = 2,
  MCB_SOURCE_CLASS = 3,
  MCB_OTHER_CLASS = 0,
  MCB_RELEASE = 6000,
  MCB_PEERS_OFF = 9000,
  MCB_THRESHOLD_OFF = 9500,
  MCB_HOST_ON = 10000,
  MCB_CONGEST = 11000,
  MCB_CONGEST_END = 14000,
  MCB_HOST_OFF = 17000,
  MCB_END = 19000,
  MCB_ADMIT_ALLOWANCE = 16,
  MCB_TRANSMIT_ALLOWANCE = 32,
  MCB_STOP_CYCLES = 5,
  MCB_SEND_REACTION = 22,
  MCB_COUNT_DELAY = 3
};

typedef struct {
  int occupancy[MAX_CLASSES];
  int peak;
  uint64_t congested_at;
  uint64_t pause_seen[MAX_LINKS];
  uint64_t last_pause[MAX_LINKS];
  uint64_t refresh_low;
  uint64_t refresh_high;
  uint64_t worst_reaction;
  uint64_t released_at;
  uint64_t last_pause_any;
  uint64_t first_in;
  uint64_t last_in;
  uint64_t starts_seen[MAX_CLASSES];
  uint64_t late_start;
  uint64_t other_starts;
  uint64_t resumed_at;
  uint64_t rx_mc_before;
  uint64_t first_out;
  uint64_t peer_late[MAX_ADAPTERS];
  int failed;
} mcb_state_t;

static mcb_state_t mcb;

static void mcb_config(test_t *t) {
  (void)t;
  apb_write(REG_EOQ_MC_ADMIT, 0x1fffu | ((uint32_t)MCB_THRESHOLD << 16));
  apb_write(REG_MC_PAUSE, MCB_REFRESH | ((uint32_t)MCB_EXPIRY << 16));
  for (int lane = 0; lane < NUM_LANES; lane += 2)
    env.pause_in_hold |= (1ull << (lane * 8 + MCB_LOSSLESS)) | (1ull << (lane * 8 + MCB_LOSSY));
}

static void mcb_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  (void)t;
  if (cycle < 0) return;

  /* Send lossless and lossy multicast from the peers while the device host holds both classes */
  if (cycle < MCB_PEERS_OFF && cycle % 40 == 0) {
    int src = peer_number((int)((cycle / 40) % (uint64_t)(env.cfg.adapters - 1)));
    int tclass = (cycle / 40) % 2 ? MCB_LOSSY : MCB_LOSSLESS;
    if (tclass == MCB_LOSSLESS || cycle < 3000)
      peer_send_mc(src, env.group_list[rng_below(&env.rng, (uint32_t)env.group_count)], tclass,
                   rng_range(&env.rng, 64, 1024));
  }

  /* Follow the pause cells from the device */
  for (int l = 0; l < NUM_LINKS; l++) {
    if (env.mc_pause_count[l] == mcb.pause_seen[l]) continue;
    mcb.pause_seen[l] = env.mc_pause_count[l];
    uint64_t at = env.mc_pause_header[l];
    if (mcb.last_pause[l] && !mcb.released_at) {
      uint64_t gap = at - mcb.last_pause[l];
      if (!mcb.refresh_low || gap < mcb.refresh_low) mcb.refresh_low = gap;
      if (gap > mcb.refresh_high) mcb.refresh_high = gap;
    }
    if (!mcb.last_pause[l] && mcb.congested_at && at - mcb.congested_at > mcb.worst_reaction)
      mcb.worst_reaction = at - mcb.congested_at;
    if (!mcb.congested_at) {
      tb_error("link %d: multicast pause cell in cycle %llu before the lossless count passed %d slots", l,
               (unsigned long long)at, MCB_THRESHOLD);
      mcb.failed = 1;
    }
    mcb.last_pause[l] = at;
    mcb.last_pause_any = at;
    if (!mcb.first_out) mcb.first_out = at;
  }

  /* Check that every peer stops lossless multicast once the first pause cell has crossed its plane */
  for (int k = 0; k < env.cfg.adapters - 1 && mcb.first_out && !mcb.released_at; k++) {
    adapter_t *a = env.peer[peer_number(k)];
    uint64_t reaction = mcb.first_out + (uint64_t)env.plane[0].latency + 3 + MCB_STOP_CYCLES;
    if (a->mc_started[MCB_LOSSLESS] > reaction && a->mc_started[MCB_LOSSLESS] < a->mc_stop_until[MCB_LOSSLESS] &&
        a->mc_started[MCB_LOSSLESS] != mcb.peer_late[k]) {
      mcb.peer_late[k] = a->mc_started[MCB_LOSSLESS];
      tb_error("adapter %d started class %d multicast %llu cycles after the device's first pause header", a->id,
               MCB_LOSSLESS, (unsigned long long)(a->mc_started[MCB_LOSSLESS] - mcb.first_out));
      mcb.failed = 1;
    }
  }

  /* Let host transmit take both classes again */
  if (cycle == MCB_RELEASE) {
    tb_note("host transmit takes classes %d and %d again after %d lossless slots at most; pause cells every %llu to "
            "%llu cycles on each link",
            MCB_LOSSLESS, MCB_LOSSY, mcb.peak, (unsigned long long)mcb.refresh_low,
            (unsigned long long)mcb.refresh_high);
    env.pause_in_hold = 0;
    mcb.released_at = env.now;
  }
  if (cycle == MCB_THRESHOLD_OFF) apb_write(REG_EOQ_MC_ADMIT, 0x20002000);

  /* Let a peer report congestion of one class to the device as a source */
  if (cycle == MCB_HOST_ON)
    tb_note("device host sends multicast of classes %d and %d", MCB_SOURCE_CLASS, MCB_OTHER_CLASS);
  if (cycle >= MCB_HOST_ON && cycle < MCB_HOST_OFF && cycle % 16 == 0)
    for (int lane = 0; lane < NUM_LANES; lane += 2)
      if (env.host[lane].count < 3) {
        int tclass = (cycle / 16) % 2 ? MCB_SOURCE_CLASS : MCB_OTHER_CLASS;
        host_send(lane, sb_new_mc_packet(env.cfg.dut_id, lane, env.group_list[rng_below(&env.rng,
                                         (uint32_t)env.group_count)], tclass, rng_range(&env.rng, 64, 600)));
      }
  if (cycle == MCB_CONGEST) {
    tb_note("adapter %d reports class %d congested every %d cycles", peer_number(0), MCB_SOURCE_CLASS, MCB_REFRESH);
    env.peer[peer_number(0)]->mc_congested = 1u << MCB_SOURCE_CLASS;
  }
  if (cycle == MCB_CONGEST_END) {
    tb_note("adapter %d stops reporting congestion", peer_number(0));
    env.peer[peer_number(0)]->mc_congested = 0;
  }

  /* Follow pause cells reaching the device, and its multicast starts */
  if (env.tally.rx_mc_pause != mcb.rx_mc_before) {
    mcb.rx_mc_before = env.tally.rx_mc_pause;
    if (cycle >= MCB_CONGEST) {
      if (!mcb.first_in) mcb.first_in = env.peer_mc_pause_in;
      mcb.last_in = env.peer_mc_pause_in;
    }
  }
  for (int c = 0; c < MAX_CLASSES; c++) {
    if (env.mc_first_cells[c] == mcb.starts_seen[c]) continue;
    mcb.starts_seen[c] = env.mc_first_cells[c];
    uint64_t start = env.mc_last_start[c];
    if (c == MCB_OTHER_CLASS && mcb.first_in && !mcb.resumed_at) mcb.other_starts++;
    if (c != MCB_SOURCE_CLASS || !mcb.first_in) continue;
    uint64_t stop = mcb.first_in + MCB_STOP_CYCLES + MCB_TRANSMIT_ALLOWANCE;
    if (start > stop && start < mcb.last_in + MCB_EXPIRY) {
      if (start - mcb.first_in > mcb.late_start) mcb.late_start = start - mcb.first_in;
      tb_error("device started a class %d multicast packet in cycle %llu, %llu cycles after the first pause cell "
               "reached it",
               c, (unsigned long long)start, (unsigned long long)(start - mcb.first_in));
      mcb.failed = 1;
    }
    if (!mcb.resumed_at && start >= mcb.last_in + MCB_EXPIRY && env.now > MCB_CONGEST_END) mcb.resumed_at = start;
  }
}

/* Track the multicast count of the device egress, which cannot fall while host transmit holds the class */
static void mcb_step(test_t *t) {
  static uint64_t cells_seen[2];
  if (!mcb.released_at) {
    for (int k = 0; k < 2; k++) {
      int c = k ? MCB_LOSSY : MCB_LOSSLESS;
      uint64_t n = env.tally.rx_class_cells[c];
      if (n == cells_seen[k]) continue;
      cells_seen[k] = n;
      mcb.occupancy[c] = (int)n;
      if (c == MCB_LOSSLESS && n > MCB_THRESHOLD && !mcb.congested_at) {
        mcb.congested_at = env.tally.rx_last_trailer;
        tb_note("the device egress holds %llu lossless multicast slots, above the congestion threshold", 
                (unsigned long long)n);
      }
      if (c == MCB_LOSSLESS && (int)n > mcb.peak) mcb.peak = (int)n;
    }
  }
  mcb_events(t);
}

static int mcb_finish(test_t *t) {
  int failed = mcb.failed;
  int in_service = 0;
  (void)t;
  if (env.model_device) return 0;
  uint64_t bound = MCB_SEND_REACTION + MCB_COUNT_DELAY + MCB_ADMIT_ALLOWANCE;
  int limit = MCB_THRESHOLD + (env.cfg.adapters - 1) * (cells_of(1024) + (int)(bound + 40 + MCB_STOP_CYCLES + 20));
  for (int l = 0; l < NUM_LINKS; l++) in_service += mcb.last_pause[l] != 0;
  tb_note("device egress: congested in cycle %llu, pause header on %d links, worst %llu cycles after the congesting "
          "cell (bound %llu)",
          (unsigned long long)mcb.congested_at, in_service, (unsigned long long)mcb.worst_reaction,
          (unsigned long long)bound);
  tb_note("lossless multicast slots peaked at %d (threshold %d, bound %d); lossy class %d reached %d slots, "
          "classes named %02x",
          mcb.peak, MCB_THRESHOLD, limit, MCB_LOSSY, mcb.occupancy[MCB_LOSSY], env.mc_pause_classes);
  for (int k = 0; k < env.cfg.adapters - 1; k++) {
    adapter_t *a = env.peer[peer_number(k)];
    tb_note("adapter %d stopped class %d multicast %llu cycles after the device's first pause header (plane latency "
            "%d)",
            a->id, MCB_LOSSLESS, (unsigned long long)(a->mc_stop_seen[MCB_LOSSLESS] - mcb.first_out),
            env.plane[0].latency);
    if (!a->mc_stop_seen[MCB_LOSSLESS]) {
      tb_error("adapter %d never received a pause cell from the device", a->id);
      failed = 1;
    }
  }
  tb_note("refresh %llu to %llu cycles (interval %d); last pause header %llu cycles after host transmit resumed",
          (unsigned long long)mcb.refresh_low, (unsigned long long)mcb.refresh_high, MCB_REFRESH,
          (unsigned long long)(mcb.last_pause_any > mcb.released_at ? mcb.last_pause_any - mcb.released_at : 0));
  tb_note("device as a source: pause cells reached it from cycle %llu to %llu, %llu class %d starts while stopped, "
          "class %d resumed %llu cycles after the last pause cell (expiry %d)",
          (unsigned long long)mcb.first_in, (unsigned long long)mcb.last_in, (unsigned long long)mcb.other_starts,
          MCB_OTHER_CLASS, MCB_SOURCE_CLASS,
          (unsigned long long)(mcb.resumed_at ? mcb.resumed_at - mcb.last_in : 0), MCB_EXPIRY);
  if (!mcb.congested_at || in_service != NUM_LINKS) {
    tb_error("pause cells seen on %d of %d links in service", in_service, NUM_LINKS);
    failed = 1;
  }
  if (mcb.worst_reaction > bound) {
    tb_error("the pause header left %llu cycles after congestion, more than %llu", (unsigned long long)mcb.worst_reaction,
             (unsigned long long)bound);
    failed = 1;
  }
  if (mcb.refresh_low < MCB_REFRESH || mcb.refresh_high > MCB_REFRESH + 20) {
    tb_error("pause refresh every %llu to %llu cycles, programmed %d", (unsigned long long)mcb.refresh_low,
             (unsigned long long)mcb.refresh_high, MCB_REFRESH);
    failed = 1;
  }
  if (env.mc_pause_classes != 1u << MCB_LOSSLESS) {
    tb_error("pause cells named classes %02x, only lossless class %d was congested", env.mc_pause_classes,
             MCB_LOSSLESS);
    failed = 1;
  }
  if (mcb.peak > limit) {
    tb_error("lossless multicast slots reached %d, the sources did not stop", mcb.peak);
    failed = 1;
  }
  if (mcb.last_pause_any > mcb.released_at + 4000) {
    tb_error("pause cells went on %llu cycles after the congestion ended",
             (unsigned long long)(mcb.last_pause_any - mcb.released_at));
    failed = 1;
  }
  if (!mcb.first_in || !mcb.other_starts || !mcb.resumed_at) {
    tb_error("device as a source: pause in %llu, other class starts %llu, resumed %llu", (unsigned long long)mcb.first_in,
             (unsigned long long)mcb.other_starts, (unsigned long long)mcb.resumed_at);
    failed = 1;
  }
  if (mcb.resumed_at && mcb.resumed_at > mcb.last_in + MCB_EXPIRY + 400) {
    tb_error("class %d multicast resumed %llu cycles after the last pause cell, expiry %d", MCB_SOURCE_CLASS,
             (unsigned long long)(mcb.resumed_at - mcb.last_in), MCB_EXPIRY);
    failed = 1;
  }
  return failed;
}

void mc_backpressure(test_t *t) {
  t->adapters = 4;
  t->cell_size = 256;
  t->classes = 4;
  t->lossless = (1u << MCB_LOSSLESS) | (1u << MCB_SOURCE_CLASS);
  t->groups = 6;
  t->dut_member = 1.0;
  t->host_load = 0.0;
  t->peer_load = 0.0;
  t->htx_ready = 1.0;
  t->link_ready = 1.0;
  t->skew = 0;
  t->mc_pause_refresh = MCB_REFRESH;
  t->mc_pause_expiry = MCB_EXPIRY;
  t->traffic_cycles = MCB_END;
  t->config = mcb_config;
  t->step = mcb_step;
  t->finish = mcb_finish;
}

/* Pause reaction and headroom with one-beat lossless packets */
enum {
  PAUSE_XOFF = 2000,
  PAUSE_XON = 1000,
  PAUSE_REACTION_LIMIT = 256,
  PAUSE_HEADROOM_LIMIT = 256 + 5 + 3 * 72 + 4,
  PAUSE_COUNT_LAG = 3,
  PAUSE_SMALL_HEADROOM = 100,
  PAUSE_CLASS_FIRST = 1,
  PAUSE_CLASS_SECOND = 0,
  PAUSE_ROUND_CYCLES = 9000,
  PAUSE_SECOND_ROUND = 10000,
  PAUSE_HOST_ROUND = 18000,
  PAUSE_HOST_HOLD = 4000,
  PAUSE_HOST_END = 26000,
  PAUSE_END = 34000
};

typedef struct {
  int round;
  int sending;
  int headroom;
  int slots;
  int admitted;
  int refused;
  int maybe;
  int refused_total;
  int maybe_total;
  int after_rise;
  uint64_t rise;
  uint64_t crossed;
  uint64_t fall;
  uint64_t released;
  uint64_t cells_at_release;
  uint64_t xon_cells_at;
  int port;
  int tclass;
  int rise_delay;
  int worst_fall;
  uint32_t host_stalls;
  uint32_t high_water;
  int failed;
} pause_state_t;

static pause_state_t pr;

/* The headroom rule sees the lane's count up to three cycles late, so the first packets past its limit may go either
   way. Once one is refused the count stops growing, so every later one is refused too. */
static int pause_admit(test_t *t, packet_t *p) {
  (void)t;
  if (!pr.sending || p->tclass != pr.tclass) return VERDICT_GOOD;
  int limit = PAUSE_XOFF + pr.headroom - cells_of(env.cfg.max_packet) - 4;
  if (pr.slots > limit + PAUSE_COUNT_LAG) {
    pr.refused++;
    return VERDICT_HEADROOM;
  }
  if (pr.slots > limit) {
    p->optional = 1;
    pr.maybe++;
  }
  pr.slots++;
  pr.admitted++;
  if (pr.rise) pr.after_rise++;
  if (pr.slots == PAUSE_XOFF + 1) pr.crossed = env.now;
  return VERDICT_GOOD;
}

/* Each round uses a class whose queue has never held credit */
static void pause_round(int headroom, int tclass) {
  pr.round++;
  pr.tclass = tclass;
  pr.headroom = headroom;
  pr.slots = pr.admitted = pr.refused = pr.maybe = pr.after_rise = 0;
  pr.rise = pr.crossed = pr.fall = pr.released = pr.xon_cells_at = 0;
  pr.sending = 1;
  block_port(pr.port, 1);
  apb_write(REG_ING_HEADROOM, (uint32_t)headroom);
  tb_note("round %d: one-beat lossless packets of class %d at one per cycle toward port %d, which gets no credit; "
          "XOFF %d, headroom %d",
          pr.round, tclass, pr.port, PAUSE_XOFF, headroom);
}

/* Host pause at the device egress while a peer sends one-beat lossless packets at one per cycle */
static void pause_host_round(void) {
  int64_t cycle = env_traffic_cycle();
  int bit = PAUSE_CLASS_FIRST;
  if (cycle == PAUSE_HOST_ROUND) {
    tb_note("round 3: adapter %d sends one-beat class %d packets at one per cycle to the device, whose host pauses "
            "the class for %d cycles",
            peer_number(0), bit, PAUSE_HOST_HOLD);
    pr.host_stalls = env_counter(CNT_EOQ_STALLS);
  }
  if (cycle >= PAUSE_HOST_ROUND && cycle < PAUSE_HOST_END && sb_pending_from_peers() < 3000)
    peer_send(peer_number(0), global_port(env.cfg.dut_id, 0), bit, 64);
  if (cycle == PAUSE_HOST_ROUND + 500) {
    env.pause_in_hold |= 1ull << bit;
    env.pause_since[bit] = env.now;
    env.pause_stalls[bit] = env.htx_stalls;
  }
  if (cycle == PAUSE_HOST_ROUND + 500 + PAUSE_HOST_HOLD) {
    env.pause_in_hold &= ~(1ull << bit);
    tb_note("round 3: host pause released, %d packets wait at the peer or in the device", sb_pending_from_peers());
  }
}

static void pause_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  int bit = pr.tclass;
  (void)t;
  if (cycle < 0) return;
  if (cycle == 100) {
    pr.port = global_port(peer_number(0), 0);
    pause_round(PAUSE_HEADROOM_LIMIT, PAUSE_CLASS_FIRST);
  }
  if (cycle == PAUSE_SECOND_ROUND) pause_round(PAUSE_SMALL_HEADROOM, PAUSE_CLASS_SECOND);
  pause_host_round();

  /* Offer a packet whenever the lane has room, until the reaction limit after the rise */
  int on = (int)((env.pause_out >> bit) & 1);
  if (pr.sending && on && !pr.rise) {
    pr.rise = env.now;
    pr.rise_delay = pr.crossed ? (int)(env.now - pr.crossed) : -1;
    tb_note("pause_out[%d] rose with %d slots held, %d cycles after the packet that passed XOFF", bit, pr.slots,
            pr.rise_delay);
  }
  if (pr.sending && pr.rise && env.now >= pr.rise + PAUSE_REACTION_LIMIT) {
    /* Withdraw the queued packets, but never the beat already on the bus */
    host_port_t *h = &env.host[0];
    packet_t *held = env.hrx_valid ? h->head : NULL;
    if (held) held->next = NULL;
    h->head = h->tail = held;
    h->count = held ? 1 : 0;
    pr.sending = 0;
    tb_note("the host stops starting packets %d cycles after the rise: %d admitted after the rise, %d refused",
            PAUSE_REACTION_LIMIT, pr.after_rise, pr.refused);
  }
  if (pr.sending && env.host[0].count < 3)
    host_send(0, sb_new_packet(env.cfg.dut_id, 0, pr.port, pr.tclass, 64));

  /* Give credit again once the host has stopped, and watch pause_out fall */
  if (!pr.sending && pr.rise && !pr.released && env.now >= pr.rise + PAUSE_REACTION_LIMIT + 500) {
    pr.released = env.now;
    pr.cells_at_release = env.tally.data_cells[0];
    block_port(pr.port, 0);
    tb_note("port %d gets credit again", pr.port);
  }
  if (pr.released && !pr.xon_cells_at && env.tally.data_cells[0] - pr.cells_at_release >= (uint64_t)(pr.slots - PAUSE_XON))
    pr.xon_cells_at = env.now;
  if (pr.released && !on && !pr.fall) {
    pr.fall = env.now;
    tb_note("pause_out[%d] fell %llu cycles after credit returned", bit, (unsigned long long)(pr.fall - pr.released));
  }
  if (pr.released && pr.xon_cells_at && !pr.fall && env.now == pr.xon_cells_at + 9) {
    tb_error("pause_out[%d] still high 8 cycles after %d cells had left, which brings the count to XON",
             bit, pr.slots - PAUSE_XON);
    pr.failed = 1;
  }
  if (pr.released && pr.fall == env.now) {
    int expect_refused = pr.round == 1 ? 0 : -1;
    tb_note("round %d: %d packets admitted (%d after the rise, the last %d of them may be refused), %d refused, headroom "
            "used %d of %d slots",
            pr.round, pr.admitted, pr.after_rise, pr.maybe, pr.refused, pr.slots > PAUSE_XOFF ? pr.slots - PAUSE_XOFF : 0,
            pr.headroom);
    if (expect_refused == 0 && (pr.refused || pr.maybe)) {
      tb_error("%d lossless packets refused with the headroom at the specification's %d slots", pr.refused,
               PAUSE_HEADROOM_LIMIT);
      pr.failed = 1;
    }
    if (pr.round == 2 && !pr.refused) {
      tb_error("no packet refused with a headroom of %d slots, which the reaction time must exceed",
               PAUSE_SMALL_HEADROOM);
      pr.failed = 1;
    }
    if (pr.rise_delay < 0 || pr.rise_delay > 2) {
      tb_error("pause_out rose %d cycles after the packet that took the slots past XOFF", pr.rise_delay);
      pr.failed = 1;
    }
    pr.refused_total += pr.refused;
    pr.maybe_total += pr.maybe;
  }
}

static void pause_config(test_t *t) {
  (void)t;
  apb_write(REG_ING_XOFF, PAUSE_XOFF | ((uint32_t)PAUSE_XON << 16));
  apb_write(REG_VCA_TIMERS, 0xffffu | (0x2000u << 16));
}

static void pause_read(test_t *t) {
  (void)t;
  apb_read_to(REG_EGR_HIGH_WATER_ADDR, &pr.high_water);
}

static int pause_finish(test_t *t) {
  int failed = pr.failed;
  (void)t;
  if (env.model_device) return 0;
  failed |= expect_range("IBM_DROP_HEADROOM", env_counter(CNT_IBM_DROP_HEADROOM), (uint64_t)pr.refused_total,
                         (uint64_t)(pr.refused_total + pr.maybe_total));
  failed |= expect_count("EOQ_STALLS", env_counter(CNT_EOQ_STALLS), 0);
  failed |= expect_count("ERO_LATE", env_counter(CNT_ERO_LATE), 0);
  tb_note("round 3: %llu packets delivered to the device host, egress high-water %u slots, largest fabric delay %llu "
          "cycles",
          (unsigned long long)env.delivered_packets[1], pr.high_water & 0x3fff,
          (unsigned long long)env.link[0].latency_max);
  if (env.pause_out) {
    tb_error("pause_out is %016llx with every queue drained", (unsigned long long)env.pause_out);
    failed = 1;
  }
  if (pr.round != 2 || !pr.fall) {
    tb_error("the second round did not complete (round %d)", pr.round);
    failed = 1;
  }
  return failed;
}

void pause_reaction_one_beat(test_t *t) {
  t->adapters = 2;
  t->cell_size = 128;
  t->credit_size = 512;
  t->classes = 2;
  t->lossless = (1u << PAUSE_CLASS_FIRST) | (1u << PAUSE_CLASS_SECOND);
  t->breakout = 0x00;
  t->peer_breakout = 0x00;
  t->host_load = 0.0;
  t->peer_load = 0.0;
  t->htx_ready = 1.0;
  t->link_ready = 1.0;
  t->ignore_pause = 1;
  t->pause_allowed = 1;
  t->traffic_cycles = PAUSE_END;
  t->drain_cycles = 30000;
  t->config = pause_config;
  t->admit = pause_admit;
  t->read = pause_read;
  t->step = pause_events;
  t->finish = pause_finish;
}

/* A grant just after a queue drains, its use by the next packet, and aged credit granted again */
enum {
  DRAIN_CLASS = 2,
  DRAIN_AGING = 0x1000,
  DRAIN_WALK = 4200,
  DRAIN_LOOP_LIMIT = 1000,
  DRAIN_WIRE_ALLOWANCE = 64,
  DRAIN_END = 30000
};

typedef struct {
  int state;
  int port;
  flow_t *flow;
  uint64_t packets_seen;
  uint64_t drained;
  uint64_t sent_at;
  uint32_t granted_before;
  uint32_t aged_before;
  uint64_t aged_at;
  int failed;
} drain_state_t;

static drain_state_t dr;

static void drain_send(int length) {
  host_send(0, sb_new_packet(env.cfg.dut_id, 0, dr.port, DRAIN_CLASS, length));
  dr.sent_at = env.now;
}

static void drain_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  int dut = env.cfg.dut_id;
  adapter_t *peer = env.peer[peer_number(0)];
  (void)t;
  if (cycle < 0) return;
  int left = env.tally.packets[0] != dr.packets_seen;
  dr.packets_seen = env.tally.packets[0];
  if (!dr.flow && dr.port) dr.flow = peer->flow[(dut * NUM_LANES + env.cfg.port_map[dr.port].lane) * MAX_CLASSES + DRAIN_CLASS];

  switch (dr.state) {
    case 0:
      if (cycle != 100) break;
      dr.port = global_port(peer_number(0), 0);
      tb_note("packet 1 of 300 bytes toward port %d class %d", dr.port, DRAIN_CLASS);
      drain_send(300);
      dr.state = 1;
      break;
    case 1:
      if (!left) break;
      dr.drained = env.now;
      tb_note("packet 1 left the device %llu cycles after it was offered; the peer grants one more credit now",
              (unsigned long long)(env.now - dr.sent_at));
      adapter_grant_extra(peer, dr.flow, (uint32_t)env.cfg.credit_size);
      dr.granted_before = dr.flow->granted_bytes;
      dr.state = 2;
      break;
    case 2:
      if (env.now < dr.drained + 1000) break;
      tb_note("packet 2 of 600 bytes, which the kept balance covers");
      drain_send(600);
      dr.state = 3;
      break;
    case 3:
      if (!left) break;
      dr.drained = env.now;
      tb_note("packet 2 left %llu cycles after it was offered, granted total %u before and %u now",
              (unsigned long long)(env.now - dr.sent_at), dr.granted_before, dr.flow->granted_bytes);
      if (dr.flow->granted_bytes != dr.granted_before) {
        tb_error("packet 2 needed new credit although the queue kept a balance of %u bytes",
                 dr.granted_before - 300);
        dr.failed = 1;
      }
      dr.aged_before = dr.flow->aged_bytes;
      dr.state = 4;
      break;
    case 4:
      if (dr.flow->aged_bytes == dr.aged_before) {
        if (env.now > dr.drained + DRAIN_AGING + DRAIN_WALK + 400) {
          tb_error("the drained queue kept its balance %llu cycles", (unsigned long long)(env.now - dr.drained));
          dr.failed = 1;
          dr.state = 6;
        }
        break;
      }
      dr.aged_at = env.now;
      uint32_t unused = total_sub(dr.flow->granted_bytes, total_add(dr.flow->sent_bytes, dr.flow->aged_bytes));
      tb_note("the balance aged %llu cycles after packet 2 left (aging time %d): aged total %u, sent %u, granted %u",
              (unsigned long long)(env.now - dr.drained), DRAIN_AGING, dr.flow->aged_bytes, dr.flow->sent_bytes,
              dr.flow->granted_bytes);
      if (env.now + DRAIN_WIRE_ALLOWANCE < dr.drained + DRAIN_AGING) {
        tb_error("the balance aged before the aging time");
        dr.failed = 1;
      }
      if (unused) {
        tb_error("%u granted bytes are neither sent nor reported aged", unused);
        dr.failed = 1;
      }
      dr.granted_before = dr.flow->granted_bytes;
      dr.state = 5;
      break;
    case 5:
      if (env.now < dr.aged_at + 500) break;
      tb_note("packet 3 of 900 bytes, which needs the aged credit granted again");
      drain_send(900);
      dr.state = 6;
      break;
    case 6:
      if (!left) break;
      tb_note("packet 3 left %llu cycles after it was offered, granted total %u before and %u now",
              (unsigned long long)(env.now - dr.sent_at), dr.granted_before, dr.flow->granted_bytes);
      if (env.now - dr.sent_at > DRAIN_LOOP_LIMIT) {
        tb_error("packet 3 waited more than %d cycles for credit", DRAIN_LOOP_LIMIT);
        dr.failed = 1;
      }
      if (dr.flow->granted_bytes == dr.granted_before) {
        tb_error("packet 3 left without a new grant, so the aged credit was spent twice");
        dr.failed = 1;
      }
      dr.state = 7;
      break;
    default:
      break;
  }
}

static int drain_finish(test_t *t) {
  (void)t;
  if (env.model_device) return 0;
  if (dr.state != 7) {
    tb_error("the sequence stopped in step %d", dr.state);
    return 1;
  }
  return dr.failed;
}

void credit_after_drain(test_t *t) {
  t->adapters = 2;
  t->cell_size = 256;
  t->credit_size = 1024;
  t->classes = 4;
  t->host_load = 0.0;
  t->peer_load = 0.0;
  t->htx_ready = 1.0;
  t->traffic_cycles = DRAIN_END;
  t->step = drain_events;
  t->finish = drain_finish;
}

/* Restart handshake with epochs */
enum {
  RESTART_REFRESH = 600,
  RESTART_RESET_AT = 8000,
  RESTART_PEER_AT = 8000,
  RESTART_TRAFFIC = 24000
};

typedef struct {
  int peer;
  uint32_t peer_state[MAX_ADAPTERS];
  uint32_t timeouts;
  uint32_t irq_status;
  int probed;
  int injected;
  uint64_t injected_at;
  int failed;
} restart_state_t;

static restart_state_t rs;

static void restart_config(test_t *t) {
  (void)t;
  if (env.reset_count > 1) {
    env.cfg.restart_number = (env.cfg.restart_number + 1) & 0xff;
    if (env.model_device) env.peer[env.cfg.dut_id]->number = env.cfg.restart_number;
    tb_note("software writes restart number %u after the reset", env.cfg.restart_number);
  }
}

/* Check the handshake registers in the first cycles after each reset */
static void restart_probe(void) {
  if (env.rst_n && env.run_cycle == 0 && rs.probed < env.reset_count) {
    rs.probed = env.reset_count;
    apb_probe_value(REG_RESTART_CONFIG, 0x10000000, INIT_CYCLES + 2);
    apb_probe_value(REG_RESTART_PEER_STATE, 0, INIT_CYCLES + 4);
  }
}

void restart_read(test_t *t) {
  (void)t;
  for (int a = 0; a < env.cfg.adapters; a++) {
    apb_write(REG_RESTART_PEER, (uint32_t)a);

    /* Leave a read between, since the state read shows the state two cycles before its setup phase */
    apb_read(REG_ID, ID_VALUE, 0xffffffff, "ID");
    apb_read_to(REG_RESTART_PEER_STATE, &rs.peer_state[a]);
  }
  apb_read_to(REG_COUNTERS + 4u * CNT_RESTART_TIMEOUTS, &rs.timeouts);
  apb_read_to(REG_IRQ_STATUS, &rs.irq_status);
}

/* Check the peer reset time-outs against the range that the model allows */
static int restart_timeouts_check(void) {
  uint64_t least, most;
  int raised = (int)((rs.irq_status >> IRQ_RESTART_TIMEOUT) & 1);
  restart_timeouts_expected(&least, &most);
  tb_note("RESTART_TIMEOUTS %u, the model allows %llu to %llu, IRQ_STATUS %04x", rs.timeouts,
          (unsigned long long)least, (unsigned long long)most, rs.irq_status);
  if (rs.timeouts < least || rs.timeouts > most) {
    tb_error("RESTART_TIMEOUTS reads %u, the model allows %llu to %llu", rs.timeouts, (unsigned long long)least,
             (unsigned long long)most);
    return 1;
  }
  /* Leave the cause to a test that clears IRQ_STATUS and checks it itself */
  if (env.irq_status_written) return 0;
  if (raised != (rs.timeouts != 0)) {
    tb_error("IRQ_STATUS [%d] is %d with RESTART_TIMEOUTS at %u", IRQ_RESTART_TIMEOUT, raised, rs.timeouts);
    return 1;
  }
  return 0;
}

int restart_finish(test_t *t) {
  int failed = rs.failed;
  const port_tally_t *y = &env.tally;
  (void)t;
  if (env.model_device) return 0;
  tb_note("restart counters and epoch drops against the model:");
  failed |= expect_count("RESTART_IN", env_counter(CNT_RESTART_IN), y->restart_in);
  failed |= expect_count("RESTART_NEW", env_counter(CNT_RESTART_NEW), y->restart_new);
  failed |= expect_count("RESTART_STALE", env_counter(CNT_RESTART_STALE), y->restart_stale);
  failed |= expect_count("RESTART_OUT", env_counter(CNT_RESTART_OUT), y->restart_out);
  failed |= restart_timeouts_check();
  failed |= expect_count("ERO_LATE", env_counter(CNT_ERO_LATE), 0);
  failed |= expect_count("MSG_DROPPED", env_counter(CNT_MSG_DROPPED), y->rx_unhandled);
  uint64_t cells = 0, messages = 0;
  for (int l = 0; l < NUM_LINKS; l++) {
    cells += y->epoch_cells[l];
    messages += y->epoch_messages[l];
    if (env_link_counter(l, LCNT_EPOCH_CELLS) != (uint32_t)y->epoch_cells[l] ||
        env_link_counter(l, LCNT_EPOCH_MESSAGES) != (uint32_t)y->epoch_messages[l]) {
      tb_error("link %d: LNK_EPOCH_CELLS %u and LNK_EPOCH_MESSAGES %u, the model expects %llu and %llu", l,
               env_link_counter(l, LCNT_EPOCH_CELLS), env_link_counter(l, LCNT_EPOCH_MESSAGES),
               (unsigned long long)y->epoch_cells[l], (unsigned long long)y->epoch_messages[l]);
      failed = 1;
    }
  }
  tb_note("  epoch drops over all links: %llu cells and %llu messages", (unsigned long long)cells,
          (unsigned long long)messages);
  for (int a = 0; a < env.cfg.adapters; a++) {
    uint32_t expect = 0xb00u | env.dut_recorded[a];
    uint32_t seen = rs.peer_state[a] & 0xfffu;
    if (seen == expect) continue;
    tb_error("RESTART_PEER_STATE of adapter %d reads %03x, expected %03x (recorded, complete, no reset pending, open)",
             a, seen, expect);
    failed = 1;
  }
  tb_note("RESTART_PEER_STATE read for %d adapters", env.cfg.adapters);
  return failed;
}

void restart_common(test_t *t) {
  t->adapters = 4;
  t->cell_size = 256;
  t->credit_size = 1024;
  t->classes = 4;
  t->lossless = 0x0a;
  t->max_size = 1500;
  t->host_load = 0.4;
  t->peer_load = 0.4;
  t->traffic_cycles = RESTART_TRAFFIC;
  t->config = restart_config;
  t->read = restart_read;
  t->finish = restart_finish;
  env.restart_on = 1;
  env.restart_refresh = RESTART_REFRESH;
}

/* The device is reset alone while its peers keep running */
static void restart_device_events(test_t *t) {
  (void)t;
  restart_probe();
  if (env_traffic_cycle() >= 0) env.restart_live = 1;
}

/* Every peer must see the device's new epoch start at sequence number 0 */
static int restart_device_finish(test_t *t) {
  int failed = restart_finish(t);
  if (env.model_device) return failed;
  for (int k = 0; k < env.cfg.adapters - 1; k++) {
    int a = peer_number(k);
    if (env.epoch_low[a] == 0) continue;
    tb_error("the lowest unicast sequence number of the device's new epoch toward adapter %d is %d, expected 0", a,
             env.epoch_low[a]);
    failed = 1;
  }
  tb_note("the device's new epoch started at sequence number 0 toward all %d peers", env.cfg.adapters - 1);
  return failed;
}

void restart_device_alone(test_t *t) {
  restart_common(t);
  t->reset_at = RESTART_RESET_AT;
  t->step = restart_device_events;
  t->finish = restart_device_finish;
}

/* The device is reset alone while multicast runs both ways beside unicast */
void restart_multicast(test_t *t) {
  restart_device_alone(t);
  t->groups = 6;
  t->dut_member = 0.5;
  t->mc_share = 0.2;
  t->peer_mc_share = 0.2;
}

/* One peer is reset alone and comes back with a new number */
static void restart_peer_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  (void)t;
  restart_probe();
  if (cycle >= 0) env.restart_live = 1;
  if (cycle != RESTART_PEER_AT) return;
  restart_peer_now(peer_number(1));
}

/* Reset one peer model alone, which comes back with the next restart number */
void restart_peer_now(int p) {
  adapter_t *old = env.peer[p];
  int lost = sb_lose_from(p);
  planes_flush_adapter(p);
  env.peer[p] = adapter_new(p);
  env.peer[p]->number = (old->number + 1) & 0xff;
  env.watch_adapter = p;
  env.watch_number = env.peer[p]->number;
  env.watch_seq = -1;
  tb_note("adapter %d is reset alone with %d packets in it or on their way to it, and restarts with number %u", p,
          lost, env.peer[p]->number);
}

static int restart_peer_finish(test_t *t) {
  int failed = restart_finish(t);
  if (!env.model_device && env.watch_seq != 0) {
    tb_error("the first unicast cell of the new epoch toward adapter %d has sequence number %d, expected 0",
             env.watch_adapter, env.watch_seq);
    failed = 1;
  }
  return failed;
}

void restart_peer_alone(test_t *t) {
  restart_common(t);
  t->step = restart_peer_events;
  t->finish = restart_peer_finish;
}

/* A cell sent before the peer saw the device restart arrives after it */
static void restart_stale_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  (void)t;
  restart_probe();
  if (cycle >= 0 && !env.restart_live) {
    env.restart_live = 1;
    env.watch_adapter = peer_number(0);
  }
  if (cycle == RESTART_RESET_AT - 500) env.stale_valid = 1;
  if (env.reset_count > 1 && env.stale_valid == 2 && !rs.injected && env.dut_restart_out_at &&
      env.dut_restart_out_at >= env.phase_time) {
    cell_t *c = cell_alloc();
    *c = env.stale_cell;
    c->next = NULL;
    c->injected = INJECT_PLAIN;
    inject_to_dut(env.stale_link, c);
    rs.injected = 1;
    rs.injected_at = env.now;
    tb_note("an old cell of adapter %d (sequence %u, epoch %04x) reaches the device on link %d after its first "
            "restart message",
            env.watch_adapter, c->h.seq, c->h.reserved, env.stale_link);
  }
}

static int restart_stale_finish(test_t *t) {
  int failed = restart_finish(t);
  if (!env.model_device && !rs.injected) {
    tb_error("the old cell was never delivered after the restart");
    failed = 1;
  }
  return failed;
}

void restart_stale_cell(test_t *t) {
  restart_common(t);
  t->seq_start = 20000;
  t->reset_at = RESTART_RESET_AT;
  t->step = restart_stale_events;
  t->finish = restart_stale_finish;
}

/* A control cell without an epoch reaches the device with its header in the access phase of the enable write */
enum { EDGE_FROM = 2000, EDGE_LINK = 0, EDGE_MESSAGES = 4 };

static struct {
  uint64_t written;
  uint64_t access;
  int placed;
} edge;

static void edge_access(uint32_t value, int slverr, uint64_t access) {
  (void)value;
  (void)slverr;
  edge.access = access;
}

static void restart_edge_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  (void)t;
  if (cycle >= 0) env.restart_live = 1;

  /* Note whether the cell led the link in the cycle after the write was issued */
  if (edge.written && env.now == edge.written + 2) {
    const dut_link_t *link = &env.link[EDGE_LINK];
    edge.placed = link->rx_cell_pending && link->rx_cell.injected && link->rx_header_time == edge.written + 1;
  }
  if (cycle < EDGE_FROM || edge.written || apb_queued() || env.apb_outstanding || !dut_link_quiet(EDGE_LINK)) return;

  /* Queue the cell for the next cycle and issue the write now, so its header is on the link in the access phase */
  cell_t *c = cell_alloc();
  message_t m = {0};
  m.type = MSG_STATUS;
  c->h.type = CELL_CONTROL;
  c->h.src_adapter = (unsigned)peer_number(0);
  c->h.dst_adapter = (unsigned)env.cfg.dut_id;
  c->h.length = 16u * EDGE_MESSAGES;
  c->beats = EDGE_MESSAGES;
  for (int i = 0; i < EDGE_MESSAGES; i++) beat_to_bytes(message_pack(&m), c->payload + 16 * i);
  inject_to_dut(EDGE_LINK, c);
  c->ready = env.now + 1;
  apb_write(REG_RESTART_CONFIG, 1u | ((uint32_t)RESTART_REFRESH << 16));
  apb_then(edge_access);
  edge.written = env.now;
  tb_note("the enable write is issued with a control cell of %d messages from adapter %d due on link %d next",
          EDGE_MESSAGES, peer_number(0), EDGE_LINK);
}

static int restart_edge_finish(test_t *t) {
  int failed = restart_finish(t);
  if (env.model_device) return failed;
  if (!edge.written || edge.access != edge.written + 2 || !edge.placed) {
    tb_error("the control cell missed the access phase of the enable write (issued %llu, access %llu, placed %d)",
             (unsigned long long)edge.written, (unsigned long long)edge.access, edge.placed);
    return 1;
  }
  tb_note("the control cell led link %d in the access phase of the enable write", EDGE_LINK);
  return failed;
}

void restart_enable_edge(test_t *t) {
  restart_common(t);

  /* Keep the device from sending before its handshake, since the peers drop what arrives before it */
  t->host_load = 0.0;
  t->traffic_cycles = 12000;
  t->restart_late = 1;
  t->step = restart_edge_events;
  t->finish = restart_edge_finish;
}

/* A destination that every plane loses is flushed while the others run */
enum {
  FLUSH_HOLD_STEPS = 12,
  FLUSH_HOLD_DOWN = 256 * (FLUSH_HOLD_STEPS + 1) + 2,
  FLUSH_LOSE = 4000,
  FLUSH_RETURN = 14000,
  FLUSH_SETTLE = 2 * 2048,
  FLUSH_END = 24000,
  FLUSH_REG_HOLD_DOWN = 0x01B4
};

typedef struct {
  int lost;
  uint64_t lost_at;
  uint64_t window_start;
  uint64_t bytes_start[MAX_ADAPTERS];
  uint64_t offered_start[MAX_ADAPTERS];
  uint64_t bytes_end[MAX_ADAPTERS];
  uint64_t offered_end[MAX_ADAPTERS];
  uint64_t window_end;
} flush_state_t;

static flush_state_t fl;

/* Bytes the device delivered to and took for each peer, from the packet records */
static void flush_snapshot(uint64_t *delivered, uint64_t *offered) {
  memset(delivered, 0, sizeof(uint64_t) * MAX_ADAPTERS);
  memset(offered, 0, sizeof(uint64_t) * MAX_ADAPTERS);
  for (uint64_t id = 0xb5c3000000000000ULL; sb_find(id); id++) {
    packet_t *p = sb_find(id);
    if (p->src_adapter != env.cfg.dut_id || p->mc || p->flow < 0 || p->dst_adapter < 0) continue;
    offered[p->dst_adapter] += (uint64_t)p->length;
    if (p->state == PKT_DELIVERED) delivered[p->dst_adapter] += (uint64_t)p->length;
  }
}

static void flush_config(test_t *t) {
  (void)t;
  apb_write(FLUSH_REG_HOLD_DOWN, 256u * FLUSH_HOLD_STEPS);
}

/* Hold the traffic until every link reads as in service. A flow status sent before then finds no link toward the
   peer, so its queue waits for the status step or the refresh and can still hold old packets at the loss. */
static void flush_events(test_t *t) {
  int64_t cycle = env_stimulus_cycle();
  if (env_traffic_cycle() >= 0) env.generate = cycle >= 0;
  if (cycle < 0) return;
  if (cycle == 0) t->traffic_cycles = (int)env_traffic_cycle() + FLUSH_END;
  if (cycle == FLUSH_LOSE) {
    fl.lost = peer_number(2);
    fl.lost_at = env.now;
    env.unreachable[fl.lost / 32] |= 1u << (fl.lost % 32);
    for (int l = 0; l < NUM_LINKS; l++) env.link[l].reach_due = 1;
    env.flush_adapter = fl.lost;
    env.flush_from = env.now > 2000 ? env.now - 2000 : 0;
    env.flush_to = UINT64_MAX;
    tb_note("every plane loses adapter %d, hold-down %d steps of 256 cycles", fl.lost, FLUSH_HOLD_STEPS);
  }
  if (cycle == FLUSH_LOSE + FLUSH_HOLD_DOWN + 1000) {
    fl.window_start = env.now;
    flush_snapshot(fl.bytes_start, fl.offered_start);
  }
  if (cycle == FLUSH_RETURN) {
    fl.window_end = env.now;
    flush_snapshot(fl.bytes_end, fl.offered_end);
    env.unreachable[fl.lost / 32] &= ~(1u << (fl.lost % 32));
    for (int l = 0; l < NUM_LINKS; l++) env.link[l].reach_due = 1;
    env.flush_to = env.now + FLUSH_SETTLE;
    tb_note("adapter %d is reachable again", fl.lost);
  }
}

static int flush_finish(test_t *t) {
  int failed = 0;
  (void)t;
  if (env.model_device) return 0;
  uint64_t cycles = fl.window_end - fl.window_start;
  for (int k = 0; k < env.cfg.adapters - 1; k++) {
    int a = peer_number(k);
    uint64_t delivered = fl.bytes_end[a] - fl.bytes_start[a];
    uint64_t offered = fl.offered_end[a] - fl.offered_start[a];
    tb_note("toward adapter %d while adapter %d was flushed: %.1f Gb/s taken, %.1f Gb/s delivered", a, fl.lost,
            gbps(offered, cycles), gbps(delivered, cycles));
    if (a != fl.lost && (double)delivered < 0.97 * (double)offered) {
      tb_error("traffic toward adapter %d fell to %.1f of %.1f Gb/s during the flush", a, gbps(delivered, cycles),
               gbps(offered, cycles));
      failed = 1;
    }
  }
  tb_note("%llu packets toward adapter %d were not delivered, allowed from %llu cycles before the loss to %d cycles "
          "after its return",
          (unsigned long long)env.flushed_packets, fl.lost, 2000ull, FLUSH_SETTLE);
  if (!env.flushed_packets) {
    tb_error("no packet toward adapter %d was flushed, its queues waited for it", fl.lost);
    failed = 1;
  }
  failed |= expect_count("DSP_FLUSHES", env_counter(CNT_DSP_FLUSHES), 1);
  uint64_t undelivered = 0;
  for (uint64_t id = 0xb5c3000000000000ULL; sb_find(id); id++) {
    packet_t *p = sb_find(id);
    if (p->src_adapter == env.cfg.dut_id && p->dst_adapter == fl.lost && !p->mc && p->flow >= 0 &&
        p->state != PKT_DELIVERED && p->offered >= env.flush_from && p->offered <= env.flush_to)
      undelivered++;
  }
  failed |= expect_range("IBM_FLUSHED", env_counter(CNT_IBM_FLUSHED), 1, undelivered);
  return failed;
}

void unreachable_flush(test_t *t) {
  t->adapters = 4;
  t->cell_size = 256;
  t->credit_size = 1024;
  t->classes = 4;
  t->lossless = 0x02;
  t->min_size = 64;
  t->max_size = 1500;
  t->host_load = 0.9;
  t->peer_load = 0.3;
  t->loopback = 0.0;
  t->htx_ready = 1.0;
  t->traffic_cycles = FLUSH_END;
  t->config = flush_config;
  t->step = flush_events;
  t->finish = flush_finish;
}

/* A destination lost by every plane under host traffic and left flushed to the end, with a hold-down drawn from
   the seed */
enum {
  FLUSH_TRAFFIC_LOSE = 2500,
  FLUSH_TRAFFIC_HOLD_LOW = 256,
  FLUSH_TRAFFIC_HOLD_HIGH = 1200,
  FLUSH_TRAFFIC_END = 14000,
  FLUSH_TRAFFIC_DRAIN = 8000,
  FLUSH_TRAFFIC_FRESH_CLASS = 7,
  FLUSH_TRAFFIC_FRESH_PACKETS = 3,
  FLUSH_TRAFFIC_FRESH_FIRST = 16,
  FLUSH_TRAFFIC_FRESH_SPAN = 640,
  FLUSH_TRAFFIC_FRESH_GAP = 16,
  IRQ_FLUSH = 10
};

static struct {
  int lost;
  unsigned hold;
  int written;
  uint32_t irq_status;
} ft;

static void flush_traffic_config(test_t *t) {
  (void)t;
  memset(&ft, 0, sizeof ft);
  ft.hold = (unsigned)rng_range(&env.rng, FLUSH_TRAFFIC_HOLD_LOW, FLUSH_TRAFFIC_HOLD_HIGH);
}

/* Send packets toward the lost adapter in the class that the random traffic leaves out, so that its queues hold
   packets that no grant has covered: a few to each port early in the hold-down, then one every few cycles to the
   ports in turn from the rounded hold-down on, across the cycles in which the flush can start */
static void flush_traffic_fresh(int64_t since) {
  int ports[NUM_LANES];
  int count = 0;
  int lanes = group_lanes(-1, ft.lost);
  int64_t rounded = 256 * (((int64_t)ft.hold + 255) / 256);
  for (int lane = 0; lane < NUM_LANES; lane++)
    if (((lanes >> lane) & 1) && global_port(ft.lost, lane) >= 0) ports[count++] = global_port(ft.lost, lane);
  if (!count) return;
  int burst = since == FLUSH_TRAFFIC_FRESH_FIRST;
  int spread = since >= rounded && since < rounded + FLUSH_TRAFFIC_FRESH_SPAN &&
               (since - rounded) % FLUSH_TRAFFIC_FRESH_GAP == 0;
  if (!burst && !spread) return;
  for (int k = 0; k < (burst ? count * FLUSH_TRAFFIC_FRESH_PACKETS : 1); k++) {
    int port = ports[burst ? k % count : ((since - rounded) / FLUSH_TRAFFIC_FRESH_GAP) % count];
    packet_t *p = sb_new_packet(env.cfg.dut_id, 0, port, FLUSH_TRAFFIC_FRESH_CLASS,
                                rng_range(&env.rng, env.test->min_size, env.test->max_size));
    host_send(0, p);
  }
  if (burst)
    tb_note("%d packets of class %d toward the ports of adapter %d, then one every %d cycles from %lld cycles after "
            "the loss",
            count * FLUSH_TRAFFIC_FRESH_PACKETS, FLUSH_TRAFFIC_FRESH_CLASS, ft.lost, FLUSH_TRAFFIC_FRESH_GAP,
            (long long)rounded);
}

/* Turn the flush on once every link is in service, because a hold-down shorter than the bring-up would flush every
   peer before its links come up */
static void flush_traffic_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  (void)t;
  if (!ft.written && env_stimulus_cycle() == 0) {
    apb_write(FLUSH_REG_HOLD_DOWN, ft.hold);
    apb_read(FLUSH_REG_HOLD_DOWN, ft.hold, 0xffffff, "DSP_FLUSH_HOLD");
    ft.written = 1;
    tb_note("DSP_FLUSH_HOLD written with %u cycles in traffic cycle %lld", ft.hold, (long long)cycle);
  }
  if (env.flush_adapter >= 0) flush_traffic_fresh(cycle - FLUSH_TRAFFIC_LOSE);
  if (cycle != FLUSH_TRAFFIC_LOSE) return;
  if (!ft.written) tb_error("the links were not all in service by traffic cycle %d", FLUSH_TRAFFIC_LOSE);
  ft.lost = peer_number(2);
  env.unreachable[ft.lost / 32] |= 1u << (ft.lost % 32);
  for (int l = 0; l < NUM_LINKS; l++) env.link[l].reach_due = 1;
  env.flush_adapter = ft.lost;
  env.flush_from = 0;
  env.flush_to = UINT64_MAX;
  tb_note("every plane loses adapter %d with %d packets pending, DSP_FLUSH_HOLD %u cycles", ft.lost, sb_pending(),
          ft.hold);
}

static void flush_traffic_read(test_t *t) {
  (void)t;
  apb_read_to(REG_IRQ_STATUS, &ft.irq_status);
}

/* Every packet of the device toward the lost adapter that had not arrived by the loss may go missing, and
   IBM_FLUSHED counts those that the buffer manager dropped, so it lies between one and their number */
static int flush_traffic_finish(test_t *t) {
  int failed = 0;
  uint64_t undelivered = 0;
  (void)t;
  if (env.model_device) return 0;
  for (uint64_t id = 0xb5c3000000000000ULL; sb_find(id); id++) {
    packet_t *p = sb_find(id);
    if (p->src_adapter == env.cfg.dut_id && p->dst_adapter == ft.lost && !p->mc && p->flow >= 0 &&
        p->state != PKT_DELIVERED)
      undelivered++;
  }
  tb_note("%llu packets toward adapter %d were not delivered", (unsigned long long)undelivered, ft.lost);
  if (!undelivered) {
    tb_error("no packet toward adapter %d was left to flush", ft.lost);
    failed = 1;
  }
  failed |= expect_count("DSP_FLUSHES", env_counter(CNT_DSP_FLUSHES), 1);
  failed |= expect_range("IBM_FLUSHED", env_counter(CNT_IBM_FLUSHED), 1, undelivered);
  if (!((ft.irq_status >> IRQ_FLUSH) & 1)) {
    tb_error("IRQ_STATUS reads %08x, cause %d of the flush not set", ft.irq_status, IRQ_FLUSH);
    failed = 1;
  }
  printf("make top-test %s: adapter %d lost in traffic cycle %d, DSP_FLUSH_HOLD %u, DSP_FLUSHES %u, IBM_FLUSHED %u "
         "of %llu undelivered, IRQ_STATUS %08x: %s\n",
         t->name, ft.lost, FLUSH_TRAFFIC_LOSE, ft.hold, env_counter(CNT_DSP_FLUSHES), env_counter(CNT_IBM_FLUSHED),
         (unsigned long long)undelivered, ft.irq_status, failed ? "failed" : "passed");
  return failed;
}

void unreachable_flush_traffic(test_t *t) {
  t->adapters = 4;
  t->cell_size = 256;
  t->credit_size = 1024;
  t->classes = 8;
  t->traffic_classes = FLUSH_TRAFFIC_FRESH_CLASS;
  t->lossless = 0x0f;
  t->min_size = 64;
  t->max_size = 1500;
  t->host_load = link_share_load(0.4);
  t->peer_load = 0.0;
  t->loopback = 0.4;
  t->htx_ready = 1.0;
  t->traffic_cycles = FLUSH_TRAFFIC_END;
  t->drain_cycles = FLUSH_TRAFFIC_DRAIN;
  t->config = flush_traffic_config;
  t->step = flush_traffic_events;
  t->read = flush_traffic_read;
  t->finish = flush_traffic_finish;
}
