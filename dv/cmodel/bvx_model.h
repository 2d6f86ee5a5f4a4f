/* Beaverton-XBAR reference model */
#ifndef BVX_MODEL_H
#define BVX_MODEL_H

#include <stdint.h>
#include <stdio.h>

enum {
  MAX_LINKS = 16,
  MAX_PLANES = 8,
  MAX_ADAPTERS = 128,
  MAX_PORTS = 512,
  NUM_LANES = 8,
  MAX_CLASSES = 8,
  BEAT_BYTES = 16,
  HOST_BYTES = 128,
  MIN_PACKET = 64,
  MAX_PACKET = 9216,
  MAX_CELL_BYTES = 256,
  MAX_CELL_BEATS = 16,
  MAX_MESSAGES = 8,
  MAX_GROUPS = 4096,
  MAX_WINDOW = 1024,
  MC_IDLE_REBASE = 16384,
  TOTAL_MASK = 0xffffff,
  TOTAL_HALF = 0x800000,
  SEQ_MASK = 0xffff
};

/* Sizes of the configuration under test, which the testbench reads from the RTL package */
typedef struct {
  int links;
  int planes;
  int adapters;
  int ports;
  int groups;
  int ingress_slots;
  int egress_slots;
  int window;
  int init_cycles;
  int adapter_bits;
  int port_bits;
  int group_bits;
} sizes_t;

extern sizes_t sizes;

#define NUM_LINKS (sizes.links)
#define NUM_PLANES (sizes.planes)
#define NUM_PORTS (sizes.ports)
#define NUM_GROUPS (sizes.groups)
#define INIT_CYCLES (sizes.init_cycles)
#define WINDOW (sizes.window)

/* Cell and message types */
enum { CELL_IDLE = 0, CELL_UNICAST = 1, CELL_MULTICAST = 2, CELL_CONTROL = 3, CELL_REACH = 4, CELL_MC_CONTROL = 5 };
enum {
  MSG_GRANT = 1,
  MSG_STATUS = 2,
  MSG_MC_PAUSE = 3,
  MSG_RESTART = 4,
  MSG_PERMIT_ASK = 5,
  MSG_PERMIT_GIVE = 6,
  MSG_MC_DONE = 7,
  MSG_PERMIT_FREE = 8
};

/* Lossless multicast permits */
enum { PERMITS_PER_SOURCE = 2, PERMIT_POOL_RESET = 4 };

/* Register map */
enum {
  REG_ID = 0x0000,
  REG_STATUS = 0x0004,
  REG_ADAPTER = 0x0008,
  REG_CELL_CONFIG = 0x0010,
  REG_BREAKOUT = 0x0014,
  REG_LOSSLESS = 0x0018,
  REG_LINK_ENABLE = 0x001C,
  REG_ACTIVE_ADAPTERS = 0x0020,
  REG_ING_SCHED = 0x0030,
  REG_ING_ADMIT = 0x003C,
  REG_ING_XOFF = 0x0040,
  REG_VCA_LIMIT = 0x0048,
  REG_VCA_STEP = 0x004C,
  REG_VCA_TIMERS = 0x0050,
  REG_LNK_CONFIG = 0x0054,
  REG_LNK_XOFF = 0x0058,
  REG_HLT_REACH_TIMEOUT = 0x005C,
  REG_HLT_RETURN_HOLD = 0x0060,
  REG_ERO_SKEW = 0x0064,
  REG_ERO_REASSEMBLY = 0x0068,
  REG_ECS_QUEUE_THRESHOLD = 0x0094,
  REG_ECS_SLOW_THRESHOLD = 0x0098,
  REG_ECS_STOP_THRESHOLD = 0x009C,
  REG_ING_LIMITS = 0x00B0,
  REG_ING_HEADROOM = 0x00B4,
  REG_EGR_OCCUPANCY = 0x00D0,
  REG_EGR_HIGH_WATER_ADDR = 0x00D4,
  REG_ING_OCCUPANCY = 0x00D8,
  REG_ING_HIGH_WATER = 0x00DC,
  REG_ING_SHARED_XOFF = 0x00E0,
  REG_ING_RESERVE = 0x00B8,
  REG_MC_PAUSE = 0x0188,
  REG_RESTART_CONFIG = 0x018C,
  REG_RESTART_PEER = 0x0190,
  REG_RESTART_PEER_STATE = 0x0194,
  REG_RESTART_LIMIT = 0x0198,
  REG_EOQ_MC_ADMIT = 0x01A0,
  REG_DSP_HOLD_DOWN = 0x01B0,
  REG_MC_PERMIT = 0x01D4,
  REG_MCP_SOURCE_TIMES = 0x01D8,
  REG_MCP_HOME_LEASE = 0x01DC,
  REG_MCP_FREE = 0x01E0,
  REG_MCP_STATUS = 0x01E4,
  REG_MC_ADAPTERS = 0x0100,
  REG_HLT_ERROR = 0x0180,
  REG_LINK_STATUS = 0x0184,
  REG_MC_LANES = 0x0110,
  REG_MC_WRITE = 0x0114,
  REG_IRQ_STATUS = 0x00C0,
  REG_IRQ_ENABLE = 0x00C4,
  REG_COUNTERS = 0x1000,
  REG_HRX_STATS = 0x3000,
  REG_HTX_STATS = 0x3400,
  REG_SOURCE_STATS = 0x4000,
  REG_LINK_COUNTERS = 0x1100,
  LINK_COUNTER_STRIDE = 0x40,
  REG_PORT_MAP = 0x2000,
  ID_VALUE = 0x42565801
};

