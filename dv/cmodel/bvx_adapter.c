/* Adapter transaction-level model */
#include <stddef.h>
#include <stdlib.h>
#include <string.h>

#include "bvx_env.h"

enum { CONTROL_WAIT = 8, WALK_INTERVAL = 256, RELEASE_CHECK = 32 };

static int32_t signed24(uint32_t x) {
  x &= TOTAL_MASK;
  return (x & TOTAL_HALF) ? (int32_t)x - (1 << 24) : (int32_t)x;
}

static int cells_of(int length) { return (length + env.cfg.cell_size - 1) / env.cfg.cell_size; }

adapter_t *adapter_new(int id) {
  adapter_t *a = calloc(1, sizeof(adapter_t));
  a->id = id;
  a->next_walk = env.now + WALK_INTERVAL + (uint64_t)id;
  a->force_plane = -1;
  a->number = 1;
  for (int d = 0; d < MAX_ADAPTERS; d++) a->seq_to[d] = (unsigned)env.test->seq_start & SEQ_MASK;
  return a;
}

static voq_t *voq_get(adapter_t *a, int port, int tclass) {
  int index = port * MAX_CLASSES + tclass;
  voq_t *v = a->voq[index];
  if (!v) {
    v = calloc(1, sizeof(voq_t));
    v->port = port;
    v->tclass = tclass;
    v->dst_adapter = env.cfg.port_map[port].adapter;
    v->dst_lane = env.cfg.port_map[port].lane;
    v->idle_since = env.now;
    a->voq[index] = v;
  }
  return v;
}

static int32_t voq_balance(const voq_t *v) {
  return signed24(v->granted_bytes - v->dequeued_bytes - v->aged_bytes);
}

static int voq_needy(const voq_t *v) { return total_ahead(total_add(v->queued_bytes, v->aged_bytes), v->granted_bytes); }

static int voq_head_covered(const voq_t *v) {
  if (!v->head) return 1;
  return !total_ahead(total_add(v->dequeued_cells, (uint32_t)cells_of(v->head->length)), v->granted_cells);
}

/* A packet toward dst is queued, none is being sent, and no queue toward dst has credit for its head */
int adapter_starved(const adapter_t *a, int dst) {
  int holds = 0;
  if (a->current) return 0;
  for (int i = 0; i < a->active_count; i++) {
    const voq_t *v = a->active[i];
    if (!v->head || v->dst_adapter != dst) continue;
    if (voq_balance(v) > 0 && voq_head_covered(v)) return 0;
    holds = 1;
  }
  return holds;
}

/* Queue one message toward an adapter */
static void post_message(adapter_t *a, int dst, const message_t *m) {
  if (a->pending_count[dst] == 32) return;
  if (a->pending_count[dst] == 0) a->pending_since[dst] = env.now;
  a->pending_total++;
  a->pending[dst][a->pending_count[dst]++] = *m;
}

void adapter_post_message(adapter_t *a, int dst, const message_t *m) { post_message(a, dst, m); }

static void send_status(adapter_t *a, voq_t *v) {
  message_t m = {0};
  m.type = MSG_STATUS;
  m.port = (unsigned)v->port;
  m.tclass = (unsigned)v->tclass;
  m.total[0] = v->queued_bytes;
  m.total[1] = v->queued_cells;
  m.total[2] = v->sent_bytes;
  m.total[3] = v->aged_bytes;
  m.reserved = (unsigned)v->dst_lane;
  post_message(a, v->dst_adapter, &m);
  v->status_queued = v->queued_bytes;
  v->status_time = env.now;
}

static void send_grant(adapter_t *a, flow_t *f) {
  message_t m = {0};
  m.type = MSG_GRANT;
  m.port = (unsigned)f->port;
  m.tclass = (unsigned)f->tclass;
  m.total[0] = f->granted_bytes;
  m.total[1] = f->echo_cells;
  post_message(a, f->src, &m);
  f->grant_time = env.now;
}

/* Append a packet from this adapter's host */
void adapter_enqueue(adapter_t *a, packet_t *p) {
  if (p->mc) {
    p->next = NULL;
    if (a->mc_tail[p->tclass])
      a->mc_tail[p->tclass]->next = p;
    else
      a->mc_head[p->tclass] = p;
    a->mc_tail[p->tclass] = p;
    return;
  }
  voq_t *v = voq_get(a, p->dst_port, p->tclass);
  int was_needy = voq_needy(v);
  p->next = NULL;
  if (v->tail)
    v->tail->next = p;
  else
    v->head = p;
  v->tail = p;
  v->packets++;
  v->queued_bytes = total_add(v->queued_bytes, (uint32_t)p->length);
  v->queued_cells = total_add(v->queued_cells, (uint32_t)cells_of(p->length));
  if (!v->listed) {
    v->listed = 1;
    a->active[a->active_count++] = v;
  }
  int needy = voq_needy(v);
  if (needy && !was_needy)
    send_status(a, v);
  else if (needy && total_sub(v->queued_bytes, v->status_queued) >= (uint32_t)env.cfg.status_step)
    send_status(a, v);
  else if (voq_balance(v) > 0)
    send_status(a, v);
}

