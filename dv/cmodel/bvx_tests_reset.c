/* Reset and peer reset tests */
#include <stdio.h>
#include <string.h>

#include "bvx_env.h"

enum {
  REG_ERR_FIRST = 0x00C8,
  IRQ_HOST_DROP = 2,
  IRQ_RESTART_NEW = 9,
  IRQ_RESTART_LIMIT = 12,
  PEER_RECORD = 0x1ff,
  PEER_RECORD_VALID = 1 << 8,
  PEER_PENDING = 1 << 10,
  PEER_OPEN = 1 << 11,
  TEST_RESTART_LIMIT = 16,
  RESET_CHAIN_AT = 1,
  PEER_CHECK_AT = 1000,
  PEER_POLL_DEPTH = 3,
  PEER_POLL_CYCLES = 12000,
  RESET_START_ALLOWANCE = 64,
  RESTART_SEND_ALLOWANCE = 64,
  LATE_KEPT = 8,
  IRQ_PLAN_ENTRIES = 16
};

static const uint32_t first_valid = 0x80000000u;

static uint32_t counter_address(int index) { return REG_COUNTERS + 4u * (uint32_t)index; }

static uint32_t error_record(int cause) { return first_valid | ((uint32_t)cause << 8); }

/* The time-out also records the adapter of the reset */
static uint32_t limit_record(int adapter) { return error_record(IRQ_RESTART_LIMIT) | ((uint32_t)adapter << 16); }

/* Level of irq expected after each write that enables or clears a cause */
typedef struct {
  uint64_t access;
  int level;
} irq_change_t;

static irq_change_t irq_plan[IRQ_PLAN_ENTRIES];
static int irq_plan_count;
static int irq_watch;
static uint64_t irq_samples;

static void irq_expect(uint64_t access, int level) {
  if (irq_plan_count < IRQ_PLAN_ENTRIES) irq_plan[irq_plan_count++] = (irq_change_t){access, level};
}

static void irq_enabled(uint32_t value, int slverr, uint64_t access) {
  (void)value;
  if (!slverr) irq_expect(access, 1);
}

static void irq_disabled(uint32_t value, int slverr, uint64_t access) {
  (void)value;
  if (!slverr) irq_expect(access, 0);
}

/* The new level is due two edges after the access phase, because irq may come from a flop */
static void irq_step(void) {
  if (!irq_watch || !env.rst_n || env.run_cycle < INIT_CYCLES) return;
  int level = 0;
  for (int i = 0; i < irq_plan_count; i++) {
    if (env.now == irq_plan[i].access + 1) return;
    if (env.now >= irq_plan[i].access + 2) level = irq_plan[i].level;
  }
  irq_samples++;
  if (env.irq != level)
    tb_error("irq is %d in cycle %lld after reset, expected %d from IRQ_STATUS and IRQ_ENABLE", env.irq,
             (long long)env.run_cycle, level);
}

static void irq_restart(void) {
  irq_plan_count = 0;
  irq_watch = 1;
}

/* Device reset: accesses while rst_n is low, from the first cycle after it, and across the end of initialization */
typedef struct {
  int reset_chains;
  int released;
  uint64_t expected_checks;
} device_reset_state_t;

static device_reset_state_t dr;

/* Queue accesses that must all be refused while rst_n is low */
static void queue_in_reset(void) {
  apb_chain_begin(UINT64_MAX, 1);
  apb_check_read(REG_ID, 0, 0, 1, "ID in reset");
  apb_check_write(REG_IRQ_ENABLE, 0xfff, 1, "IRQ_ENABLE in reset");
  apb_check_read(REG_IRQ_ENABLE, 0, 0, 1, "IRQ_ENABLE in reset");
  apb_check_write(REG_LOSSLESS, 0xff, 1, "LOSSLESS in reset");
  apb_check_read(REG_STATUS, 0, 0, 1, "STATUS in reset");
  apb_check_read(counter_address(CNT_HRX_PACKETS), 0, 0, 1, "HRX_PACKETS in reset");
  apb_chain_end();
  dr.expected_checks += 6;
}

/* Queue accesses from the first cycle after reset, all refused during initialization */
static void queue_after_release(void) {
  apb_chain_begin(RESET_CHAIN_AT, 0);
  apb_check_write(REG_IRQ_ENABLE, 0xfff, 1, "IRQ_ENABLE at reset end");
  apb_check_read(REG_ID, 0, 0, 1, "ID at reset end");
  apb_check_write(REG_LINK_ENABLE, 0xffffff, 1, "LINK_ENABLE at reset end");
  apb_check_write(REG_IRQ_STATUS, 0xffffffff, 1, "IRQ_STATUS at reset end");
  apb_check_write(REG_ERR_FIRST, first_valid, 1, "ERR_FIRST at reset end");
  apb_check_read(REG_STATUS, 0, 0, 1, "STATUS at reset end");
  apb_check_read(counter_address(CNT_HRX_PACKETS), 0, 0, 1, "HRX_PACKETS at reset end");
  apb_check_write(REG_PORT_MAP, 0x7ff, 1, "port map 0 at reset end");
  apb_check_write(REG_LOSSLESS, 0xff, 1, "LOSSLESS at reset end");
  apb_check_read(REG_LOSSLESS, 0, 0, 1, "LOSSLESS at reset end");
  apb_check_write(REG_ADAPTER, 0xff05, 1, "ADAPTER at reset end");
  apb_chain_end();
  dr.expected_checks += 11;
}

