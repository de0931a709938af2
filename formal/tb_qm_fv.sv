module tb_qm_fv;

  import sht_pkg::*;

  logic i_clk = 1'b0;
  logic i_rst_n;
  logic [63:0] i_stim;
  int unsigned cycles;
  int unsigned launches = 0;
  int unsigned spill_pops = 0;
  int unsigned splices = 0;

  always #1 i_clk = !i_clk;

  sht_qm_fv u_fv (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_stim (i_stim)
  );

  // activity, so that a run whose checks never fire fails
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      launches <= launches + 32'(u_fv.launch_out_valid);
      spill_pops <= spill_pops + 32'(u_fv.sp_resp_valid);
      splices <= splices + 32'(u_fv.mig_evt_valid && (u_fv.mig_evt.kind == MEV_SPLICED));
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
        repeat (4) @(posedge i_clk);
        i_rst_n <= 1'b1;
      end
      i_stim <= {$urandom, $urandom};
      @(posedge i_clk);
    end
    $display("tb_qm_fv: %0d cycles, %0d launches, %0d spill pops, %0d splices", cycles, launches,
             spill_pops, splices);
    if ((launches < cycles / 20) || (spill_pops < cycles / 200) || (splices < cycles / 1000)) begin
      $error("tb_qm_fv: too little traffic to judge the checks");
    end
    $finish;
  end

endmodule