/* A link may carry a cell toward dst */
int adapter_link_usable(int adapter, int link, int dst) {
  int p = link / 2;
  if (env.plane[p].disabled || ((env.unreachable[adapter / 32] >> (adapter % 32)) & 1)) return 0;
  return plane_link_up(p, adapter, link % 2) && plane_reaches(p, dst);
}

/* A link whose plane reaches every adapter of a multicast set */
static int link_usable_set(int adapter, int link, const uint32_t *set) {
  int p = link / 2;
  if (env.plane[p].disabled || !plane_link_up(p, adapter, link % 2)) return 0;
  for (int d = 0; d < env.cfg.adapters; d++)
    if (((set[d / 32] >> (d % 32)) & 1) && !plane_reaches(p, d)) return 0;
  return 1;
}

static int pick_link(adapter_t *a, int dst, int data) {
  for (int k = 0; k < NUM_LINKS; k++) {
    int l = (a->link_rr + k) % NUM_LINKS;
    if (a->link_busy[l] > env.now) continue;
    if (dst < 0 ? !link_usable_set(a->id, l, a->current_set) : !adapter_link_usable(a->id, l, dst)) continue;
    if (dst < 0 && a->force_cells > 0 && l / 2 != (a->current_cell == 0 ? a->force_plane : 0)) continue;
    if (data && plane_input_xoff(l / 2, a->id, l % 2)) continue;
    a->link_rr = (l + 1) % NUM_LINKS;
    return l;
  }
  return -1;
}

static void launch(adapter_t *a, cell_t *c, int l) {
  c->born = env.now;
  if (env.restart_on) {
    int d = (int)c->h.dst_adapter;
    unsigned held = (c->h.type == CELL_UNICAST || c->h.type == CELL_CONTROL) && a->has_record[d] ? a->recorded[d] : 0;
    c->h.reserved = (a->number << 8) | held;
  }
  if (env.model_device && a->id == env.cfg.dut_id && (c->h.type == CELL_UNICAST || c->h.type == CELL_MULTICAST))
    env.cell_bytes[c->h.type == CELL_MULTICAST] += c->h.length;
  uint64_t busy = 2 + (uint64_t)c->beats;
  if (env.model_device && a->id == env.cfg.dut_id && env.test->link_ready > 0)
    busy = (uint64_t)((double)busy / env.test->link_ready + 0.5);
  a->link_busy[l] = env.now + busy;
  plane_accept(l / 2, a->id, l % 2, c);
  c->ready = env.now + 2 + (uint64_t)c->beats;
}

/* Pack pending messages into control cells */
static void send_control(adapter_t *a) {
  if (!a->pending_total) return;
  for (int dst = 0; dst < env.cfg.adapters; dst++) {
    int n = a->pending_count[dst];
    if (!n || !adapter_open(a, dst)) continue;
    if (n < MAX_MESSAGES && env.now < a->pending_since[dst] + CONTROL_WAIT) continue;
    int l = pick_link(a, dst, 0);
    if (l < 0) return;
    if (n > MAX_MESSAGES) n = MAX_MESSAGES;
    cell_t *c = cell_alloc();
    c->h.type = CELL_CONTROL;
    c->h.src_adapter = (unsigned)a->id;
    c->h.dst_adapter = (unsigned)dst;
    c->h.length = 16u * (unsigned)n;
    c->beats = n;
    for (int i = 0; i < n; i++) beat_to_bytes(message_pack(&a->pending[dst][i]), c->payload + 16 * i);
    memmove(a->pending[dst], a->pending[dst] + n, (a->pending_count[dst] - n) * sizeof(message_t));
    a->pending_count[dst] -= n;
    a->pending_total -= n;
    a->pending_since[dst] = env.now;
    launch(a, c, l);
  }
}

/* Find the next eligible unicast queue and multicast class */
static int find_unicast(adapter_t *a) {
  for (int k = 0; k < a->active_count; k++) {
    int i = (a->rr + k) % a->active_count;
    voq_t *v = a->active[i];
    if (v->head && voq_balance(v) > 0 && voq_head_covered(v) && adapter_open(a, v->dst_adapter)) return i;
  }
  return -1;
}

/* Lossless multicast needs a permit while permits are enabled */
static int permit_needed(int tclass) { return env.permit_on && ((env.cfg.lossless >> tclass) & 1); }

