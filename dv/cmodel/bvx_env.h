/* Top-level test environment */
#ifndef BVX_ENV_H
#define BVX_ENV_H

#include "bvx_model.h"

/* Packet records */
enum { PKT_PENDING = 0, PKT_DELIVERED, PKT_DROPPED, PKT_LOST };

typedef struct packet {
  uint64_t id;
  uint32_t index;
  int length;
  int src_adapter;
  int src_lane;
  int dst_port;
  int dst_adapter;
  int dst_lane;
  int tclass;
  unsigned tuser;
  int keep_bad;
  int verdict;
  int state;
  int dispatched;
  unsigned packet_seq;
  int flow;
  uint64_t offered;
  int mc;
  int group;
  int optional;
  int extra_ok;
  int lossy;
  int lossy_counted;
  int port_closed;
  struct packet *master;
  struct packet **copies;
  int copy_count;
  struct packet *next;
} packet_t;

/* Source side of one VOQ in an adapter model */
typedef struct {
  packet_t *head;
  packet_t *tail;
  int packets;
  int port;
  int tclass;
  int dst_adapter;
  int dst_lane;
  uint32_t queued_bytes;
  uint32_t queued_cells;
  uint32_t dequeued_bytes;
  uint32_t dequeued_cells;
  uint32_t sent_bytes;
  uint32_t aged_bytes;
  uint32_t granted_bytes;
  uint32_t granted_cells;
  uint32_t status_queued;
  uint64_t status_time;
  uint64_t idle_since;
  int needy;
  int listed;
} voq_t;

/* Destination side of one flow in an adapter model */
typedef struct {
  int src;
  int lane;
  int tclass;
  int port;
  uint32_t queued_bytes;
  uint32_t queued_cells;
  uint32_t sent_bytes;
  uint32_t aged_bytes;
  uint32_t granted_bytes;
  uint32_t echo_cells;
  uint32_t arrived_bytes;
  uint64_t grant_time;
  int listed;
} flow_t;

/* Reorder and reassembly of one source at an adapter model */

typedef struct {
  int synced;
  unsigned release;
  cell_t *slot[MAX_WINDOW];
  uint64_t stamp[MAX_WINDOW];
  int waiting;
} reorder_t;

typedef struct {
  int active;
  int group;
  unsigned packet_seq;
  unsigned next_index;
  int length;
  uint8_t data[MAX_PACKET];
} reassembly_t;

