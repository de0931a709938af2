#include "sht_model.h"
#include "sht_model_sched.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define NUM_QUEUES 1024
#define NUM_ICLASS 48
#define NUM_ECLASS 48
#define NUM_PORTS 6
#define NUM_POOLS 4
#define NUM_WRED 4
#define NUM_DESC 65536
#define MIN_BYTES 64
#define MAX_BYTES 9216
#define NUM_GROUPS 256
#define GROUP_ENTRIES 7
#define REL_LAT_MAX 8
#define LAUNCH_EG_MIN 9
#define LAUNCH_EG_MAX 13
#define UCAST_DEC_OFFSET 1
#define MCAST_DEC_OFFSET 2
#define LFSR_SEED 0xACE1u
#define NEVER (1LL << 60)

/* cycles past the decision cycle and ADM_LAT that the XOFF timing and the
   migration view of a decision allow */
#define DECISION_SLACK 4
#define ADM_LAT 4
#define DECISION_WINDOW (DECISION_SLACK + ADM_LAT)
#define MAX_ALTERNATIVES 8
#define CORRECTION_LAT 24
#define PROCESS_DELAY 1024
#define XOFF_LAT_MAX 8
#define MAX_PRINTED_ERRORS 25
#define REFILL_BURSTS_MAX 16
#define BURST_CELLS 8
/* cycles allowed between a counter event and its watermark update */
#define WMARK_SLACK 4
/* cells an abandoned segment may hold that never reached the bus: the block
   being staged and the rest of the packet popped into it */
#define UNSTAGED_MAX (31 + 144)
/* a minimum can be overshot by one packet less one cell */
#define BUDGET_MIN_OVERSHOOT 143

enum { CHG_MIN = 0, CHG_POOL = 1, CHG_HDRM = 2, CHG_REFILL = 3 };
enum {
  DROP_NONE = 0,
  DROP_DESC = 1,
  DROP_POOL = 2,
  DROP_THRESH = 3,
  DROP_WRED = 4,
  DROP_HDRM = 5
};
enum { KIND_REQUEST = 0, KIND_LEN_ERR = 1, KIND_MCAST = 2, KIND_PORT_ERR = 3 };

typedef struct {
  long long start;
  long long active;
  int dyn_thresh;
  int ecn_mode;
  long long desc_reserve;
  int prio_pool[8];
  long long pool_size[NUM_POOLS];
  long long refill_pool_size;
  int lossless[NUM_PORTS];
  int credit_init[NUM_PORTS];
  int xoff[NUM_ICLASS];
  int xon[NUM_ICLASS];
  int headroom[NUM_ICLASS];
  int ebase[NUM_ECLASS];
  int ecount[NUM_ECLASS];
  int wred_min[NUM_WRED];
  int wred_max[NUM_WRED];
  int wred_slope[NUM_WRED];
  int qmin[NUM_QUEUES];
  int qlimit[NUM_QUEUES];
  int alpha[NUM_QUEUES];
  int wred_profile[NUM_QUEUES];
  int wred_en[NUM_QUEUES];
  int qport[NUM_QUEUES];
  int spill_en[NUM_QUEUES];
  int group_size[NUM_GROUPS];
  int group_qid[NUM_GROUPS][GROUP_ENTRIES];
} config_t;

typedef struct {
  int id;
  long long first;
  long long last;
  int port;
  int prio;
  int qid;
  int length;
  int ecn;
  int beats;
  int kind;
  int bytes;
  int cells;
  int decided_cells;
  int out_beats;
  int err;
  int iclass;
  int qpos;

  /* copies of one ingress packet are consecutive records from parent */
  int parent;
  int copy;
  int copies;
  long long dec_lo;
  long long dec_hi;
  int class_charged;
  int class_open;
  int class_released;
  int mcast;
  long long launch_lo;
  int in_view;
  int uncertain;

  int processed;
  int admit;
  int mark;
  int charge;
  int pool;
  int lossless;
  int reason;
  int either;

  int egressed;
  long long egress_first;
  long long egress_last;
  int egress_port;
  int egress_qid;
  int egress_bytes;
  int egress_mark;
  int egress_err;
  int design_dropped;
  int compared;
  int released;
  int corrected;

  int spilled;
  long long spill_bound;
  long long pop_floor;
  long long landed_at;
  int popped;
  int landed;
  int landing_applied;
  int read_reported;
  int read_applied;
  long long read_bound;
  int appended;
  int dram_err;
  int lost;

  int pool_maybe;
  long long launch_min;
  int unsure_spill;
} packet_t;

typedef struct {
  int *items;
  int count;
  int size;
} vector_t;

typedef struct {
  long long *items;
  int count;
  int size;
} time_vector_t;

typedef struct {
  long long onchip;
  long long min;
  long long pool;
  long long shared;
  long long hdrm;
  long long desc;
} view_t;

typedef struct {
  int admit;
  int mark;
  int charge;
  int reason;
} decision_t;

static uint32_t raw_global[0x400];
static uint32_t raw_queue[NUM_QUEUES][4];
static uint32_t raw_mcast[NUM_GROUPS][GROUP_ENTRIES];

static config_t *configs;
static int config_count;
static int config_size;

static packet_t *packets;
static int packet_count;
static int packet_size;
static vector_t index_of_id;

/* spill reads as seen on the bus: a block's cells of one copy, released by
   an event that decisions see from the AW handshake of the block's first
   burst on, and may see from the copy's pop on, which the light view of a
   decision covers */
typedef struct {
  int record;
  int cells;
  long long bound;
} read_event_t;

static read_event_t *read_events;
static int read_event_count;
static int read_event_size;
static int read_ptr;

static vector_t queue_requests[NUM_QUEUES];
static int queue_observed[NUM_QUEUES];
static vector_t queue_fifo[NUM_QUEUES];
static int queue_fifo_head[NUM_QUEUES];
static int last_egress_pos[NUM_QUEUES];

static vector_t egress_all;
static vector_t egress_port[NUM_PORTS];
static time_vector_t credit_times[NUM_PORTS];
static long long certain_beats[NUM_PORTS];
static int window_ptr[NUM_PORTS];
static int release_ptr;
static vector_t corrections;
static int correction_ptr;

static long long onchip[NUM_QUEUES];
static long long min_used[NUM_QUEUES];
static long long pool_used[NUM_POOLS];
static long long shared_used[NUM_ICLASS];
static long long hdrm_used[NUM_ICLASS];
static long long desc_used;
static int xoff_state[NUM_ICLASS];
static uint16_t lfsr;

typedef struct {
  int iclass;
  int rise;
  long long from;
  long long to;
  int id;
} xoff_check_t;

static xoff_check_t *xoff_checks;
static int xoff_check_count;
static int xoff_check_size;
static int commit_xoff_next;
static time_vector_t xoff_edges[NUM_ICLASS];

static int split_unknown[NUM_ICLASS];
static int queue_unknown[NUM_QUEUES];
static int pool_unknown[NUM_POOLS];
static int lossless_drop_unknown;

static int next_decision;
static int drained;
static long long quiet_cycle;
static int error_count;
static int stats[32];
static long long len_err_count;
static long long mcast_discard_count;
static long long qid_err_count;
static long long lossless_drop_count;

static long long refill_used;
static long long dram_cells[NUM_QUEUES];
static long long dram_class[NUM_ICLASS];
static vector_t spill_events;
static int spill_ptr;
static int spill_queue[NUM_QUEUES];
static vector_t spill_list;
static long long abandon_cycle[NUM_QUEUES];
static int abandons[NUM_QUEUES];
static int lost_unstaged[NUM_QUEUES];
static vector_t scratch;

/* egress stream history for the launch bounds */
static int open_records;
static long long max_egress_last;
static long long last_stall;
static long long launch_floor;
static time_vector_t qstat_reads;
static int window_stats[4];

/* watermarks, by kind (queue or pool) and index, since the last read */
typedef struct {
  long long time;
  long long delta;
} step_t;

static long long wmark_from[2][NUM_QUEUES];
static long long wmark_restart_low[2][NUM_QUEUES];
static long long wmark_restart_high[2][NUM_QUEUES];
static int queue_spilled[NUM_QUEUES];
static int launches_ready;
static int at_drain;
static step_t *steps;
static int step_count;
static int step_size;

static void push(vector_t *v, int x) {
  if (v->count == v->size) {
    v->size = v->size ? 2 * v->size : 64;
    v->items = (int *)realloc(v->items, (size_t)v->size * sizeof(int));
  }
  v->items[v->count++] = x;
}

static void push_time(time_vector_t *v, long long x) {
  if (v->count == v->size) {
    v->size = v->size ? 2 * v->size : 256;
    v->items =
        (long long *)realloc(v->items, (size_t)v->size * sizeof(long long));
  }
  v->items[v->count++] = x;
}

static void clear_vector(vector_t *v) {
  free(v->items);
  v->items = NULL;
  v->count = 0;
  v->size = 0;
}

static void report(long long cycle, const char *text, const packet_t *p) {
  error_count++;
  if (error_count > MAX_PRINTED_ERRORS) return;
  if (p && p->mcast)
    printf("MODEL-ERROR cycle %lld: %s (packet %d copy %d of %d queue %d port %d prio %d "
           "length %d first beat %lld)\n",
           cycle, text, p->id, p->copy, p->copies, p->qid, p->port, p->prio, p->length,
           p->first);
  else if (p)
    printf("MODEL-ERROR cycle %lld: %s (packet %d queue %d port %d prio %d "
           "length %d first beat %lld)\n",
           cycle, text, p->id, p->qid, p->port, p->prio, p->length,
           p->first);
  else
    printf("MODEL-ERROR cycle %lld: %s\n", cycle, text);
  fflush(stdout);
}

static uint16_t lfsr_next(uint16_t s) {
  uint16_t bit = (uint16_t)(((s >> 0) ^ (s >> 2) ^ (s >> 3) ^ (s >> 5)) & 1u);
  return (uint16_t)((s >> 1) | (bit << 15));
}

/* register decode */

