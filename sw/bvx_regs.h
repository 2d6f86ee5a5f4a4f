/* Beaverton-XBAR register map */

#ifndef BVX_REGS_H
#define BVX_REGS_H

#include <stdint.h>

#define BVX_ID                      0x0000u
#define BVX_ID_VALUE                0x42565801u
#define BVX_STATUS                  0x0004u
#define BVX_STATUS_INIT_DONE        (1u << 0)

#define BVX_ADAPTER                 0x0008u
#define BVX_ADAPTER_ID(x)           ((uint32_t)(x) & 0x7fu)
#define BVX_ADAPTER_RESTART(x)      (((uint32_t)(x) & 0xffu) << 8)

#define BVX_CELL_CONFIG             0x0010u
#define BVX_CELL_SIZE_128           0u
#define BVX_CELL_SIZE_192           1u
#define BVX_CELL_SIZE_256           2u
#define BVX_CREDIT_512              0u
#define BVX_CREDIT_1024             1u
#define BVX_CREDIT_2048             2u
#define BVX_CREDIT_4096             3u
#define BVX_CELL_CONFIG_VALUE(cell, credit, classes, max_packet) \
  (((uint32_t)(cell) & 0x3u) | (((uint32_t)(credit) & 0x3u) << 2) | \
   (((uint32_t)(classes) & 0xfu) << 4) | (((uint32_t)(max_packet) & 0x3fffu) << 16))

#define BVX_BREAKOUT                0x0014u
#define BVX_BREAKOUT_VALUE(split, lanes) (((uint32_t)(split) & 0x7fu) | (((uint32_t)(lanes) & 0xffu) << 8))
#define BVX_BREAKOUT_1X400G         0x00u
#define BVX_BREAKOUT_2X200G         0x01u
#define BVX_BREAKOUT_4X100G         0x07u
#define BVX_BREAKOUT_8X50G          0x7fu

#define BVX_LOSSLESS                0x0018u
#define BVX_LINK_ENABLE             0x001Cu
#define BVX_LINK_ENABLE_VALUE(links, planes) (((uint32_t)(links) & 0xffffu) | (((uint32_t)(planes) & 0xffu) << 16))
#define BVX_ACTIVE_ADAPTERS(r)      (0x0020u + 4u * (uint32_t)(r))

#define BVX_ING_SCHED               0x0030u
#define BVX_ING_SCHED_VALUE(strict, uc_weight, mc_weight, burst) \
  (((uint32_t)(strict) & 0xffu) | (((uint32_t)(uc_weight) & 0xffu) << 8) | \
   (((uint32_t)(mc_weight) & 0xffu) << 16) | (((uint32_t)(burst) & 0xffu) << 24))
#define BVX_ING_CLASS_WEIGHT(r)     (0x0034u + 4u * (uint32_t)(r))
#define BVX_ING_ADMIT               0x003Cu
#define BVX_ING_XOFF                0x0040u

#define BVX_VCA_LIMIT               0x0048u
#define BVX_VCA_STEP                0x004Cu
#define BVX_VCA_TIMERS              0x0050u

#define BVX_LNK_CONFIG              0x0054u
#define BVX_LNK_XOFF                0x0058u
#define BVX_HLT_REACH_TIMEOUT       0x005Cu
#define BVX_HLT_RETURN_HOLD         0x0060u
#define BVX_HLT_ERROR               0x0180u
#define BVX_HLT_ERROR_VALUE(window, threshold) \
  (((uint32_t)(window) & 0xfffffu) | (((uint32_t)(threshold) & 0xffu) << 24))
#define BVX_LINK_STATUS             0x0184u
#define BVX_LINK_STATUS_IN_SERVICE(link) (1u << (link))
#define BVX_LINK_STATUS_DRAINED(link) (1u << (16 + (link)))
#define BVX_MC_PAUSE                0x0188u
#define BVX_MC_PAUSE_VALUE(refresh, expiry) (((uint32_t)(refresh) & 0xffffu) | (((uint32_t)(expiry) & 0xffffu) << 16))
#define BVX_RESTART_CONFIG          0x018Cu
#define BVX_RESTART_CONFIG_VALUE(enable, refresh) (((enable) ? 1u : 0u) | (((uint32_t)(refresh) & 0xffffu) << 16))
#define BVX_RESTART_PEER            0x0190u
#define BVX_RESTART_PEER_STATE      0x0194u
#define BVX_RESTART_STATE_NUMBER(v) ((uint32_t)(v) & 0xffu)
#define BVX_RESTART_STATE_RECORDED  (1u << 8)
#define BVX_RESTART_STATE_COMPLETE  (1u << 9)
#define BVX_RESTART_STATE_RESETTING (1u << 10)
#define BVX_RESTART_STATE_OPEN      (1u << 11)
#define BVX_RESTART_LIMIT           0x0198u

#define BVX_ERO_SKEW                0x0064u
#define BVX_ERO_REASSEMBLY          0x0068u
#define BVX_ERO_STOP_LIMIT          0x00BCu

