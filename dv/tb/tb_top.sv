module tb_top;

  import sht_pkg::*;
  import sht_tb_pkg::*;
  import sht_tb_tests_pkg::*;
  import sht_tb_sched_pkg::*;
  import sht_tb_mig_pkg::*;
  import sht_tb_adm_pkg::*;
  import sht_tb_mcast_pkg::*;
  import sht_tb_rate_pkg::*;
  import sht_tb_timing_pkg::*;
  import sht_tb_limits_pkg::*;

  logic clk;

  sht_ctl_if ctl (.clk(clk));
  sht_in_if in_bus (.clk(clk));
  sht_eg_if eg_bus (.clk(clk));
  sht_apb_if apb_bus (.clk(clk));
  sht_axi_if axi_bus (.clk(clk));

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  sht_top dut (
      .i_clk          (clk),
      .i_rst_n        (ctl.rst_n),
      .i_in_tvalid    (in_bus.tvalid),
      .o_in_tready    (in_bus.tready),
      .i_in_tdata     (in_bus.tdata),
      .i_in_tkeep     (in_bus.tkeep),
      .i_in_tlast     (in_bus.tlast),
      .i_in_tuser     (in_bus.tuser),
      .o_eg_tvalid    (eg_bus.tvalid),
      .i_eg_tready    (eg_bus.tready),
      .o_eg_tdata     (eg_bus.tdata),
      .o_eg_tkeep     (eg_bus.tkeep),
      .o_eg_tlast     (eg_bus.tlast),
      .o_eg_tdest     (eg_bus.tdest),
      .o_eg_tuser     (eg_bus.tuser),
      .i_credit_return(eg_bus.credit_return),
      .o_pfc_xoff     (eg_bus.pfc_xoff),
      .i_pfc_pause    (eg_bus.pfc_pause),
      .o_axi_awvalid  (axi_bus.awvalid),
      .i_axi_awready  (axi_bus.awready),
      .o_axi_awid     (axi_bus.awid),
      .o_axi_awaddr   (axi_bus.awaddr),
      .o_axi_awlen    (axi_bus.awlen),
      .o_axi_awsize   (axi_bus.awsize),
      .o_axi_awburst  (axi_bus.awburst),
      .o_axi_wvalid   (axi_bus.wvalid),
      .i_axi_wready   (axi_bus.wready),
      .o_axi_wdata    (axi_bus.wdata),
      .o_axi_wstrb    (axi_bus.wstrb),
      .o_axi_wlast    (axi_bus.wlast),
      .i_axi_bvalid   (axi_bus.bvalid),
      .o_axi_bready   (axi_bus.bready),
      .i_axi_bid      (axi_bus.bid),
      .i_axi_bresp    (axi_bus.bresp),
      .o_axi_arvalid  (axi_bus.arvalid),
      .i_axi_arready  (axi_bus.arready),
      .o_axi_arid     (axi_bus.arid),
      .o_axi_araddr   (axi_bus.araddr),
      .o_axi_arlen    (axi_bus.arlen),
      .o_axi_arsize   (axi_bus.arsize),
      .o_axi_arburst  (axi_bus.arburst),
      .i_axi_rvalid   (axi_bus.rvalid),
      .o_axi_rready   (axi_bus.rready),
      .i_axi_rid      (axi_bus.rid),
      .i_axi_rdata    (axi_bus.rdata),
      .i_axi_rresp    (axi_bus.rresp),
      .i_axi_rlast    (axi_bus.rlast),
      .i_apb_psel     (apb_bus.psel),
      .i_apb_penable  (apb_bus.penable),
      .i_apb_pwrite   (apb_bus.pwrite),
      .i_apb_paddr    (apb_bus.paddr),
      .i_apb_pwdata   (apb_bus.pwdata),
      .i_apb_pstrb    (apb_bus.pstrb),
      .i_apb_pprot    (apb_bus.pprot),
      .o_apb_prdata   (apb_bus.prdata),
      .o_apb_pready   (apb_bus.pready),
      .o_apb_pslverr  (apb_bus.pslverr),
      .o_irq          (apb_bus.irq)
  );

  // port rules checked every cycle
  sht_env env;

  // outputs held low while in reset; PSLVERR too, since no access completes
  always @(posedge clk) begin
    if (ctl.rst_n === 1'b0 && (cycle > 0 || tb_reset_check_power_up)) begin
      tb_reset_cycles_checked++;
      if (in_bus.tready !== 1'b0) tb_error($sformatf("o_in_tready %b in reset, 0 expected", in_bus.tready));
      if (eg_bus.tvalid !== 1'b0) tb_error($sformatf("o_eg_tvalid %b in reset, 0 expected", eg_bus.tvalid));
      if (apb_bus.pready !== 1'b0) tb_error($sformatf("o_apb_pready %b in reset, 0 expected", apb_bus.pready));
      if (apb_bus.pslverr !== 1'b0)
        tb_error($sformatf("o_apb_pslverr %b in reset, 0 expected", apb_bus.pslverr));
      if (eg_bus.pfc_xoff !== '0)
        tb_error($sformatf("o_pfc_xoff 0x%012h in reset, 0 expected", eg_bus.pfc_xoff));
      if (apb_bus.irq !== 1'b0) tb_error($sformatf("o_irq %b in reset, 0 expected", apb_bus.irq));
      if ({axi_bus.awvalid, axi_bus.wvalid, axi_bus.bready, axi_bus.arvalid, axi_bus.rready} !==
          5'b0)
        tb_error($sformatf(
                 "AXI AWVALID WVALID BREADY ARVALID RREADY %b in reset, 00000 expected",
                 {axi_bus.awvalid, axi_bus.wvalid, axi_bus.bready, axi_bus.arvalid, axi_bus.rready}));
    end else if (ctl.rst_n === 1'b1 && env != null) begin
      if ($isunknown(
              in_bus.tready
          ) || $isunknown(
              eg_bus.tvalid
          ) || $isunknown(
              apb_bus.pready
          ) || $isunknown(
              apb_bus.irq
          ) || $isunknown(
              eg_bus.pfc_xoff
          ))
        tb_error("control output unknown out of reset");
      // lossy in the active configuration, not the shadow
      if (cycle > env.firmware.apb.last_commit_cycle + 16) begin
        bit [47:0] active;
        active = env.firmware.lossless_active[env.firmware.lossless_active.size()-1];
        for (int k = 0; k < 48; k++)
        if (eg_bus.pfc_xoff[k] === 1'b1 && !active[k])
          tb_error($sformatf("XOFF asserted for lossy class %0d", k));
      end
    end
  end

  // refused ingress beats
  always @(posedge clk) begin
    if (ctl.rst_n !== 1'b1) tb_in_wait_cycles <= 0;
    else if (in_bus.tvalid === 1'b1 && in_bus.tready !== 1'b1 && env != null && env.dram.init_done)
      tb_in_wait_cycles <= tb_in_wait_cycles + 1;
  end

  // XOFF edges, timed against the model
  logic [47:0] xoff_previous;

  always @(posedge clk) begin
    if (ctl.rst_n !== 1'b1 || env == null) xoff_previous <= '0;
    else begin
      for (int k = 0; k < 48; k++)
      if (eg_bus.pfc_xoff[k] !== xoff_previous[k])
        sht_model_xoff_edge(k, cycle, int'(eg_bus.pfc_xoff[k] === 1'b1));
      xoff_previous <= eg_bus.pfc_xoff;
    end
  end

  property p_egress_hold;
    @(posedge clk) disable iff (ctl.rst_n !== 1'b1)
    eg_bus.tvalid && !eg_bus.tready |=> eg_bus.tvalid && $stable(
        eg_bus.tdata
    ) && $stable(
        eg_bus.tkeep
    ) && $stable(
        eg_bus.tlast
    ) && $stable(
        eg_bus.tdest
    ) && $stable(
        eg_bus.tuser
    );
  endproperty

  property p_axi_aw_hold;
    @(posedge clk) disable iff (ctl.rst_n !== 1'b1)
    axi_bus.awvalid && !axi_bus.awready |=> axi_bus.awvalid && $stable(
        axi_bus.awaddr
    );
  endproperty

  property p_axi_ar_hold;
    @(posedge clk) disable iff (ctl.rst_n !== 1'b1)
    axi_bus.arvalid && !axi_bus.arready |=> axi_bus.arvalid && $stable(
        axi_bus.araddr
    );
  endproperty

  property p_apb_error_ready;
    @(posedge clk) disable iff (ctl.rst_n !== 1'b1)
    apb_bus.pslverr |-> apb_bus.pready || !(apb_bus.psel && apb_bus.penable);
  endproperty

  a_egress_hold :
  assert property (p_egress_hold)
  else tb_error("egress beat changed or withdrawn before TREADY");
  a_axi_aw_hold :
  assert property (p_axi_aw_hold)
  else tb_error("AXI AW request changed before AWREADY");
  a_axi_ar_hold :
  assert property (p_axi_ar_hold)
  else tb_error("AXI AR request changed before ARREADY");
  a_apb_error_ready :
  assert property (p_apb_error_ready)
  else tb_error("PSLVERR outside a completing access");

  // run the test named by +TEST
  initial begin
    string name;
    sht_test test;
    longint timeout;
    int seed;
    cycle = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    env  = new(ctl, in_bus, eg_bus, apb_bus, axi_bus);
    test = create_sched_test(name, env);
    // before create_test, whose line_rate_N parse would also take line_rate_N_spill
    if (test == null) test = create_rate_test(name, env);
    if (test == null) test = create_test(name, env);
    if (test == null) test = create_migration_test(name, env);
    if (test == null) test = create_adm_test(name, env);
    if (test == null) test = create_mcast_test(name, env);
    if (test == null) test = create_timing_test(name, env);
    if (test == null) test = create_limits_test(name, env);
    if (test == null) begin
      $display("FAIL %s: no such test", name);
      $error("unknown test %s", name);
      $finish;
    end
    timeout = test.timeout;
    void'($value$plusargs("TIMEOUT=%d", timeout));
    env.start();
    fork
      begin
        env.bring_up();
        test.body();
        env.check_conservation();
        env.check_buffer_budget(name);
        test.summary();
      end
      begin
        while (cycle < timeout && tb_stop_reason == "") @(negedge clk);
        if (tb_stop_reason != "") tb_error(tb_stop_reason);
        else tb_error($sformatf("watchdog: test still running after %0d cycles", timeout));
      end
    join_any
    if (sht_model_errors() > 0 || error_count > 0 || check_count == 0) begin
      $display("FAIL %s: %0d testbench errors, %0d model errors, %0d checks, cycle %0d", name,
               error_count, sht_model_errors(), check_count, cycle);
      $error("test %s failed", name);
    end else begin
      $display("PASS %s: %0d checks, cycle %0d", name, check_count, cycle);
    end
    $finish;
  end

endmodule
