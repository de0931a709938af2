module tb_regs;
  import sht_pkg::*;

  // the model steps its own variables in order within one clock edge
  /* verilator lint_off BLKSEQ */
  // read data is checked inside the bus driver, so callers often drop it
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned NUM_UNITS = 3;
  localparam int unsigned CLEAR_CYCLES = 1024;
  // COMMIT_BUSY reads high for this many cycles after the commit edge
  localparam int unsigned REFRESH_CYCLES = 1025;
  // access cycles of a RAM window once INIT_DONE is set and COMMIT_BUSY is clear
  localparam int unsigned TABLE_ACCESS_CYCLES = 16;

  // register kinds of the map
  typedef enum int {
    RK_CONST,
    RK_STATUS,
    RK_COMMIT,
    RK_W1C,
    RK_RW,
    RK_COR,
    RK_WMARK,
    RK_FREE_CELLS,
    RK_DESC_USED,
    RK_DRAM_FREE_BLOCKS,
    RK_POOL_USED,
    RK_REFILL_USED,
    RK_USAGE,
    RK_SHADOW
  } reg_kind_e;

  typedef enum int {
    WK_FLOP,
    WK_QCFG,
    WK_QSTAT,
    WK_MCAST,
    WK_STATS,
    WK_UNMAPPED
  } window_kind_e;

  typedef struct {
    reg_kind_e kind;
    bit [31:0] mask;
    bit [31:0] reset;
    int index;
  } reg_info_t;

  typedef struct {
    bit [31:0] rdata;
    bit err;
    bit check_rdata;
    bit is_table;
    window_kind_e window;
    bit [19:0] addr;
    int waits;
  } expect_t;

  // wait states of a flop-register read
  localparam int FLOP_READ_WAITS = 2;

  // dut ports
  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  glb_cfg_t glb_cfg;
  iclass_cfg_t iclass_cfg[NUM_ICLASS];
  eclass_cfg_t eclass_cfg[NUM_ECLASS];
  port_cfg_t port_cfg[NUM_PORTS];
  wred_cfg_t wred_cfg[NUM_WRED_PROFILES];
  cell_cnt_t refill_pool_size;
  logic commit;
  logic qcfg_rd_valid;
  qid_t qcfg_rd_qid;
  qcfg_t qcfg;
  qid_t qcfg_rd_qid_all[NUM_QCFG_RD];
  qcfg_t qcfg_all[NUM_QCFG_RD];

  // every read port reads the same entry and must return the same word
  for (genvar r = 0; r < NUM_QCFG_RD; r++) begin : g_qcfg_port
    assign qcfg_rd_qid_all[r] = qcfg_rd_qid;
  end
  assign qcfg = qcfg_all[0];
  logic mcast_rd_valid;
  logic [GROUP_W-1:0] mcast_rd_group;
  logic [MAX_COPIES-1:0] mcast_copy_valid;
  qid_t mcast_copy_qid[MAX_COPIES];
  logic [NUM_UNITS-1:0] init_done_units;
  logic init_done;
  cell_cnt_t pool_used[NUM_POOLS];
  cell_cnt_t refill_used;
  logic [15:0] iclass_shared[NUM_ICLASS];
  logic [15:0] iclass_hdrm[NUM_ICLASS];
  logic [CELL_CNT_W-1:0] desc_used;
  cell_cnt_t free_cells;
  logic [DRAM_BLK_W:0] dram_free_blocks;
  logic cbw_valid;
  logic cbw_ready;
  logic len_err;
  logic qid_err;
  logic mcast_discard;
  logic lossless_drop;
  logic [1:0] bresp_err;
  logic [1:0] rresp_err;
  logic dram_pool_empty;
  logic dram_lost;
  logic dram_lost_set;
  logic [8:0] dram_lost_blocks;
  logic watermark;
  logic counter_wrap;
  logic cnt_rd_valid;
  qid_t cnt_rd_qid;
  logic cnt_rd_ready;
  logic cnt_rd_resp_valid;
  cell_cnt_t cnt_rd_onchip;
  cell_cnt_t cnt_rd_min;
  cell_cnt_t cnt_rd_dram;
  logic qstat_rd_valid;
  qid_t qstat_rd_qid;
  logic qstat_resp_valid;
  logic [CELL_CNT_W-1:0] qstat_pkts;
  mig_state_e qstat_state;
  cell_cnt_t dram_cells_class[NUM_ICLASS];
  logic stats_rd_valid;
  logic stats_rd_ready;
  qid_t stats_rd_qid;
  logic [2:0] stats_rd_word;
  cell_cnt_t stats_rd_restart;
  logic stats_resp_valid;
  logic [31:0] stats_rd_data;

  sht_regs #(
      .NUM_INIT_UNITS(NUM_UNITS)
  ) dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_apb_psel           (psel),
      .i_apb_penable        (penable),
      .i_apb_pwrite         (pwrite),
      .i_apb_paddr          (paddr),
      .i_apb_pwdata         (pwdata),
      .i_apb_pstrb          (pstrb),
      .i_apb_pprot          (pprot),
      .o_apb_prdata         (prdata),
      .o_apb_pready         (pready),
      .o_apb_pslverr        (pslverr),
      .o_irq                (irq),
      .o_glb_cfg            (glb_cfg),
      .o_iclass_cfg         (iclass_cfg),
      .o_eclass_cfg         (eclass_cfg),
      .o_port_cfg           (port_cfg),
      .o_wred_cfg           (wred_cfg),
      .o_refill_pool_size   (refill_pool_size),
      .o_commit             (commit),
      .i_qcfg_rd_valid      ({NUM_QCFG_RD{qcfg_rd_valid}}),
      .i_qcfg_rd_qid        (qcfg_rd_qid_all),
      .o_qcfg               (qcfg_all),
      .i_mcast_rd_valid     (mcast_rd_valid),
      .i_mcast_rd_group     (mcast_rd_group),
      .o_mcast_copy_valid   (mcast_copy_valid),
      .o_mcast_copy_qid     (mcast_copy_qid),
      .i_init_done_units    (init_done_units),
      .o_init_done          (init_done),
      .i_pool_used          (pool_used),
      .i_refill_used        (refill_used),
      .i_iclass_shared      (iclass_shared),
      .i_iclass_hdrm        (iclass_hdrm),
      .i_desc_used          (desc_used),
      .i_free_cells         (free_cells),
      .i_cbw_valid          (cbw_valid),
      .i_cbw_ready          (cbw_ready),
      .i_dram_free_blocks   (dram_free_blocks),
      .i_len_err            (len_err),
      .i_qid_err            (qid_err),
      .i_mcast_discard      (mcast_discard),
      .i_lossless_drop      (lossless_drop),
      .i_bresp_err          (bresp_err),
      .i_rresp_err          (rresp_err),
      .i_dram_pool_empty    (dram_pool_empty),
      .i_dram_lost          (dram_lost),
      .i_dram_lost_set      (dram_lost_set),
      .i_dram_lost_blocks   (dram_lost_blocks),
      .i_watermark          (watermark),
      .i_counter_wrap       (counter_wrap),
      .o_cnt_rd_valid       (cnt_rd_valid),
      .o_cnt_rd_qid         (cnt_rd_qid),
      .i_cnt_rd_ready       (cnt_rd_ready),
      .i_cnt_rd_resp_valid  (cnt_rd_resp_valid),
      .i_cnt_rd_onchip      (cnt_rd_onchip),
      .i_cnt_rd_min         (cnt_rd_min),
      .i_cnt_rd_dram        (cnt_rd_dram),
      .o_qstat_rd_valid     (qstat_rd_valid),
      .o_qstat_rd_qid       (qstat_rd_qid),
      .i_qstat_rd_valid     (qstat_resp_valid),
      .i_qstat_rd_pkts      (qstat_pkts),
      .i_qstat_rd_state     (qstat_state),
      .i_dram_cells_class   (dram_cells_class),
      .o_stats_rd_valid     (stats_rd_valid),
      .i_stats_rd_ready     (stats_rd_ready),
      .o_stats_rd_qid       (stats_rd_qid),
      .o_stats_rd_word      (stats_rd_word),
      .o_stats_rd_restart   (stats_rd_restart),
      .i_stats_rd_resp_valid(stats_resp_valid),
      .i_stats_rd_data      (stats_rd_data)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // test state
  string test_name;
  int seed;
  int errors;
  int checks;
  longint cycle;
  bit events_on;
  bit status_walk_on;
  bit read_port_on;
  int read_port_span;
  int responder_salt;
  bit quick_answers;

  // map, built once
  reg_info_t regmap[bit [19:0]];
  bit [19:0] reg_addrs[$];

  // model state, written only by the model process
  bit [31:0] m_shadow[bit [19:0]];
  bit [31:0] m_active[bit [19:0]];
  bit [31:0] m_qcfg_shadow[NUM_QUEUES][4];
  bit [31:0] m_qcfg_active[NUM_QUEUES][4];
  bit [31:0] m_mcast_shadow[NUM_MCAST_GROUPS][MAX_COPIES];
  bit [31:0] m_mcast_active[NUM_MCAST_GROUPS][MAX_COPIES];
  bit [10:0] m_irq_status;
  bit [10:0] m_irq_enable;
  // counters 0 to 6 are the error counters, 7 is BUF_STALL_CNT
  bit [31:0] m_err_count[8];
  bit m_stall_seen;
  bit [16:0] m_wmark[NUM_POOLS];
  bit m_commit_done;
  bit m_dram_lost;
  int m_busy_left;
  bit m_commit_pulse;
  bit m_commit_stage;
  longint m_reset_cycles;
  longint m_commits;
  int m_first_cycle_accesses;
  bit m_qcfg_check;
  qcfg_t m_qcfg_expect;
  bit m_mcast_check;
  bit [31:0] m_mcast_expect[MAX_COPIES];
  expect_t exp_q[$];
  bit m_flop_read;
  bit [19:0] m_flop_read_addr;
  expect_t m_transfer;
  bit m_in_transfer;
  int m_ready_cycles;
  bit m_held;
  int m_held_count[window_kind_e];

  glb_cfg_t x_glb;
  iclass_cfg_t x_iclass[NUM_ICLASS];
  eclass_cfg_t x_eclass[NUM_ECLASS];
  port_cfg_t x_port[NUM_PORTS];
  wred_cfg_t x_wred[NUM_WRED_PROFILES];
  cell_cnt_t x_refill;

  function automatic void fail(string what);
    errors++;
    $display("FAIL %s seed %0d cycle %0d: %s", test_name, seed, cycle, what);
    $error("tb_regs: check failed");
  endfunction

  function automatic void check32(string what, bit [31:0] expected, bit [31:0] seen);
    checks++;
    if (expected !== seen) begin
      fail($sformatf("%s expected 0x%08h seen 0x%08h", what, expected, seen));
    end
  endfunction

  // register map from the specification
  function automatic void add_reg(bit [19:0] addr, reg_kind_e kind, bit [31:0] mask,
                                  bit [31:0] reset, int index = 0);
    reg_info_t info;
    info.kind = kind;
    info.mask = mask;
    info.reset = reset;
    info.index = index;
    regmap[addr] = info;
    reg_addrs.push_back(addr);
  endfunction

  function automatic void build_map();
    add_reg(20'h000, RK_CONST, 32'hFFFF_FFFF, 32'h5348_5401);
    add_reg(20'h004, RK_STATUS, 32'h0000_000F, 32'h0000_0002);
    add_reg(20'h008, RK_COMMIT, 32'h0000_0000, 32'h0);
    add_reg(20'h00C, RK_W1C, 32'h0000_07FF, 32'h0);
    add_reg(20'h010, RK_RW, 32'h0000_07FF, 32'h0);
    add_reg(20'h014, RK_SHADOW, 32'h0000_0007, 32'h0);
    add_reg(20'h018, RK_SHADOW, 32'h0001_FFFF, 32'd1024);
    add_reg(20'h01C, RK_SHADOW, 32'h0000_FFFF, 32'h0);
    add_reg(20'h020, RK_SHADOW, 32'hFFFF_F800, 32'h0);
    add_reg(20'h024, RK_SHADOW, 32'h0000_00FF, 32'h0);
    add_reg(20'h028, RK_SHADOW, 32'h001F_FFFF, 32'h0);
    for (int c = 0; c < 7; c++) add_reg(20'h040 + 20'(4 * c), RK_COR, 32'hFFFF_FFFF, 0, c);
    add_reg(20'h068, RK_COR, 32'hFFFF_FFFF, 0, 7);
    add_reg(20'h05C, RK_FREE_CELLS, 32'h0001_FFFF, 0);
    add_reg(20'h060, RK_DESC_USED, 32'h0001_FFFF, 0);
    add_reg(20'h064, RK_DRAM_FREE_BLOCKS, 32'h001F_FFFF, 0);
    for (int p = 0; p < NUM_POOLS; p++) begin
      add_reg(20'h080 + 20'(4 * p), RK_SHADOW, 32'h0001_FFFF, 32'h3000);
      add_reg(20'h090 + 20'(4 * p), RK_POOL_USED, 32'h0001_FFFF, 0, p);
      add_reg(20'h0A0 + 20'(4 * p), RK_WMARK, 32'h0001_FFFF, 0, p);
    end
    add_reg(20'h0B0, RK_SHADOW, 32'h0001_FFFF, 32'd4096);
    add_reg(20'h0B4, RK_REFILL_USED, 32'h0001_FFFF, 0);
    for (int x = 0; x < NUM_PORTS; x++) begin
      add_reg(20'h100 + 20'(4 * x), RK_SHADOW, 32'h0000_00FF, 0);
      add_reg(20'h120 + 20'(4 * x), RK_SHADOW, 32'hFFFF_0003, 32'h0800_0000);
      add_reg(20'h140 + 20'(4 * x), RK_SHADOW, 32'h0000_FFFF, 32'd128);
      add_reg(20'h160 + 20'(4 * x), RK_SHADOW, 32'h00FF_FFFF, 0);
      add_reg(20'h180 + 20'(4 * x), RK_SHADOW, 32'h00FF_FFFF, 0);
      add_reg(20'h1A0 + 20'(4 * x), RK_SHADOW, 32'h00FF_FFFF, 0);
      add_reg(20'h1C0 + 20'(4 * x), RK_SHADOW, 32'h00FF_FFFF, 0);
    end
    for (int k = 0; k < NUM_ICLASS; k++) begin
      add_reg(20'h200 + 20'(16 * k), RK_SHADOW, 32'h0000_FFFF, 32'hFFFF);
      add_reg(20'h204 + 20'(16 * k), RK_SHADOW, 32'h0000_FFFF, 32'hFFFF);
      add_reg(20'h208 + 20'(16 * k), RK_SHADOW, 32'h0000_FFFF, 0);
      add_reg(20'h20C + 20'(16 * k), RK_USAGE, 32'hFFFF_FFFF, 0, k);
    end
    for (int e = 0; e < NUM_ECLASS; e++) begin
      add_reg(20'h600 + 20'(32 * e), RK_SHADOW, 32'h07FF_03FF, 0);
      add_reg(20'h604 + 20'(32 * e), RK_SHADOW, 32'hFFFF_0003, 32'h0800_0000);
      for (int w = 2; w < 6; w++)
      add_reg(20'h600 + 20'(32 * e + 4 * w), RK_SHADOW, 32'h00FF_FFFF, 0);
    end
    for (int w = 0; w < NUM_WRED_PROFILES; w++) begin
      for (int r = 0; r < 3; r++)
      add_reg(20'hC00 + 20'(16 * w + 4 * r), RK_SHADOW, 32'h0000_FFFF, 0);
    end
  endfunction

  function automatic window_kind_e window_of(bit [19:0] addr);
    bit [19:0] a;
    a = addr & ~20'h3;
    if (a < 20'h1000) return regmap.exists(a) ? WK_FLOP : WK_UNMAPPED;
    if (a >= 20'h10000 && a < 20'h14000) return WK_QCFG;
    if (a >= 20'h20000 && a < 20'h24000) return WK_QSTAT;
    if (a >= 20'h30000 && a < 20'h32000) return (a[4:2] == 3'd7) ? WK_UNMAPPED : WK_MCAST;
    if (a >= 20'h40000 && a < 20'h48000) return (a[4:2] == 3'd7) ? WK_UNMAPPED : WK_STATS;
    return WK_UNMAPPED;
  endfunction

  function automatic bit [31:0] strobe_mask(bit [3:0] strb);
    bit [31:0] mask;
    for (int b = 0; b < 4; b++) mask[b*8+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function automatic bit [31:0] qcfg_word_mask(int word);
    case (word)
      0: return 32'hFFFF_FFFF;
      1: return 32'hFFFF_01FF;
      2: return 32'hFFFF_FFFF;
      default: return 32'h00FF_FFFF;
    endcase
  endfunction

  localparam bit [31:0] MCAST_MASK = 32'h8000_03FF;

  // expected active outputs from the register images
  function automatic void refresh_expected();
    x_glb = '0;
    x_glb.dyn_thresh = m_active[20'h014][0];
    x_glb.ecn_mode = m_active[20'h014][1];
    x_glb.spill_en = m_active[20'h014][2];
    x_glb.desc_reserve = m_active[20'h018][16:0];
    x_glb.prio_pool = m_active[20'h01C][15:0];
    x_glb.dram_base = {m_active[20'h024][7:0], m_active[20'h020][31:11], 11'd0};
    x_glb.dram_blocks = m_active[20'h028][20:0];
    for (int p = 0; p < NUM_POOLS; p++) x_glb.pool_size[p] = m_active[20'h080+20'(4*p)][16:0];
    for (int x = 0; x < NUM_PORTS; x++) x_glb.lossless[x] = m_active[20'h100+20'(4*x)][7:0];
    x_refill = m_active[20'h0B0][16:0];
    for (int x = 0; x < NUM_PORTS; x++) begin
      x_port[x].strict = m_active[20'h120+20'(4*x)][0];
      x_port[x].shaper_en = m_active[20'h120+20'(4*x)][1];
      x_port[x].quantum = m_active[20'h120+20'(4*x)][31:16];
      x_port[x].credit_init = m_active[20'h140+20'(4*x)][15:0];
      x_port[x].cir = m_active[20'h160+20'(4*x)][23:0];
      x_port[x].pir = m_active[20'h180+20'(4*x)][23:0];
      x_port[x].cbs = m_active[20'h1A0+20'(4*x)][23:0];
      x_port[x].pbs = m_active[20'h1C0+20'(4*x)][23:0];
    end
    for (int k = 0; k < NUM_ICLASS; k++) begin
      x_iclass[k].xoff = m_active[20'h200+20'(16*k)][15:0];
      x_iclass[k].xon = m_active[20'h204+20'(16*k)][15:0];
      x_iclass[k].headroom = m_active[20'h208+20'(16*k)][15:0];
    end
    for (int e = 0; e < NUM_ECLASS; e++) begin
      bit [19:0] b;
      b = 20'h600 + 20'(32 * e);
      x_eclass[e].qbase = m_active[b][9:0];
      x_eclass[e].qcount = m_active[b][26:16];
      x_eclass[e].strict = m_active[b+4][0];
      x_eclass[e].shaper_en = m_active[b+4][1];
      x_eclass[e].quantum = m_active[b+4][31:16];
      x_eclass[e].cir = m_active[b+8][23:0];
      x_eclass[e].pir = m_active[b+12][23:0];
      x_eclass[e].cbs = m_active[b+16][23:0];
      x_eclass[e].pbs = m_active[b+20][23:0];
    end
    for (int w = 0; w < NUM_WRED_PROFILES; w++) begin
      x_wred[w].min_th = m_active[20'hC00+20'(16*w)][15:0];
      x_wred[w].max_th = m_active[20'hC04+20'(16*w)][15:0];
      x_wred[w].slope  = m_active[20'hC08+20'(16*w)][15:0];
    end
  endfunction

  function automatic qcfg_t qcfg_expected(int q);
    qcfg_t v;
    v.min_cells = m_qcfg_active[q][0][15:0];
    v.limit_cells = m_qcfg_active[q][0][31:16];
    v.alpha = m_qcfg_active[q][1][3:0];
    v.wred_profile = m_qcfg_active[q][1][5:4];
    v.wred_en = m_qcfg_active[q][1][6];
    v.spill_en = m_qcfg_active[q][1][7];
    v.strict = m_qcfg_active[q][1][8];
    v.quantum = m_qcfg_active[q][1][31:16];
    v.spill_th = m_qcfg_active[q][2][15:0];
    v.spill_exit = m_qcfg_active[q][2][31:16];
    v.refill_target = m_qcfg_active[q][3][15:0];
    v.dram_weight = m_qcfg_active[q][3][23:16];
    return v;
  endfunction

  // answers of the counter and queue-state responders
  function automatic bit [16:0] onchip_of(int q);
    return 17'((q * 131 + responder_salt) ^ 'h5A5);
  endfunction

  function automatic bit [16:0] min_of(int q);
    return 17'((q * 37 + responder_salt * 3) ^ 'h0F0);
  endfunction

  // dram counts of a queue, with some at the saturation value
  function automatic bit [16:0] dram_of(int q);
    if ((q + responder_salt) % 11 == 0) return 17'h1FFFF;
    return 17'((q * 977 + responder_salt * 5) ^ 'h1234);
  endfunction

  function automatic bit [1:0] state_of(int q);
    return 2'((q ^ responder_salt) % 3);
  endfunction

  function automatic bit [31:0] stats_of(int q, int word);
    return {5'(word), 10'(q), 17'(q * 613 + word * 71 + responder_salt)};
  endfunction

  function automatic bit model_busy();
    return m_busy_left > 0;
  endfunction

  function automatic bit model_cleared();
    return m_reset_cycles >= longint'(CLEAR_CYCLES);
  endfunction

  function automatic bit model_init_done();
    return model_cleared() && (&init_done_units);
  endfunction

  function automatic bit [31:0] model_status();
    return {28'd0, model_busy(), m_dram_lost, m_commit_done, model_init_done()};
  endfunction

  function automatic void model_reset();
    foreach (reg_addrs[i]) begin
      if (regmap[reg_addrs[i]].kind == RK_SHADOW) begin
        m_shadow[reg_addrs[i]] = regmap[reg_addrs[i]].reset;
        m_active[reg_addrs[i]] = regmap[reg_addrs[i]].reset;
      end
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int w = 0; w < 4; w++) begin
        m_qcfg_shadow[q][w] = 0;
        m_qcfg_active[q][w] = 0;
      end
    end
    for (int g = 0; g < NUM_MCAST_GROUPS; g++) begin
      for (int c = 0; c < MAX_COPIES; c++) begin
        m_mcast_shadow[g][c] = 0;
        m_mcast_active[g][c] = 0;
      end
    end
    m_irq_status = 0;
    m_irq_enable = 0;
    for (int c = 0; c < 8; c++) m_err_count[c] = 0;
    m_stall_seen = 0;
    for (int p = 0; p < NUM_POOLS; p++) m_wmark[p] = 0;
    m_commit_done = 1;
    m_dram_lost = 0;
    m_busy_left = 0;
    m_commit_pulse = 0;
    m_commit_stage = 0;
    m_reset_cycles = 0;
    m_qcfg_check = 0;
    m_mcast_check = 0;
    exp_q.delete();
    m_flop_read = 0;
    m_in_transfer = 0;
    m_ready_cycles = 0;
    m_held = 0;
    refresh_expected();
  endfunction

  // one clock edge of the model, in the order the specification gives
  bit [7:0] cor_read;
  bit [3:0] wmark_read;
  bit [10:0] irq_clear;
  bit commit_now;

  function automatic void model_access();
    expect_t x;
    bit [19:0] a;
    bit [31:0] mask;
    int q;
    int w;
    a = paddr & ~20'h3;
    mask = strobe_mask(pstrb);
    x.addr = paddr;
    x.window = window_of(paddr);
    x.rdata = 0;
    x.err = 0;
    x.check_rdata = !pwrite;
    x.is_table = 0;
    x.waits = 0;
    case (x.window)
      WK_FLOP: begin
        reg_info_t info;
        info = regmap[a];
        case (info.kind)
          RK_COMMIT: begin
            if (pwrite && pstrb[0] && pwdata[0]) begin
              if (model_busy() || m_commit_stage || !model_init_done()) x.err = 1;
              else commit_now = 1;
            end
          end
          RK_W1C: if (pwrite) irq_clear = 11'(pwdata & mask);
          RK_RW: begin
            if (pwrite)
              m_irq_enable = 11'(((pwdata & mask) | (32'(m_irq_enable) & ~mask)) & info.mask);
          end
          RK_SHADOW: begin
            if (pwrite) m_shadow[a] = ((pwdata & mask) | (m_shadow[a] & ~mask)) & info.mask;
          end
          default: begin
          end
        endcase
        if (pwrite && !(info.kind inside {RK_COMMIT, RK_W1C, RK_RW, RK_SHADOW})) x.err = 1;
        // a read takes its value one cycle later
        if (!pwrite) begin
          m_flop_read = 1;
          m_flop_read_addr = a;
          x.waits = FLOP_READ_WAITS;
        end
      end
      WK_QCFG: begin
        q = int'(a[13:4]);
        w = int'(a[3:2]);
        x.is_table = 1;
        x.rdata = m_qcfg_shadow[q][w];
        if (pwrite) begin
          m_qcfg_shadow[q][w] = ((pwdata & mask) | (m_qcfg_shadow[q][w] & ~mask)) &
              qcfg_word_mask(w);
        end
      end
      WK_MCAST: begin
        q = int'(a[12:5]);
        w = int'(a[4:2]);
        x.is_table = 1;
        x.rdata = m_mcast_shadow[q][w];
        if (pwrite) begin
          m_mcast_shadow[q][w] = ((pwdata & mask) | (m_mcast_shadow[q][w] & ~mask)) & MCAST_MASK;
        end
      end
      WK_QSTAT: begin
        q = int'(a[13:4]);
        w = int'(a[3:2]);
        if (pwrite) x.err = 1;
        else begin
          x.is_table = 1;
          case (w)
            0: x.rdata = 32'(onchip_of(q));
            1: x.rdata = 32'(min_of(q));
            2: x.rdata = 32'(dram_of(q));
            default: x.rdata = 32'(state_of(q));
          endcase
        end
      end
      WK_STATS: begin
        q = int'(a[14:5]);
        w = int'(a[4:2]);
        if (pwrite) x.err = 1;
        else begin
          x.is_table = 1;
          x.rdata = stats_of(q, w);
        end
      end
      default: x.err = 1;
    endcase
    // a read answered with PSLVERR returns 0
    if (x.err) begin
      x.rdata = 0;
      x.is_table = 0;
    end
    exp_q.push_back(x);
    m_transfer = x;
    m_in_transfer = 1;
    m_ready_cycles = 0;
    m_held = 0;
  endfunction

  // the first access cycle of a flop-register read: its value, and the clear of a CoR register
  function automatic void model_flop_read();
    reg_info_t info;
    bit [31:0] value;
    info = regmap[m_flop_read_addr];
    case (info.kind)
      RK_CONST: value = info.reset;
      RK_STATUS: value = model_status();
      RK_W1C: value = 32'(m_irq_status);
      RK_RW: value = 32'(m_irq_enable);
      RK_COR: begin
        value = m_err_count[info.index];
        cor_read[info.index] = 1;
      end
      RK_WMARK: begin
        value = 32'(m_wmark[info.index]);
        wmark_read[info.index] = 1;
      end
      RK_FREE_CELLS: value = 32'(free_cells);
      RK_DESC_USED: value = 32'(desc_used);
      RK_DRAM_FREE_BLOCKS: value = 32'(dram_free_blocks);
      RK_POOL_USED: value = 32'(pool_used[info.index]);
      RK_REFILL_USED: value = 32'(refill_used);
      RK_USAGE: value = {iclass_hdrm[info.index], iclass_shared[info.index]};
      RK_SHADOW: value = m_shadow[m_flop_read_addr];
      default: value = 0;
    endcase
    if (exp_q.size() == 0) fail("flop read with no transfer");
    else exp_q[exp_q.size()-1].rdata = value;
    m_flop_read = 0;
  endfunction

  // pready of a RAM window access against INIT_DONE and COMMIT_BUSY of the same cycle
  function automatic void check_table_wait();
    bit ready;
    if (!(m_in_transfer && psel && penable && m_transfer.is_table)) return;
    ready = model_init_done() && !model_busy();
    if (ready) m_ready_cycles++;
    else m_held = 1;
    if (pready !== 1'b1) return;
    m_in_transfer = 0;
    if (!ready) begin
      fail($sformatf(
           "access 0x%05h completed with COMMIT_BUSY %b INIT_DONE %b",
           m_transfer.addr,
           model_busy(),
           model_init_done()
           ));
    end else if ((m_transfer.window inside {WK_QCFG, WK_MCAST}) && m_ready_cycles != 4) begin
      fail($sformatf("access 0x%05h completed %0d cycles after the first ready cycle, 3 expected",
                     m_transfer.addr, m_ready_cycles - 1));
    end else if (quick_answers && m_ready_cycles > TABLE_ACCESS_CYCLES) begin
      fail($sformatf("access 0x%05h took %0d cycles after the wait", m_transfer.addr, m_ready_cycles
           ));
    end
    if (m_held) m_held_count[m_transfer.window]++;
  endfunction

  function automatic bit [NUM_ICLASS-1:0] active_lossless();
    bit [NUM_ICLASS-1:0] mask;
    for (int x = 0; x < NUM_PORTS; x++) mask[x*8+:8] = m_active[20'h100+20'(4*x)][7:0];
    return mask;
  endfunction

  function automatic void model_commit();
    foreach (m_shadow[a]) m_active[a] = m_shadow[a];
    m_qcfg_active = m_qcfg_shadow;
    m_mcast_active = m_mcast_shadow;
    m_commit_done = 0;
    m_busy_left = model_cleared() ? REFRESH_CYCLES : 0;
    m_commits++;
    refresh_expected();
  endfunction

  function automatic void check_outputs();
    checks++;
    if (glb_cfg !== x_glb) fail($sformatf("o_glb_cfg %h expected %h", glb_cfg, x_glb));
    if (refill_pool_size !== x_refill) fail("o_refill_pool_size");
    for (int k = 0; k < NUM_ICLASS; k++) begin
      if (iclass_cfg[k] !== x_iclass[k]) fail($sformatf("o_iclass_cfg[%0d]", k));
    end
    for (int e = 0; e < NUM_ECLASS; e++) begin
      if (eclass_cfg[e] !== x_eclass[e]) fail($sformatf("o_eclass_cfg[%0d]", e));
    end
    for (int x = 0; x < NUM_PORTS; x++) begin
      if (port_cfg[x] !== x_port[x]) fail($sformatf("o_port_cfg[%0d]", x));
    end
    for (int w = 0; w < NUM_WRED_PROFILES; w++) begin
      if (wred_cfg[w] !== x_wred[w]) fail($sformatf("o_wred_cfg[%0d]", w));
    end
    if (commit !== m_commit_pulse)
      fail($sformatf("o_commit %b expected %b", commit, m_commit_pulse));
    if (irq !== |(m_irq_status & m_irq_enable)) fail("o_irq");
    if (init_done !== model_init_done()) fail("o_init_done");
    if (m_qcfg_check) begin
      checks++;
      for (int r = 0; r < NUM_QCFG_RD; r++) begin
        if (qcfg_all[r] !== m_qcfg_expect) begin
          fail($sformatf("o_qcfg[%0d] %h expected %h", r, qcfg_all[r], m_qcfg_expect));
        end
      end
    end
    if (m_mcast_check) begin
      for (int c = 0; c < MAX_COPIES; c++) begin
        checks++;
        if ({mcast_copy_valid[c], 21'd0, mcast_copy_qid[c]} !== m_mcast_expect[c]) begin
          fail($sformatf("multicast copy %0d", c));
        end
      end
    end
  endfunction

  // no transfer completes and no interrupt is raised in any cycle of reset
  int reset_checks;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_checks++;
      if (pready !== 1'b0 || pslverr !== 1'b0 || irq !== 1'b0) begin
        fail($sformatf("in reset: pready %b pslverr %b irq %b", pready, pslverr, irq));
      end
      model_reset();
    end else begin
      bit [10:0] irq_event;
      bit [8:0] err_step[8];
      bit settled;
      bit [NUM_ICLASS-1:0] dram_nonzero;

      check_outputs();
      check_table_wait();

      // read ports sampled at this edge see the bank before any commit in it
      m_qcfg_check = qcfg_rd_valid && model_cleared();
      if (qcfg_rd_valid) m_qcfg_expect = qcfg_expected(int'(qcfg_rd_qid));
      m_mcast_check = mcast_rd_valid && model_cleared();
      if (mcast_rd_valid) begin
        for (int c = 0; c < MAX_COPIES; c++) m_mcast_expect[c] = m_mcast_active[mcast_rd_group][c];
      end

      // STATUS.DRAM_LOST is the live flag of admission
      m_dram_lost = dram_lost;

      cor_read = 0;
      wmark_read = 0;
      irq_clear = 0;
      commit_now = 0;
      if (m_flop_read) model_flop_read();
      if (psel && !penable) begin
        if (m_reset_cycles == 0) m_first_cycle_accesses++;
        model_access();
      end

      err_step = '{
          9'(len_err),
          9'(qid_err),
          9'(mcast_discard),
          9'(lossless_drop),
          9'(bresp_err),
          9'(rresp_err),
          dram_lost_blocks,
          9'(m_stall_seen)
      };
      // the stall of a cycle is counted one cycle later
      m_stall_seen = cbw_valid && !cbw_ready && free_cells < 2;
      for (int c = 0; c < 8; c++) begin
        if (cor_read[c]) m_err_count[c] = 32'(err_step[c]);
        else if (longint'(m_err_count[c]) + longint'(err_step[c]) > 64'hFFFF_FFFF)
          m_err_count[c] = '1;
        else m_err_count[c] += 32'(err_step[c]);
      end
      for (int p = 0; p < NUM_POOLS; p++) begin
        if (wmark_read[p]) m_wmark[p] = pool_used[p];
        else if (pool_used[p] > m_wmark[p]) m_wmark[p] = pool_used[p];
      end

      for (int k = 0; k < NUM_ICLASS; k++) dram_nonzero[k] = (dram_cells_class[k] != 0);
      settled = !model_busy() && (m_dram_lost || ((active_lossless() & dram_nonzero) == 0));
      irq_event = {
        1'b0,
        counter_wrap,
        watermark,
        dram_lost_set,
        dram_pool_empty,
        rresp_err != 0,
        bresp_err != 0,
        mcast_discard,
        qid_err,
        len_err,
        lossless_drop
      };
      if (m_busy_left > 0) m_busy_left--;
      // the copy is made at the edge after the one that took the write
      m_commit_pulse = m_commit_stage;
      m_commit_stage = commit_now;
      if (m_commit_pulse) begin
        model_commit();
      end else if (!m_commit_done && settled) begin
        m_commit_done = 1;
        irq_event[10] = 1;
      end
      m_irq_status = (m_irq_status & ~irq_clear) | irq_event;
      m_reset_cycles++;
    end
  end

  // apb requester, drives on the falling edge so that no simulator orders it against the dut
  int last_waits;
  bit at_falling;

  task automatic to_falling();
    if (!at_falling) @(negedge clk);
    at_falling = 0;
  endtask

  task automatic apb_xfer(input bit [19:0] addr, input bit write, input bit [31:0] wdata,
                          input bit [3:0] strb, output bit [31:0] rdata, output bit err);
    expect_t x;
    to_falling();
    psel = 1'b1;
    penable = 1'b0;
    paddr = addr;
    pwrite = write;
    pwdata = wdata;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    last_waits = 0;
    forever begin
      if (pready === 1'b1) break;
      @(negedge clk);
      last_waits++;
      if (last_waits > 4000) begin
        fail($sformatf("transfer to 0x%05h never completed", addr));
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    if (exp_q.size() == 0) begin
      fail("no expected answer for a transfer");
      return;
    end
    x = exp_q.pop_front();
    checks++;
    if (err !== x.err) begin
      fail($sformatf("%s 0x%05h pslverr %b expected %b", write ? "write" : "read", addr, err, x.err
           ));
    end
    if (x.check_rdata) check32($sformatf("read 0x%05h", addr), x.rdata, rdata);
    if (x.is_table) begin
      if (!model_init_done() || model_busy())
        fail($sformatf("table access 0x%05h answered early", addr));
    end else if (last_waits != x.waits) begin
      fail($sformatf("%s 0x%05h took %0d wait states, %0d expected", write ? "write" : "read", addr,
                     last_waits, x.waits));
    end
  endtask

  task automatic apb_write(input bit [19:0] addr, input bit [31:0] data,
                           input bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit err;
    apb_xfer(addr, 1'b1, data, strb, rdata, err);
  endtask

  task automatic apb_read(input bit [19:0] addr, output bit [31:0] rdata);
    bit err;
    apb_xfer(addr, 1'b0, 0, 0, rdata, err);
  endtask

  // the bus stays driven after a transfer until the next one or an idle
  task automatic idle(int n);
    to_falling();
    psel = 1'b0;
    penable = 1'b0;
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_init();
    bit [31:0] status;
    do begin
      apb_read(20'h004, status);
    end while (!status[0]);
  endtask

  task automatic wait_commit_done();
    bit [31:0] status;
    int polls;
    polls = 0;
    do begin
      idle(20);
      apb_read(20'h004, status);
      polls++;
    end while (!status[1] && polls < 500);
    if (!status[1]) fail("COMMIT_DONE never rose");
  endtask

  task automatic do_reset(int cycles = 4);
    to_falling();
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    at_falling = 1;
  endtask

  // stimulus processes; the dram tests drive their own events
  bit manual_events;

  task automatic events_quiet();
    len_err <= 1'b0;
    qid_err <= 1'b0;
    mcast_discard <= 1'b0;
    lossless_drop <= 1'b0;
    bresp_err <= 2'd0;
    rresp_err <= 2'd0;
    dram_pool_empty <= 1'b0;
    dram_lost_set <= 1'b0;
    dram_lost_blocks <= 9'd0;
    watermark <= 1'b0;
    counter_wrap <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (manual_events) begin
    end else if (events_on && rst_n) begin
      len_err <= ($urandom_range(0, 7) == 0);
      qid_err <= ($urandom_range(0, 11) == 0);
      mcast_discard <= ($urandom_range(0, 5) == 0);
      lossless_drop <= ($urandom_range(0, 19) == 0);
      bresp_err <= ($urandom_range(0, 9) == 0) ? 2'($urandom_range(1, 2)) : 2'd0;
      rresp_err <= ($urandom_range(0, 13) == 0) ? 2'($urandom_range(1, 2)) : 2'd0;
      dram_pool_empty <= ($urandom_range(0, 29) == 0);
      dram_lost_set <= ($urandom_range(0, 49) == 0);
      dram_lost_blocks <= ($urandom_range(0, 3) == 0) ? 9'($urandom_range(1, 256)) : 9'd0;
      watermark <= ($urandom_range(0, 39) == 0);
      counter_wrap <= ($urandom_range(0, 59) == 0);
      cbw_valid <= ($urandom_range(0, 1) == 0);
      cbw_ready <= ($urandom_range(0, 2) == 0);
    end else begin
      len_err <= 1'b0;
      qid_err <= 1'b0;
      mcast_discard <= 1'b0;
      lossless_drop <= 1'b0;
      bresp_err <= 2'd0;
      rresp_err <= 2'd0;
      dram_pool_empty <= 1'b0;
      dram_lost_set <= 1'b0;
      dram_lost_blocks <= 9'd0;
      watermark <= 1'b0;
      counter_wrap <= 1'b0;
      cbw_valid <= 1'b0;
      cbw_ready <= 1'b1;
    end
    if (status_walk_on) begin
      for (int p = 0; p < NUM_POOLS; p++) pool_used[p] <= 17'($urandom);
      refill_used <= 17'($urandom);
      desc_used <= 17'($urandom);
      free_cells <= ($urandom_range(0, 2) == 0) ? 17'($urandom_range(0, 3)) : 17'($urandom);
      dram_free_blocks <= 21'($urandom);
      for (int k = 0; k < NUM_ICLASS; k++) begin
        iclass_shared[k] <= 16'($urandom);
        iclass_hdrm[k]   <= 16'($urandom);
      end
    end
  end

  always @(posedge clk) begin
    if (read_port_on) begin
      qcfg_rd_valid <= ($urandom_range(0, 3) != 0);
      qcfg_rd_qid <= qid_t'($urandom_range(0, read_port_span - 1));
      mcast_rd_valid <= ($urandom_range(0, 3) != 0);
      mcast_rd_group <= GROUP_W'($urandom_range(
          0, (read_port_span > 256 ? 256 : read_port_span) - 1
      ));
    end else begin
      qcfg_rd_valid  <= 1'b0;
      mcast_rd_valid <= 1'b0;
    end
  end

  // admission counter port and queue manager state port
  int   cnt_delay;
  int   qstat_delay;
  qid_t cnt_qid;
  qid_t qstat_qid;

  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_rd_ready <= 1'b0;
      cnt_rd_resp_valid <= 1'b0;
      qstat_resp_valid <= 1'b0;
      cnt_delay   = 0;
      qstat_delay = 0;
    end else begin
      cnt_rd_resp_valid <= 1'b0;
      qstat_resp_valid <= 1'b0;
      cnt_rd_ready <= quick_answers || ($urandom_range(0, 2) == 0);
      if (cnt_rd_valid && cnt_rd_ready) begin
        cnt_qid   = cnt_rd_qid;
        cnt_delay = quick_answers ? 1 : $urandom_range(1, 5);
        cnt_rd_ready <= 1'b0;
      end else if (cnt_delay > 0) begin
        cnt_rd_ready <= 1'b0;
        cnt_delay--;
        if (cnt_delay == 0) begin
          cnt_rd_resp_valid <= 1'b1;
          cnt_rd_onchip <= onchip_of(int'(cnt_qid));
          cnt_rd_min <= min_of(int'(cnt_qid));
          cnt_rd_dram <= dram_of(int'(cnt_qid));
        end
      end
      if (qstat_rd_valid) begin
        qstat_qid   = qstat_rd_qid;
        qstat_delay = quick_answers ? 1 : $urandom_range(1, 4);
      end else if (qstat_delay > 0) begin
        qstat_delay--;
        if (qstat_delay == 0) begin
          qstat_resp_valid <= 1'b1;
          qstat_state <= mig_state_e'(state_of(int'(qstat_qid)));
          qstat_pkts <= 17'($urandom);
        end
      end
    end
  end

  // statistics responder: a watermark read must carry the occupancy the counter port gave, and
  // it is taken in the cycle it is offered, while other reads may wait
  int   stats_delay;
  qid_t stats_qid;
  int   stats_word;
  int   stats_restarts;
  logic stats_busy;
  logic stats_coin;

  assign stats_rd_ready = rst_n && !stats_busy && (stats_coin || stats_rd_word == 3'd6);

  always @(posedge clk) begin
    if (!rst_n) begin
      stats_busy <= 1'b0;
      stats_coin <= 1'b0;
      stats_resp_valid <= 1'b0;
      stats_delay = 0;
    end else begin
      stats_coin <= quick_answers || ($urandom_range(0, 2) != 0);
      stats_resp_valid <= 1'b0;
      if (stats_rd_valid && stats_rd_ready) begin
        stats_qid   = stats_rd_qid;
        stats_word  = int'(stats_rd_word);
        stats_delay = quick_answers ? 1 : $urandom_range(1, 3);
        stats_busy <= 1'b1;
        if (stats_word == 6) begin
          stats_restarts++;
          if (stats_rd_restart !== onchip_of(int'(stats_rd_qid))) begin
            fail($sformatf(
                 "watermark of queue %0d restarts from %0d, occupancy %0d",
                 stats_rd_qid,
                 stats_rd_restart,
                 onchip_of(
                     int'(stats_rd_qid)
                 )
                 ));
          end
        end
      end else if (stats_delay > 0) begin
        stats_delay--;
        if (stats_delay == 0) begin
          stats_resp_valid <= 1'b1;
          stats_rd_data <= stats_of(int'(stats_qid), stats_word);
          stats_busy <= 1'b0;
        end
      end
    end
  end

  // tests
  function automatic bit [3:0] random_strobe();
    return ($urandom_range(0, 2) == 0) ? 4'hF : 4'($urandom);
  endfunction

  function automatic bit [19:0] random_address();
    int pick;
    pick = $urandom_range(0, 9);
    case (pick)
      0, 1, 2: return reg_addrs[$urandom_range(0, reg_addrs.size()-1)];
      3: return 20'($urandom_range(0, 'hFFF));
      4: return 20'h10000 + 20'($urandom_range(0, 'h4FFF));
      5: return 20'h20000 + 20'($urandom_range(0, 'h4FFF));
      6: return 20'h30000 + 20'($urandom_range(0, 'h2FFF));
      7: return 20'h40000 + 20'($urandom_range(0, 'h8FFF));
      default: return 20'($urandom);
    endcase
  endfunction

  task automatic test_reset_values();
    bit [31:0] data;
    bit err;
    // flop registers answer in the first cycle after reset, the table waits for init
    apb_read(20'h000, data);
    foreach (reg_addrs[i]) apb_read(reg_addrs[i], data);
    apb_xfer(20'h10000 + 20'(16 * $urandom_range(0, 1023)), 1'b0, 0, 0, data, err);
    wait_init();
    foreach (reg_addrs[i]) apb_read(reg_addrs[i], data);
    for (int i = 0; i < 64; i++) begin
      apb_read(20'h10000 + 20'(4 * $urandom_range(0, 4095)), data);
      apb_read(20'h30000 + 20'(32 * $urandom_range(0, 255) + 4 * $urandom_range(0, 6)), data);
    end
  endtask

  task automatic test_rw_fields();
    bit [31:0] data;
    wait_init();
    for (int round = 0; round < 3; round++) begin
      reg_addrs.shuffle();
      foreach (reg_addrs[i]) begin
        apb_write(reg_addrs[i], $urandom, random_strobe());
        apb_read(reg_addrs[i], data);
      end
      for (int i = 0; i < 200; i++) begin
        bit [19:0] a;
        a = ($urandom_range(0, 1) == 0) ? 20'h10000 + 20'(4 * $urandom_range(0, 4095)) :
            20'h30000 + 20'(32 * $urandom_range(0, 255) + 4 * $urandom_range(0, 6));
        apb_write(a, $urandom, random_strobe());
        apb_read(a, data);
      end
      apb_write(20'h008, 32'h1, 4'h1);
      wait_commit_done();
    end
  endtask

  task automatic test_ro_unmapped();
    bit [31:0] data;
    bit err;
    wait_init();
    foreach (reg_addrs[i]) begin
      if (regmap[reg_addrs[i]].kind != RK_SHADOW) begin
        apb_xfer(reg_addrs[i], 1'b1, $urandom, 4'hF, data, err);
        apb_read(reg_addrs[i], data);
      end
    end
    for (int i = 0; i < 3000; i++) begin
      bit [19:0] a;
      a = random_address();
      if (a == 20'h008) continue;
      apb_xfer(a, 1'($urandom_range(0, 1)), $urandom, random_strobe(), data, err);
    end
  endtask

  task automatic test_irq_counters();
    bit [31:0] data;
    events_on = 1;
    status_walk_on = 1;
    for (int i = 0; i < 1500; i++) begin
      int pick;
      pick = $urandom_range(0, 5);
      case (pick)
        0: apb_read(20'h040 + 20'(4 * $urandom_range(0, 6)), data);
        1: apb_read(20'h0A0 + 20'(4 * $urandom_range(0, 3)), data);
        2: apb_write(20'h00C, $urandom, random_strobe());
        3: apb_write(20'h010, $urandom, random_strobe());
        4: apb_read(20'h00C, data);
        default: idle($urandom_range(0, 6));
      endcase
    end
    events_on = 0;
    status_walk_on = 0;
    idle(2);
    for (int c = 0; c < 7; c++) apb_read(20'h040 + 20'(4 * c), data);
    apb_write(20'h00C, 32'h7FF);
    apb_read(20'h00C, data);
  endtask

  task automatic test_commit();
    bit [31:0] data;
    bit err;
    wait_init();
    read_port_on   = 1;
    read_port_span = 8;
    for (int round = 0; round < 4; round++) begin
      // new shadows for some of the entries on the read ports, the others must come from the refresh
      for (int q = 0; q < 8; q++) begin
        if ($urandom_range(0, 1) == 0) begin
          for (int w = 0; w < 4; w++)
          apb_write(20'h10000 + 20'(16 * q + 4 * w), $urandom, random_strobe());
        end
        if ($urandom_range(0, 1) == 0) begin
          for (int c = 0; c < MAX_COPIES; c++)
          apb_write(20'h30000 + 20'(32 * q + 4 * c), $urandom, random_strobe());
        end
      end
      for (int i = 0; i < 100; i++) begin
        apb_write(reg_addrs[$urandom_range(0, reg_addrs.size()-1)], $urandom, random_strobe());
      end
      // the flip and the copy happen in the cycle of the commit edge
      apb_write(20'h008, 32'h1, 4'h1);
      // refused while busy, flop shadows still writable, tables wait
      apb_xfer(20'h008, 1'b1, 32'h1, 4'hF, data, err);
      apb_write(20'h080, $urandom);
      apb_read(20'h004, data);
      // status around the end of the refresh, then a table read that may still wait
      idle(990 + $urandom_range(0, 20));
      repeat (20) apb_read(20'h004, data);
      apb_read(20'h10000 + 20'(16 * $urandom_range(0, 7)), data);
      wait_commit_done();
      // shadow equals active after the refresh
      for (int q = 0; q < 8; q++) begin
        for (int w = 0; w < 4; w++) apb_read(20'h10000 + 20'(16 * q + 4 * w), data);
      end
      for (int i = 0; i < 64; i++) apb_read(20'h10000 + 20'(4 * $urandom_range(0, 4095)), data);
      idle(20);
    end
    read_port_on = 0;
  endtask

  task automatic test_commit_done();
    bit [31:0] data;
    manual_events = 1;
    events_quiet();
    wait_init();
    // port 2 priority 3 made lossless while it still has cells in dram
    dram_cells_class[2*8+3] <= 17'd5;
    apb_write(20'h108, 32'h08, 4'h1);
    apb_write(20'h010, 32'h400);
    apb_write(20'h008, 32'h1, 4'h1);
    apb_read(20'h004, data);
    idle(1200);
    apb_read(20'h004, data);
    apb_read(20'h00C, data);
    dram_cells_class[2*8+3] <= 17'd0;
    wait_commit_done();
    apb_read(20'h00C, data);
    apb_write(20'h00C, 32'h400);

    // a class lossless before and after the commit holds it just the same
    dram_cells_class[2*8+3] <= 17'd9;
    apb_write(20'h008, 32'h1, 4'h1);
    idle(1200);
    apb_read(20'h004, data);
    if (data[1]) fail("COMMIT_DONE set while a lossless class has cells in dram");
    dram_cells_class[2*8+3] <= 17'd0;
    wait_commit_done();

    // cells of a lossy class do not hold it
    dram_cells_class[4*8+6] <= 17'h1FFFF;
    apb_write(20'h008, 32'h1, 4'h1);
    wait_commit_done();
    dram_cells_class[4*8+6] <= 17'd0;

    // dram lost releases the wait while it is set
    apb_write(20'h10C, 32'h01, 4'h1);
    dram_cells_class[3*8+0] <= 17'd1;
    apb_write(20'h008, 32'h1, 4'h1);
    idle(1200);
    apb_read(20'h004, data);
    if (data[1]) fail("COMMIT_DONE set before dram lost");
    idle(0);
    dram_lost_set <= 1'b1;
    dram_lost <= 1'b1;
    @(posedge clk);
    at_falling = 0;
    dram_lost_set <= 1'b0;
    wait_commit_done();
    apb_read(20'h004, data);
    if (!data[2]) fail("STATUS.DRAM_LOST clear while admission holds it");
    apb_read(20'h00C, data);
    if (!data[7]) fail("IRQ_STATUS.DRAM_LOST not set by the abandon");

    // the interrupt follows abandons, not the level of the flag
    apb_write(20'h00C, 32'h80);
    apb_read(20'h00C, data);
    if (data[7]) fail("IRQ_STATUS.DRAM_LOST set again with no new abandon");
    idle(0);
    dram_lost_set <= 1'b1;
    @(posedge clk);
    at_falling = 0;
    dram_lost_set <= 1'b0;
    apb_read(20'h00C, data);
    if (!data[7]) fail("IRQ_STATUS.DRAM_LOST not set by the second abandon");

    // the flag clears with the class counts, and the interrupt stays
    for (int k = 0; k < NUM_ICLASS; k++) dram_cells_class[k] <= '0;
    dram_lost <= 1'b0;
    idle(2);
    apb_read(20'h004, data);
    if (data[2]) fail("STATUS.DRAM_LOST still set after admission cleared it");
    apb_read(20'h00C, data);
    if (!data[7]) fail("IRQ_STATUS.DRAM_LOST cleared without a write");
    apb_write(20'h00C, 32'h80);
    apb_read(20'h00C, data);
  endtask

  // error counts from several sources in one cycle, and the dram interrupt causes
  task automatic test_dram_errors();
    bit [31:0] data;
    manual_events = 1;
    events_quiet();
    wait_init();
    apb_write(20'h010, 32'h0F0);
    for (int round = 0; round < 40; round++) begin
      int n;
      n = $urandom_range(1, 12);
      idle(0);
      for (int i = 0; i < n; i++) begin
        @(posedge clk);
        bresp_err <= 2'($urandom_range(0, 2));
        rresp_err <= 2'($urandom_range(0, 2));
        dram_lost_blocks <= ($urandom_range(0, 2) == 0) ? 9'd128 : 9'($urandom_range(0, 256));
        dram_pool_empty <= ($urandom_range(0, 5) == 0);
        dram_lost_set <= ($urandom_range(0, 9) == 0);
      end
      @(posedge clk);
      bresp_err <= 2'd0;
      rresp_err <= 2'd0;
      dram_lost_blocks <= 9'd0;
      dram_pool_empty <= 1'b0;
      dram_lost_set <= 1'b0;
      at_falling = 0;
      case ($urandom_range(
          0, 4
      ))
        0: apb_read(20'h050, data);
        1: apb_read(20'h054, data);
        2: apb_read(20'h058, data);
        3: apb_write(20'h00C, 32'(1 << $urandom_range(4, 7)));
        default: apb_read(20'h00C, data);
      endcase
    end
    for (int c = 4; c < 7; c++) apb_read(20'h040 + 20'(4 * c), data);
    apb_read(20'h00C, data);
    apb_write(20'h00C, 32'h0F0);
    apb_read(20'h00C, data);
    apb_read(20'h0B4, data);
  endtask

  task automatic test_qstat();
    bit [31:0] data;
    bit err;
    responder_salt = $urandom_range(0, 1000);
    // waits for init
    apb_read(20'h20000 + 20'(16 * $urandom_range(0, 1023)), data);
    for (int i = 0; i < 400; i++) begin
      bit [19:0] a;
      a = 20'h20000 + 20'(4 * $urandom_range(0, 4095));
      apb_xfer(a, $urandom_range(0, 3) == 0, $urandom, 4'hF, data, err);
      a = 20'h40000 + 20'(4 * $urandom_range(0, 8191));
      apb_xfer(a, $urandom_range(0, 3) == 0, $urandom, 4'hF, data, err);
    end
  endtask

  // every word of the statistics window, also while a commit refreshes the tables
  task automatic test_stats();
    bit [31:0] data;
    bit err;
    responder_salt = $urandom_range(0, 1000);
    apb_read(20'h40018 + 20'(32 * $urandom_range(0, 1023)), data);
    for (int i = 0; i < 300; i++) begin
      int q;
      q = $urandom_range(0, 1023);
      for (int w = 0; w < 8; w++) begin
        apb_xfer(20'h40000 + 20'(32 * q + 4 * w), $urandom_range(0, 5) == 0, $urandom, 4'hF, data,
                 err);
      end
      if (i % 50 == 10) begin
        apb_write(20'h008, 32'h1);
        apb_read(20'h40018 + 20'(32 * q), data);
        apb_read(20'h40000 + 20'(32 * q), data);
      end
    end
    apb_read(20'h48000, data);
    if (stats_restarts == 0) fail("no watermark read reached the statistics port");
  endtask

  // one access to a window, on the entries that the read ports also watch
  task automatic window_access(window_kind_e kind);
    bit [19:0] a;
    bit [31:0] data;
    bit err;
    bit write;
    write = ($urandom_range(0, 2) == 0);
    case (kind)
      WK_FLOP: begin
        do a = reg_addrs[$urandom_range(0, reg_addrs.size()-1)]; while (a == 20'h008);
        if ($urandom_range(0, 3) == 0) a = 20'h004;
      end
      WK_QCFG:  a = 20'h10000 + 20'(16 * $urandom_range(0, 7) + 4 * $urandom_range(0, 3));
      WK_QSTAT: begin
        a = 20'h20000 + 20'(16 * $urandom_range(0, 1023) + 4 * $urandom_range(0, 3));
        write = ($urandom_range(0, 7) == 0);
      end
      WK_MCAST: a = 20'h30000 + 20'(32 * $urandom_range(0, 7) + 4 * $urandom_range(0, 6));
      default: begin
        a = 20'h40000 + 20'(32 * $urandom_range(0, 1023) + 4 * $urandom_range(0, 6));
        write = ($urandom_range(0, 7) == 0);
      end
    endcase
    apb_xfer(a, write, $urandom, random_strobe(), data, err);
  endtask

  // accesses to every window from the cycle after a COMMIT to past the end of its refresh
  task automatic test_commit_busy_windows();
    window_kind_e kinds[$];
    int offsets[$];
    bit [31:0] data;
    wait_init();
    quick_answers  = 1;
    read_port_on   = 1;
    read_port_span = 8;
    responder_salt = $urandom_range(0, 1000);
    for (int q = 0; q < 8; q++) begin
      apb_write(20'h10000 + 20'(16 * q + 4 * $urandom_range(0, 3)), $urandom);
      apb_write(20'h30000 + 20'(32 * q + 4 * $urandom_range(0, 6)), $urandom);
    end

    // setup phase at t + 1 + offset for a COMMIT that completes in cycle t
    offsets = '{0, 1, 2, 1022, 1023, 1024, 1025, 1026};
    repeat (4) offsets.push_back($urandom_range(3, 1021));
    kinds = '{WK_FLOP, WK_QCFG, WK_QSTAT, WK_MCAST, WK_STATS};
    foreach (offsets[i]) begin
      kinds.shuffle();
      foreach (kinds[k]) begin
        idle(0);
        while (model_busy() || m_commit_stage || m_commit_pulse) @(posedge clk);
        at_falling = 0;
        apb_write(20'h008, 32'h1, 4'h1);
        if (offsets[i] > 0) idle(offsets[i]);
        window_access(kinds[k]);
        window_access(kinds[$urandom_range(0, kinds.size()-1)]);
        apb_read(20'h004, data);
      end
      // random port latencies on every other offset, where the 16-cycle bound is not checked
      quick_answers = (i % 2 == 0) ? 1'b0 : 1'b1;
    end

    // the refreshed shadow holds every write made during the refresh
    wait_commit_done();
    for (int q = 0; q < 8; q++) begin
      for (int w = 0; w < 4; w++) apb_read(20'h10000 + 20'(16 * q + 4 * w), data);
      for (int c = 0; c < MAX_COPIES; c++) apb_read(20'h30000 + 20'(32 * q + 4 * c), data);
    end
    apb_write(20'h008, 32'h1, 4'h1);
    wait_commit_done();
    idle(20);
    quick_answers = 0;
    read_port_on  = 0;

    foreach (kinds[k]) begin
      if (kinds[k] != WK_FLOP && !m_held_count.exists(kinds[k])) begin
        fail($sformatf("no access to window %s waited for a commit", kinds[k].name()));
      end
    end
  endtask

  task automatic test_reset_mid();
    bit [31:0] data;
    wait_init();
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 20; i++)
      apb_write(reg_addrs[$urandom_range(0, reg_addrs.size()-1)], $urandom);
      // start a transfer and reset in its access phase
      to_falling();
      psel = 1'b1;
      penable = 1'b0;
      paddr = (round % 2 == 0) ? 20'h10000 : 20'h014;
      // round 5 is a read of a flop register, reset in its wait states
      pwrite = (round != 5);
      pwdata = $urandom;
      pstrb = 4'hF;
      @(negedge clk);
      penable = 1'b1;
      repeat (round % 3) @(negedge clk);
      do_reset($urandom_range(1, 3));
      // access in the first cycle after reset, a flop register or a table that waits for init
      if (round % 2 == 0) begin
        apb_read(reg_addrs[$urandom_range(0, reg_addrs.size()-1)], data);
        apb_write(20'h014, $urandom);
        apb_read(20'h014, data);
        apb_read(20'h10000 + 20'(16 * $urandom_range(0, 1023)), data);
      end else if (round % 4 == 1) begin
        apb_read(20'h10000 + 20'(16 * $urandom_range(0, 1023)), data);
        apb_read(20'h014, data);
      end else begin
        apb_read(20'h40000 + 20'(32 * $urandom_range(0, 1023) + 4 * $urandom_range(0, 6)), data);
        apb_read(20'h014, data);
      end
      apb_read(20'h004, data);
    end
  endtask

  // wait states of every register class, back to back, and a CoR read against an event placed in
  // each cycle around it; the transfer checks the wait states against the class
  task automatic test_wait_states();
    bit [31:0] data;
    bit [31:0] later;
    bit err;
    manual_events = 1;
    events_quiet();
    // unmapped words of the table ranges answer at once, also before INIT_DONE
    for (int i = 0; i < 2; i++) begin
      apb_xfer(20'h14000, 1'(i), $urandom, 4'hF, data, err);
      apb_xfer(20'h3001C, 1'(i), $urandom, 4'hF, data, err);
      apb_xfer(20'h4001C, 1'(i), $urandom, 4'hF, data, err);
      apb_xfer(20'h24000, 1'(i), $urandom, 4'hF, data, err);
      apb_xfer(20'h48000, 1'(i), $urandom, 4'hF, data, err);
    end
    wait_init();
    apb_write(20'h008, 32'h1, 4'h1);
    apb_xfer(20'h14000, 1'b0, 0, 0, data, err);
    apb_xfer(20'h3001C, 1'b1, $urandom, 4'hF, data, err);
    apb_read(20'h004, data);
    check32("STATUS while the refresh runs", 32'h0000_0009, data);
    wait_commit_done();
    foreach (reg_addrs[i]) begin
      apb_read(reg_addrs[i], data);
      apb_xfer(reg_addrs[i], 1'b1, $urandom, 4'hF, data, err);
      apb_read(reg_addrs[i], data);
      apb_read(reg_addrs[i], data);
    end
    apb_xfer(20'h068 + 20'(4 * $urandom_range(1, 4)), 1'b0, 0, 0, data, err);
    apb_xfer(20'h614 + 20'(32 * $urandom_range(0, 47)), 1'b0, 0, 0, data, err);
    apb_xfer(20'h20000, 1'b1, $urandom, 4'hF, data, err);
    apb_xfer(20'h40000, 1'b1, $urandom, 4'hF, data, err);
    apb_xfer(20'hFFFF0, 1'b0, 0, 0, data, err);

    // one event of LEN_ERR in cycle s + k of a read whose setup phase is cycle s
    for (int k = -2; k <= 4; k++) begin
      apb_read(20'h040, data);
      idle(3);
      to_falling();
      if (k < 0) begin
        len_err = 1'b1;
        @(negedge clk);
        len_err = 1'b0;
        repeat (-k - 1) @(negedge clk);
      end
      at_falling = 1;
      // the bus is released after the answer, not after the event
      fork
        begin
          apb_read(20'h040, data);
          idle(0);
        end
        if (k >= 0) begin
          repeat (k) @(negedge clk);
          len_err = 1'b1;
          @(negedge clk);
          len_err = 1'b0;
        end
      join
      idle(6);
      apb_read(20'h040, later);
      check32($sformatf("LEN_ERR_CNT read with its event in cycle s%s%0d", (k < 0) ? "-" : "+",
                        (k < 0) ? -k : k), (k <= 0) ? 1 : 0, data);
      check32($sformatf("LEN_ERR_CNT kept from cycle s%s%0d", (k < 0) ? "-" : "+", (k < 0) ? -k : k),
              (k <= 0) ? 0 : 1, later);
    end
  endtask

  // stall cycles counted only with valid high, ready low and fewer than two free cells
  task automatic test_buf_stall();
    bit [31:0] data;
    int stalls;
    manual_events = 1;
    wait_init();
    apb_read(20'h068, data);
    check32("BUF_STALL_CNT after init", 0, data);
    for (int round = 0; round < 40; round++) begin
      stalls = 0;
      idle(1);
      for (int i = 0; i < 200; i++) begin
        @(negedge clk);
        cbw_valid = ($urandom_range(0, 1) == 0);
        cbw_ready = ($urandom_range(0, 2) == 0);
        free_cells = 17'($urandom_range(0, 4));
        if (cbw_valid && !cbw_ready && free_cells < 2) stalls++;
      end
      @(negedge clk);
      cbw_valid = 1'b0;
      cbw_ready = 1'b1;
      free_cells = 17'd65000;
      idle(2);
      apb_read(20'h068, data);
      check32("BUF_STALL_CNT after a quiet stretch", 32'(stalls), data);
    end

    // reads while stalls go on, against the model
    events_on = 1;
    status_walk_on = 1;
    manual_events = 0;
    for (int i = 0; i < 1500; i++) begin
      if ($urandom_range(0, 3) == 0) idle($urandom_range(0, 4));
      else apb_read(20'h068, data);
    end
    events_on = 0;
    status_walk_on = 0;
    idle(3);
    apb_read(20'h068, data);
    apb_read(20'h068, data);
    check32("BUF_STALL_CNT read twice when quiet", 0, data);
  endtask

  // a flop read cut by a reset in each of its four cycles; the requester drops it
  task automatic test_reset_read();
    bit [31:0] data;
    wait_init();
    for (int k = 0; k < 4; k++) begin
      to_falling();
      psel = 1'b1;
      penable = 1'b0;
      paddr = 20'h040;
      pwrite = 1'b0;
      pstrb = 4'h0;
      if (k > 0) begin
        @(negedge clk);
        penable = 1'b1;
        repeat (k - 1) @(negedge clk);
      end
      // reset low from cycle s + k
      at_falling = 1;
      do_reset(1);
      apb_read(20'h040, data);
      apb_read(20'h014, data);
      wait_init();
    end
  endtask

  // a pending interrupt and a transfer in its answering cycle when reset falls
  task automatic test_reset_outputs();
    bit [31:0] data;
    for (int round = 0; round < 8; round++) begin
      bit write;
      int cut;
      wait_init();
      apb_write(20'h010, 32'h7FF);
      manual_events = 1;
      @(negedge clk);
      len_err <= 1'b1;
      @(negedge clk);
      len_err <= 1'b0;
      @(negedge clk);
      if (irq !== 1'b1) fail("o_irq not raised by an enabled cause");
      at_falling = 1;
      // a read of STATUS answers in s + 3, a write to it with PSLVERR in s + 1
      write = round[0];
      cut = write ? 1 : 3;
      if (round >= 4) cut = $urandom_range(0, cut);
      to_falling();
      psel = 1'b1;
      penable = 1'b0;
      paddr = 20'h004;
      pwrite = write;
      pwdata = $urandom;
      pstrb = write ? 4'hF : 4'h0;
      if (cut > 0) begin
        @(negedge clk);
        penable = 1'b1;
        repeat (cut - 1) @(negedge clk);
      end
      if (round < 4 && pready !== 1'b1) fail("transfer not in its answering cycle");
      at_falling = 1;
      do_reset(1 + round % 3);
      manual_events = 0;
      apb_read(20'h004, data);
    end
    if (reset_checks == 0) fail("no cycle of reset was checked");
  endtask

  task automatic test_random();
    bit [31:0] data;
    bit err;
    events_on = 1;
    status_walk_on = 1;
    read_port_on = 1;
    read_port_span = NUM_QUEUES;
    responder_salt = $urandom_range(0, 1000);
    for (int i = 0; i < 4000; i++) begin
      int pick;
      pick = $urandom_range(0, 19);
      if (pick == 0) apb_xfer(20'h008, 1'b1, 32'h1, 4'h1, data, err);
      else if (pick == 1) idle($urandom_range(1, 30));
      else
        apb_xfer(random_address(), 1'($urandom_range(0, 1)), $urandom, random_strobe(), data, err);
    end

    // status inputs still change every cycle
    for (int i = 0; i < 32; i++) begin
      apb_read(20'h064, data);
      apb_read(20'h05C + 20'(4 * $urandom_range(0, 1)), data);
    end
    events_on = 0;
    status_walk_on = 0;
    read_port_on = 0;
  endtask

  initial begin
    errors = 0;
    checks = 0;
    reset_checks = 0;
    cycle = 0;
    m_commits = 0;
    m_first_cycle_accesses = 0;
    events_on = 0;
    status_walk_on = 0;
    read_port_on = 0;
    read_port_span = NUM_QUEUES;
    responder_salt = 17;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    // without +SEED the simulator's own seed drives the random numbers
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    else seed = -1;
    build_map();
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    init_done_units = '1;
    qcfg_rd_valid = 1'b0;
    qcfg_rd_qid = '0;
    mcast_rd_valid = 1'b0;
    mcast_rd_group = '0;
    dram_lost = 1'b0;
    for (int p = 0; p < NUM_POOLS; p++) pool_used[p] = 17'(100 * p);
    refill_used = 17'd7;
    desc_used = 17'd11;
    free_cells = 17'd65000;
    dram_free_blocks = 21'd1046528;
    for (int k = 0; k < NUM_ICLASS; k++) begin
      iclass_shared[k] = 16'(k);
      iclass_hdrm[k] = 16'(3 * k);
      dram_cells_class[k] = '0;
    end
    qstat_state = MIG_NORMAL;
    qstat_pkts = '0;
    cnt_rd_onchip = '0;
    cnt_rd_min = '0;
    cnt_rd_dram = '0;
    dram_lost_set = 1'b0;
    counter_wrap = 1'b0;
    cbw_valid = 1'b0;
    cbw_ready = 1'b1;
    at_falling = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    at_falling = 1;

    case (test_name)
      "reset_values": test_reset_values();
      "rw_fields": test_rw_fields();
      "ro_unmapped": test_ro_unmapped();
      "irq_counters": test_irq_counters();
      "commit": test_commit();
      "commit_done": test_commit_done();
      "dram_errors": test_dram_errors();
      "qstat": test_qstat();
      "stats": test_stats();
      "commit_busy_windows": test_commit_busy_windows();
      "reset_mid": begin
        test_reset_mid();
        test_reset_read();
      end
      "init_units": begin
        init_done_units <= 3'b101;
        idle(1500);
        test_reset_values_late();
      end
      "random": test_random();
      "buf_stall": test_buf_stall();
      "wait_states": test_wait_states();
      "reset_outputs": test_reset_outputs();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    idle(10);
    if (exp_q.size() != 0) fail("answers left over");
    if (checks == 0) fail("no checks ran");
    if (test_name inside {"reset_values", "reset_mid"} && m_first_cycle_accesses == 0) begin
      fail("no access in the first cycle after reset");
    end
    if (errors == 0)
      $display("PASS %s seed %0d: %0d checks, %0d commits", test_name, seed, checks, m_commits);
    else $display("FAIL %s seed %0d: %0d errors in %0d checks", test_name, seed, errors, checks);
    $finish;
  end

  // the table waits for every unit, not only for its own clear
  task automatic test_reset_values_late();
    bit [31:0] data;
    apb_read(20'h004, data);
    fork
      apb_read(20'h10010, data);
      begin
        repeat (300) @(posedge clk);
        init_done_units <= '1;
      end
    join
    apb_read(20'h004, data);
  endtask

endmodule
