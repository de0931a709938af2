module sht_cellbuf_sel
  import sht_pkg::bank_t;
  import sht_cellbuf_pkg::*;
(
    input  logic  [NUM_CANDS-1:0] i_cand_valid,
    input  bank_t                 i_cand_bank      [NUM_CANDS],
    // head rows as they stand now, after the pops of the last cycle
    input  logic  [NUM_CANDS-1:0] i_cand_head,
    input  logic                  i_one_bank_ok,
    input  logic                  i_one_bank_second,
    // registered dequeue reads executing this cycle
    input  logic                  i_read0_valid,
    input  bank_t                 i_read0_bank,
    input  logic                  i_read1_valid,
    input  bank_t                 i_read1_bank,
    input  logic                  i_read2_valid,
    input  bank_t                 i_read2_bank,
    // writers
    input  logic                  i_hold_busy,
    input  logic                  i_open,
    input  logic                  i_turn,
    // the beat offered now is a single cell that was refused last cycle
    input  logic                  i_single_wait,
    input  logic                  i_inw_valid,
    input  logic                  i_inw_two,
    input  logic                  i_rfw_mate_valid,
    input  bank_t                 i_rfw_mate_bank,
    output logic                  o_inw_ready,
    output logic                  o_rfw_ready,
    output logic  [NUM_CANDS-1:0] o_inw_slot0,
    output logic  [NUM_CANDS-1:0] o_inw_slot1,
    output logic                  o_inw_one_bank,
    output logic  [NUM_CANDS-1:0] o_rfw_slot
);

  logic [NUM_CANDS-1:0] alive;
  logic [NUM_CANDS-1:0] first;
  logic [NUM_CANDS-1:0] second;
  logic [NUM_CANDS-1:0] mate;
  logic [NUM_CANDS-1:0] left;
  logic [NUM_CANDS-1:0] far;
  logic [NUM_CANDS-1:0] pick;
  logic [$clog2(NUM_CANDS+1)-1:0] survivors;
  logic plenty;
  logic pair_room;
  logic cell_room;
  logic inw_fits;
  logic inw_fire;
  logic two_banks;

  // drop the banks read this cycle
  always_comb begin
    for (int k = 0; k < NUM_CANDS; k++) begin
      alive[k] = i_cand_valid[k] && i_cand_head[k]
          && !(i_read0_valid && (i_cand_bank[k] == i_read0_bank))
          && !(i_read1_valid && (i_cand_bank[k] == i_read1_bank))
          && !(i_read2_valid && (i_cand_bank[k] == i_read2_bank));
      mate[k] = i_rfw_mate_valid && (i_cand_bank[k] == i_rfw_mate_bank);
    end
  end

  always_comb begin
    first  = '0;
    second = '0;
    for (int k = NUM_CANDS - 1; k >= 0; k--) begin
      if (alive[k]) begin
        second = first;
        first = '0;
        first[k] = 1'b1;
      end
    end
  end

  // The readies look at registers only. With four survivors both writers fit, and with fewer the
  // ingress and refill take turns, so neither ready waits on the other's valid or the mate.
  assign survivors = $bits(survivors)'($countones(alive));
  assign plenty = survivors >= 4;
  assign two_banks = |second;
  assign pair_room = two_banks || (i_one_bank_ok && i_one_bank_second && alive[0] && i_turn);
  assign cell_room = i_single_wait && (|first);
  assign inw_fits = i_open && !i_hold_busy && (pair_room || cell_room) && (plenty || i_turn);
  assign inw_fire = i_inw_valid && inw_fits;

  assign o_inw_ready = inw_fits;
  assign o_inw_slot0 = inw_fire ? first : '0;
  assign o_inw_slot1 = (inw_fire && i_inw_two && two_banks) ? second : '0;
  assign o_inw_one_bank = inw_fire && i_inw_two && !two_banks;

  // refill takes the next bank outside its landed mate's, or the lone survivor
  always_comb begin
    left = alive & ~o_inw_slot0 & ~o_inw_slot1;
    far = left & ~mate;
    pick = (|far) ? far : left;
    o_rfw_slot = '0;
    for (int k = NUM_CANDS - 1; k >= 0; k--) begin
      if (pick[k]) begin
        o_rfw_slot = '0;
        o_rfw_slot[k] = 1'b1;
      end
    end
  end

  assign o_rfw_ready = i_open && !i_hold_busy && (survivors != '0) && (plenty || !inw_fits);

endmodule
