#include "sht_model_sched.h"

#include <limits.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define NUM_QUEUES 1024
#define NUM_ECLASS 48
#define NUM_PORTS 6
#define QUANTUM_ZERO 65536

/* A packet is certainly in H from ENQUEUE_SPAN cycles after its last ingress
   beat. Its launch comes at least LAUNCH_EG_MIN cycles before its first egress
   beat and not before CREDIT_LAT cycles after the return that lets the port's
   returned credits, plus PORT_CREDIT_INIT, cover the beats of the port's
   packets up to and including it. The floor is taken CREDIT_SLACK cycles
   earlier than that. Where credits are set so high that they bound nothing,
   LAUNCH_SPAN cycles before the first egress beat is taken as the earliest
   launch instead. */
#define ENQUEUE_SPAN 64
#define LAUNCH_SPAN 4096
#define LAUNCH_EG_MIN 9
#define CREDIT_LAT 3
#define CREDIT_SLACK 4
#define PAUSE_LAT 2
#define MAX_PRINTED 12

/* A launch needs room in the egress window, fewer than EG_WINDOW_BEATS beats
   launched and not sent, and packets start on the stream in launch order, so
   at most that many beats of other packets are sent from a launch to its
   packet's first beat. WINDOW_SLACK beats allow for the cycle in which room is
   judged. The bound is used only where the egress beats are fed in. */
#define EG_WINDOW_BEATS 16
#define WINDOW_SLACK 2
#define BEAT_RING 64

typedef struct {
  long long start;
  int lossless[NUM_PORTS];
  int port_strict[NUM_PORTS];
  int port_shaper[NUM_PORTS];
  long long port_quantum[NUM_PORTS];
  long long port_rate[NUM_PORTS][2];
  long long port_burst[NUM_PORTS][2];
  long long credit_init[NUM_PORTS];
  int qbase[NUM_ECLASS];
  int qcount[NUM_ECLASS];
  int class_strict[NUM_ECLASS];
  int class_shaper[NUM_ECLASS];
  long long class_quantum[NUM_ECLASS];
  long long class_rate[NUM_ECLASS][2];
  long long class_burst[NUM_ECLASS][2];
  int queue_strict[NUM_QUEUES];
  long long queue_quantum[NUM_QUEUES];
  int queue_class[NUM_QUEUES];
} sched_config_t;

typedef struct {
  int id;
  long long enqueued;
  long long first;
  long long last;
  int port;
  int qid;
  int eclass;
  int bytes;
  long long launch_floor;
  /* the launch bound with the egress window, and the configurations that may
     govern the launch (a launch in cycle L was selected under the
     configuration of cycle L - 1) */
  long long launch_lo;
  int gov_lo;
  int gov_hi;
} sched_packet_t;

typedef struct {
  long long from;
  long long to;
} span_t;

typedef struct {
  span_t *items;
  int count;
  int size;
} span_list_t;

static uint32_t raw_flop[0x1000 / 4];
static uint32_t raw_mode[NUM_QUEUES];

static sched_config_t *configs;
static int config_count;
static int config_size;

static sched_packet_t *packets;
static int packet_count;
static int packet_size;
static int *index_of_id;
static int index_size;

static long long *credit_times[NUM_PORTS];
static long long credit_count[NUM_PORTS];
static long long credit_size[NUM_PORTS];
static long long port_beats[NUM_PORTS];
static long long checked_beats[NUM_PORTS];
static int credit_errors;
static long long beat_ring[BEAT_RING];
static long long beat_total;

static const char *level_name(int level);
static void print_gaps(int level, int index, const span_list_t *l, long long from, long long to);

static long long quantum_of(uint32_t field) { return field ? (long long)field : QUANTUM_ZERO; }

static void decode(sched_config_t *c) {
  int i, q;
  for (i = 0; i < NUM_PORTS; i++) {
    uint32_t cfg = raw_flop[(0x120 + 4 * i) / 4];
    c->lossless[i] = (int)(raw_flop[(0x100 + 4 * i) / 4] & 0xFFu);
    c->port_strict[i] = (int)(cfg & 1u);
    c->port_shaper[i] = (int)((cfg >> 1) & 1u);
    c->port_quantum[i] = quantum_of(cfg >> 16);
    c->port_rate[i][SHT_RATE_CIR] = raw_flop[(0x160 + 4 * i) / 4] & 0xFFFFFFu;
    c->port_rate[i][SHT_RATE_PIR] = raw_flop[(0x180 + 4 * i) / 4] & 0xFFFFFFu;
    c->port_burst[i][SHT_RATE_CIR] = raw_flop[(0x1A0 + 4 * i) / 4] & 0xFFFFFFu;
    c->port_burst[i][SHT_RATE_PIR] = raw_flop[(0x1C0 + 4 * i) / 4] & 0xFFFFFFu;
    c->credit_init[i] = raw_flop[(0x140 + 4 * i) / 4] & 0xFFFFu;
  }
  for (i = 0; i < NUM_ECLASS; i++) {
    uint32_t range = raw_flop[(0x600 + 32 * i) / 4];
    uint32_t cfg = raw_flop[(0x604 + 32 * i) / 4];
    c->qbase[i] = (int)(range & 0x3FFu);
    c->qcount[i] = (int)((range >> 16) & 0x7FFu);
    c->class_strict[i] = (int)(cfg & 1u);
    c->class_shaper[i] = (int)((cfg >> 1) & 1u);
    c->class_quantum[i] = quantum_of(cfg >> 16);
    c->class_rate[i][SHT_RATE_CIR] = raw_flop[(0x608 + 32 * i) / 4] & 0xFFFFFFu;
    c->class_rate[i][SHT_RATE_PIR] = raw_flop[(0x60C + 32 * i) / 4] & 0xFFFFFFu;
    c->class_burst[i][SHT_RATE_CIR] = raw_flop[(0x610 + 32 * i) / 4] & 0xFFFFFFu;
    c->class_burst[i][SHT_RATE_PIR] = raw_flop[(0x614 + 32 * i) / 4] & 0xFFFFFFu;
  }
  for (q = 0; q < NUM_QUEUES; q++) {
    c->queue_strict[q] = (int)((raw_mode[q] >> 8) & 1u);
    c->queue_quantum[q] = quantum_of(raw_mode[q] >> 16);
    c->queue_class[q] = -1;
  }
  for (i = 0; i < NUM_ECLASS; i++)
    for (q = c->qbase[i]; q < c->qbase[i] + c->qcount[i] && q < NUM_QUEUES; q++)
      if (c->queue_class[q] < 0) c->queue_class[q] = i;
}

static void add_config(long long start) {
  if (config_count == config_size) {
    config_size = config_size ? 2 * config_size : 8;
    configs = (sched_config_t *)realloc(configs, (size_t)config_size * sizeof(sched_config_t));
  }
  decode(&configs[config_count]);
  configs[config_count].start = start;
  config_count++;
}