/* A multicast packet waits until every member of its group is open */
static int members_open(const adapter_t *a, int group) {
  if (!env.restart_on) return 1;
  for (int d = 0; d < env.cfg.adapters; d++)
    if (group_member(&env.cfg.group[group], d) && !adapter_open(a, d)) return 0;
  return 1;
}

static int find_multicast(adapter_t *a) {
  for (int k = 0; k < MAX_CLASSES; k++) {
    int c = (a->mc_rr + k) % MAX_CLASSES;
    if (permit_needed(c) && !permit_usable(a, c)) continue;
    if (a->mc_head[c] && env.now >= a->mc_stop_until[c] && members_open(a, a->mc_head[c]->group)) return c;
  }
  return -1;
}

int port_blocked(int port) { return (int)((env.blocked_ports[port / 32] >> (port % 32)) & 1); }

static int mc_pause_expiry(void) { return env.test->mc_pause_expiry ? env.test->mc_pause_expiry : 0x1000; }

static int mc_pause_refresh(void) { return env.test->mc_pause_refresh ? env.test->mc_pause_refresh : 0x400; }

/* Send a multicast pause cell on every link, ahead of other cells */
void adapter_send_mc_pause(adapter_t *a, unsigned classes) {
  message_t m = {0};
  m.type = MSG_MC_PAUSE;
  m.total[0] = classes & 0xff;
  for (int l = 0; l < NUM_LINKS; l++) {
    if (!plane_link_up(l / 2, a->id, l % 2) || env.plane[l / 2].disabled) continue;
    cell_t *c = cell_alloc();
    c->h.type = CELL_MC_CONTROL;
    c->h.src_adapter = (unsigned)a->id;
    c->h.mc_group = 4095;
    c->h.length = 16;
    c->beats = 1;
    beat_to_bytes(message_pack(&m), c->payload);
    c->born = env.now;
    plane_accept(l / 2, a->id, l % 2, c);
  }
  a->mc_pause_cells++;
}

/* Split packet starts between unicast and multicast in the ratio of their weights */
static void start_packet(adapter_t *a) {
  double weight[2] = {env.cfg.uc_weight > 0 ? env.cfg.uc_weight : 1, env.cfg.mc_weight > 0 ? env.cfg.mc_weight : 1};
  int u = find_unicast(a);
  int m = find_multicast(a);
  if (u < 0 && m < 0) return;
  int take_mc = m >= 0 && (u < 0 || a->served[1] / weight[1] < a->served[0] / weight[0]);
  packet_t *p;
  if (take_mc) {
    p = a->mc_head[m];
    a->mc_head[m] = p->next;
    if (!a->mc_head[m]) a->mc_tail[m] = NULL;
    a->mc_rr = (m + 1) % MAX_CLASSES;
    a->mc_started[m] = env.now;
    if (permit_needed(m)) permit_take(a, m);
    a->current_voq = NULL;
    memcpy(a->current_set, env.cfg.group[p->group].adapters, sizeof a->current_set);
  } else {
    voq_t *v = a->active[u];
    p = v->head;
    v->head = p->next;
    if (!v->head) v->tail = NULL;
    v->packets--;
    v->dequeued_bytes = total_add(v->dequeued_bytes, (uint32_t)p->length);
    v->dequeued_cells = total_add(v->dequeued_cells, (uint32_t)cells_of(p->length));
    a->current_voq = v;
    a->rr = (u + 1) % a->active_count;
  }
  p->dispatched = 1;
  a->current = p;
  a->current_mc = take_mc;
  a->current_cell = 0;
  a->served[take_mc] += p->length;

  /* Keep an idle side from saving up service */
  for (int k = 0; k < 2; k++) {
    int idle = k ? m < 0 : u < 0;
    if (idle && a->served[k] / weight[k] < a->served[1 - k] / weight[1 - k])
      a->served[k] = a->served[1 - k] * weight[k] / weight[1 - k];
  }
}

/* Report a lossless multicast packet completed or dropped to its source, once */
static void report_done(adapter_t *a, int src, int tclass, unsigned packet_seq) {
  int k = src * MAX_CLASSES + tclass;
  message_t m;
  if (!permit_needed(tclass) || (a->done_valid[k] && a->done_seq[k] == packet_seq)) return;
  a->done_valid[k] = 1;
  a->done_seq[k] = packet_seq;
  permit_encode(&m, MSG_MC_DONE, tclass, packet_seq, 0, 0);
  post_message(a, src, &m);
}

