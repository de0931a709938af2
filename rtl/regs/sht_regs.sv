module sht_regs
  import sht_pkg::*;
#(
    parameter int unsigned NUM_INIT_UNITS = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,
    output logic                  o_irq,

    // active configuration
    output glb_cfg_t    o_glb_cfg,
    output iclass_cfg_t o_iclass_cfg      [       NUM_ICLASS],
    output eclass_cfg_t o_eclass_cfg      [       NUM_ECLASS],
    output port_cfg_t   o_port_cfg        [        NUM_PORTS],
    output wred_cfg_t   o_wred_cfg        [NUM_WRED_PROFILES],
    output cell_cnt_t   o_refill_pool_size,
    output logic        o_commit,

    // per-queue table, active bank
    input  logic  [NUM_QCFG_RD-1:0] i_qcfg_rd_valid,
    input  qid_t                    i_qcfg_rd_qid      [NUM_QCFG_RD],
    output qcfg_t                   o_qcfg             [NUM_QCFG_RD],
    output logic                    o_qcfg_shadow_valid,
    output qid_t                    o_qcfg_shadow_qid,
    output qcfg_t                   o_qcfg_shadow,

    // multicast group table, active bank
    input  logic                  i_mcast_rd_valid,
    input  logic [   GROUP_W-1:0] i_mcast_rd_group,
    output logic [MAX_COPIES-1:0] o_mcast_copy_valid,
    output qid_t                  o_mcast_copy_qid  [MAX_COPIES],

    input  logic [NUM_INIT_UNITS-1:0] i_init_done_units,
    output logic                      o_init_done,

    // status
    input cell_cnt_t                  i_pool_used       [ NUM_POOLS],
    input cell_cnt_t                  i_refill_used,
    input logic      [          15:0] i_iclass_shared   [NUM_ICLASS],
    input logic      [          15:0] i_iclass_hdrm     [NUM_ICLASS],
    input logic      [CELL_CNT_W-1:0] i_desc_used,
    input cell_cnt_t                  i_free_cells,
    input logic                       i_cbw_valid,
    input logic                       i_cbw_ready,
    input logic      [  DRAM_BLK_W:0] i_dram_free_blocks,

    // events
    input logic       i_len_err,
    input logic       i_qid_err,
    input logic       i_mcast_discard,
    input logic       i_lossless_drop,
    input logic [1:0] i_bresp_err,
    input logic [1:0] i_rresp_err,
    input logic       i_dram_pool_empty,
    input logic       i_dram_lost,
    input logic       i_dram_lost_set,
    input logic [8:0] i_dram_lost_blocks,
    input logic       i_watermark,
    input logic       i_counter_wrap,

    // queue counters and state
    output logic      o_cnt_rd_valid,
    output qid_t      o_cnt_rd_qid,
    input  logic      i_cnt_rd_ready,
    input  logic      i_cnt_rd_resp_valid,
    input  cell_cnt_t i_cnt_rd_onchip,
    input  cell_cnt_t i_cnt_rd_min,
    input  cell_cnt_t i_cnt_rd_dram,

    output logic                        o_qstat_rd_valid,
    output qid_t                        o_qstat_rd_qid,
    input  logic                        i_qstat_rd_valid,
    input  logic       [CELL_CNT_W-1:0] i_qstat_rd_pkts,
    input  mig_state_e                  i_qstat_rd_state,

    input cell_cnt_t i_dram_cells_class[NUM_ICLASS],

    // statistics window
    output logic                       o_stats_rd_valid,
    input  logic                       i_stats_rd_ready,
    output qid_t                       o_stats_rd_qid,
    output logic      [           2:0] o_stats_rd_word,
    output cell_cnt_t                  o_stats_rd_restart,
    input  logic                       i_stats_rd_resp_valid,
    input  logic      [APB_DATA_W-1:0] i_stats_rd_data
);

  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned TABLE_WORD_W = 3;
  localparam int unsigned QCFG_W = $bits(qcfg_t);
  localparam int unsigned COPY_ENTRY_W = QID_W + 1;
  localparam int unsigned MCAST_W = MAX_COPIES * COPY_ENTRY_W;

  // word numbers of a per-queue entry
  localparam logic [1:0] QCFG_ADM = 2'd0;
  localparam logic [1:0] QCFG_MODE = 2'd1;
  localparam logic [1:0] QCFG_SPILL = 2'd2;

  typedef logic [MAX_COPIES-1:0][COPY_ENTRY_W-1:0] mcast_entry_t;

  logic flop_access;
  logic [OFFSET_W-1:0] flop_offset;
  logic cfg_hit;
  logic cfg_read_only;
  logic [APB_DATA_W-1:0] cfg_rdata;
  logic status_hit;
  logic status_write_error;
  logic [APB_DATA_W-1:0] status_rdata;
  logic commit_copy;
  logic commit_busy;
  logic tables_cleared;
  logic init_done;
  logic buf_stall_r;

  logic qcfg_op_prep;
  logic mcast_op_prep;
  logic qcfg_op_valid;
  logic mcast_op_valid;
  logic table_write;
  qid_t table_index;
  logic [TABLE_WORD_W-1:0] table_word;
  logic [APB_DATA_W-1:0] table_wdata;
  logic [STRB_W-1:0] table_wstrb;
  logic [APB_DATA_W-1:0] table_wmask;
  logic table_done;
  logic [APB_DATA_W-1:0] table_rdata;

  qcfg_t qcfg_wdata;
  qcfg_t qcfg_wmask;
  qcfg_t qcfg_entry;
  logic qcfg_cleared;
  logic qcfg_busy;
  logic qcfg_done;
  logic [QCFG_W-1:0] qcfg_op_rdata;
  logic [QCFG_W-1:0] qcfg_rd_data[NUM_QCFG_RD];
  logic [QCFG_W-1:0] qcfg_shadow_data;

  mcast_entry_t mcast_wdata;
  mcast_entry_t mcast_wmask;
  mcast_entry_t mcast_entry;
  mcast_entry_t mcast_active;
  logic mcast_cleared;
  logic mcast_busy;
  logic mcast_done;
  logic [MCAST_W-1:0] mcast_op_rdata;
  logic [MCAST_W-1:0] mcast_rd_data[1];
  logic [GROUP_W-1:0] mcast_rd_group[1];

  // register word to per-queue fields
  function automatic qcfg_t qcfg_place(logic [1:0] word, logic [APB_DATA_W-1:0] value);
    qcfg_t entry;
    entry = '0;
    unique case (word)
      QCFG_ADM: begin
        entry.min_cells   = value[15:0];
        entry.limit_cells = value[31:16];
      end
      QCFG_MODE: begin
        entry.alpha = value[ALPHA_W-1:0];
        entry.wred_profile = value[5:4];
        entry.wred_en = value[6];
        entry.spill_en = value[7];
        entry.strict = value[8];
        entry.quantum = value[31:16];
      end
      QCFG_SPILL: begin
        entry.spill_th   = value[15:0];
        entry.spill_exit = value[31:16];
      end
      default: begin
        entry.refill_target = value[15:0];
        entry.dram_weight   = value[23:16];
      end
    endcase
    return entry;
  endfunction

  function automatic logic [APB_DATA_W-1:0] qcfg_image(logic [1:0] word, qcfg_t entry);
    logic [APB_DATA_W-1:0] value;
    unique case (word)
      QCFG_ADM: value = {entry.limit_cells, entry.min_cells};
      QCFG_MODE: begin
        value = {
          entry.quantum,
          7'd0,
          entry.strict,
          entry.spill_en,
          entry.wred_en,
          entry.wred_profile,
          entry.alpha
        };
      end
      QCFG_SPILL: value = {entry.spill_exit, entry.spill_th};
      default: value = {8'd0, entry.dram_weight, entry.refill_target};
    endcase
    return value;
  endfunction

  function automatic mcast_entry_t mcast_place(logic [TABLE_WORD_W-1:0] word,
                                               logic [COPY_ENTRY_W-1:0] value);
    mcast_entry_t entry;
    entry = '0;
    for (int c = 0; c < MAX_COPIES; c++) begin
      if (word == TABLE_WORD_W'(c)) begin
        entry[c] = value;
      end
    end
    return entry;
  endfunction

  function automatic logic [APB_DATA_W-1:0] mcast_image(logic [TABLE_WORD_W-1:0] word,
                                                        mcast_entry_t entry);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    for (int c = 0; c < MAX_COPIES; c++) begin
      if (word == TABLE_WORD_W'(c)) begin
        value = {entry[c][QID_W], 21'd0, entry[c][QID_W-1:0]};
      end
    end
    return value;
  endfunction

  sht_regs_apb u_apb (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_psel               (i_apb_psel),
      .i_penable            (i_apb_penable),
      .i_pwrite             (i_apb_pwrite),
      .i_paddr              (i_apb_paddr),
      .i_pwdata             (i_apb_pwdata),
      .i_pstrb              (i_apb_pstrb),
      .o_prdata             (o_apb_prdata),
      .o_pready             (o_apb_pready),
      .o_pslverr            (o_apb_pslverr),
      .o_flop_access        (flop_access),
      .o_flop_offset        (flop_offset),
      .i_cfg_hit            (cfg_hit),
      .i_cfg_read_only      (cfg_read_only),
      .i_cfg_rdata          (cfg_rdata),
      .i_status_hit         (status_hit),
      .i_status_write_error (status_write_error),
      .i_status_rdata       (status_rdata),
      .i_init_done          (init_done),
      .i_commit_busy        (commit_busy),
      .o_qcfg_op_prep       (qcfg_op_prep),
      .o_mcast_op_prep      (mcast_op_prep),
      .o_qcfg_op_valid      (qcfg_op_valid),
      .o_mcast_op_valid     (mcast_op_valid),
      .o_table_write        (table_write),
      .o_table_index        (table_index),
      .o_table_word         (table_word),
      .o_table_wdata        (table_wdata),
      .o_table_wstrb        (table_wstrb),
      .i_table_done         (table_done),
      .i_table_rdata        (table_rdata),
      .o_cnt_rd_valid       (o_cnt_rd_valid),
      .o_cnt_rd_qid         (o_cnt_rd_qid),
      .i_cnt_rd_ready       (i_cnt_rd_ready),
      .i_cnt_rd_resp_valid  (i_cnt_rd_resp_valid),
      .i_cnt_rd_onchip      (i_cnt_rd_onchip),
      .i_cnt_rd_min         (i_cnt_rd_min),
      .i_cnt_rd_dram        (i_cnt_rd_dram),
      .o_qstat_rd_valid     (o_qstat_rd_valid),
      .o_qstat_rd_qid       (o_qstat_rd_qid),
      .i_qstat_rd_valid     (i_qstat_rd_valid),
      .i_qstat_rd_state     (i_qstat_rd_state),
      .o_stats_rd_valid     (o_stats_rd_valid),
      .i_stats_rd_ready     (i_stats_rd_ready),
      .o_stats_rd_qid       (o_stats_rd_qid),
      .o_stats_rd_word      (o_stats_rd_word),
      .o_stats_rd_restart   (o_stats_rd_restart),
      .i_stats_rd_resp_valid(i_stats_rd_resp_valid),
      .i_stats_rd_data      (i_stats_rd_data)
  );

  sht_regs_cfg u_cfg (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_access          (flop_access),
      .i_write           (i_apb_pwrite),
      .i_offset          (flop_offset),
      .i_wdata           (i_apb_pwdata),
      .i_wstrb           (i_apb_pstrb),
      .o_hit             (cfg_hit),
      .o_read_only       (cfg_read_only),
      .o_rdata           (cfg_rdata),
      .i_commit          (commit_copy),
      .i_iclass_shared   (i_iclass_shared),
      .i_iclass_hdrm     (i_iclass_hdrm),
      .o_glb_cfg         (o_glb_cfg),
      .o_iclass_cfg      (o_iclass_cfg),
      .o_eclass_cfg      (o_eclass_cfg),
      .o_port_cfg        (o_port_cfg),
      .o_wred_cfg        (o_wred_cfg),
      .o_refill_pool_size(o_refill_pool_size)
  );

  sht_regs_status #(
      .NUM_INIT_UNITS(NUM_INIT_UNITS)
  ) u_status (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_access          (flop_access),
      .i_write           (i_apb_pwrite),
      .i_offset          (flop_offset),
      .i_wdata           (i_apb_pwdata),
      .i_wstrb           (i_apb_pstrb),
      .o_hit             (status_hit),
      .o_write_error     (status_write_error),
      .o_rdata           (status_rdata),
      .o_commit_copy     (commit_copy),
      .o_commit          (o_commit),
      .i_commit_busy     (commit_busy),
      .i_active_lossless (o_glb_cfg.lossless),
      .i_dram_cells_class(i_dram_cells_class),
      .i_init_done_units (i_init_done_units),
      .i_tables_cleared  (tables_cleared),
      .o_init_done       (init_done),
      .i_pool_used       (i_pool_used),
      .i_refill_used     (i_refill_used),
      .i_desc_used       (i_desc_used),
      .i_free_cells      (i_free_cells),
      .i_dram_free_blocks(i_dram_free_blocks),
      .i_lossless_drop   (i_lossless_drop),
      .i_len_err         (i_len_err),
      .i_qid_err         (i_qid_err),
      .i_mcast_discard   (i_mcast_discard),
      .i_bresp_err       (i_bresp_err),
      .i_rresp_err       (i_rresp_err),
      .i_dram_pool_empty (i_dram_pool_empty),
      .i_dram_lost       (i_dram_lost),
      .i_dram_lost_set   (i_dram_lost_set),
      .i_dram_lost_blocks(i_dram_lost_blocks),
      .i_watermark       (i_watermark),
      .i_counter_wrap    (i_counter_wrap),
      .i_buf_stall       (buf_stall_r),
      .o_irq             (o_irq)
  );

  // an ingress cell write held at the cell buffer while it has fewer than two free cells
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_stall_r <= 1'b0;
    end else begin
      buf_stall_r <= i_cbw_valid && !i_cbw_ready && (i_free_cells < CELL_CNT_W'(2));
    end
  end

  assign commit_busy = qcfg_busy || mcast_busy;
  assign tables_cleared = qcfg_cleared && mcast_cleared;
  assign o_init_done = init_done;

  // table write data and byte mask
  for (genvar b = 0; b < STRB_W; b++) begin : g_mask
    assign table_wmask[b*8+:8] = {8{table_wstrb[b]}};
  end

  assign qcfg_wdata  = qcfg_place(table_word[1:0], table_wdata);
  assign qcfg_wmask  = qcfg_place(table_word[1:0], table_wmask);
  assign mcast_wdata = mcast_place(table_word, {table_wdata[31], table_wdata[QID_W-1:0]});
  assign mcast_wmask = mcast_place(table_word, {table_wmask[31], table_wmask[QID_W-1:0]});

  sht_regs_table #(
      .DEPTH (NUM_QUEUES),
      .WIDTH (QCFG_W),
      .NUM_RD(NUM_QCFG_RD)
  ) u_qcfg (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_cleared     (qcfg_cleared),
      .i_commit      (commit_copy),
      .o_busy        (qcfg_busy),
      .i_op_prep     (qcfg_op_prep),
      .i_op_valid    (qcfg_op_valid),
      .i_op_write    (table_write),
      .i_op_index    (table_index),
      .i_op_wdata    (qcfg_wdata),
      .i_op_wmask    (qcfg_wmask),
      .o_op_done     (qcfg_done),
      .o_op_rdata    (qcfg_op_rdata),
      .o_shadow_we   (o_qcfg_shadow_valid),
      .o_shadow_index(o_qcfg_shadow_qid),
      .o_shadow_wdata(qcfg_shadow_data),
      .i_rd_valid    (i_qcfg_rd_valid),
      .i_rd_index    (i_qcfg_rd_qid),
      .o_rd_data     (qcfg_rd_data)
  );

  assign o_qcfg_shadow = qcfg_t'(qcfg_shadow_data);

  sht_regs_table #(
      .DEPTH(NUM_MCAST_GROUPS),
      .WIDTH(MCAST_W)
  ) u_mcast (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_cleared     (mcast_cleared),
      .i_commit      (commit_copy),
      .o_busy        (mcast_busy),
      .i_op_prep     (mcast_op_prep),
      .i_op_valid    (mcast_op_valid),
      .i_op_write    (table_write),
      .i_op_index    (table_index[GROUP_W-1:0]),
      .i_op_wdata    (mcast_wdata),
      .i_op_wmask    (mcast_wmask),
      .o_op_done     (mcast_done),
      .o_op_rdata    (mcast_op_rdata),
      .o_shadow_we   (),
      .o_shadow_index(),
      .o_shadow_wdata(),
      .i_rd_valid    (i_mcast_rd_valid),
      .i_rd_index    (mcast_rd_group),
      .o_rd_data     (mcast_rd_data)
  );

  // apb read image of the addressed word
  assign qcfg_entry = qcfg_t'(qcfg_op_rdata);
  assign mcast_entry = mcast_entry_t'(mcast_op_rdata);
  assign table_done = qcfg_done || mcast_done;
  assign table_rdata = qcfg_done ? qcfg_image(
      table_word[1:0], qcfg_entry
  ) : mcast_image(
      table_word, mcast_entry
  );

  // read ports
  for (genvar r = 0; r < NUM_QCFG_RD; r++) begin : g_qcfg_rd
    assign o_qcfg[r] = qcfg_t'(qcfg_rd_data[r]);
  end
  assign mcast_rd_group[0] = i_mcast_rd_group;
  assign mcast_active = mcast_entry_t'(mcast_rd_data[0]);

  for (genvar c = 0; c < MAX_COPIES; c++) begin : g_copy
    assign o_mcast_copy_valid[c] = mcast_active[c][QID_W];
    assign o_mcast_copy_qid[c]   = mcast_active[c][QID_W-1:0];
  end

  // pprot is ignored and the packet count of a queue has no register
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{i_apb_pprot, i_qstat_rd_pkts, table_index[QID_W-1:GROUP_W]};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_one_table_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(qcfg_done && mcast_done));
  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_commit_pulse_follows_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && commit_copy |=> o_commit);
`endif

endmodule
