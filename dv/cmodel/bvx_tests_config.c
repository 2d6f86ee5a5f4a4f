/* Top-level tests of configuration changes under traffic */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "bvx_env.h"

enum {
  REG_ING_CLASS_WEIGHT = 0x0034,
  REG_ECS_PORT_RATE = 0x01C0,
  RATE_100G = 375,
  RATE_FIELD_MASK = 0xfff,
  QUANTUM_BYTES = 16384,
  SHAPER_CREDITS = 40,
  STATUS_POLL = 16,
  RETURN_HOLD = 4096,
  RETURN_MARGIN = 64,
  POLL_SLACK = 8,
  DRAIN_LIMIT = 6000,

  /* Measure only after the shaped ports have delivered the excess of the first 20,000 cycles of traffic */
  SETTLE = 24000,
  RATE_WINDOW = 16000
};

/* Rate of a port rate field in bytes per cycle and in Gb/s */
static double field_bytes(unsigned field) { return field / 16.0; }
static double field_gbps(unsigned field) { return field_bytes(field) * 8.0 * 0.533; }

/* Shaped device ports, by first lane */
static unsigned lane_rate[NUM_LANES];

static void write_port_rates(void) {
  for (unsigned r = 0; r < NUM_LANES / 2; r++) {
    uint32_t word = (lane_rate[2 * r] & RATE_FIELD_MASK) | ((lane_rate[2 * r + 1] & RATE_FIELD_MASK) << 16);
    apb_write(REG_ECS_PORT_RATE + 4u * r, word);
    apb_read(REG_ECS_PORT_RATE + 4u * r, word, 0x0fff0fffu, "ECS_PORT_RATE");
  }
}

static uint64_t htx_lane_bytes(int lane) {
  uint64_t bytes = 0;
  for (int c = 0; c < MAX_CLASSES; c++) bytes += env.host_stats[1][lane * MAX_CLASSES + c][1];
  return bytes;
}

/* Credit that the device has granted to the peers' queues of one of its ports, as the peers took it,
   and the bytes those queues have started */
enum { TOTAL_GRANTED, TOTAL_DEQUEUED, TOTAL_KINDS };

static void peer_totals(int lane, int kind, uint32_t *totals) {
  int port = global_port(env.cfg.dut_id, lane);
  for (int a = 0; a < MAX_ADAPTERS; a++)
    for (int c = 0; c < MAX_CLASSES; c++) {
      voq_t *v = port >= 0 && env.peer[a] && a != env.cfg.dut_id ? env.peer[a]->voq[port * MAX_CLASSES + c] : NULL;
      totals[a * MAX_CLASSES + c] = !v ? 0 : kind == TOTAL_GRANTED ? v->granted_bytes : v->dequeued_bytes;
    }
}

static uint64_t peer_totals_since(int lane, int kind, const uint32_t *start) {
  static uint32_t now[MAX_ADAPTERS * MAX_CLASSES];
  uint64_t bytes = 0;
  peer_totals(lane, kind, now);
  for (int k = 0; k < MAX_ADAPTERS * MAX_CLASSES; k++) bytes += total_sub(now[k], start[k]);
  return bytes;
}

/* Host transmit bytes of shaped ports over a window, with the rates programmed in it */
typedef struct {
  const char *name;
  unsigned lanes;
  int open;
  int closed;
  uint64_t start;
  uint64_t cycles;
  uint64_t bytes[NUM_LANES];
  uint64_t peer[TOTAL_KINDS][NUM_LANES];
  uint32_t peer_start[TOTAL_KINDS][NUM_LANES][MAX_ADAPTERS * MAX_CLASSES];
  unsigned rate[NUM_LANES];
  uint64_t refused;
  uint64_t pause;
} rate_window_t;

static void window_open(rate_window_t *w, const char *name, unsigned lanes) {
  memset(w, 0, sizeof *w);
  w->name = name;
  w->lanes = lanes;
  w->open = 1;
  w->start = env.now;
  w->refused = env.hrx_refused;
  for (int lane = 0; lane < NUM_LANES; lane++) {
    w->bytes[lane] = htx_lane_bytes(lane);
    w->rate[lane] = lane_rate[lane];
    for (int k = 0; k < TOTAL_KINDS && ((lanes >> lane) & 1); k++) peer_totals(lane, k, w->peer_start[k][lane]);
  }
  tb_note("window %s opens on the ports at lanes %02x", name, lanes);
}

static void window_close(rate_window_t *w) {
  w->cycles = env.now - w->start;
  w->refused = env.hrx_refused - w->refused;
  for (int lane = 0; lane < NUM_LANES; lane++) {
    w->bytes[lane] = htx_lane_bytes(lane) - w->bytes[lane];
    for (int k = 0; k < TOTAL_KINDS && ((w->lanes >> lane) & 1); k++)
      w->peer[k][lane] = peer_totals_since(lane, k, w->peer_start[k][lane]);
  }
  w->open = 0;
  w->closed = 1;
  tb_note("window %s closes after %llu cycles", w->name, (unsigned long long)w->cycles);
}

/* Follow pause_out of the lanes a window watches */
static void window_watch(rate_window_t *w) {
  if (!w->open) return;
  for (int lane = 0; lane < NUM_LANES; lane++)
    if ((w->lanes >> lane) & 1) w->pause |= env.pause_out & (0xffull << (8 * lane));
}

/* The shaper keeps arrivals within rate x w plus 40 credits and the overdraw of one last packet per flow,
   and host transmit adds a packet at each window edge; the same bound is applied below the rate, where
   every shaped port has more offered than its rate */
static double window_error(const test_t *t) {
  int flows = (env.cfg.adapters - 1) * (t->traffic_classes ? t->traffic_classes : env.cfg.num_classes);
  return (double)SHAPER_CREDITS * env.cfg.credit_size + (double)flows * t->max_size + 2.0 * t->max_size;
}

static int window_check(const rate_window_t *w, const test_t *t) {
  int failed = 0;
  if (!w->closed) {
    tb_error("window %s never closed, so the rates of its ports were not measured", w->name);
    return 1;
  }
  double error = window_error(t);
  for (int lane = 0; lane < NUM_LANES; lane++) {
    if (!((w->lanes >> lane) & 1)) continue;
    double expect = field_bytes(w->rate[lane]) * (double)w->cycles;
    double seen = (double)w->bytes[lane];
    int ok = fabs(seen - expect) <= error;
    printf("make top-test %s: window %s, port at lane %d delivered %.2f Gb/s against %.2f Gb/s programmed "
           "(rate field %u), error %.1f%% (%.0f bytes), over %llu cycles: %s\n",
           t->name, w->name, lane, gbps(w->bytes[lane], w->cycles), field_gbps(w->rate[lane]), w->rate[lane],
           100.0 * error / expect, error, (unsigned long long)w->cycles, ok ? "met" : "missed");
    tb_note("window %s: the device granted %.2f Gb/s of credit for the port at lane %d, and the peers started "
            "%.2f Gb/s of packets toward it",
            w->name, gbps(w->peer[TOTAL_GRANTED][lane], w->cycles), lane, gbps(w->peer[TOTAL_DEQUEUED][lane], w->cycles));
    if (!ok) {
      tb_error("window %s: the port at lane %d delivered %.0f bytes, %.0f expected within %.0f", w->name, lane, seen,
               expect, error);
      failed = 1;
    }
  }
  if (w->refused || w->pause) {
    tb_error("window %s: host receive refused %llu offered beats and pause_out showed %016llx on the loaded lanes",
             w->name, (unsigned long long)w->refused, (unsigned long long)w->pause);
    failed = 1;
  } else {
    tb_note("window %s: host receive took every offered beat and pause_out stayed low on the loaded lanes", w->name);
  }
  return failed;
}

