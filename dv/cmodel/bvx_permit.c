/* Lossless multicast permits */
#include <string.h>

#include "bvx_env.h"

enum {
  TICK_CYCLES = 256,
  ASK_PERIOD = 65536,
  GENERATIONS = 16,
  POOL_MAX = 16,
  POOL_SLOT_LIMIT = 4096,
  SOURCE_SLOTS = PERMITS_PER_SOURCE + 1,
  MCP_SOURCE_TIMES_RESET = 0x01804040,
  MCP_HOME_LEASE_RESET = 0x240,
  LINK_MARGIN = 512
};

/* Source permit states */
enum { SLOT_EMPTY = 0, SLOT_UNBOUND, SLOT_STARTED, SLOT_BOUND };

typedef struct {
  int state;
  unsigned number;
  unsigned generation;
  uint64_t given;
  uint64_t unbound_end;
  uint64_t send_end;
  uint64_t lease_end;
  int left;
  uint64_t left_at;
  unsigned packet_seq;
  uint32_t members[4];
  int extra;
} source_slot_t;

typedef struct {
  int out;
  int holder;
  unsigned generation;
  uint64_t given;
  uint64_t lease_end;
} home_slot_t;

/* Message loss in the planes, per permit message type */
typedef struct {
  int count;
  double rate;
  int from;
  int to;
  uint64_t dropped;
} permit_drop_t;

permit_times_t permit_times = {0x40, 0x40, 0x180, MCP_HOME_LEASE_RESET};
permit_tally_t permit_tally;

static permit_drop_t drops[4];
static source_slot_t source_slots[MAX_ADAPTERS][MAX_CLASSES][SOURCE_SLOTS];
static home_slot_t home_slots[MAX_CLASSES][POOL_MAX];
static uint64_t ask_sent_last[MAX_ADAPTERS][MAX_CLASSES];

/* Device followed at its links */
static source_slot_t dut_slots[MAX_CLASSES][SOURCE_SLOTS];
static home_slot_t dut_home[MAX_CLASSES][POOL_MAX];
static int dut_asking[MAX_CLASSES];
static uint64_t dut_ask_last[MAX_CLASSES];
static uint64_t dut_reset_end;
static int dut_early_valid[MAX_CLASSES];
static unsigned dut_early_seq[MAX_CLASSES];
static uint64_t dut_early_at[MAX_CLASSES];
static uint64_t dut_peer_reset_at[MAX_ADAPTERS];

static int lossless_class(int c) { return ((env.cfg.lossless >> c) & 1) && c < env.cfg.num_classes; }

static int in_set(const uint32_t *set, int a) { return (int)((set[a / 32] >> (a % 32)) & 1); }

static int set_empty(const uint32_t *set) { return !(set[0] | set[1] | set[2] | set[3]); }

/* Permit fields, laid over the message beat at [104:101] and [100:97] */
void permit_encode(message_t *m, unsigned type, int tclass, unsigned packet_seq, unsigned number, unsigned generation) {
  permit_message(m, type, (unsigned)tclass, packet_seq);
  beat_t b = message_pack(m);
  b.hi |= ((uint64_t)(number & 15) << 37) | ((uint64_t)(generation & 15) << 33);
  message_unpack(b, m);
}

int permit_decode(const message_t *m, unsigned *tclass, unsigned *packet_seq, unsigned *number, unsigned *generation) {
  beat_t b = message_pack(m);
  *tclass = (unsigned)((b.hi >> 57) & 7);
  *packet_seq = (unsigned)((b.hi >> 41) & 0xffff);
  *number = (unsigned)((b.hi >> 37) & 15);
  *generation = (unsigned)((b.hi >> 33) & 15);
  int numbered = m->type == MSG_PERMIT_GIVE || m->type == MSG_PERMIT_FREE;
  if (b.lo || (b.hi & 0x1ffffffffull)) return 0;
  if (!numbered && (*number || *generation)) return 0;
  return m->type == MSG_MC_DONE || !*packet_seq;
}

/* Slots of one maximum packet, and whether the pool fits half the egress buffer */
int permit_pool_slots(int pool) {
  int classes = 0;
  for (int c = 0; c < MAX_CLASSES; c++) classes += (int)((env.cfg.lossless >> c) & 1);
  int packet = (env.cfg.max_packet + env.cfg.cell_size - 1) / env.cfg.cell_size;
  return pool * classes * packet;
}