#define BVX_ECS_SCHED               0x006Cu
#define BVX_ECS_PORT_QUANTUM(r)     (0x0070u + 4u * (uint32_t)(r))
#define BVX_ECS_CLASS_QUANTUM(r)    (0x0080u + 4u * (uint32_t)(r))
#define BVX_ECS_FLOW_QUOTA          0x0090u
#define BVX_ECS_QUEUE_THRESHOLD     0x0094u
#define BVX_ECS_SLOW_THRESHOLD      0x0098u
#define BVX_ECS_STOP_THRESHOLD      0x009Cu
#define BVX_ECS_OVERSPEED           0x00A0u
#define BVX_ECS_PORT_RATE(r)        (0x01C0u + 4u * (uint32_t)(r))
#define BVX_ECS_SOURCE(s)           (0x0400u + 4u * (uint32_t)(s))
#define BVX_ECS_LINK_THROTTLE       0x01D0u
#define BVX_MC_PERMIT               0x01D4u
#define BVX_MC_PERMIT_VALUE(home, pool, no_wait) \
  (1u | (((uint32_t)(home) & 0x7fu) << 8) | (((uint32_t)(pool) & 0xfu) << 16) | ((no_wait) ? (1u << 20) : 0u))
#define BVX_MCP_SOURCE_TIMES        0x01D8u
#define BVX_MCP_SOURCE_TIMES_VALUE(unbound, send, lease) \
  (((uint32_t)(unbound) & 0xffu) | (((uint32_t)(send) & 0xffu) << 8) | (((uint32_t)(lease) & 0xffffu) << 16))
#define BVX_MCP_HOME_LEASE          0x01DCu
#define BVX_MCP_FREE                0x01E0u
#define BVX_MCP_FREE_CLASS(v, c)    (((uint32_t)(v) >> (4u * (uint32_t)(c))) & 0xfu)
#define BVX_MCP_STATUS              0x01E4u
#define BVX_MCP_STATUS_ON           (1u << 0)
#define BVX_MCP_STATUS_REFUSED      (1u << 1)
#define BVX_MCP_STATUS_WAIT         (1u << 2)
#define BVX_MCP_STATUS_SLOTS(v)     (((uint32_t)(v) >> 16) & 0x3fffu)

#define BVX_EPS_STRICT              0x00A4u
#define BVX_EPS_CLASS_WEIGHT(r)     (0x00A8u + 4u * (uint32_t)(r))

#define BVX_ING_LIMITS              0x00B0u
#define BVX_ING_LIMITS_VALUE(minimum, enable, class_scale) \
  (((uint32_t)(minimum) & 0x7fffu) | ((enable) ? (1u << 15) : 0u) | \
   (((uint32_t)(class_scale) & 0xffffu) << 16))
#define BVX_ING_HEADROOM            0x00B4u

#define BVX_IRQ_STATUS              0x00C0u
#define BVX_IRQ_ENABLE              0x00C4u
#define BVX_ERR_FIRST               0x00C8u
#define BVX_ERR_FIRST_VALID         (1u << 31)
#define BVX_ERR_FIRST_CAUSE(v)      (((uint32_t)(v) >> 8) & 0xfu)
#define BVX_ERR_FIRST_LINK(v)       ((uint32_t)(v) & 0xfu)
#define BVX_ERR_FIRST_ADAPTER(v)    (((uint32_t)(v) >> 16) & 0x7fu)
#define BVX_IRQ_LINK_DOWN           (1u << 0)
#define BVX_IRQ_LINK_UP             (1u << 1)
#define BVX_IRQ_HOST_DROP           (1u << 2)
#define BVX_IRQ_EGRESS_DROP         (1u << 3)
#define BVX_IRQ_LINK_ERROR          (1u << 4)
#define BVX_IRQ_MISROUTED           (1u << 5)
#define BVX_IRQ_MESSAGE_DROP        (1u << 6)
#define BVX_IRQ_STALE_TOTALS        (1u << 7)
#define BVX_IRQ_CLAMPED             (1u << 8)
#define BVX_IRQ_RESTART             (1u << 9)
#define BVX_IRQ_FLUSH               (1u << 10)
#define BVX_IRQ_PERMIT_REFUSED      (1u << 11)
#define BVX_IRQ_RESTART_TIMEOUT     (1u << 12)

#define BVX_MC_ADAPTERS(r)          (0x0100u + 4u * (uint32_t)(r))
#define BVX_MC_LANES                0x0110u
#define BVX_MC_WRITE                0x0114u
#define BVX_DSP_HOLD_DOWN           0x01B0u
#define BVX_DSP_FLUSH_HOLD          0x01B4u

#define BVX_EOQ_MC_ADMIT            0x01A0u

#define BVX_EGR_OCCUPANCY           0x00D0u
#define BVX_EGR_HIGH_WATER          0x00D4u
#define BVX_EGR_LANE_BUSY           0x00E4u
#define BVX_ING_RESERVE             0x00B8u
#define BVX_ING_SHARED_XOFF         0x00E0u
#define BVX_ING_OCCUPANCY           0x00D8u
#define BVX_ING_HIGH_WATER          0x00DCu