/* Four 100G device ports fed by four peers above their shaped rate. Packets keep one size, because the
   shaping bound holds only for flows whose packet sizes do not change abruptly */
static void shaped_fabric(test_t *t) {
  t->adapters = 5;
  t->cell_size = 256;
  t->credit_size = 512;
  t->classes = 1;
  t->lossless = 0x1;
  t->breakout = 0x07;
  t->peer_breakout = 0x07;
  t->ports_per_peer = 4;
  t->min_size = 1000;
  t->max_size = 1000;
  t->host_load = 0.6;
  t->peer_load = 1.1;
  t->loopback = 0.0;
  t->htx_ready = 1.0;
  t->link_ready = 1.0;
  t->skew = 100;
}

static void shaped_rates(void) {
  memset(lane_rate, 0, sizeof lane_rate);
  for (int lane = 0; lane < NUM_LANES; lane += 2) lane_rate[lane] = RATE_100G;
  write_port_rates();
}

/* Poll LINK_STATUS through the APB queue, one read at a time */
typedef struct {
  int waiting;
  uint32_t value;
  uint64_t issued;
  uint64_t sampled;
  uint64_t previous;
} status_poll_t;

static status_poll_t poll;

/* Return 1 when a new LINK_STATUS value has arrived */
static int poll_status(void) {
  if (poll.waiting) {
    if (!apb_idle()) return 0;
    poll.waiting = 0;
    poll.previous = poll.sampled;
    poll.sampled = poll.issued;
    return 1;
  }
  if (apb_idle() && env.now >= poll.issued + STATUS_POLL) {
    apb_read_to(REG_LINK_STATUS, &poll.value);
    poll.issued = env.now;
    poll.waiting = 1;
  }
  return 0;
}

/* The state before the first read is the one at the write, which is the earliest a change can show */
static void poll_restart(void) {
  memset(&poll, 0, sizeof poll);
  poll.issued = env.now;
  poll.sampled = env.now;
}

/* Stop the traffic phase early once a sequence has failed or finished */
static void end_traffic(test_t *t, int64_t cycle) { t->traffic_cycles = (int)cycle + 1; }

#define ALL_LINKS ((1u << NUM_LINKS) - 1)
#define ALL_PLANES ((1u << NUM_PLANES) - 1)

static uint32_t link_enable_word(unsigned links, unsigned planes) {
  return (links & ALL_LINKS) | ((planes & ALL_PLANES) << 16);
}

/* Software removal and return of one link, with the return hold checked from LINK_STATUS */
typedef struct {
  int state;
  int link;
  int early;
  uint64_t written;
  uint64_t drained_after;
  uint64_t drained_by;
  uint64_t enabled;
  uint64_t cells_at_drained;
  uint64_t cells_at_end;
  uint64_t returned;
} link_cycle_t;

static link_cycle_t lc[2];
static rate_window_t link_window;
static uint32_t link_irq;

static int link_cycle_step(link_cycle_t *c, int go) {
  unsigned in_bit = 1u << c->link;
  unsigned drained_bit = 1u << (16 + c->link);
  switch (c->state) {
    case 0:
      if (!go) return 0;
      tb_note("software removes link %d under load", c->link);
      apb_write(REG_LINK_ENABLE, link_enable_word(ALL_LINKS & ~in_bit, ALL_PLANES));
      c->written = env.now;
      poll_restart();
      c->state = 1;
      return 0;
    case 1:
      if (!poll_status()) {
        if (env.now > c->written + DRAIN_LIMIT) {
          tb_error("link %d: LINK_STATUS %08x, not drained %d cycles after its removal", c->link, poll.value,
                   DRAIN_LIMIT);
          c->state = 9;
        }
        return 0;
      }
      if (poll.value & in_bit) {
        tb_error("link %d: LINK_STATUS %08x still shows it in service after the removal", c->link, poll.value);
        c->state = 9;
        return 0;
      }
      if (!(poll.value & drained_bit)) return 0;
      c->drained_after = poll.previous;
      c->drained_by = poll.sampled;
      c->cells_at_drained = env.link[c->link].data_out;
      tb_note("link %d drained, LINK_STATUS %08x read %llu cycles after the removal", c->link, poll.value,
              (unsigned long long)(c->drained_by - c->written));
      c->state = 2;
      return 0;
    case 2: {
      uint64_t out_for = c->early ? RETURN_HOLD / 2 : RETURN_HOLD + 1000;
      if (env.now < c->drained_by + out_for || !apb_idle()) return 0;
      if (env.link[c->link].data_out != c->cells_at_drained) {
        tb_error("link %d sent %llu data cells after LINK_STATUS showed it drained", c->link,
                 (unsigned long long)(env.link[c->link].data_out - c->cells_at_drained));
      }
      tb_note("software returns link %d %llu cycles after its drain, return hold %d", c->link,
              (unsigned long long)(env.now - c->drained_by), RETURN_HOLD);
      apb_write(REG_LINK_ENABLE, link_enable_word(ALL_LINKS, ALL_PLANES));
      c->enabled = env.now;
      poll_restart();
      c->state = 3;
      return 0;
    }
    case 3: {
      uint64_t earliest = c->early ? c->drained_after + RETURN_HOLD - POLL_SLACK : c->enabled;
      uint64_t latest = (c->early ? c->drained_by + RETURN_HOLD : c->enabled) + RETURN_MARGIN;
      if (!poll_status()) {
        if (env.now > latest + STATUS_POLL * 4) {
          tb_error("link %d: LINK_STATUS %08x, not in service %llu cycles after its return", c->link, poll.value,
                   (unsigned long long)(env.now - c->enabled));
          c->state = 9;
        }
        return 0;
      }
      if (!(poll.value & in_bit)) return 0;
      c->returned = poll.sampled;
      tb_note("link %d in service, LINK_STATUS %08x read %llu cycles after the return and %llu after the drain; "
              "expected from %llu to %llu after the drain",
              c->link, poll.value, (unsigned long long)(c->returned - c->enabled),
              (unsigned long long)(c->returned - c->drained_by), (unsigned long long)(earliest - c->drained_by),
              (unsigned long long)(latest - c->drained_by));
      if (c->returned < earliest || c->returned > latest) {
        tb_error("link %d came back into service %llu cycles after its drain was seen, outside %lld to %llu",
                 c->link, (unsigned long long)(c->returned - c->drained_by),
                 (long long)earliest - (long long)c->drained_by, (unsigned long long)(latest - c->drained_by));
      }
      c->cells_at_end = env.link[c->link].data_out;
      c->state = 4;
      return 1;
    }
    default:
      return c->state == 4;
  }
}

