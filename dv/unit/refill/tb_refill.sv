module tb_refill;

  import sht_pkg::*;

  localparam int unsigned NQ_MAX = 96;
  // a commit gap this long with bursts left to commit is a hang
  localparam int STALL_CYCLES = 20000;
  localparam logic [AXI_ADDR_W-1:0] DRAM_BASE = 40'h12_3400_0000;

  typedef logic [AXI_DATA_W-1:0] beat_t;

  typedef struct {
    int cells;
    int last_bytes;
    bit mark;
    bit err;
    int iclass;
  } pkt_t;

  typedef struct {
    int qid;
    int index;
    int count;
  } blk_info_t;

  typedef struct {
    int r;
    int m;
    int a;
    int by_class[int];
  } burst_exp_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    longint due;
    int beat;
    bit bad;
  } rd_burst_t;

  logic clk;
  logic rst_n;

  glb_cfg_t glb_cfg;
  cell_cnt_t pool_size;
  cell_cnt_t refill_used;
  logic qcfg_rd_valid;
  qid_t qcfg_rd_qid;
  qcfg_t qcfg;
  logic [NUM_QUEUES-1:0] rf_pend;
  logic [NUM_QUEUES-1:0] abandon_pend;
  logic wr_err_valid;
  qid_t wr_err_qid;
  logic [NUM_QUEUES-1:0] abandon_pend_exp;
  logic hcnt_valid;
  qid_t hcnt_qid;
  cell_cnt_t hcnt_cells;
  logic evt_deq_valid;
  qm_evt_t evt_deq;
  logic rfa_valid;
  logic rfa_ready;
  qm_enq_t rfa;
  logic rfw_valid;
  logic rfw_ready;
  logic [CELL_DATA_W-1:0] rfw_data;
  cell_id_t rfw_mate;
  logic rfw_mate_valid;
  cell_id_t rfw_cell;
  logic lnk_valid;
  logic lnk_ready;
  pair_t lnk_pair;
  pair_t lnk_next;
  logic rff_valid;
  logic rff_ready;
  cell_id_t rff_cell;
  logic rff_next_valid;
  pair_t rff_next;
  logic seg_start_valid;
  seg_start_t seg_start;
  logic blk_written_valid;
  qid_t blk_written_qid;
  logic blk_done_valid;
  qid_t blk_done_qid;
  logic abandon_req_valid;
  qid_t abandon_req_qid;
  logic abandon_valid;
  qid_t abandon_qid;
  cell_cnt_t abandon_pkts;
  logic seg_drop_valid;
  qid_t seg_drop_qid;
  cell_cnt_t seg_drop_pkts;
  logic free_valid;
  logic free_ready;
  dram_blk_t free_blk;
  logic [NUM_QUEUES-1:0] rf_work;
  logic grant_valid;
  qid_t grant_qid;
  logic result_valid;
  logic result_used;
  logic ar_valid;
  logic ar_ready;
  logic [AXI_ID_W-1:0] ar_id;
  logic [MAX_READ_TAGS-1:0] ar_cancel;
  logic ar_drop_valid;
  rd_tag_t ar_drop_id;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic r_valid;
  logic r_ready;
  logic [AXI_ID_W-1:0] r_id;
  logic [AXI_DATA_W-1:0] r_data;
  logic [1:0] r_resp;
  logic r_last;
  logic rfe_valid;
  logic rfe_ready;
  rf_evt_t rfe;
  logic rsv_resp_valid;
  logic rsv_ok;
  logic rresp_err;
  logic [7:0] lost_blocks;

  sht_refill dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_glb_cfg          (glb_cfg),
      .i_refill_pool_size (pool_size),
      .i_refill_used      (refill_used),
      .o_qcfg_rd_valid    (qcfg_rd_valid),
      .o_qcfg_rd_qid      (qcfg_rd_qid),
      .i_qcfg             (qcfg),
      .i_hcnt_valid       (hcnt_valid),
      .i_hcnt_qid         (hcnt_qid),
      .i_hcnt_cells       (hcnt_cells),
      .i_evt_deq_valid    (evt_deq_valid),
      .i_evt_deq          (evt_deq),
      .o_rfa_valid        (rfa_valid),
      .i_rfa_ready        (rfa_ready),
      .o_rfa              (rfa),
      .o_rfw_valid        (rfw_valid),
      .i_rfw_ready        (rfw_ready),
      .o_rfw_data         (rfw_data),
      .o_rfw_mate         (rfw_mate),
      .o_rfw_mate_valid   (rfw_mate_valid),
      .i_rfw_cell         (rfw_cell),
      .o_lnk_valid        (lnk_valid),
      .i_lnk_ready        (lnk_ready),
      .o_lnk_pair         (lnk_pair),
      .o_lnk_next         (lnk_next),
      .o_rff_valid        (rff_valid),
      .i_rff_ready        (rff_ready),
      .o_rff_cell         (rff_cell),
      .i_rff_next_valid   (rff_next_valid),
      .i_rff_next         (rff_next),
      .i_seg_start_valid  (seg_start_valid),
      .i_seg_start        (seg_start),
      .i_blk_written_valid(blk_written_valid),
      .i_blk_written_qid  (blk_written_qid),
      .o_blk_done_valid   (blk_done_valid),
      .o_blk_done_qid     (blk_done_qid),
      .o_abandon_req_valid(abandon_req_valid),
      .o_abandon_req_qid  (abandon_req_qid),
      .i_abandon_valid    (abandon_valid),
      .i_abandon_qid      (abandon_qid),
      .i_abandon_pkts     (abandon_pkts),
      .o_abandon_pend     (abandon_pend),
      .i_wr_err_valid     (wr_err_valid),
      .i_wr_err_qid       (wr_err_qid),
      .o_free_valid       (free_valid),
      .i_free_ready       (free_ready),
      .o_free_blk         (free_blk),
      .o_rf_work          (rf_work),
      .o_rf_pend          (rf_pend),
      .i_rf_grant_valid   (grant_valid),
      .i_rf_grant_qid     (grant_qid),
      .o_rf_result_valid  (result_valid),
      .o_rf_result_used   (result_used),
      .o_ar_valid         (ar_valid),
      .i_ar_ready         (ar_ready),
      .o_ar_id            (ar_id),
      .o_ar_addr          (ar_addr),
      .o_ar_cancel        (ar_cancel),
      .i_ar_drop_valid    (ar_drop_valid),
      .i_ar_drop_id       (ar_drop_id),
      .i_r_valid          (r_valid),
      .o_r_ready          (r_ready),
      .i_r_id             (r_id),
      .i_r_data           (r_data),
      .i_r_resp           (r_resp),
      .i_r_last           (r_last),
      .o_rfe_valid        (rfe_valid),
      .i_rfe_ready        (rfe_ready),
      .o_rfe              (rfe),
      .i_rsv_resp_valid   (rsv_resp_valid),
      .i_rsv_ok           (rsv_ok),
      .o_rresp_err        (rresp_err),
      .o_lost_blocks      (lost_blocks),
      .o_seg_drop_valid   (seg_drop_valid),
      .o_seg_drop_qid     (seg_drop_qid),
      .o_seg_drop_pkts    (seg_drop_pkts)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // knobs
  string test_name;
  int nq;
  int pkts_per_q;
  int cells_min;
  int cells_max;
  bit short_blocks;
  int lat_min;
  int lat_max;
  int ready_pct;
  int launch_pct;
  int refuse_pct;
  int target;
  int target_step;
  int data_err_pct;
  int hdr_err_blocks;
  int hdr_err_times;
  int abandon_at;
  int abandon_q;
  // abandon only while a read of the queue waits for the bus
  bit abandon_on_wait;
  bit abandon_now;
  // a write of the queue fails while its read waits, and the abandon follows later
  bit wr_err_test;
  bit wr_err_sent;
  int wr_err_at;
  int beat_pct;
  int classes;
  int grant_pct;
  longint first_commit;
  longint last_commit;
  int landed_total;

  // scenario
  pkt_t pkts[NQ_MAX][$];
  logic [CELL_DATA_W-1:0] cell_data[NQ_MAX][$];
  int cell_pkt[NQ_MAX][$];
  int blocks[NQ_MAX][$];
  burst_exp_t bursts_exp[NQ_MAX][$];
  beat_t mem[longint];
  blk_info_t blk_of[int];
  int hdr_fail_left[int];
  bit beat_err[longint];
  bit pkt_forced_err[NQ_MAX][int];
  int next_blk_index;

  // progress per queue
  int written_cnt[NQ_MAX];
  int blk_done_cnt[NQ_MAX];
  int append_cnt[NQ_MAX];
  int burst_cnt[NQ_MAX];
  int cls_acc[NQ_MAX][int];
  int cls_exp[NQ_MAX][int];
  int infl_q[NQ_MAX];
  int cls_events;
  int cls_events_exp;
  bit abandoned[NQ_MAX];
  bit abandon_sent[NQ_MAX];
  longint written_at[NQ_MAX];
  bit seg_sent[NQ_MAX];
  bit started[NQ_MAX];

  // models of the neighbours
  int errors;
  longint cycle;
  int r_pool;
  int o_q[NQ_MAX];
  bit reserve_pending;
  bit reserve_answer;
  int h_cells[NQ_MAX];
  int h_pkts[NQ_MAX][$];
  cell_id_t h_cells_list[NQ_MAX][$];
  int h_pkt_cells[NQ_MAX][$];
  logic [CELL_DATA_W-1:0] buf_data[int];
  int cell_state[int];
  pair_t links[int];
  int free_ids[$];
  bit rfw_pending;
  cell_id_t rfw_pending_cell;
  bit rff_link_pending;
  pair_t rff_link_value;
  bit grant_out;
  longint grant_at;
  rd_burst_t rd_q[int][$];
  bit beat_held;
  int enq_evt_q[$];
  // packets whose append the scheduler has seen, the only ones it may launch
  int h_shown[NQ_MAX];
  int hcnt_now;
  int freed_blocks[int];
  int rresp_pulses;
  int rresp_expected;
  int grants;
  int used_grants;
  int appended;
  int loans;

  int abandon_pending[$];
  longint start_cycle;
  int abandon_big;
  // spill engine pops and refill appends, both counted from the queue's last abandon
  int unsigned abandon_pops[NQ_MAX];
  int unsigned appended_since_abandon[NQ_MAX];
  int seg_drops_checked;
  bit restart;
  int restarts;
  int freed_before[NQ_MAX];
  bit debug;
  bit abandon_done[NQ_MAX];
  // cycle from which no read of the queue's segment may reach the bus, -1 when live
  longint withdraw_from[NQ_MAX];
  int withdrawn;
  int withdrawn_min;
  bit drop_next;
  int ar_waiting_q;
  rd_tag_t drop_next_id;

  // Abandon scenarios on queues A and B, and C for a start queued behind A's. A's segment
  // starts again while its abandon is queued, or a header of A fails twice around its
  // abandon. Admission holds its port so that B's abandon keeps the lock.
  localparam int SPARE = NQ_MAX - 1;
  localparam int STALE = NQ_MAX - 2;

  typedef enum {
    PAIR_OFF,
    PAIR_ARMED,
    PAIR_HOLD,
    PAIR_SECOND,
    PAIR_DONE
  } pair_e;

  typedef enum {
    SCN_OFF,
    SCN_WAIT,
    SCN_ABANDON_A,
    SCN_ABANDON_B,
    SCN_WR_ERR_A,
    SCN_START_A,
    SCN_START_C,
    SCN_RUN
  } scenario_e;

  bit restart_early;
  bit start_behind;
  bit start_twice;
  bit reread_test;
  bit reread_wr_err;
  bit ahead_stale;
  int written_gap_max;
  int queue_a;
  int queue_b;
  int queue_c;
  int queue_restart;
  int q_pkts[NQ_MAX];
  scenario_e scn_state;
  scenario_e scn_after_b;
  longint scn_at;
  longint rfe_hold_until;
  bit spare_built;
  longint a_abandon_at;
  longint a_wr_err_at;
  longint a_start_at;
  longint a_end_at;
  longint b_end_at;
  longint c_start_at;
  int written_in_lock[NQ_MAX];
  longint first_written_at[NQ_MAX];
  bit blk_retired[int];
  bit burst_read[longint];
  int reread_blk;
  int reread_reads;
  int reread_id;
  longint reread_fail_at;
  bit reread_pend_at_fail;
  int late_requests;
  longint a_first_start_at;
  int requests_in_seg[NQ_MAX];
  // two headers of A that fail twice, their second failures on consecutive beats
  pair_e pair_state;
  int pair_blk[2];
  int pair_reads[2];
  int pair_id[2];
  longint pair_at;
  longint pair_fail_at[2];
  longint last_beat_at;

  localparam int CS_LANDED = 1;
  localparam int CS_IN_H = 2;

  // commit_mix: queue 0 with H and R fixed, granted while the configuration changes
  localparam int MIX_H = 148;
  localparam int MIX_USED = 124;
  localparam int MIX_CONFIGS = 6;
  localparam int MIX_PAIRS = 3;
  localparam int MIX_OFFSET_MIN = -6;
  localparam int MIX_OFFSET_MAX = 10;
  localparam int MIX_OFFSETS = MIX_OFFSET_MAX - MIX_OFFSET_MIN + 1;
  localparam int MIX_PASSES = 2;
  // the DRAM arbiter's AR output register adds one cycle to the 8 of the specification
  localparam int MIX_AR_LATENCY_MIN = 7;

  typedef enum {
    MIX_IDLE,
    MIX_ARM,
    MIX_GRANT,
    MIX_WAIT,
    MIX_AR,
    MIX_DONE
  } mix_state_e;

  typedef struct {
    int from;
    int to;
    int offset;
    bit accept;
  } mix_round_t;

  int mix_target[MIX_CONFIGS];
  int mix_pool[MIX_CONFIGS];
  int mix_first;
  longint mix_commit_cycle[$];
  int mix_commit_to[$];
  mix_round_t mix_rounds[$];
  int mix_round;
  mix_state_e mix_state;
  longint mix_next;
  longint mix_grant_at;
  longint mix_req_at;
  longint mix_read_at;
  bit mix_ar_allowed;
  longint mix_ar_latency;
  bit mix_req_loan;
  int mix_req_cells;
  int mix_done[MIX_CONFIGS][MIX_CONFIGS][MIX_OFFSETS];
  int mix_requests;
  int mix_forced;
  int mix_repeats;

  function automatic void fail(string text);
    errors++;
    $error("tb_refill: cycle %0d: %s", cycle, text);
  endfunction

  // handshake holds on the outputs to the cell buffer and queue manager
  bit rff_wait;
  cell_id_t rff_cell_held;
  bit rfa_wait;
  qm_enq_t rfa_held;
  bit lnk_wait;
  pair_t lnk_pair_held;
  pair_t lnk_next_held;
  int rff_waits;
  int rfa_waits;

  function automatic void check_holds();
    if (!rst_n) begin
      rff_wait = 0;
      rfa_wait = 0;
      lnk_wait = 0;
      return;
    end
    if (rff_wait && (!rff_valid || rff_cell != rff_cell_held)) begin
      fail($sformatf("free of cell %h dropped or changed before it was taken", rff_cell_held));
    end
    if (rfa_wait && (!rfa_valid || rfa != rfa_held)) begin
      fail($sformatf("append of queue %0d dropped or changed before it was taken", rfa_held.qid));
    end
    if (lnk_wait && (!lnk_valid || lnk_pair != lnk_pair_held || lnk_next != lnk_next_held)) begin
      fail($sformatf("link of cell %h dropped or changed before it was taken", lnk_pair_held.c0));
    end
    rff_wait = rff_valid && !rff_ready;
    rff_cell_held = rff_cell;
    rfa_wait = rfa_valid && !rfa_ready;
    rfa_held = rfa;
    lnk_wait = lnk_valid && !lnk_ready;
    lnk_pair_held = lnk_pair;
    lnk_next_held = lnk_next;
    rff_waits += int'(rff_wait);
    rfa_waits += int'(rfa_wait);
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic logic [CELL_DATA_W-1:0] random_beat();
    logic [CELL_DATA_W-1:0] v;
    for (int i = 0; i < CELL_DATA_W / 32; i++) begin
      v[i*32+:32] = $urandom();
    end
    return v;
  endfunction

  function automatic longint slot_addr(int blk, int slot);
    return longint'(DRAM_BASE) + longint'(blk) * 2048 + slot * 64;
  endfunction

  // segment of queue q in the block format: packets, blocks and expected commits
  function automatic void build_queue(int q);
    int cell_total;
    int pos;
    int nblocks;
    int counts[$];
    int stale[$];
    pkts[q].delete();
    cell_data[q].delete();
    cell_pkt[q].delete();
    blocks[q].delete();
    bursts_exp[q].delete();
    for (int p = 0; p < q_pkts[q]; p++) begin
      pkt_t pk;
      pk.cells = $urandom_range(cells_max, cells_min);
      pk.last_bytes = $urandom_range(64, 1) % 64;
      pk.mark = chance(20);
      pk.err = chance(5);
      pk.iclass = $urandom_range(classes - 1);
      pkts[q].push_back(pk);
      for (int c = 0; c < pk.cells; c++) begin
        cell_data[q].push_back(random_beat());
        cell_pkt[q].push_back(p);
      end
    end
    cell_total = cell_data[q].size();
    pos = 0;
    while (pos < cell_total) begin
      int count;
      count = short_blocks && chance(60) ? $urandom_range(30, 1) : 31;
      if (count > cell_total - pos) begin
        count = cell_total - pos;
      end
      counts.push_back(count);
      pos += count;
      blocks[q].push_back(next_blk_index);
      next_blk_index += $urandom_range(3, 1);
    end
    // blocks allocated ahead and returned at the close, named by the last headers only
    if (ahead_stale) begin
      for (int j = 0; j < BLK_AHEAD; j++) begin
        stale.push_back(next_blk_index);
        next_blk_index++;
      end
    end
    nblocks = blocks[q].size();
    pos = 0;
    for (int k = 0; k < nblocks; k++) begin
      beat_t hdr;
      int blk;
      blk = blocks[q][k];
      blk_of[blk] = '{qid: q, index: k, count: counts[k]};
      hdr = '0;
      hdr[4:0] = counts[k];
      if (k + 4 < nblocks) begin
        hdr[5] = 1'b1;
        hdr[25:6] = blocks[q][k+4];
      end else if (ahead_stale) begin
        hdr[5] = 1'b1;
        hdr[25:6] = stale[k+4-nblocks];
      end
      for (int s = 1; s <= 31; s++) begin
        mem[slot_addr(blk, s)] = '0;
      end
      for (int s = 1; s <= counts[k]; s++) begin
        int p;
        pkt_t pk;
        bit eop;
        logic [14:0] entry;
        p = cell_pkt[q][pos];
        pk = pkts[q][p];
        eop = (pos + 1 == cell_total) || (cell_pkt[q][pos+1] != p);
        entry = {6'(pk.iclass), pk.err, pk.mark, 6'(eop ? pk.last_bytes : 0), eop};
        hdr[15*s+17+:15] = entry;
        mem[slot_addr(blk, s)] = cell_data[q][pos];
        if (data_err_pct > 0 && chance(data_err_pct)) begin
          beat_err[slot_addr(blk, s)] = 1;
          pkt_forced_err[q][p] = 1;
        end
        pos++;
      end
      mem[slot_addr(blk, 0)] = hdr;
      for (int j = 0; j < 4; j++) begin
        burst_exp_t be;
        be.r = (j == 0) ? 7 : 8;
        be.m = 0;
        be.a = 0;
        for (int b = (j == 0) ? 1 : 0; b < 8; b++) begin
          int s;
          s = 8 * j + b;
          if (s <= counts[k]) begin
            logic [14:0] e;
            be.m++;
            e = hdr[15*s+17+:15];
            be.a += e[0];
            be.by_class[int'(e[14:9])] = be.by_class.exists(int'(e[14:9])) ?
                be.by_class[int'(e[14:9])] + 1 : 1;
          end
        end
        bursts_exp[q].push_back(be);
      end
    end
  endfunction

  function automatic void build_all();
    mem.delete();
    blk_of.delete();
    beat_err.delete();
    hdr_fail_left.delete();
    next_blk_index = 5;
    for (int q = 0; q < nq; q++) begin
      pkt_forced_err[q].delete();
      build_queue(q);
      written_cnt[q] = 0;
      freed_before[q] = 0;
      blk_done_cnt[q] = 0;
      append_cnt[q] = 0;
      burst_cnt[q] = 0;
      cls_acc[q].delete();
      cls_exp[q].delete();
      infl_q[q] = 0;
      abandoned[q] = 0;
      abandon_sent[q] = 0;
      written_at[q] = 0;
      seg_sent[q] = 0;
      o_q[q] = 0;
      h_cells[q] = 0;
      h_pkts[q].delete();
      h_cells_list[q].delete();
      h_pkt_cells[q].delete();
    end
    for (int i = 0; i < hdr_err_blocks; i++) begin
      int q;
      int k;
      q = $urandom_range(nq - 1);
      k = $urandom_range(blocks[q].size() - 1);
      hdr_fail_left[blocks[q][k]] = hdr_err_times;
    end
  endfunction

  function automatic void reset_models();
    r_pool = 0;
    for (int q = 0; q < NQ_MAX; q++) begin
      started[q] = 0;
      appended_since_abandon[q] = 0;
    end
    reserve_pending = 0;
    buf_data.delete();
    cell_state.delete();
    links.delete();
    free_ids.delete();
    for (int i = 0; i < 4096; i++) begin
      free_ids.push_back(i * 16 + $urandom_range(15));
    end
    free_ids.shuffle();
    rfw_pending = 0;
    rff_link_pending = 0;
    grant_out = 0;
    rd_q.delete();
    beat_held = 0;
    enq_evt_q.delete();
    for (int q = 0; q < NQ_MAX; q++) begin
      h_shown[q] = 0;
    end
    freed_blocks.delete();
    rresp_pulses = 0;
    rresp_expected = 0;
    cls_events = 0;
    cls_events_exp = 0;
  endfunction

  // The spill engine has popped every packet of the segment and may hold one more
  // popped packet that was never written.
  function automatic cell_cnt_t pops_at_abandon(int q);
    abandon_pops[q] = appended_since_abandon[q] + (pkts[q].size() - append_cnt[q]) +
        $urandom_range(1);
    return cell_cnt_t'(abandon_pops[q]);
  endfunction

  // a queue abandoned in flight starts a new segment once the unit has released it
  function automatic void restart_queue(int q);
    restart = 0;
    freed_before[q] += blk_done_cnt[q];
    pkt_forced_err[q].delete();
    build_queue(q);
    written_cnt[q] = 0;
    blk_done_cnt[q] = 0;
    append_cnt[q] = 0;
    burst_cnt[q] = 0;
    abandoned[q] = 0;
    abandon_done[q] = 0;
    withdraw_from[q] = -1;
    seg_sent[q] = 0;
    restarts++;
  endfunction

  // counters of a segment whose start was sent; its first block is reported written no sooner
  // than the spill engine can stage and write it
  function automatic void segment_counters(int q);
    written_cnt[q] = 0;
    blk_done_cnt[q] = 0;
    append_cnt[q] = 0;
    burst_cnt[q] = 0;
    abandoned[q] = 0;
    abandon_done[q] = 0;
    withdraw_from[q] = -1;
    seg_sent[q] = 1;
    written_at[q] = cycle + $urandom_range(60, 34);
    first_written_at[q] = -1;
    restarts++;
  endfunction

  // no read of a block of an earlier segment may follow
  function automatic void retire_blocks(int q);
    for (int k = 0; k < blocks[q].size(); k++) begin
      blk_retired[blocks[q][k]] = 1;
    end
  endfunction

  // A's abandon has ended, so the model takes the segment whose start was sent meanwhile
  function automatic void take_spare(int q);
    blk_info_t info;
    retire_blocks(q);
    freed_before[q] += blk_done_cnt[q];
    pkts[q] = pkts[SPARE];
    cell_data[q] = cell_data[SPARE];
    cell_pkt[q] = cell_pkt[SPARE];
    blocks[q] = blocks[SPARE];
    bursts_exp[q] = bursts_exp[SPARE];
    pkt_forced_err[q] = pkt_forced_err[SPARE];
    for (int k = 0; k < blocks[q].size(); k++) begin
      info = blk_of[blocks[q][k]];
      info.qid = q;
      blk_of[blocks[q][k]] = info;
    end
    segment_counters(q);
    spare_built = 0;
  endfunction

  // a queue whose segment closed and drained starts its next one
  function automatic void next_segment(int q);
    retire_blocks(q);
    freed_before[q] += blk_done_cnt[q];
    pkt_forced_err[q].delete();
    build_queue(q);
    segment_counters(q);
  endfunction

  function automatic bit queue_complete(int q);
    if (append_cnt[q] != pkts[q].size() || blk_done_cnt[q] != blocks[q].size()
        || burst_cnt[q] != bursts_exp[q].size()) begin
      return 0;
    end
    for (int k = 0; k < blocks[q].size(); k++) begin
      if (!freed_blocks.exists(blocks[q][k])) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // Issue rule of the specification (Refill) under one configuration: H plus the cells reserved
  // for and landed from uncommitted bursts below the target, fewer than 16 bursts uncommitted,
  // and the landing cells reservable, either ordinarily or under the loan.
  function automatic bit spec_may_issue(int target, int pool, int h, int infl, int bursts, int used,
                                        int cells, bit open, bit loan_taken);
    bit below;
    bit ordinary;
    bit loan;
    below = (h + infl) < target;
    ordinary = (used + cells) <= (pool - int'(LANDING_RESERVE));
    loan = open && !loan_taken && (used <= pool - int'(LANDING_RESERVE)) && (bursts == 0);
    return below && (bursts < 16) && (ordinary || loan);
  endfunction

  // a commit completing in cycle t is active from cycle t + 1
  function automatic int mix_active(longint c);
    int cfg;
    cfg = mix_first;
    foreach (mix_commit_cycle[i]) begin
      if (mix_commit_cycle[i] < c) begin
        cfg = mix_commit_to[i];
      end
    end
    return cfg;
  endfunction

  // queue 0 holds no burst and no open packet, so its next burst is burst 0 of 7 cells
  function automatic bit mix_may_issue(int cfg);
    return spec_may_issue(mix_target[cfg], mix_pool[cfg], MIX_H, 0, 0, MIX_USED, 7, 0, 0);
  endfunction

  function automatic string mix_name(int cfg);
    string names[MIX_CONFIGS] = '{"A", "B", "C", "D", "E", "F"};
    return names[cfg];
  endfunction

  // A has no room and B a target below H, so neither allows the burst. C allows it and D does
  // not. E allows it and F, with the pool lowered, does not, so a reservation asked under E is
  // refused under F. Each offset is run in both directions of each pair, in a random order, and
  // a last round under C has its reservation granted.
  function automatic void mix_build();
    int offsets[$];
    int pair_first[MIX_PAIRS];
    int pair_second[MIX_PAIRS];
    mix_target = '{500, 50, 500, 50, 500, 500};
    mix_pool = '{288, 5000, 5000, 288, 480, 288};
    pair_first = '{0, 2, 4};
    pair_second = '{1, 3, 5};
    mix_first = 0;
    mix_commit_cycle.delete();
    mix_commit_to.delete();
    mix_rounds.delete();
    for (int p = 0; p < MIX_PAIRS; p++) begin
      for (int pass = 0; pass < MIX_PASSES; pass++) begin
        offsets.delete();
        for (int k = MIX_OFFSET_MIN; k <= MIX_OFFSET_MAX; k++) begin
          offsets.push_back(k);
        end
        offsets.shuffle();
        foreach (offsets[i]) begin
          mix_rounds.push_back('{pair_first[p], pair_second[p], offsets[i], 0});
          mix_rounds.push_back('{pair_second[p], pair_first[p], offsets[i], 0});
        end
      end
    end
    mix_rounds.push_back('{2, 2, 0, 1});
    for (int f = 0; f < MIX_CONFIGS; f++) begin
      for (int t = 0; t < MIX_CONFIGS; t++) begin
        for (int k = 0; k < MIX_OFFSETS; k++) begin
          mix_done[f][t][k] = 0;
        end
      end
    end
    mix_round = 0;
    mix_state = MIX_IDLE;
    mix_requests = 0;
    mix_forced = 0;
    mix_repeats = 0;
    mix_ar_allowed = 0;
  endfunction

  // The decision is made in the last cycle in which the unit reads the queue's table entry for
  // the grant, under the configuration active in that cycle. Whatever that cycle, it lies between
  // the grant and the reservation, or the grant's result when there is no reservation.
  function automatic void mix_judge();
    mix_round_t round;
    longint stop;
    bit any_allows;
    bit any_forbids;
    bit expected;
    string from_name;
    string to_name;
    string seen;
    string read_name;
    round = mix_rounds[mix_round];
    from_name = mix_name(round.from);
    to_name = mix_name(round.to);
    seen = (mix_req_at >= 0) ? $sformatf("reservation in cycle %0d", mix_req_at) : "no reservation";
    stop = (mix_req_at >= 0) ? mix_req_at : cycle;
    any_allows = 0;
    any_forbids = 0;
    for (longint c = mix_grant_at; c <= stop; c++) begin
      if (mix_may_issue(mix_active(c))) begin
        any_allows = 1;
      end else begin
        any_forbids = 1;
      end
    end
    if (mix_req_at >= 0 && !any_allows) begin
      fail($sformatf(
           "grant in cycle %0d, commit from %s to %s completing in cycle %0d: %s, which no configuration of cycles %0d to %0d allows (H %0d, R %0d, r 7, %s target %0d pool %0d, %s target %0d pool %0d)",
           mix_grant_at,
           from_name,
           to_name,
           mix_grant_at + round.offset,
           seen,
           mix_grant_at,
           stop,
           MIX_H,
           MIX_USED,
           from_name,
           mix_target[round.from],
           mix_pool[round.from],
           to_name,
           mix_target[round.to],
           mix_pool[round.to]
           ));
    end
    if (mix_req_at < 0 && !any_forbids) begin
      fail($sformatf(
           "grant in cycle %0d, commit from %s to %s completing in cycle %0d: no reservation up to cycle %0d, although every configuration of those cycles allows the burst",
           mix_grant_at,
           from_name,
           to_name,
           mix_grant_at + round.offset,
           stop
           ));
    end
    if (mix_read_at < 0) begin
      fail($sformatf(
           "grant in cycle %0d: no read of the queue's table entry before %s", mix_grant_at, seen));
    end else begin
      expected  = mix_may_issue(mix_active(mix_read_at));
      read_name = mix_name(mix_active(mix_read_at));
      if (expected != (mix_req_at >= 0)) begin
        fail($sformatf(
             "grant in cycle %0d, commit from %s to %s completing in cycle %0d: decision cycle %0d under %s %s the burst, seen %s",
             mix_grant_at,
             from_name,
             to_name,
             mix_grant_at + round.offset,
             mix_read_at,
             read_name,
             expected ? "allows" : "forbids",
             seen
             ));
      end
    end
    if (mix_req_at >= 0 && (mix_req_loan || mix_req_cells != 7)) begin
      fail($sformatf(
           "reservation of %0d cells, loan %0d, for burst 0 with no open packet",
           mix_req_cells,
           mix_req_loan
           ));
    end
    // a refused reservation leaves the grant unused
    if (result_used != (round.accept && mix_req_at >= 0)) begin
      fail($sformatf(
           "grant in cycle %0d answered as used %0d, with %s", mix_grant_at, result_used, seen));
    end
    if (debug) begin
      $display("%0d MIX grant %0d commit %s to %s at %0d read %0d, %s", cycle, mix_grant_at,
               from_name, to_name, mix_grant_at + round.offset, mix_read_at, seen);
    end
    mix_requests += int'(mix_req_at >= 0);
    mix_done[round.from][round.to][round.offset-MIX_OFFSET_MIN]++;
    mix_round++;
    // the work bit takes the result a cycle late, so a few cycles pass before the next round
    mix_next = mix_grant_at + round.offset + 2;
    if (mix_next < cycle + 4) begin
      mix_next = cycle + 4;
    end
    mix_state = round.accept ? MIX_AR : MIX_ARM;
  endfunction

  function automatic void mix_observe();
    if (rfe_valid && rfe.kind == RFE_RESERVE) begin
      if (mix_state != MIX_WAIT) begin
        fail("reservation without a grant");
      end else if (mix_req_at < 0) begin
        mix_req_at = cycle;
        mix_req_loan = rfe.loan;
        mix_req_cells = int'(rfe.cells);
      end
    end
    if (mix_state == MIX_WAIT && mix_req_at < 0 && qcfg_rd_valid && qcfg_rd_qid == '0) begin
      mix_read_at = cycle;
    end
    // only the granted reservation of the last round leads to a read
    if (ar_valid && !mix_ar_allowed) begin
      fail($sformatf("read with ID %0d presented after a refused reservation", ar_id));
    end
    if (ar_valid && mix_state == MIX_AR) begin
      if (cycle - mix_read_at < MIX_AR_LATENCY_MIN) begin
        fail($sformatf(
             "read presented in cycle %0d, %0d cycles after its decision cycle %0d",
             cycle,
             cycle - mix_read_at,
             mix_read_at
             ));
      end
      mix_ar_latency = cycle - mix_read_at;
      mix_state = MIX_DONE;
    end
    if (result_valid && mix_state == MIX_WAIT) begin
      mix_judge();
    end
  endfunction

  // rounds: a grant of queue 0 twelve cycles after its work bit is seen, and a commit at an
  // offset from the grant
  task automatic mix_step();
    mix_round_t round;
    case (mix_state)
      MIX_IDLE: begin
        if (cycle == start_cycle) begin
          h_cells[0] = MIX_H;
          enq_evt_q.push_back(0);
        end
        if (cycle >= start_cycle + 3000) begin
          mix_next  = cycle;
          mix_state = MIX_ARM;
        end
      end
      MIX_ARM: begin
        if (mix_round == mix_rounds.size()) begin
          mix_state = MIX_DONE;
        end else if (cycle >= mix_next) begin
          round = mix_rounds[mix_round];
          if (mix_active(cycle + 1) != round.from) begin
            // a pair starts from its first configuration
            mix_commit_cycle.push_back(cycle + 1);
            mix_commit_to.push_back(round.from);
            mix_forced++;
            mix_next = cycle + 20;
          end else if (rf_work[0] && !grant_out) begin
            mix_grant_at = cycle + 12;
            mix_commit_cycle.push_back(mix_grant_at + round.offset);
            mix_commit_to.push_back(round.to);
            refuse_pct = round.accept ? 0 : 100;
            mix_ar_allowed = round.accept;
            mix_state = MIX_GRANT;
          end
        end
      end
      MIX_GRANT: begin
        round = mix_rounds[mix_round];
        if (cycle + 1 == mix_grant_at) begin
          if (rf_work[0] && !grant_out) begin
            grant_valid <= 1'b1;
            grant_qid   <= '0;
            grant_out = 1;
            grants++;
            mix_req_at  = -1;
            mix_read_at = -1;
            mix_state   = MIX_WAIT;
          end else begin
            // the work bit fell before the grant, so the round runs again after its commit
            mix_repeats++;
            mix_next  = mix_grant_at + round.offset + 2;
            mix_state = MIX_ARM;
          end
        end
      end
      default: begin
      end
    endcase
  endtask

  // A queue whose reservation was refused holds no tag, so a leak shows as rounds that never end
  // once more reservations have been refused than there are tags.
  task automatic mix_finish();
    longint limit;
    limit = cycle + 1000000;
    while (mix_state != MIX_DONE && cycle < limit) begin
      @(posedge clk);
    end
    if (mix_state != MIX_DONE) begin
      fail($sformatf("%0d of %0d rounds judged", mix_round, mix_rounds.size()));
    end
    foreach (mix_rounds[i]) begin
      mix_round_t round;
      string from_name;
      string to_name;
      round = mix_rounds[i];
      from_name = mix_name(round.from);
      to_name = mix_name(round.to);
      if (mix_done[round.from][round.to][round.offset-MIX_OFFSET_MIN] == 0) begin
        fail($sformatf(
             "commit from %s to %s at offset %0d never judged", from_name, to_name, round.offset));
      end
    end
    if (mix_requests <= MAX_READ_TAGS) begin
      fail($sformatf("%0d reservations, too few to show that a refusal frees its tag", mix_requests
           ));
    end
    $display(
        "tb_refill: %0d rounds, %0d reservations, %0d commits to start a pair, %0d rounds repeated, read %0d cycles after its decision",
        mix_round, mix_requests, mix_forced, mix_repeats, mix_ar_latency);
  endtask

  // checks per cycle
  task automatic observe();
    if (!rst_n) begin
      abandon_pend_exp = '0;
      return;
    end

    if ((rf_work & ~rf_pend) != '0) fail("work bit of a queue with nothing pending");

    if (test_name == "commit_mix") begin
      mix_observe();
    end

    // a queue with no segment since reset has nothing to read
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (rf_pend[q] && (q >= NQ_MAX || !started[q])) begin
        fail($sformatf("pending bit of queue %0d, which has had no segment since reset", q));
        break;
      end
    end

    // a queue is pending from its abandon until admission takes the abandon event
    if (abandon_pend !== abandon_pend_exp) begin
      fail($sformatf("abandon pending bits %0h, expected %0h", abandon_pend, abandon_pend_exp));
    end
    if (rfe_valid && rfe_ready && rfe.kind == RFE_ABANDON) begin
      if (!abandon_pend_exp[rfe.qid])
        fail($sformatf("abandon event of queue %0d not pending", rfe.qid));
      abandon_pend_exp[rfe.qid] = 1'b0;
    end

    // packets lost with a segment: the spill engine's pops less the appends since the last abandon
    if (rfe_valid && rfe_ready && rfe.kind == RFE_ABANDON && rfe.qid < NQ_MAX) begin
      int q;
      cell_cnt_t lost;
      q = int'(rfe.qid);
      lost = cell_cnt_t'(abandon_pops[q] - appended_since_abandon[q]);
      if (!seg_drop_valid || seg_drop_qid != rfe.qid || seg_drop_pkts != lost) begin
        fail($sformatf(
             "queue %0d abandon reports %0d lost packets (valid %0d, queue %0d), expected %0d",
             q,
             seg_drop_pkts,
             seg_drop_valid,
             seg_drop_qid,
             lost
             ));
      end
      appended_since_abandon[q] = 0;
      seg_drops_checked++;
    end else if (seg_drop_valid) begin
      fail($sformatf("lost packets of queue %0d without its abandon event", seg_drop_qid));
    end
    if (abandon_valid) begin
      abandon_pend_exp[abandon_qid] = 1'b1;
    end

    // arbiter
    if (result_valid) begin
      if (!grant_out) begin
        fail("grant result without a grant");
      end
      grant_out = 0;
      if (result_used) begin
        used_grants++;
      end
    end
    // a queue withdrawn after a failed write takes no grant until its abandon ends
    if (wr_err_test && withdraw_from[abandon_q] >= 0 && cycle > withdraw_from[abandon_q]
        && rf_work[abandon_q]) begin
      fail($sformatf("work bit of queue %0d after its failed write", abandon_q));
    end
    for (int q = nq; q < NUM_QUEUES; q++) begin
      if (rf_work[q]) begin
        fail($sformatf("work bit of idle queue %0d", q));
        break;
      end
    end

    // read address: only written blocks of live queues
    drop_next = 0;
    ar_waiting_q = -1;
    if (ar_valid) begin
      int blk;
      blk = int'((longint'(ar_addr) - longint'(DRAM_BASE)) / 2048);
      ar_waiting_q = blk_of.exists(blk) ? blk_of[blk].qid : -1;
    end
    if (ar_valid && ar_ready) begin
      longint off;
      int blk;
      int j;
      int owner;
      rd_burst_t rb;
      off = longint'(ar_addr) - longint'(DRAM_BASE);
      blk = int'(off / 2048);
      j = int'((off % 2048) / 512);
      owner = blk_of.exists(blk) ? blk_of[blk].qid : -1;
      // the arbiter withdraws a cancelled read before the bus sees it
      if (ar_cancel[rd_tag_t'(ar_id)]) begin
        if (owner < 0 || withdraw_from[owner] < 0) begin
          fail($sformatf("read of block %0d withdrawn with no abandon of its queue", blk));
        end
        drop_next = 1;
        drop_next_id = rd_tag_t'(ar_id);
        withdrawn++;
      end else if (owner >= 0 && withdraw_from[owner] >= 0 && cycle > withdraw_from[owner]) begin
        fail($sformatf(
             "read of block %0d of queue %0d sent after its abandon at cycle %0d",
             blk,
             owner,
             withdraw_from[owner]
             ));
      end
    end
    if (ar_valid && ar_ready && !drop_next) begin
      longint off;
      int blk;
      int j;
      rd_burst_t rb;
      off = longint'(ar_addr) - longint'(DRAM_BASE);
      blk = int'(off / 2048);
      j   = int'((off % 2048) / 512);
      if (off % 512 != 0 || !blk_of.exists(blk)) begin
        fail($sformatf("read of address %h outside the segments", ar_addr));
      end else if (blk_retired.exists(blk)) begin
        fail($sformatf("read of block %0d of an earlier segment of queue %0d", blk, blk_of[blk].qid
             ));
      end else if (blk_of[blk].index >= written_cnt[blk_of[blk].qid]) begin
        fail($sformatf("read of block %0d of queue %0d before it was written", blk, blk_of[blk].qid
             ));
      end
      if (ar_id >= 64) begin
        fail($sformatf("read ID %0d", ar_id));
      end
      if (debug)
        $display(
            "%0d AR id %0d blk %0d burst %0d q %0d",
            cycle,
            ar_id,
            blk,
            j,
            blk_of.exists(
                blk
            ) ? blk_of[blk].qid : -1
        );
      rb.id = ar_id;
      rb.addr = ar_addr;
      rb.due = cycle + $urandom_range(lat_max, lat_min);
      rb.beat = 0;
      rb.bad = 0;
      burst_read[longint'(blk)*4+j] = 1;
      // the second read of the failing header is answered after the abandons
      if (reread_test && blk == reread_blk && j == 0) begin
        reread_reads++;
        if (reread_reads == 2) begin
          reread_id = int'(ar_id);
          rb.due = cycle + $urandom_range(400, 150);
          scn_state = SCN_ABANDON_B;
          scn_at = cycle + 1;
        end
      end
      if (pair_state == PAIR_ARMED && j == 0) begin
        for (int i = 0; i < 2; i++) begin
          if (blk == pair_blk[i]) begin
            pair_reads[i]++;
            if (pair_reads[i] == 2) begin
              pair_id[i] = int'(ar_id);
              rb.due = longint'(1) << 40;
            end
          end
        end
        if (pair_reads[0] >= 2 && pair_reads[1] >= 2) begin
          pair_state = PAIR_HOLD;
          pair_at = cycle + $urandom_range(200, 100);
        end
      end
      rd_q[int'(ar_id)].push_back(rb);
    end

    if (r_valid && r_ready) begin
      last_beat_at = cycle;
      for (int i = 0; i < 2; i++) begin
        if (pair_state >= PAIR_HOLD && pair_fail_at[i] < 0 && int'(r_id) == pair_id[i]
            && rd_q[int'(r_id)][0].beat == 0
            && longint'(rd_q[int'(r_id)][0].addr) == slot_addr(
                pair_blk[i], 0
            )) begin
          pair_fail_at[i] = cycle;
        end
      end
      if (reread_test && reread_reads >= 2 && reread_fail_at < 0 && int'(r_id) == reread_id
          && rd_q[int'(r_id)][0].beat == 0 && longint'(rd_q[int'(r_id)][0].addr) == slot_addr(
              reread_blk, 0
          )) begin
        reread_fail_at = cycle;
        reread_pend_at_fail = abandon_pend_exp[queue_a];
        rfe_hold_until = cycle + $urandom_range(200, 50);
      end
      rd_q[int'(r_id)][0].beat++;
      if (r_resp != 2'b00) begin
        rd_q[int'(r_id)][0].bad = 1;
      end
      if (rd_q[int'(r_id)][0].beat == 8) begin
        if (rd_q[int'(r_id)][0].bad) begin
          rresp_expected++;
        end
        void'(rd_q[int'(r_id)].pop_front());
      end
      beat_held = 0;
    end

    if (rresp_err) begin
      rresp_pulses++;
    end

    // cell buffer: landing, links, frees
    if (rfw_pending) begin
      rfw_pending = 0;
    end
    if (rfw_valid && rfw_ready) begin
      int id;
      id = free_ids.pop_front();
      if (rfw_mate_valid) begin
        if (id / BANK_ROWS == int'(rfw_mate.bank)) begin
          free_ids.push_back(id);
          id = free_ids.pop_front();
        end
      end
      buf_data[id] = rfw_data;
      cell_state[id] = CS_LANDED;
      rfw_pending = 1;
      rfw_pending_cell = cell_id_t'(id);
    end
    if (lnk_valid && lnk_ready) begin
      if (!cell_state.exists(int'(lnk_pair.c0))) begin
        fail($sformatf("link written on cell %h not held", lnk_pair.c0));
      end
      links[int'(lnk_pair.c0)] = lnk_next;
    end
    rff_link_pending = 0;
    if (rff_valid && rff_ready) begin
      if (!cell_state.exists(int'(rff_cell))) begin
        fail($sformatf("free of cell %h not held", rff_cell));
      end else if (cell_state[int'(rff_cell)] != CS_LANDED) begin
        fail($sformatf("free of cell %h queued in H", rff_cell));
      end
      rff_link_pending = 1;
      rff_link_value   = links.exists(int'(rff_cell)) ? links[int'(rff_cell)] : '0;
      cell_state.delete(int'(rff_cell));
      links.delete(int'(rff_cell));
      buf_data.delete(int'(rff_cell));
      free_ids.push_back(int'(rff_cell));
    end

    // appends in queue order, checked cell by cell through the links
    if (rfa_valid && rfa_ready) begin
      if (rfa.qid < NQ_MAX) appended_since_abandon[int'(rfa.qid)]++;
      check_append();
    end

    // admission
    if (rsv_resp_valid) begin
      reserve_pending = 0;
    end
    if (rfe_valid && rfe_ready) begin
      admission_event();
    end

    // blocks
    if (blk_done_valid) begin
      int q;
      q = int'(blk_done_qid);
      if (q >= nq || abandon_done[q]) begin
        fail($sformatf("block done for queue %0d", q));
      end else begin
        if (blk_done_cnt[q] >= written_cnt[q]) begin
          fail($sformatf("block done of queue %0d past the written blocks", q));
        end
        blk_done_cnt[q]++;
      end
    end
    if (free_valid && free_ready) begin
      int blk;
      blk = int'(free_blk);
      if (!blk_of.exists(blk) || freed_blocks.exists(blk)) begin
        fail($sformatf("free of block %0d", blk));
      end else if (blk_of[blk].index >= blk_done_cnt[blk_of[blk].qid]) begin
        fail($sformatf("block %0d freed out of order", blk));
      end
      freed_blocks[blk] = 1;
    end

    if (abandon_valid && int'(abandon_qid) < NQ_MAX && withdraw_from[int'(abandon_qid)] < 0) begin
      withdraw_from[int'(abandon_qid)] = cycle;
    end
    if (wr_err_valid) begin
      if (!(wr_err_test && int'(wr_err_qid) == abandon_q)
          && !(reread_wr_err && int'(wr_err_qid) == queue_a)) begin
        fail($sformatf("failed write of queue %0d", wr_err_qid));
      end else if (withdraw_from[int'(wr_err_qid)] < 0) begin
        withdraw_from[int'(wr_err_qid)] = cycle;
      end
    end
    if (blk_written_valid && int'(blk_written_qid) < NQ_MAX) begin
      int q;
      q = int'(blk_written_qid);
      if (first_written_at[q] < 0) begin
        first_written_at[q] = cycle;
      end
      if (abandon_pend[queue_b]) begin
        written_in_lock[q]++;
      end
    end
    if (abandon_req_valid) begin
      int q;
      q = int'(abandon_req_qid);
      if (debug) $display("%0d ABANDON REQUEST q %0d", cycle, q);
      if (q < NQ_MAX && withdraw_from[q] < 0) begin
        withdraw_from[q] = cycle;
      end
      if (reread_test && q == queue_a && (a_abandon_at >= 0 || a_wr_err_at >= 0)) begin
        late_requests++;
        fail($sformatf(
             "abandon request for queue %0d, whose segment was abandoned in cycle %0d%s; the header read that failed again in cycle %0d belongs to that segment",
             q,
             a_abandon_at,
             (a_wr_err_at >= 0) ? $sformatf(
                 " after a failed write in cycle %0d", a_wr_err_at
             ) : "",
             reread_fail_at
             ));
      end else if (q >= nq || hdr_err_times < 2) begin
        fail($sformatf("abandon request for queue %0d", q));
      end else if (requests_in_seg[q] != 0) begin
        fail($sformatf("second abandon request for queue %0d in one segment", q));
      end else if (!abandon_sent[q]) begin
        abandon_sent[q] = 1;
        abandon_pending.push_back(q);
      end
      if (q < NQ_MAX) begin
        requests_in_seg[q]++;
      end
    end
  endtask

  function automatic void check_append();
    int q;
    int p;
    pkt_t pk;
    int first_cell;
    pair_t pair;
    int got;
    q = int'(rfa.qid);
    if (q >= nq || append_cnt[q] >= pkts[q].size()) begin
      fail($sformatf("append for queue %0d past its packets", q));
      return;
    end
    if (abandon_done[q]) begin
      fail($sformatf("append for queue %0d after its abandon", q));
    end
    p = append_cnt[q];
    pk = pkts[q][p];
    first_cell = 0;
    for (int i = 0; i < p; i++) begin
      first_cell += pkts[q][i].cells;
    end
    if (int'(rfa.desc.cells) != pk.cells
        || int'(rfa.desc.bytes) != 64 * (pk.cells - 1) + ((pk.last_bytes == 0) ? 64 : pk.last_bytes)
        || rfa.desc.mark != pk.mark || rfa.desc.err != (pk.err || pkt_forced_err[q].exists(
            p
        )) || int'(rfa.desc.iclass) != pk.iclass || rfa.desc.charge != CHG_REFILL ||
            rfa.desc.lossless || rfa.desc.mcast || rfa.desc.class_last || rfa.spill) begin
      fail($sformatf(
           "queue %0d packet %0d: cells %0d bytes %0d mark %0d err %0d class %0d, expected %0d cells %0d last bytes mark %0d err %0d class %0d",
           q,
           p,
           rfa.desc.cells,
           rfa.desc.bytes,
           rfa.desc.mark,
           rfa.desc.err,
           rfa.desc.iclass,
           pk.cells,
           pk.last_bytes,
           pk.mark,
           pk.err || pkt_forced_err[q].exists(
               p
           ),
           pk.iclass
           ));
    end
    // walk the chain
    pair = rfa.desc.head;
    got  = 0;
    h_pkt_cells[q].push_back(pk.cells);
    while (got < pk.cells) begin
      cell_id_t ids[2];
      int n;
      n = pair.two ? 2 : 1;
      ids[0] = pair.c0;
      ids[1] = pair.c1;
      if (got + n > pk.cells || (got + n < pk.cells && !pair.two)) begin
        fail($sformatf("queue %0d packet %0d: pair shape %h at cell %0d", q, p, pair, got));
        break;
      end
      for (int i = 0; i < n; i++) begin
        int id;
        id = int'(ids[i]);
        if (!cell_state.exists(id) || cell_state[id] != CS_LANDED) begin
          fail($sformatf("queue %0d packet %0d cell %0d: cell %h not landed", q, p, got, ids[i]));
        end else begin
          if (buf_data[id] !== cell_data[q][first_cell+got]) begin
            fail($sformatf("queue %0d packet %0d cell %0d: data differs", q, p, got));
          end
          cell_state[id] = CS_IN_H;
        end
        h_cells_list[q].push_back(ids[i]);
        got++;
      end
      if (got < pk.cells) begin
        if (!links.exists(int'(pair.c0))) begin
          fail($sformatf("queue %0d packet %0d: no link after cell %0d", q, p, got));
          break;
        end
        pair = links[int'(pair.c0)];
      end
    end
    append_cnt[q]++;
    appended++;
    h_cells[q] += pk.cells;
    enq_evt_q.push_back(q);
  endfunction

  function automatic void admission_event();
    int q;
    q = int'(rfe.qid);
    case (rfe.kind)
      RFE_RESERVE: begin
        int r;
        int limit;
        r = int'(rfe.cells);
        if (reserve_pending) begin
          fail("two reservations in flight");
        end
        if (q >= nq || (r != 7 && r != 8)) begin
          fail($sformatf("reservation of %0d cells for queue %0d", r, q));
        end
        limit = rfe.loan ? int'(pool_size) : int'(pool_size) - int'(LANDING_RESERVE);
        reserve_answer = (r_pool + r <= limit) && !chance(refuse_pct);
        if (rfe.loan) begin
          loans++;
        end
        if (reserve_answer) begin
          r_pool += r;
          o_q[q] += r;
          // Bursts are issued only while those in flight stay below the target. The commit event
          // of a burst may trail the commit the unit already counted, so two bursts of slack.
          if (infl_q[q] >= target + target_step * q + 16) begin
            fail($sformatf(
                 "queue %0d reserves with %0d cells in flight, target %0d",
                 q,
                 infl_q[q],
                 target + target_step * q
                 ));
          end
          infl_q[q] += r;
        end
        reserve_pending = 1;
        if (debug) $display("%0d RESERVE q %0d r %0d ok %0d", cycle, q, r, reserve_answer);
      end
      RFE_CLASS: begin
        int k;
        k = int'(rfe.iclass);
        cls_acc[q][k] = cls_acc[q].exists(k) ? cls_acc[q][k] + int'(rfe.landed) : int'(rfe.landed);
        cls_events++;
      end
      RFE_COMMIT: begin
        burst_exp_t be;
        int freed;
        if (burst_cnt[q] >= bursts_exp[q].size()) begin
          fail($sformatf("commit for queue %0d past its bursts", q));
          return;
        end
        be = bursts_exp[q][burst_cnt[q]];
        if (debug) $display("%0d COMMIT q %0d burst %0d", cycle, q, burst_cnt[q]);
        freed = int'(rfe.cells);
        if (freed != be.r - be.m || int'(rfe.landed) != be.m || int'(rfe.pkts) != be.a) begin
          fail($sformatf(
               "queue %0d burst %0d commit: freed %0d landed %0d packets %0d, expected %0d %0d %0d",
               q,
               burst_cnt[q],
               freed,
               rfe.landed,
               rfe.pkts,
               be.r - be.m,
               be.m,
               be.a
               ));
        end
        // class releases may trail their commit, so they are summed per queue and class
        foreach (be.by_class[k]) begin
          cls_exp[q][k] = cls_exp[q].exists(k) ? cls_exp[q][k] + be.by_class[k] : be.by_class[k];
        end
        cls_events_exp += be.by_class.size();
        burst_cnt[q]++;
        infl_q[q] -= be.r;
        if (landed_total == 0) begin
          first_commit = cycle;
        end
        last_commit = cycle;
        landed_total += int'(rfe.landed);
        r_pool -= freed;
        o_q[q] -= freed;
      end
      RFE_ABANDON: begin
        infl_q[q] = 0;
        if (q >= nq || !abandoned[q]) begin
          fail($sformatf("abandon event for queue %0d", q));
        end
        // everything of the queue outside H is released
        if (int'(rfe.big) != o_q[q] - h_cells[q]) begin
          fail($sformatf(
               "queue %0d abandon releases %0d cells, %0d held outside H",
               q,
               rfe.big,
               o_q[q] - h_cells[q]
               ));
        end
        abandon_big += int'(rfe.big);
        r_pool -= int'(rfe.big);
        o_q[q] -= int'(rfe.big);
        abandon_done[q] = 1;
        requests_in_seg[q] = 0;
        if (q == queue_a && (a_abandon_at >= 0 || pair_state != PAIR_OFF) && a_end_at < 0) begin
          a_end_at = cycle;
        end
        if (q == queue_b && (restart_early || reread_test) && b_end_at < 0) begin
          b_end_at = cycle;
        end
        if (restart) begin
          restart_queue(q);
        end else if (q == queue_restart) begin
          queue_restart = -1;
          retire_blocks(q);
          restart_queue(q);
          first_written_at[q] = -1;
        end else if (restart_early && q == queue_a && spare_built) begin
          take_spare(q);
          // admission holds the abandon of B, which keeps the lock
          rfe_hold_until = cycle + $urandom_range(2500, 1200);
        end
      end
      default: ;
    endcase
  endfunction

  // next beat of the burst at the head of an ID
  task automatic serve_beat(int id);
    rd_burst_t rb;
    longint addr;
    bit bad;
    rb   = rd_q[id][0];
    addr = longint'(rb.addr) + 64 * rb.beat;
    bad  = 0;
    if ((addr - longint'(DRAM_BASE)) % 2048 == 0) begin
      int blk;
      blk = int'((addr - longint'(DRAM_BASE)) / 2048);
      if (hdr_fail_left.exists(blk) && hdr_fail_left[blk] > 0) begin
        hdr_fail_left[blk]--;
        bad = 1;
      end
    end else if (beat_err.exists(addr)) begin
      bad = 1;
    end
    r_valid <= 1'b1;
    r_id <= AXI_ID_W'(id);
    r_data <= mem.exists(addr) ? mem[addr] : '0;
    r_resp <= bad ? 2'b10 : 2'b00;
    r_last <= (rb.beat == 7);
  endtask

  function automatic bit pair_heads_waiting();
    for (int i = 0; i < 2; i++) begin
      if (rd_q[pair_id[i]].size() == 0 || rd_q[pair_id[i]][0].beat != 0
          || longint'(rd_q[pair_id[i]][0].addr) != slot_addr(
              pair_blk[i], 0
          )) begin
        return 0;
      end
    end
    return 1;
  endfunction

  task automatic send_abandon(int q);
    abandon_valid <= 1'b1;
    abandon_qid   <= qid_t'(q);
    abandon_pkts  <= pops_at_abandon(q);
    abandoned[q] = 1;
    abandon_sent[q] = 1;
  endtask

  task automatic send_start(int q, int slot);
    seg_start_valid <= 1'b1;
    seg_start.qid   <= qid_t'(q);
    for (int i = 0; i < BLK_AHEAD; i++) begin
      seg_start.blocks[i] <= dram_blk_t'((i < blocks[slot].size()) ? blocks[slot][i] : 1000000 + i);
    end
  endtask

  // abandons of A and B, then A's next start while its abandon is queued and C's behind it, or
  // the abandons around the second read of A's failing header
  task automatic scenario_step(output bit used);
    used = 0;
    if (scn_state == SCN_OFF || scn_state == SCN_RUN || cycle < scn_at) begin
      return;
    end
    case (scn_state)
      SCN_WAIT: begin
        if (!start_behind || queue_complete(queue_c)) begin
          if (written_cnt[queue_a] == blocks[queue_a].size()
              || written_cnt[queue_b] == blocks[queue_b].size()) begin
            fail("queue A or B wrote its last block before the abandons");
          end
          send_abandon(queue_a);
          a_abandon_at = cycle;
          scn_state = SCN_ABANDON_B;
          scn_at = cycle + $urandom_range(3, 1);
          used = 1;
        end
      end
      SCN_ABANDON_B: begin
        send_abandon(queue_b);
        if (reread_test) begin
          rfe_hold_until = longint'(1) << 40;
        end
        scn_state = scn_after_b;
        scn_at = cycle + $urandom_range(5, 1);
        used = 1;
      end
      SCN_WR_ERR_A: begin
        wr_err_valid <= 1'b1;
        wr_err_qid   <= qid_t'(queue_a);
        a_wr_err_at = cycle;
        scn_state = SCN_ABANDON_A;
        scn_at = cycle + $urandom_range(20, 2);
        used = 1;
      end
      SCN_ABANDON_A: begin
        send_abandon(queue_a);
        a_abandon_at = cycle;
        scn_state = SCN_RUN;
        used = 1;
      end
      SCN_START_A: begin
        if (!abandon_pend[queue_a]) begin
          fail($sformatf("abandon of queue %0d ended before its next start", queue_a));
        end
        if (start_twice && a_first_start_at < 0) begin
          // a segment that closes and splices before any of its blocks is written
          blocks[STALE].delete();
          for (int i = 0; i < BLK_AHEAD; i++) begin
            blocks[STALE].push_back(next_blk_index);
            next_blk_index++;
          end
          send_start(queue_a, STALE);
          a_first_start_at = cycle;
          scn_at = cycle + $urandom_range(30, 10);
        end else begin
          build_queue(SPARE);
          spare_built = 1;
          send_start(queue_a, SPARE);
          a_start_at = cycle;
          scn_state = start_behind ? SCN_START_C : SCN_RUN;
          scn_at = cycle + $urandom_range(4, 1);
        end
        used = 1;
      end
      SCN_START_C: begin
        next_segment(queue_c);
        send_start(queue_c, queue_c);
        c_start_at = cycle;
        scn_state = SCN_RUN;
        used = 1;
      end
      default: begin
      end
    endcase
  endtask

  // stimulus
  task automatic drive();
    bit scenario_used;
    // the neighbours are reset with the unit
    if (!rst_n) begin
      seg_start_valid <= 1'b0;
      blk_written_valid <= 1'b0;
      abandon_valid <= 1'b0;
      wr_err_valid <= 1'b0;
      grant_valid <= 1'b0;
      rsv_resp_valid <= 1'b0;
      r_valid <= 1'b0;
      ar_drop_valid <= 1'b0;
      rff_next_valid <= 1'b0;
      hcnt_valid <= 1'b0;
      evt_deq_valid <= 1'b0;
      return;
    end
    refill_used <= cell_cnt_t'(r_pool);
    // configuration read port: a queue's own target the next cycle, noise without a read
    qcfg <= '0;
    if (test_name == "commit_mix") begin
      // the pool size as active in the next cycle, table data from the bank active at the read
      pool_size <= cell_cnt_t'(mix_pool[mix_active(cycle+1)]);
      qcfg.refill_target <= qcfg_rd_valid ? 16'(mix_target[mix_active(cycle)]) : 16'($urandom());
    end else begin
      qcfg.refill_target <= qcfg_rd_valid ? 16'(target + target_step * int'(qcfg_rd_qid))
          : 16'($urandom());
    end

    // spill engine: the segment start, then each block written with a gap
    seg_start_valid <= 1'b0;
    blk_written_valid <= 1'b0;
    abandon_valid <= 1'b0;
    abandon_now = 0;
    wr_err_valid <= 1'b0;
    if (wr_err_test && !wr_err_sent && cycle >= wr_err_at && ar_valid && !ar_ready
        && ar_waiting_q == abandon_q) begin
      wr_err_valid <= 1'b1;
      wr_err_qid   <= qid_t'(abandon_q);
      wr_err_sent = 1;
      abandon_now = 1;
      abandon_at  = int'(cycle) + $urandom_range(300, 20);
    end
    scenario_step(scenario_used);
    if (scenario_used) begin
      // the scenario has the spill engine's ports this cycle
    end else if (abandon_pending.size() != 0 && chance(30)) begin
      int q;
      q = abandon_pending.pop_front();
      abandon_valid <= 1'b1;
      abandon_qid   <= qid_t'(q);
      abandon_pkts  <= pops_at_abandon(q);
      abandoned[q] = 1;
    end else if (abandon_at >= 0 && !abandoned[abandon_q] && (abandon_on_wait ?
        (cycle >= abandon_at && ar_valid && !ar_ready && ar_waiting_q == abandon_q) : (cycle == abandon_at))) begin
      abandon_now = 1;
      abandon_valid <= 1'b1;
      abandon_qid   <= qid_t'(abandon_q);
      abandon_pkts  <= pops_at_abandon(abandon_q);
      abandoned[abandon_q] = 1;
      abandon_sent[abandon_q] = 1;
    end else if (cycle >= start_cycle) begin
      for (int q = 0; q < nq; q++) begin
        if (abandoned[q]) begin
          continue;
        end
        if (!seg_sent[q]) begin
          seg_start_valid <= 1'b1;
          seg_start.qid   <= qid_t'(q);
          for (int i = 0; i < BLK_AHEAD; i++) begin
            seg_start.blocks[i] <= dram_blk_t'((i < blocks[q].size()) ? blocks[q][i] : 1000000 + i);
          end
          seg_sent[q]   = 1;
          started[q]    = 1;
          written_at[q] = cycle + 8;
          break;
        end
        if (written_cnt[q] < blocks[q].size() && cycle >= written_at[q]) begin
          blk_written_valid <= 1'b1;
          blk_written_qid   <= qid_t'(q);
          written_cnt[q]++;
          written_at[q] = cycle + $urandom_range(written_gap_max, 4);
          break;
        end
      end
    end

    // arbiter
    grant_valid <= 1'b0;
    if (!grant_out && chance(grant_pct)) begin
      int cand[$];
      for (int q = 0; q < nq; q++) begin
        if (rf_work[q]) begin
          cand.push_back(q);
        end
      end
      if (cand.size() != 0) begin
        grant_valid <= 1'b1;
        grant_qid   <= qid_t'(cand[$urandom_range(cand.size()-1)]);
        grant_out = 1;
        grants++;
      end
    end
    if (test_name == "commit_mix") begin
      mix_step();
    end

    // admission
    rsv_resp_valid <= 1'b0;
    if (rfe_valid && rfe_ready && rfe.kind == RFE_RESERVE) begin
      rsv_resp_valid <= 1'b1;
      rsv_ok <= reserve_answer;
    end
    rfe_ready <= chance(ready_pct) && (cycle >= rfe_hold_until);

    // read slave: a beat of any ID whose burst is due, beats of IDs interleaved
    // The two held retries answer their headers in consecutive cycles, after four cycles with no
    // beat so that the landing queue is empty.
    if (!(r_valid && !r_ready)) begin
      int ids[$];
      r_valid <= 1'b0;
      if (pair_state == PAIR_HOLD && cycle >= pair_at && cycle >= last_beat_at + 4
          && pair_heads_waiting()) begin
        serve_beat(pair_id[0]);
        rd_q[pair_id[0]][0].due = cycle;
        pair_state = PAIR_SECOND;
      end else if (pair_state == PAIR_SECOND) begin
        serve_beat(pair_id[1]);
        rd_q[pair_id[1]][0].due = cycle;
        pair_state = PAIR_DONE;
      end else begin
        foreach (rd_q[id]) begin
          if (rd_q[id].size() != 0 && rd_q[id][0].due <= cycle
              && !(pair_state == PAIR_HOLD && cycle >= pair_at && id != pair_id[0]
              && id != pair_id[1])) begin
            ids.push_back(id);
          end
        end
        if (ids.size() != 0 && chance(beat_pct)) begin
          serve_beat(ids[$urandom_range(ids.size()-1)]);
        end
      end
    end
    ar_ready <= chance(ready_pct) && !abandon_now;
    ar_drop_valid <= drop_next;
    ar_drop_id <= drop_next_id;

    // cell buffer
    rfw_cell <= rfw_pending ? rfw_pending_cell : cell_id_t'($urandom());
    rfw_ready <= chance(ready_pct);
    lnk_ready <= chance(ready_pct);
    rff_ready <= chance(ready_pct);
    rff_next_valid <= rff_link_pending;
    rff_next <= rff_link_value;
    free_ready <= chance(ready_pct);

    // queue manager: appends, events and launches
    rfa_ready <= chance(ready_pct);
    hcnt_valid <= 1'b0;
    hcnt_now = -1;
    // An append's event carries H as it is when sent, as the queue manager's does when a launch
    // meets the change, and the packet can be launched only after it.
    if (enq_evt_q.size() != 0) begin
      int q;
      q = enq_evt_q.pop_front();
      hcnt_now = q;
      hcnt_valid <= 1'b1;
      hcnt_qid   <= qid_t'(q);
      hcnt_cells <= cell_cnt_t'(h_cells[q]);
      h_shown[q]++;
    end
    evt_deq_valid <= 1'b0;
    if (chance(launch_pct)) begin
      int q;
      q = $urandom_range(nq - 1);
      // the queue manager sends one side of a queue's events in a cycle
      if (h_shown[q] != 0 && q != hcnt_now) begin
        int n;
        h_shown[q]--;
        n = h_pkt_cells[q].pop_front();
        for (int i = 0; i < n; i++) begin
          cell_id_t id;
          id = h_cells_list[q].pop_front();
          cell_state.delete(int'(id));
          links.delete(int'(id));
          buf_data.delete(int'(id));
          free_ids.push_back(int'(id));
        end
        h_cells[q] -= n;
        r_pool -= n;
        o_q[q] -= n;
        evt_deq_valid <= 1'b1;
        evt_deq <= '0;
        evt_deq.qid <= qid_t'(q);
        evt_deq.h_cells <= cell_cnt_t'(h_cells[q]);
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    check_holds();
    observe();
    drive();
  end

  function automatic bit all_done();
    for (int q = 0; q < nq; q++) begin
      if (abandoned[q]) begin
        if (!abandon_done[q] || h_pkt_cells[q].size() != 0) begin
          return 0;
        end
      end else if (append_cnt[q] != pkts[q].size() || blk_done_cnt[q] != blocks[q].size()
                   || h_pkt_cells[q].size() != 0) begin
        return 0;
      end
    end
    return freed_blocks.size() == expected_frees();
  endfunction

  function automatic int expected_frees();
    int n;
    n = 0;
    for (int q = 0; q < nq; q++) begin
      n += (abandoned[q] ? blk_done_cnt[q] : blocks[q].size()) + freed_before[q];
    end
    return n;
  endfunction

  function automatic bit bursts_left();
    for (int q = 0; q < nq; q++) begin
      if (!abandoned[q] && blk_done_cnt[q] < blocks[q].size()) begin
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic run_until_done(int limit);
    int waited;
    longint quiet_from;
    waited = 0;
    while (!all_done() && waited < limit) begin
      @(posedge clk);
      waited++;
      quiet_from = (last_commit > start_cycle) ? last_commit : start_cycle;
      if (cycle > quiet_from + STALL_CYCLES && bursts_left()) begin
        fail($sformatf("no burst committed since cycle %0d, with blocks left to read", quiet_from));
        break;
      end
    end
    repeat (50) @(posedge clk);
    if (!all_done()) begin
      for (int q = 0; q < nq; q++) begin
        $display(
            "queue %0d: written %0d/%0d done %0d appended %0d/%0d bursts %0d in H %0d abandoned %0d",
            q, written_cnt[q], blocks[q].size(), blk_done_cnt[q], append_cnt[q], pkts[q].size(),
            burst_cnt[q], h_pkt_cells[q].size(), abandoned[q]);
      end
      fail("traffic did not complete");
    end
  endtask

  // every counter back to zero, every cell and block returned
  task automatic final_checks();
    if (r_pool != 0) begin
      fail($sformatf("refill pool holds %0d cells at the end", r_pool));
    end
    for (int q = 0; q < nq; q++) begin
      if (o_q[q] != 0) begin
        fail($sformatf("queue %0d holds %0d cells at the end", q, o_q[q]));
      end
    end
    for (int q = 0; q < nq; q++) begin
      foreach (cls_exp[q][k]) begin
        if (!cls_acc[q].exists(k) || cls_acc[q][k] != cls_exp[q][k]) begin
          fail($sformatf(
               "queue %0d class %0d: %0d cells released, %0d committed",
               q,
               k,
               cls_acc[q].exists(
                   k
               ) ? cls_acc[q][k] : 0,
               cls_exp[q][k]
               ));
        end
      end
      foreach (cls_acc[q][k]) begin
        if (!cls_exp[q].exists(k)) begin
          fail($sformatf("queue %0d class %0d: release of a class never committed", q, k));
        end
      end
    end
    // one class release per class present in a committed burst
    if (cls_events != cls_events_exp) begin
      fail($sformatf(
           "%0d class releases, %0d classes in the committed bursts", cls_events, cls_events_exp));
    end
    if (cell_state.size() != 0) begin
      fail($sformatf("%0d cells never freed", cell_state.size()));
    end
    if (rresp_pulses != rresp_expected) begin
      fail($sformatf("%0d read error pulses, %0d bursts with an error", rresp_pulses, rresp_expected
           ));
    end
    // landing and commit keep up with the DRAM share of 44.5 bytes a cycle
    if (test_name == "rate") begin
      real rate;
      rate = real'(landed_total) / real'(last_commit - first_commit + 1);
      $display("tb_refill: %0d cells committed in %0d cycles, %0.3f a cycle", landed_total,
               last_commit - first_commit + 1, rate);
      if (rate < 44.5 / 64.0) begin
        fail($sformatf("commit rate %0.3f cells a cycle, below 44.5 bytes a cycle", rate));
      end
    end
    if (test_name == "abandon_restart" && restarts == 0) begin
      fail("the abandoned queue did not start again");
    end
    if (wr_err_test && (!wr_err_sent || !abandon_done[abandon_q])) begin
      fail($sformatf("failed write sent %0d, abandon done %0d", wr_err_sent, abandon_done[abandon_q]
           ));
    end
    if (test_name == "loan" && loans == 0) begin
      fail("no reservation was made under the loan");
    end
    if ((test_name == "abandon_mid_flight" || test_name == "header_abandon") && abandon_big == 0) begin
      fail("the abandon released no cells, nothing was in flight");
    end
    if ((test_name == "abandon_mid_flight" || test_name == "header_abandon"
        || test_name == "abandon_restart") && seg_drops_checked == 0) begin
      fail("no count of lost packets was checked");
    end
  endtask

  // blocks of queue q's segment with all four bursts read
  function automatic int blocks_read(int q);
    int n;
    n = 0;
    for (int k = 0; k < blocks[q].size(); k++) begin
      bit all;
      all = 1;
      for (int j = 0; j < 4; j++) begin
        if (!burst_read.exists(longint'(blocks[q][k]) * 4 + j)) begin
          all = 0;
        end
      end
      n += int'(all);
    end
    return n;
  endfunction

  function automatic void segment_served(int q, longint started_after);
    if (blocks_read(q) != blocks[q].size() || blk_done_cnt[q] != blocks[q].size()) begin
      fail($sformatf(
           "queue %0d: %0d of %0d blocks of the segment started after cycle %0d read and %0d committed; its first block was reported written in cycle %0d and %0d while the abandon of queue %0d was pending (that abandon ended in cycle %0d)",
           q,
           blocks_read(
               q
           ),
           blocks[q].size(),
           started_after,
           blk_done_cnt[q],
           first_written_at[q],
           written_in_lock[q],
           queue_b,
           b_end_at
           ));
    end
  endfunction

  // the scenarios must have reached their point, and the segments after it must be served
  function automatic void scenario_checks();
    if (restart_early) begin
      if (a_start_at < 0 || a_end_at < a_start_at) begin
        fail($sformatf(
             "start of queue %0d in cycle %0d was not sent while its abandon was queued (ended in cycle %0d)",
             queue_a,
             a_start_at,
             a_end_at
             ));
      end
      if (written_in_lock[queue_a] == 0) begin
        fail($sformatf(
             "no block of queue %0d was reported written while the abandon of queue %0d was pending",
             queue_a,
             queue_b
             ));
      end
      segment_served(queue_a, a_start_at);
      if (start_behind) begin
        if (c_start_at < 0 || written_in_lock[queue_c] == 0) begin
          fail($sformatf(
               "start of queue %0d in cycle %0d, %0d of its blocks reported written while the abandon of queue %0d was pending",
               queue_c,
               c_start_at,
               written_in_lock[queue_c],
               queue_b
               ));
        end
        segment_served(queue_c, c_start_at);
      end
      $display(
          "tb_refill: queue %0d abandoned in cycle %0d, started in cycle %0d, abandon ended in cycle %0d, %0d blocks written while queue %0d's abandon held until cycle %0d",
          queue_a, a_abandon_at, a_start_at, a_end_at, written_in_lock[queue_a], queue_b, b_end_at);
    end
    if (start_twice && (a_first_start_at < 0 || a_first_start_at >= a_start_at)) begin
      fail($sformatf(
           "queue %0d: first start in cycle %0d, second in cycle %0d",
           queue_a,
           a_first_start_at,
           a_start_at
           ));
    end
    if (pair_state != PAIR_OFF) begin
      if (pair_state != PAIR_DONE || pair_fail_at[0] < 0 || pair_fail_at[1] != pair_fail_at[0] + 1)
          begin
        fail($sformatf(
             "second header reads of blocks %0d and %0d failed in cycles %0d and %0d, not in consecutive cycles",
             pair_blk[0],
             pair_blk[1],
             pair_fail_at[0],
             pair_fail_at[1]
             ));
      end
      if (a_end_at < 0 || restarts == 0) begin
        fail($sformatf("queue %0d did not start again after its abandon", queue_a));
      end else begin
        segment_served(queue_a, a_end_at);
      end
      $display(
          "tb_refill: headers of blocks %0d and %0d failed twice, the second time in cycles %0d and %0d, abandon of queue %0d ended in cycle %0d",
          pair_blk[0], pair_blk[1], pair_fail_at[0], pair_fail_at[1], queue_a, a_end_at);
    end
    if (reread_test) begin
      if (reread_fail_at < 0 || !reread_pend_at_fail || a_abandon_at < 0
          || reread_fail_at <= a_abandon_at) begin
        fail($sformatf(
             "second header read of block %0d failed in cycle %0d, not while the abandon of queue %0d from cycle %0d was queued",
             reread_blk,
             reread_fail_at,
             queue_a,
             a_abandon_at
             ));
      end
      if (a_end_at < 0 || restarts == 0) begin
        fail($sformatf("queue %0d did not start again after its abandon", queue_a));
      end else begin
        segment_served(queue_a, a_end_at);
      end
      $display(
          "tb_refill: header of block %0d failed twice, abandon of queue %0d in cycle %0d (failed write in cycle %0d), second failure in cycle %0d, %0d abandon requests after the abandon, abandon ended in cycle %0d",
          reread_blk, queue_a, a_abandon_at, a_wr_err_at, reread_fail_at, late_requests, a_end_at);
    end
  endfunction

  task automatic reset_dut(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    reset_models();
    for (int q = 0; q < NQ_MAX; q++) begin
      abandon_done[q]  = 0;
      withdraw_from[q] = -1;
    end
    abandon_pending.delete();
    rst_n <= 1'b1;
    start_cycle = cycle + 1100;
  endtask

  function automatic void defaults();
    nq = 4;
    pkts_per_q = 40;
    cells_min = 1;
    cells_max = 20;
    short_blocks = 0;
    lat_min = 10;
    lat_max = 40;
    ready_pct = 80;
    launch_pct = 30;
    refuse_pct = 0;
    target = 400;
    target_step = 8;
    data_err_pct = 0;
    withdrawn_min = 0;
    hdr_err_blocks = 0;
    hdr_err_times = 0;
    abandon_at = -1;
    abandon_on_wait = 0;
    wr_err_test = 0;
    wr_err_sent = 0;
    wr_err_at = -1;
    start_cycle = 1 << 30;
    abandon_q = 0;
    beat_pct = 75;
    classes = 48;
    grant_pct = 70;
    pool_size = 17'd4000;
    restart_early = 0;
    start_behind = 0;
    reread_test = 0;
    reread_wr_err = 0;
    ahead_stale = 0;
    written_gap_max = 40;
    queue_a = 0;
    queue_b = 1;
    queue_c = 2;
    queue_restart = -1;
    scn_state = SCN_OFF;
    scn_after_b = SCN_RUN;
    scn_at = 0;
    rfe_hold_until = 0;
    spare_built = 0;
    a_abandon_at = -1;
    a_wr_err_at = -1;
    a_start_at = -1;
    a_end_at = -1;
    b_end_at = -1;
    c_start_at = -1;
    reread_blk = -1;
    reread_reads = 0;
    reread_id = -1;
    reread_fail_at = -1;
    reread_pend_at_fail = 0;
    late_requests = 0;
    start_twice = 0;
    a_first_start_at = -1;
    pair_state = PAIR_OFF;
    pair_at = 0;
    last_beat_at = 0;
    for (int i = 0; i < 2; i++) begin
      pair_blk[i] = -1;
      pair_reads[i] = 0;
      pair_id[i] = -1;
      pair_fail_at[i] = -1;
    end
    for (int q = 0; q < NQ_MAX; q++) begin
      written_in_lock[q]  = 0;
      first_written_at[q] = -1;
      requests_in_seg[q]  = 0;
    end
  endfunction

  initial begin
    errors = 0;
    cycle = 0;
    grants = 0;
    used_grants = 0;
    appended = 0;
    loans = 0;
    abandon_big = 0;
    seg_drops_checked = 0;
    restart = 0;
    restarts = 0;
    landed_total = 0;
    first_commit = 0;
    last_commit = 0;
    rst_n = 1'b0;
    glb_cfg = '0;
    glb_cfg.dram_base = DRAM_BASE;
    seg_start_valid = 1'b0;
    blk_written_valid = 1'b0;
    abandon_valid = 1'b0;
    wr_err_valid = 1'b0;
    grant_valid = 1'b0;
    hcnt_valid = 1'b0;
    evt_deq_valid = 1'b0;
    r_valid = 1'b0;
    ar_drop_valid = 1'b0;
    rsv_resp_valid = 1'b0;
    rff_next_valid = 1'b0;
    defaults();
    debug = $test$plusargs("DEBUG");
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "basic";
    end
    case (test_name)
      "basic": begin
        nq = 2;
        pkts_per_q = 30;
        lat_min = 4;
        lat_max = 8;
      end
      "ooo_random": begin
        classes = 3;
        nq = 8;
        pkts_per_q = 40;
        cells_max = 40;
        lat_min = 1;
        lat_max = 120;
        ready_pct = 60;
        refuse_pct = 10;
        target = 200;
      end
      "short_blocks": begin
        short_blocks = 1;
        target = 60;
        cells_max = 60;
        nq = 4;
      end
      "header_error": begin
        nq = 4;
        hdr_err_blocks = 3;
        hdr_err_times = 1;
      end
      "header_abandon": begin
        nq = 4;
        hdr_err_blocks = 1;
        hdr_err_times = 2;
        cells_max = 60;
      end
      "data_error": begin
        data_err_pct = 4;
        nq = 4;
      end
      "loan": begin
        nq = 6;
        pkts_per_q = 6;
        cells_min = 120;
        cells_max = 144;
        pool_size = 17'd288;
        launch_pct = 20;
        lat_min = 20;
        lat_max = 200;
        target = 2000;
      end
      "abandon_mid_flight": begin
        nq = 4;
        cells_max = 80;
        abandon_at = 2600;
        abandon_q = 1;
        lat_min = 30;
        lat_max = 150;
      end
      "write_error": begin
        nq = 4;
        cells_max = 80;
        abandon_q = 1;
        lat_min = 30;
        lat_max = 150;
        ready_pct = 30;
        wr_err_test = 1;
        wr_err_at = 2600;
        withdrawn_min = 1;
      end
      "abandon_withdraw": begin
        nq = 4;
        cells_max = 80;
        abandon_at = 2600;
        abandon_q = 1;
        lat_min = 30;
        lat_max = 150;
        ready_pct = 30;
        abandon_on_wait = 1;
        withdrawn_min = 1;
      end
      "abandon_restart": begin
        nq = 4;
        cells_max = 80;
        abandon_at = 2600;
        abandon_q = 2;
        lat_min = 30;
        lat_max = 150;
        restart = 1;
      end
      "reset_mid": begin
        nq = 4;
      end
      "reset_repeat": begin
        nq = 4;
        pkts_per_q = 60;
        lat_min = 4;
        lat_max = 60;
      end
      "rate": begin
        nq = 4;
        pkts_per_q = 150;
        cells_max = 20;
        lat_min = 20;
        lat_max = 40;
        ready_pct = 100;
        beat_pct = 100;
        grant_pct = 100;
        launch_pct = 100;
        target = 2000;
      end
      // more queues than read tags, each stopping after one burst until launches drain H
      "many_queues": begin
        nq = 80;
        pkts_per_q = 24;
        target = 2;
        target_step = 0;
        lat_min = 100;
        lat_max = 400;
      end
      // more queues than read tags with up to 16 bursts each, and headers read twice
      "many_queues_deep": begin
        nq = 70;
        pkts_per_q = 30;
        target = 200;
        target_step = 0;
        lat_min = 100;
        lat_max = 400;
        hdr_err_blocks = 8;
        hdr_err_times = 1;
      end
      // queue 0 granted around commits between two configurations, every reservation refused
      // so that H, R and the queue's state stay as they are
      "commit_mix": begin
        nq = 1;
        grant_pct = 0;
        launch_pct = 0;
        refuse_pct = 100;
      end
      // A's next segment starts while A's abandon is queued, and its blocks are written while
      // B's abandon holds the lock; start_behind_start adds a start of C behind A's
      "start_behind_abandon", "start_behind_start", "start_replaced": begin
        nq = 4;
        cells_max = 60;
        lat_min = 30;
        lat_max = 150;
        ahead_stale = 1;
        written_gap_max = 120;
        restart_early = 1;
        start_behind = (test_name == "start_behind_start");
        start_twice = (test_name == "start_replaced");
        scn_after_b = SCN_START_A;
      end
      // two headers of A fail twice, the second failures on consecutive beats; one abandon
      // request is expected, then A's next segment
      "reread_two_tags": begin
        nq = 4;
        cells_max = 60;
        lat_min = 30;
        lat_max = 150;
        hdr_err_times = 2;
        pair_state = PAIR_ARMED;
        queue_restart = queue_a;
      end
      // the second read of a failing header of A returns after A's abandon, with B's abandon
      // ahead of it; +WR_ERR sends a failed write of A before the abandon
      "reread_after_abandon": begin
        nq = 4;
        cells_max = 60;
        lat_min = 30;
        lat_max = 150;
        ahead_stale = 1;
        written_gap_max = 120;
        reread_test = 1;
        reread_wr_err = $test$plusargs("WR_ERR");
        scn_after_b = reread_wr_err ? SCN_WR_ERR_A : SCN_ABANDON_A;
        queue_restart = queue_a;
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase
    void'($value$plusargs("READY=%d", ready_pct));
    for (int q = 0; q < NQ_MAX; q++) begin
      q_pkts[q] = pkts_per_q;
    end
    // A and B still spill when they are abandoned, C has drained before its next start
    if (restart_early || reread_test) begin
      q_pkts[queue_a] = 150;
      q_pkts[queue_b] = 150;
    end
    if (start_behind) begin
      q_pkts[queue_c] = 6;
    end
    $display("tb_refill: test %s", test_name);
    reset_models();
    build_all();
    if (test_name == "commit_mix") begin
      mix_build();
      r_pool = MIX_USED;
      pool_size = cell_cnt_t'(mix_pool[mix_first]);
    end
    for (int q = 0; q < NQ_MAX; q++) begin
      abandon_done[q]  = 0;
      withdraw_from[q] = -1;
    end
    if (reread_test) begin
      reread_blk = blocks[queue_a][$urandom_range(5, 2)];
      hdr_fail_left[reread_blk] = 2;
      q_pkts[queue_a] = pkts_per_q;
    end
    if (pair_state == PAIR_ARMED) begin
      pair_blk[0] = blocks[queue_a][$urandom_range(5, 2)];
      pair_blk[1] = blocks[queue_a][blk_of[pair_blk[0]].index+1];
      hdr_fail_left[pair_blk[0]] = 2;
      hdr_fail_left[pair_blk[1]] = 2;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    start_cycle = cycle + 1100;
    if (restart_early) begin
      scn_state = SCN_WAIT;
      scn_at = start_cycle + $urandom_range(2000, 1000);
    end
    if (test_name == "reset_mid") begin
      repeat (2500) @(posedge clk);
      reset_dut(3);
      build_all();
    end
    if (test_name == "reset_repeat") begin
      for (int k = 0; k < 6; k++) begin
        repeat ($urandom_range(4000, 1200)) @(posedge clk);
        reset_dut($urandom_range(4, 1));
        build_all();
      end
    end
    if (test_name == "commit_mix") begin
      mix_finish();
    end else begin
      run_until_done(400000);
      final_checks();
      scenario_checks();
    end
    if (withdrawn < withdrawn_min) begin
      fail($sformatf("%0d reads withdrawn, at least %0d expected", withdrawn, withdrawn_min));
    end
    $display(
        "tb_refill: %0d packets appended, %0d grants, %0d used, %0d loan reservations, %0d read error pulses, %0d reads withdrawn, %0d free and %0d append cycles waited",
        appended, grants, used_grants, loans, rresp_pulses, withdrawn, rff_waits, rfa_waits);
    if (errors != 0) begin
      $error("tb_refill: %0d errors", errors);
      $fatal(1, "tb_refill: FAIL");
    end
    $display("tb_refill: PASS %s at cycle %0d", test_name, cycle);
    $finish;
  end

endmodule
