/* Plane models and device link framing */
#include <stdlib.h>
#include <string.h>

#include "bvx_env.h"

enum {
  OUT_CAPACITY = 48,
  IN_XOFF = 8,
  IN_XON = 4,
  REACH_INTERVAL = 2048,
  PLANE_IDLE_INTERVAL = 200
};

int plane_xoff_reaction = 40;

dut_cell_hook_t dut_cell_hook;
unsigned plane_xoff_forced;
plane_park_t plane_park;
ero_overrun_hook_t ero_overrun_hook;
epoch_late_hook_t epoch_late_hook;

enum { DUT_XOFF_REACTION = 8 };

/* Cells that start this close to the first one of a source may reach its reorder first */
enum { FIRST_ARRIVAL_SPREAD = 24 };

/* Note when the device first offers a header it has not yet moved */
void dut_link_tx_offer(int l) {
  dut_link_t *link = &env.link[l];
  if (link->tx_count == 0 && !link->header_since) link->header_since = env.now;
}

static int is_dut(int adapter) { return !env.model_device && adapter == env.cfg.dut_id; }

int plane_link_up(int plane, int adapter, int side) {
  if (is_dut(adapter)) return env.link[2 * plane + side].lock;
  return 1;
}

int plane_reaches(int plane, int adapter) {
  if ((env.unreachable[adapter / 32] >> (adapter % 32)) & 1) return 0;
  return plane_link_up(plane, adapter, 0) || plane_link_up(plane, adapter, 1);
}

int plane_input_xoff(int plane, int adapter, int side) { return env.plane[plane].in_xoff[adapter][side]; }

/* First lanes of the enabled ports of an adapter, within the lane set of a group */
int group_lanes(int group, int adapter) {
  int lanes = 0;
  for (int lane = 0; lane < NUM_LANES; lane++)
    if (port_first_lane(env.cfg.breakout[adapter], lane) == lane && ((env.cfg.lane_enable[adapter] >> lane) & 1))
      lanes |= 1 << lane;
  return group < 0 ? lanes : lanes & env.cfg.group[group].lanes[adapter];
}

/* Change a group under traffic, keeping the old entry for packets already on their way */
void group_write(int group, const uint32_t *adapters, const uint8_t *lanes) {
  group_t *g = &env.cfg.group[group];
  env.group_before[group] = *g;
  memcpy(g->adapters, adapters, sizeof g->adapters);
  memcpy(g->lanes, lanes, sizeof g->lanes);
  env.group_changed[group] = env.now;
  sb_group_written(group);
}

/* Take the adapter set of a multicast packet when a plane first sees one of its cells */
static const uint32_t *mc_members(const cell_t *c) {
  mc_capture_t *e = &env.capture[c->h.src_adapter][c->h.packet_seq % CAPTURE_ENTRIES];
  if (!e->valid || e->packet_seq != c->h.packet_seq || env.now > e->time + 4 * MC_IDLE_REBASE) {
    e->valid = 1;
    e->packet_seq = c->h.packet_seq;
    memcpy(e->adapters, env.cfg.group[c->h.mc_group].adapters, sizeof e->adapters);
  }
  e->time = env.now;
  return e->adapters;
}

static int member_of(const uint32_t *set, int adapter) { return (int)((set[adapter / 32] >> (adapter % 32)) & 1); }

void planes_init(void) {
  for (int p = 0; p < NUM_PLANES; p++) {
    plane_t *plane = &env.plane[p];
    for (int a = 0; a < MAX_ADAPTERS; a++)
      for (int s = 0; s < 2; s++) {
        queue_clear(&plane->in[a][s]);
        queue_clear(&plane->out_data[a][s]);
        queue_clear(&plane->out_ctrl[a][s]);
        plane->out_busy[a][s] = 0;
        plane->in_xoff[a][s] = 0;
      }
    plane->latency = (env.test->base_latency ? env.test->base_latency : 40) + (env.test->skew * p) / (NUM_PLANES - 1);
    plane->loss = env.test->loss;
    plane->control_loss = env.test->control_loss;
    plane->next_reach = 0;
  }
}

void plane_accept(int plane, int adapter, int side, cell_t *cell) {
  cell->ready = env.now;
  queue_push(&env.plane[plane].in[adapter][side], cell);
}

/* Record a unicast cell toward the device that never reaches it, by packet */
void note_lost_to_dut(const header_t *h) {
  if (h->type != CELL_UNICAST || h->dst_adapter != (unsigned)env.cfg.dut_id) return;
  uint32_t key = 0x80000000u | (h->src_adapter << 16) | h->packet_seq;
  unsigned i = (key * 2654435761u) % LOST_SLOTS;
  for (int k = 0; k < LOST_SLOTS && env.lost_key[i] && env.lost_key[i] != key; k++) i = (i + 1) % LOST_SLOTS;
  env.lost_key[i] = key;
  env.lost_cells[i] |= h->first ? LOST_FIRST : LOST_LATER;
}

/* Give up a data cell and let the scoreboard expect the loss of its packet */
static void lose_cell(plane_t *plane, cell_t *c) {
  if (c->h.type == CELL_MULTICAST) {
    sb_allow_loss_mc((int)c->h.src_adapter, c->to_adapter, (int)c->h.mc_group, (int)c->h.tclass);
    plane->lost_cells++;
  }
  if (c->h.type == CELL_UNICAST) {
    sb_allow_loss(c->h.src_adapter, c->h.dst_adapter, c->h.dst_lane, c->h.tclass);
    plane->lost_cells++;
    if (c->h.dst_adapter == (unsigned)env.cfg.dut_id) env.lost_to_dut++;
    note_lost_to_dut(&c->h);
  }
  cell_free(c);
}

/* Drop what a device reset destroys in the planes */
static void flush_queue(cell_queue_t *q, unsigned dut) {
  cell_queue_t keep = {0};
  cell_t *c;
  while ((c = queue_pop(q)) != NULL) {
    if (c->h.src_adapter == dut || c->h.dst_adapter == dut)
      cell_free(c);
    else
      queue_push(&keep, c);
  }
  *q = keep;
}

void planes_flush_dut(void) { planes_flush_adapter(env.cfg.dut_id); }

void planes_flush_adapter(int adapter) {
  unsigned dut = (unsigned)adapter;
  for (int p = 0; p < NUM_PLANES; p++) {
    plane_t *plane = &env.plane[p];
    for (int a = 0; a < env.cfg.adapters; a++)
      for (int s = 0; s < 2; s++) {
        flush_queue(&plane->in[a][s], dut);
        flush_queue(&plane->out_data[a][s], dut);
        flush_queue(&plane->out_ctrl[a][s], dut);
      }
  }

  /* Forget the adapter sets taken for its packets, since its multicast numbers start again from the reset */
  memset(env.capture[adapter], 0, sizeof env.capture[adapter]);
}

