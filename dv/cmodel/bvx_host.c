/* Host receive driver, host transmit monitor and traffic sources */
#include <stdlib.h>
#include <string.h>

#include "bvx_env.h"

enum { HOST_QUEUE_LIMIT = 6, PEER_BACKLOG_LIMIT = 4000, PAUSE_REACTION = 9 };

static const double bytes_400g = 400e9 / 8.0 / 533e6;

static void host_push(int lane, packet_t *p);

/* Load that fills a share of the payload that the links carry, counted as 24 bytes per plane and cycle like the
   random configurations. The load is given for sixteen links and scaled to the links present. */
double link_share_load(double share) { return share * (24.0 / 2.0) * MAX_LINKS / bytes_400g; }

static int beats_of(int length) { return (length + HOST_BYTES - 1) / HOST_BYTES; }

void host_reset(void) {
  for (int lane = 0; lane < NUM_LANES; lane++) {
    host_port_t *h = &env.host[lane];
    while (h->head) {
      packet_t *p = h->head;
      h->head = p->next;
      p->flow = -1;
    }
    h->tail = NULL;
    h->count = 0;
    h->beat = 0;
    env.monitor[lane].active = 0;
  }
  env.hrx_valid = 0;
}

/* Draw a packet size for the running test */
static int draw_size(void) {
  test_t *t = env.test;
  return rng_range(&env.rng, t->min_size, t->max_size);
}

/* Ports of one adapter, by first lane */
static int adapter_ports(int adapter, int *lanes) {
  int n = 0;
  unsigned quiet = adapter == env.cfg.dut_id ? env.quiet_lanes : 0;
  for (int lane = 0; lane < NUM_LANES; lane++)
    if (port_first_lane(env.cfg.breakout[adapter], lane) == lane && ((env.cfg.lane_enable[adapter] >> lane) & 1) &&
        !((quiet >> lane) & 1))
      lanes[n++] = lane;
  return n;
}

int global_port(int adapter, int lane) {
  for (int port = 0; port < NUM_PORTS; port++)
    if (env.cfg.port_map[port].valid && env.cfg.port_map[port].adapter == adapter && env.cfg.port_map[port].lane == lane)
      return port;
  return -1;
}

static int random_port_of(int adapter) {
  int lanes[NUM_LANES];
  int n = adapter_ports(adapter, lanes);
  if (!n) return -1;
  return global_port(adapter, lanes[rng_below(&env.rng, (uint32_t)n)]);
}

static int random_peer(void) {
  if (env.cfg.adapters < 2) return env.cfg.dut_id;
  for (;;) {
    int a = (int)rng_below(&env.rng, (uint32_t)env.cfg.adapters);
    if (a != env.cfg.dut_id) return a;
  }
}

static int invalid_port(void) {
  for (int k = 0; k < NUM_PORTS; k++) {
    int port = (int)rng_below(&env.rng, NUM_PORTS);
    if (!env.cfg.port_map[port].valid) return port;
  }
  return -1;
}

static int random_group(void) { return env.group_list[rng_below(&env.rng, (uint32_t)env.group_count)]; }

/* Draw a class, skipping the classes that a test has stopped */
static int traffic_class(void) {
  int classes = env.test->traffic_classes ? env.test->traffic_classes : env.cfg.num_classes;
  int tclass = (int)rng_below(&env.rng, (uint32_t)classes);
  for (int k = 0; k < classes && ((env.quiet_classes >> tclass) & 1); k++) tclass = (tclass + 1) % classes;
  return tclass;
}

/* Make one host packet for the device, good or with one fault */
static packet_t *make_host_packet(int lane) {
  test_t *t = env.test;
  if (t->mc_share > 0 && env.group_count && rng_chance(&env.rng, t->mc_share)) {
    int tclass = traffic_class();
    packet_t *p = sb_new_mc_packet(env.cfg.dut_id, lane, random_group(), tclass, draw_size());
    p->verdict = packet_verdict(&env.cfg, env.cfg.dut_id, lane, p->tuser, p->length, 1);
    return p;
  }
  int dst_adapter = rng_chance(&env.rng, t->loopback) ? env.cfg.dut_id : random_peer();
  int port = random_port_of(dst_adapter);
  int length = draw_size();
  int tclass = traffic_class();
  unsigned extra = 0;
  int keep_bad = 0;
  if (port < 0) return NULL;
  if (t->bad_rate > 0 && rng_chance(&env.rng, t->bad_rate)) {
    switch (rng_below(&env.rng, 7)) {
      case 0: length = rng_range(&env.rng, 1, MIN_PACKET - 1); break;
      case 1: length = rng_range(&env.rng, env.cfg.max_packet + 1, env.cfg.max_packet + 300); break;
      case 2: {
        int bad = invalid_port();
        if (bad >= 0) port = bad;
        break;
      }
      case 3:
        if (env.cfg.num_classes < MAX_CLASSES) tclass = rng_range(&env.rng, env.cfg.num_classes, MAX_CLASSES - 1);
        break;
      case 4: extra |= tuser_error_bit(); break;
      case 5: extra |= tuser_multicast_bit(); break;
      default:
        if (length % HOST_BYTES != 0 && length % HOST_BYTES != 1) keep_bad = 1;
        break;
    }
  }
  packet_t *p = sb_new_packet(env.cfg.dut_id, lane, port, tclass, length);
  p->tuser |= extra;
  p->keep_bad = keep_bad;
  p->verdict = packet_verdict(&env.cfg, env.cfg.dut_id, lane, p->tuser, length, !keep_bad);
  return p;
}