static void link_return_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  if (cycle < 0) return;
  window_watch(&link_window);
  if (cycle == SETTLE) window_open(&link_window, "link", 0x55);
  if (lc[0].state == 9 || lc[1].state == 9) {
    end_traffic(t, cycle);
    return;
  }
  if (!link_cycle_step(&lc[0], cycle >= SETTLE + 2000)) return;
  if (!link_cycle_step(&lc[1], env.now >= lc[0].returned + 2000)) return;
  if (link_window.open && env.now >= lc[1].returned + 3000) {
    window_close(&link_window);
    end_traffic(t, cycle);
  }
}

static void link_return_config(test_t *t) {
  (void)t;
  memset(lc, 0, sizeof lc);
  memset(&link_window, 0, sizeof link_window);
  lc[0].link = 9;
  lc[0].early = 1;
  lc[1].link = 2;
  shaped_rates();
  apb_write(REG_HLT_RETURN_HOLD, RETURN_HOLD);
}

static void link_irq_read(test_t *t) {
  (void)t;
  apb_read_to(REG_IRQ_STATUS, &link_irq);
}

/* Check that the removals raised the return cause and no fault */
static int link_irq_check(void) {
  tb_note("IRQ_STATUS %03x after the removals", link_irq);
  if ((link_irq & 1) || !(link_irq & 2)) {
    tb_error("IRQ_STATUS reads %03x, expected bit 0 clear (no fault) and bit 1 set (links returned)", link_irq);
    return 1;
  }
  return 0;
}

static int link_return_finish(test_t *t) {
  int failed = window_check(&link_window, t);
  for (int k = 0; k < 2; k++) {
    if (lc[k].state != 4) {
      tb_error("the removal and return of link %d did not complete (state %d)", lc[k].link, lc[k].state);
      failed = 1;
    } else if (env.link[lc[k].link].data_out <= lc[k].cells_at_end) {
      tb_error("link %d carried no data cell after it returned", lc[k].link);
      failed = 1;
    }
  }
  if (env.model_device) return failed;
  return link_irq_check() || failed;
}

static void cfg_link_return(test_t *t) {
  shaped_fabric(t);
  t->traffic_cycles = 200000;
  t->config = link_return_config;
  t->step = link_return_events;
  t->read = link_irq_read;
  t->finish = link_return_finish;
}

/* A plane removal whose drain the PCS holds with ready low, cancelled before the drain ends, then a full removal */
enum { PLANE_UNDER_TEST = 3, HOLD_BEFORE_REMOVAL = 400, DRAINING_POLLS = 4 };

static struct {
  int state;
  int draining_seen;
  uint64_t mark;
  uint64_t cancelled;
  uint64_t drained;
  uint64_t returned;
  uint64_t cells[2];
} pc;

static rate_window_t plane_window;

static void plane_cancel_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  int p = PLANE_UNDER_TEST;
  unsigned plane_links = 3u << (2 * p);
  unsigned drained_bits = plane_links << 16;
  unsigned others = ALL_PLANES & ~(1u << p);
  if (cycle < 0) return;
  window_watch(&plane_window);
  if (pc.state == 9) {
    for (int s = 0; s < 2; s++) env.link[2 * p + s].ready_prob = t->link_ready;
    end_traffic(t, cycle);
    return;
  }
  switch (pc.state) {
    case 0:
      if (cycle < SETTLE) return;
      window_open(&plane_window, "plane", 0x55);
      tb_note("the PCS of links %d and %d of plane %d holds ready low", 2 * p, 2 * p + 1, p);
      for (int s = 0; s < 2; s++) env.link[2 * p + s].ready_prob = 0.0;
      pc.mark = env.now;
      pc.state = 1;
      return;
    case 1:
      if (env.now < pc.mark + HOLD_BEFORE_REMOVAL || !apb_idle()) return;
      tb_note("software removes plane %d while its links cannot send", p);
      apb_write(REG_LINK_ENABLE, link_enable_word(ALL_LINKS, others));
      pc.mark = env.now;
      poll_restart();
      pc.state = 2;
      return;
    case 2:
      if (!poll_status()) return;
      if ((poll.value & drained_bits) || (poll.value & plane_links)) {
        tb_error("LINK_STATUS %08x while plane %d is removed and its links cannot send, expected links %d and %d "
                 "draining (in service and drained both clear)",
                 poll.value, p, 2 * p, 2 * p + 1);
        pc.state = 9;
        return;
      }
      if (++pc.draining_seen < DRAINING_POLLS) return;
      tb_note("LINK_STATUS %08x: links %d and %d draining %llu cycles after the removal, software sets the plane "
              "again",
              poll.value, 2 * p, 2 * p + 1, (unsigned long long)(poll.sampled - pc.mark));
      apb_write(REG_LINK_ENABLE, link_enable_word(ALL_LINKS, ALL_PLANES));
      pc.cancelled = env.now;
      poll_restart();
      pc.state = 3;
      return;
    case 3:
      if (!poll_status()) {
        if (env.now > pc.cancelled + RETURN_MARGIN + 4 * STATUS_POLL) {
          tb_error("LINK_STATUS %08x: links %d and %d not in service %llu cycles after the plane was set again "
                   "during its drain, return hold %d",
                   poll.value, 2 * p, 2 * p + 1, (unsigned long long)(env.now - pc.cancelled), RETURN_HOLD);
          pc.state = 9;
        }
        return;
      }
      if ((poll.value & plane_links) != plane_links) return;
      tb_note("LINK_STATUS %08x: links %d and %d stayed in service, read %llu cycles after the plane was set again",
              poll.value, 2 * p, 2 * p + 1, (unsigned long long)(poll.sampled - pc.cancelled));
      if (poll.sampled > pc.cancelled + RETURN_MARGIN)
        tb_error("links of plane %d took %llu cycles to show in service after a cancelled drain, more than %d",
                 p, (unsigned long long)(poll.sampled - pc.cancelled), RETURN_MARGIN);
      for (int s = 0; s < 2; s++) env.link[2 * p + s].ready_prob = t->link_ready;
      pc.mark = env.now;
      pc.state = 4;
      return;
    case 4:
      if (env.now < pc.mark + 2000 || !apb_idle()) return;
      tb_note("software removes plane %d and polls LINK_STATUS for links %d and %d drained", p, 2 * p, 2 * p + 1);
      apb_write(REG_LINK_ENABLE, link_enable_word(ALL_LINKS, others));
      env.plane[p].disabled = 1;
      pc.mark = env.now;
      poll_restart();
      pc.state = 5;
      return;
    case 5:
      if (!poll_status()) {
        if (env.now > pc.mark + DRAIN_LIMIT) {
          tb_error("LINK_STATUS %08x, plane %d not drained %d cycles after its removal", poll.value, p, DRAIN_LIMIT);
          pc.state = 9;
        }
        return;
      }
      if ((poll.value & drained_bits) != drained_bits) return;
      pc.drained = poll.sampled;
      for (int s = 0; s < 2; s++) pc.cells[s] = env.link[2 * p + s].data_out;
      tb_note("LINK_STATUS %08x: plane %d drained %llu cycles after its removal", poll.value, p,
              (unsigned long long)(pc.drained - pc.mark));
      pc.state = 6;
      return;
    case 6:
      if (env.now < pc.drained + RETURN_HOLD + 1000 || !apb_idle()) return;
      for (int s = 0; s < 2; s++)
        if (env.link[2 * p + s].data_out != pc.cells[s])
          tb_error("link %d sent %llu data cells after LINK_STATUS showed plane %d drained", 2 * p + s,
                   (unsigned long long)(env.link[2 * p + s].data_out - pc.cells[s]), p);
      tb_note("software returns plane %d after %llu cycles out, return hold %d", p,
              (unsigned long long)(env.now - pc.drained), RETURN_HOLD);
      apb_write(REG_LINK_ENABLE, link_enable_word(ALL_LINKS, ALL_PLANES));
      env.plane[p].disabled = 0;
      pc.mark = env.now;
      poll_restart();
      pc.state = 7;
      return;
    case 7:
      if (!poll_status()) {
        if (env.now > pc.mark + RETURN_MARGIN + 4 * STATUS_POLL) {
          tb_error("LINK_STATUS %08x: plane %d not in service %llu cycles after its return", poll.value, p,
                   (unsigned long long)(env.now - pc.mark));
          pc.state = 9;
        }
        return;
      }
      if ((poll.value & plane_links) != plane_links) return;
      pc.returned = poll.sampled;
      tb_note("LINK_STATUS %08x: plane %d in service, read %llu cycles after its return", poll.value, p,
              (unsigned long long)(pc.returned - pc.mark));
      for (int s = 0; s < 2; s++) pc.cells[s] = env.link[2 * p + s].data_out;
      pc.state = 8;
      return;
    case 8:
      if (env.now < pc.returned + 3000) return;
      window_close(&plane_window);
      end_traffic(t, cycle);
      pc.state = 10;
      return;
    default:
      return;
  }
}