/* Queue accesses whose access phases straddle the end of initialization. The first host packet is taken in
   cycle INIT_CYCLES and dropped as a port fault, which counts in HRX_PACKETS and HRX_DROP_PORT and raises cause 2 */
static void queue_init_end(void) {
  uint32_t host_drop = 1u << IRQ_HOST_DROP;
  apb_chain_begin((uint64_t)INIT_CYCLES - 6, 0);

  /* Refused in the last cycles of initialization */
  apb_check_write(REG_IRQ_ENABLE, host_drop, 1, "IRQ_ENABLE before init end");
  apb_check_read(REG_ID, 0, 0, 1, "ID before init end");
  apb_check_write(REG_BREAKOUT, 0x7f, 1, "BREAKOUT before init end");

  /* Counter reads set up one cycle before, one after and three after the packet */
  apb_check_read(counter_address(CNT_HRX_PACKETS), 0, 0xffffffff, 0, "HRX_PACKETS at init end");
  apb_check_read(counter_address(CNT_HRX_PACKETS), 0, 0xffffffff, 0, "HRX_PACKETS one cycle after the packet");
  apb_check_read(counter_address(CNT_HRX_PACKETS), 1, 0xffffffff, 0, "HRX_PACKETS three cycles after the packet");
  apb_check_read(counter_address(CNT_HRX_DROP_PORT), 1, 0xffffffff, 0, "HRX_DROP_PORT after the packet");

  /* Read-only and read-write registers at their reset values, untouched by the refused writes */
  apb_check_read(REG_ID, ID_VALUE, 0xffffffff, 0, "ID after init");
  apb_check_read(REG_STATUS, 1, 0xffffffff, 0, "STATUS after init");
  apb_check_read(REG_IRQ_ENABLE, 0, 0xffffffff, 0, "IRQ_ENABLE after init");
  apb_check_read(REG_BREAKOUT, 0, 0xffffffff, 0, "BREAKOUT after init");
  apb_check_read(REG_LOSSLESS, 0, 0xffffffff, 0, "LOSSLESS after init");
  apb_check_read(REG_LINK_ENABLE, 0, 0xffffffff, 0, "LINK_ENABLE after init");
  apb_check_read(REG_PORT_MAP, 0, 0xffffffff, 0, "port map 0 after init");
  apb_check_read(REG_ADAPTER, 0, 0xffffffff, 0, "ADAPTER after init");

  /* Interrupt status, first-error record, mask and level */
  apb_check_read(REG_IRQ_STATUS, host_drop, 0xffffffff, 0, "IRQ_STATUS after the dropped packet");
  apb_check_read(REG_ERR_FIRST, error_record(IRQ_HOST_DROP), 0xffffffff, 0, "ERR_FIRST after the dropped packet");
  apb_check_write(REG_IRQ_ENABLE, host_drop, 0, "IRQ_ENABLE");
  apb_then(irq_enabled);
  apb_check_read(REG_IRQ_ENABLE, host_drop, 0xffffffff, 0, "IRQ_ENABLE");
  apb_check_read(REG_IRQ_STATUS, host_drop, 0xffffffff, 0, "IRQ_STATUS with the cause enabled");
  apb_check_write(REG_IRQ_STATUS, host_drop, 0, "IRQ_STATUS clear");
  apb_then(irq_disabled);
  apb_check_read(REG_IRQ_STATUS, 0, 0xffffffff, 0, "IRQ_STATUS after the clear");
  apb_check_read(REG_ERR_FIRST, error_record(IRQ_HOST_DROP), 0xffffffff, 0, "ERR_FIRST after the status clear");
  apb_check_write(REG_ERR_FIRST, first_valid, 0, "ERR_FIRST clear");
  apb_check_read(REG_ERR_FIRST, 0, 0xffffffff, 0, "ERR_FIRST after its clear");

  /* Writes to read-only registers have no effect */
  apb_check_write(REG_ID, 0, 0, "ID");
  apb_check_read(REG_ID, ID_VALUE, 0xffffffff, 0, "ID after a write");
  apb_check_write(REG_STATUS, 0, 0, "STATUS");
  apb_check_read(REG_STATUS, 1, 0xffffffff, 0, "STATUS after a write");
  apb_check_write(counter_address(CNT_HRX_PACKETS), 0x55, 0, "HRX_PACKETS");
  apb_check_read(counter_address(CNT_HRX_PACKETS), 1, 0xffffffff, 0, "HRX_PACKETS after a write");

  /* Restore the mask */
  apb_check_write(REG_IRQ_ENABLE, 0, 0, "IRQ_ENABLE restore");
  apb_check_read(REG_IRQ_ENABLE, 0, 0xffffffff, 0, "IRQ_ENABLE restored");
  apb_chain_end();
  dr.expected_checks += 33;
}