/* Output queues also hold the cells still crossing the plane, one per three cycles of latency */
static int out_capacity(const plane_t *plane) { return OUT_CAPACITY + plane->latency / 3; }

/* Replicate a multicast cell to every member once all of their outputs have room */
static void plane_replicate(int p, cell_queue_t *in, int s) {
  plane_t *plane = &env.plane[p];
  cell_t *c = in->head;
  const uint32_t *set = mc_members(c);
  for (int d = 0; d < env.cfg.adapters; d++) {
    if (!member_of(set, d) || !plane_reaches(p, d)) continue;
    int os = plane_link_up(p, d, s) ? s : 1 - s;
    if (plane->out_data[d][os].count >= out_capacity(plane)) return;
  }
  queue_pop(in);
  for (int d = 0; d < env.cfg.adapters; d++) {
    if (!member_of(set, d)) continue;
    cell_t *copy = cell_alloc();
    *copy = *c;
    copy->next = NULL;
    copy->to_adapter = d;
    if (!plane_reaches(p, d) || (plane->loss > 0 && !env.test->loss_later_only && rng_chance(&env.rng, plane->loss))) {
      lose_cell(plane, copy);
      continue;
    }
    int os = plane_link_up(p, d, s) ? s : 1 - s;
    copy->ready = env.now + plane->latency;
    queue_push(&plane->out_data[d][os], copy);
  }
  cell_free(c);
}

/* Switch cells from inputs to outputs of one plane */
static void plane_switch(int p) {
  plane_t *plane = &env.plane[p];
  for (int a = 0; a < env.cfg.adapters; a++) {
    for (int s = 0; s < 2; s++) {
      cell_queue_t *in = &plane->in[a][s];
      cell_t *c = in->head;
      if (c && c->ready <= env.now && c->h.type == CELL_MULTICAST) {
        plane_replicate(p, in, s);
      } else if (c && c->ready <= env.now && c->h.type == CELL_MC_CONTROL) {
        queue_pop(in);
        for (int d = 0; d < env.cfg.adapters; d++) {
          if (!plane_reaches(p, d)) continue;
          cell_t *copy = cell_alloc();
          *copy = *c;
          copy->next = NULL;
          copy->to_adapter = d;
          copy->ready = env.now + plane->latency;
          queue_push(&plane->out_ctrl[d][plane_link_up(p, d, s) ? s : 1 - s], copy);
        }
        cell_free(c);
      } else if (c && c->ready <= env.now) {
        int d = (int)c->h.dst_adapter;
        c->to_adapter = d;
        if (c->h.type != CELL_UNICAST && c->h.type != CELL_CONTROL) {
          cell_free(queue_pop(in));
        } else if (d >= env.cfg.adapters || !plane_reaches(p, d)) {
          lose_cell(plane, queue_pop(in));
        } else {
          int os = plane_link_up(p, d, s) ? s : 1 - s;
          if (c->h.type == CELL_CONTROL) {
            queue_pop(in);
            c->ready = env.now + plane->latency;
            if ((plane->control_loss > 0 && rng_chance(&env.rng, plane->control_loss)) || permit_drop_filter(c))
              cell_free(c);
            else
              queue_push(&plane->out_ctrl[d][os], c);
          } else if (plane->out_data[d][os].count < out_capacity(plane)) {
            queue_pop(in);
            int later = !c->h.first && d == env.cfg.dut_id;
            if (plane->loss > 0 && rng_chance(&env.rng, plane->loss) && (!env.test->loss_later_only || later)) {
              lose_cell(plane, c);
            } else if (!(plane_park && d == env.cfg.dut_id && plane_park(p, os, c))) {
              c->ready = env.now + plane->latency;
              queue_push(&plane->out_data[d][os], c);
            }
          }
        }
      }
      if (in->count >= IN_XOFF) plane->in_xoff[a][s] = 1;
      if (in->count <= IN_XON) plane->in_xoff[a][s] = 0;
    }
  }
}

/* Hand a cell that a test kept back to the output of a plane toward the device, at the back or the front */
void plane_unpark(int p, int side, cell_t *c, uint64_t ready, int front) {
  cell_queue_t *q = &env.plane[p].out_data[env.cfg.dut_id][side];
  c->ready = ready;
  if (!front || !q->head) {
    queue_push(q, c);
    return;
  }
  c->next = q->head;
  q->head = c;
  q->count++;
}

/* Deliver cells to peer adapters at link rate */
static void plane_deliver_peers(int p) {
  plane_t *plane = &env.plane[p];
  for (int d = 0; d < env.cfg.adapters; d++) {
    if (is_dut(d)) continue;
    for (int s = 0; s < 2; s++) {
      if (plane->out_busy[d][s] > env.now) continue;
      cell_queue_t *q = &plane->out_ctrl[d][s];
      if (!q->head || q->head->ready > env.now) q = &plane->out_data[d][s];
      if (!q->head || q->head->ready > env.now) continue;
      cell_t *c = queue_pop(q);
      plane->out_busy[d][s] = env.now + 2 + c->beats;
      adapter_receive(env.peer[d], c, 2 * p + s);
    }
  }
}

void planes_step(void) {
  for (int p = 0; p < NUM_PLANES; p++) {
    plane_switch(p);
    plane_deliver_peers(p);
    if (env.now >= env.plane[p].next_reach) {
      env.plane[p].next_reach = env.now + REACH_INTERVAL;
      env.link[2 * p].reach_due = 1;
      env.link[2 * p + 1].reach_due = 1;
    }
  }
}

/* Bound the sequence numbers that the device skips when its reorder contexts rebase */
void rebase_skips(uint64_t *low, uint64_t *high) {
  *low = *high = 0;
  for (int src = 0; src < MAX_ADAPTERS; src++)
    if (env.first_seq_valid[src]) {
      uint64_t skip = (env.lowest_seq[src] - (env.first_seq[src] - (WINDOW - 1))) & SEQ_MASK;
      *low += skip - (uint64_t)env.first_high[src];
      *high += skip - (uint64_t)env.first_low[src];
    }
}

/* Grant and flow-status messages between the link message stores and the merge */
enum { OFFER_DELAY = 3, OFFER_SLOTS = MAX_LINKS * 16 };

typedef struct {
  uint64_t offer;
  int link;
  unsigned src;
  message_t message;
} offer_t;

static offer_t offers[OFFER_SLOTS];
static int offer_count;
static uint64_t link_offer_next[MAX_LINKS];