static void plane_cancel_config(test_t *t) {
  (void)t;
  memset(&pc, 0, sizeof pc);
  memset(&plane_window, 0, sizeof plane_window);
  shaped_rates();
  apb_write(REG_HLT_RETURN_HOLD, RETURN_HOLD);
}

static int plane_cancel_finish(test_t *t) {
  int failed = window_check(&plane_window, t);
  int p = PLANE_UNDER_TEST;
  if (pc.state != 10) {
    tb_error("the plane sequence did not complete (state %d)", pc.state);
    return 1;
  }
  for (int s = 0; s < 2; s++)
    if (env.link[2 * p + s].data_out <= pc.cells[s]) {
      tb_error("link %d carried no data cell after plane %d returned", 2 * p + s, p);
      failed = 1;
    }
  if (env.model_device) return failed;
  return link_irq_check() || failed;
}

static void cfg_plane_cancel(test_t *t) {
  shaped_fabric(t);
  t->traffic_cycles = 200000;
  t->config = plane_cancel_config;
  t->step = plane_cancel_events;
  t->read = link_irq_read;
  t->finish = plane_cancel_finish;
}

/* Port rate changed on a drained port, and then on a loaded one */
/* Both new rates lie below the offered load, so the shaper sets the rate of every measured port */
enum { RATE_DRAINED_LANE = 2, RATE_LOADED_LANE = 4, RATE_DRAINED_NEW = 250, RATE_LOADED_NEW = 300, RESUME_GAP = 4000 };

static struct {
  int state;
  uint64_t mark;
  uint64_t drained;
} rc;

static rate_window_t rate_window[4];

static void port_rate_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  config_t *c = &env.cfg;
  int dut = c->dut_id;
  unsigned lane_bit = 1u << RATE_DRAINED_LANE;
  if (cycle < 0) return;
  for (int k = 0; k < 4; k++) window_watch(&rate_window[k]);
  if (rc.state == 9) {
    end_traffic(t, cycle);
    return;
  }
  switch (rc.state) {
    case 0:
      if (cycle < SETTLE) return;
      window_open(&rate_window[0], "before", 0x55);
      rc.mark = env.now;
      rc.state = 1;
      return;
    case 1:
      if (env.now < rc.mark + RATE_WINDOW) return;
      window_close(&rate_window[0]);
      tb_note("the packet processor and the peers stop sending from and to the port at lane %d", RATE_DRAINED_LANE);
      env.quiet_lanes = lane_bit;
      window_open(&rate_window[1], "drained", 0x55 & ~lane_bit);
      rc.mark = env.now;
      rc.state = 2;
      return;
    case 2:
      if (cycle % 256 || sb_pending_lanes(lane_bit)) {
        if (env.now > rc.mark + DRAIN_LIMIT * 4) {
          tb_error("the port at lane %d never drained (%d packets pending)", RATE_DRAINED_LANE,
                   sb_pending_lanes(lane_bit));
          rc.state = 9;
        }
        return;
      }
      tb_note("the port at lane %d drained after %llu cycles: LANE_ENABLE cleared, rate field %u written",
              RATE_DRAINED_LANE, (unsigned long long)(env.now - rc.mark), RATE_DRAINED_NEW);
      apb_write(REG_BREAKOUT, c->breakout[dut] | ((c->lane_enable[dut] & ~lane_bit) << 8));
      lane_rate[RATE_DRAINED_LANE] = RATE_DRAINED_NEW;
      write_port_rates();
      rc.drained = env.now;
      rc.state = 3;
      return;
    case 3:
      if (env.now < rc.mark + RATE_WINDOW || !apb_idle()) return;
      window_close(&rate_window[1]);
      tb_note("LANE_ENABLE set again for the port at lane %d", RATE_DRAINED_LANE);
      apb_write(REG_BREAKOUT, c->breakout[dut] | (c->lane_enable[dut] << 8));
      rc.state = 4;
      return;
    case 4:
      if (!apb_idle()) return;
      env.quiet_lanes = 0;
      rc.mark = env.now;
      rc.state = 5;
      return;
    case 5:
      if (env.now < rc.mark + RESUME_GAP) return;
      window_open(&rate_window[2], "after", 0x55);
      rc.mark = env.now;
      rc.state = 6;
      return;
    case 6:
      if (env.now < rc.mark + RATE_WINDOW) return;
      window_close(&rate_window[2]);
      tb_note("rate field of the loaded port at lane %d changed from %u to %u under traffic", RATE_LOADED_LANE,
              lane_rate[RATE_LOADED_LANE], RATE_LOADED_NEW);
      lane_rate[RATE_LOADED_LANE] = RATE_LOADED_NEW;
      write_port_rates();
      rc.mark = env.now;
      rc.state = 7;
      return;
    case 7:
      if (env.now < rc.mark + RESUME_GAP) return;
      window_open(&rate_window[3], "loaded change", 0x55);
      rc.mark = env.now;
      rc.state = 8;
      return;
    case 8:
      if (env.now < rc.mark + RATE_WINDOW) return;
      window_close(&rate_window[3]);
      end_traffic(t, cycle);
      rc.state = 10;
      return;
    default:
      return;
  }
}

static void port_rate_config(test_t *t) {
  (void)t;
  memset(&rc, 0, sizeof rc);
  memset(rate_window, 0, sizeof rate_window);
  shaped_rates();
}

static int port_rate_finish(test_t *t) {
  int failed = 0;
  if (rc.state != 10) {
    tb_error("the port rate sequence did not complete (state %d)", rc.state);
    failed = 1;
  }
  for (int k = 0; k < 4; k++) failed |= window_check(&rate_window[k], t);
  return failed;
}

static void cfg_port_rate(test_t *t) {
  shaped_fabric(t);
  t->host_load = 0.4;
  t->traffic_cycles = 200000;
  t->config = port_rate_config;
  t->step = port_rate_events;
  t->finish = port_rate_finish;
}

