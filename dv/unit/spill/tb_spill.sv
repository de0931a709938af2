module tb_spill;

  import sht_pkg::*;
  import sht_cellbuf_pkg::cell_link_t;
  import sht_spill_pkg::GROUP_BITS;

  localparam int unsigned MAX_BLOCKS = 512;
  localparam int unsigned BURST_SLOTS = DRAM_BURST_BEATS;
  // an abandon keeps reading cells and returning blocks after its queue is normal again
  localparam int unsigned QUIET_CYCLES = 200;

  logic clk;
  logic rst_n;

  // design ports
  glb_cfg_t glb_cfg;
  logic commit;
  logic qcfg_rd_valid;
  qid_t qcfg_rd_qid;
  qcfg_t qcfg;
  logic occ_rd_valid;
  qid_t occ_rd_qid;
  logic occ_rd_ready;
  logic occ_resp_valid;
  cell_cnt_t occ_onchip;
  cell_cnt_t occ_dram;
  logic mig_evt_valid;
  mig_evt_t mig_evt;
  logic mig_cmd_valid;
  logic mig_cmd_ready;
  mig_cmd_t mig_cmd;
  logic sp_req_valid;
  logic sp_req_ready;
  sp_req_t sp_req;
  logic sp_stop;
  logic sp_ack_valid;
  sp_ack_t sp_ack;
  logic sp_resp_valid;
  sp_resp_t sp_resp;
  logic spr_valid;
  logic spr_ready;
  cell_id_t spr_cell;
  logic spd_valid;
  logic [CELL_DATA_W-1:0] spd_data;
  cell_link_t spd_meta;
  logic alloc_req;
  logic alloc_done;
  logic alloc_ok;
  dram_blk_t alloc_blk;
  logic free_valid;
  logic free_ready;
  dram_blk_t free_blk;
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
  logic wr_err_valid;
  qid_t wr_err_qid;
  logic [NUM_QUEUES-1:0] sp_work;
  logic [NUM_QUEUES-1:0] sp_pend;
  logic [NUM_QUEUES-1:0] abandon_pend;
  int unsigned abandon_left[int];
  logic sp_grant_valid;
  qid_t sp_grant_qid;
  logic sp_result_valid;
  logic sp_result_used;
  logic aw_valid;
  logic aw_ready;
  logic [AXI_ID_W-1:0] aw_id;
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic w_valid;
  logic w_ready;
  logic [AXI_DATA_W-1:0] w_data;
  logic w_last;
  logic b_valid;
  logic [AXI_ID_W-1:0] b_id;
  logic [1:0] b_resp;
  logic bresp_err;
  logic [7:0] lost_blocks;
  logic dram_lost;
  cell_cnt_t abandon_pkts;
  logic rel_valid;
  logic rel_ready;
  spill_rel_t rel;

  sht_spill u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_glb_cfg          (glb_cfg),
      .o_qcfg_rd_valid    (qcfg_rd_valid),
      .o_qcfg_rd_qid      (qcfg_rd_qid),
      .i_qcfg             (qcfg),
      .o_occ_rd_valid     (occ_rd_valid),
      .o_occ_rd_qid       (occ_rd_qid),
      .i_occ_rd_ready     (occ_rd_ready),
      .i_occ_resp_valid   (occ_resp_valid),
      .i_occ_onchip       (occ_onchip),
      .i_occ_dram         (occ_dram),
      .i_mig_evt_valid    (mig_evt_valid),
      .i_mig_evt          (mig_evt),
      .o_mig_cmd_valid    (mig_cmd_valid),
      .i_mig_cmd_ready    (mig_cmd_ready),
      .o_mig_cmd          (mig_cmd),
      .o_sp_req_valid     (sp_req_valid),
      .i_sp_req_ready     (sp_req_ready),
      .o_sp_req           (sp_req),
      .o_sp_stop          (sp_stop),
      .i_sp_ack_valid     (sp_ack_valid),
      .i_sp_ack           (sp_ack),
      .i_sp_resp_valid    (sp_resp_valid),
      .i_sp_resp          (sp_resp),
      .o_spr_valid        (spr_valid),
      .i_spr_ready        (spr_ready),
      .o_spr_cell         (spr_cell),
      .i_spd_valid        (spd_valid),
      .i_spd_data         (spd_data),
      .i_spd_meta         (spd_meta),
      .o_alloc_req        (alloc_req),
      .i_alloc_done       (alloc_done),
      .i_alloc_ok         (alloc_ok),
      .i_alloc_blk        (alloc_blk),
      .o_free_valid       (free_valid),
      .i_free_ready       (free_ready),
      .o_free_blk         (free_blk),
      .o_seg_start_valid  (seg_start_valid),
      .o_seg_start        (seg_start),
      .o_blk_written_valid(blk_written_valid),
      .o_blk_written_qid  (blk_written_qid),
      .i_blk_done_valid   (blk_done_valid),
      .i_blk_done_qid     (blk_done_qid),
      .i_abandon_req_valid(abandon_req_valid),
      .i_abandon_req_qid  (abandon_req_qid),
      .o_abandon_valid    (abandon_valid),
      .o_abandon_qid      (abandon_qid),
      .o_abandon_pkts     (abandon_pkts),
      .i_abandon_pend     (abandon_pend),
      .o_wr_err_valid     (wr_err_valid),
      .o_wr_err_qid       (wr_err_qid),
      .o_sp_work          (sp_work),
      .o_sp_pend          (sp_pend),
      .i_sp_grant_valid   (sp_grant_valid),
      .i_sp_grant_qid     (sp_grant_qid),
      .o_sp_result_valid  (sp_result_valid),
      .o_sp_result_used   (sp_result_used),
      .o_aw_valid         (aw_valid),
      .i_aw_ready         (aw_ready),
      .o_aw_id            (aw_id),
      .o_aw_addr          (aw_addr),
      .o_w_valid          (w_valid),
      .i_w_ready          (w_ready),
      .o_w_data           (w_data),
      .o_w_last           (w_last),
      .i_b_valid          (b_valid),
      .i_b_id             (b_id),
      .i_b_resp           (b_resp),
      .o_bresp_err        (bresp_err),
      .o_lost_blocks      (lost_blocks),
      .o_dram_lost        (dram_lost),
      .o_rel_valid        (rel_valid),
      .i_rel_ready        (rel_ready),
      .o_rel              (rel)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // test knobs
  string test_name;
  int unsigned seed;
  int errors;
  longint cycle;
  int unsigned num_queues;
  qid_t queues[$];
  int unsigned p_arrive;
  int unsigned p_ready;
  int unsigned p_sp_ready;
  int unsigned p_lossless;
  int unsigned p_bresp_err;
  int unsigned p_respill;
  int unsigned p_abandon_req;
  bit abort_at_held;
  bit at_block_end;
  int unsigned pool_blocks;
  int unsigned max_live_cells;
  int unsigned traffic_cycles;
  int unsigned commit_lossless;
  int unsigned b_latency;
  int unsigned p_grant;
  bit small_packets;
  int unsigned fixed_cells;
  int fixed_last_bytes;
  bit keep_spilling;
  bit drain;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $fatal(1, "FAIL test %s stopped after %0d errors", test_name, errors);
    end
  endtask

  // packets and cells
  typedef struct {
    qid_t q;
    int unsigned cells;
    cell_id_t cid[$];
    bit lossless;
    iclass_t iclass;
    bit mark;
    bit err;
    bit charge_min;
    pool_t pool;
    logic [5:0] last_bytes;
    int unsigned read_n;
    bit popped;
    bit lost;
  } pkt_t;

  pkt_t pkts[int];
  int unsigned next_pkt;
  logic [CELL_DATA_W-1:0] cell_data[cell_id_t];
  int cell_owner[cell_id_t];
  cell_id_t cell_free[$];
  int unsigned live_cells;

  // admitted cells: they leave the model, stay in it, or are lost with a segment
  longint cells_admitted;
  longint cells_left;
  longint cells_lost;
  int unsigned packets_lost;

  function automatic desc_t desc_of(int id);
    desc_t d;
    d = '0;
    d.head.c0 = pkts[id].cid[0];
    d.head.two = pkts[id].cells > 1;
    d.head.c1 = d.head.two ? pkts[id].cid[1] : cell_id_t'($urandom);
    d.cells = pkt_cells_t'(pkts[id].cells);
    d.bytes = pkt_bytes_t'(64 * (pkts[id].cells - 1) +
                           (pkts[id].last_bytes == 0 ? 64 : pkts[id].last_bytes));
    d.iclass = pkts[id].iclass;
    d.lossless = pkts[id].lossless;
    d.mark = pkts[id].mark;
    d.err = pkts[id].err;
    d.charge = pkts[id].charge_min ? CHG_MIN : CHG_POOL;
    d.pool = pkts[id].pool;
    return d;
  endfunction

  function automatic int new_packet(qid_t q);
    pkt_t p;
    int id;
    int unsigned n;
    if (fixed_cells != 0) begin
      n = fixed_cells;
    end else if (small_packets || chance(60)) begin
      n = $urandom_range(8, 1);
    end else if (chance(50)) begin
      n = $urandom_range(40, 9);
    end else begin
      n = $urandom_range(MAX_PKT_CELLS, 41);
    end
    if (fixed_cells == 0 && chance(5)) n = MAX_PKT_CELLS;
    if (fixed_cells == 0 && chance(5)) n = 31;
    if (cell_free.size() < n || live_cells + n > max_live_cells) return -1;
    id = next_pkt++;
    p.q = q;
    p.cells = n;
    p.lossless = chance(p_lossless);
    p.iclass = iclass_t'({3'($urandom_range(NUM_PORTS - 1, 0)), 3'($urandom)});
    p.mark = 1'($urandom);
    p.err = 1'($urandom);
    p.charge_min = chance(30);
    p.pool = pool_t'($urandom);
    p.last_bytes = (fixed_last_bytes >= 0) ? 6'(fixed_last_bytes) : 6'($urandom);
    p.read_n = 0;
    p.popped = 0;
    p.lost = 0;
    for (int i = 0; i < n; i++) begin
      cell_id_t c;
      c = cell_free.pop_front();
      p.cid.push_back(c);
      cell_data[c]  = {16{$urandom}};
      cell_owner[c] = id;
    end
    live_cells += n;
    cells_admitted += n;
    pkts[id] = p;
    return id;
  endfunction

  function automatic void retire_packet(int id);
    foreach (pkts[id].cid[i]) begin
      cell_owner.delete(pkts[id].cid[i]);
      cell_data.delete(pkts[id].cid[i]);
      cell_free.push_back(pkts[id].cid[i]);
    end
    live_cells -= pkts[id].cells;
    cells_left += pkts[id].cells;
    pkts.delete(id);
  endfunction

  // queue manager model
  mig_state_e qstate[NUM_QUEUES];
  int tq[NUM_QUEUES][$];
  int s_expect[NUM_QUEUES][$];
  // pops and appends since the last abandon of the queue, through segment starts and splices
  int unsigned popped_since_abandon[NUM_QUEUES];
  int unsigned appended_since_abandon[NUM_QUEUES];
  mig_evt_t evt_fifo[$];
  int unsigned sp_gap;
  sp_ack_t ack_pipe[$];
  longint ack_due[$];
  sp_resp_t sp_pipe[$];
  longint sp_due[$];
  // a request waiting for ready, and the state of its queue when it was raised
  bit req_waiting;
  sp_req_t req_seen;
  int unsigned held_aborts;
  int unsigned refused_room;
  int unsigned refused_empty;
  int unsigned refused_stop;
  int unsigned closes;
  int unsigned splices;
  int unsigned refusals;
  int unsigned abandons;
  int unsigned pops;
  longint pop_cells;
  longint pop_cells_mark;
  int unsigned lossless_blocked;
  longint dut_active_at;

  function automatic bit lossless_now(int id);
    iclass_t k;
    k = pkts[id].iclass;
    return pkts[id].lossless || glb_cfg.lossless[k[5:3]][k[2:0]];
  endfunction

  function automatic void push_evt(mig_evt_e kind, qid_t q, int id);
    mig_evt_t e;
    e.kind = kind;
    e.qid = q;
    e.cells = (id >= 0) ? pkt_cells_t'(pkts[id].cells) : '0;
    e.lossless = (id >= 0) ? pkts[id].lossless : 1'b0;
    evt_fifo.push_back(e);
  endfunction

  // block pool, dram and refill model
  typedef enum {
    B_FREE,
    B_ALLOC
  } blk_state_e;

  blk_state_e blk_state[MAX_BLOCKS];
  bit blk_aw_seen[MAX_BLOCKS];
  int unsigned blk_next_burst[MAX_BLOCKS];
  int unsigned blk_b_ok[MAX_BLOCKS];
  int unsigned blk_b_all[MAX_BLOCKS];
  qid_t blk_queue[MAX_BLOCKS];
  longint blk_alloc_at[MAX_BLOCKS];
  logic [AXI_DATA_W-1:0] dram[MAX_BLOCKS][DRAM_BLOCK_SLOTS];
  dram_blk_t pool[$];
  int unsigned alloc_wait;
  bit alloc_busy;
  int unsigned allocated;
  int unsigned freed_by_dut;
  int unsigned freed_by_refill;
  int unsigned lost_total;
  int unsigned alloc_fails;

  int seg_blocks[NUM_QUEUES][$];
  bit seg_live[NUM_QUEUES];
  // refill presents no read of a segment after the cycle of its failing write response
  bit seg_failed[NUM_QUEUES];
  longint seg_failed_at[NUM_QUEUES];
  longint aw_shown_at;
  bit seg_chain_end[NUM_QUEUES];
  int unsigned seg_written[NUM_QUEUES];
  int rf_pending[NUM_QUEUES][$];
  longint rf_due[NUM_QUEUES][$];
  int rf_partial[NUM_QUEUES];
  int unsigned rf_partial_n[NUM_QUEUES];
  int unsigned blocks_done;
  int unsigned short_blocks;
  int unsigned full_blocks;
  int unsigned ahead_invalid;
  int unsigned delivered;
  int unsigned tail_first;

  // axi slave
  typedef struct {
    int unsigned id;
    int blk;
    int unsigned burst;
    int unsigned beats;
  } aw_t;

  aw_t aw_fifo[$];
  bit id_busy[MAX_WRITE_BURSTS];
  int id_blk[MAX_WRITE_BURSTS];
  int unsigned b_ids[$];
  longint b_due[$];
  int unsigned bresp_injected;
  int unsigned bresp_seen;
  // queues of the failing responses of the last two cycles, and queues told to refill
  // whose abandon has not been reported yet
  int b_fail_q[2];
  bit wr_err_open[NUM_QUEUES];
  int unsigned wr_err_seen;
  // Turns taken between a failed write told to refill and the abandon of its queue. The
  // abandon goes ahead of a kept grant once it is picked, a few cycles after the failure, so
  // a couple of turns pass, and one more for each abandon of another queue taken first.
  localparam int unsigned WR_ERR_TURNS = 4;
  int unsigned wr_err_turns[NUM_QUEUES];
  int unsigned wr_err_others[NUM_QUEUES];
  longint wr_err_at[NUM_QUEUES];
  int unsigned wr_err_turns_max;
  longint wr_err_wait_max;
  int unsigned max_outstanding;
  logic [AXI_ADDR_W-1:0] dram_base;

  // occupancy and configuration
  cell_cnt_t occ_o[NUM_QUEUES];
  cell_cnt_t occ_dq[NUM_QUEUES];
  logic q_spill_en[NUM_QUEUES];
  logic [15:0] q_spill_exit[NUM_QUEUES];
  qid_t occ_pipe[$];
  longint occ_pipe_due[$];
  longint closed_at[NUM_QUEUES];
  // stop is set only while the queue is leaving SPILLING or its segment is abandoned
  localparam longint STOP_BOUND = 3000;
  longint stopped_at[NUM_QUEUES];
  bit exit_wanted[NUM_QUEUES];
  longint exit_wanted_at[NUM_QUEUES];
  longint exit_cleared_at[NUM_QUEUES];

  // arbiter
  bit grant_wait;
  qid_t grant_q;
  bit grant_expect_used;

  // Used grants not yet answered by a turn or an abandon of their queue, oldest first. A pop
  // raised for a queue granted later overtakes them and fails the run.
  qid_t owed_grants[$];
  // a used grant whose turn has not started shows no spill work from two cycles after it
  bit quiet_wait;
  qid_t quiet_q;
  longint quiet_from;
  longint quiet_cycles;
  // grants placed in a cycle in which the idle engine takes an abandon, and grants placed
  // while an abandon waits for the pick to reach it
  int unsigned meetings;
  int unsigned early_grants;
  bit early_chosen;
  bit early_mode;
  // queues with an abandon request sent for their segment
  bit abandon_req_open[NUM_QUEUES];

  // cells read and not yet released to admission, by charge
  int unsigned owed_cells;
  int unsigned owed_min;
  int unsigned owed_pool[NUM_POOLS];
  int owed_q;
  int unsigned blocks_started_all;
  int unsigned rel_count;
  int unsigned rel_waits;
  int unsigned rel_hold;
  bit rel_waiting;
  spill_rel_t rel_seen;
  longint rel_cells;

  // spill reads
  cell_id_t rd_cell_q[$];
  longint rd_due_q[$];
  longint rd_last_due;

  function automatic qid_t pick_queue();
    return queues[$urandom_range(queues.size()-1, 0)];
  endfunction

  // A turn or an abandon of queue q answers its oldest used grant. A turn of a queue whose
  // grant came after that of another queue still owed is out of order.
  task automatic grant_served(qid_t q, bit turn);
    foreach (owed_grants[i]) begin
      if (owed_grants[i] == q) begin
        if (turn && i != 0) begin
          fail($sformatf(
               "turn of queue %0d before any turn of queue %0d, granted first", q, owed_grants[0]));
        end
        owed_grants.delete(i);
        return;
      end
    end
  endtask

  // The start of a turn is not seen at the ports, so it is read from the turn engine.
  function automatic bit turn_started(qid_t q);
    return (u_dut.u_turn.state_r != 4'd0) && (u_dut.u_turn.qid_r == q)
        && !u_dut.u_turn.abandon_job_r;
  endfunction

  bit load_seen;
  function automatic bit turn_start();
    bit load;
    load = (u_dut.u_turn.state_r == 4'd1) && !u_dut.u_turn.abandon_job_r;
    turn_start = load && !load_seen;
    load_seen = load;
  endfunction

  // Stimulus timing only: the abandon pick shows a queue in the next cycle.
  function automatic bit pick_due();
    logic [GROUP_BITS-1:0] slice;
    logic [4:0] first;
    bit ok;
    ok = !(!u_dut.u_abandon_pick.hit && u_dut.u_abandon_pick.slice_ok_r)
        && !(u_dut.abandon_pick_take && (u_dut.u_abandon_pick.bit_index == 5'(GROUP_BITS - 1)));
    first = u_dut.abandon_pick_take ? u_dut.u_abandon_pick.bit_index + 1'b1
        : u_dut.u_abandon_pick.first_r;
    slice = u_dut.abandon_cand[u_dut.u_abandon_pick.group_r*GROUP_BITS+:GROUP_BITS];
    return ok && ((slice >> first) != '0);
  endfunction

  function automatic bit engine_idle();
    return (u_dut.u_turn.state_r == 4'd0) && !u_dut.u_turn.pend_valid_r
        && !u_dut.abandon_pick_valid && !sp_grant_valid;
  endfunction

  // arrivals routed by the queue manager
  task automatic arrive();
    qid_t q;
    int   id;
    q  = pick_queue();
    id = new_packet(q);
    if (id < 0) return;
    case (qstate[q])
      MIG_NORMAL: begin
        if (!drain && !pkts[id].lossless && (pool.size() >= BLK_AHEAD) && (keep_spilling || chance(
                30
            ))) begin
          qstate[q] = MIG_SPILLING;
          tq[q].push_back(id);
          push_evt(MEV_START, q, id);
        end else begin
          retire_packet(id);
        end
      end
      MIG_SPILLING: begin
        tq[q].push_back(id);
        push_evt(MEV_T_APPEND, q, id);
      end
      default: begin
        tq[q].push_back(id);
        if (!drain && !pkts[id].lossless && (pool.size() >= BLK_AHEAD) && chance(p_respill)) begin
          qstate[q] = MIG_SPILLING;
          push_evt(MEV_RESPILL, q, id);
        end else begin
          push_evt(MEV_T_APPEND, q, id);
        end
      end
    endcase
  endtask

  // T spliced after H, its packets leave the model
  task automatic splice(qid_t q);
    while (tq[q].size() != 0) begin
      retire_packet(tq[q].pop_front());
    end
    qstate[q] = MIG_NORMAL;
  endtask

  function automatic int unsigned q_writes_outstanding(qid_t q);
    int unsigned n;
    n = 0;
    for (int i = 0; i < MAX_WRITE_BURSTS; i++) begin
      if (id_busy[i] && blk_queue[id_blk[i]] == q) n++;
    end
    return n;
  endfunction

  // refill: one written block taken apart against the popped packets
  task automatic refill_block(qid_t q, int b);
    logic [AXI_DATA_W-1:0] hdr;
    int unsigned count;
    hdr   = dram[b][0];
    count = hdr[4:0];
    if (count == 0 || count > 31) fail($sformatf("block %0d count %0d", b, count));
    if (hdr[31:26] != 0 || hdr[511:497] != 0) fail($sformatf("block %0d reserved bits set", b));
    if (count == 31) full_blocks++;
    else short_blocks++;
    for (int s = 1; s < DRAM_BLOCK_SLOTS; s++) begin
      logic [14:0] entry;
      entry = hdr[15*s+17+:15];
      if (s > count) begin
        if (entry != 0) fail($sformatf("block %0d entry %0d past count is %h", b, s, entry));
        if (dram[b][s] != 0) fail($sformatf("block %0d slot %0d past count not zero", b, s));
      end else begin
        int id;
        int unsigned idx;
        bit eop;
        if (rf_partial[q] < 0) begin
          if (s_expect[q].size() == 0) begin
            fail($sformatf("queue %0d: block %0d holds a cell of no popped packet", q, b));
            return;
          end
          rf_partial[q]   = s_expect[q][0];
          rf_partial_n[q] = 0;
        end
        id  = rf_partial[q];
        idx = rf_partial_n[q];
        if (s == 1 && idx + 1 == pkts[id].cells && idx != 0) tail_first++;
        eop = (idx + 1 == pkts[id].cells);
        if (dram[b][s] !== cell_data[pkts[id].cid[idx]]) begin
          fail($sformatf(
               "queue %0d block %0d slot %0d: data of packet %0d cell %0d differs", q, b, s, id, idx
               ));
        end
        if (entry[0] !== eop || entry[6:1] !== (eop ? pkts[id].last_bytes : 6'd0)
            || entry[7] !== pkts[id].mark || entry[8] !== pkts[id].err
            || entry[14:9] !== pkts[id].iclass) begin
          fail($sformatf(
               "queue %0d block %0d slot %0d: entry %h for packet %0d cell %0d",
               q,
               b,
               s,
               entry,
               id,
               idx
               ));
        end
        rf_partial_n[q]++;
        if (eop) begin
          void'(s_expect[q].pop_front());
          rf_partial[q] = -1;
          delivered++;
          appended_since_abandon[q]++;
          if (pkts[id].read_n != pkts[id].cells) fail($sformatf("packet %0d delivered unread", id));
          retire_packet(id);
        end
      end
    end
  endtask

  // model check of a splice: S must be empty
  task automatic check_drained(qid_t q);
    if (s_expect[q].size() != 0)
      fail($sformatf("splice of queue %0d with %0d packets in S", q, s_expect[q].size()));
    if (rf_pending[q].size() != 0) fail($sformatf("splice of queue %0d with blocks unread", q));
    if (q_writes_outstanding(q) != 0) fail($sformatf("splice of queue %0d with writes out", q));
    foreach (pkts[id]) begin
      if (pkts[id].q == q && pkts[id].popped && pkts[id].read_n != pkts[id].cells) begin
        fail($sformatf("splice of queue %0d with packet %0d unstaged", q, id));
      end
    end
  endtask

  task automatic end_segment(qid_t q);
    seg_live[q] = 0;
    seg_failed[q] = 0;
    abandon_req_open[q] = 0;
    seg_blocks[q].delete();
    rf_pending[q].delete();
    rf_due[q].delete();
    rf_partial[q] = -1;
  endtask

  // one cycle of every model, sampled on the rising edge
  task automatic step();
    // queue manager commands
    if (mig_cmd_valid && mig_cmd_ready) begin
      qid_t q;
      q = mig_cmd.qid;
      case (mig_cmd.kind)
        MCMD_CLOSE: begin
          if (qstate[q] != MIG_SPILLING)
            fail($sformatf("close of queue %0d in state %0d", q, qstate[q]));
          else begin
            qstate[q] = MIG_CLOSING;
            stopped_at[q] = -1;
            closes++;
            closed_at[q] = cycle;
            push_evt(MEV_CLOSED, q, -1);
          end
        end
        MCMD_SPLICE: begin
          if (qstate[q] == MIG_CLOSING) begin
            check_drained(q);
            splice(q);
            end_segment(q);
            splices++;
            push_evt(MEV_SPLICED, q, -1);
          end else if (qstate[q] == MIG_SPILLING) begin
            refusals++;
            push_evt(MEV_SPLICE_REFUSED, q, -1);
          end else begin
            fail($sformatf("splice of queue %0d while normal", q));
          end
        end
        default: begin
          if (qstate[q] == MIG_NORMAL) fail($sformatf("abandon of normal queue %0d", q));
          if (seg_live[q]) fail($sformatf("abandon command for queue %0d before o_abandon", q));
          splice(q);
          stopped_at[q] = -1;
          abandons++;
          push_evt(MEV_SPLICED, q, -1);
        end
      endcase
    end

    // head of T: pops, each checked as the queue manager checks it, and held until ready
    if (turn_start()) grant_served(u_dut.u_turn.qid_r, 1'b1);
    if (sp_resp_valid) sp_pipe.delete(0);
    if (sp_ack_valid) ack_pipe.delete(0);
    if (req_waiting && (!sp_req_valid || sp_req != req_seen)) begin
      fail($sformatf(
           "pop request of queue %0d withdrawn or changed before it was accepted", req_seen.qid));
    end
    if (sp_req_valid && sp_req_ready) begin
      sp_ack_t a;
      sp_resp_t r;
      qid_t q;
      q = sp_req.qid;
      if (abandon_pend[q]) begin
        fail($sformatf("pop of queue %0d before refill finished its abandon", q));
      end
      a = '0;
      a.qid = q;
      if (sp_stop) begin
        a.stopped = 1'b1;
        refused_stop++;
        if (qstate[q] == MIG_SPILLING && stopped_at[q] < 0) stopped_at[q] = cycle;
        if (req_waiting && (u_dut.u_turn.aborting_r || u_dut.u_turn.i_abort)) held_aborts++;
      end else if (tq[q].size() == 0) begin
        a.empty = 1'b1;
        refused_empty++;
      end else begin
        int id;
        id = tq[q][0];
        a.cells = pkt_cells_t'(pkts[id].cells);
        if (lossless_now(id)) begin
          a.lossless = 1'b1;
          lossless_blocked++;
        end else if (pkts[id].cells > sp_req.room) begin
          refused_room++;
        end else begin
          if (qstate[q] != MIG_SPILLING) fail($sformatf("pop of queue %0d while not spilling", q));
          a.taken = 1'b1;
          void'(tq[q].pop_front());
          pkts[id].popped = 1;
          s_expect[q].push_back(id);
          popped_since_abandon[q]++;
          pops++;
          pop_cells += pkts[id].cells;
          r.qid  = q;
          r.desc = desc_of(id);
          sp_pipe.push_back(r);
          sp_due.push_back(cycle + QM_LAUNCH_LAT);
        end
      end
      ack_pipe.push_back(a);
      ack_due.push_back(cycle + 2);
      sp_gap = 3;
    end
    req_waiting = sp_req_valid && !sp_req_ready;
    req_seen = sp_req;

    // read releases: each carries every cell read since the one before, by charge
    if (rel_waiting && (!rel_valid || rel != rel_seen)) begin
      fail("read release withdrawn or changed before it was taken");
    end
    if (rel_valid && rel_ready) begin
      bit same;
      same = (owed_cells != 0) && (int'(rel.qid) == owed_q)
          && (rel.cells == spill_rel_cnt_t'(owed_cells))
          && (rel.min_cells == spill_rel_cnt_t'(owed_min));
      for (int p = 0; p < NUM_POOLS; p++) begin
        same &= rel.pool_cells[p] == spill_rel_cnt_t'(owed_pool[p]);
      end
      if (!same) begin
        fail($sformatf(
             "read release of queue %0d: %0d cells, %0d min, pools %0d %0d %0d %0d; read: queue %0d %0d cells, %0d min, pools %0d %0d %0d %0d",
             rel.qid,
             rel.cells,
             rel.min_cells,
             rel.pool_cells[0],
             rel.pool_cells[1],
             rel.pool_cells[2],
             rel.pool_cells[3],
             owed_q,
             owed_cells,
             owed_min,
             owed_pool[0],
             owed_pool[1],
             owed_pool[2],
             owed_pool[3]
             ));
      end
      rel_count++;
      rel_cells += rel.cells;
      owed_cells = 0;
      owed_min   = 0;
      foreach (owed_pool[p]) owed_pool[p] = 0;
    end
    if (rel_valid && !rel_ready) rel_waits++;
    rel_waiting = rel_valid && !rel_ready;
    rel_seen = rel;

    // spill reads of the cell buffer
    if (spd_valid) begin
      void'(rd_cell_q.pop_front());
      void'(rd_due_q.pop_front());
    end
    if (spr_valid && spr_ready) begin
      cell_id_t c;
      longint   due;
      c = spr_cell;
      if (!cell_owner.exists(c)) begin
        fail($sformatf("spill read of cell %h that is not held", c));
      end else begin
        int id;
        id = cell_owner[c];
        if (!pkts[id].popped)
          fail($sformatf("spill read of cell %h of unpopped packet %0d", c, id));
        else if (pkts[id].cid[pkts[id].read_n] != c) begin
          fail($sformatf(
               "spill read of cell %h, packet %0d expects cell %0d", c, id, pkts[id].read_n));
        end
        pkts[id].read_n++;
        if (owed_cells != 0 && owed_q != int'(pkts[id].q)) begin
          fail($sformatf(
               "queue %0d read with %0d cells of queue %0d not yet released",
               pkts[id].q,
               owed_cells,
               owed_q
               ));
        end
        owed_q = int'(pkts[id].q);
        owed_cells++;
        if (pkts[id].charge_min) owed_min++;
        else owed_pool[pkts[id].pool]++;
      end
      due = cycle + 3 + $urandom_range(2, 0);
      if (due <= rd_last_due) due = rd_last_due + 1;
      rd_last_due = due;
      rd_cell_q.push_back(c);
      rd_due_q.push_back(due);
    end

    // block allocation
    if (alloc_done) alloc_busy = 0;
    if (alloc_req) begin
      if (alloc_busy) fail("second allocation outstanding");
      alloc_busy = 1;
      alloc_wait = $urandom_range(3, 1);
    end
    if (free_valid && free_ready) begin
      int b;
      b = free_blk;
      if (b >= MAX_BLOCKS || blk_state[b] != B_ALLOC)
        fail($sformatf("free of block %0d not held", b));
      else if (blk_aw_seen[b]) fail($sformatf("free of written block %0d", b));
      else begin
        blk_state[b] = B_FREE;
        pool.push_back(dram_blk_t'(b));
        freed_by_dut++;
      end
    end

    // refill side
    if (seg_start_valid) begin
      qid_t q;
      q = seg_start.qid;
      if (qstate[q] == MIG_NORMAL) fail($sformatf("segment start of normal queue %0d", q));
      if (seg_live[q]) fail($sformatf("second segment start of queue %0d", q));
      seg_live[q] = 1;
      seg_failed[q] = 0;
      abandon_req_open[q] = 0;
      seg_chain_end[q] = 0;
      seg_written[q] = 0;
      seg_blocks[q].delete();
      rf_partial[q] = -1;
      for (int i = 0; i < BLK_AHEAD; i++) begin
        int b;
        b = seg_start.blocks[i];
        if (b >= MAX_BLOCKS || blk_state[b] != B_ALLOC)
          fail($sformatf("segment block %0d not held", b));
        seg_blocks[q].push_back(b);
        blk_queue[b] = q;
      end
    end
    if (blk_written_valid) begin
      qid_t q;
      q = blk_written_qid;
      if (!seg_live[q]) begin
        fail($sformatf("block written for queue %0d with no segment", q));
      end else if (seg_written[q] >= seg_blocks[q].size()) begin
        fail($sformatf("block %0d of queue %0d written past the end of its chain", seg_written[q], q
             ));
      end else begin
        int b;
        logic [AXI_DATA_W-1:0] hdr;
        b = seg_blocks[q][seg_written[q]];
        if (blk_b_ok[b] != 4)
          fail($sformatf("block %0d reported written with %0d responses", b, blk_b_ok[b]));
        // earlier blocks were checked when they were reported, in order
        hdr = dram[b][0];
        if (hdr[5]) begin
          if (seg_chain_end[q]) fail($sformatf("queue %0d names a block after the chain ended", q));
          if (seg_blocks[q].size() != seg_written[q] + BLK_AHEAD) begin
            fail($sformatf(
                 "queue %0d header of block %0d names block %0d out of place", q, b, hdr[25:6]));
          end
          seg_blocks[q].push_back(int'(hdr[25:6]));
          blk_queue[hdr[25:6]] = q;
        end else begin
          seg_chain_end[q] = 1;
          ahead_invalid++;
        end
        seg_written[q]++;
        rf_pending[q].push_back(b);
        rf_due[q].push_back(cycle + $urandom_range(60, 4));
      end
    end

    // axi write slave
    if (!aw_valid) aw_shown_at = -1;
    else if (aw_shown_at < 0) aw_shown_at = cycle;
    if (aw_valid && aw_ready) begin
      aw_t a;
      qid_t q;
      logic [AXI_ADDR_W-1:0] offset;
      offset = aw_addr - dram_base;
      a.id = aw_id;
      a.blk = int'(offset >> 11);
      a.burst = offset[10:9];
      a.beats = 0;
      if (aw_addr[8:0] != 0) fail($sformatf("burst address %h not aligned", aw_addr));
      if (aw_id >= MAX_WRITE_BURSTS) fail($sformatf("write id %0d out of the spill range", aw_id));
      else if (id_busy[aw_id]) fail($sformatf("write id %0d reused while outstanding", aw_id));
      if (a.blk >= MAX_BLOCKS || blk_state[a.blk] != B_ALLOC) begin
        fail($sformatf("write to block %0d not held", a.blk));
      end else begin
        if (a.burst != blk_next_burst[a.blk])
          fail($sformatf("block %0d burst %0d out of order", a.blk, a.burst));
        // the engine sees a failing response a cycle late and stops first bursts a cycle later
        q = blk_queue[a.blk];
        if (a.burst == 0 && seg_failed[q] && (a.blk inside {seg_blocks[q]})
            && aw_shown_at > seg_failed_at[q] + 2) begin
          fail($sformatf(
               "block %0d of queue %0d: first burst shown at %0d, the failing response came at %0d",
               a.blk,
               q,
               aw_shown_at,
               seg_failed_at[q]
               ));
        end
        // the queue of an allocated-ahead block is known only once the header naming it is
        // written, so the releases are counted over every queue
        if (a.burst == 0) begin
          blocks_started_all++;
          if (rel_count < blocks_started_all) begin
            fail($sformatf("block %0d written before the release of its cells", a.blk));
          end
        end
        blk_next_burst[a.blk] = a.burst + 1;
        blk_aw_seen[a.blk] = 1;
        id_busy[a.id] = 1;
        id_blk[a.id] = a.blk;
        aw_fifo.push_back(a);
      end
      aw_shown_at = -1;
    end
    if (w_valid && w_ready) begin
      if (aw_fifo.size() == 0) begin
        fail("write data before its address");
      end else begin
        aw_t a;
        a = aw_fifo[0];
        dram[a.blk][a.burst*BURST_SLOTS+a.beats] = w_data;
        aw_fifo[0].beats++;
        if (w_last !== (aw_fifo[0].beats == BURST_SLOTS)) fail("wlast misplaced");
        if (aw_fifo[0].beats == BURST_SLOTS) begin
          b_ids.push_back(a.id);
          b_due.push_back(cycle + $urandom_range(b_latency, 3));
          void'(aw_fifo.pop_front());
        end
      end
    end
    if (b_valid) begin
      int b;
      b = id_blk[b_id];
      id_busy[b_id] = 0;
      blk_b_all[b]++;
      if (b_resp == 2'b00) blk_b_ok[b]++;
      else if (seg_live[blk_queue[b]] && (b inside {seg_blocks[blk_queue[b]]})
               && !seg_failed[blk_queue[b]]) begin
        seg_failed[blk_queue[b]] = 1;
        seg_failed_at[blk_queue[b]] = cycle;
      end
    end
    if (bresp_err) bresp_seen++;

    // refill hears of a failing write two cycles after its response, once per segment
    if (wr_err_valid) begin
      wr_err_seen++;
      if (b_fail_q[1] != int'(wr_err_qid)) begin
        fail($sformatf(
             "failed write of queue %0d told to refill, response two cycles ago %0d",
             wr_err_qid,
             b_fail_q[1]
             ));
      end
      if (wr_err_open[wr_err_qid]) begin
        fail($sformatf("second failed write of queue %0d told before its abandon", wr_err_qid));
      end
      wr_err_open[wr_err_qid] = 1'b1;
      wr_err_turns[wr_err_qid] = 0;
      wr_err_others[wr_err_qid] = 0;
      wr_err_at[wr_err_qid] = cycle;
    end
    b_fail_q[1] = b_fail_q[0];
    b_fail_q[0] = (b_valid && b_resp != 2'b00) ? int'(blk_queue[id_blk[b_id]]) : -1;
    begin
      int unsigned n;
      n = 0;
      for (int i = 0; i < MAX_WRITE_BURSTS; i++) n += id_busy[i];
      if (n > max_outstanding) max_outstanding = n;
    end

    // the engine is busy while it moves a pop, a cell, a block or a command
    if (sp_req_valid || spr_valid || spd_valid || (rd_cell_q.size() != 0) || alloc_req || alloc_busy
        || free_valid || aw_valid || w_valid || seg_start_valid || blk_written_valid
        || abandon_valid || (lost_blocks != 0) || mig_cmd_valid) begin
      dut_active_at = cycle;
    end

    // abandon and its counts
    lost_total += lost_blocks;
    if (abandon_valid) begin
      qid_t q;
      int unsigned undelivered;
      q = abandon_qid;
      if (!seg_live[q]) fail($sformatf("abandon of queue %0d with no segment", q));
      if (!seg_failed[q] && !wr_err_open[q] && !abandon_req_open[q]) begin
        fail($sformatf("abandon of queue %0d with no failed write and no abandon request", q));
      end
      grant_served(q, 1'b0);
      if (!dram_lost) fail("abandon without its status");
      if (owed_cells != 0) begin
        fail($sformatf("queue %0d abandoned with %0d cells read and not released", q, owed_cells));
      end
      undelivered = s_expect[q].size();
      if (abandon_pkts != cell_cnt_t'(popped_since_abandon[q]) || undelivered > popped_since_abandon[q])
      begin
        fail($sformatf(
             "queue %0d abandons with %0d pops, %0d popped since its last abandon, %0d undelivered",
             q,
             abandon_pkts,
             popped_since_abandon[q],
             undelivered
             ));
      end
      // packets lost with the segment are its pops less refill's appends
      if (abandon_pkts - cell_cnt_t'(appended_since_abandon[q]) != cell_cnt_t'(undelivered)) begin
        fail($sformatf(
             "queue %0d abandons with %0d pops and %0d appends, but %0d packets are undelivered",
             q,
             abandon_pkts,
             appended_since_abandon[q],
             undelivered
             ));
      end
      foreach (s_expect[q][i]) begin
        pkts[s_expect[q][i]].lost = 1;
        cells_lost += pkts[s_expect[q][i]].cells;
        packets_lost++;
      end
      popped_since_abandon[q]   = 0;
      appended_since_abandon[q] = 0;
      foreach (wr_err_open[o]) begin
        if (wr_err_open[o] && o != int'(q)) wr_err_others[o]++;
      end
      if (wr_err_open[q]) begin
        if (wr_err_turns[q] > WR_ERR_TURNS + 2 * wr_err_others[q]) begin
          fail($sformatf(
               "queue %0d abandoned %0d turns after its failed write, %0d others first",
               q,
               wr_err_turns[q],
               wr_err_others[q]
               ));
        end
        if (wr_err_turns[q] > wr_err_turns_max) wr_err_turns_max = wr_err_turns[q];
        if (cycle - wr_err_at[q] > wr_err_wait_max) wr_err_wait_max = cycle - wr_err_at[q];
      end
      wr_err_open[q] = 1'b0;
      s_expect[q].delete();
      end_segment(q);
      abandon_left[int'(q)] = $urandom_range(200, 1);
    end else if (dram_lost) begin
      fail("abandon status without o_abandon");
    end

    // arbiter result
    if ((sp_work & ~sp_pend) != '0) fail("work bit of a queue with nothing pending");
    if (quiet_wait && turn_started(quiet_q)) quiet_wait = 0;
    if (quiet_wait && cycle >= quiet_from) begin
      quiet_cycles++;
      if (sp_work != '0) begin
        fail($sformatf("spill work shown while the grant of queue %0d is held", quiet_q));
        quiet_wait = 0;
      end
    end
    if (grant_wait) begin
      if (!sp_result_valid) fail("no result one cycle after the grant");
      else if (sp_result_used && !grant_expect_used) fail("turn taken without work");
      if (sp_result_valid && sp_result_used) begin
        foreach (wr_err_open[q]) begin
          if (wr_err_open[q]) wr_err_turns[q]++;
        end
        // a grant of the queue in its turn continues that turn
        if (!turn_started(grant_q)) begin
          owed_grants.push_back(grant_q);
          quiet_wait = 1;
          quiet_q = grant_q;
          quiet_from = cycle + 1;
        end
      end
      grant_wait = 0;
    end else if (sp_result_valid) begin
      fail("result without a grant");
    end
    if (sp_grant_valid) begin
      grant_wait = 1;
      grant_q = sp_grant_qid;
      grant_expect_used = sp_work[sp_grant_qid];
      if (u_dut.abandon_pick_valid && u_dut.init_done && (u_dut.u_turn.state_r == 4'd0)
          && !u_dut.u_turn.pend_valid_r && sp_work[sp_grant_qid]) begin
        meetings++;
      end
      if (!u_dut.abandon_pick_valid && (u_dut.abandon_cand != '0) && (u_dut.u_turn.state_r == 4'd0)
          && !u_dut.u_turn.pend_valid_r && sp_work[sp_grant_qid]) begin
        early_grants++;
      end
    end

    // occupancy reads answered two cycles after acceptance
    if (occ_rd_valid && occ_rd_ready) begin
      occ_pipe.push_back(occ_rd_qid);
      occ_pipe_due.push_back(cycle + 2);
    end
  endtask

  // internal events counted for the summary only
  int unsigned cov_pop_alloc;
  int unsigned cov_abort;
  int unsigned cov_drop_reads;
  int unsigned cov_resume;
  bit cov_abort_last;
  int unsigned cov_popped_max;

  task automatic cover_internal();
    if (u_dut.u_turn.pop_state_r == 2'd1 && alloc_done) cov_pop_alloc++;
    if (u_dut.u_turn.aborting_r && !cov_abort_last) cov_abort++;
    cov_abort_last = u_dut.u_turn.aborting_r;
    if (u_dut.u_turn.walk_drop && u_dut.u_turn.u_walk.rd_load) cov_drop_reads++;
    if (u_dut.u_turn.state_r == 4'd3 && u_dut.u_turn.unstaged != 0) cov_resume++;
    if (u_dut.u_turn.u_walk.o_popped_count > cov_popped_max) begin
      cov_popped_max = u_dut.u_turn.u_walk.o_popped_count;
    end
  endtask

  // inputs for the next cycle
  task automatic drive();
    // events, one a cycle
    if (evt_fifo.size() != 0) begin
      mig_evt_valid <= 1'b1;
      mig_evt <= evt_fifo.pop_front();
    end else begin
      mig_evt_valid <= 1'b0;
      mig_evt <= mig_evt_t'($urandom);
    end
    mig_cmd_ready <= chance(p_ready);
    // admission holds read releases back in runs of launch releases
    if (rel_hold != 0) begin
      rel_hold--;
      rel_ready <= 1'b0;
    end else begin
      if (p_ready < 100 && chance(2)) rel_hold = $urandom_range(40, 5);
      rel_ready <= chance(p_ready);
    end

    // refill reports each abandon to admission some cycles later
    foreach (abandon_left[q]) begin
      abandon_pend[q] <= 1'b1;
      if (abandon_left[q] <= 1) begin
        abandon_pend[q] <= 1'b0;
        abandon_left.delete(q);
      end else begin
        abandon_left[q]--;
      end
    end

    // queue manager answers
    if (sp_gap != 0) sp_gap--;
    sp_req_ready <= (sp_gap == 0) && chance(p_sp_ready);
    if (ack_due.size() != 0 && ack_due[0] == cycle + 1) begin
      sp_ack_valid <= 1'b1;
      sp_ack <= ack_pipe[0];
      void'(ack_due.pop_front());
    end else begin
      sp_ack_valid <= 1'b0;
      sp_ack <= sp_ack_t'($urandom);
    end
    if (sp_due.size() != 0 && sp_due[0] == cycle + 1) begin
      sp_resp_valid <= 1'b1;
      sp_resp <= sp_pipe[0];
      void'(sp_due.pop_front());
    end else begin
      sp_resp_valid <= 1'b0;
    end

    // cell buffer answers
    spr_ready <= chance(p_ready);
    if (rd_due_q.size() != 0 && rd_due_q[0] == cycle + 1) begin
      cell_id_t   c;
      cell_link_t m;
      c = rd_cell_q[0];
      m = cell_link_t'({$urandom, $urandom});
      spd_data <= {16{$urandom}};
      if (cell_owner.exists(c)) begin
        int id;
        int unsigned idx;
        id = cell_owner[c];
        for (int i = 0; i < pkts[id].cells; i++) begin
          if (pkts[id].cid[i] == c) idx = i;
        end
        spd_data <= cell_data[c];
        m.eop = (idx + 1 == pkts[id].cells);
        m.last_bytes = m.eop ? {1'b0, pkts[id].last_bytes} : '0;
        if (idx % 2 == 0 && idx + 2 < pkts[id].cells) begin
          m.next.c0  = pkts[id].cid[idx+2];
          m.next.two = idx + 3 < pkts[id].cells;
          m.next.c1  = m.next.two ? pkts[id].cid[idx+3] : cell_id_t'($urandom);
        end
      end
      spd_valid <= 1'b1;
      spd_meta  <= m;
    end else begin
      spd_valid <= 1'b0;
    end

    // block manager
    alloc_done <= 1'b0;
    if (alloc_busy && alloc_wait != 0) begin
      alloc_wait--;
      if (alloc_wait == 0) begin
        alloc_done <= 1'b1;
        if (pool.size() != 0) begin
          int k;
          dram_blk_t b;
          k = $urandom_range(pool.size() - 1, 0);
          b = pool[k];
          pool.delete(k);
          blk_state[b] = B_ALLOC;
          blk_aw_seen[b] = 0;
          blk_next_burst[b] = 0;
          blk_b_ok[b] = 0;
          blk_b_all[b] = 0;
          allocated++;
          blk_alloc_at[b] = cycle;
          blk_queue[b] = '1;
          alloc_ok  <= 1'b1;
          alloc_blk <= b;
        end else begin
          alloc_fails++;
          alloc_ok  <= 1'b0;
          alloc_blk <= dram_blk_t'($urandom);
        end
      end
    end
    free_ready <= chance(p_ready);

    // refill: one block done a cycle
    blk_done_valid <= 1'b0;
    abandon_req_valid <= 1'b0;
    foreach (queues[i]) begin
      qid_t q;
      bit   at_held;
      q = queues[i];
      // a failed header of the queue whose pop is waiting for the queue manager
      at_held = abort_at_held && sp_req_valid && !sp_req_ready && (sp_req.qid == q) && chance(10);
      at_held |= at_block_end && cont_block_end(q) && chance(20);
      if (rf_pending[q].size() != 0 && !seg_failed[q] && (rf_due[q][0] <= cycle || at_held)) begin
        int b;
        if (at_held || (p_abandon_req != 0 && chance(p_abandon_req))) begin
          abandon_req_valid <= 1'b1;
          abandon_req_qid   <= q;
          abandon_req_open[q] = 1;
          rf_due[q][0] = cycle + 1000000;
          break;
        end
        b = rf_pending[q].pop_front();
        void'(rf_due[q].pop_front());
        refill_block(q, b);
        blk_state[b] = B_FREE;
        pool.push_back(dram_blk_t'(b));
        freed_by_refill++;
        blocks_done++;
        blk_done_valid <= 1'b1;
        blk_done_qid   <= q;
        break;
      end
    end

    // axi slave
    aw_ready <= chance(p_ready);
    w_ready  <= chance(p_ready);
    b_valid  <= 1'b0;
    b_resp   <= 2'b00;
    for (int i = 0; i < b_ids.size(); i++) begin
      if (b_due[i] <= cycle && chance(50)) begin
        b_valid <= 1'b1;
        b_id <= AXI_ID_W'(b_ids[i]);
        if (chance(p_bresp_err) || (test_name == "idle_meet" && engine_idle() && chance(50))) begin
          b_resp <= 2'b10;
          bresp_injected++;
        end
        b_ids.delete(i);
        b_due.delete(i);
        break;
      end
    end

    // occupancy and per-queue configuration
    occ_rd_ready <= chance(p_ready);
    if (occ_pipe_due.size() != 0 && occ_pipe_due[0] == cycle + 1) begin
      qid_t q;
      q = occ_pipe.pop_front();
      void'(occ_pipe_due.pop_front());
      occ_resp_valid <= 1'b1;
      occ_onchip <= occ_o[q];
      occ_dram <= occ_dq[q];
    end else begin
      occ_resp_valid <= 1'b0;
    end
    qcfg <= qcfg_t'({4{$urandom}});
    if (qcfg_rd_valid) begin
      qcfg_t c;
      c = qcfg_t'({4{$urandom}});
      c.spill_en = q_spill_en[qcfg_rd_qid];
      c.spill_exit = q_spill_exit[qcfg_rd_qid];
      qcfg <= c;
    end

    // Arbiter grants, now and then one without work. For idle_meet they pause in the last 400
    // cycles of every 1,000, so the engine falls idle with work waiting.
    sp_grant_valid <= 1'b0;
    if (test_name == "idle_meet" && engine_idle() && (u_dut.abandon_cand != '0)) begin
      // The grant of a queue with work goes in the cycle in which the abandon is picked, or,
      // for every other abandon, before the pick has reached it.
      if (!early_chosen) begin
        early_chosen = 1;
        early_mode   = chance(50);
      end
      if ((pick_due() != early_mode) && !grant_wait) begin
        foreach (queues[i]) begin
          if (sp_work[queues[i]]) begin
            sp_grant_valid <= 1'b1;
            sp_grant_qid   <= queues[i];
          end
        end
      end
    end else if (!grant_wait && !sp_grant_valid && chance(
            p_grant
        ) && (test_name != "idle_meet" || drain || cycle % 1000 < 600)) begin
      qid_t q;
      bit found;
      early_chosen = 0;
      found = 0;
      q = pick_queue();
      foreach (queues[i]) begin
        if (!found && sp_work[queues[i]] && chance(p_grant > 50 ? 100 : 50)) begin
          q = queues[i];
          found = 1;
        end
      end
      if (found || chance(5)) begin
        sp_grant_valid <= 1'b1;
        sp_grant_qid   <= q;
      end
    end

    // arrivals
    if (!drain && chance(p_arrive)) arrive();
  endtask

  // Stimulus timing only: the turn of queue q has filled its block and holds a grant to
  // go on into the next one.
  function automatic bit cont_block_end(qid_t q);
    return u_dut.u_turn.cont_r && (u_dut.u_turn.qid_r == q)
        && (u_dut.u_turn.issued == 5'(DRAM_BLOCK_SLOTS - 1));
  endfunction

  // a lossless mode flipped at a commit, now and then while a pop waits or just after one
  int unsigned commit_hold;
  int unsigned commit_windows;
  task automatic drive_commit();
    bit at_end;
    commit <= 1'b0;
    if (commit_lossless == 0) return;
    if (commit_hold != 0) begin
      commit_hold--;
      return;
    end
    // a pop at the end of a continued block, or one waiting for ready, meets a commit
    // that makes its class lossless
    at_end = at_block_end && sp_req_valid && cont_block_end(sp_req.qid) && u_dut.u_turn.walk_idle;
    if (at_end && tq[sp_req.qid].size() != 0 && chance(20)) begin
      iclass_t k;
      k = pkts[tq[sp_req.qid][0]].iclass;
      glb_cfg.lossless[k[5:3]][k[2:0]] <= 1'b1;
      commit <= 1'b1;
      commit_hold = 2;
      commit_windows++;
    end else if (sp_req_valid && !sp_req_ready && tq[sp_req.qid].size() != 0 && chance(
            commit_lossless
        )) begin
      iclass_t k;
      k = pkts[tq[sp_req.qid][0]].iclass;
      glb_cfg.lossless[k[5:3]][k[2:0]] <= 1'b1;
      commit <= 1'b1;
      commit_hold = 2;
      sp_req_ready <= 1'b1;
      commit_windows++;
    end else if (sp_ack_valid && sp_ack.taken && tq[sp_ack.qid].size() != 0 && chance(
            commit_lossless
        )) begin
      iclass_t k;
      k = pkts[tq[sp_ack.qid][0]].iclass;
      glb_cfg.lossless[k[5:3]][k[2:0]] <= 1'b1;
      commit <= 1'b1;
      commit_hold = 2;
    end else if (chance(2)) begin
      glb_cfg.lossless <= '0;
      commit <= 1'b1;
      commit_hold = 2;
    end
  endtask

  // exit scan: every wanted close must come within a bound
  task automatic check_exit();
    foreach (queues[i]) begin
      qid_t q;
      q = queues[i];
      if (qstate[q] == MIG_SPILLING && exit_wanted[q]) begin
        if (cycle - exit_wanted_at[q] > 3000) begin
          fail($sformatf(
               "queue %0d not closed %0d cycles after its exit condition",
               q,
               cycle - exit_wanted_at[q]
               ));
          exit_wanted_at[q] = cycle;
        end
      end
    end
  endtask

  task automatic set_exit(qid_t q, bit low, bit disable_queue);
    occ_o[q] = low ? 17'd10 : 17'd5000;
    occ_dq[q] = low ? 17'd10 : 17'd100;
    q_spill_en[q] = !disable_queue;
    if (exit_wanted[q] && !(low || disable_queue)) exit_cleared_at[q] = cycle;
    exit_wanted[q] = low || disable_queue;
    exit_wanted_at[q] = cycle;
  endtask

  // every unit and the dram controller are reset together, so the models start again
  task automatic reset_models();
    pkts.delete();
    abandon_left.delete();
    cell_data.delete();
    cell_owner.delete();
    cell_free.delete();
    for (int c = 0; c < NUM_CELLS; c++) cell_free.push_back(cell_id_t'(c));
    cell_free.shuffle();
    live_cells = 0;
    pool.delete();
    for (int b = 0; b < MAX_BLOCKS; b++) blk_state[b] = B_FREE;
    for (int b = 0; b < pool_blocks; b++) pool.push_back(dram_blk_t'(b));
    foreach (queues[i]) begin
      qid_t q;
      q = queues[i];
      qstate[q] = MIG_NORMAL;
      stopped_at[q] = -1;
      tq[q].delete();
      s_expect[q].delete();
      popped_since_abandon[q]   = 0;
      appended_since_abandon[q] = 0;
      end_segment(q);
    end
    cells_admitted = 0;
    cells_left = 0;
    cells_lost = 0;
    packets_lost = 0;
    evt_fifo.delete();
    sp_pipe.delete();
    sp_due.delete();
    ack_pipe.delete();
    ack_due.delete();
    req_waiting = 0;
    sp_gap = 0;
    rd_cell_q.delete();
    rd_due_q.delete();
    rd_last_due = 0;
    aw_fifo.delete();
    aw_shown_at = -1;
    b_ids.delete();
    b_due.delete();
    for (int i = 0; i < MAX_WRITE_BURSTS; i++) id_busy[i] = 0;
    occ_pipe.delete();
    occ_pipe_due.delete();
    alloc_busy = 0;
    alloc_wait = 0;
    grant_wait = 0;
    owed_grants.delete();
    quiet_wait = 0;
    foreach (abandon_req_open[q]) abandon_req_open[q] = 0;
    lost_total = 0;
    bresp_seen = 0;
    bresp_injected = 0;
    b_fail_q = '{-1, -1};
    foreach (wr_err_open[q]) wr_err_open[q] = 1'b0;
    wr_err_seen = 0;
    wr_err_turns_max = 0;
    wr_err_wait_max = 0;
    commit_hold = 0;
    owed_cells = 0;
    owed_min = 0;
    foreach (owed_pool[p]) owed_pool[p] = 0;
    owed_q = -1;
    rel_waiting = 0;
    rel_cells = pop_cells;
    rel_count = 0;
    blocks_started_all = 0;
  endtask

  task automatic drive_idle();
    mig_evt_valid <= 1'b0;
    sp_resp_valid <= 1'b0;
    sp_ack_valid <= 1'b0;
    spd_valid <= 1'b0;
    alloc_done <= 1'b0;
    blk_done_valid <= 1'b0;
    abandon_req_valid <= 1'b0;
    sp_grant_valid <= 1'b0;
    b_valid <= 1'b0;
    occ_resp_valid <= 1'b0;
    commit <= 1'b0;
    abandon_pend <= '0;
    rel_ready <= 1'b0;
  endtask

  task automatic reset_under_traffic();
    $display("reset at cycle %0d with %0d packets held", cycle, pkts.size());
    rst_n <= 1'b0;
    drive_idle();
    @(posedge clk);
    cycle++;
    repeat (4) begin
      @(posedge clk);
      cycle++;
      if (aw_valid || w_valid || mig_cmd_valid || sp_req_valid || spr_valid || alloc_req
          || free_valid || seg_start_valid || blk_written_valid || abandon_valid
          || sp_result_valid || (sp_work != '0) || occ_rd_valid) begin
        fail("output valid in reset");
      end
    end
    reset_models();
    rst_n <= 1'b1;
    repeat (NUM_QUEUES + 10) begin
      @(posedge clk);
      cycle++;
    end
  endtask

  task automatic check_stops();
    foreach (queues[i]) begin
      qid_t q;
      q = queues[i];
      if (stopped_at[q] >= 0 && cycle - stopped_at[q] > STOP_BOUND) begin
        fail($sformatf(
             "pop of queue %0d stopped at cycle %0d, and the queue neither closed nor %s",
             q,
             stopped_at[q],
             "was abandoned"
             ));
        stopped_at[q] = -1;
      end
    end
  endtask

  task automatic final_checks();
    int unsigned held;
    longint cells_held;
    held = 0;
    for (int b = 0; b < pool_blocks; b++) begin
      if (blk_state[b] == B_ALLOC) begin
        held++;
        if (lost_total == 0) begin
          $display("  block %0d held, allocated at %0d, queue %0d, written %0d", b,
                   blk_alloc_at[b], blk_queue[b], blk_aw_seen[b]);
        end
      end
    end

    // every block is free, or held and counted lost
    if (pool.size() + held != pool_blocks || held != lost_total) begin
      fail($sformatf(
           "of %0d blocks %0d are free and %0d held at the end, %0d counted lost",
           pool_blocks,
           pool.size(),
           held,
           lost_total
           ));
    end

    // every admitted cell left the model or was lost with a segment, since every queue is normal
    cells_held = 0;
    foreach (pkts[id]) begin
      if (!pkts[id].lost) begin
        cells_held += pkts[id].cells;
        if (cells_held == pkts[id].cells) begin
          $display("  packet %0d of queue %0d held, popped %0d", id, pkts[id].q, pkts[id].popped);
        end
      end
    end
    if (cells_admitted != cells_left + cells_lost + cells_held || cells_held != 0) begin
      fail($sformatf(
           "%0d cells admitted, %0d left, %0d lost in %0d packets, %0d held at the end",
           cells_admitted,
           cells_left,
           cells_lost,
           packets_lost,
           cells_held
           ));
    end
    foreach (queues[i]) begin
      qid_t q;
      q = queues[i];
      if (qstate[q] != MIG_NORMAL) fail($sformatf("queue %0d not normal at the end", q));
      if (s_expect[q].size() != 0) fail($sformatf("queue %0d has packets left in S", q));
      if (stopped_at[q] >= 0) begin
        fail(
            $sformatf(
            "pop of queue %0d stopped at cycle %0d, and the queue stayed SPILLING", q, stopped_at[q]
            ));
      end
    end
    foreach (pkts[id]) begin
      if (pkts[id].popped && pkts[id].read_n != pkts[id].cells) begin
        fail($sformatf("packet %0d read %0d of %0d cells", id, pkts[id].read_n, pkts[id].cells));
      end
    end
    if (owed_cells != 0) fail($sformatf("%0d cells read and never released", owed_cells));
    if (rel_cells != pop_cells) begin
      fail($sformatf("%0d cells released by reads, %0d popped", rel_cells, pop_cells));
    end
    if (bresp_seen != bresp_injected)
      fail($sformatf("%0d write errors signalled, %0d injected", bresp_seen, bresp_injected));
    foreach (wr_err_open[q]) begin
      if (wr_err_open[q])
        fail($sformatf("failed write of queue %0d told with no abandon after", q));
    end
    if (bresp_injected != 0 && wr_err_seen == 0) fail("no failed write told to refill");
    if (max_outstanding > MAX_WRITE_BURSTS) fail("too many bursts outstanding");
    foreach (owed_grants[i]) begin
      fail($sformatf(
           "used grant of queue %0d never answered by a turn or an abandon", owed_grants[i]));
    end
  endtask

  task automatic configure();
    num_queues = 1;
    p_arrive = 30;
    p_ready = 80;
    p_sp_ready = 0;
    p_lossless = 0;
    p_bresp_err = 0;
    p_respill = 20;
    p_abandon_req = 0;
    abort_at_held = 0;
    at_block_end = 0;
    pool_blocks = 256;
    max_live_cells = 6000;
    traffic_cycles = 20000;
    commit_lossless = 0;
    small_packets = 0;
    fixed_cells = 0;
    fixed_last_bytes = -1;
    keep_spilling = 0;
    b_latency = 40;
    p_grant = 40;
    case (test_name)
      "basic": begin
        num_queues = 1;
        traffic_cycles = 15000;
      end
      "multi_queue": begin
        num_queues = 12;
        p_ready = 70;
        b_latency = 1500;
        traffic_cycles = 30000;
      end
      "lossless_head": begin
        num_queues = 4;
        p_lossless = 8;
        commit_lossless = 30;
        traffic_cycles = 20000;
      end
      "bresp_error": begin
        num_queues = 6;
        p_bresp_err = 2;
        p_abandon_req = 1;
        traffic_cycles = 25000;
      end
      // segments abandoned while a pop waits for the queue manager
      "abort_held": begin
        num_queues = 6;
        small_packets = 1;
        p_bresp_err = 3;
        p_abandon_req = 1;
        abort_at_held = 1;
        p_sp_ready = 15;
        traffic_cycles = 25000;
      end
      // failed writes while the engine is idle, with a grant placed as each abandon is picked
      "idle_meet": begin
        num_queues = 6;
        keep_spilling = 1;
        small_packets = 1;
        p_arrive = 5;
        p_grant = 20;
        b_latency = 300;
        p_respill = 100;
        traffic_cycles = 40000;
      end
      "alloc_fail": begin
        num_queues = 4;
        pool_blocks = 14;
        traffic_cycles = 25000;
      end
      // turns that run on into further blocks meet abandons, lossless heads and an
      // empty pool
      "cont_corner": begin
        num_queues = 2;
        small_packets = 1;
        keep_spilling = 1;
        p_arrive = 100;
        p_grant = 100;
        p_respill = 100;
        p_bresp_err = 1;
        p_abandon_req = 1;
        abort_at_held = 1;
        p_lossless = 5;
        commit_lossless = 10;
        at_block_end = 1;
        pool_blocks = 20;
        p_sp_ready = 40;
        max_live_cells = 3000;
        traffic_cycles = 25000;
      end
      "exit_scan": begin
        num_queues = 8;
        p_respill = 0;
        small_packets = 1;
        traffic_cycles = 20000;
      end
      "reset_mid": begin
        num_queues = 6;
        traffic_cycles = 24000;
      end
      "stream": begin
        if (!$value$plusargs("QUEUES=%d", num_queues)) num_queues = 1;
        p_arrive = 100;
        p_ready = 100;
        p_respill = 100;
        keep_spilling = 1;
        p_grant = 100;
        max_live_cells = 3000;
        traffic_cycles = 20000;
        if (!$value$plusargs("CELLS=%d", fixed_cells)) fixed_cells = 24;
        void'($value$plusargs("LAST=%d", fixed_last_bytes));
        // ready low in a share of cycles, as launch cycles hold pops off
        void'($value$plusargs("SPREADY=%d", p_sp_ready));
      end
      // 65-byte packets of three queues, so a 1-byte last cell often opens a block
      "split_tail": begin
        num_queues = 3;
        fixed_cells = 2;
        fixed_last_bytes = 1;
        keep_spilling = 1;
        p_arrive = 100;
        p_respill = 100;
        p_grant = 100;
        max_live_cells = 3000;
        traffic_cycles = 20000;
      end
      default: $fatal(1, "FAIL unknown test %s", test_name);
    endcase
    if (p_sp_ready == 0) p_sp_ready = p_ready;
    while (queues.size() < num_queues) begin
      qid_t q;
      bit   dup;
      q   = qid_t'($urandom_range(NUM_QUEUES - 1, 0));
      dup = 0;
      foreach (queues[i]) dup |= queues[i] == q;
      if (!dup) queues.push_back(q);
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    configure();

    // inputs at rest
    rst_n = 1'b0;
    abandon_pend = '0;
    glb_cfg = '0;
    glb_cfg.spill_en = 1'b1;
    dram_base = {8'($urandom_range(255, 1)), 20'($urandom), 12'd0};
    glb_cfg.dram_base = dram_base;
    commit = 1'b0;
    qcfg = '0;
    occ_rd_ready = 1'b0;
    occ_resp_valid = 1'b0;
    occ_onchip = '0;
    occ_dram = '0;
    mig_evt_valid = 1'b0;
    mig_evt = '0;
    mig_cmd_ready = 1'b0;
    sp_req_ready = 1'b0;
    sp_resp_valid = 1'b0;
    sp_resp = '0;
    sp_ack_valid = 1'b0;
    sp_ack = '0;
    spr_ready = 1'b0;
    spd_valid = 1'b0;
    spd_data = '0;
    spd_meta = '0;
    alloc_done = 1'b0;
    alloc_ok = 1'b0;
    alloc_blk = '0;
    free_ready = 1'b0;
    blk_done_valid = 1'b0;
    blk_done_qid = '0;
    abandon_req_valid = 1'b0;
    abandon_req_qid = '0;
    sp_grant_valid = 1'b0;
    sp_grant_qid = '0;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    b_valid = 1'b0;
    b_id = '0;
    b_resp = '0;
    rel_ready = 1'b0;
    owed_q = -1;
    rd_last_due = 0;
    aw_shown_at = -1;

    for (int c = 0; c < NUM_CELLS; c++) cell_free.push_back(cell_id_t'(c));
    cell_free.shuffle();
    for (int b = 0; b < MAX_BLOCKS; b++) blk_state[b] = B_FREE;
    for (int b = 0; b < pool_blocks; b++) pool.push_back(dram_blk_t'(b));
    for (int q = 0; q < NUM_QUEUES; q++) begin
      qstate[q] = MIG_NORMAL;
      rf_partial[q] = -1;
      q_spill_en[q] = 1'b1;
      q_spill_exit[q] = 16'd200;
      stopped_at[q] = -1;
      occ_o[q] = 17'd5000;
      occ_dq[q] = 17'd100;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (NUM_QUEUES + 10) @(posedge clk);

    // traffic, then a drain that closes every queue
    cycle = 0;
    while (1) begin
      @(posedge clk);
      cycle++;
      step();
      cover_internal();
      check_stops();
      drive();
      drive_commit();
      if (test_name != "exit_scan" && !keep_spilling) begin
        if (chance(1) && !drain) begin
          qid_t q;
          q = pick_queue();
          set_exit(q, chance(50), 1'b0);
        end
      end
      if (test_name == "exit_scan") begin
        if (cycle % 2000 == 1000 && !drain) begin
          qid_t q;
          q = pick_queue();
          case ($urandom_range(
              2, 0
          ))
            0: set_exit(q, 1'b1, 1'b0);
            1: set_exit(q, 1'b0, 1'b1);
            default: set_exit(q, 1'b1, 1'b1);
          endcase
        end
        if (cycle % 2000 == 1500 && !drain) begin
          foreach (queues[i]) set_exit(queues[i], 1'b0, 1'b0);
        end
        check_exit();
        foreach (queues[i]) begin
          // a scan read before the condition cleared may still close the queue
          if (closed_at[queues[i]] == cycle && !exit_wanted[queues[i]] && !drain
              && cycle - exit_cleared_at[queues[i]] > 50) begin
            fail($sformatf("queue %0d closed with no exit condition", queues[i]));
          end
        end
      end
      if (cycle == 5000) pop_cells_mark = pop_cells;
      if (test_name == "reset_mid" && (cycle == 8000 || cycle == 15000)) reset_under_traffic();
      // the queues together must keep up with a 100GbE port: 20 bytes of gap per packet on
      // the wire
      if (cycle == traffic_cycles && test_name == "stream") begin
        real rate;
        real needed;
        rate = real'(pop_cells - pop_cells_mark) / real'(traffic_cycles - 5000);
        needed = 100.0e9 / 8.0 / real'(64 * (fixed_cells - 1) + 20
            + ((fixed_last_bytes > 0) ? fixed_last_bytes : 64)) * real'(fixed_cells) / 575.0e6;
        $display("  spill rate %0.3f cells per cycle, 100GbE needs %0.3f, packets of %0d cells",
                 rate, needed, fixed_cells);
        if (rate < needed) fail("spill rate below the 100GbE port rate");
      end
      if (cycle == traffic_cycles) begin
        drain = 1;
        foreach (queues[i]) set_exit(queues[i], 1'b1, 1'b0);
        if (test_name == "exit_scan") glb_cfg.spill_en <= 1'b0;
      end
      if (drain && cycle > traffic_cycles + 100) begin
        bit idle;
        idle = evt_fifo.size() == 0 && b_ids.size() == 0 && aw_fifo.size() == 0;
        foreach (queues[i]) idle &= qstate[queues[i]] == MIG_NORMAL;
        idle &= cycle - dut_active_at > QUIET_CYCLES;
        if (idle && cycle > traffic_cycles + 400) break;
      end
      if (cycle > traffic_cycles + 60000) begin
        fail("drain did not finish");
        foreach (queues[i]) begin
          $display("  queue %0d state %0d T %0d S %0d work %b", queues[i], qstate[queues[i]],
                   tq[queues[i]].size(), s_expect[queues[i]].size(), sp_work[queues[i]]);
        end
        break;
      end
    end
    repeat (50) begin
      @(posedge clk);
      cycle++;
      step();
      drive();
    end
    final_checks();

    $display("%s seed %0d: pops %0d delivered %0d blocks %0d (full %0d short %0d) closes %0d",
             test_name, seed, pops, delivered, blocks_done, full_blocks, short_blocks, closes);
    $display("  splices %0d refused %0d abandons %0d lost %0d alloc fails %0d no-ahead %0d",
             splices, refusals, abandons, lost_total, alloc_fails, ahead_invalid);
    $display("  cells admitted %0d, left %0d, lost %0d in %0d packets", cells_admitted, cells_left,
             cells_lost, packets_lost);
    $display("  write errors %0d, most bursts outstanding %0d, commits at a pop %0d",
             bresp_injected, max_outstanding, commit_windows);
    $display("  pop allocations %0d, resumed packets %0d, aborted turns %0d, dropped reads %0d",
             cov_pop_alloc, cov_resume, cov_abort, cov_drop_reads);
    $display("  pops refused: %0d lossless, %0d room, %0d empty, %0d stopped", lossless_blocked,
             refused_room, refused_empty, refused_stop);
    $display("  aborts with a pop held %0d", held_aborts);
    $display("  grants met by an idle abandon %0d, ahead of its pick %0d", meetings, early_grants);
    $display("  cycles a held grant kept work off %0d", quiet_cycles);
    $display("  read releases %0d of %0d cells, %0d cycles waiting for admission", rel_count,
             rel_cells, rel_waits);
    $display("  most popped packets waiting for the walk %0d", cov_popped_max);
    $display("  failed writes told %0d, at most %0d turns and %0d cycles before their abandon",
             wr_err_seen, wr_err_turns_max, wr_err_wait_max);
    if (pops == 0 || blocks_done == 0) fail("no traffic reached DRAM");
    if (rel_count == 0 || (rel_waits == 0 && p_ready < 100)) begin
      fail("no read release, or none waited for admission");
    end
    if (test_name == "lossless_head" && (closes == 0 || commit_windows == 0)) begin
      fail("no queue closed on a lossless head or no commit met a pop");
    end
    if (test_name == "bresp_error" && abandons == 0) fail("no segment abandoned");
    if (test_name == "abort_held" && (abandons == 0 || held_aborts == 0 || refused_stop == 0)) begin
      fail("no turn was aborted while its pop waited for the queue manager");
    end
    if (test_name == "alloc_fail" && alloc_fails == 0) fail("no allocation failed");
    if (test_name == "idle_meet" && (meetings == 0 || early_grants == 0 || abandons == 0)) begin
      fail("no grant met an abandon waiting or picked while the engine was idle");
    end
    if (test_name == "split_tail") begin
      $display("  blocks opened by a last cell %0d", tail_first);
      if (tail_first == 0) fail("no block opened with the last cell of a packet");
    end
    if (errors != 0) $fatal(1, "FAIL test %s with %0d errors", test_name, errors);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
