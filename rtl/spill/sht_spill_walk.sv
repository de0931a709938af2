module sht_spill_walk
  import sht_pkg::*;
  import sht_cellbuf_pkg::cell_link_t;
  import sht_spill_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // chain position loaded with the segment, and a new block
    input logic       i_load,
    input pkt_cells_t i_load_unstaged,
    input chain_t     i_load_chain,
    input pkt_info_t  i_load_info,
    input logic       i_open,

    // popped packets from the queue manager
    // the walk needs only the head pair, the cells and the slot fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     i_desc_valid,
    input  desc_t                    i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  [POPPED_CNT_W-1:0] o_popped_count,

    // walk control and position
    input  logic                    i_walk,
    input  logic                    i_drop,
    input  logic                    i_take,
    output pkt_cells_t              o_unstaged,
    output chain_t                  o_chain,
    output pkt_info_t               o_info,
    output logic       [SLOT_W-1:0] o_issued,
    output logic                    o_idle,

    // spill read of the cell buffer
    output logic                         o_spr_valid,
    input  logic                         i_spr_ready,
    output cell_id_t                     o_spr_cell,
    input  logic                         i_spd_valid,
    input  logic       [CELL_DATA_W-1:0] i_spd_data,
    // the end of a packet is known from its cell count, the flag is only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  cell_link_t                   i_spd_meta,
    /* verilator lint_on UNUSEDSIGNAL */

    // staging, with the header written at the hand-off
    input  logic                        i_hand,
    input  logic                        i_buffer,
    input  logic                        i_ahead_valid,
    input  dram_blk_t                   i_ahead_blk,
    output logic                        o_stage_we,
    output logic      [       SLOT_W:0] o_stage_addr,
    output logic      [CELL_DATA_W-1:0] o_stage_data
);

  localparam int unsigned RD_MAX = 7;
  localparam int unsigned RD_W = 3;

  // tag of each outstanding spill read
  typedef struct packed {
    logic first;
    logic drop;
    logic eop;
    logic [SLOT_W-1:0] slot;
    pkt_info_t info;
  } rd_tag_t;

  pkt_cells_t unstaged_r;
  pkt_cells_t unstaged_nxt;
  pair_t pair_r;
  pair_t pair_nxt;
  logic half_r;
  logic half_nxt;
  pair_t link_r;
  pair_t link_nxt;
  logic link_ok_r;
  logic link_ok_nxt;
  logic link_wait_r;
  logic link_wait_nxt;
  pkt_info_t info_r;
  pkt_info_t info_nxt;
  logic [SLOT_W-1:0] issued_r;
  logic [SLOT_W-1:0] issued_nxt;
  logic tail_wait_r;
  logic tail_wait_nxt;
  logic tail_have_r;
  logic tail_have_nxt;
  cell_id_t tail_cell_r;
  logic [SLOT_W-1:0] tail_slot_r;
  pkt_info_t tail_info_r;
  logic [BLOCK_CELLS-1:0][SLOT_ENTRY_W-1:0] entry_r;
  logic [BLOCK_CELLS-1:0][SLOT_ENTRY_W-1:0] entry_nxt;

  // popped packets in order
  popped_t pushed;
  popped_t next_pkt;
  logic popped_empty;
  logic take_next;

  assign pushed = '{
          head: i_desc.head,
          cells: i_desc.cells,
          info: '{mark: i_desc.mark, err: i_desc.err, iclass: i_desc.iclass}
      };

  sht_fifo #(
      .DEPTH(POPPED_DEPTH),
      .WIDTH($bits(popped_t))
  ) u_popped (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_desc_valid),
      .i_data (pushed),
      .o_full (),
      .i_pop  (take_next),
      .o_data (next_pkt),
      .o_empty(popped_empty),
      .o_count(o_popped_count)
  );


  // spill reads
  logic rd_load;
  logic spr_valid_r;
  cell_id_t spr_cell_r;
  logic [RD_W:0] rd_out_r;
  // read only by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic tag_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  rd_tag_t tag_head;
  rd_tag_t tag_in;
  logic last_cell;

  assign last_cell = unstaged_r == pkt_cells_t'(1);

  // a link that arrives this cycle is used at once
  logic  link_arrive;
  pair_t cur_pair;

  // The last cell of a packet that waits for its link is parked with its slot kept, and the
  // walk goes on with the next packet, so the link wait of one packet overlaps the reads of
  // the next. The parked cell's link is the first to arrive, and its read goes first.
  logic tail_link;
  logic tail_load;
  logic park;
  logic rd_issue;

  assign tail_link = i_spd_valid && tag_head.first && tail_wait_r;
  assign link_arrive = i_spd_valid && tag_head.first && link_wait_r && !tail_wait_r;
  assign cur_pair = link_wait_r ? i_spd_meta.next : pair_r;
  assign tail_load = i_walk && tail_have_r && (rd_out_r < (RD_W + 1)'(RD_MAX))
      && (!spr_valid_r || i_spr_ready);
  assign rd_load = i_walk && !tail_have_r && (unstaged_r != '0) && (!link_wait_r || link_arrive)
      && (rd_out_r < (RD_W + 1)'(RD_MAX)) && (!spr_valid_r || i_spr_ready)
      && (i_drop || (issued_r != SLOT_W'(BLOCK_CELLS)));
  assign rd_issue = rd_load || tail_load;
  assign park = i_walk && i_take && !i_drop && !popped_empty && link_wait_r && !link_arrive
      && last_cell && !tail_wait_r && !tail_have_r
      && (issued_r < SLOT_W'(BLOCK_CELLS - 1));

  assign take_next = i_take && !popped_empty
      && ((unstaged_r == '0) || (rd_load && last_cell) || park);

  // only the first cell of a pair with a successor in the packet brings a link
  logic link_wanted;

  assign link_wanted = !half_r && (unstaged_r > (cur_pair.two ? pkt_cells_t'(2) : pkt_cells_t'(1)));
  assign tag_in = tail_load ?
      '{first: 1'b0, drop: i_drop, eop: 1'b1, slot: tail_slot_r, info: tail_info_r} :
      '{first: link_wanted, drop: i_drop, eop: last_cell, slot: issued_r, info: info_r};

  // the read request leaves from registers, and a waiting read holds them until ready
  cell_id_t rd_cell;

  assign rd_cell = half_r ? cur_pair.c1 : cur_pair.c0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spr_valid_r <= 1'b0;
      rd_out_r <= '0;
    end else begin
      if (!spr_valid_r || i_spr_ready) begin
        spr_valid_r <= rd_issue;
      end
      rd_out_r <= rd_out_r + (RD_W + 1)'(rd_issue) - (RD_W + 1)'(i_spd_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      spr_cell_r <= tail_load ? tail_cell_r : rd_cell;
    end
  end

  assign o_spr_valid = spr_valid_r;
  assign o_spr_cell = spr_cell_r;
  assign o_idle = (rd_out_r == '0) && !spr_valid_r && !tail_wait_r && !tail_have_r;

  sht_fifo #(
      .DEPTH(RD_MAX + 1),
      .WIDTH($bits(rd_tag_t))
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rd_issue),
      .i_data (tag_in),
      .o_full (),
      .i_pop  (i_spd_valid),
      .o_data (tag_head),
      .o_empty(tag_empty),
      .o_count()
  );

  // landed cells, each in the slot taken when its read was issued
  logic [SLOT_W-1:0] land_slot;

  assign land_slot = tag_head.slot + 1'b1;
  assign o_stage_we = (i_spd_valid && !tag_head.drop) || i_hand;
  assign o_stage_addr = i_hand ? {i_buffer, SLOT_W'(0)} : {i_buffer, land_slot};

  // header slot
  logic [CELL_DATA_W-1:0] header;

  always_comb begin
    header = '0;
    header[4:0] = issued_r;
    header[5] = i_ahead_valid;
    header[25:6] = i_ahead_valid ? i_ahead_blk : '0;
    for (int i = 1; i <= BLOCK_CELLS; i++) begin
      header[SLOT_ENTRY_W*i+17+:SLOT_ENTRY_W] = entry_r[i-1];
    end
  end

  assign o_stage_data = i_hand ? header : i_spd_data;

  // chain walk: the link of a pair comes with its first cell
  always_comb begin
    unstaged_nxt = unstaged_r;
    pair_nxt = pair_r;
    half_nxt = half_r;
    link_nxt = link_r;
    link_ok_nxt = link_ok_r;
    link_wait_nxt = link_wait_r;
    info_nxt = info_r;
    issued_nxt = issued_r;
    entry_nxt = entry_r;
    tail_wait_nxt = tail_wait_r;
    tail_have_nxt = tail_have_r;

    if (i_spd_valid) begin
      if (tail_link) begin
        tail_wait_nxt = 1'b0;
        tail_have_nxt = 1'b1;
      end else if (tag_head.first) begin
        if (link_wait_r) begin
          pair_nxt = i_spd_meta.next;
          link_wait_nxt = 1'b0;
        end else begin
          link_nxt = i_spd_meta.next;
          link_ok_nxt = 1'b1;
        end
      end
      if (!tag_head.drop) begin
        entry_nxt[tag_head.slot] = slot_entry(tag_head.eop, i_spd_meta.last_bytes[5:0],
                                              tag_head.info);
      end
    end
    if (tail_load) begin
      tail_have_nxt = 1'b0;
    end
    if (park) begin
      tail_wait_nxt = 1'b1;
      issued_nxt = issued_r + 1'b1;
    end
    if (rd_load) begin
      unstaged_nxt = unstaged_r - 1'b1;
      if (!i_drop) begin
        issued_nxt = issued_r + 1'b1;
      end
      if (!half_r && cur_pair.two && !last_cell) begin
        half_nxt = 1'b1;
      end else if (!last_cell) begin
        half_nxt = 1'b0;
        if (link_ok_nxt) begin
          pair_nxt = link_nxt;
          link_ok_nxt = 1'b0;
        end else begin
          link_wait_nxt = 1'b1;
        end
      end
    end

    // the next packet is taken in the cycle of the last read of the one before
    if (take_next) begin
      unstaged_nxt = next_pkt.cells;
      pair_nxt = next_pkt.head;
      half_nxt = 1'b0;
      link_ok_nxt = 1'b0;
      link_wait_nxt = 1'b0;
      info_nxt = next_pkt.info;
    end
    if (i_load) begin
      unstaged_nxt = i_load_unstaged;
      pair_nxt = i_load_chain.pair;
      half_nxt = i_load_chain.half;
      link_nxt = i_load_chain.link;
      link_ok_nxt = i_load_chain.half;
      link_wait_nxt = 1'b0;
      info_nxt = i_load_info;
    end
    if (i_open) begin
      issued_nxt = '0;
      entry_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_wait_r <= 1'b0;
      link_ok_r   <= 1'b0;
      unstaged_r  <= '0;
      tail_wait_r <= 1'b0;
      tail_have_r <= 1'b0;
    end else begin
      link_wait_r <= link_wait_nxt;
      link_ok_r   <= link_ok_nxt;
      unstaged_r  <= unstaged_nxt;
      tail_wait_r <= tail_wait_nxt;
      tail_have_r <= tail_have_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r   <= pair_nxt;
    half_r   <= half_nxt;
    link_r   <= link_nxt;
    info_r   <= info_nxt;
    issued_r <= issued_nxt;
    entry_r  <= entry_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (park) begin
      tail_slot_r <= issued_r;
      tail_info_r <= info_r;
    end
    if (tail_link) begin
      tail_cell_r <= i_spd_meta.next.c0;
    end
  end

  assign o_unstaged = unstaged_r;
  assign o_chain = '{pair: pair_r, half: half_r, link: link_r};
  assign o_info = info_r;
  assign o_issued = issued_r;

`ifndef SYNTHESIS
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_spr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (o_spr_valid && !i_spr_ready) |=> o_spr_valid && $stable(
      o_spr_cell
  ));
  a_read_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_spd_valid |-> !tag_empty)
  else $error("sht_spill_walk: spill data with no read outstanding");
  a_eop_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_spd_valid |-> (i_spd_meta.eop == tag_head.eop))
  else $error("sht_spill_walk: cell count and end of packet disagree");
  a_tail_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tail_wait_r || tail_have_r) |-> !i_load && !i_open)
  else $error("sht_spill_walk: block opened with a parked cell");
  a_popped_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_valid |-> (o_popped_count < POPPED_CNT_W'(POPPED_DEPTH)))
  else $error("sht_spill_walk: popped packet with no room to wait");
`endif

endmodule
