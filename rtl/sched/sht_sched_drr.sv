module sht_sched_drr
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
    input  deficit_t                  i_deficit [CHILDREN],
    input  deficit_t                  i_spend   [CHILDREN],
    input  qbytes_t                   i_quantum [CHILDREN],
    input  pkt_bytes_t                i_size    [CHILDREN],
    input  pkt_bytes_t                i_alt_size,
    input  logic       [CHILDREN-1:0] i_use_alt,
    input  logic       [ INDEX_W-1:0] i_pointer,
    output logic                      o_select,
    output logic       [ INDEX_W-1:0] o_index,
    output logic                      o_strict,
    output logic                      o_changed,
    output logic                      o_stalled,
    output deficit_t                  o_deficit [CHILDREN],
    output logic       [CHILDREN-1:0] o_touched,
    output logic       [ INDEX_W-1:0] o_pointer
);

  logic [CHILDREN-1:0] strict_set;
  logic [CHILDREN-1:0] weighted;
  logic [CHILDREN-1:0] available;
  logic [CHILDREN-1:0] fill_now;
  logic [CHILDREN-1:0] first_fill;
  logic chosen_blocked;
  logic [CHILDREN-1:0] cover_now;
  logic [CHILDREN-1:0] cover_next;
  logic [CHILDREN-1:0] from_pointer;
  logic [CHILDREN-1:0] ahead[CHILDREN];
  logic [CHILDREN-1:0] first_now;
  logic [CHILDREN-1:0] first_next;
  logic [CHILDREN-1:0] last_weighted;
  deficit_t plus_one[CHILDREN];
  deficit_t kept[CHILDREN];
  deficit_t kept_one[CHILDREN];
  deficit_t kept_two[CHILDREN];
  deficit_t less_now[CHILDREN];
  deficit_t less_next[CHILDREN];
  deficit_t own_less_now[CHILDREN];
  deficit_t own_less_next[CHILDREN];
  deficit_t alt_less_now[CHILDREN];
  deficit_t alt_less_next[CHILDREN];
  logic [CHILDREN-1:0] own_now;
  logic [CHILDREN-1:0] own_next;
  logic [CHILDREN-1:0] alt_now;
  logic [CHILDREN-1:0] alt_next;

  // round-robin order starts at the pointer and wraps
  always_comb begin
    for (int c = 0; c < CHILDREN; c++) begin
      from_pointer[c] = INDEX_W'(c) >= i_pointer;
    end
    for (int c = 0; c < CHILDREN; c++) begin
      for (int b = 0; b < CHILDREN; b++) begin
        ahead[c][b] = (from_pointer[b] && !from_pointer[c])
            || (from_pointer[b] == from_pointer[c] && b < c);
      end
    end
  end

  // Children whose deficit covers now, or after one more quantum. Both sizes are compared and
  // charged ahead, so a late i_use_alt only steers muxes. The compares read the deficits as they
  // stand, and every value written has a launch's spend taken off beside them, so no subtract
  // follows the select.
  always_comb begin
    strict_set = i_eligible & i_strict;
    weighted   = (i_eligible | i_blocked) & ~i_strict;
    available  = i_eligible & ~i_strict;
    for (int c = 0; c < CHILDREN; c++) begin
      plus_one[c] = i_deficit[c] + DEFICIT_W'(i_quantum[c]);
      kept[c] = i_deficit[c] - i_spend[c];
      kept_one[c] = i_deficit[c] + DEFICIT_W'(i_quantum[c]) - i_spend[c];
      kept_two[c] = i_deficit[c] + (DEFICIT_W'(i_quantum[c]) << 1) - i_spend[c];
      own_now[c] = i_deficit[c] >= DEFICIT_W'(i_size[c]);
      own_next[c] = plus_one[c] >= DEFICIT_W'(i_size[c]);
      alt_now[c] = i_deficit[c] >= DEFICIT_W'(i_alt_size);
      alt_next[c] = plus_one[c] >= DEFICIT_W'(i_alt_size);
      own_less_now[c] = i_deficit[c] - DEFICIT_W'(i_size[c]);
      own_less_next[c] = plus_one[c] - DEFICIT_W'(i_size[c]);
      alt_less_now[c] = i_deficit[c] - DEFICIT_W'(i_alt_size);
      alt_less_next[c] = plus_one[c] - DEFICIT_W'(i_alt_size);
      less_now[c] = (i_use_alt[c] ? alt_less_now[c] : own_less_now[c]) - i_spend[c];
      less_next[c] = (i_use_alt[c] ? alt_less_next[c] : own_less_next[c]) - i_spend[c];
      cover_now[c] = weighted[c] && (i_use_alt[c] ? alt_now[c] : own_now[c]);
      cover_next[c] = weighted[c] && (i_use_alt[c] ? alt_next[c] : own_next[c]);
    end
    for (int c = 0; c < CHILDREN; c++) begin
      first_now[c]  = cover_now[c] && (cover_now & ahead[c]) == '0;
      first_next[c] = cover_next[c] && (cover_next & ahead[c]) == '0;
      fill_now[c]   = cover_now[c] && available[c];
    end
    for (int c = 0; c < CHILDREN; c++) begin
      first_fill[c] = fill_now[c] && (fill_now & ahead[c]) == '0;
      last_weighted[c] = weighted[c];
      for (int b = 0; b < CHILDREN; b++) begin
        if (weighted[b] && ahead[b][c]) begin
          last_weighted[c] = 1'b0;
        end
      end
    end
  end

  // The repeat loop is resolved in one step when some child covers within one added quantum:
  // children passed over in the first round get one quantum and those passed over twice get two.
  // Otherwise one full round is added and the search goes on in the next cycle. A blocked child
  // (held, or launched in the last cycle) keeps its place in the round; when the loop would
  // choose it, the first available child that already covers is taken instead and nothing else
  // changes, so the blocked child is chosen again once it is free.
  always_comb begin
    o_select = 1'b0;
    o_index = '0;
    o_strict = 1'b0;
    o_changed = 1'b0;
    o_pointer = i_pointer;
    o_deficit = kept;
    chosen_blocked = 1'b0;
    if (strict_set != '0) begin
      o_select = 1'b1;
      o_strict = 1'b1;
      for (int c = CHILDREN - 1; c >= 0; c--) begin
        if (strict_set[c]) begin
          o_index = INDEX_W'(c);
        end
      end
    end else if (cover_now != '0) begin
      for (int c = 0; c < CHILDREN; c++) begin
        if (first_now[c]) begin
          o_index = INDEX_W'(c);
          chosen_blocked = !available[c];
          o_pointer = INDEX_W'(c);
          for (int b = 0; b < CHILDREN; b++) begin
            if (weighted[b] && ahead[c][b]) begin
              o_deficit[b] = kept_one[b];
            end
          end
        end
      end
      o_select  = !chosen_blocked;
      o_changed = !chosen_blocked;
    end else if (cover_next != '0) begin
      for (int c = 0; c < CHILDREN; c++) begin
        if (first_next[c]) begin
          o_index = INDEX_W'(c);
          chosen_blocked = !available[c];
          o_pointer = INDEX_W'(c);
          for (int b = 0; b < CHILDREN; b++) begin
            if (weighted[b]) begin
              o_deficit[b] = ahead[c][b] ? kept_two[b] : kept_one[b];
            end
          end
        end
      end
      o_select  = !chosen_blocked;
      o_changed = !chosen_blocked;
    end else if (weighted != '0) begin
      o_changed = 1'b1;
      for (int c = 0; c < CHILDREN; c++) begin
        if (weighted[c]) begin
          o_deficit[c] = kept_one[c];
        end
        if (last_weighted[c]) begin
          o_pointer = (c == CHILDREN - 1) ? '0 : INDEX_W'(c + 1);
        end
      end
    end

    // fill the place of a blocked child
    o_stalled = chosen_blocked && fill_now == '0;
    if (chosen_blocked) begin
      o_pointer = i_pointer;
      o_deficit = kept;
      for (int c = 0; c < CHILDREN; c++) begin
        if (first_fill[c]) begin
          o_select  = 1'b1;
          o_changed = 1'b1;
          o_index   = INDEX_W'(c);
        end
      end
    end

    // children whose deficit this step writes
    o_touched = '0;
    if (o_changed) begin
      o_touched = weighted;
      if (chosen_blocked) begin
        o_touched = '0;
      end
    end

    // a launch charges the chosen weighted child at once, from differences formed beside the search
    if (i_charge && o_select && !o_strict) begin
      o_changed = 1'b1;
      for (int c = 0; c < CHILDREN; c++) begin
        if (o_index == INDEX_W'(c)) begin
          o_deficit[c] = (cover_now != '0 || chosen_blocked) ? less_now[c] : less_next[c];
          o_touched[c] = 1'b1;
        end
      end
    end
  end

endmodule
