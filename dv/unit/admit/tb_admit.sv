module tb_admit;

  import sht_pkg::*;
  import tb_admit_pkg::*;

  localparam int unsigned QUIET_GAP = 12;
  localparam int unsigned INIT_CYCLES = NUM_QUEUES;

  // dut ports
  logic clk;
  logic rst_n;
  glb_cfg_t glb_cfg;
  iclass_cfg_t iclass_cfg[NUM_ICLASS];
  wred_cfg_t wred_cfg[NUM_WRED_PROFILES];
  cell_cnt_t refill_pool_size;
  logic qcfg_rd_valid;
  qid_t qcfg_rd_qid;
  qcfg_t qcfg;
  logic req_valid;
  adm_req_t req;
  logic req_ready;
  logic dec_valid;
  adm_dec_t dec;
  logic rel_launch_valid;
  adm_rel_t rel_launch;
  logic cls_rel_valid;
  cls_rel_t cls_rel;
  logic rel_misc_valid;
  adm_rel_t rel_misc;
  logic rel_misc_ready;
  logic rel_spill_valid;
  spill_rel_t rel_spill;
  logic rel_spill_ready;
  logic [NUM_ICLASS-1:0] xoff;
  cell_cnt_t pool_used[NUM_POOLS];
  cell_cnt_t refill_used;
  logic [15:0] iclass_shared[NUM_ICLASS];
  logic [15:0] iclass_hdrm[NUM_ICLASS];
  logic [CELL_CNT_W-1:0] desc_used;
  logic cnt_rd_valid;
  qid_t cnt_rd_qid;
  logic cnt_rd_ready;
  logic cnt_rd_resp_valid;
  cell_cnt_t cnt_rd_onchip;
  cell_cnt_t cnt_rd_min;
  cell_cnt_t cnt_rd_dram;
  logic rfe_valid;
  logic rfe_ready;
  rf_evt_t rfe;
  logic rsv_resp_valid;
  logic rsv_ok;
  logic occ_rd_valid;
  qid_t occ_rd_qid;
  logic occ_rd_ready;
  logic occ_resp_valid;
  cell_cnt_t occ_onchip;
  cell_cnt_t occ_dram;
  cell_cnt_t dram_cells_class[NUM_ICLASS];
  logic dram_lost;
  logic dram_lost_set;
  logic drop_valid;
  qid_t drop_qid;
  logic drop_lossless;
  logic mark_valid;
  qid_t mark_qid;
  logic init_done;

  sht_admit u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_glb_cfg          (glb_cfg),
      .i_iclass_cfg       (iclass_cfg),
      .i_wred_cfg         (wred_cfg),
      .i_refill_pool_size (refill_pool_size),
      .o_qcfg_rd_valid    (qcfg_rd_valid),
      .o_qcfg_rd_qid      (qcfg_rd_qid),
      .i_qcfg             (qcfg),
      .i_req_valid        (req_valid),
      .i_req              (req),
      .i_req_qid_copy     ({sht_admit_pkg::ADM_QID_COPIES{req.qid}}),
      .o_req_ready        (req_ready),
      .o_dec_valid        (dec_valid),
      .o_dec              (dec),
      .i_rel_launch_valid (rel_launch_valid),
      .i_rel_launch       (rel_launch),
      .i_cls_rel_valid    (cls_rel_valid),
      .i_cls_rel          (cls_rel),
      .i_rel_misc_valid   (rel_misc_valid),
      .i_rel_misc         (rel_misc),
      .o_rel_misc_ready   (rel_misc_ready),
      .i_rel_spill_valid  (rel_spill_valid),
      .i_rel_spill        (rel_spill),
      .o_rel_spill_ready  (rel_spill_ready),
      .i_rfe_valid        (rfe_valid),
      .o_rfe_ready        (rfe_ready),
      .i_rfe              (rfe),
      .o_rsv_resp_valid   (rsv_resp_valid),
      .o_rsv_ok           (rsv_ok),
      .i_occ_rd_valid     (occ_rd_valid),
      .i_occ_rd_qid       (occ_rd_qid),
      .o_occ_rd_ready     (occ_rd_ready),
      .o_occ_resp_valid   (occ_resp_valid),
      .o_occ_onchip       (occ_onchip),
      .o_occ_dram         (occ_dram),
      .o_dram_cells_class (dram_cells_class),
      .o_dram_lost        (dram_lost),
      .o_dram_lost_set    (dram_lost_set),
      .o_xoff             (xoff),
      .o_pool_used        (pool_used),
      .o_refill_used      (refill_used),
      .o_iclass_shared    (iclass_shared),
      .o_iclass_hdrm      (iclass_hdrm),
      .o_desc_used        (desc_used),
      .i_cnt_rd_valid     (cnt_rd_valid),
      .i_cnt_rd_qid       (cnt_rd_qid),
      .o_cnt_rd_ready     (cnt_rd_ready),
      .o_cnt_rd_resp_valid(cnt_rd_resp_valid),
      .o_cnt_rd_onchip    (cnt_rd_onchip),
      .o_cnt_rd_min       (cnt_rd_min),
      .o_cnt_rd_dram      (cnt_rd_dram),
      .o_drop_valid       (drop_valid),
      .o_drop_qid         (drop_qid),
      .o_drop_lossless    (drop_lossless),
      .o_mark_valid       (mark_valid),
      .o_mark_qid         (mark_qid),
      .o_init_done        (init_done)
  );

  // per-queue table behind the configuration read port
  qcfg_t qcfg_table[NUM_QUEUES];

  always_ff @(posedge clk) begin
    if (qcfg_rd_valid) begin
      qcfg <= qcfg_table[qcfg_rd_qid];
    end
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // -------- bookkeeping

  typedef struct {
    longint cycle;
    adm_req_t req;
    int packet;
    int expect_admit;
    qcfg_t qcfg;
    int epoch;
  } req_rec_t;

  // model configuration of one commit epoch
  typedef struct {
    bit lossless[NUM_ICLASS];
    int prio_pool[NUM_PRIOS];
    longint pool_size[NUM_POOLS];
    longint desc_reserve;
    bit dyn_thresh;
    bit ecn_mode;
    longint xoff_th[NUM_ICLASS];
    longint xon_th[NUM_ICLASS];
    longint hdrm_th[NUM_ICLASS];
    longint wred_min[NUM_WRED_PROFILES];
    longint wred_max[NUM_WRED_PROFILES];
    longint wred_slope[NUM_WRED_PROFILES];
    bit spill_en;
  } model_cfg_t;

  typedef struct {
    longint cycle;
    qid_t   qid;
  } cnt_rec_t;

  typedef struct {
    adm_req_t req;
    exp_dec_t dec;
    int packet;
    int cells_left;
  } held_t;

  typedef struct {
    int copies;
    int decided;
    int held;
    bit class_charged;
  } packet_t;

  typedef struct {
    longint  cycle;
    iclass_t iclass;
    longint  cells;
  } hdrm_charge_t;

  tb_rng rng;
  admit_model model;
  string test_name;
  longint unsigned seed;
  longint cycle;
  longint max_cycles;
  int window;
  int errors;
  int checked_exact;
  int checked_either;
  int checked_counts;
  int admits;
  int drops;
  int marks;
  int drop_reasons[8];
  int checked_loose;
  int back_to_back;
  int xoff_edges;
  longint last_accept_cycle;
  qid_t last_accept_qid;

  req_rec_t issued[$];

  // commit in the decision cycle of a packet: epoch of the inputs and of the model
  int cfg_epoch;
  int model_epoch;
  model_cfg_t epoch_cfg[int];
  bit commit_armed;
  int commit_first;
  longint commit_slot;
  longint commit_accepts[$];
  model_cfg_t commit_next;
  qid_t commit_qids[$];
  qcfg_t commit_qcfgs[$];
  req_rec_t inflight[$];
  cnt_rec_t cnt_inflight[$];
  rel_rec_t pending_rel[$];
  rel_rec_t recent_rel[$];
  held_t held[$];
  packet_t packets[int];
  hdrm_charge_t hdrm_charges[$];
  bit loose_class[NUM_ICLASS];
  int next_packet;
  longint last_rel_cycle;

  // migration side: the testbench acts as spill engine and refill
  typedef struct {
    iclass_t iclass;
    int cells;
  } chunk_t;

  typedef struct {
    longint cycle;
    qid_t qid;
    bit exact;
  } occ_rec_t;

  int spill_flags;
  int spill_pops;
  int rsv_checked;
  int rsv_grants;
  int occ_checked;
  int occ_reads;
  int rfe_accepts[4];
  int dram_lost_pulses;
  int abandons_taken;
  int rfe_seq;
  int rsv_wait_seq;
  longint rsv_expect_cycle;
  bit rsv_answer[int];
  bit rsv_pending;
  bit agent_rsv;
  qid_t agent_rsv_qid;
  int agent_rsv_cells;
  bit dram_drain;
  int spill_percent;
  int rfe_percent;
  int occ_percent;
  int abandon_percent;
  chunk_t seg[NUM_QUEUES][$];

  // popped cells the spill engine has not yet read, by charge
  typedef struct {
    int cells;
    bit min;
    pool_t pool;
  } owed_t;

  owed_t owed[NUM_QUEUES][$];
  qid_t owed_queues[$];
  bit read_hold;
  int read_percent;
  int reads_sent;
  int reads_before_rfe;
  longint agent_dq[NUM_QUEUES];
  int bursts[NUM_QUEUES][$];
  int partial[NUM_QUEUES];
  bit abandon_pending[NUM_QUEUES];
  rf_evt_t agent_todo[$];
  int commit_counts[$];
  int commit_sizes[$];
  rf_evt_t forced_rfe[$];
  qid_t forced_occ[$];
  occ_rec_t occ_inflight[$];
  longint last_touch[NUM_QUEUES];
  bit dut_last_spill;
  bit last_rsv_ok;

  // traffic knobs
  bit traffic_on;
  int req_percent;
  int launch_percent;
  int misc_percent;
  int cnt_percent;
  int mcast_percent;
  int cls_percent;
  iclass_t class_list[$];
  int queue_span;
  qid_t queue_list[$];
  bit lossless_list_only;
  int max_held;

  // model timeline of xoff, checked against o_xoff with a lag
  localparam int unsigned XOFF_CHECK_LAG = 24;

  typedef struct {
    longint cycle;
    longint deadline;
    bit state;
  } xoff_event_t;

  typedef struct {
    longint cycle;
    logic [NUM_ICLASS-1:0] value;
  } xoff_sample_t;

  bit xoff_track_on;
  bit xoff_base[NUM_ICLASS];
  longint xoff_base_since[NUM_ICLASS];
  xoff_event_t xoff_log[NUM_ICLASS][$];
  xoff_sample_t xoff_samples[$];
  logic [NUM_ICLASS-1:0] xoff_last_sample;
  int xoff_samples_checked;
  longint xoff_rise_latency_max;
  longint xoff_fall_latency_max;

  // usage watches of the review tests
  bit pool_watch_on;
  longint pool_peak[NUM_POOLS];
  bit class_watch_on;
  iclass_t watch_class;
  longint watch_shared_last;
  longint watch_hdrm_peak;
  int dut_drop_reasons[8];

  // class releases of multicast packets on their own input
  typedef struct {
    longint   due;
    cls_rel_t cls;
  } cls_todo_t;

  cls_todo_t forced_cls[$];
  int cls_sent;
  int cls_meets_launch;
  int cls_meets_misc;
  int cls_beside_launch;
  int dut_lossless_drops;
  drop_reason_e dut_last_reason;
  qid_t cnt_read_qids[$];
  cell_cnt_t read_onchip[NUM_QUEUES];
  cell_cnt_t read_min[NUM_QUEUES];
  cell_cnt_t read_dram[NUM_QUEUES];

  task automatic fail(string what);
    errors++;
    $error("[%0d] %s", cycle, what);
  endtask

  function automatic string dec_str(decision_e d, drop_reason_e r, charge_e c);
    return $sformatf("%s/%s/%s", d.name(), r.name(), c.name());
  endfunction

  // -------- model side of the checks

  // a charge counts from the cycle after its decision, a release from
  // REL_LAT_MAX after its launch, and xoff follows within XOFF_LAT_MAX
  function automatic void log_xoff_event(iclass_t k, longint at, longint deadline);
    xoff_event_t e;
    if (!xoff_track_on) return;
    e.cycle = at;
    e.deadline = deadline;
    e.state = model.xoff_state[k];
    xoff_log[k].push_back(e);
  endfunction

  function automatic void apply_rfe(rel_rec_t r_in);
    rel_rec_t r;
    r = r_in;
    r.granted = model.rfe_apply(r.rfe, r.dram_before);
    if (r.rfe.kind == RFE_RESERVE) begin
      if (!rsv_answer.exists(r.seq)) begin
        fail($sformatf("reservation of q %0d accepted at %0d has no answer", r.rfe.qid, r.cycle));
      end else if (rsv_answer[r.seq] != r.granted) begin
        fail($sformatf(
             "reservation of %0d cells (loan %0b) of q %0d at %0d: expected %s, got %s, R %0d of %0d",
             r.rfe.cells,
             r.rfe.loan,
             r.rfe.qid,
             r.cycle,
             r.granted ? "grant" : "refusal",
             rsv_answer[r.seq] ? "grant" : "refusal",
             model.refill_used - (r.granted ? r.rfe.cells : 0),
             model.refill_size
             ));
      end
      if (rsv_answer.exists(r.seq)) rsv_answer.delete(r.seq);
      rsv_checked++;
      if (r.granted) rsv_grants++;
    end
    recent_rel.push_back(r);
  endfunction

  function automatic void apply_release(rel_rec_t r_in);
    rel_rec_t r;
    longint   h_model;
    longint   early;
    r = r_in;
    if (r.is_rfe) begin
      apply_rfe(r);
      return;
    end
    if (r.is_read) begin
      model.credit_read(r.read);
      recent_rel.push_back(r);
      return;
    end
    // a headroom split next to a headroom charge of the same class may be
    // taken before or after that charge
    early = 0;
    foreach (hdrm_charges[i]) begin
      if (hdrm_charges[i].iclass == r.rel.iclass &&
          hdrm_charges[i].cycle >= r.cycle - 8 && hdrm_charges[i].cycle <= r.cycle + 8) begin
        early += hdrm_charges[i].cells;
      end
    end
    if (r.is_cls) h_model = model.credit_class(r.rel.iclass, r.rel.cells);
    else h_model = model.credit(r.rel);
    if (r.rel.class_release) begin
      log_xoff_event(r.rel.iclass, r.cycle, r.cycle + REL_LAT_MAX + XOFF_LAT_MAX);
    end
    if (r.rel.class_release && early != 0) begin
      longint h_other;
      longint base;
      base = model.hdrm_used[r.rel.iclass] + h_model - early;
      if (base < 0) base = 0;
      h_other = (base < r.rel.cells) ? base : r.rel.cells;
      if (h_other != h_model) loose_class[r.rel.iclass] = 1;
    end
    r.hdrm_part = h_model;
    recent_rel.push_back(r);
  endfunction

  function automatic void apply_pending(longint until_cycle);
    while (pending_rel.size() > 0 && pending_rel[0].cycle < until_cycle) begin
      apply_release(pending_rel.pop_front());
    end
    while (recent_rel.size() > 0 && recent_rel[0].cycle < until_cycle - 2 * window) begin
      void'(recent_rel.pop_front());
    end
    while (hdrm_charges.size() > 0 && hdrm_charges[0].cycle < until_cycle - 32) begin
      void'(hdrm_charges.pop_front());
    end
  endfunction

  function automatic bit same_dec(exp_dec_t e, adm_dec_t d);
    if (e.decision != d.decision || e.reason != d.reason) return 0;
    if (e.pool != d.pool || e.lossless != d.lossless) return 0;
    if (e.admit && e.charge != d.charge) return 0;
    if (e.spill != d.spill) return 0;
    return 1;
  endfunction

  function automatic bit same_exp(exp_dec_t a, exp_dec_t b);
    if (a.decision != b.decision || a.reason != b.reason) return 0;
    if (a.admit && a.charge != b.charge) return 0;
    if (a.spill != b.spill) return 0;
    return 1;
  endfunction

  task automatic check_decision(req_rec_t r, adm_dec_t got);
    view_t v;
    exp_dec_t first;
    exp_dec_t cand;
    exp_dec_t taken;
    bit matched;
    bit all_same;
    int n_recent;
    bit class_charge;

    apply_pending(r.cycle + 1);
    v = model.view_of(r.req);
    first = model.decide(r.req, v, model.lfsr, r.qcfg);
    matched = same_dec(first, got);
    all_same = 1;
    taken = first;

    // outcomes for releases the decision may not have seen yet: the newest
    // releases unseen whole, or only their queue part
    n_recent = 0;
    for (int i = recent_rel.size() - 1; i >= 0; i--) begin
      if (recent_rel[i].cycle < r.cycle - window) break;
      n_recent++;
    end
    for (int whole = 0; whole <= n_recent; whole++) begin
      for (int part = whole; part <= n_recent && part <= whole + 4; part++) begin
        view_t u;
        if (whole == 0 && part == 0) continue;
        u = v;
        for (int i = 0; i < part; i++) begin
          if (recent_rel[recent_rel.size()-1-i].is_rfe) begin
            model.unsee_rfe(u, r.req, recent_rel[recent_rel.size()-1-i], 1, i < whole);
          end else begin
            model.unsee(u, r.req, recent_rel[recent_rel.size()-1-i], 1, i < whole);
          end
        end
        cand = model.decide(r.req, u, model.lfsr, r.qcfg);
        if (!same_exp(cand, first)) all_same = 0;
        if (!matched && same_dec(cand, got)) begin
          matched = 1;
          taken   = cand;
        end
      end
    end

    if (!matched && loose_class[r.req.iclass]) begin
      checked_loose++;
      matched = 1;
      all_same = 0;
      taken.admit = got.decision != DEC_DROP;
      taken.decision = got.decision;
      taken.reason = got.reason;
      taken.charge = got.charge;
      taken.pool = got.pool;
      taken.lossless = got.lossless;
      taken.spill = got.spill;
    end

    if (!matched) begin
      fail($sformatf(
           "q %0d class %0d cells %0d accepted at %0d: expected %s spill %0b, got %s spill %0b (O %0d M %0d P %0d S %0d H %0d D %0d)",
           r.req.qid,
           r.req.iclass,
           r.req.cells,
           r.cycle,
           dec_str(
               first.decision, first.reason, first.charge
           ),
           first.spill,
           dec_str(
               got.decision, got.reason, got.charge
           ),
           got.spill,
           model.onchip[r.req.qid],
           model.min_used[r.req.qid],
           model.pool_used[first.pool],
           model.shared_used[r.req.iclass],
           model.hdrm_used[r.req.iclass],
           model.desc_used
           ));
      // follow the design so one fault is reported once
      taken.admit = got.decision != DEC_DROP;
      taken.decision = got.decision;
      taken.reason = got.reason;
      taken.charge = got.charge;
      taken.spill = got.spill;
    end else if (all_same) begin
      checked_exact++;
    end else begin
      checked_either++;
    end

    if (r.expect_admit >= 0 && int'(got.decision != DEC_DROP) != r.expect_admit) begin
      fail($sformatf(
           "q %0d cells %0d: directed case expects %s, got %s",
           r.req.qid,
           r.req.cells,
           r.expect_admit ? "admit" : "drop",
           got.decision.name()
           ));
    end

    model.lfsr_step();
    class_charge = model.charge(r.req, taken);
    if (class_charge) log_xoff_event(r.req.iclass, r.cycle, r.cycle + 1 + XOFF_LAT_MAX);
    if (pool_watch_on && taken.admit && taken.charge == CHG_POOL &&
        model.pool_used[taken.pool] > model.pool_size[taken.pool]) begin
      fail($sformatf(
           "q %0d accepted at %0d takes pool %0d to %0d, above its size %0d",
           r.req.qid,
           r.cycle,
           taken.pool,
           model.pool_used[taken.pool],
           model.pool_size[taken.pool]
           ));
    end
    if (taken.admit) begin
      held_t h;
      admits++;
      if (taken.decision == DEC_MARK) marks++;
      if (taken.spill) spill_flags++;
      h.req = r.req;
      h.dec = taken;
      h.packet = r.packet;
      h.cells_left = r.req.cells;
      held.push_back(h);
      packets[r.packet].held++;
      if (class_charge) packets[r.packet].class_charged = 1;
      if (class_charge && taken.charge == CHG_HDRM) begin
        hdrm_charge_t c;
        c.cycle  = r.cycle;
        c.iclass = r.req.iclass;
        c.cells  = r.req.cells;
        hdrm_charges.push_back(c);
      end
    end else begin
      drops++;
      drop_reasons[taken.reason]++;
    end
    packets[r.packet].decided++;
  endtask

  function automatic cell_cnt_t dram_view(longint cells);
    return (cells > 'h1FFFF) ? cell_cnt_t'('h1FFFF) : cell_cnt_t'(cells);
  endfunction

  task automatic check_count(cnt_rec_t c, cell_cnt_t onchip, cell_cnt_t min, cell_cnt_t dram);
    longint o;
    longint m;
    bit ok;
    bit dram_ok;
    longint dq;
    apply_pending(c.cycle + 1);
    o = model.onchip[c.qid];
    m = model.min_used[c.qid];
    ok = (onchip == cell_cnt_t'(o)) && (min == cell_cnt_t'(m));
    dq = model.dram_q[c.qid];
    dram_ok = dram == dram_view(dq);
    for (int i = recent_rel.size() - 1; i >= 0; i--) begin
      rel_rec_t r;
      r = recent_rel[i];
      if (r.cycle < c.cycle - window) break;
      if (r.is_rfe && r.rfe.qid == c.qid && r.rfe.kind != RFE_CLASS) begin
        if (r.rfe.kind == RFE_RESERVE && r.granted) o -= r.rfe.cells;
        if (r.rfe.kind == RFE_COMMIT) o += r.rfe.cells;
        if (r.rfe.kind == RFE_ABANDON) o += r.rfe.big;
        dq = r.dram_before;
      end else if (r.is_read && r.read.qid == c.qid) begin
        o += r.read.cells;
        m += r.read.min_cells;
      end else if (!r.is_rfe && !r.is_cls && !r.is_read && r.rel.qid == c.qid) begin
        if (!r.rel.spill) begin
          o += r.rel.cells;
          if (r.rel.charge == CHG_MIN) m += r.rel.cells;
        end
        if (r.rel.spill) dq -= r.rel.cells;
      end
      if (dram == dram_view(dq)) dram_ok = 1;
      if ((onchip == cell_cnt_t'(o)) && (min == cell_cnt_t'(m))) ok = 1;
    end
    checked_counts++;
    if (!ok || !dram_ok) begin
      fail($sformatf(
           "counter read q %0d at %0d: expected O %0d M %0d DQ %0d, got O %0d M %0d DQ %0d",
           c.qid,
           c.cycle,
           model.onchip[c.qid],
           model.min_used[c.qid],
           model.dram_q[c.qid],
           onchip,
           min,
           dram
           ));
    end
  endtask

  // status outputs once nothing is in flight
  task automatic check_status(string where);
    apply_pending(cycle + 1);
    for (int p = 0; p < NUM_POOLS; p++) begin
      if (pool_used[p] != cell_cnt_t'(model.pool_used[p])) begin
        fail($sformatf(
             "%s: pool %0d used %0d, expected %0d", where, p, pool_used[p], model.pool_used[p]));
      end
    end
    if (desc_used != CELL_CNT_W'(model.desc_used)) begin
      fail($sformatf("%s: descriptors %0d, expected %0d", where, desc_used, model.desc_used));
    end
    if (refill_used != cell_cnt_t'(model.refill_used)) begin
      fail($sformatf("%s: refill pool %0d, expected %0d", where, refill_used, model.refill_used));
    end
    if (dram_lost != model.dram_lost) begin
      fail($sformatf("%s: dram lost %0b, expected %0b", where, dram_lost, model.dram_lost));
    end
    if (dram_lost_pulses != abandons_taken) begin
      fail($sformatf(
           "%s: %0d dram lost pulses for %0d abandons", where, dram_lost_pulses, abandons_taken));
    end
    for (int k = 0; k < NUM_ICLASS; k++) begin
      if (dram_cells_class[k] != dram_view(model.dram_k[k])) begin
        fail($sformatf(
             "%s: class %0d dram cells %0d, expected %0d",
             where,
             k,
             dram_cells_class[k],
             model.dram_k[k]
             ));
      end
    end
    for (int k = 0; k < NUM_ICLASS; k++) begin
      longint total;
      total = model.shared_used[k] + model.hdrm_used[k];
      if (loose_class[k]) begin
        if (longint'(iclass_shared[k]) + longint'(iclass_hdrm[k]) != total) begin
          fail($sformatf(
               "%s: class %0d shared+headroom %0d, expected %0d",
               where,
               k,
               iclass_shared[k] + iclass_hdrm[k],
               total
               ));
        end
        model.shared_used[k] = iclass_shared[k];
        model.hdrm_used[k] = iclass_hdrm[k];
        loose_class[k] = 0;
      end else if (iclass_shared[k] != 16'(model.shared_used[k]) ||
                   iclass_hdrm[k] != 16'(model.hdrm_used[k])) begin
        fail($sformatf(
             "%s: class %0d shared %0d headroom %0d, expected %0d %0d",
             where,
             k,
             iclass_shared[k],
             iclass_hdrm[k],
             model.shared_used[k],
             model.hdrm_used[k]
             ));
      end
      if (!model.lossless[k] && xoff[k]) begin
        fail($sformatf("%s: xoff of lossy class %0d", where, k));
      end
      if (model.lossless[k] && model.shared_used[k] >= model.xoff_th[k] && !xoff[k]) begin
        fail($sformatf("%s: class %0d at %0d cells without xoff", where, k, model.shared_used[k]));
      end
      if (model.lossless[k] && model.shared_used[k] < model.xon_th[k] && xoff[k]) begin
        fail($sformatf("%s: class %0d at %0d cells still in xoff", where, k, model.shared_used[k]));
      end
    end
  endtask

  // -------- monitors

  bit req_taken;
  bit misc_taken;
  bit cnt_taken;
  bit rfe_taken;
  bit occ_taken;
  bit read_taken;

  function automatic void add_refilled(qid_t q, int cells);
    held_t h;
    int id;
    id = next_packet++;
    packets[id] = '{copies: 1, decided: 1, held: 1, class_charged: 0};
    h.req = '0;
    h.req.qid = q;
    h.req.cells = pkt_cells_t'(cells);
    h.dec.admit = 1;
    h.dec.decision = DEC_ADMIT;
    h.dec.reason = DROP_NONE;
    h.dec.charge = CHG_REFILL;
    h.dec.pool = '0;
    h.dec.lossless = 0;
    h.dec.spill = 0;
    h.packet = id;
    h.cells_left = cells;
    held.push_back(h);
  endfunction

  task automatic check_occ(occ_rec_t o);
    occ_reads++;
    if (last_touch[o.qid] >= o.cycle - (ADM_LAT + REL_LAT_MAX)) return;
    apply_pending(o.cycle - 1);
    occ_checked++;
    if (occ_onchip != cell_cnt_t'(model.onchip[o.qid]) || occ_dram != dram_view(
            model.dram_q[o.qid]
        )) begin
      fail($sformatf(
           "occupancy read q %0d at %0d: expected O %0d DQ %0d, got O %0d DQ %0d",
           o.qid,
           o.cycle,
           model.onchip[o.qid],
           model.dram_q[o.qid],
           occ_onchip,
           occ_dram
           ));
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    req_taken  = 0;
    misc_taken = 0;
    cnt_taken  = 0;
    rfe_taken  = 0;
    occ_taken  = 0;
    read_taken = 0;
    if (rst_n) begin
      if (rfe_valid && rfe_ready) begin
        rel_rec_t r;
        r.cycle = cycle;
        r.rel = '0;
        r.hdrm_part = 0;
        r.is_rfe = 1;
        r.rfe = rfe;
        r.seq = rfe_seq++;
        r.granted = 0;
        r.dram_before = 0;
        pending_rel.push_back(r);
        last_rel_cycle = cycle;
        rfe_taken = 1;
        rfe_accepts[rfe.kind]++;
        if (rfe.kind != RFE_CLASS) last_touch[rfe.qid] = cycle;
        if (rfe.kind == RFE_RESERVE) begin
          rsv_wait_seq = r.seq;
          rsv_expect_cycle = cycle + 1;
        end
        if (rfe.kind == RFE_ABANDON) begin
          abandons_taken++;
          abandon_pending[rfe.qid] = 0;
        end
        if (rfe.kind == RFE_COMMIT && commit_counts.size() > 0) begin
          int n;
          n = commit_counts.pop_front();
          for (int i = 0; i < n; i++) add_refilled(rfe.qid, commit_sizes.pop_front());
        end
      end
      if (rfe_valid && !rfe_ready && !rel_launch_valid && !rel_spill_valid && init_done) begin
        fail("refill event refused in a cycle with no launch or read release");
      end
      if (rel_spill_valid && !rel_spill_ready && !rel_launch_valid && init_done) begin
        fail("read release refused in a cycle with no launch release");
      end
      if (rel_spill_valid && rel_spill_ready) begin
        rel_rec_t r;
        r.cycle = cycle;
        r.rel = '0;
        r.hdrm_part = 0;
        r.is_read = 1;
        r.read = rel_spill;
        pending_rel.push_back(r);
        last_rel_cycle = cycle;
        last_touch[rel_spill.qid] = cycle;
        read_taken = 1;
        reads_sent++;
        if (rfe_valid) reads_before_rfe++;
      end
      if (rsv_resp_valid) begin
        if (rsv_expect_cycle != cycle) fail("reservation answer not in the cycle after acceptance");
        rsv_answer[rsv_wait_seq] = rsv_ok;
        last_rsv_ok = rsv_ok;
        rsv_pending = 0;
        if (agent_rsv && rsv_ok) bursts[agent_rsv_qid].push_back(agent_rsv_cells);
        agent_rsv = 0;
      end else if (rsv_expect_cycle == cycle) begin
        fail("reservation not answered in the cycle after acceptance");
      end
      if (dram_lost_set) dram_lost_pulses++;
      if (occ_rd_valid && occ_rd_ready) begin
        occ_rec_t o;
        o.cycle = cycle;
        o.qid   = occ_rd_qid;
        o.exact = cycle - last_touch[occ_rd_qid] > ADM_LAT + REL_LAT_MAX;
        occ_inflight.push_back(o);
        occ_taken = 1;
      end
      if (occ_resp_valid) begin
        if (occ_inflight.size() == 0) begin
          fail("occupancy answer without a read");
        end else begin
          occ_rec_t o;
          o = occ_inflight.pop_front();
          if (o.cycle != cycle - 2) fail("occupancy answer not two cycles after its read");
          check_occ(o);
        end
      end
      if (occ_inflight.size() > 0 && occ_inflight[0].cycle < cycle - 2) begin
        fail("occupancy read not answered");
        void'(occ_inflight.pop_front());
      end
      if (req_valid && req_ready) begin
        req_rec_t r;
        r = issued.pop_front();
        r.cycle = cycle;
        r.qcfg = qcfg_table[r.req.qid];
        r.epoch = cfg_epoch;
        if (commit_armed && r.packet >= commit_first) begin
          commit_accepts.push_back(cycle);
          if (r.packet == commit_first + 1) commit_slot = cycle;
        end
        inflight.push_back(r);
        req_taken = 1;
        last_touch[r.req.qid] = cycle;
        if (last_accept_cycle == cycle - 1 && last_accept_qid == r.req.qid) back_to_back++;
        last_accept_cycle = cycle;
        last_accept_qid   = r.req.qid;
      end
      if (cnt_rd_valid && cnt_rd_ready) begin
        cnt_rec_t c;
        c.cycle = cycle;
        c.qid   = cnt_rd_qid;
        cnt_inflight.push_back(c);
        cnt_taken = 1;
      end
      if (rel_launch_valid) begin
        rel_rec_t r;
        r.cycle = cycle;
        r.rel = rel_launch;
        r.hdrm_part = 0;
        pending_rel.push_back(r);
        last_rel_cycle = cycle;
        last_touch[rel_launch.qid] = cycle;
      end
      if (cls_rel_valid) begin
        rel_rec_t r;
        r.cycle = cycle;
        r.rel = '0;
        r.rel.iclass = cls_rel.iclass;
        r.rel.cells = cls_rel.cells;
        r.rel.class_release = 1'b1;
        r.hdrm_part = 0;
        r.is_cls = 1;
        pending_rel.push_back(r);
        last_rel_cycle = cycle;
        cls_sent++;
        if (rel_launch_valid && rel_launch.class_release && rel_launch.iclass == cls_rel.iclass) begin
          cls_meets_launch++;
        end else if (rel_misc_valid && rel_misc_ready && rel_misc.class_release &&
                     rel_misc.iclass == cls_rel.iclass) begin
          cls_meets_misc++;
        end else if (rel_launch_valid && rel_launch.class_release) begin
          cls_beside_launch++;
        end
      end
      if (rel_misc_valid && rel_misc_ready) begin
        rel_rec_t r;
        r.cycle = cycle;
        r.rel = rel_misc;
        r.hdrm_part = 0;
        pending_rel.push_back(r);
        last_rel_cycle = cycle;
        last_touch[rel_misc.qid] = cycle;
        misc_taken = 1;
      end
      if (dec_valid) begin
        if (inflight.size() == 0) begin
          fail("decision without a request");
        end else begin
          req_rec_t r;
          r = inflight.pop_front();
          use_epoch(r.epoch);
          if (drop_valid && (drop_qid != r.req.qid || drop_lossless != model.lossless[r.req.iclass]))
          begin
            fail("drop pulse names the wrong queue or mode");
          end
          if (mark_valid && mark_qid != r.req.qid) fail("mark pulse names the wrong queue");
          check_decision(r, dec);
        end
      end
      if (drop_valid != (dec_valid && dec.decision == DEC_DROP) ||
          mark_valid != (dec_valid && dec.decision == DEC_MARK)) begin
        fail("drop or mark pulse does not match the decision");
      end
      if (cnt_rd_resp_valid) begin
        if (cnt_inflight.size() == 0) fail("counter answer without a read");
        else check_count(cnt_inflight.pop_front(), cnt_rd_onchip, cnt_rd_min, cnt_rd_dram);
      end
      if (cycle > max_cycles) begin
        fail($sformatf("watchdog: test %s still running after %0d cycles", test_name, max_cycles));
        $fatal(1, "tb_admit: FAIL, test %s stopped by the watchdog", test_name);
      end
    end
  end

  // xoff must follow the shared count, with hysteresis, within the bound
  logic [NUM_ICLASS-1:0] xoff_seen;
  logic [NUM_ICLASS-1:0] xoff_expect;
  int xoff_stable[NUM_ICLASS];

  always @(posedge clk) begin
    xoff_seen <= xoff;
    for (int k = 0; k < NUM_ICLASS; k++) begin
      logic next_state;
      if (!rst_n || !model.lossless[k]) begin
        next_state = 0;
      end else if (iclass_shared[k] >= iclass_cfg[k].xoff) begin
        next_state = 1;
      end else if (iclass_shared[k] < iclass_cfg[k].xon) begin
        next_state = 0;
      end else begin
        next_state = xoff_expect[k];
      end
      xoff_expect[k] <= next_state;
      xoff_stable[k] <= (next_state == xoff_expect[k]) ? xoff_stable[k] + 1 : 0;
      if (rst_n && xoff[k] && !xoff_seen[k]) xoff_edges++;
      if (rst_n && xoff_stable[k] >= XOFF_LAT_MAX && xoff[k] != xoff_expect[k]) begin
        fail($sformatf(
             "class %0d xoff %0b, shared count says %0b for %0d cycles",
             k,
             xoff[k],
             xoff_expect[k],
             xoff_stable[k]
             ));
      end
    end
  end

  // xoff against the model timeline, once every event up to the sample is known
  task automatic check_xoff_sample(xoff_sample_t sample);
    xoff_samples_checked++;
    for (int k = 0; k < NUM_ICLASS; k++) begin
      bit seen;
      bit allowed;
      seen = sample.value[k];
      while (xoff_log[k].size() > 0 && xoff_log[k][0].deadline <= sample.cycle) begin
        if (xoff_log[k][0].state != xoff_base[k]) xoff_base_since[k] = xoff_log[k][0].cycle;
        xoff_base[k] = xoff_log[k][0].state;
        void'(xoff_log[k].pop_front());
      end
      allowed = seen == xoff_base[k];
      for (int i = 0; i < xoff_log[k].size(); i++) begin
        if (xoff_log[k][i].cycle > sample.cycle) break;
        if (xoff_log[k][i].state == seen) allowed = 1;
      end
      if (!allowed) begin
        fail($sformatf(
             "class %0d xoff %0b at cycle %0d, the model allows only %0b",
             k,
             seen,
             sample.cycle,
             xoff_base[k]
             ));
      end

      // edge latency for the report
      if (seen != xoff_last_sample[k]) begin
        longint latency;
        bit previous;
        latency  = -1;
        previous = xoff_base[k];
        for (int i = 0; i < xoff_log[k].size() && latency < 0; i++) begin
          if (xoff_log[k][i].cycle > sample.cycle) break;
          if (xoff_log[k][i].state == seen && previous != seen) begin
            latency = sample.cycle - xoff_log[k][i].cycle;
          end
          previous = xoff_log[k][i].state;
        end
        if (latency < 0 && seen == xoff_base[k]) latency = sample.cycle - xoff_base_since[k];
        if (seen && latency > xoff_rise_latency_max) xoff_rise_latency_max = latency;
        if (!seen && latency > xoff_fall_latency_max) xoff_fall_latency_max = latency;
      end
    end
    xoff_last_sample = sample.value;
  endtask

  always @(posedge clk) begin
    if (rst_n && xoff_track_on) begin
      xoff_sample_t sample;
      sample.cycle = cycle;
      sample.value = xoff;
      xoff_samples.push_back(sample);
      apply_pending(cycle - XOFF_CHECK_LAG + 1);
      while (xoff_samples.size() > 0 && xoff_samples[0].cycle <= cycle - XOFF_CHECK_LAG) begin
        check_xoff_sample(xoff_samples.pop_front());
      end
    end
  end

  // pool and class usage seen at the outputs every cycle
  always @(posedge clk) begin
    if (rst_n && pool_watch_on) begin
      for (int p = 0; p < NUM_POOLS; p++) begin
        if (longint'(pool_used[p]) > pool_peak[p]) pool_peak[p] = pool_used[p];
        if (longint'(pool_used[p]) > model.pool_size[p]) begin
          fail($sformatf(
               "pool %0d used %0d, above its size %0d", p, pool_used[p], model.pool_size[p]));
        end
      end
    end
    if (rst_n && class_watch_on) begin
      longint shared_now;
      longint hdrm_now;
      shared_now = iclass_shared[watch_class];
      hdrm_now   = iclass_hdrm[watch_class];
      if (shared_now < watch_shared_last && hdrm_now != 0) begin
        fail($sformatf(
             "class %0d shared fell from %0d to %0d with %0d headroom cells still held",
             watch_class,
             watch_shared_last,
             shared_now,
             hdrm_now
             ));
      end
      if (hdrm_now > watch_hdrm_peak) watch_hdrm_peak = hdrm_now;
      watch_shared_last = shared_now;
    end
  end

  // decisions and counter reads as the design gives them
  always @(posedge clk) begin
    if (rst_n) begin
      if (dec_valid) dut_last_spill = dec.spill;
      if (dec_valid && dec.decision == DEC_DROP) begin
        dut_drop_reasons[dec.reason]++;
        dut_last_reason = dec.reason;
        if (dec.lossless) dut_lossless_drops++;
      end
      if (cnt_rd_valid && cnt_rd_ready) cnt_read_qids.push_back(cnt_rd_qid);
      if (cnt_rd_resp_valid && cnt_read_qids.size() > 0) begin
        qid_t q;
        q = cnt_read_qids.pop_front();
        read_onchip[q] = cnt_rd_onchip;
        read_min[q] = cnt_rd_min;
        read_dram[q] = cnt_rd_dram;
      end
    end
  end

  // -------- drivers, on the falling edge

  function automatic adm_req_t make_req(qid_t q, iclass_t k, int cells, bit first, bit last);
    adm_req_t r;
    r = '0;
    r.qid = q;
    r.iclass = k;
    r.cells = pkt_cells_t'(cells);
    r.bytes = pkt_bytes_t'(cells * CELL_BYTES - rng.range(0, CELL_BYTES - 1));
    if (r.bytes < pkt_bytes_t'(MIN_PKT_BYTES)) r.bytes = pkt_bytes_t'(MIN_PKT_BYTES);
    r.ecn_capable = rng.chance(50);
    r.first_copy  = first;
    r.last_copy   = last;
    return r;
  endfunction

  function automatic int random_cells();
    int pick;
    pick = rng.range(0, 99);
    if (pick < 50) return 1;
    if (pick < 80) return rng.range(2, 24);
    if (pick < 95) return rng.range(25, 143);
    return MAX_PKT_CELLS;
  endfunction

  function automatic qid_t random_queue();
    if (queue_list.size() > 0) return queue_list[rng.range(0, queue_list.size()-1)];
    return qid_t'(rng.range(0, queue_span - 1));
  endfunction

  function automatic iclass_t random_class();
    iclass_t k;
    if (class_list.size() > 0) return class_list[rng.range(0, class_list.size()-1)];
    for (int tries = 0; tries < 64; tries++) begin
      k = iclass_t'(rng.range(0, NUM_ICLASS - 1));
      if (!lossless_list_only || model.lossless[k]) return k;
    end
    return k;
  endfunction

  // queue one packet (one request per copy) for the request driver
  function automatic void queue_packet(qid_t q, iclass_t k, int cells, int copies,
                                       int expect_admit);
    int id;
    id = next_packet++;
    packets[id] = '{copies: copies, decided: 0, held: 0, class_charged: 0};
    for (int c = 0; c < copies; c++) begin
      req_rec_t r;
      r.cycle = 0;
      r.req = make_req((c == 0) ? q : random_queue(), k, cells, c == 0, c == copies - 1);
      r.packet = id;
      r.expect_admit = expect_admit;
      issued.push_back(r);
    end
  endfunction

  // directed releases and counter reads go through the driver
  adm_rel_t forced_rel[$];
  qid_t forced_cnt[$];
  bit drain_mode;

  // a copy can leave once every copy of its packet is decided
  function automatic int pick_held(bit unicast_only, int min_cells);
    int start;
    if (held.size() == 0) return -1;
    start = rng.range(0, held.size() - 1);
    for (int i = 0; i < held.size(); i++) begin
      int j;
      j = (start + i) % held.size();
      if (packets[held[j].packet].decided != packets[held[j].packet].copies) continue;
      if (unicast_only && packets[held[j].packet].copies != 1) continue;
      if (unicast_only && held[j].dec.charge == CHG_REFILL) continue;
      if (held[j].cells_left < min_cells) continue;
      return j;
    end
    return -1;
  endfunction

  function automatic adm_rel_t release_of(int j, int cells, bit whole);
    adm_rel_t r;
    packet_t  p;
    p = packets[held[j].packet];
    r = '0;
    r.qid = held[j].req.qid;
    r.iclass = held[j].req.iclass;
    r.pool = held[j].dec.pool;
    r.charge = held[j].dec.charge;
    r.cells = pkt_cells_t'(cells);
    r.lossless = held[j].dec.lossless;
    r.desc = whole;
    // the class is released with the last copy to leave
    r.class_release = p.class_charged && (!whole || p.held == 1);
    return r;
  endfunction

  // spill engine and refill as the testbench plays them
  function automatic void agent_spill(adm_rel_t r);
    chunk_t c;
    owed_t  o;
    c.iclass = r.iclass;
    c.cells  = r.cells;
    seg[r.qid].push_back(c);
    agent_dq[r.qid] += r.cells;
    spill_pops++;
    o.cells = r.cells;
    o.min   = r.charge == CHG_MIN;
    o.pool  = r.pool;
    if (owed[r.qid].size() == 0) owed_queues.push_back(r.qid);
    owed[r.qid].push_back(o);
  endfunction

  // the spill engine's read release of one block: the oldest popped cells of one queue,
  // cutting a packet where the block ends
  function automatic spill_rel_t read_release(qid_t q);
    spill_rel_t r;
    int want;
    r = '0;
    r.qid = q;
    want = rng.chance(20) ? rng.range(1, 400) : rng.range(1, 31);
    while (want > 0 && owed[q].size() > 0) begin
      int take;
      take = (owed[q][0].cells < want) ? owed[q][0].cells : want;
      r.cells += spill_rel_cnt_t'(take);
      if (owed[q][0].min) r.min_cells += spill_rel_cnt_t'(take);
      else r.pool_cells[owed[q][0].pool] += spill_rel_cnt_t'(take);
      owed[q][0].cells -= take;
      if (owed[q][0].cells == 0) void'(owed[q].pop_front());
      want -= take;
    end
    return r;
  endfunction

  function automatic rf_evt_t rfe_of(rf_evt_e kind, qid_t q);
    rf_evt_t e;
    e = '0;
    e.kind = kind;
    e.qid = q;
    return e;
  endfunction

  // class releases of a burst are sent before its commit
  function automatic void agent_commit(qid_t q);
    int r;
    int m;
    int a;
    int left;
    rf_evt_t e;
    r = bursts[q].pop_front();
    m = (agent_dq[q] < r) ? int'(agent_dq[q]) : r;
    if (m > 1 && rng.chance(20)) m = rng.range(1, m);
    left = m;
    while (left > 0) begin
      int take;
      take = (seg[q][0].cells < left) ? seg[q][0].cells : left;
      e = rfe_of(RFE_CLASS, q);
      e.iclass = seg[q][0].iclass;
      e.landed = burst_cells_t'(take);
      agent_todo.push_back(e);
      seg[q][0].cells -= take;
      if (seg[q][0].cells == 0) void'(seg[q].pop_front());
      left -= take;
    end
    agent_dq[q] -= m;
    partial[q] += m;
    a = 0;
    if (m > 0 && (agent_dq[q] == 0 || rng.chance(60))) begin
      a = (partial[q] + MAX_PKT_CELLS - 1) / MAX_PKT_CELLS;
      if (agent_dq[q] != 0) a = rng.range(1, a + 1);
      if (a > m) a = m;
      for (int i = 0; i < a; i++) begin
        int size;
        size = (partial[q] + (a - i) - 1) / (a - i);
        if (size > MAX_PKT_CELLS) size = MAX_PKT_CELLS;
        if (i < a - 1 && size > 1 && rng.chance(50)) size = rng.range(1, size);
        if (size > partial[q] - (a - 1 - i)) size = partial[q] - (a - 1 - i);
        commit_sizes.push_back(size);
        partial[q] -= size;
      end
    end
    commit_counts.push_back(a);
    e = rfe_of(RFE_COMMIT, q);
    e.cells = burst_cells_t'(r - m);
    e.landed = burst_cells_t'(m);
    e.pkts = burst_cells_t'(a);
    agent_todo.push_back(e);
  endfunction

  function automatic void agent_abandon(qid_t q);
    rf_evt_t e;
    int big;
    big = partial[q];
    foreach (bursts[q][i]) big += bursts[q][i];
    bursts[q].delete();
    seg[q].delete();
    agent_dq[q] = 0;
    partial[q] = 0;
    e = rfe_of(RFE_ABANDON, q);
    e.big = cell_cnt_t'(big);
    agent_todo.push_back(e);
    abandon_pending[q] = 1;
  endfunction

  function automatic bit agent_busy();
    if (agent_todo.size() > 0 || rsv_pending || owed_queues.size() > 0) return 1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (agent_dq[q] != 0 || bursts[q].size() != 0) return 1;
    end
    return 0;
  endfunction

  // one new event of the agent, or nothing
  function automatic void agent_step();
    int pick;
    int start;
    pick  = rng.range(0, 99);
    start = rng.range(0, NUM_QUEUES - 1);
    for (int i = 0; i < NUM_QUEUES; i++) begin
      qid_t q;
      q = qid_t'((start + i) % NUM_QUEUES);
      if (agent_dq[q] == 0 && bursts[q].size() == 0) continue;
      if (!dram_drain && pick < abandon_percent && owed[q].size() == 0) begin
        agent_abandon(q);
        return;
      end
      if (bursts[q].size() > 0 && (pick < 50 || bursts[q].size() >= 4 ||
                                   agent_dq[q] <= 8 * bursts[q].size())) begin
        agent_commit(q);
        return;
      end
      if (bursts[q].size() < 4 && agent_dq[q] > 8 * bursts[q].size()) begin
        rf_evt_t e;
        e = rfe_of(RFE_RESERVE, q);
        e.cells = burst_cells_t'(rng.chance(25) ? 7 : 8);
        e.loan = rng.chance(30);
        rfe = e;
        rfe_valid = 1;
        rsv_pending = 1;
        agent_rsv = 1;
        agent_rsv_qid = q;
        agent_rsv_cells = e.cells;
        return;
      end
    end
  endfunction

  task automatic drive_step();
    // request
    if (req_valid && req_taken) begin
      req_valid = 0;
    end
    if (!req_valid) begin
      if (issued.size() == 0 && traffic_on && held.size() < max_held && rng.chance(
              req_percent
          )) begin
        int copies;
        copies = rng.chance(mcast_percent) ? rng.range(2, 3) : 1;
        queue_packet(random_queue(), random_class(), random_cells(), copies, -1);
      end
      if (issued.size() > 0) begin
        req = issued[0].req;
        req_valid = 1;
      end
    end

    // launch release, never held
    rel_launch_valid = 0;
    if (forced_rel.size() > 0) begin
      rel_launch = forced_rel.pop_front();
      rel_launch_valid = 1;
    end else if ((traffic_on && rng.chance(launch_percent)) || drain_mode) begin
      int j;
      j = pick_held(0, 1);
      if (j >= 0) begin
        rel_launch = release_of(j, held[j].cells_left, 1);
        rel_launch_valid = 1;
        if (!drain_mode && held[j].dec.charge != CHG_REFILL && !held[j].dec.lossless &&
            !abandon_pending[held[j].req.qid] && rng.chance(
                spill_percent
            )) begin
          rel_launch.spill = 1;
          agent_spill(rel_launch);
        end
        // the last copy of a multicast packet may hand its class to the class release input
        if (packets[held[j].packet].copies > 1 && rel_launch.class_release && rng.chance(
                cls_percent
            )) begin
          cls_todo_t c;
          c.due = cycle + rng.range(0, 3);
          c.cls.iclass = rel_launch.iclass;
          c.cls.cells = rel_launch.cells;
          forced_cls.push_back(c);
          rel_launch.class_release = 1'b0;
        end
        packets[held[j].packet].held--;
        held.delete(j);
      end
    end

    // class release, always taken
    cls_rel_valid = 0;
    if (forced_cls.size() > 0 && forced_cls[0].due <= cycle) begin
      cls_rel = forced_cls.pop_front().cls;
      cls_rel_valid = 1;
    end

    // correction release, held until taken
    if (rel_misc_valid && misc_taken) begin
      rel_misc_valid = 0;
    end
    if (!rel_misc_valid && traffic_on && rng.chance(misc_percent)) begin
      int j;
      j = pick_held(1, 2);
      if (j >= 0) begin
        int part;
        part = rng.range(1, held[j].cells_left - 1);
        rel_misc = release_of(j, part, 0);
        rel_misc_valid = 1;
        held[j].cells_left -= part;
      end
    end

    // read release of the spill engine, held until taken
    if (rel_spill_valid && read_taken) begin
      rel_spill_valid = 0;
    end
    if (!rel_spill_valid && !read_hold && owed_queues.size() > 0 &&
        (dram_drain || (traffic_on && rng.chance(
            read_percent
        )))) begin
      qid_t q;
      q = owed_queues[0];
      rel_spill = read_release(q);
      rel_spill_valid = 1;
      if (owed[q].size() == 0) void'(owed_queues.pop_front());
    end

    // counter read
    if (cnt_rd_valid && cnt_taken) begin
      cnt_rd_valid = 0;
    end
    if (!cnt_rd_valid && forced_cnt.size() > 0) begin
      cnt_rd_qid   = forced_cnt.pop_front();
      cnt_rd_valid = 1;
    end else if (!cnt_rd_valid && traffic_on && rng.chance(cnt_percent)) begin
      cnt_rd_qid   = random_queue();
      cnt_rd_valid = 1;
    end

    // refill and spill events, one reservation answer at a time
    if (rfe_valid && rfe_taken) begin
      rfe_valid = 0;
    end
    if (!rfe_valid && !rsv_pending) begin
      if (forced_rfe.size() > 0) begin
        rfe = forced_rfe.pop_front();
        rfe_valid = 1;
        rsv_pending = rfe.kind == RFE_RESERVE;
      end else if (agent_todo.size() > 0 && (dram_drain || rng.chance(70))) begin
        rfe = agent_todo.pop_front();
        rfe_valid = 1;
      end else if ((traffic_on && rng.chance(rfe_percent)) || dram_drain) begin
        agent_step();
      end
    end

    // occupancy read
    if (occ_rd_valid && occ_taken) begin
      occ_rd_valid = 0;
    end
    if (!occ_rd_valid && forced_occ.size() > 0) begin
      occ_rd_qid   = forced_occ.pop_front();
      occ_rd_valid = 1;
    end else if (!occ_rd_valid && traffic_on && rng.chance(occ_percent)) begin
      occ_rd_qid   = random_queue();
      occ_rd_valid = 1;
    end
  endtask

  bit drive_on;

  always @(negedge clk) begin
    if (!rst_n || !drive_on) begin
      req_valid = 0;
      rel_launch_valid = 0;
      cls_rel_valid = 0;
      rel_misc_valid = 0;
      rel_spill_valid = 0;
      cnt_rd_valid = 0;
      rfe_valid = 0;
      occ_rd_valid = 0;
    end else begin
      drive_step();
    end
  end

  // the flop configuration becomes active in the cycle after the commit, and the table bank
  // flips with it; both are applied at the falling edge that opens that cycle
  always @(negedge clk) begin
    if (rst_n && commit_armed && commit_slot >= 0 && cycle == commit_slot + 1) begin
      load_model_cfg(commit_next);
      push_config();
      foreach (commit_qids[i]) qcfg_table[commit_qids[i]] = commit_qcfgs[i];
      cfg_epoch++;
      epoch_cfg[cfg_epoch] = commit_next;
      model_epoch = cfg_epoch;
    end
  end

  // -------- test steps

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_quiet();
    traffic_on = 0;
    do begin
      @(posedge clk);
    end while (issued.size() != 0 || inflight.size() != 0 || cnt_inflight.size() != 0 ||
               rel_misc_valid || rel_spill_valid || rfe_valid || rsv_pending ||
               forced_rfe.size() != 0 || forced_cls.size() != 0 || cls_rel_valid || occ_rd_valid ||
               occ_inflight.size() != 0 || forced_occ.size() != 0 ||
               cycle - last_rel_cycle < QUIET_GAP);
    wait_cycles(2);
  endtask

  task automatic read_counter(qid_t q);
    forced_cnt.push_back(q);
    do @(posedge clk); while (forced_cnt.size() != 0 || cnt_rd_valid);
  endtask

  task automatic read_all_counters(int span);
    for (int q = 0; q < span; q++) begin
      read_counter(qid_t'(q));
    end
    wait_quiet();
  endtask

  // release everything the testbench still holds
  task automatic drain_all();
    traffic_on = 0;
    wait_quiet();
    drain_mode = 1;
    dram_drain = 1;
    while (held.size() > 0 || agent_busy()) @(posedge clk);
    drain_mode = 0;
    dram_drain = 0;
    wait_quiet();
  endtask

  task automatic send(qid_t q, iclass_t k, int cells, int expect_admit);
    queue_packet(q, k, cells, 1, expect_admit);
    do @(posedge clk); while (issued.size() != 0);
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 0;
    drive_on = 0;
    req_valid = 0;
    rel_launch_valid = 0;
    cls_rel_valid = 0;
    rel_misc_valid = 0;
    rel_spill_valid = 0;
    cnt_rd_valid = 0;
    repeat (cycles) @(negedge clk);
    issued.delete();
    forced_cls.delete();
    forced_rel.delete();
    forced_cnt.delete();
    inflight.delete();
    cnt_inflight.delete();
    cnt_read_qids.delete();
    pending_rel.delete();
    recent_rel.delete();
    held.delete();
    packets.delete();
    hdrm_charges.delete();
    foreach (loose_class[k]) loose_class[k] = 0;
    forced_rfe.delete();
    forced_occ.delete();
    occ_inflight.delete();
    agent_todo.delete();
    commit_counts.delete();
    commit_sizes.delete();
    rsv_answer.delete();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      seg[q].delete();
      bursts[q].delete();
      agent_dq[q] = 0;
      partial[q] = 0;
      abandon_pending[q] = 0;
      owed[q].delete();
    end
    owed_queues.delete();
    rsv_pending = 0;
    agent_rsv = 0;
    rsv_expect_cycle = -1;
    rfe_valid = 0;
    occ_rd_valid = 0;
    dram_lost_pulses = 0;
    abandons_taken = 0;
    model.reset();
  endtask

  // leave reset with a request, a counter read and an empty correction
  // already valid, so all three wait for the counters to be cleared
  task automatic leave_reset_busy();
    queue_packet(qid_t'(rng.range(0, 15)), iclass_t'(rng.range(0, NUM_ICLASS - 1)), 3, 1, -1);
    req = issued[0].req;
    req_valid = 1;
    cnt_rd_qid = qid_t'(rng.range(0, 15));
    cnt_rd_valid = 1;
    rel_misc = '0;
    rel_misc_valid = 1;
    rst_n = 1;
    drive_on = 1;
  endtask

  task automatic wait_init();
    int waited;
    waited = 0;
    while (!init_done) begin
      @(posedge clk);
      waited++;
      if (!init_done && (req_ready || cnt_rd_ready || rel_misc_ready)) begin
        fail("a port is ready before the counters are cleared");
      end
    end
    if (waited < INIT_CYCLES || waited > INIT_CYCLES + 4) begin
      fail($sformatf("init took %0d cycles, expected %0d", waited, INIT_CYCLES));
    end
    drive_on = 1;
  endtask

  // -------- configuration

  function automatic model_cfg_t save_model_cfg();
    model_cfg_t c;
    c.lossless = model.lossless;
    c.prio_pool = model.prio_pool;
    c.pool_size = model.pool_size;
    c.desc_reserve = model.desc_reserve;
    c.dyn_thresh = model.dyn_thresh;
    c.ecn_mode = model.ecn_mode;
    c.xoff_th = model.xoff_th;
    c.xon_th = model.xon_th;
    c.hdrm_th = model.hdrm_th;
    c.wred_min = model.wred_min;
    c.wred_max = model.wred_max;
    c.wred_slope = model.wred_slope;
    c.spill_en = model.spill_en;
    return c;
  endfunction

  function automatic void load_model_cfg(model_cfg_t c);
    model.lossless = c.lossless;
    model.prio_pool = c.prio_pool;
    model.pool_size = c.pool_size;
    model.desc_reserve = c.desc_reserve;
    model.dyn_thresh = c.dyn_thresh;
    model.ecn_mode = c.ecn_mode;
    model.xoff_th = c.xoff_th;
    model.xon_th = c.xon_th;
    model.hdrm_th = c.hdrm_th;
    model.wred_min = c.wred_min;
    model.wred_max = c.wred_max;
    model.wred_slope = c.wred_slope;
    model.spill_en = c.spill_en;
  endfunction

  // a decision is checked under the configuration that was active in its decision cycle
  function automatic void use_epoch(int epoch);
    if (epoch == model_epoch || !epoch_cfg.exists(epoch)) return;
    load_model_cfg(epoch_cfg[epoch]);
    model_epoch = epoch;
  endfunction

  // the model's configuration as pushed to the inputs now
  function automatic void new_epoch();
    cfg_epoch++;
    epoch_cfg[cfg_epoch] = save_model_cfg();
    model_epoch = cfg_epoch;
  endfunction

  function automatic void set_queue(qid_t q, int min_cells, int limit, int alpha, bit wred_en,
                                    int profile);
    qcfg_t c;
    c = '0;
    c.min_cells = 16'(min_cells);
    c.limit_cells = 16'(limit);
    c.alpha = ALPHA_W'(alpha);
    c.wred_en = wred_en;
    c.wred_profile = WRED_W'(profile);
    qcfg_table[q] = c;
  endfunction

  function automatic void push_config();
    glb_cfg = '0;
    glb_cfg.dyn_thresh = model.dyn_thresh;
    glb_cfg.ecn_mode = model.ecn_mode;
    glb_cfg.desc_reserve = CELL_CNT_W'(model.desc_reserve);
    for (int i = 0; i < NUM_PRIOS; i++) begin
      glb_cfg.prio_pool[i*POOL_W+:POOL_W] = pool_t'(model.prio_pool[i]);
    end
    for (int p = 0; p < NUM_POOLS; p++) begin
      glb_cfg.pool_size[p] = CELL_CNT_W'(model.pool_size[p]);
    end
    for (int k = 0; k < NUM_ICLASS; k++) begin
      glb_cfg.lossless[k/NUM_PRIOS][k%NUM_PRIOS] = model.lossless[k];
      iclass_cfg[k].xoff = 16'(model.xoff_th[k]);
      iclass_cfg[k].xon = 16'(model.xon_th[k]);
      iclass_cfg[k].headroom = 16'(model.hdrm_th[k]);
    end
    for (int w = 0; w < NUM_WRED_PROFILES; w++) begin
      wred_cfg[w].min_th = 16'(model.wred_min[w]);
      wred_cfg[w].max_th = 16'(model.wred_max[w]);
      wred_cfg[w].slope  = 16'(model.wred_slope[w]);
    end
    glb_cfg.spill_en = model.spill_en;
    refill_pool_size = CELL_CNT_W'(model.refill_size);
  endfunction

  // everything lossy, large pools, no limits
  function automatic void base_config();
    model.dyn_thresh = 0;
    model.ecn_mode = 0;
    model.desc_reserve = 1024;
    for (int i = 0; i < NUM_PRIOS; i++) model.prio_pool[i] = i % NUM_POOLS;
    for (int p = 0; p < NUM_POOLS; p++) model.pool_size[p] = 16384;
    for (int k = 0; k < NUM_ICLASS; k++) begin
      model.lossless[k] = 0;
      model.xoff_th[k]  = 'hFFFF;
      model.xon_th[k]   = 'hFFFF;
      model.hdrm_th[k]  = 0;
    end
    for (int w = 0; w < NUM_WRED_PROFILES; w++) begin
      model.wred_min[w]   = 'hFFFF;
      model.wred_max[w]   = 'hFFFF;
      model.wred_slope[w] = 0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) set_queue(qid_t'(q), 0, 'hFFFF, 0, 0, 0);
  endfunction

  function automatic void random_config();
    model.dyn_thresh = rng.chance(40);
    model.ecn_mode = rng.chance(50);
    model.desc_reserve = rng.chance(30) ? NUM_DESC - rng.range(100, 400) : rng.range(0, 2048);
    for (int i = 0; i < NUM_PRIOS; i++) model.prio_pool[i] = rng.range(0, NUM_POOLS - 1);
    for (int p = 0; p < NUM_POOLS; p++) model.pool_size[p] = rng.range(300, 4000);
    for (int k = 0; k < NUM_ICLASS; k++) begin
      model.lossless[k] = rng.chance(25);
      model.xoff_th[k]  = rng.range(50, 1500);
      model.xon_th[k]   = model.xoff_th[k] - rng.range(0, 40);
      model.hdrm_th[k]  = rng.range(0, 600);
    end
    for (int w = 0; w < NUM_WRED_PROFILES; w++) begin
      model.wred_min[w]   = rng.range(0, 300);
      model.wred_max[w]   = model.wred_min[w] + rng.range(1, 600);
      model.wred_slope[w] = rng.chance(20) ? rng.range(0, 65535) : rng.range(0, 2000);
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      set_queue(qid_t'(q), rng.chance(30) ? rng.range(1, 150) : 0, rng.range(0, 1500), rng.range(
                -6, 3), rng.chance(30), rng.range(0, NUM_WRED_PROFILES - 1));
    end
  endfunction

  // -------- tests

  task automatic test_random(int rounds);
    queue_span = 32;
    req_percent = 80;
    launch_percent = 45;
    misc_percent = 4;
    cnt_percent = 4;
    mcast_percent = 10;
    max_held = 400;
    for (int round = 0; round < rounds; round++) begin
      traffic_on = 1;
      wait_cycles(rng.range(300, 1500));
      wait_quiet();
      check_status($sformatf("round %0d", round));
      if (rng.chance(30)) begin
        traffic_on = 0;
        drain_all();
        check_status($sformatf("round %0d drained", round));
      end
    end
  endtask

  task automatic test_same_queue_burst();
    qid_t q;
    iclass_t k;
    q = qid_t'(rng.range(0, NUM_QUEUES - 1));
    k = iclass_t'(rng.range(0, NUM_ICLASS - 1));
    model.lossless[k] = 0;
    set_queue(q, 20, 300, 0, 0, 0);
    push_config();
    // back to back, one queue, decisions turn from min to pool to drop
    for (int burst = 0; burst < 20; burst++) begin
      for (int i = 0; i < 60; i++) begin
        queue_packet(q, k, rng.range(1, 12), 1, -1);
      end
      do @(posedge clk); while (issued.size() != 0);
      wait_quiet();
      read_counter(q);
      wait_quiet();
      check_status($sformatf("burst %0d", burst));
      // two queues of one class, alternating
      for (int i = 0; i < 40; i++) begin
        queue_packet(qid_t'(q ^ (i & 1)), k, rng.range(1, 8), 1, -1);
      end
      do @(posedge clk); while (issued.size() != 0);
      wait_quiet();
      drain_all();
      check_status($sformatf("burst %0d drained", burst));
    end

    // back to back inside the WRED band, marking in half the bursts
    model.wred_min[1]   = 10;
    model.wred_max[1]   = 600;
    model.wred_slope[1] = 150;
    set_queue(q, 0, 'hFFFF, 0, 1, 1);
    for (int burst = 0; burst < 10; burst++) begin
      model.ecn_mode = burst % 2;
      push_config();
      for (int i = 0; i < 80; i++) begin
        queue_packet(q, k, rng.range(1, 12), 1, -1);
      end
      do @(posedge clk); while (issued.size() != 0);
      wait_quiet();
      read_counter(q);
      wait_quiet();
      check_status($sformatf("wred burst %0d", burst));
      drain_all();
    end

    // back to back under the dynamic threshold, one queue and two queues of one pool
    model.dyn_thresh = 1;
    model.ecn_mode = 0;
    model.pool_size[model.pool_of(k)] = 1200;
    for (int burst = 0; burst < 12; burst++) begin
      set_queue(q, 0, 0, (burst % 4) - 2, 0, 0);
      set_queue(qid_t'(q ^ 1), 0, 0, (burst % 3) - 1, 0, 0);
      push_config();
      for (int i = 0; i < 80; i++) begin
        queue_packet((burst % 2 == 0) ? q : qid_t'(q ^ (i & 1)), k, rng.range(1, 16), 1, -1);
      end
      do @(posedge clk); while (issued.size() != 0);
      wait_quiet();
      check_status($sformatf("dynamic burst %0d", burst));
      drain_all();
    end
    model.dyn_thresh = 0;
    push_config();

    // back to back on a lossless class: shared up to xoff, then headroom, then drops
    model.lossless[k] = 1;
    model.xoff_th[k]  = 300;
    model.xon_th[k]   = 250;
    model.hdrm_th[k]  = 200;
    set_queue(q, 0, 'hFFFF, 0, 0, 0);
    set_queue(qid_t'(q ^ 1), 0, 'hFFFF, 0, 0, 0);
    push_config();
    for (int burst = 0; burst < 10; burst++) begin
      for (int i = 0; i < 100; i++) begin
        queue_packet(qid_t'(q ^ (i & burst & 1)), k, rng.range(1, 12), 1, -1);
      end
      do @(posedge clk); while (issued.size() != 0);
      wait_quiet();
      check_status($sformatf("lossless burst %0d", burst));
      drain_all();
    end
    model.lossless[k] = 0;
    push_config();
  endtask

  task automatic test_thresholds();
    qid_t q;
    qid_t filler;
    iclass_t k;
    int pool;
    int size;
    q = 5;
    filler = 6;
    k = 1;
    pool = model.pool_of(k);
    size = 2000;
    model.pool_size[pool] = size;
    set_queue(q, 0, 100, 0, 0, 0);
    set_queue(filler, 0, 'hFFFF, 0, 0, 0);
    push_config();

    // static limit: exactly at it, then one over
    send(q, k, 60, 1);
    send(q, k, 40, 1);
    send(q, k, 1, 0);
    drain_all();
    send(q, k, 99, 1);
    send(q, k, 2, 0);
    send(q, k, 1, 1);
    drain_all();

    // pool: a jumbo with exactly enough cells, then one short
    set_queue(q, 0, 'hFFFF, 0, 0, 0);
    for (int i = 0; i < (size - MAX_PKT_CELLS) / 100; i++) send(filler, k, 100, 1);
    send(filler, k, (size - MAX_PKT_CELLS) % 100, 1);
    send(q, k, MAX_PKT_CELLS, 1);
    drain_all();
    for (int i = 0; i < (size - MAX_PKT_CELLS + 1) / 100; i++) send(filler, k, 100, 1);
    send(filler, k, (size - MAX_PKT_CELLS + 1) % 100, 1);
    send(q, k, MAX_PKT_CELLS, 0);
    send(q, k, MAX_PKT_CELLS - 1, 1);
    wait_quiet();
    check_status("pool edge");
    drain_all();

    // descriptor reserve: lossy copies stop at 65536 - reserve
    model.desc_reserve = NUM_DESC - 10;
    push_config();
    for (int i = 0; i < 10; i++) send(filler, k, 1, 1);
    send(filler, k, 1, 0);
    model.lossless[k+1] = 1;
    model.xoff_th[k+1]  = 'hFFFF;
    push_config();
    send(filler, k + 1, 1, 1);
    wait_quiet();
    check_status("descriptor edge");
    drain_all();

    // dynamic threshold at alpha 0 and -1: (size - used) >> 1
    model.desc_reserve = 1024;
    model.dyn_thresh   = 1;
    set_queue(q, 0, 0, -1, 0, 0);
    push_config();
    send(q, k, 100, 1);
    // free 1900 >> 1 = 950 against 100 + n
    send(q, k, 144, 1);
    send(q, k, 144, 1);
    send(q, k, 144, 1);
    send(q, k, 144, 1);
    send(q, k, 144, 0);
    wait_quiet();
    check_status("dynamic");
    drain_all();
    model.dyn_thresh = 0;
    push_config();

    // headroom: lossless class over its xoff goes to headroom, then drops
    model.lossless[k] = 1;
    model.xoff_th[k]  = 50;
    model.xon_th[k]   = 40;
    model.hdrm_th[k]  = 30;
    push_config();
    send(q, k, 50, 1);
    send(q, k, 20, 1);
    send(q, k, 10, 1);
    send(q, k, 1, 0);
    wait_quiet();
    check_status("headroom");
    drain_all();

    // xoff holds between xon and xoff, and clears below xon
    send(q, k, 45, 1);
    send(q, k, 5, 1);
    wait_quiet();
    if (!xoff[k]) fail("xoff not set at the xoff threshold");
    release_newest();
    wait_quiet();
    if (!xoff[k]) fail("xoff cleared above xon");
    release_newest();
    wait_quiet();
    if (xoff[k]) fail("xoff still set below xon");
    check_status("hysteresis");
  endtask

  // one side of a field changed by a commit; the rest stays at the base configuration
  localparam int COMMIT_FIELDS = 12;
  localparam int BIG_POOL = 'h3000;

  function automatic string commit_field_name(int field);
    case (field)
      0: return "POOL_SIZE";
      1: return "PRIO_POOL";
      2: return "ECN_MODE";
      3: return "WRED profile";
      4: return "CLASS_MODE";
      5: return "DESC_RESERVE";
      6: return "DYN_THRESH";
      7: return "ICLASS_XOFF";
      8: return "ICLASS_HDRM";
      9: return "SPILL_EN";
      10: return "QCFG LIMIT and POOL_SIZE";
      default: return "QCFG LIMIT";
    endcase
  endfunction

  // side 1 admits the copy and side 0 drops it, except for SPILL_EN (both admit, the spill
  // flag differs) and the mixed field (both drop, with reasons THRESH and POOL)
  function automatic void commit_side(int field, bit side, qid_t qs[3], iclass_t k);
    int pool;
    pool = model.pool_of(k);
    model.pool_size[pool] = BIG_POOL;
    foreach (qs[i]) set_queue(qs[i], 0, 'hFFFF, 0, 0, 1);
    case (field)
      0: model.pool_size[pool] = side ? BIG_POOL : 0;
      1: begin
        model.pool_size[(pool+1)%NUM_POOLS] = 0;
        model.prio_pool[k%NUM_PRIOS] = side ? pool : (pool + 1) % NUM_POOLS;
      end
      2, 3: begin
        foreach (qs[i]) qcfg_table[qs[i]].wred_en = 1'b1;
        model.wred_min[1] = 0;
        model.wred_max[1] = 1;
        model.ecn_mode = (field == 2) ? side : 1'b0;
        if (field == 3 && side) begin
          model.wred_min[1] = 'hFFFF;
          model.wred_max[1] = 'hFFFF;
        end
      end
      4: begin
        foreach (qs[i]) qcfg_table[qs[i]].limit_cells = 0;
        model.lossless[k] = side;
      end
      5: model.desc_reserve = side ? 1024 : 'h1FFFF;
      6: begin
        foreach (qs[i]) qcfg_table[qs[i]].limit_cells = 0;
        model.dyn_thresh = side;
      end
      7, 8: begin
        model.lossless[k] = 1;
        model.xon_th[k] = 0;
        model.xoff_th[k] = (field == 7 && side) ? 'hFFFF : 0;
        model.hdrm_th[k] = (field == 8 && side) ? 100 : 0;
      end
      9: begin
        foreach (qs[i]) qcfg_table[qs[i]].spill_en = 1'b1;
        foreach (qs[i]) qcfg_table[qs[i]].spill_th = 0;
        model.spill_en = side;
      end
      10: begin
        foreach (qs[i]) qcfg_table[qs[i]].limit_cells = side ? 16'h0 : 16'hFFFF;
        model.pool_size[pool] = side ? BIG_POOL : 0;
      end
      default: foreach (qs[i]) qcfg_table[qs[i]].limit_cells = side ? 16'hFFFF : 16'h0;
    endcase
  endfunction

  // Three one-cell copies decided in t - 1, t and t + 1 by back-to-back requests, with the
  // commit completing in t: the first two are decided under the old side and the third
  // under the new one. Expected outcomes follow the decision rules for an empty queue.
  task automatic commit_round(int field, bit old_side);
    qid_t qs[3];
    iclass_t k;
    qcfg_t old_q[3];
    int expect_old;
    int expect_new;
    k = 1;
    qs = '{qid_t'(40), qid_t'(41), qid_t'(42)};
    drain_all();

    base_config();
    commit_side(field, !old_side, qs, k);
    commit_next = save_model_cfg();
    commit_qids.delete();
    commit_qcfgs.delete();
    foreach (qs[i]) begin
      commit_qids.push_back(qs[i]);
      commit_qcfgs.push_back(qcfg_table[qs[i]]);
    end
    base_config();
    commit_side(field, old_side, qs, k);
    // inputs change away from the clock edge, as they do after a commit
    @(negedge clk);
    push_config();
    new_epoch();

    // WRED tests the occupancy before the copy, so each queue holds one cell first
    if (field inside {2, 3}) begin
      foreach (qs[i]) begin
        old_q[i] = qcfg_table[qs[i]];
        qcfg_table[qs[i]].wred_en = 1'b0;
        send(qs[i], k, 1, 1);
      end
      wait_quiet();
      foreach (qs[i]) qcfg_table[qs[i]] = old_q[i];
      foreach (qs[i]) commit_qcfgs[i].wred_en = 1'b1;
    end else begin
      wait_quiet();
    end

    expect_old = (field == 9) ? 1 : (field == 10) ? 0 : int'(old_side);
    expect_new = (field == 9) ? 1 : (field == 10) ? 0 : int'(!old_side);
    commit_accepts.delete();
    commit_first = next_packet;
    commit_slot = -1;
    commit_armed = 1;
    for (int i = 0; i < 3; i++) begin
      queue_packet(qs[i], k, 1, 1, (i < 2) ? expect_old : expect_new);
      issued[issued.size()-1].req.ecn_capable = 1'b1;
    end
    wait_quiet();
    commit_armed = 0;
    if (commit_accepts.size() != 3 || commit_accepts[1] != commit_accepts[0] + 1 ||
        commit_accepts[2] != commit_accepts[1] + 1) begin
      fail($sformatf("%s: the three requests were not accepted in consecutive cycles",
                     commit_field_name(field)));
    end
    $display("tb_admit: commit of %s (side %0d to %0d) completing in cycle %0d", commit_field_name(
             field), old_side, !old_side, commit_slot);
    drain_all();
  endtask

  task automatic test_commit_cycle();
    for (int field = 0; field < COMMIT_FIELDS; field++) begin
      commit_round(field, 1'b1);
      commit_round(field, 1'b0);
    end
    base_config();
    @(negedge clk);
    push_config();
    new_epoch();
  endtask

  // directed launch release of the newest held copy
  task automatic release_newest();
    int j;
    j = held.size() - 1;
    forced_rel.push_back(release_of(j, held[j].cells_left, 1));
    packets[held[j].packet].held--;
    held.delete(j);
    do @(negedge clk); while (forced_rel.size() != 0);
  endtask

  task automatic test_guarantee();
    qid_t victim;
    iclass_t k;
    victim = 9;
    k = 2;
    model.pool_size[model.pool_of(k)] = 1500;
    set_queue(victim, 200, 0, 0, 0, 0);
    push_config();
    queue_list = {qid_t'(20), qid_t'(21), qid_t'(22), qid_t'(23)};
    lossless_list_only = 0;
    req_percent = 95;
    launch_percent = 20;
    misc_percent = 0;
    cnt_percent = 2;
    mcast_percent = 0;
    max_held = 2000;
    for (int round = 0; round < 6; round++) begin
      traffic_on = 1;
      for (int i = 0; i < 40; i++) begin
        int cells;
        wait_cycles(rng.range(5, 30));
        // the victim stays below its minimum, whatever the aggressor does
        cells = rng.range(1, 4);
        if (model.min_used[victim] + cells + 8 < 200) begin
          queue_packet(victim, k, cells, 1, 1);
        end
      end
      wait_quiet();
      check_status($sformatf("guarantee %0d", round));
      drain_all();
    end
    queue_list.delete();
  endtask

  task automatic test_release_window();
    qid_t q;
    iclass_t k;
    q = 3;
    k = 7;
    model.pool_size[model.pool_of(k)] = 400;
    set_queue(q, 10, 200, 0, 0, 0);
    push_config();
    // releases of one queue placed 0 to 10 cycles before requests near its limit
    for (int gap = 0; gap <= 10; gap++) begin
      for (int rep = 0; rep < 8; rep++) begin
        int j;
        send(q, k, 150, -1);
        send(q, k, 40, -1);
        wait_quiet();
        j = pick_held(0, 1);
        forced_rel.push_back(release_of(j, held[j].cells_left, 1));
        packets[held[j].packet].held--;
        held.delete(j);
        do @(negedge clk); while (forced_rel.size() != 0);
        repeat (gap) @(negedge clk);
        queue_packet(q, k, 60, 1, -1);
        do @(posedge clk); while (issued.size() != 0);
        wait_quiet();
        read_counter(q);
        wait_quiet();
        check_status($sformatf("gap %0d", gap));
        drain_all();
      end
    end
  endtask


  // migration cases

  function automatic void set_spill(qid_t q, bit enable, int threshold);
    qcfg_table[q].spill_en = enable;
    qcfg_table[q].spill_th = 16'(threshold);
  endfunction

  task automatic send_spill(qid_t q, iclass_t k, int cells, int expect_admit, bit expect_spill,
                            string where);
    send(q, k, cells, expect_admit);
    wait_quiet();
    if (dut_last_spill != expect_spill) begin
      fail($sformatf("%s: spill flag %0b, expected %0b", where, dut_last_spill, expect_spill));
    end
  endtask

  task automatic send_rfe(rf_evt_t e);
    forced_rfe.push_back(e);
    if (e.kind == RFE_COMMIT) commit_counts.push_back(0);
    do @(posedge clk); while (forced_rfe.size() != 0 || rfe_valid || rsv_pending);
  endtask

  task automatic reserve(qid_t q, int cells, bit loan, bit expect_ok, string where);
    rf_evt_t e;
    e = rfe_of(RFE_RESERVE, q);
    e.cells = burst_cells_t'(cells);
    e.loan = loan;
    send_rfe(e);
    if (last_rsv_ok != expect_ok) begin
      fail($sformatf(
           "%s: reservation of %0d cells (loan %0b) %s, expected %s",
           where,
           cells,
           loan,
           last_rsv_ok ? "granted" : "refused",
           expect_ok ? "a grant" : "a refusal"
           ));
    end
  endtask

  task automatic commit_burst(qid_t q, int cells, int landed, int pkts);
    rf_evt_t e;
    e = rfe_of(RFE_COMMIT, q);
    e.cells = burst_cells_t'(cells);
    e.landed = burst_cells_t'(landed);
    e.pkts = burst_cells_t'(pkts);
    send_rfe(e);
  endtask

  task automatic class_release(iclass_t k, int landed);
    rf_evt_t e;
    e = rfe_of(RFE_CLASS, '0);
    e.iclass = k;
    e.landed = burst_cells_t'(landed);
    send_rfe(e);
  endtask

  // a directed pop leaves its cells owed like any other, but with no refill agent behind it
  function automatic void agent_spill_directed(adm_rel_t r);
    owed_t o;
    o.cells = r.cells;
    o.min   = r.charge == CHG_MIN;
    o.pool  = r.pool;
    if (owed[r.qid].size() == 0) owed_queues.push_back(r.qid);
    owed[r.qid].push_back(o);
  endfunction

  // pop every held copy of queue q to dram
  task automatic spill_queue(qid_t q);
    for (int j = held.size() - 1; j >= 0; j--) begin
      adm_rel_t r;
      if (held[j].req.qid != q || held[j].dec.charge == CHG_REFILL) continue;
      r = release_of(j, held[j].cells_left, 1);
      r.spill = 1;
      forced_rel.push_back(r);
      agent_spill_directed(r);
      packets[held[j].packet].held--;
      held.delete(j);
    end
    do @(posedge clk); while (forced_rel.size() != 0);
    wait_quiet();
  endtask

  task automatic expect_dram(qid_t q, iclass_t k, longint queue_cells, longint class_cells,
                             string where);
    forced_occ.push_back(q);
    read_counter(q);
    wait_quiet();
    check_status(where);
    if (read_dram[q] != cell_cnt_t'(queue_cells)) begin
      fail($sformatf(
           "%s: q %0d reads %0d dram cells, expected %0d", where, q, read_dram[q], queue_cells));
    end
    if (dram_cells_class[k] != cell_cnt_t'(class_cells)) begin
      fail($sformatf(
           "%s: class %0d has %0d dram cells, expected %0d",
           where,
           k,
           dram_cells_class[k],
           class_cells
           ));
    end
  endtask

  task automatic test_spill_flag();
    qid_t q;
    iclass_t k;
    iclass_t k_lossless;
    q = 5;
    k = 2;
    k_lossless = 11;
    for (int mode = 0; mode < 2; mode++) begin
      model.dyn_thresh = mode;
      model.spill_en = 1;
      model.lossless[k_lossless] = 1;
      model.hdrm_th[k_lossless] = 1000;
      push_config();
      set_queue(q, 0, 'hFFFF, 3, 0, 0);
      set_spill(q, 1, 40);
      send_spill(q, k, 30, 1, 0, "below the threshold");
      send_spill(q, k, 10, 1, 0, "at the threshold");
      send_spill(q, k, 1, 1, 1, "one above");
      send_spill(q, k, 1, 1, 1, "two above");
      send_spill(q, k_lossless, 4, 1, 0, "lossless copy above");
      drain_all();

      // back-to-back copies see each other's charge
      queue_packet(q, k, 20, 1, 1);
      queue_packet(q, k, 20, 1, 1);
      queue_packet(q, k, 1, 1, 1);
      do @(posedge clk); while (issued.size() != 0);
      wait_quiet();
      if (!dut_last_spill) fail("third of three back-to-back copies not flagged");
      drain_all();

      set_spill(q, 1, 0);
      send_spill(q, k, 1, 1, 1, "threshold 0");
      set_spill(q, 0, 0);
      send_spill(q, k, 1, 1, 0, "queue spill off");
      set_spill(q, 1, 0);
      model.spill_en = 0;
      push_config();
      send_spill(q, k, 1, 1, 0, "global spill off");
      model.spill_en = 1;
      push_config();
      drain_all();

      // a copy charged to its minimum is flagged as well
      set_queue(q, 100, 'hFFFF, 3, 0, 0);
      set_spill(q, 1, 10);
      send_spill(q, k, 10, 1, 0, "minimum at the threshold");
      send_spill(q, k, 5, 1, 1, "minimum above");
      drain_all();

      // a dropped copy is never flagged
      set_queue(q, 0, mode ? 'hFFFF : 20, 0, 0, 0);
      if (mode) model.pool_size[model.pool_of(k)] = 64;
      push_config();
      set_spill(q, 1, 5);
      send_spill(q, k, 8, 1, 1, "admitted above");
      send_spill(q, k, 60, 0, 0, "dropped");
      model.pool_size[model.pool_of(k)] = 16384;
      push_config();
      drain_all();
      check_status($sformatf("mode %0d", mode));
    end
    if (spill_flags == 0) fail("no spill flag seen");
  endtask

  task automatic test_spill_pop();
    qid_t q;
    iclass_t k;
    longint total;
    longint left;
    int extra;
    cell_cnt_t onchip_before;
    cell_cnt_t min_before;
    cell_cnt_t pool_before;
    logic [CELL_CNT_W-1:0] desc_before;
    int copies;
    longint pooled;
    cell_cnt_t pool_after;
    q = 9;
    k = 20;
    model.spill_en = 1;
    push_config();
    set_queue(q, 16, 'hFFFF, 0, 0, 0);
    set_spill(q, 1, 0);
    total = 0;
    for (int i = 0; i < 6; i++) begin
      send(q, k, 3 + i, 1);
      total += 3 + i;
    end
    // a multicast packet, class released by the last copy
    queue_packet(q, k, 4, 2, 1);
    do @(posedge clk); while (issued.size() != 0);
    wait_quiet();
    check_status("admitted");
    total  = 0;
    copies = 0;
    pooled = 0;
    foreach (held[j]) begin
      if (held[j].req.qid == q) begin
        total += held[j].cells_left;
        copies++;
        if (held[j].dec.charge == CHG_POOL) pooled += held[j].cells_left;
      end
    end
    read_counter(q);
    wait_quiet();
    onchip_before = read_onchip[q];
    min_before = read_min[q];
    pool_before = pool_used[model.pool_of(k)];
    desc_before = desc_used;
    read_hold = 1;
    spill_queue(q);
    expect_dram(q, k, total, total, "popped");
    if (read_onchip[q] != onchip_before || read_min[q] != min_before || pool_used[model.pool_of(
            k
        )] != pool_before) begin
      fail($sformatf(
           "popped and unread: O %0d M %0d P %0d, expected %0d %0d %0d as before the pops",
           read_onchip[q],
           read_min[q],
           pool_used[model.pool_of(
               k
           )],
           onchip_before,
           min_before,
           pool_before
           ));
    end
    if (desc_used != desc_before - CELL_CNT_W'(copies)) begin
      fail($sformatf("descriptors %0d after %0d pops, %0d before", desc_used, copies, desc_before));
    end

    // the spill engine reads them, a block at a time
    read_hold  = 0;
    traffic_on = 1;
    do @(posedge clk); while (owed_queues.size() != 0 || rel_spill_valid);
    traffic_on = 0;
    wait_quiet();
    read_counter(q);
    wait_quiet();
    check_status("read");
    pool_after = pool_before - cell_cnt_t'(pooled);
    if (read_onchip[q] != 0 || read_min[q] != 0 || pool_used[model.pool_of(k)] != pool_after) begin
      fail($sformatf(
           "after the reads: O %0d M %0d P %0d, expected 0 0 %0d",
           read_onchip[q],
           read_min[q],
           pool_used[model.pool_of(
               k
           )],
           pool_after
           ));
    end

    // two bursts land, with their class releases first
    reserve(q, 7, 0, 1, "first burst");
    reserve(q, 8, 0, 1, "second burst");
    class_release(k, 7);
    commit_burst(q, 0, 7, 0);
    class_release(k, 5);
    commit_burst(q, 3, 5, 0);
    expect_dram(q, k, total - 12, total - 12, "two bursts");
    if (refill_used != 12)
      fail($sformatf("refill pool %0d after two bursts, expected 12", refill_used));

    // the rest lands, one refilled packet per burst, the first one with the 12 cells before it
    left  = total - 12;
    extra = 12;
    while (left > 0) begin
      int m;
      m = (left > 8) ? 8 : int'(left);
      reserve(q, 8, 0, 1, "drain burst");
      class_release(k, m);
      forced_rfe.push_back(rfe_of(RFE_COMMIT, q));
      forced_rfe[0].cells  = burst_cells_t'(8 - m);
      forced_rfe[0].landed = burst_cells_t'(m);
      forced_rfe[0].pkts   = 1;
      commit_counts.push_back(1);
      commit_sizes.push_back(m + extra);
      do @(posedge clk); while (forced_rfe.size() != 0 || rfe_valid);
      left -= m;
      extra = 0;
    end
    expect_dram(q, k, 0, 0, "landed");
    drain_all();
    check_status("refilled packets launched");
    if (refill_used != 0) fail("refill pool not empty after the refilled launches");
  endtask

  task automatic test_refill_reserve();
    qid_t q;
    int   r_used;
    q = 17;
    model.refill_size = 400;
    set_queue(q, 0, 100, 0, 0, 0);
    push_config();
    r_used = 0;

    // reserved cells count against the queue threshold
    send(q, 3, 90, 1);
    reserve(q, 8, 0, 1, "first");
    wait_cycles(REL_LAT_MAX);
    send(q, 3, 4, 0);
    send(q, 3, 2, 1);
    commit_burst(q, 8, 0, 0);
    wait_cycles(REL_LAT_MAX);
    send(q, 3, 8, 1);
    drain_all();
    set_queue(q, 0, 'hFFFF, 0, 0, 0);
    for (int i = 0; i < 30; i++) begin
      reserve(q, 8, 0, 1, $sformatf("ordinary %0d", i));
      r_used += 8;
    end
    reserve(q, 7, 0, 0, "ordinary at 240");
    reserve(q, 8, 0, 0, "ordinary at 240");
    for (int i = 0; i < 20; i++) begin
      reserve(q, 8, 1, 1, $sformatf("loan %0d", i));
      r_used += 8;
    end
    reserve(q, 7, 1, 0, "loan at 400");
    reserve(q, 8, 0, 0, "ordinary at 400");
    wait_quiet();
    check_status("pool full");
    if (refill_used != cell_cnt_t'(r_used)) fail("refill pool count wrong at 400");
    forced_occ.push_back(q);
    read_counter(q);
    wait_quiet();
    if (read_onchip[q] != cell_cnt_t'(r_used)) fail("reservations not in the queue occupancy");

    // release to one cell below each limit
    commit_burst(q, 8, 0, 0);
    reserve(q, 8, 1, 1, "loan refills to 400");
    commit_burst(q, 7, 0, 0);
    reserve(q, 8, 1, 0, "loan one cell short");
    reserve(q, 7, 1, 1, "loan exact");
    while (r_used > 232) begin
      int step;
      step = (r_used - 232 >= 8) ? 8 : r_used - 232;
      commit_burst(q, step, 0, 0);
      r_used -= step;
    end
    reserve(q, 8, 0, 1, "ordinary exact at 240");
    commit_burst(q, 7, 0, 0);
    reserve(q, 8, 0, 0, "ordinary one cell over");
    reserve(q, 7, 0, 1, "ordinary exact again");
    commit_burst(q, 8, 0, 0);
    commit_burst(q, 1, 0, 0);
    r_used = 231;
    reserve(q, 8, 0, 1, "ordinary below 240");
    reserve(q, 7, 0, 0, "ordinary over");
    r_used += 8;
    while (r_used > 0) begin
      int step;
      step = (r_used >= 8) ? 8 : r_used;
      commit_burst(q, step, 0, 0);
      r_used -= step;
    end
    wait_quiet();
    check_status("pool empty");

    // a pool smaller than the landing reserve lends only
    model.refill_size = 100;
    push_config();
    reserve(q, 7, 0, 0, "ordinary in a small pool");
    reserve(q, 7, 1, 1, "loan in a small pool");
    commit_burst(q, 7, 0, 0);
    if (rsv_checked == 0) fail("no reservation checked");
  endtask

  task automatic test_dram_lost();
    qid_t q0;
    qid_t q1;
    iclass_t k;
    rf_evt_t e;
    int held0;
    int left;
    q0 = 30;
    q1 = 31;
    k = 4;
    model.spill_en = 1;
    push_config();
    for (int i = 0; i < 4; i++) begin
      send(q0, k, 10, 1);
      send(q1, k, 6, 1);
    end
    wait_quiet();
    spill_queue(q0);
    spill_queue(q1);
    expect_dram(q0, k, 40, 64, "both spilled");

    // abandon q0 with a burst reserved and a landed packet not yet appended
    reserve(q0, 8, 0, 1, "before the abandon");
    class_release(k, 5);
    commit_burst(q0, 3, 5, 0);
    held0 = dram_lost_pulses;
    e = rfe_of(RFE_ABANDON, q0);
    e.big = 5;
    send_rfe(e);
    wait_quiet();
    if (dram_lost_pulses != held0 + 1) fail("no dram lost pulse at the abandon");
    if (!dram_lost) fail("dram lost not set while q1 still has dram cells");
    expect_dram(q0, k, 0, 59, "q0 abandoned");
    expect_dram(q1, k, 24, 59, "q1 still in dram");

    // q1 lands, and dram lost clears with the class counts
    left = 24;
    while (left > 0) begin
      int m;
      m = (left > 8) ? 8 : left;
      reserve(q1, 8, 0, 1, "q1 burst");
      class_release(k, m);
      commit_burst(q1, 8 - m, m, 0);
      left -= m;
    end
    wait_quiet();
    if (dram_lost) fail("dram lost still set with no cells in dram");
    expect_dram(q1, k, 0, 0, "all landed");

    // an abandon with nothing left in dram sets the flag and clears it at once
    e = rfe_of(RFE_ABANDON, q1);
    e.big = 24;
    send_rfe(e);
    wait_quiet();
    check_status("empty abandon");
    if (dram_lost) fail("dram lost still set after an abandon with nothing in dram");
    if (dram_lost_pulses != held0 + 2) fail("no dram lost pulse at the second abandon");
  endtask

  // decisions just after a refill event on a queue at its limit
  task automatic test_rfe_window();
    qid_t q;
    iclass_t k;
    q = 40;
    k = 9;
    set_queue(q, 0, 100, 0, 0, 0);
    push_config();
    for (int gap = 0; gap <= 10; gap++) begin
      longint rfe_cycle;
      send(q, k, 92, 1);
      wait_quiet();
      forced_rfe.push_back(rfe_of(RFE_RESERVE, q));
      forced_rfe[0].cells = 8;
      do @(negedge clk); while (forced_rfe.size() != 0);
      rfe_cycle = cycle;
      repeat (gap) @(negedge clk);
      queue_packet(q, k, 1, 1, gap >= REL_LAT_MAX ? 0 : -1);
      do @(posedge clk); while (issued.size() != 0);
      wait_quiet();
      commit_burst(q, 8, 0, 0);
      forced_rfe.push_back(rfe_of(RFE_COMMIT, q));
      wait_quiet();
      forced_rfe.delete();
      send(q, k, 8, -1);
      wait_quiet();
      read_counter(q);
      wait_quiet();
      check_status($sformatf("gap %0d", gap));
      drain_all();
    end
  endtask

  task automatic migration_config();
    model.spill_en = 1;
    model.refill_size = rng.range(200, 1200);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      set_spill(qid_t'(q), rng.chance(70), rng.range(0, 400));
    end
    push_config();
  endtask

  task automatic test_migration(int rounds);
    migration_config();
    queue_span = 32;
    req_percent = 80;
    launch_percent = 45;
    misc_percent = 3;
    cnt_percent = 4;
    mcast_percent = 10;
    max_held = 400;
    spill_percent = 35;
    rfe_percent = 60;
    occ_percent = 6;
    abandon_percent = (test_name == "migration_errors") ? 4 : 0;
    for (int round = 0; round < rounds; round++) begin
      traffic_on = 1;
      wait_cycles(rng.range(300, 1500));
      wait_quiet();
      check_status($sformatf("round %0d", round));
      if (rng.chance(30)) begin
        drain_all();
        check_status($sformatf("round %0d drained", round));
      end
    end
    spill_percent = 0;
    rfe_percent   = 0;
    occ_percent   = 0;
    drain_all();
    check_status("dram drained");
    $display("tb_admit: spill flags %0d, spill pops %0d, refill events %0d/%0d/%0d/%0d",
             spill_flags, spill_pops, rfe_accepts[RFE_RESERVE], rfe_accepts[RFE_COMMIT],
             rfe_accepts[RFE_CLASS], rfe_accepts[RFE_ABANDON]);
    $display("tb_admit: reservations %0d granted %0d, occupancy reads %0d checked %0d",
             rsv_checked, rsv_grants, occ_reads, occ_checked);
    $display("tb_admit: read releases %0d, %0d of them ahead of a waiting refill event",
             reads_sent, reads_before_rfe);
    if (spill_pops == 0 || rfe_accepts[RFE_COMMIT] == 0 || rsv_grants == 0 || occ_checked == 0 ||
        reads_sent == 0 || reads_before_rfe == 0) begin
      fail("the mix did not exercise the migration events");
    end
  endtask

  task automatic test_reset_mid_traffic();
    queue_span = 16;
    req_percent = 80;
    launch_percent = 40;
    misc_percent = 5;
    cnt_percent = 3;
    mcast_percent = 10;
    max_held = 300;
    for (int round = 0; round < 4; round++) begin
      traffic_on = 1;
      wait_cycles(rng.range(50, 600));
      do_reset(rng.range(1, 6));
      traffic_on = 0;
      leave_reset_busy();
      wait_init();
      traffic_on = 1;
      wait_cycles(rng.range(200, 800));
      wait_quiet();
      check_status($sformatf("after reset %0d", round));
      drain_all();
      check_status($sformatf("after reset %0d drained", round));
    end
  endtask

  // class releases of multicast packets beside launch releases of a few classes, two lossless
  // with headroom in use, each required to be seen two cycles after it; xoff is checked against
  // the shared count every cycle, because the model timeline cannot follow a loose headroom split
  task automatic test_class_release(int rounds);
    queue_span = 16;
    req_percent = 80;
    launch_percent = 50;
    misc_percent = 4;
    cnt_percent = 2;
    mcast_percent = 60;
    cls_percent = 100;
    max_held = 200;
    window = 1;
    class_list.delete();
    while (class_list.size() < 3) begin
      iclass_t k;
      k = iclass_t'(rng.range(0, NUM_ICLASS - 1));
      if (!(k inside {class_list})) class_list.push_back(k);
    end
    foreach (class_list[i]) begin
      iclass_t k;
      k = class_list[i];
      model.lossless[k] = i != 2;
      model.xoff_th[k] = rng.range(100, 300);
      model.xon_th[k] = model.xoff_th[k] - rng.range(0, 40);
      model.hdrm_th[k] = rng.range(150, 400);
      model.pool_size[model.pool_of(k)] = model.xoff_th[k] + MAX_PKT_CELLS;
    end
    push_config();
    settle();
    for (int round = 0; round < rounds; round++) begin
      traffic_on = 1;
      wait_cycles(rng.range(300, 1500));
      wait_quiet();
      check_status($sformatf("round %0d", round));
      drain_all();
      check_status($sformatf("round %0d drained", round));
    end
  endtask

  // review cases

  qid_t review_queues[$];

  task automatic release_held(int j);
    forced_rel.push_back(release_of(j, held[j].cells_left, 1));
    packets[held[j].packet].held--;
    held.delete(j);
    do @(negedge clk); while (forced_rel.size() != 0);
  endtask

  function automatic void queue_sized(qid_t q, iclass_t k, pkt_bytes_t bytes, int expect_admit);
    queue_packet(q, k, int'(cells_of(bytes)), 1, expect_admit);
    issued[issued.size()-1].req.bytes = bytes;
  endfunction

  // packets of random sizes adding up to exactly the given cells, back to back
  task automatic send_cells(iclass_t k, longint cells, int expect_admit);
    while (cells > 0) begin
      int n;
      n = random_cells();
      if (n > cells) n = int'(cells);
      queue_packet(review_queues[rng.range(0, review_queues.size()-1)], k, n, 1, expect_admit);
      cells -= n;
    end
    do @(posedge clk); while (issued.size() != 0);
  endtask

  task automatic xoff_track_start();
    apply_pending(cycle + 1);
    xoff_samples.delete();
    for (int k = 0; k < NUM_ICLASS; k++) begin
      xoff_log[k].delete();
      model.update_xoff(k);
      xoff_base[k] = model.xoff_state[k];
      xoff_base_since[k] = cycle;
    end
    xoff_last_sample = xoff;
    xoff_track_on = 1;
  endtask

  // quiet, and past the xoff bound of the last release
  task automatic settle();
    wait_quiet();
    wait_cycles(REL_LAT_MAX + XOFF_LAT_MAX);
  endtask

  task automatic class_watch_start(iclass_t k);
    watch_class = k;
    watch_shared_last = iclass_shared[k];
    watch_hdrm_peak = iclass_hdrm[k];
    class_watch_on = 1;
  endtask

  task automatic expect_reason(drop_reason_e reason, string where);
    if (dut_last_reason != reason) begin
      fail($sformatf("%s: dropped for %s, expected %s", where, dut_last_reason.name(), reason.name()
           ));
    end
  endtask

  // class usage at a quiet point
  task automatic check_class_now(iclass_t k, longint shared, longint hdrm, bit xoff_state,
                                 string where);
    if (longint'(iclass_shared[k]) != shared || longint'(iclass_hdrm[k]) != hdrm ||
        xoff[k] != xoff_state) begin
      fail($sformatf(
           "%s: class %0d shared %0d headroom %0d xoff %0b, expected %0d %0d %0b",
           where,
           k,
           iclass_shared[k],
           iclass_hdrm[k],
           xoff[k],
           shared,
           hdrm,
           xoff_state
           ));
    end
    if (xoff[k] != model.xoff_state[k]) begin
      fail($sformatf(
           "%s: class %0d xoff %0b, the model says %0b", where, k, xoff[k], model.xoff_state[k]));
    end
  endtask

  task automatic test_xon_after_headroom();
    iclass_t k;
    int releases;
    int releases_to_empty;
    longint shared_at_xon;
    longint burst_start;
    int drops_before;
    k = iclass_t'(rng.range(0, NUM_ICLASS - 1));
    review_queues.delete();
    for (int i = 0; i < 3; i++) review_queues.push_back(qid_t'(rng.range(0, NUM_QUEUES - 1)));
    model.lossless[k] = 1;
    model.xoff_th[k] = 1000;
    model.xon_th[k] = 900;
    model.hdrm_th[k] = 490;
    // the smallest pool that the firmware rule allows for one lossless class
    model.pool_size[model.pool_of(k)] = model.xoff_th[k] + MAX_PKT_CELLS;
    push_config();
    settle();
    check_status("configured");
    class_watch_start(k);
    xoff_track_start();

    // shared up to xoff
    send_cells(k, 1000, 1);
    settle();
    check_status("shared at xoff");
    check_class_now(k, 1000, 0, 1, "shared at xoff");

    // 400 cells into headroom
    send_cells(k, 400, 1);
    settle();
    check_status("headroom held");
    check_class_now(k, 1000, 400, 1, "headroom held");

    // releases drain headroom before shared
    releases = 0;
    releases_to_empty = 0;
    while (model.shared_used[k] >= model.xon_th[k]) begin
      int j;
      j = pick_held(0, 1);
      if (j < 0) begin
        fail("no packet left to release above xon");
        break;
      end
      release_held(j);
      releases++;
      settle();
      check_status($sformatf("release %0d", releases));
      if (model.hdrm_used[k] > 0) begin
        check_class_now(k, 1000, model.hdrm_used[k], 1, $sformatf("release %0d", releases));
      end else begin
        if (releases_to_empty == 0) releases_to_empty = releases;
        check_class_now(k, model.shared_used[k], 0, model.shared_used[k] >= model.xon_th[k],
                        $sformatf("release %0d", releases));
      end
    end
    shared_at_xon = model.shared_used[k];

    // a second burst finds the whole headroom free
    drops_before  = dut_lossless_drops;
    burst_start   = model.shared_used[k];
    send_cells(k, model.xoff_th[k] - burst_start, 1);
    send_cells(k, model.hdrm_th[k], 1);
    settle();
    check_status("second burst");
    check_class_now(k, 1000, 490, 1, "second burst");
    if (dut_lossless_drops != drops_before) begin
      fail($sformatf("second burst: %0d lossless drops", dut_lossless_drops - drops_before));
    end

    $display("tb_admit: class %0d, %0d releases emptied headroom, xon after %0d at shared %0d", k,
             releases_to_empty, releases, shared_at_xon);
    $display("tb_admit: second burst from shared %0d, headroom peak %0d of %0d, lossless drops %0d",
             burst_start, watch_hdrm_peak, model.hdrm_th[k], dut_lossless_drops);
  endtask

  task automatic test_buffer_overcommit();
    localparam int unsigned LIMITED = 100;
    localparam int unsigned GUARANTEED = 20;
    localparam longint SHARED_POOL = 20000;
    iclass_t classes[$];
    int minimum[GUARANTEED];
    longint given[GUARANTEED];
    bit done[GUARANTEED];
    longint budget;
    longint pool_full;
    longint overshoot_max;
    int left;

    // lossy classes of pool 0, static limits far above the pool
    model.dyn_thresh = 0;
    for (int p = 0; p < NUM_POOLS; p++) model.pool_size[p] = (p == 0) ? SHARED_POOL : 10000;
    for (int k = 0; k < NUM_ICLASS; k++) begin
      if (model.pool_of(iclass_t'(k)) == 0) classes.push_back(iclass_t'(k));
    end
    for (int q = 0; q < LIMITED; q++) set_queue(qid_t'(q), 0, 1000, 0, 0, 0);
    for (int i = 0; i < GUARANTEED; i++) begin
      minimum[i] = rng.range(1, 300);
      given[i] = 0;
      done[i] = 0;
      set_queue(qid_t'(LIMITED + i), minimum[i], 1000, 0, 0, 0);
    end
    budget = 4096;
    for (int p = 0; p < NUM_POOLS; p++) budget += model.pool_size[p];
    for (int i = 0; i < GUARANTEED; i++) budget += minimum[i] + MAX_PKT_CELLS - 1;
    if (budget > NUM_CELLS) fail($sformatf("configured totals %0d exceed the buffer", budget));
    push_config();
    wait_quiet();
    for (int p = 0; p < NUM_POOLS; p++) pool_peak[p] = 0;
    pool_watch_on = 1;
    xoff_track_start();

    // one queue to its limit while the pool has room
    for (int i = 0; i < 7; i++) queue_packet(qid_t'(0), classes[0], MAX_PKT_CELLS, 1, i < 6);
    do @(posedge clk); while (issued.size() != 0);
    wait_quiet();
    expect_reason(DROP_THRESH, "queue 0 past its limit");

    // jumbos across the limited queues until the pool is the limit
    for (int i = 0; i < 260; i++) begin
      queue_packet(qid_t'(rng.range(1, LIMITED - 1)), classes[rng.range(0, classes.size()-1)],
                   MAX_PKT_CELLS, 1, -1);
    end
    do @(posedge clk); while (issued.size() != 0);
    settle();
    check_status("jumbos");
    pool_full = SHARED_POOL - MAX_PKT_CELLS;
    if (pool_used[0] <= pool_full) begin
      fail($sformatf(
           "pool 0 holds %0d cells after 260 jumbos, expected over %0d", pool_used[0], pool_full));
    end
    if (dut_drop_reasons[DROP_POOL] == 0) fail("no pool drops after 260 jumbos");

    // to the edge exactly, then one cell over, then a queue over its limit
    left = int'(SHARED_POOL - model.pool_used[0]);
    if (left > 0) send(qid_t'(LIMITED - 1), classes[0], left, 1);
    send(qid_t'(LIMITED - 2), classes[1], 1, 0);
    wait_quiet();
    expect_reason(DROP_POOL, "one cell past the pool");
    send(qid_t'(0), classes[0], MAX_PKT_CELLS, 0);
    wait_quiet();
    expect_reason(DROP_POOL, "queue 0 past its limit with the pool full");
    settle();
    check_status("pool edge");
    if (pool_used[0] != cell_cnt_t'(SHARED_POOL)) begin
      fail($sformatf("pool 0 at the edge holds %0d cells, expected %0d", pool_used[0], SHARED_POOL
           ));
    end

    // releases and jumbos together at the edge
    for (int step = 0; step < 4000; step++) begin
      @(posedge clk);
      if (issued.size() < 2 && rng.chance(70)) begin
        queue_packet(qid_t'(rng.range(0, LIMITED - 1)), classes[rng.range(0, classes.size()-1)],
                     rng.chance(70) ? MAX_PKT_CELLS : rng.range(1, MAX_PKT_CELLS - 1), 1, -1);
      end
      if (forced_rel.size() == 0 && rng.chance(35)) begin
        int j;
        j = pick_held(0, 1);
        if (j >= 0) begin
          forced_rel.push_back(release_of(j, held[j].cells_left, 1));
          packets[held[j].packet].held--;
          held.delete(j);
        end
      end
    end
    settle();
    check_status("churn");

    // fill the pool again
    while (model.pool_used[0] + MAX_PKT_CELLS <= SHARED_POOL) begin
      send(qid_t'(rng.range(1, LIMITED - 1)), classes[rng.range(0, classes.size()-1)],
           MAX_PKT_CELLS, -1);
      wait_quiet();
    end
    pool_full = pool_used[0];

    // every queue below its minimum is admitted with the pool full
    left = GUARANTEED;
    while (left > 0) begin
      int i;
      int n;
      i = rng.range(0, GUARANTEED - 1);
      if (done[i]) continue;
      n = rng.chance(60) ? MAX_PKT_CELLS : rng.range(1, MAX_PKT_CELLS);
      if (given[i] < minimum[i]) begin
        send(qid_t'(LIMITED + i), classes[rng.range(0, classes.size()-1)], n, 1);
        given[i] += n;
      end else begin
        send(qid_t'(LIMITED + i), classes[rng.range(0, classes.size()-1)], MAX_PKT_CELLS, 0);
        done[i] = 1;
        left--;
      end
      if (rng.chance(30)) begin
        send(qid_t'(rng.range(0, LIMITED - 1)), classes[rng.range(0, classes.size()-1)],
             MAX_PKT_CELLS, 0);
      end
    end
    settle();
    check_status("minimums");
    if (pool_used[0] != cell_cnt_t'(pool_full)) begin
      fail($sformatf("pool 0 moved from %0d to %0d under minimum charges", pool_full, pool_used[0]
           ));
    end
    overshoot_max = 0;
    for (int i = 0; i < GUARANTEED; i++) begin
      qid_t q;
      q = qid_t'(LIMITED + i);
      read_counter(q);
      wait_quiet();
      if (longint'(read_min[q]) != given[i] || longint'(read_onchip[q]) != given[i] ||
          given[i] < minimum[i] || given[i] > minimum[i] + MAX_PKT_CELLS - 1) begin
        fail($sformatf(
             "q %0d with minimum %0d: read O %0d M %0d, expected %0d within %0d..%0d",
             q,
             minimum[i],
             read_onchip[q],
             read_min[q],
             given[i],
             minimum[i],
             minimum[i] + MAX_PKT_CELLS - 1
             ));
      end
      if (given[i] - minimum[i] > overshoot_max) overshoot_max = given[i] - minimum[i];
    end

    $display("tb_admit: configured totals %0d of %0d cells, pool 0 size %0d peak %0d", budget,
             NUM_CELLS, SHARED_POOL, pool_peak[0]);
    $display("tb_admit: drops seen desc %0d pool %0d thresh %0d wred %0d hdrm %0d",
             dut_drop_reasons[DROP_DESC], dut_drop_reasons[DROP_POOL],
             dut_drop_reasons[DROP_THRESH], dut_drop_reasons[DROP_WRED],
             dut_drop_reasons[DROP_HDRM]);
    $display("tb_admit: largest minimum overshoot %0d cells (bound %0d)", overshoot_max,
             MAX_PKT_CELLS - 1);
  endtask

  task automatic test_headroom_65b();
    localparam int unsigned PORT_100G = 4;
    localparam longint PORT_BYTES_PER_US = 12500;
    localparam longint PAUSE_CYCLES = 575;
    localparam longint INTERNAL_RESPONSE = 16;
    localparam longint CLOCK_PER_US = 575;
    localparam int unsigned WIRE_BYTES_65 = 85;
    iclass_t k;
    qid_t q;
    longint window_cycles;
    longint small_packets;
    longint hdrm_cells;
    longint hdrm_bytes_rule;
    longint xoff_th;
    k = iclass_t'(PORT_100G * NUM_PRIOS + rng.range(0, NUM_PRIOS - 1));
    q = qid_t'(rng.range(0, NUM_QUEUES - 1));
    review_queues.delete();
    review_queues.push_back(q);

    // headroom in cells by the formula, and by the old rule in bytes
    window_cycles = PAUSE_CYCLES + INTERNAL_RESPONSE;
    small_packets = (PORT_BYTES_PER_US * window_cycles + CLOCK_PER_US * WIRE_BYTES_65 - 1) /
        (CLOCK_PER_US * WIRE_BYTES_65);
    hdrm_cells = 2 * small_packets + 2 * MAX_PKT_CELLS;
    hdrm_bytes_rule = (PORT_BYTES_PER_US + 2 * MAX_PKT_BYTES) / CELL_BYTES;
    if (hdrm_cells != 592) fail($sformatf("headroom formula gives %0d, the table 592", hdrm_cells));

    xoff_th = rng.range(200, 3000);
    model.lossless[k] = 1;
    model.xoff_th[k] = xoff_th;
    model.xon_th[k] = xoff_th - rng.range(0, 100);
    model.pool_size[model.pool_of(k)] = xoff_th + MAX_PKT_CELLS;

    for (int phase = 0; phase < 2; phase++) begin
      longint headroom;
      longint expect_hdrm;
      int expect_drops;
      longint expect_drop_cells;
      int drops_before;
      longint start;
      longint offset;
      longint first_accept;
      headroom = (phase == 0) ? hdrm_cells : hdrm_bytes_rule;
      model.hdrm_th[k] = headroom;
      push_config();
      settle();
      check_status($sformatf("phase %0d configured", phase));
      if (phase == 0) begin
        class_watch_start(k);
        xoff_track_start();
      end
      watch_hdrm_peak = 0;
      drops_before = dut_lossless_drops;

      // shared one below xoff
      send_cells(k, xoff_th - 1, 1);
      settle();
      check_status($sformatf("phase %0d below xoff", phase));
      check_class_now(k, xoff_th - 1, 0, 0, $sformatf("phase %0d below xoff", phase));

      // the crossing jumbo goes to shared, so the formula's worst case needs a
      // second jumbo in flight at this end besides the peer's last one
      expect_hdrm = 0;
      expect_drops = 0;
      expect_drop_cells = 0;
      start = cycle;
      queue_sized(q, k, MAX_PKT_BYTES, 1);
      for (int i = 0; i < small_packets + 2; i++) begin
        pkt_bytes_t bytes;
        int cells;
        bit fits;
        bytes = pkt_bytes_t'((i == 0 || i == small_packets + 1) ? MAX_PKT_BYTES : MIN_PKT_BYTES + 1);
        cells = int'(cells_of(bytes));
        if (i == 0) offset = 1;
        else if (i <= small_packets) begin
          offset = 2 + longint'(i - 1) * WIRE_BYTES_65 * CLOCK_PER_US / PORT_BYTES_PER_US;
        end else offset = 2 + window_cycles;
        while (cycle < start + offset || (i == 0 && issued.size() != 0)) @(posedge clk);
        if (i == 0) first_accept = last_accept_cycle;
        fits = expect_hdrm + cells <= headroom;
        if (fits) expect_hdrm += cells;
        else begin
          expect_drops++;
          expect_drop_cells += cells;
        end
        queue_sized(q, k, bytes, fits);
      end
      do @(posedge clk); while (issued.size() != 0);
      wait_quiet();
      $display("tb_admit: phase %0d, last jumbo accepted %0d cycles after the first", phase,
               last_accept_cycle - first_accept);
      settle();
      check_status($sformatf("phase %0d after the window", phase));
      check_class_now(k, xoff_th - 1 + MAX_PKT_CELLS, expect_hdrm, 1, $sformatf(
                      "phase %0d after the window", phase));
      if (dut_lossless_drops - drops_before != expect_drops) begin
        fail($sformatf(
             "phase %0d: %0d lossless drops, expected %0d",
             phase,
             dut_lossless_drops - drops_before,
             expect_drops
             ));
      end
      if (phase == 0 && expect_drops != 0) fail("the formula's headroom drops in its own case");
      if (phase == 1 && expect_drops == 0) fail("the byte rule's headroom does not drop");

      $display(
          "tb_admit: phase %0d headroom %0d cells, peak use %0d, lossless drops %0d (%0d cells)",
          phase, headroom, watch_hdrm_peak, dut_lossless_drops - drops_before, expect_drop_cells);
      drain_all();
      check_status($sformatf("phase %0d drained", phase));
    end
    $display(
        "tb_admit: class %0d, xoff %0d, %0d packets of 65 bytes in %0d cycles, xoff rise %0d cycles",
        k, xoff_th, small_packets, window_cycles, xoff_rise_latency_max);
  endtask

  initial begin
    longint unsigned plus_seed;
    rst_n = 0;
    drive_on = 0;
    traffic_on = 0;
    req_valid = 0;
    rel_launch_valid = 0;
    rel_misc_valid = 0;
    cnt_rd_valid = 0;
    rfe_valid = 0;
    rfe = '0;
    occ_rd_valid = 0;
    occ_rd_qid = '0;
    req = '0;
    rel_launch = '0;
    rel_misc = '0;
    rel_spill_valid = 0;
    rel_spill = '0;
    read_hold = 0;
    read_percent = 30;
    reads_sent = 0;
    reads_before_rfe = 0;
    cls_rel_valid = 0;
    cls_rel = '0;
    cls_percent = 50;
    cls_sent = 0;
    cls_meets_launch = 0;
    cls_meets_misc = 0;
    cls_beside_launch = 0;
    cnt_rd_qid = '0;
    cycle = 0;
    last_rel_cycle = 0;
    errors = 0;
    next_packet = 0;
    window = REL_LAT_MAX;
    drain_mode = 0;
    checked_loose = 0;
    back_to_back = 0;
    xoff_edges = 0;
    xoff_track_on = 0;
    xoff_samples_checked = 0;
    xoff_rise_latency_max = 0;
    xoff_fall_latency_max = 0;
    pool_watch_on = 0;
    class_watch_on = 0;
    dut_lossless_drops = 0;
    dut_last_reason = DROP_NONE;
    foreach (dut_drop_reasons[i]) dut_drop_reasons[i] = 0;
    last_accept_cycle = -2;
    cfg_epoch = 0;
    model_epoch = 0;
    commit_armed = 0;
    commit_first = 0;
    commit_slot = -1;
    last_accept_qid = '0;
    queue_span = 32;
    lossless_list_only = 0;
    max_held = 400;
    foreach (drop_reasons[i]) drop_reasons[i] = 0;
    foreach (loose_class[k]) loose_class[k] = 0;
    rsv_expect_cycle = -1;
    foreach (last_touch[q]) last_touch[q] = -1000;
    spill_percent = 0;
    rfe_percent = 0;
    occ_percent = 0;
    abandon_percent = 0;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", plus_seed)) plus_seed = longint'($urandom());
    if ($value$plusargs("WINDOW=%d", window)) begin
    end
    seed = plus_seed;
    rng = new(seed);
    model = new();
    max_cycles = 400000;
    case (test_name)
      "xon_after_headroom": max_cycles = 20000;
      "buffer_overcommit": max_cycles = 40000;
      "headroom_65b": max_cycles = 20000;
      default: ;
    endcase

    base_config();
    if (test_name inside {"random", "reset_mid_traffic", "migration", "migration_errors"}) begin
      random_config();
    end
    push_config();

    repeat (4) @(negedge clk);
    rst_n = 1;
    drive_on = 1;
    wait_init();

    case (test_name)
      "random": test_random(12);
      "same_queue_burst": test_same_queue_burst();
      "thresholds": test_thresholds();
      "guarantee": test_guarantee();
      "release_window": test_release_window();
      "reset_mid_traffic": test_reset_mid_traffic();
      "xon_after_headroom": test_xon_after_headroom();
      "buffer_overcommit": test_buffer_overcommit();
      "headroom_65b": test_headroom_65b();
      "spill_flag": test_spill_flag();
      "spill_pop": test_spill_pop();
      "refill_reserve": test_refill_reserve();
      "dram_lost": test_dram_lost();
      "rfe_window": test_rfe_window();
      "class_release": test_class_release(10);
      "commit_cycle": test_commit_cycle();
      "migration": test_migration(12);
      "migration_errors": test_migration(12);
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    wait_quiet();
    check_status("end");
    read_all_counters(test_name == "random" ? 64 : 32);
    drain_all();
    check_status("drained");
    read_all_counters(32);

    $display("tb_admit: test %s seed %0d cycles %0d", test_name, seed, cycle);
    $display("tb_admit: decisions exact %0d either %0d, admits %0d drops %0d marks %0d",
             checked_exact, checked_either, admits, drops, marks);
    $display("tb_admit: drops by reason desc %0d pool %0d thresh %0d wred %0d hdrm %0d",
             drop_reasons[DROP_DESC], drop_reasons[DROP_POOL], drop_reasons[DROP_THRESH],
             drop_reasons[DROP_WRED], drop_reasons[DROP_HDRM]);
    $display("tb_admit: counter reads checked %0d", checked_counts);
    $display("tb_admit: decisions taken from the design after a headroom split %0d", checked_loose);
    $display("tb_admit: back-to-back accepts on one queue %0d, xoff assertions %0d", back_to_back,
             xoff_edges);
    $display(
        "tb_admit: class releases %0d, with a launch release of the class %0d, of a correction %0d, of another class %0d",
        cls_sent, cls_meets_launch, cls_meets_misc, cls_beside_launch);
    if (test_name == "class_release" && (cls_meets_launch == 0 || cls_beside_launch == 0)) begin
      fail("class releases never met a launch release");
    end
    if (test_name == "same_queue_burst" && back_to_back == 0) begin
      fail("no back-to-back requests on one queue");
    end
    if (xoff_track_on) begin
      $display(
          "tb_admit: xoff samples checked against the model %0d, latest rise %0d fall %0d cycles",
          xoff_samples_checked, xoff_rise_latency_max, xoff_fall_latency_max);
      if (xoff_samples_checked == 0) fail("no xoff sample was checked");
    end
    if (errors != 0 || checked_exact == 0) begin
      $fatal(1, "tb_admit: FAIL, %0d errors", errors);
    end
    $display("tb_admit: PASS");
    $finish;
  end

endmodule
