/* Top-level tests of the egress credit scheduler and the egress rate */
#include <math.h>
#include <string.h>

#include "bvx_env.h"
#include "bvx_perf.h"

/* One-beat packets between the device and seven peers */

/* Egress stages of the short window, read at its edges in the order of the steady-state rule */
static const int short_counters[] = {CNT_EOQ_CELLS, CNT_EOQ_PACKETS, CNT_EPS_PACKETS};
#define SHORT_COUNTERS ((int)(sizeof short_counters / sizeof short_counters[0]))

static struct {
  uint32_t at[2][SHORT_COUNTERS];
  uint64_t time[2];
  int taken;
} beat;

static void one_beat_events(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  if (t->steady || cycle < 0 || beat.taken == 2) return;
  int edge = cycle == t->traffic_cycles / 2 ? 0 : cycle == t->traffic_cycles - 1 ? 1 : -1;
  if (edge < 0) return;

  /* Read the stage counters at the edges of the window of host receive and transmit */
  for (int k = 0; k < SHORT_COUNTERS; k++) apb_read_to(REG_COUNTERS + 4u * (unsigned)short_counters[k], &beat.at[edge][k]);
  beat.time[edge] = env.now;
  beat.taken = edge + 1;
}

static int stage_check(const test_t *t, const char *stage, const char *unit, double rate, double floor) {
  int ok = rate >= floor;
  tb_note("%s: %s %.4f %s, floor %.4f: %s", t->name, stage, rate, unit, floor, ok ? "met" : "missed");
  if (!ok) tb_error("%s: %s carried %.4f %s, below %.4f", t->name, stage, rate, unit, floor);
  return !ok;
}

/* Every egress stage must carry one cell (one packet) per cycle, with the window rule of the other
   throughput tests: the steady-state error under +steady, else 0.99 over the second half of traffic */
static int one_beat_seven_finish(test_t *t) {
  int failed = 0;
  double admission, queues, transmit, floor;
  if (t->steady) {
    failed |= perf_finish(t);
    floor = perf_floor();
    admission = perf_stage_rate(PERF_ADMISSION);
    queues = perf_stage_rate(PERF_OUTPUT_QUEUES);
    transmit = perf_stage_rate(PERF_HOST_TRANSMIT);
  } else {
    uint64_t cycles = env.window_start;
    double rx = cycles ? (double)env.window_packets[0] / cycles : 0.0;
    double tx = cycles ? (double)env.window_packets[1] / cycles : 0.0;
    floor = 0.99;
    int ok = rx >= floor && tx >= floor;
    printf("make top-test %s: 64-byte packets, host receive %.4f packets per cycle delivered, host transmit %.4f "
           "packets per cycle, target 1 packet per cycle, over %llu cycles: %s\n",
           t->name, rx, tx, (unsigned long long)cycles, ok ? "met" : "missed");
    failed |= !ok;
    if (beat.taken != 2) {
      tb_error("%s: the stage counters were not read at both edges of the window", t->name);
      return 1;
    }
    double span = (double)(beat.time[1] - beat.time[0]);
    admission = (double)(uint32_t)(beat.at[1][0] - beat.at[0][0]) / span;
    queues = (double)(uint32_t)(beat.at[1][1] - beat.at[0][1]) / span;
    transmit = (double)(uint32_t)(beat.at[1][2] - beat.at[0][2]) / span;
  }
  if (env.model_device) return failed;
  failed |= stage_check(t, "egress admission (EOQ_CELLS)", "cells per cycle", admission, floor);
  failed |= stage_check(t, "output queues (EOQ_PACKETS)", "packets per cycle", queues, floor);
  failed |= stage_check(t, "host transmit (EPS_PACKETS)", "packets per cycle", transmit, floor);
  return failed;
}

/* Eight 50G ports at the device and at each peer, 64-byte packets in one 128-byte cell each. The peers keep
   16,000 packets pending, so that each of them always has packets queued for the device. */
static void tput_one_beat_seven_peers(test_t *t) {
  memset(&beat, 0, sizeof beat);
  t->adapters = 8;
  t->cell_size = 128;
  t->credit_size = 2048;
  t->classes = 4;
  t->breakout = 0x7f;
  t->peer_breakout = 0x7f;
  t->ports_per_peer = 8;
  t->min_size = t->max_size = 64;
  t->host_load = 1.2;
  t->peer_load = 1.2;
  t->peer_backlog = 16000;
  t->loopback = 0.0;
  t->htx_ready = 1.0;
  t->link_ready = 1.0;
  t->skew = 100;
  t->skew_timeout = 0x200;
  t->traffic_cycles = 30000;
  t->steady = 1;
  t->step = one_beat_events;
  t->finish = one_beat_seven_finish;
}

/* Test table */
static test_t egress_tests[] = {
    {.name = "tput_one_beat_seven_peers", .setup = tput_one_beat_seven_peers},
};

test_t *egress_test_find(const char *name) {
  for (size_t i = 0; i < sizeof egress_tests / sizeof egress_tests[0]; i++)
    if (!strcmp(egress_tests[i].name, name)) return &egress_tests[i];
  return NULL;
}

void egress_test_list(void) {
  for (size_t i = 0; i < sizeof egress_tests / sizeof egress_tests[0]; i++) printf("  %s\n", egress_tests[i].name);
}
