/* Steady-state throughput */
#include <math.h>
#include <string.h>

#include "bvx_perf.h"

/* Cycles that the schedulers, links and reorder of both ends add to the planes' round trip */
enum { LOOP_MARGIN = 256 };

enum {
  SETTLE_BASE = 10000,
  SETTLE_LOOPS = 4,
  WINDOW_MIN = 15000,
  WINDOW_STEP = 1000,
  WINDOW_TAIL = 2000,
  OCCUPANCY_SAMPLES = 256,
  OCCUPANCY_MASK = 0x7fff
};

#define ERROR_LIMIT 0.0025
#define GBPS_PER_BYTE (8.0 * 0.533)
#define TARGET_BYTES (400.0 / GBPS_PER_BYTE)

/* Device counters of dropped packets and cells. ERO_SKIPPED is left out, because a rebase also skips numbers */
static const int drop_counters[] = {CNT_HRX_DROP_LENGTH, CNT_HRX_DROP_PORT,     CNT_HRX_DROP_CLASS,
                                    CNT_HRX_DROP_GROUP,  CNT_HRX_DROP_ERROR,    CNT_HRX_DROP_BUFFER,
                                    CNT_IBM_DROP_VOQ,    CNT_IBM_DROP_CLASS,    CNT_IBM_DROP_HEADROOM,
                                    CNT_DSP_MC_DROPS,    CNT_DSP_FLUSHES,       CNT_IBM_FLUSHED,
                                    CNT_ERO_LATE,        CNT_ERO_PACKET_DROPS};
#define DROP_COUNTERS ((int)(sizeof drop_counters / sizeof drop_counters[0]))

/* Device counters of the egress stages, from admission to host transmit */
static const int stage_counters[] = {CNT_EOQ_CELLS, CNT_EOQ_PACKETS, CNT_EPS_PACKETS, CNT_EOQ_STALLS};
#define STAGE_COUNTERS ((int)(sizeof stage_counters / sizeof stage_counters[0]))

typedef struct {
  uint64_t rx_bytes;
  uint64_t rx_packets;
  uint64_t tx_bytes;
  uint64_t tx_packets;
  uint64_t peer_drops;
  uint32_t counters[DROP_COUNTERS];
  uint32_t stages[STAGE_COUNTERS];
  uint32_t egress_occupancy;
} snapshot_t;

typedef struct {
  int size;
  int packets;
  int ports;
  double target;
  double peak;
  int loop;
  int settle;
  int window;
  int interval;
  double edge;
  double phase;
  double error;
  void (*events)(test_t *t);
  int taken;
  snapshot_t at[2];
  uint64_t pause_cycles;
  int samples;
  uint32_t occupancy[OCCUPANCY_SAMPLES];
} perf_t;

static perf_t perf;
int perf_steady_rule;

/* Select the steady-state rule for the throughput tests, from +steady */
void bvx_tb_steady(int on) { perf_steady_rule = on; }

static void perf_step(test_t *t);

/* Size the settling time and the window from the packet size and the credit loop */
void perf_plan(test_t *t) {
  perf_t *p = &perf;
  memset(p, 0, sizeof *p);
  p->size = t->min_size;
  p->packets = p->size <= HOST_BYTES;
  for (int lane = 0; lane < NUM_LANES; lane++)
    if (port_first_lane(t->breakout, lane) == lane) p->ports++;

  /* Express target and bus peak per cycle, in packets or in bytes */
  int beats = (p->size + HOST_BYTES - 1) / HOST_BYTES;
  double bus = (double)p->size / beats;
  if (p->packets) {
    p->target = 1.0;
    p->peak = 1.0;
    p->edge = p->ports;
  } else {
    p->target = bus < TARGET_BYTES ? bus : TARGET_BYTES;
    p->peak = bus;
    p->edge = (double)p->ports * p->size;
  }

  /* Bound a partial loop period by a rate that swings between zero and the bus peak */
  int slowest = (t->base_latency ? t->base_latency : 40) + t->skew;
  p->loop = 2 * slowest + LOOP_MARGIN;
  p->phase = p->loop * p->target * (1.0 - p->target / p->peak);

  double cycles = (p->edge + p->phase) / (ERROR_LIMIT * p->target);
  p->window = ((int)ceil(cycles / WINDOW_STEP) + 1) * WINDOW_STEP;
  if (p->window < WINDOW_MIN) p->window = WINDOW_MIN;
  p->error = (p->edge + p->phase) / (p->window * p->target);
  p->settle = SETTLE_BASE + SETTLE_LOOPS * p->loop;
  p->interval = p->window / OCCUPANCY_SAMPLES;

  p->events = t->step;
  t->step = perf_step;
  t->traffic_cycles = p->settle + p->window + WINDOW_TAIL;
}

