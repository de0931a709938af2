// Class members are set and read through object handles, which the linter does
// not follow, and the testbench widens sideband fields to int and cycle counts
// to longint on purpose. Each file holds several classes of one package.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off VARHIDDEN */

package sht_tb_tests_pkg;

  import sht_pkg::*;
  import sht_tb_pkg::*;

  // Tests whose configuration breaks the buffer budget on purpose, with the
  // reason. Every other test must meet it and end with BUF_STALL_CNT at 0.
  function automatic string budget_broken_reason(string test_name);
    case (test_name)
      default: return "";
    endcase
  endfunction

  class sht_env;
    virtual sht_ctl_if ctl;
    virtual sht_in_if in_vif;
    virtual sht_eg_if eg_vif;
    sht_ledger ledger;
    sht_ingress_driver ingress;
    sht_apb_driver apb;
    sht_firmware firmware;
    sht_egress_env egress;
    sht_dram_model dram;
    sht_counter_checker counters;
    longint reset_release_cycle;

    function new(virtual sht_ctl_if ctl_bus, virtual sht_in_if in_bus, virtual sht_eg_if eg_bus,
                 virtual sht_apb_if apb_vif, virtual sht_axi_if axi_vif);
      ctl = ctl_bus;
      in_vif = in_bus;
      eg_vif = eg_bus;
      ledger = new();
      ingress = new(in_vif, ledger);
      apb = new(apb_vif);
      firmware = new(apb);
      egress = new(eg_vif, ledger, firmware);
      dram = new(axi_vif);
      dram.ctl = ctl;
      egress.ctl = ctl;
      dram.ledger = ledger;
      dram.firmware = firmware;
      counters = new(apb, firmware, eg_vif);
    endfunction

    function void clear_state();
      sht_model_reset();
      ledger.clear();
      firmware.reset_view();
      egress.reset();
      dram.reset();
      counters.reset();
      apb.idle();
    endfunction

    task automatic start();
      clear_state();
      ingress.idle();
      ctl.rst_n = 1'b0;
      fork
        ingress.run();
        egress.run();
        dram.run();
      join_none
      repeat (16) @(negedge ctl.clk);
      ctl.rst_n = 1'b1;
      reset_release_cycle = cycle;
    endtask

    // flop registers with their reset values, taken in turn for the access
    // in the first cycle after a reset
    function void reset_register(int pick, output bit [19:0] addr, output bit [31:0] value);
      case (pick % 10)
        0: begin addr = REG_ID; value = BLOCK_ID; end
        1: begin addr = REG_STATUS; value = 32'h2; end
        2: begin addr = REG_FREE_CELLS; value = 32'd65536; end
        3: begin addr = REG_DESC_USED; value = 32'h0; end
        4: begin addr = REG_GLOBAL_CFG; value = 32'h0; end
        5: begin addr = REG_DESC_RESERVE; value = 32'd1024; end
        6: begin addr = REG_POOL_SIZE; value = 32'h3000; end
        7: begin addr = REG_REFILL_POOL_SIZE; value = 32'd4096; end
        8: begin addr = REG_PORT_CREDIT_INIT + 20'h4; value = 32'(CREDIT_INIT_RESET); end
        default: begin addr = REG_LEN_ERR_CNT; value = 32'h0; end
      endcase
    endfunction

    // Reset for hold cycles with a packet's first beat offered, then start
    // an APB read of a flop register in the first cycle after reset. The
    // beat must be refused and the read must complete after its two wait
    // states with the reset value. Until INIT_DONE the stream and the AXI
    // master stay idle and a RAM-window access waits. The testbench and the
    // model restart with the block.
    task automatic reset_pulse(int hold, sht_packet first, bit table_first, output longint released,
                               output longint init_seen, input int first_register = -1);
      bit [19:0] addr;
      bit [31:0] expected;
      bit [31:0] value;
      bit err;
      int gap = ingress.gap_percent;
      int reset_checks = tb_reset_cycles_checked;
      longint first_ready = -1;
      longint first_axi = -1;
      longint table_done = -1;
      // called at a falling edge, so reset starts in the next cycle
      reset_register(first_register >= 0 ? first_register : $urandom_range(9), addr, expected);
      ingress.manual = 1;
      ctl.rst_n = 1'b0;
      egress.in_reset = 1;
      ingress.flush();
      egress.abandon_open();
      clear_state();
      ledger.sent[first.id] = first;
      apb.tables_ready = 0;
      dram.init_done = 0;
      in_vif.tvalid = 1'b1;
      in_vif.tdata = first.beat_data(0);
      in_vif.tkeep = first.beat_keep(0);
      in_vif.tlast = first.beats == 1;
      in_vif.tuser = first.sideband();
      repeat (hold) @(negedge ctl.clk);
      ctl.rst_n = 1'b1;
      egress.in_reset = 0;
      egress.abandon_open();
      apb.vif.psel = 1'b1;
      apb.vif.penable = 1'b0;
      apb.vif.pwrite = 1'b0;
      apb.vif.paddr = addr;
      released = cycle;

      // stream and AXI master idle until INIT_DONE
      fork
        begin
          while ((first_ready < 0 || first_axi < 0) && cycle < released + 2 * INIT_DONE_MAX) begin
            @(posedge ctl.clk);
            if (first_ready < 0 && in_vif.tready === 1'b1) first_ready = cycle;
            if (first_axi < 0 && (dram.vif.awvalid === 1'b1 || dram.vif.wvalid === 1'b1 ||
                                  dram.vif.arvalid === 1'b1))
              first_axi = cycle;
          end
        end
      join_none

      // the first cycle after reset: setup phase and a refused beat
      @(posedge ctl.clk);
      tb_check(tb_reset_cycles_checked - reset_checks == hold, $sformatf(
               "ports checked in %0d of the %0d reset cycles", tb_reset_cycles_checked - reset_checks,
               hold));
      tb_check(in_vif.tready === 1'b0, "ingress beat taken in the first cycle after reset");
      tb_check(apb.vif.pready === 1'b0, $sformatf(
               "PREADY %b in the setup phase started in the first cycle after reset",
               apb.vif.pready));
      ingress.gap_percent = 0;
      ingress.first_accept = -1;
      send(first);
      ingress.manual = 0;

      // two wait states, then the third access cycle completes with the
      // reset value; a late answer is still waited for
      @(negedge ctl.clk);
      apb.vif.penable = 1'b1;
      for (int wait_state = 0; wait_state < 2; wait_state++) begin
        @(posedge ctl.clk);
        tb_check(apb.vif.pready === 1'b0, $sformatf(
                 "read of 0x%05h started in the first cycle after reset: PREADY %b in access cycle %0d, two wait states expected",
                 addr, apb.vif.pready, wait_state + 1));
      end
      @(posedge ctl.clk);
      tb_check(apb.vif.pready === 1'b1 && apb.vif.pslverr === 1'b0 && apb.vif.prdata === expected,
               $sformatf(
               "read of 0x%05h started in the first cycle after reset: PREADY %b PSLVERR %b data 0x%08h in access cycle 3, 0x%08h expected",
               addr,
               apb.vif.pready,
               apb.vif.pslverr,
               apb.vif.prdata,
               expected
               ));
      for (int i = 0; i < 2000 && apb.vif.pready !== 1'b1; i++) @(posedge ctl.clk);
      @(negedge ctl.clk);
      apb.idle();

      apb.timeout_cycles = 5000;
      init_seen = released;
      if (table_first) begin
        bit [19:0] window[4] = '{REG_QCFG, REG_QSTAT, REG_MCAST, REG_STATS + 20'd16};
        bit [19:0] table_addr = window[$urandom_range(3)] + 20'(32 * $urandom_range(255));
        apb.access(1'b0, table_addr, 32'h0, 4'h0, value, err);
        tb_check(!err && value == 32'h0, $sformatf(
                 "read of 0x%05h first after reset: 0x%08h, PSLVERR %0b", table_addr, value, err));
        tb_check(apb.last_wait > 0, "table read completed before INIT_DONE");
        table_done = cycle - 1;
      end else begin
        apb.access(1'b1, REG_COMMIT, 32'h1, 4'hF, value, err);
        tb_check(err, "COMMIT before INIT_DONE was not refused");
      end
      apb.timeout_cycles = 20000;
      do begin
        apb.read(REG_STATUS, value);
        if (!value[0]) begin
          init_seen = apb.last_taken + 1;
          tb_check(value == 32'h2, $sformatf("STATUS before INIT_DONE: 0x%08h", value));
          tb_check(table_done < 0, $sformatf(
                   "table read completed at cycle %0d, STATUS.INIT_DONE still clear at %0d",
                   table_done, cycle - 1));
        end
      end while (!value[0]);
      tb_check(init_seen - released < INIT_DONE_MAX, $sformatf(
               "INIT_DONE still low %0d cycles after reset", init_seen - released));
      // allow for STATUS being read a cycle before the access completes
      tb_check(first_ready < 0 || first_ready >= init_seen - 1, $sformatf(
               "ingress TREADY high at cycle %0d, INIT_DONE still low at %0d", first_ready, init_seen
               ));
      tb_check(first_axi < 0 || first_axi >= init_seen - 1, $sformatf(
               "AXI request at cycle %0d, INIT_DONE still low at %0d", first_axi, init_seen));
      apb.tables_ready = 1;
      dram.init_done = 1;
      ingress.gap_percent = gap;

      // every register and table entry holds its reset value
      for (int i = 1; i < 10; i++) begin
        if (i == 2 || i == 3) continue;
        reset_register(i, addr, expected);
        if (i == 1) expected = 32'h3;
        apb.read(addr, value);
        tb_check(value == expected, $sformatf(
                 "0x%05h reads 0x%08h after reset, 0x%08h expected", addr, value, expected));
      end
      begin
        int q = first.qid ^ 10'h200;
        apb.read(REG_QCFG + 20'(16 * q), value);
        tb_check(value == 32'h0, $sformatf("QCFG[%0d] after reset: 0x%08h", q, value));
        apb.read(REG_QSTAT + 20'(16 * q), value);
        tb_check(value == 32'h0, $sformatf("QSTAT_ONCHIP[%0d] after reset: 0x%08h", q, value));
        apb.read(REG_MCAST + 20'(32 * $urandom_range(255) + 4 * $urandom_range(6)), value);
        tb_check(value == 32'h0, $sformatf("MCAST entry after reset: 0x%08h", value));
      end
      settle(200);
      tb_check(ingress.first_accept >= init_seen - 1, $sformatf(
               "first ingress beat after reset taken at cycle %0d, INIT_DONE still low at %0d",
               ingress.first_accept,
               init_seen
               ));
      $display("reset of %0d cycles released at %0d, INIT_DONE low until %0d, first beat taken at %0d",
               hold, released, init_seen, ingress.first_accept);
    endtask

    task automatic bring_up();
      bit [31:0] value;
      firmware.wait_init(reset_release_cycle);
      dram.init_done = 1;
      apb.read(REG_ID, value);
      tb_check(value == BLOCK_ID, $sformatf("ID reads 0x%08h", value));
    endtask

    task automatic wait_cycles(int n);
      repeat (n) @(negedge ctl.clk);
    endtask

    task automatic wait_until(longint when);
      while (cycle < when) @(negedge ctl.clk);
    endtask

    // no ingress pending and no egress beat for the given number of cycles
    task automatic settle(int idle_cycles = DRAIN_IDLE_CYCLES, longint limit = 2_000_000);
      longint begin_cycle = cycle;
      while (ingress.pending() > 0 && cycle - begin_cycle < limit) @(negedge ctl.clk);
      while (cycle - begin_cycle < limit) begin
        longint quiet_from;
        @(negedge ctl.clk);
        quiet_from = begin_cycle;
        if (egress.last_activity > quiet_from) quiet_from = egress.last_activity;
        if (ingress.last_activity > quiet_from) quiet_from = ingress.last_activity;
        if (egress.macs_busy() > 0) quiet_from = cycle;
        if (dram.last_activity > quiet_from) quiet_from = dram.last_activity;
        if (dram.outstanding() > 0) quiet_from = cycle;
        if (cycle - quiet_from >= idle_cycles && ingress.pending() == 0) break;
      end
      tb_check(cycle - begin_cycle < limit, "traffic never settled");
      sht_model_advance(cycle);
    endtask

    function sht_packet make(int port, int prio, int qid, int length, bit ecn = 0);
      sht_packet p = new();
      p.port = 3'(port);
      p.prio = 3'(prio);
      p.qid  = 10'(qid);
      p.ecn  = ecn;
      p.set_length(length);
      ledger.stamp(p);
      return p;
    endfunction

    task automatic send(sht_packet p);
      ledger.number(p);
      ingress.queue.put(p);
    endtask

    function int sink_queue(int port);
      return port * 64 + 63;
    endfunction

    // use up the port's credits with packets to its sink queue, so the
    // port launches nothing more until the test returns credits
    task automatic block_port(int port);
      int beats = firmware.credit_init[port];
      egress.mac[port].hold();
      for (int i = 0; i < beats; i++) send(make(port, 0, sink_queue(port), 128));
      settle(200);
    endtask

    task automatic unblock_port(int port);
      egress.mac[port].resume();
    endtask

    function int queues_of_port(int port, ref int list[$]);
      list.delete();
      for (int q = 0; q < 1024; q++) if (firmware.queue_port[q] == port) list.push_back(q);
      return list.size();
    endfunction

    // a stream held by TREADY holds every port
    function bit ports_free();
      if (egress.tready_low_percent >= 100) return 0;
      for (int p = 0; p < 6; p++)
      if (!egress.mac[p].auto_credit || egress.mac[p].owed > 0) return 0;
      return 1;
    endfunction

    // at a quiescent point with every port free, every admitted packet has left
    task automatic check_counters(string where, int queues[$] = {});
      int list[$];
      if (ports_free()) sht_model_drained(cycle);
      if (queues.size() == 0) begin
        for (int q = 0; q < 1024; q++) if (firmware.queue_port[q] >= 0) list.push_back(q);
      end else list = queues;
      counters.check(where, list);
    endtask

    // End of a test whose active configuration has a DRAM region. With the
    // block quiet and no segment left, the free data blocks and the blocks
    // counted lost since the manager's start make up the region, and every
    // admitted copy has left on egress, is still held or was counted lost.
    task automatic check_conservation();
      bit [31:0] value;
      int segments = 0;
      int data_blocks = firmware.data_blocks();
      longint free_blocks;
      longint drops = 0;
      longint lost;
      longint admitted;
      longint held;
      if (firmware.region_active[2] == 0) return;
      for (int p = 0; p < 6; p++) unblock_port(p);
      egress.tready_low_percent = 0;
      settle(DRAIN_IDLE_CYCLES, 400_000);
      sht_model_quiescent(cycle);
      if (ports_free()) sht_model_drained(cycle);
      for (int q = 0; q < 1024; q++) begin
        int state;
        int in_dram;
        if (!firmware.spill_ever[q]) continue;
        apb.read(REG_QSTAT + 20'(16 * q + 12), value);
        state = value[1:0];
        apb.read(REG_QSTAT + 20'(16 * q + 8), value);
        in_dram = value[16:0];
        if (state != 0 || in_dram != 0) begin
          segments++;
          $display("conservation: queue %0d in state %0d with %0d cells in DRAM", q, state,
                   in_dram);
        end
      end
      if (segments > 0) begin
        tb_error($sformatf(
                 "DRAM blocks and cells not added up: %0d queues still hold a segment", segments));
        return;
      end

      // blocks
      apb.read(REG_DRAM_LOST_BLOCKS, value);
      apb.read(REG_DRAM_FREE_BLOCKS, value);
      free_blocks = value[20:0];
      $display("conservation: %0d data blocks, DRAM_FREE_BLOCKS %0d, %0d counted lost since the start",
               data_blocks, free_blocks, apb.lost_blocks_read);
      tb_check(free_blocks + apb.lost_blocks_read == data_blocks, $sformatf(
               "DRAM_FREE_BLOCKS %0d plus %0d blocks lost makes %0d, the region has %0d data blocks",
               free_blocks,
               apb.lost_blocks_read,
               free_blocks + apb.lost_blocks_read,
               data_blocks
               ));
      dram.check_blocks_at_end(apb.lost_blocks_read);

      // copies: the design's lost ones are its drops less those of admission
      for (int q = 0; q < 1024; q++) begin
        if (sht_model_counter(CNT_REQUESTS, q) <= 0) continue;
        apb.read(REG_STATS + 20'(32 * q + 16), value);
        drops += value;
      end
      lost = drops - sht_model_tally(TALLY_DROPPED);
      admitted = sht_model_tally(TALLY_ADMITTED);
      held = sht_model_tally(TALLY_HELD);
      $display(
          "conservation: %0d copies admitted (%0d cells), %0d left on egress, %0d counted lost (%0d by the model, %0d cells), %0d held",
          admitted, sht_model_tally(TALLY_ADMITTED_CELLS), egress.copies_seen, lost, sht_model_tally(
          TALLY_LOST), sht_model_tally(TALLY_LOST_CELLS), held);
      tb_check(sht_model_tally(TALLY_UNDECIDED) == 0, $sformatf(
               "%0d copies still undecided at the end", sht_model_tally(TALLY_UNDECIDED)));
      tb_check(admitted == egress.copies_seen + lost + held, $sformatf(
               "%0d copies admitted, %0d left, %0d counted lost in STATS_DROPS, %0d held",
               admitted,
               egress.copies_seen,
               lost,
               held
               ));
      tb_check(lost == sht_model_tally(TALLY_LOST), $sformatf(
               "STATS_DROPS counts %0d lost copies, %0d lost with abandoned segments", lost,
               sht_model_tally(TALLY_LOST)));
      if (ports_free())
        tb_check(held == 0, $sformatf("%0d admitted copies neither left nor were lost", held));
      if (held == 0) begin
        apb.read(REG_FREE_CELLS, value);
        tb_check(value == 65536, $sformatf("FREE_CELLS is %0d with nothing held", value));
        apb.read(REG_DESC_USED, value);
        tb_check(value == 0, $sformatf("DESC_USED is %0d with nothing held", value));
      end
    endtask

    // End of every test. BUF_STALL_CNT must read 0 when every configuration
    // made active since the last reset meets the buffer budget. A test that
    // breaks the budget on purpose is named in budget_broken_reason, and the
    // name must agree with the configurations it made.
    task automatic check_buffer_budget(string test_name);
      bit [31:0] stalls;
      longint worst = 0;
      longint worst_start = 0;
      int configs = sht_model_budget_configs();
      string reason = budget_broken_reason(test_name);
      bit meets;
      if (configs <= 0) begin
        tb_error("buffer budget: the model holds no configuration");
        return;
      end
      for (int i = 0; i < configs; i++) begin
        longint total = sht_model_budget_total(i);
        if (total > worst) begin
          worst = total;
          worst_start = sht_model_budget_start(i);
        end
      end
      meets = worst <= BUDGET_CELLS;
      apb.read(REG_BUF_STALL_CNT, stalls);
      $display(
          "buffer budget: largest total %0d of %0d cells (configuration from cycle %0d, %0d configurations since the reset at %0d), BUF_STALL_CNT %0d, ingress beats refused %0d cycles",
          worst, BUDGET_CELLS, worst_start, configs, reset_release_cycle, stalls, tb_in_wait_cycles);
      if (reason == "") begin
        tb_check(meets, $sformatf(
                 "buffer budget: the configuration from cycle %0d totals %0d cells, above %0d, and the test is not listed as breaking it",
                 worst_start,
                 worst,
                 BUDGET_CELLS
                 ));
        if (meets)
          tb_check(stalls == 0, $sformatf(
                   "buffer budget met (%0d cells) but BUF_STALL_CNT reads %0d", worst, stalls));
      end else begin
        tb_check(!meets, $sformatf(
                 "test listed as breaking the buffer budget (%s), but every configuration meets it (largest %0d cells)",
                 reason,
                 worst
                 ));
        $display("buffer budget broken on purpose: %s; BUF_STALL_CNT %0d not judged", reason,
                 stalls);
      end
    endtask

    // end of a test: everything out, model told, last counter check
    task automatic finish_traffic();
      for (int p = 0; p < 6; p++) unblock_port(p);
      egress.tready_low_percent = 0;
      settle();
      check_counters("end of test");
    endtask
  endclass

  class sht_test;
    string  name;
    sht_env env;
    longint timeout = 3_000_000;

    function new(string test_name, sht_env environment);
      name = test_name;
      env  = environment;
    endfunction

    virtual task body();
    endtask

    task automatic setup_standard(int limit = 4000);
      env.firmware.standard_setup(limit);
      env.firmware.commit();
    endtask

    function int random_queue_of_port(int port);
      return port * 64 + $urandom_range(7) * 8 + $urandom_range(7);
    endfunction

    function sht_packet random_packet(int port, int sizes[$], int min_length = 64,
                                      int max_length = 9216);
      sht_packet p = new();
      p.size_choices = sizes;
      p.min_length   = min_length;
      p.max_length   = max_length;
      p.queue_choices.delete();
      for (int c = 0; c < 8; c++) p.queue_choices.push_back(port * 64 + c * 8 + $urandom_range(6));
      if (!p.randomize()) tb_error("packet randomize failed");
      env.ledger.stamp(p);
      return p;
    endfunction

    // traffic towards each egress port at load x its line rate, wire overhead
    // included; ports with load 0 get nothing
    task automatic paced_traffic(longint cycles, real load[6], int sizes[$], int min_length = 64,
                                 int max_length = 9216);
      real tokens[6];
      sht_packet next[6];
      longint stop = cycle + cycles;
      for (int p = 0; p < 6; p++) begin
        tokens[p] = 0.0;
        if (load[p] > 0.0) next[p] = random_packet(p, sizes, min_length, max_length);
      end
      while (cycle < stop) begin
        @(negedge env.ctl.clk);
        for (int p = 0; p < 6; p++) begin
          if (load[p] <= 0.0) continue;
          tokens[p] += load[p] * env.egress.mac[p].bytes_per_cycle;
          if (tokens[p] >= real'(next[p].length + WIRE_OVERHEAD)) begin
            tokens[p] -= real'(next[p].length + WIRE_OVERHEAD);
            env.send(next[p]);
            next[p] = random_packet(p, sizes, min_length, max_length);
          end
        end
      end
    endtask

    function void expect_no_drops();
      tb_check(sht_model_stat(STAT_DROPS) == 0, $sformatf(
               "%0d packets dropped where no queue is oversubscribed", sht_model_stat(STAT_DROPS)));
    endfunction

    function void summary();
      $display(
          "model: %0d requests, %0d decided exactly, %0d either outcome, %0d admitted, %0d dropped, %0d marked",
          sht_model_stat(STAT_REQUESTS), sht_model_stat(STAT_EXACT), sht_model_stat(STAT_EITHER),
          sht_model_stat(STAT_ADMITS), sht_model_stat(STAT_DROPS), sht_model_stat(STAT_MARKS));
      $display("XOFF edges timed against the model: %0d", sht_model_stat(STAT_XOFF_CHECKS));
      $display("drop reasons: desc %0d pool %0d thresh %0d wred %0d headroom %0d", sht_model_stat(
               STAT_DROP_REASON + 1), sht_model_stat(STAT_DROP_REASON + 2), sht_model_stat(
               STAT_DROP_REASON + 3), sht_model_stat(STAT_DROP_REASON + 4), sht_model_stat(
               STAT_DROP_REASON + 5));
      $display("egress: %0d packets, counters compared %0d at %0d points, %0d not settled",
               env.egress.packets_received, env.counters.compared, env.counters.points,
               env.counters.skipped);
      $display("coverage: ingress %0.1f%%, egress %0.1f%%",
               env.ingress.coverage.get_inst_coverage(), env.egress.coverage.get_inst_coverage());
    endfunction
  endclass

  class test_smoke extends sht_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    task automatic register_checks();
      bit [31:0] value;
      bit err;
      env.apb.access(1'b0, REG_STATUS, 32'h0, 4'h0, value, err);
      tb_check(!err && value[1:0] == 2'b11 && value[3:2] == 2'b00, $sformatf(
               "STATUS after init 0x%08h", value));
      env.apb.access(1'b1, REG_ID, 32'h1234_5678, 4'hF, value, err);
      tb_check(err, "write to ID was not refused");
      env.apb.access(1'b0, REG_ID, 32'h0, 4'h0, value, err);
      tb_check(value == BLOCK_ID, $sformatf("ID changed to 0x%08h by a write", value));
      env.apb.access(1'b0, 20'h06C, 32'h0, 4'h0, value, err);
      tb_check(err && value == 0, $sformatf("unmapped 0x06C read 0x%08h, PSLVERR %0b", value, err));
      env.apb.access(1'b0, REG_ICLASS + 20'h10C, 32'h0, 4'h0, value, err);
      tb_check(!err, "ICLASS_USAGE[16] read refused");
      env.apb.access(1'b1, REG_ICLASS + 20'h10C, 32'h1, 4'hF, value, err);
      tb_check(err, "write to ICLASS_USAGE was not refused");
      env.apb.access(1'b0, REG_ECLASS + 20'h18, 32'h0, 4'h0, value, err);
      tb_check(err, "read of an unmapped ECLASS word was not refused");
      env.apb.write(REG_WRED, 32'h0000_1234);
      env.apb.write(REG_WRED, 32'h0000_AB00, 4'b0010);
      env.apb.read(REG_WRED, value);
      tb_check(value == 32'h0000_AB34, $sformatf("WRED_MIN_TH after a byte write: 0x%08h", value));

      // refused writes of every kind, then transfers back to back, each with
      // the wait states of its class
      env.apb.access(1'b1, REG_QSTAT + 20'h10, 32'h1, 4'hF, value, err);
      tb_check(err, "write to QSTAT was not refused");
      env.apb.access(1'b1, REG_STATS + 20'h10, 32'h1, 4'hF, value, err);
      tb_check(err, "write to STATS was not refused");
      env.apb.access(1'b1, 20'h06C, 32'h1, 4'hF, value, err);
      tb_check(err, "write to the unmapped word 0x06C was not refused");
      env.apb.write(REG_WRED, 32'h0000_0123);
      env.apb.chain = 1;
      env.apb.read(REG_WRED, value);
      tb_check(value == 32'h0000_0123, $sformatf(
               "WRED_MIN_TH read right after its write: 0x%08h", value));
      env.apb.chain = 1;
      env.apb.access(1'b0, 20'h06C, 32'h0, 4'h0, value, err);
      tb_check(err && value == 0, $sformatf(
               "unmapped 0x06C read right after a flop read 0x%08h, PSLVERR %0b", value, err));
      env.apb.chain = 1;
      env.apb.read(REG_ID, value);
      tb_check(value == BLOCK_ID, $sformatf("ID read right after a refused read: 0x%08h", value));
      env.apb.chain = 1;
      env.apb.read(REG_QCFG + 20'h3FF0, value);
      env.apb.write(REG_WRED, 32'h0);
      env.apb.read(REG_QCFG + 20'h3FF0, value);
      tb_check(value == 0, $sformatf("QCFG_ADM[1023] after reset: 0x%08h", value));

      // a second COMMIT while the first refreshes is refused, flop shadows
      // stay writable and table accesses wait for the refresh
      env.apb.write(REG_IRQ_STATUS, 32'h7FF);
      env.apb.access(1'b1, REG_COMMIT, 32'h1, 4'hF, value, err);
      tb_check(!err, "COMMIT refused after INIT_DONE");
      env.apb.access(1'b0, REG_STATUS, 32'h0, 4'h0, value, err);
      tb_check(value[3] && !value[1], $sformatf("STATUS 0x%08h right after COMMIT", value));
      env.apb.access(1'b1, REG_COMMIT, 32'h1, 4'hF, value, err);
      tb_check(err, "COMMIT accepted while COMMIT_BUSY was set");
      env.apb.access(1'b1, REG_DESC_RESERVE, 32'd1000, 4'hF, value, err);
      tb_check(!err, "flop shadow write refused while COMMIT_BUSY was set");
      env.apb.tables_ready = 0;
      env.apb.access(1'b0, REG_QCFG + 20'h10, 32'h0, 4'h0, value, err);
      tb_check(!err && env.apb.last_wait > 0, $sformatf(
               "table read during the refresh waited %0d cycles", env.apb.last_wait));
      env.apb.access(1'b0, REG_STATUS, 32'h0, 4'h0, value, err);
      tb_check(!value[3], $sformatf("STATUS 0x%08h after a table access waited", value));
      env.apb.tables_ready = 1;
      env.apb.read(REG_DESC_RESERVE, value);
      tb_check(value == 32'd1000, $sformatf("DESC_RESERVE shadow reads 0x%08h", value));
      env.apb.write(REG_DESC_RESERVE, 32'd1024);
      do env.apb.read(REG_STATUS, value); while (!value[1]);
      env.apb.read(REG_IRQ_STATUS, value);
      tb_check(value[10], $sformatf("IRQ_STATUS 0x%08h lacks COMMIT_DONE", value));
      env.apb.write(REG_IRQ_STATUS, 32'h400);
    endtask

    virtual task body();
      int sizes[$];
      register_checks();
      setup_standard();
      env.ingress.gap_percent = 50;
      for (int i = 0; i < 200; i++) env.send(random_packet($urandom_range(5), sizes, 64, 1600));
      env.settle();
      env.check_counters("after first burst");

      // packets held on port 2
      env.block_port(2);
      for (int i = 0; i < 60; i++) env.send(random_packet(2, sizes, 64, 600));
      env.settle();
      env.check_counters("port 2 held");
      env.finish_traffic();
      tb_check(
          env.egress.packets_received == env.ingress.packets_sent, $sformatf(
          "%0d packets sent, %0d received", env.ingress.packets_sent, env.egress.packets_received));
    endtask
  endclass

  class test_line_rate extends sht_test;
    int size;
    function new(string test_name, sht_env environment, int bytes);
      super.new(test_name, environment);
      size = bytes;
    endfunction

    virtual task body();
      int sizes[$];
      real load[6] = '{1.0, 1.0, 1.0, 1.0, 1.0, 0.0};
      longint warmup = 8000;
      longint window = 60000;
      longint start_bytes[6];
      longint end_bytes[6];
      longint t0, t1;
      real total = 0.0;
      if (size > 0) sizes.push_back(size);
      if (size >= 1500) window = 120000;
      void'($value$plusargs("CYCLES=%d", window));
      setup_standard(8000);

      fork
        paced_traffic(warmup + window + 2000, load, sizes);
      join_none
      env.wait_cycles(int'(warmup));
      t0 = cycle;
      for (int p = 0; p < 6; p++) start_bytes[p] = env.egress.mac[p].drained_wire_bytes;
      env.wait_cycles(int'(window));
      t1 = cycle;
      for (int p = 0; p < 6; p++) end_bytes[p] = env.egress.mac[p].drained_wire_bytes;
      for (int p = 0; p < 5; p++) begin
        real gbps = real'(end_bytes[p] - start_bytes[p]) * 8.0 / (real'(t1 - t0) / CLOCK_HZ) /
            1.0e9;
        total += gbps;
        $display("throughput port %0d: %0.2f Gb/s on the wire (line rate %0.0f)", p, gbps,
                 port_rate_gbps(p));
      end
      $display("throughput aggregate: %0.2f Gb/s over %0d cycles, ingress backlog %0d packets",
               total, t1 - t0, env.ingress.pending());
      tb_check(total >= 0.995 * 200.0, $sformatf(
               "aggregate egress %0.2f Gb/s below 200 Gb/s (tolerance 0.5%%)", total));
      wait fork;
      env.finish_traffic();
      expect_no_drops();
    endtask
  endclass

  class test_egress_backpressure extends sht_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int  sizes[$];
      real load [6] = '{0.6, 0.6, 0.6, 0.6, 0.6, 0.6};
      setup_standard(8000);
      env.ingress.garbage_sideband  = 1;
      env.egress.tready_low_percent = 40;
      paced_traffic(30000, load, sizes, 64, 3000);
      env.settle();
      env.check_counters("after backpressured traffic");
      env.egress.tready_low_percent = 80;
      paced_traffic(10000, load, sizes, 64, 9216);
      env.finish_traffic();
      expect_no_drops();
    endtask
  endclass

  class test_credit_starve extends sht_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int  sizes[$];
      real load [6] = '{0.5, 0.5, 0.5, 0.5, 0.5, 0.5};
      setup_standard(60);
      paced_traffic(5000, load, sizes, 64, 2000);
      env.egress.mac[0].hold();
      env.egress.mac[4].hold();
      paced_traffic(15000, load, sizes, 64, 2000);
      env.settle();
      env.check_counters("ports 0 and 4 starved");
      env.unblock_port(0);
      paced_traffic(5000, load, sizes, 64, 2000);
      env.settle();
      env.check_counters("port 4 starved");
      env.finish_traffic();
    endtask
  endclass

  class test_static_threshold_drop extends sht_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int limits[8] = '{1, 2, 10, 17, 37, 64, 143, 144};
      int queues[$];
      bit [31:0] value;
      setup_standard(4000);
      for (int i = 0; i < 8; i++) begin
        env.firmware.set_queue(64 + i, 0, limits[i]);
        queues.push_back(64 + i);
      end
      env.firmware.commit();
      env.block_port(1);
      for (int round = 0; round < 3; round++) begin
        for (int i = 0; i < 200; i++)
        env.send(
            env.make(
            $urandom_range(5), $urandom_range(7), 64 + $urandom_range(7), $urandom_range(64, 2000)
            ));
        env.settle();
        env.check_counters($sformatf("queues at their limits, round %0d", round), queues);
        foreach (queues[i]) begin
          env.apb.read(REG_QSTAT + 20'(16 * queues[i]), value);
          tb_check(value <= limits[i], $sformatf(
                   "queue %0d holds %0d cells over its limit %0d", queues[i], value, limits[i]));
        end
        env.egress.mac[1].release_credits(40);
        env.settle();
        env.check_counters($sformatf("after partial release, round %0d", round), queues);
      end
      env.finish_traffic();
      tb_check(sht_model_stat(STAT_DROP_REASON + 3) > 0, "no threshold drop was exercised");
    endtask
  endclass

  class test_guarantee_under_aggressor extends sht_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int sizes[$] = '{1500};
      real load[6] = '{0.0, 3.0, 3.0, 3.0, 3.0, 0.0};
      int guarded = 3;
      int guarded_sent = 0;
      int guarded_seen;
      int queues[$];
      env.firmware.set_global(1'b1, 1'b0);
      env.firmware.standard_setup(0);
      env.firmware.set_pool(0, 6000);
      for (int p = 1; p < 5; p++)
        for (int c = 0; c < 8; c++)
          for (int i = 0; i < 8; i++) env.firmware.set_queue(p * 64 + c * 8 + i, 0, 0, 3);
      env.firmware.set_queue(guarded, 300, 0, -6);
      env.firmware.commit();
      queues.push_back(guarded);
      fork
        paced_traffic(40000, load, sizes);
        begin
          longint stop = cycle + 40000;
          while (cycle < stop) begin
            // about 60% of port 0, so the guarded queue stays under its minimum
            env.wait_cycles($urandom_range(60, 120));
            env.send(env.make($urandom_range(5), $urandom_range(7), guarded, $urandom_range(64, 512)
                     ));
            guarded_sent++;
          end
        end
      join
      env.settle();
      env.check_counters("after the flood", queues);
      env.finish_traffic();
      guarded_seen = int'(env.ledger.last_seq_seen[guarded]) + 1;
      tb_check(env.ledger.seen_any[guarded] && guarded_seen == guarded_sent, $sformatf(
               "guarded queue: %0d sent, last sequence seen %0d", guarded_sent, guarded_seen));
      tb_check(sht_model_counter(CNT_STATS_DROPS, guarded) == 0, $sformatf(
               "the model dropped %0d packets of the guarded queue",
               sht_model_counter(
                   CNT_STATS_DROPS, guarded
               )
               ));
      tb_check(sht_model_stat(STAT_DROPS) > 0, "the aggressors never filled the pool");
    endtask
  endclass

  class test_jumbo_exact_fit extends sht_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    task automatic fill_pool(int cells);
      while (cells > 0) begin
        int n = cells >= 8 ? 8 : cells;
        env.send(env.make(0, 0, 2 * 64 + 1, 64 * n));
        cells -= n;
      end
    endtask

    virtual task body();
      int pool_size = 1000;
      sht_packet fits, short_by_one, exact_rest;
      setup_standard(4000);
      env.firmware.set_pool(0, pool_size);
      env.firmware.commit();

      env.block_port(2);
      fill_pool(pool_size - 144);
      fits = env.make(1, 3, 2 * 64 + 9, 9216);
      env.send(fits);
      env.settle();
      env.check_counters("pool filled by an exact jumbo");
      env.unblock_port(2);
      env.settle();

      env.block_port(2);
      fill_pool(pool_size - 143);
      short_by_one = env.make(1, 3, 2 * 64 + 9, 9216);
      env.send(short_by_one);
      exact_rest = env.make(1, 3, 2 * 64 + 10, 143 * 64);
      env.send(exact_rest);
      env.settle();
      env.check_counters("jumbo one cell short");
      env.finish_traffic();

      tb_check(env.ledger.received.exists(fits.id),
               "the jumbo frame with exactly enough cells was not delivered");
      tb_check(!env.ledger.received.exists(short_by_one.id),
               "the jumbo frame one cell short was delivered");
      tb_check(env.ledger.received.exists(exact_rest.id),
               "the 143-cell packet that fits exactly was not delivered");
    endtask
  endclass

  class test_length_errors extends sht_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    task automatic send_with_beats(int length, int beats, int qid = 5 * 8 + 2);
      sht_packet p = env.make($urandom_range(5), $urandom_range(7), qid, length);
      p.beats = beats;
      env.send(p);
    endtask

    virtual task body();
      int bad[$] = '{0, 1, 63, 9217, 12000, 16383};
      int sizes[$];
      bit [31:0] value;
      setup_standard(4000);
      env.apb.write(REG_IRQ_ENABLE, 32'h2);
      env.ingress.garbage_sideband = 1;
      foreach (bad[i]) begin
        send_with_beats(bad[i], bad[i] == 0 ? 1 : (bad[i] + 127) / 128);
        env.send(random_packet(0, sizes, 64, 1500));
      end
      // multicast to a group with no valid entry is discarded without a decision
      for (int i = 0; i < 3; i++) begin
        sht_packet p = env.make($urandom_range(5), $urandom_range(7), 5 * 8 + 2, 256);
        p.mcast = 1'b1;
        p.group = 8'(17 * i + 3);
        env.send(p);
      end
      for (int port = 6; port < 8; port++) begin
        sht_packet p = env.make(port, 2, 5 * 8 + 2, 200);
        env.send(p);
      end
      send_with_beats(1500, 5);
      send_with_beats(9216, 1);
      send_with_beats(129, 1);
      send_with_beats(200, 4);
      send_with_beats(64, 3);
      send_with_beats(9216, 80);

      // TLAST late on short packets, early and late on lengths out of range
      send_with_beats(63, 2);
      send_with_beats(65, 2);
      send_with_beats(66, 3);
      send_with_beats(129, 3);
      send_with_beats(12000, 3);
      send_with_beats(9217, 74);
      send_with_beats(0, 2);
      env.send(random_packet(0, sizes, 64, 1500));

      for (int i = 0; i < 40; i++) begin
        int length = $urandom_range(64, 4000);
        int declared = (length + 127) / 128;
        int beats = $urandom_range(1, declared + 3);
        send_with_beats(length, beats, 64 + $urandom_range(15));
        env.send(random_packet($urandom_range(5), sizes, 64, 600));
      end
      env.settle();
      tb_check(env.apb.vif.irq === 1'b1, "length errors did not raise the interrupt");
      env.apb.read(REG_IRQ_STATUS, value);
      tb_check(value[IRQ_LEN_ERR], $sformatf("IRQ_STATUS 0x%08h lacks LEN_ERR", value));
      env.check_counters("after length errors");
      env.apb.write(REG_IRQ_STATUS, 32'h2);
      env.wait_cycles(4);
      tb_check(env.apb.vif.irq === 1'b0, "interrupt still high after LEN_ERR was cleared");
      env.finish_traffic();
    endtask
  endclass

  class test_reset_mid_traffic extends sht_test;
    int reset_hold = 12;
    int first_register = -1;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    // hold reset with transfers in flight, then start accesses in the first cycle after it
    task automatic reset_in_traffic(bit table_first);
      longint released;
      longint init_seen;
      sht_packet pending = env.make(1, 1, 70, 300);
      env.egress.tready_low_percent = 30;
      env.reset_pulse(reset_hold, pending, table_first, released, init_seen, first_register);
    endtask

    virtual task body();
      int  sizes[$];
      real load [6] = '{0.7, 0.7, 0.7, 0.7, 0.7, 0.7};
      setup_standard(2000);
      env.egress.tready_low_percent = 20;
      traffic_until_reset(3000 + $urandom_range(2000), load, sizes);
      reset_in_traffic(1'b0);
      setup_standard(2000);
      paced_traffic(4000, load, sizes, 64, 3000);
      env.settle();
      env.check_counters("traffic after the first reset");
      traffic_until_reset(1000 + $urandom_range(1500), load, sizes);
      reset_in_traffic(1'b1);
      setup_standard(2000);
      paced_traffic(4000, load, sizes, 64, 3000);
      env.finish_traffic();
    endtask

    // run traffic, then stop in a cycle where an egress beat is offered
    task automatic traffic_until_reset(int cycles, real load[6], int sizes[$]);
      fork
        begin
          fork
            paced_traffic(cycles + 4000, load, sizes, 64, 3000);
          join_none
          env.wait_cycles(cycles);
          for (int i = 0; i < 4000 && env.eg_vif.tvalid !== 1'b1; i++) @(negedge env.ctl.clk);
          tb_check(env.eg_vif.tvalid === 1'b1, "no egress beat in flight to reset");
          disable fork;
        end
      join
    endtask
  endclass

  // a lossless class past XOFF and an enabled interrupt cause pending when reset falls
  class test_reset_xoff extends test_reset_mid_traffic;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    task automatic raise_xoff(int port, int prio);
      int k = port * 8 + prio;
      setup_standard(4000);
      env.firmware.set_prio_pool(prio, 1);
      env.firmware.set_pool(1, 4000);
      env.firmware.set_class_mode(port, 8'(1 << prio));
      env.firmware.set_iclass(k, 10, 5, 100);
      env.firmware.commit();
      env.apb.write(REG_IRQ_ENABLE, 32'h7FF);
      env.block_port(1);
      for (int i = 0; i < 20 && env.eg_vif.pfc_xoff[k] !== 1'b1; i++) begin
        env.send(env.make(port, prio, 64 + i % 2, 128));
        env.wait_cycles(40);
      end
      tb_check(env.eg_vif.pfc_xoff[k] === 1'b1, $sformatf("XOFF of class %0d not raised", k));
      tb_check(env.apb.vif.irq === 1'b1, "no enabled interrupt cause pending");
    endtask

    virtual task body();
      raise_xoff(2, 3);
      reset_hold = 1;
      reset_in_traffic(1'b0);
      raise_xoff(4, 5);
      reset_hold = 12;
      reset_in_traffic(1'b1);
      setup_standard(2000);
      env.finish_traffic();
    endtask
  endclass

  class test_counters_64_65_66 extends sht_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int  sizes[$] = '{64, 65, 66};
      real load [6] = '{1.0, 1.0, 1.0, 1.0, 1.0, 0.0};
      setup_standard(16);
      for (int phase = 0; phase < 4; phase++) begin
        paced_traffic(6000, load, sizes);
        env.settle();
        env.check_counters($sformatf("phase %0d, queues drained", phase));
        for (int p = 0; p < 5; p++) env.block_port(p);
        paced_traffic(3000, load, sizes);
        env.settle();
        env.check_counters($sformatf("phase %0d, ports held", phase));
        for (int p = 0; p < 5; p++) env.unblock_port(p);
        env.settle();
        env.check_counters($sformatf("phase %0d, released", phase));
      end
      env.finish_traffic();
    endtask
  endclass

  class test_release_latency extends sht_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int target = 3 * 64 + 5;
      int limit = 8;
      int offsets[$] = '{7, 8, 12, 7, 6, 5, 4, 3, 2, 1, 7};
      int queues[$];
      sht_packet probe;
      sht_packet extra;
      sht_packet early;
      sht_packet probes[$];
      sht_packet extras[$];
      sht_packet earlies[$];
      longint launched;
      setup_standard(4000);
      env.firmware.set_queue(target, 0, limit);
      env.firmware.commit();
      queues.push_back(target);
      env.block_port(3);
      for (int i = 0; i < limit; i++) env.send(env.make(0, 0, target, 64));
      env.settle(100);
      foreach (offsets[i]) begin
        early = env.make(0, 0, target, 64);
        env.send(early);
        env.settle(100);
        env.check_counters($sformatf("queue at its limit, step %0d", i), queues);
        env.egress.mac[3].release_credits(1);
        @(env.egress.packet_started);
        launched = env.egress.last_started_cycle;
        probe = env.make(0, 0, target, 64);
        probe.not_before = launched + offsets[i];
        env.send(probe);
        extra = env.make(0, 0, target, 64);
        env.send(extra);
        probes.push_back(probe);
        extras.push_back(extra);
        earlies.push_back(early);
        env.settle(100);
        $display("release step %0d: probe %0d sent %0d cycles after the first egress beat at %0d",
                 i, probe.id, probe.first_cycle - launched, launched);

        // empty the queue so that every outcome so far is seen, then fill it again
        env.egress.mac[3].release_credits(limit);
        env.settle(100);
        env.check_counters($sformatf("queue emptied, step %0d", i), queues);
        for (int j = 0; j < limit; j++) env.send(env.make(0, 0, target, 64));
        env.settle(100);
      end
      env.finish_traffic();
      foreach (probes[i]) begin
        longint gap = probes[i].first_cycle - probes[i].not_before + offsets[i];
        bit probe_in = env.ledger.received.exists(probes[i].id);
        bit extra_in = env.ledger.received.exists(extras[i].id);
        $display("release step %0d: probe %0d cycles after the first egress beat %s", i, gap,
                 probe_in ? "admitted" : "dropped");
        tb_check(!env.ledger.received.exists(earlies[i].id), $sformatf(
                 "step %0d: packet sent to a full queue with no launch was admitted", i));
        tb_check(probe_in != extra_in, $sformatf(
                 "step %0d: probe %0d and next packet %0d both %s",
                 i,
                 probe_in,
                 extra_in,
                 probe_in ? "admitted" : "dropped"
                 ));
        if (gap >= 7)
          tb_check(probe_in, $sformatf(
                   "step %0d: probe %0d cycles after the freeing launch's first egress beat was dropped",
                   i,
                   gap
                   ));
      end
    endtask
  endclass

  class test_wred_ecn extends sht_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queues[$] = '{64, 65, 66, 67};
      setup_standard(4000);
      env.firmware.set_wred(0, 4, 60, 1500);
      env.firmware.set_wred(1, 0, 20, 4000);
      foreach (queues[i]) env.firmware.set_queue(queues[i], 0, 200, 0, i % 2, 1'b1);
      env.firmware.set_class_mode(0, 8'h80);
      env.firmware.commit();
      for (int ecn_mode = 0; ecn_mode < 2; ecn_mode++) begin
        if (ecn_mode == 1) begin
          env.firmware.set_global(1'b0, 1'b1);
          env.firmware.commit();
        end
        env.block_port(1);
        for (int i = 0; i < 160; i++)
        env.send(env.make(
                 $urandom_range(
                     5
                 ),
                 $urandom_range(
                     7
                 ),
                 queues[$urandom_range(
                     3
                 )],
                 $urandom_range(
                     64, 400
                 ),
                 1'($urandom_range(
                     1))
                 ));
        env.settle();
        env.check_counters($sformatf("WRED queues filled, ECN mode %0d", ecn_mode), queues);
        env.unblock_port(1);
        env.settle();
        env.check_counters($sformatf("WRED queues drained, ECN mode %0d", ecn_mode), queues);
      end
      env.finish_traffic();
      tb_check(sht_model_stat(STAT_DROP_REASON + 4) > 0, "no WRED drop was exercised");
      tb_check(sht_model_stat(STAT_MARKS) > 0, "no ECN mark was exercised");
    endtask
  endclass

  class test_xoff_xon extends sht_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int port = 2;
      int prio = 3;
      int k = port * 8 + prio;
      int xoff_cells = 40;
      int xon_cells = 20;
      int headroom = 100;
      int held = (xoff_cells + headroom) / 2;
      int crossing = xoff_cells / 2 - 1;
      int clearing = headroom / 2 + (xoff_cells - xon_cells) / 2 + 1;
      int queues[$] = '{64, 65};
      longint firsts[$];
      longint rise = -1;
      bit [31:0] value;
      setup_standard(4000);
      env.firmware.set_prio_pool(prio, 1);
      env.firmware.set_pool(1, 4000);
      env.firmware.set_class_mode(port, 8'(1 << prio));
      env.firmware.set_iclass(k, xoff_cells, xon_cells, headroom);
      env.firmware.commit();
      env.block_port(1);

      // 2-cell lossless packets, 40 cycles apart, through XOFF, headroom and beyond
      fork
        begin
          while (rise < 0) begin
            @(posedge env.ctl.clk);
            if (env.eg_vif.pfc_xoff[k] === 1'b1) rise = cycle;
          end
        end
      join_none
      for (int i = 0; i < held + 20; i++) begin
        sht_packet p = env.make(port, prio, queues[i%2], 128);
        env.send(p);
        env.wait_cycles(40);
        firsts.push_back(p.first_cycle);
      end
      env.settle();
      tb_check(
          rise >= firsts[crossing] && rise <= firsts[crossing] + 16, $sformatf(
          "XOFF rose at %0d, the packet that reaches XOFF started at %0d", rise, firsts[crossing]));
      env.check_counters("class in its headroom", queues);
      env.apb.read(REG_IRQ_STATUS, value);
      tb_check(value[IRQ_LOSSLESS_DROP], $sformatf("IRQ_STATUS 0x%08h lacks LOSSLESS_DROP", value));

      // launch one packet at a time: headroom drains first, then XON
      for (int i = 1; i <= held; i++) begin
        env.egress.mac[1].release_credits(1);
        @(env.egress.packet_started);
        env.wait_cycles(24);
        tb_check(env.eg_vif.pfc_xoff[k] === (i < clearing), $sformatf(
                 "XOFF is %0b after %0d of %0d held packets left", env.eg_vif.pfc_xoff[k], i, held
                 ));
      end
      env.settle();
      env.check_counters("class drained", queues);
      env.finish_traffic();
    endtask
  endclass

  class test_commit_in_traffic extends sht_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queues[$] = '{64, 65, 66, 67, 68, 69, 70, 71};
      longint stop;
      setup_standard(4000);
      env.firmware.set_pool(1, 3000);
      env.firmware.set_wred(2, 10, 70, 900);
      env.firmware.commit();
      env.block_port(1);
      stop = cycle + 14000;
      fork
        while (cycle < stop) begin
          env.send(env.make(
                   $urandom_range(
                       5
                   ),
                   $urandom_range(
                       7
                   ),
                   queues[$urandom_range(
                       7
                   )],
                   $urandom_range(
                       64, 600
                   ),
                   1'($urandom_range(
                       1))
                   ));
          env.wait_cycles($urandom_range(10, 40));
        end
        for (int round = 0; cycle < stop - 2000; round++) begin
          env.wait_cycles($urandom_range(300, 900));
          foreach (queues[i])
          env.firmware.set_queue(queues[i], 0, round % 2 == 0 ? 90 : 30, 0, 2, 1'(round % 3 == 1));
          env.firmware.set_prio_pool($urandom_range(7), round % 2);
          env.firmware.set_global(1'b0, 1'(round % 2));
          env.firmware.commit();
        end
      join
      env.settle();
      env.check_counters("port 1 held after commits in traffic", queues);
      env.unblock_port(1);
      env.settle();
      env.check_counters("after commits in traffic", queues);
      env.finish_traffic();
      tb_check(sht_model_stat(STAT_DROPS) > 0 && sht_model_stat(STAT_ADMITS) > 0,
               "commits in traffic exercised no drop or no admit");
    endtask
  endclass

  class test_stats_counters extends sht_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    virtual task body();
      int queues[$] = '{64, 65, 66, 67, 128, 129, 256, 257};
      bit [31:0] low;
      bit [31:0] high;
      setup_standard(4000);
      env.firmware.set_wred(0, 2, 30, 3000);
      for (int i = 0; i < 4; i++) env.firmware.set_queue(queues[i], 0, 24, 0, 0, 1'(i % 2));
      env.firmware.set_global(1'b0, 1'b1);
      env.firmware.commit();
      env.block_port(1);
      for (int i = 0; i < 300; i++)
        env.send(env.make(
                 $urandom_range(
                     5
                 ),
                 $urandom_range(
                     7
                 ),
                 queues[$urandom_range(
                     7
                 )],
                 $urandom_range(
                     64, 700
                 ),
                 1'($urandom_range(
                     1))
                 ));
      env.settle();
      env.finish_traffic();

      // statistics against the egress record and the model's decisions
      foreach (queues[i]) begin
        int q = queues[i];
        env.apb.read(REG_STATS + 20'(32 * q), low);
        env.apb.read(REG_STATS + 20'(32 * q + 4), high);
        tb_check(
            {high, low} == 64'(env.egress.queue_packets[q]), $sformatf(
            "STATS_PKTS[%0d] is %0d, %0d packets left", q, {high, low}, env.egress.queue_packets[q]
            ));
        env.apb.read(REG_STATS + 20'(32 * q + 8), low);
        env.apb.read(REG_STATS + 20'(32 * q + 12), high);
        tb_check(
            {high, low} == 64'(env.egress.queue_bytes[q]), $sformatf(
            "STATS_BYTES[%0d] is %0d, %0d bytes left", q, {high, low}, env.egress.queue_bytes[q]));
        env.apb.read(REG_STATS + 20'(32 * q + 16), low);
        tb_check(low == 32'(sht_model_counter(CNT_STATS_DROPS, q)), $sformatf(
                 "STATS_DROPS[%0d] is %0d, model expects %0d",
                 q,
                 low,
                 sht_model_counter(
                     CNT_STATS_DROPS, q
                 )
                 ));
        env.apb.read(REG_STATS + 20'(32 * q + 20), low);
        tb_check(low == 32'(sht_model_counter(CNT_STATS_MARKS, q)), $sformatf(
                 "STATS_MARKS[%0d] is %0d, model expects %0d",
                 q,
                 low,
                 sht_model_counter(
                     CNT_STATS_MARKS, q
                 )
                 ));
      end
      tb_check(sht_model_stat(STAT_DROPS) > 0 && sht_model_stat(STAT_MARKS) > 0,
               "no drop or no mark to count");
    endtask
  endclass

  class test_incast_lossless extends sht_test;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
    endfunction

    // headroom formula of the specification, in cells
    function int headroom_cells(real port_gbps, real pause_ns);
      real bytes = port_gbps * 1.0e9 / 8.0 * (pause_ns + 27.8) * 1.0e-9;
      return 2 * int'($ceil(bytes / 85.0)) + 2 * 144;
    endfunction

    virtual task body();
      int prio = 3;
      int xoff_cells = 200;
      int xon_cells = 150;
      int pause_cycles = 575;
      real pause_ns = 1000.0;
      int sizes[$] = '{64, 65, 65, 65, 66, 129, 1500};
      bit [47:0] history[1024];
      longint stop;
      int queues[$] = '{0, 1, 2, 3};
      void'($value$plusargs("PAUSE_CYCLES=%d", pause_cycles));
      pause_ns = real'(pause_cycles) * 1.0e9 / CLOCK_HZ;
      setup_standard(8000);
      env.firmware.set_prio_pool(prio, 1);
      env.firmware.set_pool(1, 5 * (xoff_cells + 144) + 200);
      for (int port = 1; port < 6; port++) begin
        env.firmware.set_class_mode(port, 8'(1 << prio));
        env.firmware.set_iclass(port * 8 + prio, xoff_cells, xon_cells, headroom_cells(
                                port_rate_gbps(port), pause_ns));
      end
      env.firmware.commit();

      // the peers stop sending a class one pause delay after its XOFF
      foreach (history[i]) history[i] = '0;
      stop = cycle + 40000;
      fork
        while (cycle < stop + 2000) begin
          @(negedge env.ctl.clk);
          history[cycle%1024] = env.eg_vif.pfc_xoff;
        end
        begin
          real tokens[6] = '{0.0, 0.0, 0.0, 0.0, 0.0, 0.0};
          int next_length[6];
          foreach (next_length[p]) next_length[p] = sizes[$urandom_range(sizes.size()-1)];
          while (cycle < stop) begin
            @(negedge env.ctl.clk);
            for (int port = 1; port < 6; port++) begin
              bit paused = history[(cycle-pause_cycles)%1024][port*8+prio];
              tokens[port] += env.egress.mac[port].bytes_per_cycle;
              if (paused) tokens[port] = 0.0;
              else if (tokens[port] >= real'(next_length[port] + WIRE_OVERHEAD)) begin
                tokens[port] -= real'(next_length[port] + WIRE_OVERHEAD);
                env.send(env.make(port, prio, queues[$urandom_range(3)], next_length[port]));
                next_length[port] = sizes[$urandom_range(sizes.size()-1)];
              end
            end
          end
        end
      join
      env.settle();
      env.check_counters("after the incast", queues);
      env.finish_traffic();
      tb_check(
          sht_model_stat(STAT_DROP_REASON + 5) == 0, $sformatf(
          "%0d lossless copies dropped for lack of headroom", sht_model_stat(STAT_DROP_REASON + 5)
          ));
      tb_check(sht_model_stat(STAT_XOFF_CHECKS) > 0, "XOFF never crossed during the incast");
      $display("incast: %0d packets, %0d XOFF edges timed", env.egress.packets_received,
               sht_model_stat(STAT_XOFF_CHECKS));
    endtask
  endclass

  class test_reset_pulse_traffic extends test_reset_mid_traffic;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      reset_hold = 1;
    endfunction
  endclass

  // one-cycle resets while a commit refreshes the shadow bank
  class test_reset_pulse_commit extends test_reset_mid_traffic;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      reset_hold = 1;
    endfunction

    task automatic reset_in_commit(bit table_first, int delay);
      bit [31:0] value;
      env.firmware.set_pool(0, 30000);
      env.apb.write(REG_DESC_RESERVE, 32'd2000);
      env.apb.write(REG_GLOBAL_CFG, 32'h1);
      env.apb.write(REG_COMMIT, 32'h1);
      if (delay > 4) begin
        env.apb.read(REG_STATUS, value);
        tb_check(value[3], $sformatf("COMMIT_BUSY clear right after COMMIT: 0x%08h", value));
      end
      env.wait_cycles(delay);
      $display("reset %0d cycles after COMMIT", delay);
      reset_in_traffic(table_first);
    endtask

    virtual task body();
      int  sizes[$];
      real load [6] = '{0.7, 0.7, 0.7, 0.7, 0.7, 0.7};
      int  delays[3] = '{0, 1, 0};
      delays[2] = $urandom_range(5, 900);
      setup_standard(2000);
      env.egress.tready_low_percent = 20;
      for (int round = 0; round < 3; round++) begin
        first_register = round == 0 ? 1 : (round == 1 ? 5 : -1);
        traffic_until_reset(2000 + $urandom_range(1500), load, sizes);
        reset_in_commit(1'(round == 1), delays[round]);
        env.check_counters($sformatf("after reset %0d", round));
        setup_standard(2000);
        paced_traffic(4000, load, sizes, 64, 3000);
        env.settle();
        env.check_counters($sformatf("traffic after reset %0d", round));
      end
      env.finish_traffic();
    endtask
  endclass

  // Failing spill write responses aimed at a queue whose head is being
  // refilled, with three queues spilling and the smallest refill pool.
  class test_bresp_refill_window extends sht_test;
    localparam longint REGION_BASE = 40'h10_0000_0000;
    localparam int REGION_BLOCKS = 8192;
    localparam int SMALLEST_REFILL_POOL = 288;
    localparam int ABANDON_WAIT = 10000;
    localparam int READ_WAIT = 20000;
    int queues[$] = '{256, 0, 64};
    real load_gbps[$] = '{110.0, 32.0, 32.0};
    int rounds = 9;
    int waiting_from = 6;
    bit flooding;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      timeout = 2_000_000;
    endfunction

    function sht_packet lossy_packet(int q);
      return env.make($urandom_range(5), $urandom_range(7), q, $urandom_range(1500, 64));
    endfunction

    task automatic flood(int q, real gbps);
      real tokens = 0.0;
      sht_packet next = lossy_packet(q);
      while (flooding) begin
        @(negedge env.ctl.clk);
        tokens += gbps * 1.0e9 / 8.0 / CLOCK_HZ;
        if (tokens >= real'(next.length + WIRE_OVERHEAD)) begin
          tokens -= real'(next.length + WIRE_OVERHEAD);
          env.send(next);
          next = lossy_packet(q);
        end
      end
    endtask

    task automatic setup_region();
      env.firmware.standard_setup(30000);
      env.firmware.set_refill_pool(SMALLEST_REFILL_POOL);
      env.firmware.set_dram(REGION_BASE, REGION_BLOCKS);
      env.firmware.set_spill_global(1'b1);
      foreach (queues[i]) env.firmware.set_spill(queues[i], 1'b1, 32, 16, 64, 1 + i);
      env.dram.expect_idle = 0;
      env.dram.errors_expected = 1;
      env.firmware.commit();
      env.dram.set_region(REGION_BASE, REGION_BLOCKS);
      env.counters.migration = 1;
    endtask

    // One failing response on the victim's blocks, armed just after an AR of
    // its segment. With waiting set it is given while a later AR of the
    // victim is held waiting on ARREADY.
    task automatic fail_after_read(int round, int victim, bit waiting, ref int reached,
                                   ref int reached_waiting);
      int reads_before[$];
      int seen = env.dram.refill_reads_of[victim];
      int first = env.dram.window_cycle.size();
      int abandoned = env.dram.abandoned_segments;
      longint armed = cycle;
      longint failed;
      bit [31:0] value;
      while (env.dram.refill_reads_of[victim] == seen && cycle - armed < READ_WAIT)
        @(negedge env.ctl.clk);
      tb_check(env.dram.refill_reads_of[victim] > seen, $sformatf(
               "round %0d: no refill read of queue %0d within %0d cycles", round, victim, READ_WAIT));
      foreach (queues[j]) reads_before.push_back(env.dram.refill_reads_of[queues[j]]);
      env.dram.fail_queue = victim;
      env.dram.fail_on_waiting_read = waiting;
      env.dram.fail_queue_writes = 1;
      armed = cycle;
      while (env.dram.window_cycle.size() == first && cycle - armed < READ_WAIT)
        @(negedge env.ctl.clk);
      env.dram.fail_queue_writes = 0;
      env.dram.fail_on_waiting_read = 0;
      if (env.dram.window_cycle.size() == first) begin
        tb_error($sformatf("round %0d: no spill write of queue %0d answered within %0d cycles",
                           round, victim, READ_WAIT));
        return;
      end
      failed = env.dram.window_cycle[first];
      if (env.dram.window_in_flight[first] + env.dram.window_waiting[first] > 0) reached++;
      if (env.dram.window_waiting[first] > 0) reached_waiting++;

      // the abandon ends with DRAM_LOST
      do begin
        env.apb.read(REG_IRQ_STATUS, value);
      end while (!value[IRQ_DRAM_LOST] && cycle - failed < ABANDON_WAIT);
      tb_check(value[IRQ_DRAM_LOST], $sformatf(
               "round %0d: IRQ_STATUS.DRAM_LOST not set %0d cycles after the failing response",
               round, cycle - failed));
      tb_check(env.dram.abandoned_segments == abandoned + 1, $sformatf(
               "round %0d: %0d segments abandoned after one failing response", round,
               env.dram.abandoned_segments - abandoned));
      $display(
          "round %0d: queue %0d, armed at cycle %0d, response failed at %0d, DRAM_LOST seen by cycle %0d",
          round, victim, armed, failed, cycle);
      env.apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_DRAM_LOST) | 32'(1 << IRQ_BRESP_ERR));

      // the other queues keep being refilled meanwhile
      env.wait_cycles(3000);
      foreach (queues[j])
      if (queues[j] != victim) begin
        int state;
        int in_dram;
        env.apb.read(REG_QSTAT + 20'(16 * queues[j] + 12), value);
        state = value[1:0];
        env.apb.read(REG_QSTAT + 20'(16 * queues[j] + 8), value);
        in_dram = value[16:0];
        tb_check(env.dram.refill_reads_of[queues[j]] > reads_before[j] || in_dram == 0, $sformatf(
                 "round %0d: no refill read of queue %0d (state %0d, %0d cells in DRAM, %0d reads before) in the %0d cycles after queue %0d failed",
                 round, queues[j], state, in_dram, reads_before[j], cycle - armed, victim));
      end
    endtask

    virtual task body();
      int reached = 0;
      int reached_waiting = 0;
      int extra;
      int state;
      int in_dram;
      bit [31:0] value;
      void'($value$plusargs("ROUNDS=%d", rounds));
      setup_region();
      flooding = 1;
      foreach (queues[i]) begin
        automatic int k = i;
        fork
          flood(queues[k], load_gbps[k]);
        join_none
      end
      // every queue spilling and refilled before the first round
      begin
        longint start = cycle;
        bit all_read = 0;
        while (!all_read && cycle - start < 60000) begin
          @(negedge env.ctl.clk);
          all_read = 1;
          foreach (queues[i]) if (env.dram.refill_reads_of[queues[i]] == 0) all_read = 0;
        end
        tb_check(all_read, "not every flooded queue was refilled from DRAM within 60000 cycles");
        $display("cycle %0d: every flooded queue has been refilled from DRAM", cycle);
      end
      for (int round = 0; round < rounds; round++)
        fail_after_read(round, queues[round % queues.size()], round >= waiting_from, reached,
                        reached_waiting);
      if ($value$plusargs("FLOOD=%d", extra)) env.wait_cycles(extra);
      flooding = 0;

      env.settle(DRAIN_IDLE_CYCLES, 400_000);
      env.check_counters("flood drained");
      foreach (queues[i]) begin
        env.apb.read(REG_QSTAT + 20'(16 * queues[i] + 12), value);
        state = value[1:0];
        env.apb.read(REG_QSTAT + 20'(16 * queues[i] + 8), value);
        in_dram = value[16:0];
        tb_check(state == 0 && in_dram == 0, $sformatf(
                 "queue %0d in state %0d with %0d cells in DRAM after the drain", queues[i], state,
                 in_dram));
      end
      tb_check(env.dram.outstanding() == 0, $sformatf(
               "%0d AXI bursts outstanding after the drain", env.dram.outstanding()));
      env.apb.read(REG_REFILL_POOL_USED, value);
      tb_check(value == 0, $sformatf("REFILL_POOL_USED is %0d after the drain", value));
      env.apb.read(REG_STATUS, value);
      tb_check(!value[2], "STATUS.DRAM_LOST still set after the drain");
      env.apb.read(REG_BRESP_ERR_CNT, value);
      tb_check(value == env.dram.write_errors && value == rounds, $sformatf(
               "BRESP_ERR_CNT %0d after %0d failing responses in %0d rounds", value,
               env.dram.write_errors, rounds));
      tb_check(env.dram.abandoned_segments == rounds, $sformatf(
               "%0d segments abandoned in %0d rounds", env.dram.abandoned_segments, rounds));
      $display("refill window: %0d of %0d failing responses with refill reads of their queue in flight or waiting",
               reached, env.dram.window_cycle.size());
      tb_check(2 * reached >= rounds, $sformatf(
               "only %0d of %0d failing responses came with refill reads of their queue", reached,
               rounds));
      $display("refill window: %0d failing responses with a refill read of their queue waiting on AR",
               reached_waiting);
      tb_check(rounds <= waiting_from || reached_waiting > 0,
               "no failing response came with a refill read of its queue waiting on AR");
      $display("dram: %0d blocks written, %0d read, at most %0d refill reads outstanding, %0d packets lost",
               env.dram.blocks_written, env.dram.blocks_read, env.dram.max_refill_reads_out,
               sht_model_stat(STAT_LOST));
      env.finish_traffic();
    endtask
  endclass

  // Failing spill write responses given while the last burst of a block of
  // the victim is held on AW, so that the victim's next first burst can wait
  // behind it and reach the port after the response.
  class test_bresp_late_block extends test_bresp_refill_window;
    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      rounds = 12;
    endfunction

    virtual task body();
      bit [31:0] value;
      int state;
      int in_dram;
      void'($value$plusargs("ROUNDS=%d", rounds));
      setup_region();
      flooding = 1;
      foreach (queues[i]) begin
        automatic int k = i;
        fork
          flood(queues[k], load_gbps[k]);
        join_none
      end
      env.wait_cycles(20000);

      for (int round = 0; round < rounds; round++) begin
        int victim = queues[round%queues.size()];
        int first = env.dram.window_cycle.size();
        int abandoned = env.dram.abandoned_segments;
        longint armed = cycle;
        longint failed;
        env.dram.fail_queue = victim;
        env.dram.held_write_cycles = $urandom_range(40, 160);
        env.dram.fail_on_held_write = 1;
        env.dram.fail_queue_writes = 1;
        while (env.dram.window_cycle.size() == first && cycle - armed < READ_WAIT)
          @(negedge env.ctl.clk);
        env.dram.fail_queue_writes = 0;
        env.dram.fail_on_held_write = 0;
        if (env.dram.window_cycle.size() == first) begin
          tb_error($sformatf("round %0d: no spill write of queue %0d failed within %0d cycles",
                             round, victim, READ_WAIT));
          continue;
        end
        failed = env.dram.window_cycle[first];
        do begin
          env.apb.read(REG_IRQ_STATUS, value);
        end while (!value[IRQ_DRAM_LOST] && cycle - failed < ABANDON_WAIT);
        tb_check(value[IRQ_DRAM_LOST], $sformatf(
                 "round %0d: IRQ_STATUS.DRAM_LOST not set %0d cycles after the failing response",
                 round, cycle - failed));
        tb_check(env.dram.abandoned_segments == abandoned + 1, $sformatf(
                 "round %0d: %0d segments abandoned after one failing response", round,
                 env.dram.abandoned_segments - abandoned));
        $display("round %0d: queue %0d, AW held %0d cycles, response failed at %0d", round,
                 victim, env.dram.held_write_cycles, failed);
        env.apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_DRAM_LOST) | 32'(1 << IRQ_BRESP_ERR));
        env.wait_cycles(3000);
      end
      flooding = 0;

      env.settle(DRAIN_IDLE_CYCLES, 400_000);
      env.check_counters("flood drained");
      foreach (queues[i]) begin
        env.apb.read(REG_QSTAT + 20'(16 * queues[i] + 12), value);
        state = value[1:0];
        env.apb.read(REG_QSTAT + 20'(16 * queues[i] + 8), value);
        in_dram = value[16:0];
        tb_check(state == 0 && in_dram == 0, $sformatf(
                 "queue %0d in state %0d with %0d cells in DRAM after the drain", queues[i], state,
                 in_dram));
      end
      tb_check(env.dram.outstanding() == 0, $sformatf(
               "%0d AXI bursts outstanding after the drain", env.dram.outstanding()));
      env.apb.read(REG_BRESP_ERR_CNT, value);
      tb_check(value == env.dram.write_errors && value == rounds, $sformatf(
               "BRESP_ERR_CNT %0d after %0d failing responses in %0d rounds", value,
               env.dram.write_errors, rounds));
      tb_check(env.dram.abandoned_segments == rounds, $sformatf(
               "%0d segments abandoned in %0d rounds", env.dram.abandoned_segments, rounds));
      $display("late blocks: %0d blocks of a victim with a first burst after its failing response, %0d of the abandoned segment, %0d of the next",
               env.dram.late_blocks, env.dram.late_old_blocks, env.dram.late_new_blocks);
      env.finish_traffic();
    endtask
  endclass


  // Write responses held until the spill engine stops, then one failing
  // response with AWREADY or the write IDs given back around it, so that the
  // spill engine issues bursts of the failing segment in the cycles around
  // the response. Two queues spill packets of 1,500 to 9,216 bytes, so that a
  // late block of the abandoned segment continues a packet of it and is
  // placed by its contents.
  class test_bresp_bound_place extends test_bresp_refill_window;
    int okay_first = 4;
    int expect_place = 1;

    function new(string test_name, sht_env environment);
      super.new(test_name, environment);
      queues = '{256, 0};
      load_gbps = '{90.0, 90.0};
      rounds = 24;
    endfunction

    task automatic flood_long(int q, real gbps);
      real tokens = 0.0;
      sht_packet next = env.make($urandom_range(5), $urandom_range(2), q, $urandom_range(9216, 1500));
      while (flooding) begin
        @(negedge env.ctl.clk);
        tokens += gbps * 1.0e9 / 8.0 / CLOCK_HZ;
        if (tokens >= real'(next.length + WIRE_OVERHEAD)) begin
          tokens -= real'(next.length + WIRE_OVERHEAD);
          env.send(next);
          next = env.make($urandom_range(5), $urandom_range(2), q, $urandom_range(9216, 1500));
        end
      end
    endtask

    virtual task body();
      bit [31:0] value;
      int state;
      int in_dram;
      int reached = 0;
      void'($value$plusargs("ROUNDS=%d", rounds));
      void'($value$plusargs("OKAY_FIRST=%d", okay_first));
      void'($value$plusargs("EXPECT_PLACE=%d", expect_place));
      env.firmware.standard_setup(30000);
      env.firmware.set_refill_pool(4096);
      env.firmware.set_dram(REGION_BASE, REGION_BLOCKS);
      env.firmware.set_spill_global(1'b1);
      foreach (queues[i]) env.firmware.set_spill(queues[i], 1'b1, 64, 32, 200, 1);
      env.dram.expect_idle = 0;
      env.dram.errors_expected = 1;
      env.firmware.commit();
      env.dram.set_region(REGION_BASE, REGION_BLOCKS);
      env.counters.migration = 1;
      flooding = 1;
      foreach (queues[i]) begin
        automatic int k = i;
        fork
          flood_long(queues[k], load_gbps[k]);
        join_none
      end
      env.wait_cycles(10000);

      for (int round = 0; round < rounds; round++) begin
        int first = env.dram.window_cycle.size();
        int abandoned = env.dram.abandoned_segments;
        int checked = env.dram.bound_checked;
        int placed = env.dram.bound_placed_new;
        int latest = env.dram.bound_max_place;
        longint armed;
        longint failed;
        bit aw_stall = round % 3 != 0;
        int okay = aw_stall ? 0 : okay_first + (round / 3) % 8;
        int release_offset = round % 4 - 2;
        int bursts = env.dram.write_bursts;
        longint moved = cycle;
        string how;

        // Responses held until the spill engine stops, for lack of write IDs
        // (every third round) or with AWREADY low after eight bursts are out.
        // The W channel is then empty, and the queues have time to stage
        // blocks. AWREADY is released from two cycles before the failing
        // response to one after it.
        env.dram.hold_responses = 1;
        armed = cycle;
        if (aw_stall) begin
          while (env.dram.spill_writes_out < 8 && cycle - armed < READ_WAIT) @(negedge env.ctl.clk);
          env.dram.aw_held = 1;
          env.dram.aw_release_at = -1;
        end
        while (cycle - armed < READ_WAIT && ((!aw_stall && env.dram.spill_writes_out < 28) ||
               env.dram.aw_queue.size() > 0 || cycle - moved < 1500)) begin
          @(negedge env.ctl.clk);
          if (env.dram.write_bursts != bursts || env.dram.w_beats != 0 && env.dram.aw_queue.size() > 0) begin
            bursts = env.dram.write_bursts;
            moved = cycle;
          end
        end
        if (env.dram.aw_queue.size() > 0 || (!aw_stall && env.dram.spill_writes_out < 28)) begin
          tb_error($sformatf("round %0d: the spill engine did not stop within %0d cycles (%0d writes outstanding)",
                             round, READ_WAIT, env.dram.spill_writes_out));
          env.dram.hold_responses = 0;
          env.dram.aw_held = 0;
          continue;
        end

        // one failing response in cycle F, OKAY ones before and after it
        env.dram.fail_queue = queues[0];
        env.dram.okay_before = okay;
        env.dram.fail_at = cycle + 20;
        if (aw_stall) env.dram.aw_release_at = env.dram.fail_at + release_offset;
        env.dram.script_run = 1;
        while (env.dram.script_run) @(negedge env.ctl.clk);
        env.dram.hold_responses = 0;
        env.dram.aw_held = 0;
        env.dram.fail_queue = -1;
        how = aw_stall ? $sformatf("AWREADY low until F%s%0d", release_offset < 0 ? "" : "+", release_offset) :
            $sformatf("IDs held, %0d OKAY responses before F", okay);
        if (env.dram.window_cycle.size() == first) begin
          tb_error($sformatf("round %0d (%s): no spill write response failed", round, how));
          continue;
        end
        failed = env.dram.window_cycle[first];
        do begin
          env.apb.read(REG_IRQ_STATUS, value);
        end while (!value[IRQ_DRAM_LOST] && cycle - failed < ABANDON_WAIT);
        tb_check(value[IRQ_DRAM_LOST], $sformatf(
                 "round %0d: IRQ_STATUS.DRAM_LOST not set %0d cycles after the failing response",
                 round, cycle - failed));
        // the slave counts the abandon once the failing block's last burst is in, which can come
        // after DRAM_LOST is read
        begin
          int unsigned waited = 0;
          while (env.dram.abandoned_segments == abandoned && waited < ABANDON_WAIT) begin
            @(negedge env.ctl.clk);
            waited++;
          end
        end
        tb_check(env.dram.abandoned_segments == abandoned + 1, $sformatf(
                 "round %0d: %0d segments abandoned after one failing response", round,
                 env.dram.abandoned_segments - abandoned));
        env.apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_DRAM_LOST) | 32'(1 << IRQ_BRESP_ERR));
        env.wait_cycles(4000);
        if (env.dram.bound_checked > checked) reached++;
        $display("round %0d (%s): response failed at F = %0d, %0d late first bursts of the abandoned segment, %0d blocks placed by the bound, latest place so far %0d",
                 round, how, failed, env.dram.bound_checked - checked,
                 env.dram.bound_placed_new - placed, env.dram.bound_max_place);
      end
      flooding = 0;

      env.settle(DRAIN_IDLE_CYCLES, 400_000);
      env.check_counters("flood drained");
      env.apb.read(REG_QSTAT + 20'(16 * queues[0] + 12), value);
      state = value[1:0];
      env.apb.read(REG_QSTAT + 20'(16 * queues[0] + 8), value);
      in_dram = value[16:0];
      tb_check(state == 0 && in_dram == 0, $sformatf(
               "queue %0d in state %0d with %0d cells in DRAM after the drain", queues[0], state,
               in_dram));
      env.apb.read(REG_BRESP_ERR_CNT, value);
      tb_check(value == env.dram.write_errors && value == rounds, $sformatf(
               "BRESP_ERR_CNT %0d after %0d failing responses in %0d rounds", value,
               env.dram.write_errors, rounds));

      // the check meets its case when a first burst of an abandoned segment
      // comes after its failing response, at place EXPECT_PLACE or later
      $display("bound place: %0d of %0d rounds with a first burst of the abandoned segment after the failing response, latest at place %0d (bound %0d)",
               reached, rounds, env.dram.bound_max_place, env.dram.LATE_FIRST_BURST_PLACES);
      tb_check(env.dram.bound_max_place >= expect_place, $sformatf(
               "no first burst of an abandoned segment came at place %0d or later after its failing response (latest %0d)",
               expect_place, env.dram.bound_max_place));
      env.finish_traffic();
    endtask
  endclass

  function automatic sht_test create_test(string name, sht_env env);
    test_smoke smoke;
    test_line_rate line_rate;
    test_egress_backpressure egress_backpressure;
    test_credit_starve credit_starve;
    test_static_threshold_drop static_threshold_drop;
    test_guarantee_under_aggressor guarantee_under_aggressor;
    test_jumbo_exact_fit jumbo_exact_fit;
    test_length_errors length_errors;
    test_reset_mid_traffic reset_mid_traffic;
    test_reset_pulse_traffic reset_pulse_traffic;
    test_reset_pulse_commit reset_pulse_commit;
    test_reset_xoff reset_xoff;
    test_counters_64_65_66 counters_64_65_66;
    test_release_latency release_latency;
    test_wred_ecn wred_ecn;
    test_xoff_xon xoff_xon;
    test_commit_in_traffic commit_in_traffic;
    test_stats_counters stats_counters;
    test_incast_lossless incast_lossless;
    test_bresp_refill_window bresp_refill_window;
    test_bresp_late_block bresp_late_block;
    test_bresp_bound_place bresp_bound_place;
    int size;
    case (name)
      "smoke": begin
        smoke = new(name, env);
        return smoke;
      end
      "egress_backpressure": begin
        egress_backpressure = new(name, env);
        return egress_backpressure;
      end
      "credit_starve": begin
        credit_starve = new(name, env);
        return credit_starve;
      end
      "static_threshold_drop": begin
        static_threshold_drop = new(name, env);
        return static_threshold_drop;
      end
      "guarantee_under_aggressor": begin
        guarantee_under_aggressor = new(name, env);
        return guarantee_under_aggressor;
      end
      "jumbo_exact_fit": begin
        jumbo_exact_fit = new(name, env);
        return jumbo_exact_fit;
      end
      "length_errors": begin
        length_errors = new(name, env);
        return length_errors;
      end
      "reset_mid_traffic": begin
        reset_mid_traffic = new(name, env);
        return reset_mid_traffic;
      end
      "reset_pulse_traffic": begin
        reset_pulse_traffic = new(name, env);
        return reset_pulse_traffic;
      end
      "reset_xoff": begin
        reset_xoff = new(name, env);
        return reset_xoff;
      end
      "reset_pulse_commit": begin
        reset_pulse_commit = new(name, env);
        return reset_pulse_commit;
      end
      "counters_64_65_66": begin
        counters_64_65_66 = new(name, env);
        return counters_64_65_66;
      end
      "release_latency": begin
        release_latency = new(name, env);
        return release_latency;
      end
      "wred_ecn": begin
        wred_ecn = new(name, env);
        return wred_ecn;
      end
      "incast_lossless": begin
        incast_lossless = new(name, env);
        return incast_lossless;
      end
      "stats_counters": begin
        stats_counters = new(name, env);
        return stats_counters;
      end
      "commit_in_traffic": begin
        commit_in_traffic = new(name, env);
        return commit_in_traffic;
      end
      "bresp_refill_window": begin
        bresp_refill_window = new(name, env);
        return bresp_refill_window;
      end
      "bresp_late_block": begin
        bresp_late_block = new(name, env);
        return bresp_late_block;
      end
      "bresp_bound_place": begin
        bresp_bound_place = new(name, env);
        return bresp_bound_place;
      end
      "xoff_xon": begin
        xoff_xon = new(name, env);
        return xoff_xon;
      end
      "line_rate": begin
        if (!$value$plusargs("SIZE=%d", size)) size = 0;
        line_rate = new(name, env, size);
        return line_rate;
      end
      "line_rate_mix": begin
        line_rate = new(name, env, 0);
        return line_rate;
      end
      default: begin
        if (name.substr(0, 9) == "line_rate_" && name.len() > 10) begin
          size = name.substr(10, name.len() - 1).atoi();
          if (size >= 64 && size <= 9216) begin
            line_rate = new(name, env, size);
            return line_rate;
          end
        end
        return null;
      end
    endcase
  endfunction

endpackage