/* Device link state */
void dut_links_reset(void) {
  offer_count = 0;
  memset(link_offer_next, 0, sizeof link_offer_next);
  for (int l = 0; l < NUM_LINKS; l++) {
    dut_link_t *link = &env.link[l];
    link->tx_count = 0;
    link->cells_out = 0;
    link->cells_used = 0;
    link->hunting = 0;
    link->rx_count = 0;
    link->rx_pos = 0;
    link->dut_xoff = 0;
    link->xoff_last = 0;
    link->xoff_count = 0;
    link->plane_xoff = 0;
    link->header_since = 0;
    link->reach_due = 1;
    link->rx_last_cell = env.now;
  }
}

/* Check the epoch fields of a cell the device sent */
static void check_epoch_out(int l, const header_t *h) {
  unsigned sender = h->reserved >> 8;
  unsigned receiver = h->reserved & 0xff;
  if (!env.dut_restart_enabled || h->type == CELL_IDLE || h->type == CELL_REACH) {
    if (h->reserved) tb_error("link %d: device cell of type %u has epoch bits %04x with the handshake off", l, h->type,
                              h->reserved);
    return;
  }
  if (sender != env.cfg.restart_number)
    tb_error("link %d: device cell of type %u names restart number %u, the device has %u", l, h->type, sender,
             env.cfg.restart_number);
  int d = (int)h->dst_adapter & (MAX_ADAPTERS - 1);
  if (h->type == CELL_MULTICAST || h->type == CELL_MC_CONTROL) {
    if (receiver) tb_error("link %d: multicast cell from the device carries receiver number %u", l, receiver);
  } else if (receiver != (env.dut_has_record[d] ? env.dut_recorded[d] : 0)) {
    /* Count old-number cells from the trailer of the restart cell, unless the test counts them itself */
    int control = h->type == CELL_CONTROL;
    int *late = control ? &env.epoch_late_control[d][l] : &env.epoch_late_data[d][l];
    int limit = control ? EPOCH_LATE_CONTROL : EPOCH_LATE_DATA;
    if (receiver == env.dut_previous[d] && epoch_late_hook && epoch_late_hook(d, l, control)) return;
    if (receiver != env.dut_previous[d] || ++*late > limit)
      tb_error("link %d: device cell of type %u for adapter %d carries receiver number %u, the adapter restarted "
               "with %u",
               l, h->type, d, receiver, env.dut_recorded[d]);
  }
}

/* Add the credit of each grant the device sends to the totals of its destination lane and source */
static void note_grant_out(int adapter, const message_t *m) {
  const port_entry_t *e = &env.cfg.port_map[m->port % MAX_PORTS];
  if (!e->valid || e->adapter != env.cfg.dut_id) return;
  int k = ((adapter % MAX_ADAPTERS) * NUM_LANES + e->lane) * MAX_CLASSES + (int)(m->tclass & 7);
  uint32_t step = total_sub(m->total[0], env.grant_out_total[k]);
  if (step >= TOTAL_HALF) return;
  env.grant_out_total[k] = m->total[0];
  env.grant_lane_bytes[e->lane] += step;
  env.grant_source_bytes[adapter % MAX_ADAPTERS] += step;
}

/* Count the flow status of the device whose aged total moved, for aging and clamp */
static void note_status_out(const message_t *m) {
  uint32_t *aged = &env.dut_sent_aged[(m->port & (NUM_PORTS - 1)) * MAX_CLASSES + (m->tclass & 7)];
  if (!total_ahead(m->total[3], *aged)) return;
  *aged = m->total[3];
  env.tally.aged_advances++;
}

