/* Cell format, CRCs and helpers */
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "bvx_model.h"

static void set_field(beat_t *b, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint64_t v = (value >> i) & 1;
    if (bit < 64)
      b->lo = (b->lo & ~(1ULL << bit)) | (v << bit);
    else
      b->hi = (b->hi & ~(1ULL << (bit - 64))) | (v << (bit - 64));
  }
}

static uint64_t get_field(beat_t b, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint64_t v = bit < 64 ? (b.lo >> bit) & 1 : (b.hi >> (bit - 64)) & 1;
    value |= v << i;
  }
  return value;
}

void beat_to_bytes(beat_t beat, uint8_t *bytes) {
  for (int i = 0; i < 8; i++) {
    bytes[i] = (uint8_t)(beat.lo >> (8 * i));
    bytes[8 + i] = (uint8_t)(beat.hi >> (8 * i));
  }
}

beat_t bytes_to_beat(const uint8_t *bytes) {
  beat_t beat = {0, 0};
  for (int i = 0; i < 8; i++) {
    beat.lo |= (uint64_t)bytes[i] << (8 * i);
    beat.hi |= (uint64_t)bytes[8 + i] << (8 * i);
  }
  return beat;
}

/* Compute CRC-16 CCITT over header bytes 2 to 15 */
unsigned header_hec(beat_t beat) {
  uint8_t bytes[16];
  unsigned crc = 0xffff;
  beat_to_bytes(beat, bytes);
  for (int i = 2; i < 16; i++) {
    crc ^= (unsigned)bytes[i] << 8;
    for (int k = 0; k < 8; k++)
      crc = (crc & 0x8000) ? ((crc << 1) ^ 0x1021) & 0xffff : (crc << 1) & 0xffff;
  }
  return crc;
}

/* Place fields from the top bit down, so that narrower adapter, port and group fields leave
   their spare bits to the reserved field below them */
static void put_next(beat_t *b, int *top, int width, uint64_t value) {
  *top -= width;
  set_field(b, *top, width, value);
}

static unsigned get_next(beat_t b, int *top, int width) {
  *top -= width;
  return (unsigned)get_field(b, *top, width);
}

beat_t header_pack(const header_t *h) {
  beat_t b = {0, 0};
  int top = 128;
  put_next(&b, &top, 4, h->type);
  put_next(&b, &top, 1, h->xoff);
  put_next(&b, &top, sizes.adapter_bits, h->src_adapter);
  put_next(&b, &top, sizes.adapter_bits, h->dst_adapter);
  put_next(&b, &top, sizes.port_bits, h->dst_port);
  put_next(&b, &top, 3, h->dst_lane);
  put_next(&b, &top, 3, h->tclass);
  put_next(&b, &top, sizes.group_bits, h->mc_group);
  put_next(&b, &top, 16, h->seq);
  put_next(&b, &top, 16, h->packet_seq);
  put_next(&b, &top, 7, h->cell_index);
  put_next(&b, &top, 1, h->first);
  put_next(&b, &top, 1, h->last);
  put_next(&b, &top, 9, h->length);
  put_next(&b, &top, top - 16, h->reserved);
  set_field(&b, 0, 16, header_hec(b));
  return b;
}

void header_unpack(beat_t b, header_t *h) {
  int top = 128;
  h->type = get_next(b, &top, 4);
  h->xoff = get_next(b, &top, 1);
  h->src_adapter = get_next(b, &top, sizes.adapter_bits);
  h->dst_adapter = get_next(b, &top, sizes.adapter_bits);
  h->dst_port = get_next(b, &top, sizes.port_bits);
  h->dst_lane = get_next(b, &top, 3);
  h->tclass = get_next(b, &top, 3);
  h->mc_group = get_next(b, &top, sizes.group_bits);
  h->seq = get_next(b, &top, 16);
  h->packet_seq = get_next(b, &top, 16);
  h->cell_index = get_next(b, &top, 7);
  h->first = get_next(b, &top, 1);
  h->last = get_next(b, &top, 1);
  h->length = get_next(b, &top, 9);
  h->reserved = get_next(b, &top, top - 16);
  h->hec = get_field(b, 0, 16);
}