static void device_reset_released(test_t *t) {
  (void)t;
  dr.released++;
  irq_restart();
  tb_note("reset %d ended: queuing back-to-back accesses from cycle %d and from cycle %d", env.reset_count,
          RESET_CHAIN_AT, INIT_CYCLES - 6);
  queue_after_release();
  queue_init_end();
}

static void device_reset_step(test_t *t) {
  (void)t;
  if (!env.rst_n && dr.reset_chains < env.reset_count) {
    dr.reset_chains = env.reset_count;
    tb_note("reset %d: queuing back-to-back accesses while rst_n is low", env.reset_count);
    queue_in_reset();
  }
  irq_step();
}

static int device_reset_finish(test_t *t) {
  (void)t;
  if (env.model_device) return 0;
  tb_note("%llu APB accesses, %llu of them back to back, %llu outcomes checked against %llu queued, irq checked in "
          "%llu cycles",
          (unsigned long long)env.apb_accesses, (unsigned long long)env.apb_back_to_back,
          (unsigned long long)env.apb_checked, (unsigned long long)dr.expected_checks, (unsigned long long)irq_samples);
  if (env.apb_checked != dr.expected_checks || dr.released != 2) {
    tb_error("%llu checked accesses completed as expected of %llu, after %d resets of 2",
             (unsigned long long)env.apb_checked, (unsigned long long)dr.expected_checks, dr.released);
    return 1;
  }
  return 0;
}

static void reset_first_access(test_t *t) {
  t->reset_at = 6000;
  t->traffic_cycles = 16000;
  t->max_size = 3000;
  t->reset_released = device_reset_released;
  t->step = device_reset_step;
  t->finish = device_reset_finish;
}

/* Old-number cells of one link toward the peer, with the cycles of the last few */
typedef struct {
  int count;
  uint64_t time[LATE_KEPT];
} late_cells_t;

/* Peer reset watched through back-to-back reads of RESTART_PEER_STATE */
typedef struct {
  int peer;
  int limit;
  int64_t reset_at;
  int polling;
  int seen_pending;
  int ended;
  int opened;
  int open_while_pending;
  uint64_t polls;
  uint64_t poll_start;
  uint64_t first_pending;
  uint64_t last_pending;
  uint64_t first_clear;
  uint64_t last_closed;
  uint64_t first_open;
  uint64_t restart_new_before;
  uint32_t state_before;
  uint32_t status_after;
  uint32_t record_after;
  int record_checked;
  int record_kept;
  uint64_t expected_checks;
  uint32_t dummy;
  unsigned new_number;
  int record_changed;
  uint64_t record_seen;
  late_cells_t late[2][MAX_LINKS];
} peer_reset_state_t;

static peer_reset_state_t pr;

static void peer_pending_seen(void);
static void peer_reset_ended(void);

/* Take one read of the state, which shows the state in its setup phase */
static void peer_state_seen(uint32_t value, int slverr, uint64_t access) {
  uint64_t setup = access - 1;
  pr.polls++;
  if (slverr) tb_error("RESTART_PEER_STATE refused during the peer reset");
  if (!pr.record_changed && (value & PEER_RECORD) == (PEER_RECORD_VALID | pr.new_number)) {
    pr.record_changed = 1;
    pr.record_seen = setup;
    tb_note("adapter %d: new record %u read from cycle %llu, old-number cells counted from there", pr.peer,
            pr.new_number, (unsigned long long)setup);
  }
  if (value & PEER_PENDING) {
    if (!pr.seen_pending) {
      pr.seen_pending = 1;
      pr.first_pending = setup;
      peer_pending_seen();
    }
    pr.last_pending = setup;
    if (value & PEER_OPEN) pr.open_while_pending++;
  } else if (pr.seen_pending && !pr.ended) {
    pr.ended = 1;
    pr.first_clear = setup;
    peer_reset_ended();
  }
  if (pr.seen_pending && !(value & PEER_OPEN)) pr.last_closed = setup;
  if (pr.ended && (value & PEER_OPEN) && !pr.opened) {
    pr.opened = 1;
    pr.first_open = setup;
  }
}

/* Keep the cycles of the old-number cells toward the peer, to count them once the new record is read */
static int peer_late_cell(int adapter, int link, int control) {
  if (adapter != pr.peer) return 0;
  late_cells_t *cells = &pr.late[control][link];
  cells->time[cells->count++ % LATE_KEPT] = env.now;
  return 1;
}