/* Adapter model, one instance per peer */
typedef struct {
  int id;
  voq_t *voq[MAX_PORTS * MAX_CLASSES];
  voq_t *active[MAX_PORTS * MAX_CLASSES];
  int active_count;
  int rr;
  packet_t *current;
  voq_t *current_voq;
  int current_cell;
  unsigned seq_to[MAX_ADAPTERS];
  packet_t *mc_head[MAX_CLASSES];
  packet_t *mc_tail[MAX_CLASSES];
  int mc_rr;
  unsigned mc_seq;
  int current_mc;
  uint32_t current_set[4];
  double served[2];
  int force_plane;
  int force_cells;
  reorder_t *mc_reorder[MAX_ADAPTERS];
  uint64_t mc_last[MAX_ADAPTERS];
  reassembly_t *mc_reassembly[MAX_ADAPTERS * MAX_CLASSES];
  uint64_t link_busy[MAX_LINKS];
  int link_rr;
  flow_t *flow[NUM_LANES * MAX_CLASSES * MAX_ADAPTERS];
  flow_t *grant_list[NUM_LANES][MAX_CLASSES * MAX_ADAPTERS];
  int grant_count[NUM_LANES];
  int grant_rr[NUM_LANES];
  double grant_tokens[NUM_LANES];
  reorder_t *reorder[MAX_ADAPTERS];
  reassembly_t *reassembly[MAX_ADAPTERS * NUM_LANES * MAX_CLASSES];
  message_t pending[MAX_ADAPTERS][32];
  int pending_count[MAX_ADAPTERS];
  int pending_total;
  uint64_t pending_since[MAX_ADAPTERS];
  uint64_t next_walk;
  uint64_t cells_sent;
  uint64_t cells_received;
  uint64_t late_cells;
  uint64_t skipped;
  uint64_t packet_drops;
  uint64_t mc_late_cells;
  uint64_t mc_stop_until[MAX_CLASSES];
  uint64_t mc_pause_next;
  unsigned mc_congested;
  uint64_t mc_pause_cells;
  uint64_t mc_started[MAX_CLASSES];
  uint64_t mc_stop_seen[MAX_CLASSES];
  unsigned number;
  unsigned recorded[MAX_ADAPTERS];
  uint8_t has_record[MAX_ADAPTERS];
  uint8_t complete[MAX_ADAPTERS];
  uint64_t restart_next;
  uint64_t epoch_cells;
  uint64_t epoch_messages;
  uint64_t restarts_new;
  uint64_t restarts_stale;
  int permit_free[MAX_CLASSES];
  uint32_t permit_asked[MAX_CLASSES][4];
  uint64_t permit_ask_time[MAX_CLASSES][MAX_ADAPTERS];
  int permit_rr[MAX_CLASSES];
  int permits[MAX_CLASSES];
  int permit_asking[MAX_CLASSES];
  uint64_t permit_asked_at[MAX_CLASSES];
  int bound_count[MAX_CLASSES];
  uint64_t permit_waits;
  uint64_t permit_wait_cycles;
  uint64_t permit_expired;
  uint64_t permit_taken_back;
  uint64_t permit_cuts;
  uint64_t permit_unmatched;
  uint64_t permit_asks_repeated;
  int done_valid[MAX_ADAPTERS * MAX_CLASSES];
  unsigned done_seq[MAX_ADAPTERS * MAX_CLASSES];
  uint64_t eps_drops;
} adapter_t;

/* Plane model */
typedef struct {
  int latency;
  int disabled;
  double loss;
  double control_loss;
  uint64_t lost_cells;
  cell_queue_t in[MAX_ADAPTERS][2];
  cell_queue_t out_data[MAX_ADAPTERS][2];
  cell_queue_t out_ctrl[MAX_ADAPTERS][2];
  uint64_t out_busy[MAX_ADAPTERS][2];
  int in_xoff[MAX_ADAPTERS][2];
  unsigned reach[4];
  uint64_t next_reach;
} plane_t;

/* Device link as seen by the testbench */
typedef struct {
  int lock;
  double ready_prob;
  int ready;
  int tx_count;
  beat_t tx_beats[MAX_CELL_BEATS + 2];
  int tx_expect;
  beat_t rx_beats[MAX_CELL_BEATS + 2];
  int rx_count;
  int rx_pos;
  uint64_t rx_last_cell;
  int rx_xoff_sent;
  int plane_xoff;
  uint64_t plane_xoff_time;
  uint64_t header_since;
  int dut_xoff;
  int xoff_last;
  int xoff_head;
  int xoff_count;
  int xoff_value[16];
  uint64_t xoff_time[16];
  int reach_due;
  uint64_t cells_in;
  uint64_t cells_used;
  int hunting;
  uint64_t hec_injected;
  uint64_t crc_injected;
  uint64_t cells_out;
  uint64_t data_out;
  uint64_t data_in;
  uint64_t latency_max;
  uint64_t tx_header_time;
  uint64_t misrouted_injected;
  int tx_skip;
  cell_t rx_cell;
  int rx_cell_pending;
  uint64_t rx_header_time;
  int rx_epoch_checked;
  int rx_epoch_match;
} dut_link_t;

/* Host receive port context */
typedef struct {
  packet_t *head;
  packet_t *tail;
  int count;
  int beat;
} host_port_t;