static void decode(config_t *c) {
  int i;
  uint32_t g = raw_global[0x014 / 4];
  c->dyn_thresh = (int)(g & 1u);
  c->ecn_mode = (int)((g >> 1) & 1u);
  c->desc_reserve = raw_global[0x018 / 4] & 0x1FFFFu;
  for (i = 0; i < 8; i++) c->prio_pool[i] = (int)((raw_global[0x01C / 4] >> (2 * i)) & 3u);
  for (i = 0; i < NUM_POOLS; i++) c->pool_size[i] = raw_global[(0x080 + 4 * i) / 4] & 0x1FFFFu;
  c->refill_pool_size = raw_global[0x0B0 / 4] & 0x1FFFFu;
  for (i = 0; i < NUM_PORTS; i++) {
    c->lossless[i] = (int)(raw_global[(0x100 + 4 * i) / 4] & 0xFFu);
    c->credit_init[i] = (int)(raw_global[(0x140 + 4 * i) / 4] & 0xFFFFu);
  }
  for (i = 0; i < NUM_ICLASS; i++) {
    c->xoff[i] = (int)(raw_global[(0x200 + 16 * i) / 4] & 0xFFFFu);
    c->xon[i] = (int)(raw_global[(0x204 + 16 * i) / 4] & 0xFFFFu);
    c->headroom[i] = (int)(raw_global[(0x208 + 16 * i) / 4] & 0xFFFFu);
  }
  for (i = 0; i < NUM_ECLASS; i++) {
    uint32_t w = raw_global[(0x600 + 32 * i) / 4];
    c->ebase[i] = (int)(w & 0x3FFu);
    c->ecount[i] = (int)((w >> 16) & 0x7FFu);
  }
  for (i = 0; i < NUM_WRED; i++) {
    c->wred_min[i] = (int)(raw_global[(0xC00 + 16 * i) / 4] & 0xFFFFu);
    c->wred_max[i] = (int)(raw_global[(0xC04 + 16 * i) / 4] & 0xFFFFu);
    c->wred_slope[i] = (int)(raw_global[(0xC08 + 16 * i) / 4] & 0xFFFFu);
  }
  for (i = 0; i < NUM_QUEUES; i++) {
    uint32_t adm = raw_queue[i][0];
    uint32_t mode = raw_queue[i][1];
    int a = (int)(mode & 0xFu);
    c->qmin[i] = (int)(adm & 0xFFFFu);
    c->qlimit[i] = (int)(adm >> 16);
    c->alpha[i] = a >= 8 ? a - 16 : a;
    c->wred_profile[i] = (int)((mode >> 4) & 3u);
    c->wred_en[i] = (int)((mode >> 6) & 1u);
    c->qport[i] = -1;
    c->spill_en[i] = (int)((g >> 2) & 1u) && (int)((mode >> 7) & 1u);
  }
  for (i = 0; i < NUM_GROUPS; i++) {
    int j;
    c->group_size[i] = 0;
    for (j = 0; j < GROUP_ENTRIES; j++)
      if (raw_mcast[i][j] >> 31) c->group_qid[i][c->group_size[i]++] = (int)(raw_mcast[i][j] & 0x3FFu);
  }
  for (i = 0; i < NUM_ECLASS; i++) {
    int q;
    for (q = c->ebase[i]; q < c->ebase[i] + c->ecount[i] && q < NUM_QUEUES; q++)
      if (c->qport[q] < 0) c->qport[q] = i / 8;
  }
}

static const config_t *config_at(long long cycle) {
  int i;
  for (i = config_count - 1; i > 0; i--)
    if (configs[i].start <= cycle) return &configs[i];
  return &configs[0];
}

/* The testbench stamps a commit in the cycle after the one in which its
   write completed, which is the first cycle of the new configuration, and a
   configuration is active from there. Its start is one cycle later, for the
   releases and launches timed from the ports. A group is read in the cycle
   of the first beat, and a decision takes the configuration of its cycle. */
static const config_t *config_of_group_read(long long cycle) { return config_at(cycle + 1); }

static void add_config(long long start) {
  int i;
  if (config_count == config_size) {
    config_size = config_size ? 2 * config_size : 8;
    configs = (config_t *)realloc(configs, (size_t)config_size * sizeof(config_t));
  }
  decode(&configs[config_count]);
  configs[config_count].start = start;
  configs[config_count].active = start;
  for (i = 0; i < NUM_QUEUES; i++)
    if (configs[config_count].spill_en[i] && !spill_queue[i]) {
      spill_queue[i] = 1;
      push(&spill_list, i);
    }
  config_count++;
}

void sht_model_reset(void) {
  int i;
  memset(raw_global, 0, sizeof(raw_global));
  memset(raw_queue, 0, sizeof(raw_queue));
  memset(raw_mcast, 0, sizeof(raw_mcast));
  raw_global[0x018 / 4] = 1024;
  for (i = 0; i < NUM_POOLS; i++) raw_global[(0x080 + 4 * i) / 4] = 0x3000;
  raw_global[0x0B0 / 4] = 4096;
  for (i = 0; i < NUM_PORTS; i++) {
    raw_global[(0x120 + 4 * i) / 4] = 0x08000000u;
    raw_global[(0x140 + 4 * i) / 4] = 128;
  }
  for (i = 0; i < NUM_ICLASS; i++) {
    raw_global[(0x200 + 16 * i) / 4] = 0xFFFF;
    raw_global[(0x204 + 16 * i) / 4] = 0xFFFF;
  }

  free(configs);
  configs = NULL;
  config_count = 0;
  config_size = 0;
  memset(spill_queue, 0, sizeof(spill_queue));
  clear_vector(&spill_list);
  add_config(0);
  commit_xoff_next = 1;

  free(packets);
  packets = NULL;
  packet_count = 0;
  packet_size = 0;
  clear_vector(&index_of_id);
  for (i = 0; i < NUM_QUEUES; i++) {
    clear_vector(&queue_requests[i]);
    clear_vector(&queue_fifo[i]);
    queue_fifo_head[i] = 0;
    queue_observed[i] = 0;
    last_egress_pos[i] = -1;
    onchip[i] = 0;
    min_used[i] = 0;
    queue_unknown[i] = 0;
  }
  clear_vector(&egress_all);
  for (i = 0; i < NUM_PORTS; i++) {
    clear_vector(&egress_port[i]);
    free(credit_times[i].items);
    credit_times[i].items = NULL;
    credit_times[i].count = 0;
    credit_times[i].size = 0;
    certain_beats[i] = 0;
    window_ptr[i] = 0;
  }
  clear_vector(&corrections);
  correction_ptr = 0;
  release_ptr = 0;
  for (i = 0; i < NUM_POOLS; i++) {
    pool_used[i] = 0;
    pool_unknown[i] = 0;
  }
  xoff_check_count = 0;
  for (i = 0; i < NUM_ICLASS; i++) {
    xoff_edges[i].count = 0;
    shared_used[i] = 0;
    hdrm_used[i] = 0;
    xoff_state[i] = 0;
    split_unknown[i] = 0;
  }
  desc_used = 0;
  lfsr = LFSR_SEED;
  lossless_drop_unknown = 0;
  next_decision = 0;
  drained = 0;
  quiet_cycle = -1;
  memset(stats, 0, sizeof(stats));
  len_err_count = 0;
  mcast_discard_count = 0;
  qid_err_count = 0;
  lossless_drop_count = 0;
  refill_used = 0;
  memset(dram_cells, 0, sizeof(dram_cells));
  memset(dram_class, 0, sizeof(dram_class));
  clear_vector(&spill_events);
  spill_ptr = 0;
  read_event_count = 0;
  read_ptr = 0;
  open_records = 0;
  max_egress_last = 0;
  last_stall = -1;
  launch_floor = 0;
  qstat_reads.count = 0;
  memset(window_stats, 0, sizeof(window_stats));
  for (i = 0; i < NUM_QUEUES; i++) {
    abandon_cycle[i] = -1;
    abandons[i] = 0;
    lost_unstaged[i] = 0;
    queue_spilled[i] = 0;
  }
  for (i = 0; i < NUM_QUEUES; i++) {
    wmark_from[0][i] = wmark_from[1][i] = -1;
    wmark_restart_low[0][i] = wmark_restart_low[1][i] = 0;
    wmark_restart_high[0][i] = wmark_restart_high[1][i] = 0;
  }
  launches_ready = 0;
  at_drain = 0;
  sht_sched_reset();
}

void sht_model_apb_write(int addr, int data, int strb) {
  uint32_t a = (uint32_t)addr & 0xFFFFFu;
  uint32_t mask = 0;
  uint32_t *word = NULL;
  int b;
  for (b = 0; b < 4; b++)
    if ((strb >> b) & 1) mask |= 0xFFu << (8 * b);
  if (a < 0x1000u)
    word = &raw_global[a / 4];
  else if (a >= 0x10000u && a < 0x10000u + 16u * NUM_QUEUES)
    word = &raw_queue[(a - 0x10000u) / 16][((a - 0x10000u) % 16) / 4];
  else if (a >= 0x30000u && a < 0x30000u + 32u * NUM_GROUPS && (a % 32) / 4 < GROUP_ENTRIES)
    word = &raw_mcast[(a - 0x30000u) / 32][(a % 32) / 4];
  if (word) *word = (*word & ~mask) | ((uint32_t)data & mask);
  sht_sched_apb_write(addr, data, strb);
}

void sht_model_commit(long long cycle) {
  add_config(cycle + 1);
  configs[config_count - 1].active = cycle;
  sht_sched_commit(cycle);
}

/* buffer budget of one configuration: pools, refill pool, every minimum with
   its one-packet overshoot, and every headroom */
static long long budget_total(const config_t *c) {
  long long total = c->refill_pool_size;
  int i;
  for (i = 0; i < NUM_POOLS; i++) total += c->pool_size[i];
  for (i = 0; i < NUM_QUEUES; i++)
    if (c->qmin[i] > 0) total += c->qmin[i] + BUDGET_MIN_OVERSHOOT;
  for (i = 0; i < NUM_ICLASS; i++) total += c->headroom[i];
  return total;
}

int sht_model_budget_configs(void) { return config_count; }

long long sht_model_budget_total(int index) {
  if (index < 0 || index >= config_count) return -1;
  return budget_total(&configs[index]);
}

long long sht_model_budget_start(int index) {
  if (index < 0 || index >= config_count) return -1;
  return configs[index].start;
}

int sht_model_egress_port(int qid) {
  if (qid < 0 || qid >= NUM_QUEUES) return -1;
  return configs[config_count - 1].qport[qid];
}

/* counters */

static void add_xoff_check(int k, int rise, long long from, long long to, int id) {
  if (xoff_check_count == xoff_check_size) {
    xoff_check_size = xoff_check_size ? 2 * xoff_check_size : 64;
    xoff_checks =
        (xoff_check_t *)realloc(xoff_checks, (size_t)xoff_check_size * sizeof(xoff_check_t));
  }
  xoff_checks[xoff_check_count].iclass = k;
  xoff_checks[xoff_check_count].rise = rise;
  xoff_checks[xoff_check_count].from = from;
  xoff_checks[xoff_check_count].to = to;
  xoff_checks[xoff_check_count].id = id;
  xoff_check_count++;
}

/* a change of the model's XOFF state must show on the port somewhere in
   [from, to]; from < 0 when the cause has no known time */