/* Count old-number cells per link from the first read that shows the new record. That read comes at or after the
   true change, so a design that keeps the limits never fails this count */
static int late_cells_check(void) {
  static const int limit[2] = {EPOCH_LATE_DATA, EPOCH_LATE_CONTROL};
  static const char *const kind[2] = {"data", "control"};
  int failed = 0;
  int most[2] = {0, 0};
  int total[2] = {0, 0};
  for (int control = 0; control < 2; control++)
    for (int l = 0; l < NUM_LINKS; l++) {
      const late_cells_t *cells = &pr.late[control][l];
      int kept = cells->count < LATE_KEPT ? cells->count : LATE_KEPT;
      int after = 0;
      for (int i = 0; i < kept; i++) after += cells->time[i] > pr.record_seen;
      total[control] += cells->count;
      if (after > most[control]) most[control] = after;
      if (after <= limit[control]) continue;
      tb_error("link %d: %s%d %s cells for adapter %d carry receiver number %u after its new record was read in "
               "cycle %llu, at most %d allowed",
               l, after == kept && cells->count > kept ? "at least " : "", after, kind[control], pr.peer,
               env.dut_previous[pr.peer], (unsigned long long)pr.record_seen, limit[control]);
      failed = 1;
    }
  tb_note("adapter %d: old-number cells per link after the new record was read at most %d data and %d control, %d "
          "data and %d control over all links since the restart cell",
          pr.peer, most[0], most[1], total[0], total[1]);
  return failed;
}

static void queue_poll(void) {
  apb_read_to(REG_RESTART_PEER_STATE, &pr.dummy);
  apb_then(peer_state_seen);
}

static void peer_state_before(uint32_t value, int slverr, uint64_t access) {
  (void)slverr;
  (void)access;
  pr.state_before = value;
  if (!(value & PEER_OPEN) || (value & PEER_PENDING))
    tb_error("adapter %d is not open before its reset (RESTART_PEER_STATE %03x)", pr.peer, value & 0xfff);
}

/* Clear the causes, set the limit and check the peer is open, before it is reset */
static void queue_peer_setup(void) {
  uint32_t limit = pr.limit ? (uint32_t)pr.limit : RESTART_LIMIT_RESET;
  apb_chain_begin(UINT64_MAX, 0);
  apb_check_write(REG_IRQ_STATUS, 0xffffffff, 0, "IRQ_STATUS clear before the peer reset");
  apb_check_write(REG_ERR_FIRST, first_valid, 0, "ERR_FIRST clear before the peer reset");
  apb_check_read(REG_IRQ_ENABLE, 0, 0xffffffff, 0, "IRQ_ENABLE before the peer reset");
  apb_check_write(REG_RESTART_LIMIT, limit, 0, "RESTART_LIMIT");
  apb_check_read(REG_RESTART_LIMIT, limit, 0xffffffff, 0, "RESTART_LIMIT");
  apb_check_read(counter_address(CNT_RESTART_TIMEOUTS), 0, 0xffffffff, 0, "RESTART_TIMEOUTS before the peer reset");
  apb_check_write(REG_RESTART_PEER, (uint32_t)pr.peer, 0, "RESTART_PEER");
  apb_check_read(REG_RESTART_PEER, (uint32_t)pr.peer, 0xffffffff, 0, "RESTART_PEER");
  apb_read_to(REG_RESTART_PEER_STATE, &pr.dummy);
  apb_then(peer_state_before);
  apb_chain_end();
  pr.expected_checks += 8;
}

/* Clear the record of the new number, so that the next first error is the time-out */
static void peer_pending_seen(void) {
  uint32_t restart_new = 1u << IRQ_RESTART_NEW;
  tb_note("adapter %d: peer reset pending from cycle %llu", pr.peer, (unsigned long long)pr.first_pending);
  apb_check_read(REG_IRQ_STATUS, restart_new, restart_new, 0, "IRQ_STATUS new restart number");
  apb_check_write(REG_IRQ_STATUS, 0xffffffff, 0, "IRQ_STATUS clear during the peer reset");
  apb_check_write(REG_ERR_FIRST, first_valid, 0, "ERR_FIRST clear during the peer reset");
  pr.expected_checks += 3;
}

/* Status read after the time-out, and the record checked against it. Both were cleared in that order, so a record
   of another cause needs its bit in the status */
static void limit_status_seen(uint32_t value, int slverr, uint64_t access) {
  (void)slverr;
  (void)access;
  pr.status_after = value;
}