static void take_snapshot(snapshot_t *s) {
  memset(s, 0, sizeof *s);
  for (int i = 0; i < NUM_LANES * MAX_CLASSES; i++) s->rx_bytes += env.host_stats[0][i][1];
  s->rx_packets = env.hrx_packets_accepted;
  s->tx_bytes = env.delivered_bytes[1];
  s->tx_packets = env.delivered_packets[1];
  for (int a = 0; a < env.cfg.adapters; a++)
    if (env.peer[a] && a != env.cfg.dut_id) s->peer_drops += env.peer[a]->packet_drops + env.peer[a]->late_cells;
  for (int k = 0; k < DROP_COUNTERS; k++)
    apb_read_to(REG_COUNTERS + 4u * (unsigned)drop_counters[k], &s->counters[k]);

  /* Read the stage counters in the same order at both edges, so each covers a window of the same length */
  for (int k = 0; k < STAGE_COUNTERS; k++)
    apb_read_to(REG_COUNTERS + 4u * (unsigned)stage_counters[k], &s->stages[k]);
  apb_read_to(REG_EGR_OCCUPANCY, &s->egress_occupancy);
}

/* Rate of one egress stage over the window, and the floor that the window error leaves of the target */
double perf_stage_rate(int stage) {
  const perf_t *p = &perf;
  if (p->taken != 2 || stage < 0 || stage >= STAGE_COUNTERS) return 0.0;
  return (double)(uint32_t)(p->at[1].stages[stage] - p->at[0].stages[stage]) / p->window;
}

double perf_floor(void) { return perf.target * (1.0 - perf.error); }

void perf_window(int *settle, int *window) {
  *settle = perf.settle;
  *window = perf.window;
}

/* Report the rate of each egress stage in the window, to show which stage falls behind */
static void report_stages(const perf_t *p) {
  const snapshot_t *a = &p->at[0];
  const snapshot_t *b = &p->at[1];
  double rate[STAGE_COUNTERS];
  for (int k = 0; k < STAGE_COUNTERS; k++) rate[k] = (double)(uint32_t)(b->stages[k] - a->stages[k]) / p->window;
  int growth = (int)(b->egress_occupancy & 0x3fffu) - (int)(a->egress_occupancy & 0x3fffu);
  tb_note("egress stages in the window: admission %.4f cells per cycle (waiting for a slot %.4f of cycles), output "
          "queues %.4f packets per cycle, host transmit %.4f packets per cycle, egress occupancy %+d slots",
          rate[0], rate[3], rate[1], rate[2], growth);
}

static void perf_step(test_t *t) {
  perf_t *p = &perf;
  if (p->events) p->events(t);
  int64_t cycle = env_traffic_cycle();
  if (cycle < p->settle || p->taken == 2) return;

  if (cycle == p->settle) {
    tb_note("steady state: window of %d cycles starts, credit loop %d cycles", p->window, p->loop);
    take_snapshot(&p->at[0]);
    p->taken = 1;
  }
  if (env.pause_out) p->pause_cycles++;

  /* Sample ingress occupancy across the window */
  int64_t offset = cycle - p->settle;
  if (offset % p->interval == 0 && p->samples < OCCUPANCY_SAMPLES)
    apb_read_to(REG_ING_OCCUPANCY, &p->occupancy[p->samples++]);

  if (offset == p->window) {
    take_snapshot(&p->at[1]);
    p->taken = 2;
  }
}