/* End of a time of n ticks started in cycle t, at the (n + 1)-th tick of the adapter after t */
static uint64_t tick_end(int adapter, uint64_t t, int ticks) {
  if (!ticks) return UINT64_MAX;
  uint64_t phase = (uint64_t)adapter * 37u;
  uint64_t first = ((t + phase) / TICK_CYCLES + 1) * TICK_CYCLES - phase;
  return first + (uint64_t)TICK_CYCLES * (uint64_t)ticks;
}

/* Earliest and latest end of a time that the device started near cycle t, as seen at its links. The margin covers
   the cycles between a permit event inside the device and its message or cell on a link. */
static uint64_t device_end_low(uint64_t t, int ticks) {
  return ticks ? t + (uint64_t)TICK_CYCLES * (uint64_t)ticks + 1 - LINK_MARGIN : UINT64_MAX;
}

static uint64_t device_end_high(uint64_t t, int ticks) {
  return ticks ? t + (uint64_t)TICK_CYCLES * (uint64_t)(ticks + 1) + LINK_MARGIN : UINT64_MAX;
}

/* Plane loss of permit messages on command */
void permit_drop_set(unsigned type, int count, double rate, int from, int to) {
  permit_drop_t *d = &drops[type - MSG_PERMIT_ASK];
  d->count = count;
  d->rate = rate;
  d->from = from;
  d->to = to;
}

uint64_t permit_dropped(unsigned type) { return drops[type - MSG_PERMIT_ASK].dropped; }

/* Remove chosen permit messages from a control cell, and return 1 when none is left */
int permit_drop_filter(cell_t *c) {
  int kept = 0;
  int from = (int)c->h.src_adapter;
  int to = (int)c->h.dst_adapter;
  if (from == to) return 0;
  for (int b = 0; b < c->beats; b++) {
    message_t m;
    message_unpack(bytes_to_beat(c->payload + 16 * b), &m);
    int drop = 0;
    if (m.type >= MSG_PERMIT_ASK && m.type <= MSG_PERMIT_FREE) {
      permit_drop_t *d = &drops[m.type - MSG_PERMIT_ASK];
      int chosen = (d->from < 0 || d->from == from) && (d->to < 0 || d->to == to);
      if (chosen && d->count > 0) {
        d->count--;
        drop = 1;
      } else if (chosen && d->rate > 0 && rng_chance(&env.rng, d->rate)) {
        drop = 1;
      }
    }
    if (drop) {
      drops[m.type - MSG_PERMIT_ASK].dropped++;
      unsigned tclass, seq, number, generation;
      permit_decode(&m, &tclass, &seq, &number, &generation);
      tb_note("plane drops permit message type %u class %u number %u generation %u sequence %u from adapter %d to %d",
              m.type, tclass, number, generation, seq, from, to);
      continue;
    }
    if (kept != b) memmove(c->payload + 16 * kept, c->payload + 16 * b, 16);
    kept++;
  }
  if (kept == c->beats) return 0;
  memset(c->payload + 16 * kept, 0, (size_t)(16 * (c->beats - kept)));
  c->beats = kept;
  c->h.length = 16u * (unsigned)kept;
  return kept == 0;
}

/* Peer sources and homes */
static void send_permit(adapter_t *a, int dst, unsigned type, int tclass, unsigned packet_seq, unsigned number,
                        unsigned generation) {
  message_t m;
  permit_encode(&m, type, tclass, packet_seq, number, generation);
  adapter_post_message(a, dst, &m);
  if (type == MSG_PERMIT_FREE && dst == env.cfg.dut_id) env.permit_frees[tclass]++;
}

/* Keep the counts that the dispatcher and the end checks read */
static void source_sync(adapter_t *a, int c) {
  int unbound = 0, bound = 0;
  for (int k = 0; k < SOURCE_SLOTS; k++) {
    source_slot_t *s = &source_slots[a->id][c][k];
    if (s->state == SLOT_UNBOUND && env.now < s->unbound_end) unbound++;
    if (s->state == SLOT_STARTED || s->state == SLOT_BOUND) bound++;
  }
  a->permits[c] = unbound;
  a->bound_count[c] = bound;
}

static int source_held(int id, int c) {
  int held = 0;
  for (int k = 0; k < SOURCE_SLOTS; k++) held += source_slots[id][c][k].state != SLOT_EMPTY;
  return held;
}

