/* Packet scoreboard */
#include <stdlib.h>
#include <string.h>

#include "bvx_env.h"

#define ID_TAG 0xb5c3000000000000ULL
#define FLAG_ORDER 0x4u
#define FLAG_LOSSLESS 0x8u
#define FLAG_DUPLICATE 0x10u
#define FLAG_CORRUPT 0x20u
#define ID_TAG_MASK 0xffff000000000000ULL

typedef struct {
  uint32_t *list;
  int count;
  int size;
  int head;
  int allowance;
} sb_flow_t;

static packet_t **packets;
static int packet_count;
static int packet_size;
static sb_flow_t *flows[1 << 21];
static uint64_t dropped[NUM_VERDICTS];
static uint64_t lost_lossy_from_dut;
static uint64_t lost_lossy_mc_from_dut;
static int reported;
static int any_allowance[2];
static int pending_count;
static int pending_from_peers;
static int deferred[2];

/* Move a packet out of the pending state */
static void settle(packet_t *p, int state) {
  if (p->state == PKT_PENDING && p->flow >= 0) {
    pending_count--;
    if (p->src_adapter != env.cfg.dut_id) pending_from_peers--;
  }
  p->state = state;
}

static int flow_key(int src, int dst_adapter, int lane, int tclass, int mc) {
  return (mc << 20) | (src << 13) | (dst_adapter << 6) | (lane << 3) | tclass;
}

/* Stop the run when the host is out of memory */
static void *zero_alloc(size_t size) {
  void *p = calloc(1, size);
  if (!p) {
    fprintf(stderr, "scoreboard: out of memory\n");
    abort();
  }
  return p;
}

static sb_flow_t *flow_get(int key) {
  if (!flows[key]) flows[key] = zero_alloc(sizeof(sb_flow_t));
  return flows[key];
}

static int lossless(int tclass) { return (env.cfg.lossless >> tclass) & 1; }

/* A packet keeps the class setting that held when it was offered, so LOSSLESS can change under traffic */
static int packet_lossless(const packet_t *p) { return !p->lossy; }

/* Count a lossy packet of the device lost, once for all copies of a multicast packet */
static void lost_lossy(packet_t *q) {
  if (!q->master) {
    lost_lossy_from_dut++;
  } else if (!q->master->lossy_counted) {
    q->master->lossy_counted = 1;
    lost_lossy_mc_from_dut++;
  }
}

packet_t *sb_new_packet(int src, int src_lane, int dst_port, int tclass, int length) {
  packet_t *p = zero_alloc(sizeof(packet_t));
  if (packet_count == packet_size) {
    packet_size = packet_size ? 2 * packet_size : 65536;
    packets = realloc(packets, packet_size * sizeof(packet_t *));
  }
  p->id = ID_TAG | (uint64_t)packet_count;
  p->index = (uint32_t)packet_count;
  packets[packet_count++] = p;
  p->length = length;
  p->src_adapter = src;
  p->src_lane = src_lane;
  p->dst_port = dst_port;
  p->tclass = tclass;
  p->dst_adapter = env.cfg.port_map[dst_port].adapter;
  p->dst_lane = env.cfg.port_map[dst_port].lane;
  p->tuser = tuser_pack((unsigned)dst_port, (unsigned)tclass);
  p->flow = -1;
  return p;
}

packet_t *sb_new_mc_packet(int src, int src_lane, int group, int tclass, int length) {
  int port = -1;
  for (int k = 0; k < NUM_PORTS && port < 0; k++)
    if (env.cfg.port_map[k].valid) port = k;
  packet_t *p = sb_new_packet(src, src_lane, port < 0 ? 0 : port, tclass, length);
  p->mc = 1;
  p->group = group;
  p->dst_adapter = -1;
  p->dst_lane = -1;
  p->tuser |= tuser_multicast_bit() | ((unsigned)group << tuser_group_shift());
  return p;
}

packet_t *sb_find(uint64_t id) {
  if ((id & ID_TAG_MASK) != ID_TAG) return NULL;
  uint64_t index = id & ~ID_TAG_MASK;
  return index < (uint64_t)packet_count ? packets[index] : NULL;
}

static void offer_copy(packet_t *master, int dst_adapter, int lane, int optional);
static void count_delivery(int dst_adapter, int lane, int tclass, int src, int length);