/* Class weights and the unicast and multicast split changed under saturation */
enum { WEIGHT_CLASSES = 3, WEIGHT_WINDOW = 30000, WEIGHT_SETTLE = 10000, WEIGHT_GAP = 4000, WEIGHT_QUEUE = 6 };

static const unsigned weights_before[WEIGHT_CLASSES] = {1, 1, 1};
static const unsigned weights_after[WEIGHT_CLASSES] = {2, 1, 1};
enum { SPLIT_UC_BEFORE = 1, SPLIT_MC_BEFORE = 1, SPLIT_UC_AFTER = 3, SPLIT_MC_AFTER = 1 };

typedef struct {
  uint64_t start;
  uint64_t cycles;
  uint64_t uc[MAX_CLASSES];
  uint64_t mc;
  int closed;
} share_window_t;

static share_window_t share[2];
static int weight_state;
static uint64_t weight_mark;

static void share_open(share_window_t *w) {
  w->start = env.now;
  memcpy(w->uc, env.class_cell_bytes[0], sizeof w->uc);
  w->mc = env.cell_bytes[1];
}

static void share_close(share_window_t *w) {
  w->cycles = env.now - w->start;
  for (int c = 0; c < MAX_CLASSES; c++) w->uc[c] = env.class_cell_bytes[0][c] - w->uc[c];
  w->mc = env.cell_bytes[1] - w->mc;
  w->closed = 1;
}

static void write_weights(const unsigned *weights, int uc, int mc) {
  uint32_t word = 0;
  for (int c = 0; c < WEIGHT_CLASSES; c++) word |= weights[c] << (8 * c);
  apb_write(REG_ING_CLASS_WEIGHT, word);
  apb_write(REG_ING_SCHED, 0x01000000u | ((unsigned)uc << 8) | ((unsigned)mc << 16));
  env.cfg.uc_weight = uc;
  env.cfg.mc_weight = mc;
}

/* Each unicast class and multicast come from lanes of their own, so that pause on one lane and class
   never holds up another class and every queue stays backlogged; -1 marks a multicast lane */
static const int weight_lane_class[NUM_LANES] = {0, 0, 1, 1, 2, -1, -1, -1};
static double weight_tokens[NUM_LANES];

static void weight_generate(void) {
  const double lane_bytes = 400e9 / 8.0 / 533e6 / NUM_LANES;
  int dut = env.cfg.dut_id;
  for (int lane = 0; lane < NUM_LANES; lane++) {
    weight_tokens[lane] += lane_bytes;
    if (weight_tokens[lane] > 2.0 * MAX_PACKET) weight_tokens[lane] = 2.0 * MAX_PACKET;
    if (weight_tokens[lane] <= 0 || env.host[lane].count >= WEIGHT_QUEUE) continue;
    int length = rng_range(&env.rng, env.test->min_size, env.test->max_size);
    packet_t *p;
    if (weight_lane_class[lane] < 0) {
      int group = env.group_list[rng_below(&env.rng, (uint32_t)env.group_count)];
      p = sb_new_mc_packet(dut, lane, group, (int)rng_below(&env.rng, WEIGHT_CLASSES), length);
    } else {
      int peer;
      do peer = (int)rng_below(&env.rng, (uint32_t)env.cfg.adapters);
      while (peer == dut);
      p = sb_new_packet(dut, lane, global_port(peer, 0), weight_lane_class[lane], length);
    }
    host_send(lane, p);
    weight_tokens[lane] -= length;
  }
}

static void weight_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  if (cycle < 0) return;
  if (env.generate) weight_generate();
  if (weight_state == 0 && cycle >= WEIGHT_SETTLE) {
    share_open(&share[0]);
    weight_mark = env.now;
    weight_state = 1;
  } else if (weight_state == 1 && env.now >= weight_mark + WEIGHT_WINDOW) {
    share_close(&share[0]);
    tb_note("class weights %u:%u:%u to %u:%u:%u and unicast to multicast %d:%d to %d:%d under traffic",
            weights_before[0], weights_before[1], weights_before[2], weights_after[0], weights_after[1],
            weights_after[2], SPLIT_UC_BEFORE, SPLIT_MC_BEFORE, SPLIT_UC_AFTER, SPLIT_MC_AFTER);
    write_weights(weights_after, SPLIT_UC_AFTER, SPLIT_MC_AFTER);
    weight_mark = env.now;
    weight_state = 2;
  } else if (weight_state == 2 && env.now >= weight_mark + WEIGHT_GAP) {
    share_open(&share[1]);
    weight_mark = env.now;
    weight_state = 3;
  } else if (weight_state == 3 && env.now >= weight_mark + WEIGHT_WINDOW) {
    share_close(&share[1]);
    end_traffic(t, cycle);
    weight_state = 4;
  }
}

static void weight_config(test_t *t) {
  (void)t;
  share[0].closed = share[1].closed = 0;
  weight_state = 0;
  memset(weight_tokens, 0, sizeof weight_tokens);

  /* Pause each source lane and class at 300 slots, so every class stays queued without filling the buffer */
  apb_write(REG_ING_XOFF, 300u | (200u << 16));
  write_weights(weights_before, SPLIT_UC_BEFORE, SPLIT_MC_BEFORE);
}

/* A deficit round robin serves each weight unit within one quantum and one packet of its share,
   so a share over B bytes is off by at most (quantum + packet) x total weight / B */
static int share_check(const test_t *t, const char *name, double seen, double programmed, double error) {
  int ok = fabs(seen - programmed) <= error;
  printf("make top-test %s: %s share %.4f against %.4f programmed, error %.4f: %s\n", t->name, name, seen, programmed,
         error, ok ? "met" : "missed");
  if (!ok) tb_error("%s share %.4f, programmed %.4f within %.4f", name, seen, programmed, error);
  return !ok;
}

static int weight_window_check(const test_t *t, const share_window_t *w, const unsigned *weights, int uc_weight,
                               int mc_weight, const char *phase) {
  int failed = 0;
  char name[64];
  if (!w->closed) {
    tb_error("share window %s never closed", phase);
    return 1;
  }
  uint64_t uc = 0;
  unsigned total_weight = 0;
  for (int c = 0; c < WEIGHT_CLASSES; c++) {
    uc += w->uc[c];
    total_weight += weights[c];
  }
  double per_unit = QUANTUM_BYTES + t->max_size;
  tb_note("window %s over %llu cycles: unicast %.1f Gb/s, multicast %.1f Gb/s sent to the links", phase,
          (unsigned long long)w->cycles, gbps(uc, w->cycles), gbps(w->mc, w->cycles));
  if (!uc || !w->mc) {
    tb_error("window %s carried no %s", phase, uc ? "multicast" : "unicast");
    return 1;
  }
  snprintf(name, sizeof name, "%s multicast", phase);
  failed |= share_check(t, name, (double)w->mc / (double)(uc + w->mc), (double)mc_weight / (uc_weight + mc_weight),
                        per_unit * (uc_weight + mc_weight) / (double)(uc + w->mc));
  for (int c = 0; c < WEIGHT_CLASSES; c++) {
    snprintf(name, sizeof name, "%s unicast class %d", phase, c);
    failed |= share_check(t, name, (double)w->uc[c] / (double)uc, (double)weights[c] / total_weight,
                          per_unit * total_weight / (double)uc);
  }
  return failed;
}