/* Dispatch one data cell per cycle */
static void dispatch(adapter_t *a) {
  if (!a->current) start_packet(a);
  if (!a->current) return;

  packet_t *p = a->current;
  voq_t *v = a->current_voq;
  int mc = a->current_mc;
  int l = pick_link(a, mc ? -1 : p->dst_adapter, 1);
  if (l < 0) return;
  int offset = a->current_cell * env.cfg.cell_size;
  int length = p->length - offset < env.cfg.cell_size ? p->length - offset : env.cfg.cell_size;
  cell_t *c = cell_alloc();
  unsigned *counter = mc ? &a->mc_seq : &a->seq_to[p->dst_adapter];
  unsigned seq = *counter & SEQ_MASK;
  *counter = (seq + 1) & SEQ_MASK;
  if (a->current_cell == 0) p->packet_seq = seq;
  if (mc && a->current_cell == 0 && permit_needed(p->tclass)) permit_bind(a, p->tclass, seq);
  if (mc && a->force_cells > 0) a->force_cells--;
  c->h.type = mc ? CELL_MULTICAST : CELL_UNICAST;
  c->h.src_adapter = (unsigned)a->id;
  if (mc) {
    c->h.mc_group = (unsigned)p->group;
  } else {
    c->h.dst_adapter = (unsigned)p->dst_adapter;
    c->h.dst_port = (unsigned)p->dst_port;
    c->h.dst_lane = (unsigned)p->dst_lane;
  }
  c->h.tclass = (unsigned)p->tclass;
  c->h.seq = seq;
  c->h.packet_seq = p->packet_seq;
  c->h.cell_index = (unsigned)a->current_cell;
  c->h.first = a->current_cell == 0;
  c->h.last = offset + length == p->length;
  c->h.length = (unsigned)length;
  c->beats = (length + 15) / 16;
  for (int i = 0; i < length; i++) c->payload[i] = packet_byte(p->id, offset + i);
  launch(a, c, l);
  if ((int64_t)(p->id & 0xffffffffffffULL) == env.trace_packet)
    tb_note("trace: packet %lld cell %d seq %u length %u from adapter %d on link %d", (long long)env.trace_packet,
            a->current_cell, seq, c->h.length, a->id, l);
  a->cells_sent++;
  a->current_cell++;
  if (c->h.last && mc) {
    if (permit_needed(p->tclass)) permit_last_cell(a, p->tclass, p->packet_seq);
    a->current = NULL;
  } else if (c->h.last) {
    v->sent_bytes = total_add(v->sent_bytes, (uint32_t)p->length);
    a->current = NULL;
    a->current_voq = NULL;
    if (!v->head) v->idle_since = env.now;
    if (voq_balance(v) <= 0) send_status(a, v);
  }
}

/* Grant credit at port rate to active flows */
static void grant_step(adapter_t *a) {
  double per_lane = 400e9 / 8.0 / 8.0 / 533e6 * 1.25 * (env.test->grant_scale > 0 ? env.test->grant_scale : 1.0);
  for (int lane = 0; lane < NUM_LANES; lane++) {
    if (!a->grant_count[lane]) continue;
    int lanes = port_lane_count(env.cfg.breakout[a->id], lane);
    double burst = 2.0 * env.cfg.credit_size;
    a->grant_tokens[lane] += per_lane * lanes;
    if (a->grant_tokens[lane] > burst) a->grant_tokens[lane] = burst;
    if (a->grant_tokens[lane] < env.cfg.credit_size) continue;
    for (int k = 0; k < a->grant_count[lane]; k++) {
      int i = (a->grant_rr[lane] + k) % a->grant_count[lane];
      flow_t *f = a->grant_list[lane][i];
      if (port_blocked(f->port) || !adapter_open(a, f->src)) continue;
      if (!total_ahead(total_add(f->queued_bytes, f->aged_bytes), f->granted_bytes)) continue;
      f->granted_bytes = total_add(f->granted_bytes, (uint32_t)env.cfg.credit_size);
      f->echo_cells = f->queued_cells;
      send_grant(a, f);
      a->grant_tokens[lane] -= env.cfg.credit_size;
      a->grant_rr[lane] = (i + 1) % a->grant_count[lane];
      break;
    }
  }
}

static flow_t *flow_get(adapter_t *a, int src, int lane, int tclass) {
  int index = (src * NUM_LANES + lane) * MAX_CLASSES + tclass;
  flow_t *f = a->flow[index];
  if (!f) {
    f = calloc(1, sizeof(flow_t));
    f->src = src;
    f->lane = lane;
    f->tclass = tclass;
    a->flow[index] = f;
  }
  return f;
}

static void take_total(uint32_t *stored, uint32_t value, int *advanced) {
  if (total_ahead(value, *stored)) {
    *stored = value;
    *advanced = 1;
  }
}

/* Apply one received message */
static void receive_restart(adapter_t *a, int src, const message_t *m);