/* Check one cell sent by the device and hand it to its plane */
static void dut_cell_done(int l) {
  dut_link_t *link = &env.link[l];
  header_t h;
  header_unpack(link->tx_beats[0], &h);
  int n = link->tx_count;
  uint32_t crc = cell_crc(link->tx_beats, n - 1);
  beat_t trailer = link->tx_beats[n - 1];
  link->tx_count = 0;
  if ((uint32_t)trailer.lo != crc || (trailer.lo >> 32) != 0 || trailer.hi != 0) {
    tb_error("link %d: device cell (type %u length %u) trailer %016llx%016llx, expected CRC %08x", l, h.type,
             h.length, (unsigned long long)trailer.hi, (unsigned long long)trailer.lo, crc);
    return;
  }
  link->cells_out++;
  if (h.type == CELL_IDLE && h.reserved) tb_error("link %d: idle cell from the device has epoch bits %04x", l, h.reserved);
  if ((int)h.xoff != link->xoff_last && link->xoff_count < 16) {
    int slot = (link->xoff_head + link->xoff_count++) % 16;
    link->xoff_value[slot] = (int)h.xoff;
    link->xoff_time[slot] = env.now;
    link->xoff_last = (int)h.xoff;
  }
  if (h.type == CELL_IDLE) return;

  cell_t *c = cell_alloc();
  c->h = h;
  c->beats = n - 2;
  for (int b = 0; b < c->beats; b++) beat_to_bytes(link->tx_beats[1 + b], c->payload + 16 * b);
  c->from_link = l;

  /* Check fields the specification fixes */
  if (h.src_adapter != (unsigned)env.cfg.dut_id)
    tb_error("link %d: device cell type %u carries src_adapter %u, expected %d", l, h.type, h.src_adapter,
             env.cfg.dut_id);
  if (h.type == CELL_UNICAST || h.type == CELL_MULTICAST) {
    int mc = h.type == CELL_MULTICAST;
    env.tally.data_cells[mc]++;
    /* Cells toward one peer finish in any order across links, so keep the lowest number of the new epoch */
    if (!mc && (int)h.dst_adapter == env.watch_adapter && env.dut_has_record[env.watch_adapter] &&
        (h.reserved & 0xff) == env.watch_number && (env.watch_seq < 0 || (int)h.seq < env.watch_seq))
      env.watch_seq = (int)h.seq;
    if (!mc && env.watch_on && (int)h.dst_adapter == env.watch_adapter && (h.reserved & 0xff) == env.watch_number &&
        !env.watch_data_first)
      env.watch_data_first = env.now;
    if (!mc && env.reset_count > 1 && (h.reserved >> 8) == env.cfg.restart_number) {
      int *low = &env.epoch_low[h.dst_adapter & (MAX_ADAPTERS - 1)];
      if (*low < 0 || (int)h.seq < *low) *low = (int)h.seq;
    }
    if (h.first && h.length >= 8) {
      uint64_t id = 0;
      for (int i = 0; i < 8; i++) id |= (uint64_t)c->payload[i] << (8 * i);
      packet_t *p = sb_find(id);
      if (p) p->dispatched = 1;
    }
    if (h.last) env.tally.packets[mc]++;
    if (mc && h.first) {
      env.mc_first_cells[h.tclass & 7]++;
      env.mc_last_start[h.tclass & 7] = link->tx_header_time;
      if (env.permit_on && ((env.cfg.lossless >> (h.tclass & 7)) & 1)) dut_permit_start(l, &h);
    }
    if (mc && h.last && env.permit_on && ((env.cfg.lossless >> (h.tclass & 7)) & 1)) dut_permit_last(l, &h);
  }
  if (h.type == CELL_CONTROL)
    for (int b = 0; b < c->beats; b++) {
      message_t m;
      message_unpack(bytes_to_beat(c->payload + 16 * b), &m);
      env.tally.messages[m.type & 15]++;
      if (m.type == MSG_STATUS) note_status_out(&m);
      if (m.type == MSG_GRANT) note_grant_out((int)h.dst_adapter, &m);
      if (m.type >= MSG_PERMIT_ASK && m.type <= MSG_PERMIT_FREE) dut_permit_out(l, &h, &m);
      if (env.watch_on && (int)h.dst_adapter == env.watch_adapter) {
        if (m.type == MSG_GRANT && (h.reserved & 0xff) == env.watch_number && env.watch_grants < WATCH_RESTARTS)
          env.watch_grant_time[env.watch_grants++] = env.now;
        if (m.type == MSG_RESTART && env.watch_restarts < WATCH_RESTARTS)
          env.watch_restart_time[env.watch_restarts++] = env.now;
      }
      if (m.type != MSG_RESTART) continue;
      env.tally.restart_out++;
      env.dut_restart_out_at = env.now;
      if (((m.total[0] >> 16) & 0xff) != env.cfg.restart_number || (m.total[0] & 0x3f) || m.port || m.tclass ||
          m.total[1] || m.total[2] || m.total[3] || m.reserved)
        tb_error("link %d: restart message from the device wrong (total0 %06x, number %u expected)", l, m.total[0],
                 env.cfg.restart_number);
    }
  check_epoch_out(l, &h);
  if (h.type == CELL_MC_CONTROL) {
    message_t m;
    message_unpack(bytes_to_beat(c->payload), &m);
    env.tally.mc_control++;
    if (h.mc_group != 4095 || h.length != 16 || h.dst_adapter || h.dst_port || h.dst_lane || h.tclass || h.seq ||
        h.packet_seq || h.cell_index || h.first || h.last)
      tb_error("link %d: multicast control cell header fields wrong (group %u length %u)", l, h.mc_group, h.length);
    if (m.type != MSG_MC_PAUSE || m.port || m.tclass || (m.total[0] >> 8) || m.total[1] || m.total[2] ||
        m.total[3] || m.reserved)
      tb_error("link %d: multicast pause message wrong (type %u total0 %06x)", l, m.type, m.total[0]);
    if ((m.total[0] & 0xff) & ~env.cfg.lossless)
      tb_error("link %d: multicast pause names classes %02x, lossless classes are %02x", l, m.total[0] & 0xff,
               env.cfg.lossless);
    env.mc_pause_header[l] = link->tx_header_time;
    env.mc_pause_count[l]++;
    env.mc_pause_classes |= m.total[0] & 0xff;
  }
  if (h.type == CELL_MULTICAST) {
    link->data_out++;
    env.cell_bytes[1] += h.length;
    env.class_cell_bytes[1][h.tclass & (MAX_CLASSES - 1)] += h.length;
    const group_t *g = &env.cfg.group[h.mc_group];
    if (group_empty(g) && !(env.group_changed[h.mc_group] && !group_empty(&env.group_before[h.mc_group])))
      tb_error("link %d: multicast cell for group %u, which has no member", l, h.mc_group);
    if ((int)h.tclass >= env.cfg.num_classes) tb_error("link %d: multicast cell of class %u", l, h.tclass);
    if (h.length < 1 || (int)h.length > env.cfg.cell_size)
      tb_error("link %d: multicast cell length %u outside 1 to %d", l, h.length, env.cfg.cell_size);
    if (!h.last && (int)h.length != env.cfg.cell_size)
      tb_error("link %d: multicast cell that is not last carries %u bytes", l, h.length);
    for (int i = (int)h.length; i < 16 * c->beats; i++)
      if (c->payload[i]) {
        tb_error("link %d: multicast cell byte %d past length %u is %02x, not zero", l, i, h.length, c->payload[i]);
        break;
      }
  } else if (h.type == CELL_UNICAST) {
    link->data_out++;
    env.cell_bytes[0] += h.length;
    env.class_cell_bytes[0][h.tclass & (MAX_CLASSES - 1)] += h.length;
    env.dut_cells_to[h.dst_adapter & (MAX_ADAPTERS - 1)]++;
    port_entry_t *e = &env.cfg.port_map[h.dst_port];
    if (!e->valid || e->adapter != (int)h.dst_adapter || e->lane != (int)h.dst_lane)
      tb_error("link %d: unicast cell for port %u names adapter %u lane %u, port map says %d lane %d", l,
               h.dst_port, h.dst_adapter, h.dst_lane, e->adapter, e->lane);
    if (h.length < 1 || (int)h.length > env.cfg.cell_size)
      tb_error("link %d: unicast cell length %u outside 1 to %d", l, h.length, env.cfg.cell_size);
    if (!h.last && (int)h.length != env.cfg.cell_size)
      tb_error("link %d: unicast cell that is not last carries %u bytes", l, h.length);
    for (int i = (int)h.length; i < 16 * c->beats; i++)
      if (c->payload[i]) {
        tb_error("link %d: unicast cell byte %d past length %u is %02x, not zero", l, i, h.length, c->payload[i]);
        break;
      }
  } else if (h.type == CELL_MC_CONTROL) {
  } else if (h.type == CELL_CONTROL) {
    if (h.length == 0 || h.length > 16 * MAX_MESSAGES || h.length % 16 || h.dst_port || h.dst_lane || h.tclass ||
        h.mc_group || h.seq || h.packet_seq || h.cell_index || h.first || h.last)
      tb_error("link %d: control cell header fields wrong (length %u)", l, h.length);
  } else {
    tb_error("link %d: device sent a cell of type %u", l, h.type);
    cell_free(c);
    return;
  }
  if (dut_cell_hook) dut_cell_hook(l, c);
  plane_accept(l / 2, env.cfg.dut_id, l % 2, c);
}