static void source_free(adapter_t *a, int c, source_slot_t *s, int expired) {
  if (expired) a->permit_expired++;
  send_permit(a, env.permit_home, MSG_PERMIT_FREE, c, 0, s->number, s->generation);
  memset(s, 0, sizeof *s);
  source_sync(a, c);
}

static void home_sync(adapter_t *a, int c) {
  int free_count = 0;
  for (int n = 0; n < env.permit_pool; n++) free_count += !home_slots[c][n].out;
  a->permit_free[c] = free_count;
}

int permit_usable(adapter_t *a, int tclass) {
  if (!env.permit_on || !((env.cfg.lossless >> tclass) & 1)) return 1;
  source_sync(a, tclass);
  return a->permits[tclass] > 0;
}

/* The dispatcher takes the oldest unbound permit for the packet it starts */
void permit_take(adapter_t *a, int tclass) {
  source_slot_t *best = NULL;
  for (int k = 0; k < SOURCE_SLOTS; k++) {
    source_slot_t *s = &source_slots[a->id][tclass][k];
    if (s->state == SLOT_UNBOUND && env.now < s->unbound_end && (!best || s->given < best->given)) best = s;
  }
  if (!best) {
    tb_error("adapter %d: class %d packet started with no unbound permit", a->id, tclass);
    return;
  }
  best->state = SLOT_STARTED;
  source_sync(a, tclass);
}

static source_slot_t *started_slot(adapter_t *a, int tclass) {
  for (int k = 0; k < SOURCE_SLOTS; k++)
    if (source_slots[a->id][tclass][k].state == SLOT_STARTED) return &source_slots[a->id][tclass][k];
  return NULL;
}

/* Bind at the first cell to the adapters of the group that are active */
void permit_bind(adapter_t *a, int tclass, unsigned packet_seq) {
  source_slot_t *s = started_slot(a, tclass);
  if (!s) {
    tb_error("adapter %d: first cell of class %d with no permit taken", a->id, tclass);
    return;
  }
  s->state = SLOT_BOUND;
  s->packet_seq = packet_seq;
  memcpy(s->members, a->current_set, sizeof s->members);
  for (int d = env.cfg.adapters; d < MAX_ADAPTERS; d++) s->members[d / 32] &= ~(1u << (d % 32));
  if (set_empty(s->members)) source_free(a, tclass, s, 0);
}

void permit_last_cell(adapter_t *a, int tclass, unsigned packet_seq) {
  for (int k = 0; k < SOURCE_SLOTS; k++) {
    source_slot_t *s = &source_slots[a->id][tclass][k];
    if (s->state != SLOT_BOUND || s->packet_seq != packet_seq || s->left) continue;
    s->left = 1;
    s->left_at = env.now;
    s->lease_end = tick_end(a->id, env.now, permit_times.lease);
    if (set_empty(s->members)) source_free(a, tclass, s, 0);
    return;
  }
}

/* Drop the rest of a packet whose send limit ended, as members see a packet with missing cells */
static void source_cut(adapter_t *a, int c, source_slot_t *s) {
  packet_t *p = a->current;
  a->permit_cuts++;
  tb_note("adapter %d: send limit of class %d ended before the last cell of packet %u left", a->id, c, s->packet_seq);
  if (p && a->current_mc && p->tclass == c) {
    for (int d = 0; d < env.cfg.adapters; d++)
      if (in_set(a->current_set, d)) sb_allow_loss_mc(a->id, d, p->group, c);
    a->current = NULL;
  }
  if (s->state == SLOT_STARTED) {
    source_free(a, c, s, 0);
    return;
  }
  s->left = 1;
  s->left_at = env.now;
  s->lease_end = tick_end(a->id, env.now, permit_times.lease);
}

static void home_give(adapter_t *a, int c) {
  for (;;) {
    int number = -1;
    for (int n = 0; n < env.permit_pool && number < 0; n++)
      if (!home_slots[c][n].out) number = n;
    if (number < 0) return;
    int src = -1;
    for (int k = 0; k < env.cfg.adapters && src < 0; k++) {
      int s = (a->permit_rr[c] + k) % env.cfg.adapters;
      if (in_set(a->permit_asked[c], s)) src = s;
    }
    if (src < 0) return;
    home_slot_t *h = &home_slots[c][number];
    a->permit_asked[c][src / 32] &= ~(1u << (src % 32));
    a->permit_rr[c] = (src + 1) % env.cfg.adapters;
    h->out = 1;
    h->holder = src;
    h->generation = (h->generation + 1) % GENERATIONS;
    h->given = env.now;
    h->lease_end = tick_end(a->id, env.now, permit_times.home);
    home_sync(a, c);
    send_permit(a, src, MSG_PERMIT_GIVE, c, 0, (unsigned)number, h->generation);
  }
}