static void receive_message(adapter_t *a, int src, const message_t *m) {
  if (m->type == MSG_RESTART && env.restart_on) {
    receive_restart(a, src, m);
  } else if (m->type >= MSG_PERMIT_ASK && m->type <= MSG_PERMIT_FREE) {
    receive_permit(a, src, m);
  } else if (m->type == MSG_GRANT) {
    voq_t *v = voq_get(a, (int)m->port, (int)m->tclass);
    int advanced = 0;
    if (v->dst_adapter != src)
      tb_error("adapter %d: grant from adapter %d for port %u, which belongs to adapter %d", a->id, src, m->port,
               v->dst_adapter);
    take_total(&v->granted_bytes, m->total[0], &advanced);
    take_total(&v->granted_cells, m->total[1], &advanced);
    if (advanced) {
      int32_t balance = voq_balance(v);
      if (balance > env.cfg.balance_limit) {
        v->aged_bytes = total_add(v->aged_bytes, (uint32_t)(balance - env.cfg.balance_limit));
        send_status(a, v);
      }
    } else if (voq_balance(v) <= 0 && a->current_voq != v) {
      send_status(a, v);
    }
  } else if (m->type == MSG_STATUS) {
    int lane = (int)(m->reserved & 7);
    port_entry_t *e = &env.cfg.port_map[m->port];
    if ((e->valid && (e->adapter != a->id || e->lane != lane)) || (m->reserved >> 3) != 0)
      tb_error("adapter %d: flow status from %d for port %u names lane %d, port map says adapter %d lane %d", a->id,
               src, m->port, lane, e->adapter, e->lane);
    flow_t *f = flow_get(a, src, lane, (int)m->tclass);
    int advanced = 0;
    f->port = (int)m->port;
    take_total(&f->queued_bytes, m->total[0], &advanced);
    take_total(&f->queued_cells, m->total[1], &advanced);
    take_total(&f->sent_bytes, m->total[2], &advanced);
    take_total(&f->aged_bytes, m->total[3], &advanced);
    if (total_ahead(f->granted_bytes, total_add(f->sent_bytes, f->aged_bytes))) {
      f->echo_cells = f->queued_cells;
      send_grant(a, f);
    }
    if (!f->listed) {
      f->listed = 1;
      a->grant_list[lane][a->grant_count[lane]++] = f;
    }
  }
}

/* Hand a packet of released cells to the host of this adapter */
static void reassemble(adapter_t *a, cell_t *c) {
  int src = (int)c->h.src_adapter;
  int mc = c->h.type == CELL_MULTICAST;
  reassembly_t **slot = mc ? &a->mc_reassembly[src * MAX_CLASSES + (int)c->h.tclass]
                           : &a->reassembly[(src * NUM_LANES + (int)c->h.dst_lane) * MAX_CLASSES + (int)c->h.tclass];
  reassembly_t *r = *slot;
  if (!r) r = *slot = calloc(1, sizeof(reassembly_t));
  if (c->h.first) {
    if (r->active) a->packet_drops++;
    if (r->active && mc) report_done(a, src, (int)c->h.tclass, r->packet_seq);
    r->active = 1;
    r->packet_seq = c->h.packet_seq;
    r->next_index = 0;
    r->length = 0;
  }
  if (!r->active || c->h.packet_seq != r->packet_seq || c->h.cell_index != r->next_index ||
      r->length + (int)c->h.length > MAX_PACKET) {
    if (r->active) a->packet_drops++;
    if (mc && r->active) report_done(a, src, (int)c->h.tclass, r->packet_seq);
    if (mc) report_done(a, src, (int)c->h.tclass, c->h.packet_seq);
    r->active = 0;
    cell_free(c);
    return;
  }
  memcpy(r->data + r->length, c->payload, c->h.length);
  r->length += (int)c->h.length;
  r->next_index++;
  if (c->h.last && mc) {
    r->active = 0;
    report_done(a, src, (int)c->h.tclass, r->packet_seq);
    int lanes = group_lanes((int)c->h.mc_group, a->id);
    int closed = env.cfg.group[c->h.mc_group].lanes[a->id] & ~group_lanes(-1, a->id);
    for (int lane = 0; lane < NUM_LANES; lane++) {
      if ((lanes >> lane) & 1) sb_deliver(a->id, lane, (int)c->h.tclass, src, 1, r->data, r->length);
      if ((closed >> lane) & 1) a->eps_drops++;
    }
  } else if (c->h.last) {
    r->active = 0;

    /* Drop a packet toward a lane that is not the first lane of an enabled port, when this model stands in for the
       device. Tests clear a peer's lane enable only to stop offering traffic to it, so a peer delivers what arrives */
    if (a->id != env.cfg.dut_id || ((group_lanes(-1, a->id) >> c->h.dst_lane) & 1))
      sb_deliver(a->id, (int)c->h.dst_lane, (int)c->h.tclass, src, 0, r->data, r->length);
    else
      a->eps_drops++;
  }
  cell_free(c);
}