/* Take one beat that the device sent on link l */
void dut_link_tx_beat(int l, beat_t beat) {
  dut_link_t *link = &env.link[l];
  if (!link->lock) {
    /* Allow the loss of a cell cut by the loss of lock, or started before the device removed the link */
    int cut = link->tx_count > 0;
    int started = !cut && !link->tx_skip && header_hec(beat) == (beat.lo & 0xffff);
    if (cut || started) {
      header_t h;
      header_unpack(cut ? link->tx_beats[0] : beat, &h);
      if (started) link->tx_skip = 1 + payload_beats(&h);
      if (h.type == CELL_UNICAST) sb_allow_loss(h.src_adapter, h.dst_adapter, h.dst_lane, h.tclass);
      if (h.type == CELL_MULTICAST)
        for (int d = 0; d < env.cfg.adapters; d++)
          if (group_member(&env.cfg.group[h.mc_group], d)) sb_allow_loss_mc((int)h.src_adapter, d, (int)h.mc_group, (int)h.tclass);
    }
    if (link->tx_skip) link->tx_skip--;
    link->tx_count = 0;
    return;
  }
  link->tx_skip = 0;
  if (link->tx_count == 0) {
    header_t h;
    header_unpack(beat, &h);
    uint64_t start = link->header_since ? link->header_since : env.now;
    link->header_since = 0;
    link->tx_header_time = env.now;
    if (h.type == CELL_UNICAST && link->plane_xoff && start > link->plane_xoff_time + 1 + DUT_XOFF_REACTION)
      tb_error("link %d: device started a data cell %llu cycles after the plane's xoff header reached it", l,
               (unsigned long long)(start - link->plane_xoff_time - 1));
    if (header_hec(beat) != h.hec) {
      tb_error("link %d: device header %016llx%016llx has HEC %04x, expected %04x", l, (unsigned long long)beat.hi,
               (unsigned long long)beat.lo, h.hec, header_hec(beat));
      return;
    }
    if (h.length > MAX_CELL_BYTES) {
      tb_error("link %d: device header length %u", l, h.length);
      return;
    }
    link->tx_expect = 2 + payload_beats(&h);
  }
  link->tx_beats[link->tx_count++] = beat;
  if (link->tx_count == link->tx_expect) dut_cell_done(l);
}

static void make_header_cell(cell_t *c, unsigned type) {
  memset(&c->h, 0, sizeof c->h);
  c->h.type = type;
  c->beats = 0;
}

/* Choose the next cell that plane l/2 sends to the device */
static cell_t *plane_next_for_dut(int l) {
  int p = l / 2;
  int s = l % 2;
  int dut = env.cfg.dut_id;
  plane_t *plane = &env.plane[p];
  dut_link_t *link = &env.link[l];
  cell_t *c = NULL;
  int xoff = plane->in_xoff[dut][s] | (int)((plane_xoff_forced >> l) & 1);

  while (link->xoff_count && env.now >= link->xoff_time[link->xoff_head] + (uint64_t)plane_xoff_reaction) {
    link->dut_xoff = link->xoff_value[link->xoff_head];
    link->xoff_head = (link->xoff_head + 1) % 16;
    link->xoff_count--;
  }
  if (link->reach_due) {
    link->reach_due = 0;
    c = cell_alloc();
    make_header_cell(c, CELL_REACH);
    c->h.src_adapter = p;
    c->h.length = 16;
    c->beats = 1;
    for (int a = 0; a < env.cfg.adapters; a++)
      if (plane_reaches(p, a)) c->payload[a / 8] |= (uint8_t)(1u << (a % 8));
  } else if (plane->out_ctrl[dut][s].head && plane->out_ctrl[dut][s].head->ready <= env.now) {
    c = queue_pop(&plane->out_ctrl[dut][s]);
  } else if (!link->dut_xoff && plane->out_data[dut][s].head && plane->out_data[dut][s].head->ready <= env.now) {
    c = queue_pop(&plane->out_data[dut][s]);
  } else if (env.now >= link->rx_last_cell + PLANE_IDLE_INTERVAL || link->rx_xoff_sent != xoff) {
    c = cell_alloc();
    make_header_cell(c, CELL_IDLE);
  }
  if (c) c->h.xoff = (unsigned)xoff;
  return c;
}

/* Flip one bit of a header or of a later beat of the cell */
static void corrupt_cell(dut_link_t *link, const cell_t *c) {
  int beat = rng_chance(&env.rng, 0.5) ? 0 : rng_range(&env.rng, 1, link->rx_count - 1);
  int bit = beat == 0 ? rng_range(&env.rng, 16, 127) : (int)rng_below(&env.rng, beat == link->rx_count - 1 ? 32 : 128);
  if (bit < 64)
    link->rx_beats[beat].lo ^= 1ULL << bit;
  else
    link->rx_beats[beat].hi ^= 1ULL << (bit - 64);

  /* Count a header fault once per loss of delineation */
  if (beat == 0) {
    if (!link->hunting) link->hec_injected++;
    link->hunting = 1;
  } else {
    link->crc_injected++;
  }
  link->cells_used--;
  if (c->h.type == CELL_UNICAST) sb_allow_loss(c->h.src_adapter, c->h.dst_adapter, c->h.dst_lane, c->h.tclass);
  note_lost_to_dut(&c->h);
}

/* Flip one CRC bit in the trailer of an idle cell in the traffic phase, which leaves its header and xoff in force */
static void corrupt_trailer(dut_link_t *link) {
  int bit = (int)rng_below(&env.rng, 32);
  link->rx_beats[link->rx_count - 1].lo ^= 1ULL << bit;
  link->crc_injected++;
  link->cells_used--;
}

/* Reorder contexts of the device as the release rules run them, to predict its counters */
typedef struct {
  int synced;
  unsigned release;
  int waiting;
  uint64_t last_cell;
  uint8_t valid[MAX_WINDOW];
  uint64_t stamp[MAX_WINDOW];
} ero_context_t;

static ero_context_t ero_contexts[2][MAX_ADAPTERS];

enum { SOURCE_LATE = 0, SOURCE_SKIPPED, SOURCE_TIMED_OUT, SOURCE_OVERRUN };