/* Global counter indices */
enum {
  CNT_HRX_PACKETS = 0,
  CNT_HRX_DROP_LENGTH,
  CNT_HRX_DROP_PORT,
  CNT_HRX_DROP_CLASS,
  CNT_HRX_DROP_GROUP,
  CNT_HRX_DROP_ERROR,
  CNT_HRX_DROP_BUFFER,
  CNT_IBM_ENQUEUED,
  CNT_IBM_DISCARDED,
  CNT_VCA_GRANTS,
  CNT_VCA_GRANTS_STALE,
  CNT_VCA_CLAMPED,
  CNT_VCA_STATUS,
  CNT_DSP_CELLS,
  CNT_DSP_PACKETS,
  CNT_DSP_MESSAGES,
  CNT_MSG_DROPPED,
  CNT_ERO_LATE,
  CNT_ERO_SKIPPED,
  CNT_ERO_PACKET_DROPS,
  CNT_ERO_OVERRUNS,
  CNT_EOQ_CELLS,
  CNT_EOQ_PACKETS,
  CNT_EOQ_STALLS,
  CNT_ECS_GRANTS,
  CNT_ECS_STATUS,
  CNT_ECS_STATUS_STALE,
  CNT_EPS_PACKETS,
  CNT_IBM_DROP_VOQ,
  CNT_IBM_DROP_CLASS,
  CNT_IBM_DROP_HEADROOM,
  CNT_DSP_MC_DROPS,
  CNT_RESTART_IN,
  CNT_RESTART_NEW,
  CNT_RESTART_STALE,
  CNT_RESTART_OUT,
  CNT_DSP_FLUSHES,
  CNT_VCA_AGED,
  CNT_VCA_REFRESH,
  CNT_IBM_FLUSHED,
  CNT_MCP_GIVEN,
  CNT_MCP_UNMATCHED,
  CNT_RESTART_TIMEOUTS,
  CNT_VCA_TOPUPS,
  CNT_VCA_ECHO_WAITS,
  CNT_VCA_FLUSH_CHARGES,
  CNT_VCA_RESTARTS,
  CNT_MCP_EXPIRED,
  CNT_MCP_TAKEN_BACK,
  CNT_MCP_CUTS,
  CNT_EPS_DROPS,
  NUM_COUNTERS
};

/* Interrupt causes and first-error fields */
enum { IRQ_RESTART_TIMEOUT = 12, RESTART_LIMIT_RESET = 0x1000, RESTART_LIMIT_SHORT = 255 };

enum {
  LCNT_CELLS_OUT = 0,
  LCNT_CELLS_IN,
  LCNT_HEC_ERRORS,
  LCNT_CRC_ERRORS,
  LCNT_MISROUTED,
  LCNT_MSG_DROPPED,
  LCNT_FLUSHED,
  LCNT_DOWN,
  LCNT_RX_OVERFLOW,
  LCNT_EPOCH_CELLS,
  LCNT_EPOCH_MESSAGES,
  NUM_LINK_COUNTERS
};

/* Keep the lists at the 51 global and 11 link counters of the counter tables */
_Static_assert(CNT_EPS_DROPS == 50 && NUM_COUNTERS == 51, "global counter list");
_Static_assert(NUM_LINK_COUNTERS == 11, "link counter list");

/* Host drop reasons predicted by the model */
enum {
  VERDICT_GOOD = 0,
  VERDICT_LENGTH,
  VERDICT_PORT,
  VERDICT_CLASS,
  VERDICT_GROUP,
  VERDICT_ERROR,
  NUM_HOST_VERDICTS,
  VERDICT_ADMIT_VOQ = NUM_HOST_VERDICTS,
  VERDICT_ADMIT_CLASS,
  VERDICT_HEADROOM,
  VERDICT_MC_HOLD,
  NUM_VERDICTS
};