static int weight_finish(test_t *t) {
  int failed = weight_window_check(t, &share[0], weights_before, SPLIT_UC_BEFORE, SPLIT_MC_BEFORE, "before");
  failed |= weight_window_check(t, &share[1], weights_after, SPLIT_UC_AFTER, SPLIT_MC_AFTER, "after");
  return failed;
}

static void cfg_sched_weights(test_t *t) {
  t->adapters = 16;
  t->cell_size = 128;
  t->credit_size = 2048;
  t->classes = WEIGHT_CLASSES;
  t->lossless = 0x7;
  t->breakout = 0x7f;
  t->peer_breakout = 0x00;
  t->ports_per_peer = 1;
  t->min_size = 256;
  t->max_size = 1500;
  t->groups = 16;
  t->dut_member = 0.0;
  t->host_load = 0.0;
  t->peer_load = 0.2;
  t->loopback = 0.0;
  t->htx_ready = 1.0;
  t->link_ready = 0.25;
  t->pause_allowed = 1;
  t->traffic_cycles = 200000;
  t->config = weight_config;
  t->step = weight_events;
  t->finish = weight_finish;
}

/* A multicast group rewritten after its traffic has drained, with the scoreboard strict on both sets */
enum { GROUP_MC_LANE = 6, GROUP_SHAPED_LANES = 0x15, GROUP_REWRITES = 2, GROUP_RUN = 6000 };

static struct {
  int state;
  int rewrites;
  int group;
  int resumed_seen;
  uint64_t mark;
} gc;

static rate_window_t group_window;

static int pending_in_group(const packet_t *p) { return p->mc && p->group == gc.group; }

static void group_list_remove(int group) {
  for (int k = 0; k < env.group_count; k++)
    if (env.group_list[k] == group) {
      env.group_list[k] = env.group_list[env.group_count - 1];
      env.group_count--;
      return;
    }
}

/* Flip the device and two peers in or out of the group, keeping the device's copies on one lane */
static void group_rewrite(int group, int device_member) {
  group_t *g = &env.cfg.group[group];
  int dut = env.cfg.dut_id;
  for (int k = 0; k < 3; k++) {
    int a = dut;
    if (k) do a = (int)rng_below(&env.rng, (uint32_t)env.cfg.adapters);
      while (a == dut);
    int member = k ? !group_member(g, a) : device_member;
    if (member) {
      g->adapters[a / 32] |= 1u << (a % 32);
      g->lanes[a] = a == dut ? (uint8_t)(1u << GROUP_MC_LANE) : (uint8_t)group_lanes(-1, a);
    } else {
      g->adapters[a / 32] &= ~(1u << (a % 32));
      g->lanes[a] = 0;
    }
  }
  if (group_empty(g)) {
    int a = dut == 0 ? 1 : 0;
    g->adapters[a / 32] |= 1u << (a % 32);
    g->lanes[a] = (uint8_t)group_lanes(-1, a);
  }
}

static void group_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  if (cycle < 0) return;
  window_watch(&group_window);
  if (gc.state == 9) {
    end_traffic(t, cycle);
    return;
  }
  switch (gc.state) {
    case 0:
      if (cycle < SETTLE) return;
      window_open(&group_window, "group", GROUP_SHAPED_LANES);
      gc.mark = env.now;
      gc.state = 1;
      return;
    case 1:
      if (env.now < gc.mark + 2000) return;
      tb_note("every source stops sending to multicast group %d (%d packets pending)", gc.group,
              sb_pending_where(pending_in_group));
      group_list_remove(gc.group);
      gc.mark = env.now;
      gc.state = 2;
      return;
    case 2:
      if (cycle % 64) return;
      if (sb_pending_where(pending_in_group)) {
        if (env.now > gc.mark + DRAIN_LIMIT * 2) {
          tb_error("multicast group %d never drained (%d copies pending)", gc.group, sb_pending_where(pending_in_group));
          gc.state = 9;
        }
        return;
      }
      group_rewrite(gc.group, gc.rewrites % 2);
      tb_note("group %d drained after %llu cycles and rewritten, the device is %s member", gc.group,
              (unsigned long long)(env.now - gc.mark), group_member(&env.cfg.group[gc.group], env.cfg.dut_id) ? "a" : "no");
      write_group(gc.group);
      gc.state = 3;
      return;
    case 3:
      if (!apb_idle()) return;
      env.group_list[env.group_count++] = gc.group;
      gc.rewrites++;
      gc.resumed_seen = 0;
      gc.mark = env.now;
      gc.state = 4;
      return;
    case 4:
      if (!gc.resumed_seen && sb_pending_where(pending_in_group)) gc.resumed_seen = 1;
      if (env.now < gc.mark + GROUP_RUN) return;
      if (!gc.resumed_seen) tb_error("no packet of group %d was offered after rewrite %d", gc.group, gc.rewrites);
      if (gc.rewrites < GROUP_REWRITES) {
        gc.mark = env.now - 2000;
        gc.state = 1;
        return;
      }
      window_close(&group_window);
      end_traffic(t, cycle);
      gc.state = 10;
      return;
    default:
      return;
  }
}

static void group_config(test_t *t) {
  (void)t;
  memset(&gc, 0, sizeof gc);
  memset(&group_window, 0, sizeof group_window);
  int dut = env.cfg.dut_id;

  /* Send the device's multicast copies to one lane, which is not measured, and make it a member of the group */
  for (int k = 0; k < env.group_count; k++) {
    group_t *g = &env.cfg.group[env.group_list[k]];
    if (group_member(g, dut)) g->lanes[dut] = 1u << GROUP_MC_LANE;
  }
  gc.group = env.group_list[0];
  group_t *g = &env.cfg.group[gc.group];
  g->adapters[dut / 32] |= 1u << (dut % 32);
  g->lanes[dut] = 1u << GROUP_MC_LANE;
  shaped_rates();
}

static int group_finish(test_t *t) {
  int failed = window_check(&group_window, t);
  if (gc.state != 10) {
    tb_error("the group rewrites did not complete (state %d, %d rewrites)", gc.state, gc.rewrites);
    failed = 1;
  }
  tb_note("multicast: %llu copies delivered at peers, %llu at the device host", (unsigned long long)env.mc_delivered[0],
          (unsigned long long)env.mc_delivered[1]);
  return failed;
}

static void cfg_mc_group_drained(test_t *t) {
  shaped_fabric(t);
  t->adapters = 16;
  t->cell_size = 192;
  t->classes = 2;
  t->lossless = 0x3;
  t->ports_per_peer = 2;
  t->groups = 6;
  t->dut_member = 0.5;
  t->mc_share = 0.4;
  t->peer_mc_share = 0.1;
  t->peer_load = 1.25;
  t->host_load = 0.5;
  t->credit_size = 512;
  t->max_size = 1000;
  t->traffic_cycles = 200000;
  t->config = group_config;
  t->step = group_events;
  t->finish = group_finish;
}

/* A port map entry moved to another adapter after its traffic has drained and its credit aged */
enum { MOVE_TO_LANE = 4, AGING_WAIT = 0x1000 + 4200 + 1000, MOVE_RUN = 12000 };

static struct {
  int state;
  int port;
  int from;
  int to;
  int resumed_seen;
  uint64_t mark;
  uint32_t stale;
} mv;