static void ero_release_to(ero_context_t *r, int mc, int src, uint64_t now, unsigned target, int forced) {
  uint64_t *events = env.tally.source_events[src];
  while (r->waiting) {
    unsigned lowest = r->release;
    int d = 0;
    while (d < WINDOW && !r->valid[lowest % WINDOW]) {
      lowest = (lowest + 1) & SEQ_MASK;
      d++;
    }
    int below_target = forced && ((target - lowest) & SEQ_MASK) < 0x8000 && lowest != target;
    if (d && !below_target && r->stamp[lowest % WINDOW] + (uint64_t)env.cfg.skew_timeout > now) break;
    if (!mc) env.tally.ero_skipped += (uint64_t)d;
    if (!mc) events[SOURCE_SKIPPED] += (uint64_t)d;
    if (!mc && d && !below_target) events[SOURCE_TIMED_OUT]++;
    r->valid[lowest % WINDOW] = 0;
    r->waiting--;
    r->release = (lowest + 1) & SEQ_MASK;
  }
  if (forced && ((target - r->release) & SEQ_MASK) < 0x8000) {
    if (!mc) env.tally.ero_skipped += (target - r->release) & SEQ_MASK;
    if (!mc) events[SOURCE_SKIPPED] += (target - r->release) & SEQ_MASK;
    r->release = target;
  }
}

static void ero_arrive(const cell_t *c) {
  int mc = c->h.type == CELL_MULTICAST;
  int src = (int)(c->h.src_adapter & (MAX_ADAPTERS - 1));
  ero_context_t *r = &ero_contexts[mc][src];
  uint64_t *events = env.tally.source_events[src];
  unsigned s = c->h.seq;
  if (r->waiting) ero_release_to(r, mc, src, env.now, 0, 0);
  if (mc && r->synced && !r->waiting && env.now >= r->last_cell + MC_IDLE_REBASE) r->synced = 0;
  r->last_cell = env.now;
  if (!r->synced) {
    r->synced = 1;
    r->release = (s - (WINDOW - 1)) & SEQ_MASK;
  }
  unsigned d = (s - r->release) & SEQ_MASK;
  if (d >= 0x8000) {
    env.tally.ero_late++;
    events[SOURCE_LATE]++;
    return;
  }
  if (d >= (unsigned)WINDOW) {
    env.tally.ero_overruns++;
    events[SOURCE_OVERRUN]++;
    if (ero_overrun_hook) {
      ero_view_t v;
      ero_model_view(src, mc, &v);
      unsigned target = (s - (WINDOW - 1)) & SEQ_MASK;
      ero_overrun_hook(src, mc, s, v.waiting && ((target - v.lowest) & SEQ_MASK) < 0x8000 && v.lowest != target);
    }
    ero_release_to(r, mc, src, env.now, (s - (WINDOW - 1)) & SEQ_MASK, 1);
  }
  if (r->valid[s % WINDOW]) {
    env.tally.ero_late++;
    events[SOURCE_LATE]++;
    return;
  }
  r->valid[s % WINDOW] = 1;
  r->stamp[s % WINDOW] = env.now;
  r->waiting++;
}

/* Bring one device context of the model up to now and give its lowest waiting cell */
void ero_model_view(int src, int mc, ero_view_t *v) {
  ero_context_t *r = &ero_contexts[mc][src];
  if (r->waiting) ero_release_to(r, mc, src, env.now, 0, 0);
  memset(v, 0, sizeof *v);
  v->synced = r->synced;
  v->waiting = r->waiting;
  v->release = r->release;
  if (!r->waiting) return;
  unsigned lowest = r->release;
  while (!r->valid[lowest % WINDOW]) lowest = (lowest + 1) & SEQ_MASK;
  v->lowest = lowest;
  v->stamp = r->stamp[lowest % WINDOW];
}

/* Run every device context up to now, for the counters at the end of a test */
void ero_settle(void) {
  for (int mc = 0; mc < 2; mc++)
    for (int a = 0; a < MAX_ADAPTERS; a++)
      if (ero_contexts[mc][a].waiting) ero_release_to(&ero_contexts[mc][a], mc, a, env.now, 0, 0);
}

void ero_reset(void) { memset(ero_contexts, 0, sizeof ero_contexts); }

/* The device takes a cell when it matches the epoch it holds for the sender */
static int dut_epoch_matches(const cell_t *c) {
  int src = (int)c->h.src_adapter;
  unsigned sender = c->h.reserved >> 8;
  unsigned receiver = c->h.reserved & 0xff;
  if (!env.dut_has_record[src] || sender != env.dut_recorded[src]) return 0;
  return c->h.type == CELL_MULTICAST || receiver == env.cfg.restart_number;
}

/* Restart messages that arrived with the handshake off, which the handshake unit may still take as on */
enum { RESTART_TAKE_DELAY = 6, LATE_RESTARTS = 16 };

typedef struct {
  cell_t cell;
  message_t message;
  uint64_t time;
} late_restart_t;

static late_restart_t late_restarts[LATE_RESTARTS];
static int late_restart_count;

static void dut_restart_message(const cell_t *c, const message_t *m) {
  port_tally_t *t = &env.tally;
  int src = (int)c->h.src_adapter;
  unsigned number = (m->total[0] >> 16) & 0xff;
  if (!env.dut_restart_enabled) {
    t->rx_unhandled++;
    late_restart_t *r = &late_restarts[late_restart_count++ % LATE_RESTARTS];
    r->cell = *c;
    r->message = *m;
    r->time = env.now;
    return;
  }
  t->restart_in++;
  if (restart_number_new(number, env.dut_has_record[src], env.dut_recorded[src])) {
    t->restart_new++;
    if (env.dut_restart_limit) t->restart_timeouts_most = t->restart_new;
    if (env.dut_restart_limit && env.dut_restart_limit <= RESTART_LIMIT_SHORT) t->restart_timeout_owed = 1;
    env.dut_previous[src] = env.dut_has_record[src] ? env.dut_recorded[src] : 0;
    memset(env.epoch_late_data[src], 0, sizeof env.epoch_late_data[src]);
    memset(env.epoch_late_control[src], 0, sizeof env.epoch_late_control[src]);
    env.dut_recorded[src] = number;
    env.dut_has_record[src] = 1;
    permit_dut_peer_reset(src);
    memset(&ero_contexts[0][src], 0, sizeof ero_contexts[0][src]);
    memset(&ero_contexts[1][src], 0, sizeof ero_contexts[1][src]);
  } else if (number != env.dut_recorded[src]) {
    t->restart_stale++;
  }
}

/* The handshake unit takes a restart message some cycles after its trailer, so one that came just before the enable
   counts as taken */
void dut_restart_enable(int on) {
  int was = env.dut_restart_enabled;
  env.dut_restart_enabled = on;
  if (!on) env.tally.restart_timeout_owed = 0;

  /* Redecide a cell whose header was on the link in the access phase of the write. The device samples the enable in
     the cycle after the header, and the model hears of the write only after it has passed that header on. */
  for (int l = 0; l < NUM_LINKS && on != was; l++)
    if (env.link[l].rx_cell_pending && env.link[l].rx_header_time >= env.now) env.link[l].rx_epoch_checked = on;

  if (!on || was) return;
  for (int k = 0; k < LATE_RESTARTS && k < late_restart_count; k++) {
    late_restart_t *r = &late_restarts[k];
    if (env.now > r->time + RESTART_TAKE_DELAY) continue;
    env.tally.rx_unhandled--;
    dut_restart_message(&r->cell, &r->message);
  }
  late_restart_count = 0;
}

