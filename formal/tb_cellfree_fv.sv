module tb_cellfree_fv;

  logic i_clk = 1'b0;
  logic i_rst_n;
  logic [63:0] i_stim;
  int unsigned cycles;
  int unsigned pops = 0;
  int unsigned frees = 0;
  int unsigned releases = 0;
  int unsigned landings = 0;

  always #1 i_clk = !i_clk;

  sht_cellfree_fv u_fv (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_stim (i_stim)
  );

  // activity, so that a run whose checks never fire fails
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      pops <= pops + $countones(u_fv.pop) + $countones(u_fv.pop_two);
      frees <= frees + $countones(u_fv.u_dut.push) - 32'(u_fv.rel_valid);
      releases <= releases + 32'(u_fv.rel_valid);
      landings <= landings + $countones(u_fv.set & u_fv.land);
    end
  end

  initial begin
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    i_rst_n = 1'b0;
    i_stim  = '0;
    repeat (3) @(posedge i_clk);
    i_rst_n <= 1'b1;
    for (int n = 0; n < cycles; n++) begin
      if ($urandom_range(0, 4999) == 0) begin
        i_rst_n <= 1'b0;
        repeat ($urandom_range(1, 4)) @(posedge i_clk);
        i_rst_n <= 1'b1;
      end
      i_stim <= {$urandom, $urandom};
      @(posedge i_clk);
    end
    $display(
        "tb_cellfree_fv: %0d cycles, %0d cells allocated, %0d counted as popped, %0d freed by reads, %0d released",
        cycles, pops, landings, frees, releases);
    if ((pops < cycles / 10) || (landings < cycles / 100) || (frees < cycles / 20) ||
        (releases == 0)) begin
      $error("tb_cellfree_fv: too little traffic to judge the checks");
    end
    $finish;
  end

endmodule
