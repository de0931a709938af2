package sht_pkg;

  // block sizes
  localparam int unsigned NUM_PORTS = 6;
  localparam int unsigned NUM_PRIOS = 8;
  localparam int unsigned NUM_ICLASS = NUM_PORTS * NUM_PRIOS;
  localparam int unsigned NUM_ECLASS = NUM_PORTS * NUM_PRIOS;
  localparam int unsigned NUM_QUEUES = 1024;
  localparam int unsigned NUM_POOLS = 4;
  localparam int unsigned NUM_WRED_PROFILES = 4;
  localparam int unsigned NUM_MCAST_GROUPS = 256;
  localparam int unsigned MAX_COPIES = 7;

  // cell buffer
  localparam int unsigned NUM_BANKS = 32;
  localparam int unsigned BANK_ROWS = 2048;
  localparam int unsigned NUM_CELLS = NUM_BANKS * BANK_ROWS;
  localparam int unsigned CELL_BYTES = 64;
  localparam int unsigned CELL_DATA_W = CELL_BYTES * 8;
  localparam int unsigned NUM_DESC = 65536;

  // packets
  localparam int unsigned MIN_PKT_BYTES = 64;
  localparam int unsigned MAX_PKT_BYTES = 9216;
  localparam int unsigned MAX_PKT_CELLS = MAX_PKT_BYTES / CELL_BYTES;
  localparam int unsigned MAX_PKT_BEATS = MAX_PKT_CELLS / 2;

  // stream buses
  localparam int unsigned BEAT_DATA_W = 1024;
  localparam int unsigned BEAT_KEEP_W = BEAT_DATA_W / 8;
  localparam int unsigned BEAT_BYTES = BEAT_DATA_W / 8;

  // dram master
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_ID_W = 7;
  localparam int unsigned DRAM_BLOCK_BYTES = 2048;
  localparam int unsigned DRAM_BURST_BEATS = 8;
  localparam int unsigned DRAM_BLOCK_SLOTS = 32;
  localparam int unsigned MAX_WRITE_BURSTS = 32;
  localparam int unsigned MAX_READ_TAGS = 64;
  localparam int unsigned DRAM_BLK_W = 20;

  // apb
  localparam int unsigned APB_ADDR_W = 20;
  localparam int unsigned APB_DATA_W = 32;

  // widths
  localparam int unsigned PORT_W = 3;
  localparam int unsigned PRIO_W = 3;
  localparam int unsigned ICLASS_W = 6;
  localparam int unsigned QID_W = 10;
  localparam int unsigned POOL_W = 2;
  localparam int unsigned WRED_W = 2;
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned COPY_W = 3;
  localparam int unsigned BANK_W = 5;
  localparam int unsigned ROW_W = 11;
  localparam int unsigned CELL_W = BANK_W + ROW_W;
  localparam int unsigned DESC_W = 16;
  localparam int unsigned PKT_BYTES_W = 14;
  localparam int unsigned PKT_CELLS_W = 8;
  localparam int unsigned PKT_BEATS_W = 7;
  localparam int unsigned CELL_CNT_W = 17;
  localparam int unsigned REFCNT_W = 3;
  localparam int unsigned LAST_BYTES_W = 7;
  localparam int unsigned CREDIT_W = 16;
  localparam int unsigned QUANTUM_W = 16;
  localparam int unsigned ALPHA_W = 4;

  // fixed latencies seen between units
  localparam int unsigned ADM_LAT = 4;
  localparam int unsigned REL_LAT_MAX = 8;
  localparam int unsigned CB_LINK_LAT = 2;
  localparam int unsigned CB_RD_LAT = 3;
  localparam int unsigned QM_EVT_LAT = 2;
  localparam int unsigned QM_LAUNCH_LAT = 4;
  localparam int unsigned RELAUNCH_GAP = 3;
  localparam int unsigned XOFF_LAT_MAX = 8;
  localparam int unsigned MCAST_TABLE_LAT = 1;
  localparam int unsigned UCAST_DEC_OFFSET = 1;
  localparam int unsigned MCAST_DEC_OFFSET = 2;
  localparam int unsigned LAUNCH_EG_MIN = 9;
  localparam int unsigned LAUNCH_EG_MAX = 13;

  // apb windows
  localparam logic [APB_ADDR_W-1:0] APB_QCFG_BASE = 20'h1_0000;
  localparam logic [APB_ADDR_W-1:0] APB_QSTAT_BASE = 20'h2_0000;
  localparam logic [APB_ADDR_W-1:0] APB_MCAST_BASE = 20'h3_0000;
  localparam logic [APB_ADDR_W-1:0] APB_STATS_BASE = 20'h4_0000;
  localparam logic [31:0] BLOCK_ID = 32'h5348_5401;
  localparam logic [15:0] LFSR_SEED = 16'hACE1;

  typedef logic [PORT_W-1:0] port_t;
  typedef logic [PRIO_W-1:0] prio_t;
  typedef logic [ICLASS_W-1:0] iclass_t;
  typedef logic [QID_W-1:0] qid_t;
  typedef logic [POOL_W-1:0] pool_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [DESC_W-1:0] desc_id_t;
  typedef logic [PKT_BYTES_W-1:0] pkt_bytes_t;
  typedef logic [PKT_CELLS_W-1:0] pkt_cells_t;
  typedef logic [PKT_BEATS_W:0] pkt_beats_t;
  typedef logic [CELL_CNT_W-1:0] cell_cnt_t;
  typedef logic [REFCNT_W-1:0] refcnt_t;

  typedef struct packed {
    bank_t bank;
    row_t  row;
  } cell_id_t;

  // two cells of one beat; c1 is meaningless when two is low
  typedef struct packed {
    logic two;
    cell_id_t c1;
    cell_id_t c0;
  } pair_t;

  // where admission charged a copy
  typedef enum logic [1:0] {
    CHG_MIN = 2'd0,
    CHG_POOL = 2'd1,
    CHG_HDRM = 2'd2,
    CHG_REFILL = 2'd3
  } charge_e;

  typedef enum logic [1:0] {
    DEC_DROP  = 2'd0,
    DEC_ADMIT = 2'd1,
    DEC_MARK  = 2'd2
  } decision_e;

  typedef enum logic [2:0] {
    DROP_NONE   = 3'd0,
    DROP_DESC   = 3'd1,
    DROP_POOL   = 3'd2,
    DROP_THRESH = 3'd3,
    DROP_WRED   = 3'd4,
    DROP_HDRM   = 3'd5,
    DROP_BUFFER = 3'd6
  } drop_reason_e;

  typedef enum logic [1:0] {
    MIG_NORMAL   = 2'd0,
    MIG_SPILLING = 2'd1,
    MIG_CLOSING  = 2'd2
  } mig_state_e;

  // ingress tuser, sampled on the first beat
  typedef struct packed {
    logic ecn_capable;
    pkt_bytes_t length;
    logic [GROUP_W-1:0] group;
    logic mcast;
    qid_t qid;
    prio_t prio;
    port_t port;
  } in_user_t;

  localparam int unsigned IN_USER_W = $bits(in_user_t);

  typedef struct packed {
    logic err;
    logic mark;
    qid_t qid;
  } eg_user_t;

  localparam int unsigned EG_USER_W = $bits(eg_user_t);

  // packet descriptor held by the queue manager
  typedef struct packed {
    pair_t head;
    pkt_bytes_t bytes;
    pkt_cells_t cells;
    iclass_t iclass;
    pool_t pool;
    charge_e charge;
    logic lossless;
    logic mark;
    logic err;
    logic mcast;
    logic class_last;
  } desc_t;

  localparam int unsigned DESC_DATA_W = $bits(desc_t);

  // one admission request per copy
  typedef struct packed {
    qid_t qid;
    iclass_t iclass;
    pkt_cells_t cells;
    pkt_bytes_t bytes;
    logic ecn_capable;
    logic first_copy;
    logic last_copy;
  } adm_req_t;

  // spill: lossy copy, spill enabled for the queue, occupancy after it above SPILL_TH
  typedef struct packed {
    decision_e decision;
    drop_reason_e reason;
    charge_e charge;
    pool_t pool;
    logic lossless;
    logic spill;
  } adm_dec_t;

  // release of one packet's charges, also used for discards; spill marks a spill pop
  typedef struct packed {
    qid_t qid;
    iclass_t iclass;
    pool_t pool;
    charge_e charge;
    pkt_cells_t cells;
    logic lossless;
    logic class_release;
    logic desc;
    logic spill;
  } adm_rel_t;

  // one request per packet from ingress to replication
  typedef struct packed {
    logic mcast;
    logic [GROUP_W-1:0] group;
    qid_t qid;
    iclass_t iclass;
    pkt_cells_t cells;
    pkt_bytes_t bytes;
    logic ecn_capable;
  } pkt_req_t;

  // outcome of a packet once every copy is decided; copies is the reference count
  typedef struct packed {
    logic admit;
    refcnt_t copies;
  } pkt_dec_t;

  // written packet, expanded by replication into one enqueue per admitted copy
  typedef struct packed {
    pair_t head;
    pkt_bytes_t bytes;
    pkt_cells_t cells;
    pkt_cells_t unused_cells;
    iclass_t iclass;
    logic err;
    refcnt_t copies;
  } pkt_end_t;

  // class release of a multicast packet, sent when its last copy leaves
  typedef struct packed {
    iclass_t iclass;
    pkt_cells_t cells;
  } cls_rel_t;

  // beat held by ingress until its decision is known
  typedef struct packed {
    logic [BEAT_DATA_W-1:0] data;
    logic sop;
    logic eop;
    logic discard;
    logic two;
    logic [LAST_BYTES_W-1:0] last_bytes;
    logic err;
    pkt_bytes_t bytes;
    pkt_cells_t cells;
    pkt_cells_t unused_cells;
    iclass_t iclass;
  } ing_beat_t;

  // enqueue into the queue manager; spill is the admission flag of the copy
  typedef struct packed {
    qid_t  qid;
    logic  spill;
    desc_t desc;
  } qm_enq_t;

  // queue state after an operation, towards the scheduler and refill
  typedef struct packed {
    qid_t qid;
    logic backlog;
    pkt_bytes_t head_bytes;
    cell_cnt_t h_cells;
  } qm_evt_t;

  // launched packet towards dequeue
  typedef struct packed {
    qid_t  qid;
    port_t port;
    desc_t desc;
  } launch_t;

  // migration between units
  typedef logic [DRAM_BLK_W-1:0] dram_blk_t;
  typedef logic [$clog2(MAX_READ_TAGS)-1:0] rd_tag_t;
  typedef logic [$clog2(MAX_WRITE_BURSTS)-1:0] wr_slot_t;
  typedef logic [$clog2(DRAM_BURST_BEATS+1)-1:0] burst_cells_t;

  localparam int unsigned BLK_AHEAD = 4;
  localparam int unsigned LANDING_RESERVE = 160;
  localparam int unsigned REFILL_BURSTS_MAX = 16;
  localparam logic [AXI_ID_W-1:0] AXI_RING_ID = AXI_ID_W'(64);

  // queue manager to spill engine, one per migration change or T append
  typedef enum logic [2:0] {
    MEV_T_APPEND = 3'd0,
    MEV_START = 3'd1,
    MEV_RESPILL = 3'd2,
    MEV_CLOSED = 3'd3,
    MEV_SPLICED = 3'd4,
    MEV_SPLICE_REFUSED = 3'd5
  } mig_evt_e;

  typedef struct packed {
    mig_evt_e kind;
    qid_t qid;
    pkt_cells_t cells;
    logic lossless;
  } mig_evt_t;

  // spill engine to queue manager, enqueue side
  typedef enum logic [1:0] {
    MCMD_CLOSE   = 2'd0,
    MCMD_SPLICE  = 2'd1,
    MCMD_ABANDON = 2'd2
  } mig_cmd_e;

  typedef struct packed {
    mig_cmd_e kind;
    qid_t qid;
  } mig_cmd_t;

  // spill engine to queue manager, dequeue side: pop the head of T if it fits the room
  typedef struct packed {
    qid_t qid;
    pkt_cells_t room;
  } sp_req_t;

  // answer to every pop, from the write stage
  typedef struct packed {
    qid_t qid;
    logic taken;
    logic stopped;
    logic empty;
    logic lossless;
    pkt_cells_t cells;
  } sp_ack_t;

  // descriptor of a taken pop
  typedef struct packed {
    qid_t  qid;
    desc_t desc;
  } sp_resp_t;

  // spill engine to refill: the first blocks of a new segment
  typedef struct packed {
    qid_t qid;
    dram_blk_t [BLK_AHEAD-1:0] blocks;
  } seg_start_t;

  // cells of popped copies that the spill engine read for one block, by charge
  localparam int unsigned SPILL_REL_W = 10;

  typedef logic [SPILL_REL_W-1:0] spill_rel_cnt_t;

  typedef struct packed {
    qid_t qid;
    spill_rel_cnt_t cells;
    spill_rel_cnt_t min_cells;
    spill_rel_cnt_t [NUM_POOLS-1:0] pool_cells;
  } spill_rel_t;

  // refill and spill to admission
  typedef enum logic [1:0] {
    RFE_RESERVE = 2'd0,
    RFE_COMMIT  = 2'd1,
    RFE_CLASS   = 2'd2,
    RFE_ABANDON = 2'd3
  } rf_evt_e;

  // reserve: cells = r, loan; commit: cells = r - m, landed = m, pkts = a;
  // class: iclass, landed = cells of that class; abandon: big = refill cells of q
  typedef struct packed {
    rf_evt_e kind;
    qid_t qid;
    iclass_t iclass;
    burst_cells_t cells;
    burst_cells_t landed;
    burst_cells_t pkts;
    logic loan;
    cell_cnt_t big;
  } rf_evt_t;

  // read ports of the active per-queue configuration, one per client
  localparam int unsigned NUM_QCFG_RD = 5;
  localparam int unsigned QRD_ADMIT = 0;
  localparam int unsigned QRD_SPILL = 1;
  localparam int unsigned QRD_REFILL = 2;
  localparam int unsigned QRD_ARB = 3;
  localparam int unsigned QRD_SCHED = 4;

  // queue chosen by the DRAM arbiter
  typedef struct packed {qid_t qid;} dram_grant_t;

  // active configuration held in flops
  typedef struct packed {
    logic [15:0] xoff;
    logic [15:0] xon;
    logic [15:0] headroom;
  } iclass_cfg_t;

  typedef struct packed {
    qid_t qbase;
    logic [QID_W:0] qcount;
    logic strict;
    logic shaper_en;
    logic [QUANTUM_W-1:0] quantum;
    logic [23:0] cir;
    logic [23:0] pir;
    logic [23:0] cbs;
    logic [23:0] pbs;
  } eclass_cfg_t;

  typedef struct packed {
    logic strict;
    logic shaper_en;
    logic [QUANTUM_W-1:0] quantum;
    logic [CREDIT_W-1:0] credit_init;
    logic [23:0] cir;
    logic [23:0] pir;
    logic [23:0] cbs;
    logic [23:0] pbs;
  } port_cfg_t;

  typedef struct packed {
    logic [15:0] min_th;
    logic [15:0] max_th;
    logic [15:0] slope;
  } wred_cfg_t;

  typedef struct packed {
    logic dyn_thresh;
    logic ecn_mode;
    logic spill_en;
    logic [CELL_CNT_W-1:0] desc_reserve;
    logic [AXI_ADDR_W-1:0] dram_base;
    logic [DRAM_BLK_W:0] dram_blocks;
    logic [NUM_PRIOS*POOL_W-1:0] prio_pool;
    logic [NUM_POOLS-1:0][CELL_CNT_W-1:0] pool_size;
    logic [NUM_PORTS-1:0][NUM_PRIOS-1:0] lossless;
  } glb_cfg_t;

  // per-queue configuration, read by admission from the active bank
  typedef struct packed {
    logic [15:0] min_cells;
    logic [15:0] limit_cells;
    logic signed [ALPHA_W-1:0] alpha;
    logic [WRED_W-1:0] wred_profile;
    logic wred_en;
    logic spill_en;
    logic strict;
    logic [QUANTUM_W-1:0] quantum;
    logic [15:0] spill_th;
    logic [15:0] spill_exit;
    logic [15:0] refill_target;
    logic [7:0] dram_weight;
  } qcfg_t;

  function automatic iclass_t iclass_of(port_t port, prio_t prio);
    return iclass_t'({port, prio});
  endfunction

  function automatic pkt_cells_t cells_of(pkt_bytes_t bytes);
    return pkt_cells_t'((bytes + PKT_BYTES_W'(CELL_BYTES - 1)) >> 6);
  endfunction

  function automatic pkt_beats_t beats_of(pkt_bytes_t bytes);
    return pkt_beats_t'((bytes + PKT_BYTES_W'(BEAT_BYTES - 1)) >> 7);
  endfunction

endpackage
