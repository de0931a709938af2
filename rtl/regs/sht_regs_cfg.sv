module sht_regs_cfg
  import sht_pkg::*;
#(
    localparam int unsigned OFFSET_W = 12,
    localparam int unsigned STRB_W   = APB_DATA_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // register access, side effects at i_access
    input  logic                  i_access,
    input  logic                  i_write,
    input  logic [  OFFSET_W-1:0] i_offset,
    input  logic [APB_DATA_W-1:0] i_wdata,
    input  logic [    STRB_W-1:0] i_wstrb,
    output logic                  o_hit,
    output logic                  o_read_only,
    input  logic                  i_read_take,
    output logic [APB_DATA_W-1:0] o_rdata,

    input logic        i_commit,
    input logic [15:0] i_iclass_shared[NUM_ICLASS],
    input logic [15:0] i_iclass_hdrm  [NUM_ICLASS],

    output glb_cfg_t    o_glb_cfg,
    output iclass_cfg_t o_iclass_cfg      [       NUM_ICLASS],
    output eclass_cfg_t o_eclass_cfg      [       NUM_ECLASS],
    output port_cfg_t   o_port_cfg        [        NUM_PORTS],
    output wred_cfg_t   o_wred_cfg        [NUM_WRED_PROFILES],
    output cell_cnt_t   o_refill_pool_size
);

  localparam int unsigned INDEX_W = 6;
  localparam int unsigned WORD_W = 3;
  localparam int unsigned NUM_GROUPS = 10;

  localparam logic [CELL_CNT_W-1:0] DESC_RESERVE_RESET = CELL_CNT_W'(1024);
  localparam logic [CELL_CNT_W-1:0] POOL_SIZE_RESET = CELL_CNT_W'(16'h3000);
  localparam logic [CELL_CNT_W-1:0] REFILL_POOL_RESET = CELL_CNT_W'(4096);
  localparam logic [QUANTUM_W-1:0] PORT_QUANTUM_RESET = QUANTUM_W'(2048);
  localparam logic [CREDIT_W-1:0] PORT_CREDIT_RESET = CREDIT_W'(128);
  localparam logic [15:0] XOFF_RESET = 16'hFFFF;
  localparam logic [15:0] XON_RESET = 16'hFFFF;

  typedef enum logic [3:0] {
    GRP_NONE,
    GRP_GLOBAL,
    GRP_POOL,
    GRP_REFILL,
    GRP_CLASS_MODE,
    GRP_PORT,
    GRP_ICLASS,
    GRP_ECLASS,
    GRP_WRED,
    GRP_USAGE
  } group_e;

  // word numbers inside a group
  localparam logic [WORD_W-1:0] GLB_CFG = 3'd0;
  localparam logic [WORD_W-1:0] GLB_DESC_RESERVE = 3'd1;
  localparam logic [WORD_W-1:0] GLB_PRIO_POOL = 3'd2;
  localparam logic [WORD_W-1:0] GLB_DRAM_BASE_LO = 3'd3;
  localparam logic [WORD_W-1:0] GLB_DRAM_BASE_HI = 3'd4;
  localparam logic [WORD_W-1:0] GLB_DRAM_BLOCKS = 3'd5;
  localparam logic [WORD_W-1:0] NODE_CFG = 3'd0;
  localparam logic [WORD_W-1:0] NODE_CREDIT = 3'd1;
  localparam logic [WORD_W-1:0] NODE_CIR = 3'd2;
  localparam logic [WORD_W-1:0] NODE_PIR = 3'd3;
  localparam logic [WORD_W-1:0] NODE_CBS = 3'd4;
  localparam logic [WORD_W-1:0] NODE_PBS = 3'd5;
  localparam logic [WORD_W-1:0] ECLASS_RANGE = 3'd0;
  localparam logic [WORD_W-1:0] ECLASS_NODE = 3'd1;
  localparam logic [WORD_W-1:0] ICLASS_XOFF = 3'd0;
  localparam logic [WORD_W-1:0] ICLASS_XON = 3'd1;
  localparam logic [WORD_W-1:0] ICLASS_HEADROOM = 3'd2;
  localparam logic [WORD_W-1:0] ICLASS_USAGE = 3'd3;
  localparam logic [WORD_W-1:0] WRED_MIN_TH = 3'd0;
  localparam logic [WORD_W-1:0] WRED_MAX_TH = 3'd1;
  localparam logic [WORD_W-1:0] WRED_SLOPE = 3'd2;

  group_e group;
  logic [INDEX_W-1:0] index;
  logic [WORD_W-1:0] word;
  logic [INDEX_W-1:0] iclass_index;
  logic [INDEX_W-1:0] eclass_index;
  logic [WORD_W-1:0] global_word;
  logic write_en;
  logic read_capture;

  group_e read_group_r;
  logic [NUM_ICLASS-1:0] read_element_r;
  logic [WORD_W-1:0] read_word_r;
  logic [APB_DATA_W-1:0] group_rdata_nxt[NUM_GROUPS];
  logic [APB_DATA_W-1:0] group_rdata_r[NUM_GROUPS];

  glb_cfg_t glb_shadow_r;
  glb_cfg_t glb_shadow_nxt;
  glb_cfg_t glb_active_r;
  cell_cnt_t refill_shadow_r;
  cell_cnt_t refill_shadow_nxt;
  cell_cnt_t refill_active_r;
  iclass_cfg_t iclass_shadow_r[NUM_ICLASS];
  iclass_cfg_t iclass_shadow_nxt[NUM_ICLASS];
  iclass_cfg_t iclass_active_r[NUM_ICLASS];
  eclass_cfg_t eclass_shadow_r[NUM_ECLASS];
  eclass_cfg_t eclass_shadow_nxt[NUM_ECLASS];
  eclass_cfg_t eclass_active_r[NUM_ECLASS];
  port_cfg_t port_shadow_r[NUM_PORTS];
  port_cfg_t port_shadow_nxt[NUM_PORTS];
  port_cfg_t port_active_r[NUM_PORTS];
  wred_cfg_t wred_shadow_r[NUM_WRED_PROFILES];
  wred_cfg_t wred_shadow_nxt[NUM_WRED_PROFILES];
  wred_cfg_t wred_active_r[NUM_WRED_PROFILES];

  function automatic logic [APB_DATA_W-1:0] byte_merge(
      logic [APB_DATA_W-1:0] old_value, logic [APB_DATA_W-1:0] new_value, logic [STRB_W-1:0] strb);
    logic [APB_DATA_W-1:0] result;
    for (int b = 0; b < STRB_W; b++) begin
      result[b*8+:8] = strb[b] ? new_value[b*8+:8] : old_value[b*8+:8];
    end
    return result;
  endfunction

  function automatic glb_cfg_t glb_reset();
    glb_cfg_t value;
    value = '0;
    value.desc_reserve = DESC_RESERVE_RESET;
    for (int p = 0; p < NUM_POOLS; p++) begin
      value.pool_size[p] = POOL_SIZE_RESET;
    end
    return value;
  endfunction

  function automatic port_cfg_t port_reset();
    port_cfg_t value;
    value = '0;
    value.quantum = PORT_QUANTUM_RESET;
    value.credit_init = PORT_CREDIT_RESET;
    return value;
  endfunction

  function automatic eclass_cfg_t eclass_reset();
    eclass_cfg_t value;
    value = '0;
    value.quantum = PORT_QUANTUM_RESET;
    return value;
  endfunction

  function automatic iclass_cfg_t iclass_reset();
    iclass_cfg_t value;
    value = '0;
    value.xoff = XOFF_RESET;
    value.xon = XON_RESET;
    return value;
  endfunction

  // byte lanes are chosen by the strobes, not by the low address bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_offset;
  assign unused_offset = ^i_offset[1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // address decode
  assign iclass_index  = INDEX_W'(i_offset[11:4] - 8'h20);
  assign eclass_index  = INDEX_W'(i_offset[11:5] - 7'h30);
  assign global_word   = WORD_W'(i_offset[7:2] - 6'd5);

  always_comb begin
    group = GRP_NONE;
    index = '0;
    word  = '0;
    unique case (i_offset[11:8])
      4'h0: begin
        if (i_offset[7:2] >= 6'd5 && i_offset[7:2] <= 6'd10) begin
          group = GRP_GLOBAL;
          word  = global_word;
        end else if (i_offset[7:4] == 4'h8) begin
          group = GRP_POOL;
          index = INDEX_W'(i_offset[3:2]);
        end else if (i_offset[7:2] == 6'h2C) begin
          group = GRP_REFILL;
        end
      end
      4'h1: begin
        if (i_offset[4:2] < 3'(NUM_PORTS) && i_offset[7:5] != 3'd7) begin
          index = INDEX_W'(i_offset[4:2]);
          if (i_offset[7:5] == 3'd0) begin
            group = GRP_CLASS_MODE;
          end else begin
            group = GRP_PORT;
            word  = i_offset[7:5] - 3'd1;
          end
        end
      end
      4'h2, 4'h3, 4'h4: begin
        group = GRP_ICLASS;
        index = iclass_index;
        word  = WORD_W'(i_offset[3:2]);
      end
      4'h6, 4'h7, 4'h8, 4'h9, 4'hA, 4'hB: begin
        if (i_offset[4:2] < 3'd6) begin
          group = GRP_ECLASS;
          index = eclass_index;
          word  = i_offset[4:2];
        end
      end
      4'hC: begin
        if (i_offset[7:6] == 2'd0 && i_offset[3:2] != 2'd3) begin
          group = GRP_WRED;
          index = INDEX_W'(i_offset[5:4]);
          word  = WORD_W'(i_offset[3:2]);
        end
      end
      default: begin
      end
    endcase
  end

  assign o_hit = (group != GRP_NONE);
  assign o_read_only = (group == GRP_ICLASS) && (word == ICLASS_USAGE);

  // register images and field updates, one pair per group
  // fields narrower than the bus leave upper data bits unread, and pool sizes and class modes
  // sit in registers of their own outside the global image
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [APB_DATA_W-1:0] glb_image(glb_cfg_t cfg, logic [WORD_W-1:0] sel);
    logic [APB_DATA_W-1:0] value;
    unique case (sel)
      GLB_CFG: value = {29'd0, cfg.spill_en, cfg.ecn_mode, cfg.dyn_thresh};
      GLB_DESC_RESERVE: value = APB_DATA_W'(cfg.desc_reserve);
      GLB_PRIO_POOL: value = APB_DATA_W'(cfg.prio_pool);
      GLB_DRAM_BASE_LO: value = {cfg.dram_base[31:11], 11'd0};
      GLB_DRAM_BASE_HI: value = APB_DATA_W'(cfg.dram_base[AXI_ADDR_W-1:32]);
      GLB_DRAM_BLOCKS: value = APB_DATA_W'(cfg.dram_blocks);
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic glb_cfg_t glb_update(glb_cfg_t cfg, logic [WORD_W-1:0] sel,
                                          logic [APB_DATA_W-1:0] value);
    glb_cfg_t result;
    result = cfg;
    unique case (sel)
      GLB_CFG: begin
        result.dyn_thresh = value[0];
        result.ecn_mode   = value[1];
        result.spill_en   = value[2];
      end
      GLB_DESC_RESERVE: result.desc_reserve = value[CELL_CNT_W-1:0];
      GLB_PRIO_POOL: result.prio_pool = value[NUM_PRIOS*POOL_W-1:0];
      GLB_DRAM_BASE_LO: result.dram_base[31:11] = value[31:11];
      GLB_DRAM_BASE_HI: result.dram_base[AXI_ADDR_W-1:32] = value[AXI_ADDR_W-33:0];
      GLB_DRAM_BLOCKS: result.dram_blocks = value[DRAM_BLK_W:0];
      default: begin
      end
    endcase
    return result;
  endfunction

  function automatic logic [APB_DATA_W-1:0] port_image(port_cfg_t cfg, logic [WORD_W-1:0] sel);
    logic [APB_DATA_W-1:0] value;
    unique case (sel)
      NODE_CFG: value = {cfg.quantum, 14'd0, cfg.shaper_en, cfg.strict};
      NODE_CREDIT: value = APB_DATA_W'(cfg.credit_init);
      NODE_CIR: value = APB_DATA_W'(cfg.cir);
      NODE_PIR: value = APB_DATA_W'(cfg.pir);
      NODE_CBS: value = APB_DATA_W'(cfg.cbs);
      NODE_PBS: value = APB_DATA_W'(cfg.pbs);
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic port_cfg_t port_update(port_cfg_t cfg, logic [WORD_W-1:0] sel,
                                            logic [APB_DATA_W-1:0] value);
    port_cfg_t result;
    result = cfg;
    unique case (sel)
      NODE_CFG: begin
        result.strict = value[0];
        result.shaper_en = value[1];
        result.quantum = value[31:16];
      end
      NODE_CREDIT: result.credit_init = value[CREDIT_W-1:0];
      NODE_CIR: result.cir = value[23:0];
      NODE_PIR: result.pir = value[23:0];
      NODE_CBS: result.cbs = value[23:0];
      NODE_PBS: result.pbs = value[23:0];
      default: begin
      end
    endcase
    return result;
  endfunction

  function automatic logic [APB_DATA_W-1:0] iclass_image(iclass_cfg_t cfg, logic [WORD_W-1:0] sel);
    logic [APB_DATA_W-1:0] value;
    unique case (sel)
      ICLASS_XOFF: value = APB_DATA_W'(cfg.xoff);
      ICLASS_XON: value = APB_DATA_W'(cfg.xon);
      ICLASS_HEADROOM: value = APB_DATA_W'(cfg.headroom);
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic iclass_cfg_t iclass_update(iclass_cfg_t cfg, logic [WORD_W-1:0] sel,
                                                logic [APB_DATA_W-1:0] value);
    iclass_cfg_t result;
    result = cfg;
    unique case (sel)
      ICLASS_XOFF: result.xoff = value[15:0];
      ICLASS_XON: result.xon = value[15:0];
      ICLASS_HEADROOM: result.headroom = value[15:0];
      default: begin
      end
    endcase
    return result;
  endfunction

  function automatic logic [APB_DATA_W-1:0] eclass_image(eclass_cfg_t cfg, logic [WORD_W-1:0] sel);
    logic [APB_DATA_W-1:0] value;
    unique case (sel)
      ECLASS_RANGE: value = {5'd0, cfg.qcount, 6'd0, cfg.qbase};
      ECLASS_NODE: value = {cfg.quantum, 14'd0, cfg.shaper_en, cfg.strict};
      NODE_CIR: value = APB_DATA_W'(cfg.cir);
      NODE_PIR: value = APB_DATA_W'(cfg.pir);
      NODE_CBS: value = APB_DATA_W'(cfg.cbs);
      NODE_PBS: value = APB_DATA_W'(cfg.pbs);
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic eclass_cfg_t eclass_update(eclass_cfg_t cfg, logic [WORD_W-1:0] sel,
                                                logic [APB_DATA_W-1:0] value);
    eclass_cfg_t result;
    result = cfg;
    unique case (sel)
      ECLASS_RANGE: begin
        result.qbase  = value[QID_W-1:0];
        result.qcount = value[16+:QID_W+1];
      end
      ECLASS_NODE: begin
        result.strict = value[0];
        result.shaper_en = value[1];
        result.quantum = value[31:16];
      end
      NODE_CIR: result.cir = value[23:0];
      NODE_PIR: result.pir = value[23:0];
      NODE_CBS: result.cbs = value[23:0];
      NODE_PBS: result.pbs = value[23:0];
      default: begin
      end
    endcase
    return result;
  endfunction

  function automatic logic [APB_DATA_W-1:0] wred_image(wred_cfg_t cfg, logic [WORD_W-1:0] sel);
    logic [APB_DATA_W-1:0] value;
    unique case (sel)
      WRED_MIN_TH: value = APB_DATA_W'(cfg.min_th);
      WRED_MAX_TH: value = APB_DATA_W'(cfg.max_th);
      WRED_SLOPE: value = APB_DATA_W'(cfg.slope);
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic wred_cfg_t wred_update(wred_cfg_t cfg, logic [WORD_W-1:0] sel,
                                            logic [APB_DATA_W-1:0] value);
    wred_cfg_t result;
    result = cfg;
    unique case (sel)
      WRED_MIN_TH: result.min_th = value[15:0];
      WRED_MAX_TH: result.max_th = value[15:0];
      WRED_SLOPE:  result.slope = value[15:0];
      default: begin
      end
    endcase
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // read address, decoded in the setup phase, with the element as a one-hot select
  // class usage comes from admission's ports with their input delay, so it is a group of its own
  assign read_capture = i_access && !i_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_group_r   <= GRP_NONE;
      read_element_r <= '0;
      read_word_r    <= '0;
    end else if (read_capture) begin
      read_group_r <= (group == GRP_ICLASS && word == ICLASS_USAGE) ? GRP_USAGE : group;
      for (int k = 0; k < NUM_ICLASS; k++) begin
        read_element_r[k] <= (index == INDEX_W'(k));
      end
      read_word_r <= word;
    end
  end

  // first level of the read select, one word per group
  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_rdata_nxt[g] = '0;
    end
    group_rdata_nxt[GRP_GLOBAL] = glb_image(glb_shadow_r, read_word_r);
    group_rdata_nxt[GRP_REFILL] = APB_DATA_W'(refill_shadow_r);

    for (int p = 0; p < NUM_POOLS; p++) begin
      if (read_element_r[p]) begin
        group_rdata_nxt[GRP_POOL] |= APB_DATA_W'(glb_shadow_r.pool_size[p]);
      end
    end

    for (int x = 0; x < NUM_PORTS; x++) begin
      if (read_element_r[x]) begin
        group_rdata_nxt[GRP_CLASS_MODE] |= APB_DATA_W'(glb_shadow_r.lossless[x]);
        group_rdata_nxt[GRP_PORT] |= port_image(port_shadow_r[x], read_word_r);
      end
    end

    for (int k = 0; k < NUM_ICLASS; k++) begin
      if (read_element_r[k]) begin
        group_rdata_nxt[GRP_ICLASS] |= iclass_image(iclass_shadow_r[k], read_word_r);
        group_rdata_nxt[GRP_USAGE] |= {i_iclass_hdrm[k], i_iclass_shared[k]};
      end
    end

    for (int e = 0; e < NUM_ECLASS; e++) begin
      if (read_element_r[e]) begin
        group_rdata_nxt[GRP_ECLASS] |= eclass_image(eclass_shadow_r[e], read_word_r);
      end
    end

    for (int w = 0; w < NUM_WRED_PROFILES; w++) begin
      if (read_element_r[w]) begin
        group_rdata_nxt[GRP_WRED] |= wred_image(wred_shadow_r[w], read_word_r);
      end
    end
  end

  // the words are taken in the select cycle only, so that they hold for the merge
  always_ff @(posedge i_clk) begin
    if (i_read_take) begin
      group_rdata_r <= group_rdata_nxt;
    end
  end

  // second level, the group hit by the read
  always_comb begin
    o_rdata = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (read_group_r == group_e'(g)) begin
        o_rdata = o_rdata | group_rdata_r[g];
      end
    end
  end

  // shadow writes merge the strobed bytes into the register's own value
  assign write_en = i_access && i_write && o_hit && !o_read_only;

  always_comb begin
    glb_shadow_nxt = glb_shadow_r;
    refill_shadow_nxt = refill_shadow_r;
    iclass_shadow_nxt = iclass_shadow_r;
    eclass_shadow_nxt = eclass_shadow_r;
    port_shadow_nxt = port_shadow_r;
    wred_shadow_nxt = wred_shadow_r;

    if (write_en && group == GRP_GLOBAL) begin
      glb_shadow_nxt = glb_update(glb_shadow_r, word,
                                  byte_merge(glb_image(glb_shadow_r, word), i_wdata, i_wstrb));
    end

    for (int p = 0; p < NUM_POOLS; p++) begin
      if (write_en && group == GRP_POOL && index == INDEX_W'(p)) begin
        glb_shadow_nxt.pool_size[p] =
            CELL_CNT_W'(byte_merge(APB_DATA_W'(glb_shadow_r.pool_size[p]), i_wdata, i_wstrb));
      end
    end

    if (write_en && group == GRP_REFILL) begin
      refill_shadow_nxt = CELL_CNT_W'(byte_merge(APB_DATA_W'(refill_shadow_r), i_wdata, i_wstrb));
    end

    for (int x = 0; x < NUM_PORTS; x++) begin
      if (write_en && group == GRP_CLASS_MODE && index == INDEX_W'(x)) begin
        glb_shadow_nxt.lossless[x] =
            NUM_PRIOS'(byte_merge(APB_DATA_W'(glb_shadow_r.lossless[x]), i_wdata, i_wstrb));
      end
      if (write_en && group == GRP_PORT && index == INDEX_W'(x)) begin
        port_shadow_nxt[x] = port_update(port_shadow_r[x], word, byte_merge(
                                         port_image(port_shadow_r[x], word), i_wdata, i_wstrb));
      end
    end

    for (int k = 0; k < NUM_ICLASS; k++) begin
      if (write_en && group == GRP_ICLASS && index == INDEX_W'(k)) begin
        iclass_shadow_nxt[k] = iclass_update(
          iclass_shadow_r[k],
          word,
          byte_merge(
            iclass_image(iclass_shadow_r[k], word), i_wdata, i_wstrb)
        );
      end
    end

    for (int e = 0; e < NUM_ECLASS; e++) begin
      if (write_en && group == GRP_ECLASS && index == INDEX_W'(e)) begin
        eclass_shadow_nxt[e] = eclass_update(
          eclass_shadow_r[e],
          word,
          byte_merge(
            eclass_image(eclass_shadow_r[e], word), i_wdata, i_wstrb)
        );
      end
    end

    for (int w = 0; w < NUM_WRED_PROFILES; w++) begin
      if (write_en && group == GRP_WRED && index == INDEX_W'(w)) begin
        wred_shadow_nxt[w] = wred_update(wred_shadow_r[w], word, byte_merge(
                                         wred_image(wred_shadow_r[w], word), i_wdata, i_wstrb));
      end
    end
  end

  // shadow copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      glb_shadow_r <= glb_reset();
      refill_shadow_r <= REFILL_POOL_RESET;
      for (int k = 0; k < NUM_ICLASS; k++) begin
        iclass_shadow_r[k] <= iclass_reset();
      end
      for (int e = 0; e < NUM_ECLASS; e++) begin
        eclass_shadow_r[e] <= eclass_reset();
      end
      for (int x = 0; x < NUM_PORTS; x++) begin
        port_shadow_r[x] <= port_reset();
      end
      for (int w = 0; w < NUM_WRED_PROFILES; w++) begin
        wred_shadow_r[w] <= '0;
      end
    end else begin
      glb_shadow_r <= glb_shadow_nxt;
      refill_shadow_r <= refill_shadow_nxt;
      iclass_shadow_r <= iclass_shadow_nxt;
      eclass_shadow_r <= eclass_shadow_nxt;
      port_shadow_r <= port_shadow_nxt;
      wred_shadow_r <= wred_shadow_nxt;
    end
  end

  // active copy, loaded at commit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      glb_active_r <= glb_reset();
      refill_active_r <= REFILL_POOL_RESET;
      for (int k = 0; k < NUM_ICLASS; k++) begin
        iclass_active_r[k] <= iclass_reset();
      end
      for (int e = 0; e < NUM_ECLASS; e++) begin
        eclass_active_r[e] <= eclass_reset();
      end
      for (int x = 0; x < NUM_PORTS; x++) begin
        port_active_r[x] <= port_reset();
      end
      for (int w = 0; w < NUM_WRED_PROFILES; w++) begin
        wred_active_r[w] <= '0;
      end
    end else if (i_commit) begin
      glb_active_r <= glb_shadow_r;
      refill_active_r <= refill_shadow_r;
      iclass_active_r <= iclass_shadow_r;
      eclass_active_r <= eclass_shadow_r;
      port_active_r <= port_shadow_r;
      wred_active_r <= wred_shadow_r;
    end
  end

  assign o_glb_cfg = glb_active_r;
  assign o_iclass_cfg = iclass_active_r;
  assign o_eclass_cfg = eclass_active_r;
  assign o_port_cfg = port_active_r;
  assign o_wred_cfg = wred_active_r;
  assign o_refill_pool_size = refill_active_r;

`ifndef SYNTHESIS
  a_read_element_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(read_element_r));
  a_read_take_after_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && read_capture && o_hit |=> i_read_take);
  a_commit_not_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_commit && write_en));
  a_iclass_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group == GRP_ICLASS |-> index < INDEX_W'(NUM_ICLASS));
  a_eclass_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group == GRP_ECLASS |-> index < INDEX_W'(NUM_ECLASS));
  a_dram_base_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) glb_active_r.dram_base[10:0] == '0);
`endif

endmodule
