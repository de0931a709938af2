module sht_regs_table #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned NUM_RD = 1,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic o_cleared,
    input  logic i_commit,
    output logic o_busy,

    // apb side, reads and writes the shadow copy
    input  logic             i_op_valid,
    input  logic             i_op_write,
    input  logic [   AW-1:0] i_op_index,
    input  logic [WIDTH-1:0] i_op_wdata,
    input  logic [WIDTH-1:0] i_op_wmask,
    output logic             o_op_done,
    output logic [WIDTH-1:0] o_op_rdata,

    // every apb write into the shadow bank, for copies kept elsewhere
    output logic             o_shadow_we,
    output logic [   AW-1:0] o_shadow_index,
    output logic [WIDTH-1:0] o_shadow_wdata,

    // active bank read ports, each with its own copy of both banks
    input  logic [NUM_RD-1:0] i_rd_valid,
    input  logic [    AW-1:0] i_rd_index[NUM_RD],
    output logic [ WIDTH-1:0] o_rd_data [NUM_RD]
);

  localparam int unsigned NUM_BANKS = 2;

  logic clearing_r;
  logic clearing_nxt;
  logic [AW-1:0] clear_index_r;
  logic [AW-1:0] clear_index_nxt;
  logic active_bank_r;
  logic active_bank_nxt;
  logic [NUM_RD-1:0] read_bank_r;
  logic [NUM_RD-1:0] read_bank_nxt;
  logic refresh_read_r;
  logic refresh_read_nxt;
  logic [AW-1:0] refresh_index_r;
  logic [AW-1:0] refresh_index_nxt;
  logic refresh_write_r;
  logic refresh_write_nxt;
  logic [AW-1:0] refresh_write_index_r;
  logic [AW-1:0] refresh_write_index_nxt;
  logic op_phase_r;
  logic op_phase_nxt;

  logic op_write;
  logic [WIDTH-1:0] merged;

  logic copy_en;
  logic copy_we;
  logic [AW-1:0] copy_addr;
  logic [WIDTH-1:0] copy_wdata;
  logic [WIDTH-1:0] copy_rdata;

  logic [NUM_RD-1:0] bank_re[NUM_BANKS];
  logic [NUM_BANKS-1:0] bank_we;
  logic [AW-1:0] bank_waddr;
  logic [WIDTH-1:0] bank_wdata;
  logic [WIDTH-1:0] bank_rdata[NUM_BANKS][NUM_RD];

  // sequencing
  always_comb begin
    clearing_nxt = clearing_r;
    clear_index_nxt = clear_index_r;
    active_bank_nxt = active_bank_r;
    read_bank_nxt = read_bank_r;
    refresh_read_nxt = refresh_read_r;
    refresh_index_nxt = refresh_index_r;
    refresh_write_nxt = refresh_read_r;
    refresh_write_index_nxt = refresh_index_r;
    op_phase_nxt = i_op_valid;

    if (clearing_r) begin
      clear_index_nxt = clear_index_r + 1'b1;
      if (clear_index_r == AW'(DEPTH - 1)) begin
        clearing_nxt = 1'b0;
      end
    end

    if (refresh_read_r) begin
      refresh_index_nxt = refresh_index_r + 1'b1;
      if (refresh_index_r == AW'(DEPTH - 1)) begin
        refresh_read_nxt = 1'b0;
      end
    end

    // a commit during the clear flips the bank only, both banks end up zero
    if (i_commit) begin
      active_bank_nxt = !active_bank_r;
      if (!clearing_r) begin
        refresh_read_nxt  = 1'b1;
        refresh_index_nxt = '0;
      end
    end

    for (int r = 0; r < NUM_RD; r++) begin
      if (i_rd_valid[r]) begin
        read_bank_nxt[r] = active_bank_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r <= 1'b1;
      clear_index_r <= '0;
      active_bank_r <= 1'b0;
      read_bank_r <= '0;
      refresh_read_r <= 1'b0;
      refresh_index_r <= '0;
      refresh_write_r <= 1'b0;
      refresh_write_index_r <= '0;
      op_phase_r <= 1'b0;
    end else begin
      clearing_r <= clearing_nxt;
      clear_index_r <= clear_index_nxt;
      active_bank_r <= active_bank_nxt;
      read_bank_r <= read_bank_nxt;
      refresh_read_r <= refresh_read_nxt;
      refresh_index_r <= refresh_index_nxt;
      refresh_write_r <= refresh_write_nxt;
      refresh_write_index_r <= refresh_write_index_nxt;
      op_phase_r <= op_phase_nxt;
    end
  end

  assign o_cleared = !clearing_r;
  assign o_busy = refresh_read_r || refresh_write_r;

  // read-modify-write of one entry
  assign op_write = op_phase_r && i_op_write;
  assign merged = (copy_rdata & ~i_op_wmask) | (i_op_wdata & i_op_wmask);
  assign o_op_done = op_phase_r;
  assign o_op_rdata = copy_rdata;
  assign o_shadow_we = op_write && !clearing_r;
  assign o_shadow_index = i_op_index;
  assign o_shadow_wdata = merged;

  // apb copy
  always_comb begin
    copy_en = clearing_r || i_op_valid || op_write || refresh_read_r;
    copy_we = clearing_r || op_write;
    copy_addr = i_op_index;
    copy_wdata = merged;
    if (clearing_r) begin
      copy_addr  = clear_index_r;
      copy_wdata = '0;
    end else if (refresh_read_r) begin
      copy_addr = refresh_index_r;
    end
  end

  sht_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_copy (
      .i_clk  (i_clk),
      .i_en   (copy_en),
      .i_we   (copy_we),
      .i_addr (copy_addr),
      .i_wdata(copy_wdata),
      .o_rdata(copy_rdata)
  );

  // shadow and active banks
  always_comb begin
    bank_waddr = i_op_index;
    bank_wdata = merged;
    if (clearing_r) begin
      bank_waddr = clear_index_r;
      bank_wdata = '0;
    end else if (refresh_write_r) begin
      bank_waddr = refresh_write_index_r;
      bank_wdata = copy_rdata;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic is_active;

    assign is_active  = (active_bank_r == 1'(b));
    assign bank_we[b] = clearing_r || (!is_active && (op_write || refresh_write_r));

    for (genvar r = 0; r < NUM_RD; r++) begin : g_port
      assign bank_re[b][r] = i_rd_valid[r] && is_active;

      sht_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_bank (
          .i_clk  (i_clk),
          .i_re   (bank_re[b][r]),
          .i_raddr(i_rd_index[r]),
          .o_rdata(bank_rdata[b][r]),
          .i_we   (bank_we[b]),
          .i_waddr(bank_waddr),
          .i_wdata(bank_wdata)
      );
    end
  end

  for (genvar r = 0; r < NUM_RD; r++) begin : g_read
    assign o_rd_data[r] = bank_rdata[read_bank_r[r]][r];
  end

`ifndef SYNTHESIS
  a_op_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> o_cleared && !o_busy)
  else $error("sht_regs_table: access during clear or refresh");
  a_op_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> !op_phase_r);
  a_op_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_phase_r |-> $stable(
      i_op_write
  ) && $stable(
      i_op_index
  ) && $stable(
      i_op_wdata
  ) && $stable(
      i_op_wmask
  ));
  a_commit_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> !o_busy && !op_phase_r)
  else $error("sht_regs_table: commit while a refresh or access runs");
  a_read_never_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_valid & ~(bank_re[0] | bank_re[1])) == '0);
  a_active_bank_read_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clearing_r |-> !bank_we[active_bank_r]);
  a_refresh_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      refresh_read_r
  ) |-> refresh_read_r [* DEPTH] ##1 !refresh_read_r);
`endif

endmodule
