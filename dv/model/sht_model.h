#ifndef SHT_MODEL_H
#define SHT_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* counter kinds for sht_model_counter */
enum {
  SHT_CNT_ONCHIP = 0,
  SHT_CNT_MIN = 1,
  SHT_CNT_POOL = 2,
  SHT_CNT_ICLASS_SHARED = 3,
  SHT_CNT_ICLASS_HDRM = 4,
  SHT_CNT_DESC = 5,
  SHT_CNT_XOFF = 6,
  SHT_CNT_LEN_ERR = 7,
  SHT_CNT_MCAST_DISCARD = 8,
  SHT_CNT_LOSSLESS_DROP = 9,
  SHT_CNT_ICLASS_SUM = 10,
  SHT_CNT_QID_ERR = 11,
  SHT_CNT_STATS_DROPS = 12,
  SHT_CNT_STATS_MARKS = 13,
  SHT_CNT_DRAM = 14,
  SHT_CNT_REFILL = 15,
  SHT_CNT_DRAM_CLASS = 16,
  SHT_CNT_FREE_CELLS = 17,
  SHT_CNT_STATS_PKTS = 18,
  SHT_CNT_REQUESTS = 19
};

/* watermark kinds for sht_model_wmark_bound */
enum { SHT_WMARK_QUEUE = 0, SHT_WMARK_POOL = 1 };

/* statistics kinds for sht_model_stat */
enum {
  SHT_STAT_REQUESTS = 0,
  SHT_STAT_EXACT = 1,
  SHT_STAT_EITHER = 2,
  SHT_STAT_ADMITS = 3,
  SHT_STAT_DROPS = 4,
  SHT_STAT_MARKS = 5,
  SHT_STAT_PENDING = 6,
  SHT_STAT_EGRESS = 7,
  SHT_STAT_ERRORS = 8,
  SHT_STAT_XOFF_CHECKS = 9,
  SHT_STAT_SPILLED = 10,
  SHT_STAT_REFILLED = 11,
  SHT_STAT_LOST = 12,
  SHT_STAT_LOST_UNSTAGED = 13,
  SHT_STAT_IN_WINDOW = 14,
  SHT_STAT_COPIES = 15,
  SHT_STAT_DROP_REASON = 16 /* + drop_reason_e */
};

/* copy and cell tallies for sht_model_tally */
enum {
  SHT_TALLY_ADMITTED = 0,
  SHT_TALLY_DROPPED = 1,
  SHT_TALLY_LEFT = 2,
  SHT_TALLY_LOST = 3,
  SHT_TALLY_HELD = 4,
  SHT_TALLY_UNDECIDED = 5,
  SHT_TALLY_ADMITTED_CELLS = 6,
  SHT_TALLY_LEFT_CELLS = 7,
  SHT_TALLY_LOST_CELLS = 8,
  SHT_TALLY_HELD_CELLS = 9
};

/* byte bookkeeping kinds for sht_model_bytes */
enum { SHT_BYTES_QUEUE = 0, SHT_BYTES_ECLASS = 1, SHT_BYTES_PORT = 2 };

/* value returned by sht_model_counter when the counter depends on an
   outcome the model could not settle */
#define SHT_UNKNOWN (-1)

void sht_model_reset(void);
void sht_model_apb_write(int addr, int data, int strb);
void sht_model_commit(long long cycle);

void sht_model_ingress(int id, long long first, long long last, int port,
                       int prio, int qid, int mcast, int group, int length,
                       int ecn, int beats);
void sht_model_egress_start(int id, long long first, int port, int qid,
                            int mark, int err);
void sht_model_egress_end(int id, int qid, long long last, int bytes);
void sht_model_egress_stall(long long cycle);
void sht_model_qstat_read(long long cycle);
void sht_model_credit(int port, long long cycle);
void sht_model_xoff_edge(int iclass, long long cycle, int value);

/* migration, as seen on the AXI bus: the pop of a packet came after floor
   and at or before bound, cells of it landed, a read beat of it failed, a
   segment of the queue was abandoned; qid names the copy of a multicast
   packet */
void sht_model_spill(int id, int qid, long long bound, long long floor);
/* a spill read event: cells of the copy on qid in one written block, seen by
   decisions from cycle bound (the AW handshake of the block's first burst) on */
void sht_model_spill_read(int id, int qid, int cells, long long bound);
int sht_model_copy_queue(int id, int copy, int *held);
int sht_model_admitted_between(int qid, int first_id, int second_id);
void sht_model_spill_unsure(int id);
void sht_model_refill(int id, int qid, int cells, long long cycle);
void sht_model_dram_error(int id, int qid);
void sht_model_abandon(int qid, long long cycle);

void sht_model_advance(long long now);
void sht_model_settle(long long now);
void sht_model_quiescent(long long now);
void sht_model_drained(long long now);

int sht_model_counter(int kind, int index);
int sht_model_counter_exact(int kind, int index);
int sht_model_stat(int kind);
long long sht_model_tally(int kind);
int sht_model_errors(void);
int sht_model_egress_port(int qid);

/* configurations made active since the last reset, with the buffer budget
   total of each and the cycle from which it applies */
int sht_model_budget_configs(void);
long long sht_model_budget_total(int index);
long long sht_model_budget_start(int index);
int sht_model_at_drain(void);

/* lowest (upper 0) or highest (upper 1) value a watermark read in cycle may
   return, and the restart at that read */
int sht_model_wmark_bound(int kind, int index, long long cycle, int upper);
void sht_model_wmark_read(int kind, int index, long long cycle);
long long sht_model_bytes(int kind, int index, long long from, long long to);

#ifdef __cplusplus
}
#endif

#endif
