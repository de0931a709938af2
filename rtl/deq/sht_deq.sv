module sht_deq
  import sht_pkg::*;
#(
    parameter int unsigned LAUNCH_LAT = 4,
    parameter int unsigned RES_DEPTH = 8,
    parameter int unsigned SKID_DEPTH = 5,
    localparam int unsigned TAG_W = 4
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_sched_launch_valid,
    input  port_t                        i_sched_launch_port,
    output logic                         o_ready,
    output logic                         o_beat_sent,
    input  logic                         i_launch_valid,
    input  launch_t                      i_launch,
    output logic                         o_dqr_valid,
    input  logic                         i_dqr_ready,
    output pair_t                        o_dqr_pair,
    output logic       [      TAG_W-1:0] o_dqr_tag,
    input  logic                         i_dqd_valid,
    input  logic       [BEAT_DATA_W-1:0] i_dqd_data,
    input  logic       [      TAG_W-1:0] i_dqd_tag,
    input  logic                         i_dql_valid,
    input  pair_t                        i_dql_next,
    output logic                         o_eg_tvalid,
    input  logic                         i_eg_tready,
    output logic       [BEAT_DATA_W-1:0] o_eg_tdata,
    output logic       [BEAT_KEEP_W-1:0] o_eg_tkeep,
    output logic                         o_eg_tlast,
    output port_t                        o_eg_tdest,
    output eg_user_t                     o_eg_tuser,
    output logic                         o_pkt_valid,
    output qid_t                         o_pkt_qid,
    output pkt_bytes_t                   o_pkt_bytes
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned SEQ_W = TAG_W - 1;
  localparam int unsigned REM_W = $clog2(BEAT_BYTES);
  localparam int unsigned SKID_CW = $clog2(SKID_DEPTH + 1);
  localparam int unsigned STORE_DEPTH = SKID_DEPTH - 1;
  localparam int unsigned STORE_CW = $clog2(STORE_DEPTH + 1);
  localparam int unsigned FLIGHT_W = $clog2(CB_RD_LAT + 1);

  // what travels with a read and waits in the skid store
  typedef struct packed {
    logic last;
    logic [REM_W-1:0] rem;
    port_t port;
    eg_user_t user;
    pkt_bytes_t bytes;
  } beat_meta_t;

  localparam int unsigned META_W = $bits(beat_meta_t);

  // walking slots
  logic [SLOTS-1:0] busy_r;
  logic [SLOTS-1:0] busy_nxt;
  port_t port_r[SLOTS];
  port_t port_nxt[SLOTS];
  eg_user_t user_r[SLOTS];
  eg_user_t user_nxt[SLOTS];
  pkt_bytes_t bytes_r[SLOTS];
  pkt_bytes_t bytes_nxt[SLOTS];
  pkt_beats_t left_r[SLOTS];
  pkt_beats_t left_nxt[SLOTS];
  pair_t link_r[SLOTS];
  pair_t link_nxt[SLOTS];
  logic [SLOTS-1:0] link_valid_r;
  logic [SLOTS-1:0] link_valid_nxt;
  logic [SLOTS-1:0] wait_r;
  logic [SLOTS-1:0] wait_nxt;
  logic [SLOTS-1:0] behind_r;
  logic [SLOTS-1:0] behind_nxt;
  logic [SLOTS-1:0] unstarted_r;
  logic [SLOTS-1:0] unstarted_nxt;
  logic older_slot_r;
  logic older_slot;

  // descriptor queue head
  logic resv_ready;
  logic head_valid;
  port_t head_port;
  pair_t head_pair;
  pkt_bytes_t head_bytes;
  pkt_beats_t head_beats;
  eg_user_t head_user;
  logic take;
  logic take_slot;
  logic head_behind;

  // read issue
  logic [SLOTS-1:0] return_hit;
  logic [SLOTS-1:0] fresh;
  logic [SLOTS-1:0] start_pending;
  logic [SLOTS-1:0] candidate;
  pair_t cand_pair[SLOTS];
  pkt_beats_t cand_left[SLOTS];
  eg_user_t cand_user[SLOTS];
  pkt_bytes_t cand_bytes[SLOTS];
  port_t cand_port[SLOTS];
  logic space_ok;
  logic issue_slot;
  logic accept;
  logic [SEQ_W-1:0] seq_r;

  // reads in flight, aligned with the cell buffer latency
  logic [CB_RD_LAT-1:0] flight_valid_r;
  logic [TAG_W-1:0] flight_tag_r[CB_RD_LAT];
  beat_meta_t flight_meta_r[CB_RD_LAT];
  beat_meta_t issue_meta;
  logic [FLIGHT_W-1:0] in_flight;
  logic link_last;
  beat_meta_t return_meta;
  logic link_slot;

  // skid store: the egress register and a fifo behind it
  logic skid_pop;
  logic skid_empty;
  logic [SKID_CW-1:0] skid_count;
  logic out_load;
  logic store_push;
  logic store_pop;
  logic [BEAT_DATA_W-1:0] store_data;
  beat_meta_t store_meta;
  logic [STORE_CW-1:0] store_count;
  logic [BEAT_DATA_W-1:0] load_data;
  beat_meta_t load_meta;
  logic [BEAT_KEEP_W-1:0] load_keep;
  logic eg_valid_r;
  logic [BEAT_DATA_W-1:0] eg_data_r;
  logic [BEAT_KEEP_W-1:0] eg_keep_r;
  // the byte remainder has already made the keep mask
  /* verilator lint_off UNUSEDSIGNAL */
  beat_meta_t head_meta;
  /* verilator lint_on UNUSEDSIGNAL */

  // fifo status seen by assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic skid_full;
  logic meta_full;
  logic meta_empty;
  logic [STORE_CW-1:0] meta_count;
  logic [TAG_W-1:0] return_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  logic pkt_valid_r;
  logic beat_sent_r;
  qid_t pkt_qid_r;
  pkt_bytes_t pkt_bytes_r;

  // reservations and descriptors
  sht_deq_resv #(
      .RES_DEPTH (RES_DEPTH),
      .LAUNCH_LAT(LAUNCH_LAT)
  ) u_resv (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reserve_valid(i_sched_launch_valid),
      .i_reserve_port (i_sched_launch_port),
      .o_ready        (resv_ready),
      .i_fill_valid   (i_launch_valid),
      .i_fill         (i_launch),
      .o_head_valid   (head_valid),
      .o_head_port    (head_port),
      .o_head_pair    (head_pair),
      .o_head_bytes   (head_bytes),
      .o_head_beats   (head_beats),
      .o_head_user    (head_user),
      .i_take         (take)
  );

  // the scheduler keeps its own count of beats launched and not yet sent
  assign o_ready = resv_ready;
  assign o_beat_sent = beat_sent_r;

  // slot take
  // the head goes to a free slot even when it cannot read yet, and waits there behind a packet
  // of its own port, so the queue keeps launch order
  always_comb begin
    take = head_valid && !(&busy_r);
    take_slot = busy_r[0];
    head_behind = busy_r[!take_slot] && port_r[!take_slot] == head_port;
    older_slot = take ? !take_slot : older_slot_r;
  end

  // candidates: the queue head, a returned link, or a stored link
  always_comb begin
    in_flight = '0;
    for (int i = 0; i < CB_RD_LAT; i++) begin
      in_flight = in_flight + FLIGHT_W'(flight_valid_r[i]);
    end
    space_ok = (SKID_CW + 1)'(skid_count) + (SKID_CW + 1)'(in_flight) < (SKID_CW + 1)'(SKID_DEPTH);
    link_last = flight_meta_r[CB_LINK_LAT-1].last;
    link_slot = flight_tag_r[CB_LINK_LAT-1][0];
    return_meta = flight_meta_r[CB_RD_LAT-1];
    return_tag = i_dqd_tag;

    for (int s = 0; s < SLOTS; s++) begin
      fresh[s] = take && take_slot == 1'(s);
      return_hit[s] = i_dql_valid && link_slot == 1'(s) && wait_r[s] && !link_last;
      start_pending[s] = fresh[s] || (busy_r[s] && unstarted_r[s]);
      if (fresh[s]) begin
        candidate[s]  = space_ok && !head_behind;
        cand_pair[s]  = head_pair;
        cand_left[s]  = head_beats;
        cand_user[s]  = head_user;
        cand_bytes[s] = head_bytes;
        cand_port[s]  = head_port;
      end else begin
        candidate[s]  = space_ok && busy_r[s] && !behind_r[s] && (link_valid_r[s] || return_hit[s]);
        cand_pair[s]  = link_valid_r[s] ? link_r[s] : i_dql_next;
        cand_left[s]  = left_r[s];
        cand_user[s]  = user_r[s];
        cand_bytes[s] = bytes_r[s];
        cand_port[s]  = port_r[s];
      end
    end

    // A slot can take its packet while the cell buffer holds reads off, and the other slot can
    // take the next one before the first has read. The newer packet then waits, because the
    // alternation alone would let it start first.
    for (int s = 0; s < SLOTS; s++) begin
      if (start_pending[s] && start_pending[1-s] && older_slot != 1'(s)) begin
        candidate[s] = 1'b0;
      end
    end

    // The older packet reads whenever it can, and the newer one takes the cycles it leaves, so a
    // throttled stream is shared in launch order.
    if (&candidate) begin
      issue_slot = older_slot;
    end else begin
      issue_slot = candidate[1];
    end
  end

  assign o_dqr_valid = |candidate;
  assign o_dqr_pair = cand_pair[issue_slot];
  assign o_dqr_tag = {seq_r, issue_slot};
  assign accept = o_dqr_valid && i_dqr_ready;

  always_comb begin
    issue_meta.last  = cand_left[issue_slot] == pkt_beats_t'(1);
    issue_meta.rem   = cand_bytes[issue_slot][REM_W-1:0];
    issue_meta.port  = cand_port[issue_slot];
    issue_meta.user  = cand_user[issue_slot];
    issue_meta.bytes = cand_bytes[issue_slot];
  end

  // slot updates
  always_comb begin
    busy_nxt = busy_r;
    port_nxt = port_r;
    user_nxt = user_r;
    bytes_nxt = bytes_r;
    left_nxt = left_r;
    link_nxt = link_r;
    link_valid_nxt = link_valid_r;
    wait_nxt = wait_r;
    behind_nxt = behind_r;
    unstarted_nxt = unstarted_r;

    for (int s = 0; s < SLOTS; s++) begin
      logic issued;
      logic other_done;
      issued = accept && issue_slot == 1'(s);
      other_done = accept && issue_slot != 1'(s) && cand_left[1-s] == pkt_beats_t'(1);

      // a packet behind one of its own port issues no read before that one has issued its last,
      // so the two never interleave on the egress stream
      if (fresh[s]) begin
        busy_nxt[s] = 1'b1;
        port_nxt[s] = head_port;
        user_nxt[s] = head_user;
        bytes_nxt[s] = head_bytes;
        left_nxt[s] = head_beats;
        link_nxt[s] = head_pair;
        link_valid_nxt[s] = 1'b1;
        wait_nxt[s] = 1'b0;
        behind_nxt[s] = head_behind;
        unstarted_nxt[s] = 1'b1;
      end
      if (other_done) begin
        behind_nxt[s] = 1'b0;
      end

      if (return_hit[s]) begin
        wait_nxt[s] = 1'b0;
        link_nxt[s] = i_dql_next;
        link_valid_nxt[s] = 1'b1;
      end

      if (issued) begin
        left_nxt[s] = cand_left[s] - 1'b1;
        link_valid_nxt[s] = 1'b0;
        unstarted_nxt[s] = 1'b0;
        if (cand_left[s] == pkt_beats_t'(1)) begin
          busy_nxt[s] = 1'b0;
          wait_nxt[s] = 1'b0;
        end else begin
          busy_nxt[s] = 1'b1;
          wait_nxt[s] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      link_valid_r <= '0;
      wait_r <= '0;
      behind_r <= '0;
      unstarted_r <= '0;
      older_slot_r <= 1'b0;
      seq_r <= '0;
      flight_valid_r <= '0;
      pkt_valid_r <= 1'b0;
      beat_sent_r <= 1'b0;
      eg_valid_r <= 1'b0;
    end else begin
      busy_r <= busy_nxt;
      link_valid_r <= link_valid_nxt;
      wait_r <= wait_nxt;
      behind_r <= behind_nxt;
      unstarted_r <= unstarted_nxt;
      older_slot_r <= older_slot;
      if (accept) begin
        seq_r <= seq_r + 1'b1;
      end
      flight_valid_r <= {flight_valid_r[CB_RD_LAT-2:0], accept};
      pkt_valid_r <= skid_pop && head_meta.last;
      beat_sent_r <= skid_pop;
      if (out_load) begin
        eg_valid_r <= !skid_empty || i_dqd_valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    port_r <= port_nxt;
    user_r <= user_nxt;
    bytes_r <= bytes_nxt;
    left_r <= left_nxt;
    link_r <= link_nxt;
    flight_tag_r[0] <= o_dqr_tag;
    flight_meta_r[0] <= issue_meta;
    for (int i = 1; i < CB_RD_LAT; i++) begin
      flight_tag_r[i]  <= flight_tag_r[i-1];
      flight_meta_r[i] <= flight_meta_r[i-1];
    end
    pkt_qid_r   <= head_meta.user.qid;
    pkt_bytes_r <= head_meta.bytes;
  end

  // Skid store. The egress register is its head and loads when empty or accepted, from the fifo
  // or, with the fifo empty, straight from the returning beat, so no cycle is added.
  assign skid_pop   = o_eg_tvalid && i_eg_tready;
  assign out_load   = !eg_valid_r || skid_pop;
  assign store_pop  = out_load && !skid_empty;
  assign store_push = i_dqd_valid && !(out_load && skid_empty);
  assign skid_count = SKID_CW'(store_count) + SKID_CW'(eg_valid_r);

  sht_fifo #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(BEAT_DATA_W)
  ) u_skid_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (store_push),
      .i_data (i_dqd_data),
      .o_full (skid_full),
      .i_pop  (store_pop),
      .o_data (store_data),
      .o_empty(skid_empty),
      .o_count(store_count)
  );

  sht_fifo #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(META_W)
  ) u_skid_meta (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (store_push),
      .i_data (return_meta),
      .o_full (meta_full),
      .i_pop  (store_pop),
      .o_data (store_meta),
      .o_empty(meta_empty),
      .o_count(meta_count)
  );

  always_comb begin
    load_data = skid_empty ? i_dqd_data : store_data;
    load_meta = skid_empty ? return_meta : store_meta;
    for (int i = 0; i < BEAT_KEEP_W; i++) begin
      load_keep[i] = !load_meta.last || load_meta.rem == '0 || REM_W'(i) < load_meta.rem;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      eg_data_r <= load_data;
      eg_keep_r <= load_keep;
      head_meta <= load_meta;
    end
  end

  // egress, from registers except for the reset term of TVALID
  always_comb begin
    o_eg_tvalid = i_rst_n && eg_valid_r;
    o_eg_tdata  = eg_data_r;
    o_eg_tkeep  = eg_keep_r;
    o_eg_tlast  = head_meta.last;
    o_eg_tdest  = head_meta.port;
    o_eg_tuser  = head_meta.user;
  end

  assign o_pkt_valid = pkt_valid_r;
  assign o_pkt_qid   = pkt_qid_r;
  assign o_pkt_bytes = pkt_bytes_r;

