package sht_qm_pkg;

  import sht_pkg::*;

  localparam int unsigned PKT_CNT_W = 17;
  localparam int unsigned NUM_SLOTS = 2;

  // copies of the launch per group of read ports of the dequeue side
  localparam int unsigned LAUNCH_COPIES = 5;
  localparam int unsigned COPY_STATE = 0;
  localparam int unsigned COPY_VIEW = 1;
  localparam int unsigned COPY_FIRST = 2;
  localparam int unsigned COPY_SECOND = 3;
  localparam int unsigned COPY_NEXT = 4;

  typedef logic [PKT_CNT_W-1:0] pkt_cnt_t;

  // enqueue-side and dequeue-side operations
  typedef enum logic [2:0] {
    ENQ_INGRESS = 3'd0,
    ENQ_REFILL  = 3'd1,
    ENQ_SPLICE  = 3'd2,
    ENQ_CLOSE   = 3'd3,
    ENQ_ABANDON = 3'd4
  } enq_op_e;

  typedef enum logic {
    DEQ_LAUNCH = 1'b0,
    DEQ_SPILL_POP = 1'b1
  } deq_op_e;

  typedef struct packed {
    pkt_bytes_t bytes;
    pkt_cells_t cells;
  } pkt_size_t;

  // a descriptor with the size the scheduler and the totals need, and the class
  // that a spill pop checks
  typedef struct packed {
    desc_id_t  id;
    pkt_size_t size;
    iclass_t   iclass;
    logic      lossless;
  } desc_ref_t;

  // H and T of a queue are held in two list slots, and h_slot names the one
  // that is H; a splice into an empty H only swaps the roles

  // one slot as written by the enqueue side; epoch flips when a splice empties it
  typedef struct packed {
    logic epoch;
    desc_ref_t first;
    desc_id_t tail;
    pkt_cnt_t enq;
    cell_cnt_t cells_in;
  } enq_slot_t;

  typedef struct packed {
    mig_state_e mig;
    logic h_slot;
    enq_slot_t [NUM_SLOTS-1:0] slot;
  } enq_state_t;

  // one slot as written by the dequeue side; head and next are trusted only
  // while epoch matches the enqueue side
  typedef struct packed {
    logic epoch;
    logic head_valid;
    logic next_valid;
    desc_ref_t head;
    pkt_cnt_t deq;
    cell_cnt_t cells_out;
  } deq_slot_t;

  typedef struct packed {deq_slot_t [NUM_SLOTS-1:0] slot;} deq_state_t;

  // copy of the enqueue state kept by the dequeue side
  typedef struct packed {
    logic h_slot;
    logic [NUM_SLOTS-1:0] epoch;
    pkt_cnt_t [NUM_SLOTS-1:0] enq;
    cell_cnt_t [NUM_SLOTS-1:0] cells_in;
  } enq_view_t;

  // copy of the dequeue state kept by the enqueue side, with the next two
  // counts so that emptiness is an equality
  typedef struct packed {
    logic epoch;
    logic head_valid;
    desc_ref_t head;
    pkt_cnt_t deq;
    pkt_cnt_t deq_plus_one;
    pkt_cnt_t deq_plus_two;
    cell_cnt_t cells_out;
  } deq_view_slot_t;

  typedef struct packed {deq_view_slot_t [NUM_SLOTS-1:0] slot;} deq_view_t;

  localparam enq_state_t ENQ_STATE_CLEAR = '{mig: MIG_NORMAL, default: '0};
  localparam deq_view_slot_t DEQ_VIEW_SLOT_CLEAR = '{
      deq_plus_one: PKT_CNT_W'(1),
      deq_plus_two: PKT_CNT_W'(2),
      default: '0
  };
  localparam deq_view_t DEQ_VIEW_CLEAR = '{slot: '{DEQ_VIEW_SLOT_CLEAR, DEQ_VIEW_SLOT_CLEAR}};

endpackage