beat_t message_pack(const message_t *m) {
  beat_t b = {0, 0};
  int top = 128;
  put_next(&b, &top, 4, m->type);
  put_next(&b, &top, sizes.port_bits, m->port);
  put_next(&b, &top, 3, m->tclass);
  for (int k = 0; k < 4; k++) put_next(&b, &top, 24, m->total[k] & TOTAL_MASK);
  put_next(&b, &top, top, m->reserved);
  return b;
}

void message_unpack(beat_t b, message_t *m) {
  int top = 128;
  m->type = get_next(b, &top, 4);
  m->port = get_next(b, &top, sizes.port_bits);
  m->tclass = get_next(b, &top, 3);
  for (int k = 0; k < 4; k++) m->total[k] = get_next(b, &top, 24);
  m->reserved = get_next(b, &top, top);
}

/* Receive sideband: port, class, multicast flag, group and error flag from bit 0 up */
unsigned tuser_pack(unsigned port, unsigned tclass) { return port | (tclass << sizes.port_bits); }

unsigned tuser_port(unsigned tuser) { return tuser & ((1u << sizes.port_bits) - 1); }

unsigned tuser_class(unsigned tuser) { return (tuser >> sizes.port_bits) & 7; }

unsigned tuser_multicast_bit(void) { return 1u << (sizes.port_bits + 3); }

unsigned tuser_group_shift(void) { return (unsigned)sizes.port_bits + 4; }

unsigned tuser_group(unsigned tuser) { return (tuser >> tuser_group_shift()) & ((1u << sizes.group_bits) - 1); }

unsigned tuser_error_bit(void) { return 1u << (tuser_group_shift() + (unsigned)sizes.group_bits); }

/* Transmit sideband: class, source adapter and multicast flag from bit 0 up */
unsigned htx_source(unsigned tuser) { return (tuser >> 3) & ((1u << sizes.adapter_bits) - 1); }

unsigned htx_multicast(unsigned tuser) { return (tuser >> (3 + sizes.adapter_bits)) & 1; }

unsigned htx_reserved(unsigned tuser) { return tuser >> (4 + sizes.adapter_bits); }

/* Permit messages lay their own fields over the message beat */
void permit_message(message_t *m, unsigned type, unsigned tclass, unsigned packet_seq) {
  beat_t b = {0, 0};
  set_field(&b, 124, 4, type);
  set_field(&b, 121, 3, tclass);
  set_field(&b, 105, 16, packet_seq);
  message_unpack(b, m);
}

/* Run zlib crc32 over whole beats in link order */
uint32_t cell_crc(const beat_t *beats, int count) {
  uLong crc = crc32(0L, Z_NULL, 0);
  for (int i = 0; i < count; i++) {
    uint8_t bytes[16];
    beat_to_bytes(beats[i], bytes);
    crc = crc32(crc, bytes, 16);
  }
  return (uint32_t)crc;
}

int payload_beats(const header_t *h) { return (int)((h->length + BEAT_BYTES - 1) / BEAT_BYTES); }

/* Build header, payload and trailer beats of a cell */
int cell_serialize(const cell_t *cell, beat_t *beats) {
  int n = 0;
  beats[n++] = header_pack(&cell->h);
  for (int k = 0; k < cell->beats; k++) {
    uint8_t bytes[16];
    memcpy(bytes, cell->payload + 16 * k, 16);
    if (cell->h.type == CELL_UNICAST || cell->h.type == CELL_MULTICAST) {
      for (int i = 0; i < 16; i++)
        if (16 * k + i >= (int)cell->h.length) bytes[i] = 0;
    }
    beats[n++] = bytes_to_beat(bytes);
  }
  beats[n].lo = cell_crc(beats, n);
  beats[n].hi = 0;
  return n + 1;
}

int total_ahead(uint32_t a, uint32_t b) {
  uint32_t d = (a - b) & TOTAL_MASK;
  return d >= 1 && d < TOTAL_HALF;
}

uint32_t total_add(uint32_t a, uint32_t b) { return (a + b) & TOTAL_MASK; }
uint32_t total_sub(uint32_t a, uint32_t b) { return (a - b) & TOTAL_MASK; }

/* Cell pool */
static cell_t *free_cells;

