package sht_refill_pkg;

  import sht_pkg::*;

  localparam int unsigned BEAT_W = $clog2(DRAM_BURST_BEATS);
  localparam int unsigned BURST_W = 2;
  localparam int unsigned BLOCK_CNT_W = DRAM_BLK_W + 1;
  localparam int unsigned INFL_W = 8;
  localparam int unsigned NB_W = 5;
  localparam int unsigned SLOT_ENTRY_W = 15;
  // reads are withdrawn on a header abandon request, an abandon or a failed write
  localparam int unsigned CANCEL_SRC = 3;

  // read by the refill modules only, so a build that leaves refill out has them unread
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned TAG_W = $clog2(MAX_READ_TAGS);
  localparam int unsigned HDR_W = 497;
  localparam int unsigned BURST_ENTRIES_W = SLOT_ENTRY_W * DRAM_BURST_BEATS;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned BLOCK_BURSTS = DRAM_BLOCK_SLOTS / DRAM_BURST_BEATS;
  // COUNT and the slot entries of bursts 1 to 3, kept per queue from the commit of burst 0
  localparam int unsigned HDR_REST_W = COUNT_W + (BLOCK_BURSTS - 1) * BURST_ENTRIES_W;
  /* verilator lint_on UNUSEDPARAM */

  // per-queue issue state, one RAM word
  typedef struct packed {
    logic active;
    logic [NB_W-1:0] bursts;
    logic [INFL_W-1:0] infl;
    rd_tag_t tail_tag;
    dram_blk_t [BLK_AHEAD-1:0] ring;
    logic [1:0] ring_head;
    logic [2:0] ring_count;
    dram_blk_t cur_blk;
    logic [BURST_W-1:0] burst;
    logic [BLOCK_CNT_W-1:0] written;
  } qstate_t;

  // Per-queue state of the packet being committed. The appended count runs modulo
  // 2^17 from the last abandon and is subtracted from the spill engine's pop count.
  typedef struct packed {
    cell_cnt_t appended;
    logic open;
    pkt_cells_t cells;
    pair_t head;
    logic prev_valid;
    pair_t prev;
    logic pend_valid;
    cell_id_t pend;
    logic err;
  } cstate_t;

  typedef enum logic [2:0] {
    QOP_SEG = 3'd0,
    QOP_WRITTEN = 3'd1,
    QOP_EVAL = 3'd2,
    QOP_ISSUE = 3'd3,
    QOP_DONE = 3'd4,
    QOP_ABANDON = 3'd5
  } qop_e;

  // a committed burst handed back to the issue side
  typedef struct packed {
    qid_t qid;
    rd_tag_t tag;
    logic [BURST_W-1:0] burst;
    logic [3:0] cells;
    logic ahead_valid;
    dram_blk_t ahead_blk;
    logic eop_seen;
    logic open_after;
  } done_t;

  // burst handed to the tag table and the read address queue
  typedef struct packed {
    qid_t qid;
    rd_tag_t tag;
    logic [BURST_W-1:0] burst;
    dram_blk_t blk;
    logic head;
    rd_tag_t prev_tag;
  } issue_t;

  typedef enum logic [1:0] {
    LAND_DROP = 2'd0,
    LAND_HDR  = 2'd1,
    LAND_CELL = 2'd2
  } land_e;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    rd_tag_t tag;
    logic [BEAT_W-1:0] beat;
    land_e kind;
    logic err;
  } land_t;

  // cell recorded for a tag and beat
  typedef struct packed {
    logic err;
    cell_id_t id;
  } landed_t;

endpackage