static int config_index(long long cycle) {
  int i;
  for (i = config_count - 1; i > 0; i--)
    if (configs[i].start <= cycle) return i;
  return 0;
}

void sht_sched_reset(void) {
  int i;
  memset(raw_flop, 0, sizeof(raw_flop));
  memset(raw_mode, 0, sizeof(raw_mode));
  for (i = 0; i < NUM_PORTS; i++) {
    raw_flop[(0x120 + 4 * i) / 4] = 0x08000000u;
    raw_flop[(0x140 + 4 * i) / 4] = 128;
    credit_count[i] = 0;
    port_beats[i] = 0;
    checked_beats[i] = 0;
  }
  credit_errors = 0;
  beat_total = 0;
  for (i = 0; i < NUM_ECLASS; i++) raw_flop[(0x604 + 32 * i) / 4] = 0x08000000u;
  config_count = 0;
  add_config(0);
  packet_count = 0;
  for (i = 0; i < index_size; i++) index_of_id[i] = -1;
}

void sht_sched_apb_write(int addr, int data, int strb) {
  uint32_t a = (uint32_t)addr & 0xFFFFCu;
  uint32_t mask = 0;
  uint32_t *word = NULL;
  int b;
  for (b = 0; b < 4; b++)
    if ((strb >> b) & 1) mask |= 0xFFu << (8 * b);
  if (a < 0x1000u)
    word = &raw_flop[a / 4];
  else if (a >= 0x10000u && a < 0x10000u + 16u * NUM_QUEUES && (a & 0xFu) == 4u)
    word = &raw_mode[(a - 0x10000u) / 16];
  if (word) *word = (*word & ~mask) | ((uint32_t)data & mask);
}

void sht_sched_commit(long long cycle) { add_config(cycle + 1); }

void sht_sched_credit(int port, long long cycle) {
  if (port < 0 || port >= NUM_PORTS) return;
  if (credit_count[port] == credit_size[port]) {
    credit_size[port] = credit_size[port] ? 2 * credit_size[port] : 4096;
    credit_times[port] =
        (long long *)realloc(credit_times[port], (size_t)credit_size[port] * sizeof(long long));
  }
  credit_times[port][credit_count[port]++] = cycle;
}

void sht_sched_egress_beat(long long cycle) {
  beat_ring[beat_total % BEAT_RING] = cycle;
  beat_total++;
}

/* the cycle of the beat EG_WINDOW_BEATS + WINDOW_SLACK places before cycle
   first, or -1 without a beat feed */
static long long window_floor(long long first) {
  long long i;
  int seen = 0;
  for (i = beat_total - 1; i >= 0 && i >= beat_total - BEAT_RING; i--) {
    if (beat_ring[i % BEAT_RING] >= first) continue;
    seen++;
    if (seen == EG_WINDOW_BEATS + WINDOW_SLACK) return beat_ring[i % BEAT_RING];
  }
  return -1;
}

void sht_sched_egress_start(int id, long long enqueued, long long first, int port,
                            int qid, int bytes) {
  sched_packet_t *p;
  const sched_config_t *c = &configs[config_index(first)];
  long long window;
  if (id < 0) return;
  if (packet_count == packet_size) {
    packet_size = packet_size ? 2 * packet_size : 4096;
    packets = (sched_packet_t *)realloc(packets, (size_t)packet_size * sizeof(sched_packet_t));
  }
  if (id >= index_size) {
    int old = index_size;
    int i;
    index_size = 2 * id + 1024;
    index_of_id = (int *)realloc(index_of_id, (size_t)index_size * sizeof(int));
    for (i = old; i < index_size; i++) index_of_id[i] = -1;
  }
  p = &packets[packet_count];
  p->id = id;
  p->enqueued = enqueued;
  p->first = first;
  p->last = first;
  p->port = port;
  p->qid = qid & (NUM_QUEUES - 1);
  p->eclass = configs[config_index(first - LAUNCH_EG_MIN - 1)].queue_class[p->qid];
  p->bytes = bytes;
  p->launch_floor = first - LAUNCH_SPAN;
  if (enqueued + 1 > p->launch_floor) p->launch_floor = enqueued + 1;
  if (port >= 0 && port < NUM_PORTS) {
    long long needed;
    port_beats[port] += (bytes + 127) / 128;
    needed = port_beats[port] - c->credit_init[port];
    if (needed > 0 && needed <= credit_count[port] &&
        credit_times[port][needed - 1] + CREDIT_LAT - CREDIT_SLACK > p->launch_floor)
      p->launch_floor = credit_times[port][needed - 1] + CREDIT_LAT - CREDIT_SLACK;
  }
  p->launch_lo = p->launch_floor;
  window = window_floor(first);
  if (window > p->launch_lo) p->launch_lo = window;
  p->gov_lo = config_index(p->launch_lo - 1);
  p->gov_hi = config_index(first - LAUNCH_EG_MIN - 1);
  index_of_id[id] = packet_count;
  packet_count++;
}

/* largest PORT_CREDIT_INIT of a port in the configurations active from
   cycle from to cycle to */
static long long credit_init_max(int port, long long from, long long to) {
  int first_config = config_index(from);
  long long most = configs[first_config].credit_init[port];
  int i;
  for (i = first_config + 1; i < config_count && configs[i].start <= to; i++)
    if (configs[i].credit_init[port] > most) most = configs[i].credit_init[port];
  return most;
}

/* A packet of a port whose first egress beat is in cycle first was launched
   by first - LAUNCH_EG_MIN, so the credits returned up to CREDIT_LAT cycles
   before that, plus PORT_CREDIT_INIT, must cover the beats of the port's
   packets up to and including it. Called at the last beat of every packet
   and copy, in the port's order, with the beats sent. */
int sht_sched_credit_check(int port, int beats, long long first) {
  long long latest = first - LAUNCH_EG_MIN - CREDIT_LAT;
  long long needed;
  if (port < 0 || port >= NUM_PORTS) return 0;
  checked_beats[port] += beats;
  needed = checked_beats[port] - credit_init_max(port, first - LAUNCH_SPAN, first - LAUNCH_EG_MIN);
  if (needed <= 0) return 0;
  if (needed <= credit_count[port] && credit_times[port][needed - 1] <= latest) return 0;
  credit_errors++;
  if (credit_errors <= MAX_PRINTED) {
    if (needed > credit_count[port])
      printf("SCHED-ERROR port %d: packet with its first egress beat at cycle %lld needs %lld "
             "returned credits, only %lld were returned\n",
             port, first, needed, credit_count[port]);
    else
      printf("SCHED-ERROR port %d: packet with its first egress beat at cycle %lld needs credit "
             "return %lld, which came at cycle %lld, after cycle %lld (launch at most %d cycles "
             "before the first beat, returns counted %d cycles after them)\n",
             port, first, needed, credit_times[port][needed - 1], latest, LAUNCH_EG_MIN,
             CREDIT_LAT);
    fflush(stdout);
  }
  return 1;
}

