module tb_sched
  import sht_pkg::*;
  import sht_sched_pkg::EG_WINDOW_BEATS;
  import sht_sched_pkg::EG_PASS_BEATS;
#(
    parameter int unsigned QUEUE_COUNT = NUM_QUEUES
);

  localparam int unsigned SETTLE = 1200;
  localparam int unsigned PAUSE_LAT = 2;
  localparam int unsigned STRICT_WAIT = 4;
  localparam int unsigned LAUNCH_COPIES = 3;
  // packets of other classes allowed in one backlog span of the strict class: the launch
  // register, the held selection and the look-ahead
  localparam int unsigned STRICT_SPAN_WAIT = 3;
  localparam int unsigned CREDIT_LAT = 3;
  localparam longint BUCKET_FRACTION = 65536;

  logic clk;
  logic rst_n;
  eclass_cfg_t eclass_cfg[NUM_ECLASS];
  port_cfg_t port_cfg[NUM_PORTS];
  logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] lossless;
  logic commit;
  logic evt_enq_valid;
  qm_evt_t evt_enq;
  logic evt_deq_valid;
  qm_evt_t evt_deq;
  logic qcfg_rd_valid;
  qid_t qcfg_rd_qid;
  qcfg_t qcfg;
  logic launch_valid;
  qid_t launch_qid;
  port_t launch_port;
  logic [LAUNCH_COPIES-1:0] launch_copy_valid;
  qid_t [LAUNCH_COPIES-1:0] launch_copy_qid;
  logic deq_ready;
  logic deq_ready_prev;
  logic beat_sent;
  bit deq_room;
  logic [NUM_PORTS-1:0] credit_return;
  logic [NUM_ECLASS-1:0] pause;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  sht_sched #(
      .LAUNCH_COPIES(LAUNCH_COPIES),
      .QUEUE_COUNT  (QUEUE_COUNT)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_eclass_cfg       (eclass_cfg),
      .i_port_cfg         (port_cfg),
      .i_lossless         (lossless),
      .i_commit           (commit),
      .i_mode_valid       (mode_valid),
      .i_mode_qid         (mode_qid),
      .i_mode             (mode),
      .i_evt_enq_valid    (evt_enq_valid),
      .i_evt_enq          (evt_enq),
      .i_evt_deq_valid    (evt_deq_valid),
      .i_evt_deq          (evt_deq),
      .o_qcfg_rd_valid    (qcfg_rd_valid),
      .o_qcfg_rd_qid      (qcfg_rd_qid),
      .i_qcfg             (qcfg),
      .o_launch_valid     (launch_valid),
      .o_launch_qid       (launch_qid),
      .o_launch_port      (launch_port),
      .o_launch_copy_valid(launch_copy_valid),
      .o_launch_copy_qid  (launch_copy_qid),
      .i_deq_room         (deq_ready),
      .i_beat_sent        (beat_sent),
      .i_credit_return    (credit_return),
      .i_pause            (pause)
  );

  // per-queue table with the read latency of the register unit
  bit q_strict[QUEUE_COUNT];
  int unsigned q_quantum[QUEUE_COUNT];

  // shadow copy written through the mode port, active from the commit
  bit s_strict[QUEUE_COUNT];
  int unsigned s_quantum[QUEUE_COUNT];
  qid_t mode_todo[$];
  bit flip_small;
  int unsigned flips;
  bit mode_commit_due;
  bit modes_loaded;
  logic mode_valid;
  qid_t mode_qid;
  qcfg_t mode;

  always @(posedge clk) begin
    if (qcfg_rd_valid) begin
      qcfg <= '0;
      qcfg.strict <= q_strict[qcfg_rd_qid];
      qcfg.quantum <= QUANTUM_W'(q_quantum[qcfg_rd_qid]);
    end
  end

  // selection time, read from the design for the measurement only
  int search_from[NUM_ECLASS];
  int unsigned search_max;
  int unsigned round_run[NUM_PORTS];
  int unsigned round_max;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < NUM_ECLASS; e++) begin
        logic asking;
        asking = u_dut.u_queue.request[e] && !u_dut.u_queue.stop_r && !commit;
        if (asking && search_from[e] < 0) begin
          search_from[e] = cycle;
        end
        if (u_dut.u_queue.cand_valid_r[e] || !asking && !u_dut.u_queue.visiting_r[e]) begin
          if (search_from[e] >= 0 && u_dut.u_queue.cand_valid_r[e]
              && cycle - search_from[e] > int'(search_max)) begin
            search_max = cycle - search_from[e];
          end
          search_from[e] = -1;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (u_dut.u_class.select_changed[p] && !u_dut.u_class.select_valid[p]) begin
          round_run[p]++;
          if (round_run[p] > round_max) begin
            round_max = round_run[p];
          end
        end else begin
          round_run[p] = 0;
        end
      end
    end
  end

  // how often the range tests reach the cases of a commit, read from the design for the report
  int unsigned slot_moves;
  int unsigned write_forwards;
  int unsigned hold_cycles;

  always @(posedge clk) begin
    if (rst_n && state_model) begin
      if (u_dut.u_queue.v2_valid_r && u_dut.u_queue.v2_kind_r != sht_sched_pkg::VISIT_NONE) begin
        if ((u_dut.u_queue.v2_held & ~(NUM_ECLASS'(1) << u_dut.u_queue.v2_class_r)) != '0) begin
          slot_moves++;
        end
        if (u_dut.u_queue.v2_held == '0
            && (u_dut.u_queue.v2_write_now || u_dut.u_queue.v2_write_then)) begin
          write_forwards++;
        end
      end
      if (u_dut.u_queue.hold_r) begin
        hold_cycles++;
      end
    end
  end

  // test knobs
  string test_name;
  int unsigned cycles;
  int unsigned arrive_pct;
  int unsigned ready_pct;
  int unsigned return_pct;
  int unsigned trickle_pct;
  int unsigned min_bytes;
  int unsigned max_bytes;
  int unsigned small_pct;
  int unsigned evt_lat;
  int unsigned keep_backlog;
  int unsigned prefill;
  int unsigned commit_cycle;
  int unsigned min_rate_milli;
  int unsigned deq_model_lat;
  int unsigned pause_pct;
  int unsigned stall_limit;
  int unsigned window_from;
  bit exact;
  bit check_class_shares;
  bit check_port_shares;
  bit check_queue_shares;
  int rate_port;
  int strict_class;
  int strict_port;
  bit check_span;
  bit check_slots;
  int unsigned tready_pct;

  // queue manager stand-in: packet lengths per queue
  int unsigned qm_list[QUEUE_COUNT][$];
  int qm_pending_launch[QUEUE_COUNT];
  qid_t evt_due_qid[$];
  int unsigned evt_due_cycle[$];

  // what the scheduler has been told, and the class of every queue
  int model_class[QUEUE_COUNT];
  qid_t class_queues[NUM_ECLASS][$];
  qid_t port_queues[NUM_PORTS][$];
  bit vis_backlog[QUEUE_COUNT];
  int unsigned vis_bytes[QUEUE_COUNT];
  bit pending[QUEUE_COUNT];
  int last_launch[QUEUE_COUNT];
  int credit[NUM_PORTS];
  int unsigned credit_init[NUM_PORTS];
  int unsigned owed[NUM_PORTS];
  int unsigned stall[NUM_PORTS];
  int unsigned strict_passed;
  bit strict_busy_prev;
  bit strict_busy_now;
  int unsigned span_passed;

  // queue-level deficit round robin from the specification, per class
  longint m_deficit[QUEUE_COUNT];
  int m_pointer[NUM_ECLASS];
  int unsigned selection_steps_max;

  // A selection under way at a commit keeps the steps it made with the old modes, and a class
  // may have made none, some or all of them, so the first weighted launch after the commit may
  // follow any. Strict launches leave the choice open.
  bit fork_open[NUM_ECLASS];
  qid_t fork_passed[NUM_ECLASS][$];
  int unsigned fork_quantum[NUM_ECLASS][$];
  bit fork_old_first[NUM_ECLASS];
  qid_t fork_pick[NUM_ECLASS];
  int unsigned fork_launches;

  // Queue-level model of the range tests. Every class keeps, for each pointer the
  // specification allows, the deficits each of its queues may have, so the steps a selection
  // made before a commit, the old or new quantum of a pass before it and the pointer restart
  // need no guess. A launch keeps what can select it and fails when nothing can.
  localparam int unsigned RUN_MAX = 4;
  localparam int unsigned STATE_CAP = 4096;
  typedef struct {
    longint deficit;
    longint pass;
  } queue_value_t;
  bit state_model;
  int unsigned pool_queues;
  int unsigned redraw_min;
  int unsigned redraw_span;
  int unsigned redraw_stop;
  int next_redraw;
  bit ranges_due;
  eclass_cfg_t eclass_next[NUM_ECLASS];
  port_cfg_t port_next[NUM_PORTS];
  bit state_valid[NUM_ECLASS][RUN_MAX];
  queue_value_t state_values[NUM_ECLASS][RUN_MAX][RUN_MAX][$];
  queue_value_t free_values[QUEUE_COUNT][$];
  int unsigned state_peak;
  int unsigned state_checks;
  int unsigned range_commits;
  int unsigned moved_queues;
  int unsigned tready_phase_pct[3] = '{100, 40, 15};

  // pause history, newest first
  bit [NUM_ECLASS-1:0] pause_hist[PAUSE_LAT+1];

  // Dequeue stand-in: launched packets wait in launch order for one of two slots, and a slot
  // reads one beat every two cycles, after any packet of its port in the other slot. A port is
  // busy while it has a packet waiting or reading, and there is room for seven waiting packets.
  localparam int unsigned DEQ_WAITING = 7;
  int wait_port[$];
  int wait_beats[$];
  int wait_from[$];
  int slot_port[2];
  int slot_free_at[2];

  // Egress stand-in: launched beats leave one per cycle at most, LAUNCH_EG_MIN cycles after the
  // launch at the earliest, in cycles with TREADY. The sent pulse follows one cycle later.
  int eg_ready_at[$];
  int eg_beats[$];
  bit eg_sent;
  int launched_beats;
  int sent_beats;
  int sent_beats_prev;
  int strict_lower;

  // measurement window
  longint q_bytes[QUEUE_COUNT];
  longint c_bytes[NUM_ECLASS];
  longint p_bytes[NUM_PORTS];
  longint c_launches[NUM_ECLASS];

  int cycle;
  int unsigned errors;
  int unsigned launches;
  int unsigned launches_window;
  int window_start;
  int unsigned port_launches[NUM_PORTS];
  int unsigned rate_port_launches;
  bit commit_due;
  bit commit_seen;
  bit traffic_on;
  int unsigned reset_cycle;
  int live_from;
  int unsigned prefill_next;

  // credit returns of the last CREDIT_LAT cycles, newest first
  bit [NUM_PORTS-1:0] return_hist[CREDIT_LAT];
  int unsigned credit_lat_hits;

  // Buckets of the specification: a launch in cycle t is charged to the values of t + 2 on, and
  // a launch in t needs a non-negative PIR bucket in t - 1. Index 0 is CIR, 1 is PIR.
  bit check_buckets;
  longint class_bucket[NUM_ECLASS][2];
  longint class_bucket_prev[NUM_ECLASS][2];
  longint port_bucket[NUM_PORTS][2];
  longint port_bucket_prev[NUM_PORTS][2];
  int unsigned class_charge_due[NUM_ECLASS];
  int unsigned port_charge_due[NUM_PORTS];
  int unsigned class_charge_now[NUM_ECLASS];
  int unsigned port_charge_now[NUM_PORTS];
  int unsigned port_charge_last[NUM_PORTS];
  eclass_cfg_t eclass_cfg_prev[NUM_ECLASS];
  port_cfg_t port_cfg_prev[NUM_PORTS];
  eclass_cfg_t eclass_cfg_prev2[NUM_ECLASS];
  port_cfg_t port_cfg_prev2[NUM_PORTS];
  int unsigned bucket_checks;
  int unsigned stale_launches;
  int unsigned enable_turns;
  int unsigned sign_checks;
  int next_enable_turn;

  function automatic int beats_model(int unsigned bytes);
    return (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function automatic longint quantum_model(int unsigned quantum);
    return (quantum == 0) ? 65536 : longint'(quantum);
  endfunction

  function automatic int unsigned pick_bytes();
    if ($urandom_range(99) < small_pct) begin
      return min_bytes;
    end
    return $urandom_range(max_bytes, min_bytes);
  endfunction

  task automatic deq_model_step();
    while (wait_port.size() != 0 && wait_from[0] <= cycle) begin
      int slot;
      int start;
      slot = -1;
      for (int s = 1; s >= 0; s--) begin
        if (slot_free_at[s] <= cycle) begin
          slot = s;
        end
      end
      if (slot < 0) begin
        break;
      end
      start = cycle;
      if (slot_port[1-slot] == wait_port[0] && slot_free_at[1-slot] > start) begin
        start = slot_free_at[1-slot];
      end
      slot_port[slot] = wait_port.pop_front();
      slot_free_at[slot] = start + 2 * (wait_beats.pop_front() - 1) + 1;
      void'(wait_from.pop_front());
    end
  endtask

  function automatic longint bucket_next(longint level, int unsigned rate, int unsigned burst,
                                         int unsigned charge);
    longint filled;
    filled = level + longint'(rate);
    if (filled > longint'(burst) * BUCKET_FRACTION) begin
      filled = longint'(burst) * BUCKET_FRACTION;
    end
    return filled - longint'(charge) * BUCKET_FRACTION;
  endfunction

  // Every bucket takes one cycle with the active rates and bursts of the cycle before, and the
  // charges of the launch two cycles back are taken off. The configuration driven in the cycle
  // of a commit is active from the next cycle. A launch is charged when its shaper is enabled
  // in the launch's grant cycle, the cycle before the launch.
  task automatic bucket_step();
    for (int e = 0; e < NUM_ECLASS; e++) begin
      class_bucket_prev[e] = class_bucket[e];
      class_bucket[e][0] = bucket_next(class_bucket[e][0], eclass_cfg_prev2[e].cir,
                                       eclass_cfg_prev2[e].cbs, class_charge_due[e]);
      class_bucket[e][1] = bucket_next(class_bucket[e][1], eclass_cfg_prev2[e].pir,
                                       eclass_cfg_prev2[e].pbs, class_charge_due[e]);
      class_charge_due[e] = class_charge_now[e];
      class_charge_now[e] = 0;
      eclass_cfg_prev2[e] = eclass_cfg_prev[e];
      eclass_cfg_prev[e] = eclass_cfg[e];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_bucket_prev[p] = port_bucket[p];
      port_charge_last[p] = port_charge_due[p];
      port_bucket[p][0] = bucket_next(port_bucket[p][0], port_cfg_prev2[p].cir,
                                      port_cfg_prev2[p].cbs, port_charge_due[p]);
      port_bucket[p][1] = bucket_next(port_bucket[p][1], port_cfg_prev2[p].pir,
                                      port_cfg_prev2[p].pbs, port_charge_due[p]);
      port_charge_due[p] = port_charge_now[p];
      port_charge_now[p] = 0;
      port_cfg_prev2[p] = port_cfg_prev[p];
      port_cfg_prev[p] = port_cfg[p];
    end
  endtask

  function automatic int class_port(int e);
    return e / NUM_PRIOS;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // class ranges: consecutive runs of queues, some left unmapped
  task automatic build_ranges(int unsigned per_class_queues, bit sparse, int first_port,
                              int last_port, int classes_per_port);
    int unsigned next_q;
    next_q = 0;
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      model_class[q] = -1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_queues[p].delete();
    end
    for (int e = 0; e < NUM_ECLASS; e++) begin
      int unsigned count;
      class_queues[e].delete();
      eclass_cfg[e] = '0;
      eclass_cfg[e].quantum = 16'd2048;
      if (class_port(
              e
          ) < first_port || class_port(
              e
          ) > last_port || e % NUM_PRIOS >= classes_per_port) begin
        continue;
      end
      if (sparse) begin
        next_q += $urandom_range(3);
        count = $urandom_range(per_class_queues);
      end else begin
        count = per_class_queues;
      end
      if (next_q + count > QUEUE_COUNT) begin
        count = 0;
      end
      eclass_cfg[e].qbase  = qid_t'(next_q);
      eclass_cfg[e].qcount = (QID_W + 1)'(count);
      for (int i = 0; i < count; i++) begin
        model_class[next_q+i] = e;
        class_queues[e].push_back(qid_t'(next_q + i));
        port_queues[class_port(e)].push_back(qid_t'(next_q + i));
      end
      next_q += count;
    end
  endtask

  task automatic configure();
    int unsigned per_class;
    bit sparse;
    int first_port;
    int last_port;
    int classes;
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
    prefill = 0;
    commit_cycle = 0;
    min_rate_milli = 0;
    trickle_pct = 0;
    reset_cycle = 0;
    deq_model_lat = 0;
    pause_pct = 0;
    stall_limit = 2000;
    window_from = 1000;
    exact = 0;
    check_class_shares = 0;
    check_port_shares = 0;
    check_queue_shares = 0;
    rate_port = -1;
    strict_class = -1;
    strict_port = -1;
    check_span = 0;
    check_slots = 0;
    check_buckets = test_name inside {"shaper_pir", "shaper_two_pass", "shaper_throttle", "shaper_lat",
                                      "shaper_commit", "shaper_enable"};
    tready_pct = 100;
    state_model = 1'b0;
    pool_queues = 0;
    redraw_min = 0;
    redraw_span = 0;
    redraw_stop = 0;
    ranges_due = 1'b0;
    per_class = 6;
    sparse = 1;
    first_port = 0;
    last_port = NUM_PORTS - 1;
    classes = NUM_PRIOS;
    lossless = '0;
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      s_strict[q]  = 1'b0;
      s_quantum[q] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      credit_init[p] = $urandom_range(200, 64);
      port_cfg[p] = '0;
      port_cfg[p].quantum = 16'd2048;
    end
    case (test_name)
      "random": begin
        pause_pct = 3;
        lossless  = {$urandom, $urandom};
        for (int q = 0; q < QUEUE_COUNT; q++) begin
          s_strict[q]  = $urandom_range(9) == 0;
          s_quantum[q] = $urandom_range(3) == 0 ? 0 : $urandom_range(20000, 1);
        end
        stall_limit = 100000;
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
        arrive_pct = 5;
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
      "commit_modes": begin
        commit_cycle = 8000;
        cycles = 16000;
        keep_backlog = 24;
        prefill = 24;
        exact = 1;
        per_class = 4;
        sparse = 0;
        ready_pct = 100;
        return_pct = 100;
        stall_limit = 100000;
        for (int q = 0; q < QUEUE_COUNT; q++) begin
          s_strict[q]  = $urandom_range(5) == 0;
          s_quantum[q] = $urandom_range(3000, 9216);
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
        end
      end
      // queues of every class flip between weighted and strict at commits in traffic
      "mode_flip": begin
        commit_cycle = 1500;
        cycles = 24000;
        keep_backlog = 24;
        prefill = 24;
        exact = 1;
        per_class = 4;
        sparse = 0;
        classes = 2;
        ready_pct = 100;
        return_pct = 100;
        stall_limit = 100000;
        // quanta of at least one packet, so the one-step search and its flags are used
        for (int q = 0; q < QUEUE_COUNT; q++) begin
          s_quantum[q] = $urandom_range(9216, 40000);
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
        end
      end
      // odd queues of each class fail with small quanta, turn strict, take big quanta at a
      // commit of their own and turn weighted again, so heads that grew while strict meet the
      // cover flags left by the failed steps
      "mode_flip_quantum": begin
        commit_cycle = 1500;
        cycles = 12000;
        keep_backlog = 24;
        prefill = 24;
        exact = 1;
        per_class = 4;
        sparse = 0;
        classes = 2;
        ready_pct = 100;
        return_pct = 100;
        stall_limit = 100000;
        // classes hold four queues from queue 0 on, so the odd queues are the ones that flip
        for (int q = 0; q < QUEUE_COUNT; q++) begin
          s_quantum[q] = (q % 2 == 1) ? $urandom_range(1000, 4000) : $urandom_range(9216, 40000);
        end
        flip_small = 1'b1;
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
        end
      end
      "rate": begin
        cycles = 6000;
        ready_pct = 100;
        return_pct = 100;
        max_bytes = MIN_PKT_BYTES;
        keep_backlog = 4;
        per_class = 8;
        sparse = 0;
        classes = 1;
        min_rate_milli = 518;
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
        end
      end
      "relaunch", "port_rate", "port_rate4": begin
        cycles = 6000;
        ready_pct = 100;
        return_pct = 100;
        max_bytes = MIN_PKT_BYTES;
        keep_backlog = 4;
        per_class = (test_name == "relaunch") ? 1 : (test_name == "port_rate") ? 4 : 2;
        void'($value$plusargs("QUEUES=%d", per_class));
        sparse = 0;
        classes = 1;
        first_port = 4;
        last_port = 4;
        min_rate_milli = (test_name == "port_rate4") ? 300 : 259;
        if (test_name == "port_rate4") begin
          evt_lat = QM_EVT_LAT;
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
        end
      end
      // One backlogged queue on port 4 beside four ports whose queues receive 25 Gb/s of 64-byte
      // packets each and often run empty. The lone queue's next packet is known only from its
      // dequeue event, and it must still be launched at the 0.259 per cycle of a 100GbE port.
      "relaunch_busy": begin
        cycles = 20000;
        window_from = 2000;
        ready_pct = 100;
        return_pct = 100;
        max_bytes = MIN_PKT_BYTES;
        keep_backlog = 4;
        per_class = 1;
        sparse = 0;
        classes = 1;
        first_port = 0;
        last_port = 4;
        rate_port = 4;
        min_rate_milli = 259;
        evt_lat = QM_EVT_LAT;
        trickle_pct = 26;
        // a port's turn with a quantum of 0 lasts 1,024 packets
        stall_limit = 100000;
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
          port_cfg[p].quantum = '0;
        end
      end
      "reset": begin
        reset_cycle = 5000;
      end
      "strict_queue", "dwrr_queue": begin
        cycles = 40000;
        keep_backlog = 24;
        prefill = 24;
        exact = 1;
        check_queue_shares = test_name == "dwrr_queue";
        per_class = 5;
        sparse = 0;
        classes = 2;
        ready_pct = 100;
        return_pct = 100;
        for (int q = 0; q < QUEUE_COUNT; q++) begin
          s_strict[q]  = (test_name == "strict_queue") && $urandom_range(3) == 0;
          s_quantum[q] = 9216 * (1 + q % 5);
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
        end
      end
      "dwrr_class", "strict_class", "strict_class_many": begin
        cycles = 60000;
        window_from = 5000;
        keep_backlog = 16;
        prefill = 16;
        exact = 1;
        per_class = 2;
        sparse = 0;
        first_port = 4;
        last_port = 5;
        check_class_shares = test_name == "dwrr_class";
        // Both ports share one beat per cycle of egress, and a class's bytes stray from its
        // weight by up to one packet, so the share run is long and its packets short.
        if (test_name == "dwrr_class") begin
          cycles = 120000;
          max_bytes = 2048;
        end
        ready_pct = 100;
        return_pct = 100;
        stall_limit = 100000;
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
        end
      end
      "dwrr_port", "strict_port", "strict_port_busy": begin
        cycles = 60000;
        window_from = 5000;
        keep_backlog = 16;
        prefill = 16;
        exact = 1;
        per_class = 2;
        sparse = 0;
        classes = (test_name == "dwrr_port") ? 4 : NUM_PRIOS;
        max_bytes = 256;
        check_port_shares = test_name == "dwrr_port";
        ready_pct = 100;
        return_pct = 100;
        stall_limit = 100000;
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
          port_cfg[p].quantum = 16'(1000 * (p + 1));
        end
      end
      // the egress stream below the ports' demand: port shares follow the weights
      "throttle_port", "throttle_port31", "strict_throttle", "shaper_throttle": begin
        cycles = 80000;
        window_from = 8000;
        keep_backlog = 16;
        prefill = 16;
        exact = 1;
        per_class = 2;
        sparse = 0;
        classes = 2;
        max_bytes = 512;
        ready_pct = 100;
        return_pct = 100;
        stall_limit = 100000;
        tready_pct = (test_name == "shaper_throttle") ? 30 : 25;
        first_port = 0;
        last_port = (test_name == "throttle_port31") ? 1 : (test_name == "throttle_port") ? 3 : 4;
        check_port_shares = test_name inside {"throttle_port", "throttle_port31"};
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
          port_cfg[p].quantum = 16'(1000 << p);
        end
        if (test_name == "throttle_port31") begin
          port_cfg[0].quantum = 16'd3000;
          port_cfg[1].quantum = 16'd1000;
        end
        if (test_name == "shaper_throttle") begin
          max_bytes = 1500;
          for (int p = 0; p < NUM_PORTS; p++) begin
            port_cfg[p].quantum = 16'd2048;
          end
        end
      end
      "pause": begin
        cycles = 30000;
        pause_pct = 20;
        lossless = {$urandom, $urandom};
        ready_pct = 100;
        return_pct = 100;
        keep_backlog = 8;
        prefill = 8;
        sparse = 0;
        per_class = 2;
        stall_limit = 100000;
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
        end
      end
      "credit_lat": begin
        cycles = 20000;
        keep_backlog = 8;
        prefill = 8;
        sparse = 0;
        per_class = 2;
        classes = 2;
        ready_pct = 100;
        return_pct = 60;
        max_bytes = 256;
        small_pct = 50;
        stall_limit = 100000;
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 2;
        end
      end
      "shaper_pir", "shaper_two_pass", "shaper_lat", "shaper_commit", "shaper_enable": begin
        cycles = 100000;
        window_from = 10000;
        if (test_name == "shaper_commit") begin
          commit_cycle = 30000;
          window_from = 40000;
        end
        keep_backlog = 16;
        prefill = 16;
        exact = 1;
        sparse = 0;
        per_class = 2;
        classes = 2;
        first_port = 3;
        last_port = 4;
        max_bytes = 1500;
        ready_pct = 100;
        return_pct = 100;
        stall_limit = 100000;
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
        end
      end
      "small_quantum": begin
        cycles = 40000;
        keep_backlog = 24;
        prefill = 24;
        exact = 1;
        check_queue_shares = 1;
        per_class = 6;
        sparse = 0;
        classes = 3;
        ready_pct = 100;
        return_pct = 100;
        stall_limit = 100000;
        for (int q = 0; q < QUEUE_COUNT; q++) begin
          s_quantum[q] = 64 * (1 + q % 8);
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
          port_cfg[p].quantum = 16'(100 + 50 * p);
        end
      end
      "queues_1024", "queues_1024_spread": begin
        cycles = 30000;
        keep_backlog = 3;
        prefill = 3;
        exact = 1;
        sparse = 0;
        ready_pct = 100;
        return_pct = 100;
        max_bytes = 256;
        stall_limit = 100000;
        for (int q = 0; q < QUEUE_COUNT; q++) begin
          s_quantum[q] = (q % 4 == 3) ? 0 : 9216 * (1 + q % 4);
        end
        if (test_name == "queues_1024") begin
          per_class = QUEUE_COUNT;
          first_port = 4;
          last_port = 4;
          classes = 1;
          min_rate_milli = 259;
        end else begin
          per_class = 21;
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = 4096;
        end
      end
      // Ranges, queue modes and class and port modes redrawn at commits every few thousand
      // cycles, with 200 queues kept backlogged whatever their class, so queues change class
      // with their deficits in use. A third of the commits keep the ranges and change modes.
      "range_commit": begin
        state_model = 1'b1;
        pool_queues = 200;
        cycles = 60000;
        keep_backlog = 15;
        prefill = 15;
        max_bytes = 3000;
        small_pct = 40;
        ready_pct = 100;
        return_pct = 50;
        stall_limit = 100000;
        redraw_min = 2000;
        redraw_span = 2000;
        redraw_stop = 3000;
        draw_queue_modes();
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_init[p] = $urandom_range(400, 72);
        end
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
    if (test_name == "port_rate4") begin
      void'($value$plusargs("DEPTH=%d", keep_backlog));
      void'($value$plusargs("DEQ_LAT=%d", deq_model_lat));
    end
    void'($value$plusargs("MIN_BYTES=%d", min_bytes));
    void'($value$plusargs("MAX_BYTES=%d", max_bytes));
    build_ranges(per_class, sparse, first_port, last_port, classes);
    if (state_model) begin
      draw_ranges();
      eclass_cfg = eclass_next;
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_cfg[p].strict  = port_next[p].strict;
        port_cfg[p].quantum = port_next[p].quantum;
      end
      map_from_cfg();
      next_redraw = int'(SETTLE + redraw_min);
    end

    // class and port modes of the tests that need them
    for (int e = 0; e < NUM_ECLASS; e++) begin
      case (test_name)
        "random", "commit": begin
          eclass_cfg[e].strict  = $urandom_range(4) == 0;
          eclass_cfg[e].quantum = 16'($urandom_range(12000, 0));
        end
        "dwrr_class", "commit_modes": begin
          eclass_cfg[e].quantum = 16'(1000 * (1 + e % NUM_PRIOS));
        end
        "strict_class": begin
          eclass_cfg[e].strict = e % NUM_PRIOS == 3;
        end
        "strict_class_many": begin
          eclass_cfg[e].strict  = e == 4 * NUM_PRIOS + 5;
          eclass_cfg[e].quantum = 16'(600 * (1 + e % NUM_PRIOS));
        end
        "small_quantum": begin
          eclass_cfg[e].quantum = 16'(64 + 32 * (e % NUM_PRIOS));
        end
        default: begin
        end
      endcase
    end
    case (test_name)
      "strict_class": strict_class = 4 * NUM_PRIOS + 3;
      "strict_class_many": begin
        strict_class = 4 * NUM_PRIOS + 5;
        check_span   = 1'b1;
      end
      "strict_port_busy": begin
        // long packets on the lower ports, so that a lower packet can outlast a strict one
        port_cfg[0].strict = 1'b1;
        strict_port = 0;
        check_slots = 1'b1;
        deq_model_lat = 4;
        max_bytes = 2048;
      end
      "strict_port": begin
        port_cfg[0].strict = 1'b1;
        strict_port = 0;
      end
      "strict_throttle": begin
        port_cfg[0].strict = 1'b1;
        strict_port = 0;
        check_slots = 1'b1;
        max_bytes = 256;
      end
      "shaper_throttle": begin
        // port 4 held to 6 bytes per cycle of a 38.4-byte stream, bursts as the rule asks
        port_cfg[4].shaper_en = 1'b1;
        port_cfg[4].cir = 24'h06_0000;
        port_cfg[4].pir = 24'h06_0000;
        port_cfg[4].cbs = 24'd16000;
        port_cfg[4].pbs = 24'd16000;
      end
      "shaper_lat", "shaper_commit", "shaper_enable": begin
        // 64-byte packets, port 4 at 14 bytes per cycle and class 3.0 at 5.4348, with quanta of
        // two packets so that the bursts cover every wait for a turn
        max_bytes = MIN_PKT_BYTES;
        for (int e = 3 * NUM_PRIOS; e < 5 * NUM_PRIOS; e++) begin
          eclass_cfg[e].quantum = 16'd128;
        end
        port_cfg[3].quantum = 16'd128;
        port_cfg[4].quantum = 16'd128;
        eclass_cfg[3*NUM_PRIOS].shaper_en = 1'b1;
        eclass_cfg[3*NUM_PRIOS].cir = 24'h05_6F4E;
        eclass_cfg[3*NUM_PRIOS].pir = 24'h05_6F4E;
        eclass_cfg[3*NUM_PRIOS].cbs = 24'd2048;
        eclass_cfg[3*NUM_PRIOS].pbs = 24'd2048;
        port_cfg[4].shaper_en = 1'b1;
        port_cfg[4].cir = 24'h0E_0000;
        port_cfg[4].pir = 24'h0E_0000;
        port_cfg[4].cbs = 24'd2048;
        port_cfg[4].pbs = 24'd2048;
      end
      "shaper_pir": begin
        // class 3.0 at 5.4348 bytes per cycle, class 3.1 free, port 4 at 12.5 bytes per cycle
        eclass_cfg[3*NUM_PRIOS].shaper_en = 1'b1;
        eclass_cfg[3*NUM_PRIOS].cir = 24'h05_6F4E;
        eclass_cfg[3*NUM_PRIOS].pir = 24'h05_6F4E;
        eclass_cfg[3*NUM_PRIOS].cbs = 24'd4000;
        eclass_cfg[3*NUM_PRIOS].pbs = 24'd4000;
        port_cfg[4].shaper_en = 1'b1;
        port_cfg[4].cir = 24'h0C_8000;
        port_cfg[4].pir = 24'h0C_8000;
        port_cfg[4].cbs = 24'd9216;
        port_cfg[4].pbs = 24'd9216;
      end
      "shaper_two_pass": begin
        // port 4 at 12 bytes per cycle; class 4.0 commits 6, class 4.1 commits 1
        port_cfg[4].shaper_en = 1'b1;
        port_cfg[4].cir = 24'h0C_0000;
        port_cfg[4].pir = 24'h0C_0000;
        port_cfg[4].cbs = 24'd9216;
        port_cfg[4].pbs = 24'd9216;
        for (int c = 0; c < 2; c++) begin
          eclass_cfg[4*NUM_PRIOS+c].shaper_en = 1'b1;
          eclass_cfg[4*NUM_PRIOS+c].cir = (c == 0) ? 24'h06_0000 : 24'h01_0000;
          eclass_cfg[4*NUM_PRIOS+c].pir = 24'h0C_0000;
          eclass_cfg[4*NUM_PRIOS+c].cbs = 24'd9216;
          eclass_cfg[4*NUM_PRIOS+c].pbs = 24'd9216;
        end
      end
      default: begin
      end
    endcase
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_cfg[p].credit_init = CREDIT_W'(credit_init[p]);
    end
    $display("tb_sched: test %s, %0d queues, event latency %0d, dequeue latency %0d, cycles %0d",
             test_name, QUEUE_COUNT, evt_lat, deq_model_lat, cycles);
  endtask

  // pick an arriving packet; keep_backlog tops up mapped queues instead
  task automatic arrival(output bit valid, output qid_t qid, output int unsigned extra);
    valid = 1'b0;
    qid   = '0;
    extra = 0;
    if (prefill_next < QUEUE_COUNT && prefill != 0) begin
      while (prefill_next < QUEUE_COUNT && model_class[prefill_next] < 0
             && prefill_next >= pool_queues) begin
        prefill_next++;
      end
      if (prefill_next < QUEUE_COUNT) begin
        valid = 1'b1;
        qid   = qid_t'(prefill_next);
        extra = prefill - 1;
        prefill_next++;
        return;
      end
    end
    if (!traffic_on) begin
      return;
    end
    if (keep_backlog != 0) begin
      // the emptiest mapped queue first, so the exact checks never see a queue run dry; with a
      // trickle only the rate port's queues are kept full and the others get random arrivals
      int unsigned least;
      int unsigned start;
      if (trickle_pct != 0 && $urandom_range(99) < trickle_pct) begin
        qid_t others[$];
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (p != rate_port) begin
            others = {others, port_queues[p]};
          end
        end
        if (others.size() != 0) begin
          valid = 1'b1;
          qid   = others[$urandom_range(others.size()-1)];
        end
        return;
      end
      least = keep_backlog;
      start = $urandom_range(QUEUE_COUNT - 1);
      for (int i = 0; i < QUEUE_COUNT; i++) begin
        qid_t q;
        q = qid_t'((start + i) % QUEUE_COUNT);
        if (trickle_pct != 0 && model_class[q] >= 0) begin
          if (class_port(model_class[q]) != rate_port) begin
            continue;
          end
        end
        if ((model_class[q] >= 0 || q < pool_queues) && qm_list[q].size() < least) begin
          least = qm_list[q].size();
          valid = 1'b1;
          qid   = q;
        end
      end
      return;
    end
    if ($urandom_range(99) < arrive_pct) begin
      valid = 1'b1;
      if ($urandom_range(19) == 0) begin
        qid = qid_t'($urandom_range(QUEUE_COUNT - 1));
      end else begin
        port_t p;
        p = port_t'($urandom_range(NUM_PORTS - 1));
        if (port_queues[p].size() == 0) begin
          qid = qid_t'($urandom_range(QUEUE_COUNT - 1));
        end else begin
          qid = port_queues[p][$urandom_range(port_queues[p].size()-1)];
        end
      end
    end
  endtask

  function automatic bit class_backlogged(int e);
    for (int i = 0; i < class_queues[e].size(); i++) begin
      if (vis_backlog[class_queues[e][i]]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit port_backlogged(int p);
    for (int i = 0; i < port_queues[p].size(); i++) begin
      if (vis_backlog[port_queues[p][i]]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit ready_in_model(qid_t q);
    return model_class[q] >= 0 && vis_backlog[q] && !pending[q];
  endfunction

  // the queue-level choice of the specification for class e, every queue of the class backlogged
  function automatic qid_t expected_queue(int e, output int unsigned steps);
    int unsigned count;
    int unsigned base;
    int c;
    steps = 0;
    count = class_queues[e].size();
    base  = class_queues[e][0];
    for (int i = 0; i < class_queues[e].size(); i++) begin
      if (q_strict[class_queues[e][i]]) begin
        return class_queues[e][i];
      end
    end
    c = m_pointer[e];
    forever begin
      qid_t q;
      q = qid_t'(base + ((c - base) % count));
      steps++;
      if (!q_strict[q]) begin
        if (m_deficit[q] >= longint'(vis_bytes[q])) begin
          m_pointer[e] = q;
          return q;
        end
        m_deficit[q] += quantum_model(q_quantum[q]);
      end
      c = base + ((q - base + 1) % count);
    end
  endfunction

  // the old-mode selection of every class that may be searching at a commit
  task automatic open_forks();
    for (int e = 0; e < NUM_ECLASS; e++) begin
      int unsigned count;
      int unsigned base;
      int c;
      bit searching;
      longint deficit[QUEUE_COUNT];
      count = class_queues[e].size();
      searching = count != 0 && !fork_open[e];
      for (int i = 0; i < count; i++) begin
        qid_t q;
        q = class_queues[e][i];
        if (!vis_backlog[q] || pending[q] || q_strict[q]) begin
          searching = 1'b0;
        end
      end
      if (!searching) begin
        continue;
      end
      fork_passed[e].delete();
      fork_quantum[e].delete();
      fork_old_first[e] = 1'b0;
      base = class_queues[e][0];
      for (int i = 0; i < count; i++) begin
        if (quantum_model(q_quantum[class_queues[e][i]]) < MAX_PKT_BYTES) begin
          fork_old_first[e] = 1'b1;
        end
      end
      for (int i = 0; i < count; i++) begin
        deficit[class_queues[e][i]] = m_deficit[class_queues[e][i]];
      end
      c = m_pointer[e];
      forever begin
        qid_t q;
        q = qid_t'(base + ((c - base) % count));
        if (deficit[q] >= longint'(vis_bytes[q])) begin
          fork_pick[e] = q;
          break;
        end
        deficit[q] += quantum_model(q_quantum[q]);
        fork_passed[e].push_back(q);
        fork_quantum[e].push_back(q_quantum[q]);
        c = base + ((q - base + 1) % count);
      end
      fork_open[e] = 1'b1;
    end
  endtask

  // the queue-level choice after a commit: the whole old-mode selection first, then fewer steps.
  // A passed queue may gain its old or its new quantum. When both give the launched queue, the
  // old one is kept for a class with a quantum below a packet, whose steps go one queue at a
  // time, and the new one otherwise.
  function automatic qid_t expected_after_fork(int e, qid_t launched, output int unsigned steps);
    longint saved_deficit[QUEUE_COUNT];
    longint kept_deficit[QUEUE_COUNT];
    int saved_pointer;
    int kept_pointer;
    int unsigned kept_steps;
    int unsigned count;
    int unsigned passed;
    qid_t want;
    qid_t kept_want;
    bit found;
    count = class_queues[e].size();
    passed = fork_passed[e].size();
    saved_pointer = m_pointer[e];
    for (int i = 0; i < count; i++) begin
      saved_deficit[class_queues[e][i]] = m_deficit[class_queues[e][i]];
    end
    found = 1'b0;
    for (int pass = 0; pass < 2; pass++) begin
      bit old;
      old = (pass == 0) == fork_old_first[e];
      for (int k = passed + 1; k >= 0; k--) begin
        int unsigned taken;
        taken = (k > passed) ? passed : k;
        for (int i = 0; i < count; i++) begin
          m_deficit[class_queues[e][i]] = saved_deficit[class_queues[e][i]];
        end
        m_pointer[e] = saved_pointer;
        for (int i = 0; i < taken; i++) begin
          qid_t q;
          q = fork_passed[e][i];
          m_deficit[q] += quantum_model(old ? fork_quantum[e][i] : q_quantum[q]);
          m_pointer[e] = int'(class_queues[e][0] + ((q - class_queues[e][0] + 1) % count));
        end
        if (k > passed) begin
          m_pointer[e] = int'(fork_pick[e]);
        end
        want = expected_queue(e, steps);
        if ((!found && want == launched) || (k == 0 && pass == 1 && !found)) begin
          found = want == launched;
          kept_want = want;
          kept_steps = steps;
          kept_pointer = m_pointer[e];
          for (int i = 0; i < count; i++) begin
            kept_deficit[class_queues[e][i]] = m_deficit[class_queues[e][i]];
          end
        end
        if (k == 0 && pass == 1 && want != launched && found) begin
          fork_launches++;
        end
      end
    end
    for (int i = 0; i < count; i++) begin
      m_deficit[class_queues[e][i]] = kept_deficit[class_queues[e][i]];
    end
    m_pointer[e] = kept_pointer;
    steps = kept_steps;
    return kept_want;
  endfunction

  // new ranges in a random class order, runs of 0 to RUN_MAX queues with gaps, within the pool
  task automatic draw_ranges();
    int order[NUM_ECLASS];
    int unsigned next_q;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      order[e] = e;
      eclass_next[e] = eclass_cfg[e];
    end
    order.shuffle();
    next_q = 0;
    for (int i = 0; i < NUM_ECLASS; i++) begin
      int e;
      int unsigned count;
      e = order[i];
      next_q += $urandom_range(2);
      count = $urandom_range(RUN_MAX);
      if (next_q + count > pool_queues) begin
        count = 0;
      end
      eclass_next[e].qbase  = qid_t'((count == 0) ? $urandom_range(pool_queues - 1) : next_q);
      eclass_next[e].qcount = (QID_W + 1)'(count);
      eclass_next[e].strict = $urandom_range(5) == 0;
      eclass_next[e].quantum = ($urandom_range(5) == 0) ? '0 : 16'($urandom_range(12000, 300));
      next_q += count;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_next[p] = port_cfg[p];
      port_next[p].strict = $urandom_range(5) == 0;
      port_next[p].quantum = ($urandom_range(5) == 0) ? '0 : 16'($urandom_range(12000, 300));
    end
  endtask

  // queue modes of the pool: a fifth with a quantum of 0, the rest from one packet of 3,000
  // bytes up, so a selection passes each queue at most once
  task automatic draw_queue_modes();
    for (int q = 0; q < int'(pool_queues); q++) begin
      s_strict[q]  = $urandom_range(9) == 0;
      s_quantum[q] = ($urandom_range(4) == 0) ? 0 : $urandom_range(40000, 3000);
    end
  endtask

  task automatic map_from_cfg();
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      model_class[q] = -1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_queues[p].delete();
    end
    for (int e = 0; e < NUM_ECLASS; e++) begin
      class_queues[e].delete();
      for (int i = 0; i < int'(eclass_cfg[e].qcount); i++) begin
        qid_t q;
        q = qid_t'(int'(eclass_cfg[e].qbase) + i);
        model_class[q] = e;
        class_queues[e].push_back(q);
        port_queues[class_port(e)].push_back(q);
      end
    end
  endtask

  function automatic void add_value(ref queue_value_t values[$], input longint deficit,
                                    input longint pass);
    foreach (values[i]) begin
      if (values[i].deficit == deficit && values[i].pass == pass) begin
        return;
      end
    end
    values.push_back('{deficit, pass});
  endfunction

  function automatic void merge_values(ref queue_value_t into[$], input queue_value_t from[$]);
    foreach (from[i]) begin
      add_value(into, from[i].deficit, from[i].pass);
    end
  endfunction

  function automatic void state_reset();
    for (int e = 0; e < NUM_ECLASS; e++) begin
      for (int k = 0; k < int'(RUN_MAX); k++) begin
        state_valid[e][k] = 1'b0;
        for (int i = 0; i < int'(RUN_MAX); i++) begin
          state_values[e][k][i].delete();
          state_values[e][k][i].push_back('{0, 0});
        end
      end
      state_valid[e][0] = class_queues[e].size() != 0;
    end
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      free_values[q].delete();
      free_values[q].push_back('{0, 0});
    end
  endfunction

  // The selection of the specification walked from pointer offset k of class e. At each
  // weighted queue the deficits that cover it end the walk there and the others gain its
  // quantum and go on. Every end at the launched queue adds its deficits, less the packet, to
  // the state at that queue. A pass is remembered until the queue is selected, because a commit
  // may turn it into the new quantum.
  function automatic bit state_walk(int e, int k, int launched, longint bytes,
                                    ref bit kept_valid[RUN_MAX],
                                    ref queue_value_t kept[RUN_MAX][RUN_MAX][$]);
    queue_value_t walk[RUN_MAX][$];
    int count;
    int base;
    int i;
    bit hit;
    count = class_queues[e].size();
    base = int'(class_queues[e][0]);
    hit = 1'b0;
    for (int j = 0; j < count; j++) begin
      walk[j] = state_values[e][k][j];
    end
    i = k;
    for (int step = 0; step < 2 * count + 1; step++) begin
      queue_value_t covering[$];
      queue_value_t short_of[$];
      int q;
      q = base + i;
      if (!q_strict[q] && vis_backlog[q]) begin
        for (int v = 0; v < walk[i].size(); v++) begin
          if (walk[i][v].deficit >= longint'(vis_bytes[q])) begin
            covering.push_back('{walk[i][v].deficit - bytes, 0});
          end else begin
            short_of.push_back('{walk[i][v].deficit + quantum_model(q_quantum[q]),
                                 quantum_model(q_quantum[q])});
          end
        end
        if (covering.size() != 0 && q == launched) begin
          hit = 1'b1;
          kept_valid[i] = 1'b1;
          for (int j = 0; j < count; j++) begin
            if (j == i) begin
              merge_values(kept[i][j], covering);
            end else begin
              merge_values(kept[i][j], walk[j]);
            end
          end
        end
        if (short_of.size() == 0) begin
          break;
        end
        walk[i] = short_of;
      end
      i = (i + 1) % count;
    end
    return hit;
  endfunction

  // a launch keeps the states whose selection can be the launched queue
  task automatic state_launch(int e, qid_t q, int unsigned bytes);
    bit kept_valid[RUN_MAX];
    queue_value_t kept[RUN_MAX][RUN_MAX][$];
    int count;
    int base;
    bit hit;
    int strict_first;
    count = class_queues[e].size();
    base = int'(class_queues[e][0]);
    state_checks++;
    strict_first = -1;
    for (int i = count - 1; i >= 0; i--) begin
      if (q_strict[base+i] && vis_backlog[base+i]) begin
        strict_first = base + i;
      end
    end
    if (strict_first >= 0) begin
      if (strict_first != int'(q)) begin
        fail($sformatf("class %0d launched queue %0d, the specification selects strict queue %0d",
                       e, q, strict_first));
      end
      return;
    end
    hit = 1'b0;
    for (int k = 0; k < int'(RUN_MAX); k++) begin
      kept_valid[k] = 1'b0;
    end
    for (int k = 0; k < count; k++) begin
      if (state_valid[e][k]) begin
        hit |= state_walk(e, k, int'(q), longint'(bytes), kept_valid, kept);
      end
    end
    if (!hit) begin
      fail($sformatf(
           "class %0d launched queue %0d of %0d bytes, which no deficit of the specification lets it select",
           e, q, bytes));
      return;
    end
    for (int k = 0; k < count; k++) begin
      state_valid[e][k] = kept_valid[k];
      for (int j = 0; j < count; j++) begin
        state_values[e][k][j] = kept[k][j];
        if (kept[k][j].size() > state_peak) begin
          state_peak = kept[k][j].size();
        end
      end
    end
  endtask

  task automatic state_empty(qid_t q);
    int e;
    e = model_class[q];
    if (e < 0) begin
      free_values[q].delete();
      free_values[q].push_back('{0, 0});
      return;
    end
    for (int k = 0; k < int'(RUN_MAX); k++) begin
      state_values[e][k][int'(q)-int'(class_queues[e][0])].delete();
      state_values[e][k][int'(q)-int'(class_queues[e][0])].push_back('{0, 0});
    end
  endtask

  // A commit: the ranges of eclass_cfg take effect and the queue modes s_* replace q_*. A
  // selection under way may have made any of its steps, a pass made before the commit may
  // count its new quantum, and a class whose range changed starts at its new QBASE.
  task automatic state_commit();
    queue_value_t values[QUEUE_COUNT][$];
    int pointers[NUM_ECLASS][$];
    int old_base[NUM_ECLASS];
    int old_count[NUM_ECLASS];
    int old_class[QUEUE_COUNT];
    for (int q = 0; q < int'(pool_queues); q++) begin
      if (model_class[q] < 0) begin
        values[q] = free_values[q];
      end
    end
    for (int e = 0; e < NUM_ECLASS; e++) begin
      int count;
      int base;
      bit strict_any;
      count = class_queues[e].size();
      old_count[e] = count;
      old_base[e] = (count != 0) ? int'(class_queues[e][0]) : -1;
      if (count == 0) begin
        continue;
      end
      base = int'(class_queues[e][0]);
      strict_any = 1'b0;
      for (int j = 0; j < count; j++) begin
        strict_any |= q_strict[base+j] && vis_backlog[base+j];
      end
      for (int k = 0; k < count; k++) begin
        queue_value_t walk[RUN_MAX][$];
        int i;
        if (!state_valid[e][k]) begin
          continue;
        end
        for (int j = 0; j < count; j++) begin
          walk[j] = state_values[e][k][j];
          merge_values(values[base+j], walk[j]);
        end
        if (!((base + k) inside {pointers[e]})) begin
          pointers[e].push_back(base + k);
        end
        if (strict_any) begin
          continue;
        end
        // the steps of the selection under way, with the old modes
        i = k;
        for (int step = 0; step < 2 * count + 1; step++) begin
          queue_value_t short_of[$];
          bit covers;
          int q;
          q = base + i;
          covers = 1'b0;
          if (!q_strict[q] && vis_backlog[q]) begin
            for (int v = 0; v < walk[i].size(); v++) begin
              if (walk[i][v].deficit >= longint'(vis_bytes[q])) begin
                covers = 1'b1;
              end else begin
                short_of.push_back('{walk[i][v].deficit + quantum_model(q_quantum[q]),
                                     quantum_model(q_quantum[q])});
              end
            end
            if (covers && !(q inside {pointers[e]})) begin
              pointers[e].push_back(q);
            end
            if (short_of.size() == 0) begin
              break;
            end
            walk[i] = short_of;
            merge_values(values[q], short_of);
          end
          i = (i + 1) % count;
          if (!((base + i) inside {pointers[e]})) begin
            pointers[e].push_back(base + i);
          end
        end
      end
    end

    // a pass before the commit may count the new quantum instead of the old one
    for (int q = 0; q < int'(pool_queues); q++) begin
      int size;
      size = values[q].size();
      for (int v = 0; v < size; v++) begin
        if (values[q][v].pass != 0) begin
          longint fresh;
          fresh = quantum_model(s_quantum[q]);
          add_value(values[q], values[q][v].deficit - values[q][v].pass + fresh, fresh);
        end
      end
      if (values[q].size() > state_peak) begin
        state_peak = values[q].size();
      end
      if (values[q].size() > STATE_CAP) begin
        fail($sformatf("queue %0d has more than %0d deficits in the model", q, STATE_CAP));
      end
    end

    // the new map; every start of the round holds every deficit its queues may have
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      old_class[q] = model_class[q];
    end
    map_from_cfg();
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      if (old_class[q] >= 0 && model_class[q] >= 0 && old_class[q] != model_class[q]) begin
        moved_queues++;
      end
    end
    for (int e = 0; e < NUM_ECLASS; e++) begin
      int count;
      int base;
      count = class_queues[e].size();
      for (int k = 0; k < int'(RUN_MAX); k++) begin
        state_valid[e][k] = 1'b0;
      end
      if (count == 0) begin
        continue;
      end
      base = int'(class_queues[e][0]);
      if (base == old_base[e] && count == old_count[e]) begin
        for (int p = 0; p < pointers[e].size(); p++) begin
          state_valid[e][pointers[e][p]-base] = 1'b1;
        end
      end else begin
        state_valid[e][0] = 1'b1;
      end
      for (int k = 0; k < count; k++) begin
        for (int i = 0; i < count; i++) begin
          state_values[e][k][i] = values[base+i];
          if (state_values[e][k][i].size() == 0) begin
            fail($sformatf("queue %0d has no deficit in the model", base + i));
            state_values[e][k][i].push_back('{0, 0});
          end
        end
      end
    end
    for (int q = 0; q < int'(pool_queues); q++) begin
      if (model_class[q] < 0) begin
        free_values[q] = values[q];
      end
    end
    range_commits++;
  endtask

  // one cycle: drive, settle, check, update
  task automatic step();
    bit arr_valid;
    qid_t arr_qid;
    int unsigned arr_extra;
    bit deq_valid;
    qid_t deq_qid;
    int beats;
    port_t p;
    qid_t q;
    int e;

    bucket_step();

    // the sign of every bucket of the shaped class and port against the block's flags
    if (check_buckets && rst_n && cycle > 0) begin
      int shaped_class;
      shaped_class = 3 * NUM_PRIOS;
      sign_checks++;
      if ((class_bucket[shaped_class][0] < 0) == u_dut.u_class.class_cir_ok[shaped_class]
          || (class_bucket[shaped_class][1] < 0) == u_dut.u_class.class_pir_ok[shaped_class]) begin
        fail($sformatf("class %0d buckets %0d and %0d, block signs ok %0b and %0b", shaped_class,
                       class_bucket[shaped_class][0], class_bucket[shaped_class][1],
                       u_dut.u_class.class_cir_ok[shaped_class],
                       u_dut.u_class.class_pir_ok[shaped_class]));
      end
      if ((port_bucket[4][0] < 0) == u_dut.port_cir_ok[4]
          || (port_bucket[4][1] < 0) == u_dut.port_pir_ok[4]) begin
        fail($sformatf("port 4 buckets %0d and %0d, block signs ok %0b and %0b", port_bucket[4][0],
                       port_bucket[4][1], u_dut.port_cir_ok[4], u_dut.port_pir_ok[4]));
      end
    end

    // deq event due this cycle
    deq_valid = 1'b0;
    deq_qid   = '0;
    if (evt_due_cycle.size() != 0 && evt_due_cycle[0] == cycle) begin
      void'(evt_due_cycle.pop_front());
      deq_qid   = evt_due_qid.pop_front();
      deq_valid = 1'b1;
    end

    arrival(arr_valid, arr_qid, arr_extra);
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
      repeat (arr_extra) qm_list[arr_qid].push_back(pick_bytes());
    end

    evt_deq_valid = deq_valid;
    evt_deq = '0;
    if (deq_valid) begin
      qm_pending_launch[deq_qid]--;
      evt_deq.qid = deq_qid;
      evt_deq.backlog = qm_list[deq_qid].size() != 0;
      evt_deq.head_bytes = (qm_list[deq_qid].size() != 0) ? pkt_bytes_t'(qm_list[deq_qid][0]) : '0;
    end

    deq_room = $urandom_range(99) < ready_pct;
    if (deq_model_lat != 0) begin
      deq_model_step();
      deq_ready = wait_port.size() < DEQ_WAITING;
    end else begin
      deq_ready = deq_room;
    end
    beat_sent = eg_sent;
    for (int i = 0; i < NUM_PORTS; i++) begin
      credit_return[i] = owed[i] != 0 && $urandom_range(99) < return_pct;
    end
    // per-queue mode writes, one per cycle, then their commit
    mode_valid = 1'b0;
    mode_qid = '0;
    mode = '0;
    if (mode_todo.size() != 0) begin
      mode_valid = 1'b1;
      mode_qid = mode_todo.pop_front();
      mode.strict = s_strict[mode_qid];
      mode.quantum = QUANTUM_W'(s_quantum[mode_qid]);
      mode.min_cells = cell_cnt_t'($urandom);
    end
    commit = commit_due || (mode_commit_due && mode_todo.size() == 0 && !mode_valid);
    if (commit && ranges_due) begin
      for (int c = 0; c < NUM_ECLASS; c++) begin
        eclass_cfg[c].qbase = eclass_next[c].qbase;
        eclass_cfg[c].qcount = eclass_next[c].qcount;
        eclass_cfg[c].strict = eclass_next[c].strict;
        eclass_cfg[c].quantum = eclass_next[c].quantum;
      end
      for (int i = 0; i < NUM_PORTS; i++) begin
        port_cfg[i].strict  = port_next[i].strict;
        port_cfg[i].quantum = port_next[i].quantum;
      end
      ranges_due = 1'b0;
    end
    for (int c = 0; c < NUM_ECLASS; c++) begin
      if ($urandom_range(999) < pause_pct * 10) begin
        pause[c] = !pause[c];
      end
    end

    #1;

    // every copy of the launch carries the launch
    for (int k = 0; k < LAUNCH_COPIES; k++) begin
      if (launch_copy_valid[k] !== launch_valid
          || (launch_valid && launch_copy_qid[k] !== launch_qid)) begin
        fail($sformatf(
             "launch copy %0d is %b/%0d, the launch %b/%0d",
             k,
             launch_copy_valid[k],
             launch_copy_qid[k],
             launch_valid,
             launch_qid
             ));
      end
    end

    // launch against the model
    if (launch_valid) begin
      p = launch_port;
      q = launch_qid;
      e = model_class[q];
      launches++;
      if (!deq_ready_prev) begin
        fail($sformatf("launch on port %0d after a cycle in which the dequeue had no room", p));
      end
      launches_window++;
      port_launches[p]++;
      if (int'(p) == rate_port) begin
        rate_port_launches++;
      end
      if (e < 0 || class_port(e) != int'(p)) begin
        fail($sformatf("launch of queue %0d on port %0d, its class is %0d", q, p, e));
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
      if (e >= 0 && lossless[class_port(e)][e%NUM_PRIOS] && pause_hist[PAUSE_LAT-1][e]) begin
        fail($sformatf("launch of class %0d, paused %0d cycles earlier", e, PAUSE_LAT));
      end
      beats = beats_model(vis_bytes[q]);
      begin
        int window;
        window = launched_beats - sent_beats_prev;
        if (window >= int'(EG_WINDOW_BEATS)) begin
          fail($sformatf("launch with %0d beats in the egress window", window));
        end
        if (check_slots && strict_port >= 0 && cycle >= live_from) begin
          if (int'(p) == strict_port) begin
            strict_lower = 0;
          end else if (strict_busy_prev) begin
            strict_lower++;
            if (strict_lower > 1) begin
              fail($sformatf("port %0d is the %0d-th lower launch while strict port %0d waits", p,
                             strict_lower, strict_port));
            end
            if (window + beats > int'(EG_PASS_BEATS)) begin
              fail($sformatf("port %0d passed strict port %0d with %0d + %0d beats in the window",
                             p, strict_port, window, beats));
            end
          end
        end
      end
      if (credit[p] < beats) begin
        fail($sformatf("launch of %0d beats on port %0d with %0d credits", beats, p, credit[p]));
      end else begin
        int counted;
        counted = credit[p];
        for (int h = 0; h < CREDIT_LAT - 1; h++) begin
          counted -= int'(return_hist[h][p]);
        end
        if (counted < beats) begin
          fail($sformatf("launch of %0d beats on port %0d with %0d credits returned %0d or more cycles ago",
                         beats, p, counted, CREDIT_LAT));
        end else if (return_hist[CREDIT_LAT-1][p] && counted - 1 < beats) begin
          credit_lat_hits++;
        end
      end

      // shapers against the buckets of the previous cycle
      if (check_buckets && e >= 0) begin
        bucket_checks++;
        if (eclass_cfg[e].shaper_en && class_bucket_prev[e][1] < 0) begin
          fail($sformatf("launch of class %0d with its PIR bucket at %0d", e,
                         class_bucket_prev[e][1]));
        end
        if (port_cfg[p].shaper_en && port_bucket_prev[p][1] < 0) begin
          fail($sformatf("launch on port %0d with its PIR bucket at %0d", p,
                         port_bucket_prev[p][1]));
        end
        if (port_cfg[p].shaper_en
            && port_bucket_prev[p][1] - longint'(port_charge_last[p]) * BUCKET_FRACTION < 0) begin
          stale_launches++;
        end
      end
      // charged by the SHAPER_EN of the grant, the cycle before the launch
      if (e >= 0 && eclass_cfg_prev2[e].shaper_en) begin
        class_charge_now[e] += vis_bytes[q];
      end
      if (port_cfg_prev2[p].shaper_en) begin
        port_charge_now[p] += vis_bytes[q];
      end
      if (e >= 0 && eclass_cfg_prev2[e].shaper_en != eclass_cfg[e].shaper_en) begin
        enable_turns++;
      end
      if (qm_list[q].size() == 0) begin
        fail($sformatf("queue %0d launched while the queue manager holds nothing", q));
      end else begin
        void'(qm_list[q].pop_front());
      end

      // queue-level choice against the specification
      if (exact && e >= 0) begin
        int unsigned steps;
        qid_t want;
        for (int i = 0; i < class_queues[e].size(); i++) begin
          if (!vis_backlog[class_queues[e][i]]) begin
            fail($sformatf(
                 "queue %0d ran dry, the exact check needs every queue backlogged",
                 class_queues[e][i]
                 ));
          end
        end
        if (fork_open[e] && !q_strict[q]) begin
          want = expected_after_fork(e, q, steps);
          fork_open[e] = 1'b0;
        end else begin
          want = expected_queue(e, steps);
        end
        if (steps > selection_steps_max) begin
          selection_steps_max = steps;
        end
        if (want != q) begin
          fail($sformatf("class %0d launched queue %0d, the specification selects %0d", e, q, want
               ));
          m_pointer[e] = q;
        end
        if (!q_strict[q]) begin
          m_deficit[q] -= longint'(vis_bytes[q]);
        end
      end
      if (state_model && e >= 0) begin
        state_launch(e, q, vis_bytes[q]);
      end

      // a ready strict class waits behind a bounded number of packets of its port
      if (strict_class >= 0 && class_port(strict_class) == int'(p) && cycle >= live_from) begin
        if (e == strict_class) begin
          strict_passed = 0;
        end else begin
          bit strict_ready;
          strict_ready = 1'b0;
          for (int i = 0; i < class_queues[strict_class].size(); i++) begin
            if (ready_in_model(class_queues[strict_class][i])) begin
              strict_ready = 1'b1;
            end
          end
          if (strict_ready) begin
            strict_passed++;
            if (strict_passed > STRICT_WAIT) begin
              fail($sformatf("strict class %0d passed over %0d times", strict_class, strict_passed
                   ));
            end
          end
        end
      end

      // in one backlog span of the strict class, at most a few packets of other classes
      if (check_span && class_port(strict_class) == int'(p) && cycle >= live_from) begin
        if (e == strict_class) begin
          span_passed = 0;
        end else if (class_backlogged(strict_class)) begin
          span_passed++;
          if (span_passed > STRICT_SPAN_WAIT) begin
            fail($sformatf(
                 "class %0d launched, strict class %0d backlogged (%0d in the span)",
                 e,
                 strict_class,
                 span_passed
                 ));
          end
        end
      end

      if (cycle >= window_start && window_start != 0) begin
        q_bytes[q] += vis_bytes[q];
        c_bytes[e] += vis_bytes[q];
        p_bytes[p] += vis_bytes[q];
        c_launches[e]++;
      end
      credit[p] -= beats;
      owed[p] += beats;
      if (deq_model_lat != 0) begin
        wait_port.push_back(int'(p));
        wait_beats.push_back(beats);
        wait_from.push_back(cycle + int'(deq_model_lat));
      end
      eg_ready_at.push_back(cycle + int'(LAUNCH_EG_MIN) - 1);
      eg_beats.push_back(beats);
      launched_beats += beats;
      pending[q] = 1'b1;
      qm_pending_launch[q]++;
      last_launch[q] = cycle;
      evt_due_qid.push_back(q);
      evt_due_cycle.push_back(cycle + evt_lat);
    end

    // liveness: a port with an unpaused ready queue whose packets all fit must launch soon
    for (int i = 0; i < NUM_PORTS; i++) begin
      bit ready_work;
      bit all_fit;
      ready_work = 1'b0;
      all_fit = 1'b1;
      for (int j = 0; j < port_queues[i].size(); j++) begin
        qid_t r;
        r = port_queues[i][j];
        if (ready_in_model(r)) begin
          if (!(lossless[i][model_class[r]%NUM_PRIOS] && (pause[model_class[r]]
              || pause_hist[0][model_class[r]] || pause_hist[1][model_class[r]]))) begin
            ready_work = 1'b1;
          end
          if (credit[i] < beats_model(vis_bytes[r])) begin
            all_fit = 1'b0;
          end
        end
      end
      ready_work = ready_work && all_fit;
      if ((launch_valid && launch_port == port_t'(i)) || !ready_work) begin
        stall[i] = 0;
      end else if (deq_ready && !launch_valid && cycle >= live_from
                   && launched_beats - sent_beats < int'(EG_WINDOW_BEATS)) begin
        stall[i]++;
        if (stall[i] == stall_limit) begin
          fail($sformatf(
               "port %0d has work and credit but launched nothing for %0d cycles", i, stall_limit));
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
        m_deficit[evt_deq.qid] = 0;
        if (state_model) begin
          state_empty(evt_deq.qid);
        end
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (credit_return[i]) begin
        credit[i]++;
        owed[i]--;
      end
    end
    for (int h = CREDIT_LAT - 1; h > 0; h--) begin
      return_hist[h] = return_hist[h-1];
    end
    return_hist[0] = credit_return;
    for (int h = PAUSE_LAT; h > 0; h--) begin
      pause_hist[h] = pause_hist[h-1];
    end
    pause_hist[0]  = pause;
    deq_ready_prev = deq_ready;

    // egress stand-in and the strict port's state seen by the next launch
    sent_beats_prev = sent_beats;
    if (beat_sent) begin
      sent_beats++;
    end
    eg_sent = 1'b0;
    if (state_model && cycle % 1000 == 0) begin
      tready_pct = tready_phase_pct[$urandom_range(2)];
    end
    if (eg_ready_at.size() != 0 && eg_ready_at[0] <= cycle && $urandom_range(99) < tready_pct) begin
      eg_sent = 1'b1;
      eg_beats[0]--;
      if (eg_beats[0] == 0) begin
        void'(eg_ready_at.pop_front());
        void'(eg_beats.pop_front());
      end
    end
    // the grant seen at the next launch was made with the state of this cycle's start
    strict_busy_prev = strict_busy_now;
    if (strict_port >= 0) begin
      strict_busy_now = port_backlogged(strict_port)
          && credit[strict_port] > beats_model(max_bytes);
    end
    if (!strict_busy_prev) begin
      strict_lower = 0;
    end

    // credits follow a commit one cycle after the pulse
    if (commit_seen) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        credit[i] += int'(port_cfg[i].credit_init) - int'(credit_init[i]);
        credit_init[i] = int'(port_cfg[i].credit_init);
      end
    end
    commit_seen = commit;

    // the active table follows the commit, so reads from the next edge see it
    if (commit) begin
      if (state_model) begin
        state_commit();
      end
      open_forks();
      for (int i = 0; i < QUEUE_COUNT; i++) begin
        q_strict[i]  = s_strict[i];
        q_quantum[i] = s_quantum[i];
      end
      if (mode_commit_due) begin
        mode_commit_due = 1'b0;
        modes_loaded = 1'b1;
      end
    end
    commit_due  = 1'b0;
  endtask

  // SHAPER_EN of the shaped class or port turned at a commit, some hundred cycles apart, so that
  // the buckets swing around zero while enabled and the commits fall at every offset around a
  // launch
  task automatic turn_shapers();
    commit_due = 1'b1;
    if ($urandom_range(1)) begin
      eclass_cfg[3*NUM_PRIOS].shaper_en = !eclass_cfg[3*NUM_PRIOS].shaper_en;
    end else begin
      port_cfg[4].shaper_en = !port_cfg[4].shaper_en;
    end
  endtask

  // new class and port modes at a commit in traffic; queue ranges and queue modes stay
  task automatic change_modes();
    commit_due = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_cfg[p].credit_init = CREDIT_W'($urandom_range(200, 64));
      if (test_name == "commit_modes") begin
        port_cfg[p].credit_init = CREDIT_W'(4096);
        port_cfg[p].strict = $urandom_range(2) == 0;
        port_cfg[p].quantum = 16'($urandom_range(9216, 500));
        port_cfg[p].shaper_en = $urandom_range(1);
        port_cfg[p].cir = 24'h02_0000;
        port_cfg[p].pir = 24'h08_0000;
        port_cfg[p].cbs = 24'd2000;
        port_cfg[p].pbs = 24'd12000;
      end
    end
    if (test_name == "shaper_commit") begin
      // lower rates while the buckets swing around zero, and a smaller burst
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_cfg[p].credit_init = CREDIT_W'(4096);
      end
      port_cfg[4].cir = 24'h09_4000;
      port_cfg[4].pir = 24'h09_4000;
      port_cfg[4].cbs = 24'd1500;
      port_cfg[4].pbs = 24'd1500;
      eclass_cfg[3*NUM_PRIOS].cir = 24'h02_8000;
      eclass_cfg[3*NUM_PRIOS].pir = 24'h02_8000;
      eclass_cfg[3*NUM_PRIOS].cbs = 24'd1000;
      eclass_cfg[3*NUM_PRIOS].pbs = 24'd1000;
    end
    if (test_name == "commit_modes") begin
      for (int e = 0; e < NUM_ECLASS; e++) begin
        eclass_cfg[e].strict = $urandom_range(3) == 0;
        eclass_cfg[e].quantum = 16'($urandom_range(9216, 300));
        eclass_cfg[e].shaper_en = $urandom_range(1);
        eclass_cfg[e].cir = 24'h00_8000;
        eclass_cfg[e].pir = 24'h03_0000;
        eclass_cfg[e].cbs = 24'd1000;
        eclass_cfg[e].pbs = 24'd10000;
      end
    end
  endtask

  // new queue modes written through the mode port, new ranges and class and port modes driven
  // with the commit that follows the writes
  task automatic redraw();
    draw_queue_modes();
    for (int q = 0; q < int'(pool_queues); q++) begin
      mode_todo.push_back(qid_t'(q));
    end
    mode_commit_due = 1'b1;
    draw_ranges();
    if ($urandom_range(2) == 0) begin
      for (int e = 0; e < NUM_ECLASS; e++) begin
        eclass_next[e].qbase  = eclass_cfg[e].qbase;
        eclass_next[e].qcount = eclass_cfg[e].qcount;
      end
    end
    ranges_due  = 1'b1;
    next_redraw = cycle + int'(redraw_min) + int'($urandom_range(redraw_span));
  endtask

  // the second and last queues of every class change between weighted and strict
  task automatic flip_modes();
    int flipped;
    flipped = 0;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      for (int i = 1; i < class_queues[e].size(); i += 2) begin
        qid_t q;
        q = class_queues[e][i];
        // the second commit of mode_flip_quantum keeps the queue strict and makes its quantum big
        if (flip_small && flips == 1) begin
          s_quantum[q] = $urandom_range(9216, 40000);
        end else begin
          s_strict[q] = !s_strict[q];
        end
        mode_todo.push_back(q);
        flipped++;
      end
    end
    flips++;
    mode_commit_due = 1'b1;
    $display("tb_sched: cycle %0d, %0d queues change mode at the next commit", cycle, flipped);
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
    live_from = cycle + SETTLE;
    $display("tb_sched: reset at cycle %0d, traffic continues in the next cycle", cycle);
  endtask

  task automatic clear_model();
    evt_due_qid.delete();
    evt_due_cycle.delete();

    // the block starts with the cleared table, and firmware writes and commits the modes again
    mode_todo.delete();
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      q_strict[q]  = 1'b0;
      q_quantum[q] = 0;
      if ((model_class[q] >= 0 || q < int'(pool_queues)) && (s_strict[q] || s_quantum[q] != 0))
      begin
        mode_todo.push_back(qid_t'(q));
      end
    end
    mode_commit_due = 1'b1;
    modes_loaded = 1'b0;
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      qm_list[q].delete();
      vis_backlog[q] = 1'b0;
      vis_bytes[q] = 0;
      pending[q] = 1'b0;
      last_launch[q] = -100;
      qm_pending_launch[q] = 0;
      m_deficit[q] = 0;
    end
    for (int e = 0; e < NUM_ECLASS; e++) begin
      m_pointer[e] = (class_queues[e].size() != 0) ? int'(class_queues[e][0]) : 0;
      fork_open[e] = 1'b0;
      fork_passed[e].delete();
      fork_quantum[e].delete();
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      credit[p] = credit_init[p];
      owed[p] = 0;
      stall[p] = 0;
    end
    wait_port.delete();
    wait_beats.delete();
    wait_from.delete();
    eg_ready_at.delete();
    eg_beats.delete();
    eg_sent = 1'b0;
    launched_beats = 0;
    sent_beats = 0;
    sent_beats_prev = 0;
    strict_lower = 0;
    strict_busy_prev = 1'b0;
    strict_busy_now = 1'b0;
    for (int s = 0; s < 2; s++) begin
      slot_port[s] = -1;
      slot_free_at[s] = 0;
    end
    for (int h = 0; h <= PAUSE_LAT; h++) begin
      pause_hist[h] = '0;
    end
    strict_passed = 0;
    span_passed   = 0;
    prefill_next  = 0;
    for (int h = 0; h < CREDIT_LAT; h++) begin
      return_hist[h] = '0;
    end
    for (int e = 0; e < NUM_ECLASS; e++) begin
      class_bucket[e] = '{0, 0};
      class_bucket_prev[e] = '{0, 0};
      class_charge_due[e] = 0;
      class_charge_now[e] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_bucket[p] = '{0, 0};
      port_bucket_prev[p] = '{0, 0};
      port_charge_due[p] = 0;
      port_charge_now[p] = 0;
      port_charge_last[p] = 0;
      port_cfg_prev[p] = port_cfg[p];
      port_cfg_prev2[p] = port_cfg[p];
    end
    for (int e = 0; e < NUM_ECLASS; e++) begin
      eclass_cfg_prev[e] = eclass_cfg[e];
      eclass_cfg_prev2[e] = eclass_cfg[e];
    end
    state_reset();
  endtask

  // byte shares of a set of children against their weights
  task automatic check_shares(string level, int index[$], longint bytes[$], longint weight[$]);
    longint total_bytes;
    longint total_weight;
    total_bytes  = 0;
    total_weight = 0;
    foreach (bytes[i]) begin
      total_bytes += bytes[i];
      total_weight += weight[i];
    end
    foreach (bytes[i]) begin
      real share;
      real want;
      share = real'(bytes[i]) / real'(total_bytes);
      want  = real'(weight[i]) / real'(total_weight);
      $display("tb_sched: %s %0d: %0d bytes, share %0.4f, weight %0.4f", level, index[i], bytes[i],
               share, want);
      if (share < 0.98 * want || share > 1.02 * want) begin
        fail($sformatf(
             "%s %0d byte share %0.4f outside 2%% of its weight %0.4f", level, index[i], share, want
             ));
      end
    end
  endtask

  task automatic check_results();
    real window;
    window = real'(cycle - window_start);
    if (check_queue_shares) begin
      for (int e = 0; e < NUM_ECLASS; e++) begin
        int index[$];
        longint bytes[$];
        longint weight[$];
        for (int i = 0; i < class_queues[e].size(); i++) begin
          qid_t q;
          q = class_queues[e][i];
          if (!q_strict[q]) begin
            index.push_back(q);
            bytes.push_back(q_bytes[q]);
            weight.push_back(quantum_model(q_quantum[q]));
          end
        end
        if (index.size() > 1 && c_launches[e] > 2000) begin
          check_shares("queue", index, bytes, weight);
        end
      end
    end
    if (check_class_shares) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        int index[$];
        longint bytes[$];
        longint weight[$];
        for (int c = 0; c < NUM_PRIOS; c++) begin
          if (class_queues[p*NUM_PRIOS+c].size() != 0) begin
            index.push_back(p * NUM_PRIOS + c);
            bytes.push_back(c_bytes[p*NUM_PRIOS+c]);
            weight.push_back(quantum_model(eclass_cfg[p*NUM_PRIOS+c].quantum));
          end
        end
        if (index.size() > 1) begin
          check_shares("class", index, bytes, weight);
        end
      end
    end
    if (check_port_shares) begin
      int index[$];
      longint bytes[$];
      longint weight[$];
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_queues[p].size() != 0) begin
          index.push_back(p);
          bytes.push_back(p_bytes[p]);
          weight.push_back(quantum_model(port_cfg[p].quantum));
        end
      end
      check_shares("port", index, bytes, weight);
    end
    if (strict_port >= 0) begin
      real rate;
      rate = real'(port_launches[strict_port]) / real'(launches);
      $display("tb_sched: strict port %0d took %0.3f of the launches", strict_port, rate);
      if (rate < ((tready_pct < 100) ? 0.95 : 0.45)) begin
        fail($sformatf("strict port %0d took only %0.3f of the launches", strict_port, rate));
      end
    end
    if (check_buckets) begin
      $display("tb_sched: %0d launches checked against the buckets, %0d of them before the port's last charge",
               bucket_checks, stale_launches);
      $display("tb_sched: %0d cycles of bucket signs checked, %0d class launches across a SHAPER_EN change",
               sign_checks, enable_turns);
      if (test_name == "shaper_enable" && enable_turns == 0) begin
        fail("no class launch fell across a change of its SHAPER_EN");
      end
      if (bucket_checks == 0) begin
        fail("no launch was checked against the buckets");
      end
    end
    if (test_name == "credit_lat") begin
      $display("tb_sched: %0d launches made possible by a credit returned %0d cycles before",
               credit_lat_hits, CREDIT_LAT);
      if (credit_lat_hits == 0) begin
        fail($sformatf("no launch followed its credit return by exactly %0d cycles", CREDIT_LAT));
      end
    end
    if (test_name == "shaper_commit") begin
      real class_rate;
      real port_rate;
      class_rate = real'(c_bytes[3*NUM_PRIOS]) / window;
      port_rate  = real'(p_bytes[4]) / window;
      $display("tb_sched: after the commit class 24 at %0.4f bytes per cycle (PIR 2.5), port 4 at %0.4f (PIR 9.25)",
               class_rate, port_rate);
      if (class_rate < 0.99 * 2.5 || class_rate > 1.01 * 2.5) begin
        fail($sformatf("class 24 rate %0.4f outside 1%% of its PIR", class_rate));
      end
      if (port_rate < 0.99 * 9.25 || port_rate > 1.01 * 9.25) begin
        fail($sformatf("port 4 rate %0.4f outside 1%% of its PIR", port_rate));
      end
    end
    if (test_name == "shaper_lat") begin
      real class_rate;
      real port_rate;
      class_rate = real'(c_bytes[3*NUM_PRIOS]) / window;
      port_rate  = real'(p_bytes[4]) / window;
      $display("tb_sched: class 24 at %0.4f bytes per cycle (PIR 5.4348), port 4 at %0.4f (PIR 14)",
               class_rate, port_rate);
      if (class_rate < 0.99 * 5.4348 || class_rate > 1.01 * 5.4348) begin
        fail($sformatf("class 24 rate %0.4f outside 1%% of its PIR", class_rate));
      end
      if (port_rate < 0.99 * 14.0 || port_rate > 1.01 * 14.0) begin
        fail($sformatf("port 4 rate %0.4f outside 1%% of its PIR", port_rate));
      end
    end
    if (test_name == "shaper_pir") begin
      real class_rate;
      real port_rate;
      class_rate = real'(c_bytes[3*NUM_PRIOS]) / window;
      port_rate  = real'(p_bytes[4]) / window;
      $display(
          "tb_sched: class 24 at %0.4f bytes per cycle (PIR 5.4348), port 4 at %0.4f (PIR 12.5)",
          class_rate, port_rate);
      if (class_rate < 0.99 * 5.4348 || class_rate > 1.01 * 5.4348) begin
        fail($sformatf("class 24 rate %0.4f outside 1%% of its PIR", class_rate));
      end
      if (port_rate < 0.99 * 12.5 || port_rate > 1.01 * 12.5) begin
        fail($sformatf("port 4 rate %0.4f outside 1%% of its PIR", port_rate));
      end
    end
    if (test_name == "shaper_throttle") begin
      real port_rate;
      port_rate = real'(p_bytes[4]) / window;
      $display("tb_sched: port 4 at %0.4f bytes per cycle (PIR 6) of a throttled stream", port_rate);
      if (port_rate < 0.99 * 6.0 || port_rate > 1.01 * 6.0) begin
        fail($sformatf("port 4 rate %0.4f outside 1%% of its PIR", port_rate));
      end
    end
    if (test_name == "shaper_two_pass") begin
      real rate[2];
      real port_rate;
      port_rate = real'(p_bytes[4]) / window;
      for (int c = 0; c < 2; c++) begin
        rate[c] = real'(c_bytes[4*NUM_PRIOS+c]) / window;
      end
      $display(
          "tb_sched: port 4 at %0.4f bytes per cycle, class 32 at %0.4f (CIR 6), class 33 at %0.4f (CIR 1)",
          port_rate, rate[0], rate[1]);
      if (port_rate < 0.99 * 12.0 || port_rate > 1.01 * 12.0) begin
        fail($sformatf("port 4 rate %0.4f outside 1%% of its PIR", port_rate));
      end
      if (rate[0] < 0.99 * 6.0 || rate[1] < 0.99 * 1.0) begin
        fail("a class got less than its CIR, so the first pass was not served first");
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
    rate_port_launches = 0;
    window_start = 0;
    selection_steps_max = 0;
    credit_lat_hits = 0;
    bucket_checks = 0;
    stale_launches = 0;
    enable_turns = 0;
    sign_checks = 0;
    next_enable_turn = SETTLE + 2000;
    search_max = 0;
    round_max = 0;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      search_from[e] = -1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      round_run[p] = 0;
    end
    commit_due  = 1'b0;
    commit_seen = 1'b0;
    traffic_on  = 1'b0;
    configure();
    clear_model();
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_launches[p] = 0;
      p_bytes[p] = 0;
    end
    for (int e = 0; e < NUM_ECLASS; e++) begin
      c_bytes[e] = 0;
      c_launches[e] = 0;
    end
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      q_bytes[q] = 0;
    end
    live_from = SETTLE;
    rst_n = 1'b0;
    commit = 1'b0;
    evt_enq_valid = 1'b0;
    evt_enq = '0;
    evt_deq_valid = 1'b0;
    evt_deq = '0;
    deq_ready = 1'b0;
    deq_ready_prev = 1'b0;
    beat_sent = 1'b0;
    credit_return = '0;
    pause = '0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle = 0;

    // traffic starts once the queue map and the per-queue copy are built
    while (cycle < cycles + SETTLE) begin
      @(posedge clk);
      #1;
      traffic_on = modes_loaded
          && (cycle >= SETTLE || (prefill != 0 && prefill_next >= QUEUE_COUNT));
      if (reset_cycle != 0 && cycle == SETTLE + reset_cycle) begin
        mid_reset();
      end
      if (test_name == "mode_flip" || test_name == "mode_flip_quantum") begin
        if (cycle > SETTLE && (cycle - SETTLE) % commit_cycle == 0 && (!flip_small || flips < 3))
        begin
          flip_modes();
        end
      end else if (state_model) begin
        if (cycle >= next_redraw && cycle < int'(SETTLE + cycles - redraw_stop) && !mode_commit_due
            && !ranges_due) begin
          redraw();
        end
      end else if (test_name == "shaper_enable") begin
        if (cycle == next_enable_turn && cycle < SETTLE + cycles - 5000) begin
          turn_shapers();
          next_enable_turn = cycle + int'($urandom_range(700, 100));
        end
      end else if (commit_cycle != 0 && cycle == SETTLE + commit_cycle) begin
        change_modes();
      end
      if (cycle == SETTLE + window_from) begin
        launches_window = 0;
        rate_port_launches = 0;
        window_start = cycle;
      end
      step();
      cycle++;
    end

    if (min_rate_milli != 0) begin
      int unsigned milli;
      int unsigned counted;
      counted = (rate_port >= 0) ? rate_port_launches : launches_window;
      milli   = counted * 1000 / int'(cycle - window_start);
      $display("tb_sched: %0d launches%s in %0d cycles, %0d.%03d per cycle", counted,
               (rate_port >= 0) ? $sformatf(" on port %0d", rate_port) : "", cycle - window_start,
               milli / 1000, milli % 1000);
      if (milli < min_rate_milli) begin
        fail($sformatf("launch rate 0.%03d below 0.%03d", milli, min_rate_milli));
      end
    end
    check_results();
    if (exact) begin
      $display("tb_sched: longest queue-level search of the specification %0d visits",
               selection_steps_max);
      $display("tb_sched: %0d launches after a commit need old-mode selection steps",
               fork_launches);
    end
    $display(
        "tb_sched: longest queue-level selection %0d cycles, longest class-level run of rounds %0d cycles",
        search_max, round_max);
    if (state_model) begin
      $display(
          "tb_sched: %0d commits, %0d queues changed class, %0d launches checked against the model states, at most %0d states",
          range_commits, moved_queues, state_checks, state_peak);
      $display(
          "tb_sched: %0d deficits taken from another class's slot, %0d from a RAM write the read missed, %0d cycles of visit hold",
          slot_moves, write_forwards, hold_cycles);
      if (range_commits < 5 || moved_queues == 0 || state_checks == 0) begin
        fail("the range commits did not run as the test needs");
      end
    end

    // drain: every backlogged queue must empty, with the shapers turned off by a commit
    traffic_on   = 1'b0;
    keep_backlog = 0;
    exact        = 0;
    check_buckets = 0;
    pause_pct    = 0;
    pause        = '0;
    begin
      int unsigned left;
      int unsigned waited;
      waited = 0;
      do begin
        @(posedge clk);
        #1;
        if (waited == 0) begin
          commit_due = 1'b1;
          for (int e = 0; e < NUM_ECLASS; e++) begin
            eclass_cfg[e].shaper_en = 1'b0;
          end
          for (int p = 0; p < NUM_PORTS; p++) begin
            port_cfg[p].shaper_en = 1'b0;
          end
        end
        step();
        cycle++;
        waited++;
        left = 0;
        for (int q = 0; q < QUEUE_COUNT; q++) begin
          if (model_class[q] >= 0) begin
            left += qm_list[q].size();
          end
        end
      end while (left != 0 && waited < 400000);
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