static rate_window_t move_window;

static int pending_to_port(const packet_t *p) { return !p->mc && p->dst_port == mv.port; }

static int peer_index(int k) {
  for (int a = 0, n = 0; a < env.cfg.adapters; a++)
    if (a != env.cfg.dut_id && n++ == k) return a;
  return -1;
}

static void move_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  config_t *c = &env.cfg;
  if (cycle < 0) return;
  window_watch(&move_window);
  if (mv.state == 9) {
    end_traffic(t, cycle);
    return;
  }
  switch (mv.state) {
    case 0:
      if (cycle < SETTLE) return;
      window_open(&move_window, "move", 0x55);
      mv.mark = env.now;
      mv.state = 1;
      return;
    case 1:
      if (env.now < mv.mark + 4000) return;
      tb_note("the packet processor stops sending to port %d (adapter %d lane 0), %d packets pending", mv.port, mv.from,
              sb_pending_where(pending_to_port));
      c->lane_enable[mv.from] &= ~1u;
      mv.mark = env.now;
      mv.state = 2;
      return;
    case 2:
      if (cycle % 64) return;
      if (sb_pending_where(pending_to_port)) {
        if (env.now > mv.mark + DRAIN_LIMIT * 2) {
          tb_error("port %d never drained (%d packets pending)", mv.port, sb_pending_where(pending_to_port));
          mv.state = 9;
        }
        return;
      }
      tb_note("port %d drained after %llu cycles, waiting %d cycles for its credit to age", mv.port,
              (unsigned long long)(env.now - mv.mark), AGING_WAIT);
      mv.mark = env.now;
      mv.state = 3;
      return;
    case 3:
      if (env.now < mv.mark + AGING_WAIT || !apb_idle()) return;
      tb_note("port map entry %d moved from adapter %d lane 0 to adapter %d lane %d", mv.port, mv.from, mv.to,
              MOVE_TO_LANE);
      apb_write(REG_PORT_MAP + 4u * (unsigned)mv.port, 0x400u | ((unsigned)mv.to << 3) | MOVE_TO_LANE);
      mv.state = 4;
      return;
    case 4:
      if (!apb_idle()) return;
      c->port_map[mv.port].adapter = mv.to;
      c->port_map[mv.port].lane = MOVE_TO_LANE;
      c->lane_enable[mv.to] |= 1u << MOVE_TO_LANE;
      mv.mark = env.now;
      mv.state = 5;
      return;
    case 5:
      if (!mv.resumed_seen && sb_pending_where(pending_to_port)) mv.resumed_seen = 1;
      if (env.now < mv.mark + MOVE_RUN) return;
      if (!mv.resumed_seen) tb_error("no packet was offered to port %d after the move", mv.port);
      window_close(&move_window);
      end_traffic(t, cycle);
      mv.state = 10;
      return;
    default:
      return;
  }
}

static void move_config(test_t *t) {
  (void)t;
  memset(&mv, 0, sizeof mv);
  memset(&move_window, 0, sizeof move_window);
  mv.from = peer_index(0);
  mv.to = peer_index(1);
  mv.port = global_port(mv.from, 0);
  shaped_rates();
}

static void move_read(test_t *t) {
  (void)t;
  apb_read_to(REG_COUNTERS + 4u * CNT_VCA_GRANTS_STALE, &mv.stale);
}

static int move_finish(test_t *t) {
  int failed = window_check(&move_window, t);
  if (mv.state != 10) {
    tb_error("the port map move did not complete (state %d)", mv.state);
    failed = 1;
  }
  if (!env.model_device) tb_note("VCA_GRANTS_STALE %u after the move", mv.stale);
  return failed;
}

static void cfg_port_map_move(test_t *t) {
  shaped_fabric(t);
  t->ports_per_peer = 2;
  t->host_load = 0.6;
  t->traffic_cycles = 200000;
  t->config = move_config;
  t->step = move_events;
  t->read = move_read;
  t->finish = move_finish;
}

/* A lossless class made lossy and back while it is drained, with a lossless class beside it */
enum {
  TOGGLED_CLASS = 1,
  TOGGLED_LANE = 6,
  TOGGLE_XOFF = 2000,
  TOGGLE_XON = 1500,
  TOGGLE_RESERVE = 12000,
  TOGGLE_SHARED_XOFF = 12064,
  TOGGLE_SHARED_XON = 13000,
  TOGGLE_HOLD = 2000,
  TOGGLE_QUIET = 4096,
  TOGGLE_QUEUE = 4
};

static struct {
  int state;
  int phase;
  int injecting;
  int held_seen;
  uint64_t mark;
  uint64_t quiet_since;
  int last_pending;
  uint64_t pause_seen[3];
  uint32_t drops[3];
  uint32_t drop_now;
} lc2;

static rate_window_t toggle_window;

static int pending_toggled(const packet_t *p) {
  return !p->mc && p->src_adapter == env.cfg.dut_id && p->tclass == TOGGLED_CLASS;
}

static int pending_toggled_lossless(const packet_t *p) { return pending_toggled(p) && !p->lossy; }

/* Keep a few class packets queued on the toggled lane toward the blocked peer */
static void toggle_inject(void) {
  int peer = peer_index(0);
  if (!lc2.injecting || env.host[TOGGLED_LANE].count >= TOGGLE_QUEUE) return;
  int lanes[NUM_LANES], n = 0;
  for (int lane = 0; lane < NUM_LANES; lane += 2)
    if (global_port(peer, lane) >= 0) lanes[n++] = lane;
  if (!n) return;
  int port = global_port(peer, lanes[rng_below(&env.rng, (uint32_t)n)]);
  packet_t *p = sb_new_packet(env.cfg.dut_id, TOGGLED_LANE, port, TOGGLED_CLASS,
                              rng_range(&env.rng, env.test->min_size, env.test->max_size));
  host_send(TOGGLED_LANE, p);
}

static void block_peer(int on) {
  int peer = peer_index(0);
  for (int lane = 0; lane < NUM_LANES; lane++) {
    int port = global_port(peer, lane);
    if (port < 0) continue;
    if (on)
      env.blocked_ports[port / 32] |= 1u << (port % 32);
    else
      env.blocked_ports[port / 32] &= ~(1u << (port % 32));
  }
}

static uint64_t class_pause_bits(int tclass) {
  uint64_t bits = 0;
  for (int lane = 0; lane < NUM_LANES; lane++) bits |= 1ull << (8 * lane + tclass);
  return bits;
}

