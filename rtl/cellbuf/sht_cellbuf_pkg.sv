package sht_cellbuf_pkg;

  import sht_pkg::pair_t, sht_pkg::refcnt_t, sht_pkg::LAST_BYTES_W;

  localparam int unsigned DQ_TAG_W = 4;

  // late select and read ports
  localparam int unsigned NUM_CANDS = 6;
  localparam int unsigned NUM_RD_PORTS = 3;
  localparam int unsigned RD_DQ0 = 0;
  localparam int unsigned RD_DQ1 = 1;
  localparam int unsigned RD_SPILL = 2;

  localparam int unsigned SPILL_QUEUE_DEPTH = 3;

  // count word of every cell, eop on the last cell of a packet
  typedef struct packed {
    logic eop;
    logic [LAST_BYTES_W-1:0] last_bytes;
    refcnt_t refcnt;
  } cell_state_t;

  localparam int unsigned STATE_W = $bits(cell_state_t);

  // spill read metadata, with the link held by the first cell of a pair
  typedef struct packed {
    pair_t next;
    logic eop;
    logic [LAST_BYTES_W-1:0] last_bytes;
  } cell_link_t;

endpackage
