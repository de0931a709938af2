module sht_sched_pick
  import sht_pkg::*;
  import sht_sched_pkg::*;
#(
    parameter  int unsigned CHILDREN = 8,
    localparam int unsigned INDEX_W  = $clog2(CHILDREN)
) (
    input  logic       [CHILDREN-1:0] i_eligible,
    input  logic       [CHILDREN-1:0] i_blocked,
    input  logic       [CHILDREN-1:0] i_strict,
    input  logic                      i_charge,
    input  logic                      i_may_wait,
    input  logic       [CHILDREN-1:0] i_brief,
    input  deficit_t                  i_deficit [CHILDREN],
    input  deficit_t                  i_spend   [CHILDREN],
    input  qbytes_t                   i_quantum [CHILDREN],
    input  pkt_bytes_t                i_size    [CHILDREN],
    input  pkt_bytes_t                i_alt_size,
    input  logic       [CHILDREN-1:0] i_use_alt,
    input  logic       [ INDEX_W-1:0] i_pointer,
    output logic                      o_select,
    output logic       [ INDEX_W-1:0] o_index,
    output logic                      o_changed,
    output deficit_t                  o_deficit [CHILDREN],
    output logic       [CHILDREN-1:0] o_touched,
    output logic       [ INDEX_W-1:0] o_pointer
);

  logic held_select;
  logic [INDEX_W-1:0] held_index;
  logic held_changed;
  logic held_stalled;
  logic held_brief;
  deficit_t held_deficit[CHILDREN];
  logic [CHILDREN-1:0] held_touched;
  logic [INDEX_W-1:0] held_pointer;
  logic free_select;
  logic [INDEX_W-1:0] free_index;
  logic free_changed;
  deficit_t free_deficit[CHILDREN];
  logic [CHILDREN-1:0] free_touched;
  logic [INDEX_W-1:0] free_pointer;

  // blocked children keep their place in the round
  sht_sched_drr #(
      .CHILDREN(CHILDREN)
  ) u_held (
      .i_eligible(i_eligible),
      .i_blocked (i_blocked),
      .i_strict  (i_strict),
      .i_charge  (i_charge),
      .i_deficit (i_deficit),
      .i_spend   (i_spend),
      .i_quantum (i_quantum),
      .i_size    (i_size),
      .i_alt_size(i_alt_size),
      .i_use_alt (i_use_alt),
      .i_pointer (i_pointer),
      .o_select  (held_select),
      .o_index   (held_index),
      .o_strict  (),
      .o_changed (held_changed),
      .o_stalled (held_stalled),
      .o_deficit (held_deficit),
      .o_touched (held_touched),
      .o_pointer (held_pointer)
  );

  // When the blocked child is next and no free child already covers, the round goes on without
  // it unless the caller can wait or the child is blocked for a cycle or two only, so the level
  // never idles long while a free child has a packet.
  sht_sched_drr #(
      .CHILDREN(CHILDREN)
  ) u_free (
      .i_eligible(i_eligible),
      .i_blocked ('0),
      .i_strict  (i_strict),
      .i_charge  (i_charge),
      .i_deficit (i_deficit),
      .i_spend   (i_spend),
      .i_quantum (i_quantum),
      .i_size    (i_size),
      .i_alt_size(i_alt_size),
      .i_use_alt (i_use_alt),
      .i_pointer (i_pointer),
      .o_select  (free_select),
      .o_index   (free_index),
      .o_strict  (),
      .o_changed (free_changed),
      .o_stalled (),
      .o_deficit (free_deficit),
      .o_touched (free_touched),
      .o_pointer (free_pointer)
  );

  always_comb begin
    held_brief = 1'b0;
    for (int c = 0; c < CHILDREN; c++) begin
      if (held_index == INDEX_W'(c)) begin
        held_brief = i_brief[c];
      end
    end
    if (held_stalled && !i_may_wait && !held_brief) begin
      o_select  = free_select;
      o_index   = free_index;
      o_changed = free_changed;
      o_deficit = free_deficit;
      o_touched = free_touched;
      o_pointer = free_pointer;
    end else begin
      o_select  = held_select;
      o_index   = held_index;
      o_changed = held_changed;
      o_deficit = held_deficit;
      o_touched = held_touched;
      o_pointer = held_pointer;
    end
  end

endmodule
