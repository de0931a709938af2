module sht_sched
  import sht_pkg::*;
  import sht_sched_pkg::*;
#(
    parameter int unsigned LAUNCH_COPIES = 5
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  eclass_cfg_t                                    i_eclass_cfg       [NUM_ECLASS],
    input  port_cfg_t                                      i_port_cfg         [ NUM_PORTS],
    input  logic        [    NUM_PORTS-1:0][NUM_PRIOS-1:0] i_lossless,
    input  logic                                           i_commit,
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
    input  logic        [    NUM_PORTS-1:0]                i_deq_ready,
    input  logic        [    NUM_PORTS-1:0]                i_credit_return,
    input  logic        [   NUM_ECLASS-1:0]                i_pause
);

  localparam int unsigned CREDIT_S_W = CREDIT_W + 2;

  typedef logic signed [CREDIT_S_W-1:0] credit_t;
  typedef logic [NUM_PORTS-1:0] port_set_t;
  typedef logic [NUM_ECLASS-1:0] class_set_t;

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
  class_set_t paused_r;
  class_set_t held_r;
  class_set_t held_nxt;
  class_set_t class_cir_ok;
  class_set_t class_pir_ok;
  class_set_t class_pass1;
  class_set_t class_pass2;
  class_set_t class_ready;
  class_set_t class_cover;
  class_set_t catch_class_set;
  class_set_t class_stop;
  deficit_t class_def_r[NUM_ECLASS];
  deficit_t class_reach_r[NUM_ECLASS];
  deficit_t class_def_nxt[NUM_ECLASS];
  deficit_t class_spend[NUM_ECLASS];
  prio_t class_pointer_r[NUM_PORTS];
  prio_t class_pointer_nxt[NUM_PORTS];
  port_set_t select_need;
  port_set_t select_valid;
  prio_t select_index[NUM_PORTS];
  port_set_t select_changed;
  prio_t select_pointer[NUM_PORTS];
  deficit_t select_deficit[NUM_PORTS][NUM_PRIOS];
  port_set_t caught;
  port_set_t catch_guess;
  class_set_t catch_maybe;
  prio_t caught_index[NUM_PORTS];

  // held selection and look-ahead per port
  port_set_t hold_valid_r;
  port_set_t hold_valid_nxt;
  prio_t hold_class_r[NUM_PORTS];
  prio_t hold_class_nxt[NUM_PORTS];
  qid_t hold_qid_r[NUM_PORTS];
  qid_t hold_qid_nxt[NUM_PORTS];
  pkt_bytes_t hold_bytes_r[NUM_PORTS];
  pkt_bytes_t hold_bytes_nxt[NUM_PORTS];
  port_set_t look_valid_r;
  port_set_t look_valid_nxt;
  prio_t look_class_r[NUM_PORTS];
  prio_t look_class_nxt[NUM_PORTS];
  qid_t look_qid_r[NUM_PORTS];
  qid_t look_qid_nxt[NUM_PORTS];
  pkt_bytes_t look_bytes_r[NUM_PORTS];
  pkt_bytes_t look_bytes_nxt[NUM_PORTS];
  port_set_t drop;

  // port level
  port_set_t port_cir_ok;
  port_set_t port_pir_ok;
  prio_t current_class[NUM_PORTS];
  qid_t current_qid[NUM_PORTS];
  pkt_bytes_t current_bytes[NUM_PORTS];
  pkt_beats_t current_beats[NUM_PORTS];
  port_set_t ready_held;
  port_set_t ready_event;
  port_set_t port_pass1;
  port_set_t port_pass2;
  port_set_t port_touched;
  port_set_t port_strict;
  port_set_t strict_pending;
  port_set_t in_progress;
  logic apart_event;
  logic case_launch[2];
  port_t case_port[2];
  logic case_changed[2];
  deficit_t case_deficit[2][NUM_PORTS];
  port_set_t case_touched[2];
  port_t case_pointer[2];
  // strict hold seen by assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  port_set_t case_hold[2];
  /* verilator lint_on UNUSEDSIGNAL */
  port_set_t case_ready[2];
  port_set_t case_waiting[2];
  logic deq_room;
  port_set_t strict_passed_r;
  port_set_t strict_passed_nxt;
  logic launch_strict;
  deficit_t port_def_r[NUM_PORTS];
  deficit_t port_def_nxt[NUM_PORTS];
  qbytes_t port_quantum[NUM_PORTS];
  port_t port_pointer_r;
  logic launch;
  port_t launch_port;
  logic port_changed;
  port_t port_pointer_nxt;
  deficit_t port_deficit[NUM_PORTS];
  port_set_t launch_grant;
  pkt_bytes_t pick_bytes[NUM_PORTS];
  qid_t launch_qid;
  eclass_t launch_class;
  pkt_bytes_t launch_bytes;
  pkt_beats_t launch_beats;
  logic launch_class_weighted;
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
  logic launch_class_weighted_r;
  logic launch_fire;
  logic history_valid_r;
  qid_t history_qid_r;
  port_set_t spent;

  // credits
  credit_t credit_r[NUM_PORTS];
  credit_t credit_nxt[NUM_PORTS];
  logic [CREDIT_W-1:0] credit_init_r[NUM_PORTS];
  logic commit_d1_r;

  sht_sched_queue u_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_eclass_cfg   (i_eclass_cfg),
      .i_commit       (i_commit),
      .i_evt_enq_valid(i_evt_enq_valid),
      .i_evt_enq      (i_evt_enq),
      .i_evt_deq_valid(i_evt_deq_valid),
      .i_evt_deq      (i_evt_deq),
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

  // shapers
  for (genvar e = 0; e < NUM_ECLASS; e++) begin : g_class_shaper
    sht_shaper u_shaper (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_enable      (i_eclass_cfg[e].shaper_en),
        .i_cir         (i_eclass_cfg[e].cir),
        .i_pir         (i_eclass_cfg[e].pir),
        .i_cbs         (i_eclass_cfg[e].cbs),
        .i_pbs         (i_eclass_cfg[e].pbs),
        .i_charge_valid(launch_fire && launch_class_r == eclass_t'(e)),
        .i_charge_bytes(launch_bytes_r),
        .o_cir_ok      (class_cir_ok[e]),
        .o_pir_ok      (class_pir_ok[e])
    );
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_shaper
    sht_shaper u_shaper (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_enable      (i_port_cfg[p].shaper_en),
        .i_cir         (i_port_cfg[p].cir),
        .i_pir         (i_port_cfg[p].pir),
        .i_cbs         (i_port_cfg[p].cbs),
        .i_pbs         (i_port_cfg[p].pbs),
        .i_charge_valid(launch_fire && launch_port_r == port_t'(p)),
        .i_charge_bytes(launch_bytes_r),
        .o_cir_ok      (port_cir_ok[p]),
        .o_pir_ok      (port_pir_ok[p])
    );
  end

  // class eligibility
  always_comb begin
    for (int e = 0; e < NUM_ECLASS; e++) begin
      class_pass1[e] = !i_eclass_cfg[e].shaper_en || (class_cir_ok[e] && class_pir_ok[e]);
      class_pass2[e] = i_eclass_cfg[e].shaper_en && class_pir_ok[e] && !class_cir_ok[e];
      class_ready[e] = cand_valid[e] && !held_r[e] && !paused_r[e];
    end
  end

  // a held selection goes when its class is paused or out of peak rate
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      eclass_t held_class;
      held_class = eclass_t'({port_t'(p), hold_class_r[p]});
      drop[p] = hold_valid_r[p] && (paused_r[held_class]
          || (i_eclass_cfg[held_class].shaper_en && !class_pir_ok[held_class]));
      select_need[p] = !(hold_valid_r[p] && look_valid_r[p]) && !drop[p] && !i_commit;
    end
  end

  // class selection per port, first pass ahead of the second
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_class_select
    logic [NUM_PRIOS-1:0] first;
    logic [NUM_PRIOS-1:0] second;
    logic [NUM_PRIOS-1:0] eligible;
    logic [NUM_PRIOS-1:0] blocked;
    logic [NUM_PRIOS-1:0] waiting;
    logic [NUM_PRIOS-1:0] pass1;
    logic [NUM_PRIOS-1:0] pass2;
    logic [NUM_PRIOS-1:0] strict;
    logic [NUM_PRIOS-1:0] strict_first;
    logic [NUM_PRIOS-1:0] above;
    logic [NUM_PRIOS-1:0] stop;
    deficit_t deficit[NUM_PRIOS];
    qbytes_t quantum[NUM_PRIOS];
    pkt_bytes_t size[NUM_PRIOS];

    always_comb begin
      for (int c = 0; c < NUM_PRIOS; c++) begin
        first[c]   = class_ready[p*NUM_PRIOS+c] && class_pass1[p*NUM_PRIOS+c];
        second[c]  = class_ready[p*NUM_PRIOS+c] && class_pass2[p*NUM_PRIOS+c];
        strict[c]  = i_eclass_cfg[p*NUM_PRIOS+c].strict;
        deficit[c] = class_def_r[p*NUM_PRIOS+c];
        quantum[c] = quantum_bytes(i_eclass_cfg[p*NUM_PRIOS+c].quantum);
      end
      // The held class stays in the round with its next packet still unknown. It is counted as at
      // least 64 bytes beyond the held one, so it is passed over only when that packet cannot fit.
      // Classes between a launch and their next candidate stay in the round the same way. In the
      // cycle after its launch a class is not charged yet, so its packet is counted in its size.
      // Such classes also hold their port in their pass.
      for (int c = 0; c < NUM_PRIOS; c++) begin
        waiting[c] = class_live[p*NUM_PRIOS+c] && !class_ready[p*NUM_PRIOS+c]
            && !paused_r[p*NUM_PRIOS+c];
        size[c] = waiting[c] ? pkt_bytes_t'(MIN_PKT_BYTES) : cand_bytes[p*NUM_PRIOS+c];
        if (waiting[c] && launch_valid_r && launch_class_r == eclass_t'(p * NUM_PRIOS + c)) begin
          size[c] = launch_bytes_r + pkt_bytes_t'(MIN_PKT_BYTES);
        end
        if (hold_valid_r[p] && hold_class_r[p] == prio_t'(c)) begin
          size[c] = hold_bytes_r[p] + pkt_bytes_t'(MIN_PKT_BYTES);
        end
        pass1[c] = class_pass1[p*NUM_PRIOS+c];
        pass2[c] = class_pass2[p*NUM_PRIOS+c];
      end
      if ((first | (waiting & pass1)) != '0) begin
        eligible = first;
        blocked  = waiting & pass1;
      end else begin
        eligible = second;
        blocked  = waiting & pass2;
      end

      // A strict class that is held or waits for its next candidate still comes first, so the
      // port selects nothing below it rather than filling the look-ahead with a lower class.
      strict_first = '0;
      for (int c = NUM_PRIOS - 1; c >= 0; c--) begin
        if (blocked[c] && strict[c]) begin
          strict_first = '0;
          strict_first[c] = 1'b1;
        end
      end
      above = strict_first - NUM_PRIOS'(1);
      stop  = '0;
      if (strict_first != '0) begin
        eligible = eligible & strict & above;
        blocked  = '0;
        stop     = ~(strict & (above | strict_first));
      end
      if (!select_need[p]) begin
        eligible = '0;
        blocked  = '0;
      end
    end

    assign class_stop[p*NUM_PRIOS+:NUM_PRIOS] = stop;

    sht_sched_pick #(
        .CHILDREN(NUM_PRIOS)
    ) u_pick (
        .i_eligible(eligible),
        .i_blocked (blocked),
        .i_strict  (strict),
        .i_charge  (1'b0),
        .i_may_wait(1'b1),
        .i_deficit (deficit),
        .i_quantum (quantum),
        .i_size    (size),
        .i_alt_size('0),
        .i_use_alt ('0),
        .i_pointer (class_pointer_r[p]),
        .o_select  (select_valid[p]),
        .o_index   (select_index[p]),
        .o_changed (select_changed[p]),
        .o_deficit (select_deficit[p]),
        .o_touched (),
        .o_pointer (select_pointer[p])
    );
  end

  // A class whose launched queue comes back with a packet is selected from the event itself when
  // its port has nothing else to send, so a lone queue keeps one launch every RELAUNCH_GAP cycles.
  always_comb begin
    for (int e = 0; e < NUM_ECLASS; e++) begin
      class_cover[e] = class_reach_r[e] >= DEFICIT_W'(i_evt_deq.head_bytes);
      catch_maybe[e] = catch_ready[e] && catch_hit[e] && !paused_r[e]
          && (class_pass1[e] || class_pass2[e]) && !class_stop[e];
      catch_class_set[e] = catch_maybe[e] && class_cover[e]
          && cache_deficit[e] >= DEFICIT_W'(i_evt_deq.head_bytes);
    end
    catch_valid = 1'b0;
    catch_class = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic port_quiet;
      port_quiet = !hold_valid_r[p] && !look_valid_r[p] && !i_commit
          && (class_ready[p*NUM_PRIOS+:NUM_PRIOS] & ~class_stop[p*NUM_PRIOS+:NUM_PRIOS]) == '0;
      caught[p] = port_quiet && (catch_class_set[p*NUM_PRIOS+:NUM_PRIOS] != '0);
      catch_guess[p] = port_quiet && (catch_maybe[p*NUM_PRIOS+:NUM_PRIOS] != '0);
      caught_index[p] = '0;
      for (int c = 0; c < NUM_PRIOS; c++) begin
        if (catch_class_set[p*NUM_PRIOS+c]) begin
          caught_index[p] = caught_index[p] | prio_t'(c);
        end
      end
      if (caught[p]) begin
        catch_valid = 1'b1;
        catch_class = eclass_t'({port_t'(p), caught_index[p]});
      end
    end
  end

  // The dequeue holds a port's ready low while the port has a packet reserved or walking, and
  // every ready low while it has no room. The launch leaving the register is not shown there yet.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      spent[p] = launch_valid_r && launch_port_r == port_t'(p);
    end
    deq_room = i_deq_ready != '0;
    in_progress = spent;
    if (deq_room) begin
      in_progress = in_progress | ~i_deq_ready;
    end
  end

  // port eligibility: the held selection, or a class caught in this cycle
  always_comb begin
    apart_event = !(launch_valid_r && launch_qid_r == i_evt_deq.qid)
        && !(history_valid_r && history_qid_r == i_evt_deq.qid);
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic fits_held;
      logic fits_event;
      logic apart_held;
      logic common;
      current_class[p] = hold_valid_r[p] ? hold_class_r[p] : caught_index[p];
      current_qid[p] = hold_valid_r[p] ? hold_qid_r[p] : i_evt_deq.qid;
      current_bytes[p] = hold_valid_r[p] ? hold_bytes_r[p] : i_evt_deq.head_bytes;
      current_beats[p] = beats_of(current_bytes[p]);

      // bytes against credits times 128 is the beat compare without the rounding adder
      fits_held = !credit_r[p][CREDIT_S_W-1]
          && (CREDIT_S_W + 7)'(hold_bytes_r[p]) <= (CREDIT_S_W + 7)'({credit_r[p], 7'd0});
      fits_event = !credit_r[p][CREDIT_S_W-1]
          && (CREDIT_S_W + 7)'(i_evt_deq.head_bytes) <= (CREDIT_S_W + 7)'({credit_r[p], 7'd0});
      apart_held = !(launch_valid_r && launch_qid_r == hold_qid_r[p])
          && !(history_valid_r && history_qid_r == hold_qid_r[p]);
      common = deq_room && !drop[p] && !i_commit;
      ready_held[p] = hold_valid_r[p] && fits_held && apart_held && common;
      ready_event[p] = fits_event && apart_event && common;
      port_pass1[p] = !i_port_cfg[p].shaper_en || (port_cir_ok[p] && port_pir_ok[p]);
      port_pass2[p] = i_port_cfg[p].shaper_en && port_pir_ok[p] && !port_cir_ok[p];
      port_strict[p] = i_port_cfg[p].strict;
      port_quantum[p] = quantum_bytes(i_port_cfg[p].quantum);

      // a port waiting for its next selection keeps its place like one that launched last cycle
      pick_bytes[p] = hold_valid_r[p] ? hold_bytes_r[p] : pkt_bytes_t'(MIN_PKT_BYTES);
      case_waiting[0][p] = !hold_valid_r[p] && class_live[p*NUM_PRIOS+:NUM_PRIOS] != '0;
      case_waiting[1][p] = case_waiting[0][p] && !catch_guess[p];
    end
    case_ready[0] = ready_held;
    case_ready[1] = ready_held | (catch_guess & ready_event);
  end

  // The port level is searched twice, once without a catch and once with the catch that the
  // event's queue would make, and the catch decision picks one. This keeps the byte compares of
  // the catch out of the path from the queue manager's event to the port deficits.
  for (genvar k = 0; k < 2; k++) begin : g_port_case
    sht_sched_port u_port (
        .i_ready         (case_ready[k]),
        .i_waiting       (case_waiting[k]),
        .i_spent         (spent),
        .i_pass1         (port_pass1),
        .i_pass2         (port_pass2),
        .i_strict        (port_strict),
        .i_strict_pending(strict_pending),
        .i_strict_passed (strict_passed_r),
        .i_in_progress   (in_progress),
        .i_deficit       (port_def_r),
        .i_quantum       (port_quantum),
        .i_size          (pick_bytes),
        .i_alt_size      (i_evt_deq.head_bytes),
        .i_use_alt       ((k == 1) ? catch_guess : '0),
        .i_pointer       (port_pointer_r),
        .o_launch        (case_launch[k]),
        .o_port          (case_port[k]),
        .o_changed       (case_changed[k]),
        .o_deficit       (case_deficit[k]),
        .o_touched       (case_touched[k]),
        .o_pointer       (case_pointer[k]),
        .o_hold          (case_hold[k])
    );
  end

  always_comb begin
    launch = case_launch[catch_valid];
    launch_port = case_port[catch_valid];
    port_changed = case_changed[catch_valid];
    port_deficit = case_deficit[catch_valid];
    port_touched = case_touched[catch_valid];
    port_pointer_nxt = case_pointer[catch_valid];
  end

  // strict ports with work that a lower port has passed since their last launch
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic work;
      logic covered;
      work = 1'b0;
      for (int c = 0; c < NUM_PRIOS; c++) begin
        if (class_live[p*NUM_PRIOS+c] && !paused_r[p*NUM_PRIOS+c]
            && (class_pass1[p*NUM_PRIOS+c] || class_pass2[p*NUM_PRIOS+c])) begin
          work = 1'b1;
        end
      end
      covered = !credit_r[p][CREDIT_S_W-1] && credit_r[p] != '0;
      if (hold_valid_r[p]) begin
        covered = !credit_r[p][CREDIT_S_W-1]
            && (CREDIT_S_W + 7)'(hold_bytes_r[p]) <= (CREDIT_S_W + 7)'({credit_r[p], 7'd0});
      end
      strict_pending[p] = i_port_cfg[p].strict && (hold_valid_r[p] || work) && covered && !i_commit;
    end
  end

  always_comb begin
    launch_strict = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (launch_port == port_t'(p)) begin
        launch_strict = port_strict[p];
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      strict_passed_nxt[p] = strict_passed_r[p];
      if (launch && launch_port != port_t'(p) && (!launch_strict || launch_port > port_t'(p))) begin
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
    launch_class_weighted = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      launch_grant[p] = launch && launch_port == port_t'(p);
      if (launch_port == port_t'(p)) begin
        launch_qid = launch_qid | current_qid[p];
        launch_class = launch_class | eclass_t'({port_t'(p), current_class[p]});
        launch_bytes = launch_bytes | current_bytes[p];
        launch_beats = launch_beats | current_beats[p];
        launch_class_weighted = launch_class_weighted
            | !i_eclass_cfg[{port_t'(p), current_class[p]}].strict;
      end
    end
  end

  // held selection and look-ahead: pop on launch, push a selection or an unlaunched catch
  always_comb begin
    hold_valid_nxt = hold_valid_r;
    hold_class_nxt = hold_class_r;
    hold_qid_nxt   = hold_qid_r;
    hold_bytes_nxt = hold_bytes_r;
    look_valid_nxt = look_valid_r;
    look_class_nxt = look_class_r;
    look_qid_nxt   = look_qid_r;
    look_bytes_nxt = look_bytes_r;
    held_nxt       = held_r;

    if (launch_fire) begin
      held_nxt[launch_class_r] = 1'b0;
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      logic push;
      prio_t push_class;
      qid_t push_qid;
      pkt_bytes_t push_bytes;

      if (launch_grant[p] && hold_valid_r[p]) begin
        hold_valid_nxt[p] = look_valid_r[p];
        hold_class_nxt[p] = look_class_r[p];
        hold_qid_nxt[p]   = look_qid_r[p];
        hold_bytes_nxt[p] = look_bytes_r[p];
        look_valid_nxt[p] = 1'b0;
      end

      push = 1'b0;
      push_class = select_index[p];
      push_qid = cand_qid[{port_t'(p), select_index[p]}];
      push_bytes = cand_bytes[{port_t'(p), select_index[p]}];
      if (select_valid[p]) begin
        push = 1'b1;
        held_nxt[{port_t'(p), select_index[p]}] = 1'b1;
      end
      if (caught[p]) begin
        held_nxt[{port_t'(p), caught_index[p]}] = 1'b1;
        push = !launch_grant[p];
        push_class = caught_index[p];
        push_qid = i_evt_deq.qid;
        push_bytes = i_evt_deq.head_bytes;
      end
      if (push) begin
        if (!hold_valid_nxt[p]) begin
          hold_valid_nxt[p] = 1'b1;
          hold_class_nxt[p] = push_class;
          hold_qid_nxt[p]   = push_qid;
          hold_bytes_nxt[p] = push_bytes;
        end else begin
          look_valid_nxt[p] = 1'b1;
          look_class_nxt[p] = push_class;
          look_qid_nxt[p]   = push_qid;
          look_bytes_nxt[p] = push_bytes;
        end
      end

      if (drop[p]) begin
        hold_valid_nxt[p] = 1'b0;
        look_valid_nxt[p] = 1'b0;
        held_nxt[{port_t'(p), hold_class_r[p]}] = 1'b0;
        if (look_valid_r[p]) begin
          held_nxt[{port_t'(p), look_class_r[p]}] = 1'b0;
        end
      end
    end

    if (i_commit) begin
      hold_valid_nxt = '0;
      look_valid_nxt = '0;
      held_nxt = '0;
    end
  end

  // class deficits and pointers
  always_comb begin
    eclass_t e;
    e = '0;
    class_def_nxt = class_def_r;
    class_pointer_nxt = class_pointer_r;
    for (int p = 0; p < NUM_PORTS; p++) begin
      e = eclass_t'({port_t'(p), caught_index[p]});
      if (select_changed[p]) begin
        for (int c = 0; c < NUM_PRIOS; c++) begin
          class_def_nxt[p*NUM_PRIOS+c] = select_deficit[p][c];
        end
        class_pointer_nxt[p] = select_pointer[p];
      end
      if (caught[p] && !i_eclass_cfg[e].strict) begin
        class_pointer_nxt[p] = caught_index[p];
        if (class_def_r[e] < DEFICIT_W'(i_evt_deq.head_bytes)) begin
          class_def_nxt[e] = class_def_r[e] + DEFICIT_W'(quantum_bytes(i_eclass_cfg[e].quantum));
        end
      end
    end
    for (int c = 0; c < NUM_ECLASS; c++) begin
      class_spend[c] = '0;
      if (launch_fire && launch_class_weighted_r && launch_class_r == eclass_t'(c)) begin
        class_spend[c] = DEFICIT_W'(launch_bytes_r);
      end
      class_def_nxt[c] = class_def_nxt[c] - class_spend[c];
      if (class_empty[c]) begin
        class_def_nxt[c] = '0;
      end
    end
  end

  // Largest packet each class can take within one more quantum, for the catch. It is formed from
  // registers and so misses the quanta added by a search in the same cycle. That only makes a
  // catch less likely for a cycle, and keeps the search out of this path.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ECLASS; e++) begin
      class_reach_r[e] <= class_def_r[e] - class_spend[e] + DEFICIT_W'(quantum_bytes(
          i_eclass_cfg[e].quantum
      ));
      if (i_eclass_cfg[e].strict) begin
        class_reach_r[e] <= '1;
      end
    end
  end

  // port deficits, charged by the selection itself; a port with nothing left loses its deficit
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_empty[p] = !hold_valid_r[p] && !look_valid_r[p] && !caught[p]
          && class_live[p*NUM_PRIOS+:NUM_PRIOS] == '0;
      port_def_nxt[p] = port_touched[p] ? port_deficit[p] : port_def_r[p];
      if (port_empty[p]) begin
        port_def_nxt[p] = '0;
      end
    end
  end

  // credits, charged one cycle after the grant from the launch registers
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      credit_nxt[p] = credit_r[p];
      if (launch_fire && launch_port_r == port_t'(p)) begin
        credit_nxt[p] = credit_nxt[p] - credit_t'(launch_beats_r);
      end
      if (i_credit_return[p]) begin
        credit_nxt[p] = credit_nxt[p] + credit_t'(1);
      end
      if (commit_d1_r) begin
        credit_nxt[p] = credit_nxt[p] + credit_t'(i_port_cfg[p].credit_init)
            - credit_t'(credit_init_r[p]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      paused_r <= '0;
      held_r <= '0;
      hold_valid_r <= '0;
      look_valid_r <= '0;
      port_pointer_r <= '0;
      out_valid_r <= 1'b0;
      copy_valid_r <= '0;
      strict_passed_r <= '0;
      launch_valid_r <= 1'b0;
      history_valid_r <= 1'b0;
      commit_d1_r <= 1'b0;
      for (int e = 0; e < NUM_ECLASS; e++) begin
        class_def_r[e] <= '0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        class_pointer_r[p] <= '0;
        port_def_r[p] <= '0;
        credit_r[p] <= credit_t'(i_port_cfg[p].credit_init);
        credit_init_r[p] <= i_port_cfg[p].credit_init;
      end
    end else begin
      paused_r <= i_pause & i_lossless;
      held_r <= held_nxt;
      hold_valid_r <= hold_valid_nxt;
      look_valid_r <= look_valid_nxt;
      if (port_changed) begin
        port_pointer_r <= port_pointer_nxt;
      end
      out_valid_r <= launch;
      copy_valid_r <= {LAUNCH_COPIES{launch}};
      strict_passed_r <= strict_passed_nxt;
      launch_valid_r <= launch;
      history_valid_r <= launch_fire;
      commit_d1_r <= i_commit;
      class_def_r <= class_def_nxt;
      class_pointer_r <= class_pointer_nxt;
      port_def_r <= port_def_nxt;
      for (int p = 0; p < NUM_PORTS; p++) begin
        credit_r[p] <= credit_nxt[p];
        if (commit_d1_r) begin
          credit_init_r[p] <= i_port_cfg[p].credit_init;
        end
      end
    end
  end

  // datapath registers
  always_ff @(posedge i_clk) begin
    hold_class_r <= hold_class_nxt;
    hold_qid_r   <= hold_qid_nxt;
    hold_bytes_r <= hold_bytes_nxt;
    look_class_r <= look_class_nxt;
    look_qid_r   <= look_qid_nxt;
    look_bytes_r <= look_bytes_nxt;
    if (launch) begin
      out_qid_r <= launch_qid;
      out_port_r <= launch_port;
      launch_qid_r <= launch_qid;
      launch_port_r <= launch_port;
      launch_class_r <= launch_class;
      launch_bytes_r <= launch_bytes;
      launch_beats_r <= launch_beats;
      launch_class_weighted_r <= launch_class_weighted;
    end
    history_qid_r <= launch_qid_r;
    copy_qid_r    <= {LAUNCH_COPIES{launch_qid}};
  end

  assign o_launch_valid = out_valid_r;
  assign o_launch_qid = out_qid_r;
  assign o_launch_port = out_port_r;
  assign o_launch_copy_valid = copy_valid_r;
  assign o_launch_copy_qid = copy_qid_r;

`ifndef SYNTHESIS
  port_set_t  strict_hold;
  port_set_t  lowered_r;
  class_set_t paused_prev_r;

  assign strict_hold = case_hold[catch_valid];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lowered_r <= '0;
      paused_prev_r <= '0;
    end else begin
      paused_prev_r <= paused_r;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (commit_d1_r && i_port_cfg[p].credit_init < credit_init_r[p]) begin
          lowered_r[p] <= 1'b1;
        end else if (credit_r[p] >= 0) begin
          lowered_r[p] <= 1'b0;
        end
      end
    end
  end

  // a lossless class paused in cycle t launches nothing from t + 2 on
  a_pause_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_fire && $past(
      i_rst_n, 2
  ) |-> !paused_prev_r[launch_class_r])
  else $error("sht_sched: launch of paused class %0d", launch_class_r);

  a_launch_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (launch_grant & spent) == '0)
  else $error("sht_sched: port %0d launched in two consecutive cycles", launch_port);

  a_relaunch_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch |-> !(launch_valid_r && launch_qid_r == current_qid[launch_port])
      && !(history_valid_r && history_qid_r == current_qid[launch_port]))
  else $error("sht_sched: queue %0d launched within the relaunch gap", current_qid[launch_port]);

  a_launch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> deq_room)
  else $error("sht_sched: launch while the dequeue has no room");

  a_launch_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copy_valid_r == {LAUNCH_COPIES{out_valid_r}}
      && (!out_valid_r || copy_qid_r == {LAUNCH_COPIES{out_qid_r}}))
  else $error("sht_sched: launch copies differ from the launch register");

  a_launch_from_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch |-> hold_valid_r[launch_port] || caught[launch_port])
  else $error("sht_sched: launch on port %0d without a selection", launch_port);

  a_one_catch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(caught))
  else $error("sht_sched: one event caught by two ports");

  a_catch_guess :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      catch_guess
  ) && (!catch_valid || caught == catch_guess))
  else $error("sht_sched: catch on ports %b, searched for ports %b", caught, catch_guess);

  a_catch_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (caught & select_valid) == '0)
  else $error("sht_sched: catch and selection on one port");

  a_catch_class_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      catch_valid && !i_eclass_cfg[catch_class].strict |-> class_def_r[catch_class]
      + DEFICIT_W'(quantum_bytes(
      i_eclass_cfg[catch_class].quantum
  )) >= DEFICIT_W'(i_evt_deq.head_bytes))
  else $error("sht_sched: class %0d caught without the deficit for its packet", catch_class);

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (select_valid & hold_valid_r & look_valid_r) == '0)
  else $error("sht_sched: selection with no free slot");

  a_launch_class_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch_fire && launch_class_weighted_r |-> class_def_r[launch_class_r] >= DEFICIT_W'(
      launch_bytes_r))
  else $error("sht_sched: class %0d launched beyond its deficit", launch_class_r);

  a_launch_port_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch && !port_strict[launch_port] |-> port_deficit[launch_port] < port_def_r[launch_port]
      + DEFICIT_W'(2 * (1 << QUANTUM_W)))
  else $error("sht_sched: port %0d launched beyond its deficit", launch_port);

  a_strict_port_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch && strict_hold != '0 |-> port_strict[launch_port] && (strict_hold >> launch_port) != '0)
  else $error("sht_sched: port %0d launched below a waiting strict port", launch_port);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    a_strict_class_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        select_valid[p] |-> !class_stop[p*NUM_PRIOS+int'(select_index[p])])
    else $error("sht_sched: port %0d selected a class below a waiting strict class", p);

    a_launch_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        launch_grant[p] |-> credit_r[p] >= credit_t'(current_beats[p]))
    else $error("sht_sched: launch over credits on port %0d", p);

    a_credit_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r[p] >= 0 || lowered_r[p])
    else $error("sht_sched: credits of port %0d below zero", p);

    a_look_needs_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) look_valid_r[p] |-> hold_valid_r[p])
    else $error("sht_sched: port %0d look-ahead without a selection", p);

    a_hold_is_candidate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hold_valid_r[p] |-> cand_valid[{port_t'(p), hold_class_r[p]}]
        && held_r[{port_t'(p), hold_class_r[p]}]
        && cand_qid[{port_t'(p), hold_class_r[p]}] == hold_qid_r[p]
        && cand_bytes[{port_t'(p), hold_class_r[p]}] == hold_bytes_r[p])
    else $error("sht_sched: port %0d holds a selection that is not its class's candidate", p);

    a_look_other_class :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        look_valid_r[p] |-> look_class_r[p] != hold_class_r[p])
    else $error("sht_sched: port %0d holds one class twice", p);
  end
`endif

endmodule