static void toggle_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  if (cycle < 0) return;
  if (lc2.state == 9) {
    end_traffic(t, cycle);
    return;
  }
  window_watch(&toggle_window);
  lc2.pause_seen[lc2.phase] |= env.pause_out;
  toggle_inject();
  switch (lc2.state) {
    case 0:
      if (cycle < SETTLE) return;
      window_open(&toggle_window, "toggle", 0x15);
      lc2.state = 1;
      return;
    case 1:
      tb_note("phase %d: class %d is %s, its traffic from lane %d waits for a peer that grants nothing", lc2.phase,
              TOGGLED_CLASS, (env.cfg.lossless >> TOGGLED_CLASS) & 1 ? "lossless" : "lossy", TOGGLED_LANE);
      block_peer(1);
      lc2.injecting = 1;
      lc2.held_seen = 0;
      lc2.mark = env.now;
      lc2.state = 2;
      return;
    case 2: {
      int lossless = (env.cfg.lossless >> TOGGLED_CLASS) & 1;
      if (!lc2.held_seen && cycle % 256 == 0 && apb_idle())
        apb_read_to(REG_COUNTERS + 4u * CNT_HRX_DROP_BUFFER, &lc2.drop_now);
      if (!lc2.held_seen) {
        int held = lossless ? (int)((env.pause_out >> (8 * TOGGLED_LANE + TOGGLED_CLASS)) & 1)
                            : lc2.drop_now > lc2.drops[lc2.phase ? lc2.phase - 1 : 0];
        if (held) {
          tb_note("phase %d: %s after %llu cycles", lc2.phase,
                  lossless ? "pause_out rose for the class" : "the buffer rule drops the class",
                  (unsigned long long)(env.now - lc2.mark));
          lc2.held_seen = 1;
          lc2.mark = env.now;
        } else if (env.now > lc2.mark + 40000) {
          tb_error("phase %d: class %d was neither paused nor dropped", lc2.phase, TOGGLED_CLASS);
          lc2.state = 9;
        }
        return;
      }
      if (env.now < lc2.mark + TOGGLE_HOLD) return;
      tb_note("phase %d: class %d stops, the peer grants again", lc2.phase, TOGGLED_CLASS);
      lc2.injecting = 0;
      block_peer(0);
      lc2.mark = env.now;
      lc2.last_pending = -1;
      lc2.state = 3;
      return;
    }
    case 3: {
      if (cycle % 256) return;
      int lossless = (env.cfg.lossless >> TOGGLED_CLASS) & 1;
      int pending = sb_pending_where(lossless ? pending_toggled_lossless : pending_toggled);
      if (pending != lc2.last_pending) {
        lc2.last_pending = pending;
        lc2.quiet_since = env.now;
      }
      if (env.now > lc2.mark + 4 * DRAIN_LIMIT) {
        tb_error("class %d never drained, %d packets pending", TOGGLED_CLASS, pending);
        lc2.state = 9;
        return;
      }

      /* A lossy class has drained once its pending count has not moved for longer than a credit round trip */
      if ((pending && lossless) || env.now < lc2.quiet_since + TOGGLE_QUIET || !apb_idle()) return;
      apb_read_to(REG_COUNTERS + 4u * CNT_HRX_DROP_BUFFER, &lc2.drops[lc2.phase]);
      if (lc2.phase == 2) {
        window_close(&toggle_window);
        end_traffic(t, cycle);
        lc2.state = 10;
        return;
      }
      unsigned next = lc2.phase == 0 ? env.cfg.lossless & ~(1u << TOGGLED_CLASS) : env.cfg.lossless | (1u << TOGGLED_CLASS);
      tb_note("class %d drained (%d lossy packets never delivered), LOSSLESS written %02x", TOGGLED_CLASS, pending, next);
      apb_write(REG_LOSSLESS, next);
      lc2.state = 4;
      return;
    }
    case 4:
      if (!apb_idle()) return;
      env.cfg.lossless ^= 1u << TOGGLED_CLASS;
      lc2.phase++;
      lc2.state = 1;
      return;
    default:
      return;
  }
}

static void toggle_config(test_t *t) {
  (void)t;
  memset(&lc2, 0, sizeof lc2);
  memset(&toggle_window, 0, sizeof toggle_window);
  env.quiet_lanes = 1u << TOGGLED_LANE;
  env.quiet_classes = 1u << TOGGLED_CLASS;
  env.cfg.lane_enable[peer_index(0)] = 0;
  apb_write(REG_ING_XOFF, TOGGLE_XOFF | (TOGGLE_XON << 16));
  apb_write(REG_ING_RESERVE, TOGGLE_RESERVE);
  apb_write(REG_ING_SHARED_XOFF, TOGGLE_SHARED_XOFF | (TOGGLE_SHARED_XON << 16));
  shaped_rates();
}

static int toggle_finish(test_t *t) {
  int failed = window_check(&toggle_window, t);
  uint64_t toggled = class_pause_bits(TOGGLED_CLASS);
  uint64_t neighbor = class_pause_bits(0);
  if (lc2.state != 10) {
    tb_error("the class changes did not complete (state %d, phase %d)", lc2.state, lc2.phase);
    return 1;
  }
  tb_note("pause_out seen %016llx lossless, %016llx lossy, %016llx lossless again; HRX_DROP_BUFFER %u, %u, %u at the "
          "ends of the phases",
          (unsigned long long)lc2.pause_seen[0], (unsigned long long)lc2.pause_seen[1],
          (unsigned long long)lc2.pause_seen[2], lc2.drops[0], lc2.drops[1], lc2.drops[2]);
  if (env.model_device) return failed;
  for (int k = 0; k < 3; k++) {
    if (lc2.pause_seen[k] & neighbor) {
      tb_error("phase %d: pause_out %016llx paused the lossless class 0 beside the change", k,
               (unsigned long long)lc2.pause_seen[k]);
      failed = 1;
    }
  }
  if (!(lc2.pause_seen[0] & toggled) || !(lc2.pause_seen[2] & toggled)) {
    tb_error("class %d was not paused while it was lossless", TOGGLED_CLASS);
    failed = 1;
  }
  if (lc2.pause_seen[1] & toggled) {
    tb_error("pause_out %016llx paused class %d while it was lossy", (unsigned long long)lc2.pause_seen[1],
             TOGGLED_CLASS);
    failed = 1;
  }
  if (lc2.drops[0] || lc2.drops[1] == 0 || lc2.drops[2] != lc2.drops[1]) {
    tb_error("HRX_DROP_BUFFER %u, %u, %u: expected drops only while class %d was lossy", lc2.drops[0], lc2.drops[1],
             lc2.drops[2], TOGGLED_CLASS);
    failed = 1;
  }
  return failed;
}

static void cfg_lossless_class(test_t *t) {
  shaped_fabric(t);
  t->adapters = 4;
  t->cell_size = 128;
  t->classes = 2;
  t->lossless = 0x3;
  t->host_load = 0.5;
  t->pause_allowed = 1;
  t->traffic_cycles = 300000;
  t->config = toggle_config;
  t->step = toggle_events;
  t->finish = toggle_finish;
}

/* Test table */
static test_t config_tests[] = {
    {.name = "cfg_link_return", .setup = cfg_link_return},
    {.name = "cfg_plane_cancel", .setup = cfg_plane_cancel},
    {.name = "cfg_port_rate", .setup = cfg_port_rate},
    {.name = "cfg_sched_weights", .setup = cfg_sched_weights},
    {.name = "cfg_mc_group_drained", .setup = cfg_mc_group_drained},
    {.name = "cfg_port_map_move", .setup = cfg_port_map_move},
    {.name = "cfg_lossless_class", .setup = cfg_lossless_class},
};

test_t *config_test_find(const char *name) {
  for (size_t i = 0; i < sizeof config_tests / sizeof config_tests[0]; i++)
    if (!strcmp(config_tests[i].name, name)) return &config_tests[i];
  return NULL;
}

void config_test_list(void) {
  for (size_t i = 0; i < sizeof config_tests / sizeof config_tests[0]; i++) printf("  %s\n", config_tests[i].name);
}