static void release_cell(adapter_t *a, reorder_t *r, unsigned seq) {
  cell_t *c = r->slot[seq % WINDOW];
  r->slot[seq % WINDOW] = NULL;
  r->waiting--;
  r->release = (seq + 1) & SEQ_MASK;
  reassemble(a, c);
}

/* Release cells in sequence, skipping gaps older than the skew timeout */
static void reorder_release(adapter_t *a, reorder_t *r, int forced_to_valid, unsigned target) {
  while (r->waiting) {
    if (r->slot[r->release % WINDOW]) {
      release_cell(a, r, r->release);
      continue;
    }
    int found = -1;
    for (int d = 1; d < WINDOW; d++) {
      unsigned s = (r->release + (unsigned)d) & SEQ_MASK;
      if (r->slot[s % WINDOW]) {
        found = (int)s;
        break;
      }
    }
    if (found < 0) break;
    unsigned s = (unsigned)found;
    int below_target = forced_to_valid && ((target - s) & SEQ_MASK) < 0x8000 && s != target;
    if (!below_target && r->stamp[s % WINDOW] + (uint64_t)env.cfg.skew_timeout > env.now) break;
    a->skipped += (s - r->release) & SEQ_MASK;
    release_cell(a, r, s);
  }
  if (forced_to_valid && ((target - r->release) & SEQ_MASK) < 0x8000) r->release = target;
}

static void reorder_arrive(adapter_t *a, cell_t *c) {
  int src = (int)c->h.src_adapter;
  int mc = c->h.type == CELL_MULTICAST;
  reorder_t **slot = mc ? &a->mc_reorder[src] : &a->reorder[src];
  reorder_t *r = *slot;
  unsigned s = c->h.seq;
  if (!r) r = *slot = calloc(1, sizeof(reorder_t));

  /* Rebase a multicast context that has been idle long enough for its numbers to alias */
  if (mc && r->synced && env.now >= a->mc_last[src] + MC_IDLE_REBASE) {
    if (r->waiting) reorder_release(a, r, 1, (r->release + WINDOW) & SEQ_MASK);
    r->synced = 0;
  }
  if (mc) a->mc_last[src] = env.now;
  if (!r->synced) {
    r->synced = 1;
    r->release = (s - (WINDOW - 1)) & SEQ_MASK;
  }
  unsigned d = (s - r->release) & SEQ_MASK;
  if (d >= 0x8000) {
    if (mc)
      a->mc_late_cells++;
    else
      a->late_cells++;
    cell_free(c);
    return;
  }
  if (d >= (unsigned)WINDOW) reorder_release(a, r, 1, (s - (WINDOW - 1)) & SEQ_MASK);
  if (r->slot[s % WINDOW]) {
    tb_error("adapter %d: cell seq %u from adapter %d arrived twice", a->id, s, src);
    cell_free(c);
    return;
  }
  r->slot[s % WINDOW] = c;
  r->stamp[s % WINDOW] = env.now;
  r->waiting++;
  reorder_release(a, r, 0, 0);
}

/* Restart handshake */
int adapter_open(const adapter_t *a, int peer) { return !env.restart_on || a->complete[peer]; }

int restart_number_new(unsigned number, int has_record, unsigned recorded) {
  unsigned d = (number - recorded) & 0xff;
  return !has_record || (d >= 1 && d <= 128);
}

static int restart_refresh(void) { return env.restart_refresh > 0 ? env.restart_refresh : 0x1000; }

static void send_restart(adapter_t *a, int dst, int answer) {
  message_t m = {0};
  int l = pick_link(a, dst, 0);
  if (l < 0) return;
  m.type = MSG_RESTART;
  m.total[0] = (a->number << 16) | (a->has_record[dst] ? (a->recorded[dst] << 8) | 0x80 : 0) | (answer ? 0x40 : 0);
  cell_t *c = cell_alloc();
  c->h.type = CELL_CONTROL;
  c->h.src_adapter = (unsigned)a->id;
  c->h.dst_adapter = (unsigned)dst;
  c->h.length = 16;
  c->beats = 1;
  beat_to_bytes(message_pack(&m), c->payload);
  launch(a, c, l);
}

/* Reset everything held for a peer that has restarted */
void adapter_restart_peer(adapter_t *a, int peer) {
  int lost = sb_lose_dispatched(a->id, peer);
  adapter_forget(a, peer);
  a->seq_to[peer] = 0;
  a->complete[peer] = 0;
  permit_peer_reset(a, peer);
  if (lost) tb_note("adapter %d: adapter %d restarted with number %u, %d packets in flight toward it are lost", a->id,
                    peer, a->recorded[peer], lost);
}