static void update_xoff(const config_t *c, int k, long long from, long long to, int id) {
  int lossless = (c->lossless[k / 8] >> (k % 8)) & 1;
  int old = xoff_state[k];
  if (!lossless)
    xoff_state[k] = 0;
  else if (shared_used[k] >= c->xoff[k])
    xoff_state[k] = 1;
  else if (shared_used[k] < c->xon[k])
    xoff_state[k] = 0;
  if (old == xoff_state[k] || from < 0 || !lossless || split_unknown[k]) return;
  add_xoff_check(k, xoff_state[k], from, to, id);
}

/* A commit that makes a class lossless starts it from its S_k, so its XOFF
   rises within XOFF_LAT_MAX cycles of the commit when S_k is at XOFF. The
   rise is timed only when the cells that no launch or spill can release by
   then already reach XOFF. A class made lossy clears its XOFF. */
static void commit_xoff(const config_t *old_cfg, const config_t *c) {
  long long held[NUM_ICLASS];
  int k, j, i;
  memset(held, 0, sizeof(held));
  for (j = 0; j < packet_count; j++) {
    const packet_t *parent = &packets[j];
    int releasable = 0;
    if (parent->copy != 0 || !parent->class_charged || parent->class_released) continue;
    for (i = 0; i < parent->copies; i++) {
      const packet_t *r = parent + i;
      if (!r->processed || !r->admit || r->released) continue;
      if (old_cfg->qport[r->qid] >= 0 || c->qport[r->qid] >= 0 || spill_queue[r->qid] ||
          r->spilled)
        releasable = 1;
    }
    if (!releasable) held[parent->iclass] += parent->cells;
  }
  for (k = 0; k < NUM_ICLASS; k++) {
    int was = (old_cfg->lossless[k / 8] >> (k % 8)) & 1;
    int now = (c->lossless[k / 8] >> (k % 8)) & 1;
    if (!now) {
      xoff_state[k] = 0;
      continue;
    }
    if (was) continue;
    xoff_state[k] = shared_used[k] >= c->xoff[k];
    if (hdrm_used[k] == 0 && !split_unknown[k] && held[k] >= c->xoff[k])
      add_xoff_check(k, 1, c->active - 1, c->active + XOFF_LAT_MAX, -1);
  }
}

/* commits whose XOFF effect is applied once every decision before them is */
static void commits_before(long long cycle) {
  while (commit_xoff_next < config_count && configs[commit_xoff_next].active <= cycle) {
    commit_xoff(&configs[commit_xoff_next - 1], &configs[commit_xoff_next]);
    commit_xoff_next++;
  }
}

/* edges are stored as cycle * 2 + value, in time order; the level must be
   reached by an edge inside the window or hold at its end */
static int xoff_seen(int k, int value, long long from, long long to) {
  const time_vector_t *e = &xoff_edges[k];
  int state = 0;
  int i;
  for (i = 0; i < e->count; i++) {
    long long cycle = e->items[i] >> 1;
    int level = (int)(e->items[i] & 1);
    if (cycle > to) break;
    if (cycle > from && level == value) return 1;
    state = level;
  }
  return state == value;
}

static void check_xoff(long long now) {
  int i = 0;
  while (i < xoff_check_count) {
    xoff_check_t *x = &xoff_checks[i];
    if (x->to > now) {
      i++;
      continue;
    }
    stats[SHT_STAT_XOFF_CHECKS]++;
    if (!xoff_seen(x->iclass, x->rise, x->from, x->to)) {
      char text[200];
      if (x->id < 0)
        snprintf(text, sizeof(text),
                 "o_pfc_xoff[%d] did not rise between cycles %lld and %lld after the commit that "
                 "made the class lossless",
                 x->iclass, x->from + 1, x->to);
      else
        snprintf(text, sizeof(text),
                 "o_pfc_xoff[%d] did not %s between cycles %lld and %lld (packet %d)", x->iclass,
                 x->rise ? "rise" : "fall", x->from, x->to, x->id);
      report(now, text, NULL);
    }
    xoff_checks[i] = xoff_checks[--xoff_check_count];
  }
}

void sht_model_xoff_edge(int iclass, long long cycle, int value) {
  if (iclass >= 0 && iclass < NUM_ICLASS)
    push_time(&xoff_edges[iclass], cycle * 2 + (value & 1));
}

static void class_release(long long *shared, long long *hdrm, long long n) {
  long long h = *hdrm < n ? *hdrm : n;
  *hdrm -= h;
  *shared -= n - h;
}

static packet_t *parent_of(const packet_t *p) { return &packets[p->parent]; }

static int all_decided(const packet_t *parent) {
  return packets[parent->parent + parent->copies - 1].processed;
}

static int any_admitted(const packet_t *parent) {
  int i;
  for (i = 0; i < parent->copies; i++)
    if (packets[parent->parent + i].processed && packets[parent->parent + i].admit) return 1;
  return 0;
}

/* the last admitted copy to be launched or popped releases the class */
static int class_leave(packet_t *p, long long now, long long from, long long to) {
  packet_t *parent = parent_of(p);
  const config_t *c = config_at(now);
  parent->class_open--;
  if (parent->class_open > 0 || parent->class_released) return 0;
  parent->class_released = 1;
  class_release(&shared_used[p->iclass], &hdrm_used[p->iclass], p->cells);
  update_xoff(c, p->iclass, from, to, p->id);
  return 1;
}

/* spill pop: the charges are released as at a launch and the cells move to
   the queue's and the class's DRAM counts */
static void apply_pop(packet_t *p, long long now) {
  int n = p->cells;
  if (p->popped || p->released) return;
  if (!p->processed || !p->admit) {
    report(now, "a packet the model did not admit was written to DRAM", p);
    p->popped = 1;
    return;
  }
  p->popped = 1;
  class_leave(p, now, -1, -1);
  desc_used -= 1;
  dram_cells[p->qid] += n;
  dram_class[p->iclass] += n;
  if (shared_used[p->iclass] < 0 || desc_used < 0)
    report(now, "model counter below zero at a spill pop", p);
}

/* spill reads: the copy's cells leave O_q and its charge as the spill engine
   reads them, after its pop */
static void apply_read(packet_t *p, int cells, long long now) {
  if (cells <= 0 || p->released) return;
  if (!p->popped) apply_pop(p, now);
  if (!p->popped || !p->processed || !p->admit) return;
  if (p->read_applied + cells > p->cells) cells = p->cells - p->read_applied;
  if (cells <= 0) return;
  p->read_applied += cells;
  onchip[p->qid] -= cells;
  if (p->charge == CHG_MIN) min_used[p->qid] -= cells;
  if (p->charge == CHG_POOL) pool_used[p->pool] -= cells;
  if (onchip[p->qid] < 0 || min_used[p->qid] < 0 || pool_used[p->pool] < 0)
    report(now, "model counter below zero at a spill read", p);
}

/* every cell of a copy that has left the buffer was read, whatever the bus
   has shown of it yet */
static void apply_all_reads(packet_t *p, long long now) {
  apply_read(p, p->cells - p->read_applied, now);
}

static void apply_read_events(long long seen_by) {
  while (read_ptr < read_event_count && read_events[read_ptr].bound <= seen_by) {
    read_event_t *e = &read_events[read_ptr];
    packet_t *p = &packets[e->record];
    if (p->processed) apply_read(p, e->cells, e->bound);
    read_ptr++;
  }
}

/* cells committed by refill, charged to the queue and the refill pool; the
   packet is appended to H with its last cell */
static void apply_landing(packet_t *p, int cells) {
  int delta = cells - p->landing_applied;
  if (!p->popped || delta <= 0) return;
  apply_all_reads(p, p->landed_at);
  p->landing_applied = cells;
  onchip[p->qid] += delta;
  refill_used += delta;
  dram_cells[p->qid] -= delta;
  dram_class[p->iclass] -= delta;
  if (cells == p->cells && !p->appended) {
    p->appended = 1;
    desc_used += 1;
  }
}

static void release_launch(packet_t *p, long long now) {
  int n = p->cells;
  long long from = p->launch_lo > p->last + 1 ? p->launch_lo : p->last + 1;
  if (p->released) return;
  p->released = 1;
  if (p->spilled) {
    apply_pop(p, now);
    apply_all_reads(p, now);
    apply_landing(p, n);
    onchip[p->qid] -= n;
    refill_used -= n;
    desc_used -= 1;
    if (onchip[p->qid] < 0 || refill_used < 0 || desc_used < 0)
      report(now, "model counter below zero at the launch of a refilled packet", p);
    return;
  }
  onchip[p->qid] -= n;
  if (p->charge == CHG_MIN) min_used[p->qid] -= n;
  if (p->charge == CHG_POOL) pool_used[p->pool] -= n;
  class_leave(p, now, from, p->egress_first - 1 + REL_LAT_MAX + XOFF_LAT_MAX);
  desc_used -= 1;
  if (onchip[p->qid] == 0) queue_unknown[p->qid] = 0;
  if (pool_used[p->pool] == 0) pool_unknown[p->pool] = 0;
  if (hdrm_used[p->iclass] == 0 && shared_used[p->iclass] == 0) split_unknown[p->iclass] = 0;
  if (onchip[p->qid] < 0 || min_used[p->qid] < 0 || pool_used[p->pool] < 0 ||
      shared_used[p->iclass] < 0 || desc_used < 0)
    report(now, "model counter below zero at release", p);
}

/* early TLAST: every admitted copy gives back u cells, the class once */
static void release_correction(packet_t *parent, long long now) {
  const config_t *c = config_at(now);
  int u = parent->decided_cells - parent->cells;
  int i;
  for (i = 0; i < parent->copies; i++) {
    packet_t *p = &packets[parent->parent + i];
    if (p->corrected) continue;
    p->corrected = 1;
    if (!p->processed || !p->admit) continue;
    onchip[p->qid] -= u;
    if (p->charge == CHG_MIN) min_used[p->qid] -= u;
    if (p->charge == CHG_POOL) pool_used[p->pool] -= u;
  }
  if (parent->class_charged) {
    class_release(&shared_used[parent->iclass], &hdrm_used[parent->iclass], u);
    update_xoff(c, parent->iclass, -1, -1, parent->id);
  }
}

/* cycle from which every decision sees the correction, NEVER while unknown */
static long long correction_seen(const packet_t *parent) {
  long long seen = NEVER;
  int i;
  for (i = 0; i < parent->copies; i++) {
    const packet_t *p = &packets[parent->parent + i];
    if (p->egressed && p->egress_first < seen) seen = p->egress_first;
    if (p->spilled && p->spill_bound < seen) seen = p->spill_bound;
  }
  return seen;
}

/* a rise is only timed when the class reaches XOFF even with every possible
   release of the window seen */
static int rise_certain;