/* Expect a multicast packet at every lane of every member, or either set during a table write */
static void offer_mc(packet_t *p) {
  int g = p->group;
  int changing = env.group_changed[g] && env.now < env.group_changed[g] + GROUP_CHANGE_WINDOW;
  p->flow = -1;
  p->state = PKT_PENDING;
  p->offered = env.now;
  if (changing) p->extra_ok = 1;
  if (p->src_adapter == env.cfg.dut_id) env.offered_bytes[0] += p->length;
  for (int d = 0; d < env.cfg.adapters; d++) {
    int now_lanes = group_member(&env.cfg.group[g], d) ? group_lanes(g, d) : 0;
    int old_lanes = 0;
    if (changing && group_member(&env.group_before[g], d)) old_lanes = env.group_before[g].lanes[d] & group_lanes(-1, d);
    for (int lane = 0; lane < NUM_LANES; lane++) {
      int now_in = (now_lanes >> lane) & 1;
      int old_in = (old_lanes >> lane) & 1;
      if (now_in || old_in) offer_copy(p, d, lane, changing && now_in != old_in);
    }
  }
}

/* Append a packet to its flow in the order its source received it */
void sb_offer(packet_t *p) {
  if (p->mc && !p->master) {
    offer_mc(p);
    return;
  }
  int key = flow_key(p->src_adapter, p->dst_adapter, p->dst_lane, p->tclass, p->mc);
  sb_flow_t *f = flow_get(key);
  if (f->count == f->size) {
    f->size = f->size ? 2 * f->size : 64;
    f->list = realloc(f->list, f->size * sizeof(uint32_t));
  }
  f->list[f->count++] = p->index;
  p->flow = key;
  p->lossy = !lossless(p->tclass);
  p->state = PKT_PENDING;
  pending_count++;
  if (p->src_adapter != env.cfg.dut_id) pending_from_peers++;
  p->offered = env.now;
  if (p->src_adapter == env.cfg.dut_id && !p->master) env.offered_bytes[0] += p->length;
  if (p->dst_adapter == env.cfg.dut_id) env.offered_bytes[1] += p->length;
}

static void offer_copy(packet_t *master, int dst_adapter, int lane, int optional) {
  packet_t *c = zero_alloc(sizeof(packet_t));
  *c = *master;
  c->master = master;
  c->copies = NULL;
  c->copy_count = 0;
  c->dst_adapter = dst_adapter;
  c->dst_lane = lane;
  c->optional = optional;
  c->next = NULL;
  master->copies = realloc(master->copies, (size_t)(master->copy_count + 1) * sizeof(packet_t *));
  master->copies[master->copy_count++] = c;
  if (packet_count == packet_size) {
    packet_size = 2 * packet_size;
    packets = realloc(packets, packet_size * sizeof(packet_t *));
  }
  c->index = (uint32_t)packet_count;
  packets[packet_count++] = c;
  sb_offer(c);
}

/* Let copies that a group write removes go missing, and copies it adds arrive */
void sb_group_written(int group) {
  for (int i = 0; i < packet_count; i++) {
    packet_t *p = packets[i];
    if (!p->mc || p->master || p->group != group || p->state != PKT_PENDING) continue;
    p->extra_ok = 1;
    for (int k = 0; k < p->copy_count; k++) {
      packet_t *c = p->copies[k];
      if (!group_member(&env.cfg.group[group], c->dst_adapter) || !((group_lanes(group, c->dst_adapter) >> c->dst_lane) & 1))
        c->optional = 1;
    }
  }
}

void sb_drop_predicted(packet_t *p) {
  p->state = PKT_DROPPED;
  dropped[p->verdict]++;
}

uint64_t sb_dropped(int verdict) { return dropped[verdict]; }

void sb_allow_any(int from_dut, int count) { any_allowance[from_dut ? 0 : 1] += count; }

/* Use up an allowance for a packet that may be missing */
static int may_miss(sb_flow_t *f, packet_t *q) {
  int side = q->src_adapter == env.cfg.dut_id ? 0 : 1;
  if (env.flush_adapter >= 0 && q->src_adapter == env.cfg.dut_id && q->dst_adapter == env.flush_adapter && !q->mc &&
      q->offered >= env.flush_from && q->offered <= env.flush_to) {
    env.flushed_packets++;
    return 1;
  }
  if (f->allowance > 0) {
    f->allowance--;
    return 1;
  }
  if (any_allowance[side] > 0) {
    any_allowance[side]--;
    return 1;
  }
  return 0;
}

