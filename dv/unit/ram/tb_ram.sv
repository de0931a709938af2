module tb_ram;

  // depth and width of each wrapper under test, packed and not, some at the sizes the block uses
  localparam int unsigned CONFIGS = 13;
  localparam int unsigned DEPTHS[CONFIGS] = '{
      65536,
      4096,
      2048,
      2048,
      1024,
      1024,
      4096,
      1024,
      512,
      384,
      200,
      16,
      64
  };
  localparam int unsigned WIDTHS[CONFIGS] = '{3, 3, 11, 33, 38, 59, 70, 150, 17, 20, 25, 1072, 32};
  // wrappers whose write is given a cycle ahead, as in the register tables
  localparam int unsigned AHEAD_CONFIGS = 3;
  localparam int unsigned AHEAD_DEPTHS[AHEAD_CONFIGS] = '{256, 1024, 64};
  localparam int unsigned AHEAD_WIDTHS[AHEAD_CONFIGS] = '{77, 113, 20};
  localparam int unsigned SP_CONFIGS = 6;
  localparam int unsigned SP_DEPTHS[SP_CONFIGS] = '{2048, 256, 1024, 4096, 3000, 64};
  localparam int unsigned SP_WIDTHS[SP_CONFIGS] = '{512, 77, 113, 20, 50, 32};
  localparam longint MAX_CYCLES = 1000000;

  logic clk;
  logic [CONFIGS-1:0] done;
  int errors[CONFIGS];
  logic [AHEAD_CONFIGS-1:0] ahead_done;
  int ahead_errors[AHEAD_CONFIGS];
  logic [SP_CONFIGS-1:0] sp_done;
  int sp_errors[SP_CONFIGS];
  longint cycle;
  int total_errors;
  string test_name;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  for (genvar c = 0; c < CONFIGS; c++) begin : g_config
    tb_ram_check #(
        .DEPTH(DEPTHS[c]),
        .WIDTH(WIDTHS[c]),
        .INDEX(c)
    ) u_check (
        .i_clk   (clk),
        .o_done  (done[c]),
        .o_errors(errors[c])
    );
  end

  for (genvar c = 0; c < AHEAD_CONFIGS; c++) begin : g_ahead_config
    tb_ram_check #(
        .DEPTH(AHEAD_DEPTHS[c]),
        .WIDTH(AHEAD_WIDTHS[c]),
        .INDEX(CONFIGS + SP_CONFIGS + c),
        .WRITE_AHEAD(1'b1)
    ) u_check (
        .i_clk   (clk),
        .o_done  (ahead_done[c]),
        .o_errors(ahead_errors[c])
    );
  end

  for (genvar c = 0; c < SP_CONFIGS; c++) begin : g_sp_config
    tb_ram_sp_check #(
        .DEPTH(SP_DEPTHS[c]),
        .WIDTH(SP_WIDTHS[c]),
        .INDEX(CONFIGS + c)
    ) u_check (
        .i_clk   (clk),
        .o_done  (sp_done[c]),
        .o_errors(sp_errors[c])
    );
  end

  // watchdog
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > MAX_CYCLES) $fatal(1, "tb_ram: FAIL, watchdog after %0d cycles", cycle);
    end
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    wait (&done && &sp_done && &ahead_done);
    total_errors = 0;
    for (int c = 0; c < CONFIGS; c++) begin
      total_errors += errors[c];
    end
    for (int c = 0; c < SP_CONFIGS; c++) begin
      total_errors += sp_errors[c];
    end
    for (int c = 0; c < AHEAD_CONFIGS; c++) begin
      total_errors += ahead_errors[c];
    end
    $display("tb_ram: test %s seed %0d cycles %0d", test_name, seed, cycle);
    if (total_errors != 0) $fatal(1, "tb_ram: FAIL, %0d errors", total_errors);
    $display("tb_ram: PASS");
    $finish;
  end

endmodule