static void receive_restart(adapter_t *a, int src, const message_t *m) {
  unsigned number = (m->total[0] >> 16) & 0xff;
  unsigned held = (m->total[0] >> 8) & 0xff;
  int held_valid = (m->total[0] >> 7) & 1;
  int answer = (m->total[0] >> 6) & 1;
  if (!restart_number_new(number, a->has_record[src], a->recorded[src])) {
    if (number != a->recorded[src]) {
      a->restarts_stale++;
      return;
    }
  } else {
    a->recorded[src] = number;
    a->has_record[src] = 1;
    a->restarts_new++;
    adapter_restart_peer(a, src);
  }
  if (held_valid && held == a->number) a->complete[src] = 1;
  if (!answer) send_restart(a, src, 1);
}

/* A cell of another epoch is dropped before reorder and credit accounting */
static int epoch_matches(const adapter_t *a, const cell_t *c) {
  int src = (int)c->h.src_adapter;
  unsigned sender = c->h.reserved >> 8;
  unsigned receiver = c->h.reserved & 0xff;
  if (!a->has_record[src] || sender != a->recorded[src]) return 0;
  return c->h.type == CELL_MULTICAST || receiver == a->number;
}

/* Take one cell from a plane */
void adapter_receive(adapter_t *a, cell_t *c, int link) {
  (void)link;
  a->cells_received++;
  if (env.restart_on && (c->h.type == CELL_CONTROL || c->h.type == CELL_UNICAST || c->h.type == CELL_MULTICAST) &&
      !epoch_matches(a, c)) {
    if (c->h.type == CELL_CONTROL) {
      for (int i = 0; i < c->beats; i++) {
        message_t m;
        message_unpack(bytes_to_beat(c->payload + 16 * i), &m);
        if (m.type == MSG_RESTART)
          receive_restart(a, (int)c->h.src_adapter, &m);
        else
          a->epoch_messages++;
      }
    } else {
      a->epoch_cells++;
      if (c->h.type == CELL_UNICAST) sb_allow_loss(c->h.src_adapter, a->id, c->h.dst_lane, c->h.tclass);
      if (c->h.type == CELL_MULTICAST) sb_allow_loss_mc((int)c->h.src_adapter, a->id, (int)c->h.mc_group, (int)c->h.tclass);
    }
    cell_free(c);
    return;
  }
  if (c->h.type == CELL_MC_CONTROL) {
    message_t m;
    message_unpack(bytes_to_beat(c->payload), &m);
    for (int k = 0; k < MAX_CLASSES && m.type == MSG_MC_PAUSE && mc_pause_expiry(); k++)
      if ((m.total[0] >> k) & 1) {
        if (!a->mc_stop_seen[k]) a->mc_stop_seen[k] = env.now;
        a->mc_stop_until[k] = env.now + (uint64_t)mc_pause_expiry();
      }
    cell_free(c);
    return;
  }
  if (c->h.type == CELL_CONTROL) {
    for (int i = 0; i < c->beats; i++) {
      message_t m;
      message_unpack(bytes_to_beat(c->payload + 16 * i), &m);
      receive_message(a, (int)c->h.src_adapter, &m);
    }
    cell_free(c);
    return;
  }
  if (c->h.type == CELL_MULTICAST) {
    if (c->h.first && (c->h.cell_index != 0 || c->h.packet_seq != c->h.seq))
      tb_error("adapter %d: first multicast cell from %u has index %u, packet_seq %u, seq %u", a->id,
               c->h.src_adapter, c->h.cell_index, c->h.packet_seq, c->h.seq);
    reorder_arrive(a, c);
    return;
  }
  if (c->h.type != CELL_UNICAST || c->h.dst_adapter != (unsigned)a->id) {
    tb_error("adapter %d: plane delivered a cell of type %u for adapter %u", a->id, c->h.type, c->h.dst_adapter);
    cell_free(c);
    return;
  }
  if (c->h.first && (c->h.cell_index != 0 || c->h.packet_seq != c->h.seq))
    tb_error("adapter %d: first cell from %u has index %u, packet_seq %u, seq %u", a->id, c->h.src_adapter,
             c->h.cell_index, c->h.packet_seq, c->h.seq);
  reorder_arrive(a, c);
}