void sht_sched_egress_end(int id, long long last) {
  if (id >= 0 && id < index_size && index_of_id[id] >= 0) packets[index_of_id[id]].last = last;
}

int sht_sched_class_of(int qid, long long cycle) {
  return configs[config_index(cycle)].queue_class[qid & (NUM_QUEUES - 1)];
}

/* children */

static int child_of(const sched_packet_t *p, int level) {
  if (level == SHT_LEVEL_QUEUE) return p->qid;
  if (level == SHT_LEVEL_CLASS) return p->eclass;
  return p->port;
}

static int parent_of(const sched_packet_t *p, int level) {
  if (level == SHT_LEVEL_QUEUE) return p->eclass;
  if (level == SHT_LEVEL_CLASS) return p->port;
  return 0;
}

/* children of a parent under one configuration, in index order */
static int children(const sched_config_t *c, int level, int parent, int *list) {
  int n = 0;
  int i;
  if (level == SHT_LEVEL_QUEUE) {
    if (parent < 0 || parent >= NUM_ECLASS) return 0;
    for (i = c->qbase[parent]; i < c->qbase[parent] + c->qcount[parent] && i < NUM_QUEUES; i++)
      if (c->queue_class[i] == parent) list[n++] = i;
  } else if (level == SHT_LEVEL_CLASS) {
    for (i = 8 * parent; i < 8 * parent + 8 && i < NUM_ECLASS; i++)
      if (c->qcount[i] > 0) list[n++] = i;
  } else {
    for (i = 0; i < NUM_PORTS; i++) list[n++] = i;
  }
  return n;
}

static int is_strict(const sched_config_t *c, int level, int child) {
  if (level == SHT_LEVEL_QUEUE) return c->queue_strict[child];
  if (level == SHT_LEVEL_CLASS) return c->class_strict[child];
  return c->port_strict[child];
}

static long long weight_of(const sched_config_t *c, int level, int child) {
  if (level == SHT_LEVEL_QUEUE) return c->queue_quantum[child];
  if (level == SHT_LEVEL_CLASS) return c->class_quantum[child];
  return c->port_quantum[child];
}

/* certain backlog */

static void push_span(span_list_t *l, long long from, long long to) {
  if (l->count == l->size) {
    l->size = l->size ? 2 * l->size : 64;
    l->items = (span_t *)realloc(l->items, (size_t)l->size * sizeof(span_t));
  }
  l->items[l->count].from = from;
  l->items[l->count].to = to;
  l->count++;
}

static int compare_time(const void *a, const void *b) {
  long long x = *(const long long *)a;
  long long y = *(const long long *)b;
  return x < y ? -1 : (x > y ? 1 : 0);
}

static int compare_span(const void *a, const void *b) {
  return compare_time(&((const span_t *)a)->from, &((const span_t *)b)->from);
}

/* intervals in which one queue's H certainly holds a packet, appended to out,
   with each launch no earlier than its floor or, with by_window, its bound
   from the egress window */
static void queue_spans_by(int qid, span_list_t *out, int by_window) {
  long long *in_times;
  long long *out_times;
  int n = 0;
  int i, a, b;
  long long depth = 0;
  long long open_at = 0;
  for (i = 0; i < packet_count; i++)
    if (packets[i].qid == qid) n++;
  if (n == 0) return;
  in_times = (long long *)malloc((size_t)n * sizeof(long long));
  out_times = (long long *)malloc((size_t)n * sizeof(long long));
  n = 0;
  for (i = 0; i < packet_count; i++)
    if (packets[i].qid == qid) {
      in_times[n] = packets[i].enqueued + ENQUEUE_SPAN;
      out_times[n] = by_window ? packets[i].launch_lo : packets[i].launch_floor;
      n++;
    }
  qsort(in_times, (size_t)n, sizeof(long long), compare_time);
  qsort(out_times, (size_t)n, sizeof(long long), compare_time);

  /* depth at t counts arrivals at or before t less launches that may have
     happened at or before t */
  a = 0;
  b = 0;
  while (a < n || b < n) {
    long long t = (a < n && (b >= n || in_times[a] <= out_times[b])) ? in_times[a] : out_times[b];
    long long before = depth;
    while (a < n && in_times[a] == t) {
      depth++;
      a++;
    }
    while (b < n && out_times[b] == t) {
      depth--;
      b++;
    }
    if (before < 1 && depth >= 1) open_at = t;
    if (before >= 1 && depth < 1) push_span(out, open_at, t);
  }
  free(in_times);
  free(out_times);
}

static void queue_spans(int qid, span_list_t *out) { queue_spans_by(qid, out, 0); }

/* union of the certain-backlog intervals of the child's queues */
static void child_spans(int level, int index, span_list_t *out) {
  static char seen[NUM_QUEUES];
  span_list_t raw = {NULL, 0, 0};
  int i, q;
  memset(seen, 0, sizeof(seen));
  for (i = 0; i < packet_count; i++)
    if (child_of(&packets[i], level) == index) seen[packets[i].qid] = 1;
  for (q = 0; q < NUM_QUEUES; q++)
    if (seen[q]) queue_spans(q, &raw);
  out->count = 0;
  if (raw.count == 0) return;
  qsort(raw.items, (size_t)raw.count, sizeof(span_t), compare_span);
  for (i = 0; i < raw.count; i++) {
    if (out->count > 0 && raw.items[i].from <= out->items[out->count - 1].to) {
      if (raw.items[i].to > out->items[out->count - 1].to)
        out->items[out->count - 1].to = raw.items[i].to;
    } else {
      push_span(out, raw.items[i].from, raw.items[i].to);
    }
  }
  free(raw.items);
}

static int covered(const span_list_t *l, long long from, long long to) {
  int lo = 0;
  int hi = l->count - 1;
  while (lo <= hi) {
    int mid = (lo + hi) / 2;
    if (l->items[mid].from > from)
      hi = mid - 1;
    else if (l->items[mid].to < to)
      lo = mid + 1;
    else
      return 1;
  }
  return 0;
}

int sht_sched_backlogged(int level, int index, long long from, long long to) {
  span_list_t spans = {NULL, 0, 0};
  int result;
  child_spans(level, index, &spans);
  result = covered(&spans, from, to);
  free(spans.items);
  return result;
}

void sht_sched_print_gaps(int level, int index, long long from, long long to) {
  span_list_t spans = {NULL, 0, 0};
  child_spans(level, index, &spans);
  print_gaps(level, index, &spans, from, to);
  free(spans.items);
  fflush(stdout);
}

