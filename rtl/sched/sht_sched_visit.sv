module sht_sched_visit
  import sht_pkg::*;
  import sht_sched_pkg::*;
#(
    parameter  int unsigned QUEUE_COUNT = sht_pkg::NUM_QUEUES,
    localparam int unsigned QUEUE_W     = $clog2(QUEUE_COUNT)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic    [ NUM_ECLASS-1:0] i_request,
    input  logic                      i_commit,
    input  logic                      i_stop,
    input  logic    [    QUEUE_W-1:0] i_pointer    [NUM_ECLASS],
    input  qid_t                      i_base       [NUM_ECLASS],
    input  logic    [        QID_W:0] i_limit      [NUM_ECLASS],
    input  logic    [QUEUE_COUNT-1:0] i_backlog,
    input  logic    [QUEUE_COUNT-1:0] i_busy,
    input  logic    [QUEUE_COUNT-1:0] i_strict,
    input  logic    [QUEUE_COUNT-1:0] i_cover,
    input  logic    [QUEUE_COUNT-1:0] i_big,
    input  logic    [QUEUE_COUNT-1:0] i_known,
    output logic                      o_start,
    output eclass_t                   o_start_class,
    output logic                      o_valid,
    output eclass_t                   o_class,
    output visit_e                    o_kind,
    output logic    [    QUEUE_W-1:0] o_qid,
    output logic                      o_seen,
    output logic    [QUEUE_COUNT-1:0] o_weighted,
    output logic    [    QUEUE_W-1:0] o_pointer
);

  typedef logic [NUM_ECLASS-1:0] class_set_t;
  typedef logic [QUEUE_COUNT-1:0] queue_set_t;
  typedef logic [QUEUE_W-1:0] queue_t;

  function automatic class_set_t rr_grant(class_set_t request, class_set_t above_last);
    class_set_t masked;
    class_set_t pick;
    class_set_t grant;
    masked = request & above_last;
    pick   = (|masked) ? masked : request;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      grant[e] = pick[e] && (pick & class_set_t'((64'd1 << e) - 1)) == '0;
    end
    return grant;
  endfunction

  function automatic class_set_t rr_above(class_set_t grant);
    class_set_t above;
    above[0] = 1'b0;
    for (int e = 1; e < NUM_ECLASS; e++) begin
      above[e] = above[e-1] | grant[e-1];
    end
    return above;
  endfunction

  class_set_t above_r;
  class_set_t grant;
  logic v0_valid;
  eclass_t v0_class;
  queue_set_t v0_eligible;
  queue_set_t v0_strict;
  queue_set_t v0_weighted;
  queue_set_t v0_cover;
  logic v0_slow;
  queue_t v0_from;
  logic [QID_W:0] v0_base;
  logic [QID_W:0] v0_limit;
  logic v1_valid_r;
  eclass_t v1_class_r;
  logic v1_slow_r;
  queue_set_t v1_weighted_r;
  queue_t v1_pointer_r;
  logic strict_found;
  queue_t strict_qid;
  logic weighted_found;
  queue_t weighted_qid;
  logic cover_found;
  queue_t cover_qid;
  logic v1_seen;
  visit_e v1_kind;
  queue_t v1_qid;

  // visit stage 0: one class, its queue sets and three find-first-set searches
  always_comb begin
    grant = rr_grant(i_request, above_r);
    v0_valid = |i_request;
    v0_class = '0;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      if (grant[e]) begin
        v0_class = v0_class | eclass_t'(e);
      end
    end
    v0_from  = '0;
    v0_base  = '0;
    v0_limit = '0;
    for (int e = 0; e < NUM_ECLASS; e++) begin
      if (grant[e]) begin
        v0_from  = v0_from | (i_pointer[e] - 1'b1);
        v0_base  = v0_base | (QID_W + 1)'(i_base[e]);
        v0_limit = v0_limit | i_limit[e];
      end
    end
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      v0_eligible[q] = (QID_W + 1)'(q) >= v0_base && (QID_W + 1)'(q) < v0_limit && i_backlog[q]
          && !i_busy[q];
    end
    v0_strict   = v0_eligible & i_strict;
    v0_weighted = v0_eligible & ~i_strict;
    v0_cover    = v0_weighted & i_cover;
    v0_slow     = |(v0_weighted & ~(i_big & i_known));
  end

  sht_sched_ffs #(
      .QUEUE_COUNT(QUEUE_COUNT)
  ) u_ffs_strict (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (v0_valid),
      .i_last     ('1),
      .i_candidate(v0_strict),
      .o_valid    (),
      .o_found    (strict_found),
      .o_qid      (strict_qid)
  );

  sht_sched_ffs #(
      .QUEUE_COUNT(QUEUE_COUNT)
  ) u_ffs_weighted (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (v0_valid),
      .i_last     (v0_from),
      .i_candidate(v0_weighted),
      .o_valid    (),
      .o_found    (weighted_found),
      .o_qid      (weighted_qid)
  );

  sht_sched_ffs #(
      .QUEUE_COUNT(QUEUE_COUNT)
  ) u_ffs_cover (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (v0_valid),
      .i_last     (v0_from),
      .i_candidate(v0_cover),
      .o_valid    (),
      .o_found    (cover_found),
      .o_qid      (cover_qid)
  );

  // visit stage 1: kind of visit and the reads for the chosen queue
  always_comb begin
    v1_kind = VISIT_NONE;
    v1_qid  = weighted_qid;
    if (strict_found) begin
      v1_kind = VISIT_STRICT;
      v1_qid  = strict_qid;
    end else if (weighted_found && v1_slow_r) begin
      v1_kind = VISIT_SLOW;
    end else if (cover_found) begin
      v1_kind = VISIT_COVER;
      v1_qid  = cover_qid;
    end else if (weighted_found) begin
      v1_kind = VISIT_ROUND;
    end
    v1_seen = v1_valid_r && v1_kind != VISIT_NONE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= '1;
      v1_valid_r <= 1'b0;
    end else begin
      if (v0_valid && !i_commit && !i_stop) begin
        above_r <= rr_above(grant);
      end
      v1_valid_r <= v0_valid && !i_commit && !i_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    v1_class_r <= v0_class;
    v1_slow_r <= v0_slow;
    v1_weighted_r <= v0_weighted;
    v1_pointer_r <= v0_from + 1'b1;
  end

  assign o_start = v0_valid && !i_stop;
  assign o_start_class = v0_class;
  assign o_valid = v1_valid_r;
  assign o_class = v1_class_r;
  assign o_kind = v1_kind;
  assign o_qid = v1_qid;
  assign o_seen = v1_seen;
  assign o_weighted = v1_weighted_r;
  assign o_pointer = v1_pointer_r;

`ifndef SYNTHESIS
  logic v1_any_r;

  always_ff @(posedge i_clk) begin
    v1_any_r <= |v0_eligible;
  end

  a_one_visit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant) && (v0_valid == |grant))
  else $error("sht_sched_visit: visit grant is not one class");

  a_found_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      v1_valid_r && v1_kind == VISIT_NONE |-> !v1_any_r)
  else $error("sht_sched_visit: class %0d has queues but the visit found none", v1_class_r);
`endif

endmodule