cell_t *cell_alloc(void) {
  cell_t *c = free_cells;
  if (c)
    free_cells = c->next;
  else
    c = malloc(sizeof(cell_t));
  if (!c) {
    fprintf(stderr, "reference model: out of memory for cells\n");
    abort();
  }
  memset(c, 0, sizeof(*c));
  return c;
}

/* Return every cell to the heap under the sanitizers, so that a use after free is reported */
void cell_free(cell_t *cell) {
#ifdef BVX_SANITIZE
  free(cell);
#else
  cell->next = free_cells;
  free_cells = cell;
#endif
}

void queue_push(cell_queue_t *q, cell_t *cell) {
  cell->next = NULL;
  if (q->tail)
    q->tail->next = cell;
  else
    q->head = cell;
  q->tail = cell;
  q->count++;
}

cell_t *queue_pop(cell_queue_t *q) {
  cell_t *c = q->head;
  if (!c) return NULL;
  q->head = c->next;
  if (!q->head) q->tail = NULL;
  q->count--;
  c->next = NULL;
  return c;
}

void queue_clear(cell_queue_t *q) {
  cell_t *c;
  while ((c = queue_pop(q)) != NULL) cell_free(c);
}

/* Resolve the breakout split tree to the first lane and size of a port */
int port_lane_count(unsigned breakout, int lane) {
  if (!(breakout & 1)) return 8;
  int half = lane / 4;
  if (!(breakout & (2u << half))) return 4;
  int pair = lane / 2;
  if (!(breakout & (8u << pair))) return 2;
  return 1;
}

int port_first_lane(unsigned breakout, int lane) {
  int count = port_lane_count(breakout, lane);
  return lane - lane % count;
}

/* Predict the host receive check of one packet */
int packet_verdict(const config_t *cfg, int adapter, int lane, unsigned tuser, int length, int keep_ok) {
  unsigned dst_port = tuser_port(tuser);
  unsigned tclass = tuser_class(tuser);
  unsigned multicast = (tuser & tuser_multicast_bit()) != 0;
  unsigned error = (tuser & tuser_error_bit()) != 0;
  int port_ok = cfg->port_map[dst_port].valid && ((cfg->lane_enable[adapter] >> lane) & 1) &&
                port_first_lane(cfg->breakout[adapter], lane) == lane;

  if (length < MIN_PACKET || length > MAX_PACKET || length > cfg->max_packet || !keep_ok)
    return VERDICT_LENGTH;
  if (!port_ok) return VERDICT_PORT;
  if ((int)tclass >= cfg->num_classes) return VERDICT_CLASS;
  if (multicast && group_empty(&cfg->group[tuser_group(tuser)])) return VERDICT_GROUP;
  if (error) return VERDICT_ERROR;
  return VERDICT_GOOD;
}

int group_member(const group_t *g, int adapter) { return (int)((g->adapters[adapter / 32] >> (adapter % 32)) & 1); }

int group_empty(const group_t *g) { return !(g->adapters[0] | g->adapters[1] | g->adapters[2] | g->adapters[3]); }

/* Random numbers */
void rng_seed(rng_t *r, uint64_t seed) { r->state = seed * 0x9e3779b97f4a7c15ULL + 0x2545f4914f6cdd1dULL; }

uint64_t rng_next(rng_t *r) {
  uint64_t z = (r->state += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

uint32_t rng_below(rng_t *r, uint32_t n) { return n ? (uint32_t)(rng_next(r) % n) : 0; }

int rng_range(rng_t *r, int lo, int hi) { return lo + (int)rng_below(r, (uint32_t)(hi - lo + 1)); }

int rng_chance(rng_t *r, double p) { return (double)(rng_next(r) >> 11) / 9007199254740992.0 < p; }

/* Derive packet bytes from the packet number, which also sits in bytes 0 to 7 */
uint8_t packet_byte(uint64_t id, int offset) {
  if (offset < 8) return (uint8_t)(id >> (8 * offset));
  uint64_t z = id * 0x9e3779b97f4a7c15ULL + (uint64_t)(offset / 8) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 29)) * 0x94d049bb133111ebULL;
  z ^= z >> 32;
  return (uint8_t)(z >> (8 * (offset % 8)));
}