/* byte series of one child, in egress order */

typedef struct {
  long long *times;
  long long *sums;
  int count;
} series_t;

static void build_series(int level, int index, series_t *s) {
  int i, n = 0;
  long long sum = 0;
  for (i = 0; i < packet_count; i++)
    if (child_of(&packets[i], level) == index) n++;
  s->times = (long long *)malloc((size_t)(n + 1) * sizeof(long long));
  s->sums = (long long *)malloc((size_t)(n + 1) * sizeof(long long));
  s->count = n;
  s->sums[0] = 0;
  n = 0;
  for (i = 0; i < packet_count; i++)
    if (child_of(&packets[i], level) == index) {
      s->times[n] = packets[i].first;
      sum += packets[i].bytes;
      s->sums[++n] = sum;
    }
}

static void free_series(series_t *s) {
  free(s->times);
  free(s->sums);
}

static int first_at_or_after(const series_t *s, long long t) {
  int lo = 0;
  int hi = s->count;
  while (lo < hi) {
    int mid = (lo + hi) / 2;
    if (s->times[mid] < t)
      lo = mid + 1;
    else
      hi = mid;
  }
  return lo;
}

static long long series_bytes(const series_t *s, long long from, long long to) {
  return s->sums[first_at_or_after(s, to)] - s->sums[first_at_or_after(s, from)];
}

/* every distinct window of the given length inside [from, to) */
static long long *window_starts(const series_t *list, int lists, long long from, long long to,
                                long long window, int *count) {
  long long *starts;
  int n = 2;
  int i, j, k;
  for (i = 0; i < lists; i++) n += 2 * list[i].count;
  starts = (long long *)malloc((size_t)n * sizeof(long long));
  k = 0;
  starts[k++] = from;
  starts[k++] = to - window;
  for (i = 0; i < lists; i++)
    for (j = 0; j < list[i].count; j++) {
      long long a = list[i].times[j];
      long long b = list[i].times[j] - window + 1;
      if (a >= from && a <= to - window) starts[k++] = a;
      if (b >= from && b <= to - window) starts[k++] = b;
    }
  qsort(starts, (size_t)k, sizeof(long long), compare_time);
  n = 0;
  for (i = 0; i < k; i++)
    if (n == 0 || starts[i] != starts[n - 1]) starts[n++] = starts[i];
  *count = to - window >= from ? n : 0;
  return starts;
}

static const char *level_name(int level) {
  if (level == SHT_LEVEL_QUEUE) return "queue";
  if (level == SHT_LEVEL_CLASS) return "class";
  return "port";
}

/* the first gaps in a child's certain backlog, to explain an unsteady window */
static void print_gaps(int level, int index, const span_list_t *l, long long from, long long to) {
  long long at = from;
  int printed = 0;
  int i;
  for (i = 0; i < l->count && at < to && printed < 4; i++) {
    if (l->items[i].to <= at) continue;
    if (l->items[i].from > at) {
      printf("gap: %s %d not certainly backlogged from cycle %lld to %lld\n", level_name(level),
             index, at, l->items[i].from < to ? l->items[i].from : to);
      printed++;
    }
    at = l->items[i].to;
  }
  if (at < to && printed < 4)
    printf("gap: %s %d not certainly backlogged from cycle %lld to %lld\n", level_name(level),
           index, at, to);
}

int sht_sched_check_shares(int level, int parent, long long from, long long to,
                           long long window, int *windows, int *unsteady) {
  int list[NUM_QUEUES];
  int config = config_index(from);
  const sched_config_t *c = &configs[config];
  int n = children(c, level, parent, list);
  series_t *series = (series_t *)calloc((size_t)(n > 0 ? n : 1), sizeof(series_t));
  span_list_t *spans = (span_list_t *)calloc((size_t)(n > 0 ? n : 1), sizeof(span_list_t));
  double *low = (double *)malloc((size_t)(n > 0 ? n : 1) * sizeof(double));
  double *high = (double *)malloc((size_t)(n > 0 ? n : 1) * sizeof(double));
  long long *starts;
  int start_count;
  int failed = 0;
  int i, w;

  *windows = 0;
  *unsteady = 0;
  for (i = 0; i < n; i++) {
    build_series(level, list[i], &series[i]);
    child_spans(level, list[i], &spans[i]);
    low[i] = 2.0;
    high[i] = -1.0;
  }
  starts = window_starts(series, n, from, to, window, &start_count);

  for (w = 0; w < start_count; w++) {
    long long s = starts[w];
    long long e = s + window;
    long long bytes[NUM_QUEUES];
    int in_set[NUM_QUEUES];
    long long total = 0;
    long long weights = 0;
    int members = 0;
    int steady = config_index(e - 1) == config;
    for (i = 0; i < n; i++) {
      bytes[i] = series_bytes(&series[i], s, e);
      in_set[i] = !is_strict(c, level, list[i]) && covered(&spans[i], s, e);
      if (in_set[i]) {
        members++;
        total += bytes[i];
        weights += weight_of(c, level, list[i]);
      } else if (bytes[i] > 0) {
        steady = 0;
      }
    }
    if (!steady || members < 2 || total == 0) {
      if (*unsteady == 0)
        for (i = 0; i < n; i++)
          if (!is_strict(c, level, list[i]) && bytes[i] > 0 && !in_set[i])
            print_gaps(level, list[i], &spans[i], s, e);
      (*unsteady)++;
      continue;
    }
    (*windows)++;
    for (i = 0; i < n; i++) {
      double share, weight;
      if (!in_set[i]) continue;
      share = (double)bytes[i] / (double)total;
      weight = (double)weight_of(c, level, list[i]) / (double)weights;
      if (share / weight < low[i]) low[i] = share / weight;
      if (share / weight > high[i]) high[i] = share / weight;
      if (fabs(share - weight) > 0.02 * weight) {
        failed++;
        if (failed <= MAX_PRINTED)
          printf("SCHED-ERROR %s %d of parent %d: byte share %.4f outside 2%% of weight %.4f "
                 "over cycles %lld to %lld (%lld of %lld bytes)\n",
                 level_name(level), list[i], parent, share, weight, s, e, bytes[i], total);
      }
    }
  }
  for (i = 0; i < n; i++) {
    if (high[i] >= 0.0)
      printf("shares: %s %d of parent %d, quantum %lld, share over weight %.4f to %.4f in %d "
             "windows of %lld cycles\n",
             level_name(level), list[i], parent, weight_of(c, level, list[i]), low[i], high[i],
             *windows, window);
    free_series(&series[i]);
    free(spans[i].items);
  }
  fflush(stdout);
  free(starts);
  free(series);
  free(spans);
  free(low);
  free(high);
  return failed;
}

