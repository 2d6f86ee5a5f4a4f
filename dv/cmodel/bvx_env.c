/* Testbench environment over DPI */
#include <stdarg.h>
#include <stdlib.h>
#include <string.h>

#include "bvx_env.h"
#include "svdpi.h"

env_t env;
sizes_t sizes;

enum {
  PH_RESET = 0,
  PH_INIT,
  PH_CONFIG,
  PH_TRAFFIC,
  PH_DRAIN,
  PH_COUNTERS,
  PH_DONE
};

enum { RESET_CYCLES = 16, ERROR_LIMIT = 200, DRAIN_CHECK = 256, PERMIT_SETTLE = 2000 };

extern int plane_xoff_reaction;

static uint64_t base_verdicts[NUM_VERDICTS];

static const char *phase_name[] = {"reset", "init", "config", "traffic", "drain", "counters", "done"};
static int verdict_counter[NUM_HOST_VERDICTS] = {0, CNT_HRX_DROP_LENGTH, CNT_HRX_DROP_PORT, CNT_HRX_DROP_CLASS,
                                                 CNT_HRX_DROP_GROUP, CNT_HRX_DROP_ERROR};

/* Reporting */
void tb_error(const char *fmt, ...) {
  va_list ap;
  env.errors++;
  if (env.errors > 50) return;
  printf("ERROR [%llu] ", (unsigned long long)env.now);
  va_start(ap, fmt);
  vprintf(fmt, ap);
  va_end(ap);
  printf("\n");
  fflush(stdout);
}

void tb_note(const char *fmt, ...) {
  va_list ap;
  printf("[%llu] ", (unsigned long long)env.now);
  va_start(ap, fmt);
  vprintf(fmt, ap);
  va_end(ap);
  printf("\n");
  fflush(stdout);
}

double gbps(uint64_t bytes, uint64_t cycles) { return cycles ? (double)bytes * 8.0 * 0.533 / (double)cycles : 0.0; }

/* Register access queue */
enum { APB_WRITE, APB_READ, APB_READ_TO, APB_PROBE, APB_CHECK, APB_CHECK_WRITE };

typedef struct {
  int kind;
  uint32_t addr;
  uint32_t data;
  uint32_t mask;
  uint32_t *dest;
  uint64_t *snapshot;
  const uint64_t *source;
  int expect_error;
  uint64_t at_cycle;
  int chained;
  int in_reset;
  uint64_t issued;
  apb_done_t done;
  char what[48];
} apb_op_t;

static apb_op_t apb_queue[4096];
static int apb_head;
static int apb_tail;
static apb_op_t apb_current;

/* Back-to-back chain being queued, and the access phase of the last completed access */
static int apb_chain_open;
static int apb_chain_in_reset;
static uint64_t apb_chain_at;
static uint64_t apb_last_access;
static apb_op_t *apb_last_pushed;

static apb_op_t *apb_push(int kind, uint32_t addr) {
  apb_op_t *op = &apb_queue[apb_tail];
  apb_tail = (apb_tail + 1) % 4096;
  if (apb_tail == apb_head) tb_error("register access queue overflow");
  memset(op, 0, sizeof *op);
  op->kind = kind;
  op->addr = addr;
  if ((kind == APB_WRITE || kind == APB_CHECK_WRITE) && addr == REG_IRQ_STATUS) env.irq_status_written = 1;
  op->at_cycle = UINT64_MAX;

  /* Time the first access of a chain and tie the others to it */
  if (apb_chain_open) {
    op->chained = apb_chain_open > 1;
    op->in_reset = apb_chain_in_reset;
    if (apb_chain_open == 1) op->at_cycle = apb_chain_at;
    apb_chain_open = 2;
  }
  apb_last_pushed = op;
  return op;
}

/* Hand the outcome of the access queued last to the test */
void apb_then(apb_done_t done) {
  if (apb_last_pushed) apb_last_pushed->done = done;
}

int apb_queued(void) { return (apb_tail - apb_head + 4096) % 4096; }

void apb_chain_begin(uint64_t at_cycle, int in_reset) {
  apb_chain_open = 1;
  apb_chain_at = at_cycle;
  apb_chain_in_reset = in_reset;
}

void apb_chain_end(void) { apb_chain_open = 0; }

/* Read or write whose outcome is checked, pslverr included */
void apb_check_read(uint32_t addr, uint32_t expect, uint32_t mask, int expect_error, const char *what) {
  apb_op_t *op = apb_push(APB_CHECK, addr);
  op->data = expect;
  op->mask = mask;
  op->expect_error = expect_error;
  snprintf(op->what, sizeof op->what, "%s", what);
}

void apb_check_write(uint32_t addr, uint32_t data, int expect_error, const char *what) {
  apb_op_t *op = apb_push(APB_CHECK_WRITE, addr);
  op->data = data;
  op->expect_error = expect_error;
  snprintf(op->what, sizeof op->what, "%s", what);
}

void apb_write(uint32_t addr, uint32_t data) { apb_push(APB_WRITE, addr)->data = data; }

void apb_read(uint32_t addr, uint32_t expect, uint32_t mask, const char *what) {
  apb_op_t *op = apb_push(APB_READ, addr);
  op->data = expect;
  op->mask = mask;
  snprintf(op->what, sizeof op->what, "%s", what);
}

void apb_read_to(uint32_t addr, uint32_t *dest) { apb_push(APB_READ_TO, addr)->dest = dest; }

/* Read a counter and note a model count as the read completes */
static void apb_read_with(uint32_t addr, uint32_t *dest, uint64_t *snapshot, const uint64_t *source) {
  apb_op_t *op = apb_push(APB_READ_TO, addr);
  op->dest = dest;
  op->snapshot = snapshot;
  op->source = source;
}

void apb_probe(uint32_t addr, int expect_error, uint64_t at_cycle) {
  apb_op_t *op = apb_push(APB_PROBE, addr);
  op->expect_error = expect_error;
  op->at_cycle = at_cycle;
}

void apb_probe_value(uint32_t addr, uint32_t expect, uint64_t at_cycle) {
  apb_op_t *op = apb_push(APB_PROBE, addr);
  op->data = expect;
  op->at_cycle = at_cycle;
}

int apb_idle(void) {
  if (env.model_device) apb_head = apb_tail;
  return apb_head == apb_tail && !env.apb_outstanding;
}