`ifndef SYNTHESIS
  logic ready_prev_r;

  always_ff @(posedge i_clk) begin
    ready_prev_r <= o_ready;
  end

  logic [SLOTS-1:0] started;
  logic issue_first;
  logic [NUM_PORTS-1:0] open_r;
  logic open_slot_r[NUM_PORTS];

  // per port, the slot whose packet has issued some reads but not its last
  assign issue_first = cand_left[issue_slot] == beats_of(cand_bytes[issue_slot]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else if (accept) begin
      open_r[issue_meta.port] <= !issue_meta.last;
      open_slot_r[issue_meta.port] <= issue_slot;
    end
  end

  // i_rst_n in an antecedent drops an attempt that starts at the edge of a one-cycle reset
  a_eg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_eg_tvalid && !i_eg_tready |=> o_eg_tvalid && $stable(
      o_eg_tdata
  ) && $stable(
      o_eg_tkeep
  ) && $stable(
      o_eg_tlast
  ) && $stable(
      o_eg_tdest
  ) && $stable(
      o_eg_tuser
  ))
  else $error("sht_deq: egress beat changed before TREADY");

  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (SKID_CW + 1)'(skid_count) + (SKID_CW + 1)'(in_flight) <= (SKID_CW + 1)'(SKID_DEPTH))
  else $error("sht_deq: skid store can overflow");

  a_skid_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_push |-> !skid_full && !meta_full)
  else $error("sht_deq: skid store overflow");

  a_skid_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      store_count == meta_count && skid_empty == meta_empty)
  else $error("sht_deq: skid lanes out of step");

  a_skid_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eg_valid_r || skid_empty)
  else $error("sht_deq: egress register empty with beats stored behind it");

  a_link_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dql_valid == flight_valid_r[CB_LINK_LAT-1])
  else $error("sht_deq: link without a read, or a read without its link");

  a_return_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dqd_valid == flight_valid_r[CB_RD_LAT-1])
  else $error("sht_deq: read data without a read, or a read without data");

  a_return_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dqd_valid |-> i_dqd_tag == flight_tag_r[CB_RD_LAT-1])
  else $error("sht_deq: read returned tag %0h, expected %0h", i_dqd_tag, flight_tag_r[CB_RD_LAT-1]);

  // a launch follows a cycle with room
  a_launch_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sched_launch_valid |-> ready_prev_r)
  else $error("sht_deq: launch for port %0d with no room", i_sched_launch_port);

  a_descriptor_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch_valid |-> i_launch.desc.bytes >= pkt_bytes_t'(MIN_PKT_BYTES)
      && i_launch.desc.bytes <= pkt_bytes_t'(MAX_PKT_BYTES))
  else $error("sht_deq: descriptor length %0d out of range", i_launch.desc.bytes);

  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !busy_r[take_slot])
  else $error("sht_deq: descriptor taken into a busy slot");

  a_two_walking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(open_r) <= SLOTS)
  else $error("sht_deq: more than two packets walking");

  a_port_no_interleave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && open_r[issue_meta.port] |-> !issue_first && issue_slot == open_slot_r[issue_meta.port])
  else $error("sht_deq: reads of two packets of port %0d interleave", issue_meta.port);

  a_port_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && !open_r[issue_meta.port] |-> issue_first)
  else $error("sht_deq: packet of port %0d resumed with no packet open", issue_meta.port);

  a_one_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&behind_r))
  else $error("sht_deq: both slots wait on each other");

  a_same_port_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &busy_r && port_r[0] == port_r[1] |-> ^behind_r)
  else $error("sht_deq: two packets of port %0d without an order", port_r[0]);

  a_behind_issues_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (fresh[issue_slot] ? !head_behind : !behind_r[issue_slot]))
  else $error("sht_deq: read issued for a packet behind another of its port");

  a_no_interleave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_r[0] == port_r[1] |-> !(&started))
  else $error("sht_deq: two started packets of port %0d in the slots", port_r[0]);

  c_head_of_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take && head_behind);

  // first reads follow the order in which the slots took their packets
  logic [SEQ_W-1:0] take_count_r;
  logic [SEQ_W-1:0] start_count_r;
  logic [SEQ_W-1:0] slot_take_r[SLOTS];
  logic [SEQ_W-1:0] issue_take;

  assign issue_take = fresh[issue_slot] ? take_count_r : slot_take_r[issue_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_count_r  <= '0;
      start_count_r <= '0;
    end else begin
      if (take) begin
        take_count_r <= take_count_r + 1'b1;
      end
      if (accept && issue_first) begin
        start_count_r <= start_count_r + 1'b1;
      end
    end
    if (take) begin
      slot_take_r[take_slot] <= take_count_r;
    end
  end

  a_first_read_in_take_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && issue_first |-> issue_take == start_count_r)
  else $error("sht_deq: slot %0d read the first pair of a packet taken after another", issue_slot);

  c_start_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take && start_pending[!take_slot]);

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_checks
    assign started[s] = busy_r[s] && left_r[s] != beats_of(bytes_r[s]);

    a_behind_same_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        behind_r[s] |-> busy_r[s] && busy_r[1-s] && port_r[s] == port_r[1-s])
    else $error("sht_deq: slot %0d waits on a slot of another port", s);

    a_behind_not_started :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) behind_r[s] |-> !started[s])
    else $error("sht_deq: slot %0d read a beat before the packet ahead finished", s);

    a_walk_has_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r[s] |-> left_r[s] != '0)
    else $error("sht_deq: walking slot %0d with no beats left", s);
  end

  // launch to first beat, from the descriptor's arrival here
  localparam int unsigned TRACK_DEPTH = 32;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH);
  localparam int EG_MIN_SHARE = int'(LAUNCH_EG_MIN) - int'(LAUNCH_LAT);
  localparam int EG_MAX = int'(LAUNCH_EG_MAX);

  int now_r;
  int fill_cycle_r[TRACK_DEPTH];
  qid_t fill_qid_r[TRACK_DEPTH];
  port_t fill_port_r[TRACK_DEPTH];
  pkt_bytes_t fill_bytes_r[TRACK_DEPTH];
  logic [TRACK_W-1:0] fill_ptr_r;
  logic [TRACK_W-1:0] start_ptr_r;
  logic [TRACK_W:0] waiting_r;
  logic [NUM_PORTS-1:0] eg_open_r;
  int last_end_r;
  int tready_low_r;
  logic eg_fire;
  logic eg_first;
  int oldest_launch;
  int oldest_from;

  assign eg_fire = o_eg_tvalid && i_eg_tready;
  assign eg_first = eg_fire && !eg_open_r[o_eg_tdest];
  assign oldest_launch = fill_cycle_r[start_ptr_r] - int'(LAUNCH_LAT);
  assign oldest_from = (last_end_r > oldest_launch) ? last_end_r : oldest_launch;

  // the clock count starts high enough that a launch before reset ends is never below zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= 2 * EG_MAX;
      fill_ptr_r <= '0;
      start_ptr_r <= '0;
      waiting_r <= '0;
      eg_open_r <= '0;
      last_end_r <= 0;
      tready_low_r <= 0;
    end else begin
      now_r <= now_r + 1;
      if (i_launch_valid) begin
        fill_ptr_r <= fill_ptr_r + 1'b1;
      end
      if (eg_first) begin
        start_ptr_r <= start_ptr_r + 1'b1;
      end
      waiting_r <= waiting_r + (TRACK_W + 1)'(i_launch_valid) - (TRACK_W + 1)'(eg_first);
      if (eg_fire) begin
        eg_open_r[o_eg_tdest] <= !o_eg_tlast;
      end
      if (eg_fire && o_eg_tlast) begin
        last_end_r <= now_r;
      end
      if (!i_eg_tready) begin
        tready_low_r <= now_r;
      end
    end
    if (i_launch_valid) begin
      fill_cycle_r[fill_ptr_r] <= now_r;
      fill_qid_r[fill_ptr_r]   <= i_launch.qid;
      fill_port_r[fill_ptr_r]  <= i_launch.port;
      fill_bytes_r[fill_ptr_r] <= i_launch.desc.bytes;
    end
  end

  a_launch_track_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch_valid |-> waiting_r < (TRACK_W + 1)'(TRACK_DEPTH))
  else $error("sht_deq: more than %0d packets between launch and egress", TRACK_DEPTH);

  a_start_in_launch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eg_first |-> waiting_r != '0 && o_eg_tuser.qid == fill_qid_r[start_ptr_r]
      && o_eg_tdest == fill_port_r[start_ptr_r] && head_meta.bytes == fill_bytes_r[start_ptr_r])
  else
    $error(
        "sht_deq: packet of queue %0d port %0d started out of launch order",
        $sampled(
            o_eg_tuser.qid
        ),
        $sampled(
            o_eg_tdest
        )
    );

  a_launch_eg_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eg_first |-> now_r >= fill_cycle_r[start_ptr_r] + EG_MIN_SHARE)
  else
    $error(
        "sht_deq: first beat %0d cycles after the descriptor, below the minimum",
        $sampled(
            now_r - fill_cycle_r[start_ptr_r]
        )
    );

  // The oldest packet not started is due once every packet ahead of it has ended, with TREADY
  // high from the later of its launch and the last of those ends.
  a_launch_eg_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      waiting_r != '0 && eg_open_r == '0 && i_eg_tready && tready_low_r < oldest_from
      |-> now_r <= oldest_from + EG_MAX)
  else
    $error(
        "sht_deq: queue %0d not started %0d cycles after its launch and the packets ahead",
        $sampled(
            fill_qid_r[start_ptr_r]
        ),
        EG_MAX
    );
`endif

endmodule