/* Run the permit times, give permits and ask for one while a packet waits without one */
void permit_step(adapter_t *a) {
  for (int c = 0; c < MAX_CLASSES; c++) {
    if (!lossless_class(c)) continue;

    /* Take back permits at the end of their home lease */
    if (a->id == env.permit_home) {
      for (int n = 0; n < env.permit_pool; n++) {
        home_slot_t *h = &home_slots[c][n];
        if (!h->out || env.now < h->lease_end) continue;
        h->out = 0;
        a->permit_taken_back++;
        tb_note("adapter %d takes back permit %d of class %d from adapter %d", a->id, n, c, h->holder);
      }
      home_sync(a, c);
      home_give(a, c);
    }

    /* Return permits whose time ran out, and cut a packet past its send limit */
    for (int k = 0; k < SOURCE_SLOTS; k++) {
      source_slot_t *s = &source_slots[a->id][c][k];
      if (s->state == SLOT_UNBOUND && env.now >= s->unbound_end) {
        source_free(a, c, s, 1);
      } else if ((s->state == SLOT_STARTED || s->state == SLOT_BOUND) && !s->left && env.now >= s->unbound_end) {
        if (!s->send_end) s->send_end = tick_end(a->id, s->unbound_end, permit_times.send);
        if (env.now >= s->send_end) source_cut(a, c, s);
      } else if (s->state == SLOT_BOUND && s->left && env.now >= s->lease_end) {
        source_free(a, c, s, 1);
      }
    }
    source_sync(a, c);

    /* Ask, and repeat an ask outstanding over a whole period of the free-running timer */
    if (a->mc_head[c] && !a->permits[c] && !a->permit_asking[c] && source_held(a->id, c) < PERMITS_PER_SOURCE) {
      a->permit_asking[c] = 1;
      a->permit_asked_at[c] = env.now;
      ask_sent_last[a->id][c] = env.now;
      if (env.permit_home == env.cfg.dut_id && (int)(env.permit_gives[c] - env.permit_frees[c]) >= env.permit_pool)
        a->permit_waits++;
      send_permit(a, env.permit_home, MSG_PERMIT_ASK, c, 0, 0, 0);
    } else if (a->permit_asking[c] && (env.now + (uint64_t)a->id * 211u) % ASK_PERIOD == 0 &&
               env.now >= a->permit_asked_at[c] + ASK_PERIOD) {
      a->permit_asks_repeated++;
      ask_sent_last[a->id][c] = env.now;
      tb_note("adapter %d repeats its ask of class %d, outstanding since cycle %llu", a->id, c,
              (unsigned long long)a->permit_asked_at[c]);
      send_permit(a, env.permit_home, MSG_PERMIT_ASK, c, 0, 0, 0);
    }
  }
}

void adapter_permits_enable(adapter_t *a) {
  for (int c = 0; c < MAX_CLASSES; c++) {
    memset(source_slots[a->id][c], 0, sizeof source_slots[a->id][c]);
    a->permit_asking[c] = 0;
    a->permits[c] = 0;
    a->bound_count[c] = 0;
    memset(a->permit_asked[c], 0, sizeof a->permit_asked[c]);
    if (a->id == env.permit_home) {
      for (int n = 0; n < POOL_MAX; n++) home_slots[c][n].out = 0;
      home_sync(a, c);
    } else {
      a->permit_free[c] = 0;
    }
    if (!((env.cfg.lossless >> c) & 1)) a->permit_free[c] = 0;
  }
}

