module sht_sched
  import sht_pkg::*;
  import sht_sched_pkg::*;
#(
    parameter int unsigned LAUNCH_COPIES = 5,
    parameter int unsigned QUEUE_COUNT   = sht_pkg::NUM_QUEUES
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  eclass_cfg_t                                    i_eclass_cfg       [NUM_ECLASS],
    input  port_cfg_t                                      i_port_cfg         [ NUM_PORTS],
    input  logic        [    NUM_PORTS-1:0][NUM_PRIOS-1:0] i_lossless,
    input  logic                                           i_commit,
    input  logic                                           i_mode_valid,
    input  qid_t                                           i_mode_qid,
    input  qcfg_t                                          i_mode,
    input  logic                                           i_evt_enq_valid,
    input  qm_evt_t                                        i_evt_enq,
    input  logic                                           i_evt_deq_valid,
    input  qm_evt_t                                        i_evt_deq,
    output logic                                           o_qcfg_rd_valid,
    output qid_t                                           o_qcfg_rd_qid,
    input  qcfg_t                                          i_qcfg,
    output logic                                           o_launch_valid,
    output qid_t                                           o_launch_qid,
    output port_t                                          o_launch_port,
    output logic        [LAUNCH_COPIES-1:0]                o_launch_copy_valid,
    output qid_t        [LAUNCH_COPIES-1:0]                o_launch_copy_qid,
    input  logic                                           i_deq_room,
    input  logic                                           i_beat_sent,
    input  logic        [    NUM_PORTS-1:0]                i_credit_return,
    input  logic        [   NUM_ECLASS-1:0]                i_pause
);

  localparam int unsigned QUEUE_W = $clog2(QUEUE_COUNT);

  // cycles the port level waits for a port's next selection before the round goes on without it
  localparam int unsigned WAIT_CYCLES = 8;
  localparam int unsigned WAIT_W = $clog2(WAIT_CYCLES + 1);
  localparam logic [WAIT_W-1:0] WAIT_LIMIT = WAIT_W'(WAIT_CYCLES);

  typedef logic [WAIT_W-1:0] wait_count_t;
  typedef logic [$clog2(EG_PASS_BEATS+1)-1:0] pass_t;
  typedef logic [NUM_PORTS-1:0] port_set_t;
  typedef logic [NUM_ECLASS-1:0] class_set_t;

  // queue numbers of the inputs, below QUEUE_COUNT
  qid_t mode_qid;
  qm_evt_t evt_enq;
  qm_evt_t evt_deq;
  logic evt_enq_valid_r;
  qm_evt_t evt_enq_r;

  // queue level
  class_set_t cand_valid;
  qid_t cand_qid[NUM_ECLASS];
  pkt_bytes_t cand_bytes[NUM_ECLASS];
  class_set_t catch_ready;
  class_set_t catch_hit;
  deficit_t cache_deficit[NUM_ECLASS];
  class_set_t class_live;
  class_set_t class_empty;
  logic catch_valid;
  eclass_t catch_class;

  // class level
  port_set_t caught;
  prio_t caught_index[NUM_PORTS];

  // held selection and look-ahead per port
  port_set_t hold_valid;
  port_set_t hold_fit;
  prio_t hold_class[NUM_PORTS];
  qid_t hold_qid[NUM_PORTS];
  pkt_bytes_t hold_bytes[NUM_PORTS];
  port_set_t look_valid;
  port_set_t port_work;
  port_set_t drop;

  // port level
  port_set_t port_cir_ok;
  port_set_t port_pir_ok;
  prio_t current_class[NUM_PORTS];
  qid_t current_qid[NUM_PORTS];
  pkt_bytes_t current_bytes[NUM_PORTS];
  pkt_beats_t current_beats[NUM_PORTS];
  port_set_t ready_held;
  port_set_t ready;
  logic launch_open;
  port_set_t open_held;
  port_set_t open_pending;
  port_set_t open_waiting;
  port_set_t open_ready;
  logic open_launch;
  logic open_changed;
  port_set_t open_touched;
  port_set_t port_shaper_r;
  port_set_t port_strict_r;
  qbytes_t port_quantum_r[NUM_PORTS];
  port_set_t blocked;
  port_set_t brief;
  port_set_t waiting;
  wait_count_t wait_count_r[NUM_PORTS];
  port_set_t port_pass1;
  port_set_t port_pass2;
  port_set_t port_strict;
  port_set_t strict_pending;
  port_set_t strict_waiting;
  port_set_t strict_held;
  port_set_t pass_fit;
  port_set_t strict_passed_r;
  port_set_t strict_passed_nxt;
  logic apart_event;
  logic deq_room;
  window_t window_r;
  window_t window_used;
  window_t window_nxt;
  logic window_room;
  window_t window_base;
  logic room_r;
  logic room_nxt;
  pass_t pass_slack_r;
  pass_t pass_slack_nxt;
  port_set_t room_if;
  pass_t pass_if[NUM_PORTS];
  logic base_room;
  pass_t base_slack;
  deficit_t port_def_r[NUM_PORTS];
  deficit_t port_def_nxt[NUM_PORTS];
  qbytes_t port_quantum[NUM_PORTS];
  port_t port_pointer_r;
  port_t port_pointer_nxt;
  pkt_bytes_t pick_bytes[NUM_PORTS];
  logic search_launch;
  port_t search_port;
  logic search_changed;
  deficit_t search_deficit[NUM_PORTS];
  port_set_t search_touched;
  port_t search_pointer;
  port_set_t catch_round;
  port_set_t catch_ok;
  port_set_t ready_pass;
  logic search_idle;
  logic catch_launch;
  port_t catch_port;
  logic launch;
  port_t launch_port;
  logic launch_strict;
  port_set_t launch_grant;
  qid_t launch_qid;
  eclass_t launch_class;
  pkt_bytes_t launch_bytes;
  pkt_beats_t launch_beats;
  logic launch_class_shaped;
  logic launch_port_shaped;
  port_set_t port_empty;

  // Launch registers. The output copies drive only the queue manager and the dequeue, and each
  // read port group of the queue manager has its own copy. They are kept apart from the equal
  // internal registers so that synthesis does not join them back into one wide fan-out.
  (* keep *) logic out_valid_r;
  (* keep *) qid_t out_qid_r;
  port_t out_port_r;
  (* keep *) logic [LAUNCH_COPIES-1:0] copy_valid_r;
  (* keep *) qid_t [LAUNCH_COPIES-1:0] copy_qid_r;
  logic launch_valid_r;
  qid_t launch_qid_r;
  port_t launch_port_r;
  eclass_t launch_class_r;
  pkt_bytes_t launch_bytes_r;
  pkt_beats_t launch_beats_r;
  logic launch_class_shaped_r;
  class_set_t launch_spend;
  class_set_t launch_spend_r;
  logic launch_port_shaped_r;
  logic launch_fire;
  logic history_valid_r;
  qid_t history_qid_r;
  port_set_t spent;
  port_set_t spent_r;
  port_set_t waits;

  // credits
  credit_t credit_r[NUM_PORTS];
  credit_t credit_nxt[NUM_PORTS];
  logic [CREDIT_W-1:0] credit_init_r[NUM_PORTS];
  credit_t credit_load_value_r[NUM_PORTS];
  logic [CREDIT_W-1:0] credit_init_nxt[NUM_PORTS];
  port_set_t credit_return_r;
  logic credit_load_r;
  logic commit_d1_r;

  // A queue number at or past QUEUE_COUNT is taken modulo QUEUE_COUNT, as the queue manager's
  // tables take it, so every queue number inside and at the outputs is below QUEUE_COUNT.
  always_comb begin
    mode_qid = qid_t'(i_mode_qid[QUEUE_W-1:0]);
    evt_enq = i_evt_enq;
    evt_enq.qid = qid_t'(i_evt_enq.qid[QUEUE_W-1:0]);
    evt_deq = i_evt_deq;
    evt_deq.qid = qid_t'(i_evt_deq.qid[QUEUE_W-1:0]);
  end

  sht_sched_queue #(
      .QUEUE_COUNT(QUEUE_COUNT)
  ) u_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_eclass_cfg   (i_eclass_cfg),
      .i_commit       (i_commit),
      .i_mode_valid   (i_mode_valid),
      .i_mode_qid     (mode_qid),
      .i_mode         (i_mode),
      .i_evt_enq_valid(evt_enq_valid_r),
      .i_evt_enq      (evt_enq_r),
      .i_evt_deq_valid(i_evt_deq_valid),
      .i_evt_deq      (evt_deq),
      .o_qcfg_rd_valid(o_qcfg_rd_valid),
      .o_qcfg_rd_qid  (o_qcfg_rd_qid),
      .i_qcfg         (i_qcfg),
      .i_launch_valid (launch_fire),
      .i_launch_class (launch_class_r),
      .i_launch_qid   (launch_qid_r),
      .i_launch_bytes (launch_bytes_r),
      .i_catch_valid  (catch_valid),
      .i_catch_class  (catch_class),
      .o_cand_valid   (cand_valid),
      .o_cand_qid     (cand_qid),
      .o_cand_bytes   (cand_bytes),
      .o_catch_ready  (catch_ready),
      .o_catch_hit    (catch_hit),
      .o_cache_deficit(cache_deficit),
      .o_live         (class_live),
      .o_empty        (class_empty)
  );

  sht_sched_class u_class (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_eclass_cfg   (i_eclass_cfg),
      .i_lossless     (i_lossless),
      .i_pause        (i_pause),
      .i_commit       (i_commit),
      .i_evt_qid      (evt_deq.qid),
      .i_evt_bytes    (i_evt_deq.head_bytes),
      .i_cand_valid   (cand_valid),
      .i_cand_qid     (cand_qid),
      .i_cand_bytes   (cand_bytes),
      .i_catch_ready  (catch_ready),
      .i_catch_hit    (catch_hit),
      .i_cache_deficit(cache_deficit),
      .i_live         (class_live),
      .i_empty        (class_empty),
      .i_grant        (launch_grant),
      .i_launch_valid (launch_fire),
      .i_launch_class (launch_class_r),
      .i_launch_bytes (launch_bytes_r),
      .i_launch_shaped(launch_class_shaped_r),
      .i_launch_spend (launch_spend_r),
      .i_credit_next  (credit_nxt),
      .o_catch_valid  (catch_valid),
      .o_catch_class  (catch_class),
      .o_caught       (caught),
      .o_caught_index (caught_index),
      .o_hold_valid   (hold_valid),
      .o_hold_fit     (hold_fit),
      .o_hold_class   (hold_class),
      .o_hold_qid     (hold_qid),
      .o_hold_bytes   (hold_bytes),
      .o_look_valid   (look_valid),
      .o_drop         (drop),
      .o_work         (port_work)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_shaper
    sht_shaper u_shaper (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_charge_enable(launch_port_shaped_r),
        .i_cir          (i_port_cfg[p].cir),
        .i_pir          (i_port_cfg[p].pir),
        .i_cbs          (i_port_cfg[p].cbs),
        .i_pbs          (i_port_cfg[p].pbs),
        .i_charge_valid (launch_fire && launch_port_r == port_t'(p)),
        .i_charge_bytes (launch_bytes_r),
        .o_cir_ok       (port_cir_ok[p]),
        .o_pir_ok       (port_pir_ok[p])
    );
  end

  // Egress window: beats launched and not yet sent, the launch in the register included. The
  // sent pulse is registered in the dequeue, so the count is never below the beats on the way.
  // Room and the pass allowance are registered, so the search starts from flops. They are formed
  // for every port's packet beside the search, and the launch picks one.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      spent[p] = launch_valid_r && launch_port_r == port_t'(p);
      waits[p] = spent[p] || (spent_r[p] && port_shaper_r[p]);
    end
    deq_room = i_deq_room;
    window_used = window_r + (launch_valid_r ? window_t'(launch_beats_r) : '0);
    window_nxt = window_used - (i_beat_sent ? window_t'(1) : '0);
    window_base = window_nxt;
    window_room = room_r;
    base_room = window_base < window_t'(EG_WINDOW_BEATS);
    base_slack = '0;
    if (window_base < window_t'(EG_PASS_BEATS)) begin
      base_slack = pass_t'(window_t'(EG_PASS_BEATS) - window_base);
    end
  end

  // port eligibility of the held selections
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic covered;
      current_class[p] = hold_valid[p] ? hold_class[p] : caught_index[p];
      current_qid[p] = hold_valid[p] ? hold_qid[p] : evt_deq.qid;
      current_bytes[p] = hold_valid[p] ? hold_bytes[p] : i_evt_deq.head_bytes;
      current_beats[p] = beats_of(current_bytes[p]);

      // A held queue is past its relaunch gap: it is selected only after its dequeue event,
      // QM_EVT_LAT cycles after its launch, and held a cycle before it goes. a_relaunch_gap checks it.
      open_held[p] = hold_valid[p] && hold_fit[p] && window_room && !drop[p] && !waits[p];
      ready_held[p] = open_held[p] && launch_open;
      pass_fit[p] = (PKT_BYTES_W + 1)'(hold_bytes[p]) <= (PKT_BYTES_W + 1)'({pass_slack_r, 7'd0});

      // room and pass allowance of the next cycle should this port launch now
      room_if[p] = (window_t'(current_beats[p]) < window_t'(EG_WINDOW_BEATS))
          && (window_base < window_t'(EG_WINDOW_BEATS) - window_t'(current_beats[p]));
      pass_if[p] = '0;
      if (window_t'(current_beats[p]) < window_t'(EG_PASS_BEATS)
          && window_base < window_t'(EG_PASS_BEATS) - window_t'(current_beats[p])) begin
        pass_if[p] = pass_t'(window_t'(EG_PASS_BEATS) - window_t'(current_beats[p]) - window_base);
      end
      port_pass1[p] = !port_shaper_r[p] || (port_cir_ok[p] && port_pir_ok[p]);
      port_pass2[p] = port_shaper_r[p] && port_pir_ok[p] && !port_cir_ok[p];
      port_strict[p] = port_strict_r[p];
      port_quantum[p] = port_quantum_r[p];

      // ports that launched last cycle, wait for their queue's relaunch gap or wait for their next
      // selection keep their place
      pick_bytes[p] = hold_valid[p] ? hold_bytes[p] : pkt_bytes_t'(MIN_PKT_BYTES);
      waiting[p] = !hold_valid[p] && class_live[p*NUM_PRIOS+:NUM_PRIOS] != '0;
      brief[p] = (hold_valid[p] && waits[p]) || (waiting[p] && wait_count_r[p] != WAIT_LIMIT);
      blocked[p] = brief[p] || waiting[p];
      covered = !credit_r[p][CREDIT_S_W-1] && credit_r[p] != '0;
      if (hold_valid[p]) begin
        covered = hold_fit[p];
      end
      open_pending[p]   = port_strict[p] && (hold_valid[p] || port_work[p]) && covered;
      strict_pending[p] = open_pending[p] && !i_commit;
    end
  end

  // A strict port that has work but cannot launch now lets at most one packet of a port below it
  // go while it waits, and only one that leaves the window within EG_PASS_BEATS.
  function automatic port_set_t strict_waits(port_set_t held, port_set_t pending, port_set_t pass1,
                                             port_set_t pass2);
    logic fits_first;
    port_set_t waiters;
    fits_first = (held & pass1) != '0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      waiters[s] = pending[s] && (pass1[s] || (pass2[s] && !fits_first)) && !held[s];
    end
    return waiters;
  endfunction

  function automatic port_set_t strict_blocks(port_set_t waiters, port_set_t strict,
                                              port_set_t passed, port_set_t fit);
    port_set_t blocks;
    for (int p = 0; p < NUM_PORTS; p++) begin
      blocks[p] = 1'b0;
      for (int s = 0; s < NUM_PORTS; s++) begin
        if (waiters[s] && p != s && (!strict[p] || p > s) && (passed[s] || !fit[p])) begin
          blocks[p] = 1'b1;
        end
      end
    end
    return blocks;
  endfunction

  // The search runs on the ports as they stand should the dequeue have room and no commit come.
  // Without either no port is ready and the search does nothing, so both only gate its result,
  // which keeps these late inputs off the search.
  always_comb begin
    launch_open = deq_room && !i_commit;
    strict_waiting = strict_waits(ready_held, strict_pending, port_pass1, port_pass2);
    open_waiting = strict_waits(open_held, open_pending, port_pass1, port_pass2);
    strict_held = strict_blocks(open_waiting, port_strict, strict_passed_r, pass_fit);
    open_ready = open_held & ~strict_held;
    ready = launch_open ? open_ready : '0;
    ready_pass = ready & (port_pass1 | port_pass2);
  end

  sht_sched_port u_port (
      .i_ready  (open_ready),
      .i_blocked(blocked),
      .i_brief  (brief),
      .i_pass1  (port_pass1),
      .i_pass2  (port_pass2),
      .i_strict (port_strict),
      .i_deficit(port_def_r),
      .i_quantum(port_quantum),
      .i_size   (pick_bytes),
      .i_pointer(port_pointer_r),
      .o_any    (),
      .o_launch (open_launch),
      .o_port   (search_port),
      .o_changed(open_changed),
      .o_deficit(search_deficit),
      .o_touched(open_touched),
      .o_pointer(search_pointer)
  );

  assign search_launch  = launch_open && open_launch;
  assign search_changed = launch_open && open_changed;
  assign search_touched = launch_open ? open_touched : '0;

  // A packet caught from the queue manager's event is launched in the event's cycle when the search
  // leaves the cycle idle and its port would be picked there: a strict port, or a weighted port
  // whose deficit covers the packet. Otherwise it becomes the port's held selection. Only the
  // compares of the event's bytes and queue and one select then lie between the event and the port
  // deficits.
  //
  // The search idles with other ports eligible when the round waits for a blocked port, often the
  // caught one. The catch then takes the slot as an available port that covers, like any that fills
  // a blocked port's place, and moves the pointer only when no weighted port is ahead of it. Were
  // it held a cycle instead, a lone queue of a port would wait a fourth cycle for every relaunch
  // while other ports are busy.
  always_comb begin
    apart_event = !(launch_valid_r && launch_qid_r == evt_deq.qid)
        && !(history_valid_r && history_qid_r == evt_deq.qid);
    search_idle = !search_launch && !search_changed;
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic ahead;
      logic above;
      catch_round[p] = 1'b1;
      above = 1'b0;
      for (int b = 0; b < NUM_PORTS; b++) begin
        if (port_pointer_r <= port_t'(p)) begin
          ahead = port_t'(b) >= port_pointer_r && b < p;
        end else begin
          ahead = port_t'(b) >= port_pointer_r || b < p;
        end
        if ((blocked[b] || ready_pass[b]) && !port_strict[b] && ahead && b != p) begin
          catch_round[p] = 1'b0;
        end
        if (strict_pending[b] && b != p && (!port_strict[p] || p > b)) begin
          above = 1'b1;
        end
      end
      catch_ok[p] = caught[p] && search_idle && !above && apart_event && deq_room && window_room
          && (port_pass1[p] || (ready & port_pass1) == '0)
          && !waits[p] && !i_commit && (port_pass1[p] || port_pass2[p])
          && !credit_r[p][CREDIT_S_W-1]
          && (CREDIT_S_W + 7)'(i_evt_deq.head_bytes) <= (CREDIT_S_W + 7)'({credit_r[p], 7'd0})
          && (port_strict[p] || port_def_r[p] >= DEFICIT_W'(i_evt_deq.head_bytes));
    end
    catch_launch = catch_ok != '0;
    catch_port   = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (caught[p]) begin
        catch_port = catch_port | port_t'(p);
      end
    end
    launch = search_launch || catch_launch;
    launch_port = search_launch ? search_port : catch_port;
    port_pointer_nxt = port_pointer_r;
    if (search_changed) begin
      port_pointer_nxt = search_pointer;
    end else if ((catch_ok & catch_round & ~port_strict) != '0) begin
      port_pointer_nxt = catch_port;
    end
  end

  // room and pass allowance of the next cycle
  always_comb begin
    room_nxt = base_room;
    pass_slack_nxt = base_slack;
    if (launch) begin
      room_nxt = 1'b0;
      pass_slack_nxt = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (launch_grant[p]) begin
          room_nxt = room_nxt | room_if[p];
          pass_slack_nxt = pass_slack_nxt | pass_if[p];
        end
      end
    end
  end

  // strict ports passed by a lower port since their last launch
  always_comb begin
    launch_strict = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (launch_port == port_t'(p)) begin
        launch_strict = port_strict[p];
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      strict_passed_nxt[p] = strict_passed_r[p];
      if (launch && strict_waiting[p] && launch_port != port_t'(p)
          && (!launch_strict || launch_port > port_t'(p))) begin
        strict_passed_nxt[p] = 1'b1;
      end
      if ((launch && launch_port == port_t'(p)) || !strict_pending[p]) begin
        strict_passed_nxt[p] = 1'b0;
      end
    end
  end

  // The launch register goes out unconditionally in the cycle after the grant. The dequeue's
  // ready flag already leaves room for a launch in flight, and a class paused in the grant cycle
  // was excluded there, which keeps the pause bound.
  assign launch_fire = launch_valid_r;

  // launched packet, one-hot over the ports
  always_comb begin
    launch_qid = '0;
    launch_class = '0;
    launch_bytes = '0;
    launch_beats = '0;
    launch_class_shaped = 1'b0;
    launch_port_shaped = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      launch_grant[p] = launch && launch_port == port_t'(p);
      for (int c = 0; c < NUM_PRIOS; c++) begin
        launch_spend[p*NUM_PRIOS+c] = launch_grant[p] && current_class[p] == prio_t'(c)
            && !i_eclass_cfg[p*NUM_PRIOS+c].strict;
      end
      if (launch_port == port_t'(p)) begin
        launch_qid = launch_qid | current_qid[p];
        launch_class = launch_class | eclass_t'({port_t'(p), current_class[p]});
        launch_bytes = launch_bytes | current_bytes[p];
        launch_beats = launch_beats | current_beats[p];
        launch_class_shaped = launch_class_shaped
            | i_eclass_cfg[{port_t'(p), current_class[p]}].shaper_en;
        launch_port_shaped = launch_port_shaped | port_shaper_r[p];
      end
    end
  end

  // port deficits, charged by the selection itself; a port with nothing left loses its deficit
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_empty[p] = !hold_valid[p] && !look_valid[p] && !caught[p]
          && class_live[p*NUM_PRIOS+:NUM_PRIOS] == '0;
      port_def_nxt[p] = search_touched[p] ? search_deficit[p] : port_def_r[p];
      if (catch_ok[p] && !port_strict[p]) begin
        port_def_nxt[p] = port_def_r[p] - DEFICIT_W'(i_evt_deq.head_bytes);
      end
      if (port_empty[p]) begin
        port_def_nxt[p] = '0;
      end
    end
  end

  // Credits, charged one cycle after the grant from the launch registers. Returns arrive through
  // a register. The counters reset to zero and take PORT_CREDIT_INIT in the first cycle after
  // reset as a commit would, which keeps the reset off the adder. What the first cycle after a
  // reset or a commit adds is registered whole, so no select stands ahead of the adder.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      credit_t spend;
      spend = '0;
      if (launch_fire && launch_port_r == port_t'(p)) begin
        spend = credit_t'(launch_beats_r);
      end
      credit_nxt[p] = credit_r[p] - spend + credit_load_value_r[p] + credit_t'(credit_return_r[p]);

      // the difference for a commit is formed against the value the counter will have taken in
      credit_init_nxt[p] = credit_init_r[p];
      if (commit_d1_r || credit_load_r) begin
        credit_init_nxt[p] = i_port_cfg[p].credit_init;
      end
    end
  end

  // Port modes on the launch path, one cycle behind the ports. The configuration changes only in
  // the cycle of i_commit, in which no port is searched, launched or charged, so these copies are
  // current whenever they count. a_config_at_commit checks it.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_shaper_r[p]  <= i_port_cfg[p].shaper_en;
      port_strict_r[p]  <= i_port_cfg[p].strict;
      port_quantum_r[p] <= quantum_bytes(i_port_cfg[p].quantum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_pointer_r <= '0;
      window_r <= '0;
      room_r <= 1'b1;
      pass_slack_r <= pass_t'(EG_PASS_BEATS);
      for (int p = 0; p < NUM_PORTS; p++) begin
        wait_count_r[p] <= '0;
      end
      out_valid_r <= 1'b0;
      copy_valid_r <= '0;
      strict_passed_r <= '0;
      launch_valid_r <= 1'b0;
      launch_spend_r <= '0;
      history_valid_r <= 1'b0;
      commit_d1_r <= 1'b0;
      credit_load_r <= 1'b1;
      credit_return_r <= '0;
      spent_r <= '0;
      evt_enq_valid_r <= 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_def_r[p] <= '0;
        credit_r[p] <= '0;
        credit_init_r[p] <= '0;
      end
    end else begin
      port_pointer_r <= port_pointer_nxt;
      window_r <= window_nxt;
      room_r <= room_nxt;
      pass_slack_r <= pass_slack_nxt;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!waiting[p]) begin
          wait_count_r[p] <= '0;
        end else if (wait_count_r[p] != WAIT_LIMIT) begin
          wait_count_r[p] <= wait_count_r[p] + 1'b1;
        end
      end
      out_valid_r <= launch;
      copy_valid_r <= {LAUNCH_COPIES{launch}};
      strict_passed_r <= strict_passed_nxt;
      launch_valid_r <= launch;
      launch_spend_r <= launch_spend;
      history_valid_r <= launch_fire;
      commit_d1_r <= i_commit;
      credit_load_r <= 1'b0;
      credit_return_r <= i_credit_return;
      spent_r <= spent;
      evt_enq_valid_r <= i_evt_enq_valid;
      port_def_r <= port_def_nxt;
      for (int p = 0; p < NUM_PORTS; p++) begin
        credit_r[p] <= credit_nxt[p];
        credit_init_r[p] <= credit_init_nxt[p];
      end
    end
  end

  // datapath registers
  always_ff @(posedge i_clk) begin
    if (launch) begin
      out_qid_r <= launch_qid;
      out_port_r <= launch_port;
      launch_qid_r <= launch_qid;
      launch_port_r <= launch_port;
      launch_class_r <= launch_class;
      launch_bytes_r <= launch_bytes;
      launch_beats_r <= launch_beats;
      launch_class_shaped_r <= launch_class_shaped;
      launch_port_shaped_r <= launch_port_shaped;
    end
    history_qid_r <= launch_qid_r;
    copy_qid_r    <= {LAUNCH_COPIES{launch_qid}};
    evt_enq_r     <= evt_enq;
  end

  // the difference for a commit, or the whole PORT_CREDIT_INIT after a reset
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!i_rst_n) begin
        credit_load_value_r[p] <= credit_t'(i_port_cfg[p].credit_init);
      end else if (i_commit) begin
        credit_load_value_r[p] <= credit_t'(i_port_cfg[p].credit_init)
            - credit_t'(credit_init_nxt[p]);
      end else begin
        credit_load_value_r[p] <= '0;
      end
    end
  end

  assign o_launch_valid = out_valid_r;
  assign o_launch_qid = out_qid_r;
  assign o_launch_port = out_port_r;
  assign o_launch_copy_valid = copy_valid_r;
  assign o_launch_copy_qid = copy_qid_r;

`ifndef SYNTHESIS
  logic started_r;

  always_ff @(posedge i_clk) begin
    started_r <= i_rst_n;
  end

  initial begin
    a_queue_count :
    assert (QUEUE_COUNT == 2 ** QUEUE_W && QUEUE_COUNT >= 64 && QUEUE_COUNT <= NUM_QUEUES)
    else $fatal(1, "sht_sched: QUEUE_COUNT is a power of two from 64 to NUM_QUEUES");
  end

  port_set_t lowered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lowered_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (commit_d1_r && i_port_cfg[p].credit_init < credit_init_r[p]) begin
          lowered_r[p] <= 1'b1;
        end else if (credit_r[p] >= 0) begin
          lowered_r[p] <= 1'b0;
        end
      end
    end
  end

  a_launch_spend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      launch_spend_r
  ) && (launch_spend_r == '0 ||
        launch_valid_r && launch_spend_r == NUM_ECLASS'(1) << launch_class_r))
  else $error("sht_sched: charged class differs from the launched class %0d", launch_class_r);

  a_launch_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (launch_grant & waits) == '0)
  else $error("sht_sched: port %0d launched too soon after its last launch", launch_port);

  a_relaunch_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch |-> !(launch_valid_r && launch_qid_r == current_qid[launch_port])
      && !(history_valid_r && history_qid_r == current_qid[launch_port]))
  else $error("sht_sched: queue %0d launched within the relaunch gap", current_qid[launch_port]);

  a_launch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> deq_room)
  else $error("sht_sched: launch while the dequeue has no room");

  a_launch_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch |-> window_used < window_t'(EG_WINDOW_BEATS))
  else $error("sht_sched: launch with %0d beats in the egress window", window_used);

  a_room_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      room_r == (window_used < window_t'(EG_WINDOW_BEATS))
      && 32'(pass_slack_r) == ((window_used < window_t'(EG_PASS_BEATS)) ?
      32'(EG_PASS_BEATS) - 32'(window_used) : 0))
  else $error("sht_sched: registered window room differs from the count %0d", window_used);

  a_window_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      window_used < window_t'(EG_WINDOW_BEATS + MAX_PKT_BEATS) && !(i_beat_sent && window_used == '0))
  else $error("sht_sched: egress window count %0d out of range", window_used);

  a_launch_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copy_valid_r == {LAUNCH_COPIES{out_valid_r}}
      && (!out_valid_r || copy_qid_r == {LAUNCH_COPIES{out_qid_r}}))
  else $error("sht_sched: launch copies differ from the launch register");

  a_launch_from_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch |-> hold_valid[launch_port] || caught[launch_port])
  else $error("sht_sched: launch on port %0d without a selection", launch_port);

  a_catch_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      catch_ok
  ) && !(catch_launch && search_launch))
  else $error("sht_sched: catch launch beside another launch");

  a_launch_port_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch && !port_strict[launch_port] |-> port_def_nxt[launch_port] < port_def_r[launch_port]
      + DEFICIT_W'(2 * (1 << QUANTUM_W)))
  else $error("sht_sched: port %0d launched beyond its deficit", launch_port);

  // a port below a waiting strict port goes at most once per wait, within the pass window
  a_strict_port_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> !strict_held[launch_port])
  else $error("sht_sched: port %0d launched below a waiting strict port", launch_port);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    qbytes_t quantum_now;
    logic modes_kept;
    assign quantum_now = quantum_bytes(i_port_cfg[p].quantum);
    assign modes_kept = i_port_cfg[p].shaper_en == port_shaper_r[p]
        && i_port_cfg[p].strict == port_strict_r[p] && quantum_now == port_quantum_r[p];

    a_config_at_commit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r && !i_commit |-> modes_kept)
    else $error("sht_sched: port %0d mode changed outside a commit", p);

    a_launch_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        launch_grant[p] |-> credit_r[p] >= credit_t'(current_beats[p]))
    else $error("sht_sched: launch over credits on port %0d", p);

    a_credit_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r[p] >= 0 || lowered_r[p])
    else $error("sht_sched: credits of port %0d below zero", p);

    // the round has reached a briefly blocked port whose packet is caught, so the slot is not idle
    a_catch_at_pointer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        caught[p] && brief[p] && port_pointer_r == port_t'(p) && !port_strict[p] && port_pass1[p]
        && strict_pending == '0 && apart_event && deq_room && window_room && !waits[p] && !i_commit
        && !credit_r[p][CREDIT_S_W-1]
        && (CREDIT_S_W + 7)'(i_evt_deq.head_bytes) <= (CREDIT_S_W + 7)'({credit_r[p], 7'd0})
        && port_def_r[p] >= DEFICIT_W'(i_evt_deq.head_bytes) |-> launch)
    else $error("sht_sched: caught packet of port %0d left with the round waiting for it", p);

    a_strict_pass_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        strict_passed_r[p] && strict_waiting[p] && launch |-> launch_port == port_t'(p)
        || (launch_strict && launch_port <= port_t'(p)))
    else $error("sht_sched: strict port %0d passed twice in one wait", p);
  end
`endif


endmodule