/* Hand the next access to the APB driver task; it completes two cycles later */
int bvx_apb_poll(svBitVecVal *addr, svBitVecVal *data, svBit *write) {
  if (env.model_device || env.apb_outstanding || apb_head == apb_tail) return 0;
  apb_op_t *op = &apb_queue[apb_head];
  if (env.phase == PH_RESET && !op->in_reset) return 0;
  if (op->at_cycle != UINT64_MAX && (int64_t)op->at_cycle != env.run_cycle + 2) {
    if (op->at_cycle < (uint64_t)(env.run_cycle + 2) && env.run_cycle + 2 > 0)
      tb_error("APB %s of %04x due in cycle %llu after reset, cycle %lld has passed", op->what, op->addr,
               (unsigned long long)op->at_cycle, (long long)(env.run_cycle + 2));
    else
      return 0;
  }

  /* A chained access must take its setup phase in the cycle after the previous access phase */
  if (op->chained && env.now != apb_last_access)
    tb_error("APB %s of %04x not back to back: setup %llu cycles after the previous access phase", op->what,
             op->addr, (unsigned long long)(env.now - apb_last_access + 1));
  apb_current = *op;
  apb_current.at_cycle = (uint64_t)(env.run_cycle + 2);
  apb_current.issued = env.now;
  apb_current.in_reset = env.phase == PH_RESET;
  apb_head = (apb_head + 1) % 4096;
  env.apb_outstanding = 1;
  *addr = op->addr;
  *data = op->data;
  *write = op->kind == APB_WRITE || op->kind == APB_CHECK_WRITE;
  return 1;
}

void bvx_apb_complete(const svBitVecVal *rdata, svBit slverr) {
  apb_op_t *op = &apb_current;
  uint32_t value = *rdata;
  env.apb_outstanding = 0;
  apb_last_access = op->issued + 2;
  env.apb_accesses++;
  if (op->chained) env.apb_back_to_back++;
  if (op->done) op->done(value, slverr, op->issued + 2);

  /* Check the outcome of a checked access, in reset and initialization as after */
  if (op->kind == APB_CHECK || op->kind == APB_CHECK_WRITE) {
    int write = op->kind == APB_CHECK_WRITE;
    char when[40];
    if (op->in_reset)
      snprintf(when, sizeof when, "set up in reset");
    else
      snprintf(when, sizeof when, "in cycle %lld after reset", (long long)op->at_cycle);
    int wrong = slverr != op->expect_error || (slverr && value != 0) ||
                (!write && !slverr && (value & op->mask) != (op->data & op->mask));
    if (wrong)
      tb_error("APB %s %s of %04x %s: pslverr %d prdata %08x, expected pslverr %d%s%08x", op->what,
               write ? "write" : "read", op->addr, when, slverr, value, op->expect_error,
               op->expect_error ? " prdata " : (write ? " prdata any, wrote " : " prdata "),
               op->expect_error ? 0u : op->data & (write ? 0xffffffffu : op->mask));
    else
      env.apb_checked++;
    if (!slverr && write && op->addr == REG_RESTART_CONFIG) dut_restart_enable((int)(op->data & 1));
    if (!slverr && write && op->addr == REG_BREAKOUT) sb_ports_written(op->data);
    return;
  }
  if (op->kind == APB_PROBE && op->addr != REG_ID) {
    if (slverr || value != op->data)
      tb_error("APB read of %04x completing in cycle %llu after reset: pslverr %d prdata %08x, expected %08x", op->addr,
               (unsigned long long)op->at_cycle, slverr, value, op->data);
    else
      tb_note("APB read of %04x completing in cycle %llu after reset: %08x as expected", op->addr,
              (unsigned long long)op->at_cycle, value);
    return;
  }
  if (op->kind == APB_PROBE) {
    if (slverr != op->expect_error || (slverr && value != 0) || (!slverr && value != ID_VALUE))
      tb_error("APB read of ID completing in cycle %llu: pslverr %d prdata %08x, expected pslverr %d prdata %08x",
               (unsigned long long)op->at_cycle, slverr, value, op->expect_error, op->expect_error ? 0 : ID_VALUE);
    else
      tb_note("APB read of ID completing in cycle %llu after reset: pslverr %d as expected",
              (unsigned long long)op->at_cycle, slverr);
    return;
  }
  if (slverr) {
    tb_error("APB %s of %04x refused with pslverr in cycle %llu after reset", op->kind == APB_WRITE ? "write" : "read",
             op->addr, (unsigned long long)op->at_cycle);
    return;
  }
  if (op->kind == APB_WRITE && op->addr == REG_RESTART_CONFIG) dut_restart_enable((int)(op->data & 1));
  if (op->kind == APB_WRITE && op->addr == REG_RESTART_LIMIT) dut_restart_limit_write(op->data & 0xffffu);
  if (op->kind == APB_WRITE && op->addr == REG_BREAKOUT) sb_ports_written(op->data);
  if (op->kind == APB_READ && (value & op->mask) != (op->data & op->mask))
    tb_error("register %s at %04x reads %08x, expected %08x (mask %08x)", op->what, op->addr, value, op->data,
             op->mask);
  if (op->kind == APB_READ_TO) *op->dest = value;
  if (op->snapshot) *op->snapshot = *op->source;
}

/* Build the fabric and device configuration of a test */
static void configure(test_t *t) {
  config_t *c = &env.cfg;
  memset(c, 0, sizeof *c);
  c->adapters = t->adapters;
  c->dut_id = t->dut_id >= 0 ? t->dut_id : t->adapters > 2 ? (t->adapters * 5) / 8 : 1;
  c->cell_size = t->cell_size;
  c->credit_size = t->credit_size;
  c->num_classes = t->classes;
  c->max_packet = MAX_PACKET;
  c->lossless = t->lossless;
  c->link_enable = (1u << NUM_LINKS) - 1;
  c->plane_enable = (1u << NUM_PLANES) - 1;
  c->restart_number = 1;
  c->aging_time = 0x1000;
  c->refresh_time = 0x2000;
  c->status_step = 0x400;
  c->balance_limit = 0x4000;
  c->skew_timeout = t->skew_timeout ? t->skew_timeout : 0x800;

  /* Number the ports of every adapter in a shuffled global order */
  int order[MAX_PORTS];
  for (int i = 0; i < NUM_PORTS; i++) order[i] = i;
  for (int i = NUM_PORTS - 1; i > 0; i--) {
    int j = (int)rng_below(&env.rng, (uint32_t)(i + 1));
    int x = order[i];
    order[i] = order[j];
    order[j] = x;
  }
  int next = 0;
  for (int a = 0; a < c->adapters; a++) {
    int is_dut = a == c->dut_id;
    c->breakout[a] = is_dut ? t->breakout : t->peer_breakout;
    int used = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) {
      if (port_first_lane(c->breakout[a], lane) != lane) continue;
      if (!is_dut && used >= t->ports_per_peer) break;
      if (next >= NUM_PORTS) break;
      c->lane_enable[a] |= 1u << lane;
      port_entry_t *e = &c->port_map[order[next++]];
      e->valid = 1;
      e->adapter = a;
      e->lane = lane;
      used++;
    }
  }

  /* Draw multicast groups with random members and lane sets */
  c->uc_weight = t->uc_weight ? t->uc_weight : 1;
  c->mc_weight = t->mc_weight ? t->mc_weight : 1;
  double member = c->adapters > 16 ? 6.0 / c->adapters : 0.4;
  for (int k = 0; k < t->groups; k++) {
    int g;
    do g = (int)rng_below(&env.rng, NUM_GROUPS);
    while (!group_empty(&c->group[g]));
    group_t *e = &c->group[g];
    for (int a = 0; a < c->adapters; a++)
      if (rng_chance(&env.rng, a == c->dut_id ? t->dut_member : member)) e->adapters[a / 32] |= 1u << (a % 32);
    if (group_empty(e)) {
      int a = (int)rng_below(&env.rng, (uint32_t)c->adapters);
      e->adapters[a / 32] |= 1u << (a % 32);
    }
    for (int a = 0; a < c->adapters; a++) {
      int ports = group_lanes(-1, a);
      if (!group_member(e, a) || !ports) continue;
      while (!(e->lanes[a] & ports)) e->lanes[a] = (uint8_t)(rng_next(&env.rng) & (unsigned)ports);
    }
    env.group_list[env.group_count++] = g;
  }
}

