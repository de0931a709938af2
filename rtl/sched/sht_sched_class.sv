module sht_sched_class
  import sht_pkg::*;
  import sht_sched_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  eclass_cfg_t                                 i_eclass_cfg     [NUM_ECLASS],
    input  logic        [ NUM_PORTS-1:0][NUM_PRIOS-1:0] i_lossless,
    input  logic        [NUM_ECLASS-1:0]                i_pause,
    input  logic                                        i_commit,
    input  qid_t                                        i_evt_qid,
    input  pkt_bytes_t                                  i_evt_bytes,
    input  logic        [NUM_ECLASS-1:0]                i_cand_valid,
    input  qid_t                                        i_cand_qid       [NUM_ECLASS],
    input  pkt_bytes_t                                  i_cand_bytes     [NUM_ECLASS],
    input  logic        [NUM_ECLASS-1:0]                i_catch_ready,
    input  logic        [NUM_ECLASS-1:0]                i_catch_hit,
    input  deficit_t                                    i_cache_deficit  [NUM_ECLASS],
    input  logic        [NUM_ECLASS-1:0]                i_live,
    input  logic        [NUM_ECLASS-1:0]                i_empty,
    input  logic        [ NUM_PORTS-1:0]                i_grant,
    input  logic                                        i_launch_valid,
    input  eclass_t                                     i_launch_class,
    input  pkt_bytes_t                                  i_launch_bytes,
    input  logic                                        i_launch_shaped,
    input  logic        [NUM_ECLASS-1:0]                i_launch_spend,
    input  credit_t                                     i_credit_next    [ NUM_PORTS],
    output logic                                        o_catch_valid,
    output eclass_t                                     o_catch_class,
    output logic        [ NUM_PORTS-1:0]                o_caught,
    output prio_t                                       o_caught_index   [ NUM_PORTS],
    output logic        [ NUM_PORTS-1:0]                o_hold_valid,
    output logic        [ NUM_PORTS-1:0]                o_hold_fit,
    output prio_t                                       o_hold_class     [ NUM_PORTS],
    output qid_t                                        o_hold_qid       [ NUM_PORTS],
    output pkt_bytes_t                                  o_hold_bytes     [ NUM_PORTS],
    output logic        [ NUM_PORTS-1:0]                o_look_valid,
    output logic        [ NUM_PORTS-1:0]                o_drop,
    output logic        [ NUM_PORTS-1:0]                o_work
);

  typedef logic [NUM_PORTS-1:0] port_set_t;
  typedef logic [NUM_ECLASS-1:0] class_set_t;

  class_set_t paused_r;
  class_set_t shaper_r;
  class_set_t strict_r;
  qbytes_t quantum_r[NUM_ECLASS];
  class_set_t held_r;
  class_set_t held_nxt;
  class_set_t class_cir_ok;
  class_set_t class_pir_ok;
  class_set_t class_pass1;
  class_set_t class_pass2;
  class_set_t class_ready;
  class_set_t class_cover;
  class_set_t catch_class_set;
  class_set_t catch_maybe;
  class_set_t class_stop;
  deficit_t class_def_r[NUM_ECLASS];
  deficit_t class_reach_r[NUM_ECLASS];
  deficit_t class_def_nxt[NUM_ECLASS];
  deficit_t class_spend[NUM_ECLASS];
  deficit_t class_kept[NUM_ECLASS];
  deficit_t class_grown[NUM_ECLASS];
  class_set_t class_short;
  prio_t class_pointer_r[NUM_PORTS];
  prio_t class_pointer_nxt[NUM_PORTS];
  port_set_t select_need;
  port_set_t select_valid;
  prio_t select_index[NUM_PORTS];
  port_set_t select_changed;
  prio_t select_pointer[NUM_PORTS];
  deficit_t select_deficit[NUM_PORTS][NUM_PRIOS];
  port_set_t caught;
  prio_t caught_index[NUM_PORTS];
  logic catch_valid;
  eclass_t catch_class;
  port_set_t drop;

  // held selection and look-ahead per port
  port_set_t hold_valid_r;
  port_set_t hold_valid_nxt;
  port_set_t hold_fit_r;
  port_set_t hold_fit_nxt;
  logic [NUM_PRIOS-1:0] hold_onehot_r[NUM_PORTS];
  logic [NUM_PRIOS-1:0] hold_onehot_nxt[NUM_PORTS];
  logic [NUM_PRIOS-1:0] look_onehot_r[NUM_PORTS];
  logic [NUM_PRIOS-1:0] look_onehot_nxt[NUM_PORTS];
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

  // class shapers
  for (genvar e = 0; e < NUM_ECLASS; e++) begin : g_class_shaper
    sht_shaper u_shaper (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_charge_enable(i_launch_shaped),
        .i_cir          (i_eclass_cfg[e].cir),
        .i_pir          (i_eclass_cfg[e].pir),
        .i_cbs          (i_eclass_cfg[e].cbs),
        .i_pbs          (i_eclass_cfg[e].pbs),
        .i_charge_valid (i_launch_valid && i_launch_class == eclass_t'(e)),
        .i_charge_bytes (i_launch_bytes),
        .o_cir_ok       (class_cir_ok[e]),
        .o_pir_ok       (class_pir_ok[e])
    );
  end

  // class eligibility
  always_comb begin
    for (int e = 0; e < NUM_ECLASS; e++) begin
      class_pass1[e] = !shaper_r[e] || (class_cir_ok[e] && class_pir_ok[e]);
      class_pass2[e] = shaper_r[e] && class_pir_ok[e] && !class_cir_ok[e];
      class_ready[e] = i_cand_valid[e] && !held_r[e] && !paused_r[e];
    end
  end

  // a held selection goes when its class is paused or out of peak rate
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [NUM_PRIOS-1:0] stopped;
      for (int c = 0; c < NUM_PRIOS; c++) begin
        stopped[c] = paused_r[p*NUM_PRIOS+c]
            || (shaper_r[p*NUM_PRIOS+c] && !class_pir_ok[p*NUM_PRIOS+c]);
      end
      drop[p] = hold_valid_r[p] && (hold_onehot_r[p] & stopped) != '0;
      select_need[p] = !(hold_valid_r[p] && look_valid_r[p]) && !drop[p];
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
    deficit_t spend[NUM_PRIOS];
    qbytes_t quantum[NUM_PRIOS];
    pkt_bytes_t size[NUM_PRIOS];

    always_comb begin
      for (int c = 0; c < NUM_PRIOS; c++) begin
        first[c]   = class_ready[p*NUM_PRIOS+c] && class_pass1[p*NUM_PRIOS+c];
        second[c]  = class_ready[p*NUM_PRIOS+c] && class_pass2[p*NUM_PRIOS+c];
        strict[c]  = strict_r[p*NUM_PRIOS+c];
        deficit[c] = class_def_r[p*NUM_PRIOS+c];
        spend[c]   = class_spend[p*NUM_PRIOS+c];
        quantum[c] = quantum_r[p*NUM_PRIOS+c];
      end
      // The held class stays in the round with its next packet still unknown. It is counted as at
      // least 64 bytes beyond the held one, so it is passed over only when that packet cannot fit.
      // Classes between a launch and their next candidate stay in the round the same way. In the
      // cycle after its launch a class is not charged yet, so its packet is counted in its size.
      // Such classes also hold their port in their pass.
      for (int c = 0; c < NUM_PRIOS; c++) begin
        waiting[c] = i_live[p*NUM_PRIOS+c] && !class_ready[p*NUM_PRIOS+c]
            && !paused_r[p*NUM_PRIOS+c];
        size[c] = waiting[c] ? pkt_bytes_t'(MIN_PKT_BYTES) : i_cand_bytes[p*NUM_PRIOS+c];
        if (waiting[c] && i_launch_valid && i_launch_class == eclass_t'(p * NUM_PRIOS + c)) begin
          size[c] = i_launch_bytes + pkt_bytes_t'(MIN_PKT_BYTES);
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
        .i_brief   ('0),
        .i_deficit (deficit),
        .i_spend   (spend),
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
      class_cover[e] = class_reach_r[e] >= DEFICIT_W'(i_evt_bytes);
      catch_maybe[e] = i_catch_ready[e] && i_catch_hit[e] && !paused_r[e]
          && (class_pass1[e] || class_pass2[e]) && !class_stop[e];
      catch_class_set[e] = catch_maybe[e] && class_cover[e]
          && i_cache_deficit[e] >= DEFICIT_W'(i_evt_bytes);
    end
    catch_valid = 1'b0;
    catch_class = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic port_quiet;
      port_quiet = !hold_valid_r[p] && !look_valid_r[p]
          && (class_ready[p*NUM_PRIOS+:NUM_PRIOS] & ~class_stop[p*NUM_PRIOS+:NUM_PRIOS]) == '0;
      caught[p] = port_quiet && (catch_class_set[p*NUM_PRIOS+:NUM_PRIOS] != '0);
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

  // Held selection and look-ahead: pop on launch, push a selection or an unlaunched catch. Both
  // outcomes of the port's grant are formed, and the grant, which comes last, only picks one.
  always_comb begin
    hold_valid_nxt = hold_valid_r;
    hold_fit_nxt   = hold_fit_r;
    hold_onehot_nxt = hold_onehot_r;
    look_onehot_nxt = look_onehot_r;
    hold_class_nxt = hold_class_r;
    hold_qid_nxt   = hold_qid_r;
    hold_bytes_nxt = hold_bytes_r;
    look_valid_nxt = look_valid_r;
    look_class_nxt = look_class_r;
    look_qid_nxt   = look_qid_r;
    look_bytes_nxt = look_bytes_r;
    held_nxt       = held_r;

    if (i_launch_valid) begin
      held_nxt[i_launch_class] = 1'b0;
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [1:0] hold_valid_if;
      logic [1:0] hold_fit_if;
      logic [NUM_PRIOS-1:0] hold_onehot_if[2];
      logic [NUM_PRIOS-1:0] look_onehot_if[2];
      logic [NUM_PRIOS-1:0] cand_fit;
      logic push_fit;
      logic [NUM_PRIOS-1:0] push_onehot;
      prio_t hold_class_if[2];
      qid_t hold_qid_if[2];
      pkt_bytes_t hold_bytes_if[2];
      logic [1:0] look_valid_if;
      prio_t look_class_if[2];
      qid_t look_qid_if[2];
      pkt_bytes_t look_bytes_if[2];
      prio_t push_class;
      qid_t push_qid;
      pkt_bytes_t push_bytes;

      // Credit fit of every packet that can be held next, against the next credit count. The
      // grant and the selects below pick one, so the fit register matches the held packet.
      for (int c = 0; c < NUM_PRIOS; c++) begin
        cand_fit[c] = credit_covers(i_cand_bytes[p*NUM_PRIOS+c], i_credit_next[p]);
      end

      push_class = select_index[p];
      push_qid   = i_cand_qid[{port_t'(p), select_index[p]}];
      push_bytes = i_cand_bytes[{port_t'(p), select_index[p]}];
      push_fit   = cand_fit[select_index[p]];
      push_onehot = '0;
      push_onehot[select_index[p]] = 1'b1;
      if (select_valid[p]) begin
        held_nxt[{port_t'(p), select_index[p]}] = 1'b1;
      end
      if (caught[p]) begin
        held_nxt[{port_t'(p), caught_index[p]}] = 1'b1;
        push_class = caught_index[p];
        push_qid = i_evt_qid;
        push_bytes = i_evt_bytes;
        push_fit = credit_covers(i_evt_bytes, i_credit_next[p]);
        push_onehot = '0;
        push_onehot[caught_index[p]] = 1'b1;
      end

      for (int g = 0; g < 2; g++) begin
        logic push;
        hold_valid_if[g] = hold_valid_r[p];
        hold_fit_if[g]   = credit_covers(hold_bytes_r[p], i_credit_next[p]);
        hold_onehot_if[g] = hold_onehot_r[p];
        look_onehot_if[g] = look_onehot_r[p];
        hold_class_if[g] = hold_class_r[p];
        hold_qid_if[g]   = hold_qid_r[p];
        hold_bytes_if[g] = hold_bytes_r[p];
        look_valid_if[g] = look_valid_r[p];
        look_class_if[g] = look_class_r[p];
        look_qid_if[g]   = look_qid_r[p];
        look_bytes_if[g] = look_bytes_r[p];
        if (g == 1 && hold_valid_r[p]) begin
          hold_valid_if[g] = look_valid_r[p];
          hold_fit_if[g]   = credit_covers(look_bytes_r[p], i_credit_next[p]);
          hold_onehot_if[g] = look_onehot_r[p];
          hold_class_if[g] = look_class_r[p];
          hold_qid_if[g]   = look_qid_r[p];
          hold_bytes_if[g] = look_bytes_r[p];
          look_valid_if[g] = 1'b0;
        end
        push = caught[p] ? g == 0 : select_valid[p];
        if (push) begin
          if (!hold_valid_if[g]) begin
            hold_valid_if[g] = 1'b1;
            hold_fit_if[g]   = push_fit;
            hold_onehot_if[g] = push_onehot;
            hold_class_if[g] = push_class;
            hold_qid_if[g]   = push_qid;
            hold_bytes_if[g] = push_bytes;
          end else begin
            look_valid_if[g] = 1'b1;
            look_onehot_if[g] = push_onehot;
            look_class_if[g] = push_class;
            look_qid_if[g]   = push_qid;
            look_bytes_if[g] = push_bytes;
          end
        end
      end

      hold_valid_nxt[p] = hold_valid_if[i_grant[p]];
      hold_fit_nxt[p]   = hold_fit_if[i_grant[p]];
      hold_onehot_nxt[p] = hold_onehot_if[i_grant[p]];
      look_onehot_nxt[p] = look_onehot_if[i_grant[p]];
      hold_class_nxt[p] = hold_class_if[i_grant[p]];
      hold_qid_nxt[p]   = hold_qid_if[i_grant[p]];
      hold_bytes_nxt[p] = hold_bytes_if[i_grant[p]];
      look_valid_nxt[p] = look_valid_if[i_grant[p]];
      look_class_nxt[p] = look_class_if[i_grant[p]];
      look_qid_nxt[p]   = look_qid_if[i_grant[p]];
      look_bytes_nxt[p] = look_bytes_if[i_grant[p]];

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


  // Class deficits and pointers. Every candidate value is formed with the launch's charge
  // already taken off, so the catch and the search only steer the final select. The charged
  // class comes one-hot from a register of the grant, so only the byte count fans out here.
  always_comb begin
    for (int c = 0; c < NUM_ECLASS; c++) begin
      class_spend[c] = '0;
      if (i_launch_spend[c]) begin
        class_spend[c] = DEFICIT_W'(i_launch_bytes);
      end
      class_kept[c]  = class_def_r[c] - class_spend[c];
      class_grown[c] = class_def_r[c] + DEFICIT_W'(quantum_r[c]) - class_spend[c];
      class_short[c] = class_def_r[c] < DEFICIT_W'(i_evt_bytes);
    end
  end

  always_comb begin
    class_def_nxt = class_kept;
    class_pointer_nxt = class_pointer_r;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (select_changed[p]) begin
        for (int c = 0; c < NUM_PRIOS; c++) begin
          class_def_nxt[p*NUM_PRIOS+c] = select_deficit[p][c];
        end
        class_pointer_nxt[p] = select_pointer[p];
      end
      if (caught[p] && !strict_r[{port_t'(p), caught_index[p]}]) begin
        class_pointer_nxt[p] = caught_index[p];
      end
      for (int c = 0; c < NUM_PRIOS; c++) begin
        if (caught[p] && caught_index[p] == prio_t'(c) && !strict_r[p*NUM_PRIOS+c]
            && class_short[p*NUM_PRIOS+c]) begin
          class_def_nxt[p*NUM_PRIOS+c] = class_grown[p*NUM_PRIOS+c];
        end
      end
    end
    // A commit cycle selects and catches nothing. The search still runs and only its result is
    // dropped here, which keeps the commit input off the search.
    if (i_commit) begin
      class_def_nxt = class_kept;
      class_pointer_nxt = class_pointer_r;
    end
    for (int c = 0; c < NUM_ECLASS; c++) begin
      if (i_empty[c]) begin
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

  // ports with a backlogged class that is not paused and within its peak rate
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_work[p] = 1'b0;
      for (int c = 0; c < NUM_PRIOS; c++) begin
        if (i_live[p*NUM_PRIOS+c] && !paused_r[p*NUM_PRIOS+c]
            && (class_pass1[p*NUM_PRIOS+c] || class_pass2[p*NUM_PRIOS+c])) begin
          o_work[p] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      paused_r <= '0;
      held_r <= '0;
      hold_valid_r <= '0;
      look_valid_r <= '0;
      for (int e = 0; e < NUM_ECLASS; e++) begin
        class_def_r[e] <= '0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        class_pointer_r[p] <= '0;
      end
    end else begin
      paused_r <= i_pause & i_lossless;
      held_r <= held_nxt;
      hold_valid_r <= hold_valid_nxt;
      look_valid_r <= look_valid_nxt;
      class_def_r <= class_def_nxt;
      class_pointer_r <= class_pointer_nxt;
    end
  end

  // Class modes on the selection and catch paths, one cycle behind the ports. The configuration
  // changes only in the cycle of i_commit, in which no class is selected, caught or dropped, so
  // these copies are current whenever they count. a_config_at_commit checks it.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ECLASS; e++) begin
      shaper_r[e]  <= i_eclass_cfg[e].shaper_en;
      strict_r[e]  <= i_eclass_cfg[e].strict;
      quantum_r[e] <= quantum_bytes(i_eclass_cfg[e].quantum);
    end
  end

  // datapath registers
  always_ff @(posedge i_clk) begin
    hold_class_r <= hold_class_nxt;
    hold_fit_r   <= hold_fit_nxt;
    hold_onehot_r <= hold_onehot_nxt;
    look_onehot_r <= look_onehot_nxt;
    hold_qid_r   <= hold_qid_nxt;
    hold_bytes_r <= hold_bytes_nxt;
    look_class_r <= look_class_nxt;
    look_qid_r   <= look_qid_nxt;
    look_bytes_r <= look_bytes_nxt;
  end

  assign o_catch_valid = catch_valid;
  assign o_catch_class = catch_class;
  assign o_caught = caught;
  assign o_caught_index = caught_index;
  assign o_hold_valid = hold_valid_r;
  assign o_hold_fit = hold_fit_r;
  assign o_hold_class = hold_class_r;
  assign o_hold_qid = hold_qid_r;
  assign o_hold_bytes = hold_bytes_r;
  assign o_look_valid = look_valid_r;
  assign o_drop = drop;

`ifndef SYNTHESIS
  credit_t credit_seen_r[NUM_PORTS];
  class_set_t paused_prev_r;

  always_ff @(posedge i_clk) begin
    credit_seen_r <= i_credit_next;
  end

  logic started_r;

  always_ff @(posedge i_clk) begin
    paused_prev_r <= paused_r;
    started_r <= i_rst_n;
  end

  // a lossless class paused in cycle t launches nothing from t + 2 on; the $past(i_rst_n)
  // terms keep the attempt from looking back to the edge of a one-cycle reset
  a_pause_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && i_launch_valid |-> !paused_prev_r[i_launch_class])
  else $error("sht_sched_class: launch of paused class %0d", i_launch_class);

  a_one_catch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(caught))
  else $error("sht_sched_class: one event caught by two ports");

  a_catch_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (caught & select_valid) == '0)
  else $error("sht_sched_class: catch and selection on one port");

  a_catch_class_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      catch_valid && !i_eclass_cfg[catch_class].strict |-> class_def_r[catch_class]
      + DEFICIT_W'(quantum_bytes(
      i_eclass_cfg[catch_class].quantum
  )) >= DEFICIT_W'(i_evt_bytes))
  else $error("sht_sched_class: class %0d caught without the deficit for its packet", catch_class);

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (select_valid & hold_valid_r & look_valid_r) == '0)
  else $error("sht_sched_class: selection with no free slot");

  a_launch_class_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch_spend != '0 |-> class_def_r[i_launch_class] >= DEFICIT_W'(
      i_launch_bytes))
  else $error("sht_sched_class: class %0d launched beyond its deficit", i_launch_class);

  for (genvar e = 0; e < NUM_ECLASS; e++) begin : g_class_checks
    qbytes_t quantum_now;
    logic modes_kept;
    assign quantum_now = quantum_bytes(i_eclass_cfg[e].quantum);
    assign modes_kept = i_eclass_cfg[e].shaper_en == shaper_r[e]
        && i_eclass_cfg[e].strict == strict_r[e] && quantum_now == quantum_r[e];

    a_config_at_commit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r && !i_commit |-> modes_kept)
    else $error("sht_sched_class: class %0d mode changed outside a commit", e);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    a_strict_class_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        select_valid[p] |-> !class_stop[p*NUM_PRIOS+int'(select_index[p])])
    else $error("sht_sched_class: port %0d selected a class below a waiting strict class", p);

    a_hold_fit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hold_valid_r[p] |-> hold_fit_r[p] == credit_covers(hold_bytes_r[p], credit_seen_r[p])
        && hold_onehot_r[p] == NUM_PRIOS'(1) << hold_class_r[p])
    else $error("sht_sched_class: port %0d fit or class copy differs from its held packet", p);

    a_look_needs_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) look_valid_r[p] |-> hold_valid_r[p])
    else $error("sht_sched_class: port %0d look-ahead without a selection", p);

    a_hold_is_candidate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hold_valid_r[p] |-> i_cand_valid[{port_t'(p), hold_class_r[p]}]
        && held_r[{port_t'(p), hold_class_r[p]}]
        && i_cand_qid[{port_t'(p), hold_class_r[p]}] == hold_qid_r[p]
        && i_cand_bytes[{port_t'(p), hold_class_r[p]}] == hold_bytes_r[p])
    else $error("sht_sched_class: port %0d holds a selection that is not its class's candidate", p);

    a_look_other_class :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        look_valid_r[p] |-> look_class_r[p] != hold_class_r[p])
    else $error("sht_sched_class: port %0d holds one class twice", p);
  end
`endif

endmodule
