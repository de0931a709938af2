module sht_mcast
  import sht_pkg::*;
#(
    parameter int unsigned COPY_DEPTH = 64,
    parameter int unsigned QID_COPIES = 3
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

    // admission, with a copy of the queue for each group of its loads
    output logic                      o_adm_req_valid,
    output adm_req_t                  o_adm_req,
    output qid_t     [QID_COPIES-1:0] o_adm_req_qid_copy,
    input  logic                      i_adm_req_ready,
    input  logic                      i_adm_dec_valid,
    input  adm_dec_t                  i_adm_dec,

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
  localparam int unsigned FLIGHT_W = $clog2(ADM_LAT + 1);
  localparam int unsigned ENTRY_CNT_W = $clog2(MAX_COPIES + 1);
  localparam int unsigned GROUPS = MAX_COPIES + 1;
  localparam int unsigned PKT_GROUP = MAX_COPIES;

  // one slot of the decision pipeline; copy is set when admission took a request
  typedef struct packed {
    logic valid;
    logic copy;
    logic last;
    qid_t qid;
  } slot_t;

  // accept
  logic pkt_take;
  logic take_direct;
  logic take_load;
  logic claim_ok;
  logic [COPY_CNT_W-1:0] claim_r;
  logic [COPY_CNT_W-1:0] claim_nxt;
  logic [COPY_CNT_W-1:0] claim_add;
  logic [COPY_CNT_W-1:0] claim_free;
  logic [ENTRY_CNT_W-1:0] entry_count;

  // load stage: a packet waiting for the walk, or a group whose entries are on the table port
  logic load_valid_r;
  logic load_fresh_r;
  pkt_req_t load_pkt_r;
  qid_t load_qid_r[MAX_COPIES];
  logic [MAX_COPIES-1:0] load_mask_r;
  logic load_valid_nxt;
  logic load_fresh_nxt;
  logic load_move;
  logic load_fill;

  // walk source
  pkt_req_t src_pkt;
  qid_t src_qid[MAX_COPIES];
  logic [MAX_COPIES-1:0] src_mask;
  logic [MAX_COPIES-1:0] src_pick;
  qid_t src_first;

  // walk stage, one request per copy from registers
  logic walk_valid_r;
  logic have_copy_r;
  logic first_copy_r;
  pkt_req_t pkt_r;
  qid_t entry_qid_r[MAX_COPIES];
  logic [MAX_COPIES-1:0] rest_r;
  logic [MAX_COPIES-1:0] next_pick;
  qid_t next_qid;
  qid_t copy_qid;
  logic walk_load;
  logic walk_step;
  logic walk_last;
  logic walk_done;
  logic walk_free;
  logic adm_take;
  logic empty_take;

  // The selects and enables of the two stages are copied per group of registers (one
  // group per entry and one for the packet), and the queue per load group of
  // admission. Synthesis keeps the copies apart, so no enable or queue net drives
  // every register or RAM macro behind it.
  (* keep *) logic [GROUPS-1:0] load_valid_copy_r;
  (* keep *) logic [MAX_COPIES-1:0] load_fresh_copy_r;
  (* dont_touch *) logic [GROUPS-1:0] walk_load_copy;
  (* dont_touch *) logic [GROUPS-1:0] load_take_copy;
  (* dont_touch *) logic [MAX_COPIES-1:0] load_fill_copy;
  (* dont_touch *) logic [QID_COPIES:0] qid_load_copy;
  (* dont_touch *) logic [QID_COPIES:0] qid_step_copy;
  (* keep *) qid_t [QID_COPIES:0] qid_copy_r;

  // decision pipeline
  slot_t slot_in;
  slot_t pipe_r[ADM_LAT];
  slot_t slot_out;
  logic [FLIGHT_W-1:0] in_flight;
  logic copy_admitted;
  logic copy_dropped;
  refcnt_t copies_r;
  refcnt_t copies_nxt;
  refcnt_t copies_now;
  sht_mcast_pkg::copy_t copy_in;

  // expansion
  logic copy_pop;
  logic [COPY_CNT_W-1:0] copy_count;

  // accept; a packet goes to the load stage, or straight to the walk when it is a
  // unicast packet with nothing ahead of it
  assign load_move = load_valid_r && walk_free;
  assign claim_ok = (32'(claim_r) + MAX_COPIES) <= COPY_DEPTH;
  assign o_pkt_req_ready = claim_ok && (!load_valid_r || walk_free);
  assign pkt_take = i_pkt_req_valid && o_pkt_req_ready;
  assign take_direct = pkt_take && !i_pkt_req.mcast && !load_valid_r && walk_free;
  assign take_load = pkt_take && !take_direct;

  assign o_mcast_rd_valid = pkt_take && i_pkt_req.mcast;
  assign o_mcast_rd_group = i_pkt_req.group;

  // load stage
  assign load_fill = load_fresh_r && !load_move && !take_load;

  always_comb begin
    load_valid_nxt = load_valid_r;
    if (take_load) begin
      load_valid_nxt = 1'b1;
    end else if (load_move) begin
      load_valid_nxt = 1'b0;
    end
  end

  assign load_fresh_nxt = take_load && i_pkt_req.mcast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r <= 1'b0;
      load_fresh_r <= 1'b0;
      load_valid_copy_r <= '0;
      load_fresh_copy_r <= '0;
    end else begin
      load_valid_r <= load_valid_nxt;
      load_fresh_r <= load_fresh_nxt;
      load_valid_copy_r <= {GROUPS{load_valid_nxt}};
      load_fresh_copy_r <= {MAX_COPIES{load_fresh_nxt}};
    end
  end

  assign load_take_copy = {GROUPS{take_load}};
  assign load_fill_copy = {MAX_COPIES{load_fill}};

  // A unicast packet in the load stage is a group of one entry. The entries of a
  // group are taken from the table port in the cycle after the read.
  for (genvar i = 0; i < MAX_COPIES; i++) begin : g_entry
    always_ff @(posedge i_clk) begin
      if (load_take_copy[i]) begin
        load_qid_r[i]  <= i_pkt_req.qid;
        load_mask_r[i] <= (i == 0) && !i_pkt_req.mcast;
      end else if (load_fill_copy[i]) begin
        load_qid_r[i]  <= i_mcast_copy_qid[i];
        load_mask_r[i] <= i_mcast_copy_valid[i];
      end
    end

    always_comb begin
      src_qid[i]  = i_pkt_req.qid;
      src_mask[i] = (i == 0);
      if (load_valid_copy_r[i]) begin
        src_qid[i]  = load_fresh_copy_r[i] ? i_mcast_copy_qid[i] : load_qid_r[i];
        src_mask[i] = load_fresh_copy_r[i] ? i_mcast_copy_valid[i] : load_mask_r[i];
      end
    end

    always_ff @(posedge i_clk) begin
      if (walk_load_copy[i]) begin
        entry_qid_r[i] <= src_qid[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_take_copy[PKT_GROUP]) begin
      load_pkt_r <= i_pkt_req;
    end
    if (walk_load_copy[PKT_GROUP]) begin
      pkt_r <= src_pkt;
    end
  end

  assign src_pkt   = load_valid_copy_r[PKT_GROUP] ? load_pkt_r : i_pkt_req;

  // lowest entry first
  assign src_pick  = src_mask & (~src_mask + 1'b1);
  assign next_pick = rest_r & (~rest_r + 1'b1);

  always_comb begin
    src_first = '0;
    next_qid  = '0;
    for (int i = 0; i < MAX_COPIES; i++) begin
      if (src_pick[i]) begin
        src_first = src_first | src_qid[i];
      end
      if (next_pick[i]) begin
        next_qid = next_qid | entry_qid_r[i];
      end
    end
  end

  // walk; a group with no entry takes one slot without a request
  assign o_adm_req_valid = walk_valid_r && have_copy_r;
  assign adm_take = o_adm_req_valid && i_adm_req_ready;
  assign empty_take = walk_valid_r && !have_copy_r && i_adm_req_ready;
  assign walk_last = (rest_r == '0);
  assign walk_done = (adm_take && walk_last) || empty_take;
  assign walk_free = !walk_valid_r || walk_done;
  assign walk_load = load_move || take_direct;
  assign walk_step = adm_take && !walk_last;

  assign walk_load_copy = {GROUPS{walk_load}};
  assign qid_load_copy = {(QID_COPIES + 1) {walk_load}};
  assign qid_step_copy = {(QID_COPIES + 1) {walk_step}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_valid_r <= 1'b0;
      have_copy_r  <= 1'b0;
      first_copy_r <= 1'b0;
      rest_r       <= '0;
    end else if (walk_load_copy[PKT_GROUP]) begin
      walk_valid_r <= 1'b1;
      have_copy_r  <= (src_mask != '0);
      first_copy_r <= 1'b1;
      rest_r       <= src_mask & ~src_pick;
    end else if (walk_done) begin
      walk_valid_r <= 1'b0;
      have_copy_r  <= 1'b0;
    end else if (walk_step) begin
      first_copy_r <= 1'b0;
      rest_r       <= rest_r & ~next_pick;
    end
  end

  // the last copy feeds the decision pipeline, the others admission's loads
  for (genvar k = 0; k <= QID_COPIES; k++) begin : g_qid
    always_ff @(posedge i_clk) begin
      if (qid_load_copy[k]) begin
        qid_copy_r[k] <= src_first;
      end else if (qid_step_copy[k]) begin
        qid_copy_r[k] <= next_qid;
      end
    end
  end

  assign copy_qid = qid_copy_r[QID_COPIES];

  always_comb begin
    o_adm_req = '0;
    o_adm_req.qid = copy_qid;
    o_adm_req.iclass = pkt_r.iclass;
    o_adm_req.cells = pkt_r.cells;
    o_adm_req.bytes = pkt_r.bytes;
    o_adm_req.ecn_capable = pkt_r.ecn_capable;
    o_adm_req.first_copy = first_copy_r;
    o_adm_req.last_copy = walk_last;
  end

  assign o_adm_req_qid_copy = qid_copy_r[QID_COPIES-1:0];
  assign o_mcast_discard = empty_take;

  // Copies are claimed in the copy FIFO at the accept, seven for a group until its
  // entries are known, so that no decision ever waits for room.
  always_comb begin
    entry_count = '0;
    for (int i = 0; i < MAX_COPIES; i++) begin
      entry_count = entry_count + ENTRY_CNT_W'(i_mcast_copy_valid[i]);
    end
  end

  assign claim_add = !pkt_take ? '0 : i_pkt_req.mcast ? COPY_CNT_W'(MAX_COPIES) : COPY_CNT_W'(1);
  assign claim_free = (load_fresh_r ? COPY_CNT_W'(MAX_COPIES) - COPY_CNT_W'(entry_count) : '0) +
      COPY_CNT_W'(copy_dropped) + COPY_CNT_W'(copy_pop);
  assign claim_nxt = claim_r + claim_add - claim_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_r <= '0;
    end else begin
      claim_r <= claim_nxt;
    end
  end

  // decision pipeline; an empty group rides it without a request so answers stay in order
  always_comb begin
    slot_in = '0;
    slot_in.valid = adm_take || empty_take;
    slot_in.copy = adm_take;
    slot_in.last = !adm_take || walk_last;
    slot_in.qid = copy_qid;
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
  assign copy_dropped = slot_out.copy && !copy_admitted;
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

  always_comb begin
    copy_in.qid = slot_out.qid;
    copy_in.spill = i_adm_dec.spill;
    copy_in.pool = i_adm_dec.pool;
    copy_in.charge = i_adm_dec.charge;
    copy_in.lossless = i_adm_dec.lossless;
    copy_in.mark = (i_adm_dec.decision == DEC_MARK);
  end

  sht_mcast_expand #(
      .COPY_DEPTH(COPY_DEPTH)
  ) u_expand (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_copy_valid    (copy_admitted),
      .i_copy          (copy_in),
      .o_copy_pop      (copy_pop),
      .o_copy_count    (copy_count),
      .i_end_valid     (i_end_valid),
      .i_end           (i_end),
      .o_end_ready     (o_end_ready),
      .o_rel_valid     (o_rel_valid),
      .o_rel           (o_rel),
      .i_rel_ready     (i_rel_ready),
      .o_cnt_set_valid (o_cnt_set_valid),
      .o_cnt_set_cell  (o_cnt_set_cell),
      .o_cnt_set_copies(o_cnt_set_copies),
      .i_cnt_set_ready (i_cnt_set_ready),
      .o_enq_valid     (o_enq_valid),
      .o_enq           (o_enq),
      .i_enq_ready     (i_enq_ready)
  );

  // the drop reason only goes to the counters; the copy count is read by an assertion
  logic unused_signals;
  assign unused_signals = ^{i_adm_dec.reason, pkt_r.mcast, pkt_r.group, pkt_r.qid, copy_count};

`ifndef SYNTHESIS
  logic [COPY_CNT_W+1:0] walk_claim;
  logic [COPY_CNT_W+1:0] load_claim;
  logic [COPY_CNT_W+1:0] rest_count;

  always_comb begin
    rest_count = '0;
    for (int i = 0; i < MAX_COPIES; i++) begin
      rest_count = rest_count + (COPY_CNT_W + 2)'(rest_r[i]);
    end
    walk_claim = (walk_valid_r && have_copy_r) ? rest_count + 1'b1 : '0;
    load_claim = '0;
    if (load_valid_r) begin
      load_claim = load_fresh_r ? (COPY_CNT_W + 2)'(MAX_COPIES) : '0;
      for (int i = 0; i < MAX_COPIES; i++) begin
        load_claim = load_claim + (COPY_CNT_W + 2)'(!load_fresh_r && load_mask_r[i]);
      end
    end
  end

  initial begin
    a_table_timing :
    assert (MCAST_TABLE_LAT == 1 && MCAST_DEC_OFFSET == 2 && UCAST_DEC_OFFSET == 1)
    else $fatal(1, "sht_mcast: load stage assumes a one-cycle table read");
  end

  a_claim_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(claim_r) == 32'(copy_count) + 32'(in_flight) + 32'(walk_claim) + 32'(load_claim))
  else $error("sht_mcast: copy claims do not match the copies held");
  a_claim_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(claim_r) <= COPY_DEPTH);
  a_dec_when_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_adm_dec_valid == (slot_out.valid && slot_out.copy))
  else $error("sht_mcast: decision not where the pipeline expects it");
  a_slot_only_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_in.copy |-> i_adm_req_ready);
  // attempts that start in a reset cycle are not disabled by the simulator, so the
  // hold checks sample reset in their antecedent as well
  a_adm_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_adm_req_valid && !i_adm_req_ready |=> o_adm_req_valid && $stable(
      o_adm_req
  ));
  a_register_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_valid_copy_r == {GROUPS{load_valid_r}} && load_fresh_copy_r == {MAX_COPIES{load_fresh_r}}
      && (!walk_valid_r || qid_copy_r == {(QID_COPIES + 1) {copy_qid}}));
  a_qid_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_adm_req_valid || o_adm_req_qid_copy == {QID_COPIES{o_adm_req.qid}});
  a_walk_fed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_valid_r && !load_fresh_r |-> walk_valid_r);
  a_no_interleave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_direct |-> !load_valid_r && !(walk_valid_r && !walk_done));
`endif

endmodule
