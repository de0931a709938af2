module sht_qm_fv
  import sht_pkg::*;
  import sht_qm_pkg::*;
#(
    parameter int unsigned NUM_QUEUES = 4,
    parameter int unsigned NUM_DESC = 16,
    localparam int unsigned QB = $clog2(NUM_QUEUES),
    localparam int unsigned TAG_W = 6,
    localparam int unsigned LIST_DEPTH = NUM_DESC,
    localparam int unsigned LB = $clog2(LIST_DEPTH + 1)
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [63:0] i_stim
);

  localparam int unsigned LIST_H = 0;
  localparam int unsigned LIST_T = 1;

  typedef logic [TAG_W-1:0] tag_t;

  // a shadow list entry: the packet's tag and its lossless flag, which a spill pop checks
  typedef struct packed {
    logic lossless;
    tag_t tag;
  } entry_t;

  // stimulus fields
  logic enq_req;
  logic [QB-1:0] enq_pick;
  logic enq_spill;
  logic enq_lossless;
  logic [1:0] enq_cells;
  logic room;
  logic launch_req;
  logic [QB-1:0] launch_pick;
  logic sp_req;
  logic sp_pop;
  logic [QB-1:0] sp_pick;
  logic cmd_req;
  logic [1:0] cmd_kind;
  logic [QB-1:0] cmd_pick;
  logic rfa_req;
  logic [QB-1:0] rfa_pick;
  logic [1:0] rfa_cells;
  logic stat_req;

  assign enq_req = i_stim[0];
  assign enq_pick = i_stim[1+:QB];
  assign enq_spill = i_stim[8];
  assign enq_lossless = i_stim[9] && i_stim[10];
  assign enq_cells = i_stim[11+:2];
  assign room = i_stim[13] || i_stim[14];
  assign launch_req = i_stim[15];
  assign launch_pick = i_stim[16+:QB];
  assign sp_req = i_stim[23];
  assign sp_pop = i_stim[24];
  assign sp_pick = i_stim[25+:QB];
  assign cmd_req = i_stim[32] && i_stim[39] && i_stim[40];
  assign cmd_kind = i_stim[33+:2];
  assign cmd_pick = i_stim[35+:QB];
  assign rfa_req = i_stim[42];
  assign rfa_pick = i_stim[43+:QB];
  assign rfa_cells = i_stim[50+:2];
  assign stat_req = i_stim[52];

  // unit under proof
  logic enq_valid;
  logic enq_ready;
  qm_enq_t enq;
  logic launch_valid;
  qid_t launch_qid;
  logic launch_out_valid;
  launch_t launch_out;
  logic rel_valid;
  adm_rel_t rel;
  logic evt_enq_valid;
  qm_evt_t evt_enq;
  logic evt_deq_valid;
  qm_evt_t evt_deq;
  logic hcnt_valid;
  qid_t hcnt_qid;
  cell_cnt_t hcnt_cells;
  logic stat_rd_valid;
  qid_t stat_rd_qid;
  logic stat_valid;
  logic [CELL_CNT_W-1:0] stat_pkts;
  mig_state_e stat_state;
  logic mig_evt_valid;
  mig_evt_t mig_evt;
  logic mig_cmd_valid;
  logic mig_cmd_ready;
  mig_cmd_t mig_cmd;
  logic sp_req_valid;
  logic sp_req_ready;
  sp_req_t sp_req_data;
  logic sp_resp_valid;
  sp_resp_t sp_resp;
  logic rfa_valid;
  logic rfa_ready;
  qm_enq_t rfa;
  logic [DESC_W:0] desc_free;
  logic init_done;

  sht_qm #(
      .QUEUE_COUNT(NUM_QUEUES),
      .DESC_COUNT (NUM_DESC)
  ) u_qm (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enq_valid        (enq_valid),
      .o_enq_ready        (enq_ready),
      .i_enq              (enq),
      .i_launch_valid     (launch_valid),
      .i_launch_qid       (launch_qid),
      .i_launch_port      ('0),
      .i_launch_copy_valid({LAUNCH_COPIES{launch_valid}}),
      .i_launch_copy_qid  ({LAUNCH_COPIES{launch_qid}}),
      .o_launch_valid     (launch_out_valid),
      .o_launch           (launch_out),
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
      .i_dram_room        (room),
      .o_mig_evt_valid    (mig_evt_valid),
      .o_mig_evt          (mig_evt),
      .i_mig_cmd_valid    (mig_cmd_valid),
      .o_mig_cmd_ready    (mig_cmd_ready),
      .i_mig_cmd          (mig_cmd),
      .i_sp_req_valid     (sp_req_valid),
      .o_sp_req_ready     (sp_req_ready),
      .i_sp_req           (sp_req_data),
      .i_sp_stop          (1'b0),
      .o_sp_ack_valid     (),
      .o_sp_ack           (),
      .i_lossless         ('0),
      .o_sp_resp_valid    (sp_resp_valid),
      .o_sp_resp          (sp_resp),
      .i_rfa_valid        (rfa_valid),
      .o_rfa_ready        (rfa_ready),
      .i_rfa              (rfa),
      .o_desc_free        (desc_free),
      .o_init_done        (init_done)
  );

  // requests wait for their ready unchanged
  logic enq_fire;
  logic cmd_take;
  logic sp_fire;
  logic rfa_take;
  logic stat_rd_r;
  tag_t tag_r;

  // scheduler and spill engine views, built from the events
  logic [NUM_QUEUES-1:0] backlog_r;
  logic [NUM_QUEUES-1:0] launch_wait_r;
  logic [NUM_QUEUES-1:0] spilling_r;
  logic [NUM_QUEUES-1:0] cmd_busy_r;

  logic load_enq;
  logic load_rfa;
  logic load_cmd;
  logic load_sp;
  logic cmd_cuts;
  mig_cmd_e next_kind;

  assign enq_fire = enq_valid && enq_ready;
  assign cmd_take = mig_cmd_valid && mig_cmd_ready;
  assign sp_fire = sp_req_valid && sp_req_ready;
  assign rfa_take = rfa_valid && rfa_ready;

  assign launch_qid = qid_t'(launch_pick);
  assign launch_valid = launch_req && init_done && backlog_r[launch_pick] &&
      !launch_wait_r[launch_pick];
  assign stat_rd_valid = stat_req && !stat_rd_r;
  assign stat_rd_qid = qid_t'(enq_pick);

  assign next_kind = (cmd_kind == 2'd0) ? MCMD_CLOSE : (cmd_kind == 2'd1) ? MCMD_SPLICE :
      MCMD_ABANDON;
  assign load_enq = enq_req && (!enq_valid || enq_fire);
  assign load_rfa = rfa_req && (!rfa_valid || rfa_take);
  assign load_cmd = cmd_req && (!mig_cmd_valid || cmd_take) && spilling_r[cmd_pick] &&
      !cmd_busy_r[cmd_pick] && !((next_kind != MCMD_CLOSE) && sp_req_valid && !sp_fire &&
      (sp_req_data.qid == qid_t'(cmd_pick)));
  assign cmd_cuts = (mig_cmd_valid && !cmd_take && (mig_cmd.kind != MCMD_CLOSE) &&
      (mig_cmd.qid == qid_t'(sp_pick))) ||
      (load_cmd && (next_kind != MCMD_CLOSE) && (cmd_pick == sp_pick));
  assign load_sp = sp_req && (!sp_req_valid || sp_fire) && !cmd_cuts;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_valid <= 1'b0;
      rfa_valid <= 1'b0;
      mig_cmd_valid <= 1'b0;
      sp_req_valid <= 1'b0;
      stat_rd_r <= 1'b0;
      tag_r <= '0;
      backlog_r <= '0;
      launch_wait_r <= '0;
      spilling_r <= '0;
      cmd_busy_r <= '0;
    end else begin
      stat_rd_r <= stat_rd_valid;
      if (load_enq) begin
        enq_valid <= 1'b1;
      end else if (enq_fire) begin
        enq_valid <= 1'b0;
      end
      if (load_rfa) begin
        rfa_valid <= 1'b1;
      end else if (rfa_take) begin
        rfa_valid <= 1'b0;
      end
      if (load_cmd) begin
        mig_cmd_valid <= 1'b1;
      end else if (cmd_take) begin
        mig_cmd_valid <= 1'b0;
      end
      if (load_sp) begin
        sp_req_valid <= 1'b1;
      end else if (sp_fire) begin
        sp_req_valid <= 1'b0;
      end
      tag_r <= tag_r + tag_t'(load_enq) + tag_t'(load_rfa);

      if (evt_enq_valid) begin
        backlog_r[evt_enq.qid[QB-1:0]] <= evt_enq.backlog;
      end
      if (evt_deq_valid) begin
        backlog_r[evt_deq.qid[QB-1:0]] <= evt_deq.backlog;
        launch_wait_r[evt_deq.qid[QB-1:0]] <= 1'b0;
      end
      if (launch_valid) begin
        launch_wait_r[launch_pick] <= 1'b1;
      end
      if (mig_evt_valid) begin
        case (mig_evt.kind)
          MEV_START, MEV_RESPILL: spilling_r[mig_evt.qid[QB-1:0]] <= 1'b1;
          MEV_SPLICED: spilling_r[mig_evt.qid[QB-1:0]] <= 1'b0;
          default: ;
        endcase
        if (mig_evt.kind inside {MEV_CLOSED, MEV_SPLICED, MEV_SPLICE_REFUSED}) begin
          cmd_busy_r[mig_evt.qid[QB-1:0]] <= 1'b0;
        end
      end
      if (load_cmd) begin
        cmd_busy_r[cmd_pick] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_enq) begin
      enq <= '0;
      enq.qid <= qid_t'(enq_pick);
      enq.spill <= enq_spill;
      enq.desc.head.c0 <= cell_id_t'(tag_r);
      enq.desc.cells <= pkt_cells_t'(enq_cells) + pkt_cells_t'(1);
      enq.desc.bytes <= pkt_bytes_t'(enq_cells) * pkt_bytes_t'(CELL_BYTES) + pkt_bytes_t'(CELL_BYTES);
      enq.desc.charge <= CHG_POOL;
      enq.desc.lossless <= enq_lossless;
    end
    if (load_rfa) begin
      rfa <= '0;
      rfa.qid <= qid_t'(rfa_pick);
      rfa.desc.head.c0 <= cell_id_t'(tag_r + tag_t'(load_enq));
      rfa.desc.cells <= pkt_cells_t'(rfa_cells) + pkt_cells_t'(1);
      rfa.desc.bytes <= pkt_bytes_t'(rfa_cells) * pkt_bytes_t'(CELL_BYTES) + pkt_bytes_t'(CELL_BYTES);
      rfa.desc.charge <= CHG_REFILL;
    end
    if (load_cmd) begin
      mig_cmd.kind <= next_kind;
      mig_cmd.qid  <= qid_t'(cmd_pick);
    end
    if (load_sp) begin
      // a pop with no room leaves T as it is, as a peek did
      sp_req_data.room <= sp_pop ? '1 : '0;
      sp_req_data.qid  <= qid_t'(sp_pick);
    end
  end

  // shadow queues: H and T of every queue and the migration state, in the
  // order the two sides of the queue manager take their operations
  entry_t list_r[NUM_QUEUES][2][LIST_DEPTH];
  logic [LB-1:0] count_r[NUM_QUEUES][2];
  mig_state_e mig_r[NUM_QUEUES];
  entry_t list_nxt[NUM_QUEUES][2][LIST_DEPTH];
  logic [LB-1:0] count_nxt[NUM_QUEUES][2];
  mig_state_e mig_nxt[NUM_QUEUES];

  logic deq_valid;
  logic deq_launch;
  logic deq_pop;
  logic [QB-1:0] deq_queue;
  logic exp_empty;
  tag_t exp_tag;
  logic op_valid;
  enq_op_e op;
  logic [QB-1:0] op_queue;
  entry_t op_tag;
  logic exp_take;
  logic spill_ok;
  logic overflow;

  assign deq_valid = launch_valid || sp_fire;
  assign deq_launch = launch_valid;
  assign deq_pop = !launch_valid && (sp_req_data.room != '0);
  assign deq_queue = launch_valid ? launch_pick : sp_req_data.qid[QB-1:0];

  assign op_valid = u_qm.enq_op_valid;
  assign op = u_qm.enq_op;
  assign op_queue = u_qm.enq_qid[QB-1:0];
  assign op_tag = '{lossless: u_qm.enq_desc.lossless, tag: tag_t'(u_qm.enq_desc.head.c0)};
  assign spill_ok = enq.spill && room && !u_qm.enq_desc.lossless;

  assign exp_empty = (count_r[deq_queue][deq_launch?LIST_H : LIST_T] == '0);
  assign exp_tag = list_r[deq_queue][deq_launch?LIST_H : LIST_T][0].tag;

  // a pop with room takes a lossy head, since the active modes are all lossy here
  assign exp_take = deq_pop && !exp_empty && !list_r[deq_queue][LIST_T][0].lossless;

  // every queue is updated with fixed indices, which keeps the proof model small
  always_comb begin
    overflow = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic to_t;
      logic pushed;
      logic spliced;
      entry_t h_list[LIST_DEPTH];
      entry_t t_list[LIST_DEPTH];
      logic [LB-1:0] h_count;
      logic [LB-1:0] t_count;

      h_list = list_r[q][LIST_H];
      t_list = list_r[q][LIST_T];
      h_count = count_r[q][LIST_H];
      t_count = count_r[q][LIST_T];
      mig_nxt[q] = mig_r[q];

      // dequeue side first: an enqueue of the same cycle is not yet visible to it
      if (deq_valid && (deq_queue == QB'(q)) && deq_launch && (h_count != '0)) begin
        for (int i = 0; i < LIST_DEPTH - 1; i++) h_list[i] = h_list[i+1];
        h_count = h_count - LB'(1);
      end
      if (deq_valid && (deq_queue == QB'(q)) && exp_take) begin
        for (int i = 0; i < LIST_DEPTH - 1; i++) t_list[i] = t_list[i+1];
        t_count = t_count - LB'(1);
      end

      pushed = op_valid && (op_queue == QB'(q)) && ((op == ENQ_INGRESS) || (op == ENQ_REFILL));
      to_t = 1'b0;
      spliced = 1'b0;
      if (op_valid && (op_queue == QB'(q))) begin
        case (op)
          ENQ_INGRESS: begin
            to_t = (mig_r[q] != MIG_NORMAL) || spill_ok;
            if (spill_ok) mig_nxt[q] = MIG_SPILLING;
          end
          ENQ_CLOSE: begin
            if (mig_r[q] == MIG_SPILLING) mig_nxt[q] = MIG_CLOSING;
          end
          ENQ_SPLICE: begin
            spliced = (mig_r[q] == MIG_CLOSING);
          end
          ENQ_ABANDON: begin
            spliced = (mig_r[q] != MIG_NORMAL);
          end
          default: ;
        endcase
      end

      if (pushed && to_t) begin
        if (t_count == LB'(LIST_DEPTH)) overflow = 1'b1;
        for (int i = 0; i < LIST_DEPTH; i++) begin
          if (t_count == LB'(i)) t_list[i] = op_tag;
        end
        t_count = t_count + LB'(1);
      end else if (pushed) begin
        if (h_count == LB'(LIST_DEPTH)) overflow = 1'b1;
        for (int i = 0; i < LIST_DEPTH; i++) begin
          if (h_count == LB'(i)) h_list[i] = op_tag;
        end
        h_count = h_count + LB'(1);
      end

      // splice: T goes behind the tail of H
      if (spliced) begin
        for (int i = 0; i < LIST_DEPTH; i++) begin
          if ((LB'(i) >= h_count) && (LB'(i) < h_count + t_count)) begin
            h_list[i] = t_list[LB'(i)-h_count];
          end
        end
        h_count = h_count + t_count;
        t_count = '0;
        mig_nxt[q] = MIG_NORMAL;
      end

      list_nxt[q][LIST_H]  = h_list;
      list_nxt[q][LIST_T]  = t_list;
      count_nxt[q][LIST_H] = h_count;
      count_nxt[q][LIST_T] = t_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        count_r[q][LIST_H] <= '0;
        count_r[q][LIST_T] <= '0;
        mig_r[q] <= MIG_NORMAL;
      end
    end else begin
      count_r <= count_nxt;
      mig_r   <= mig_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    list_r <= list_nxt;
  end

  // expected answers, QM_LAUNCH_LAT cycles after the request
  logic [QM_LAUNCH_LAT:1] exp_valid_r;
  logic [QM_LAUNCH_LAT:1] exp_launch_r;
  logic [QM_LAUNCH_LAT:1] exp_pop_r;
  logic [QB-1:0] exp_queue_r[QM_LAUNCH_LAT+1];
  tag_t exp_tag_r[QM_LAUNCH_LAT+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_valid_r <= '0;
    end else begin
      exp_valid_r <= {exp_valid_r[QM_LAUNCH_LAT-1:1], deq_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    exp_launch_r <= {exp_launch_r[QM_LAUNCH_LAT-1:1], deq_launch};
    exp_pop_r <= {exp_pop_r[QM_LAUNCH_LAT-1:1], exp_take};
    for (int k = 1; k <= QM_LAUNCH_LAT; k++) begin
      exp_queue_r[k] <= (k == 1) ? deq_queue : exp_queue_r[k-1];
      exp_tag_r[k]   <= (k == 1) ? exp_tag : exp_tag_r[k-1];
    end
  end

  // properties
  logic launch_backlogged;
  logic launch_order;
  logic spill_order;
  logic lists_fit;

  always_comb begin
    launch_backlogged = !deq_launch || !exp_empty;
    launch_order = (launch_out_valid == (exp_valid_r[QM_LAUNCH_LAT] && exp_launch_r[QM_LAUNCH_LAT])) &&
        (!launch_out_valid || ((launch_out.qid == qid_t'(exp_queue_r[QM_LAUNCH_LAT])) &&
        (tag_t'(launch_out.desc.head.c0) == exp_tag_r[QM_LAUNCH_LAT])));
    spill_order = (sp_resp_valid == (exp_valid_r[QM_LAUNCH_LAT] && !exp_launch_r[QM_LAUNCH_LAT]
        && exp_pop_r[QM_LAUNCH_LAT])) &&
        (!sp_resp_valid || ((sp_resp.qid == qid_t'(exp_queue_r[QM_LAUNCH_LAT])) &&
        (tag_t'(sp_resp.desc.head.c0) == exp_tag_r[QM_LAUNCH_LAT])));
    lists_fit = !overflow;
  end

`ifdef FORMAL
  logic first_r = 1'b1;
  always_ff @(posedge i_clk) first_r <= 1'b0;
  always_comb begin
    assume (i_rst_n == !first_r);
  end

  // proof form, checked in every cycle after reset
  always_comb begin
    if (!first_r) begin
      a_launch_backlogged : assert (launch_backlogged);
      a_launch_order : assert (launch_order);
      a_spill_order : assert (spill_order);
      a_lists_fit : assert (lists_fit);
    end
  end
`else
  a_launch_backlogged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deq_launch |-> !exp_empty)
  else $error("sht_qm_fv: launch of queue %0d with H empty", deq_queue);
  a_launch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deq_launch |-> ##QM_LAUNCH_LAT launch_out_valid &&
      (launch_out.qid == qid_t'($past(
      deq_queue, QM_LAUNCH_LAT
  ))) && (tag_t'(launch_out.desc.head.c0) == $past(
      exp_tag, QM_LAUNCH_LAT
  )))
  else
    $error(
        "sht_qm_fv: launch of queue %0d returned packet %0d",
        launch_out.qid,
        launch_out.desc.head.c0
    );
  a_launch_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_out_valid |-> $past(
      deq_launch, QM_LAUNCH_LAT
  ))
  else $error("sht_qm_fv: launch output with no launch");
  a_spill_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sp_fire && exp_take) |-> ##QM_LAUNCH_LAT sp_resp_valid &&
      (sp_resp.qid == qid_t'($past(
      deq_queue, QM_LAUNCH_LAT
  ))) && (tag_t'(sp_resp.desc.head.c0) == $past(
      exp_tag, QM_LAUNCH_LAT
  )))
  else $error("sht_qm_fv: spill answer of queue %0d out of order", sp_resp.qid);
  a_spill_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sp_resp_valid |-> $past(
      sp_fire && exp_take, QM_LAUNCH_LAT
  ))
  else $error("sht_qm_fv: spill answer with no request");
  a_lists_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lists_fit);
`endif

endmodule