/* Take one permit message at a peer */
void receive_permit(adapter_t *a, int src, const message_t *m) {
  unsigned tclass, packet_seq, number, generation;
  int clean = permit_decode(m, &tclass, &packet_seq, &number, &generation);
  int c = (int)tclass;
  if (!env.permit_on || !clean || !((env.cfg.lossless >> c) & 1)) {
    tb_error("adapter %d: permit message type %u class %u sequence %u number %u generation %u from adapter %d, "
             "permits %s, lossless %02x",
             a->id, m->type, tclass, packet_seq, number, generation, src, env.permit_on ? "on" : "off",
             env.cfg.lossless);
    return;
  }
  if (m->type == MSG_PERMIT_ASK) {
    if (a->id != env.permit_home) {
      tb_error("adapter %d: permit ask from adapter %d, the home is %d", a->id, src, env.permit_home);
      return;
    }
    a->permit_asked[c][src / 32] |= 1u << (src % 32);
  } else if (m->type == MSG_PERMIT_GIVE) {
    if (src != env.permit_home) tb_error("adapter %d: permit of class %d from adapter %d, the home is %d", a->id, c, src,
                                         env.permit_home);
    if (src == env.cfg.dut_id) {
      int held = (int)(++env.permit_gives[c] - env.permit_frees[c]);
      if (held > env.permit_peak[c]) env.permit_peak[c] = held;
    }

    /* Return at once a give with no ask outstanding, or one over the limit */
    if (!a->permit_asking[c] || source_held(a->id, c) >= PERMITS_PER_SOURCE) {
      a->permit_unmatched++;
      tb_note("adapter %d returns permit %u generation %u of class %d, given with no ask outstanding", a->id, number,
              generation, c);
      send_permit(a, env.permit_home, MSG_PERMIT_FREE, c, 0, number, generation);
      return;
    }
    uint64_t waited = env.now - a->permit_asked_at[c];
    if (waited > a->permit_wait_cycles) a->permit_wait_cycles = waited;
    a->permit_asking[c] = 0;
    for (int k = 0; k < SOURCE_SLOTS; k++) {
      source_slot_t *s = &source_slots[a->id][c][k];
      if (s->state != SLOT_EMPTY) continue;
      memset(s, 0, sizeof *s);
      s->state = SLOT_UNBOUND;
      s->number = number;
      s->generation = generation;
      s->given = env.now;
      s->unbound_end = tick_end(a->id, env.now, permit_times.unbound);
      break;
    }
    source_sync(a, c);
  } else if (m->type == MSG_MC_DONE) {
    for (int k = 0; k < SOURCE_SLOTS; k++) {
      source_slot_t *s = &source_slots[a->id][c][k];
      if (s->state != SLOT_BOUND || s->packet_seq != packet_seq || !in_set(s->members, src)) continue;
      s->members[src / 32] &= ~(1u << (src % 32));
      if (s->left && set_empty(s->members)) source_free(a, c, s, 0);
      return;
    }
    a->permit_unmatched++;
  } else {
    if (a->id != env.permit_home) {
      tb_error("adapter %d: permit freed by adapter %d, the home is %d", a->id, src, env.permit_home);
      return;
    }
    home_slot_t *h = number < (unsigned)env.permit_pool ? &home_slots[c][number] : NULL;
    if (!h || !h->out || h->holder != src || h->generation != generation) {
      a->permit_unmatched++;
      tb_note("adapter %d: free of permit %u generation %u of class %d from adapter %d matches nothing", a->id, number,
              generation, c, src);
      return;
    }
    h->out = 0;
    home_sync(a, c);
  }
}

/* Release what a restarted peer holds and owes */
void permit_peer_reset(adapter_t *a, int peer) {
  if (!env.permit_on) return;
  for (int c = 0; c < MAX_CLASSES; c++) {
    if (!lossless_class(c)) continue;
    if (a->id == env.permit_home) {
      a->permit_asked[c][peer / 32] &= ~(1u << (peer % 32));
      uint64_t end = tick_end(a->id, env.now, permit_times.lease);
      for (int n = 0; n < env.permit_pool; n++)
        if (home_slots[c][n].out && home_slots[c][n].holder == peer && home_slots[c][n].lease_end > end)
          home_slots[c][n].lease_end = end;
    }
    for (int k = 0; k < SOURCE_SLOTS; k++) {
      source_slot_t *s = &source_slots[a->id][c][k];
      if (s->state != SLOT_BOUND) continue;
      s->members[peer / 32] &= ~(1u << (peer % 32));
      if (s->left && set_empty(s->members)) source_free(a, c, s, 0);
    }
    if (peer == env.permit_home && a->permit_asking[c]) {
      a->permit_asks_repeated++;
      send_permit(a, env.permit_home, MSG_PERMIT_ASK, c, 0, 0, 0);
    }
  }
}

/* Device as a source: the permits it holds, followed at its links */
static source_slot_t *dut_slot_find(int c, unsigned number, unsigned generation) {
  for (int k = 0; k < SOURCE_SLOTS; k++) {
    source_slot_t *s = &dut_slots[c][k];
    if (s->state != SLOT_EMPTY && s->number == number && s->generation == generation) return s;
  }
  return NULL;
}