void host_send(int lane, packet_t *p) {
  p->verdict = packet_verdict(&env.cfg, env.cfg.dut_id, lane, p->tuser, p->length, !p->keep_bad);
  host_push(lane, p);
}

static void host_push(int lane, packet_t *p) {
  host_port_t *h = &env.host[lane];
  p->next = NULL;
  if (h->tail)
    h->tail->next = p;
  else
    h->head = p;
  h->tail = p;
  h->count++;
}

/* Offer device host traffic at the test's load */
void host_generate(void) {
  test_t *t = env.test;
  int lanes[NUM_LANES];
  int n = adapter_ports(env.cfg.dut_id, lanes);
  if (!n || t->host_load <= 0) return;
  env.host_tokens += t->host_load * bytes_400g;
  if (env.host_tokens > 4.0 * MAX_PACKET) env.host_tokens = 4.0 * MAX_PACKET;
  while (env.host_tokens > 0) {
    int lane = lanes[rng_below(&env.rng, (uint32_t)n)];
    if (env.host[lane].count >= HOST_QUEUE_LIMIT) return;
    packet_t *p = make_host_packet(lane);
    if (!p) return;
    host_push(lane, p);
    env.host_tokens -= p->length;
  }
}

/* Offer peer traffic toward the device ports */
void peers_generate(void) {
  test_t *t = env.test;
  if (t->peer_load <= 0 || env.cfg.adapters < 2) return;
  int backlog = t->peer_backlog ? t->peer_backlog : PEER_BACKLOG_LIMIT;
  env.peer_tokens += t->peer_load * bytes_400g;
  if (env.peer_tokens > 4.0 * MAX_PACKET) env.peer_tokens = 4.0 * MAX_PACKET;
  while (env.peer_tokens > 0) {
    if (sb_pending_from_peers() >= backlog) return;
    int src = random_peer();
    if (t->peer_mc_share > 0 && env.group_count && rng_chance(&env.rng, t->peer_mc_share)) {
      int tclass = traffic_class();
      packet_t *p = sb_new_mc_packet(src, -1, random_group(), tclass, draw_size());
      p->verdict = VERDICT_GOOD;
      sb_offer(p);
      adapter_enqueue(env.peer[src], p);
      env.peer_tokens -= p->length;
      continue;
    }
    int port = t->incast ? global_port(env.cfg.dut_id, 0) : random_port_of(env.cfg.dut_id);
    if (port < 0) return;
    int tclass = t->incast ? 0 : traffic_class();
    packet_t *p = sb_new_packet(src, -1, port, tclass, draw_size());
    p->verdict = VERDICT_GOOD;
    sb_offer(p);
    adapter_enqueue(env.peer[src], p);
    env.peer_tokens -= p->length;
  }
}

/* Complete the beat that the device took */
void host_rx_accepted(void) {
  host_port_t *h = &env.host[env.hrx_port];
  packet_t *p = h->head;
  h->beat++;
  if (h->beat < beats_of(p->length)) return;
  h->beat = 0;
  h->head = p->next;
  if (!h->head) h->tail = NULL;
  h->count--;
  env.hrx_packets_accepted++;
  env.host_stats[0][env.hrx_port * MAX_CLASSES + (int)tuser_class(p->tuser)][0]++;
  env.host_stats[0][env.hrx_port * MAX_CLASSES + (int)tuser_class(p->tuser)][1] += (uint64_t)p->length;
  env.lane_received[env.hrx_port]++;
  if (p->verdict == VERDICT_GOOD && env.test->admit) p->verdict = env.test->admit(env.test, p);
  if (p->verdict != VERDICT_GOOD) {
    sb_drop_predicted(p);
    return;
  }
  sb_offer(p);
  if (env.model_device) adapter_enqueue(env.peer[env.cfg.dut_id], p);
}

