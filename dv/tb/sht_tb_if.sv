// The interfaces are driven and sampled through virtual interface handles,
// which the linter does not follow, and the clock is used by those handles.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off DECLFILENAME */

interface sht_in_if (
    input logic clk
);
  logic          tvalid;
  logic          tready;
  logic [1023:0] tdata;
  logic [ 127:0] tkeep;
  logic          tlast;
  logic [  39:0] tuser;
endinterface

interface sht_eg_if (
    input logic clk
);
  logic          tvalid;
  logic          tready;
  logic [1023:0] tdata;
  logic [ 127:0] tkeep;
  logic          tlast;
  logic [   2:0] tdest;
  logic [  11:0] tuser;
  logic [   5:0] credit_return;
  logic [  47:0] pfc_xoff;
  logic [  47:0] pfc_pause;
endinterface

interface sht_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [19:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
endinterface

interface sht_axi_if (
    input logic clk
);
  logic         awvalid;
  logic         awready;
  logic [  6:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         wvalid;
  logic         wready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  6:0] bid;
  logic [  1:0] bresp;
  logic         arvalid;
  logic         arready;
  logic [  6:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         rvalid;
  logic         rready;
  logic [  6:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
endinterface

interface sht_ctl_if (
    input logic clk
);
  logic rst_n;
endinterface
