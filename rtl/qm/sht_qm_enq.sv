module sht_qm_enq
  import sht_pkg::*;
  import sht_qm_pkg::*;
#(
    parameter int unsigned QUEUE_COUNT = sht_pkg::NUM_QUEUES
) (
    input logic i_clk,
    input logic i_rst_n,

    // table clear
    input logic i_init_busy,
    input qid_t i_init_qid,

    // accepted operation, with a descriptor for ingress and refill
    input logic     i_op_valid,
    input enq_op_e  i_op,
    input qid_t     i_qid,
    input desc_t    i_desc,
    input logic     i_spill,
    input logic     i_room,
    input desc_id_t i_id,

    // status read, owns the read ports in its cycle
    input  logic       i_stat_rd,
    input  qid_t       i_stat_qid,
    output logic       o_stat_valid,
    output pkt_cnt_t   o_stat_pkts,
    output mig_state_e o_stat_state,

    // dequeue side: operation of the same queue in this state stage, and writes
    input logic      i_same_launch,
    input logic      i_same_pop,
    input logic      i_deq_x_valid,
    input qid_t      i_deq_x_qid,
    input logic      i_deq_wr_valid,
    input qid_t      i_deq_wr_qid,
    input deq_view_t i_deq_wr_view,

    // operation in the state stage, for a launch of the same queue
    output logic       o_x_valid,
    output qid_t       o_x_qid,
    output logic       o_x_h_add,
    output logic       o_x_splice,
    output pkt_bytes_t o_x_bytes,
    output pkt_cells_t o_x_cells,

    // state written one cycle after the state stage
    output logic      o_wr_valid,
    output qid_t      o_wr_qid,
    output enq_view_t o_wr_view,
    output logic      o_wr_first,
    output logic      o_wr_second,
    output logic      o_wr_slot,
    output desc_ref_t o_wr_ref,
    output logic      o_link_we,
    output desc_id_t  o_link_addr,
    output desc_ref_t o_link_data,
    output logic      o_desc_we,
    output desc_id_t  o_desc_addr,
    output desc_t     o_desc_data,

    output logic    o_evt_valid,
    output qm_evt_t o_evt,

    // cells of H after each enqueue-side change of H
    output logic      o_hcnt_valid,
    output qid_t      o_hcnt_qid,
    output cell_cnt_t o_hcnt_cells,

    output logic     o_mig_evt_valid,
    output mig_evt_t o_mig_evt
);

  localparam int unsigned ENQ_W = $bits(enq_state_t);
  localparam int unsigned DVIEW_W = $bits(deq_view_t);
  localparam int unsigned SLICE_W = 64;
  localparam int unsigned STATE_SLICES = (ENQ_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned VIEW_SLICES = (DVIEW_W + SLICE_W - 1) / SLICE_W;

  // read stage
  qid_t rd_qid;

  // state stage
  logic x_valid_r;
  logic x_stat_r;
  qid_t x_qid_r;
  enq_op_e x_op_r;
  desc_t x_desc_r;
  desc_id_t x_id_r;
  logic x_spill_r;
  logic x_room_r;
  logic x_hit_wr_r;
  logic x_hit_last_r;
  logic x_hit_deq_wr_r;
  logic x_hit_deq_last_r;

  enq_state_t ram_state;
  deq_view_t ram_view;
  enq_state_t cur_state;
  deq_view_t cur_view;

  logic h;
  logic t;
  logic [NUM_SLOTS-1:0] held_zero;
  logic [NUM_SLOTS-1:0] held_one;
  logic [NUM_SLOTS-1:0] held_two;
  logic [NUM_SLOTS-1:0] same_deq;
  logic [NUM_SLOTS-1:0] was_empty;
  logic [NUM_SLOTS-1:0] was_one;

  logic is_push;
  logic spill_ok;
  logic to_h;
  logic push_slot;
  logic do_splice;
  logic flip;
  logic t_busy;
  desc_ref_t t_head;
  desc_ref_t new_ref;
  mig_state_e new_mig;
  logic mev_valid;
  mig_evt_e mev_kind;
  enq_state_t new_state;
  logic link_we;
  desc_id_t link_addr;
  desc_ref_t link_data;
  logic first_we;
  logic second_we;
  logic table_slot;
  desc_ref_t table_ref;
  logic evt_valid;
  qm_evt_t new_evt;
  cell_cnt_t [NUM_SLOTS-1:0] held_cells;
  logic hcnt_valid;
  cell_cnt_t hcnt_cells;

  // write stage
  logic wr_valid_r;
  qid_t wr_qid_r;
  enq_state_t wr_state_r;
  logic wr_first_r;
  logic wr_second_r;
  logic wr_slot_r;
  desc_ref_t wr_ref_r;
  logic wr_link_r;
  desc_id_t wr_link_addr_r;
  desc_ref_t wr_link_data_r;
  logic wr_desc_r;
  desc_t wr_desc_data_r;
  desc_id_t wr_desc_addr_r;
  logic evt_valid_r;
  qm_evt_t evt_r;
  logic mev_valid_r;
  mig_evt_t mev_r;
  logic hcnt_valid_r;
  qid_t hcnt_qid_r;
  cell_cnt_t hcnt_cells_r;

  // last writes, kept for the bypass
  enq_state_t last_state_r;
  deq_view_t deq_last_view_r;

  logic stat_valid_r;
  pkt_cnt_t stat_pkts_r;
  mig_state_e stat_state_r;

  enq_state_t tab_wdata;

  // table slices
  (* dont_touch *) logic [STATE_SLICES-1:0] state_re;
  (* dont_touch *) qid_t [STATE_SLICES-1:0] state_raddr;
  (* dont_touch *) logic [STATE_SLICES-1:0] state_we;
  (* dont_touch *) qid_t [STATE_SLICES-1:0] state_waddr;
  (* dont_touch *) logic [VIEW_SLICES-1:0] view_re;
  (* dont_touch *) qid_t [VIEW_SLICES-1:0] view_raddr;
  (* dont_touch *) logic [VIEW_SLICES-1:0] view_we;
  (* dont_touch *) qid_t [VIEW_SLICES-1:0] view_waddr;
  logic [ENQ_W-1:0] state_rdata;
  logic [DVIEW_W-1:0] view_rdata;
  deq_view_t view_wdata;

  // read stage, with the bypass sources picked a cycle early
  assign rd_qid = i_stat_rd ? i_stat_qid : i_qid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_valid_r <= 1'b0;
      x_stat_r  <= 1'b0;
    end else begin
      x_valid_r <= i_op_valid;
      x_stat_r  <= i_stat_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    x_qid_r <= rd_qid;
    x_op_r <= i_op;
    x_desc_r <= i_desc;
    x_id_r <= i_id;
    x_spill_r <= i_spill;
    x_room_r <= i_room;
    x_hit_wr_r <= x_valid_r && (x_qid_r == i_qid);
    x_hit_last_r <= wr_valid_r && (wr_qid_r == i_qid);
    x_hit_deq_wr_r <= i_deq_x_valid && (i_deq_x_qid == i_qid);
    x_hit_deq_last_r <= i_deq_wr_valid && (i_deq_wr_qid == i_qid);
  end

  // Each RAM slice of one macro column has its own copy of the address and enable
  // selects, kept apart in synthesis, so no queue net drives every macro of the tables.
  for (genvar k = 0; k < STATE_SLICES; k++) begin : g_state
    localparam int unsigned LO = k * SLICE_W;
    localparam int unsigned W = (ENQ_W - LO < SLICE_W) ? ENQ_W - LO : SLICE_W;

    assign state_re[k] = i_op_valid || i_stat_rd;
    assign state_raddr[k] = i_stat_rd ? i_stat_qid : i_qid;
    assign state_we[k] = i_init_busy || wr_valid_r;
    assign state_waddr[k] = i_init_busy ? i_init_qid : wr_qid_r;

    sht_ram_1r1w #(
        .DEPTH(QUEUE_COUNT),
        .WIDTH(W)
    ) u_state (
        .i_clk  (i_clk),
        .i_re   (state_re[k]),
        .i_raddr(state_raddr[k]),
        .o_rdata(state_rdata[LO+:W]),
        .i_we   (state_we[k]),
        .i_waddr(state_waddr[k]),
        .i_wdata(tab_wdata[LO+:W])
    );
  end

  for (genvar k = 0; k < VIEW_SLICES; k++) begin : g_view
    localparam int unsigned LO = k * SLICE_W;
    localparam int unsigned W = (DVIEW_W - LO < SLICE_W) ? DVIEW_W - LO : SLICE_W;

    assign view_re[k] = i_op_valid || i_stat_rd;
    assign view_raddr[k] = i_stat_rd ? i_stat_qid : i_qid;
    assign view_we[k] = i_init_busy || i_deq_wr_valid;
    assign view_waddr[k] = i_init_busy ? i_init_qid : i_deq_wr_qid;

    sht_ram_1r1w #(
        .DEPTH(QUEUE_COUNT),
        .WIDTH(W)
    ) u_deq_view (
        .i_clk  (i_clk),
        .i_re   (view_re[k]),
        .i_raddr(view_raddr[k]),
        .o_rdata(view_rdata[LO+:W]),
        .i_we   (view_we[k]),
        .i_waddr(view_waddr[k]),
        .i_wdata(view_wdata[LO+:W])
    );
  end

  assign ram_state  = enq_state_t'(state_rdata);
  assign ram_view   = deq_view_t'(view_rdata);
  assign view_wdata = i_init_busy ? DEQ_VIEW_CLEAR : i_deq_wr_view;

  // state stage: an operation of the dequeue side on the same queue in this
  // cycle is applied first
  always_comb begin
    if (x_hit_wr_r) begin
      cur_state = wr_state_r;
    end else if (x_hit_last_r) begin
      cur_state = last_state_r;
    end else begin
      cur_state = ram_state;
    end

    if (x_hit_deq_wr_r) begin
      cur_view = i_deq_wr_view;
    end else if (x_hit_deq_last_r) begin
      cur_view = deq_last_view_r;
    end else begin
      cur_view = ram_view;
    end

    h = cur_state.h_slot;
    t = !cur_state.h_slot;

    // occupancy of each slot as equalities, keeping a subtraction off this path
    for (int s = 0; s < NUM_SLOTS; s++) begin
      held_zero[s] = (cur_state.slot[s].enq == cur_view.slot[s].deq);
      held_one[s]  = (cur_state.slot[s].enq == cur_view.slot[s].deq_plus_one);
      held_two[s]  = (cur_state.slot[s].enq == cur_view.slot[s].deq_plus_two);
      same_deq[s]  = (1'(s) == h) ? i_same_launch : (i_same_pop && !held_zero[s]);
      was_empty[s] = same_deq[s] ? held_one[s] : held_zero[s];
      was_one[s]   = same_deq[s] ? held_two[s] : held_one[s];
    end

    // head of T: the dequeue side's while its epoch matches, else the first push
    if (cur_view.slot[t].head_valid && (cur_view.slot[t].epoch == cur_state.slot[t].epoch)) begin
      t_head = cur_view.slot[t].head;
    end else begin
      t_head = cur_state.slot[t].first;
    end
    t_busy = !held_zero[t];

    // routing and migration state
    is_push = (x_op_r == ENQ_INGRESS) || (x_op_r == ENQ_REFILL);
    spill_ok = x_spill_r && x_room_r && !x_desc_r.lossless;
    to_h = 1'b0;
    do_splice = 1'b0;
    new_mig = cur_state.mig;
    mev_valid = 1'b0;
    mev_kind = MEV_T_APPEND;
    case (x_op_r)
      ENQ_INGRESS: begin
        mev_valid = 1'b1;
        case (cur_state.mig)
          MIG_NORMAL: begin
            to_h = !spill_ok;
            mev_valid = spill_ok;
            mev_kind = MEV_START;
            if (spill_ok) new_mig = MIG_SPILLING;
          end
          MIG_CLOSING: begin
            if (spill_ok) begin
              new_mig  = MIG_SPILLING;
              mev_kind = MEV_RESPILL;
            end
          end
          default: ;
        endcase
      end
      ENQ_REFILL: begin
        to_h = 1'b1;
      end
      ENQ_CLOSE: begin
        mev_valid = 1'b1;
        mev_kind  = MEV_CLOSED;
        if (cur_state.mig == MIG_SPILLING) new_mig = MIG_CLOSING;
      end
      ENQ_SPLICE: begin
        mev_valid = 1'b1;
        if (cur_state.mig == MIG_CLOSING) begin
          do_splice = 1'b1;
          new_mig   = MIG_NORMAL;
          mev_kind  = MEV_SPLICED;
        end else begin
          mev_kind = MEV_SPLICE_REFUSED;
        end
      end
      default: begin
        mev_valid = 1'b1;
        mev_kind  = MEV_SPLICED;
        do_splice = (cur_state.mig != MIG_NORMAL);
        new_mig   = MIG_NORMAL;
      end
    endcase
    push_slot = to_h ? h : t;
    flip = do_splice && was_empty[h];

    new_ref.id = x_id_r;
    new_ref.size.bytes = x_desc_r.bytes;
    new_ref.size.cells = x_desc_r.cells;
    new_ref.iclass = x_desc_r.iclass;
    new_ref.lossless = x_desc_r.lossless;

    // new state
    new_state = cur_state;
    new_state.mig = new_mig;
    link_we = 1'b0;
    link_addr = cur_state.slot[push_slot].tail;
    link_data = new_ref;
    first_we = 1'b0;
    second_we = 1'b0;
    table_slot = push_slot;
    table_ref = new_ref;
    if (is_push) begin
      new_state.slot[push_slot].tail = x_id_r;
      new_state.slot[push_slot].enq = cur_state.slot[push_slot].enq + PKT_CNT_W'(1);
      new_state.slot[push_slot].cells_in = cur_state.slot[push_slot].cells_in +
          CELL_CNT_W'(x_desc_r.cells);
      if (was_empty[push_slot]) begin
        new_state.slot[push_slot].first = new_ref;
      end
      link_we   = !was_empty[push_slot];
      first_we  = was_empty[push_slot];
      second_we = was_one[push_slot];
    end else if (flip) begin
      new_state.h_slot = t;
    end else if (do_splice) begin
      // T goes behind the tail of H and is left empty. Its epoch is set against
      // the dequeue side's, not toggled, because two splices with no dequeue
      // between them would otherwise make a stale head look current again.
      new_state.slot[h].enq = cur_state.slot[h].enq + cur_state.slot[t].enq - cur_view.slot[t].deq;
      new_state.slot[h].cells_in = cur_state.slot[h].cells_in + cur_state.slot[t].cells_in -
          cur_view.slot[t].cells_out;
      new_state.slot[t].enq = cur_view.slot[t].deq;
      new_state.slot[t].cells_in = cur_view.slot[t].cells_out;
      new_state.slot[t].epoch = !cur_view.slot[t].epoch;
      if (t_busy) begin
        new_state.slot[h].tail = cur_state.slot[t].tail;
      end
      link_we = t_busy;
      link_addr = cur_state.slot[h].tail;
      link_data = t_head;
      second_we = t_busy && was_one[h];
      table_slot = h;
      table_ref = t_head;
    end

    // scheduler event when H gains a head, unless a launch of the queue reports it
    evt_valid = !i_same_launch && ((is_push && to_h && was_empty[h]) || (flip && t_busy));
    new_evt.qid = x_qid_r;
    new_evt.backlog = 1'b1;
    if (is_push) begin
      new_evt.head_bytes = x_desc_r.bytes;
      new_evt.h_cells = cur_state.slot[h].cells_in + CELL_CNT_W'(x_desc_r.cells) -
          cur_view.slot[h].cells_out;
    end else begin
      new_evt.head_bytes = t_head.size.bytes;
      new_evt.h_cells = cur_state.slot[t].cells_in - cur_view.slot[t].cells_out;
    end

    // cells of H for refill after every change of H, left to the dequeue event when a launch
    // of the queue is in this cycle
    for (int s = 0; s < NUM_SLOTS; s++) begin
      held_cells[s] = cur_state.slot[s].cells_in - cur_view.slot[s].cells_out;
    end
    hcnt_valid = !i_same_launch && ((is_push && to_h) || do_splice);
    if (is_push) begin
      hcnt_cells = held_cells[h] + CELL_CNT_W'(x_desc_r.cells);
    end else begin
      hcnt_cells = held_cells[h] + held_cells[t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r   <= 1'b0;
      evt_valid_r  <= 1'b0;
      mev_valid_r  <= 1'b0;
      hcnt_valid_r <= 1'b0;
      stat_valid_r <= 1'b0;
    end else begin
      wr_valid_r   <= x_valid_r;
      evt_valid_r  <= x_valid_r && evt_valid;
      mev_valid_r  <= x_valid_r && mev_valid;
      hcnt_valid_r <= x_valid_r && hcnt_valid;
      stat_valid_r <= x_stat_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_qid_r <= x_qid_r;
    wr_state_r <= new_state;
    wr_first_r <= x_valid_r && first_we;
    wr_second_r <= x_valid_r && second_we;
    wr_slot_r <= table_slot;
    wr_ref_r <= table_ref;
    wr_link_r <= x_valid_r && link_we;
    wr_link_addr_r <= link_addr;
    wr_link_data_r <= link_data;
    wr_desc_r <= x_valid_r && is_push;
    wr_desc_addr_r <= x_id_r;
    wr_desc_data_r <= x_desc_r;
    evt_r <= new_evt;
    mev_r.kind <= mev_kind;
    mev_r.qid <= x_qid_r;
    mev_r.cells <= (x_op_r == ENQ_INGRESS) ? x_desc_r.cells : '0;
    mev_r.lossless <= (x_op_r == ENQ_INGRESS) && x_desc_r.lossless;
    hcnt_qid_r <= x_qid_r;
    hcnt_cells_r <= hcnt_cells;

    last_state_r <= wr_state_r;
    deq_last_view_r <= i_deq_wr_view;

    stat_pkts_r <= (ram_state.slot[0].enq - ram_view.slot[0].deq) +
        (ram_state.slot[1].enq - ram_view.slot[1].deq);
    stat_state_r <= ram_state.mig;
  end

  // write stage
  assign tab_wdata = i_init_busy ? ENQ_STATE_CLEAR : wr_state_r;

  assign o_x_valid = x_valid_r;
  assign o_x_qid = x_qid_r;
  assign o_x_h_add = is_push && to_h;
  assign o_x_splice = do_splice;
  assign o_x_bytes = x_desc_r.bytes;
  assign o_x_cells = x_desc_r.cells;

  assign o_wr_valid = wr_valid_r;
  assign o_wr_qid = wr_qid_r;
  assign o_wr_view.h_slot = wr_state_r.h_slot;
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      o_wr_view.epoch[s] = wr_state_r.slot[s].epoch;
      o_wr_view.enq[s] = wr_state_r.slot[s].enq;
      o_wr_view.cells_in[s] = wr_state_r.slot[s].cells_in;
    end
  end
  assign o_wr_first = wr_first_r;
  assign o_wr_second = wr_second_r;
  assign o_wr_slot = wr_slot_r;
  assign o_wr_ref = wr_ref_r;
  assign o_link_we = wr_link_r;
  assign o_link_addr = wr_link_addr_r;
  assign o_link_data = wr_link_data_r;
  assign o_desc_we = wr_desc_r;
  assign o_desc_addr = wr_desc_addr_r;
  assign o_desc_data = wr_desc_data_r;

  assign o_evt_valid = evt_valid_r;
  assign o_evt = evt_r;
  assign o_mig_evt_valid = mev_valid_r;
  assign o_mig_evt = mev_r;
  assign o_hcnt_valid = hcnt_valid_r;
  assign o_hcnt_qid = hcnt_qid_r;
  assign o_hcnt_cells = hcnt_cells_r;

  assign o_stat_valid = stat_valid_r;
  assign o_stat_pkts = stat_pkts_r;
  assign o_stat_state = stat_state_r;

`ifndef SYNTHESIS
  pkt_cnt_t held_h;
  pkt_cnt_t held_t;
  assign held_h = cur_state.slot[h].enq - cur_view.slot[h].deq;
  assign held_t = cur_state.slot[t].enq - cur_view.slot[t].deq;

  a_enq_read_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_op_valid && i_stat_rd))
  else $error("sht_qm_enq: operation accepted in a status read cycle");
  a_enq_not_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> !i_init_busy);
  a_list_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_valid_r |-> (held_h < PKT_CNT_W'(NUM_DESC)) && (held_t < PKT_CNT_W'(NUM_DESC)))
  else $error("sht_qm_enq: queue %0d holds %0d and %0d packets", x_qid_r, held_h, held_t);
  a_same_launch_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x_valid_r && i_same_launch) |-> (held_h != '0))
  else $error("sht_qm_enq: launch of empty queue %0d seen by the enqueue side", x_qid_r);
  a_t_empty_when_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x_valid_r && (cur_state.mig == MIG_NORMAL)) |-> held_zero[t])
  else $error("sht_qm_enq: queue %0d is NORMAL with %0d packets in T", x_qid_r, held_t);
  a_splice_not_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x_valid_r && (x_op_r == ENQ_SPLICE)) |-> (cur_state.mig != MIG_NORMAL))
  else $error("sht_qm_enq: splice of NORMAL queue %0d", x_qid_r);
  a_splice_no_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x_valid_r && (x_op_r inside {ENQ_SPLICE, ENQ_ABANDON})) |-> !i_same_pop)
  else $error("sht_qm_enq: splice and spill pop of queue %0d in one cycle", x_qid_r);
  a_count_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x_valid_r |-> (cur_view.slot[0].deq_plus_one == cur_view.slot[0].deq + PKT_CNT_W'(1)) &&
      (cur_view.slot[1].deq_plus_two == cur_view.slot[1].deq + PKT_CNT_W'(2)));
  a_refill_charge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x_valid_r && (x_op_r == ENQ_REFILL)) |-> (x_desc_r.charge == CHG_REFILL));
`endif

endmodule