/* Queue the write of one multicast group entry into the device */
void write_group(int group) {
  const group_t *e = &env.cfg.group[group];
  for (int r = 0; r < 4; r++) apb_write(REG_MC_ADAPTERS + 4u * (unsigned)r, e->adapters[r]);
  apb_write(REG_MC_LANES, (uint32_t)(e->lanes[env.cfg.dut_id] & group_lanes(-1, env.cfg.dut_id)));
  apb_write(REG_MC_WRITE, (uint32_t)group);
}

static unsigned code_of(int value, int base) {
  unsigned code = 0;
  while ((base << code) < value) code++;
  return code;
}

/* Queue the bring-up sequence of the interface specification */
static void bring_up(void) {
  config_t *c = &env.cfg;
  apb_read(REG_ID, ID_VALUE, 0xffffffff, "ID");
  apb_read(REG_STATUS, 1, 1, "STATUS");
  apb_write(REG_ADAPTER, (unsigned)c->dut_id | (c->restart_number << 8));
  uint32_t cell_config = (c->cell_size == 128 ? 0u : c->cell_size == 192 ? 1u : 2u) |
                         (code_of(c->credit_size, 512) << 2) | ((unsigned)c->num_classes << 4) |
                         ((unsigned)c->max_packet << 16);
  apb_write(REG_CELL_CONFIG, cell_config);
  for (int r = 0; r < 4; r++) {
    uint32_t bits = 0;
    for (int b = 0; b < 32; b++)
      if (32 * r + b < c->adapters) bits |= 1u << b;
    apb_write(REG_ACTIVE_ADAPTERS + 4u * (unsigned)r, bits);
  }
  for (int port = 0; port < NUM_PORTS; port++) {
    port_entry_t *e = &c->port_map[port];
    if (e->valid) apb_write(REG_PORT_MAP + 4u * (unsigned)port, 0x400u | ((unsigned)e->adapter << 3) | (unsigned)e->lane);
  }
  for (int k = 0; k < env.group_count; k++) write_group(env.group_list[k]);
  if (c->uc_weight != 1 || c->mc_weight != 1)
    apb_write(REG_ING_SCHED, 0x10000000u | ((unsigned)c->uc_weight << 8) | ((unsigned)c->mc_weight << 16));
  apb_write(REG_VCA_TIMERS, (unsigned)c->aging_time | ((unsigned)c->refresh_time << 16));
  apb_write(REG_ERO_SKEW, (unsigned)c->skew_timeout);
  apb_write(REG_LOSSLESS, c->lossless);
  apb_write(REG_LINK_ENABLE, c->link_enable | (c->plane_enable << 16));
  apb_write(REG_BREAKOUT, c->breakout[c->dut_id] | (c->lane_enable[c->dut_id] << 8));
  if (env.restart_limit_write) apb_write(REG_RESTART_LIMIT, env.restart_limit);
  if (env.restart_on && !env.test->restart_late)
    apb_write(REG_RESTART_CONFIG, 1u | ((uint32_t)(env.restart_refresh > 0 ? env.restart_refresh : 0x1000) << 16));
  apb_read(REG_CELL_CONFIG, cell_config, 0x3fff00ff, "CELL_CONFIG");
  apb_read(REG_BREAKOUT, c->breakout[c->dut_id] | (c->lane_enable[c->dut_id] << 8), 0xff7f, "BREAKOUT");
  apb_read(REG_ADAPTER, (unsigned)c->dut_id | (c->restart_number << 8), 0xff7f, "ADAPTER");
}

/* Model counts since the last device reset */
static uint64_t base_accepted;
static uint64_t base_delivered_htx;
static uint32_t counters[NUM_COUNTERS];
static uint32_t link_counters[MAX_LINKS][NUM_LINK_COUNTERS];
static uint64_t cells_out_at_read[MAX_LINKS];
static uint64_t cells_used_at_read[MAX_LINKS];

static void read_counters(void) {
  for (int i = 0; i < NUM_COUNTERS; i++) apb_read_to(REG_COUNTERS + 4u * (unsigned)i, &counters[i]);
  for (int l = 0; l < NUM_LINKS; l++)
    for (int i = 0; i < NUM_LINK_COUNTERS; i++) {
      uint32_t addr = REG_LINK_COUNTERS + LINK_COUNTER_STRIDE * (unsigned)l + 4u * (unsigned)i;
      if (i == LCNT_CELLS_OUT)
        apb_read_with(addr, &link_counters[l][i], &cells_out_at_read[l], &env.link[l].cells_out);
      else if (i == LCNT_CELLS_IN)
        apb_read_with(addr, &link_counters[l][i], &cells_used_at_read[l], &env.link[l].cells_used);
      else
        apb_read_to(addr, &link_counters[l][i]);
    }
}

uint32_t env_counter(int index) { return counters[index]; }
uint64_t env_verdicts(int verdict) { return sb_dropped(verdict) - base_verdicts[verdict]; }
uint32_t env_link_counter(int link, int index) { return link_counters[link][index]; }