static void limit_record_seen(uint32_t value, int slverr, uint64_t access) {
  uint32_t cause = 1u << IRQ_RESTART_LIMIT;
  uint32_t recorded = (value >> 8) & 0xf;
  (void)slverr;
  (void)access;
  pr.record_after = value;
  if (!(pr.status_after & cause)) {
    tb_error("IRQ_STATUS reads %08x after the time-out, cause %d not set", pr.status_after, IRQ_RESTART_LIMIT);
  } else if (pr.status_after == cause && value != limit_record(pr.peer)) {
    tb_error("ERR_FIRST reads %08x with only cause %d in IRQ_STATUS, expected %08x", value, IRQ_RESTART_LIMIT,
             limit_record(pr.peer));
  } else if (pr.status_after != cause && (!(value & first_valid) || !((pr.status_after >> recorded) & 1))) {
    tb_error("ERR_FIRST reads %08x, which names no cause set in IRQ_STATUS %08x", value, pr.status_after);
  } else {
    if (pr.status_after != cause)
      tb_note("other causes in IRQ_STATUS %08x, so ERR_FIRST %08x is checked only against them", pr.status_after,
              value);
    pr.record_checked = 1;
  }
}

static void limit_record_kept(uint32_t value, int slverr, uint64_t access) {
  (void)slverr;
  (void)access;
  if (value != pr.record_after)
    tb_error("ERR_FIRST reads %08x after the status clear, %08x before", value, pr.record_after);
  else
    pr.record_kept = 1;
}

/* Check the registers in the first cycles after the peer reset ends */
static void peer_reset_ended(void) {
  uint32_t cause = 1u << IRQ_RESTART_LIMIT;
  int timed_out = pr.limit != 0;
  tb_note("adapter %d: peer reset seen ending at cycle %llu, %llu cycles after it was first seen pending", pr.peer,
          (unsigned long long)pr.first_clear, (unsigned long long)(pr.first_clear - pr.first_pending));
  apb_check_read(counter_address(CNT_RESTART_TIMEOUTS), (uint32_t)timed_out, 0xffffffff, 0, "RESTART_TIMEOUTS");
  apb_check_read(counter_address(CNT_RESTART_NEW), (uint32_t)(pr.restart_new_before + 1), 0xffffffff, 0,
                 "RESTART_NEW");
  pr.expected_checks += 2;
  if (!timed_out) {
    apb_check_read(REG_IRQ_STATUS, 0, cause, 0, "IRQ_STATUS without a time-out");
    pr.expected_checks += 1;
    return;
  }

  /* Cause set and recorded first, irq held low by the mask */
  apb_read_to(REG_IRQ_STATUS, &pr.dummy);
  apb_then(limit_status_seen);
  apb_read_to(REG_ERR_FIRST, &pr.dummy);
  apb_then(limit_record_seen);

  /* Enable the cause, then clear it */
  apb_check_write(REG_IRQ_ENABLE, cause, 0, "IRQ_ENABLE of the time-out");
  apb_then(irq_enabled);
  apb_check_read(REG_IRQ_ENABLE, cause, 0xffffffff, 0, "IRQ_ENABLE of the time-out");
  apb_check_read(REG_IRQ_STATUS, cause, cause, 0, "IRQ_STATUS with the time-out enabled");
  apb_check_write(REG_IRQ_STATUS, cause, 0, "IRQ_STATUS clear of the time-out");
  apb_then(irq_disabled);
  apb_check_read(REG_IRQ_STATUS, 0, cause, 0, "IRQ_STATUS after the clear");
  apb_read_to(REG_ERR_FIRST, &pr.dummy);
  apb_then(limit_record_kept);
  apb_check_write(REG_ERR_FIRST, first_valid, 0, "ERR_FIRST clear");
  apb_check_read(REG_ERR_FIRST, 0, 0xffffffff, 0, "ERR_FIRST after its clear");
  apb_check_write(REG_IRQ_ENABLE, 0, 0, "IRQ_ENABLE restore");
  apb_check_write(REG_RESTART_LIMIT, RESTART_LIMIT_RESET, 0, "RESTART_LIMIT restore");
  apb_check_read(REG_RESTART_LIMIT, RESTART_LIMIT_RESET, 0xffffffff, 0, "RESTART_LIMIT restored");
  apb_check_write(REG_RESTART_PEER, (uint32_t)pr.peer, 0, "RESTART_PEER again");
  pr.expected_checks += 11;
}

static void peer_reset_step(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  (void)t;
  if (cycle >= 0) env.restart_live = 1;
  irq_step();

  /* Quiet the traffic before a reset that times out, so that no other error comes first */
  if (pr.limit && cycle == pr.reset_at / 2) {
    tb_note("traffic stops, so that the peer reset meets no other error");
    env.generate = 0;
  }
  if (cycle == pr.reset_at - PEER_CHECK_AT) {
    irq_restart();
    queue_peer_setup();
  }
  if (cycle == pr.reset_at) {
    if (pr.limit && sb_pending())
      tb_note("%d packets still pending when adapter %d is reset", sb_pending(), pr.peer);
    pr.restart_new_before = env.tally.restart_new;
    restart_peer_now(pr.peer);
    pr.new_number = env.watch_number;
    env.watch_on = 1;
    pr.polling = 1;
    pr.poll_start = env.now;
    apb_chain_begin(UINT64_MAX, 0);
  }

  /* Keep a few reads queued so that the accesses stay back to back */
  if (pr.polling && (pr.opened || env.now > pr.poll_start + PEER_POLL_CYCLES)) {
    pr.polling = 0;
    apb_chain_end();
  }
  if (pr.polling)
    while (apb_queued() < PEER_POLL_DEPTH) queue_poll();
}