typedef struct {
  int active;
  int lane;
  int tclass;
  int src;
  unsigned tuser;
  int length;
  uint8_t data[MAX_PACKET + HOST_BYTES];
} monitor_port_t;

/* Test description */
typedef struct test test_t;
struct test {
  const char *name;
  int adapters;
  int dut_id;
  int cell_size;
  int credit_size;
  int classes;
  unsigned breakout;
  unsigned peer_breakout;
  int ports_per_peer;
  unsigned lossless;
  int min_size;
  int max_size;
  double host_load;
  double peer_load;
  int peer_backlog;
  double loopback;
  double htx_ready;
  double link_ready;
  double pause_rate;
  double bad_rate;
  int traffic_cycles;
  int drain_cycles;
  int skew;
  int skew_timeout;
  double loss;
  double control_loss;
  double corrupt;
  double corrupt_idle;
  int measure;
  int measure_from;
  int steady;
  int incast;
  int link_faults;
  int seq_start;
  int reset_at;
  int reset_cycles;
  int reset_edge_checks;
  int restart_late;
  int base_latency;
  double mc_share;
  double peer_mc_share;
  int groups;
  double dut_member;
  int uc_weight;
  int mc_weight;
  double grant_scale;
  int mc_pause_refresh;
  int mc_pause_expiry;
  int pause_allowed;
  int traffic_classes;
  int corrupt_control_only;
  int loss_later_only;
  int ignore_pause;
  int (*admit)(test_t *t, packet_t *p);
  void (*setup)(test_t *t);
  void (*config)(test_t *t);
  void (*step)(test_t *t);
  int (*finish)(test_t *t);
  void (*read)(test_t *t);
  void (*reset_started)(test_t *t);
  void (*reset_released)(test_t *t);
  const char *target;
};

/* Adapter set of a multicast packet, taken when a plane sees its first cell */
enum { CAPTURE_ENTRIES = 1024, GROUP_CHANGE_WINDOW = 64, LOST_SLOTS = 16384 };

/* Packets toward the device that lost their first cell or a later one */
enum { LOST_FIRST = 1, LOST_LATER = 2 };

typedef struct {
  int valid;
  unsigned packet_seq;
  uint64_t time;
  uint32_t adapters[4];
} mc_capture_t;

/* Cells and messages seen at the device links, for the counter checks */
typedef struct {
  uint64_t data_cells[2];
  uint64_t packets[2];
  uint64_t messages[16];
  uint64_t mc_control;
  uint64_t rx_data[2];
  uint64_t rx_grants;
  uint64_t rx_grants_stale;
  uint64_t rx_status;
  uint64_t rx_status_stale;
  uint64_t rx_unhandled;
  uint64_t rx_mc_pause;
  uint64_t ero_skipped;
  uint64_t ero_overruns;
  uint64_t ero_late;
  uint64_t source_events[MAX_ADAPTERS][4];
  uint64_t rx_class_cells[MAX_CLASSES];
  uint64_t rx_last_trailer;
  uint64_t rx_grants_tied;
  uint64_t rx_status_tied;
  uint64_t aged_advances;
  uint64_t restart_in;
  uint64_t restart_new;
  uint64_t restart_stale;
  uint64_t restart_out;
  uint64_t restart_timeouts_most;
  int restart_timeout_owed;
  uint64_t epoch_cells[MAX_LINKS];
  uint64_t epoch_messages[MAX_LINKS];
  uint64_t eps_drops;
} port_tally_t;

/* Restart messages and grants of the device toward a watched peer, by the cycle their cell ended */
enum { WATCH_RESTARTS = 256 };