/* Compare device counters with the model */
static void check_counters(void) {
  uint64_t accepted = env.hrx_packets_accepted - base_accepted;
  if (counters[CNT_HRX_PACKETS] != (uint32_t)accepted)
    tb_error("HRX_PACKETS is %u, the model counts %llu host packets", counters[CNT_HRX_PACKETS],
             (unsigned long long)accepted);
  for (int v = 1; v < NUM_HOST_VERDICTS; v++) {
    uint64_t expect = sb_dropped(v) - base_verdicts[v];
    if (counters[verdict_counter[v]] != (uint32_t)expect)
      tb_error("drop counter %d is %u, the model predicts %llu", verdict_counter[v], counters[verdict_counter[v]],
               (unsigned long long)expect);
  }
  /* A lossy multicast packet may also be dropped at an egress, so its loss only bounds the count */
  uint64_t lossy = sb_lost_lossy_from_dut();
  uint64_t lossy_mc = sb_lost_lossy_mc_from_dut();
  if (counters[CNT_HRX_DROP_BUFFER] < (uint32_t)lossy || counters[CNT_HRX_DROP_BUFFER] > (uint32_t)(lossy + lossy_mc))
    tb_error("HRX_DROP_BUFFER is %u, the scoreboard misses %llu lossy unicast and %llu lossy multicast packets",
             counters[CNT_HRX_DROP_BUFFER], (unsigned long long)lossy, (unsigned long long)lossy_mc);
  uint64_t htx = env.delivered_packets[1] - base_delivered_htx;
  if (counters[CNT_EPS_PACKETS] != (uint32_t)htx)
    tb_error("EPS_PACKETS is %u, the monitor saw %llu packets", counters[CNT_EPS_PACKETS], (unsigned long long)htx);
  if (counters[CNT_EPS_DROPS] || env.tally.eps_drops)
    tb_note("EPS_DROPS is %u, the model counts %llu packets dropped toward ports out of service",
            counters[CNT_EPS_DROPS], (unsigned long long)env.tally.eps_drops);
  if (counters[CNT_EPS_DROPS] != (uint32_t)env.tally.eps_drops)
    tb_error("EPS_DROPS is %u, the model counts %llu packets dropped toward ports out of service",
             counters[CNT_EPS_DROPS], (unsigned long long)env.tally.eps_drops);
  for (int l = 0; l < NUM_LINKS; l++) {
    int64_t difference = (int64_t)link_counters[l][LCNT_CELLS_OUT] - (int64_t)(uint32_t)cells_out_at_read[l];
    if (!env.test->link_faults && (difference < -1 || difference > 1))
      tb_error("link %d: LNK_CELLS_OUT is %u, the plane took %llu cells", l, link_counters[l][LCNT_CELLS_OUT],
               (unsigned long long)cells_out_at_read[l]);
    difference = (int64_t)link_counters[l][LCNT_CELLS_IN] - (int64_t)(uint32_t)cells_used_at_read[l];
    if (!env.test->link_faults && (difference < -2 || difference > 0))
      tb_error("link %d: LNK_CELLS_IN is %u, the plane sent %llu good cells", l, link_counters[l][LCNT_CELLS_IN],
               (unsigned long long)cells_used_at_read[l]);
    if (!env.test->link_faults && (link_counters[l][LCNT_DOWN] || link_counters[l][LCNT_FLUSHED]))
      tb_error("link %d: LNK_DOWN %u and LNK_FLUSHED %u without a link fault", l, link_counters[l][LCNT_DOWN],
               link_counters[l][LCNT_FLUSHED]);
    if (link_counters[l][LCNT_RX_OVERFLOW])
      tb_error("link %d: LNK_RX_OVERFLOW is %u, the plane honored xoff within %d cycles", l,
               link_counters[l][LCNT_RX_OVERFLOW], plane_xoff_reaction);
    if (env.test->corrupt > 0 || env.test->corrupt_idle > 0 || env.test->link_faults || env.test->corrupt_control_only)
      continue;
    if (link_counters[l][LCNT_HEC_ERRORS] || link_counters[l][LCNT_CRC_ERRORS] || link_counters[l][LCNT_MISROUTED])
      tb_error("link %d counts %u HEC errors, %u CRC errors and %u misrouted cells, the planes sent none", l,
               link_counters[l][LCNT_HEC_ERRORS], link_counters[l][LCNT_CRC_ERRORS], link_counters[l][LCNT_MISROUTED]);
  }
}

/* Start or restart the device */
static void start_reset(void) {
  env.phase = PH_RESET;
  env.phase_time = env.now;
  env.rst_n = 0;
  env.generate = 0;
  env.reset_count++;
}

static void device_reset_effects(void) {
  sb_reset_dut();
  permit_dut_reset();
  planes_flush_dut();
  host_reset();
  dut_links_reset();
  for (int a = 0; a < env.cfg.adapters && !env.restart_on; a++)
    if (env.peer[a] && a != env.cfg.dut_id) adapter_forget(env.peer[a], env.cfg.dut_id);
  env.dut_restart_enabled = 0;
  env.dut_restart_limit = RESTART_LIMIT_RESET;
  memset(env.dut_has_record, 0, sizeof env.dut_has_record);
  for (int a = 0; a < MAX_ADAPTERS; a++) env.epoch_low[a] = -1;
  memset(env.first_seq_valid, 0, sizeof env.first_seq_valid);
  memset(&env.tally, 0, sizeof env.tally);
  ero_reset();
  memset(env.dut_granted, 0, sizeof env.dut_granted);
  memset(env.dut_flow_totals, 0, sizeof env.dut_flow_totals);
  memset(env.dut_sent_aged, 0, sizeof env.dut_sent_aged);
  memset(env.dut_grant_time, 0, sizeof env.dut_grant_time);
  memset(env.dut_status_time, 0, sizeof env.dut_status_time);
  if (env.model_device) env.peer[env.cfg.dut_id] = adapter_new(env.cfg.dut_id);
  for (int v = 0; v < NUM_VERDICTS; v++) base_verdicts[v] = sb_dropped(v);
  base_accepted = env.hrx_packets_accepted;
  base_delivered_htx = env.delivered_packets[1];
  apb_head = apb_tail = 0;
  apb_chain_open = 0;
  apb_last_pushed = NULL;
  env.apb_outstanding = 0;
}

static uint64_t traffic_start;
static int run_seed;

int env_seed(void) { return run_seed; }

int64_t env_traffic_cycle(void) { return env.phase == PH_TRAFFIC ? (int64_t)(env.now - traffic_start) : -1; }

/* Grants and flow status are dropped until a link is in service, so a stimulus can wait for every link */
enum { GATE_POLL = 16 };

static struct {
  int ready;
  int waiting;
  int64_t cycle;
  uint32_t status;
} gate;

