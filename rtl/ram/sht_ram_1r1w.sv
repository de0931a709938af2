module sht_ram_1r1w #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_re,
    input  logic [   AW-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata,
    input  logic             i_we,
    input  logic [   AW-1:0] i_waddr,
    input  logic [WIDTH-1:0] i_wdata
);

  // simulation keeps the plain array, synthesis maps large arrays to macros
`ifdef SYNTHESIS
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_AW = 7;
  localparam int unsigned ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COL_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned SEL_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;

  if (USE_MACRO) begin : g_macro
    logic [COL_TILES*MACRO_WIDTH-1:0] wdata_pad;
    logic [(1<<SEL_W)-1:0][COL_TILES*MACRO_WIDTH-1:0] rdata_tile;
    logic [SEL_W-1:0] sel_r;
    logic [MACRO_AW-1:0] raddr_low;
    logic [MACRO_AW-1:0] waddr_low;

    assign wdata_pad = (COL_TILES * MACRO_WIDTH)'(i_wdata);
    assign raddr_low = MACRO_AW'(i_raddr);
    assign waddr_low = MACRO_AW'(i_waddr);

    for (genvar r = 0; r < ROW_TILES; r++) begin : g_row
      logic tile_re;
      logic tile_we;
      if (ROW_TILES > 1) begin : g_dec
        assign tile_re = i_re && (i_raddr[AW-1:MACRO_AW] == (AW - MACRO_AW)'(r));
        assign tile_we = i_we && (i_waddr[AW-1:MACRO_AW] == (AW - MACRO_AW)'(r));
      end else begin : g_one
        assign tile_re = i_re;
        assign tile_we = i_we;
      end
      for (genvar c = 0; c < COL_TILES; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (tile_re),
            .raddr_in (raddr_low),
            .rdata_out(rdata_tile[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (tile_we),
            .waddr_in (waddr_low),
            .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end

    // rows past the last tile read as zero, so the select never leaves the array
    for (genvar r = ROW_TILES; r < (1 << SEL_W); r++) begin : g_pad
      assign rdata_tile[r] = '0;
    end

    if (ROW_TILES > 1) begin : g_sel
      always_ff @(posedge i_clk) begin
        if (i_re) begin
          sel_r <= i_raddr[AW-1:MACRO_AW];
        end
      end
    end else begin : g_nosel
      assign sel_r = '0;
    end

    assign o_rdata = WIDTH'(rdata_tile[sel_r]);
  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // read before write on the same address
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem[i_raddr];
      end
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