/* Packets whose first egress beat is in [from, to) are judged, and with
   launched_from above 0 only those whose launch floor is at or after it. */
static int check_strict(int level, int parent, long long from, long long to,
                        long long launched_from, int allowance, int *checked) {
  int list[NUM_QUEUES];
  int config = config_index(from);
  const sched_config_t *c = &configs[config];
  int n = children(c, level, parent, list);
  int failed = 0;
  int i, h;
  *checked = 0;
  for (h = 0; h < n; h++) {
    span_list_t spans = {NULL, 0, 0};
    int *used;
    if (!is_strict(c, level, list[h])) continue;
    child_spans(level, list[h], &spans);
    used = (int *)calloc((size_t)(spans.count > 0 ? spans.count : 1), sizeof(int));

    /* a launch of a lower child while h was backlogged across every cycle the
       launch may have taken */
    for (i = 0; i < packet_count; i++) {
      const sched_packet_t *p = &packets[i];
      int child = child_of(p, level);
      int rank_lower;
      int lo = 0;
      int hi = spans.count - 1;
      int hit = -1;
      if (p->first < from || p->first >= to || parent_of(p, level) != parent) continue;
      if (config_index(p->launch_floor) != config || p->launch_floor < launched_from) continue;
      rank_lower = !is_strict(c, level, child) || child > list[h];
      while (lo <= hi) {
        int mid = (lo + hi) / 2;
        if (spans.items[mid].from > p->launch_floor)
          hi = mid - 1;
        else if (spans.items[mid].to < p->first)
          lo = mid + 1;
        else {
          hit = mid;
          break;
        }
      }
      if (hit < 0) continue;
      (*checked)++;
      if (!rank_lower || child == list[h]) continue;
      used[hit]++;
      if (used[hit] > allowance) {
        failed++;
        if (failed <= MAX_PRINTED)
          printf("SCHED-ERROR strict %s %d of parent %d backlogged since cycle %lld, yet %s %d "
                 "launched packet %d (%d bytes, first egress beat at cycle %lld)\n",
                 level_name(level), list[h], parent, spans.items[hit].from, level_name(level),
                 child, p->id, p->bytes, p->first);
      }
    }
    free(used);
    free(spans.items);
  }
  fflush(stdout);
  return failed;
}

int sht_sched_check_strict(int level, int parent, long long from, long long to,
                           int allowance, int *checked) {
  return check_strict(level, parent, from, to, 0, allowance, checked);
}

int sht_sched_check_strict_launched(int level, int parent, long long from, long long to,
                                    int allowance, int *checked) {
  return check_strict(level, parent, from, to, from, allowance, checked);
}

/* Over any span a shaped class or port launches at most its rate times the
   span, plus its burst, plus one packet. The packets of one class or port are
   launched in the order they leave, so the launches of packets i to j lie
   within the launch floor of i and LAUNCH_EG_MIN cycles before the first
   beat of j. Packets with their first beat in [from, to) and their floor in
   the configuration of from are judged. */
static int check_overshoot(int level, int index, int bucket, int config, long long from,
                           long long to, double rate, long long burst) {
  int *members = (int *)malloc((size_t)(packet_count > 0 ? packet_count : 1) * sizeof(int));
  int n = 0;
  int failed = 0;
  int largest = 0;
  double worst = -1e30;
  int i, j;
  for (i = 0; i < packet_count; i++) {
    const sched_packet_t *p = &packets[i];
    if (child_of(p, level) != index || p->first < from || p->first >= to) continue;
    if (config_index(p->launch_floor) != config) continue;
    members[n++] = i;
    if (p->bytes > largest) largest = p->bytes;
  }
  for (i = 0; i < n; i++) {
    long long bytes = 0;
    for (j = i; j < n; j++) {
      const sched_packet_t *a = &packets[members[i]];
      const sched_packet_t *b = &packets[members[j]];
      long long span = b->first - LAUNCH_EG_MIN - a->launch_floor + 1;
      double allowed;
      bytes += b->bytes;
      if (span < 1) span = 1;
      allowed = rate * (double)span + (double)burst + (double)largest;
      if ((double)bytes - allowed > worst) worst = (double)bytes - allowed;
      if ((double)bytes <= allowed) continue;
      failed++;
      if (failed <= MAX_PRINTED)
        printf("SCHED-ERROR %s %d: packets %d to %d, %lld bytes, launched within cycles %lld to "
               "%lld, above %s %.4f bytes per cycle times %lld cycles plus a burst of %lld and "
               "a packet of %d (%.0f bytes)\n",
               level_name(level), index, a->id, b->id, bytes, a->launch_floor,
               b->first - LAUNCH_EG_MIN, bucket == SHT_RATE_CIR ? "CIR" : "PIR", rate, span,
               burst, largest, allowed);
    }
  }
  if (n > 0)
    printf("overshoot: %s %d, %d packets, launched bytes less rate x span, burst and one packet "
           "at most %.0f\n",
           level_name(level), index, n, worst);
  free(members);
  return failed;
}

int sht_sched_check_rate(int level, int index, int bucket, long long from,
                         long long to, long long window, int *windows,
                         int *unsteady) {
  int config = config_index(from);
  const sched_config_t *c = &configs[config];
  long long raw = level == SHT_LEVEL_PORT ? c->port_rate[index][bucket & 1]
                                          : c->class_rate[index][bucket & 1];
  long long burst = level == SHT_LEVEL_PORT ? c->port_burst[index][bucket & 1]
                                            : c->class_burst[index][bucket & 1];
  double rate = (double)raw / 65536.0;
  series_t series;
  span_list_t spans = {NULL, 0, 0};
  long long *starts;
  int start_count;
  int failed = 0;
  double low = 1e30;
  double high = -1.0;
  int w;
  *windows = 0;
  *unsteady = 0;
  build_series(level, index, &series);
  child_spans(level, index, &spans);
  starts = window_starts(&series, 1, from, to, window, &start_count);
  for (w = 0; w < start_count; w++) {
    long long s = starts[w];
    long long e = s + window;
    double expected = rate * (double)window;
    double seen;
    if (config_index(e - 1) != config || !covered(&spans, s, e)) {
      (*unsteady)++;
      continue;
    }
    (*windows)++;
    seen = (double)series_bytes(&series, s, e);
    if (seen / expected < low) low = seen / expected;
    if (seen / expected > high) high = seen / expected;
    if (fabs(seen - expected) > 0.01 * expected) {
      failed++;
      if (failed <= MAX_PRINTED)
        printf("SCHED-ERROR %s %d: %.0f bytes over cycles %lld to %lld, %s of %.4f bytes per "
               "cycle gives %.0f (1%% tolerance)\n",
               level_name(level), index, seen, s, e, bucket == SHT_RATE_CIR ? "CIR" : "PIR", rate,
               expected);
    }
  }
  if (*windows > 0)
    printf("rate: %s %d, %s %.4f bytes per cycle, measured over expected %.4f to %.4f in %d "
           "windows of %lld cycles\n",
           level_name(level), index, bucket == SHT_RATE_CIR ? "CIR" : "PIR", rate, low, high,
           *windows, window);
  failed += check_overshoot(level, index, bucket, config, from, to, rate, burst);
  fflush(stdout);
  free(starts);
  free(spans.items);
  free_series(&series);
  return failed;
}