/* Fit a line to the occupancy samples and give its rise over the window and the standard error of that rise */
static void occupancy_growth(const perf_t *p, double *rise, double *spread) {
  double n = p->samples, mean_x = 0, mean_y = 0, sxx = 0, sxy = 0, residual = 0;
  *rise = 0.0;
  *spread = 0.0;
  if (p->samples < 3) return;
  for (int k = 0; k < p->samples; k++) {
    mean_x += (double)k * p->interval / n;
    mean_y += (double)(p->occupancy[k] & OCCUPANCY_MASK) / n;
  }
  for (int k = 0; k < p->samples; k++) {
    double x = (double)k * p->interval - mean_x;
    double y = (double)(p->occupancy[k] & OCCUPANCY_MASK) - mean_y;
    sxx += x * x;
    sxy += x * y;
  }
  double slope = sxy / sxx;
  for (int k = 0; k < p->samples; k++) {
    double x = (double)k * p->interval - mean_x;
    double y = (double)(p->occupancy[k] & OCCUPANCY_MASK) - mean_y;
    residual += (y - slope * x) * (y - slope * x);
  }
  *rise = slope * p->window;
  *spread = sqrt(residual / (n - 2) / sxx) * p->window;
}

int perf_finish(test_t *t) {
  perf_t *p = &perf;
  if (p->taken != 2 || p->samples < 2) {
    tb_error("%s: the measurement window of %d cycles after %d did not complete", t->name, p->window, p->settle);
    return 1;
  }
  const snapshot_t *a = &p->at[0];
  const snapshot_t *b = &p->at[1];

  /* Rates over the window */
  double rx, tx;
  if (p->packets) {
    rx = (double)(b->rx_packets - a->rx_packets) / p->window;
    tx = (double)(b->tx_packets - a->tx_packets) / p->window;
  } else {
    rx = (double)(b->rx_bytes - a->rx_bytes) / p->window;
    tx = (double)(b->tx_bytes - a->tx_bytes) / p->window;
  }
  double floor = p->target * (1.0 - p->error);

  /* Drops, pause and growth of the ingress buffer in the window */
  uint64_t drops = b->peer_drops - a->peer_drops;
  if (!env.model_device)
    for (int k = 0; k < DROP_COUNTERS; k++) {
      uint32_t delta = b->counters[k] - a->counters[k];
      if (delta) tb_note("counter %d rose by %u in the window", drop_counters[k], delta);
      drops += delta;
    }
  /* Count the buffer as growing when its fitted rise exceeds the error budget by three standard errors */
  double growth = 0.0, spread = 0.0;
  if (!env.model_device) occupancy_growth(p, &growth, &spread);
  int cells = (p->size + env.cfg.cell_size - 1) / env.cfg.cell_size;
  double slot_units = p->packets ? 1.0 / cells : (double)p->size / cells;
  double growth_limit = (p->edge + p->phase) / slot_units + 3.0 * spread;
  int steady = growth <= growth_limit;

  int ok = rx >= floor && tx >= floor && !drops && !p->pause_cycles && steady;
  if (!env.model_device) report_stages(p);
  if (p->packets)
    printf("make top-test %s: %d-byte packets, host receive %.4f packets per cycle, host transmit %.4f packets per "
           "cycle, target 1 packet per cycle less %.2f%% (%.4f), window %d cycles after %d (%d ports, credit loop %d "
           "cycles), ingress occupancy %+.1f slots (limit %.1f), %llu drops, %llu pause cycles: %s\n",
           t->name, p->size, rx, tx, 100.0 * p->error, floor, p->window, p->settle, p->ports, p->loop, growth,
           growth_limit, (unsigned long long)drops, (unsigned long long)p->pause_cycles, ok ? "met" : "missed");
  else
    printf("make top-test %s: %d-byte packets, host receive %.2f Gb/s, host transmit %.2f Gb/s, target %.1f Gb/s%s "
           "less %.2f%% (%.2f Gb/s), window %d cycles after %d (%d ports, credit loop %d cycles), ingress occupancy "
           "%+.1f slots (limit %.1f), %llu drops, %llu pause cycles: %s\n",
           t->name, p->size, rx * GBPS_PER_BYTE, tx * GBPS_PER_BYTE, p->target * GBPS_PER_BYTE,
           p->target < TARGET_BYTES ? " (host-bus bound, one packet segment per beat)" : "", 100.0 * p->error,
           floor * GBPS_PER_BYTE, p->window, p->settle, p->ports, p->loop, growth, growth_limit,
           (unsigned long long)drops, (unsigned long long)p->pause_cycles, ok ? "met" : "missed");
  return !ok;
}
