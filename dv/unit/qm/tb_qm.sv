module tb_qm;

  import sht_pkg::*;
  import tb_qm_pkg::*;

  logic clk;
  logic rst_n;

  logic enq_valid;
  logic enq_ready;
  qm_enq_t enq;
  logic launch_valid;
  qid_t launch_qid;
  port_t launch_port;
  logic out_launch_valid;
  launch_t out_launch;
  logic rel_valid;
  adm_rel_t rel;
  logic evt_enq_valid;
  qm_evt_t evt_enq;
  logic evt_deq_valid;
  qm_evt_t evt_deq;
  logic hcnt_valid;
  qid_t hcnt_qid;
  cell_cnt_t hcnt_cells;
  qm_evt_t hcnt_evt;
  logic stat_rd_valid;
  qid_t stat_rd_qid;
  logic stat_valid;
  logic [CELL_CNT_W-1:0] stat_pkts;
  mig_state_e stat_state;
  logic [DESC_W:0] desc_free;
  logic init_done;
  logic dram_room;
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
  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] lossless;
  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] lossless_next;
  logic sp_resp_valid;
  sp_resp_t sp_resp;
  logic rfa_valid;
  logic rfa_ready;
  qm_enq_t rfa;

  sht_qm u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_enq_valid        (enq_valid),
      .o_enq_ready        (enq_ready),
      .i_enq              (enq),
      .i_launch_valid     (launch_valid),
      .i_launch_qid       (launch_qid),
      .i_launch_port      (launch_port),
      .i_launch_copy_valid({sht_qm_pkg::LAUNCH_COPIES{launch_valid}}),
      .i_launch_copy_qid  ({sht_qm_pkg::LAUNCH_COPIES{launch_qid}}),
      .o_launch_valid     (out_launch_valid),
      .o_launch           (out_launch),
      .o_rel_valid        (rel_valid),
      .o_rel              (rel),
      .o_evt_enq_valid    (evt_enq_valid),
      .o_evt_enq          (evt_enq),
      .o_evt_deq_valid    (evt_deq_valid),
      .o_evt_deq          (evt_deq),
      .o_hcnt_valid       (hcnt_valid),
      .o_hcnt_qid         (hcnt_qid),
      .o_hcnt_cells       (hcnt_cells),
      .i_stat_rd_valid    (stat_rd_valid),
      .i_stat_rd_qid      (stat_rd_qid),
      .o_stat_rd_valid    (stat_valid),
      .o_stat_rd_pkts     (stat_pkts),
      .o_stat_rd_state    (stat_state),
      .i_dram_room        (dram_room),
      .o_mig_evt_valid    (mig_evt_valid),
      .o_mig_evt          (mig_evt),
      .i_mig_cmd_valid    (mig_cmd_valid),
      .o_mig_cmd_ready    (mig_cmd_ready),
      .i_mig_cmd          (mig_cmd),
      .i_sp_req_valid     (sp_req_valid),
      .o_sp_req_ready     (sp_req_ready),
      .i_sp_req           (sp_req),
      .i_sp_stop          (sp_stop),
      .o_sp_ack_valid     (sp_ack_valid),
      .o_sp_ack           (sp_ack),
      .i_lossless         (lossless),
      .o_sp_resp_valid    (sp_resp_valid),
      .o_sp_resp          (sp_resp),
      .i_rfa_valid        (rfa_valid),
      .o_rfa_ready        (rfa_ready),
      .i_rfa              (rfa),
      .o_desc_free        (desc_free),
      .o_init_done        (init_done)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  qm_model model;
  string test_name;
  longint cycle;
  longint watchdog;
  longint release_cycle;
  bit reset_now;
  bit reset_last;
  int unsigned seq;
  bit trace;

  // requests held until they are accepted
  bit pend_valid;
  qm_enq_t pend;
  bit cmd_pend_valid;
  mig_cmd_t cmd_pend;
  bit rfa_pend_valid;
  qm_enq_t rfa_pend;
  bit sp_pend_valid;
  sp_req_t sp_pend;
  bit room;

  // a command or refill append is carried out in the first cycle after its
  // acceptance in which the enqueue side is free for it
  bit cmd_hold_valid;
  mig_cmd_t cmd_hold;
  bit rfa_hold_valid;
  qm_enq_t rfa_hold;

  // what the test asks for in the next cycle
  bit want_launch;
  qid_t want_launch_qid;
  bit want_stat;
  qid_t want_stat_qid;

  // dequeue-side operations of the last two cycles
  bit pop_hist_valid[2];
  qid_t pop_hist_qid[2];
  bit stat_last;

  // random traffic
  int unsigned q_lo;
  int unsigned q_hi;
  int unsigned p_enq;
  int unsigned p_launch;
  int unsigned p_stat;
  int unsigned p_spill;
  int unsigned p_room;
  int unsigned p_cmd;
  int unsigned p_rfa;
  int unsigned p_sp;
  int unsigned p_stop;
  int unsigned p_mode;
  int unsigned rr_qid;

  function automatic desc_t new_desc();
    desc_t d;
    d.bytes = pkt_bytes_t'($urandom_range(MAX_PKT_BYTES, MIN_PKT_BYTES));
    if ($urandom_range(3, 0) == 0) begin
      d.bytes = pkt_bytes_t'(MIN_PKT_BYTES);
    end
    d.cells = cells_of(d.bytes);
    d.head.two = 1'($urandom);
    d.head.c0 = cell_id_t'(seq);
    d.head.c1 = cell_id_t'($urandom);
    d.iclass = iclass_t'($urandom_range(NUM_ICLASS - 1, 0));
    d.pool = pool_t'($urandom);
    d.charge = charge_e'($urandom);
    d.lossless = 1'($urandom);
    d.mark = 1'($urandom);
    d.err = 1'($urandom);
    d.mcast = 1'($urandom);
    d.class_last = 1'($urandom);
    seq++;
    return d;
  endfunction

  function automatic qm_enq_t new_enq(qid_t qid);
    qm_enq_t e;
    e.qid   = qid;
    e.desc  = new_desc();
    e.spill = ($urandom_range(99, 0) < p_spill);
    if (e.spill && ($urandom_range(3, 0) != 0)) e.desc.lossless = 1'b0;
    return e;
  endfunction

  function automatic qm_enq_t new_rfa(qid_t qid);
    qm_enq_t e;
    e.qid = qid;
    e.desc = new_desc();
    e.desc.charge = CHG_REFILL;
    e.desc.lossless = 1'b0;
    e.spill = 1'($urandom);
    return e;
  endfunction

  task automatic check_outputs();
    bit init_expected;
    init_expected = !reset_now && (cycle >= release_cycle + longint'(INIT_CYCLES));

    if (reset_last) begin
      // the cycle after reset was asserted, nothing may be valid
      if (out_launch_valid || rel_valid || evt_enq_valid || evt_deq_valid || hcnt_valid ||
          stat_valid ||
          mig_evt_valid || sp_resp_valid || sp_ack_valid) begin
        model.error(cycle, "output valid while in reset");
      end
    end else begin
      model.check_out(cycle, out_launch_valid, out_launch, sp_resp_valid, sp_resp, rel_valid, rel);
      model.check_ack(cycle, sp_ack_valid, sp_ack);
      model.check_evt(cycle, "enqueue", evt_enq_valid, evt_enq, model.exp_enq);
      model.check_evt(cycle, "dequeue", evt_deq_valid, evt_deq, model.exp_deq);
      hcnt_evt = '0;
      hcnt_evt.qid = hcnt_qid;
      hcnt_evt.h_cells = hcnt_cells;
      model.check_evt(cycle, "H count", hcnt_valid, hcnt_evt, model.exp_hcnt);
      model.check_mev(cycle, mig_evt_valid, mig_evt);
      model.check_stat(cycle, stat_valid, stat_pkts, stat_state);
    end

    if (reset_last || !reset_now) begin
      if (init_done !== init_expected) begin
        model.error(cycle, $sformatf("o_init_done %b, expected %b", init_done, init_expected));
      end
      if ((desc_free !== (DESC_W + 1)'(model.free_after(cycle, FREE_LAT))) && !reset_now) begin
        model.error(cycle, $sformatf(
                    "o_desc_free %0d, expected %0d", desc_free, model.free_after(cycle, FREE_LAT)));
      end
    end
    model.retire_free_cycles(cycle);
  endtask

  task automatic check_ready(string name, logic seen, bit expected);
    if (seen !== expected) begin
      model.error(cycle, $sformatf("%s %b, expected %b", name, seen, expected));
    end
  endtask

  // one clock cycle: check, drive, let the design take it, update the model
  task automatic run_cycle();
    bit init_ok;
    bit base;
    bit must_alloc;
    bit may_alloc;
    bit cmd_go;
    bit rfa_go;
    bit sp_expected;
    bit enq_taken;
    bit cmd_taken;
    bit rfa_taken;
    bit sp_taken;
    enq_kind_e enq_kind;
    qm_enq_t enq_op;
    @(negedge clk);
    cycle++;
    if (cycle > watchdog) begin
      $fatal(1, "cycle %0d: watchdog of test %s expired", cycle, test_name);
    end
    check_outputs();

    rst_n = !reset_now;
    enq_valid = pend_valid;
    enq = pend;
    launch_valid = want_launch && !reset_now;
    launch_qid = want_launch_qid;
    launch_port = port_t'($urandom_range(NUM_PORTS - 1, 0));
    stat_rd_valid = want_stat && !reset_now;
    stat_rd_qid = want_stat_qid;
    mig_cmd_valid = cmd_pend_valid;
    mig_cmd = cmd_pend;
    rfa_valid = rfa_pend_valid;
    rfa = rfa_pend;
    sp_req_valid = sp_pend_valid;
    if (sp_pend_valid) begin
      sp_req = sp_pend;
    end else begin
      sp_req.room = pkt_cells_t'($urandom);
      sp_req.qid  = qid_t'($urandom_range(q_hi, q_lo));
    end
    sp_stop  = ($urandom_range(99, 0) < p_stop);

    // the modes seen by the state stage of a pop accepted in this cycle
    lossless = lossless_next;
    if ($urandom_range(99, 0) < p_mode) begin
      lossless_next[$urandom_range(NUM_PORTS-1, 0)][$urandom_range(NUM_PRIOS-1, 0)] ^= 1'b1;
    end
    dram_room = room;
    #0.2;

    // readies follow from earlier cycles and the launch only
    init_ok = !reset_now && (cycle >= release_cycle + longint'(INIT_CYCLES));
    base = init_ok && !stat_last;
    must_alloc = (model.free_after(cycle, FREE_SETTLE) >= 1);
    may_alloc = (model.free_after(cycle, FREE_LAT) >= 1);
    cmd_go = cmd_hold_valid && base;
    rfa_go = rfa_hold_valid && !cmd_hold_valid && base && must_alloc;
    if (rfa_hold_valid && !cmd_hold_valid && base && (must_alloc != may_alloc)) begin
      model.error(cycle, "refill append driven while the descriptor pool is nearly empty");
    end
    if (base && !cmd_hold_valid && !rfa_hold_valid && must_alloc && (enq_ready !== 1'b1)) begin
      model.error(cycle, "o_enq_ready low although a descriptor is free");
    end
    if (!(base && !cmd_hold_valid && !rfa_hold_valid && may_alloc) && (enq_ready !== 1'b0)) begin
      model.error(cycle, "o_enq_ready high while the queue manager cannot take an enqueue");
    end
    if (!reset_now) begin
      check_ready("o_mig_cmd_ready", mig_cmd_ready, init_ok && (!cmd_hold_valid || cmd_go));
      check_ready("o_rfa_ready", rfa_ready, init_ok && (!rfa_hold_valid || rfa_go));
      sp_expected = init_ok && !launch_valid;
      for (int i = 0; i < 2; i++) begin
        if (pop_hist_valid[i] && (pop_hist_qid[i] == sp_req.qid)) sp_expected = 1'b0;
      end
      if (cmd_hold_valid && (cmd_hold.kind != MCMD_CLOSE) && (cmd_hold.qid == sp_req.qid)) begin
        sp_expected = 1'b0;
      end
      check_ready("o_sp_req_ready", sp_req_ready, sp_expected);
    end
    enq_taken = pend_valid && enq_ready;
    cmd_taken = cmd_pend_valid && mig_cmd_ready;
    rfa_taken = rfa_pend_valid && rfa_ready;
    sp_taken = sp_pend_valid && sp_req_ready && !reset_now;

    enq_kind = ENQ_NONE;
    enq_op = pend;
    if (cmd_go) begin
      enq_kind = ENQ_CMD;
    end else if (rfa_go) begin
      enq_kind = ENQ_REFILL;
      enq_op   = rfa_hold;
    end else if (enq_taken) begin
      enq_kind = ENQ_INGRESS;
    end

    if (stat_rd_valid) begin
      model.expect_stat(cycle, stat_rd_qid);
    end

    if (trace) begin
      $display("cycle %0d: launch %b q%0d, spill %b q%0d room %0d, enq-side %s q%0d %s, room %b",
               cycle, launch_valid, launch_qid, sp_taken, sp_req.qid, sp_req.room, enq_kind.name(),
               (enq_kind == ENQ_CMD) ? cmd_hold.qid : enq_op.qid,
               (enq_kind == ENQ_CMD) ? cmd_hold.kind.name() : "", room);
      for (int q = q_lo; q <= q_hi; q++) begin
        $display("  q%0d %s H %0d T %0d", q, model.mig[q].name(), model.h_list[q].size(),
                 model.t_list[q].size());
      end
    end

    @(posedge clk);
    if (reset_now && !reset_last) begin
      model.reset();
    end
    if (!reset_now) begin
      model.apply(cycle, launch_valid, launch_qid, launch_port, sp_taken, sp_req, sp_stop,
                  lossless_next, enq_kind, enq_op, room, cmd_hold);
    end
    if (reset_now) begin
      cmd_pend_valid = 1'b0;
      rfa_pend_valid = 1'b0;
      sp_pend_valid  = 1'b0;
      cmd_hold_valid = 1'b0;
      rfa_hold_valid = 1'b0;
    end else begin
      if (cmd_go) cmd_hold_valid = 1'b0;
      if (cmd_taken) begin
        cmd_hold_valid = 1'b1;
        cmd_hold = cmd_pend;
        cmd_pend_valid = 1'b0;
      end
      if (rfa_go) rfa_hold_valid = 1'b0;
      if (rfa_taken) begin
        rfa_hold_valid = 1'b1;
        rfa_hold = rfa_pend;
        rfa_pend_valid = 1'b0;
      end
      if (sp_taken) sp_pend_valid = 1'b0;
    end
    pop_hist_valid[1] = pop_hist_valid[0];
    pop_hist_qid[1] = pop_hist_qid[0];
    pop_hist_valid[0] = sp_taken;
    pop_hist_qid[0] = sp_req.qid;
    stat_last = stat_rd_valid;
    if (enq_taken) begin
      pend_valid = 1'b0;
    end
    if (reset_now) begin
      release_cycle = cycle + 1;
    end
    reset_last  = reset_now;
    want_launch = 1'b0;
    want_stat   = 1'b0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) run_cycle();
  endtask

  task automatic wait_init();
    while (!(init_done && !reset_now && !reset_last)) run_cycle();
  endtask

  task automatic reset_for(int unsigned cycles);
    reset_now = 1'b1;
    repeat (cycles) run_cycle();
    reset_now = 1'b0;
  endtask

  // ask for an enqueue and a launch in the next cycle
  task automatic ops(bit do_enq, qid_t enq_qid, bit do_launch, qid_t qid);
    if (do_enq) begin
      if (pend_valid) begin
        model.error(cycle, "directed enqueue could not be issued, previous one still waiting");
      end
      pend_valid = 1'b1;
      pend = new_enq(enq_qid);
    end
    if (do_launch) begin
      if (!model.can_launch(qid, cycle + 1)) begin
        model.error(cycle, $sformatf("directed launch of queue %0d is not legal", qid));
      end else begin
        want_launch = 1'b1;
        want_launch_qid = qid;
      end
    end
    run_cycle();
  endtask

  function automatic bit pick_launch(int unsigned lo, int unsigned hi, int unsigned tries,
                                     output qid_t qid);
    for (int unsigned i = 0; i < tries; i++) begin
      qid = qid_t'($urandom_range(hi, lo));
      if (model.can_launch(qid, cycle + 1)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // round robin over every queue, for draining
  function automatic bit pick_any(output qid_t qid);
    for (int unsigned i = 0; i < NUM_QUEUES; i++) begin
      rr_qid = (rr_qid + 1) % NUM_QUEUES;
      if (model.can_launch(qid_t'(rr_qid), cycle + 1)) begin
        qid = qid_t'(rr_qid);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a command the spill engine may send: never a splice of a queue that may be
  // NORMAL when it is carried out, never a splice issued with a pop of its queue
  task automatic pick_cmd(qid_t qid);
    int unsigned pick;
    cmd_pend_valid = 1'b1;
    cmd_pend.qid = qid;
    pick = $urandom_range(99, 0);
    if (pick < 40) begin
      cmd_pend.kind = MCMD_CLOSE;
    end else if (pick < 85) begin
      cmd_pend.kind = MCMD_SPLICE;
    end else begin
      cmd_pend.kind = MCMD_ABANDON;
    end
    if ((cmd_pend.kind == MCMD_SPLICE) &&
        ((model.mig[qid] == MIG_NORMAL) || (cmd_hold_valid && (cmd_hold.qid == qid)))) begin
      cmd_pend.kind = MCMD_CLOSE;
    end
    if (sp_pend_valid && (sp_pend.qid == qid)) begin
      cmd_pend.kind = MCMD_CLOSE;
    end
  endtask

  // a pop with room for any packet, or with a small room that some heads do not fit
  function automatic pkt_cells_t pick_room(bit any);
    return any ? '1 : pkt_cells_t'($urandom_range(4, 0));
  endfunction

  task automatic pick_sp(qid_t qid, bit any);
    if (cmd_pend_valid && (cmd_pend.kind != MCMD_CLOSE) && (cmd_pend.qid == qid)) return;
    sp_pend_valid = 1'b1;
    sp_pend.qid   = qid;
    sp_pend.room  = pick_room(any);
  endtask

  task automatic random_cycle();
    qid_t qid;
    if (!pend_valid && ($urandom_range(99, 0) < p_enq)) begin
      pend_valid = 1'b1;
      pend = new_enq(qid_t'($urandom_range(q_hi, q_lo)));
    end
    if (($urandom_range(99, 0) < p_launch) && pick_launch(q_lo, q_hi, 8, qid)) begin
      want_launch = 1'b1;
      want_launch_qid = qid;
    end
    if (!stat_last && ($urandom_range(99, 0) < p_stat)) begin
      want_stat = 1'b1;
      want_stat_qid = qid_t'($urandom_range(q_hi, q_lo));
    end
    if (!cmd_pend_valid && ($urandom_range(99, 0) < p_cmd)) begin
      pick_cmd(qid_t'($urandom_range(q_hi, q_lo)));
    end
    if (!rfa_pend_valid && ($urandom_range(
            99, 0
        ) < p_rfa) && (model.free_after(
            cycle, FREE_SETTLE
        ) >= 16)) begin
      rfa_pend_valid = 1'b1;
      rfa_pend = new_rfa(qid_t'($urandom_range(q_hi, q_lo)));
    end
    if (!sp_pend_valid && ($urandom_range(99, 0) < p_sp)) begin
      pick_sp(qid_t'($urandom_range(q_hi, q_lo)), $urandom_range(99, 0) < 75);
    end
    room = ($urandom_range(99, 0) < p_room);
    run_cycle();
  endtask

  task automatic random_traffic(int unsigned cycles);
    repeat (cycles) random_cycle();
  endtask

  task automatic drain();
    qid_t qid;
    // launches go on meanwhile, because a waiting enqueue may need a descriptor back
    while (pend_valid || cmd_pend_valid || rfa_pend_valid || sp_pend_valid || cmd_hold_valid ||
           rfa_hold_valid) begin
      if (pick_any(qid)) begin
        want_launch = 1'b1;
        want_launch_qid = qid;
      end
      run_cycle();
    end

    // T goes back into H
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (model.mig[q] != MIG_NORMAL) begin
        cmd_pend_valid = 1'b1;
        cmd_pend.kind  = MCMD_ABANDON;
        cmd_pend.qid   = qid_t'(q);
        while (cmd_pend_valid) run_cycle();
      end
    end
    while (cmd_hold_valid) run_cycle();

    while (model.held != 0) begin
      if (pick_any(qid)) begin
        want_launch = 1'b1;
        want_launch_qid = qid;
      end
      run_cycle();
    end
    while (!model.idle()) run_cycle();
    idle(FREE_SETTLE + 2);
    if (desc_free !== (DESC_W + 1)'(NUM_DESC)) begin
      model.error(cycle, $sformatf("%0d descriptors free after draining", desc_free));
    end
  endtask

  // directed steps, each waiting for its acceptance
  task automatic do_enq(qid_t qid, bit spill, bit lossless, bit with_room);
    while (pend_valid) run_cycle();
    pend_valid = 1'b1;
    pend = new_enq(qid);
    pend.spill = spill;
    pend.desc.lossless = lossless;
    room = with_room;
    while (pend_valid) run_cycle();
    room = 1'b0;
  endtask

  task automatic do_cmd(mig_cmd_e kind, qid_t qid);
    cmd_pend_valid = 1'b1;
    cmd_pend.kind  = kind;
    cmd_pend.qid   = qid;
    while (cmd_pend_valid) run_cycle();
    while (cmd_hold_valid) run_cycle();
  endtask

  task automatic do_rfa(qid_t qid);
    rfa_pend_valid = 1'b1;
    rfa_pend = new_rfa(qid);
    while (rfa_pend_valid) run_cycle();
    while (rfa_hold_valid) run_cycle();
  endtask

  task automatic do_sp(qid_t qid, bit any);
    sp_pend_valid = 1'b1;
    sp_pend.qid   = qid;
    sp_pend.room  = pick_room(any);
    while (sp_pend_valid) run_cycle();
  endtask

  task automatic do_launch(qid_t qid);
    while (!model.can_launch(
        qid, cycle + 1
    )) begin
      if (model.h_list[qid].size() == 0) begin
        model.error(cycle, $sformatf("directed launch of queue %0d with an empty H", qid));
        return;
      end
      run_cycle();
    end
    want_launch = 1'b1;
    want_launch_qid = qid;
    run_cycle();
  endtask

  task automatic launch_all(qid_t qid);
    while (model.h_list[qid].size() != 0) do_launch(qid);
  endtask

  // tests

  task automatic test_basic();
    for (int i = 0; i < 6; i++) ops(1'b1, 10'd5, 1'b0, '0);
    idle(4);
    for (int i = 0; i < 6; i++) begin
      ops(1'b0, '0, 1'b1, 10'd5);
      idle(2);
    end
    idle(6);
    for (int i = 0; i < 16; i++) ops(1'b1, qid_t'(i % 4), 1'b0, '0);
    idle(4);
    q_lo = 0;
    q_hi = 3;
    p_enq = 30;
    p_launch = 60;
    p_stat = 0;
    random_traffic(400);
    drain();
  endtask

  // every distance between one enqueue and one launch of a queue holding n packets
  task automatic test_same_queue();
    int unsigned qid;
    qid = 100;
    for (int unsigned n = 0; n <= 3; n++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        for (int unsigned gap = RELAUNCH_GAP; gap <= RELAUNCH_GAP + 1; gap++) begin
          for (int unsigned i = 0; i < n; i++) ops(1'b1, qid_t'(qid), 1'b0, '0);
          idle(4);
          // the launch is in slot 4 and the enqueue in slot 4 + offset
          for (int slot = 0; slot <= 12; slot++) begin
            bit do_enq;
            bit do_launch;
            do_enq = (slot == 4 + offset) || (slot == 4 + int'(gap));
            do_launch = (slot == 4) || (slot == 4 + int'(gap));
            if (do_launch && !model.can_launch(qid_t'(qid), cycle + 1)) do_launch = 1'b0;
            ops(do_enq, qid_t'(qid), do_launch, qid_t'(qid));
          end
          drain();
          qid++;
        end
      end
    end

    // one queue with an enqueue every cycle and a launch every third cycle
    for (int unsigned start = 0; start <= 2; start++) begin
      for (int unsigned i = 0; i < start; i++) ops(1'b1, 10'd7, 1'b0, '0);
      for (int slot = 0; slot < 60; slot++) begin
        ops(slot < 40, 10'd7, (slot % 3 == 0) && model.can_launch(10'd7, cycle + 1), 10'd7);
      end
      drain();
    end
  endtask

  // three queues, each launched exactly every third cycle while it has a packet
  task automatic test_relaunch();
    for (int round = 0; round < 4000; round++) begin
      qid_t qid;
      qid = qid_t'(20 + (round % 3));
      if (!pend_valid && ($urandom_range(99, 0) < 85)) begin
        pend_valid = 1'b1;
        pend = new_enq(qid_t'(20 + $urandom_range(2, 0)));
      end
      if (model.can_launch(qid, cycle + 1)) begin
        want_launch = 1'b1;
        want_launch_qid = qid;
      end
      run_cycle();
    end
    drain();
  endtask

  task automatic test_random();
    p_stat = 1;
    q_lo = 0;
    q_hi = 3;
    p_enq = 70;
    p_launch = 70;
    random_traffic(8000);
    q_hi = 63;
    p_enq = 90;
    p_launch = 85;
    random_traffic(8000);
    q_hi = NUM_QUEUES - 1;
    p_enq = 100;
    p_launch = 100;
    random_traffic(20000);
    p_enq = 60;
    random_traffic(8000);
    drain();
  endtask

  task automatic test_full_rate();
    q_lo = 0;
    q_hi = 15;
    p_enq = 100;
    p_launch = 100;
    p_stat = 0;
    random_traffic(20000);
    drain();
  endtask

  task automatic test_stat();
    q_lo = 0;
    q_hi = 7;
    p_enq = 60;
    p_launch = 50;
    p_stat = 25;
    random_traffic(6000);
    drain();
  endtask

  task automatic test_exhaust();
    int unsigned stuck;
    q_lo = 0;
    q_hi = NUM_QUEUES - 1;
    p_enq = 100;
    p_launch = 0;
    p_stat = 0;
    while (model.held < longint'(NUM_DESC)) random_cycle();
    idle(8);
    if (enq_ready || (desc_free != '0)) begin
      model.error(cycle, "pool exhausted but the queue manager still takes enqueues");
    end

    // one descriptor comes back at a time
    for (int i = 0; i < 20; i++) begin
      qid_t qid;
      if (!pend_valid) begin
        pend_valid = 1'b1;
        pend = new_enq(qid_t'($urandom_range(q_hi, q_lo)));
      end
      if (pick_launch(q_lo, q_hi, 64, qid)) begin
        want_launch = 1'b1;
        want_launch_qid = qid;
      end
      run_cycle();
      stuck = 0;
      while (pend_valid) begin
        run_cycle();
        stuck++;
        if (stuck > FREE_SETTLE) model.error(cycle, "freed descriptor not handed out again");
      end
    end

    // freed descriptors queue up behind a full buffer, then are handed out back to back
    p_enq = 0;
    p_launch = 100;
    random_traffic(300);
    p_enq = 100;
    p_launch = 0;
    random_traffic(300);

    // near exhaustion with both sides busy
    p_enq = 100;
    p_launch = 60;
    random_traffic(4000);
    drain();
  endtask

  task automatic test_reset_mid();
    q_lo = 0;
    q_hi = 15;
    p_enq = 80;
    p_launch = 70;
    p_stat = 2;
    random_traffic(3000);

    // reset with an enqueue waiting, which must wait for the tables
    if (!pend_valid) begin
      pend_valid = 1'b1;
      pend = new_enq(10'd3);
    end
    want_launch = 1'b0;
    reset_for(4);
    wait_init();
    if (pend_valid) run_cycle();
    if (pend_valid) model.error(cycle, "enqueue not taken in the first cycle after init");
    random_traffic(3000);

    // a one-cycle reset in full traffic
    p_enq = 100;
    p_launch = 100;
    random_traffic(500);
    reset_for(1);
    pend_valid = 1'b1;
    pend = new_enq(10'd9);
    wait_init();
    random_traffic(2000);
    drain();
  endtask

  task automatic mig_mix(int unsigned lo, int unsigned hi);
    q_lo = lo;
    q_hi = hi;
    p_enq = 70;
    p_launch = 70;
    p_stat = 2;
    p_spill = 60;
    p_room = 70;
    p_cmd = 20;
    p_rfa = 20;
    p_sp = 40;
    p_stop = 5;
    p_mode = 2;
  endtask

  task automatic test_mig_basic();
    // spill start, growth, close, re-spill, refused splice and splice behind H
    do_enq(10'd40, 1'b0, 1'b0, 1'b1);
    do_enq(10'd40, 1'b1, 1'b1, 1'b1);
    do_enq(10'd40, 1'b1, 1'b0, 1'b0);
    do_enq(10'd40, 1'b1, 1'b0, 1'b1);
    do_enq(10'd40, 1'b0, 1'b0, 1'b0);
    do_enq(10'd40, 1'b1, 1'b1, 1'b1);
    do_sp(10'd40, 1'b0);
    do_sp(10'd40, 1'b1);
    do_rfa(10'd40);
    do_rfa(10'd40);
    do_cmd(MCMD_CLOSE, 10'd40);
    do_enq(10'd40, 1'b1, 1'b0, 1'b1);
    do_cmd(MCMD_SPLICE, 10'd40);
    do_cmd(MCMD_CLOSE, 10'd40);
    do_enq(10'd40, 1'b1, 1'b0, 1'b0);
    do_enq(10'd40, 1'b1, 1'b1, 1'b1);
    do_cmd(MCMD_CLOSE, 10'd40);
    do_cmd(MCMD_SPLICE, 10'd40);
    do_enq(10'd40, 1'b0, 1'b0, 1'b0);
    idle(4);
    launch_all(10'd40);

    // T spliced into an empty H
    do_enq(10'd41, 1'b1, 1'b0, 1'b1);
    for (int i = 0; i < 3; i++) do_enq(10'd41, 1'b0, 1'b0, 1'b0);
    do_cmd(MCMD_CLOSE, 10'd41);
    do_cmd(MCMD_SPLICE, 10'd41);
    launch_all(10'd41);

    // abandon from SPILLING, from CLOSING and of a NORMAL queue
    do_enq(10'd42, 1'b1, 1'b0, 1'b1);
    do_enq(10'd42, 1'b0, 1'b0, 1'b0);
    do_cmd(MCMD_ABANDON, 10'd42);
    launch_all(10'd42);
    do_enq(10'd43, 1'b0, 1'b0, 1'b0);
    do_enq(10'd43, 1'b0, 1'b0, 1'b0);
    do_enq(10'd43, 1'b1, 1'b0, 1'b1);
    do_enq(10'd43, 1'b1, 1'b0, 1'b1);
    do_cmd(MCMD_CLOSE, 10'd43);
    do_cmd(MCMD_ABANDON, 10'd43);
    launch_all(10'd43);
    do_cmd(MCMD_ABANDON, 10'd44);
    do_cmd(MCMD_CLOSE, 10'd44);

    // peek and pop of an empty T, then a splice with both lists empty
    do_sp(10'd45, 1'b0);
    do_sp(10'd45, 1'b1);
    do_enq(10'd46, 1'b1, 1'b0, 1'b1);
    do_enq(10'd46, 1'b1, 1'b0, 1'b1);
    do_sp(10'd46, 1'b1);
    do_sp(10'd46, 1'b0);
    do_sp(10'd46, 1'b1);
    do_sp(10'd46, 1'b1);
    do_sp(10'd46, 1'b0);
    do_cmd(MCMD_CLOSE, 10'd46);
    do_cmd(MCMD_SPLICE, 10'd46);
    do_enq(10'd46, 1'b0, 1'b0, 1'b0);
    launch_all(10'd46);

    // refill appends keep their place in H ahead of T
    do_enq(10'd47, 1'b0, 1'b0, 1'b0);
    do_enq(10'd47, 1'b0, 1'b0, 1'b0);
    do_enq(10'd47, 1'b1, 1'b0, 1'b1);
    do_enq(10'd47, 1'b0, 1'b0, 1'b0);
    for (int i = 0; i < 3; i++) do_rfa(10'd47);
    do_launch(10'd47);
    do_rfa(10'd47);
    do_cmd(MCMD_CLOSE, 10'd47);
    do_cmd(MCMD_SPLICE, 10'd47);
    launch_all(10'd47);

    // splices with no dequeue between them must not revive the head of an old T
    do_enq(10'd49, 1'b0, 1'b0, 1'b0);
    for (int round = 0; round < 3; round++) begin
      do_enq(10'd49, 1'b1, 1'b0, 1'b1);
      do_enq(10'd49, 1'b0, 1'b0, 1'b0);
      do_enq(10'd49, 1'b0, 1'b0, 1'b0);
      if (round == 0) do_sp(10'd49, 1'b1);
      do_cmd(MCMD_CLOSE, 10'd49);
      do_cmd(MCMD_SPLICE, 10'd49);
    end
    do_enq(10'd49, 1'b1, 1'b0, 1'b1);
    do_enq(10'd49, 1'b0, 1'b0, 1'b0);
    do_sp(10'd49, 1'b0);
    do_sp(10'd49, 1'b1);
    do_cmd(MCMD_ABANDON, 10'd49);
    launch_all(10'd49);

    // a refill append to an empty H, then spill pops and launches taking turns
    do_rfa(10'd48);
    for (int i = 0; i < 3; i++) do_enq(10'd48, 1'b0, 1'b0, 1'b0);
    do_enq(10'd48, 1'b1, 1'b0, 1'b1);
    for (int i = 0; i < 4; i++) do_enq(10'd48, 1'b0, 1'b0, 1'b0);
    for (int i = 0; i < 4; i++) begin
      do_launch(10'd48);
      do_sp(10'd48, 1'b1);
    end
    do_sp(10'd48, 1'b1);
    drain();

    mig_mix(0, 7);
    random_traffic(4000);
    drain();
  endtask

  // a spill pop of a closing queue |distance| cycles before or after its splice
  task automatic pop_splice_meet(qid_t qid, mig_cmd_e kind, bit h_busy, int distance);
    if (h_busy) do_enq(qid, 1'b0, 1'b0, 1'b0);
    do_enq(qid, 1'b1, 1'b0, 1'b1);
    do_enq(qid, 1'b0, 1'b0, 1'b0);
    do_enq(qid, 1'b0, 1'b0, 1'b0);
    do_cmd(MCMD_CLOSE, qid);
    idle(3);
    if (distance < 0) begin
      cmd_pend_valid = 1'b1;
      cmd_pend.kind  = kind;
      cmd_pend.qid   = qid;
      run_cycle();
      repeat (-distance) run_cycle();
      sp_pend_valid = 1'b1;
      sp_pend.qid   = qid;
      sp_pend.room  = '1;
      run_cycle();
    end else begin
      sp_pend_valid = 1'b1;
      sp_pend.qid   = qid;
      sp_pend.room  = '1;
      run_cycle();
      repeat (distance - 1) run_cycle();
      cmd_pend_valid = 1'b1;
      cmd_pend.kind  = kind;
      cmd_pend.qid   = qid;
      run_cycle();
      run_cycle();
    end
    if (cmd_pend_valid || sp_pend_valid || cmd_hold_valid) begin
      model.error(cycle, "directed splice and pop not issued in their cycles");
    end
    drain();
  endtask

  // one or two queues with every operation frequent, so that every pair of
  // operations meets in equal and consecutive cycles
  task automatic test_mig_same_queue();
    int distances[3] = '{-2, -1, 2};
    foreach (distances[i]) begin
      int distance;
      distance = distances[i];
      pop_splice_meet(10'd9, MCMD_SPLICE, 1'b1, distance);
      pop_splice_meet(10'd9, MCMD_ABANDON, 1'b0, distance);
      pop_splice_meet(10'd9, MCMD_SPLICE, 1'b0, distance);
    end
    for (int round = 0; round < 12; round++) begin
      mig_mix(round % 4, (round % 4) + ((round < 6) ? 0 : 1));
      p_enq = (round % 2 == 0) ? 70 : 35;
      p_launch = 90;
      p_sp = 60;
      p_cmd = 25 + 5 * (round % 3);
      p_rfa = 30;
      random_traffic(3000);
      drain();
    end
  endtask

  task automatic test_mig_random();
    mig_mix(0, 3);
    random_traffic(6000);
    mig_mix(0, 63);
    p_enq = 95;
    p_launch = 90;
    random_traffic(8000);
    mig_mix(0, NUM_QUEUES - 1);
    p_enq = 100;
    p_launch = 100;
    p_sp = 60;
    random_traffic(12000);
    mig_mix(0, 15);
    p_rfa = 60;
    p_cmd = 40;
    random_traffic(6000);
    drain();
  endtask

  task automatic test_mig_reset();
    mig_mix(0, 7);
    random_traffic(3000);

    // reset under traffic, then every kind of operation in the first cycle after init
    reset_for(3);
    wait_init();
    pend_valid = 1'b1;
    pend = new_enq(10'd2);
    pend.spill = 1'b1;
    pend.desc.lossless = 1'b0;
    room = 1'b1;
    rfa_pend_valid = 1'b1;
    rfa_pend = new_rfa(10'd2);
    cmd_pend_valid = 1'b1;
    cmd_pend.kind = MCMD_CLOSE;
    cmd_pend.qid = 10'd3;
    sp_pend_valid = 1'b1;
    sp_pend.qid = 10'd2;
    sp_pend.room = '1;
    run_cycle();
    if (pend_valid || cmd_pend_valid || rfa_pend_valid || sp_pend_valid) begin
      model.error(cycle, "a request was not taken in the first cycle after init");
    end
    random_traffic(3000);

    // a one-cycle reset with requests waiting
    p_enq = 100;
    p_launch = 100;
    random_traffic(500);
    reset_for(1);
    wait_init();
    random_traffic(2000);
    drain();
  endtask

  initial begin
    model = new();
    cycle = 0;
    seq = 0;
    rr_qid = 0;
    pend_valid = 1'b0;
    cmd_pend_valid = 1'b0;
    rfa_pend_valid = 1'b0;
    sp_pend_valid = 1'b0;
    cmd_hold_valid = 1'b0;
    rfa_hold_valid = 1'b0;
    room = 1'b0;
    p_spill = 0;
    p_room = 0;
    p_cmd = 0;
    p_rfa = 0;
    p_sp = 0;
    p_stop = 0;
    p_mode = 0;
    q_lo = 0;
    q_hi = 0;
    pop_hist_valid = '{default: 1'b0};
    pop_hist_qid = '{default: '0};
    lossless_next = '0;
    want_launch = 1'b0;
    want_stat = 1'b0;
    stat_last = 1'b0;
    reset_now = 1'b1;
    reset_last = 1'b0;
    release_cycle = 0;
    rst_n = 1'b0;
    enq_valid = 1'b0;
    enq = '0;
    launch_valid = 1'b0;
    launch_qid = '0;
    launch_port = '0;
    stat_rd_valid = 1'b0;
    stat_rd_qid = '0;
    dram_room = 1'b0;
    mig_cmd_valid = 1'b0;
    mig_cmd = '0;
    rfa_valid = 1'b0;
    rfa = '0;
    sp_req_valid = 1'b0;
    sp_req = '0;
    trace = $test$plusargs("TRACE");
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    case (test_name)
      "exhaust": watchdog = 400000;
      "random": watchdog = 200000;
      "mig_same_queue": watchdog = 200000;
      "mig_random": watchdog = 200000;
      default: watchdog = 100000;
    endcase

    reset_for(5);
    wait_init();
    case (test_name)
      "basic": test_basic();
      "same_queue": test_same_queue();
      "relaunch": test_relaunch();
      "random": test_random();
      "full_rate": test_full_rate();
      "stat": test_stat();
      "exhaust": test_exhaust();
      "reset_mid": test_reset_mid();
      "mig_basic": test_mig_basic();
      "mig_same_queue": test_mig_same_queue();
      "mig_random": test_mig_random();
      "mig_reset": test_mig_reset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    idle(8);

    $display(
        "test %s: %0d cycles, %0d launches, %0d spill answers, %0d events, %0d migration events, %0d status reads checked",
        test_name, cycle, model.checked_launches, model.checked_answers, model.checked_events,
        model.checked_mig_events, model.checked_stats);
    model.report_hits();
    if ((test_name inside {"mig_basic", "mig_random"}) && !model.all_kinds_hit()) begin
      model.error(cycle, "a migration operation was never driven");
    end
    if ((test_name == "mig_same_queue") && !model.all_meets_hit()) begin
      model.error(cycle, "a meet of two operations on one queue was never driven");
    end
    if ((test_name inside {"same_queue", "relaunch", "random", "full_rate"}) && !model.all_hit()) begin
      model.error(cycle, "a hazard case was never driven");
    end
    if ((model.errors != 0) || !model.idle()) begin
      $fatal(1, "TEST FAILED %s with %0d errors", test_name, model.errors);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
