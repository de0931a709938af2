// constants are read only where the spill engine is instantiated
/* verilator lint_off UNUSEDPARAM */
package sht_spill_pkg;

  import sht_pkg::*;

  localparam int unsigned RING_SLOTS = 6;
  localparam int unsigned RING_W = 3;
  localparam int unsigned BLOCK_CELLS = DRAM_BLOCK_SLOTS - 1;
  localparam int unsigned SLOT_W = $clog2(DRAM_BLOCK_SLOTS);
  localparam int unsigned SLOT_ENTRY_W = 15;
  localparam int unsigned TRACK_DEPTH = MAX_WRITE_BURSTS / 4;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH);
  localparam int unsigned INFLIGHT_W = TRACK_W + 2;
  localparam int unsigned WD_W = DRAM_BLK_W + 1;
  localparam int unsigned GROUP_BITS = 32;
  localparam int unsigned NUM_GROUPS = NUM_QUEUES / GROUP_BITS;

  // chain position of a popped packet, with the link of its pair while half is set
  typedef struct packed {
    pair_t pair;
    logic  half;
    pair_t link;
  } chain_t;

  // packet fields repeated in every slot entry
  typedef struct packed {
    logic mark;
    logic err;
    iclass_t iclass;
  } pkt_info_t;

  // charge of a popped packet, released as its cells are read
  typedef struct packed {
    logic  min;
    pool_t pool;
  } owed_t;

  // a popped packet waiting for the walk
  typedef struct packed {
    pair_t head;
    pkt_cells_t cells;
    pkt_info_t info;
  } popped_t;

  localparam int unsigned POPPED_DEPTH = 4;
  localparam int unsigned POPPED_CNT_W = $clog2(POPPED_DEPTH + 1);

  // per-queue segment state, ring[0] is the next block to fill
  typedef struct packed {
    cell_cnt_t t_cells;
    pkt_cells_t unstaged;
    chain_t chain;
    pkt_info_t info;
    owed_t owed;
    dram_blk_t [RING_SLOTS-1:0] ring;
    logic [RING_W-1:0] ring_n;
    logic broken;
    logic [WD_W-1:0] wd;
    logic [INFLIGHT_W-1:0] inflight;
    cell_cnt_t pkts;
  } qstate_t;

  localparam int unsigned QSTATE_W = $bits(qstate_t);

  typedef enum logic [2:0] {
    OP_EVT = 3'd0,
    OP_LOAD = 3'd1,
    OP_STORE = 3'd2,
    OP_ABANDON = 3'd3,
    OP_SEG_INIT = 3'd4,
    OP_WRITTEN = 3'd5,
    OP_DONE = 3'd6,
    OP_CLEAR = 3'd7
  } op_e;

  // turn end: fields owned by the turn, and deltas for the shared counts
  typedef struct packed {
    pkt_cells_t unstaged;
    chain_t chain;
    pkt_info_t info;
    owed_t owed;
    dram_blk_t [RING_SLOTS-1:0] ring;
    logic [RING_W-1:0] ring_n;
    logic broken;
    cell_cnt_t t_popped;
    cell_cnt_t pkts_popped;
    logic handed;
  } turn_store_t;

  // a block handed to the writer
  typedef struct packed {
    qid_t qid;
    dram_blk_t blk;
    logic buffer;
    logic [SLOT_W-1:0] count;
  } blk_job_t;

  function automatic logic [SLOT_ENTRY_W-1:0] slot_entry(logic eop, logic [5:0] last_bytes,
                                                         pkt_info_t info);
    return {info.iclass, info.err, info.mark, eop ? last_bytes : 6'd0, eop};
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