static void apply_charge(const config_t *c, packet_t *p) {
  packet_t *parent = parent_of(p);
  int n = p->decided_cells;
  onchip[p->qid] += n;
  if (p->charge == CHG_MIN) min_used[p->qid] += n;
  if (p->charge == CHG_POOL) pool_used[p->pool] += n;
  desc_used += 1;
  parent->class_open++;
  if (parent->class_charged) return;
  parent->class_charged = 1;
  if (p->charge == CHG_HDRM)
    hdrm_used[p->iclass] += n;
  else
    shared_used[p->iclass] += n;
  if (p->either || !rise_certain)
    update_xoff(c, p->iclass, -1, -1, p->id);
  else
    update_xoff(c, p->iclass, p->dec_lo, p->dec_hi + DECISION_WINDOW + XOFF_LAT_MAX, p->id);
}

/* admission rules */

static void decide(const config_t *c, const packet_t *p, const view_t *v,
                   uint16_t random, decision_t *d) {
  int k = p->iclass;
  int lossless = (c->lossless[p->port] >> p->prio) & 1;
  int pool = c->prio_pool[p->prio];
  long long n = p->decided_cells;
  int q = p->qid;
  int charge = CHG_POOL;
  int mark = 0;

  memset(d, 0, sizeof(*d));
  if (v->desc >= NUM_DESC - (lossless ? 0 : c->desc_reserve)) {
    d->reason = DROP_DESC;
    return;
  }
  if (v->min < c->qmin[q]) {
    d->admit = 1;
    d->charge = CHG_MIN;
    return;
  }
  if (lossless) {
    if (v->shared < c->xoff[k] && v->pool + n <= c->pool_size[pool])
      charge = CHG_POOL;
    else if (v->hdrm + n <= c->headroom[k])
      charge = CHG_HDRM;
    else {
      d->reason = DROP_HDRM;
      return;
    }
  } else {
    long long threshold;
    if (v->pool + n > c->pool_size[pool]) {
      d->reason = DROP_POOL;
      return;
    }
    if (c->dyn_thresh) {
      long long free_cells = c->pool_size[pool] - v->pool;
      if (free_cells < 0) free_cells = 0;
      threshold = c->alpha[q] >= 0 ? free_cells << c->alpha[q] : free_cells >> -c->alpha[q];
    } else {
      threshold = c->qlimit[q];
    }
    if (v->onchip + n > threshold) {
      d->reason = DROP_THRESH;
      return;
    }
  }
  if (c->wred_en[q]) {
    int w = c->wred_profile[q];
    long long prob;
    if (v->onchip <= c->wred_min[w])
      prob = 0;
    else if (v->onchip >= c->wred_max[w])
      prob = 65536;
    else {
      prob = (v->onchip - c->wred_min[w]) * (long long)c->wred_slope[w];
      if (prob > 65535) prob = 65535;
    }
    if ((long long)random < prob) {
      if (c->ecn_mode && p->ecn)
        mark = 1;
      else if (!lossless) {
        d->reason = DROP_WRED;
        return;
      }
    }
  }
  d->admit = 1;
  d->mark = mark;
  d->charge = charge;
}

/* in a view, a copy frees the class only when every other copy still held
   leaves in the same view, and only the first of them does it */
static int class_leaves_in_view(const packet_t *r) {
  const packet_t *parent = parent_of(r);
  int i;
  if (parent->copies <= 1) return 1;
  if (parent->class_released) return 0;
  for (i = 0; i < parent->copies; i++) {
    const packet_t *s = &packets[parent->parent + i];
    if (s == r || !s->processed || !s->admit || s->released || s->popped) continue;
    if (!s->in_view || s < r) return 0;
  }
  return 1;
}

static void release_view(view_t *v, const packet_t *p, const packet_t *r, int n,
                         int launch) {
  if (r->spilled && r->popped && launch) {
    if (r->qid == p->qid) v->onchip -= n;
    v->desc -= 1;
    return;
  }
  if (r->qid == p->qid) {
    v->onchip -= n;
    if (r->charge == CHG_MIN) v->min -= n;
  }
  if (r->charge == CHG_POOL && r->pool == p->pool) v->pool -= n;
  if (r->iclass == p->iclass && class_leaves_in_view(r)) class_release(&v->shared, &v->hdrm, n);
  if (launch) v->desc -= 1;
}

static void correction_view(view_t *v, const packet_t *p, const packet_t *parent) {
  int u = parent->decided_cells - parent->cells;
  int i;
  for (i = 0; i < parent->copies; i++) {
    const packet_t *r = &packets[parent->parent + i];
    if (!r->processed || !r->admit || r->corrected) continue;
    if (r->qid == p->qid) {
      v->onchip -= u;
      if (r->charge == CHG_MIN) v->min -= u;
    }
    if (r->charge == CHG_POOL && r->pool == p->pool) v->pool -= u;
  }
  if (parent->class_charged && parent->iclass == p->iclass) class_release(&v->shared, &v->hdrm, u);
}

static long long credits_returned(int port, long long cycle) {
  const time_vector_t *t = &credit_times[port];
  int lo = 0, hi = t->count;
  while (lo < hi) {
    int mid = (lo + hi) / 2;
    if (t->items[mid] <= cycle)
      lo = mid + 1;
    else
      hi = mid;
  }
  return lo;
}

/* Launches of packets not yet started on the egress stream come after the
   launch of every started one. When the stream has been idle with TREADY
   high for more than LAUNCH_EG_MAX cycles, they also come after that idle
   span began. */
static long long unstarted_floor(long long now) {
  long long seen = now - 1;
  long long floor = launch_floor;
  if (open_records == 0 && seen - max_egress_last > LAUNCH_EG_MAX && last_stall <= max_egress_last &&
      seen - LAUNCH_EG_MAX > floor)
    floor = seen - LAUNCH_EG_MAX;
  return floor;
}

/* Collect the launch releases that may or may not be visible to the decision
   of packet p. A launch at or after the last decision cycle is never seen.
   Per port, launches beyond the credits are impossible, and the egress order
   is the launch order. */
static void collect_uncertain(const packet_t *p, long long now) {
  long long window = p->dec_hi;
  long long latest_last = window - 1;
  const config_t *c = config_at(window);
  int port;
  int unstarted_seen = unstarted_floor(now) < window;
  scratch.count = 0;
  for (port = 0; port < NUM_PORTS; port++) {
    long long budget = c->credit_init[port] + credits_returned(port, window) -
                       certain_beats[port];
    int k = window_ptr[port];
    int blocked = 0;
    for (; k < egress_port[port].count; k++) {
      packet_t *r = &packets[egress_port[port].items[k]];
      if (r->launch_lo >= window || r->last > latest_last || r->out_beats > budget) {
        blocked = 1;
        break;
      }
      budget -= r->out_beats;
      if (r->processed && r->admit && !r->released) push(&scratch, (int)(r - packets));
    }
    /* at a quiescent point every launched packet has left, so a packet still
       held then was not launched by any earlier window */
    if (blocked || drained || budget <= 0 || quiet_cycle >= window || !unstarted_seen) continue;
    for (k = 0; k < 8; k++) {
      int e = port * 8 + k;
      int q;
      for (q = c->ebase[e]; q < c->ebase[e] + c->ecount[e] && q < NUM_QUEUES; q++) {
        vector_t *f = &queue_fifo[q];
        long long queue_budget = budget;
        int j;
        if (c->qport[q] != port) continue;
        while (queue_fifo_head[q] < f->count && packets[f->items[queue_fifo_head[q]]].released)
          queue_fifo_head[q]++;
        for (j = queue_fifo_head[q]; j < f->count; j++) {
          packet_t *r = &packets[f->items[j]];
          if (r->released || r->egressed) continue;
          if (r->last > latest_last || r->out_beats > queue_budget) break;
          queue_budget -= r->out_beats;
          push(&scratch, (int)(r - packets));
        }
      }
    }
  }
}

/* Spill pops and refill landings are seen on the AXI bus late or not at all
   by decision time. The loaded view takes every refilled cell of the queue
   that may still be held, plus the reservations of a full set of bursts; the
   light view takes every packet of a spilling queue as possibly popped. */
static void migration_view(const packet_t *p, view_t *loaded, view_t *light) {
  long long window = p->dec_hi + DECISION_WINDOW;
  int s, i;
  if (spill_queue[p->qid]) {
    const vector_t *f = &queue_fifo[p->qid];
    for (i = queue_fifo_head[p->qid]; i < f->count; i++) {
      const packet_t *r = &packets[f->items[i]];
      if (!r->spilled || r->released) continue;
      loaded->onchip += r->cells - r->landing_applied;
      if (!r->appended) loaded->desc += 1;
    }
    loaded->onchip += REFILL_BURSTS_MAX * BURST_CELLS;
  }
  for (s = 0; s < spill_list.count; s++) {
    int q = spill_list.items[s];
    const vector_t *f = &queue_fifo[q];
    for (i = queue_fifo_head[q]; i < f->count; i++) {
      const packet_t *r = &packets[f->items[i]];
      int unread;
      if (r->last >= window) break;
      if (r->released) continue;
      if (!r->popped) {
        release_view(light, p, r, r->cells, 1);
        continue;
      }
      unread = r->cells - r->read_applied;
      if (unread <= 0) continue;
      if (r->qid == p->qid) {
        light->onchip -= unread;
        if (r->charge == CHG_MIN) light->min -= unread;
      }
      if (r->charge == CHG_POOL && r->pool == p->pool) light->pool -= unread;
    }
  }
}

static int same_decision(const decision_t *a, const decision_t *b) {
  if (a->admit != b->admit) return 0;
  if (!a->admit) return 1;
  return a->mark == b->mark && a->charge == b->charge;
}

/* a packet lost with an abandoned segment: its refill cells and DRAM cells
   go, and a packet popped but never written is released as at its pop */
static int take_lost(packet_t *p, long long now) {
  int q = p->qid;
  if (abandons[q] == 0) return 0;
  if (!p->spilled) {
    if (p->last >= abandon_cycle[q] || lost_unstaged[q] + p->cells > abandons[q] * UNSTAGED_MAX)
      return 0;
    lost_unstaged[q] += p->cells;
    stats[SHT_STAT_LOST_UNSTAGED]++;
  }
  apply_pop(p, now);
  apply_all_reads(p, now);
  onchip[q] -= p->landing_applied;
  refill_used -= p->landing_applied;
  dram_cells[q] -= p->cells - p->landing_applied;
  dram_class[p->iclass] -= p->cells - p->landing_applied;
  if (p->appended) desc_used -= 1;
  p->released = 1;
  p->lost = 1;
  stats[SHT_STAT_LOST]++;
  return 1;
}

