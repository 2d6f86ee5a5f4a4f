/* Steady-state throughput */
#ifndef BVX_PERF_H
#define BVX_PERF_H

#include "bvx_env.h"

extern int perf_steady_rule;

void perf_plan(test_t *t);
int perf_finish(test_t *t);

/* Egress stages read at the window edges, in this order */
enum { PERF_ADMISSION, PERF_OUTPUT_QUEUES, PERF_HOST_TRANSMIT, PERF_STALLS };

double perf_stage_rate(int stage);
double perf_floor(void);
void perf_window(int *settle, int *window);

#endif
