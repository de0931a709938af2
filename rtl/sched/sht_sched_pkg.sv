package sht_sched_pkg;
  import sht_pkg::*;

  localparam int unsigned ECLASS_W = $clog2(NUM_ECLASS);
  localparam int unsigned DEFICIT_W = 18;
  localparam int unsigned QBYTES_W = QUANTUM_W + 1;
  localparam int unsigned RATE_W = 24;
  localparam int unsigned BUCKET_W = 42;
  localparam int unsigned FRACTION_W = 16;
  localparam int unsigned CREDIT_S_W = CREDIT_W + 2;

  // egress window, in beats launched and not yet sent
  localparam int unsigned EG_WINDOW_BEATS = 16;
  localparam int unsigned EG_PASS_BEATS = 8;
  localparam int unsigned WINDOW_W = 8;

  typedef logic [ECLASS_W-1:0] eclass_t;
  typedef logic [DEFICIT_W-1:0] deficit_t;
  typedef logic [QBYTES_W-1:0] qbytes_t;
  typedef logic signed [BUCKET_W-1:0] bucket_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic signed [CREDIT_S_W-1:0] credit_t;

  typedef enum logic [2:0] {
    VISIT_NONE   = 3'd0,
    VISIT_STRICT = 3'd1,
    VISIT_SLOW   = 3'd2,
    VISIT_COVER  = 3'd3,
    VISIT_ROUND  = 3'd4
  } visit_e;

  // a quantum of 0 stands for 65,536 bytes
  function automatic qbytes_t quantum_bytes(logic [QUANTUM_W-1:0] quantum);
    return (quantum == '0) ? qbytes_t'(1 << QUANTUM_W) : qbytes_t'(quantum);
  endfunction

  // covers every packet after one quantum, from a deficit of zero
  function automatic logic quantum_big(logic [QUANTUM_W-1:0] quantum);
    return quantum == '0 || quantum >= QUANTUM_W'(MAX_PKT_BYTES);
  endfunction

  // the packet's beats are at most the credits, compared as bytes against credits times 128
  function automatic logic credit_covers(pkt_bytes_t bytes, credit_t credit);
    return !credit[CREDIT_S_W-1]
        && (CREDIT_S_W + 7)'(bytes) <= (CREDIT_S_W + 7)'({credit, 7'd0});
  endfunction

endpackage