static int peer_reset_finish(test_t *t) {
  int failed = restart_finish(t);
  uint64_t bound = 16u * (uint64_t)(pr.limit ? pr.limit : RESTART_LIMIT_RESET);
  if (env.model_device) return failed;
  tb_note("adapter %d: %llu back-to-back state reads, pending seen from %llu to %llu, clear at %llu, open at %llu",
          pr.peer, (unsigned long long)pr.polls, (unsigned long long)pr.first_pending,
          (unsigned long long)pr.last_pending, (unsigned long long)pr.first_clear, (unsigned long long)pr.first_open);
  tb_note("%llu APB accesses, %llu of them back to back, %llu outcomes checked against %llu queued, irq checked in "
          "%llu cycles",
          (unsigned long long)env.apb_accesses, (unsigned long long)env.apb_back_to_back,
          (unsigned long long)env.apb_checked, (unsigned long long)pr.expected_checks, (unsigned long long)irq_samples);
  if (!pr.seen_pending || !pr.ended || !pr.opened) {
    tb_error("adapter %d: peer reset pending seen %d, ended %d, open again %d", pr.peer, pr.seen_pending, pr.ended,
             pr.opened);
    return 1;
  }
  if (env.apb_checked != pr.expected_checks) {
    tb_error("%llu checked accesses completed as expected of %llu", (unsigned long long)env.apb_checked,
             (unsigned long long)pr.expected_checks);
    failed = 1;
  }
  if (pr.limit && (!pr.record_checked || !pr.record_kept)) {
    tb_error("ERR_FIRST after the time-out checked %d, kept after the status clear %d", pr.record_checked,
             pr.record_kept);
    failed = 1;
  }
  if (pr.open_while_pending) {
    tb_error("RESTART_PEER_STATE showed open with a peer reset pending %d times", pr.open_while_pending);
    failed = 1;
  }

  /* The reset ends at the limit and not before, with a start that the specification does not bound */
  uint64_t seen = pr.last_pending - pr.first_pending;
  if (pr.limit && (seen + 4 < bound || pr.first_clear - pr.first_pending > bound + RESET_START_ALLOWANCE)) {
    tb_error("peer reset pending for %llu to %llu cycles, RESTART_LIMIT ends it after %llu",
             (unsigned long long)seen, (unsigned long long)(pr.first_clear - pr.first_pending),
             (unsigned long long)bound);
    failed = 1;
  }
  if (!pr.limit && pr.first_clear - pr.first_pending > bound) {
    tb_error("peer reset took %llu cycles, beyond RESTART_LIMIT of %llu", (unsigned long long)(pr.first_clear -
             pr.first_pending), (unsigned long long)bound);
    failed = 1;
  }

  /* Nothing toward the peer while it is under reset or not open */
  int answered = 0;
  for (int i = 0; i < env.watch_restarts; i++) {
    uint64_t sent = env.watch_restart_time[i];
    if (sent > pr.first_pending + RESTART_SEND_ALLOWANCE && sent <= pr.last_pending) {
      tb_error("restart message to adapter %d ended in cycle %llu, inside its peer reset", pr.peer,
               (unsigned long long)sent);
      failed = 1;
    }
    if (sent > pr.first_clear) answered = 1;
  }
  if (!answered) {
    tb_error("no restart message to adapter %d after its peer reset", pr.peer);
    failed = 1;
  }
  if (env.watch_data_first && env.watch_data_first <= pr.last_closed) {
    tb_error("data cell of the new epoch to adapter %d ended in cycle %llu, before it was open (closed at %llu)",
             pr.peer, (unsigned long long)env.watch_data_first, (unsigned long long)pr.last_closed);
    failed = 1;
  }
  int early = 0;
  uint64_t last_early = 0;
  for (int i = 0; i < env.watch_grants; i++)
    if (env.watch_grant_time[i] <= pr.last_closed) {
      early++;
      last_early = env.watch_grant_time[i];
    }
  if (early) {
    tb_error("%d grants of the new epoch to adapter %d ended from cycle %llu to %llu, before it was open (closed at "
             "%llu)",
             early, pr.peer, (unsigned long long)env.watch_grant_time[0], (unsigned long long)last_early,
             (unsigned long long)pr.last_closed);
    failed = 1;
  }
  if (!pr.record_changed) {
    tb_error("adapter %d: RESTART_PEER_STATE never showed its new number %u", pr.peer, pr.new_number);
    failed = 1;
  } else {
    failed |= late_cells_check();
  }
  tb_note("adapter %d: %d restart messages to it, first new-epoch data cell %llu, %d new-epoch grants from %llu",
          pr.peer, env.watch_restarts, (unsigned long long)env.watch_data_first, env.watch_grants,
          (unsigned long long)(env.watch_grants ? env.watch_grant_time[0] : 0));
  return failed;
}