/* Environment state */
typedef struct {
  config_t cfg;
  test_t *test;
  int model_device;
  int64_t trace_packet;
  rng_t rng;
  uint64_t now;
  int64_t run_cycle;
  int rst_n;
  int reset_count;
  int phase;
  uint64_t phase_time;
  int errors;
  unsigned flags;
  adapter_t *peer[MAX_ADAPTERS];
  plane_t plane[MAX_PLANES];
  dut_link_t link[MAX_LINKS];
  host_port_t host[NUM_LANES];
  monitor_port_t monitor[NUM_LANES];
  int hrx_valid;
  int hrx_port;
  int hrx_beat_last;
  int htx_ready;
  uint64_t htx_since;
  uint64_t htx_stalls;
  uint64_t htx_since_stalls;
  uint64_t pause_stalls[64];
  uint64_t pause_in;
  uint64_t pause_in_hold;
  uint64_t pause_out;
  uint64_t pause_since[64];
  double host_tokens;
  double peer_tokens;
  int generate;
  uint64_t delivered_bytes[2];
  uint64_t delivered_packets[2];
  uint64_t offered_bytes[2];
  uint64_t window_start;
  uint64_t window_bytes[2];
  uint64_t window_packets[2];
  uint64_t window_offered[2];
  uint64_t source_bytes[MAX_ADAPTERS];
  uint64_t window_source_bytes[MAX_ADAPTERS];
  uint64_t lost_to_dut;
  int first_seq_valid[MAX_ADAPTERS];
  unsigned first_seq[MAX_ADAPTERS];
  unsigned lowest_seq[MAX_ADAPTERS];
  uint64_t first_time[MAX_ADAPTERS];
  int first_low[MAX_ADAPTERS];
  int first_high[MAX_ADAPTERS];
  unsigned quiet_lanes;
  unsigned quiet_classes;
  uint64_t lane_delivered[NUM_LANES];
  uint64_t lane_received[NUM_LANES];
  uint64_t lane_arrived[NUM_LANES];
  uint32_t grant_out_total[MAX_ADAPTERS * NUM_LANES * MAX_CLASSES];
  uint64_t grant_lane_bytes[NUM_LANES];
  uint64_t grant_source_bytes[MAX_ADAPTERS];
  uint64_t hrx_packets_accepted;
  uint64_t hrx_refused;
  uint64_t last_progress;
  int apb_outstanding;
  uint64_t apb_accesses;
  uint64_t apb_back_to_back;
  uint64_t apb_checked;
  int irq;
  uint32_t counter_snapshot[NUM_COUNTERS];
  int group_list[MAX_GROUPS];
  int group_count;
  uint64_t group_changed[MAX_GROUPS];
  group_t group_before[MAX_GROUPS];
  mc_capture_t capture[MAX_ADAPTERS][CAPTURE_ENTRIES];
  uint64_t cell_bytes[2];
  uint64_t class_cell_bytes[2][MAX_CLASSES];
  uint64_t window_cell_bytes[2];
  uint64_t mc_delivered[2];
  uint64_t dut_cells_to[MAX_ADAPTERS];
  uint64_t pause_seen;
  uint64_t host_stats[2][NUM_LANES * MAX_CLASSES][2];
  double link_corrupt[MAX_LINKS];
  uint64_t class_bytes[MAX_CLASSES];
  uint32_t lost_key[LOST_SLOTS];
  uint8_t lost_cells[LOST_SLOTS];
  port_tally_t tally;
  uint32_t dut_granted[MAX_PORTS * MAX_CLASSES][2];
  uint32_t dut_flow_totals[MAX_ADAPTERS * NUM_LANES * MAX_CLASSES][4];
  uint32_t dut_sent_aged[MAX_PORTS * MAX_CLASSES];
  uint64_t dut_grant_time[MAX_PORTS * MAX_CLASSES];
  uint64_t dut_status_time[MAX_ADAPTERS * NUM_LANES * MAX_CLASSES];
  uint8_t dut_grant_link[MAX_PORTS * MAX_CLASSES];
  uint8_t dut_status_link[MAX_ADAPTERS * NUM_LANES * MAX_CLASSES];
  uint32_t unreachable[4];
  unsigned blocked_ports[MAX_PORTS / 32];
  uint64_t mc_pause_header[MAX_LINKS];
  uint64_t mc_pause_count[MAX_LINKS];
  unsigned mc_pause_classes;
  uint64_t mc_first_cells[MAX_CLASSES];
  uint64_t mc_last_start[MAX_CLASSES];
  uint64_t peer_mc_pause_in;
  unsigned peer_mc_pause_classes;
  int restart_on;
  int restart_live;
  int restart_refresh;
  int restart_limit_write;
  unsigned restart_limit;
  int dut_restart_enabled;
  unsigned dut_restart_limit;
  int irq_status_written;
  unsigned dut_recorded[MAX_ADAPTERS];
  uint8_t dut_has_record[MAX_ADAPTERS];
  unsigned dut_previous[MAX_ADAPTERS];
  int epoch_late_data[MAX_ADAPTERS][MAX_LINKS];
  int epoch_late_control[MAX_ADAPTERS][MAX_LINKS];
  uint64_t dut_restart_out_at;
  int watch_adapter;
  int watch_on;
  uint64_t watch_data_first;
  uint64_t watch_grant_time[WATCH_RESTARTS];
  int watch_grants;
  uint64_t watch_restart_time[WATCH_RESTARTS];
  int watch_restarts;
  int watch_seq;
  unsigned watch_number;
  int flush_adapter;
  uint64_t flush_from;
  uint64_t flush_to;
  uint64_t flushed_packets;
  cell_t stale_cell;
  int stale_valid;
  int stale_link;
  int epoch_low[MAX_ADAPTERS];
  int permit_on;
  int permit_home;
  int permit_pool;
  int permit_no_wait;
  uint64_t permit_gives[MAX_CLASSES];
  uint64_t permit_frees[MAX_CLASSES];
  int permit_peak[MAX_CLASSES];
  uint64_t dut_starts[MAX_CLASSES];
  uint64_t dut_frees[MAX_CLASSES];
  uint64_t dut_asks[MAX_CLASSES];
  uint64_t dut_dones_out;
} env_t;

