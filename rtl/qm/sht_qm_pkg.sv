package sht_qm_pkg;

  import sht_pkg::*;

  localparam int unsigned PKT_CNT_W = 17;
  localparam int unsigned QBYTES_W = 24;

  typedef logic [PKT_CNT_W-1:0] pkt_cnt_t;
  typedef logic [QBYTES_W-1:0] qbytes_t;

  // enqueue-side and dequeue-side operations
  typedef enum logic [1:0] {
    ENQ_INGRESS = 2'd0,
    ENQ_REFILL  = 2'd1,
    ENQ_SPLICE  = 2'd2
  } enq_op_e;

  typedef enum logic {
    DEQ_LAUNCH = 1'b0,
    DEQ_SPILL_POP = 1'b1
  } deq_op_e;

  typedef struct packed {
    pkt_bytes_t bytes;
    pkt_cells_t cells;
  } pkt_size_t;

  // a descriptor with the size the scheduler and the totals need
  typedef struct packed {
    desc_id_t  id;
    pkt_size_t size;
  } desc_ref_t;

  // queue state written only by the enqueue side
  typedef struct packed {
    mig_state_e mig;
    desc_id_t h_tail;
    pkt_cnt_t h_enq;
    desc_id_t t_tail;
    pkt_cnt_t t_enq;
    cell_cnt_t cells_in;
    qbytes_t bytes_in;
  } enq_state_t;

  // queue state written only by the dequeue side
  typedef struct packed {
    logic h_head_valid;
    logic h_next_valid;
    desc_ref_t h_head;
    pkt_cnt_t h_deq;
    desc_id_t t_head;
    pkt_cnt_t t_deq;
    cell_cnt_t cells_out;
    qbytes_t bytes_out;
  } deq_state_t;

  // the enqueue side compares against the count and its next two values
  typedef struct packed {
    pkt_cnt_t h_deq;
    pkt_cnt_t h_deq_plus_one;
    pkt_cnt_t h_deq_plus_two;
    pkt_cnt_t t_deq;
  } deq_count_t;

  localparam enq_state_t ENQ_STATE_CLEAR = '{mig: MIG_NORMAL, default: '0};
  localparam deq_count_t DEQ_COUNT_CLEAR = '{
      h_deq_plus_one: PKT_CNT_W'(1),
      h_deq_plus_two: PKT_CNT_W'(2),
      default: '0
  };

endpackage
