module sht_mcast
  import sht_pkg::*;
#(
    parameter int unsigned COPY_DEPTH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // packets from ingress
    input  logic     i_pkt_req_valid,
    input  pkt_req_t i_pkt_req,
    output logic     o_pkt_req_ready,
    output logic     o_pkt_dec_valid,
    output pkt_dec_t o_pkt_dec,
    input  logic     i_end_valid,
    input  pkt_end_t i_end,
    output logic     o_end_ready,

    // group table
    output logic                  o_mcast_rd_valid,
    output logic [   GROUP_W-1:0] o_mcast_rd_group,
    input  logic [MAX_COPIES-1:0] i_mcast_copy_valid,
    input  qid_t                  i_mcast_copy_qid  [MAX_COPIES],

    // admission
    output logic     o_adm_req_valid,
    output adm_req_t o_adm_req,
    input  logic     i_adm_req_ready,
    input  logic     i_adm_dec_valid,
    input  adm_dec_t i_adm_dec,

    // early TLAST corrections
    output logic     o_rel_valid,
    output adm_rel_t o_rel,
    input  logic     i_rel_ready,

    // copies-left table
    output logic     o_cnt_set_valid,
    output cell_id_t o_cnt_set_cell,
    output refcnt_t  o_cnt_set_copies,
    input  logic     i_cnt_set_ready,

    // queue manager
    output logic    o_enq_valid,
    output qm_enq_t o_enq,
    input  logic    i_enq_ready,

    output logic o_mcast_discard
);

  localparam int unsigned COPY_CNT_W = $clog2(COPY_DEPTH + 1);
  localparam int unsigned COPY_AW = $clog2(COPY_DEPTH);
  localparam int unsigned FLIGHT_W = $clog2(ADM_LAT + 1);

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_LOAD,
    WALK_COPY
  } walk_state_e;

  // one slot of the decision pipeline; copy is set when admission took a request
  typedef struct packed {
    logic valid;
    logic copy;
    logic last;
    qid_t qid;
  } slot_t;

  // admitted copy waiting for its packet end
  typedef struct packed {
    qid_t qid;
    logic spill;
    pool_t pool;
    charge_e charge;
    logic lossless;
    logic mark;
  } copy_t;

  // replication
  walk_state_e walk_state_r;
  walk_state_e walk_state_nxt;
  pkt_req_t pkt_r;
  pkt_req_t pkt_nxt;
  qid_t entry_qid_r[MAX_COPIES];
  qid_t entry_qid_nxt[MAX_COPIES];
  logic [MAX_COPIES-1:0] rest_r;
  logic [MAX_COPIES-1:0] rest_nxt;
  qid_t copy_qid_r;
  qid_t copy_qid_nxt;
  logic have_copy_r;
  logic have_copy_nxt;
  logic first_copy_r;
  logic first_copy_nxt;
  logic [MAX_COPIES-1:0] load_pick;
  logic [MAX_COPIES-1:0] next_pick;
  qid_t load_qid;
  qid_t next_qid;

  logic idle;
  logic room;
  logic pkt_take;
  logic unicast_valid;
  logic copy_req;
  logic adm_take;
  logic empty_group;

  // decision pipeline
  slot_t slot_in;
  slot_t pipe_r[ADM_LAT];
  slot_t slot_out;
  logic [FLIGHT_W-1:0] in_flight;
  logic copy_admitted;
  refcnt_t copies_r;
  refcnt_t copies_nxt;
  refcnt_t copies_now;

  // copy FIFO
  copy_t copy_in;
  copy_t copy_r[COPY_DEPTH];
  logic [COPY_AW-1:0] copy_wr_ptr_r;
  logic [COPY_AW-1:0] copy_rd_ptr_r;
  logic [COPY_CNT_W-1:0] copy_count;
  logic [COPY_CNT_W-1:0] copy_count_nxt;
  logic copy_full;
  logic copy_empty;
  copy_t copy_head;
  copy_t correction_copy;

  // expansion
  refcnt_t sent_r;
  refcnt_t sent_nxt;
  logic set_done_r;
  logic set_done_nxt;
  refcnt_t corrected_r;
  refcnt_t corrected_nxt;
  logic last_correction;
  logic head_valid;
  logic first_out;
  logic last_out;
  logic replicated;
  logic need_set;
  logic need_rel;
  logic enq_take;

  // accept
  assign idle = (walk_state_r == WALK_IDLE);
  assign room = (32'(copy_count) + 32'(in_flight) + MAX_COPIES) <= COPY_DEPTH;
  assign o_pkt_req_ready = idle && room && i_adm_req_ready;
  assign pkt_take = i_pkt_req_valid && o_pkt_req_ready;

  assign o_mcast_rd_valid = pkt_take && i_pkt_req.mcast;
  assign o_mcast_rd_group = i_pkt_req.group;

  // unicast passes straight through; idle and room cannot fall while it waits
  assign unicast_valid = i_pkt_req_valid && !i_pkt_req.mcast && idle && room;
  assign copy_req = (walk_state_r == WALK_COPY) && have_copy_r;
  assign empty_group = (walk_state_r == WALK_COPY) && !have_copy_r;

  assign o_adm_req_valid = copy_req || unicast_valid;
  assign adm_take = o_adm_req_valid && i_adm_req_ready;

  always_comb begin
    o_adm_req = '0;
    if (copy_req) begin
      o_adm_req.qid = copy_qid_r;
      o_adm_req.iclass = pkt_r.iclass;
      o_adm_req.cells = pkt_r.cells;
      o_adm_req.bytes = pkt_r.bytes;
      o_adm_req.ecn_capable = pkt_r.ecn_capable;
      o_adm_req.first_copy = first_copy_r;
      o_adm_req.last_copy = (rest_r == '0);
    end else begin
      o_adm_req.qid = i_pkt_req.qid;
      o_adm_req.iclass = i_pkt_req.iclass;
      o_adm_req.cells = i_pkt_req.cells;
      o_adm_req.bytes = i_pkt_req.bytes;
      o_adm_req.ecn_capable = i_pkt_req.ecn_capable;
      o_adm_req.first_copy = 1'b1;
      o_adm_req.last_copy = 1'b1;
    end
  end

  assign o_mcast_discard = empty_group;

  // walk the group entries, lowest index first
  assign load_pick = i_mcast_copy_valid & (~i_mcast_copy_valid + 1'b1);
  assign next_pick = rest_r & (~rest_r + 1'b1);

  always_comb begin
    load_qid = '0;
    next_qid = '0;
    for (int i = 0; i < MAX_COPIES; i++) begin
      if (load_pick[i]) begin
        load_qid = load_qid | i_mcast_copy_qid[i];
      end
      if (next_pick[i]) begin
        next_qid = next_qid | entry_qid_r[i];
      end
    end
  end

  always_comb begin
    walk_state_nxt = walk_state_r;
    pkt_nxt = pkt_r;
    entry_qid_nxt = entry_qid_r;
    rest_nxt = rest_r;
    copy_qid_nxt = copy_qid_r;
    have_copy_nxt = have_copy_r;
    first_copy_nxt = first_copy_r;
    unique case (walk_state_r)
      WALK_IDLE: begin
        if (pkt_take && i_pkt_req.mcast) begin
          walk_state_nxt = WALK_LOAD;
          pkt_nxt = i_pkt_req;
        end
      end
      WALK_LOAD: begin
        walk_state_nxt = WALK_COPY;
        entry_qid_nxt = i_mcast_copy_qid;
        have_copy_nxt = (i_mcast_copy_valid != '0);
        copy_qid_nxt = load_qid;
        rest_nxt = i_mcast_copy_valid & ~load_pick;
        first_copy_nxt = 1'b1;
      end
      WALK_COPY: begin
        if (!have_copy_r) begin
          walk_state_nxt = WALK_IDLE;
        end else if (adm_take) begin
          first_copy_nxt = 1'b0;
          if (rest_r == '0) begin
            walk_state_nxt = WALK_IDLE;
            have_copy_nxt  = 1'b0;
          end else begin
            copy_qid_nxt = next_qid;
            rest_nxt = rest_r & ~next_pick;
          end
        end
      end
      default: walk_state_nxt = WALK_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_state_r <= WALK_IDLE;
      pkt_r <= '0;
      rest_r <= '0;
      copy_qid_r <= '0;
      have_copy_r <= 1'b0;
      first_copy_r <= 1'b0;
    end else begin
      walk_state_r <= walk_state_nxt;
      pkt_r <= pkt_nxt;
      rest_r <= rest_nxt;
      copy_qid_r <= copy_qid_nxt;
      have_copy_r <= have_copy_nxt;
      first_copy_r <= first_copy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_qid_r <= entry_qid_nxt;
  end

  // decision pipeline; an empty group rides it without a request so answers stay in order
  always_comb begin
    slot_in = '0;
    slot_in.valid = adm_take || empty_group;
    slot_in.copy = adm_take;
    slot_in.last = !adm_take || o_adm_req.last_copy;
    slot_in.qid = o_adm_req.qid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < ADM_LAT; s++) begin
        pipe_r[s] <= '0;
      end
    end else begin
      pipe_r[0] <= slot_in;
      for (int s = 1; s < ADM_LAT; s++) begin
        pipe_r[s] <= pipe_r[s-1];
      end
    end
  end

  assign slot_out = pipe_r[ADM_LAT-1];

  always_comb begin
    in_flight = '0;
    for (int s = 0; s < ADM_LAT; s++) begin
      in_flight = in_flight + FLIGHT_W'(pipe_r[s].copy);
    end
  end

  // count admitted copies and answer ingress at the last one
  assign copy_admitted = slot_out.copy && i_adm_dec_valid && (i_adm_dec.decision != DEC_DROP);
  assign copies_now = copies_r + refcnt_t'(copy_admitted);

  always_comb begin
    copies_nxt = copies_r;
    if (slot_out.valid) begin
      copies_nxt = slot_out.last ? '0 : copies_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copies_r <= '0;
    end else begin
      copies_r <= copies_nxt;
    end
  end

  assign o_pkt_dec_valid  = slot_out.valid && slot_out.last;
  assign o_pkt_dec.admit  = (copies_now != '0);
  assign o_pkt_dec.copies = copies_now;

  // admitted copies
  always_comb begin
    copy_in.qid = slot_out.qid;
    copy_in.spill = i_adm_dec.spill;
    copy_in.pool = i_adm_dec.pool;
    copy_in.charge = i_adm_dec.charge;
    copy_in.lossless = i_adm_dec.lossless;
    copy_in.mark = (i_adm_dec.decision == DEC_MARK);
  end

  // copy FIFO in flops, also read at an offset from its head for the corrections
  assign copy_full = (copy_count == COPY_CNT_W'(COPY_DEPTH));
  assign copy_empty = (copy_count == '0);
  assign copy_count_nxt = copy_count + COPY_CNT_W'(copy_admitted) - COPY_CNT_W'(enq_take);
  assign copy_head = copy_r[copy_rd_ptr_r];
  assign correction_copy = copy_r[copy_rd_ptr_r+COPY_AW'(corrected_r)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_wr_ptr_r <= '0;
      copy_rd_ptr_r <= '0;
      copy_count <= '0;
    end else begin
      copy_wr_ptr_r <= copy_wr_ptr_r + COPY_AW'(copy_admitted);
      copy_rd_ptr_r <= copy_rd_ptr_r + COPY_AW'(enq_take);
      copy_count <= copy_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (copy_admitted) begin
      copy_r[copy_wr_ptr_r] <= copy_in;
    end
  end

  // expansion, one copy per cycle
  assign head_valid = i_end_valid && !copy_empty;
  assign first_out = (sent_r == '0);
  assign last_out = ((sent_r + 1'b1) == i_end.copies);
  assign replicated = (i_end.copies >= refcnt_t'(2));
  assign need_set = first_out && replicated && !set_done_r;
  assign need_rel = (i_end.unused_cells != '0) && (corrected_r != i_end.copies);
  assign last_correction = (corrected_r + 1'b1) == i_end.copies;

  assign o_cnt_set_valid = head_valid && need_set;
  assign o_cnt_set_cell = i_end.head.c0;
  assign o_cnt_set_copies = i_end.copies;

  // every correction of a packet is made before its first copy is queued, the last
  // one at the latest in the cycle of that enqueue
  assign o_rel_valid = head_valid && need_rel;
  always_comb begin
    o_rel = '0;
    o_rel.qid = correction_copy.qid;
    o_rel.iclass = i_end.iclass;
    o_rel.pool = correction_copy.pool;
    o_rel.charge = correction_copy.charge;
    o_rel.cells = i_end.unused_cells;
    o_rel.lossless = correction_copy.lossless;
    o_rel.class_release = (corrected_r == '0);
  end

  assign o_enq_valid = head_valid && (!need_set || i_cnt_set_ready) &&
      (!need_rel || (last_correction && i_rel_ready));
  assign enq_take = o_enq_valid && i_enq_ready;
  assign o_end_ready = enq_take && last_out;

  always_comb begin
    o_enq = '0;
    o_enq.qid = copy_head.qid;
    o_enq.spill = copy_head.spill;
    o_enq.desc.head = i_end.head;
    o_enq.desc.bytes = i_end.bytes;
    o_enq.desc.cells = i_end.cells;
    o_enq.desc.iclass = i_end.iclass;
    o_enq.desc.pool = copy_head.pool;
    o_enq.desc.charge = copy_head.charge;
    o_enq.desc.lossless = copy_head.lossless;
    o_enq.desc.mark = copy_head.mark;
    o_enq.desc.err = i_end.err;
    o_enq.desc.mcast = replicated;
    o_enq.desc.class_last = !replicated;
  end

  always_comb begin
    sent_nxt = sent_r;
    set_done_nxt = set_done_r;
    corrected_nxt = corrected_r;
    if (o_cnt_set_valid && i_cnt_set_ready) begin
      set_done_nxt = 1'b1;
    end
    if (o_rel_valid && i_rel_ready) begin
      corrected_nxt = corrected_r + 1'b1;
    end
    if (enq_take) begin
      if (last_out) begin
        sent_nxt = '0;
        set_done_nxt = 1'b0;
        corrected_nxt = '0;
      end else begin
        sent_nxt = sent_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= '0;
      set_done_r <= 1'b0;
      corrected_r <= '0;
    end else begin
      sent_r <= sent_nxt;
      set_done_r <= set_done_nxt;
      corrected_r <= corrected_nxt;
    end
  end

  // the drop reason only goes to the counters; the full flag is read by an assertion
  logic unused_signals;
  assign unused_signals = ^{i_adm_dec.reason, copy_full, correction_copy.spill, correction_copy.mark};

`ifndef SYNTHESIS
  initial begin
    a_table_timing :
    assert (MCAST_TABLE_LAT == 1 && MCAST_DEC_OFFSET == 2)
    else $fatal(1, "sht_mcast: load state assumes a one-cycle table read");
    a_copy_depth :
    assert (COPY_DEPTH == 2 ** COPY_AW)
    else $fatal(1, "sht_mcast: copy FIFO pointers wrap at a power of two");
  end

  a_dec_when_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_adm_dec_valid == (slot_out.valid && slot_out.copy))
  else $error("sht_mcast: decision not where the pipeline expects it");
  a_slot_only_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_in.copy |-> i_adm_req_ready);
  // attempts that start in a reset cycle are not disabled by the simulator, so the
  // hold checks sample reset in their antecedent as well
  a_copy_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && copy_req && !i_adm_req_ready |=> copy_req && $stable(
      o_adm_req
  ));
  a_adm_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_adm_req_valid && !i_adm_req_ready |=> o_adm_req_valid && $stable(
      o_adm_req
  ));
  a_no_request_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_req |-> !o_pkt_req_ready);
  a_copy_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_admitted |-> !copy_full);
  a_copies_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_end_valid |-> i_end.copies != '0 && 32'(copy_count) + 32'(sent_r) >= 32'(i_end.copies));
  a_enq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_enq_valid && !i_enq_ready |=> o_enq_valid && $stable(
      o_enq
  ));
  a_rel_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_rel_valid && !i_rel_ready |=> o_rel_valid && $stable(
      o_rel
  ));
  a_set_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_cnt_set_valid && !i_cnt_set_ready |=> o_cnt_set_valid && $stable(
      o_cnt_set_cell
  ) && $stable(
      o_cnt_set_copies
  ));
  a_no_copy_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enq_take |-> !copy_empty);
  a_corrections_before_first_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enq_take && i_end.unused_cells != '0 |-> corrected_r == i_end.copies || (last_correction && o_rel_valid && i_rel_ready));
  a_set_before_first_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enq_take && first_out && replicated |-> set_done_r || (o_cnt_set_valid && i_cnt_set_ready));
`endif

endmodule