extern env_t env;

/* Error report */
void tb_error(const char *fmt, ...);
void tb_note(const char *fmt, ...);

/* Scoreboard */
packet_t *sb_new_packet(int src, int src_lane, int dst_port, int tclass, int length);
packet_t *sb_find(uint64_t id);
void sb_offer(packet_t *p);
void sb_deliver(int dst_adapter, int lane, int tclass, int src, unsigned mc, const uint8_t *data, int length);
void sb_drop_predicted(packet_t *p);
void sb_reset_dut(void);
int sb_lose_dispatched(int src, int dst_adapter);
int sb_lose_from(int src);
void sb_allow_loss(int src, int dst_adapter, int lane, int tclass);
void sb_allow_loss_mc(int src, int dst_adapter, int group, int tclass);
packet_t *sb_new_mc_packet(int src, int src_lane, int group, int tclass, int length);
void sb_group_written(int group);
uint64_t sb_lost_lossy_mc_from_dut(void);
void sb_allow_any(int from_dut, int count);
uint64_t sb_lost_lossy_from_dut(void);
int sb_pending(void);
int sb_pending_from_peers(void);
int sb_pending_lanes(unsigned lanes);
int sb_pending_where(int (*match)(const packet_t *p));
int sb_mark_optional(int (*match)(const packet_t *p));
int sb_ports_written(uint32_t breakout);
int sb_final_check(void);
uint64_t sb_dropped(int verdict);

/* Adapter models */
adapter_t *adapter_new(int id);
void adapter_enqueue(adapter_t *a, packet_t *p);
void adapter_step(adapter_t *a);
void adapter_receive(adapter_t *a, cell_t *cell, int link);
void adapter_forget(adapter_t *a, int peer);
void adapter_grant_extra(adapter_t *a, flow_t *f, uint32_t bytes);
void adapter_restart_peer(adapter_t *a, int peer);
int adapter_open(const adapter_t *a, int peer);
int adapter_starved(const adapter_t *a, int dst);
int restart_number_new(unsigned number, int has_record, unsigned recorded);
int adapter_link_usable(int adapter, int link, int dst);
void adapter_post_message(adapter_t *a, int dst, const message_t *m);

