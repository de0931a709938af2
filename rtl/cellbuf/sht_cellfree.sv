module sht_cellfree
  import sht_pkg::bank_t, sht_pkg::row_t, sht_pkg::cell_id_t;
  import sht_pkg::refcnt_t, sht_pkg::cell_cnt_t;
  import sht_cellbuf_pkg::*;
#(
    parameter int unsigned NUM_BANKS = sht_pkg::NUM_BANKS,
    parameter int unsigned BANK_ROWS = sht_pkg::BANK_ROWS,
    localparam int unsigned RW = $clog2(BANK_ROWS),
    localparam int unsigned BW = $clog2(NUM_BANKS)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // allocation
    input  logic        [   NUM_BANKS-1:0] i_pop,
    input  logic        [   NUM_BANKS-1:0] i_pop_two,
    input  logic        [             1:0] i_alloc_cells,
    output logic        [   NUM_BANKS-1:0] o_has_rows,
    output logic        [   NUM_BANKS-1:0] o_head_valid,
    output logic        [   NUM_BANKS-1:0] o_second_valid,
    output row_t                           o_head_row    [   NUM_BANKS],
    output row_t                           o_second_row  [   NUM_BANKS],
    // count word set by a write
    input  logic        [   NUM_BANKS-1:0] i_set,
    input  row_t                           i_set_row     [   NUM_BANKS],
    input  cell_state_t                    i_set_state   [   NUM_BANKS],
    // reads, each dropping one reference
    input  logic        [NUM_RD_PORTS-1:0] i_rd_valid,
    input  cell_id_t                       i_rd_cell     [NUM_RD_PORTS],
    output cell_state_t                    o_rd_state    [NUM_RD_PORTS],
    // refill cell freed without a read, kept off banks with a push this cycle
    input  logic                           i_rel_valid,
    input  cell_id_t                       i_rel_cell,
    output logic        [   NUM_BANKS-1:0] o_push_busy,
    // banks whose count port a write-back takes in the next cycle
    output logic        [   NUM_BANKS-1:0] o_wb_next,
    output cell_cnt_t                      o_free_cells
);

  // read stage
  logic [NUM_RD_PORTS-1:0] s1_valid_r;
  cell_id_t s1_cell_r[NUM_RD_PORTS];

  // write-back stage and its delayed copy for the bypass
  logic [NUM_RD_PORTS-1:0] s2_valid_r;
  cell_id_t s2_cell_r[NUM_RD_PORTS];
  cell_state_t s2_state_r[NUM_RD_PORTS];
  logic [NUM_RD_PORTS-1:0] s3_valid_r;
  cell_id_t s3_cell_r[NUM_RD_PORTS];
  cell_state_t s3_state_r[NUM_RD_PORTS];

  cell_state_t state_rdata[NUM_BANKS];
  cell_state_t s1_state[NUM_RD_PORTS];
  cell_state_t s1_left[NUM_RD_PORTS];

  logic [NUM_BANKS-1:0] push;
  row_t push_row[NUM_BANKS];
  logic [NUM_BANKS-1:0] wb_we;
  row_t wb_row[NUM_BANKS];
  cell_state_t wb_state[NUM_BANKS];
  logic [NUM_BANKS-1:0] rd_en;
  row_t rd_row[NUM_BANKS];

  logic [1:0] alloc_cells_r;
  logic [2:0] freed;
  logic [NUM_BANKS-1:0] read_push;
  cell_cnt_t free_cells_r;

  // per-bank read and write-back routing
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rd_en[b] = 1'b0;
      rd_row[b] = '0;
      wb_we[b] = 1'b0;
      wb_row[b] = '0;
      wb_state[b] = '0;
      push[b] = 1'b0;
      push_row[b] = '0;
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        if (i_rd_valid[p] && (i_rd_cell[p].bank == bank_t'(b))) begin
          rd_en[b]  = 1'b1;
          rd_row[b] = i_rd_cell[p].row;
        end
        if (s2_valid_r[p] && (s2_cell_r[p].bank == bank_t'(b))) begin
          if (s2_state_r[p].refcnt != '0) begin
            wb_we[b] = 1'b1;
            wb_row[b] = s2_cell_r[p].row;
            wb_state[b] = s2_state_r[p];
          end else begin
            push[b] = 1'b1;
            push_row[b] = s2_cell_r[p].row;
          end
        end
      end
      read_push[b] = push[b];
      if (i_rel_valid && (i_rel_cell.bank == bank_t'(b))) begin
        push[b] = 1'b1;
        push_row[b] = i_rel_cell.row;
      end
    end
  end

  assign o_push_busy = read_push;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic state_we;
    row_t state_waddr;
    cell_state_t state_wdata;

    assign state_we = wb_we[b] || i_set[b];
    assign state_waddr = wb_we[b] ? wb_row[b] : i_set_row[b];
    assign state_wdata = wb_we[b] ? wb_state[b] : i_set_state[b];

    sht_ram_1r1w #(
        .DEPTH(BANK_ROWS),
        .WIDTH(STATE_W)
    ) u_count_ram (
        .i_clk  (i_clk),
        .i_re   (rd_en[b]),
        .i_raddr(rd_row[b][RW-1:0]),
        .o_rdata(state_rdata[b]),
        .i_we   (state_we),
        .i_waddr(state_waddr[RW-1:0]),
        .i_wdata(state_wdata)
    );

    sht_cellfree_fifo #(
        .BANK_ROWS(BANK_ROWS)
    ) u_fifo (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_pop         (i_pop[b]),
        .i_pop_two     (i_pop_two[b]),
        .i_push        (push[b]),
        .i_push_row    (push_row[b]),
        .o_has_rows    (o_has_rows[b]),
        .o_head_valid  (o_head_valid[b]),
        .o_second_valid(o_second_valid[b]),
        .o_head_row    (o_head_row[b]),
        .o_second_row  (o_second_row[b])
    );
  end

  // ram word unless a write-back of the last two cycles covers it
  always_comb begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      s1_state[p] = state_rdata[s1_cell_r[p].bank[BW-1:0]];
      for (int q = 0; q < NUM_RD_PORTS; q++) begin
        if (s3_valid_r[q] && (s3_cell_r[q] == s1_cell_r[p])) begin
          s1_state[p] = s3_state_r[q];
        end
      end
      for (int q = 0; q < NUM_RD_PORTS; q++) begin
        if (s2_valid_r[q] && (s2_cell_r[q] == s1_cell_r[p])) begin
          s1_state[p] = s2_state_r[q];
        end
      end
      s1_left[p] = s1_state[p];
      s1_left[p].refcnt = s1_state[p].refcnt - refcnt_t'(1);
      o_rd_state[p] = s1_state[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= '0;
      s2_valid_r <= '0;
      s3_valid_r <= '0;
    end else begin
      s1_valid_r <= i_rd_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      s1_cell_r[p]  <= i_rd_cell[p];
      s2_cell_r[p]  <= s1_cell_r[p];
      s2_state_r[p] <= s1_left[p];
      s3_cell_r[p]  <= s2_cell_r[p];
      s3_state_r[p] <= s2_state_r[p];
    end
  end

  // a read now writes its count back two cycles on
  always_comb begin
    o_wb_next = '0;
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      if (s1_valid_r[p]) begin
        o_wb_next[s1_cell_r[p].bank[BW-1:0]] = 1'b1;
      end
    end
  end

  // free cell count
  always_comb begin
    freed = {2'b00, i_rel_valid};
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      freed = freed + 3'(s2_valid_r[p] && (s2_state_r[p].refcnt == '0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_cells_r <= '0;
      free_cells_r  <= cell_cnt_t'(NUM_BANKS * BANK_ROWS);
    end else begin
      alloc_cells_r <= i_alloc_cells;
      free_cells_r  <= free_cells_r + cell_cnt_t'(freed) - cell_cnt_t'(alloc_cells_r);
    end
  end

  assign o_free_cells = free_cells_r;

`ifndef SYNTHESIS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    a_count_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wb_we[b] && i_set[b]))
    else $error("sht_cellfree: bank %0d count write-back meets a set", b);
  end

  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_port_check
    a_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r[p] |-> (s1_state[p].refcnt != '0))
    else $error("sht_cellfree: read of cell %h with no reference left", s1_cell_r[p]);
    a_read_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_valid[p] |-> (int'(i_rd_cell[p].bank) < NUM_BANKS) && (int'(i_rd_cell[p].row) < BANK_ROWS));
    for (genvar q = 0; q < NUM_RD_PORTS; q++) begin : g_pair
      if (q > p) begin : g_distinct
        a_read_banks_distinct :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            (i_rd_valid[p] && i_rd_valid[q]) |-> (i_rd_cell[p].bank != i_rd_cell[q].bank))
        else $error("sht_cellfree: two reads of bank %0d", i_rd_cell[p].bank);
      end
    end
  end

  a_rel_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_valid |-> !read_push[i_rel_cell.bank[BW-1:0]]);
  a_free_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_cells_r <= cell_cnt_t'(NUM_BANKS * BANK_ROWS));
`endif

endmodule
