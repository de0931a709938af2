module sht_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  // simulation keeps the plain array, synthesis maps large arrays to macros
`ifdef SYNTHESIS
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif
  localparam bit WIDE = WIDTH > 64;
  localparam int unsigned MACRO_DEPTH = WIDE ? 256 : 2048;
  localparam int unsigned MACRO_WIDTH = WIDE ? 256 : 39;
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COL_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned SEL_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;

  if (USE_MACRO) begin : g_macro
    logic [COL_TILES*MACRO_WIDTH-1:0] wdata_pad;
    logic [(1<<SEL_W)-1:0][COL_TILES*MACRO_WIDTH-1:0] rdata_tile;
    logic [SEL_W-1:0] sel_r;
    logic [MACRO_AW-1:0] addr_low;

    assign wdata_pad = (COL_TILES * MACRO_WIDTH)'(i_wdata);
    assign addr_low  = MACRO_AW'(i_addr);

    for (genvar r = 0; r < ROW_TILES; r++) begin : g_row
      logic tile_en;
      if (ROW_TILES > 1) begin : g_dec
        assign tile_en = i_en && (i_addr[AW-1:MACRO_AW] == (AW - MACRO_AW)'(r));
      end else begin : g_one
        assign tile_en = i_en;
      end
      for (genvar c = 0; c < COL_TILES; c++) begin : g_col
        if (WIDE) begin : g_w
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_en),
              .we_in  (i_we),
              .addr_in(addr_low),
              .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_tile[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_n
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_en),
              .we_in  (i_we),
              .addr_in(addr_low),
              .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_tile[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // rows past the last tile read as zero, so the select never leaves the array
    for (genvar r = ROW_TILES; r < (1 << SEL_W); r++) begin : g_pad
      assign rdata_tile[r] = '0;
    end

    if (ROW_TILES > 1) begin : g_sel
      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          sel_r <= i_addr[AW-1:MACRO_AW];
        end
      end
    end else begin : g_nosel
      assign sel_r = '0;
    end

    assign o_rdata = WIDTH'(rdata_tile[sel_r]);
  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