/* Lossless multicast permits (bvx_permit.c), times in ticks of 256 cycles */
typedef struct {
  int unbound;
  int send;
  int lease;
  int home;
} permit_times_t;

/* Device permit events the model expects, followed at the device links */
typedef struct {
  uint64_t dut_gives_out;
  uint64_t dut_unmatched;
  uint64_t dut_expired;
  uint64_t dut_repeats;
  uint64_t home_taken_back;
  uint64_t free_late;
  uint64_t dones_unfollowed;
} permit_tally_t;

extern permit_times_t permit_times;
extern permit_tally_t permit_tally;

void permit_encode(message_t *m, unsigned type, int tclass, unsigned packet_seq, unsigned number, unsigned generation);
int permit_decode(const message_t *m, unsigned *tclass, unsigned *packet_seq, unsigned *number, unsigned *generation);
int permit_pool_slots(int pool);
void permit_drop_set(unsigned type, int count, double rate, int from, int to);
uint64_t permit_dropped(unsigned type);
int permit_drop_filter(cell_t *c);
void adapter_permits_enable(adapter_t *a);
int permit_usable(adapter_t *a, int tclass);
void permit_take(adapter_t *a, int tclass);
void permit_bind(adapter_t *a, int tclass, unsigned packet_seq);
void permit_last_cell(adapter_t *a, int tclass, unsigned packet_seq);
void permit_step(adapter_t *a);
void receive_permit(adapter_t *a, int src, const message_t *m);
void permit_peer_reset(adapter_t *a, int peer);
void dut_permit_start(int l, const header_t *h);
void dut_permit_last(int l, const header_t *h);
void dut_permit_out(int l, const header_t *h, const message_t *m);
void dut_permit_in(const cell_t *cell, const message_t *m);
void permit_dut_reset(void);
void permit_dut_peer_reset(int peer);
int permit_dut_held(int c);
int permit_dut_asking(int c);
int permit_dut_out(int c);
void permits_setup(int home, int pool, int no_wait);

/* Planes */
void planes_init(void);
void planes_step(void);
void plane_accept(int plane, int adapter, int side, cell_t *cell);
int plane_input_xoff(int plane, int adapter, int side);
int plane_reaches(int plane, int adapter);
void planes_flush_dut(void);
void planes_flush_adapter(int adapter);
int plane_link_up(int plane, int adapter, int side);
void note_lost_to_dut(const header_t *h);
int group_lanes(int group, int adapter);
void group_write(int group, const uint32_t *adapters, const uint8_t *lanes);

/* Device links */
void dut_links_reset(void);
void dut_messages_settle(uint64_t until);
void dut_restart_enable(int on);
void dut_restart_limit_write(unsigned limit);
void restart_timeouts_expected(uint64_t *least, uint64_t *most);
void ero_settle(void);
void ero_reset(void);
void rebase_skips(uint64_t *low, uint64_t *high);
void dut_link_tx_beat(int l, beat_t beat);
void dut_link_tx_offer(int l);
int dut_link_rx_beat(int l, beat_t *beat);

/* Host side */
void host_reset(void);
void host_generate(void);
void host_rx_accepted(void);
int host_rx_next(uint8_t *data, uint8_t *keep, int *last, int *tid, unsigned *tuser);
void host_tx_beat(const uint8_t *data, const uint8_t *keep, int last, int dest, unsigned tuser, uint64_t offered,
                 uint64_t stalls);
void peers_generate(void);
double link_share_load(double share);
void host_offer_first(void);
int global_port(int adapter, int lane);