static void peer_reset_common(test_t *t) {
  restart_common(t);
  t->adapters = 3;
  t->traffic_cycles = 28000;
  t->step = peer_reset_step;
  t->finish = peer_reset_finish;
  memset(&pr, 0, sizeof pr);
  epoch_late_hook = peer_late_cell;
  pr.peer = 2;
  pr.reset_at = 14000;
}

/* A peer reset in mid-traffic, with the registers read back to back through it and right after it */
static void restart_peer_access(test_t *t) { peer_reset_common(t); }

/* A peer reset that RESTART_LIMIT ends, with its interrupt cause, first-error record, mask and clear */
static void restart_limit_irq(test_t *t) {
  peer_reset_common(t);
  t->adapters = 2;
  t->dut_id = 0;
  t->traffic_cycles = 24000;
  pr.peer = 1;
  pr.limit = TEST_RESTART_LIMIT;
  pr.reset_at = 10000;
}

/* Device reset held low for a single rising edge in mid-traffic. Odd seeds place the access phase of a refused
   write on that edge, even seeds its setup phase, so that its access phase falls in cycle 0 after the reset. */
enum { EDGE_RESET_AT = 10000, EDGE_LOADED = 2000, EDGE_LEAD = 32, EDGE_ACCESSES = 6 };

static struct {
  int access_on_edge;
  int reset_seen;
  int64_t stimulus_at_reset;
  uint64_t edge;
  uint64_t access[EDGE_ACCESSES];
  int refused[EDGE_ACCESSES];
  int completed;
  int planned;
  uint64_t delivered_at_reset[2];
  int64_t stimulus_after;
} edge;

static void edge_access_done(uint32_t value, int slverr, uint64_t access) {
  (void)value;
  if (edge.completed < EDGE_ACCESSES) {
    edge.access[edge.completed] = access;
    edge.refused[edge.completed] = slverr;
  }
  edge.completed++;
}

/* Queue refused accesses back to back, each noting its access phase */
static void edge_chain(uint64_t at_cycle, int in_reset, int write_only) {
  apb_chain_begin(at_cycle, in_reset);
  if (!edge.planned) {
    apb_check_write(REG_LOSSLESS, 0xff, 1, "LOSSLESS at the reset edge");
    apb_then(edge_access_done);
    edge.planned++;
  }
  if (!write_only) {
    apb_check_read(REG_ID, 0, 0, 1, "ID after the reset edge");
    apb_then(edge_access_done);
    apb_check_write(REG_IRQ_ENABLE, 0xfff, 1, "IRQ_ENABLE after the reset edge");
    apb_then(edge_access_done);
    apb_check_read(REG_STATUS, 0, 0, 1, "STATUS after the reset edge");
    apb_then(edge_access_done);
    apb_check_read(counter_address(CNT_HRX_PACKETS), 0, 0, 1, "HRX_PACKETS after the reset edge");
    apb_then(edge_access_done);
    apb_check_write(REG_BREAKOUT, 0x7f, 1, "BREAKOUT after the reset edge");
    apb_then(edge_access_done);
    edge.planned += EDGE_ACCESSES - 1;
  }
  apb_chain_end();
}

static void edge_step(test_t *t) {
  int64_t cycle = env_traffic_cycle();
  int64_t stimulus = env_stimulus_cycle();
  irq_step();
  if (cycle < 0) return;
  if (env.reset_count > 1) {
    if (stimulus >= 0 && edge.stimulus_after < 0) edge.stimulus_after = cycle;
    return;
  }

  /* Time the write whose access phase is the edge that samples rst_n low */
  if (cycle == t->reset_at - EDGE_LEAD) {
    edge.stimulus_at_reset = stimulus < 0 ? -1 : stimulus + EDGE_LEAD;
    if (!edge.access_on_edge) return;
    if (!apb_idle()) {
      tb_error("register accesses still queued %d cycles before the reset", EDGE_LEAD);
      return;
    }
    edge_chain((uint64_t)env.run_cycle + EDGE_LEAD + 1, 0, 1);
  }
}

