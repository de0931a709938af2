module tb_ram_sp_check #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned INDEX = 0,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  logic en;
  logic we;
  logic [AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  sht_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  // reference array, with a written flag per entry
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expect_data;
  bit expect_known;
  bit read_issued;
  bit read_last;

  string test_name;
  int unsigned seed;
  longint cycle;
  longint cycles;
  int errors;
  longint reads_checked;
  longint holds_checked;
  longint rereads;
  int access_percent;
  int write_percent;
  int reread_percent;
  logic [AW-1:0] fill_addr;
  bit fill_reading;
  logic [AW-1:0] last_waddr;

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return pick(0, 99) < percent;
  endfunction

  function automatic logic [WIDTH-1:0] any_data();
    logic [WIDTH-1:0] data = '0;
    for (int b = 0; b < WIDTH; b += 32) begin
      data = (data << 32) | WIDTH'($urandom);
    end
    return data;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20)
      $error("[%0d] single port DEPTH %0d WIDTH %0d: %s", cycle, DEPTH, WIDTH, what);
  endtask

  task automatic drive();
    bit next_en;
    bit next_we;
    logic [AW-1:0] next_addr;

    next_en   = chance(access_percent);
    next_we   = chance(write_percent);
    next_addr = AW'($urandom % DEPTH);
    if (test_name == "fill") begin
      next_en   = 1'b1;
      next_we   = !fill_reading;
      next_addr = fill_addr;
      if (fill_addr == AW'(DEPTH - 1)) begin
        fill_reading = 1'b1;
        fill_addr = '0;
      end else begin
        fill_addr = fill_addr + 1'b1;
      end
    end else if (!next_we && chance(reread_percent)) begin
      // read back the entry written last, in the next cycle or later
      next_addr = last_waddr;
      rereads++;
    end
    if (next_en && next_we) last_waddr = next_addr;

    en    <= next_en;
    we    <= next_we;
    addr  <= next_addr;
    wdata <= any_data();
  endtask

  task automatic step();
    if (read_issued && expect_known) begin
      if (rdata !== expect_data) begin
        fail($sformatf("read data %h, expected %h", rdata, expect_data));
      end else if (read_last) begin
        reads_checked++;
      end else begin
        holds_checked++;
      end
    end
    read_last = en && !we;

    if (en && !we) begin
      expect_data  = model[addr];
      expect_known = written[addr];
      read_issued  = 1'b1;
    end
    if (en && we) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
    end
  endtask

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    errors = 0;
    cycle = 0;
    reads_checked = 0;
    holds_checked = 0;
    rereads = 0;
    fill_addr = '0;
    fill_reading = 1'b0;
    last_waddr = '0;
    read_issued = 1'b0;
    read_last = 1'b0;
    expect_known = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    for (int a = 0; a < DEPTH; a++) begin
      written[a] = 1'b0;
    end

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed * 32'd977 + INDEX));

    case (test_name)
      "random": begin
        access_percent = 70;
        write_percent = 50;
        reread_percent = 30;
        cycles = 200000;
      end
      "collide": begin
        access_percent = 100;
        write_percent = 50;
        reread_percent = 70;
        cycles = 200000;
      end
      "fill": begin
        access_percent = 0;
        write_percent = 0;
        reread_percent = 0;
        cycles = 2 * longint'(DEPTH) + 2;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    @(posedge i_clk);
    drive();
    while (cycle < cycles) begin
      @(posedge i_clk);
      cycle++;
      step();
      drive();
    end

    $display("tb_ram: single port DEPTH %0d WIDTH %0d: reads %0d, held reads %0d, rereads %0d",
             DEPTH, WIDTH, reads_checked, holds_checked, rereads);
    if (reads_checked == 0) fail("no read checked");
    if (test_name != "fill" && holds_checked == 0) fail("no held read data checked");
    if (test_name == "fill" && reads_checked < longint'(DEPTH) - 1)
      fail("not every entry was read back");
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