void sb_allow_loss(int src, int dst_adapter, int lane, int tclass) {
  flow_get(flow_key(src, dst_adapter, lane, tclass, 0))->allowance++;
}

void sb_allow_loss_mc(int src, int dst_adapter, int group, int tclass) {
  int lanes = group_lanes(group, dst_adapter);
  if (env.group_changed[group]) lanes |= env.group_before[group].lanes[dst_adapter] & group_lanes(-1, dst_adapter);
  for (int lane = 0; lane < NUM_LANES; lane++)
    if ((lanes >> lane) & 1) flow_get(flow_key(src, dst_adapter, lane, tclass, 1))->allowance++;
}

/* Host transmit drops a packet toward a port out of service, unless the fabric lost a cell of it first */
static void settle_closed(sb_flow_t *f, packet_t *q) {
  if (!may_miss(f, q)) env.tally.eps_drops++;
  settle(q, PKT_LOST);
}

static void violation(unsigned bit, const char *fmt, const packet_t *p, const char *detail) {
  env.flags |= bit;
  if (reported < 20)
    tb_error("%s: packet %llu src %d lane %d -> adapter %d lane %d class %d length %d%s%s", fmt,
             (unsigned long long)(p->id & ~ID_TAG_MASK), p->src_adapter, p->src_lane, p->dst_adapter, p->dst_lane,
             p->tclass, p->length, detail ? ", " : "", detail ? detail : "");
  else
    env.errors++;
  reported++;
}

/* Check one packet delivered at a host port of any adapter */
void sb_deliver(int dst_adapter, int lane, int tclass, int src, unsigned mc, const uint8_t *data, int length) {
  uint64_t id = 0;
  char detail[160];
  for (int i = 0; i < 8 && i < length; i++) id |= (uint64_t)data[i] << (8 * i);
  packet_t *p = length >= 8 ? sb_find(id) : NULL;
  if (!p) {
    env.errors++;
    env.flags |= FLAG_CORRUPT;
    if (reported++ < 20)
      tb_error("unknown packet delivered at adapter %d lane %d class %d from %d, length %d", dst_adapter, lane,
               tclass, src, length);
    return;
  }
  if (p->state == PKT_DROPPED) {
    violation(FLAG_CORRUPT, "packet that must be dropped was delivered", p, NULL);
    return;
  }
  if (p->mc && mc) {
    packet_t *copy = NULL;
    for (int k = 0; k < p->copy_count; k++)
      if (p->copies[k]->dst_adapter == dst_adapter && p->copies[k]->dst_lane == lane) copy = p->copies[k];
    if (!copy && p->extra_ok && p->src_adapter == src && p->tclass == tclass && p->length == length) {
      int lanes = group_lanes(p->group, dst_adapter) | (env.group_before[p->group].lanes[dst_adapter] & group_lanes(-1, dst_adapter));
      if ((lanes >> lane) & 1) {
        tb_note("multicast packet %llu of group %d reached adapter %d lane %d, a member added by a table write",
                (unsigned long long)(p->id & ~ID_TAG_MASK), p->group, dst_adapter, lane);
        count_delivery(dst_adapter, lane, tclass, src, length);
        return;
      }
    }
    if (!copy) {
      snprintf(detail, sizeof detail, "multicast group %d seen at adapter %d lane %d, not a member", p->group,
               dst_adapter, lane);
      violation(FLAG_CORRUPT, "misrouted multicast packet", p, detail);
      return;
    }
    p = copy;
    env.mc_delivered[dst_adapter == env.cfg.dut_id ? 1 : 0]++;
  }
  if (p->state == PKT_DELIVERED) {
    violation(FLAG_DUPLICATE, "packet delivered twice", p, NULL);
    return;
  }
  if (p->dst_adapter != dst_adapter || p->dst_lane != lane || p->tclass != tclass || p->src_adapter != src ||
      (unsigned)p->mc != mc) {
    snprintf(detail, sizeof detail, "seen at adapter %d lane %d class %d src %d mc %u", dst_adapter, lane, tclass,
             src, mc);
    violation(FLAG_CORRUPT, "misrouted packet", p, detail);
    return;
  }
  if (p->length != length) {
    snprintf(detail, sizeof detail, "seen length %d", length);
    violation(FLAG_CORRUPT, "packet length changed", p, detail);
    return;
  }
  for (int i = 0; i < length; i++) {
    if (data[i] != packet_byte(p->id, i)) {
      snprintf(detail, sizeof detail, "byte %d is %02x, expected %02x", i, data[i], packet_byte(p->id, i));
      violation(FLAG_CORRUPT, "packet data corrupted", p, detail);
      return;
    }
  }

  /* Retire earlier packets of the flow */
  sb_flow_t *f = flows[p->flow];
  uint32_t index = p->index;
  int found = 0;
  for (int k = f->head; k < f->count; k++)
    if (f->list[k] == index) found = 1;
  if (!found) {
    violation(FLAG_ORDER, "packet out of order (a later packet of its flow was delivered first)", p, NULL);
    settle(p, PKT_DELIVERED);
    return;
  }
  while (f->list[f->head] != index) {
    packet_t *q = packets[f->list[f->head]];
    if (q->state == PKT_PENDING) {
      if (q->port_closed) {
        settle_closed(f, q);
      } else if (q->optional) {
        settle(q, PKT_LOST);
      } else if (may_miss(f, q)) {
        settle(q, PKT_LOST);
      } else if (env.test->link_faults) {
        deferred[q->src_adapter == env.cfg.dut_id ? 0 : 1]++;
        settle(q, PKT_LOST);
      } else if (!packet_lossless(q) && q->src_adapter == env.cfg.dut_id) {
        settle(q, PKT_LOST);
        lost_lossy(q);
      } else {
        violation(packet_lossless(q) ? FLAG_LOSSLESS : FLAG_ORDER, "packet missing or overtaken in its flow", q, NULL);
        settle(q, PKT_LOST);
      }
    }
    f->head++;
  }
  f->head++;
  settle(p, PKT_DELIVERED);
  count_delivery(dst_adapter, lane, tclass, src, length);
}