/* Return the cycle of the stimulus, counted from the first in which every link read as in service, or -1 */
int64_t env_stimulus_cycle(void) {
  int64_t cycle = env_traffic_cycle();
  uint32_t links = (1u << NUM_LINKS) - 1;
  if (cycle < 0) return -1;
  if (gate.ready) return cycle - gate.cycle;
  if (gate.waiting && apb_idle()) {
    gate.waiting = 0;
    if ((gate.status & links) == links) {
      gate.ready = 1;
      gate.cycle = cycle;
      tb_note("every link in service in cycle %lld of traffic, the stimulus starts", (long long)cycle);
      return 0;
    }
  }
  if (!gate.waiting && cycle % GATE_POLL == 0) {
    apb_read_to(REG_LINK_STATUS, &gate.status);
    gate.waiting = 1;
  }
  return -1;
}

static void finish_test(int failed) {
  test_t *t = env.test;
  if (env.errors) failed = 1;
  env.phase = PH_DONE;
  env.flags |= 1u | (failed ? 0u : 2u);
  uint64_t sent = 0, data = 0, received = 0, data_in = 0, latency = 0;
  for (int l = 0; l < NUM_LINKS; l++) {
    sent += env.link[l].cells_out;
    data += env.link[l].data_out;
    received += env.link[l].cells_in;
    data_in += env.link[l].data_in;
    if (env.link[l].latency_max > latency) latency = env.link[l].latency_max;
  }
  uint64_t late = 0, skipped = 0, drops = 0;
  for (int a = 0; a < env.cfg.adapters; a++)
    if (env.peer[a] && a != env.cfg.dut_id) {
      late += env.peer[a]->late_cells;
      skipped += env.peer[a]->skipped;
      drops += env.peer[a]->packet_drops;
    }
  tb_note("peers: %llu late cells, %llu sequence numbers skipped, %llu partial packets dropped",
          (unsigned long long)late, (unsigned long long)skipped, (unsigned long long)drops);
  tb_note("links: the device sent %llu cells (%llu data) and received %llu cells besides idle ones (%llu data, "
          "largest fabric delay %llu cycles)",
          (unsigned long long)sent, (unsigned long long)data, (unsigned long long)received,
          (unsigned long long)data_in, (unsigned long long)latency);
  printf("%s %s: %d errors, %llu packets offered at host receive, %llu delivered from the device, %llu delivered "
         "to its host\n",
         failed ? "FAIL" : "PASS", t->name, env.errors, (unsigned long long)env.hrx_packets_accepted,
         (unsigned long long)env.delivered_packets[0], (unsigned long long)env.delivered_packets[1]);
  fflush(stdout);
}

/* Advance the test phases by one cycle */
static void phase_step(void) {
  test_t *t = env.test;
  uint64_t in_phase = env.now - env.phase_time;
  switch (env.phase) {
    case PH_RESET:
      if (in_phase >= (uint64_t)(env.reset_count > 1 && t->reset_cycles ? t->reset_cycles : RESET_CYCLES)) {
        env.rst_n = 1;
        env.phase = PH_INIT;
        env.phase_time = env.now;
        tb_note("reset released, initialization runs for %d cycles", INIT_CYCLES);
        if (t->reset_released) {
          t->reset_released(t);
        } else {
          apb_probe(REG_ID, 1, INIT_CYCLES - 2);
          apb_probe(REG_ID, 0, INIT_CYCLES);
        }
      }
      break;
    case PH_INIT:
      if (env.run_cycle >= INIT_CYCLES + 2 && apb_idle()) {
        env.phase = PH_CONFIG;
        env.phase_time = env.now;
        if (env.test->config) env.test->config(env.test);
        bring_up();
        tb_note("phase config: %d adapters, device is adapter %d, cell %d bytes, credit %d bytes, %d classes, "
                "breakout %02x",
                env.cfg.adapters, env.cfg.dut_id, env.cfg.cell_size, env.cfg.credit_size, env.cfg.num_classes,
                env.cfg.breakout[env.cfg.dut_id]);
      }
      break;
    case PH_CONFIG:
      if (apb_idle()) {
        env.phase = PH_TRAFFIC;
        env.phase_time = env.now;
        env.generate = 1;
        traffic_start = env.now;
        memset(&gate, 0, sizeof gate);
        env.window_start = 0;
        tb_note("phase traffic for %d cycles", t->traffic_cycles);
      }
      break;
    case PH_TRAFFIC:
      if (t->reset_at && env.reset_count == 1 && in_phase == (uint64_t)t->reset_at) {
        tb_note("asserting reset in mid-traffic with %d packets in flight", sb_pending());
        start_reset();
        device_reset_effects();
        if (t->reset_started) t->reset_started(t);
        break;
      }
      if (t->measure && !env.window_start &&
          in_phase >= (uint64_t)(t->measure_from ? t->measure_from : t->traffic_cycles / 2)) {
        env.window_start = env.now;
        env.window_bytes[0] = env.delivered_bytes[0];
        env.window_bytes[1] = env.delivered_bytes[1];
        env.window_packets[0] = env.delivered_packets[0];
        env.window_packets[1] = env.delivered_packets[1];
        env.window_offered[0] = env.offered_bytes[0];
        env.window_offered[1] = env.offered_bytes[1];
        env.window_cell_bytes[0] = env.cell_bytes[0];
        env.window_cell_bytes[1] = env.cell_bytes[1];
        memcpy(env.window_source_bytes, env.source_bytes, sizeof env.source_bytes);
      }
      if (in_phase % 10000 == 0 && in_phase)
        tb_note("traffic: %llu host packets taken, %llu delivered from the device, %llu to its host, %d pending",
                (unsigned long long)env.hrx_packets_accepted, (unsigned long long)env.delivered_packets[0],
                (unsigned long long)env.delivered_packets[1], sb_pending());
      if (in_phase >= (uint64_t)t->traffic_cycles) {
        if (t->measure) {
          uint64_t cycles = env.now - env.window_start;
          env.window_bytes[0] = env.delivered_bytes[0] - env.window_bytes[0];
          env.window_bytes[1] = env.delivered_bytes[1] - env.window_bytes[1];
          env.window_packets[0] = env.delivered_packets[0] - env.window_packets[0];
          env.window_packets[1] = env.delivered_packets[1] - env.window_packets[1];
          env.window_offered[0] = env.offered_bytes[0] - env.window_offered[0];
          env.window_offered[1] = env.offered_bytes[1] - env.window_offered[1];
          env.window_cell_bytes[0] = env.cell_bytes[0] - env.window_cell_bytes[0];
          env.window_cell_bytes[1] = env.cell_bytes[1] - env.window_cell_bytes[1];
          for (int a = 0; a < MAX_ADAPTERS; a++) env.window_source_bytes[a] = env.source_bytes[a] - env.window_source_bytes[a];
          env.window_start = cycles;
        }
        env.generate = 0;
        env.phase = PH_DRAIN;
        env.phase_time = env.now;
        env.last_progress = env.now;
        tb_note("phase drain: %d packets pending", sb_pending());
      }
      break;
    case PH_DRAIN:
      if (in_phase % DRAIN_CHECK) break;
      /* Let the last done reports and permit returns cross the planes before the pools are checked */
      if (sb_pending() == 0 && env.permit_on && env.now < env.last_progress + PERMIT_SETTLE) break;
      if (sb_pending() == 0 || env.now > env.last_progress + (uint64_t)t->drain_cycles) {
        if (sb_pending()) tb_note("drain made no progress for %d cycles", t->drain_cycles);
        env.phase = PH_COUNTERS;
        env.phase_time = env.now;
        read_counters();
        if (t->read) t->read(t);
      }
      break;
    case PH_COUNTERS:
      if (apb_idle()) {
        int failed = t->finish ? t->finish(t) : 0;
        if (!env.model_device)
          tb_note("device counters: HRX_PACKETS %u, IBM_ENQUEUED %u, DSP_PACKETS %u, ECS_GRANTS %u, VCA_GRANTS %u, "
                  "EOQ_CELLS %u, EOQ_PACKETS %u, ERO_SKIPPED %u, ERO_LATE %u, ERO_PACKET_DROPS %u, EPS_PACKETS %u",
                  counters[CNT_HRX_PACKETS], counters[CNT_IBM_ENQUEUED], counters[CNT_DSP_PACKETS],
                  counters[CNT_ECS_GRANTS], counters[CNT_VCA_GRANTS], counters[CNT_EOQ_CELLS],
                  counters[CNT_EOQ_PACKETS], counters[CNT_ERO_SKIPPED], counters[CNT_ERO_LATE],
                  counters[CNT_ERO_PACKET_DROPS], counters[CNT_EPS_PACKETS]);
        if (!env.model_device)
          tb_note("host drops: length %u (model %llu), port %u (%llu), class %u (%llu), group %u (%llu), error %u (%llu), "
                  "buffer %u",
                  counters[CNT_HRX_DROP_LENGTH], (unsigned long long)(sb_dropped(VERDICT_LENGTH) - base_verdicts[1]),
                  counters[CNT_HRX_DROP_PORT], (unsigned long long)(sb_dropped(VERDICT_PORT) - base_verdicts[2]),
                  counters[CNT_HRX_DROP_CLASS], (unsigned long long)(sb_dropped(VERDICT_CLASS) - base_verdicts[3]),
                  counters[CNT_HRX_DROP_GROUP], (unsigned long long)(sb_dropped(VERDICT_GROUP) - base_verdicts[4]),
                  counters[CNT_HRX_DROP_ERROR], (unsigned long long)(sb_dropped(VERDICT_ERROR) - base_verdicts[5]),
                  counters[CNT_HRX_DROP_BUFFER]);
        if (!env.model_device) {
          uint64_t low, high;
          rebase_skips(&low, &high);
          tb_note("model: %llu to %llu sequence numbers skipped by rebasing, %llu data cells lost toward the device",
                  (unsigned long long)low, (unsigned long long)high, (unsigned long long)env.lost_to_dut);
        }
        sb_final_check();
        if (!env.model_device) check_counters();
        finish_test(failed);
      }
      break;
    default:
      break;
  }
  if (env.errors > ERROR_LIMIT && env.phase != PH_DONE) {
    tb_note("stopping after %d errors", env.errors);
    finish_test(1);
  }
}

