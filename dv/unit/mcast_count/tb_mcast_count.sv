module tb_mcast_count;

  import sht_pkg::*;

  localparam int unsigned CLS_LAT = 2;
  localparam int unsigned SMALL_CELLS = 12;
  localparam int unsigned CELLS_PER_WORD = 64;
  localparam int unsigned CLEAR_WAIT = 1100;

  logic clk;
  logic rst_n;
  logic set_valid;
  cell_id_t set_cell;
  refcnt_t set_copies;
  logic set_ready;
  logic rel_valid;
  adm_rel_t rel;
  logic rel_mcast;
  cell_id_t rel_head;
  logic out_rel_valid;
  adm_rel_t out_rel;
  logic cls_valid;
  cls_rel_t cls;

  sht_mcast_count u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_set_valid (set_valid),
      .i_set_cell  (set_cell),
      .i_set_copies(set_copies),
      .o_set_ready (set_ready),
      .i_rel_valid (rel_valid),
      .i_rel       (rel),
      .i_rel_mcast (rel_mcast),
      .i_rel_head  (rel_head),
      .o_rel_valid (out_rel_valid),
      .o_rel       (out_rel),
      .o_cls_valid (cls_valid),
      .o_cls       (cls)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // packet in flight: copies not yet released, and the class it was charged to
  typedef struct {
    cell_id_t head;
    int left;
    iclass_t iclass;
    pkt_cells_t cells;
  } packet_t;

  typedef struct {
    longint   due;
    cls_rel_t cls;
  } expect_t;

  string test_name;
  longint unsigned seed;
  longint cycle;
  int errors;

  // model
  packet_t live[$];
  expect_t expected[$];
  longint busy_until[cell_id_t];

  // knobs
  int set_percent;
  int rel_percent;
  int unicast_percent;
  int refilled_percent;
  int repeat_percent;
  int small_percent;
  int max_live;
  int neighbour_percent;
  bit full_rate;
  longint next_set_cycle;
  bit traffic_on;
  bit drain_on;
  bit set_taken;

  // what happened
  int sets_taken;
  int sets_held;
  int copies_released;
  int unicast_released;
  int refilled_released;
  int class_releases;
  int back_to_back;
  int alternating;
  int resets;
  int last_packet;
  int before_last_packet;
  int neighbours;
  int last_head;
  int ready_low;
  longint traffic_cycles;

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return pick(0, 99) < percent;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("[%0d] %s", cycle, what);
  endtask

  // a cell whose count is neither live nor being written back
  function automatic cell_id_t free_cell();
    cell_id_t c;
    for (int tries = 0; tries < 1000; tries++) begin
      if (live.size() > 0 && chance(neighbour_percent)) begin
        c = live[pick(0, live.size()-1)].head;
        c = cell_id_t'((int'(c) & ~(CELLS_PER_WORD - 1)) + pick(0, CELLS_PER_WORD - 1));
      end else if (chance(small_percent)) c = cell_id_t'(pick(0, SMALL_CELLS - 1) * 4099);
      else c = cell_id_t'(pick(0, NUM_CELLS - 1));
      if (!busy_until.exists(c) || busy_until[c] < cycle) return c;
    end
    return cell_id_t'(0);
  endfunction

  function automatic adm_rel_t random_rel();
    adm_rel_t r;
    r = '0;
    r.qid = qid_t'(pick(0, NUM_QUEUES - 1));
    r.iclass = iclass_t'(pick(0, NUM_ICLASS - 1));
    r.pool = pool_t'(pick(0, NUM_POOLS - 1));
    r.charge = charge_e'(pick(0, 2));
    r.cells = pkt_cells_t'(pick(1, MAX_PKT_CELLS));
    r.lossless = chance(30);
    r.class_release = 1'b1;
    r.desc = 1'b1;
    r.spill = chance(20);
    return r;
  endfunction

  // -------- checks at the rising edge

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      adm_rel_t want;

      // pass-through
      want = rel;
      if (rel_mcast) want.class_release = 1'b0;
      if (out_rel_valid !== rel_valid || (rel_valid && out_rel !== want)) begin
        fail("release not passed through with the class held back");
      end

      // a set is taken in every cycle after reset
      set_taken = set_valid && set_ready;
      if (set_valid && !set_ready) sets_held++;
      if (set_taken) sets_taken++;
      if (set_ready !== 1'b1) begin
        ready_low++;
        if (ready_low <= 4)
          fail($sformatf("set ready low with %0d packets counting down", live.size()));
      end

      // class release of the last copy, exactly CLS_LAT cycles after it
      if (expected.size() > 0 && expected[0].due == cycle) begin
        expect_t e;
        e = expected.pop_front();
        if (!cls_valid) begin
          fail($sformatf("no class release for class %0d, %0d cells", e.cls.iclass, e.cls.cells));
        end else if (cls !== e.cls) begin
          fail($sformatf(
               "class release class %0d cells %0d, expected class %0d cells %0d",
               cls.iclass,
               cls.cells,
               e.cls.iclass,
               e.cls.cells
               ));
        end else begin
          class_releases++;
        end
      end else if (cls_valid) begin
        fail($sformatf("class release class %0d cells %0d with no last copy", cls.iclass, cls.cells
             ));
      end
    end else begin
      set_taken = 1'b0;
    end
  end

  // -------- driver on the falling edge

  function automatic void release_copy(int index);
    packet_t p;
    p = live[index];
    rel = random_rel();
    rel.iclass = p.iclass;
    rel.cells = p.cells;
    rel_mcast = 1'b1;
    rel_head = p.head;
    rel_valid = 1'b1;
    if (last_head >= 0 && last_head != int'(p.head) &&
        last_head / CELLS_PER_WORD == int'(p.head) / CELLS_PER_WORD) begin
      neighbours++;
    end
    last_head = int'(p.head);
    live[index].left--;
    copies_released++;
    if (live[index].left == 0) begin
      expect_t e;
      e.due = cycle + CLS_LAT;
      e.cls.iclass = p.iclass;
      e.cls.cells = p.cells;
      expected.push_back(e);
      busy_until[p.head] = cycle + CLS_LAT;
      live.delete(index);
    end
  endfunction

  function automatic int find_packet(int id);
    if (id < 0) return -1;
    foreach (live[i]) begin
      if (live[i].head == cell_id_t'(id)) return i;
    end
    return -1;
  endfunction

  task automatic drive_step();
    // set, held until taken
    if (set_valid && set_taken) begin
      packet_t p;
      p.head   = set_cell;
      p.left   = int'(set_copies);
      p.iclass = iclass_t'(pick(0, NUM_ICLASS - 1));
      p.cells  = pkt_cells_t'(pick(1, MAX_PKT_CELLS));
      live.push_back(p);
      busy_until[set_cell] = 64'h7FFF_FFFF_FFFF_FFFF;
      // at full rate the next set is taken as many cycles later as this one has copies
      next_set_cycle = cycle - 1 + longint'(set_copies);
      set_valid = 1'b0;
    end
    if (!set_valid && traffic_on && live.size() < max_live &&
        (full_rate ? cycle >= next_set_cycle : chance(
            set_percent
        ))) begin
      set_cell = free_cell();
      set_copies = refcnt_t'(pick(2, MAX_COPIES));
      busy_until[set_cell] = 64'h7FFF_FFFF_FFFF_FFFF;
      set_valid = 1'b1;
    end
    if (traffic_on) traffic_cycles++;

    // one release per cycle: a copy, a unicast packet or a refilled copy
    rel_valid = 1'b0;
    rel_mcast = 1'b0;
    if (drain_on && live.size() > 0) begin
      release_copy(pick(0, live.size() - 1));
    end else if (traffic_on && chance(rel_percent)) begin
      if (chance(unicast_percent)) begin
        rel = random_rel();
        rel.class_release = chance(80);
        rel_head = cell_id_t'(pick(0, NUM_CELLS - 1));
        rel_valid = 1'b1;
        unicast_released++;
      end else if (chance(refilled_percent)) begin
        rel = random_rel();
        rel.class_release = 1'b0;
        rel.charge = CHG_REFILL;
        rel.spill = 1'b0;
        rel_mcast = 1'b1;
        rel_head = (live.size() > 0) ? live[pick(0, live.size()-1)].head :
            cell_id_t'(pick(0, NUM_CELLS - 1));
        rel_valid = 1'b1;
        refilled_released++;
      end else if (live.size() > 0) begin
        int index;
        int id_last;
        int id_before;
        id_last = last_packet;
        id_before = before_last_packet;
        index = -1;
        if (chance(repeat_percent)) index = find_packet(id_last);
        if (index < 0 && chance(repeat_percent)) index = find_packet(id_before);
        if (index < 0) index = pick(0, live.size() - 1);
        if (int'(live[index].head) == id_last) back_to_back++;
        else if (int'(live[index].head) == id_before) alternating++;
        before_last_packet = id_last;
        last_packet = int'(live[index].head);
        release_copy(index);
      end
    end
    if (!rel_valid) begin
      last_head = -1;
      last_packet = -1;
      before_last_packet = -1;
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      set_valid = 1'b0;
      rel_valid = 1'b0;
    end else begin
      drive_step();
    end
  end

  // -------- test steps

  task automatic drain();
    traffic_on = 0;
    drain_on   = 1;
    while (live.size() > 0 || set_valid) @(negedge clk);
    @(negedge clk);
    drain_on = 0;
    repeat (CLS_LAT + 2) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d class releases never came", expected.size()));
  endtask

  // the launched table is cleared in the first 1,024 cycles after reset, before any copy launches
  task automatic wait_clear();
    bit was_on;
    was_on = traffic_on;
    traffic_on = 0;
    repeat (CLEAR_WAIT) @(negedge clk);
    traffic_on = was_on;
  endtask

  task automatic mid_reset();
    @(negedge clk);
    traffic_on = 0;
    rst_n = 1'b0;
    set_valid = 1'b0;
    rel_valid = 1'b0;
    repeat (pick(1, 4)) @(negedge clk);
    live.delete();
    expected.delete();
    busy_until.delete();
    rst_n = 1'b1;
    resets++;
    wait_clear();
  endtask

  task automatic run(int rounds, int cycles_lo, int cycles_hi, bit with_reset);
    for (int round = 0; round < rounds; round++) begin
      traffic_on = 1;
      repeat (pick(cycles_lo, cycles_hi)) @(posedge clk);
      if (with_reset && chance(60)) begin
        mid_reset();
      end else begin
        drain();
      end
    end
    drain();
  endtask

  initial begin
    longint unsigned plus_seed;
    rst_n = 1'b0;
    set_valid = 1'b0;
    set_cell = '0;
    set_copies = '0;
    rel_valid = 1'b0;
    rel = '0;
    rel_mcast = 1'b0;
    rel_head = '0;
    cycle = 0;
    errors = 0;
    traffic_on = 0;
    drain_on = 0;
    set_taken = 0;
    last_packet = -1;
    before_last_packet = -1;
    set_percent = 30;
    rel_percent = 70;
    unicast_percent = 20;
    refilled_percent = 10;
    repeat_percent = 30;
    small_percent = 30;
    max_live = 24;
    neighbour_percent = 0;
    full_rate = 0;
    next_set_cycle = 0;
    neighbours = 0;
    last_head = -1;
    ready_low = 0;
    traffic_cycles = 0;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", plus_seed)) plus_seed = 1;
    seed = plus_seed;
    void'($urandom(int'(seed)));

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait_clear();

    case (test_name)
      "random": run(20, 200, 2000, 0);
      "back_to_back": begin
        // copies of one or two packets in consecutive cycles
        rel_percent = 100;
        unicast_percent = 0;
        refilled_percent = 0;
        repeat_percent = 90;
        max_live = 3;
        run(20, 200, 1000, 0);
      end
      "set_busy": begin
        // sets keep arriving while copies count down
        set_percent = 100;
        rel_percent = 95;
        unicast_percent = 5;
        small_percent = 80;
        max_live = 8;
        run(20, 200, 1000, 0);
      end
      "reset_mid": run(30, 50, 600, 1);
      "full_rate": begin
        // a set every c cycles and a count-down in every cycle
        full_rate = 1;
        rel_percent = 100;
        unicast_percent = 0;
        refilled_percent = 0;
        repeat_percent = 40;
        small_percent = 20;
        neighbour_percent = 30;
        max_live = 64;
        run(10, 300, 1500, 0);
      end
      "neighbours": begin
        // packets on cells of one word of the launched table, counted down interleaved
        rel_percent = 100;
        unicast_percent = 10;
        refilled_percent = 10;
        repeat_percent = 20;
        small_percent = 10;
        neighbour_percent = 80;
        max_live = 8;
        run(20, 200, 1000, 0);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    $display("tb_mcast_count: test %s seed %0d cycles %0d", test_name, seed, cycle);
    $display("tb_mcast_count: sets %0d (held %0d cycles), copies %0d, unicast %0d, refilled %0d",
             sets_taken, sets_held, copies_released, unicast_released, refilled_released);
    $display("tb_mcast_count: class releases %0d, back-to-back %0d, alternating %0d, resets %0d",
             class_releases, back_to_back, alternating, resets);
    $display(
        "tb_mcast_count: traffic cycles %0d, neighbour count-downs %0d, set ready low %0d cycles",
        traffic_cycles, neighbours, ready_low);
    if (class_releases == 0) fail("no class release checked");
    if (test_name == "back_to_back" && back_to_back == 0) fail("no back-to-back copies");
    if (sets_held != 0) fail($sformatf("sets held for %0d cycles", sets_held));
    if (test_name == "reset_mid" && resets == 0) fail("no reset in traffic");
    if (full_rate && sets_taken * MAX_COPIES < traffic_cycles / 2) begin
      fail($sformatf("%0d sets in %0d cycles of traffic", sets_taken, traffic_cycles));
    end
    if ((full_rate || test_name == "neighbours") && neighbours == 0) begin
      fail("no count-down right after one of another cell of its word");
    end
    if (errors != 0) $fatal(1, "tb_mcast_count: FAIL, %0d errors", errors);
    $display("tb_mcast_count: PASS");
    $finish;
  end

endmodule
