module tb_cellbuf;

  import sht_pkg::BEAT_DATA_W;
  import sht_pkg::CELL_DATA_W;
  import sht_pkg::LAST_BYTES_W;
  import sht_pkg::cell_id_t;
  import sht_pkg::pair_t;
  import sht_pkg::refcnt_t;
  import sht_pkg::cell_cnt_t;
  import sht_cellbuf_pkg::DQ_TAG_W;
  import sht_cellbuf_pkg::cell_link_t;
  import sht_cellbuf_pkg::cell_state_t;
  import tb_cellbuf_pkg::*;

  parameter int unsigned NUM_BANKS = 8;
  parameter int unsigned BANK_ROWS = 16;

  localparam int unsigned TOTAL_CELLS = NUM_BANKS * BANK_ROWS;
  localparam int unsigned ALL_BANKS = 32'((64'd1 << NUM_BANKS) - 1);

  logic clk;
  logic rst_n;

  logic inw_valid;
  logic inw_ready;
  logic [BEAT_DATA_W-1:0] inw_data;
  logic inw_two;
  logic inw_sop;
  logic inw_eop;
  refcnt_t inw_refcnt;
  logic [LAST_BYTES_W-1:0] inw_last_bytes;
  logic inw_pair_valid;
  pair_t inw_pair;
  logic dqr_valid;
  logic dqr_ready;
  pair_t dqr_pair;
  logic [DQ_TAG_W-1:0] dqr_tag;
  logic dqd_valid;
  logic [BEAT_DATA_W-1:0] dqd_data;
  logic [DQ_TAG_W-1:0] dqd_tag;
  logic dql_valid;
  pair_t dql_next;
  logic spr_valid;
  logic spr_ready;
  cell_id_t spr_cell;
  logic spd_valid;
  logic [CELL_DATA_W-1:0] spd_data;
  cell_link_t spd_meta;
  logic rfw_valid;
  logic rfw_ready;
  logic [CELL_DATA_W-1:0] rfw_data;
  cell_id_t rfw_mate;
  logic rfw_mate_valid;
  cell_id_t rfw_cell;
  logic lnk_valid;
  logic lnk_ready;
  pair_t lnk_pair;
  pair_t lnk_next;
  logic rff_valid;
  logic rff_ready;
  cell_id_t rff_cell;
  logic rff_next_valid;
  pair_t rff_next;
  cell_cnt_t free_cells;
  logic init_done;

  sht_cellbuf #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_ROWS(BANK_ROWS)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_inw_valid     (inw_valid),
      .o_inw_ready     (inw_ready),
      .i_inw_data      (inw_data),
      .i_inw_two       (inw_two),
      .i_inw_sop       (inw_sop),
      .i_inw_eop       (inw_eop),
      .i_inw_refcnt    (inw_refcnt),
      .i_inw_last_bytes(inw_last_bytes),
      .o_inw_pair_valid(inw_pair_valid),
      .o_inw_pair      (inw_pair),
      .i_dqr_valid     (dqr_valid),
      .o_dqr_ready     (dqr_ready),
      .i_dqr_pair      (dqr_pair),
      .i_dqr_tag       (dqr_tag),
      .o_dqd_valid     (dqd_valid),
      .o_dqd_data      (dqd_data),
      .o_dqd_tag       (dqd_tag),
      .o_dql_valid     (dql_valid),
      .o_dql_next      (dql_next),
      .i_spr_valid     (spr_valid),
      .o_spr_ready     (spr_ready),
      .i_spr_cell      (spr_cell),
      .o_spd_valid     (spd_valid),
      .o_spd_data      (spd_data),
      .o_spd_meta      (spd_meta),
      .i_rfw_valid     (rfw_valid),
      .o_rfw_ready     (rfw_ready),
      .i_rfw_data      (rfw_data),
      .i_rfw_mate      (rfw_mate),
      .i_rfw_mate_valid(rfw_mate_valid),
      .o_rfw_cell      (rfw_cell),
      .i_lnk_valid     (lnk_valid),
      .o_lnk_ready     (lnk_ready),
      .i_lnk_pair      (lnk_pair),
      .i_lnk_next      (lnk_next),
      .i_rff_valid     (rff_valid),
      .o_rff_ready     (rff_ready),
      .i_rff_cell      (rff_cell),
      .o_rff_next_valid(rff_next_valid),
      .o_rff_next      (rff_next),
      .o_free_cells    (free_cells),
      .o_init_done     (init_done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // counts held by the design, copied at a check point
  int dut_refs[TOTAL_CELLS];
  bit snap;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_snap
    always @(posedge clk) begin
      if (snap) begin
        for (int r = 0; r < BANK_ROWS; r++) begin
          cell_state_t word;
          word = dut.u_free.g_bank[b].u_count_ram.g_flop.mem[r];
          dut_refs[b*BANK_ROWS+r] = int'(word.refcnt);
        end
      end
    end
  end

  // knobs set by the tests
  bit wr_on;
  int wr_rate;
  int cells_max;
  int refs_max;
  bit single_cells;
  bit pair_cells;
  bit fill_exact;
  bit rd_on;
  int rd_rate;
  int spill_rate;
  int same_rate;
  int unsigned rd_mask;
  int rd_budget;
  bit rf_on;
  int rf_rate;
  int rf_pairs_max;
  bit rf_wait_landed;
  int rf_free_rate;
  int rff_rate;
  int unsigned wr_expect_mask;
  bit wr_expect_split;
  bit wr_expect_one_bank;
  int unsigned rf_expect_mask;

  // bookkeeping
  cellbuf_model model;
  longint cycle;
  longint last_progress;
  longint watchdog;
  int errors;
  int next_id;
  int packets_done;
  int one_bank_writes;
  int one_bank_reads;
  int same_cell_reads;
  int refill_mate_checks;
  int refill_one_bank;
  int spill_reads;

  packet in_pkt;
  int in_cells_left;
  bit in_first;
  packet pend_pkt[$];
  logic [BEAT_DATA_W-1:0] pend_data[$];
  bit pend_two[$];
  bit pend_eop[$];
  packet open_pkts[$];

  walker walkers[$];
  walker dq_walker;
  walker sp_walker;
  cell_id_t recent_c0[$];
  packet recent_pkt;

  longint exp_due[$];
  logic [CELL_DATA_W-1:0] exp_low[$];
  logic [CELL_DATA_W-1:0] exp_high[$];
  bit exp_two[$];
  logic [DQ_TAG_W-1:0] exp_tag[$];
  longint link_due[$];
  bit exp_check_next[$];
  pair_t exp_next[$];
  bit expect_second;
  bit turn_low_prev;
  bit rst_prev;
  bit init_cycle;
  bit pend_dqr_low[$];

  logic [CELL_DATA_W-1:0] sp_exp_data[$];
  bit sp_exp_next[$];
  cell_link_t sp_exp_meta[$];
  cell_id_t sp_exp_cell[$];

  // free cells the design must show, by the cycle a change becomes visible
  int exp_free;
  int free_delta[longint];
  int reads_left[int];
  longint last_read[int];

  packet rf_pkt;
  int rf_slots;
  int rf_order[$];
  cell_id_t rf_cell[$];
  bit rf_landed[$];
  logic [CELL_DATA_W-1:0] rf_value[$];
  int rf_slot_now;
  bit rf_fired;
  int rf_fired_slot;
  cell_id_t rf_fired_mate;
  bit rf_fired_mate_valid;
  bit rf_fired_single;
  int beside_mate;
  int lnk_order[$];

  // refill packets freed through the free port once linked
  bit rf_freeing;
  int rff_slots[$];
  int rff_slot_now;
  bit rff_check[$];
  pair_t rff_expect[$];
  int rff_pending;
  longint rff_oldest[$];
  int refill_frees;
  int refill_links_back;

  function automatic logic [CELL_DATA_W-1:0] random_cell();
    logic [CELL_DATA_W-1:0] value;
    for (int i = 0; i < CELL_DATA_W / 32; i++) begin
      value[i*32+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic bit bank_in(int unsigned mask, cell_id_t cell_id);
    return mask[cell_id.bank];
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("tb_cellbuf: cycle %0d: %s", cycle, text);
  endfunction

  // reads in the order the design performs them; the last one frees the cell
  function automatic void hold_reads(cell_id_t cell_id, int count);
    reads_left[int'(cell_id)] = count;
    last_read[int'(cell_id)]  = 0;
  endfunction

  function automatic void design_read(cell_id_t cell_id, longint when);
    if (!reads_left.exists(int'(cell_id))) begin
      return;
    end
    reads_left[int'(cell_id)]--;
    if (when > last_read[int'(cell_id)]) begin
      last_read[int'(cell_id)] = when;
    end
    if (reads_left[int'(cell_id)] == 0) begin
      shift_free(last_read[int'(cell_id)] + 3, 1);
      reads_left.delete(int'(cell_id));
      last_read.delete(int'(cell_id));
    end
  endfunction

  function automatic void shift_free(longint when, int cells);
    if (cells != 0) begin
      free_delta[when] = free_delta.exists(when) ? free_delta[when] + cells : cells;
    end
  endfunction

  function automatic void clear_traffic();
    in_pkt = null;
    in_cells_left = 0;
    pend_pkt.delete();
    pend_data.delete();
    pend_two.delete();
    pend_eop.delete();
    pend_dqr_low.delete();
    open_pkts.delete();
    walkers.delete();
    dq_walker = null;
    sp_walker = null;
    recent_c0.delete();
    recent_pkt = null;
    exp_due.delete();
    exp_low.delete();
    exp_high.delete();
    exp_two.delete();
    exp_tag.delete();
    link_due.delete();
    exp_check_next.delete();
    exp_next.delete();
    sp_exp_data.delete();
    sp_exp_next.delete();
    sp_exp_meta.delete();
    sp_exp_cell.delete();
    free_delta.delete();
    reads_left.delete();
    last_read.delete();
    exp_free = TOTAL_CELLS;
    rf_pkt   = null;
    rf_fired = 0;
    lnk_order.delete();
    rf_freeing = 0;
    rff_slots.delete();
    rff_check.delete();
    rff_expect.delete();
    rff_pending = 0;
    rff_oldest.delete();
    expect_second = 0;
    inw_valid <= 1'b0;
    dqr_valid <= 1'b0;
    spr_valid <= 1'b0;
    rfw_valid <= 1'b0;
    lnk_valid <= 1'b0;
    rff_valid <= 1'b0;
  endfunction

  function automatic void default_knobs();
    wr_on = 0;
    wr_rate = 70;
    cells_max = 8;
    refs_max = 7;
    single_cells = 0;
    pair_cells = 0;
    fill_exact = 0;
    rd_on = 0;
    rd_rate = 80;
    spill_rate = 0;
    same_rate = 50;
    rd_mask = ALL_BANKS;
    rd_budget = -1;
    rf_on = 0;
    rf_rate = 40;
    rf_pairs_max = 3;
    rf_wait_landed = 0;
    rf_free_rate = 0;
    rff_rate = 60;
    wr_expect_mask = ALL_BANKS;
    wr_expect_split = 0;
    wr_expect_one_bank = 0;
    rf_expect_mask = ALL_BANKS;
  endfunction

  // cells owned by packets not yet fully read, counted from the copies left
  function automatic void owners(ref int count[int]);
    count.delete();
    foreach (walkers[w]) begin
      for (int i = walkers[w].index; i < walkers[w].pkt.pairs.size(); i++) begin
        pair_t pair;
        pair = walkers[w].pkt.pairs[i];
        if (!(i == walkers[w].index && walkers[w].half)) begin
          count[int'(pair.c0)] = count.exists(int'(pair.c0)) ? count[int'(pair.c0)] + 1 : 1;
        end
        if (pair.two) begin
          count[int'(pair.c1)] = count.exists(int'(pair.c1)) ? count[int'(pair.c1)] + 1 : 1;
        end
      end
    end
    foreach (open_pkts[p]) begin
      foreach (open_pkts[p].pairs[i]) begin
        pair_t pair;
        pair = open_pkts[p].pairs[i];
        count[int'(pair.c0)] = open_pkts[p].refs;
        if (pair.two) begin
          count[int'(pair.c1)] = open_pkts[p].refs;
        end
      end
    end
    if (rf_pkt != null) begin
      foreach (rf_landed[s]) begin
        if (rf_landed[s]) begin
          count[int'(rf_cell[s])] = 1;
        end
      end
    end
  endfunction

  function automatic int projected_free();
    int cells;
    cells = model.free_cells();
    foreach (pend_two[i]) begin
      cells -= pend_two[i] ? 2 : 1;
    end
    if (in_pkt != null) begin
      cells -= in_cells_left;
    end
    return cells;
  endfunction

  // completed packet: one walker per copy, readable once its last link landed
  function automatic void publish(packet pkt, longint ready);
    pkt.done = 1;
    pkt.ready_cycle = ready;
    for (int c = 0; c < pkt.refs; c++) begin
      walker w;
      w = new(pkt);
      w.slot = walkers.size();
      walkers.push_back(w);
      pkt.copies.push_back(w);
    end
    packets_done++;
  endfunction

  // a copy that read its last pair leaves the list in constant time
  function automatic void retire(walker w);
    walker last;
    if (!w.finished()) begin
      return;
    end
    last = walkers[walkers.size()-1];
    walkers[w.slot] = last;
    last.slot = w.slot;
    void'(walkers.pop_back());
  endfunction

  // what the design must have done in the cycle that just ended
  task automatic observe();
    // readies come from registers, so they may still be high in the first cycle of a reset
    if (rst_n !== 1'b1) begin
      if ((inw_ready || dqr_ready || spr_ready || rfw_ready || lnk_ready || rff_ready)
          && rst_prev !== 1'b1) begin
        fail("a port is ready during reset after its first cycle");
      end
      rst_prev = rst_n;
      return;
    end
    rst_prev = rst_n;

    // Reads wait for the second cell of a one-bank read pair, and in every other cycle while a
    // single bank has free rows. The free count allows for frees the bank pick has not seen yet.
    if (init_cycle) begin
      turn_low_prev = 0;
    end else if (expect_second) begin
      if (dqr_ready) begin
        fail("dequeue ready in the second cycle of a one-bank pair");
      end
      turn_low_prev = 0;
    end else if (!dqr_ready) begin
      if (turn_low_prev) begin
        fail("dequeue read held off in two cycles running");
      end else if (exp_free > int'(BANK_ROWS) + 8) begin
        fail($sformatf("dequeue read held off with %0d free cells", exp_free));
      end
      turn_low_prev = 1;
    end else begin
      turn_low_prev = 0;
    end
    expect_second = 0;

    // allocations show two cycles after the write, frees three after the read
    if (free_delta.exists(cycle)) begin
      exp_free += free_delta[cycle];
      free_delta.delete(cycle);
    end
    // a free-port free shows within a few cycles, its cycle depends on bank traffic
    if (rff_pending != 0 && int'(free_cells) > exp_free
        && int'(free_cells) <= exp_free + rff_pending) begin
      int seen;
      seen = int'(free_cells) - exp_free;
      rff_pending -= seen;
      exp_free = int'(free_cells);
      repeat (seen) void'(rff_oldest.pop_front());
    end
    if (int'(free_cells) != exp_free) begin
      fail($sformatf("free cells %0d, expected %0d", free_cells, exp_free));
      exp_free = int'(free_cells);
    end
    if (rff_oldest.size() != 0 && cycle - rff_oldest[0] > 40) begin
      fail("free-port free not seen in the free count");
      void'(rff_oldest.pop_front());
      rff_pending--;
    end

    // ingress pair report, one cycle after the accept
    if (inw_pair_valid) begin
      if (pend_pkt.size() == 0) begin
        fail("pair reported without a write");
      end else begin
        packet pkt;
        logic [BEAT_DATA_W-1:0] beat;
        bit two;
        bit eop;
        bit dqr_low;
        pkt = pend_pkt.pop_front();
        beat = pend_data.pop_front();
        two = pend_two.pop_front();
        eop = pend_eop.pop_front();
        dqr_low = pend_dqr_low.pop_front();
        if (inw_pair.two != two) begin
          fail($sformatf("pair two %0d, written %0d", inw_pair.two, two));
        end
        model.allocate(inw_pair.c0, pkt.refs, beat[CELL_DATA_W-1:0], "ingress c0");
        hold_reads(inw_pair.c0, pkt.refs);
        if (!bank_in(wr_expect_mask, inw_pair.c0)) begin
          fail($sformatf("ingress cell %h outside banks %h", inw_pair.c0, wr_expect_mask));
        end
        if (two) begin
          model.allocate(inw_pair.c1, pkt.refs, beat[BEAT_DATA_W-1:CELL_DATA_W], "ingress c1");
          hold_reads(inw_pair.c1, pkt.refs);
          if (!bank_in(wr_expect_mask, inw_pair.c1)) begin
            fail($sformatf("ingress cell %h outside banks %h", inw_pair.c1, wr_expect_mask));
          end
          if (inw_pair.c0.bank == inw_pair.c1.bank) begin
            one_bank_writes++;
            // its second cell is written in the next cycle, where no new read may execute
            if (!dqr_low) begin
              fail($sformatf("one-bank pair %h taken in a cycle with the dequeue ready", inw_pair));
            end
            if (wr_expect_split) begin
              fail($sformatf("pair %h in one bank while two banks have rows", inw_pair));
            end
          end else if (wr_expect_one_bank) begin
            fail($sformatf("pair %h split though one bank alone has rows", inw_pair));
          end
        end
        pkt.pairs.push_back(inw_pair);
        if (eop) begin
          foreach (open_pkts[p]) begin
            if (open_pkts[p] == pkt) begin
              open_pkts.delete(p);
              break;
            end
          end
          publish(pkt, cycle);
        end
      end
    end

    if (inw_valid && inw_ready) begin
      pend_pkt.push_back(in_pkt);
      pend_data.push_back(inw_data);
      pend_two.push_back(inw_two);
      pend_eop.push_back(inw_eop);
      pend_dqr_low.push_back(!dqr_ready);
      if (inw_sop) begin
        open_pkts.push_back(in_pkt);
      end
      shift_free(cycle + 2, inw_two ? -2 : -1);
      in_cells_left -= inw_two ? 2 : 1;
      in_first = 0;
      if (inw_eop) begin
        in_pkt = null;
      end
      last_progress = cycle;
    end

    // refill cell report, one cycle after the accept
    if (rf_fired) begin
      rf_fired = 0;
      model.allocate(rfw_cell, 1, rf_value[rf_fired_slot], "refill");
      hold_reads(rfw_cell, 1);
      if (rf_fired_mate_valid) begin
        refill_mate_checks++;
        // beside its mate only when the select had one surviving bank
        if (rfw_cell.bank == rf_fired_mate.bank) begin
          if (rf_fired_single) begin
            beside_mate++;
          end else begin
            fail($sformatf(
                 "refill cell %h in the bank of its landed mate %h", rfw_cell, rf_fired_mate));
          end
        end
      end
      if (!bank_in(rf_expect_mask, rfw_cell)) begin
        fail($sformatf("refill cell %h outside banks %h", rfw_cell, rf_expect_mask));
      end
      rf_cell[rf_fired_slot]   = rfw_cell;
      rf_landed[rf_fired_slot] = 1;
      if (rf_order.size() == 0) begin
        refill_pairs();
      end
    end

    if (rfw_valid && rfw_ready) begin
      rf_fired = 1;
      rf_fired_slot = rf_slot_now;
      rf_fired_mate = rfw_mate;
      rf_fired_mate_valid = rfw_mate_valid;
      rf_fired_single = $countones(dut.u_sel.alive) == 1;
      shift_free(cycle + 2, -1);
      void'(rf_order.pop_front());
      last_progress = cycle;
    end

    if (lnk_valid && lnk_ready) begin
      void'(lnk_order.pop_front());
      last_progress = cycle;
      if (lnk_order.size() == 0) begin
        finish_refill(cycle + 4);
      end
    end

    // free port: the cell goes at once, the link of a pair head comes back
    if (rff_next_valid) begin
      if (rff_check.size() == 0) begin
        fail("free link returned without a free");
      end else begin
        bit check;
        pair_t next;
        check = rff_check.pop_front();
        next  = rff_expect.pop_front();
        if (check) begin
          refill_links_back++;
          if (rff_next !== next) begin
            fail($sformatf("free link %h, expected %h", rff_next, next));
          end
        end
      end
    end

    if (rff_valid && rff_ready) begin
      int slot;
      int pair_index;
      slot = rff_slots.pop_front();
      pair_index = slot / 2;
      void'(model.drop(rff_cell));
      reads_left.delete(int'(rff_cell));
      last_read.delete(int'(rff_cell));
      rf_landed[slot] = 0;
      rff_pending++;
      rff_oldest.push_back(cycle);
      refill_frees++;
      rff_check.push_back((slot % 2 == 0) && (pair_index + 1 < rf_pkt.pairs.size()));
      rff_expect.push_back(
          (pair_index + 1 < rf_pkt.pairs.size()) ? rf_pkt.pairs[pair_index+1] : '0);
      last_progress = cycle;
      if (rff_slots.size() == 0) begin
        rf_freeing = 0;
        rf_pkt = null;
      end
    end

    // dequeue read accepted
    if (dqr_valid && dqr_ready) begin
      walker w;
      pair_t pair;
      w = dq_walker;
      pair = w.pair();
      exp_due.push_back(cycle + 3);
      exp_low.push_back(model.contents(pair.c0));
      exp_high.push_back(pair.two ? model.contents(pair.c1) : '0);
      exp_two.push_back(pair.two);
      exp_tag.push_back(dqr_tag);
      link_due.push_back(cycle + 2);
      exp_check_next.push_back(w.index + 1 < w.pkt.pairs.size());
      exp_next.push_back((w.index + 1 < w.pkt.pairs.size()) ? w.pkt.pairs[w.index+1] : '0);
      foreach (recent_c0[i]) begin
        if (recent_c0[i] == pair.c0) begin
          same_cell_reads++;
        end
      end
      recent_c0.push_back(pair.c0);
      if (recent_c0.size() > 2) begin
        void'(recent_c0.pop_front());
      end
      // the read executes in the next cycle, the second cell of a one-bank pair a cycle later
      void'(model.drop(pair.c0));
      design_read(pair.c0, cycle + 1);
      if (pair.two) begin
        void'(model.drop(pair.c1));
        design_read(pair.c1, (pair.c0.bank == pair.c1.bank) ? cycle + 2 : cycle + 1);
      end
      if (pair.two && pair.c0.bank == pair.c1.bank) begin
        expect_second = 1;
        one_bank_reads++;
      end
      w.index++;
      w.locked   = 0;
      dq_walker  = null;
      recent_pkt = w.pkt;
      retire(w);
      if (rd_budget > 0) begin
        rd_budget--;
      end
      last_progress = cycle;
    end

    if (dqd_valid) begin
      if (exp_due.size() == 0) begin
        fail("read data without a read");
      end else begin
        longint due;
        logic [CELL_DATA_W-1:0] low;
        logic [CELL_DATA_W-1:0] high;
        bit two;
        logic [DQ_TAG_W-1:0] tag;
        due  = exp_due.pop_front();
        low  = exp_low.pop_front();
        high = exp_high.pop_front();
        two  = exp_two.pop_front();
        tag  = exp_tag.pop_front();
        if (due != cycle) begin
          fail($sformatf("read data at cycle %0d, due %0d", cycle, due));
        end
        if (dqd_data[CELL_DATA_W-1:0] !== low) begin
          fail("first cell of the read differs");
        end
        if (two && (dqd_data[BEAT_DATA_W-1:CELL_DATA_W] !== high)) begin
          fail("second cell of the read differs");
        end
        if (dqd_tag !== tag) begin
          fail($sformatf("tag %h, expected %h", dqd_tag, tag));
        end
      end
    end else if (exp_due.size() != 0 && exp_due[0] <= cycle) begin
      fail("read data missing");
      void'(exp_due.pop_front());
      void'(exp_low.pop_front());
      void'(exp_high.pop_front());
      void'(exp_two.pop_front());
      void'(exp_tag.pop_front());
    end

    // the link of a read, a cycle ahead of its data
    if (dql_valid) begin
      if (link_due.size() == 0) begin
        fail("link without a read");
      end else begin
        longint due;
        bit check_next;
        pair_t next;
        due = link_due.pop_front();
        check_next = exp_check_next.pop_front();
        next = exp_next.pop_front();
        if (due != cycle) begin
          fail($sformatf("link at cycle %0d, due %0d", cycle, due));
        end
        if (check_next && (dql_next !== next)) begin
          fail($sformatf("next pair %h, expected %h", dql_next, next));
        end
      end
    end else if (link_due.size() != 0 && link_due[0] <= cycle) begin
      fail("link missing");
      void'(link_due.pop_front());
      void'(exp_check_next.pop_front());
      void'(exp_next.pop_front());
    end

    // spill read accepted: one cell of the walker's pair
    if (spr_valid && spr_ready) begin
      walker w;
      pair_t pair;
      cell_link_t meta;
      bit last_pair;
      w = sp_walker;
      pair = w.pair();
      last_pair = (w.index + 1 == w.pkt.pairs.size());
      sp_exp_cell.push_back(spr_cell);
      sp_exp_data.push_back(model.contents(spr_cell));
      // refill cells carry no byte counts, and a link sits with the first cell only
      meta.next = last_pair ? '0 : w.pkt.pairs[w.index+1];
      meta.eop = !w.pkt.refill && last_pair && (spr_cell == (pair.two ? pair.c1 : pair.c0));
      meta.last_bytes = meta.eop ? w.pkt.last_bytes : '0;
      sp_exp_meta.push_back(meta);
      sp_exp_next.push_back(!last_pair && !w.half);
      void'(model.drop(spr_cell));
      spill_reads++;
      if (pair.two && !w.half) begin
        w.half = 1;
      end else begin
        w.half = 0;
        w.index++;
      end
      w.locked  = 0;
      sp_walker = null;
      retire(w);
      last_progress = cycle;
    end

    if (spd_valid) begin
      if (sp_exp_data.size() == 0) begin
        fail("spill data without a read");
      end else begin
        logic [CELL_DATA_W-1:0] value;
        cell_link_t meta;
        bit check_next;
        cell_id_t cell_id;
        value = sp_exp_data.pop_front();
        meta = sp_exp_meta.pop_front();
        check_next = sp_exp_next.pop_front();
        cell_id = sp_exp_cell.pop_front();
        design_read(cell_id, cycle - 2);
        if (spd_data !== value) begin
          fail($sformatf("spill data of cell %h differs", cell_id));
        end
        if (spd_meta.eop !== meta.eop || spd_meta.last_bytes !== meta.last_bytes) begin
          fail($sformatf(
               "spill meta of cell %h: eop %0d bytes %0d, expected %0d %0d",
               cell_id,
               spd_meta.eop,
               spd_meta.last_bytes,
               meta.eop,
               meta.last_bytes
               ));
        end
        if (check_next && spd_meta.next !== meta.next) begin
          fail($sformatf(
               "spill link of cell %h is %h, expected %h", cell_id, spd_meta.next, meta.next));
        end
      end
    end

  endtask

  // pairs of a refill packet once all its cells landed, then their links
  function automatic void refill_pairs();
    for (int s = 0; s < rf_slots; s += 2) begin
      pair_t pair;
      pair.c0  = rf_cell[s];
      pair.two = (s + 1 < rf_slots);
      pair.c1  = pair.two ? rf_cell[s+1] : '0;
      if (pair.two && pair.c0.bank == pair.c1.bank) begin
        refill_one_bank++;
      end
      rf_pkt.pairs.push_back(pair);
    end
    lnk_order.delete();
    for (int k = 0; k + 1 < rf_pkt.pairs.size(); k++) begin
      lnk_order.push_back(k);
    end
    lnk_order.shuffle();
    if (lnk_order.size() == 0) begin
      finish_refill(cycle + 1);
    end
  endfunction

  // a linked refill packet is published, or now and then freed cell by cell
  function automatic void finish_refill(longint ready);
    if (chance(rf_free_rate)) begin
      rf_freeing = 1;
      rff_slots.delete();
      for (int s = 0; s < rf_slots; s++) begin
        rff_slots.push_back(s);
      end
      rff_slot_now = ready > cycle ? int'(ready - cycle) : 0;
    end else begin
      publish(rf_pkt, ready);
      rf_pkt = null;
    end
  endfunction

  function automatic bit walker_ok(walker w);
    pair_t pair;
    if (w.locked || w.finished() || w.pkt.ready_cycle > cycle) begin
      return 0;
    end
    pair = w.pair();
    if (!bank_in(rd_mask, pair.c0) || (pair.two && !bank_in(rd_mask, pair.c1))) begin
      return 0;
    end
    return 1;
  endfunction

  function automatic bit walker_fits(walker w, bit spill);
    return walker_ok(w) && (spill || !w.half);
  endfunction

  // next read, often a pair another copy read a cycle or two ago
  function automatic walker pick_walker(bit spill);
    int choices[$];
    if (recent_pkt != null && chance(same_rate)) begin
      foreach (recent_pkt.copies[c]) begin
        if (walker_fits(recent_pkt.copies[c], spill)) begin
          foreach (recent_c0[i]) begin
            if (recent_pkt.copies[c].pair().c0 == recent_c0[i]) begin
              return recent_pkt.copies[c];
            end
          end
        end
      end
    end
    if (walkers.size() == 0) begin
      return null;
    end
    repeat (16) begin
      walker w;
      w = walkers[$urandom_range(walkers.size()-1)];
      if (walker_fits(w, spill)) begin
        return w;
      end
    end
    if (walkers.size() > 512) begin
      return null;
    end
    foreach (walkers[w]) begin
      if (walker_fits(walkers[w], spill)) begin
        choices.push_back(w);
      end
    end
    if (choices.size() == 0) begin
      return null;
    end
    return walkers[choices[$urandom_range(choices.size()-1)]];
  endfunction

  // stimulus for the next cycle
  task automatic drive();
    // ingress
    if (!(inw_valid && !inw_ready)) begin
      inw_valid <= 1'b0;
      if (in_pkt == null && wr_on) begin
        int cells;
        cells = single_cells ? 1 : pair_cells ? 2 : $urandom_range(cells_max, 1);
        if (fill_exact && cells > projected_free()) begin
          cells = (projected_free() >= 2 && !single_cells) ? 2 : projected_free();
        end
        if (cells > 0) begin
          in_pkt = new(next_id, 0, $urandom_range(refs_max, 1));
          next_id++;
          in_pkt.last_bytes = 7'($urandom_range(64, 1) % 64);
          in_cells_left = cells;
          in_first = 1;
        end
      end
      if (in_pkt != null && chance(wr_rate)) begin
        inw_valid <= 1'b1;
        inw_data <= {random_cell(), random_cell()};
        inw_two <= (in_cells_left >= 2);
        inw_sop <= in_first;
        inw_eop <= (in_cells_left <= 2);
        inw_refcnt <= refcnt_t'(in_pkt.refs);
        inw_last_bytes <= (in_cells_left <= 2) ? in_pkt.last_bytes : 7'($urandom());
      end
    end

    // dequeue reads
    if (!(dqr_valid && !dqr_ready)) begin
      dqr_valid <= 1'b0;
      if (rd_on && rd_budget != 0 && chance(rd_rate) && !chance(spill_rate)) begin
        walker w;
        w = pick_walker(0);
        if (w != null) begin
          w.locked  = 1;
          dq_walker = w;
          dqr_valid <= 1'b1;
          dqr_pair  <= w.pair();
          dqr_tag   <= DQ_TAG_W'($urandom());
        end
      end
    end

    // spill reads, a cell at a time
    if (!(spr_valid && !spr_ready)) begin
      spr_valid <= 1'b0;
      if (rd_on && rd_budget != 0 && chance(spill_rate)) begin
        walker w;
        w = pick_walker(1);
        if (w != null) begin
          pair_t pair;
          w.locked = 1;
          sp_walker = w;
          pair = w.pair();
          spr_valid <= 1'b1;
          spr_cell  <= w.half ? pair.c1 : pair.c0;
        end
      end
    end

    // refill cells in a random landing order
    if (!(rfw_valid && !rfw_ready)) begin
      rfw_valid <= 1'b0;
      if (rf_pkt == null && rf_on) begin
        int pairs;
        pairs  = $urandom_range(rf_pairs_max, 1);
        rf_pkt = new(next_id, 1, 1);
        next_id++;
        rf_slots = 2 * pairs - ((pairs > 1 && chance(30)) ? 1 : 0);
        rf_order.delete();
        rf_cell.delete();
        rf_landed.delete();
        rf_value.delete();
        for (int s = 0; s < rf_slots; s++) begin
          rf_order.push_back(s);
          rf_cell.push_back('0);
          rf_landed.push_back(0);
          rf_value.push_back(random_cell());
        end
        rf_order.shuffle();
      end
      if (rf_pkt != null && rf_order.size() != 0 && !(rf_wait_landed && rf_fired) && chance(
              rf_rate
          )) begin
        int slot;
        int mate;
        slot = rf_order[0];
        mate = slot ^ 1;
        rf_slot_now = slot;
        rfw_valid <= 1'b1;
        rfw_data  <= rf_value[slot];
        if (mate < rf_slots && rf_landed[mate]) begin
          rfw_mate <= rf_cell[mate];
          rfw_mate_valid <= 1'b1;
        end else begin
          rfw_mate <= cell_id_t'($urandom());
          rfw_mate_valid <= 1'b0;
        end
      end
    end

    // frees in slot order, once the links have landed
    if (!(rff_valid && !rff_ready)) begin
      rff_valid <= 1'b0;
      if (rf_freeing && rff_slot_now > 0) begin
        rff_slot_now--;
      end else if (rf_freeing && rff_slots.size() != 0 && chance(rff_rate)) begin
        rff_valid <= 1'b1;
        rff_cell  <= rf_cell[rff_slots[0]];
      end
    end

    // commit links
    if (!(lnk_valid && !lnk_ready)) begin
      lnk_valid <= 1'b0;
      if (rf_pkt != null && lnk_order.size() != 0 && chance(60)) begin
        lnk_valid <= 1'b1;
        lnk_pair  <= rf_pkt.pairs[lnk_order[0]];
        lnk_next  <= rf_pkt.pairs[lnk_order[0]+1];
      end
    end
  endtask

  int reset_left;
  bit write_after_reset;
  bit first_after_reset;

  // reset in the middle of traffic, then a write in the first cycle after it
  task automatic reset_step();
    reset_left--;
    rst_n <= 1'b0;
    if (reset_left == 0) begin
      model.reset();
      clear_traffic();
      rst_n <= 1'b1;
      first_after_reset = 1;
      if (cycle < 16) begin
        return;
      end
      if (write_after_reset) begin
        in_pkt = new(next_id, 0, 2);
        next_id++;
        in_pkt.last_bytes = 7'd0;
        in_cells_left = 2;
        in_first = 1;
        inw_valid <= 1'b1;
        inw_data <= {random_cell(), random_cell()};
        inw_two <= 1'b1;
        inw_sop <= 1'b1;
        inw_eop <= 1'b1;
        inw_refcnt <= refcnt_t'(2);
        inw_last_bytes <= 7'd0;
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $error("tb_cellbuf: watchdog at cycle %0d", cycle);
      $fatal(1, "tb_cellbuf: FAIL");
    end
    if (cycle - last_progress > 5000 && (walkers.size() != 0 || in_pkt != null || rf_pkt != null)) begin
      $error("tb_cellbuf: no progress since cycle %0d", last_progress);
      $display("walkers %0d in_pkt %0d rf_pkt %0d pend %0d exp %0d sp %0d free %0d model free %0d",
               walkers.size(), in_pkt != null, rf_pkt != null, pend_pkt.size(), exp_due.size(),
               sp_exp_data.size(), free_cells, model.free_cells());
      $display("valid inw %0d rfw %0d lnk %0d dqr %0d spr %0d ready %0d %0d %0d %0d %0d rd_on %0d",
               inw_valid, rfw_valid, lnk_valid, dqr_valid, spr_valid, inw_ready, rfw_ready,
               lnk_ready, dqr_ready, spr_ready, rd_on);
      $display("rows %b head %b second %b cand %b one %0d hold %0d", dut.has_rows, dut.head_valid,
               dut.second_valid, dut.cand_valid, dut.one_bank_ok, dut.hold_valid_r);
      $fatal(1, "tb_cellbuf: FAIL");
    end
    init_cycle = 0;
    if (first_after_reset && rst_n) begin
      first_after_reset = 0;
      init_cycle = 1;
      if (inw_ready || dqr_ready || spr_ready || rfw_ready || lnk_ready || rff_ready) begin
        fail("a port is ready in the first cycle after reset");
      end
    end
    observe();
    if (reset_left > 0) begin
      reset_step();
    end else begin
      drive();
    end
  end

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic bit idle();
    return pend_pkt.size() == 0 && exp_due.size() == 0 && link_due.size() == 0
        && sp_exp_data.size() == 0
        && !inw_valid && !dqr_valid && !spr_valid && !rfw_valid && !lnk_valid && !rf_fired
        && !rff_valid && rff_check.size() == 0 && rff_pending == 0;
  endfunction

  task automatic quiet();
    int still;
    still = 0;
    while (still < 6) begin
      @(posedge clk);
      still = idle() ? still + 1 : 0;
    end
  endtask

  // every cell is free or owned, its count equal to its owners
  task automatic check_state(string where);
    int count [int];
    int owned;
    quiet();
    owners(count);
    snap = 1;
    @(posedge clk);
    snap = 0;
    @(posedge clk);
    owned = 0;
    foreach (count[c]) begin
      cell_id_t cell_id;
      int index;
      cell_id = cell_id_t'(c);
      index   = int'(cell_id.bank) * BANK_ROWS + int'(cell_id.row);
      owned++;
      if (model.refs_of(cell_id_t'(c)) != count[c]) begin
        fail($sformatf(
             "%s: model holds %0d refs of cell %h, owners %0d",
             where,
             model.refs_of(
                 cell_id_t'(c)
             ),
             c,
             count[c]
             ));
      end
      if (dut_refs[index] != count[c]) begin
        fail($sformatf(
             "%s: design holds %0d refs of cell %h, owners %0d", where, dut_refs[index], c, count[c]
             ));
      end
    end
    if (owned != model.owned()) begin
      fail($sformatf("%s: model owns %0d cells, owners hold %0d", where, model.owned(), owned));
    end
    if (int'(free_cells) != TOTAL_CELLS - owned) begin
      fail($sformatf("%s: %0d free cells, expected %0d", where, free_cells, TOTAL_CELLS - owned));
    end
    $display("tb_cellbuf: cycle %0d: %s: %0d cells owned, %0d free", cycle, where, owned,
             free_cells);
  endtask

  // stop new work, read every copy, and see the buffer empty again
  task automatic drain(string where);
    wr_on = 0;
    rf_on = 0;
    rd_on = 1;
    rd_mask = ALL_BANKS;
    rd_budget = -1;
    while (walkers.size() != 0 || in_pkt != null || rf_pkt != null || !idle()) begin
      @(posedge clk);
    end
    rd_on = 0;
    spill_rate = 0;
    check_state(where);
    if (int'(free_cells) != TOTAL_CELLS) begin
      fail($sformatf("%s: free cells %0d, start value %0d", where, free_cells, TOTAL_CELLS));
    end
  endtask

  task automatic pause_all();
    wr_on = 0;
    rf_on = 0;
    rd_on = 0;
    while (in_pkt != null || rf_pkt != null || !idle()) begin
      rd_on = (in_pkt != null || rf_pkt != null);
      @(posedge clk);
    end
    rd_on = 0;
    quiet();
  endtask

  task automatic reset_dut(int cycles);
    write_after_reset = 1;
    reset_left = cycles + 1;
    while (reset_left != 0) begin
      @(posedge clk);
    end
  endtask

  // fill with one-cell packets, then free the cells of the given banks only
  task automatic fill_then_free(int unsigned banks);
    rd_on = 0;
    rf_on = 0;
    wr_on = 1;
    wr_rate = 100;
    single_cells = 1;
    fill_exact = 1;
    refs_max = 1;
    while (model.free_cells() != 0 || in_pkt != null || !idle()) begin
      @(posedge clk);
    end
    wr_on = 0;
    single_cells = 0;
    quiet();
    rd_mask = banks;
    rd_on = 1;
    spill_rate = 0;
    forever begin
      bit left;
      left = 0;
      foreach (walkers[w]) begin
        if (walker_ok(walkers[w])) begin
          left = 1;
        end
      end
      if (!left && idle()) begin
        break;
      end
      @(posedge clk);
    end
    rd_on = 0;
    quiet();
  endtask

  task automatic test_random(int packets);
    wr_on = 1;
    rd_on = 1;
    rf_on = 1;
    spill_rate = 20;
    cells_max = (TOTAL_CELLS > 256) ? 16 : 8;
    while (packets_done < packets) begin
      wr_rate = $urandom_range(90, 20);
      rd_rate = $urandom_range(100, 40);
      rf_rate = $urandom_range(60, 10);
      run(1000);
      pause_all();
      check_state("random check point");
      wr_on = 1;
      rd_on = 1;
      rf_on = 1;
    end
    drain("random end");
  endtask

  task automatic test_one_bank_pairs();
    // free rows in bank 0 alone: every pair lands in it
    fill_then_free(32'h1);
    wr_on = 1;
    pair_cells = 1;
    fill_exact = 1;
    wr_expect_mask = 32'h1;
    wr_expect_one_bank = 1;
    one_bank_writes = 0;
    while (model.free_cells() != 0 || in_pkt != null || !idle()) begin
      @(posedge clk);
    end
    wr_on = 0;
    if (one_bank_writes != BANK_ROWS / 2) begin
      fail($sformatf("%0d one-bank pairs, expected %0d", one_bank_writes, BANK_ROWS / 2));
    end
    wr_expect_mask = ALL_BANKS;
    wr_expect_one_bank = 0;
    pair_cells = 0;
    one_bank_reads = 0;
    drain("one bank");
    if (one_bank_reads != BANK_ROWS / 2) begin
      fail($sformatf("%0d one-bank reads, expected %0d", one_bank_reads, BANK_ROWS / 2));
    end

    // free rows in banks 2 and 3: every pair spans both
    fill_then_free(32'hc);
    wr_on = 1;
    pair_cells = 1;
    fill_exact = 1;
    wr_expect_mask = 32'hc;
    wr_expect_split = 1;
    while (model.free_cells() != 0 || in_pkt != null || !idle()) begin
      @(posedge clk);
    end
    wr_on = 0;
    wr_expect_mask = ALL_BANKS;
    wr_expect_split = 0;
    pair_cells = 0;
    spill_rate = 20;
    drain("two banks");
  endtask

  // reads of bank 0 only, one cell each, until the budget is spent
  task automatic free_in_bank0(int cells);
    rd_mask = 32'h1;
    rd_budget = cells;
    rd_on = 1;
    while (rd_budget != 0 || dqr_valid || exp_due.size() != 0) begin
      @(posedge clk);
    end
    rd_on = 0;
    rd_budget = -1;
    rd_mask = ALL_BANKS;
  endtask

  task automatic test_one_bank_last_row();
    // one free row in the buffer: an ingress pair waits
    fill_then_free(32'h0);
    free_in_bank0(1);
    wr_on = 1;
    pair_cells = 1;
    fill_exact = 0;
    repeat (60) begin
      @(posedge clk);
      if (inw_valid && inw_ready) begin
        fail("pair taken with one free row in the buffer");
      end
    end
    if (!inw_valid) begin
      fail("no pair waiting on the last free row");
    end
    // a second row in that bank, with refill cells offered beside the pair
    rf_on = 1;
    rf_rate = 100;
    rf_pairs_max = 1;
    free_in_bank0(1);
    run(100);
    rf_on = 0;
    wr_on = 0;
    pair_cells = 0;
    drain("one bank last row");
  endtask

  task automatic test_refill_mate();
    // refill traffic with mixed landing orders
    rf_on = 1;
    rf_rate = 70;
    rf_pairs_max = 4;
    rd_on = 1;
    wr_on = 1;
    wr_rate = 30;
    spill_rate = 20;
    run(4000);
    pause_all();
    check_state("refill traffic");
    drain("refill traffic end");

    // mate landed in the only bank with rows: the single survivor takes the cell beside it
    fill_then_free(32'h2);
    rf_expect_mask = 32'h2;
    rf_wait_landed = 1;
    rf_pairs_max = 1;
    rf_rate = 100;
    rf_on = 1;
    beside_mate = 0;
    while (!(rf_pkt != null && rf_order.size() == 1 && !rf_fired)) begin
      @(posedge clk);
    end
    rf_on = 0;
    begin
      int waited;
      waited = 0;
      while (rf_pkt != null && rf_order.size() == 1 && waited < 40) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 40) begin
        fail("refill cell did not land in the only bank with rows");
      end
    end
    while (rf_fired) begin
      @(posedge clk);
    end
    if (beside_mate == 0) begin
      fail("refill cell not seen beside its mate in the only bank with rows");
    end
    rf_expect_mask = ALL_BANKS;
    rf_wait_landed = 0;
    drain("mate beside");

    // mate not yet landed: both cells may share the bank with rows
    fill_then_free(32'h2);
    rf_expect_mask = 32'h2;
    rf_on = 1;
    rf_pairs_max = 1;
    rf_rate = 100;
    refill_one_bank = 0;
    while (model.free_cells() > 1 && refill_one_bank < 2) begin
      @(posedge clk);
    end
    rf_on = 0;
    while (rf_pkt != null && model.free_cells() != 0) begin
      @(posedge clk);
    end
    rf_expect_mask = ALL_BANKS;
    one_bank_reads = 0;
    drain("mate not landed");
    if (refill_one_bank == 0) begin
      fail("no refilled pair landed in one bank");
    end
  endtask

  task automatic test_refill_free();
    // half the refill packets are freed through the free port under full traffic
    rf_on = 1;
    rf_rate = 80;
    rf_pairs_max = 4;
    rf_free_rate = 50;
    rff_rate = 70;
    rd_on = 1;
    wr_on = 1;
    wr_rate = 60;
    spill_rate = 20;
    refill_frees = 0;
    for (int round = 0; round < 4; round++) begin
      run(3000);
      pause_all();
      check_state("refill free");
      rf_on = 1;
      rd_on = 1;
      wr_on = 1;
    end
    // a full buffer: frees make room for ingress
    rf_free_rate = 100;
    wr_rate = 100;
    fill_exact = 1;
    run(3000);
    fill_exact = 0;
    drain("refill free end");
    if (refill_frees == 0 || refill_links_back == 0) begin
      fail($sformatf("%0d frees, %0d links back", refill_frees, refill_links_back));
    end
  endtask

  task automatic test_full_buffer();
    wr_on = 1;
    wr_rate = 100;
    fill_exact = 1;
    refs_max = 3;
    cells_max = 8;
    while (model.free_cells() != 0 || in_pkt != null || !idle()) begin
      @(posedge clk);
    end
    wr_on = 0;
    fill_exact = 0;
    quiet();
    check_state("full");
    if (free_cells != 0) begin
      fail($sformatf("%0d free cells in a full buffer", free_cells));
    end
    // one more write waits while nothing is read
    wr_on = 1;
    single_cells = 1;
    repeat (60) begin
      @(posedge clk);
      if (inw_valid && inw_ready) begin
        fail("write accepted in a full buffer");
      end
    end
    if (!inw_valid) begin
      fail("no write waiting on the full buffer");
    end
    wr_on = 0;
    single_cells = 0;
    spill_rate = 10;
    drain("full buffer drained");
  endtask

  task automatic test_reset_mid_traffic();
    for (int round = 0; round < 3; round++) begin
      wr_on = 1;
      rd_on = 1;
      rf_on = 1;
      spill_rate = 20;
      run(300 + $urandom_range(300));
      // writes and reads in flight at the reset edge
      wr_on = 0;
      rf_on = 0;
      rd_on = 0;
      reset_dut(2 + $urandom_range(3));
      rd_on = 1;
      rd_rate = 100;
      same_rate = 100;
      while (walkers.size() != 0 || in_pkt != null || !idle()) begin
        @(posedge clk);
      end
      rd_rate   = 80;
      same_rate = 50;
      check_state("after reset");
    end
    wr_on = 1;
    rd_on = 1;
    rf_on = 1;
    run(2000);
    drain("reset end");
  endtask

  initial begin
    string name;
    int packets;
    model = new(NUM_BANKS, BANK_ROWS);
    errors = 0;
    cycle = 0;
    last_progress = 0;
    next_id = 0;
    packets_done = 0;
    one_bank_writes = 0;
    one_bank_reads = 0;
    same_cell_reads = 0;
    refill_mate_checks = 0;
    refill_one_bank = 0;
    spill_reads = 0;
    snap = 0;
    exp_free = TOTAL_CELLS;
    rst_n = 1'b0;
    rst_prev = 1'b1;
    init_cycle = 0;
    turn_low_prev = 0;
    beside_mate = 0;
    rf_fired_single = 0;
    reset_left = 5;
    write_after_reset = 0;
    first_after_reset = 0;
    default_knobs();
    inw_valid = 1'b0;
    dqr_valid = 1'b0;
    spr_valid = 1'b0;
    rfw_valid = 1'b0;
    lnk_valid = 1'b0;
    rff_valid = 1'b0;
    rff_cell = '0;
    refill_frees = 0;
    refill_links_back = 0;
    inw_data = '0;
    inw_two = 1'b0;
    inw_sop = 1'b0;
    inw_eop = 1'b0;
    inw_refcnt = '0;
    inw_last_bytes = '0;
    dqr_pair = '0;
    dqr_tag = '0;
    spr_cell = '0;
    rfw_data = '0;
    rfw_mate = '0;
    rfw_mate_valid = 1'b0;
    lnk_pair = '0;
    lnk_next = '0;
    if (!$value$plusargs("TEST=%s", name)) begin
      name = "random";
    end
    if (!$value$plusargs("PACKETS=%d", packets)) begin
      packets = (TOTAL_CELLS > 256) ? 3000 : 600;
    end
    watchdog = (TOTAL_CELLS > 256) ? 4000000 : 400000;
    $display("tb_cellbuf: test %s, %0d banks of %0d rows", name, NUM_BANKS, BANK_ROWS);
    while (reset_left != 0) begin
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
    if (!init_done) begin
      fail("init_done low after reset");
    end
    case (name)
      "random": test_random(packets);
      "one_bank_pairs": test_one_bank_pairs();
      "one_bank_last_row": test_one_bank_last_row();
      "refill_mate": test_refill_mate();
      "full_buffer": test_full_buffer();
      "reset_mid_traffic": test_reset_mid_traffic();
      "refill_free": test_refill_free();
      default: fail($sformatf("unknown test %s", name));
    endcase
    $display(
        "tb_cellbuf: %0d packets, %0d one-bank writes, %0d one-bank reads, %0d same-cell reads",
        packets_done, one_bank_writes, one_bank_reads, same_cell_reads);
    $display(
        "tb_cellbuf: %0d spill reads, %0d mate checks (%0d beside it), %0d refilled one-bank pairs",
        spill_reads, refill_mate_checks, beside_mate, refill_one_bank);
    $display("tb_cellbuf: %0d free-port frees, %0d links returned", refill_frees,
             refill_links_back);
    if (errors != 0 || model.errors != 0) begin
      $error("tb_cellbuf: %0d errors", errors + model.errors);
      $fatal(1, "tb_cellbuf: FAIL");
    end
    $display("tb_cellbuf: PASS %s at cycle %0d", name, cycle);
    $finish;
  end

endmodule