static void compare(packet_t *p, long long now) {
  char text[240];
  if (p->compared || !p->processed || !(p->egressed || p->design_dropped)) return;
  p->compared = 1;
  if (p->design_dropped && p->admit && take_lost(p, now)) return;
  if (p->egressed && !p->admit) {
    snprintf(text, sizeof(text),
             "expected drop (reason %d), seen admit; decided in cycles %lld to %lld with %d "
             "releases in the window",
             p->reason, p->dec_lo, p->dec_hi, p->uncertain);
    report(now, text, p);
  } else if (p->design_dropped && p->admit) {
    snprintf(text, sizeof(text),
             "expected admit (charge %d), seen drop; decided in cycles %lld to %lld with %d "
             "releases in the window",
             p->charge, p->dec_lo, p->dec_hi, p->uncertain);
    report(now, text, p);
  } else if (p->egressed && p->egress_mark != p->mark) {
    snprintf(text, sizeof(text),
             "expected mark %d, seen mark %d; decided in cycles %lld to %lld with %d releases "
             "in the window",
             p->mark, p->egress_mark, p->dec_lo, p->dec_hi, p->uncertain);
    report(now, text, p);
  }
}

/* The record that took the decision slot before p: errors take none. */
static const packet_t *slot_before(const packet_t *p) {
  const packet_t *q;
  for (q = p - 1; q >= packets; q--)
    if (q->kind == KIND_REQUEST || q->kind == KIND_MCAST) return q;
  return NULL;
}

/* Decisions take one slot each in the order of first beats. A packet's first
   decision is at max(first + offset, last decision ahead + 1), each further
   copy takes the next slot, and a group with no member takes one slot. Each
   QSTAT read that completes from cycle first - 1 on may take a slot and delay
   the decision by a cycle. */
static void decision_window(packet_t *p) {
  const packet_t *prev;
  long long lo, hi, from = p->first - 1;
  int extra = 0;
  int count;
  if (p->kind != KIND_REQUEST && p->kind != KIND_MCAST) return;
  lo = p->first + (p->kind == KIND_MCAST || p->mcast ? MCAST_DEC_OFFSET : UCAST_DEC_OFFSET);
  hi = lo;
  prev = slot_before(p);
  if (prev != NULL && prev->dec_lo + 1 > lo) lo = prev->dec_lo + 1;
  if (prev != NULL && prev->dec_hi + 1 > hi) hi = prev->dec_hi + 1;
  for (;;) {
    int i;
    count = 0;
    for (i = qstat_reads.count - 1; i >= 0 && qstat_reads.items[i] >= from; i--)
      if (qstat_reads.items[i] <= hi + extra) count++;
    if (count <= extra) break;
    extra = count;
  }
  p->dec_lo = lo;
  p->dec_hi = hi + extra;
}

static void process_one(packet_t *p, long long now) {
  const config_t *c;
  const config_t *alt_cfg[MAX_ALTERNATIVES];
  decision_t alts[MAX_ALTERNATIVES];
  view_t low, high;
  int alt_count, exact, pick, uncertain = 0;
  int i, j;

  decision_window(p);

  /* releases certainly visible */
  while (spill_ptr < spill_events.count) {
    packet_t *r = &packets[spill_events.items[spill_ptr]];
    if (r->spill_bound > p->dec_lo - (REL_LAT_MAX - 1)) break;
    if (r->processed) apply_pop(r, r->spill_bound);
    spill_ptr++;
  }
  apply_read_events(p->dec_lo);
  while (release_ptr < egress_all.count) {
    packet_t *r = &packets[egress_all.items[release_ptr]];
    int port = r->egress_port;
    if (r->egress_first - LAUNCH_EG_MIN > p->dec_lo - REL_LAT_MAX) break;
    if (r->processed && r->admit) release_launch(r, r->egress_first - LAUNCH_EG_MIN);
    if (port >= 0 && port < NUM_PORTS) {
      certain_beats[port] += r->out_beats;
      window_ptr[port]++;
    }
    release_ptr++;
  }
  for (i = correction_ptr; i < corrections.count; i++) {
    packet_t *r = &packets[corrections.items[i]];
    if (r->corrected || r->parent == p->parent || !all_decided(r)) continue;
    if (correction_seen(r) <= p->dec_lo) release_correction(r, r->last);
  }
  while (correction_ptr < corrections.count &&
         packets[corrections.items[correction_ptr]].corrected)
    correction_ptr++;

  if (p->kind == KIND_LEN_ERR) {
    len_err_count++;
    p->processed = 1;
    p->admit = 0;
    compare(p, now);
    return;
  }
  if (p->kind == KIND_PORT_ERR) {
    qid_err_count++;
    p->processed = 1;
    p->admit = 0;
    compare(p, now);
    return;
  }
  if (p->kind == KIND_MCAST) {
    /* a group with no VALID entry */
    mcast_discard_count++;
    p->processed = 1;
    p->admit = 0;
    compare(p, now);
    return;
  }
  commits_before(p->dec_lo);

  /* the configuration of the decision cycle, of each cycle the QSTAT reads
     leave open, and the releases of the window seen or not */
  alt_count = 0;
  for (j = 0; j < config_count; j++) {
    const config_t *cfg = &configs[j];
    long long until = j + 1 < config_count ? configs[j + 1].active : NEVER;
    if (until <= p->dec_lo || cfg->active > p->dec_hi) continue;
    p->pool = cfg->prio_pool[p->prio];
    low.onchip = onchip[p->qid];
    low.min = min_used[p->qid];
    low.pool = pool_used[p->pool];
    low.shared = shared_used[p->iclass];
    low.hdrm = hdrm_used[p->iclass];
    low.desc = desc_used;
    high = low;
    if (spill_list.count > 0) migration_view(p, &low, &high);
    if (alt_count == 0) {
      collect_uncertain(p, now);
      uncertain = scratch.count;
    }
    for (i = 0; i < scratch.count; i++) packets[scratch.items[i]].in_view = 1;
    for (i = 0; i < scratch.count; i++) {
      packet_t *r = &packets[scratch.items[i]];
      release_view(&high, p, r, r->cells, 1);
    }
    for (i = 0; i < scratch.count; i++) packets[scratch.items[i]].in_view = 0;
    for (i = correction_ptr; i < corrections.count; i++) {
      packet_t *r = &packets[corrections.items[i]];
      if (r->last >= p->dec_hi) break;
      if (r->corrected || r->parent == p->parent || !all_decided(r) || !any_admitted(r)) continue;
      correction_view(&high, p, r);
      if (alt_count == 0) uncertain++;
    }
    if (alt_count + 2 > MAX_ALTERNATIVES) break;
    decide(cfg, p, &low, lfsr, &alts[alt_count]);
    alt_cfg[alt_count++] = cfg;
    decide(cfg, p, &high, lfsr, &alts[alt_count]);
    alt_cfg[alt_count++] = cfg;
  }

  exact = 1;
  for (i = 1; i < alt_count; i++)
    if (!same_decision(&alts[0], &alts[i]) ||
        (alts[i].admit && alt_cfg[i]->prio_pool[p->prio] != alt_cfg[0]->prio_pool[p->prio]))
      exact = 0;

  if (exact) {
    pick = 0;
    for (i = 1; i < alt_count; i++)
      if (!alts[0].admit && alts[i].reason != alts[0].reason &&
          (alts[i].reason == DROP_HDRM || alts[0].reason == DROP_HDRM))
        lossless_drop_unknown = 1;
    stats[SHT_STAT_EXACT]++;
  } else {
    /* either outcome is legal: follow the design */
    if (!p->egressed && !p->design_dropped) return;
    p->either = 1;
    stats[SHT_STAT_EITHER]++;
    pick = -1;
    for (i = 0; i < alt_count && pick < 0; i++) {
      if (p->egressed && alts[i].admit && alts[i].mark == p->egress_mark) pick = i;
      if (p->design_dropped && !alts[i].admit) pick = i;
    }
    if (pick < 0) pick = alt_count - 1;
    for (i = 0; i < alt_count; i++) {
      if (i == pick || alts[i].admit != alts[pick].admit) continue;
      if (alts[i].admit && (alts[i].charge != alts[pick].charge ||
                            alt_cfg[i]->prio_pool[p->prio] != alt_cfg[pick]->prio_pool[p->prio])) {
        queue_unknown[p->qid] = 1;
        pool_unknown[alt_cfg[i]->prio_pool[p->prio]] = 1;
        pool_unknown[alt_cfg[pick]->prio_pool[p->prio]] = 1;
        split_unknown[p->iclass] = 1;
      }
      if (!alts[i].admit && alts[i].reason != alts[pick].reason &&
          (alts[i].reason == DROP_HDRM || alts[pick].reason == DROP_HDRM))
        lossless_drop_unknown = 1;
    }
  }
  c = alt_cfg[pick];
  p->pool_maybe = 0;
  for (i = 0; i < alt_count; i++)
    if (alts[pick].admit && alts[i].admit && alts[i].charge == CHG_POOL)
      p->pool_maybe |= 1 << alt_cfg[i]->prio_pool[p->prio];
  rise_certain = alts[pick].charge != CHG_HDRM &&
                 high.shared + p->decided_cells >= c->xoff[p->iclass];
  p->admit = alts[pick].admit;
  p->mark = alts[pick].mark;
  p->charge = alts[pick].charge;
  p->reason = alts[pick].reason;
  p->pool = c->prio_pool[p->prio];
  p->lossless = (c->lossless[p->port] >> p->prio) & 1;

  /* charge and headroom order against releases in the window */
  if (p->admit && p->charge == CHG_HDRM) {
    for (i = 0; i < scratch.count; i++)
      if (packets[scratch.items[i]].iclass == p->iclass) split_unknown[p->iclass] = 1;
  }

  p->processed = 1;
  p->uncertain = uncertain;
  if (uncertain > 0) stats[SHT_STAT_IN_WINDOW]++;
  if (p->mcast) stats[SHT_STAT_COPIES]++;
  if (p->err && p->copy == 0) len_err_count++;
  stats[SHT_STAT_REQUESTS]++;
  lfsr = lfsr_next(lfsr);
  if (p->admit) {
    stats[SHT_STAT_ADMITS]++;
    if (p->mark) stats[SHT_STAT_MARKS]++;
    apply_charge(c, p);
    push(&queue_fifo[p->qid], (int)(p - packets));
  } else {
    stats[SHT_STAT_DROPS]++;
    if (p->reason < 16) stats[SHT_STAT_DROP_REASON + p->reason]++;
    if (p->reason == DROP_HDRM) lossless_drop_count++;
  }
  compare(p, now);
}

static void process(long long now, int force) {
  while (next_decision < packet_count) {
    packet_t *p = &packets[next_decision];
    if (!force && !drained && p->last + PROCESS_DELAY > now) break;
    process_one(p, now);
    if (!p->processed) break;
    next_decision++;
  }
}

