`timescale 1ns / 1ps

module tb_gate_xcheck;
  import sht_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES_DEFAULT = 4000;

  logic clk;
  logic rst_n;

  logic o_in_tready;
  logic o_eg_tvalid;
  logic [BEAT_DATA_W-1:0] o_eg_tdata;
  logic [BEAT_KEEP_W-1:0] o_eg_tkeep;
  logic o_eg_tlast;
  logic [PORT_W-1:0] o_eg_tdest;
  logic [EG_USER_W-1:0] o_eg_tuser;
  logic [NUM_PORTS*NUM_PRIOS-1:0] o_pfc_xoff;
  logic o_axi_awvalid;
  logic [AXI_ID_W-1:0] o_axi_awid;
  logic [AXI_ADDR_W-1:0] o_axi_awaddr;
  logic [7:0] o_axi_awlen;
  logic [2:0] o_axi_awsize;
  logic [1:0] o_axi_awburst;
  logic o_axi_wvalid;
  logic [AXI_DATA_W-1:0] o_axi_wdata;
  logic [AXI_STRB_W-1:0] o_axi_wstrb;
  logic o_axi_wlast;
  logic o_axi_bready;
  logic o_axi_arvalid;
  logic [AXI_ID_W-1:0] o_axi_arid;
  logic [AXI_ADDR_W-1:0] o_axi_araddr;
  logic [7:0] o_axi_arlen;
  logic [2:0] o_axi_arsize;
  logic [1:0] o_axi_arburst;
  logic o_axi_rready;
  logic [APB_DATA_W-1:0] o_apb_prdata;
  logic o_apb_pready;
  logic o_apb_pslverr;
  logic o_irq;

  // every input idle and every sink ready, so nothing but the reset moves the block
  sht_top dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_in_tvalid    (1'b0),
      .o_in_tready    (o_in_tready),
      .i_in_tdata     ('0),
      .i_in_tkeep     ('0),
      .i_in_tlast     (1'b0),
      .i_in_tuser     ('0),
      .o_eg_tvalid    (o_eg_tvalid),
      .i_eg_tready    (1'b1),
      .o_eg_tdata     (o_eg_tdata),
      .o_eg_tkeep     (o_eg_tkeep),
      .o_eg_tlast     (o_eg_tlast),
      .o_eg_tdest     (o_eg_tdest),
      .o_eg_tuser     (o_eg_tuser),
      .i_credit_return('0),
      .o_pfc_xoff     (o_pfc_xoff),
      .i_pfc_pause    ('0),
      .o_axi_awvalid  (o_axi_awvalid),
      .i_axi_awready  (1'b1),
      .o_axi_awid     (o_axi_awid),
      .o_axi_awaddr   (o_axi_awaddr),
      .o_axi_awlen    (o_axi_awlen),
      .o_axi_awsize   (o_axi_awsize),
      .o_axi_awburst  (o_axi_awburst),
      .o_axi_wvalid   (o_axi_wvalid),
      .i_axi_wready   (1'b1),
      .o_axi_wdata    (o_axi_wdata),
      .o_axi_wstrb    (o_axi_wstrb),
      .o_axi_wlast    (o_axi_wlast),
      .i_axi_bvalid   (1'b0),
      .o_axi_bready   (o_axi_bready),
      .i_axi_bid      ('0),
      .i_axi_bresp    ('0),
      .o_axi_arvalid  (o_axi_arvalid),
      .i_axi_arready  (1'b1),
      .o_axi_arid     (o_axi_arid),
      .o_axi_araddr   (o_axi_araddr),
      .o_axi_arlen    (o_axi_arlen),
      .o_axi_arsize   (o_axi_arsize),
      .o_axi_arburst  (o_axi_arburst),
      .i_axi_rvalid   (1'b0),
      .o_axi_rready   (o_axi_rready),
      .i_axi_rid      ('0),
      .i_axi_rdata    ('0),
      .i_axi_rresp    ('0),
      .i_axi_rlast    (1'b0),
      .i_apb_psel     (1'b0),
      .i_apb_penable  (1'b0),
      .i_apb_pwrite   (1'b0),
      .i_apb_paddr    ('0),
      .i_apb_pwdata   ('0),
      .i_apb_pstrb    ('0),
      .i_apb_pprot    ('0),
      .o_apb_prdata   (o_apb_prdata),
      .o_apb_pready   (o_apb_pready),
      .o_apb_pslverr  (o_apb_pslverr),
      .o_irq          (o_irq)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // control outputs, and the fields that a valid qualifies
  function automatic string unknown_controls();
    string names = "";
    if ($isunknown(o_in_tready)) names = {names, " o_in_tready"};
    if ($isunknown(o_eg_tvalid)) names = {names, " o_eg_tvalid"};
    if (o_eg_tvalid === 1'b1 && $isunknown({o_eg_tlast, o_eg_tdest})) names = {names, " o_eg_tlast/tdest"};
    if ($isunknown(o_pfc_xoff)) names = {names, " o_pfc_xoff"};
    if ($isunknown(o_axi_awvalid)) names = {names, " o_axi_awvalid"};
    if (o_axi_awvalid === 1'b1 && $isunknown({o_axi_awid, o_axi_awlen, o_axi_awsize, o_axi_awburst})) begin
      names = {names, " o_axi_aw controls"};
    end
    if ($isunknown(o_axi_wvalid)) names = {names, " o_axi_wvalid"};
    if (o_axi_wvalid === 1'b1 && $isunknown(o_axi_wlast)) names = {names, " o_axi_wlast"};
    if ($isunknown(o_axi_bready)) names = {names, " o_axi_bready"};
    if ($isunknown(o_axi_arvalid)) names = {names, " o_axi_arvalid"};
    if (o_axi_arvalid === 1'b1 && $isunknown({o_axi_arid, o_axi_arlen, o_axi_arsize, o_axi_arburst})) begin
      names = {names, " o_axi_ar controls"};
    end
    if ($isunknown(o_axi_rready)) names = {names, " o_axi_rready"};
    if ($isunknown(o_apb_pready)) names = {names, " o_apb_pready"};
    if ($isunknown(o_apb_pslverr)) names = {names, " o_apb_pslverr"};
    if ($isunknown(o_irq)) names = {names, " o_irq"};
    return names;
  endfunction

  initial begin
    int unsigned check_cycles;
    int unsigned failures;
    string names;
    failures = 0;
    if (!$value$plusargs("CYCLES=%d", check_cycles)) check_cycles = CHECK_CYCLES_DEFAULT;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.2 rst_n = 1'b1;

    // sample each cycle just before the edge, from the first cycle after reset
    for (int unsigned cycle = 1; cycle <= check_cycles; cycle++) begin
      @(negedge clk);
      names = unknown_controls();
      if (names != "") begin
        failures++;
        if (failures <= 10) $display("cycle %0d after reset: unknown%s", cycle, names);
      end
      @(posedge clk);
    end

    if (failures != 0) begin
      $display("FAIL gate_xcheck: %0d of %0d cycles with an unknown control output", failures,
               check_cycles);
      $error("control outputs unknown after reset");
    end else begin
      $display("PASS gate_xcheck: control outputs known in all %0d cycles after reset", check_cycles);
    end
    $finish;
  end

endmodule