/* A limit of 1 to 255 ends every peer reset that asks the credit accounting, which needs a cycle per unicast VOQ,
   so once a new number arrives under it at least one reset times out while the limit and the enable stay */
void dut_restart_limit_write(unsigned limit) {
  port_tally_t *t = &env.tally;
  env.dut_restart_limit = limit;
  if (limit && t->restart_new) t->restart_timeouts_most = t->restart_new;
  if (!limit || limit > RESTART_LIMIT_SHORT) t->restart_timeout_owed = 0;
}

/* Range of RESTART_TIMEOUTS since the last device reset, because the model does not time the peer resets */
void restart_timeouts_expected(uint64_t *least, uint64_t *most) {
  *least = (uint64_t)env.tally.restart_timeout_owed;
  *most = env.tally.restart_timeouts_most;
}

/* Take a slot in the message store of link l and return the cycle it is offered to the merge */
static uint64_t store_message(int l) {
  uint64_t offer = env.now + OFFER_DELAY;
  if (link_offer_next[l] > offer) offer = link_offer_next[l];
  link_offer_next[l] = offer + 1;
  return offer;
}

/* Apply one grant or flow status to the device tallies in the cycle its link offers it */
static void apply_offer(const offer_t *o) {
  port_tally_t *t = &env.tally;
  const message_t *m = &o->message;
  int advanced = 0;
  if (m->type == MSG_GRANT) {
    int flow = (int)(m->port & (NUM_PORTS - 1)) * MAX_CLASSES + (int)(m->tclass & 7);
    uint32_t *g = env.dut_granted[flow];
    if (env.dut_grant_time[flow] == o->offer && env.dut_grant_link[flow] != o->link) t->rx_grants_tied++;
    env.dut_grant_time[flow] = o->offer;
    env.dut_grant_link[flow] = (uint8_t)o->link;
    for (int k = 0; k < 2; k++)
      if (total_ahead(m->total[k], g[k])) {
        g[k] = m->total[k];
        advanced = 1;
      }
    t->rx_grants++;
    if (!advanced) t->rx_grants_stale++;
    return;
  }
  int lane = (int)(m->reserved & 7);
  int flow = (int)((o->src * NUM_LANES + (unsigned)lane) * MAX_CLASSES + (m->tclass & 7));
  uint32_t *f = env.dut_flow_totals[flow];
  if (env.dut_status_time[flow] == o->offer && env.dut_status_link[flow] != o->link) t->rx_status_tied++;
  env.dut_status_time[flow] = o->offer;
  env.dut_status_link[flow] = (uint8_t)o->link;
  for (int k = 0; k < 4; k++)
    if (total_ahead(m->total[k], f[k])) {
      f[k] = m->total[k];
      advanced = 1;
    }
  t->rx_status++;
  if (!advanced) t->rx_status_stale++;
}

/* Apply every message offered up to cycle until, in offer order */
void dut_messages_settle(uint64_t until) {
  int n = 0;
  while (n < offer_count && offers[n].offer <= until) apply_offer(&offers[n++]);
  if (!n) return;
  offer_count -= n;
  memmove(offers, offers + n, (size_t)offer_count * sizeof(offer_t));
}

/* Keep the waiting messages sorted by offer cycle, arrival order within one cycle */
static void queue_offer(uint64_t offer, int l, unsigned src, const message_t *m) {
  if (offer_count == OFFER_SLOTS) dut_messages_settle(offers[0].offer);
  int i = offer_count;
  while (i > 0 && offers[i - 1].offer > offer) i--;
  memmove(offers + i + 1, offers + i, (size_t)(offer_count - i) * sizeof(offer_t));
  offers[i] = (offer_t){.offer = offer, .link = l, .src = src, .message = *m};
  offer_count++;
}

/* Note what the device takes from one good cell, as its counters should */
static void tally_received(const cell_t *c, int l) {
  port_tally_t *t = &env.tally;
  int checked = env.link[l].rx_epoch_checked;
  int matches = env.link[l].rx_epoch_match;
  if (checked && (c->h.type == CELL_UNICAST || c->h.type == CELL_MULTICAST) && !matches) {
    t->epoch_cells[l]++;

    /* Take it back out of LNK_CELLS_IN, since an epoch drop counts in no other link counter */
    env.link[l].cells_used--;
    if (c->injected) return;
    if (c->h.type == CELL_UNICAST) sb_allow_loss(c->h.src_adapter, env.cfg.dut_id, c->h.dst_lane, c->h.tclass);
    if (c->h.type == CELL_MULTICAST)
      sb_allow_loss_mc((int)c->h.src_adapter, env.cfg.dut_id, (int)c->h.mc_group, (int)c->h.tclass);
    return;
  }
  if (checked && c->h.type == CELL_CONTROL && c->h.dst_adapter == (unsigned)env.cfg.dut_id && !matches) {
    for (int b = 0; b < c->beats; b++) {
      message_t m;
      message_unpack(bytes_to_beat(c->payload + 16 * b), &m);
      if (m.type == MSG_RESTART) {
        store_message(l);
        dut_restart_message(c, &m);
      } else {
        t->epoch_messages[l]++;
      }
    }
    return;
  }
  if (c->h.type == CELL_UNICAST && env.stale_valid == 1 && (int)c->h.src_adapter == env.watch_adapter && !c->injected) {
    env.stale_cell = *c;
    env.stale_cell.next = NULL;
    env.stale_link = l;
    env.stale_valid = 2;
  }
  if (c->h.type == CELL_UNICAST || c->h.type == CELL_MULTICAST) {
    t->rx_data[c->h.type == CELL_MULTICAST]++;
    if (c->h.type == CELL_MULTICAST) t->rx_class_cells[c->h.tclass & 7]++;
    t->rx_last_trailer = env.now;
    ero_arrive(c);
  }
  if (c->h.type == CELL_MC_CONTROL) {
    t->rx_mc_pause++;
    env.peer_mc_pause_in = env.now;
  }
  if (c->h.type != CELL_CONTROL || c->h.dst_adapter != (unsigned)env.cfg.dut_id) return;
  for (int b = 0; b < c->beats; b++) {
    message_t m;
    message_unpack(bytes_to_beat(c->payload + 16 * b), &m);
    if (m.type == MSG_MC_PAUSE) continue;
    uint64_t offer = store_message(l);
    if (m.type == MSG_GRANT || m.type == MSG_STATUS) {
      queue_offer(offer, l, c->h.src_adapter, &m);
    } else if (m.type == MSG_RESTART) {
      dut_restart_message(c, &m);
    } else if (env.permit_on && m.type >= MSG_PERMIT_ASK && m.type <= MSG_PERMIT_FREE) {
      dut_permit_in(c, &m);
    } else {
      t->rx_unhandled++;
    }
  }
}

