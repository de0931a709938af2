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
  logic stat_rd_valid;
  qid_t stat_rd_qid;
  logic stat_valid;
  logic [CELL_CNT_W-1:0] stat_pkts;
  mig_state_e stat_state;
  logic [DESC_W:0] desc_free;
  logic init_done;

  sht_qm u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_enq_valid    (enq_valid),
      .o_enq_ready    (enq_ready),
      .i_enq          (enq),
      .i_launch_valid (launch_valid),
      .i_launch_qid   (launch_qid),
      .i_launch_port  (launch_port),
      .o_launch_valid (out_launch_valid),
      .o_launch       (out_launch),
      .o_rel_valid    (rel_valid),
      .o_rel          (rel),
      .o_evt_enq_valid(evt_enq_valid),
      .o_evt_enq      (evt_enq),
      .o_evt_deq_valid(evt_deq_valid),
      .o_evt_deq      (evt_deq),
      .i_stat_rd_valid(stat_rd_valid),
      .i_stat_rd_qid  (stat_rd_qid),
      .o_stat_rd_valid(stat_valid),
      .o_stat_rd_pkts (stat_pkts),
      .o_stat_rd_state(stat_state),
      .o_desc_free    (desc_free),
      .o_init_done    (init_done)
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

  // enqueue held until it is accepted
  bit pend_valid;
  qm_enq_t pend;

  // what the test asks for in the next cycle
  bit want_launch;
  qid_t want_launch_qid;
  bit want_stat;
  qid_t want_stat_qid;

  // operations of the previous cycle, for the status expectation
  bit last_launch;
  qid_t last_launch_qid;
  bit last_enq;
  qid_t last_enq_qid;
  bit stat_last;

  // random traffic
  int unsigned q_lo;
  int unsigned q_hi;
  int unsigned p_enq;
  int unsigned p_launch;
  int unsigned p_stat;
  int unsigned rr_qid;

  function automatic qm_enq_t new_enq(qid_t qid);
    qm_enq_t e;
    e.qid = qid;
    e.desc.bytes = pkt_bytes_t'($urandom_range(MAX_PKT_BYTES, MIN_PKT_BYTES));
    if ($urandom_range(3, 0) == 0) begin
      e.desc.bytes = pkt_bytes_t'(MIN_PKT_BYTES);
    end
    e.desc.cells = cells_of(e.desc.bytes);
    e.desc.head.two = 1'($urandom);
    e.desc.head.c0 = cell_id_t'(seq);
    e.desc.head.c1 = cell_id_t'($urandom);
    e.desc.iclass = iclass_t'($urandom_range(NUM_ICLASS - 1, 0));
    e.desc.pool = pool_t'($urandom);
    e.desc.charge = charge_e'($urandom);
    e.desc.lossless = 1'($urandom);
    e.desc.mark = 1'($urandom);
    e.desc.err = 1'($urandom);
    e.desc.mcast = 1'($urandom);
    e.desc.class_last = 1'($urandom);
    seq++;
    return e;
  endfunction

  task automatic check_outputs();
    bit init_expected;
    init_expected = !reset_now && (cycle >= release_cycle + longint'(INIT_CYCLES));

    if (reset_last) begin
      // the cycle after reset was asserted, nothing may be valid
      if (out_launch_valid || rel_valid || evt_enq_valid || evt_deq_valid || stat_valid) begin
        model.error(cycle, "output valid while in reset");
      end
    end else begin
      model.check_launch(cycle, out_launch_valid, out_launch, rel_valid, rel);
      model.check_evt(cycle, "enqueue", evt_enq_valid, evt_enq, model.exp_enq);
      model.check_evt(cycle, "dequeue", evt_deq_valid, evt_deq, model.exp_deq);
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
    model.retire_launch_cycles(cycle);
  endtask

  // one clock cycle: check, drive, let the design take it, update the model
  task automatic run_cycle();
    bit enq_taken;
    bit must_ready;
    bit may_ready;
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
    #0.2;

    must_ready = !reset_now && (cycle >= release_cycle + longint'(INIT_CYCLES)) && !stat_last &&
        (model.free_after(cycle, FREE_SETTLE) >= 1);
    may_ready = !reset_now && (cycle >= release_cycle + longint'(INIT_CYCLES)) && !stat_last &&
        (model.free_after(cycle, FREE_LAT) >= 1);
    if (must_ready && (enq_ready !== 1'b1)) begin
      model.error(cycle, "o_enq_ready low although a descriptor is free");
    end
    if (!may_ready && (enq_ready !== 1'b0)) begin
      model.error(cycle, "o_enq_ready high while the queue manager cannot take an enqueue");
    end
    enq_taken = pend_valid && enq_ready;

    if (stat_rd_valid) begin
      model.expect_stat(cycle, (CELL_CNT_W)'(model.count(stat_rd_qid
                        ) + ((last_launch && last_launch_qid == stat_rd_qid) ? 1 : 0) -
                            ((last_enq && last_enq_qid == stat_rd_qid) ? 1 : 0)));
    end

    if (trace && (launch_valid || enq_taken)) begin
      $display("cycle %0d: launch %b q%0d, enqueue %b q%0d seq %0d", cycle, launch_valid,
               launch_qid, enq_taken, pend.qid, pend.desc.head.c0);
    end

    @(posedge clk);
    if (reset_now && !reset_last) begin
      model.reset();
    end
    if (!reset_now) begin
      model.apply(cycle, launch_valid, launch_qid, launch_port, enq_taken, pend);
    end
    last_launch = launch_valid;
    last_launch_qid = launch_qid;
    last_enq = enq_taken;
    last_enq_qid = pend.qid;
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
    run_cycle();
  endtask

  task automatic random_traffic(int unsigned cycles);
    repeat (cycles) random_cycle();
  endtask

  task automatic drain();
    qid_t qid;
    while (pend_valid) run_cycle();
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

  initial begin
    model = new();
    cycle = 0;
    seq = 0;
    rr_qid = 0;
    pend_valid = 1'b0;
    want_launch = 1'b0;
    want_stat = 1'b0;
    stat_last = 1'b0;
    last_launch = 1'b0;
    last_enq = 1'b0;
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
    trace = $test$plusargs("TRACE");
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    case (test_name)
      "exhaust": watchdog = 400000;
      "random":  watchdog = 200000;
      default:   watchdog = 100000;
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
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    idle(8);

    $display("test %s: %0d cycles, %0d launches, %0d events, %0d status reads checked", test_name,
             cycle, model.checked_launches, model.checked_events, model.checked_stats);
    model.report_hits();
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