/* Visit queues and flows for refresh, aging, polls and timeouts */
static void walk(adapter_t *a) {
  for (int i = 0; i < a->active_count; i++) {
    voq_t *v = a->active[i];
    int32_t balance = voq_balance(v);
    int waits_echo = balance > 0 && !voq_head_covered(v);
    if (!v->head && a->current_voq != v && balance > 0 && env.now >= v->idle_since + (uint64_t)env.cfg.aging_time) {
      v->aged_bytes = total_add(v->aged_bytes, (uint32_t)balance);
      send_status(a, v);
    } else if ((voq_needy(v) || waits_echo) && env.now >= v->status_time + (uint64_t)env.cfg.refresh_time) {
      send_status(a, v);
    }
  }
  for (int lane = 0; lane < NUM_LANES; lane++)
    for (int i = 0; i < a->grant_count[lane]; i++) {
      flow_t *f = a->grant_list[lane][i];
      if (total_ahead(f->granted_bytes, total_add(f->sent_bytes, f->aged_bytes)) &&
          env.now >= f->grant_time + (uint64_t)env.cfg.refresh_time)
        send_grant(a, f);
    }
}

void adapter_step(adapter_t *a) {
  if (env.restart_on && env.restart_live && env.now >= a->restart_next) {
    a->restart_next = env.now + (uint64_t)restart_refresh();
    for (int d = 0; d < env.cfg.adapters; d++)
      if (!a->complete[d]) send_restart(a, d, 0);
  }
  if (a->mc_congested && env.now >= a->mc_pause_next) {
    adapter_send_mc_pause(a, a->mc_congested);
    a->mc_pause_next = env.now + (uint64_t)mc_pause_refresh();
  }
  if (env.permit_on) permit_step(a);
  send_control(a);
  dispatch(a);
  grant_step(a);
  if ((env.now + (uint64_t)a->id) % RELEASE_CHECK == 0)
    for (int s = 0; s < env.cfg.adapters; s++) {
      if (a->reorder[s] && a->reorder[s]->waiting) reorder_release(a, a->reorder[s], 0, 0);
      if (a->mc_reorder[s] && a->mc_reorder[s]->waiting) reorder_release(a, a->mc_reorder[s], 0, 0);
    }
  if (env.now >= a->next_walk) {
    a->next_walk = env.now + WALK_INTERVAL;
    walk(a);
  }
}

/* Drop every piece of state held for one peer, as a restart does */
void adapter_forget(adapter_t *a, int peer) {
  a->seq_to[peer] = (unsigned)env.test->seq_start & SEQ_MASK;
  a->pending_total -= a->pending_count[peer];
  a->pending_count[peer] = 0;
  if (a->current && a->current->dst_adapter == peer) {
    a->current = NULL;
    a->current_voq = NULL;
  }
  for (int i = 0; i < a->active_count; i++) {
    voq_t *v = a->active[i];
    if (v->dst_adapter != peer) continue;
    uint32_t bytes = 0, cells = 0;
    for (packet_t *p = v->head; p; p = p->next) {
      bytes += (uint32_t)p->length;
      cells += (uint32_t)cells_of(p->length);
    }
    v->queued_bytes = bytes & TOTAL_MASK;
    v->queued_cells = cells & TOTAL_MASK;
    v->dequeued_bytes = v->dequeued_cells = v->sent_bytes = v->aged_bytes = 0;
    v->granted_bytes = v->granted_cells = 0;
    v->status_queued = 0;
    v->status_time = 0;
  }
  for (int lane = 0; lane < NUM_LANES; lane++) {
    int keep = 0;
    for (int i = 0; i < a->grant_count[lane]; i++) {
      flow_t *f = a->grant_list[lane][i];
      if (f->src == peer) {
        memset(&f->queued_bytes, 0, sizeof(flow_t) - offsetof(flow_t, queued_bytes));
      } else {
        a->grant_list[lane][keep++] = f;
      }
    }
    a->grant_count[lane] = keep;
  }
  if (a->reorder[peer]) {
    for (int k = 0; k < WINDOW; k++)
      if (a->reorder[peer]->slot[k]) cell_free(a->reorder[peer]->slot[k]);
    memset(a->reorder[peer], 0, sizeof(reorder_t));
  }
  for (int k = 0; k < NUM_LANES * MAX_CLASSES; k++)
    if (a->reassembly[peer * NUM_LANES * MAX_CLASSES + k]) a->reassembly[peer * NUM_LANES * MAX_CLASSES + k]->active = 0;
  if (a->mc_reorder[peer]) {
    for (int k = 0; k < WINDOW; k++)
      if (a->mc_reorder[peer]->slot[k]) cell_free(a->mc_reorder[peer]->slot[k]);
    memset(a->mc_reorder[peer], 0, sizeof(reorder_t));
  }
  for (int k = 0; k < MAX_CLASSES; k++)
    if (a->mc_reassembly[peer * MAX_CLASSES + k]) a->mc_reassembly[peer * MAX_CLASSES + k]->active = 0;
}

/* Grant more than a flow needs, as an egress that overshoots would */
void adapter_grant_extra(adapter_t *a, flow_t *f, uint32_t bytes) {
  f->granted_bytes = total_add(f->granted_bytes, bytes);
  f->echo_cells = f->queued_cells;
  send_grant(a, f);
}