static beat_t beat_from(const svBitVecVal *v, int index) {
  beat_t b;
  b.lo = (uint64_t)v[4 * index] | ((uint64_t)v[4 * index + 1] << 32);
  b.hi = (uint64_t)v[4 * index + 2] | ((uint64_t)v[4 * index + 3] << 32);
  return b;
}

static void beat_into(svBitVecVal *v, int index, beat_t b) {
  v[4 * index] = (svBitVecVal)b.lo;
  v[4 * index + 1] = (svBitVecVal)(b.lo >> 32);
  v[4 * index + 2] = (svBitVecVal)b.hi;
  v[4 * index + 3] = (svBitVecVal)(b.hi >> 32);
}

static uint64_t vec64(const svBitVecVal *v) { return (uint64_t)v[0] | ((uint64_t)v[1] << 32); }

/* Check the cell format of the model against the worked example */
static int check_cell_example(const char *dir) {
  char path[512];
  char key[64];
  char value[64];
  unsigned long field[16] = {0};
  const char *names[] = {"type", "src_adapter", "dst_adapter", "dst_port", "dst_lane", "class", "seq",
                         "packet_seq", "first", "last", "length", "hec", "crc"};
  char header[64] = "";
  snprintf(path, sizeof path, "%s/cell_example.txt", dir);
  FILE *f = fopen(path, "r");
  if (!f) {
    tb_error("cannot read %s", path);
    return 0;
  }
  while (fscanf(f, "%63s", key) == 1) {
    if (key[0] == '#') {
      int ch;
      while ((ch = fgetc(f)) != EOF && ch != '\n') continue;
      continue;
    }
    if (fscanf(f, "%63s", value) != 1) break;
    if (!strcmp(key, "header")) snprintf(header, sizeof header, "%s", value);
    for (int i = 0; i < 13; i++)
      if (!strcmp(key, names[i])) field[i] = strtoul(value, NULL, i >= 11 ? 16 : 0);
  }
  fclose(f);

  /* Build the example cell and compare */
  cell_t c;
  beat_t beats[MAX_CELL_BEATS + 2];
  char text[40];
  memset(&c, 0, sizeof c);
  c.h.type = field[0];
  c.h.src_adapter = field[1];
  c.h.dst_adapter = field[2];
  c.h.dst_port = field[3];
  c.h.dst_lane = field[4];
  c.h.tclass = field[5];
  c.h.seq = field[6];
  c.h.packet_seq = field[7];
  c.h.first = field[8];
  c.h.last = field[9];
  c.h.length = field[10];
  c.beats = payload_beats(&c.h);
  for (int i = 0; i < (int)c.h.length; i++) c.payload[i] = (uint8_t)i;
  int n = cell_serialize(&c, beats);
  snprintf(text, sizeof text, "%016llx%016llx", (unsigned long long)beats[0].hi, (unsigned long long)beats[0].lo);
  if (strcmp(text, header) || (beats[0].lo & 0xffff) != field[11] || (uint32_t)beats[n - 1].lo != field[12]) {
    tb_error("reference model cell format disagrees with the worked example: header %s, CRC %08x", text,
             (uint32_t)beats[n - 1].lo);
    return 0;
  }
  return 1;
}

