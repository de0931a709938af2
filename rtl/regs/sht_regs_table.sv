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
    input  logic             i_op_prep,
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
  logic copy_ahead_r;
  logic copy_ahead_nxt;
  logic [AW-1:0] copy_ahead_index_r;
  logic [AW-1:0] copy_ahead_index_nxt;
  logic op_phase_r;
  logic op_phase_nxt;
  logic [WIDTH-1:0] copy_wdata_r;
  logic [WIDTH-1:0] copy_wdata_nxt;

  logic op_write;
  logic [WIDTH-1:0] merged;
  logic refresh_start;

  logic copy_en;
  logic copy_we;
  logic [AW-1:0] copy_addr;
  logic [WIDTH-1:0] copy_rdata;

  logic clear_ahead;
  logic [AW-1:0] clear_index_ahead;
  logic [NUM_RD-1:0] bank_re[NUM_BANKS];
  logic [NUM_BANKS-1:0] bank_we_ahead;
  logic [AW-1:0] bank_waddr_ahead;
  logic [WIDTH-1:0] bank_wdata_ahead;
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
    copy_ahead_nxt = copy_ahead_r;
    copy_ahead_index_nxt = copy_ahead_index_r;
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

    // the copy is read one entry ahead of the refresh
    if (copy_ahead_r) begin
      copy_ahead_index_nxt = copy_ahead_index_r + 1'b1;
      if (copy_ahead_index_r == AW'(DEPTH - 1)) begin
        copy_ahead_nxt = 1'b0;
      end
    end

    // a commit during the clear flips the bank only, both banks end up zero
    if (i_commit) begin
      active_bank_nxt = !active_bank_r;
    end
    if (refresh_start) begin
      refresh_read_nxt = 1'b1;
      refresh_index_nxt = '0;
      copy_ahead_nxt = 1'b1;
      copy_ahead_index_nxt = AW'(1);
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
      copy_ahead_r <= 1'b0;
      copy_ahead_index_r <= '0;
      op_phase_r <= 1'b0;
      copy_wdata_r <= '0;
    end else begin
      clearing_r <= clearing_nxt;
      clear_index_r <= clear_index_nxt;
      active_bank_r <= active_bank_nxt;
      read_bank_r <= read_bank_nxt;
      refresh_read_r <= refresh_read_nxt;
      refresh_index_r <= refresh_index_nxt;
      refresh_write_r <= refresh_write_nxt;
      copy_ahead_r <= copy_ahead_nxt;
      copy_ahead_index_r <= copy_ahead_index_nxt;
      op_phase_r <= op_phase_nxt;
      copy_wdata_r <= copy_wdata_nxt;
    end
  end

  assign o_cleared = !clearing_r;
  assign o_busy = refresh_read_r || refresh_write_r;
  assign refresh_start = i_commit && !clearing_r;

  // read-modify-write of one entry
  assign op_write = op_phase_r && i_op_write;
  assign merged = (copy_rdata & ~i_op_wmask) | (i_op_wdata & i_op_wmask);
  assign o_op_done = op_phase_r;
  assign o_op_rdata = copy_rdata;
  assign o_shadow_we = op_write && !clearing_r;
  assign o_shadow_index = i_op_index;
  assign o_shadow_wdata = merged;

  // apb copy
  // An access reads its entry in the cycle before it is issued, and the refresh reads each
  // entry in the cycle before its bank write, so the write data of the banks and of the copy
  // can be registered a cycle ahead. Both reads are held in the copy's output until used.
  always_comb begin
    copy_en = clearing_r || i_op_prep || op_write || refresh_start || copy_ahead_r;
    copy_we = clearing_r || op_write;
    copy_addr = i_op_index;
    if (clearing_r) begin
      copy_addr = clear_index_r;
    end else if (copy_ahead_r) begin
      copy_addr = copy_ahead_index_r;
    end else if (refresh_start) begin
      copy_addr = '0;
    end
  end

  assign copy_wdata_nxt = clear_ahead ? '0 : merged;

  sht_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_copy (
      .i_clk  (i_clk),
      .i_en   (copy_en),
      .i_we   (copy_we),
      .i_addr (copy_addr),
      .i_wdata(copy_wdata_r),
      .o_rdata(copy_rdata)
  );

  // bank writes, given a cycle ahead to registers beside the macros of every bank and port
  assign clear_ahead = !i_rst_n || clearing_nxt;
  assign clear_index_ahead = i_rst_n ? clear_index_nxt : '0;

  always_comb begin
    bank_waddr_ahead = i_op_index;
    bank_wdata_ahead = merged;
    if (clear_ahead) begin
      bank_waddr_ahead = clear_index_ahead;
      bank_wdata_ahead = '0;
    end else if (refresh_read_r) begin
      bank_waddr_ahead = refresh_index_r;
      bank_wdata_ahead = copy_rdata;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_write
    assign bank_we_ahead[b] = clear_ahead ||
        ((active_bank_nxt != 1'(b)) && ((i_op_valid && i_op_write) || refresh_read_r));
  end

  // both banks of a read port are placed together, so its read select stays short
  for (genvar r = 0; r < NUM_RD; r++) begin : g_port
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      logic is_active;

      assign is_active = (active_bank_r == 1'(b));
      assign bank_re[b][r] = i_rd_valid[r] && is_active;

      sht_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH),
          .WRITE_AHEAD(1'b1)
      ) u_bank (
          .i_clk  (i_clk),
          .i_re   (bank_re[b][r]),
          .i_raddr(i_rd_index[r]),
          .o_rdata(bank_rdata[b][r]),
          .i_we   (bank_we_ahead[b]),
          .i_waddr(bank_waddr_ahead),
          .i_wdata(bank_wdata_ahead)
      );
    end
  end

  for (genvar r = 0; r < NUM_RD; r++) begin : g_read
    assign o_rd_data[r] = bank_rdata[read_bank_r[r]][r];
  end

`ifndef SYNTHESIS
  a_op_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_op_prep || i_op_valid) |-> o_cleared && !o_busy)
  else $error("sht_regs_table: access during clear or refresh");
  a_op_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> !op_phase_r);
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_prep_then_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_op_prep |=> i_op_valid);
  a_op_after_prep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $past(
      i_rst_n
  ) && i_op_valid |-> $past(
      i_op_prep
  ) && $stable(
      i_op_index
  ));
  a_prep_not_with_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> !i_op_prep && !i_op_valid);
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset,
  // and $past(i_rst_n) one that looks back to that edge
  a_op_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $past(
      i_rst_n
  ) && op_phase_r |-> $stable(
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !clear_ahead |-> !bank_we_ahead[active_bank_nxt]);
  a_refresh_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $past(
      i_rst_n
  ) && $rose(
      refresh_read_r
  ) |-> refresh_read_r [* DEPTH] ##1 !refresh_read_r);
`endif

endmodule
