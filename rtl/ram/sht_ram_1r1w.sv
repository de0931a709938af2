module sht_ram_1r1w #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter bit WRITE_AHEAD = 1'b0,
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
  localparam int unsigned MASK_GROUP_W = 16;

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
        logic [PACK*SW-1:0] wdata_entries;
        logic [MACRO_AW-1:0] waddr_pin;
        logic [SLICE_BITS-1:0] wdata_pin;
        logic [ROW_TILES-1:0][SLICE_BITS-1:0] wmask_pin;
        logic [(1<<ROW_W)-1:0][SLICE_BITS-1:0] rdata_tile;
        logic [ROW_W-1:0] row_r;

        assign raddr_word = i_raddr[AW-1:PACK_AW];
        assign waddr_word = i_waddr[AW-1:PACK_AW];
        assign raddr_low  = MACRO_AW'(raddr_word);

        // A write given a cycle ahead is held in registers of this slice, so every write pin of
        // the macros is driven by a register of the slice and not by the caller's logic. They are
        // kept apart from the equal registers of other wrappers so that synthesis does not join
        // them back into one wide fan-out.
        if (WRITE_AHEAD) begin : g_ahead
          localparam int unsigned PIN_AW = (WORD_AW < MACRO_AW) ? WORD_AW : MACRO_AW;
          (* keep *) logic [PIN_AW-1:0] waddr_r;
          (* keep *) logic [PACK*SW-1:0] wdata_r;

          always_ff @(posedge i_clk) begin
            waddr_r <= waddr_word[PIN_AW-1:0];
            wdata_r <= wdata_entries;
          end

          assign waddr_pin = MACRO_AW'(waddr_r);
          assign wdata_pin = SLICE_BITS'(wdata_r);
        end else begin : g_now
          assign waddr_pin = MACRO_AW'(waddr_word);
          assign wdata_pin = SLICE_BITS'(wdata_entries);
        end

        // tiles
        for (genvar r = 0; r < ROW_TILES; r++) begin : g_row
          logic tile_re;
          logic tile_we;
          logic tile_wen;
          if (ROW_TILES > 1) begin : g_dec
            assign tile_re = i_re && (raddr_word[WORD_AW-1:MACRO_AW] == (WORD_AW - MACRO_AW)'(r));
            assign tile_we = i_we && (waddr_word[WORD_AW-1:MACRO_AW] == (WORD_AW - MACRO_AW)'(r));
          end else begin : g_one
            assign tile_re = i_re;
            assign tile_we = i_we;
          end
          if (WRITE_AHEAD) begin : g_we_ahead
            (* keep *) logic tile_we_r;
            always_ff @(posedge i_clk) begin
              tile_we_r <= tile_we;
            end
            assign tile_wen = tile_we_r;
          end else begin : g_we_now
            assign tile_wen = tile_we;
          end
          for (genvar c = 0; c < COL_TILES; c++) begin : g_col
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (tile_re),
                .raddr_in (raddr_low),
                .rdata_out(rdata_tile[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (tile_wen),
                .waddr_in (waddr_pin),
                .wdata_in (wdata_pin[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (wmask_pin[r][c*MACRO_WIDTH+:MACRO_WIDTH])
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
          logic [PACK-1:0][SW-1:0] rdata_entry;
          logic [PACK_AW-1:0] entry_r;

          // every entry of the word carries the data, the mask picks the one written
          for (genvar e = 0; e < PACK; e++) begin : g_entry
            assign wdata_entry[e] = i_wdata[LSB+:SW];
          end
          assign wdata_entries = wdata_entry;

          // ahead, each row keeps its own copy of the entry select, one register per group of bits
          if (WRITE_AHEAD) begin : g_mask_ahead
            localparam int unsigned GROUPS = (SW + MASK_GROUP_W - 1) / MASK_GROUP_W;
            for (genvar r = 0; r < ROW_TILES; r++) begin : g_row_mask
              (* keep *) logic [PACK-1:0][GROUPS-1:0] select_r;
              logic [PACK-1:0][SW-1:0] mask_entry;
              for (genvar e = 0; e < PACK; e++) begin : g_entry_mask
                for (genvar g = 0; g < GROUPS; g++) begin : g_group
                  always_ff @(posedge i_clk) begin
                    select_r[e][g] <= (i_waddr[PACK_AW-1:0] == PACK_AW'(e));
                  end
                end
                for (genvar k = 0; k < SW; k++) begin : g_bit
                  assign mask_entry[e][k] = select_r[e][k/MASK_GROUP_W];
                end
              end
              assign wmask_pin[r] = SLICE_BITS'(mask_entry);
            end
          end else begin : g_mask_now
            logic [PACK-1:0][SW-1:0] wmask_entry;
            logic [SLICE_BITS-1:0] wmask_word;
            for (genvar e = 0; e < PACK; e++) begin : g_entry_mask
              assign wmask_entry[e] = {SW{i_waddr[PACK_AW-1:0] == PACK_AW'(e)}};
            end
            assign wmask_word = SLICE_BITS'(wmask_entry);
            for (genvar r = 0; r < ROW_TILES; r++) begin : g_row_mask
              assign wmask_pin[r] = wmask_word;
            end
          end

          // entry select taken with the read, like the row select
          always_ff @(posedge i_clk) begin
            if (i_re) begin
              entry_r <= i_raddr[PACK_AW-1:0];
            end
          end

          assign rdata_entry = (PACK * SW)'(rdata_tile[row_r]);
          assign o_rdata[LSB+:SW] = rdata_entry[entry_r];
        end else begin : g_plain
          assign wdata_entries = i_wdata[LSB+:SW];
          for (genvar r = 0; r < ROW_TILES; r++) begin : g_row_mask
            assign wmask_pin[r] = '1;
          end
          assign o_rdata[LSB+:SW] = SW'(rdata_tile[row_r]);
        end
      end
    end
  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;
    logic mem_we;
    logic [AW-1:0] mem_waddr;
    logic [WIDTH-1:0] mem_wdata;

    if (WRITE_AHEAD) begin : g_ahead
      logic we_r;
      logic [AW-1:0] waddr_r;
      logic [WIDTH-1:0] wdata_r;

      always_ff @(posedge i_clk) begin
        we_r <= i_we;
        waddr_r <= i_waddr;
        wdata_r <= i_wdata;
      end

      assign mem_we = we_r;
      assign mem_waddr = waddr_r;
      assign mem_wdata = wdata_r;
    end else begin : g_now
      assign mem_we = i_we;
      assign mem_waddr = i_waddr;
      assign mem_wdata = i_wdata;
    end

    // read before write on the same address
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem[i_raddr];
      end
      if (mem_we) begin
        mem[mem_waddr] <= mem_wdata;
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