/* Take the sizes of the configuration from the testbench, once before the test starts */
void bvx_tb_sizes(int links, int planes, int adapters, int ports, int groups, int ingress_slots, int egress_slots,
                  int window, int init_cycles, int adapter_bits, int port_bits, int group_bits) {
  sizes = (sizes_t){links, planes, adapters, ports, groups, ingress_slots, egress_slots, window, init_cycles,
                    adapter_bits, port_bits, group_bits};
}

/* Refuse sizes beyond the model's tables and tests larger than the configuration */
static int sizes_fit(const test_t *t) {
  if (sizes.links < 2 || sizes.links > MAX_LINKS || sizes.planes * 2 != sizes.links || sizes.adapters > MAX_ADAPTERS ||
      sizes.ports > MAX_PORTS || sizes.groups > MAX_GROUPS || sizes.window > MAX_WINDOW || sizes.init_cycles <= 0) {
    printf("configuration sizes outside the reference model: %d links, %d planes, %d adapters, %d ports\n", sizes.links,
           sizes.planes, sizes.adapters, sizes.ports);
    return 0;
  }
  if (t->adapters > sizes.adapters) {
    printf("test %s needs %d adapters, the configuration has %d\n", t->name, t->adapters, sizes.adapters);
    return 0;
  }
  return 1;
}

/* Start a test */
int bvx_tb_init(const char *name, int seed, int model_device, const char *cases, int trace) {
  memset(&env, 0, sizeof env);
  env.trace_packet = trace;
  env.model_device = model_device;

  /* Seed before the setup, because a random configuration draws its settings there */
  rng_seed(&env.rng, (uint64_t)seed);
  run_seed = seed;
  env.test = test_find(name);
  if (!env.test) {
    printf("unknown test %s, known tests:\n", name);
    test_list();
    return 0;
  }
  if (!sizes_fit(env.test)) return 0;

  /* Loads are shares of the host rate on sixteen links, so fewer links take a proportional share,
     because the fabric, not the host bus, then limits what the planes can carry */
  env.test->host_load *= (double)NUM_LINKS / MAX_LINKS;
  env.test->peer_load *= (double)NUM_LINKS / MAX_LINKS;
  tb_note("configuration of %d links in %d planes, %d adapters, %d ports, %d ingress and %d egress slots", NUM_LINKS,
          NUM_PLANES, sizes.adapters, NUM_PORTS, sizes.ingress_slots, sizes.egress_slots);
  env.run_cycle = -1;
  env.flush_adapter = -1;
  env.dut_restart_limit = RESTART_LIMIT_RESET;
  configure(env.test);
  planes_init();
  dut_links_reset();
  for (int l = 0; l < NUM_LINKS; l++) {
    env.link[l].lock = 1;
    env.link[l].ready_prob = env.test->link_ready;
  }
  for (int a = 0; a < env.cfg.adapters; a++)
    if (a != env.cfg.dut_id || model_device) env.peer[a] = adapter_new(a);
  tb_note("test %s, seed %d%s", name, seed, model_device ? ", reference model in place of the device" : "");
  if (sizes.adapter_bits != 7 || sizes.port_bits != 9 || sizes.group_bits != 12)
    tb_note("the worked cell example has the full-size field widths and is not checked in this configuration");
  else if (check_cell_example(cases))
    tb_note("reference model reproduces the worked cell example");
  start_reset();
  return 1;
}


