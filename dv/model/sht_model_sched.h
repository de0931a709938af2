#ifndef SHT_MODEL_SCHED_H
#define SHT_MODEL_SCHED_H

#ifdef __cplusplus
extern "C" {
#endif

/* levels for the share, strict and rate checks */
enum { SHT_LEVEL_QUEUE = 0, SHT_LEVEL_CLASS = 1, SHT_LEVEL_PORT = 2 };

/* bucket for sht_sched_check_rate */
enum { SHT_RATE_CIR = 0, SHT_RATE_PIR = 1 };

/* fed by the main model */
void sht_sched_reset(void);
void sht_sched_apb_write(int addr, int data, int strb);
void sht_sched_commit(long long cycle);
void sht_sched_credit(int port, long long cycle);
void sht_sched_egress_start(int id, long long enqueued, long long first, int port,
                            int qid, int bytes);
void sht_sched_egress_end(int id, long long last);
int sht_sched_credit_check(int port, int beats, long long first);
void sht_sched_egress_beat(long long cycle);

/* called by the scheduler tests */
int sht_sched_backlogged(int level, int index, long long from, long long to);
int sht_sched_check_shares(int level, int parent, long long from, long long to,
                           long long window, int *windows, int *unsteady);
int sht_sched_check_strict(int level, int parent, long long from, long long to,
                           int allowance, int *checked);
int sht_sched_check_strict_launched(int level, int parent, long long from, long long to,
                                    int allowance, int *checked);
int sht_sched_check_rate(int level, int index, int bucket, long long from,
                         long long to, long long window, int *windows,
                         int *unsteady);
int sht_sched_check_pause(int eclass, long long rise, long long fall, int *launched);
void sht_sched_print_gaps(int level, int index, long long from, long long to);
long long sht_sched_in_queue_from(int id);
long long sht_sched_launch_floor(int id);
long long sht_sched_bytes(int level, int index, long long from, long long to);
int sht_sched_class_of(int qid, long long cycle);
int sht_sched_queue_launches(int qid, long long launched_from, long long first_before);
int sht_sched_check_ranges(long long from, long long to, int *checked);
int sht_sched_check_deficits(long long to, int *checked, int *constrained);
int sht_sched_check_strict_configs(long long to, int *checked);

#ifdef __cplusplus
}
#endif

#endif