static int dut_held(int c) {
  int held = 0;
  for (int k = 0; k < SOURCE_SLOTS; k++) held += dut_slots[c][k].state != SLOT_EMPTY && !dut_slots[c][k].extra;
  return held;
}

/* The device's own done report never leaves it, so only the peers among the members are followed */
void dut_permit_start(int l, const header_t *h) {
  int c = (int)(h->tclass & 7);
  env.dut_starts[c]++;
  if (env.permit_home == env.cfg.dut_id) return;
  source_slot_t *s = NULL;
  for (int k = 0; k < SOURCE_SLOTS; k++) {
    source_slot_t *q = &dut_slots[c][k];
    if (q->state == SLOT_UNBOUND && !q->extra && (!s || q->given < s->given)) s = q;
  }
  if (!s) {
    tb_error("link %d: device starts lossless multicast packet %u of class %d holding no unbound permit", l, h->seq,
             c);
    return;
  }
  if (env.now > device_end_high(s->given, permit_times.unbound))
    tb_error("link %d: device starts packet %u of class %d on permit %u after its unbound hold ended (given in cycle "
             "%llu)",
             l, h->seq, c, s->number, (unsigned long long)s->given);
  s->state = SLOT_BOUND;
  s->packet_seq = h->seq;
  if (dut_early_valid[c] && dut_early_seq[c] == h->seq) {
    s->left = 1;
    s->left_at = dut_early_at[c];
    dut_early_valid[c] = 0;
  }
  memcpy(s->members, env.cfg.group[h->mc_group].adapters, sizeof s->members);
  for (int d = env.cfg.adapters; d < MAX_ADAPTERS; d++) s->members[d / 32] &= ~(1u << (d % 32));
  s->members[env.cfg.dut_id / 32] &= ~(1u << (env.cfg.dut_id % 32));
}

void dut_permit_last(int l, const header_t *h) {
  int c = (int)(h->tclass & 7);
  (void)l;
  if (env.permit_home == env.cfg.dut_id) return;
  for (int k = 0; k < SOURCE_SLOTS; k++) {
    source_slot_t *s = &dut_slots[c][k];
    if (s->state != SLOT_BOUND || s->packet_seq != h->packet_seq || s->left) continue;
    s->left = 1;
    s->left_at = env.now;
    return;
  }

  /* Keep a last cell that finished on its link before the first cell of its packet */
  dut_early_valid[c] = 1;
  dut_early_seq[c] = h->packet_seq;
  dut_early_at[c] = env.now;
}

