module sht_qm_deq
  import sht_pkg::*;
  import sht_qm_pkg::*;
#(
    parameter int unsigned QUEUE_COUNT = sht_pkg::NUM_QUEUES,
    parameter int unsigned DESC_COUNT  = sht_pkg::NUM_DESC
) (
    input logic i_clk,
    input logic i_rst_n,

    // table clear
    input logic i_init_busy,
    input qid_t i_init_qid,

    // launch from the scheduler or request of the spill engine
    input logic       i_op_valid,
    input deq_op_e    i_op,
    input qid_t       i_qid,
    input port_t      i_port,
    input pkt_cells_t i_room,
    input logic       i_stop,

    // active lossless modes, checked at every spill pop
    input logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] i_lossless,

    // the queue of the operation for each group of read ports
    input qid_t [LAUNCH_COPIES-1:0] i_ram_qid,

    // enqueue-side operation of the same queue in the state stage
    input logic       i_same_queue,
    input logic       i_enq_x_h_add,
    input logic       i_enq_x_splice,
    input pkt_bytes_t i_enq_x_bytes,
    input pkt_cells_t i_enq_x_cells,

    // enqueue side
    input logic      i_enq_x_valid,
    input qid_t      i_enq_x_qid,
    input logic      i_enq_wr_valid,
    input qid_t      i_enq_wr_qid,
    input enq_view_t i_enq_wr_view,
    input logic      i_enq_wr_first,
    input logic      i_enq_wr_second,
    input logic      i_enq_wr_slot,
    input desc_ref_t i_enq_wr_ref,
    input logic      i_link_we,
    input desc_id_t  i_link_addr,
    input desc_ref_t i_link_data,
    input logic      i_desc_we,
    input desc_id_t  i_desc_addr,
    input desc_t     i_desc_data,

    // operation in the state stage and its write
    output logic      o_x_valid,
    output qid_t      o_x_qid,
    output logic      o_x_pop,
    output logic      o_x_pop_take,
    output logic      o_wr_pop,
    output logic      o_wr_valid,
    output qid_t      o_wr_qid,
    output deq_view_t o_wr_view,

    output logic     o_free_valid,
    output desc_id_t o_free_id,

    output logic    o_evt_valid,
    output qm_evt_t o_evt,

    output logic     o_launch_valid,
    output launch_t  o_launch,
    output logic     o_rel_valid,
    output adm_rel_t o_rel,
    output logic     o_rel_mcast,
    output cell_id_t o_rel_head,
    output logic     o_sp_ack_valid,
    output sp_ack_t  o_sp_ack,
    output logic     o_sp_resp_valid,
    output sp_resp_t o_sp_resp
);

  localparam int unsigned DEQ_W = $bits(deq_state_t);
  localparam int unsigned EVIEW_W = $bits(enq_view_t);
  localparam int unsigned REF_W = $bits(desc_ref_t);

  // state stage
  logic x_valid_r;
  qid_t x_qid_r;
  port_t x_port_r;
  deq_op_e x_op_r;
  pkt_cells_t x_room_r;
  logic x_stop_r;
  logic x_hit_wr_r;
  logic x_hit_last_r;
  logic x_self_wr_r;
  logic x_self_last_r;
  logic x_hit_next_r;
  logic next_slot_r;
  desc_ref_t next_bypass_r;

  // enqueue write of the previous cycle
  enq_view_t last_view_r;
  logic last_first_r;
  logic last_second_r;
  logic last_slot_r;
  desc_ref_t last_ref_r;

  deq_state_t ram_state;
  enq_view_t ram_view;
  desc_ref_t [NUM_SLOTS-1:0] ram_first;
  desc_ref_t [NUM_SLOTS-1:0] ram_second;
  desc_ref_t [NUM_SLOTS-1:0] ram_next;

  deq_state_t cur_state;
  enq_view_t cur_view;
  desc_ref_t [NUM_SLOTS-1:0] cur_first;
  desc_ref_t [NUM_SLOTS-1:0] cur_second;
  desc_ref_t [NUM_SLOTS-1:0] cur_next;
  logic h;
  logic t;
  logic slot;
  logic is_launch;
  pkt_cnt_t held;
  logic empty;
  logic take;
  logic is_pop;
  logic head_lossless;
  port_t head_port;
  logic more;
  logic more_two;
  desc_ref_t head;
  desc_ref_t next;
  pkt_bytes_t t_head_bytes;
  logic t_busy;
  logic h_add;
  logic splice;
  cell_cnt_t add_cells;
  cell_cnt_t t_cells;
  deq_state_t new_state;
  qm_evt_t new_evt;

  // write stage
  logic wr_valid_r;
  qid_t wr_qid_r;
  port_t wr_port_r;
  deq_op_e wr_op_r;
  logic wr_empty_r;
  logic wr_take_r;
  logic wr_lossless_r;
  logic wr_stop_r;
  pkt_cells_t wr_cells_r;
  deq_state_t wr_state_r;
  desc_id_t wr_head_id_r;
  logic wr_link_re_r;
  logic wr_slot_r;
  desc_id_t wr_next_id_r;
  qm_evt_t evt_r;
  deq_state_t last_state_r;

  // link and descriptor return
  logic rd_valid_r;
  qid_t rd_qid_r;
  port_t rd_port_r;
  deq_op_e rd_op_r;
  logic rd_take_r;
  logic rd_link_r;
  logic rd_slot_r;
  desc_ref_t link_rdata;
  desc_t desc_rdata;

  logic out_valid_r;
  qid_t out_qid_r;
  port_t out_port_r;
  deq_op_e out_op_r;
  logic out_take_r;
  desc_t out_desc_r;

  logic next_we;

  // read stage
  assign next_we = rd_valid_r && rd_link_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_valid_r <= 1'b0;
    end else begin
      x_valid_r <= i_op_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    x_qid_r <= i_qid;
    x_port_r <= i_port;
    x_op_r <= i_op;
    x_room_r <= i_room;
    x_stop_r <= i_stop;
    x_hit_wr_r <= i_enq_x_valid && (i_enq_x_qid == i_qid);
    x_hit_last_r <= i_enq_wr_valid && (i_enq_wr_qid == i_qid);
    x_self_wr_r <= x_valid_r && (x_qid_r == i_qid);
    x_self_last_r <= wr_valid_r && (wr_qid_r == i_qid);
    x_hit_next_r <= next_we && (rd_qid_r == i_qid);
    next_slot_r <= rd_slot_r;
    next_bypass_r <= link_rdata;

    last_view_r <= i_enq_wr_view;
    last_first_r <= i_enq_wr_first;
    last_second_r <= i_enq_wr_second;
    last_slot_r <= i_enq_wr_slot;
    last_ref_r <= i_enq_wr_ref;
  end

  sht_ram_1r1w #(
      .DEPTH(QUEUE_COUNT),
      .WIDTH(DEQ_W)
  ) u_state (
      .i_clk  (i_clk),
      .i_re   (i_op_valid),
      .i_raddr(i_ram_qid[COPY_STATE]),
      .o_rdata(ram_state),
      .i_we   (i_init_busy || wr_valid_r),
      .i_waddr(i_init_busy ? i_init_qid : wr_qid_r),
      .i_wdata(i_init_busy ? '0 : wr_state_r)
  );

  sht_ram_1r1w #(
      .DEPTH(QUEUE_COUNT),
      .WIDTH(EVIEW_W)
  ) u_enq_view (
      .i_clk  (i_clk),
      .i_re   (i_op_valid),
      .i_raddr(i_ram_qid[COPY_VIEW]),
      .o_rdata(ram_view),
      .i_we   (i_init_busy || i_enq_wr_valid),
      .i_waddr(i_init_busy ? i_init_qid : i_enq_wr_qid),
      .i_wdata(i_init_busy ? '0 : i_enq_wr_view)
  );

  // per slot: head pushed into an empty list, descriptor pushed behind a lone
  // head, and the prefetched successor of the head
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    sht_ram_1r1w #(
        .DEPTH(QUEUE_COUNT),
        .WIDTH(REF_W)
    ) u_first (
        .i_clk  (i_clk),
        .i_re   (i_op_valid),
        .i_raddr(i_ram_qid[COPY_FIRST]),
        .o_rdata(ram_first[s]),
        .i_we   (i_enq_wr_first && (i_enq_wr_slot == 1'(s))),
        .i_waddr(i_enq_wr_qid),
        .i_wdata(i_enq_wr_ref)
    );

    sht_ram_1r1w #(
        .DEPTH(QUEUE_COUNT),
        .WIDTH(REF_W)
    ) u_second (
        .i_clk  (i_clk),
        .i_re   (i_op_valid),
        .i_raddr(i_ram_qid[COPY_SECOND]),
        .o_rdata(ram_second[s]),
        .i_we   (i_enq_wr_second && (i_enq_wr_slot == 1'(s))),
        .i_waddr(i_enq_wr_qid),
        .i_wdata(i_enq_wr_ref)
    );

    sht_ram_1r1w #(
        .DEPTH(QUEUE_COUNT),
        .WIDTH(REF_W)
    ) u_next (
        .i_clk  (i_clk),
        .i_re   (i_op_valid),
        .i_raddr(i_ram_qid[COPY_NEXT]),
        .o_rdata(ram_next[s]),
        .i_we   (next_we && (rd_slot_r == 1'(s))),
        .i_waddr(rd_qid_r),
        .i_wdata(link_rdata)
    );
  end

  // state stage: the enqueue of this cycle is not seen, the two before it are
  always_comb begin
    if (x_hit_wr_r) begin
      cur_view = i_enq_wr_view;
    end else if (x_hit_last_r) begin
      cur_view = last_view_r;
    end else begin
      cur_view = ram_view;
    end

    // a spill pop can be followed by a launch of its queue one or two cycles later
    if (x_self_wr_r) begin
      cur_state = wr_state_r;
    end else if (x_self_last_r) begin
      cur_state = last_state_r;
    end else begin
      cur_state = ram_state;
    end

    // a slot emptied by a splice drops the head it knew
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (cur_state.slot[s].epoch != cur_view.epoch[s]) begin
        cur_state.slot[s].epoch = cur_view.epoch[s];
        cur_state.slot[s].head_valid = 1'b0;
        cur_state.slot[s].next_valid = 1'b0;
      end
    end

    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (x_hit_wr_r && i_enq_wr_first && (i_enq_wr_slot == 1'(s))) begin
        cur_first[s] = i_enq_wr_ref;
      end else if (x_hit_last_r && last_first_r && (last_slot_r == 1'(s))) begin
        cur_first[s] = last_ref_r;
      end else begin
        cur_first[s] = ram_first[s];
      end

      if (x_hit_wr_r && i_enq_wr_second && (i_enq_wr_slot == 1'(s))) begin
        cur_second[s] = i_enq_wr_ref;
      end else if (x_hit_last_r && last_second_r && (last_slot_r == 1'(s))) begin
        cur_second[s] = last_ref_r;
      end else begin
        cur_second[s] = ram_second[s];
      end

      if (x_hit_next_r && (next_slot_r == 1'(s))) begin
        cur_next[s] = next_bypass_r;
      end else begin
        cur_next[s] = ram_next[s];
      end
    end

    h = cur_view.h_slot;
    t = !cur_view.h_slot;
    is_launch = (x_op_r == DEQ_LAUNCH);
    is_pop = (x_op_r == DEQ_SPILL_POP);
    slot = is_launch ? h : t;

    held = cur_view.enq[slot] - cur_state.slot[slot].deq;
    empty = (held == '0);
    more = (held != PKT_CNT_W'(1));
    more_two = more && (held != PKT_CNT_W'(2));
    head = cur_state.slot[slot].head_valid ? cur_state.slot[slot].head : cur_first[slot];

    // a spill pop takes a lossy head that fits its room, with the modes of this cycle
    head_port = head.iclass[ICLASS_W-1-:PORT_W];
    head_lossless = head.lossless || ((head_port < PORT_W'(NUM_PORTS))
        && i_lossless[head_port][head.iclass[PRIO_W-1:0]]);
    take = is_launch || (is_pop && !x_stop_r && !empty && !head_lossless
        && (head.size.cells <= x_room_r));
    next = cur_state.slot[slot].next_valid ? cur_next[slot] : cur_second[slot];

    new_state = cur_state;
    if (take) begin
      new_state.slot[slot].head = next;
      new_state.slot[slot].head_valid = more;
      new_state.slot[slot].next_valid = more_two;
      new_state.slot[slot].deq = cur_state.slot[slot].deq + PKT_CNT_W'(1);
      new_state.slot[slot].cells_out = cur_state.slot[slot].cells_out +
          CELL_CNT_W'(head.size.cells);
    end
  end

  // event of a launch, covering an enqueue-side change of H in the same cycle; kept
  // apart from the pop decision, which the enqueue side of this cycle reads
  always_comb begin
    if (cur_state.slot[t].head_valid) begin
      t_head_bytes = cur_state.slot[t].head.size.bytes;
    end else begin
      t_head_bytes = cur_first[t].size.bytes;
    end
    t_busy = (cur_view.enq[t] != cur_state.slot[t].deq);
    h_add = i_same_queue && i_enq_x_h_add;
    splice = i_same_queue && i_enq_x_splice;
    add_cells = h_add ? CELL_CNT_W'(i_enq_x_cells) : '0;
    t_cells = splice ? (cur_view.cells_in[t] - cur_state.slot[t].cells_out) : '0;

    new_evt.qid = x_qid_r;
    new_evt.backlog = more || h_add || (splice && t_busy);
    if (more) begin
      new_evt.head_bytes = next.size.bytes;
    end else if (h_add) begin
      new_evt.head_bytes = i_enq_x_bytes;
    end else if (splice && t_busy) begin
      new_evt.head_bytes = t_head_bytes;
    end else begin
      new_evt.head_bytes = '0;
    end
    new_evt.h_cells = cur_view.cells_in[h] - cur_state.slot[h].cells_out -
        CELL_CNT_W'(head.size.cells) + add_cells + t_cells;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r  <= 1'b0;
      rd_valid_r  <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      wr_valid_r  <= x_valid_r;
      rd_valid_r  <= wr_valid_r;
      out_valid_r <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_qid_r <= x_qid_r;
    wr_port_r <= x_port_r;
    wr_op_r <= x_op_r;
    wr_empty_r <= empty;
    wr_take_r <= take;
    wr_lossless_r <= head_lossless;
    wr_stop_r <= x_stop_r;
    wr_cells_r <= head.size.cells;
    wr_state_r <= new_state;
    wr_head_id_r <= head.id;
    wr_link_re_r <= take && more_two;
    wr_slot_r <= slot;
    wr_next_id_r <= next.id;
    evt_r <= new_evt;
    last_state_r <= wr_state_r;

    rd_qid_r <= wr_qid_r;
    rd_port_r <= wr_port_r;
    rd_op_r <= wr_op_r;
    rd_take_r <= wr_take_r;
    rd_link_r <= wr_link_re_r;
    rd_slot_r <= wr_slot_r;

    out_qid_r <= rd_qid_r;
    out_port_r <= rd_port_r;
    out_op_r <= rd_op_r;
    out_take_r <= rd_take_r;
    out_desc_r <= desc_rdata;
  end

  // write stage: state, link of the new head and the descriptor at the head
  sht_ram_1r1w #(
      .DEPTH(DESC_COUNT),
      .WIDTH(REF_W)
  ) u_link (
      .i_clk  (i_clk),
      .i_re   (wr_valid_r && wr_link_re_r),
      .i_raddr(wr_next_id_r),
      .o_rdata(link_rdata),
      .i_we   (i_link_we),
      .i_waddr(i_link_addr),
      .i_wdata(i_link_data)
  );

  sht_ram_1r1w #(
      .DEPTH(DESC_COUNT),
      .WIDTH(DESC_DATA_W)
  ) u_desc (
      .i_clk  (i_clk),
      .i_re   (wr_valid_r),
      .i_raddr(wr_head_id_r),
      .o_rdata(desc_rdata),
      .i_we   (i_desc_we),
      .i_waddr(i_desc_addr),
      .i_wdata(i_desc_data)
  );

  assign o_x_valid = x_valid_r;
  assign o_x_qid = x_qid_r;
  assign o_x_pop = x_valid_r && is_pop;
  assign o_x_pop_take = x_valid_r && is_pop && take;
  assign o_wr_pop = wr_valid_r && (wr_op_r == DEQ_SPILL_POP);
  assign o_wr_valid = wr_valid_r;
  assign o_wr_qid = wr_qid_r;
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      o_wr_view.slot[s].epoch = wr_state_r.slot[s].epoch;
      o_wr_view.slot[s].head_valid = wr_state_r.slot[s].head_valid;
      o_wr_view.slot[s].head = wr_state_r.slot[s].head;
      o_wr_view.slot[s].deq = wr_state_r.slot[s].deq;
      o_wr_view.slot[s].deq_plus_one = wr_state_r.slot[s].deq + PKT_CNT_W'(1);
      o_wr_view.slot[s].deq_plus_two = wr_state_r.slot[s].deq + PKT_CNT_W'(2);
      o_wr_view.slot[s].cells_out = wr_state_r.slot[s].cells_out;
    end
  end

  assign o_free_valid = wr_valid_r && wr_take_r;
  assign o_free_id = wr_head_id_r;

  assign o_evt_valid = wr_valid_r && (wr_op_r == DEQ_LAUNCH);
  assign o_evt = evt_r;

  // launch, spill answer and release
  assign o_launch_valid = out_valid_r && (out_op_r == DEQ_LAUNCH);
  assign o_launch.qid = out_qid_r;
  assign o_launch.port = out_port_r;
  assign o_launch.desc = out_desc_r;

  assign o_sp_ack_valid = wr_valid_r && (wr_op_r == DEQ_SPILL_POP);
  assign o_sp_ack.qid = wr_qid_r;
  assign o_sp_ack.taken = wr_take_r;
  assign o_sp_ack.stopped = wr_stop_r;
  assign o_sp_ack.empty = wr_empty_r;
  assign o_sp_ack.lossless = !wr_empty_r && wr_lossless_r;
  assign o_sp_ack.cells = wr_empty_r ? '0 : wr_cells_r;

  assign o_sp_resp_valid = out_valid_r && (out_op_r == DEQ_SPILL_POP) && out_take_r;
  assign o_sp_resp.qid = out_qid_r;
  assign o_sp_resp.desc = out_desc_r;

  // a refilled packet released its class at its spill pop
  assign o_rel_valid = out_valid_r && out_take_r;
  assign o_rel.qid = out_qid_r;
  assign o_rel.iclass = out_desc_r.iclass;
  assign o_rel.pool = out_desc_r.pool;
  assign o_rel.charge = out_desc_r.charge;
  assign o_rel.cells = out_desc_r.cells;
  assign o_rel.lossless = out_desc_r.lossless;
  assign o_rel.class_release = (out_op_r != DEQ_LAUNCH) || (out_desc_r.charge != CHG_REFILL);
  assign o_rel.desc = 1'b1;
  assign o_rel.spill = (out_op_r != DEQ_LAUNCH);

  // copies of a multicast packet are counted by its first cell
  assign o_rel_mcast = out_desc_r.mcast;
  assign o_rel_head = out_desc_r.head.c0;

`ifndef SYNTHESIS
  a_launch_backlogged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (x_valid_r && is_launch) |-> !empty)
  else $error("sht_qm_deq: launch of empty queue %0d", x_qid_r);
  a_held_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_valid_r |-> (held <= PKT_CNT_W'(NUM_DESC)))
  else $error("sht_qm_deq: queue %0d holds %0d packets in one list", x_qid_r, held);
  a_relaunch_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_op_valid && (i_op == DEQ_LAUNCH)) |->
      !(x_valid_r && (x_op_r == DEQ_LAUNCH) && (x_qid_r == i_qid)) &&
      !(wr_valid_r && (wr_op_r == DEQ_LAUNCH) && (wr_qid_r == i_qid)))
  else $error("sht_qm_deq: queue %0d launched again within %0d cycles", i_qid, RELAUNCH_GAP);
  a_spill_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_op_valid && (i_op == DEQ_SPILL_POP)) |->
      !(o_x_pop && (x_qid_r == i_qid)) && !(o_wr_pop && (wr_qid_r == i_qid)))
  else $error("sht_qm_deq: spill pop of queue %0d within two cycles of another", i_qid);
  a_ram_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_op_valid || i_ram_qid == {LAUNCH_COPIES{i_qid}})
  else $error("sht_qm_deq: read port copies differ from the operation");
  a_op_not_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> !i_init_busy);
  a_next_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_valid_r |-> !(next_we && (rd_qid_r == x_qid_r) && (rd_slot_r == slot)))
  else $error("sht_qm_deq: queue %0d reads a list whose next head is still in flight", x_qid_r);
  a_next_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x_valid_r && cur_state.slot[slot].next_valid) |-> cur_state.slot[slot].head_valid);
`endif

endmodule
