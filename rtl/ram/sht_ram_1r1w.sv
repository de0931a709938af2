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
  localparam int unsigned MAX_PACK_STEPS = 6;
  localparam int unsigned SLICES = 3;

  // entries per macro word, a power of two, no more than one row of tiles needs
  function automatic int unsigned pack_of(int unsigned width);
    int unsigned pack = 1;
    for (int step = 0; step < MAX_PACK_STEPS; step++) begin
      if (width != 0 && 2 * pack * width <= MACRO_WIDTH && pack * MACRO_DEPTH < DEPTH) begin
        pack = 2 * pack;
      end
    end
    return pack;
  endfunction

  function automatic int unsigned tiles_of(int unsigned width, int unsigned pack);
    int unsigned words = (DEPTH + pack - 1) / pack;
    if (width == 0) begin
      return 0;
    end
    return ((words + MACRO_DEPTH - 1) / MACRO_DEPTH) * ((pack * width + MACRO_WIDTH - 1) / MACRO_WIDTH);
  endfunction

  // whole columns, a half column and the rest, split only when that saves macros
  localparam int unsigned TAIL_W = WIDTH % MACRO_WIDTH;
  localparam int unsigned HALF_W = (TAIL_W > MACRO_WIDTH / 2) ? MACRO_WIDTH / 2 : 0;
  localparam int unsigned REST_W = TAIL_W - HALF_W;
  localparam int unsigned MAIN_TILES = tiles_of(WIDTH - TAIL_W, 1);
  localparam int unsigned HALF_TILES = tiles_of(HALF_W, pack_of(HALF_W));
  localparam int unsigned REST_TILES = tiles_of(REST_W, pack_of(REST_W));
  localparam int unsigned WHOLE_TILES = tiles_of(WIDTH, 1);
  localparam bit SPLIT = (TAIL_W != 0) && (MAIN_TILES + HALF_TILES + REST_TILES < WHOLE_TILES);

  if (USE_MACRO) begin : g_macro
    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      localparam int unsigned SW = !SPLIT ? ((s == 0) ? WIDTH : 0) :
          (s == 0) ? WIDTH - TAIL_W : (s == 1) ? HALF_W : REST_W;
      localparam int unsigned LSB = !SPLIT ? 0 :
          (s == 0) ? 0 : (s == 1) ? WIDTH - TAIL_W : WIDTH - REST_W;
      localparam int unsigned PACK = (s == 0) ? 1 : pack_of(SW);
      localparam int unsigned PACK_AW = (PACK > 1) ? $clog2(PACK) : 0;
      localparam int unsigned WORD_AW = AW - PACK_AW;
      localparam int unsigned WORDS = (DEPTH + PACK - 1) / PACK;
      localparam int unsigned ROW_TILES = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam int unsigned COL_TILES = (PACK * SW + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam int unsigned ROW_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
      localparam int unsigned SLICE_BITS = COL_TILES * MACRO_WIDTH;

      if (SW > 0) begin : g_on
        logic [WORD_AW-1:0] raddr_word;
        logic [WORD_AW-1:0] waddr_word;
        logic [MACRO_AW-1:0] raddr_low;
        logic [MACRO_AW-1:0] waddr_low;
        logic [SLICE_BITS-1:0] wdata_word;
        logic [SLICE_BITS-1:0] wmask_word;
        logic [(1<<ROW_W)-1:0][SLICE_BITS-1:0] rdata_tile;
        logic [ROW_W-1:0] row_r;

        assign raddr_word = i_raddr[AW-1:PACK_AW];
        assign waddr_word = i_waddr[AW-1:PACK_AW];
        assign raddr_low  = MACRO_AW'(raddr_word);
        assign waddr_low  = MACRO_AW'(waddr_word);

        // tiles
        for (genvar r = 0; r < ROW_TILES; r++) begin : g_row
          logic tile_re;
          logic tile_we;
          if (ROW_TILES > 1) begin : g_dec
            assign tile_re = i_re && (raddr_word[WORD_AW-1:MACRO_AW] == (WORD_AW - MACRO_AW)'(r));
            assign tile_we = i_we && (waddr_word[WORD_AW-1:MACRO_AW] == (WORD_AW - MACRO_AW)'(r));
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
                .wdata_in (wdata_word[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (wmask_word[c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end

        // rows past the last tile read as zero, so the select never leaves the array
        for (genvar r = ROW_TILES; r < (1 << ROW_W); r++) begin : g_pad
          assign rdata_tile[r] = '0;
        end

        if (ROW_TILES > 1) begin : g_sel
          always_ff @(posedge i_clk) begin
            if (i_re) begin
              row_r <= raddr_word[WORD_AW-1:MACRO_AW];
            end
          end
        end else begin : g_nosel
          assign row_r = '0;
        end

        if (PACK > 1) begin : g_packed
          logic [PACK-1:0][SW-1:0] wdata_entry;
          logic [PACK-1:0][SW-1:0] wmask_entry;
          logic [PACK-1:0][SW-1:0] rdata_entry;
          logic [PACK_AW-1:0] entry_r;

          // every entry of the word carries the data, the mask picks the one written
          for (genvar e = 0; e < PACK; e++) begin : g_entry
            assign wdata_entry[e] = i_wdata[LSB+:SW];
            assign wmask_entry[e] = {SW{i_waddr[PACK_AW-1:0] == PACK_AW'(e)}};
          end
          assign wdata_word = SLICE_BITS'(wdata_entry);
          assign wmask_word = SLICE_BITS'(wmask_entry);

          // entry select taken with the read, like the row select
          always_ff @(posedge i_clk) begin
            if (i_re) begin
              entry_r <= i_raddr[PACK_AW-1:0];
            end
          end

          assign rdata_entry = (PACK * SW)'(rdata_tile[row_r]);
          assign o_rdata[LSB+:SW] = rdata_entry[entry_r];
        end else begin : g_plain
          assign wdata_word = SLICE_BITS'(i_wdata[LSB+:SW]);
          assign wmask_word = '1;
          assign o_rdata[LSB+:SW] = SW'(rdata_tile[row_r]);
        end
      end
    end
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