/* the cycle from which a packet that has left is certainly in H, -1 if unknown */
long long sht_sched_in_queue_from(int id) {
  if (id < 0 || id >= index_size || index_of_id[id] < 0) return -1;
  return packets[index_of_id[id]].enqueued + ENQUEUE_SPAN;
}

/* the earliest cycle in which a packet that has left may have been launched */
long long sht_sched_launch_floor(int id) {
  if (id < 0 || id >= index_size || index_of_id[id] < 0) return -1;
  return packets[index_of_id[id]].launch_floor;
}

long long sht_sched_bytes(int level, int index, long long from, long long to) {
  long long sum = 0;
  int i;
  for (i = 0; i < packet_count; i++)
    if (packets[i].first >= from && packets[i].first < to && child_of(&packets[i], level) == index)
      sum += packets[i].bytes;
  return sum;
}

/* packets of one queue that left before first_before and whose launch came
   certainly at or after launched_from */
int sht_sched_queue_launches(int qid, long long launched_from, long long first_before) {
  int found = 0;
  int i;
  for (i = 0; i < packet_count; i++) {
    const sched_packet_t *p = &packets[i];
    if (p->qid != qid || p->first >= first_before || p->launch_floor < launched_from) continue;
    found++;
    if (found <= MAX_PRINTED)
      printf("SCHED-ERROR queue %d: packet %d launched at or after cycle %lld (first egress beat "
             "at %lld), from cycle %lld on\n",
             qid, p->id, p->launch_floor, p->first, launched_from);
  }
  fflush(stdout);
  return found;
}

/* Pause high from cycle rise to fall - 1 forbids launches of the class from
   rise + PAUSE_LAT to fall + PAUSE_LAT - 1. Returns the packets whose launch
   certainly fell in that span, and counts in launched the packets seen after
   the rise that may have been launched before it took effect. */
int sht_sched_check_pause(int eclass, long long rise, long long fall, int *launched) {
  int failed = 0;
  int i;
  *launched = 0;
  for (i = 0; i < packet_count; i++) {
    const sched_packet_t *p = &packets[i];
    if (p->eclass != eclass || p->first < rise || p->first > fall + PAUSE_LAT) continue;
    if (p->launch_floor < rise + PAUSE_LAT) {
      (*launched)++;
      continue;
    }
    failed++;
    if (failed <= MAX_PRINTED)
      printf("SCHED-ERROR class %d paused from cycle %lld to %lld, yet packet %d (queue %d) was "
             "launched at or after cycle %lld (first egress beat at %lld)\n",
             eclass, rise, fall - 1, p->id, p->qid, p->launch_floor, p->first);
  }
  fflush(stdout);
  return failed;
}

/* Configurations that may govern a packet's launch and hold its queue in a
   class. Returns their count and the only one when there is one. */
static int launch_configs(const sched_packet_t *p, int *only) {
  int n = 0;
  int k;
  *only = -1;
  for (k = p->gov_lo; k <= p->gov_hi; k++)
    if (configs[k].queue_class[p->qid] >= 0) {
      n++;
      *only = k;
    }
  return n;
}

/* A queue outside every range is never launched. Packets whose first egress
   beat is in [from, to) are judged against every configuration that may have
   governed their launch. */
int sht_sched_check_ranges(long long from, long long to, int *checked) {
  int failed = 0;
  int i, only;
  *checked = 0;
  for (i = 0; i < packet_count; i++) {
    const sched_packet_t *p = &packets[i];
    if (p->first < from || p->first >= to) continue;
    (*checked)++;
    if (launch_configs(p, &only) > 0) continue;
    failed++;
    if (failed <= MAX_PRINTED)
      printf("SCHED-ERROR queue %d: packet %d (first egress beat at cycle %lld) was launched "
             "within cycles %lld to %lld, while the queue was outside every range\n",
             p->qid, p->id, p->first, p->launch_lo, p->first - LAUNCH_EG_MIN);
  }
  fflush(stdout);
  return failed;
}

/* Deficit bookkeeping of the queue level across commits.

   Each queue keeps one deficit D, 0 after reset, which a commit keeps. A
   weighted queue is selected only when D covers its head packet, and its
   launch takes the bytes from D, so D never falls below 0. A quantum is added
   only to a queue that does not cover its head, so after an addition D is at
   most the largest packet of the queue plus the quantum, less 1. Strict
   queues and queues outside every range are not charged and get no quantum,
   and a queue whose H empties may lose its deficit.

   The weighted queues of one class that are certainly backlogged through a
   whole configuration are passed by one pointer that moves round the range,
   so each gets r or r + 1 quanta in that configuration, for one r. A queue
   that waits for its RELAUNCH_GAP keeps its place, but in case the round goes
   on without it, a queue may lose one quantum for each of its launches in the
   configuration and one more. The last quantum of a configuration may be the
   next one's QUANTUM.

   D of every queue is followed as an interval through the configurations,
   with each launch counted in every configuration that may have governed it.
   A class whose queues admit no common r, or a queue left with no possible
   D, has launched more or less than one deficit per queue allows. */

typedef struct {
  long long lo;
  long long hi;
} range_t;

static long long floor_div(long long a, long long b) {
  return a >= 0 ? a / b : -((-a + b - 1) / b);
}

static long long ceil_div(long long a, long long b) { return -floor_div(-a, b); }