/* Register access queue */
void apb_write(uint32_t addr, uint32_t data);
void apb_read(uint32_t addr, uint32_t expect, uint32_t mask, const char *what);
void apb_read_to(uint32_t addr, uint32_t *dest);
void apb_probe(uint32_t addr, int expect_error, uint64_t at_cycle);
void apb_probe_value(uint32_t addr, uint32_t expect, uint64_t at_cycle);
void write_group(int group);
int apb_idle(void);
typedef void (*apb_done_t)(uint32_t value, int slverr, uint64_t access);
void apb_then(apb_done_t done);
int apb_queued(void);
void apb_chain_begin(uint64_t at_cycle, int in_reset);
void apb_chain_end(void);
void apb_check_read(uint32_t addr, uint32_t expect, uint32_t mask, int expect_error, const char *what);
void apb_check_write(uint32_t addr, uint32_t data, int expect_error, const char *what);

/* Hook on every cell the device sends, and plane xoff toward the device held on by link */
typedef void (*dut_cell_hook_t)(int l, const cell_t *c);
extern dut_cell_hook_t dut_cell_hook;
extern unsigned plane_xoff_forced;

/* Hook that keeps back a data cell for the device at its plane output, taking it when it returns nonzero */
typedef int (*plane_park_t)(int plane, int side, cell_t *c);
extern plane_park_t plane_park;
void plane_unpark(int plane, int side, cell_t *c, uint64_t ready, int front);

/* Device reorder contexts as the model runs them, with a hook on every window overrun */
typedef struct {
  int synced;
  int waiting;
  unsigned release;
  unsigned lowest;
  uint64_t stamp;
} ero_view_t;

typedef void (*ero_overrun_hook_t)(int src, int mc, unsigned seq, int below_target);
extern ero_overrun_hook_t ero_overrun_hook;
void ero_model_view(int src, int mc, ero_view_t *v);

/* Old-number cells a link may still send after a record change */
enum { EPOCH_LATE_DATA = 4, EPOCH_LATE_CONTROL = 5 };

/* Hook that takes the old-number cells toward an adapter whose record change the test reads, when it returns nonzero */
typedef int (*epoch_late_hook_t)(int adapter, int link, int control);
extern epoch_late_hook_t epoch_late_hook;

/* Directed stimulus */
void host_send(int lane, packet_t *p);
void inject_to_dut(int link, cell_t *cell);
int dut_link_quiet(int link);
void adapter_send_mc_pause(adapter_t *a, unsigned classes);
int port_blocked(int port);

/* Device counters read at the end of a test, and the traffic clock */
uint32_t env_counter(int index);
uint64_t env_verdicts(int verdict);
uint32_t env_link_counter(int link, int index);
int64_t env_traffic_cycle(void);
int64_t env_stimulus_cycle(void);
int env_seed(void);

/* Tests */
void stats_readback(test_t *t);
void mc_backpressure(test_t *t);
void pause_reaction_one_beat(test_t *t);
void credit_after_drain(test_t *t);
void restart_device_alone(test_t *t);
void restart_multicast(test_t *t);
void restart_peer_alone(test_t *t);
void restart_common(test_t *t);
void restart_read(test_t *t);
int restart_finish(test_t *t);
void restart_peer_now(int p);
test_t *reset_test_find(const char *name);
void reset_test_list(void);
void restart_stale_cell(test_t *t);
void restart_enable_edge(test_t *t);
void unreachable_flush(test_t *t);
void unreachable_flush_traffic(test_t *t);
void random_config(test_t *t);
test_t *test_find(const char *name);
void test_list(void);
test_t *permit_test_find(const char *name);
void permit_test_list(void);
test_t *config_test_find(const char *name);
void config_test_list(void);
test_t *egress_test_find(const char *name);
void egress_test_list(void);
test_t *ingress_test_find(const char *name);
void ingress_test_list(void);
double gbps(uint64_t bytes, uint64_t cycles);

#endif