/* Exchange every port with the device once per cycle */
void bvx_tb_cycle(svBit hrx_tready, svBit htx_tvalid, const svBitVecVal *htx_tdata, const svBitVecVal *htx_tkeep,
                  svBit htx_tlast, const svBitVecVal *htx_tdest, const svBitVecVal *htx_tuser,
                  const svBitVecVal *pause_out, const svBitVecVal *link_tx_data, const svBitVecVal *link_tx_valid,
                  svBit irq, svBit *rst_n, svBit *hrx_tvalid, svBitVecVal *hrx_tdata, svBitVecVal *hrx_tkeep,
                  svBit *hrx_tlast, svBitVecVal *hrx_tid, svBitVecVal *hrx_tuser, svBit *htx_tready,
                  svBitVecVal *pause_in, svBitVecVal *link_tx_ready, svBitVecVal *link_rx_data,
                  svBitVecVal *link_rx_valid, svBitVecVal *link_block_lock, svBitVecVal *flags) {
  static int rst_sampled_before;
  int rst_sampled = env.rst_n;
  unsigned tx_valid = link_tx_valid[0] & ((1u << NUM_LINKS) - 1);

  env.now++;
  if (rst_sampled)
    env.run_cycle++;
  else
    env.run_cycle = -1;
  if (env.model_device) {
    hrx_tready = rst_sampled && env.run_cycle >= INIT_CYCLES;
    htx_tvalid = 0;
    tx_valid = 0;
    irq = 0;
  }

  /* Check quiet ports during reset and initialization */
  int quiet = rst_sampled ? env.run_cycle < INIT_CYCLES
                          : (rst_sampled_before == 0 || env.test->reset_edge_checks) && env.now > 2;
  if (env.model_device) quiet = 0;
  if (quiet) {
    if (hrx_tready) tb_error("hrx_tready high in cycle %lld of reset or initialization", (long long)env.run_cycle);
    if (htx_tvalid) tb_error("htx_tvalid high during reset or initialization");
    if (vec64(pause_out)) tb_error("pause_out not zero during reset or initialization");
    if (tx_valid) tb_error("link_tx_valid %04x during reset or initialization", tx_valid);
    if (irq) tb_error("irq high during reset or initialization");
  }
  rst_sampled_before = rst_sampled;
  env.irq = env.model_device ? 0 : irq;
  env.pause_out = env.model_device ? 0 : vec64(pause_out);
  env.pause_seen |= env.pause_out;
  if (env.pause_out && !env.test->pause_allowed) {
    static int told;
    if (!told++) tb_error("pause_out is %016llx, the specification keeps it low in this release",
                          (unsigned long long)env.pause_out);
  }

  /* Take the handshakes of this edge */
  if (env.hrx_valid && hrx_tready && rst_sampled) {
    if (env.run_cycle == INIT_CYCLES) tb_note("host receive took a beat in cycle %d after reset", INIT_CYCLES);
    host_rx_accepted();
    env.hrx_valid = 0;
  } else if (env.hrx_valid && rst_sampled && env.phase == PH_TRAFFIC) {
    env.hrx_refused++;
  }
  if (env.hrx_valid && !hrx_tready && env.run_cycle == INIT_CYCLES && env.phase == PH_INIT) {
    tb_error("host receive refused a beat in cycle %d, the first cycle after initialization", INIT_CYCLES);
  }
  if (htx_tvalid && !env.htx_ready && rst_sampled) {
    if (!env.htx_since) {
      env.htx_since = env.now;
      env.htx_since_stalls = env.htx_stalls;
    }
    env.htx_stalls++;
  }
  if (htx_tvalid && env.htx_ready && rst_sampled) {
    uint64_t offered = env.htx_since ? env.htx_since : env.now;
    uint64_t stalls = env.htx_since ? env.htx_since_stalls : env.htx_stalls;
    uint8_t data[HOST_BYTES];
    uint8_t keep[HOST_BYTES / 8];
    for (int i = 0; i < HOST_BYTES; i++) data[i] = (uint8_t)(htx_tdata[i / 4] >> (8 * (i % 4)));
    for (int i = 0; i < HOST_BYTES / 8; i++) keep[i] = (uint8_t)(htx_tkeep[i / 4] >> (8 * (i % 4)));
    env.htx_since = 0;
    host_tx_beat(data, keep, htx_tlast, (int)(*htx_tdest & 7), *htx_tuser & 0xffff, offered, stalls);
  }
  for (int l = 0; l < NUM_LINKS; l++) {
    if (!((tx_valid >> l) & 1) || !rst_sampled) continue;
    if (env.link[l].ready)
      dut_link_tx_beat(l, beat_from(link_tx_data, l));
    else
      dut_link_tx_offer(l);
  }

  /* Run the models */
  if (env.test->step) env.test->step(env.test);
  if (env.generate) {
    host_generate();
    peers_generate();
  }
  if (env.phase >= PH_CONFIG && env.phase <= PH_COUNTERS)
    for (int a = 0; a < env.cfg.adapters; a++)
      if (env.peer[a]) adapter_step(env.peer[a]);
  planes_step();
  phase_step();

  /* Drive the device inputs for the next edge */
  *rst_n = (svBit)env.rst_n;
  if (env.phase == PH_INIT && env.run_cycle == INIT_CYCLES - 4) host_offer_first();
  /* Hold the offered beat on the bus until the device takes it */
  static svBitVecVal held_tdata[HOST_BYTES / 4];
  static svBitVecVal held_tkeep[HOST_BYTES / 32];
  static svBit held_tlast;
  static svBitVecVal held_tid;
  static svBitVecVal held_tuser;
  if (!env.hrx_valid && (env.phase >= PH_CONFIG || (env.phase == PH_INIT && env.run_cycle >= INIT_CYCLES - 4))) {
    uint8_t data[HOST_BYTES];
    uint8_t keep[HOST_BYTES / 8];
    int last = 0;
    int tid = 0;
    unsigned tuser = 0;
    if (host_rx_next(data, keep, &last, &tid, &tuser)) {
      env.hrx_valid = 1;
      for (int i = 0; i < HOST_BYTES / 4; i++)
        held_tdata[i] = (svBitVecVal)data[4 * i] | ((svBitVecVal)data[4 * i + 1] << 8) |
                        ((svBitVecVal)data[4 * i + 2] << 16) | ((svBitVecVal)data[4 * i + 3] << 24);
      for (int i = 0; i < HOST_BYTES / 32; i++)
        held_tkeep[i] = (svBitVecVal)keep[4 * i] | ((svBitVecVal)keep[4 * i + 1] << 8) |
                        ((svBitVecVal)keep[4 * i + 2] << 16) | ((svBitVecVal)keep[4 * i + 3] << 24);
      held_tlast = (svBit)last;
      held_tid = (svBitVecVal)tid;
      held_tuser = (svBitVecVal)tuser;
    }
  }
  for (int i = 0; i < HOST_BYTES / 4; i++) hrx_tdata[i] = held_tdata[i];
  for (int i = 0; i < HOST_BYTES / 32; i++) hrx_tkeep[i] = held_tkeep[i];
  *hrx_tlast = held_tlast;
  *hrx_tid = held_tid;
  *hrx_tuser = held_tuser;
  *hrx_tvalid = (svBit)env.hrx_valid;

  env.htx_ready = rng_chance(&env.rng, env.test->htx_ready);
  *htx_tready = (svBit)env.htx_ready;
  if (env.test->pause_rate > 0 && env.phase == PH_TRAFFIC) {
    for (int bit = 0; bit < 64; bit++) {
      int on = (int)((env.pause_in >> bit) & 1);
      if (!on && rng_chance(&env.rng, env.test->pause_rate)) {
        env.pause_in |= 1ULL << bit;
        env.pause_since[bit] = env.now;
        env.pause_stalls[bit] = env.htx_stalls;
      } else if (on && rng_chance(&env.rng, 0.01)) {
        env.pause_in &= ~(1ULL << bit);
      }
    }
  } else {
    env.pause_in = env.pause_in_hold;
  }
  pause_in[0] = (svBitVecVal)env.pause_in;
  pause_in[1] = (svBitVecVal)(env.pause_in >> 32);

  unsigned ready = 0, valid = 0, lock = 0;
  for (int l = 0; l < NUM_LINKS; l++) {
    dut_link_t *link = &env.link[l];
    beat_t beat = {0, 0};
    link->ready = rng_chance(&env.rng, link->ready_prob);
    ready |= (unsigned)link->ready << l;
    lock |= (unsigned)link->lock << l;
    if ((env.phase == PH_INIT && env.run_cycle < INIT_CYCLES - 1) ||
        (env.phase == PH_RESET && env.test->reset_edge_checks && env.reset_count > 1)) {
      beat.lo = rng_next(&env.rng);
      beat.hi = rng_next(&env.rng);
      valid |= (unsigned)rng_chance(&env.rng, 0.5) << l;
    } else if (env.phase != PH_RESET && env.run_cycle >= INIT_CYCLES - 1 && !env.model_device &&
               dut_link_rx_beat(l, &beat)) {
      valid |= 1u << l;
    }
    beat_into(link_rx_data, l, beat);
  }
  link_tx_ready[0] = ready;
  link_rx_valid[0] = valid;
  link_block_lock[0] = lock;

  flags[0] = env.flags;
  env.flags &= 3u;
}

/* Cycle limit for the testbench watchdog */
long long bvx_tb_limit(void) {
  test_t *t = env.test;
  return (long long)(RESET_CYCLES + INIT_CYCLES + 4000) * (t->reset_at ? 2 : 1) + t->traffic_cycles +
         t->drain_cycles + 30000;
}

void bvx_tb_timeout(void) {
  tb_error("watchdog: test %s still in phase %s after %llu cycles, %d packets pending", env.test->name,
           phase_name[env.phase], (unsigned long long)env.now, sb_pending());
  finish_test(1);
}