int sht_sched_check_deficits(long long to, int *checked, int *constrained) {
  int segments = config_count;
  long long *bmin = (long long *)calloc((size_t)segments * NUM_QUEUES, sizeof(long long));
  long long *bmax = (long long *)calloc((size_t)segments * NUM_QUEUES, sizeof(long long));
  int *launches = (int *)calloc((size_t)segments * NUM_QUEUES, sizeof(int));
  static range_t deficit[NUM_QUEUES];
  static range_t next[NUM_QUEUES];
  static long long largest[NUM_QUEUES];
  static span_list_t spans[NUM_QUEUES];
  static int has_spans[NUM_QUEUES];
  int failed = 0;
  int i, k, q, e;

  *checked = 0;
  *constrained = 0;
  memset(largest, 0, sizeof(largest));
  memset(has_spans, 0, sizeof(has_spans));
  for (i = 0; i < packet_count; i++) {
    const sched_packet_t *p = &packets[i];
    int only;
    int n = launch_configs(p, &only);
    if (p->bytes > largest[p->qid]) largest[p->qid] = p->bytes;
    if (n == 0) continue;
    for (k = p->gov_lo; k <= p->gov_hi; k++) {
      if (configs[k].queue_class[p->qid] < 0) continue;
      bmax[(size_t)k * NUM_QUEUES + p->qid] += p->bytes;
      launches[(size_t)k * NUM_QUEUES + p->qid]++;
      if (n == 1) bmin[(size_t)k * NUM_QUEUES + p->qid] += p->bytes;
    }
  }
  for (q = 0; q < NUM_QUEUES; q++) {
    deficit[q].lo = 0;
    deficit[q].hi = 0;
  }

  for (k = 0; k < segments; k++) {
    const sched_config_t *c = &configs[k];
    const sched_config_t *before = &configs[k > 0 ? k - 1 : 0];
    const sched_config_t *after = &configs[k + 1 < segments ? k + 1 : k];
    /* launches governed by configuration k */
    long long first_launch = c->start + 1;
    long long last_launch = k + 1 < segments ? configs[k + 1].start : to;
    static int member[NUM_QUEUES];
    static long long nlo[NUM_QUEUES];
    static long long nhi[NUM_QUEUES];
    if (last_launch > to) last_launch = to;
    if (first_launch > to) break;

    /* every queue first, as if unconstrained */
    for (q = 0; q < NUM_QUEUES; q++) {
      size_t at = (size_t)k * NUM_QUEUES + q;
      long long quantum = c->queue_quantum[q];
      long long most = quantum;
      long long cap;
      int backlogged;
      member[q] = 0;
      next[q] = deficit[q];
      if (c->queue_class[q] < 0) continue;
      if (!has_spans[q]) {
        spans[q].count = 0;
        queue_spans_by(q, &spans[q], 1);
        has_spans[q] = 1;
      }
      backlogged = covered(&spans[q], first_launch - 1, last_launch);
      if (c->queue_strict[q]) {
        if (!backlogged) next[q].lo = 0;
        continue;
      }
      if (before->queue_quantum[q] > most) most = before->queue_quantum[q];
      if (after->queue_quantum[q] > most) most = after->queue_quantum[q];
      cap = largest[q] - 1 + most;
      next[q].lo = 0;
      next[q].hi = deficit[q].hi - bmin[at] > cap ? deficit[q].hi - bmin[at] : cap;
      member[q] = backlogged;
    }

    /* the weighted queues of each class backlogged throughout */
    for (e = 0; e < NUM_ECLASS; e++) {
      int list[NUM_QUEUES];
      int n = 0;
      long long r_lo = 0;
      long long r_hi = LLONG_MAX / 4;
      int lo_by = -1;
      int hi_by = -1;
      int j;
      for (q = c->qbase[e]; q < c->qbase[e] + c->qcount[e] && q < NUM_QUEUES; q++)
        if (c->queue_class[q] == e && member[q]) list[n++] = q;
      if (n < 2) continue;
      (*checked)++;
      for (j = 0; j < n; j++) {
        size_t at;
        long long quantum, delta_lo, delta_hi, most, cap, extra;
        q = list[j];
        at = (size_t)k * NUM_QUEUES + q;
        quantum = c->queue_quantum[q];
        delta_lo = after->queue_quantum[q] < quantum ? after->queue_quantum[q] - quantum : 0;
        delta_hi = after->queue_quantum[q] > quantum ? after->queue_quantum[q] - quantum : 0;
        most = quantum;
        if (before->queue_quantum[q] > most) most = before->queue_quantum[q];
        if (after->queue_quantum[q] > most) most = after->queue_quantum[q];
        cap = largest[q] - 1 + most;
        nlo[q] = deficit[q].hi - bmin[at] >= 0
                     ? 0
                     : ceil_div(bmin[at] - deficit[q].hi - delta_hi, quantum);
        if (nlo[q] < 0) nlo[q] = 0;
        if (deficit[q].hi - bmin[at] < 0 && nlo[q] < 1) nlo[q] = 1;
        nhi[q] = floor_div(cap + bmax[at] - deficit[q].lo - delta_lo, quantum);
        if (nhi[q] < 0) nhi[q] = 0;
        extra = launches[at] + 1;
        if (nlo[q] - 1 > r_lo) {
          r_lo = nlo[q] - 1;
          lo_by = q;
        }
        if (nhi[q] + extra < r_hi) {
          r_hi = nhi[q] + extra;
          hi_by = q;
        }
      }
      if (r_lo > r_hi) {
        failed++;
        if (failed <= MAX_PRINTED)
          printf("SCHED-ERROR class %d, configuration from cycle %lld to %lld: no one deficit per "
                 "queue explains its launches. Queue %d (quantum %lld, deficit %lld to %lld "
                 "before, %lld to %lld bytes launched) needs at least %lld quanta, while queue %d "
                 "(quantum %lld, deficit %lld to %lld before, %lld to %lld bytes launched, %d "
                 "launches) allows at most %lld for a queue of its round\n",
                 e, first_launch, last_launch, lo_by, c->queue_quantum[lo_by],
                 deficit[lo_by].lo, deficit[lo_by].hi,
                 bmin[(size_t)k * NUM_QUEUES + lo_by], bmax[(size_t)k * NUM_QUEUES + lo_by],
                 nlo[lo_by], hi_by, c->queue_quantum[hi_by], deficit[hi_by].lo,
                 deficit[hi_by].hi, bmin[(size_t)k * NUM_QUEUES + hi_by],
                 bmax[(size_t)k * NUM_QUEUES + hi_by], launches[(size_t)k * NUM_QUEUES + hi_by],
                 r_hi + 1);
        continue;
      }
      (*constrained) += n;
      for (j = 0; j < n; j++) {
        size_t at;
        long long quantum, delta_lo, delta_hi, most, cap, low_n, high_n;
        range_t got = {LLONG_MAX / 4, -1};
        q = list[j];
        at = (size_t)k * NUM_QUEUES + q;
        quantum = c->queue_quantum[q];
        delta_lo = after->queue_quantum[q] < quantum ? after->queue_quantum[q] - quantum : 0;
        delta_hi = after->queue_quantum[q] > quantum ? after->queue_quantum[q] - quantum : 0;
        most = quantum;
        if (before->queue_quantum[q] > most) most = before->queue_quantum[q];
        if (after->queue_quantum[q] > most) most = after->queue_quantum[q];
        cap = largest[q] - 1 + most;
        low_n = r_lo - launches[at] - 1;
        if (low_n < nlo[q]) low_n = nlo[q];
        high_n = r_hi + 1 < nhi[q] ? r_hi + 1 : nhi[q];
        if (low_n == 0) {
          long long lo0 = deficit[q].lo - bmax[at];
          got.lo = lo0 > 0 ? lo0 : 0;
          got.hi = deficit[q].hi - bmin[at];
        }
        if (high_n >= 1) {
          long long n1 = low_n > 1 ? low_n : 1;
          long long lo1 = deficit[q].lo + n1 * quantum + delta_lo - bmax[at];
          long long hi1 = deficit[q].hi + high_n * quantum + delta_hi - bmin[at];
          if (lo1 < 0) lo1 = 0;
          if (hi1 > cap) hi1 = cap;
          if (lo1 < got.lo) got.lo = lo1;
          if (hi1 > got.hi) got.hi = hi1;
        }
        if (low_n > high_n || got.hi < got.lo) {
          failed++;
          if (failed <= MAX_PRINTED)
            printf("SCHED-ERROR queue %d of class %d, configuration from cycle %lld to %lld: "
                   "deficit %lld to %lld before, quantum %lld, %lld to %lld bytes launched, "
                   "between %lld and %lld quanta allowed, so no deficit is left\n",
                   q, e, first_launch, last_launch, deficit[q].lo, deficit[q].hi, quantum,
                   bmin[at], bmax[at], low_n, high_n);
          next[q].lo = 0;
          next[q].hi = cap;
          continue;
        }
        next[q] = got;
      }
    }
    memcpy(deficit, next, sizeof(deficit));
  }
  for (q = 0; q < NUM_QUEUES; q++)
    if (has_spans[q]) free(spans[q].items);
  memset(spans, 0, sizeof(spans));
  free(bmin);
  free(bmax);
  free(launches);
  fflush(stdout);
  return failed;
}