/* Queue a cell that the plane of link l sends to the device next */
void inject_to_dut(int l, cell_t *c) {
  if (!c->injected) c->injected = INJECT_PLAIN;
  c->ready = env.now;
  queue_push(&env.plane[l / 2].out_ctrl[env.cfg.dut_id][l % 2], c);
}

/* Tell whether link l starts no cell in this cycle, so that a control cell queued for the next one leads there */
int dut_link_quiet(int l) {
  const dut_link_t *link = &env.link[l];
  const plane_t *plane = &env.plane[l / 2];
  int dut = env.cfg.dut_id;
  int xoff = plane->in_xoff[dut][l % 2] | (int)((plane_xoff_forced >> l) & 1);
  return link->lock && link->rx_pos == link->rx_count && !link->reach_due && !plane->out_ctrl[dut][l % 2].head &&
         !plane->out_data[dut][l % 2].head && env.now + 2 < link->rx_last_cell + PLANE_IDLE_INTERVAL &&
         link->rx_xoff_sent == xoff;
}

/* Produce the beat that link l delivers to the device this cycle */
int dut_link_rx_beat(int l, beat_t *beat) {
  dut_link_t *link = &env.link[l];
  if (l == 0) dut_messages_settle(env.now);
  if (!link->lock) {
    if (link->rx_pos > 0 && link->rx_pos < link->rx_count) {
      header_t h;
      header_unpack(link->rx_beats[0], &h);
      if (h.type == CELL_UNICAST) sb_allow_loss(h.src_adapter, h.dst_adapter, h.dst_lane, h.tclass);
      if (h.type == CELL_MULTICAST) sb_allow_loss_mc((int)h.src_adapter, env.cfg.dut_id, (int)h.mc_group, (int)h.tclass);
      note_lost_to_dut(&h);
    }
    link->rx_pos = link->rx_count = 0;
    link->rx_cell_pending = 0;
    plane_t *plane = &env.plane[l / 2];
    cell_t *c;
    while ((c = queue_pop(&plane->out_data[env.cfg.dut_id][l % 2])) != NULL) lose_cell(plane, c);
    queue_clear(&plane->out_ctrl[env.cfg.dut_id][l % 2]);
    return 0;
  }
  if (link->rx_pos == link->rx_count) {
    link->rx_pos = link->rx_count = 0;
    cell_t *c = plane_next_for_dut(l);
    if (!c) return 0;
    link->rx_count = cell_serialize(c, link->rx_beats);
    link->cells_used++;
    int was_hunting = link->hunting;
    double corrupt = env.link_corrupt[l] > 0 ? env.link_corrupt[l] : env.test->corrupt;
    int corrupted = 0;
    int eligible = env.test->corrupt_control_only ? c->h.type == CELL_CONTROL
                                                  : c->h.type == CELL_UNICAST || c->h.type == CELL_CONTROL;
    if (corrupt > 0 && eligible && rng_chance(&env.rng, corrupt)) {
      corrupt_cell(link, c);
      corrupted = 1;
    } else if (c->h.type == CELL_IDLE && env.test->corrupt_idle > 0 && env_traffic_cycle() >= 0 &&
               rng_chance(&env.rng, env.test->corrupt_idle)) {
      corrupt_trailer(link);
    }
    if (c->injected == INJECT_MISROUTED) {
      link->cells_used--;
      link->misrouted_injected++;
    } else if (!corrupted) {
      link->rx_cell = *c;
      link->rx_cell.next = NULL;
      link->rx_cell_pending = 1;
    }
    if (was_hunting && link->hunting == was_hunting && header_hec(link->rx_beats[0]) == (link->rx_beats[0].lo & 0xffff))
      link->hunting = 0;
    link->rx_xoff_sent = (int)c->h.xoff;
    link->rx_last_cell = env.now;
    if (c->h.type != CELL_IDLE) link->cells_in++;
    if (c->h.type == CELL_UNICAST) {
      int src = (int)c->h.src_adapter;
      link->data_in++;
      env.lane_arrived[c->h.dst_lane % NUM_LANES] += c->h.length;
      if (env.now - c->born > link->latency_max) link->latency_max = env.now - c->born;
      if (!env.first_seq_valid[src]) {
        env.first_seq_valid[src] = 1;
        env.first_seq[src] = c->h.seq;
        env.lowest_seq[src] = c->h.seq;
        env.first_time[src] = env.now;
        env.first_low[src] = env.first_high[src] = 0;
      } else if (env.now <= env.first_time[src] + FIRST_ARRIVAL_SPREAD) {
        int offset = (int)(int16_t)(c->h.seq - env.first_seq[src]);
        if (offset < env.first_low[src]) env.first_low[src] = offset;
        if (offset > env.first_high[src]) env.first_high[src] = offset;
      }
      unsigned below = (env.first_seq[src] - c->h.seq) & SEQ_MASK;
      if (below < (unsigned)WINDOW && below > ((env.first_seq[src] - env.lowest_seq[src]) & SEQ_MASK))
        env.lowest_seq[src] = c->h.seq;
    }
    cell_free(c);
  }
  /* Decide the epoch of a cell by the enable and the record in force when its header arrives */
  if (link->rx_pos == 0) {
    link->rx_header_time = env.now;
    link->rx_epoch_checked = env.dut_restart_enabled;
    link->rx_epoch_match = !link->rx_cell_pending || dut_epoch_matches(&link->rx_cell);
  }
  if (link->rx_pos == 0 && header_hec(link->rx_beats[0]) == (link->rx_beats[0].lo & 0xffff)) {
    int xoff = (int)((link->rx_beats[0].hi >> 59) & 1);
    if (xoff && !link->plane_xoff) link->plane_xoff_time = env.now;
    link->plane_xoff = xoff;
  }
  *beat = link->rx_beats[link->rx_pos++];

  /* The device acts on a cell once its trailer is in */
  if (link->rx_pos == link->rx_count && link->rx_cell_pending) {
    link->rx_cell_pending = 0;
    tally_received(&link->rx_cell, l);
  }
  return 1;
}