static packet_t *new_record(void) {
  packet_t *p;
  if (packet_count == packet_size) {
    packet_size = packet_size ? 2 * packet_size : 1024;
    packets = (packet_t *)realloc(packets, (size_t)packet_size * sizeof(packet_t));
  }
  p = &packets[packet_count];
  memset(p, 0, sizeof(*p));
  p->parent = packet_count;
  p->copies = 1;
  p->launch_lo = -NEVER;
  p->egress_first = NEVER;
  packet_count++;
  return p;
}

void sht_model_ingress(int id, long long first, long long last, int port,
                       int prio, int qid, int mcast, int group, int length,
                       int ecn, int beats) {
  packet_t *p;
  const config_t *c = config_of_group_read(first);
  int parent = packet_count;
  int declared_beats = (length + 127) / 128;
  int kind, copies, i;
  if (length < MIN_BYTES || length > MAX_BYTES)
    kind = KIND_LEN_ERR;
  else if ((port & 7) >= NUM_PORTS)
    kind = KIND_PORT_ERR;
  else if (mcast && c->group_size[group & (NUM_GROUPS - 1)] == 0)
    kind = KIND_MCAST;
  else
    kind = KIND_REQUEST;
  copies = kind == KIND_REQUEST && mcast ? c->group_size[group & (NUM_GROUPS - 1)] : 1;
  at_drain = 0;

  for (i = 0; i < copies; i++) {
    p = new_record();
    p->id = id;
    p->first = first;
    p->last = last;
    p->port = port & 7;
    p->prio = prio & 7;
    p->qid = kind == KIND_REQUEST && mcast ? c->group_qid[group & (NUM_GROUPS - 1)][i]
                                           : qid & (NUM_QUEUES - 1);
    p->length = length;
    p->ecn = ecn & 1;
    p->beats = beats;
    p->iclass = p->port * 8 + p->prio;
    p->kind = kind;
    p->mcast = mcast && kind == KIND_REQUEST;
    p->parent = parent;
    p->copy = i;
    p->copies = copies;
    p->dec_lo = first + (p->mcast ? MCAST_DEC_OFFSET + i : UCAST_DEC_OFFSET);
    p->dec_hi = p->dec_lo;
    p->bytes = length < 128 * beats ? length : 128 * beats;
    p->cells = (p->bytes + 63) / 64;
    p->decided_cells = (length + 63) / 64;
    p->out_beats = (p->bytes + 127) / 128;
    p->err = kind == KIND_REQUEST && beats != declared_beats;
    p->qpos = queue_requests[p->qid].count;
    push(&queue_requests[p->qid], (int)(p - packets));
  }
  while (index_of_id.count <= id) push(&index_of_id, -1);
  if (id >= 0) index_of_id.items[id] = parent;
  if (kind == KIND_REQUEST && beats < declared_beats) push(&corrections, parent);
}

/* the copy of packet id that left on queue qid: the first one not yet seen,
   since copies of one queue are queued in entry order */
static packet_t *copy_of(int id, int qid, long long cycle, int ending) {
  char text[200];
  packet_t *base;
  int i, member = 0;
  if (id < 0 || id >= index_of_id.count || index_of_id.items[id] < 0) {
    if (ending) return NULL;
    snprintf(text, sizeof(text), "egress of unknown packet id %d on queue %d", id, qid);
    report(cycle, text, NULL);
    return NULL;
  }
  base = &packets[index_of_id.items[id]];
  if (!base->mcast) return base;
  for (i = 0; i < base->copies; i++) {
    packet_t *r = base + i;
    if (r->qid != qid) continue;
    member = 1;
    if (ending ? r->egressed && r->egress_bytes < 0 : !r->egressed) return r;
  }
  if (ending) return NULL;
  if (member)
    snprintf(text, sizeof(text), "copy on queue %d seen at egress more often than the group names it",
             qid);
  else
    snprintf(text, sizeof(text), "copy on queue %d, which is not a member of the group", qid);
  report(cycle, text, base);
  return NULL;
}

/* Two copies of one packet on two spilling queues may sit alone in blocks
   that the bus cannot tell apart, so the cells read back for one may have
   been given to the other. A copy that leaves short of its cells takes the
   landing of a sibling still held, with the counters that came with it. */
static void move_landing(packet_t *p, int sign) {
  onchip[p->qid] += sign * p->landing_applied;
  dram_cells[p->qid] -= sign * p->landing_applied;
}

static void take_landing(packet_t *p) {
  packet_t *base = &packets[p->parent];
  int i;
  for (i = 0; i < base->copies; i++) {
    packet_t *r = &base[i];
    packet_t saved;
    if (r == p || !r->spilled || r->egressed || r->released || r->landed <= p->landed ||
        r->popped != p->popped)
      continue;
    move_landing(p, -1);
    move_landing(r, -1);
    saved = *p;
    p->landed = r->landed;
    p->landing_applied = r->landing_applied;
    p->landed_at = r->landed_at;
    p->dram_err = r->dram_err;
    p->appended = r->appended;
    r->landed = saved.landed;
    r->landing_applied = saved.landing_applied;
    r->landed_at = saved.landed_at;
    r->dram_err = saved.dram_err;
    r->appended = saved.appended;
    move_landing(p, 1);
    move_landing(r, 1);
    return;
  }
}

/* The port is the one of the queue's class in the configuration that selected
   the launch, which came somewhere from launch_lo to the first beat. A launch
   in cycle t was selected under the configuration the model has for t. */
static int port_possible(int qid, int port, long long from, long long to) {
  int i;
  for (i = 0; i < config_count; i++) {
    long long end = i + 1 < config_count ? configs[i + 1].start : NEVER;
    if ((i == 0 || configs[i].start <= to) && end > from && configs[i].qport[qid] == port)
      return 1;
  }
  return 0;
}

void sht_model_egress_start(int id, long long first, int port, int qid,
                            int mark, int err) {
  packet_t *p;
  char text[200];
  int q, pos, j;
  long long bound;
  stats[SHT_STAT_EGRESS]++;
  at_drain = 0;
  launches_ready = 0;
  p = copy_of(id, qid, first, 0);
  if (!p) return;
  if (p->egressed) {
    report(first, "packet seen twice at egress", p);
    return;
  }
  if (port < 0 || port >= NUM_PORTS) {
    report(first, "egress port out of range", p);
    port = 0;
  }

  /* launch bound from an idle stream, carried forward in start order */
  if (open_records == 0 && first - max_egress_last > LAUNCH_EG_MAX && last_stall <= max_egress_last) {
    bound = first - LAUNCH_EG_MAX;
    if (bound > launch_floor) launch_floor = bound;
  }
  open_records++;
  p->launch_lo = launch_floor > p->last + 1 ? launch_floor : p->last + 1;

  p->egressed = 1;
  p->egress_first = first;
  p->egress_last = first;
  p->egress_port = port;
  p->egress_qid = qid;
  p->egress_bytes = -1;
  p->egress_mark = mark;
  p->egress_err = err;
  push(&egress_all, (int)(p - packets));
  push(&egress_port[port], (int)(p - packets));
  sht_sched_egress_start(p->copy == 0 ? id : -1, p->last, first, port, qid, p->bytes);

  if (qid != p->qid) {
    snprintf(text, sizeof(text), "egress queue %d, expected %d", qid, p->qid);
    report(first, text, p);
  }
  if (p->spilled && p->landed < p->cells) take_landing(p);
  if (err != (p->err | p->dram_err)) {
    snprintf(text, sizeof(text), "egress error flag %d, expected %d", err, p->err | p->dram_err);
    report(first, text, p);
  }
  if (p->spilled && p->landed < p->cells) {
    snprintf(text, sizeof(text), "left with %d of its %d cells read back from DRAM", p->landed,
             p->cells);
    report(first, text, p);
  }
  if (!port_possible(p->qid, port, p->launch_lo, first)) {
    snprintf(text, sizeof(text), "egress port %d, expected %d", port,
             config_at(first)->qport[p->qid]);
    report(first, text, p);
  }

  /* queue order, and drops seen from the ports */
  q = p->qid;
  pos = p->qpos;
  if (pos <= last_egress_pos[q]) {
    report(first, "queue order broken at egress", p);
  } else {
    for (j = queue_observed[q]; j < pos; j++) {
      packet_t *r = &packets[queue_requests[q].items[j]];
      if (!r->egressed) {
        r->design_dropped = 1;
        compare(r, first);
      }
    }
    queue_observed[q] = pos + 1;
    last_egress_pos[q] = pos;
  }
  compare(p, first);
}

void sht_model_egress_end(int id, int qid, long long last, int bytes) {
  packet_t *p;
  char text[200];
  at_drain = 0;
  p = copy_of(id, qid, last, 1);
  if (!p) return;
  if (!p->egressed) {
    report(last, "end of a packet whose first beat was not seen", p);
    return;
  }
  p->egress_last = last;
  p->egress_bytes = bytes;
  if (open_records > 0) open_records--;
  if (last > max_egress_last) max_egress_last = last;
  if (p->copy == 0) sht_sched_egress_end(id, last);
  if (bytes != p->bytes) {
    snprintf(text, sizeof(text), "egress bytes %d, expected %d", bytes, p->bytes);
    report(last, text, p);
  }
}

void sht_model_egress_stall(long long cycle) {
  if (cycle > last_stall) last_stall = cycle;
}

void sht_model_qstat_read(long long cycle) { push_time(&qstat_reads, cycle); }

static packet_t *packet_of(int id, long long cycle, const char *what) {
  char text[160];
  if (id < 0 || id >= index_of_id.count || index_of_id.items[id] < 0) {
    snprintf(text, sizeof(text), "%s of unknown packet id %d", what, id);
    report(cycle, text, NULL);
    return NULL;
  }
  return &packets[index_of_id.items[id]];
}

/* a copy on the named queue, or else the first on a queue with spill
   enabled, that is still held */
void sht_model_spill(int id, int qid, long long bound, long long floor) {
  packet_t *base = packet_of(id, bound, "spill");
  packet_t *p = NULL;
  int i;
  if (!base) return;
  for (i = 0; i < base->copies && !p; i++) {
    packet_t *r = base + i;
    if (!r->spilled && !r->egressed && r->qid == qid) p = r;
  }
  for (i = 0; i < base->copies && !p; i++) {
    packet_t *r = base + i;
    if (!r->spilled && !r->egressed && spill_queue[r->qid]) p = r;
  }
  if (!p) {
    report(bound, base->copies > 1 ? "more copies written to DRAM than queued on spilling queues"
                                   : "packet written to DRAM twice or after it left",
           base);
    return;
  }
  if (p->kind != KIND_REQUEST) report(bound, "discarded packet written to DRAM", p);
  p->spilled = 1;
  p->spill_bound = bound;
  p->pop_floor = floor > p->last ? floor : p->last;
  queue_spilled[p->qid] = 1;
  at_drain = 0;
  stats[SHT_STAT_SPILLED]++;
  push(&spill_events, (int)(p - packets));
}