static void edge_reset_started(test_t *t) {
  (void)t;
  edge.reset_seen = 1;
  edge.edge = env.now + 1;
  edge.delivered_at_reset[0] = env.delivered_packets[0];
  edge.delivered_at_reset[1] = env.delivered_packets[1];
  tb_note("rst_n low for one rising edge in traffic cycle %d, %lld cycles after every link came into service, "
          "register access %s that edge",
          t->reset_at, (long long)edge.stimulus_at_reset, edge.access_on_edge ? "in its access phase at" : "set up at");

  /* Queue the refused accesses again, because the reset emptied the queue */
  edge_chain(UINT64_MAX, 1, 0);
}

static void edge_reset_released(test_t *t) {
  (void)t;
  dr.released++;
  irq_restart();
  tb_note("reset %d ended: queuing back-to-back accesses across the end of initialization from cycle %d",
          env.reset_count, INIT_CYCLES - 6);
  queue_init_end();
}

static int edge_finish(test_t *t) {
  int failed = 0;
  uint64_t first = edge.edge + (edge.access_on_edge ? 0 : 1);
  if (env.model_device) return 0;
  if (!edge.reset_seen || dr.released != 2) {
    tb_error("the one-edge reset did not run (%d resets ended)", dr.released);
    return 1;
  }
  if (edge.stimulus_at_reset < EDGE_LOADED) {
    tb_error("the reset came %lld cycles after every link was in service, at least %d wanted",
             (long long)edge.stimulus_at_reset, EDGE_LOADED);
    failed = 1;
  }
  if (edge.completed != edge.planned || edge.planned != EDGE_ACCESSES) {
    tb_error("%d of %d accesses around the reset edge completed", edge.completed, edge.planned);
    failed = 1;
  }
  for (int k = 0; k < EDGE_ACCESSES && k < edge.completed; k++) {
    uint64_t due = first + 2u * (unsigned)k;
    tb_note("access %d: access phase %lld cycles after the reset edge, pslverr %d", k,
            (long long)(edge.access[k] - edge.edge), edge.refused[k]);
    if (edge.access[k] != due) {
      tb_error("access %d had its access phase %lld cycles after the reset edge, %lld planned", k,
               (long long)(edge.access[k] - edge.edge), (long long)(due - edge.edge));
      failed = 1;
    }
  }
  if (env.apb_checked != dr.expected_checks + (uint64_t)edge.planned) {
    tb_error("%llu checked accesses completed as expected of %llu", (unsigned long long)env.apb_checked,
             (unsigned long long)(dr.expected_checks + (uint64_t)edge.planned));
    failed = 1;
  }

  /* Traffic after the reset, both ways through the device */
  uint64_t out = env.delivered_packets[0] - edge.delivered_at_reset[0];
  uint64_t in = env.delivered_packets[1] - edge.delivered_at_reset[1];
  tb_note("after the reset every link in service in traffic cycle %lld, %llu packets delivered from the device and "
          "%llu to its host",
          (long long)edge.stimulus_after, (unsigned long long)out, (unsigned long long)in);
  if (edge.stimulus_after < 0 || !out || !in) {
    tb_error("traffic after the reset did not resume (links in service %s, %llu and %llu packets)",
             edge.stimulus_after < 0 ? "never" : "yes", (unsigned long long)out, (unsigned long long)in);
    failed = 1;
  }
  printf("make top-test %s: rst_n low for one edge %lld cycles into loaded traffic, access %s the edge, %d refused "
         "accesses from it, reset values read after initialization, %llu and %llu packets after it: %s\n",
         t->name, (long long)edge.stimulus_at_reset, edge.access_on_edge ? "phase at" : "set up at", edge.completed,
         (unsigned long long)out, (unsigned long long)in, failed ? "failed" : "passed");
  return failed;
}

static void reset_one_edge(test_t *t) {
  memset(&dr, 0, sizeof dr);
  memset(&edge, 0, sizeof edge);
  edge.stimulus_after = -1;
  edge.access_on_edge = env_seed() & 1;
  t->host_load = link_share_load(0.6);
  t->peer_load = 0.3;
  t->max_size = 3000;
  t->reset_at = EDGE_RESET_AT;
  t->reset_cycles = 1;
  t->reset_edge_checks = 1;
  t->traffic_cycles = 12000;
  t->step = edge_step;
  t->reset_started = edge_reset_started;
  t->reset_released = edge_reset_released;
  t->finish = edge_finish;
}

static test_t reset_tests[] = {
    {.name = "reset_first_access", .setup = reset_first_access},
    {.name = "restart_peer_access", .setup = restart_peer_access},
    {.name = "restart_limit_irq", .setup = restart_limit_irq},
    {.name = "reset_one_edge", .setup = reset_one_edge},
};

test_t *reset_test_find(const char *name) {
  for (size_t i = 0; i < sizeof reset_tests / sizeof reset_tests[0]; i++)
    if (!strcmp(reset_tests[i].name, name)) return &reset_tests[i];
  return NULL;
}

void reset_test_list(void) {
  for (size_t i = 0; i < sizeof reset_tests / sizeof reset_tests[0]; i++) printf("  %s\n", reset_tests[i].name);
}
