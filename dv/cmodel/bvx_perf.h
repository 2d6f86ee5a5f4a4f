/* Steady-state throughput */
#ifndef BVX_PERF_H
#define BVX_PERF_H

#include "bvx_env.h"

extern int perf_steady_rule;

void perf_plan(test_t *t);
int perf_finish(test_t *t);

#endif