/* Check a permit message that the device sends */
void dut_permit_out(int l, const header_t *h, const message_t *m) {
  unsigned tclass, packet_seq, number, generation;
  int clean = permit_decode(m, &tclass, &packet_seq, &number, &generation);
  int c = (int)tclass;
  int to_home = (int)h->dst_adapter == env.permit_home;
  if (!env.permit_on || !clean || !((env.cfg.lossless >> c) & 1)) {
    tb_error("link %d: device sends permit message type %u class %u sequence %u number %u generation %u to adapter "
             "%u, permits %s",
             l, m->type, tclass, packet_seq, number, generation, h->dst_adapter, env.permit_on ? "on" : "off");
    return;
  }
  if (m->type == MSG_PERMIT_ASK) {
    env.dut_asks[c]++;
    if (!to_home) tb_error("link %d: device asks adapter %u for a permit, the home is %d", l, h->dst_adapter, env.permit_home);
    if (dut_asking[c]) {
      uint64_t since = env.now - dut_ask_last[c];
      int home_reset = dut_peer_reset_at[env.permit_home] >= dut_ask_last[c];
      if (since < ASK_PERIOD - LINK_MARGIN && !home_reset)
        tb_error("link %d: device repeats its ask of class %d after %llu cycles, before a whole period of %d", l, c,
                 (unsigned long long)since, ASK_PERIOD);
      permit_tally.dut_repeats++;
    }
    dut_asking[c] = 1;
    dut_ask_last[c] = env.now;
  } else if (m->type == MSG_PERMIT_FREE) {
    env.dut_frees[c]++;
    if (!to_home) tb_error("link %d: device frees a permit to adapter %u, the home is %d", l, h->dst_adapter, env.permit_home);
    source_slot_t *s = dut_slot_find(c, number, generation);
    if (!s) {
      tb_error("link %d: device frees permit %u generation %u of class %d, which it does not hold", l, number,
               generation, c);
      return;
    }
    if (s->state == SLOT_UNBOUND && !s->extra) {
      if (env.now < device_end_low(s->given, permit_times.unbound))
        tb_error("link %d: device returns unused permit %u of class %d %llu cycles after its give, before the unbound "
                 "hold of %d ticks",
                 l, number, c, (unsigned long long)(env.now - s->given), permit_times.unbound);
      permit_tally.dut_expired++;
    } else if (s->state == SLOT_BOUND) {
      uint32_t owed[4];
      memcpy(owed, s->members, sizeof owed);
      for (int w = 0; w < 4; w++) owed[w] &= ~env.unreachable[w];
      uint64_t lease_low = s->left ? device_end_low(s->left_at, permit_times.lease)
                                   : device_end_low(s->given, permit_times.unbound + permit_times.send +
                                                                  permit_times.lease);
      if (!set_empty(owed) && env.now < lease_low)
        tb_error("link %d: device frees permit %u of class %d (packet %u) before every member reported it and before "
                 "its lease of %d ticks ended (given in cycle %llu, last cell seen in cycle %llu)",
                 l, number, c, s->packet_seq, permit_times.lease, (unsigned long long)s->given,
                 (unsigned long long)s->left_at);
      if (!set_empty(owed)) permit_tally.dut_expired++;
    }
    memset(s, 0, sizeof *s);
  } else if (m->type == MSG_PERMIT_GIVE) {
    if (env.permit_home != env.cfg.dut_id) {
      tb_error("link %d: device gives a permit, the home is %d", l, env.permit_home);
      return;
    }
    if (number >= (unsigned)env.permit_pool) {
      tb_error("link %d: device gives permit %u of class %d, the pool holds %d", l, number, c, env.permit_pool);
      return;
    }
    home_slot_t *p = &dut_home[c][number];
    if (generation != (p->generation + 1) % GENERATIONS)
      tb_error("link %d: device gives permit %u of class %d with generation %u, expected %u", l, number, c, generation,
               (p->generation + 1) % GENERATIONS);
    if (!env.permit_no_wait && dut_reset_end && env.now < dut_reset_end + (uint64_t)TICK_CYCLES * permit_times.home)
      tb_error("link %d: device as home gives a permit %llu cycles after its reset, before the home lease of %d ticks",
               l, (unsigned long long)(env.now - dut_reset_end), permit_times.home);
    if (p->out) {
      uint64_t end = device_end_low(p->given, permit_times.home);
      if (dut_peer_reset_at[p->holder] > p->given) {
        uint64_t shortened = device_end_low(dut_peer_reset_at[p->holder], permit_times.lease);
        if (shortened < end) end = shortened;
      }
      if (env.now < end)
        tb_error("link %d: device gives permit %u of class %d again while adapter %d holds it", l, number, c,
                 p->holder);
      permit_tally.home_taken_back++;
    }
    permit_tally.dut_gives_out++;
    p->out = 1;
    p->holder = (int)h->dst_adapter;
    p->generation = generation;
    p->given = env.now;
  } else {
    env.dut_dones_out++;
  }
}

/* Follow the permits and done reports that reach the device */
void dut_permit_in(const cell_t *cell, const message_t *m) {
  unsigned tclass, packet_seq, number, generation;
  int src = (int)cell->h.src_adapter;
  permit_decode(m, &tclass, &packet_seq, &number, &generation);
  int c = (int)tclass;
  if (m->type == MSG_PERMIT_GIVE) {
    int extra = !dut_asking[c] || dut_held(c) >= PERMITS_PER_SOURCE;
    dut_asking[c] = 0;
    for (int k = 0; k < SOURCE_SLOTS; k++) {
      source_slot_t *s = &dut_slots[c][k];
      if (s->state != SLOT_EMPTY) continue;
      s->state = SLOT_UNBOUND;
      s->number = number;
      s->generation = generation;
      s->given = env.now;
      s->extra = extra;
      break;
    }
    if (extra) permit_tally.dut_unmatched++;
  } else if (m->type == MSG_MC_DONE) {
    if (env.permit_home == env.cfg.dut_id) {
      permit_tally.dones_unfollowed++;
      return;
    }
    for (int k = 0; k < SOURCE_SLOTS; k++) {
      source_slot_t *s = &dut_slots[c][k];
      if (s->state != SLOT_BOUND || s->packet_seq != packet_seq || !in_set(s->members, src)) continue;
      s->members[src / 32] &= ~(1u << (src % 32));
      return;
    }
    permit_tally.dut_unmatched++;
  } else if (m->type == MSG_PERMIT_FREE) {
    home_slot_t *p = number < (unsigned)env.permit_pool ? &dut_home[c][number] : NULL;
    if (env.permit_home != env.cfg.dut_id || !p || !p->out || p->holder != src || p->generation != generation) {
      permit_tally.dut_unmatched++;
      return;
    }

    /* A free that may arrive after the take-back can go either way */
    if (env.now > device_end_high(p->given, permit_times.home)) {
      permit_tally.dut_unmatched++;
      permit_tally.home_taken_back++;
    } else if (env.now >= device_end_low(p->given, permit_times.home)) {
      permit_tally.free_late++;
    }
    p->out = 0;
  } else if (m->type == MSG_PERMIT_ASK) {
    if (env.permit_home != env.cfg.dut_id) permit_tally.dut_unmatched++;
  }
}

