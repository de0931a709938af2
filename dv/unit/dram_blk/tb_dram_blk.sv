module tb_dram_blk;
  import sht_pkg::*;

  localparam int unsigned RING_ENTRIES = 128;
  localparam int unsigned BEAT_ENTRIES = 16;
  localparam int unsigned BURST_BYTES = 512;
  localparam int unsigned TIMEOUT = 4000;

  logic clk;
  logic rst_n;
  glb_cfg_t glb_cfg;
  logic commit;
  logic init_done;
  logic alloc_req;
  logic alloc_done;
  logic alloc_ok;
  dram_blk_t alloc_blk;
  logic free_sp_valid;
  logic free_sp_ready;
  dram_blk_t free_sp_blk;
  logic free_rf_valid;
  logic free_rf_ready;
  dram_blk_t free_rf_blk;
  logic room;
  logic aw_valid;
  logic aw_ready;
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic w_valid;
  logic w_ready;
  logic [AXI_DATA_W-1:0] w_data;
  logic w_last;
  logic b_valid;
  logic [1:0] b_resp;
  logic ar_valid;
  logic ar_ready;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic r_valid;
  logic [AXI_DATA_W-1:0] r_data;
  logic [1:0] r_resp;
  logic r_last;
  logic pool_empty;
  logic bresp_err;
  logic rresp_err;
  logic [7:0] lost_blocks;
  logic [DRAM_BLK_W:0] free_blocks;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  sht_dram_blk u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_glb_cfg      (glb_cfg),
      .i_commit       (commit),
      .i_init_done    (init_done),
      .i_alloc_req    (alloc_req),
      .o_alloc_done   (alloc_done),
      .o_alloc_ok     (alloc_ok),
      .o_alloc_blk    (alloc_blk),
      .i_free_sp_valid(free_sp_valid),
      .o_free_sp_ready(free_sp_ready),
      .i_free_sp_blk  (free_sp_blk),
      .i_free_rf_valid(free_rf_valid),
      .o_free_rf_ready(free_rf_ready),
      .i_free_rf_blk  (free_rf_blk),
      .o_room         (room),
      .o_aw_valid     (aw_valid),
      .i_aw_ready     (aw_ready),
      .o_aw_addr      (aw_addr),
      .o_w_valid      (w_valid),
      .i_w_ready      (w_ready),
      .o_w_data       (w_data),
      .o_w_last       (w_last),
      .i_b_valid      (b_valid),
      .i_b_resp       (b_resp),
      .o_ar_valid     (ar_valid),
      .i_ar_ready     (ar_ready),
      .o_ar_addr      (ar_addr),
      .i_r_valid      (r_valid),
      .i_r_data       (r_data),
      .i_r_resp       (r_resp),
      .i_r_last       (r_last),
      .o_pool_empty   (pool_empty),
      .o_bresp_err    (bresp_err),
      .o_rresp_err    (rresp_err),
      .o_lost_blocks  (lost_blocks),
      .o_free_blocks  (free_blocks)
  );

  // test knobs
  string test_name;
  int unsigned alloc_pct;
  int unsigned free_pct;
  int unsigned low_level;
  int unsigned high_level;
  int unsigned ready_pct;
  int unsigned lat_max;
  int unsigned bresp_err_pct;
  int unsigned rresp_err_pct;
  int unsigned traffic_cycles;
  bit traffic_on;
  bit fill_mode;
  int unsigned mix_pct;

  // region, from the register fields
  longint unsigned base;
  int unsigned blocks;
  int unsigned groups;
  int unsigned data_blocks;
  int unsigned slots;
  longint unsigned ring_base;

  // model of the pool
  int unsigned m_fresh;
  int unsigned m_head[int];
  int unsigned m_tail[int];
  int unsigned m_ring[$];
  int unsigned m_ring_bursts;
  int unsigned m_rd_slot;
  int unsigned m_wr_slot;
  int unsigned m_wr_fly[$];
  int unsigned m_rd_fly[$];
  bit m_wr_out;
  bit m_wr_stale;
  bit m_rd_out;
  bit m_rd_stale;
  bit m_alloc[int];
  int unsigned alloc_list[$];
  bit freeing[int];
  int unsigned lost_region;
  int m_free;
  int m_free_later;
  int unsigned avail_hist[3];

  // expected and seen status
  longint unsigned lost_expected;
  longint unsigned lost_seen;
  int unsigned bresp_expected;
  int unsigned bresp_seen;
  int unsigned rresp_expected;
  int unsigned rresp_seen;

  // allocation in flight
  bit req_pending;
  int unsigned req_cycle;
  bit upper_empty_seen;
  bit pool_empty_seen;
  bit last_ok;
  int last_commit_cycle;

  // slave
  longint unsigned image[longint unsigned];
  bit s_aw_open;
  longint unsigned s_aw_addr;
  int unsigned s_w_beat;
  bit s_b_due;
  int unsigned s_b_cycle;
  bit s_b_err;
  bit s_r_active;
  longint unsigned s_r_addr;
  int unsigned s_r_beat;
  int unsigned s_r_cycle;
  int s_r_err_beat;

  // results
  int cycle;
  int unsigned errors;
  int unsigned n_alloc;
  int unsigned n_fresh;
  int unsigned n_head;
  int unsigned n_tail;
  int unsigned n_empty;
  int unsigned n_frees;
  int unsigned n_ring_wr;
  int unsigned n_ring_rd;
  int unsigned n_wraps;
  int unsigned room_checks;
  int unsigned free_checks;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic int unsigned available();
    return (data_blocks - m_fresh) + m_head.num() + m_ring.size() + m_rd_fly.size() +
        m_tail.num() + m_wr_fly.size();
  endfunction

  // region as the spec derives it
  task automatic set_region(longint unsigned new_base, int unsigned new_blocks);
    base = new_base;
    blocks = new_blocks;
    groups = ceil_div(blocks, 512);
    data_blocks = blocks - groups;
    slots = 4 * groups;
    ring_base = base + 64'(data_blocks) * 2048;
    glb_cfg = '0;
    glb_cfg.dram_base = AXI_ADDR_W'(base);
    glb_cfg.dram_blocks = (DRAM_BLK_W + 1)'(blocks);
    glb_cfg.spill_en = 1'b1;
  endtask

  task automatic model_restart();
    m_fresh = 0;
    m_head.delete();
    m_tail.delete();
    m_ring.delete();
    m_ring_bursts = 0;
    m_rd_slot = 0;
    m_wr_slot = 0;
    m_alloc.delete();
    alloc_list.delete();
    lost_region = 0;
    m_free = data_blocks;
    m_free_later = 0;
    if (m_wr_out) begin
      m_wr_stale = 1'b1;
    end
    if (m_rd_out) begin
      m_rd_stale = 1'b1;
    end
    m_wr_fly.delete();
    m_rd_fly.delete();
  endtask

  task automatic configure();
    alloc_pct = 40;
    free_pct = 40;
    ready_pct = 70;
    lat_max = 30;
    bresp_err_pct = 0;
    rresp_err_pct = 0;
    traffic_cycles = 30000;
    fill_mode = 1'b0;
    mix_pct = 0;
    set_region(64'h12_3456_0000, 2600);
    low_level  = 200;
    high_level = 1500;
    case (test_name)
      "basic": begin
      end
      "random": begin
        set_region({$urandom_range(255), $urandom_range(32'hFFFF_F000, 0) & 32'hFFFF_F800},
                   $urandom_range(5000, 600));
        alloc_pct = $urandom_range(80, 20);
        free_pct = $urandom_range(80, 20);
        ready_pct = $urandom_range(100, 30);
        lat_max = $urandom_range(60, 2);
        bresp_err_pct = $urandom_range(3);
        rresp_err_pct = $urandom_range(3);
        low_level = $urandom_range(data_blocks / 2);
        high_level = low_level + $urandom_range(data_blocks - low_level, 1);
      end
      "ring_wrap": begin
        set_region(64'h0_8000_0000, 1100);
        traffic_cycles = 60000;
        fill_mode = 1'b1;
        mix_pct = 5;
      end
      "errors": begin
        set_region(64'h3_0000_0800, 1500);
        bresp_err_pct = 25;
        rresp_err_pct = 25;
        low_level = 100;
        high_level = 1300;
        traffic_cycles = 40000;
      end
      "empty_pool": begin
        set_region(64'h0, 300);
        fill_mode = 1'b1;
        mix_pct = 10;
        traffic_cycles = 40000;
      end
      "reset_mid": begin
        set_region(64'h5_0000_0000, 1500);
        low_level = 100;
        high_level = 1200;
        traffic_cycles = 8000;
        bresp_err_pct = 3;
        rresp_err_pct = 3;
      end
      "room_small": begin
        set_region(64'h2_0000_0000, 141);
      end
      "restart": begin
        set_region(64'h40_0000_0000, 1300);
        low_level = 100;
        high_level = 1000;
        traffic_cycles = 15000;
        bresp_err_pct = 2;
        rresp_err_pct = 2;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  // dram image: one 64-bit word per 32-bit entry pair is enough, so keep whole beats as entries
  function automatic logic [AXI_DATA_W-1:0] image_beat(longint unsigned addr);
    logic [AXI_DATA_W-1:0] beat;
    for (int i = 0; i < int'(BEAT_ENTRIES); i++) begin
      longint unsigned key;
      key = addr + 4 * i;
      beat[i*32+:32] = image.exists(key) ? 32'(image[key]) : $urandom();
    end
    return beat;
  endfunction

  // allocation answer against the model
  task automatic check_alloc();
    int unsigned blk;
    blk = alloc_blk;
    req_pending = 1'b0;
    last_ok = alloc_ok;
    if (!alloc_ok) begin
      n_empty++;
      if (!pool_empty) begin
        fail("empty answer without DRAM_POOL_EMPTY");
      end
      if (!pool_empty_seen) begin
        fail($sformatf("empty answer while the pool held %0d blocks", available()));
      end
      return;
    end
    if (pool_empty) begin
      fail("DRAM_POOL_EMPTY with a successful allocation");
    end
    if (blk >= data_blocks) begin
      fail($sformatf("block %0d outside the data area of %0d blocks", blk, data_blocks));
    end
    if (m_alloc.exists(blk) || freeing.exists(blk)) begin
      fail($sformatf("block %0d handed out while allocated", blk));
    end
    if (m_fresh < data_blocks) begin
      if (blk != m_fresh) begin
        fail($sformatf("expected never-used block %0d, got %0d", m_fresh, blk));
      end
      m_fresh++;
      n_fresh++;
    end else if (m_head.exists(blk)) begin
      m_head.delete(blk);
      n_head++;
    end else if (m_tail.exists(blk)) begin
      if (!upper_empty_seen) begin
        fail($sformatf("block %0d taken from the tail cache while the ring or head held blocks", blk
             ));
      end
      m_tail.delete(blk);
      n_tail++;
    end else begin
      fail($sformatf("block %0d is not free in any source", blk));
    end
    m_alloc[blk] = 1'b1;
    alloc_list.push_back(blk);
    n_alloc++;
    m_free--;
  endtask

  // ring write beats: every entry comes from the tail cache
  task automatic check_w_beat();
    for (int i = 0; i < int'(BEAT_ENTRIES); i++) begin
      int unsigned entry;
      entry = w_data[i*32+:32];
      image[s_aw_addr+64*s_w_beat+4*i] = entry;
      if (m_wr_stale) begin
        continue;
      end
      if (entry >= data_blocks || !m_tail.exists(entry)) begin
        fail($sformatf("ring write entry %0d is not in the tail cache", entry));
      end else begin
        m_tail.delete(entry);
        m_wr_fly.push_back(entry);
      end
    end
    if (w_last != (s_w_beat == DRAM_BURST_BEATS - 1)) begin
      fail("ring write last beat out of place");
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    commit = 1'b0;
    init_done = 1'b0;
    alloc_req = 1'b0;
    free_sp_valid = 1'b0;
    free_rf_valid = 1'b0;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    ar_ready = 1'b0;
    b_valid = 1'b0;
    r_valid = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    init_done <= 1'b1;
    repeat (8) @(posedge clk);
  endtask

  // sampling and driving share one edge: samples are the values before it
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // status outputs
      lost_seen += lost_blocks;
      bresp_seen += 32'(bresp_err);
      rresp_seen += 32'(rresp_err);
      if (pool_empty && !(alloc_done && !alloc_ok)) begin
        fail("DRAM_POOL_EMPTY without an empty answer");
      end
      if (!init_done && (aw_valid || ar_valid || w_valid)) begin
        fail("ring traffic before INIT_DONE");
      end
      // the block manager counts a block out one cycle before its answer and holds an
      // unstaged row apart for a cycle, so only the safe side is exact
      if (cycle > last_commit_cycle + 12 && (room ? avail_hist[1] < BLK_AHEAD :
                                             avail_hist[1] > BLK_AHEAD + BEAT_ENTRIES)) begin
        fail($sformatf("room %0d with %0d blocks available", room, avail_hist[1]));
      end

      // allocation
      if (alloc_done) begin
        if (!req_pending) begin
          fail("allocation answer with no request");
        end else begin
          check_alloc();
        end
      end else if (req_pending && cycle - req_cycle > TIMEOUT) begin
        fail("allocation never answered");
        req_pending = 1'b0;
      end

      // ring write address
      if (aw_valid && aw_ready) begin
        if (m_wr_out) begin
          fail("second ring write outstanding");
        end
        if (aw_addr != AXI_ADDR_W'(ring_base + BURST_BYTES * m_wr_slot)) begin
          fail($sformatf(
               "ring write at %0h, expected slot %0d at %0h",
               aw_addr,
               m_wr_slot,
               ring_base + BURST_BYTES * m_wr_slot
               ));
        end
        if (m_ring_bursts + 32'(m_rd_out && !m_rd_stale) >= slots) begin
          fail("ring write into a full ring");
        end
        m_wr_out   = 1'b1;
        m_wr_stale = 1'b0;
        m_wr_fly.delete();
        s_aw_open = 1'b1;
        s_aw_addr = aw_addr;
        s_w_beat  = 0;
      end
      if (w_valid && w_ready) begin
        if (!s_aw_open) begin
          fail("ring write data before its address");
        end else begin
          check_w_beat();
          s_w_beat++;
          if (w_last) begin
            s_aw_open = 1'b0;
            s_b_due   = 1'b1;
            s_b_cycle = cycle + $urandom_range(lat_max, 1);
            s_b_err   = $urandom_range(99) < bresp_err_pct;
          end
        end
      end

      // ring write response
      if (b_valid) begin
        if (m_wr_stale) begin
          bresp_expected += 32'(b_resp != 2'b00);
        end else if (b_resp == 2'b00) begin
          m_ring_bursts++;
          foreach (m_wr_fly[i]) begin
            m_ring.push_back(m_wr_fly[i]);
          end
          m_wr_slot = (m_wr_slot + 1) % slots;
          if (m_wr_slot == 0) begin
            n_wraps++;
          end
          n_ring_wr++;
        end else begin
          bresp_expected++;
          lost_expected += RING_ENTRIES;
          lost_region += RING_ENTRIES;
          m_free_later -= RING_ENTRIES;
        end
        m_wr_fly.delete();
        m_wr_out   = 1'b0;
        m_wr_stale = 1'b0;
      end

      // ring read address
      if (ar_valid && ar_ready) begin
        if (m_rd_out) begin
          fail("second ring read outstanding");
        end
        if (m_ring_bursts == 0) begin
          fail("ring read of an empty ring");
        end else begin
          m_ring_bursts--;
          repeat (RING_ENTRIES) m_rd_fly.push_back(m_ring.pop_front());
        end
        if (ar_addr != AXI_ADDR_W'(ring_base + BURST_BYTES * m_rd_slot)) begin
          fail($sformatf("ring read at %0h, expected slot %0d", ar_addr, m_rd_slot));
        end
        m_rd_slot = (m_rd_slot + 1) % slots;
        m_rd_out = 1'b1;
        m_rd_stale = 1'b0;
        s_r_active = 1'b1;
        s_r_addr = ar_addr;
        s_r_beat = 0;
        s_r_cycle = cycle + $urandom_range(lat_max, 1);
        s_r_err_beat = ($urandom_range(99) < rresp_err_pct) ? $urandom_range(7) : -1;
      end

      // ring read data
      if (r_valid && r_last) begin
        if (m_rd_stale) begin
          rresp_expected += 32'(s_r_err_beat >= 0);
        end else if (s_r_err_beat >= 0) begin
          rresp_expected++;
          lost_expected += RING_ENTRIES;
          lost_region += RING_ENTRIES;
          m_free_later -= RING_ENTRIES;
        end else begin
          foreach (m_rd_fly[i]) begin
            m_head[m_rd_fly[i]] = 1;
          end
          n_ring_rd++;
        end
        m_rd_fly.delete();
        m_rd_out   = 1'b0;
        m_rd_stale = 1'b0;
        s_r_active = 1'b0;
      end

      // frees
      if (free_sp_valid && free_sp_ready) begin
        m_tail[free_sp_blk] = 1;
        freeing.delete(free_sp_blk);
        n_frees++;
        m_free_later++;
      end
      if (free_rf_valid && free_rf_ready) begin
        m_tail[free_rf_blk] = 1;
        freeing.delete(free_rf_blk);
        n_frees++;
        m_free_later++;
      end

      // DRAM_FREE_BLOCKS shows an answer's allocation with the answer, and a free or a
      // discarded ring burst one cycle after its handshake
      if (cycle > last_commit_cycle + 12) begin
        if (free_blocks != (DRAM_BLK_W + 1)'(m_free)) begin
          fail($sformatf("DRAM_FREE_BLOCKS %0d, expected %0d", free_blocks, m_free));
        end
        free_checks++;
      end
      m_free += m_free_later;
      m_free_later = 0;

      // sources seen empty while a request waits
      if (m_fresh == data_blocks && m_head.num() == 0 && m_ring_bursts == 0 &&
          !(m_rd_out && !m_rd_stale)) begin
        upper_empty_seen = 1'b1;
        if (m_tail.num() == 0 && !(m_wr_out && !m_wr_stale)) begin
          pool_empty_seen = 1'b1;
        end
      end
      avail_hist[1] = avail_hist[0];
      avail_hist[0] = available();

      drive();
    end
  end

  task automatic pick_free(output dram_blk_t blk);
    int unsigned pos;
    pos = $urandom_range(alloc_list.size() - 1);
    blk = DRAM_BLK_W'(alloc_list[pos]);
    alloc_list.delete(pos);
    m_alloc.delete(blk);
    freeing[blk] = 1'b1;
  endtask

  task automatic drive();
    bit want_alloc;
    bit want_free;
    int unsigned level;
    level = alloc_list.size();

    // allocation pulses
    alloc_req <= 1'b0;
    if (!req_pending && traffic_on) begin
      if (fill_mode) begin
        want_alloc = high_level > level;
      end else begin
        want_alloc = level < low_level || (level < high_level && $urandom_range(99) < alloc_pct);
      end
      if (want_alloc && $urandom_range(99) < alloc_pct + 10) begin
        alloc_req <= 1'b1;
        req_pending = 1'b1;
        req_cycle = cycle;
        upper_empty_seen = 1'b0;
        pool_empty_seen = 1'b0;
      end
    end

    // frees from both ports
    if (fill_mode) begin
      want_free = level > low_level || (level != 0 && $urandom_range(99) < mix_pct);
    end else begin
      want_free = level > high_level || (level > low_level && $urandom_range(99) < free_pct);
    end
    if (free_sp_valid && free_sp_ready) begin
      free_sp_valid <= 1'b0;
    end
    if (free_rf_valid && free_rf_ready) begin
      free_rf_valid <= 1'b0;
    end
    if (traffic_on && want_free && alloc_list.size() != 0) begin
      if ((!free_sp_valid || free_sp_ready) && $urandom_range(1)) begin
        dram_blk_t blk;
        pick_free(blk);
        free_sp_valid <= 1'b1;
        free_sp_blk   <= blk;
      end else if ((!free_rf_valid || free_rf_ready) && alloc_list.size() != 0) begin
        dram_blk_t blk;
        pick_free(blk);
        free_rf_valid <= 1'b1;
        free_rf_blk   <= blk;
      end
    end

    // slave handshakes
    aw_ready <= $urandom_range(99) < ready_pct;
    ar_ready <= $urandom_range(99) < ready_pct;
    w_ready  <= $urandom_range(99) < ready_pct;
    b_valid  <= 1'b0;
    if (s_b_due && cycle >= s_b_cycle) begin
      s_b_due = 1'b0;
      b_valid <= 1'b1;
      b_resp  <= s_b_err ? 2'b10 : 2'b00;
    end
    r_valid <= 1'b0;
    if (s_r_active && cycle >= s_r_cycle && s_r_beat < DRAM_BURST_BEATS) begin
      r_valid <= 1'b1;
      r_data  <= image_beat(s_r_addr + 64 * s_r_beat);
      r_resp  <= (s_r_err_beat == int'(s_r_beat)) ? 2'b10 : 2'b00;
      r_last  <= s_r_beat == DRAM_BURST_BEATS - 1;
      s_r_beat++;
      s_r_cycle = cycle + (($urandom_range(3) == 0) ? $urandom_range(3, 1) : 1);
    end
  endtask

  // free everything held, then allocate until the pool answers empty
  task automatic drain();
    int unsigned got;
    int unsigned wait_cycles;
    traffic_on = 1'b0;
    fill_mode = 1'b1;
    mix_pct = 0;
    low_level = 0;
    high_level = 0;
    while (req_pending) @(posedge clk);
    traffic_on = 1'b1;
    while (alloc_list.size() != 0 || freeing.num() != 0) @(posedge clk);
    traffic_on  = 1'b0;
    wait_cycles = 0;
    while ((m_wr_out || m_rd_out) && wait_cycles < TIMEOUT) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    if (free_blocks != (DRAM_BLK_W + 1)'(data_blocks - lost_region) || m_free != int'(available())) begin
      fail($sformatf(
           "quiet pool: DRAM_FREE_BLOCKS %0d, model %0d, %0d available, %0d data blocks, %0d lost",
           free_blocks,
           m_free,
           available(),
           data_blocks,
           lost_region
           ));
    end
    got = 0;
    forever begin
      @(negedge clk);
      alloc_req = 1'b1;
      req_pending = 1'b1;
      req_cycle = cycle;
      upper_empty_seen = 1'b0;
      pool_empty_seen = 1'b0;
      @(negedge clk);
      alloc_req = 1'b0;
      while (req_pending) @(posedge clk);
      if (!last_ok) begin
        break;
      end
      got = alloc_list.size();
      if (got > data_blocks) begin
        fail("drain handed out more blocks than the region holds");
        break;
      end
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    if (free_blocks != 0) begin
      fail($sformatf("DRAM_FREE_BLOCKS %0d after the pool answered empty", free_blocks));
    end
    if (got != data_blocks - lost_region) begin
      fail($sformatf(
           "drain found %0d blocks, expected %0d (%0d lost)",
           got,
           data_blocks - lost_region,
           lost_region
           ));
    end
  endtask

  task automatic run_traffic(int unsigned count);
    traffic_on = 1'b1;
    repeat (count) @(posedge clk);
    traffic_on = 1'b0;
  endtask

  // fill until the pool answers empty, then free a random share
  task automatic run_fill(int unsigned count);
    int unsigned start;
    int unsigned empties;
    int unsigned level;
    start = cycle;
    traffic_on = 1'b1;
    while (cycle - start < count) begin
      empties = n_empty;
      low_level = data_blocks + 1;
      high_level = data_blocks + 1;
      while (n_empty == empties && cycle - start < count) @(posedge clk);
      level = alloc_list.size();
      high_level = 0;
      if ($urandom_range(2) == 0) begin
        low_level = (level > 100) ? level - $urandom_range(100, 1) : 0;
      end else begin
        low_level = $urandom_range(level);
      end
      while ((alloc_list.size() > low_level || freeing.num() != 0) && cycle - start < count) begin
        @(posedge clk);
      end
      repeat ($urandom_range(300)) @(posedge clk);
    end
    traffic_on = 1'b0;
  endtask

  task automatic quiesce();
    int unsigned waited;
    waited = 0;
    while ((req_pending || freeing.num() != 0 || m_wr_out || m_rd_out) && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic commit_region(longint unsigned new_base, int unsigned new_blocks);
    bit change;
    change = new_base != base || new_blocks != blocks;
    @(negedge clk);
    set_region(new_base, new_blocks);
    commit = 1'b1;
    last_commit_cycle = cycle;
    if (change) begin
      model_restart();
    end
    @(negedge clk);
    commit = 1'b0;
  endtask

  // reset under traffic: the DRAM side is reset with the block, so its bursts vanish
  task automatic reset_mid();
    int unsigned waited;
    waited = 0;
    while ((lost_seen != lost_expected || bresp_seen != bresp_expected ||
            rresp_seen != rresp_expected) && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    traffic_on = 1'b0;
    alloc_req = 1'b0;
    free_sp_valid = 1'b0;
    free_rf_valid = 1'b0;
    b_valid = 1'b0;
    r_valid = 1'b0;
    req_pending = 1'b0;
    freeing.delete();
    m_wr_out   = 1'b0;
    m_rd_out   = 1'b0;
    m_wr_stale = 1'b0;
    m_rd_stale = 1'b0;
    model_restart();
    s_aw_open = 1'b0;
    s_b_due = 1'b0;
    s_r_active = 1'b0;
    repeat ($urandom_range(4, 1)) @(negedge clk);
    rst_n = 1'b1;
    last_commit_cycle = cycle;
    repeat ($urandom_range(20, 2)) @(negedge clk);
    init_done = 1'b1;
  endtask

  task automatic run_restart();
    run_traffic(traffic_cycles);
    while (req_pending || freeing.num() != 0) @(posedge clk);

    // commit right behind a ring burst, so old bursts finish after the restart
    while (!(m_wr_out || m_rd_out) && cycle < 200000) begin
      traffic_on = 1'b1;
      @(posedge clk);
      traffic_on = 1'b0;
      while (req_pending || freeing.num() != 0) @(posedge clk);
    end
    commit_region(64'h7F_0000_0000, 1800);
    run_traffic(traffic_cycles);
    quiesce();

    // a commit with the same region keeps the pool
    commit_region(base, blocks);
    run_traffic(traffic_cycles / 2);
    quiesce();

    // an empty region hands out nothing
    commit_region(base, 0);
    repeat (10) @(posedge clk);
    @(negedge clk);
    alloc_req = 1'b1;
    req_pending = 1'b1;
    req_cycle = cycle;
    pool_empty_seen = 1'b0;
    upper_empty_seen = 1'b0;
    @(negedge clk);
    alloc_req = 1'b0;
    while (req_pending) @(posedge clk);
    if (n_empty == 0) begin
      fail("allocation from an empty region succeeded");
    end
    commit_region(64'h1_0000_0000, 700);
    run_traffic(traffic_cycles);
  endtask

  task automatic alloc_one();
    @(negedge clk);
    alloc_req = 1'b1;
    req_pending = 1'b1;
    req_cycle = cycle;
    upper_empty_seen = 1'b0;
    pool_empty_seen = 1'b0;
    @(negedge clk);
    alloc_req = 1'b0;
    while (req_pending) @(posedge clk);
  endtask

  task automatic free_one();
    dram_blk_t blk;
    @(negedge clk);
    pick_free(blk);
    free_rf_valid = 1'b1;
    free_rf_blk   = blk;
    while (freeing.num() != 0) @(posedge clk);
  endtask

  // once nothing is in flight, room must say exactly whether BLK_AHEAD blocks are free
  task automatic check_room_settled();
    int unsigned waited;
    waited = 0;
    while ((req_pending || freeing.num() != 0 || m_wr_out || m_rd_out) && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    if (room != (available() >= BLK_AHEAD)) begin
      fail($sformatf("room %0d with %0d blocks available, nothing in flight", room, available()));
    end
    room_checks++;
  endtask

  // counts of a few blocks in the never-used counter, the head cache and the staging row
  task automatic run_room_small();
    for (int i = 0; i < 136; i++) begin
      alloc_one();
    end
    for (int i = 0; i < 4; i++) begin
      alloc_one();
      check_room_settled();
    end

    // eight tail rows go to the ring and come back into the head cache
    for (int i = 0; i < 128; i++) begin
      free_one();
    end
    check_room_settled();
    while (available() > 6) begin
      alloc_one();
    end
    while (available() > 2) begin
      alloc_one();
      check_room_settled();
    end

    // frees into the staging row while the head cache still holds two
    for (int i = 0; i < 3; i++) begin
      free_one();
      check_room_settled();
    end
    while (available() > 0) begin
      alloc_one();
      check_room_settled();
    end

    // the staging row alone
    for (int i = 0; i < 40; i++) begin
      bit low;
      low = available() < 7 && $urandom_range(1) == 1;
      if (alloc_list.size() != 0 && (available() == 0 || low)) begin
        free_one();
      end else begin
        alloc_one();
      end
      check_room_settled();
    end
    if (n_head == 0 || room_checks < 50) begin
      fail($sformatf("%0d allocations from the head cache, %0d room checks", n_head, room_checks));
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "basic";
    end
    configure();
    cycle = 0;
    last_commit_cycle = 0;
    errors = 0;
    traffic_on = 1'b0;
    req_pending = 1'b0;
    m_wr_out = 1'b0;
    m_rd_out = 1'b0;
    m_wr_stale = 1'b0;
    m_rd_stale = 1'b0;
    s_aw_open = 1'b0;
    s_b_due = 1'b0;
    s_r_active = 1'b0;
    avail_hist = '{default: 0};
    room_checks = 0;
    free_checks = 0;
    model_restart();
    reset_dut();

    case (test_name)
      "ring_wrap", "empty_pool": run_fill(traffic_cycles);
      "restart": run_restart();
      "room_small": run_room_small();
      "reset_mid": begin
        repeat (4) begin
          run_traffic(traffic_cycles);
          traffic_on = 1'b1;
          reset_mid();
        end
        run_traffic(traffic_cycles);
      end
      default: run_traffic(traffic_cycles);
    endcase
    quiesce();
    drain();
    quiesce();

    if (lost_seen != lost_expected) begin
      fail($sformatf("DRAM_LOST_BLOCKS %0d, expected %0d", lost_seen, lost_expected));
    end
    if (bresp_seen != bresp_expected) begin
      fail($sformatf("BRESP_ERR %0d, expected %0d", bresp_seen, bresp_expected));
    end
    if (rresp_seen != rresp_expected) begin
      fail($sformatf("RRESP_ERR %0d, expected %0d", rresp_seen, rresp_expected));
    end
    if (n_alloc == 0 || n_frees == 0 || free_checks == 0) begin
      fail("no traffic");
    end
    if (test_name == "ring_wrap" && (n_wraps == 0 || n_tail == 0 || n_head == 0)) begin
      fail($sformatf("ring wrapped %0d times, %0d from head, %0d from tail", n_wraps, n_head, n_tail
           ));
    end
    if (test_name == "empty_pool" && (n_empty < 2 || n_tail == 0)) begin
      fail($sformatf("%0d empty answers, %0d from tail", n_empty, n_tail));
    end
    if (test_name == "errors" && (bresp_expected == 0 || rresp_expected == 0)) begin
      fail("no ring error injected");
    end
    $display("tb_dram_blk %s: %0d allocations (%0d new, %0d head, %0d tail, %0d empty), %0d frees",
             test_name, n_alloc, n_fresh, n_head, n_tail, n_empty, n_frees);
    $display("tb_dram_blk %s: %0d ring writes, %0d ring reads, %0d wraps, %0d lost", test_name,
             n_ring_wr, n_ring_rd, n_wraps, lost_expected);
    if (errors == 0) begin
      $display("PASS tb_dram_blk %s", test_name);
    end else begin
      $display("FAIL tb_dram_blk %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
