package sht_mcast_pkg;
  import sht_pkg::*;

  // admitted copy waiting for its packet end
  typedef struct packed {
    qid_t qid;
    logic spill;
    pool_t pool;
    charge_e charge;
    logic lossless;
    logic mark;
  } copy_t;

endpackage