/* A new restart number of a peer at the device releases that peer as a member */
void permit_dut_peer_reset(int peer) {
  dut_peer_reset_at[peer] = env.now;
  for (int c = 0; c < MAX_CLASSES; c++)
    for (int k = 0; k < SOURCE_SLOTS; k++) dut_slots[c][k].members[peer / 32] &= ~(1u << (peer % 32));
}

/* Forget the device's permits at its reset */
void permit_dut_reset(void) {
  memset(dut_slots, 0, sizeof dut_slots);
  memset(dut_asking, 0, sizeof dut_asking);
  memset(dut_early_valid, 0, sizeof dut_early_valid);
  memset(dut_home, 0, sizeof dut_home);
  memset(&permit_tally, 0, sizeof permit_tally);
  dut_reset_end = env.now + 1;

  /* Clear the slots of the reference model standing in for the device */
  memset(source_slots[env.cfg.dut_id], 0, sizeof source_slots[env.cfg.dut_id]);
  if (env.permit_home == env.cfg.dut_id) memset(home_slots, 0, sizeof home_slots);
}

int permit_dut_held(int c) {
  int held = 0;
  for (int k = 0; k < SOURCE_SLOTS; k++) held += dut_slots[c][k].state != SLOT_EMPTY;
  return held;
}

int permit_dut_asking(int c) { return dut_asking[c]; }

/* Permits out from the device as home at the end, which it must have taken back */
int permit_dut_out(int c) {
  int out = 0;
  for (int n = 0; n < env.permit_pool; n++) out += dut_home[c][n].out;
  return out;
}

/* Times and registers of every adapter */
void permits_setup(int home, int pool, int no_wait) {
  env.permit_on = 1;
  env.permit_home = home;
  env.permit_pool = pool;
  env.permit_no_wait = no_wait;
  if (permit_pool_slots(pool) > POOL_SLOT_LIMIT)
    tb_error("pool of %d permits takes %d slots, over the %d that permits allow", pool, permit_pool_slots(pool),
             POOL_SLOT_LIMIT);

  /* Enable the peers once, since a later call follows a reset of the device alone */
  for (int a = 0; a < env.cfg.adapters && env.reset_count == 1; a++)
    if (env.peer[a] && (a != env.cfg.dut_id || env.model_device)) adapter_permits_enable(env.peer[a]);
  uint32_t source_times = (uint32_t)permit_times.unbound | ((uint32_t)permit_times.send << 8) |
                          ((uint32_t)permit_times.lease << 16);
  if (source_times != MCP_SOURCE_TIMES_RESET) apb_write(REG_MCP_SOURCE_TIMES, source_times);
  if (permit_times.home != MCP_HOME_LEASE_RESET) apb_write(REG_MCP_HOME_LEASE, (uint32_t)permit_times.home);
  apb_write(REG_MC_PERMIT, 1u | ((uint32_t)home << 8) | ((uint32_t)pool << 16) | (no_wait ? 1u << 20 : 0u));
  tb_note("lossless multicast permits on, home adapter %d, %d permits per lossless class%s; unbound hold %d, send "
          "limit %d, lease %d, home lease %d ticks",
          home, pool, no_wait ? ", no reset wait" : "", permit_times.unbound, permit_times.send, permit_times.lease,
          permit_times.home);
}