typedef struct {
  uint64_t lo;
  uint64_t hi;
} beat_t;

typedef struct {
  unsigned type;
  unsigned xoff;
  unsigned src_adapter;
  unsigned dst_adapter;
  unsigned dst_port;
  unsigned dst_lane;
  unsigned tclass;
  unsigned mc_group;
  unsigned seq;
  unsigned packet_seq;
  unsigned cell_index;
  unsigned first;
  unsigned last;
  unsigned length;
  unsigned reserved;
  unsigned hec;
} header_t;

typedef struct {
  unsigned type;
  unsigned port;
  unsigned tclass;
  uint32_t total[4];
  unsigned reserved;
} message_t;

/* Cells a test hands to a plane directly */
enum { INJECT_PLAIN = 1, INJECT_MISROUTED = 2 };

typedef struct cell {
  header_t h;
  int beats;
  uint8_t payload[MAX_CELL_BYTES];
  uint64_t ready;
  uint64_t born;
  int from_link;
  int to_link;
  int to_adapter;
  int injected;
  struct cell *next;
} cell_t;

typedef struct {
  cell_t *head;
  cell_t *tail;
  int count;
} cell_queue_t;

/* Port map entry */
typedef struct {
  int valid;
  int adapter;
  int lane;
} port_entry_t;

/* Multicast group entry, with the lane set of every adapter */
typedef struct {
  uint32_t adapters[4];
  uint8_t lanes[MAX_ADAPTERS];
} group_t;

/* Fabric-wide and device configuration */
typedef struct {
  int dut_id;
  int adapters;
  int cell_size;
  int credit_size;
  int num_classes;
  int max_packet;
  unsigned lossless;
  unsigned link_enable;
  unsigned plane_enable;
  unsigned restart_number;
  unsigned breakout[MAX_ADAPTERS];
  unsigned lane_enable[MAX_ADAPTERS];
  port_entry_t port_map[MAX_PORTS];
  int aging_time;
  int refresh_time;
  int status_step;
  int balance_limit;
  int skew_timeout;
  int uc_weight;
  int mc_weight;
  group_t group[MAX_GROUPS];
} config_t;

/* Host sideband fields, placed by the widths of the configuration */
unsigned tuser_pack(unsigned port, unsigned tclass);
unsigned tuser_port(unsigned tuser);
unsigned tuser_class(unsigned tuser);
unsigned tuser_group(unsigned tuser);
unsigned tuser_multicast_bit(void);
unsigned tuser_group_shift(void);
unsigned tuser_error_bit(void);
unsigned htx_source(unsigned tuser);
unsigned htx_multicast(unsigned tuser);
unsigned htx_reserved(unsigned tuser);

/* Cell format */
beat_t header_pack(const header_t *h);
void header_unpack(beat_t beat, header_t *h);
unsigned header_hec(beat_t beat);
beat_t message_pack(const message_t *m);
void message_unpack(beat_t beat, message_t *m);
void permit_message(message_t *m, unsigned type, unsigned tclass, unsigned packet_seq);
void beat_to_bytes(beat_t beat, uint8_t *bytes);
beat_t bytes_to_beat(const uint8_t *bytes);
uint32_t cell_crc(const beat_t *beats, int count);
int cell_serialize(const cell_t *cell, beat_t *beats);
int payload_beats(const header_t *h);
int total_ahead(uint32_t a, uint32_t b);
uint32_t total_add(uint32_t a, uint32_t b);
uint32_t total_sub(uint32_t a, uint32_t b);

/* Cell pool and queues */
cell_t *cell_alloc(void);
void cell_free(cell_t *cell);
void queue_push(cell_queue_t *q, cell_t *cell);
cell_t *queue_pop(cell_queue_t *q);
void queue_clear(cell_queue_t *q);

/* Breakout and ports */
int port_first_lane(unsigned breakout, int lane);
int port_lane_count(unsigned breakout, int lane);
int packet_verdict(const config_t *cfg, int adapter, int lane, unsigned tuser, int length, int keep_ok);
int group_member(const group_t *g, int adapter);
int group_empty(const group_t *g);

/* Random numbers */
typedef struct {
  uint64_t state;
} rng_t;
void rng_seed(rng_t *r, uint64_t seed);
uint64_t rng_next(rng_t *r);
uint32_t rng_below(rng_t *r, uint32_t n);
int rng_range(rng_t *r, int lo, int hi);
int rng_chance(rng_t *r, double p);
uint8_t packet_byte(uint64_t id, int offset);

#endif
