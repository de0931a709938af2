package sht_admit_pkg;

  import sht_pkg::*;

  // signed widths of the speculative compares
  localparam int unsigned THR_W = 20;
  localparam int unsigned DYN_W = 30;
  localparam int unsigned WRED_X_W = 19;
  localparam int unsigned WRED_P_W = 40;
  localparam int unsigned NSUM_W = 10;

  // copies of the request's queue, one per group of first-stage loads
  localparam int unsigned ADM_QID_COPIES = 4;
  localparam int unsigned QCOPY_CHARGE = 0;
  localparam int unsigned QCOPY_CREDIT = 1;
  localparam int unsigned QCOPY_CFG = 2;
  localparam int unsigned QCOPY_PIPE = 3;

  // hypotheses on the two decisions ahead: index [older][younger]
  localparam int unsigned NUM_HYP = 2;

  typedef logic signed [THR_W-1:0] thr_t;
  typedef logic signed [DYN_W-1:0] dyn_t;
  typedef logic [NSUM_W-1:0] nsum_t;
  typedef logic signed [WRED_P_W-1:0] wred_p_t;
  typedef thr_t thr_set_t[NUM_HYP][NUM_HYP];
  typedef nsum_t nsum_set_t[NUM_HYP][NUM_HYP];

  // per-queue counter word, used by the charge and credit RAMs
  typedef struct packed {
    cell_cnt_t onchip;
    cell_cnt_t min;
  } qcnt_t;

  localparam int unsigned QCNT_W = $bits(qcnt_t);

  // cells in dram: every data block holds at most 31 cells
  localparam int unsigned DRAM_CNT_W = DRAM_BLK_W + 5;

  typedef logic [DRAM_CNT_W-1:0] dram_cnt_t;

  // credit word: released cells, and the queue's cells in dram
  typedef struct packed {
    dram_cnt_t dram;
    cell_cnt_t onchip;
    cell_cnt_t min;
  } credit_t;

  localparam int unsigned CREDIT_WORD_W = $bits(credit_t);

  // one change of the credit word, applied the cycle after its read
  typedef struct packed {
    qid_t qid;
    cell_cnt_t cells;
    cell_cnt_t min_cells;
    logic reserve;
    logic dram_clear;
    logic dram_sub;
    cell_cnt_t dram_cells;
  } credit_op_t;

  // one slot of the decision pipeline
  typedef struct packed {
    logic valid;
    logic cnt_rd;
    adm_req_t req;
  } slot_t;

  // decision as kept for bypass and counter update
  typedef struct packed {
    logic valid;
    logic admit;
    charge_e charge;
    logic class_charge;
    qid_t qid;
    pool_t pool;
    pkt_cells_t cells;
    qcnt_t charge_new;
  } dec_info_t;

endpackage