/* Host statistics: read the low word first, then the high word of the same counter */
#define BVX_HRX_STATS(lane, tclass) (0x3000u + 16u * (8u * (uint32_t)(lane) + (uint32_t)(tclass)))
#define BVX_HTX_STATS(lane, tclass) (0x3400u + 16u * (8u * (uint32_t)(lane) + (uint32_t)(tclass)))
#define BVX_STATS_PACKETS_LOW       0x0u
#define BVX_STATS_PACKETS_HIGH      0x4u
#define BVX_STATS_BYTES_LOW         0x8u
#define BVX_STATS_BYTES_HIGH        0xCu

/* Reorder events per source adapter: read the low word first, then the high word */
#define BVX_SOURCE_STATS(source, event) (0x4000u + 8u * (4u * (uint32_t)(source) + (uint32_t)(event)))
#define BVX_SOURCE_STATS_LOW        0x0u
#define BVX_SOURCE_STATS_HIGH       0x4u
enum bvx_source_event {
  BVX_SOURCE_LATE = 0,
  BVX_SOURCE_SKIPPED = 1,
  BVX_SOURCE_TIMED_OUT = 2,
  BVX_SOURCE_OVERRUN = 3
};

/* Port map */
#define BVX_PORT_MAP(port)          (0x2000u + 4u * (uint32_t)(port))
#define BVX_PORT_MAP_VALUE(adapter, lane) \
  ((1u << 10) | (((uint32_t)(adapter) & 0x7fu) << 3) | ((uint32_t)(lane) & 0x7u))

/* Global counters */
#define BVX_COUNTER(index)          (0x1000u + 4u * (uint32_t)(index))
enum bvx_counter {
  BVX_HRX_PACKETS = 0,
  BVX_HRX_DROP_LENGTH = 1,
  BVX_HRX_DROP_PORT = 2,
  BVX_HRX_DROP_CLASS = 3,
  BVX_HRX_DROP_GROUP = 4,
  BVX_HRX_DROP_ERROR = 5,
  BVX_HRX_DROP_BUFFER = 6,
  BVX_IBM_ENQUEUED = 7,
  BVX_IBM_DISCARDED = 8,
  BVX_VCA_GRANTS = 9,
  BVX_VCA_GRANTS_STALE = 10,
  BVX_VCA_CLAMPED = 11,
  BVX_VCA_STATUS = 12,
  BVX_DSP_CELLS = 13,
  BVX_DSP_PACKETS = 14,
  BVX_DSP_MESSAGES = 15,
  BVX_MSG_DROPPED = 16,
  BVX_ERO_LATE = 17,
  BVX_ERO_SKIPPED = 18,
  BVX_ERO_PACKET_DROPS = 19,
  BVX_ERO_OVERRUNS = 20,
  BVX_EOQ_CELLS = 21,
  BVX_EOQ_PACKETS = 22,
  BVX_EOQ_STALLS = 23,
  BVX_ECS_GRANTS = 24,
  BVX_ECS_STATUS = 25,
  BVX_ECS_STATUS_STALE = 26,
  BVX_EPS_PACKETS = 27,
  BVX_IBM_DROP_VOQ = 28,
  BVX_IBM_DROP_CLASS = 29,
  BVX_IBM_DROP_HEADROOM = 30,
  BVX_DSP_MC_DROPS = 31,
  BVX_RESTART_IN = 32,
  BVX_RESTART_NEW = 33,
  BVX_RESTART_STALE = 34,
  BVX_RESTART_OUT = 35,
  BVX_DSP_FLUSHES = 36,
  BVX_VCA_AGED = 37,
  BVX_VCA_REFRESH = 38,
  BVX_IBM_FLUSHED = 39,
  BVX_MCP_GIVEN = 40,
  BVX_MCP_UNMATCHED = 41,
  BVX_RESTART_TIMEOUTS = 42,
  BVX_VCA_TOPUPS = 43,
  BVX_VCA_ECHO_WAITS = 44,
  BVX_VCA_FLUSH_CHARGES = 45,
  BVX_VCA_RESTARTS = 46,
  BVX_MCP_EXPIRED = 47,
  BVX_MCP_TAKEN_BACK = 48,
  BVX_MCP_CUTS = 49,
  BVX_EPS_DROPS = 50
};

/* Link counters */
#define BVX_LINK_COUNTER(link, index) (0x1100u + 0x40u * (uint32_t)(link) + 4u * (uint32_t)(index))
enum bvx_link_counter {
  BVX_LNK_CELLS_OUT = 0,
  BVX_LNK_CELLS_IN = 1,
  BVX_LNK_HEC_ERRORS = 2,
  BVX_LNK_CRC_ERRORS = 3,
  BVX_LNK_MISROUTED = 4,
  BVX_LNK_MSG_DROPPED = 5,
  BVX_LNK_FLUSHED = 6,
  BVX_LNK_DOWN = 7,
  BVX_LNK_RX_OVERFLOW = 8,
  BVX_LNK_EPOCH_CELLS = 9,
  BVX_LNK_EPOCH_MESSAGES = 10
};

#define BVX_INIT_CYCLES             16400u

#endif
