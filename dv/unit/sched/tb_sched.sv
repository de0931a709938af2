module tb_sched;
  import sht_pkg::*;

  localparam int unsigned STARVE_LIMIT = 2;
  localparam int unsigned STALL_LIMIT = 12;
  localparam int unsigned SWEEP_WAIT = 160;

  logic clk;
  logic rst_n;
  eclass_cfg_t eclass_cfg[NUM_ECLASS];
  port_cfg_t port_cfg[NUM_PORTS];
  logic commit;
  logic evt_enq_valid;
  qm_evt_t evt_enq;
  logic evt_deq_valid;
  qm_evt_t evt_deq;
  logic launch_valid;
  qid_t launch_qid;
  port_t launch_port;
  logic [NUM_PORTS-1:0] deq_ready;
  logic [NUM_PORTS-1:0] credit_return;
  logic [NUM_ECLASS-1:0] pause;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  sht_sched u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_eclass_cfg   (eclass_cfg),
      .i_port_cfg     (port_cfg),
      .i_commit       (commit),
      .i_evt_enq_valid(evt_enq_valid),
      .i_evt_enq      (evt_enq),
      .i_evt_deq_valid(evt_deq_valid),
      .i_evt_deq      (evt_deq),
      .o_launch_valid (launch_valid),
      .o_launch_qid   (launch_qid),
      .o_launch_port  (launch_port),
      .i_deq_ready    (deq_ready),
      .i_credit_return(credit_return),
      .i_pause        (pause)
  );

  // test knobs
  string test_name;
  int unsigned cycles;
  int unsigned arrive_pct;
  int unsigned ready_pct;
  int unsigned return_pct;
  int unsigned min_bytes;
  int unsigned max_bytes;
  int unsigned small_pct;
  int unsigned evt_lat;
  int unsigned keep_backlog;
  int unsigned commit_cycle;
  int unsigned min_rate_milli;
  int unsigned deq_model_lat;

  // queue manager stand-in: packet lengths per queue
  int unsigned qm_list[NUM_QUEUES][$];
  int qm_pending_launch[NUM_QUEUES];
  qid_t evt_due_qid[$];
  int unsigned evt_due_cycle[$];

  // model of the flat rule, from what the scheduler has been told
  int model_port[NUM_QUEUES];
  bit vis_backlog[NUM_QUEUES];
  int unsigned vis_bytes[NUM_QUEUES];
  bit pending[NUM_QUEUES];
  int last_launch[NUM_QUEUES];
  int credit[NUM_PORTS];
  int unsigned credit_init[NUM_PORTS];
  int unsigned owed[NUM_PORTS];
  int unsigned stall[NUM_PORTS];
  int unsigned starve[NUM_QUEUES][NUM_QUEUES];
  qid_t port_queues[NUM_PORTS][$];

  // dequeue stand-in: two slots, one per port, freed after the last read
  int slot_free_at[2];
  int slot_port[2];

  int cycle;
  int unsigned errors;
  int unsigned launches;
  int unsigned launches_window;
  int window_start;
  int unsigned port_launches[NUM_PORTS];
  bit commit_due;
  bit commit_seen;
  bit traffic_on;
  int unsigned reset_cycle;
  int live_from;

  function automatic int beats_model(int unsigned bytes);
    return (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic int unsigned pick_bytes();
    if ($urandom_range(99) < small_pct) begin
      return min_bytes;
    end
    return $urandom_range(max_bytes, min_bytes);
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // class ranges: consecutive runs of queues, some left unmapped
  task automatic build_ranges(int unsigned per_port_queues, bit sparse, int unsigned only_port,
                              bit one_port);
    int unsigned next_q;
    next_q = 0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      model_port[q] = -1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_queues[p].delete();
    end
    for (int e = 0; e < NUM_ECLASS; e++) begin
      int unsigned count;
      int unsigned port;
      port = e / NUM_PRIOS;
      eclass_cfg[e] = '0;
      if (one_port && port != only_port) begin
        continue;
      end
      if (sparse) begin
        next_q += $urandom_range(3);
        count = $urandom_range(per_port_queues / 4);
      end else begin
        count = (e % NUM_PRIOS == 0) ? per_port_queues : 0;
      end
      if (next_q + count > NUM_QUEUES) begin
        count = 0;
      end
      eclass_cfg[e].qbase   = qid_t'(next_q);
      eclass_cfg[e].qcount  = (QID_W + 1)'(count);
      eclass_cfg[e].quantum = 16'd2048;
      for (int i = 0; i < count; i++) begin
        model_port[next_q+i] = port;
        port_queues[port].push_back(qid_t'(next_q + i));
      end
      next_q += count;
    end
  endtask

  task automatic configure();
    int unsigned per_port;
    bit sparse;
    bit one_port;
    int unsigned only_port;
    cycles = 20000;
    arrive_pct = 60;
    ready_pct = 70;
    return_pct = 40;
    min_bytes = MIN_PKT_BYTES;
    max_bytes = 8192;
    small_pct = 40;
    evt_lat = $urandom_range(QM_EVT_LAT, 1);
    void'($value$plusargs("EVT_LAT=%d", evt_lat));
    keep_backlog = 0;
    commit_cycle = 0;
    min_rate_milli = 0;
    reset_cycle = 0;
    deq_model_lat = 0;
    per_port = 24;
    sparse = 1;
    one_port = 0;
    only_port = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      credit_init[p] = $urandom_range(200, 64);
    end
    case (test_name)
      "random": begin
      end
      "credits": begin
        ready_pct  = 90;
        return_pct = 15;
        max_bytes  = 2048;
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = $urandom_range(20, 16);
        end
      end
      "jumbo": begin
        min_bytes  = 8000;
        max_bytes  = MAX_PKT_BYTES;
        small_pct  = 0;
        return_pct = 90;
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = MAX_PKT_BEATS + $urandom_range(40);
        end
      end
      "commit": begin
        commit_cycle = 6000;
        max_bytes = 4096;
      end
      "rate": begin
        cycles = 6000;
        ready_pct = 100;
        return_pct = 100;
        max_bytes = MIN_PKT_BYTES;
        keep_backlog = 4;
        per_port = 8;
        sparse = 0;
        min_rate_milli = 518;
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
        end
      end
      "relaunch": begin
        cycles = 6000;
        ready_pct = 100;
        return_pct = 100;
        max_bytes = MIN_PKT_BYTES;
        keep_backlog = 4;
        per_port = 1;
        sparse = 0;
        one_port = 1;
        only_port = 4;
        min_rate_milli = 259;
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
        end
      end
      "relaunch_deq": begin
        cycles = 6000;
        ready_pct = 100;
        return_pct = 100;
        max_bytes = MIN_PKT_BYTES;
        keep_backlog = 4;
        per_port = 1;
        sparse = 0;
        one_port = 1;
        only_port = 4;
        deq_model_lat = 2;
        min_rate_milli = 259;
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
        end
      end
      "rate_deq": begin
        cycles = 6000;
        ready_pct = 100;
        return_pct = 100;
        max_bytes = MIN_PKT_BYTES;
        keep_backlog = 4;
        per_port = 8;
        sparse = 0;
        deq_model_lat = 2;
        min_rate_milli = 518;
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
        end
      end
      "reset": begin
        reset_cycle = 5000;
      end
      "port_rate4": begin
        cycles = 6000;
        ready_pct = 100;
        return_pct = 100;
        max_bytes = MIN_PKT_BYTES;
        keep_backlog = 4;
        per_port = 2;
        void'($value$plusargs("QUEUES=%d", per_port));
        void'($value$plusargs("DEPTH=%d", keep_backlog));
        void'($value$plusargs("DEQ_LAT=%d", deq_model_lat));
        sparse = 0;
        one_port = 1;
        only_port = 4;
        evt_lat = QM_EVT_LAT;
        min_rate_milli = 300;
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
        end
      end
      "port_rate": begin
        cycles = 6000;
        ready_pct = 100;
        return_pct = 100;
        max_bytes = MIN_PKT_BYTES;
        keep_backlog = 4;
        per_port = 4;
        sparse = 0;
        one_port = 1;
        only_port = 4;
        min_rate_milli = 259;
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
        end
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
    if (deq_model_lat != 0) begin
      void'($value$plusargs("DEQ_LAT=%d", deq_model_lat));
    end
    build_ranges(per_port, sparse, only_port, one_port);
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_cfg[p] = '0;
      port_cfg[p].quantum = 16'd2048;
      port_cfg[p].credit_init = CREDIT_W'(credit_init[p]);
    end
    $display("tb_sched: test %s, event latency %0d, dequeue latency %0d, cycles %0d", test_name,
             evt_lat, deq_model_lat, cycles);
  endtask

  // pick an arriving packet; keep_backlog tops up mapped queues instead
  task automatic arrival(output bit valid, output qid_t qid);
    valid = 1'b0;
    qid   = '0;
    if (!traffic_on) begin
      return;
    end
    if (keep_backlog != 0) begin
      for (int p = 0; p < NUM_PORTS && !valid; p++) begin
        for (int i = 0; i < port_queues[p].size(); i++) begin
          if (qm_list[port_queues[p][i]].size() < keep_backlog && !valid) begin
            valid = 1'b1;
            qid   = port_queues[p][i];
          end
        end
      end
      if (valid && $urandom_range(1) == 0) begin
        int unsigned p;
        int unsigned tries;
        p = $urandom_range(NUM_PORTS - 1);
        for (tries = 0; tries < 8; tries++) begin
          if (port_queues[p].size() != 0) begin
            qid_t q;
            q = port_queues[p][$urandom_range(port_queues[p].size()-1)];
            if (qm_list[q].size() < keep_backlog) begin
              qid = q;
              break;
            end
          end
          p = (p + 1) % NUM_PORTS;
        end
      end
      return;
    end
    if ($urandom_range(99) < arrive_pct) begin
      valid = 1'b1;
      if ($urandom_range(19) == 0) begin
        qid = qid_t'($urandom_range(NUM_QUEUES - 1));
      end else begin
        port_t p;
        p = port_t'($urandom_range(NUM_PORTS - 1));
        if (port_queues[p].size() == 0) begin
          qid = qid_t'($urandom_range(NUM_QUEUES - 1));
        end else begin
          qid = port_queues[p][$urandom_range(port_queues[p].size()-1)];
        end
      end
    end
  endtask

  function automatic bit eligible_in_model(qid_t q);
    return model_port[q] >= 0 && vis_backlog[q] && !pending[q];
  endfunction

  // one cycle: drive, settle, check, update
  task automatic step();
    bit arr_valid;
    qid_t arr_qid;
    bit deq_valid;
    qid_t deq_qid;
    int beats;
    port_t p;
    qid_t q;

    // deq event due this cycle
    deq_valid = 1'b0;
    deq_qid   = '0;
    if (evt_due_cycle.size() != 0 && evt_due_cycle[0] == cycle) begin
      void'(evt_due_cycle.pop_front());
      deq_qid   = evt_due_qid.pop_front();
      deq_valid = 1'b1;
    end

    arrival(arr_valid, arr_qid);
    evt_enq_valid = 1'b0;
    evt_enq = '0;
    if (arr_valid) begin
      bit was_empty;
      was_empty = qm_list[arr_qid].size() == 0;
      qm_list[arr_qid].push_back(pick_bytes());
      if (was_empty && qm_pending_launch[arr_qid] == 0 && !(deq_valid && deq_qid == arr_qid)) begin
        evt_enq_valid = 1'b1;
        evt_enq.qid = arr_qid;
        evt_enq.backlog = 1'b1;
        evt_enq.head_bytes = pkt_bytes_t'(qm_list[arr_qid][0]);
      end
    end

    evt_deq_valid = deq_valid;
    evt_deq = '0;
    if (deq_valid) begin
      qm_pending_launch[deq_qid]--;
      evt_deq.qid = deq_qid;
      evt_deq.backlog = qm_list[deq_qid].size() != 0;
      evt_deq.head_bytes = (qm_list[deq_qid].size() != 0) ? pkt_bytes_t'(qm_list[deq_qid][0]) : '0;
    end

    for (int i = 0; i < NUM_PORTS; i++) begin
      if (deq_model_lat != 0) begin
        int unsigned busy;
        busy = 0;
        deq_ready[i] = 1'b1;
        for (int j = 0; j < 2; j++) begin
          if (slot_free_at[j] > cycle) begin
            busy++;
            if (slot_port[j] == i) begin
              deq_ready[i] = 1'b0;
            end
          end
        end
        if (busy == 2) begin
          deq_ready[i] = 1'b0;
        end
      end else begin
        deq_ready[i] = $urandom_range(99) < ready_pct;
      end
      credit_return[i] = owed[i] != 0 && $urandom_range(99) < return_pct;
    end
    commit = commit_due;
    pause  = NUM_ECLASS'({$urandom, $urandom});

    #1;

    // launch against the model
    if (launch_valid) begin
      p = launch_port;
      q = launch_qid;
      launches++;
      launches_window++;
      port_launches[p]++;
      if (model_port[q] != int'(p)) begin
        fail($sformatf("launch of queue %0d on port %0d, model maps it to %0d", q, p, model_port[q]
             ));
      end
      if (!vis_backlog[q]) begin
        fail($sformatf("launch of queue %0d with no backlog", q));
      end
      if (pending[q]) begin
        fail($sformatf("launch of queue %0d before its deq event", q));
      end
      if (cycle - last_launch[q] < RELAUNCH_GAP) begin
        fail($sformatf("queue %0d relaunched after %0d cycles", q, cycle - last_launch[q]));
      end
      if (!deq_ready[p]) begin
        fail($sformatf("launch on port %0d while the dequeue was not ready", p));
      end
      beats = beats_model(vis_bytes[q]);
      if (credit[p] < beats) begin
        fail($sformatf("launch of %0d beats on port %0d with %0d credits", beats, p, credit[p]));
      end
      if (qm_list[q].size() == 0) begin
        fail($sformatf("queue %0d launched while the queue manager holds nothing", q));
      end else begin
        void'(qm_list[q].pop_front());
      end
      credit[p] -= beats;
      owed[p] += beats;
      if (deq_model_lat != 0) begin
        // the first read goes with the descriptor, later ones every two cycles
        bit j;
        j = slot_free_at[0] > cycle;
        slot_free_at[j] = cycle + deq_model_lat + 2 * (beats - 1) + 1;
        slot_port[j] = int'(p);
      end
      pending[q] = 1'b1;
      qm_pending_launch[q]++;
      last_launch[q] = cycle;
      evt_due_qid.push_back(q);
      evt_due_cycle.push_back(cycle + evt_lat);
      for (int i = 0; i < port_queues[p].size(); i++) begin
        qid_t r;
        r = port_queues[p][i];
        if (r != q && eligible_in_model(r)) begin
          starve[r][q]++;
          if (starve[r][q] > STARVE_LIMIT) begin
            fail($sformatf("queue %0d launched %0d times while queue %0d waited", q, starve[r][q], r
                 ));
          end
        end
      end
      for (int i = 0; i < NUM_QUEUES; i++) begin
        starve[q][i] = 0;
      end
    end

    // liveness: an eligible packet that fits must go out soon
    for (int i = 0; i < NUM_PORTS; i++) begin
      bit ready_work;
      bit all_fit;
      // the held packet is not known to the model, so every candidate must fit
      ready_work = 1'b0;
      all_fit = 1'b1;
      for (int j = 0; j < port_queues[i].size(); j++) begin
        qid_t r;
        r = port_queues[i][j];
        if (eligible_in_model(r)) begin
          ready_work = 1'b1;
          if (credit[i] < beats_model(vis_bytes[r])) begin
            all_fit = 1'b0;
          end
        end
      end
      ready_work = ready_work && all_fit;
      if ((launch_valid && launch_port == port_t'(i)) || !ready_work) begin
        stall[i] = 0;
      end else if (ready_work && deq_ready[i] && !launch_valid && cycle >= live_from) begin
        stall[i]++;
        if (stall[i] == STALL_LIMIT) begin
          fail($sformatf(
               "port %0d has work and credit but launched nothing for %0d cycles", i, STALL_LIMIT));
        end
      end
    end

    // apply this cycle to the model
    if (evt_enq_valid) begin
      vis_backlog[evt_enq.qid] = evt_enq.backlog;
      vis_bytes[evt_enq.qid]   = int'(evt_enq.head_bytes);
    end
    if (evt_deq_valid) begin
      vis_backlog[evt_deq.qid] = evt_deq.backlog;
      vis_bytes[evt_deq.qid] = int'(evt_deq.head_bytes);
      pending[evt_deq.qid] = 1'b0;
      if (!evt_deq.backlog) begin
        for (int i = 0; i < NUM_QUEUES; i++) begin
          starve[evt_deq.qid][i] = 0;
        end
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (credit_return[i]) begin
        credit[i]++;
        owed[i]--;
      end
    end
    // credits follow a commit one cycle after the pulse
    if (commit_seen) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        credit[i] += int'(port_cfg[i].credit_init) - int'(credit_init[i]);
        credit_init[i] = int'(port_cfg[i].credit_init);
      end
    end
    commit_seen = commit;
    commit_due  = 1'b0;
  endtask

  // reset in mid-traffic: the queue manager stand-in and the model start over with the block
  task automatic mid_reset();
    rst_n = 1'b0;
    evt_enq_valid = 1'b0;
    evt_deq_valid = 1'b0;
    credit_return = '0;
    repeat (3) @(posedge clk);
    #1;
    clear_model();
    rst_n = 1'b1;
    live_from = cycle + SWEEP_WAIT;
    $display("tb_sched: reset at cycle %0d, traffic continues in the next cycle", cycle);
  endtask

  task automatic clear_model();
    evt_due_qid.delete();
    evt_due_cycle.delete();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      qm_list[q].delete();
      vis_backlog[q] = 1'b0;
      vis_bytes[q] = 0;
      pending[q] = 1'b0;
      last_launch[q] = -100;
      qm_pending_launch[q] = 0;
      for (int i = 0; i < NUM_QUEUES; i++) begin
        starve[q][i] = 0;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      credit[p] = credit_init[p];
      owed[p]   = 0;
      stall[p]  = 0;
      if (p < 2) begin
        slot_free_at[p] = 0;
        slot_port[p] = -1;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end
    errors = 0;
    launches = 0;
    launches_window = 0;
    commit_due = 1'b0;
    commit_seen = 1'b0;
    traffic_on = 1'b0;
    configure();
    clear_model();
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_launches[p] = 0;
    end
    live_from = 0;
    rst_n = 1'b0;
    commit = 1'b0;
    evt_enq_valid = 1'b0;
    evt_enq = '0;
    evt_deq_valid = 1'b0;
    evt_deq = '0;
    deq_ready = '0;
    credit_return = '0;
    pause = '0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle = 0;

    // traffic starts once the queue map is built
    while (cycle < cycles + SWEEP_WAIT) begin
      @(posedge clk);
      #1;
      traffic_on = cycle >= SWEEP_WAIT;
      if (reset_cycle != 0 && cycle == SWEEP_WAIT + reset_cycle) begin
        mid_reset();
      end
      if (commit_cycle != 0 && cycle == SWEEP_WAIT + commit_cycle) begin
        commit_due = 1'b1;
        for (int p = 0; p < NUM_PORTS; p++) begin
          port_cfg[p].credit_init = CREDIT_W'($urandom_range(200, 64));
        end
      end
      if (cycle == SWEEP_WAIT + 1000) begin
        launches_window = 0;
        window_start = cycle;
      end
      step();
      cycle++;
    end

    if (min_rate_milli != 0) begin
      int unsigned milli;
      milli = launches_window * 1000 / int'(cycle - window_start);
      $display("tb_sched: %0d launches in %0d cycles, %0d.%03d per cycle", launches_window,
               cycle - window_start, milli / 1000, milli % 1000);
      if (milli < min_rate_milli) begin
        fail($sformatf("launch rate 0.%03d below 0.%03d", milli, min_rate_milli));
      end
    end

    // drain: every backlogged queue must empty
    traffic_on   = 1'b0;
    keep_backlog = 0;
    begin
      int unsigned left;
      int unsigned waited;
      waited = 0;
      do begin
        @(posedge clk);
        #1;
        step();
        cycle++;
        waited++;
        left = 0;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (model_port[q] >= 0) begin
            left += qm_list[q].size();
          end
        end
      end while (left != 0 && waited < 200000);
      if (left != 0) begin
        fail($sformatf("%0d packets left after drain", left));
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("tb_sched: port %0d launched %0d packets", p, port_launches[p]);
    end
    if (errors == 0) begin
      $display("PASS tb_sched %s: %0d launches", test_name, launches);
    end else begin
      $display("FAIL tb_sched %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