/* Count a packet seen at a host port, for the rates and the host counters */
static void count_delivery(int dst_adapter, int lane, int tclass, int src, int length) {
  env.last_progress = env.now;
  int dir = dst_adapter == env.cfg.dut_id ? 1 : 0;
  if (src == env.cfg.dut_id) {
    env.class_bytes[tclass] += (uint64_t)length;
    env.delivered_bytes[0] += length;
    env.delivered_packets[0]++;
  }
  if (dir == 1) {
    env.lane_delivered[lane]++;
    env.delivered_bytes[1] += length;
    env.delivered_packets[1]++;
    env.source_bytes[src] += (uint64_t)length;
  }
}

/* Mark what a device reset destroys */
void sb_reset_dut(void) {
  int lost = 0;
  for (int i = 0; i < packet_count; i++) {
    packet_t *p = packets[i];
    if (p->state != PKT_PENDING || p->flow < 0) continue;
    int dispatched = p->master ? p->master->dispatched && p->dst_adapter == env.cfg.dut_id : p->dispatched;
    if (p->src_adapter == env.cfg.dut_id || dispatched) {
      settle(p, PKT_LOST);
      lost++;
    }
  }
  tb_note("device reset: %d packets in flight through the device are lost", lost);
}

/* Lose the packets from src toward dst_adapter that had started to leave, as a restart of either end does */
int sb_lose_dispatched(int src, int dst_adapter) {
  int lost = 0;
  for (int i = 0; i < packet_count; i++) {
    packet_t *p = packets[i];
    if (p->state != PKT_PENDING || p->flow < 0 || p->mc || p->src_adapter != src || p->dst_adapter != dst_adapter)
      continue;
    if (!p->dispatched) continue;
    settle(p, PKT_LOST);
    lost++;
  }
  return lost;
}

/* Lose every packet that an adapter still held when it was reset, and those on their way to it */
int sb_lose_from(int adapter) {
  int lost = 0;
  for (int i = 0; i < packet_count; i++) {
    packet_t *p = packets[i];
    if (p->state != PKT_PENDING || p->flow < 0) continue;
    if (p->src_adapter == adapter || (p->dst_adapter == adapter && (p->master ? p->master->dispatched : p->dispatched))) {
      settle(p, PKT_LOST);
      lost++;
    }
  }
  return lost;
}

