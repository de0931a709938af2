module tb_ram_check #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned INDEX = 0,
    parameter bit WRITE_AHEAD = 1'b0,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  // aligned group read in one sweep, at least the largest packing of the wrapper
  localparam int unsigned GROUP = (DEPTH < 64) ? DEPTH : 64;

  logic re;
  logic [AW-1:0] raddr;
  logic [WIDTH-1:0] rdata;
  logic we;
  logic [AW-1:0] waddr;
  logic [WIDTH-1:0] wdata;

  sht_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .WRITE_AHEAD(WRITE_AHEAD)
  ) u_dut (
      .i_clk  (i_clk),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata)
  );

  // reference array, with a written flag per entry
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expect_data;
  bit expect_known;

  // a write given ahead reaches the array one edge later than it is given
  bit pending_we;
  logic [AW-1:0] pending_waddr;
  logic [WIDTH-1:0] pending_wdata;

  string test_name;
  int unsigned seed;
  longint cycle;
  longint cycles;
  int errors;
  longint reads_checked;
  longint same_address;
  longint same_pair;
  longint same_group;
  longint sweeps;
  longint holds_checked;

  // stimulus knobs and sweep state
  int read_percent;
  int write_percent;
  int collide_percent;
  int sweep_percent;
  int sweep_left;
  logic [AW-1:0] sweep_addr;
  logic [AW-1:0] fill_addr;
  bit fill_reading;
  bit read_issued;
  bit read_last;

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return pick(0, 99) < percent;
  endfunction

  function automatic logic [AW-1:0] any_address();
    return AW'($urandom % DEPTH);
  endfunction

  function automatic logic [WIDTH-1:0] any_data();
    logic [WIDTH-1:0] data = '0;
    for (int b = 0; b < WIDTH; b += 32) begin
      data = (data << 32) | WIDTH'($urandom);
    end
    return data;
  endfunction

  // an address near the given one, in the same aligned group (same macro word for small offsets)
  function automatic logic [AW-1:0] near(logic [AW-1:0] base);
    logic [AW-1:0] other;
    other = base ^ (AW'(1) << pick(0, $clog2(GROUP) - 1));
    return (int'(other) < DEPTH) ? other : base;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("[%0d] DEPTH %0d WIDTH %0d: %s", cycle, DEPTH, WIDTH, what);
  endtask

  // next cycle's read and write
  task automatic drive();
    logic [AW-1:0] next_raddr;
    logic [AW-1:0] next_waddr;
    bit next_re;
    bit next_we;

    next_re = chance(read_percent);
    next_we = chance(write_percent);
    next_raddr = any_address();
    next_waddr = any_address();

    if (test_name == "fill") begin
      // write every entry in order, then read every entry in order
      next_re = fill_reading;
      next_we = !fill_reading;
      next_raddr = fill_addr;
      next_waddr = fill_addr;
      if (fill_addr == AW'(DEPTH - 1)) begin
        fill_reading = 1'b1;
        fill_addr = '0;
      end else begin
        fill_addr = fill_addr + 1'b1;
      end
    end else if (sweep_left > 0) begin
      // every entry of an aligned group, one a cycle, with writes into the same group
      next_re = 1'b1;
      next_raddr = sweep_addr;
      next_waddr = chance(50) ? near(sweep_addr) : sweep_addr;
      sweep_addr = AW'((int'(sweep_addr) + 1) % DEPTH);
      sweep_left--;
    end else if (chance(sweep_percent)) begin
      sweep_addr = AW'((int'(any_address()) / GROUP) * GROUP);
      sweep_left = GROUP;
      sweeps++;
      next_re = 1'b0;
    end else if (chance(collide_percent)) begin
      next_re = 1'b1;
      next_we = 1'b1;
      next_waddr = chance(40) ? next_raddr : near(next_raddr);
    end

    if (next_re && next_we) begin
      if (next_raddr == next_waddr) same_address++;
      else if ((next_raddr >> 1) == (next_waddr >> 1)) same_pair++;
      else if (int'(next_raddr) / GROUP == int'(next_waddr) / GROUP) same_group++;
    end

    re    <= next_re;
    raddr <= next_raddr;
    we    <= next_we;
    waddr <= next_waddr;
    wdata <= any_data();
  endtask

  // one clock edge: check what the wrapper shows, then apply the edge to the model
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
    read_last = re;

    if (re) begin
      expect_data  = model[raddr];
      expect_known = written[raddr];
      read_issued  = 1'b1;
    end
    if (WRITE_AHEAD) begin
      if (pending_we) begin
        model[pending_waddr]   = pending_wdata;
        written[pending_waddr] = 1'b1;
      end
      pending_we    = we;
      pending_waddr = waddr;
      pending_wdata = wdata;
    end else if (we) begin
      model[waddr]   = wdata;
      written[waddr] = 1'b1;
    end
  endtask

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    errors = 0;
    cycle = 0;
    reads_checked = 0;
    holds_checked = 0;
    same_address = 0;
    same_pair = 0;
    same_group = 0;
    sweeps = 0;
    sweep_left = 0;
    fill_addr = '0;
    fill_reading = 1'b0;
    read_issued = 1'b0;
    read_last = 1'b0;
    expect_known = 1'b0;
    pending_we = 1'b0;
    pending_waddr = '0;
    pending_wdata = '0;
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    for (int a = 0; a < DEPTH; a++) begin
      written[a] = 1'b0;
    end

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed * 32'd977 + INDEX));

    case (test_name)
      "random": begin
        read_percent = 60;
        write_percent = 60;
        collide_percent = 20;
        sweep_percent = 2;
        cycles = 200000;
      end
      "collide": begin
        // a read and a write every cycle, mostly within one macro word
        read_percent = 100;
        write_percent = 100;
        collide_percent = 80;
        sweep_percent = 5;
        cycles = 200000;
      end
      "fill": begin
        read_percent = 0;
        write_percent = 0;
        collide_percent = 0;
        sweep_percent = 0;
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

    $display("tb_ram: DEPTH %0d WIDTH %0d: reads %0d, held reads %0d, sweeps %0d", DEPTH, WIDTH,
             reads_checked, holds_checked, sweeps);
    $display("tb_ram: DEPTH %0d WIDTH %0d: read and write of one address %0d, pair %0d, group %0d",
             DEPTH, WIDTH, same_address, same_pair, same_group);
    if (reads_checked == 0) fail("no read checked");
    if (test_name != "fill" && DEPTH > 1) begin
      if (same_address == 0) fail("no read and write of one address in a cycle");
      if (same_pair == 0) fail("no read and write of two entries of one pair in a cycle");
      if (sweeps == 0) fail("no sweep of an aligned group");
    end
    if (test_name == "random" && holds_checked == 0) fail("no held read data checked");
    if (test_name == "fill" && reads_checked < longint'(DEPTH) - 1)
      fail("not every entry was read back");
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