/* queue of copy i of a packet, or -1 past its last copy; held when the copy
   may still be on chip, that is not refused, spilled or sent */
void sht_model_spill_read(int id, int qid, int cells, long long bound) {
  packet_t *base = packet_of(id, bound, "spill read");
  packet_t *p = NULL;
  int i;
  if (!base) return;
  for (i = 0; i < base->copies && !p; i++) {
    packet_t *r = base + i;
    if (r->spilled && r->qid == qid && r->read_reported < r->cells) p = r;
  }
  for (i = 0; i < base->copies && !p; i++) {
    packet_t *r = base + i;
    if (r->spilled && r->read_reported < r->cells) p = r;
  }
  if (!p) {
    report(bound, "more cells read by the spill engine than the packet's spilled copies have", base);
    return;
  }
  if (p->read_reported + cells > p->cells)
    report(bound, "more cells of a copy written to DRAM than it has", p);
  p->read_reported += cells;
  if (bound > p->read_bound) p->read_bound = bound;
  if (read_event_count == read_event_size) {
    read_event_size = read_event_size ? 2 * read_event_size : 256;
    read_events = (read_event_t *)realloc(read_events, (size_t)read_event_size * sizeof(read_event_t));
  }
  read_events[read_event_count].record = (int)(p - packets);
  read_events[read_event_count].cells = cells;
  read_events[read_event_count].bound = bound;
  read_event_count++;
  at_drain = 0;
}

int sht_model_copy_queue(int id, int copy, int *held) {
  const packet_t *base;
  *held = 0;
  if (id < 0 || id >= index_of_id.count || index_of_id.items[id] < 0) return -1;
  base = &packets[index_of_id.items[id]];
  if (copy < 0 || copy >= base->copies) return -1;
  base += copy;
  *held = base->kind == KIND_REQUEST && !(base->processed && !base->admit) && !base->spilled &&
          !base->egressed;
  return base->qid;
}

/* copies on queue qid between those of two packets that were certainly
   admitted, or -1 when either packet has no copy on the queue */
int sht_model_admitted_between(int qid, int first_id, int second_id) {
  const vector_t *v = &queue_requests[qid & (NUM_QUEUES - 1)];
  int from = -1, to = -1, count = 0, i, j;
  for (i = 0; i < 2; i++) {
    int id = i == 0 ? first_id : second_id;
    const packet_t *base;
    if (id < 0 || id >= index_of_id.count || index_of_id.items[id] < 0) return -1;
    base = &packets[index_of_id.items[id]];
    for (j = 0; j < base->copies; j++)
      if (base[j].qid == (qid & (NUM_QUEUES - 1))) break;
    if (j == base->copies) return -1;
    if (i == 0) from = base[j].qpos;
    else to = base[j].qpos;
  }
  for (i = from + 1; i < to && i < v->count; i++) {
    const packet_t *r = &packets[v->items[i]];
    if (r->kind == KIND_REQUEST && r->processed && r->admit && !r->either) count++;
  }
  return count;
}

/* the copies of a packet whose block could belong to more than one of its
   queues; their watermark spans are taken as unknown */
void sht_model_spill_unsure(int id) {
  packet_t *base = packet_of(id, -1, "spill");
  int i;
  if (!base) return;
  for (i = 0; i < base->copies; i++) base[i].unsure_spill = 1;
}

/* the spilled copy on the block's queue, else the first spilled copy not
   wholly landed */
static packet_t *landing_copy(packet_t *base, int qid) {
  int i;
  for (i = 0; i < base->copies; i++)
    if (base[i].spilled && base[i].landed < base[i].cells && base[i].qid == qid) return &base[i];
  for (i = 0; i < base->copies; i++)
    if (base[i].spilled && base[i].landed < base[i].cells) return &base[i];
  return NULL;
}

void sht_model_refill(int id, int qid, int cells, long long cycle) {
  packet_t *base = packet_of(id, cycle, "refill");
  if (!base) return;
  at_drain = 0;

  /* a burst may end one copy and start the next when a group names the
     queue twice */
  while (cells > 0) {
    packet_t *p = landing_copy(base, qid);
    int take;
    if (!p) {
      report(cycle, "more cells read back than the packet's copies in DRAM have", base);
      return;
    }
    take = p->cells - p->landed < cells ? p->cells - p->landed : cells;
    p->landed += take;
    cells -= take;
    if (p->landed == p->cells) {
      p->landed_at = cycle;
      stats[SHT_STAT_REFILLED]++;
    }
  }
}

void sht_model_dram_error(int id, int qid) {
  packet_t *base = packet_of(id, -1, "read error");
  packet_t *p;
  if (!base) return;
  p = landing_copy(base, qid);
  (p ? p : base)->dram_err = 1;
}

void sht_model_abandon(int qid, long long cycle) {
  int q = qid & (NUM_QUEUES - 1);
  abandons[q]++;
  at_drain = 0;
  if (cycle > abandon_cycle[q]) abandon_cycle[q] = cycle;
}

void sht_model_credit(int port, long long cycle) {
  if (port >= 0 && port < NUM_PORTS) push_time(&credit_times[port], cycle);
  launches_ready = 0;
  sht_sched_credit(port, cycle);
}

void sht_model_advance(long long now) {
  process(now, 0);
  check_xoff(now);
}

static void settle_migration(long long now) {
  int i;
  for (i = 0; i < spill_events.count; i++) {
    packet_t *r = &packets[spill_events.items[i]];
    if (r->spill_bound > now - REL_LAT_MAX || !r->processed) continue;
    apply_pop(r, r->spill_bound);
  }
  apply_read_events(now);
  for (i = 0; i < spill_events.count; i++) {
    packet_t *r = &packets[spill_events.items[i]];
    if (r->spill_bound > now - REL_LAT_MAX || !r->processed || r->released) continue;
    apply_landing(r, r->landed);
  }
}

static void settle_releases(long long now) {
  int i;
  settle_migration(now);
  while (release_ptr < egress_all.count) {
    packet_t *r = &packets[egress_all.items[release_ptr]];
    int port = r->egress_port;
    if (r->egress_first > now - REL_LAT_MAX) break;
    if (!r->processed) break;
    if (r->admit) release_launch(r, r->egress_first - LAUNCH_EG_MIN);
    certain_beats[port] += r->out_beats;
    window_ptr[port]++;
    release_ptr++;
  }
  for (i = correction_ptr; i < corrections.count; i++) {
    packet_t *r = &packets[corrections.items[i]];
    if (r->corrected || !all_decided(r)) continue;
    if (r->last + CORRECTION_LAT <= now || correction_seen(r) <= now) release_correction(r, r->last);
  }
  while (correction_ptr < corrections.count &&
         packets[corrections.items[correction_ptr]].corrected)
    correction_ptr++;
}

void sht_model_settle(long long now) {
  process(now, 1);
  if (next_decision == packet_count) {
    settle_releases(now);
    commits_before(now);
  }
}

void sht_model_quiescent(long long now) {
  if (now > quiet_cycle) quiet_cycle = now;
  sht_model_settle(now);
  check_xoff(now);
}

void sht_model_drained(long long now) {
  int q, j;
  if (now > quiet_cycle) quiet_cycle = now;
  drained = 1;
  for (q = 0; q < NUM_QUEUES; q++) {
    for (j = queue_observed[q]; j < queue_requests[q].count; j++) {
      packet_t *r = &packets[queue_requests[q].items[j]];
      if (!r->egressed) r->design_dropped = 1;
    }
    queue_observed[q] = queue_requests[q].count;
  }
  process(now, 1);
  settle_releases(now);
  for (j = 0; j < packet_count; j++) compare(&packets[j], now);
  if (next_decision < packet_count) report(now, "decisions left unsettled after the drain", NULL);
  check_xoff(now);
  drained = 0;
  at_drain = 1;
}

int sht_model_counter_exact(int kind, int index) {
  if (next_decision < packet_count) return 0;
  switch (kind) {
    case SHT_CNT_MIN:
      return !(index >= 0 && index < NUM_QUEUES && queue_unknown[index]);
    case SHT_CNT_POOL:
      return !(index >= 0 && index < NUM_POOLS && pool_unknown[index]);
    case SHT_CNT_ICLASS_SHARED:
    case SHT_CNT_ICLASS_HDRM:
    case SHT_CNT_XOFF:
      return !(index >= 0 && index < NUM_ICLASS && split_unknown[index]);
    case SHT_CNT_LOSSLESS_DROP:
      return !lossless_drop_unknown;
    default:
      return 1;
  }
}

/* Copies share their cells, which stay until the last copy has read them:
   a queued copy holds every cell and a popped copy its unread ones. O_q
   counts each copy, so the cells of a packet count once here. */
static long long free_cells(void) {
  long long used = 0;
  int q, j;
  for (q = 0; q < NUM_QUEUES; q++) used += onchip[q];
  for (j = 0; j < packet_count; j++) {
    const packet_t *parent = &packets[j];
    long long counted = 0;
    long long physical = 0;
    int i;
    if (!parent->mcast || parent->copy != 0) continue;
    for (i = 0; i < parent->copies; i++) {
      const packet_t *r = parent + i;
      long long cells = parent->corrected ? parent->cells : parent->decided_cells;
      if (!r->processed || !r->admit || r->released) continue;
      if (r->popped) cells = r->cells - r->read_applied;
      counted += cells;
      if (cells > physical) physical = cells;
    }
    used -= counted - physical;
  }
  return NUM_DESC - used;
}