int sb_pending(void) { return pending_count; }

int sb_pending_from_peers(void) { return pending_from_peers; }

/* Count pending packets from or to some device lanes */
int sb_pending_lanes(unsigned lanes) {
  int n = 0;
  for (int i = 0; i < packet_count; i++) {
    packet_t *p = packets[i];
    if (p->state != PKT_PENDING || p->flow < 0) continue;
    if (p->src_adapter == env.cfg.dut_id && p->src_lane >= 0 && ((lanes >> p->src_lane) & 1)) n++;
    else if (p->dst_adapter == env.cfg.dut_id && ((lanes >> p->dst_lane) & 1)) n++;
  }
  return n;
}

/* Count pending packets that a test picks */
int sb_pending_where(int (*match)(const packet_t *p)) {
  int n = 0;
  for (int i = 0; i < packet_count; i++) {
    packet_t *p = packets[i];
    if (p->state == PKT_PENDING && p->flow >= 0 && match(p)) n++;
  }
  return n;
}

/* Let pending packets that a test picks go undelivered, and count them */
int sb_mark_optional(int (*match)(const packet_t *p)) {
  int n = 0;
  for (int i = 0; i < packet_count; i++) {
    packet_t *p = packets[i];
    if (p->state != PKT_PENDING || p->flow < 0 || p->optional || !match(p)) continue;
    p->optional = 1;
    n++;
  }
  return n;
}

/* Let the packets on their way to device lanes that a BREAKOUT write leaves without a port go undelivered, since
   host transmit drops each one that has not started and counts it in EPS_DROPS */
int sb_ports_written(uint32_t breakout) {
  unsigned split = breakout & 0x7fu;
  unsigned enabled = (breakout >> 8) & 0xffu;
  unsigned closed = 0;
  int n = 0;
  for (int lane = 0; lane < NUM_LANES; lane++)
    if (port_first_lane(split, lane) != lane || !((enabled >> lane) & 1)) closed |= 1u << lane;
  for (int i = 0; i < packet_count; i++) {
    packet_t *p = packets[i];
    if (p->state != PKT_PENDING || p->flow < 0 || p->dst_adapter != env.cfg.dut_id || p->dst_lane < 0) continue;
    if (!((closed >> p->dst_lane) & 1) || p->port_closed) continue;
    p->port_closed = 1;
    p->optional = 1;
    n++;
  }
  if (n) tb_note("BREAKOUT %04x takes lanes %02x out of service with %d packets toward them", breakout, closed, n);
  return n;
}

/* Report every packet that neither arrived nor may be missing */
int sb_final_check(void) {
  int missing = 0;
  for (int i = 0; i < packet_count; i++) {
    packet_t *p = packets[i];
    if (p->state != PKT_PENDING || p->flow < 0) continue;
    sb_flow_t *f = flows[p->flow];
    if (p->port_closed) {
      settle_closed(f, p);
      continue;
    }
    if (p->optional || may_miss(f, p)) {
      settle(p, PKT_LOST);
      continue;
    }
    if (!packet_lossless(p) && p->src_adapter == env.cfg.dut_id) {
      settle(p, PKT_LOST);
      lost_lossy(p);
      continue;
    }
    if (missing < 10)
      tb_error("%s %llu never delivered: src %d lane %d -> adapter %d lane %d class %d length %d",
               p->mc ? "multicast packet" : "packet", (unsigned long long)(p->id & ~ID_TAG_MASK), p->src_adapter,
               p->src_lane, p->dst_adapter, p->dst_lane, p->tclass, p->length);
    missing++;
  }
  for (int side = 0; side < 2; side++) {
    if (deferred[side] > any_allowance[side]) {
      tb_error("%d packets %s the device went missing, only %d can be explained by link faults", deferred[side],
               side ? "toward" : "from", any_allowance[side]);
      missing += deferred[side] - any_allowance[side];
    }
  }
  if (missing) {
    env.flags |= FLAG_LOSSLESS;
    tb_error("%d packets were not delivered", missing);
  }
  return missing;
}

uint64_t sb_lost_lossy_from_dut(void) { return lost_lossy_from_dut; }

uint64_t sb_lost_lossy_mc_from_dut(void) { return lost_lossy_mc_from_dut; }
