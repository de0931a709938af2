module sht_spill_flags
  import sht_pkg::*;
  import sht_spill_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // queue manager
    input  logic     i_mig_evt_valid,
    input  mig_evt_t i_mig_evt,
    output logic     o_evt_valid,
    output mig_evt_t o_evt,
    output logic     o_mig_cmd_valid,
    input  logic     i_mig_cmd_ready,
    output mig_cmd_t o_mig_cmd,

    // turn engine
    input logic i_active_valid,
    input qid_t i_active_qid,
    input logic i_pend_valid,
    input qid_t i_pend_qid,
    input logic i_cont_want,
    input logic i_turn_close,
    output logic o_may_pop,
    output logic o_abort,
    input logic i_abandon_take,
    input qid_t i_abandon_take_qid,
    input logic i_abandoned,
    output logic [NUM_QUEUES-1:0] o_abandon_cand,

    // requests to close or abandon
    input logic i_exit_close_valid,
    input qid_t i_exit_close_qid,
    input logic i_err_valid,
    input qid_t i_err_qid,
    input logic i_abandon_req_valid,
    input qid_t i_abandon_req_qid,
    output logic [NUM_QUEUES-1:0] o_exit_cand,

    // segment starts and returns
    output logic [NUM_QUEUES-1:0] o_start_want,
    input logic i_start_take,
    input qid_t i_start_take_qid,
    input logic i_seg_op_valid,
    input logic i_seg_op_ready,
    input qid_t i_seg_qid,
    input logic i_seg_ok,
    input logic i_rel_splice_busy,

    // segment state
    input logic [NUM_QUEUES-1:0] i_big,
    input logic [NUM_QUEUES-1:0] i_any_cells,
    input logic [NUM_QUEUES-1:0] i_popped,
    input logic [NUM_QUEUES-1:0] i_refill_idle,
    input logic [NUM_QUEUES-1:0] i_held,
    input logic [NUM_QUEUES-1:0] i_abandon_pend,

    // dram arbiter
    output logic [NUM_QUEUES-1:0] o_sp_work,
    output logic [NUM_QUEUES-1:0] o_sp_pend
);
  // migration events are taken a cycle after they arrive
  logic evt_valid_r;
  mig_evt_t evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_valid_r <= 1'b0;
    end else begin
      evt_valid_r <= i_mig_evt_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    evt_r <= i_mig_evt;
  end

  // the queue of an event is decoded as it is registered
  logic [NUM_QUEUES-1:0] evt_hit;

  sht_spill_qhit u_evt_hit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_mig_evt_valid),
      .i_qid  (i_mig_evt.qid),
      .i_data (1'b0),
      .o_hit  (evt_hit),
      .o_data ()
  );

  // queue flags
  logic [NUM_QUEUES-1:0] spilling_r;
  logic [NUM_QUEUES-1:0] closing_r;
  logic [NUM_QUEUES-1:0] seg_ready_r;
  logic [NUM_QUEUES-1:0] start_want_r;
  logic [NUM_QUEUES-1:0] close_want_r;
  logic [NUM_QUEUES-1:0] close_sent_r;
  logic [NUM_QUEUES-1:0] splice_sent_r;
  logic [NUM_QUEUES-1:0] abandon_want_r;
  logic [NUM_QUEUES-1:0] abandoning_r;
  logic [NUM_QUEUES-1:0] abandon_cmd_r;
  logic cmd_lock_r;

  // commands
  logic [NUM_QUEUES-1:0] active_mask;
  logic [NUM_QUEUES-1:0] work_mask;
  logic [NUM_QUEUES-1:0] splice_ok;
  logic [NUM_QUEUES-1:0] close_ok;
  logic [2:0][NUM_QUEUES-1:0] cmd_want;
  logic [1:0] cmd_pick_kind;
  logic cmd_pick_valid;
  qid_t cmd_pick_qid;
  logic cmd_take;
  logic cmd_valid_r;
  mig_cmd_t cmd_r;
  mig_cmd_e cmd_kind;
  logic rel_splice_hold;
  logic [2:0] active_valid_d_r;
  qid_t [2:0] active_qid_d_r;

  // The flags of a stored turn land four cycles after its store. The work bits are
  // masked for the three cycles in between, and splices for one more.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_valid_d_r <= '0;
    end else begin
      active_valid_d_r <= {active_valid_d_r[1:0], i_active_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    active_qid_d_r <= {active_qid_d_r[1:0], i_active_qid};
  end

  logic [4:0][NUM_QUEUES-1:0] active_hit;

  sht_spill_qhit u_active_hit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_active_valid),
      .i_qid  (i_active_qid),
      .i_data (1'b0),
      .o_hit  (active_hit[0]),
      .o_data ()
  );

  for (genvar i = 0; i < 3; i++) begin : g_active_hit
    sht_spill_qhit u_hit (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(active_valid_d_r[i]),
        .i_qid  (active_qid_d_r[i]),
        .i_data (1'b0),
        .o_hit  (active_hit[i+1]),
        .o_data ()
    );
  end

  // a granted queue waiting for its turn is i_held off the same way
  sht_spill_qhit u_pend_hit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_pend_valid),
      .i_qid  (i_pend_qid),
      .i_data (1'b0),
      .o_hit  (active_hit[4]),
      .o_data ()
  );

  assign work_mask   = active_hit[0] | active_hit[1] | active_hit[2] | active_hit[4];
  assign active_mask = work_mask | active_hit[3];

  // blocks of a spliced segment reach the release slot three cycles after the event
  logic splice_evt;
  logic [2:0] splice_evt_d_r;

  assign splice_evt = evt_valid_r && (evt_r.kind == MEV_SPLICED);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      splice_evt_d_r <= '0;
    end else begin
      splice_evt_d_r <= {splice_evt_d_r[1:0], splice_evt};
    end
  end

  assign splice_ok = closing_r & seg_ready_r & ~i_held & ~splice_sent_r & ~abandoning_r
      & ~abandon_want_r & ~active_mask;
  assign close_ok = close_want_r & spilling_r & ~close_sent_r & ~abandoning_r & ~abandon_want_r;
  assign rel_splice_hold = i_rel_splice_busy || splice_evt || (splice_evt_d_r != '0);
  assign cmd_want[0] = abandon_cmd_r;
  assign cmd_want[1] = splice_ok;
  assign cmd_want[2] = close_ok;

  sht_spill_pick #(
      .KINDS(3)
  ) u_cmd_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_want(cmd_want),
      .i_enable({1'b1, !cmd_lock_r && !rel_splice_hold, !cmd_lock_r}),
      .o_valid(cmd_pick_valid),
      .o_qid(cmd_pick_qid),
      .o_kind(cmd_pick_kind),
      .i_take(cmd_take)
  );

  always_comb begin
    case (cmd_pick_kind)
      2'd0: cmd_kind = MCMD_ABANDON;
      2'd1: cmd_kind = MCMD_SPLICE;
      default: cmd_kind = MCMD_CLOSE;
    endcase
  end

  assign cmd_take = cmd_pick_valid && (!cmd_valid_r || i_mig_cmd_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
    end else if (cmd_take) begin
      cmd_valid_r <= 1'b1;
    end else if (i_mig_cmd_ready) begin
      cmd_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_take) begin
      cmd_r <= '{kind: cmd_kind, qid: cmd_pick_qid};
    end
  end

  assign o_mig_cmd_valid = cmd_valid_r;
  assign o_mig_cmd = cmd_r;

  // close and abandon requests are registered before they reach the flags
  logic turn_close_r;
  logic exit_close_r;
  qid_t exit_close_qid_r;
  logic err_r;
  qid_t err_qid_r;
  logic abandon_req_r;
  qid_t abandon_req_qid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_close_r <= 1'b0;
      exit_close_r <= 1'b0;
      err_r <= 1'b0;
      abandon_req_r <= 1'b0;
    end else begin
      turn_close_r <= i_turn_close;
      exit_close_r <= i_exit_close_valid;
      err_r <= i_err_valid;
      abandon_req_r <= i_abandon_req_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    exit_close_qid_r <= i_exit_close_qid;
    err_qid_r <= i_err_qid;
    abandon_req_qid_r <= i_abandon_req_qid;
  end

  // the same requests decoded per group for the flag updates
  logic [NUM_QUEUES-1:0] turn_close_hit;
  logic [NUM_QUEUES-1:0] exit_close_hit;
  logic [NUM_QUEUES-1:0] err_hit;
  logic [NUM_QUEUES-1:0] abandon_req_hit;

  sht_spill_qhit u_turn_close_hit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_turn_close),
      .i_qid  (i_active_qid),
      .i_data (1'b0),
      .o_hit  (turn_close_hit),
      .o_data ()
  );

  sht_spill_qhit u_exit_close_hit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_exit_close_valid),
      .i_qid  (i_exit_close_qid),
      .i_data (1'b0),
      .o_hit  (exit_close_hit),
      .o_data ()
  );

  sht_spill_qhit u_err_hit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_err_valid),
      .i_qid  (i_err_qid),
      .i_data (1'b0),
      .o_hit  (err_hit),
      .o_data ()
  );

  sht_spill_qhit u_abandon_req_hit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_abandon_req_valid),
      .i_qid  (i_abandon_req_qid),
      .i_data (1'b0),
      .o_hit  (abandon_req_hit),
      .o_data ()
  );

  // the flags of the queue in its turn are looked up a cycle early, and a
  // close or abandon raised since is caught by comparing queue numbers
  logic may_pop_r;
  logic may_pop_kill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      may_pop_r <= 1'b0;
      may_pop_kill_r <= 1'b0;
    end else begin
      may_pop_r <= spilling_r[i_active_qid] && !close_want_r[i_active_qid]
          && !close_sent_r[i_active_qid] && !abandon_want_r[i_active_qid]
          && !abandoning_r[i_active_qid];
      may_pop_kill_r <= i_turn_close || turn_close_r
          || ((i_exit_close_valid && (i_exit_close_qid == i_active_qid))
          || (exit_close_r && (exit_close_qid_r == i_active_qid)))
          || ((i_err_valid && (i_err_qid == i_active_qid)) || (err_r && (err_qid_r == i_active_qid)))
          || ((i_abandon_req_valid && (i_abandon_req_qid == i_active_qid))
          || (abandon_req_r && (abandon_req_qid_r == i_active_qid)));
    end
  end

  assign o_may_pop = may_pop_r && !may_pop_kill_r;
  assign o_abort   = abandon_want_r[i_active_qid];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spilling_r <= '0;
      closing_r <= '0;
      seg_ready_r <= '0;
      start_want_r <= '0;
      close_want_r <= '0;
      close_sent_r <= '0;
      splice_sent_r <= '0;
      abandon_want_r <= '0;
      abandoning_r <= '0;
      abandon_cmd_r <= '0;
      cmd_lock_r <= 1'b0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if ((turn_close_hit[q] || exit_close_hit[q]) && spilling_r[q]) begin
          close_want_r[q] <= 1'b1;
        end
        if (err_hit[q] && (spilling_r[q] || closing_r[q]) && !abandoning_r[q]) begin
          abandon_want_r[q] <= 1'b1;
        end
        if (abandon_req_hit[q] && (spilling_r[q] || closing_r[q]) && seg_ready_r[q]
            && !abandoning_r[q]) begin
          abandon_want_r[q] <= 1'b1;
        end
      end
      if (i_abandon_take) begin
        abandon_want_r[i_abandon_take_qid] <= 1'b0;
        abandoning_r[i_abandon_take_qid]   <= 1'b1;
      end
      // the queue of an abandon has been active since its load
      if (i_abandoned) begin
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (active_hit[0][q]) begin
            abandon_cmd_r[q] <= 1'b1;
          end
        end
      end
      if (i_start_take) begin
        start_want_r[i_start_take_qid] <= 1'b0;
      end
      if (i_seg_op_valid && i_seg_op_ready) begin
        seg_ready_r[i_seg_qid] <= 1'b1;
        if (!i_seg_ok && spilling_r[i_seg_qid]) begin
          close_want_r[i_seg_qid] <= 1'b1;
        end
      end
      if (cmd_take) begin
        case (cmd_kind)
          MCMD_CLOSE: begin
            close_want_r[cmd_pick_qid] <= 1'b0;
            close_sent_r[cmd_pick_qid] <= 1'b1;
          end
          MCMD_SPLICE: begin
            splice_sent_r[cmd_pick_qid] <= 1'b1;
            cmd_lock_r <= 1'b1;
          end
          default: begin
            abandon_cmd_r[cmd_pick_qid] <= 1'b0;
            cmd_lock_r <= 1'b1;
          end
        endcase
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (evt_hit[q]) begin
          case (evt_r.kind)
            MEV_START: begin
              spilling_r[q] <= 1'b1;
              closing_r[q] <= 1'b0;
              seg_ready_r[q] <= 1'b0;
              start_want_r[q] <= 1'b1;
              close_want_r[q] <= 1'b0;
              close_sent_r[q] <= 1'b0;
              splice_sent_r[q] <= 1'b0;
              abandon_want_r[q] <= 1'b0;
              abandoning_r[q] <= 1'b0;
            end
            MEV_RESPILL: begin
              spilling_r[q] <= 1'b1;
              closing_r[q]  <= 1'b0;
            end
            MEV_CLOSED: begin
              spilling_r[q] <= 1'b0;
              closing_r[q] <= 1'b1;
              close_want_r[q] <= 1'b0;
              close_sent_r[q] <= 1'b0;
            end
            MEV_SPLICED: begin
              spilling_r[q] <= 1'b0;
              closing_r[q] <= 1'b0;
              seg_ready_r[q] <= 1'b0;
              close_want_r[q] <= 1'b0;
              close_sent_r[q] <= 1'b0;
              splice_sent_r[q] <= 1'b0;
              abandon_want_r[q] <= 1'b0;
              abandoning_r[q] <= 1'b0;
              abandon_cmd_r[q] <= 1'b0;
            end
            MEV_SPLICE_REFUSED: begin
              spilling_r[q] <= 1'b1;
              closing_r[q] <= 1'b0;
              splice_sent_r[q] <= 1'b0;
            end
            default: ;
          endcase
        end
      end
      if (evt_valid_r && ((evt_r.kind == MEV_SPLICED) || (evt_r.kind == MEV_SPLICE_REFUSED))) begin
        cmd_lock_r <= 1'b0;
      end
    end
  end

  // arbiter work
  logic [NUM_QUEUES-1:0] work_ok;
  logic [NUM_QUEUES-1:0] work;
  logic [NUM_QUEUES-1:0] cont_hit;

  // A new segment pops nothing until refill has reported the abandon of the old one to
  // admission, because that report clears DQ_q and would take the new cells with it.
  assign work_ok = seg_ready_r & ~abandoning_r & ~abandon_want_r & ~splice_sent_r & ~i_abandon_pend;
  // A popped packet alone gives a turn only once the queue is leaving SPILLING. While it
  // spills, its unstaged cells count with T towards a block, or wait for refill to go
  // idle, because a turn for them alone writes a short block at every split packet.
  assign work = work_ok
      & ((spilling_r & ~close_want_r & ~close_sent_r & (i_big | (i_any_cells & i_refill_idle)))
      | ((closing_r | (spilling_r & (close_want_r | close_sent_r))) & i_popped));

  // the queue in its turn shows work when its turn can go on into a further block
  sht_spill_qhit u_cont_hit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cont_want && i_active_valid),
      .i_qid  (i_active_qid),
      .i_data (1'b0),
      .o_hit  (cont_hit),
      .o_data ()
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sp_work <= '0;
      o_sp_pend <= '0;
    end else begin
      o_sp_work <= i_pend_valid ? '0 : ((work & ~work_mask) | (cont_hit & work_ok));
      o_sp_pend <= work | (cont_hit & work_ok);
    end
  end

  assign o_evt_valid = evt_valid_r;
  assign o_evt = evt_r;
  assign o_start_want = start_want_r;
  assign o_exit_cand = spilling_r & ~close_want_r & ~close_sent_r & ~abandoning_r;
  assign o_abandon_cand = abandon_want_r & ~abandoning_r;

`ifndef SYNTHESIS
  // refill withdraws the queue of a failed write until its abandon ends, so one must follow
  a_err_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (err_hit & ~(spilling_r | closing_r)) == '0)
  else $error("sht_spill_flags: write failed for a queue that is not spilling or closing");
`endif

endmodule