int sht_model_counter(int kind, int index) {
  if (!sht_model_counter_exact(kind, index)) return SHT_UNKNOWN;
  switch (kind) {
    case SHT_CNT_ONCHIP:
      return (int)(onchip[index & (NUM_QUEUES - 1)] & 0x1FFFF);
    case SHT_CNT_MIN:
      return (int)(min_used[index & (NUM_QUEUES - 1)] & 0x1FFFF);
    case SHT_CNT_POOL:
      return (int)(pool_used[index & 3] & 0x1FFFF);
    case SHT_CNT_ICLASS_SHARED:
      return (int)(shared_used[index % NUM_ICLASS] & 0xFFFF);
    case SHT_CNT_ICLASS_HDRM:
      return (int)(hdrm_used[index % NUM_ICLASS] & 0xFFFF);
    case SHT_CNT_ICLASS_SUM:
      return (int)((shared_used[index % NUM_ICLASS] + hdrm_used[index % NUM_ICLASS]) & 0x1FFFF);
    case SHT_CNT_DESC:
      return (int)(desc_used & 0x1FFFF);
    case SHT_CNT_XOFF: {
      const config_t *c = &configs[config_count - 1];
      int k = index % NUM_ICLASS;
      if (!((c->lossless[k / 8] >> (k % 8)) & 1)) return 0;
      if (shared_used[k] >= c->xoff[k]) return 1;
      if (shared_used[k] < c->xon[k]) return 0;
      return xoff_state[k];
    }
    case SHT_CNT_LEN_ERR:
      return (int)len_err_count;
    case SHT_CNT_MCAST_DISCARD:
      return (int)mcast_discard_count;
    case SHT_CNT_QID_ERR:
      return (int)qid_err_count;
    case SHT_CNT_STATS_DROPS:
    case SHT_CNT_STATS_MARKS: {
      int count = 0;
      int j;
      for (j = 0; j < packet_count; j++) {
        const packet_t *r = &packets[j];
        if (r->kind != KIND_REQUEST || !r->processed || r->qid != index) continue;
        if (kind == SHT_CNT_STATS_DROPS ? !r->admit || r->lost : (r->admit && r->mark)) count++;
      }
      return count;
    }
    case SHT_CNT_LOSSLESS_DROP:
      return (int)lossless_drop_count;
    case SHT_CNT_DRAM: {
      long long d = dram_cells[index & (NUM_QUEUES - 1)];
      return (int)(d > 0x1FFFF ? 0x1FFFF : d);
    }
    case SHT_CNT_REFILL:
      return (int)(refill_used & 0x1FFFF);
    case SHT_CNT_DRAM_CLASS:
      return (int)dram_class[index % NUM_ICLASS];
    case SHT_CNT_FREE_CELLS:
      return (int)free_cells();
    case SHT_CNT_STATS_PKTS: {
      int count = 0;
      int j;
      for (j = 0; j < egress_all.count; j++)
        if (packets[egress_all.items[j]].egress_qid == index) count++;
      return count;
    }
    case SHT_CNT_REQUESTS:
      return queue_requests[index & (NUM_QUEUES - 1)].count;
    default:
      return SHT_UNKNOWN;
  }
}

/* watermarks */

static void add_step(long long time, long long delta) {
  if (step_count == step_size) {
    step_size = step_size ? 2 * step_size : 1024;
    steps = (step_t *)realloc(steps, (size_t)step_size * sizeof(step_t));
  }
  steps[step_count].time = time;
  steps[step_count].delta = delta;
  step_count++;
}

static void add_span(long long from, long long to, long long cells) {
  if (cells <= 0 || from > to) return;
  add_step(from, cells);
  if (to < NEVER) add_step(to + 1, -cells);
}

static int step_order(const void *a, const void *b) {
  long long x = ((const step_t *)a)->time;
  long long y = ((const step_t *)b)->time;
  return x < y ? -1 : x > y;
}

/* highest sum of the spans in any cycle from 'from' to 'to' */
static long long span_peak(long long from, long long to) {
  long long level = 0, peak;
  int i = 0;
  qsort(steps, (size_t)step_count, sizeof(step_t), step_order);
  while (i < step_count && steps[i].time <= from) level += steps[i++].delta;
  peak = level;
  while (i < step_count && steps[i].time <= to) {
    long long time = steps[i].time;
    while (i < step_count && steps[i].time == time) level += steps[i++].delta;
    if (level > peak) peak = level;
  }
  return peak;
}

/* A port launches a packet only with credits for all of its beats, so the
   launch comes no earlier than the return that covers the beats of every
   packet launched on the port up to it. The largest PORT_CREDIT_INIT of the
   run is taken, because a commit may change it under traffic. */
static void prepare_launches(void) {
  int port, j, k;
  if (launches_ready) return;
  for (port = 0; port < NUM_PORTS; port++) {
    const time_vector_t *t = &credit_times[port];
    long long init = 0, beats = 0;
    for (j = 0; j < config_count; j++)
      if (configs[j].credit_init[port] > init) init = configs[j].credit_init[port];
    for (k = 0; k < egress_port[port].count; k++) {
      packet_t *r = &packets[egress_port[port].items[k]];
      long long need;
      beats += r->out_beats;
      need = beats - init;
      r->launch_min = r->launch_lo;
      if (need > 0 && need <= t->count && t->items[need - 1] > r->launch_min)
        r->launch_min = t->items[need - 1];
    }
  }
  launches_ready = 1;
}

static long long release_end(long long launch) { return launch + REL_LAT_MAX + WMARK_SLACK; }

/* cycles in which the charge of copy p is certainly counted (sure), or may
   be counted; a spill pop releases the pool but not the queue, whose count
   returns with the refill */
static void charge_span(const packet_t *p, int pool_side, int sure) {
  long long end;
  if (!p->processed || !p->admit) return;
  if (sure) {
    if (p->design_dropped || p->unsure_spill) return;
    if (p->spilled || p->lost) {
      /* held until its pop, which follows its enqueue and every pop of an
         earlier spill turn */
      add_span(p->dec_hi + ADM_LAT, p->spilled ? p->pop_floor : p->last, p->cells);
      if (!pool_side && p->spilled && !p->lost && p->egressed && p->landed == p->cells)
        add_span(p->landed_at + WMARK_SLACK, p->launch_min - 1, p->cells);
      return;
    }
    end = p->egressed ? p->launch_min - 1 : p->last;
    add_span(p->dec_hi + ADM_LAT, end, p->cells);
    return;
  }
  if (p->lost)
    end = abandon_cycle[p->qid] >= 0 ? release_end(abandon_cycle[p->qid]) : NEVER;
  else if (p->spilled && pool_side && !p->unsure_spill)
    end = p->read_reported >= p->cells ? release_end(p->read_bound) : NEVER;
  else if (p->egressed)
    end = release_end(p->egress_first - LAUNCH_EG_MIN);
  else
    end = NEVER;
  add_span(p->dec_lo, end, p->decided_cells);
}

static void wmark_spans(int pool_side, int index, int sure) {
  int j;
  prepare_launches();
  step_count = 0;
  if (!pool_side) {
    const vector_t *v = &queue_requests[index];
    for (j = 0; j < v->count; j++) charge_span(&packets[v->items[j]], 0, sure);
    return;
  }
  for (j = 0; j < packet_count; j++) {
    const packet_t *p = &packets[j];
    int picked = p->charge == CHG_POOL && p->pool == index;
    if (sure ? picked && p->pool_maybe == 1 << index : picked || (p->pool_maybe >> index & 1))
      charge_span(p, 1, sure);
  }
}

static long long wmark_current(int pool_side, int index, int *exact) {
  if (pool_side) {
    *exact = sht_model_counter_exact(SHT_CNT_POOL, index);
    return pool_used[index];
  }
  *exact = next_decision == packet_count;
  return onchip[index];
}

static long long refill_slack(int pool_side, int index) {
  return !pool_side && queue_spilled[index] ? REFILL_BURSTS_MAX * BURST_CELLS : 0;
}

int sht_model_wmark_bound(int kind, int index, long long cycle, int upper) {
  int side = kind == SHT_WMARK_POOL;
  long long from, peak, current;
  int exact;
  index &= side ? NUM_POOLS - 1 : NUM_QUEUES - 1;
  from = wmark_from[side][index];
  current = wmark_current(side, index, &exact);
  wmark_spans(side, index, !upper);
  if (upper) {
    peak = span_peak(from, cycle) + refill_slack(side, index);
    if (wmark_restart_high[side][index] > peak) peak = wmark_restart_high[side][index];
  } else {
    peak = span_peak(from + 1, cycle - 1);
    if (wmark_restart_low[side][index] > peak) peak = wmark_restart_low[side][index];
  }
  if (exact && current > peak) peak = current;
  return (int)(peak > 0x1FFFF ? 0x1FFFF : peak);
}

/* a read restarts the watermark from the usage of its cycle */
void sht_model_wmark_read(int kind, int index, long long cycle) {
  int side = kind == SHT_WMARK_POOL;
  long long current;
  int exact;
  index &= side ? NUM_POOLS - 1 : NUM_QUEUES - 1;
  current = wmark_current(side, index, &exact);
  if (exact) {
    wmark_restart_low[side][index] = current;
    wmark_restart_high[side][index] = current;
  } else {
    wmark_spans(side, index, 1);
    wmark_restart_low[side][index] = span_peak(cycle, cycle);
    wmark_spans(side, index, 0);
    wmark_restart_high[side][index] = span_peak(cycle, cycle) + refill_slack(side, index);
  }
  wmark_from[side][index] = cycle;
}

int sht_model_at_drain(void) { return at_drain; }

int sht_model_stat(int kind) {
  if (kind == SHT_STAT_PENDING) return packet_count - next_decision;
  if (kind == SHT_STAT_ERRORS) return error_count;
  if (kind >= 0 && kind < 32) return stats[kind];
  return 0;
}

/* Every decided copy since reset, by its fate: dropped by admission, or
   admitted and then sent on egress, lost with a segment, or still held. A
   copy's cells are those it was queued with. */
long long sht_model_tally(int kind) {
  long long sum = 0;
  int j;
  for (j = 0; j < packet_count; j++) {
    const packet_t *p = &packets[j];
    int fate;
    if (p->kind != KIND_REQUEST) continue;
    if (!p->processed)
      fate = SHT_TALLY_UNDECIDED;
    else if (!p->admit)
      fate = SHT_TALLY_DROPPED;
    else if (p->egressed)
      fate = SHT_TALLY_LEFT;
    else if (p->lost)
      fate = SHT_TALLY_LOST;
    else
      fate = SHT_TALLY_HELD;
    if (kind == fate) sum++;
    if (kind == SHT_TALLY_ADMITTED && p->processed && p->admit) sum++;
    if (fate >= SHT_TALLY_LEFT && fate <= SHT_TALLY_HELD &&
        kind == fate + SHT_TALLY_LEFT_CELLS - SHT_TALLY_LEFT)
      sum += p->cells;
    if (kind == SHT_TALLY_ADMITTED_CELLS && p->processed && p->admit) sum += p->cells;
  }
  return sum;
}

int sht_model_errors(void) { return error_count; }

long long sht_model_bytes(int kind, int index, long long from, long long to) {
  long long sum = 0;
  int i;
  for (i = 0; i < egress_all.count; i++) {
    const packet_t *p = &packets[egress_all.items[i]];
    int match = 0;
    if (p->egress_first < from || p->egress_first >= to) continue;
    if (kind == SHT_BYTES_QUEUE)
      match = p->egress_qid == index;
    else if (kind == SHT_BYTES_PORT)
      match = p->egress_port == index;
    else if (kind == SHT_BYTES_ECLASS) {
      const config_t *c = config_at(p->egress_first);
      int e;
      for (e = 0; e < NUM_ECLASS; e++)
        if (p->egress_qid >= c->ebase[e] && p->egress_qid < c->ebase[e] + c->ecount[e]) break;
      match = e == index;
    }
    if (match) sum += p->egress_bytes;
  }
  return sum;
}