/* Choose the beat to present on host receive */
int host_rx_next(uint8_t *data, uint8_t *keep, int *last, int *tid, unsigned *tuser) {
  int candidates[NUM_LANES];
  int n = 0;
  for (int lane = 0; lane < NUM_LANES; lane++) {
    host_port_t *h = &env.host[lane];
    if (!h->head) continue;
    if (h->beat == 0 && !env.test->ignore_pause && ((env.pause_out >> (lane * 8 + h->head->tclass)) & 1)) continue;
    candidates[n++] = lane;
  }
  if (!n) return 0;
  int lane = candidates[rng_below(&env.rng, (uint32_t)n)];
  host_port_t *h = &env.host[lane];
  packet_t *p = h->head;
  int beats = beats_of(p->length);
  int offset = h->beat * HOST_BYTES;
  int bytes = p->length - offset < HOST_BYTES ? p->length - offset : HOST_BYTES;
  env.hrx_port = lane;
  *tid = lane;
  *last = h->beat == beats - 1;
  *tuser = p->tuser & ~(*last ? 0u : tuser_error_bit());
  memset(data, 0, HOST_BYTES);
  memset(keep, 0, HOST_BYTES / 8);
  for (int i = 0; i < bytes; i++) {
    data[i] = packet_byte(p->id, offset + i);
    keep[i / 8] |= (uint8_t)(1u << (i % 8));
  }
  if (*last && p->keep_bad) {
    keep[0] &= (uint8_t)~1u;
    keep[bytes / 8] |= (uint8_t)(1u << (bytes % 8));
  }
  return 1;
}

/* Collect host transmit beats into packets per port */
void host_tx_beat(const uint8_t *data, const uint8_t *keep, int last, int dest, unsigned tuser, uint64_t offered,
                 uint64_t stalls) {
  monitor_port_t *m = &env.monitor[dest];
  int dut = env.cfg.dut_id;
  int tclass = (int)(tuser & 7);
  if (!m->active) {
    if (port_first_lane(env.cfg.breakout[dut], dest) != dest || !((env.cfg.lane_enable[dut] >> dest) & 1))
      tb_error("host transmit: packet on tdest %d, which is not the first lane of an enabled port", dest);
    /* Allow the reaction time, not counting cycles in which the bus was stalled */
    int bit = dest * 8 + tclass;
    uint64_t waited = offered - env.pause_since[bit] - (stalls - env.pause_stalls[bit]);
    if (((env.pause_in >> bit) & 1) && offered > env.pause_since[bit] && waited > PAUSE_REACTION)
      tb_error("host transmit: packet of class %d started on lane %d %llu unstalled cycles after pause_in[%d] rose",
               tclass, dest, (unsigned long long)waited, bit);
    m->active = 1;
    m->tuser = tuser;
    m->length = 0;
    m->lane = dest;
    m->tclass = tclass;
    m->src = (int)htx_source(tuser);
  } else if (m->tuser != tuser) {
    tb_error("host transmit: tuser changed from %04x to %04x inside a packet on lane %d", m->tuser, tuser, dest);
  }
  if (htx_reserved(tuser)) tb_error("host transmit: reserved tuser bits set (%04x)", tuser);

  /* Check tkeep and append the bytes */
  int count = 0;
  while (count < HOST_BYTES && ((keep[count / 8] >> (count % 8)) & 1)) count++;
  for (int i = count; i < HOST_BYTES; i++)
    if ((keep[i / 8] >> (i % 8)) & 1) {
      tb_error("host transmit: tkeep not a contiguous run from bit 0 on lane %d", dest);
      break;
    }
  if (!last && count != HOST_BYTES) tb_error("host transmit: tkeep not all ones before tlast on lane %d", dest);
  if (count == 0) tb_error("host transmit: empty beat on lane %d", dest);
  if (m->length + count <= MAX_PACKET + HOST_BYTES) {
    memcpy(m->data + m->length, data, (size_t)count);
    m->length += count;
  }
  if (last) {
    m->active = 0;
    env.host_stats[1][dest * MAX_CLASSES + m->tclass][0]++;
    env.host_stats[1][dest * MAX_CLASSES + m->tclass][1] += (uint64_t)m->length;
    sb_deliver(dut, dest, m->tclass, m->src, (int)htx_multicast(tuser), m->data, m->length);
  }
}


/* Offer a packet that must be taken in the first cycle after initialization */
void host_offer_first(void) {
  packet_t *p = sb_new_packet(env.cfg.dut_id, 0, 0, 0, rng_range(&env.rng, MIN_PACKET, HOST_BYTES));
  p->tuser = 0;
  p->verdict = VERDICT_PORT;
  host_push(0, p);
}