/* the span of l that holds [from, to], or -1 */
static int span_holding(const span_list_t *l, long long from, long long to) {
  int lo = 0;
  int hi = l->count - 1;
  while (lo <= hi) {
    int mid = (lo + hi) / 2;
    if (l->items[mid].from > from)
      hi = mid - 1;
    else if (l->items[mid].to < to)
      lo = mid + 1;
    else
      return mid;
  }
  return -1;
}

/* Strict precedence within each configuration, where ranges and modes change
   at every commit. Only packets whose launch certainly fell under one
   configuration are judged, with the queues and classes of that
   configuration. A lower child's packet fails when a strict child of its
   class (queue level) or port (class level) was certainly backlogged through
   the packet's whole launch window, beyond one packet per backlog span at the
   queue level and two at the class level. A class is backlogged while a
   queue of its range is, and a commit drops every candidate and held
   selection, so the allowance starts again in each configuration. */
int sht_sched_check_strict_configs(long long to, int *checked) {
  static span_list_t spans[NUM_QUEUES];
  static int has_spans[NUM_QUEUES];
  int failed = 0;
  int k, i, h, e, q;
  *checked = 0;
  memset(has_spans, 0, sizeof(has_spans));
  for (k = 0; k < config_count; k++) {
    const sched_config_t *c = &configs[k];
    long long first_launch = c->start + 1;
    long long last_launch = k + 1 < config_count ? configs[k + 1].start : to;
    int level;
    if (first_launch > to) break;
    for (level = SHT_LEVEL_QUEUE; level <= SHT_LEVEL_CLASS; level++) {
      for (h = 0; h < (level == SHT_LEVEL_QUEUE ? NUM_QUEUES : NUM_ECLASS); h++) {
        span_list_t own = {NULL, 0, 0};
        span_list_t merged = {NULL, 0, 0};
        const span_list_t *l;
        int *used;
        int allowance = level == SHT_LEVEL_QUEUE ? 1 : 2;
        int parent;
        if (level == SHT_LEVEL_QUEUE) {
          if (c->queue_class[h] < 0 || !c->queue_strict[h]) continue;
          parent = c->queue_class[h];
          if (!has_spans[h]) {
            queue_spans_by(h, &spans[h], 1);
            has_spans[h] = 1;
          }
          l = &spans[h];
        } else {
          if (c->qcount[h] == 0 || !c->class_strict[h]) continue;
          parent = h / 8;
          for (q = c->qbase[h]; q < c->qbase[h] + c->qcount[h] && q < NUM_QUEUES; q++) {
            if (c->queue_class[q] != h) continue;
            if (!has_spans[q]) {
              queue_spans_by(q, &spans[q], 1);
              has_spans[q] = 1;
            }
            for (i = 0; i < spans[q].count; i++)
              if (spans[q].items[i].to >= first_launch - 1 && spans[q].items[i].from <= last_launch)
                push_span(&own, spans[q].items[i].from, spans[q].items[i].to);
          }
          if (own.count > 0) {
            qsort(own.items, (size_t)own.count, sizeof(span_t), compare_span);
            for (i = 0; i < own.count; i++) {
              if (merged.count > 0 && own.items[i].from <= merged.items[merged.count - 1].to) {
                if (own.items[i].to > merged.items[merged.count - 1].to)
                  merged.items[merged.count - 1].to = own.items[i].to;
              } else {
                push_span(&merged, own.items[i].from, own.items[i].to);
              }
            }
          }
          l = &merged;
        }
        used = (int *)calloc((size_t)(l->count > 0 ? l->count : 1), sizeof(int));
        for (i = 0; i < packet_count && l->count > 0; i++) {
          const sched_packet_t *p = &packets[i];
          int child, lower, hit;
          if (p->gov_lo != k || p->gov_hi != k) continue;
          e = c->queue_class[p->qid];
          if (e < 0) continue;
          if (level == SHT_LEVEL_QUEUE) {
            if (e != parent || p->qid == h) continue;
            child = p->qid;
            lower = !c->queue_strict[child] || child > h;
          } else {
            if (e / 8 != parent || e == h) continue;
            child = e;
            lower = !c->class_strict[child] || child > h;
          }
          hit = span_holding(l, p->launch_lo, p->first - LAUNCH_EG_MIN);
          if (hit < 0) continue;
          (*checked)++;
          if (!lower) continue;
          used[hit]++;
          if (used[hit] <= allowance) continue;
          failed++;
          if (failed <= MAX_PRINTED)
            printf("SCHED-ERROR configuration from cycle %lld: strict %s %d of parent %d "
                   "backlogged since cycle %lld, yet %s %d launched packet %d (%d bytes, launch "
                   "within cycles %lld to %lld)\n",
                   c->start, level_name(level), h, parent, l->items[hit].from,
                   level_name(level), child, p->id, p->bytes, p->launch_lo,
                   p->first - LAUNCH_EG_MIN);
        }
        free(used);
        free(own.items);
        free(merged.items);
      }
    }
  }
  for (q = 0; q < NUM_QUEUES; q++)
    if (has_spans[q]) free(spans[q].items);
  memset(spans, 0, sizeof(spans));
  fflush(stdout);
  return failed;
}
