module sht_spill_state
  import sht_pkg::*;
  import sht_spill_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // migration events, never held off
    input logic     i_evt_valid,
    // the lossless flag of an appended packet is checked again at its pop
    /* verilator lint_off UNUSEDSIGNAL */
    input mig_evt_t i_evt,
    /* verilator lint_on UNUSEDSIGNAL */

    // block written, from the writer
    input  logic i_written_valid,
    output logic o_written_ready,
    input  qid_t i_written_qid,

    // block done, from refill
    input logic i_done_valid,
    input qid_t i_done_qid,

    // turn engine
    input  logic        i_turn_valid,
    output logic        o_turn_ready,
    input  op_e         i_turn_kind,
    input  qid_t        i_turn_qid,
    input  turn_store_t i_turn_store,

    // segment start
    input  logic                       i_seg_valid,
    output logic                       o_seg_ready,
    input  qid_t                       i_seg_qid,
    input  dram_blk_t [RING_SLOTS-1:0] i_seg_ring,
    input  logic      [    RING_W-1:0] i_seg_ring_n,
    input  logic                       i_seg_broken,

    // entry read by a load or an abandon, one cycle after the update
    output logic    o_load_valid,
    output qstate_t o_load_entry,

    // an abandon reaches the writer in its grant cycle
    output logic o_abandon_mark_valid,
    output qid_t o_abandon_mark_qid,

    // blocks ahead of a spliced segment
    output logic                       o_splice_free_valid,
    output dram_blk_t [RING_SLOTS-1:0] o_splice_ring,
    output logic      [    RING_W-1:0] o_splice_ring_n,

    // per-queue flags
    output logic [NUM_QUEUES-1:0] o_big,
    output logic [NUM_QUEUES-1:0] o_data,
    output logic [NUM_QUEUES-1:0] o_popped,
    output logic [NUM_QUEUES-1:0] o_refill_idle,
    output logic [NUM_QUEUES-1:0] o_held
);

  // init sweep
  logic init_busy_r;
  qid_t init_qid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_busy_r <= 1'b1;
      init_qid_r  <= '0;
    end else if (init_busy_r) begin
      init_qid_r <= init_qid_r + 1'b1;
      if (init_qid_r == QID_W'(NUM_QUEUES - 1)) begin
        init_busy_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_busy_r;

  // block done queue
  logic done_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic done_full;
  /* verilator lint_on UNUSEDSIGNAL */
  qid_t done_qid;
  logic done_take;

  // events have the ram first, so dones wait here through a burst of appends
  sht_fifo #(
      .DEPTH(16),
      .WIDTH(QID_W)
  ) u_done_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_done_valid),
      .i_data (i_done_qid),
      .o_full (done_full),
      .i_pop  (done_take),
      .o_data (done_qid),
      .o_empty(done_empty),
      .o_count()
  );

  // Appends to T of one queue are summed in a register while another op wants the
  // slot, because a stream of appends would otherwise keep a turn from its load and
  // store. The sum joins the next op of its queue, or takes an idle slot.
  logic acc_valid_r;
  qid_t acc_qid_r;
  cell_cnt_t acc_cells_r;
  logic other_want;
  logic absorb;
  logic evt_slot;
  logic flush;
  logic acc_hit;

  assign other_want = i_written_valid || !done_empty || i_turn_valid || i_seg_valid;
  assign absorb = i_evt_valid && (i_evt.kind == MEV_T_APPEND) && other_want
      && (!acc_valid_r || (acc_qid_r == i_evt.qid));
  assign evt_slot = i_evt_valid && !absorb;
  assign flush = acc_valid_r && !init_busy_r && !i_evt_valid && !other_want;

  // op select: events first, then written, done, turn, segment start and the append sum
  logic s0_valid;
  op_e s0_kind;
  qid_t s0_qid;
  mig_evt_e s0_evt_kind;
  pkt_cells_t s0_evt_cells;

  assign o_written_ready = !init_busy_r && !evt_slot;
  assign done_take = o_written_ready && !i_written_valid && !done_empty;
  assign o_turn_ready = o_written_ready && !i_written_valid && done_empty;
  assign o_seg_ready = o_turn_ready && !i_turn_valid;

  always_comb begin
    s0_valid = 1'b1;
    s0_kind  = OP_EVT;
    s0_qid   = i_evt.qid;
    if (init_busy_r) begin
      s0_kind = OP_CLEAR;
      s0_qid  = init_qid_r;
    end else if (evt_slot) begin
      s0_kind = OP_EVT;
    end else if (i_written_valid) begin
      s0_kind = OP_WRITTEN;
      s0_qid  = i_written_qid;
    end else if (!done_empty) begin
      s0_kind = OP_DONE;
      s0_qid  = done_qid;
    end else if (i_turn_valid) begin
      s0_kind = i_turn_kind;
      s0_qid  = i_turn_qid;
    end else if (i_seg_valid) begin
      s0_kind = OP_SEG_INIT;
      s0_qid  = i_seg_qid;
    end else if (flush) begin
      s0_kind = OP_EVT;
      s0_qid  = acc_qid_r;
    end else begin
      s0_valid = 1'b0;
    end
  end

  assign s0_evt_kind = flush ? MEV_T_APPEND : i_evt.kind;
  assign s0_evt_cells = flush ? '0 : i_evt.cells;
  assign acc_hit = acc_valid_r && s0_valid && (s0_qid == acc_qid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_valid_r <= 1'b0;
    end else if (absorb) begin
      acc_valid_r <= 1'b1;
    end else if (acc_hit) begin
      acc_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (absorb) begin
      acc_qid_r <= i_evt.qid;
      acc_cells_r <= (acc_valid_r && !acc_hit) ? acc_cells_r + CELL_CNT_W'(i_evt.cells)
          : CELL_CNT_W'(i_evt.cells);
    end
  end

  // only a turn carries an abandon, so its queue is taken before the op select
  assign o_abandon_mark_valid = s0_valid && (s0_kind == OP_ABANDON) && !init_busy_r;
  assign o_abandon_mark_qid   = i_turn_qid;

  // The op chosen in s0 is registered before the ram read, with a copy of its
  // queue for each slice of the ram, so that no address net loads every macro.
  // The slices are of near equal width, so that none is narrow enough to be packed
  // several entries to a macro word, which would put the address on the data pins.
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned SLICES = (QSTATE_W + MACRO_W - 1) / MACRO_W;
  localparam int unsigned SLICE_W = (QSTATE_W + SLICES - 1) / SLICES;

  logic sa_valid_r;
  op_e sa_kind_r;
  qid_t sa_qid_r;
  (* keep *) qid_t [SLICES-1:0] sa_raddr_r;
  mig_evt_e sa_evt_kind_r;
  pkt_cells_t sa_evt_cells_r;
  cell_cnt_t sa_acc_cells_r;
  turn_store_t sa_store_r;
  dram_blk_t [RING_SLOTS-1:0] sa_seg_ring_r;
  logic [RING_W-1:0] sa_seg_ring_n_r;
  logic sa_seg_broken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sa_valid_r <= 1'b0;
    end else begin
      sa_valid_r <= s0_valid;
    end
  end

  // the copies load zero while no op reads, so the ram pins stay off the select
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SLICES; k++) begin
      sa_raddr_r[k] <= s0_valid ? s0_qid : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    sa_kind_r <= s0_kind;
    sa_qid_r <= s0_qid;
    sa_evt_kind_r <= s0_evt_kind;
    sa_evt_cells_r <= s0_evt_cells;
    sa_acc_cells_r <= acc_hit ? acc_cells_r : '0;
    sa_store_r <= i_turn_store;
    sa_seg_ring_r <= i_seg_ring;
    sa_seg_ring_n_r <= i_seg_ring_n;
    sa_seg_broken_r <= i_seg_broken;
  end

  // state ram, read in sa and written in s1
  qstate_t rdata;
  logic we;
  qstate_t wdata;
  logic [QSTATE_W-1:0] rdata_bits;
  logic [QSTATE_W-1:0] wdata_bits;

  logic s1_valid_r;
  op_e s1_kind_r;
  qid_t s1_qid_r;
  (* keep *) qid_t [SLICES-1:0] s1_waddr_r;
  mig_evt_e s1_evt_kind_r;
  pkt_cells_t s1_evt_cells_r;
  cell_cnt_t s1_acc_cells_r;
  turn_store_t s1_store_r;
  dram_blk_t [RING_SLOTS-1:0] s1_seg_ring_r;
  logic [RING_W-1:0] s1_seg_ring_n_r;
  logic s1_seg_broken_r;

  assign wdata_bits = wdata;
  assign rdata = rdata_bits;

  for (genvar k = 0; k < SLICES; k++) begin : g_slice
    localparam int unsigned W = (k == SLICES - 1) ? (QSTATE_W - k * SLICE_W) : SLICE_W;

    sht_ram_1r1w #(
        .DEPTH(NUM_QUEUES),
        .WIDTH(W)
    ) u_state_ram (
        .i_clk  (i_clk),
        .i_re   (sa_valid_r),
        .i_raddr(sa_raddr_r[k]),
        .o_rdata(rdata_bits[k*SLICE_W+:W]),
        .i_we   (we),
        .i_waddr(s1_waddr_r[k]),
        .i_wdata(wdata_bits[k*SLICE_W+:W])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= sa_valid_r;
    end
  end

  // each slice's write address is its own register copy
  always_ff @(posedge i_clk) begin
    if (sa_valid_r) begin
      s1_waddr_r <= sa_raddr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_kind_r <= sa_kind_r;
    s1_qid_r <= sa_qid_r;
    s1_evt_kind_r <= sa_evt_kind_r;
    s1_evt_cells_r <= sa_evt_cells_r;
    s1_acc_cells_r <= sa_acc_cells_r;
    s1_store_r <= sa_store_r;
    s1_seg_ring_r <= sa_seg_ring_r;
    s1_seg_ring_n_r <= sa_seg_ring_n_r;
    s1_seg_broken_r <= sa_seg_broken_r;
  end

  // the ram returns old data for the address written in the read cycle, so the
  // write of that cycle is kept
  logic bypass_r;
  qstate_t last_data_r;
  qstate_t cur;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_r <= 1'b0;
    end else begin
      bypass_r <= we && sa_valid_r && (sa_qid_r == s1_qid_r);
    end
  end

  always_ff @(posedge i_clk) begin
    last_data_r <= wdata;
  end

  assign cur = bypass_r ? last_data_r : rdata;

  // The pop count runs modulo 2^17 from the last abandon, through segment starts and
  // splices, because refill counts its appends over the same span and subtracts them.
  always_comb begin
    wdata = cur;
    wdata.t_cells = cur.t_cells + s1_acc_cells_r;
    case (s1_kind_r)
      OP_EVT: begin
        case (s1_evt_kind_r)
          MEV_T_APPEND, MEV_RESPILL: begin
            wdata.t_cells = cur.t_cells + s1_acc_cells_r + CELL_CNT_W'(s1_evt_cells_r);
          end
          MEV_START: begin
            wdata = '0;
            wdata.t_cells = CELL_CNT_W'(s1_evt_cells_r);
            wdata.pkts = cur.pkts;
          end
          // appends still summed for the spliced T went to H with it
          MEV_SPLICED: begin
            wdata = '0;
            wdata.pkts = cur.pkts;
          end
          default: ;
        endcase
      end
      OP_STORE: begin
        wdata.unstaged = s1_store_r.unstaged;
        wdata.chain = s1_store_r.chain;
        wdata.info = s1_store_r.info;
        wdata.owed = s1_store_r.owed;
        wdata.ring = s1_store_r.ring;
        wdata.ring_n = s1_store_r.ring_n;
        wdata.broken = s1_store_r.broken;
        wdata.t_cells = cur.t_cells + s1_acc_cells_r - s1_store_r.t_popped;
        wdata.pkts = cur.pkts + s1_store_r.pkts_popped;
        wdata.inflight = cur.inflight + INFLIGHT_W'(s1_store_r.handed);
      end
      OP_ABANDON: begin
        wdata.unstaged = '0;
        wdata.ring_n = '0;
        wdata.broken = 1'b1;
        wdata.wd = '0;
        wdata.inflight = '0;
        wdata.pkts = '0;
      end
      OP_SEG_INIT: begin
        wdata.ring   = s1_seg_ring_r;
        wdata.ring_n = s1_seg_ring_n_r;
        wdata.broken = s1_seg_broken_r;
      end
      OP_WRITTEN: begin
        wdata.wd = cur.wd + 1'b1;
        wdata.inflight = cur.inflight - 1'b1;
      end
      OP_DONE: begin
        // a done that crosses an abandon finds the count cleared
        if (cur.wd != '0) begin
          wdata.wd = cur.wd - 1'b1;
        end
      end
      OP_CLEAR: begin
        wdata = '0;
      end
      default: ;
    endcase
  end

  assign we = s1_valid_r;

  // load answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_load_valid <= 1'b0;
    end else begin
      o_load_valid <= s1_valid_r && ((s1_kind_r == OP_LOAD) || (s1_kind_r == OP_ABANDON));
    end
  end

  always_ff @(posedge i_clk) begin
    o_load_entry <= cur;
  end

  assign o_splice_free_valid = s1_valid_r && (s1_kind_r == OP_EVT)
      && (s1_evt_kind_r == MEV_SPLICED) && (cur.ring_n != '0);
  assign o_splice_ring = cur.ring;
  assign o_splice_ring_n = cur.ring_n;

  // flags, written a cycle after the update through per-group copies
  typedef struct packed {
    logic big;
    logic data;
    logic popped;
    logic refill_idle;
    logic held;
  } flags_t;

  logic [CELL_CNT_W:0] t_total;
  flags_t flags;
  logic [NUM_QUEUES-1:0] flag_hit;
  flags_t [NUM_GROUPS-1:0] flag_copy;

  assign t_total = {1'b0, wdata.t_cells} + (CELL_CNT_W + 1)'(wdata.unstaged);
  assign flags = '{
          big: t_total >= (CELL_CNT_W + 1)'(BLOCK_CELLS),
          data: t_total != '0,
          popped: wdata.unstaged != '0,
          refill_idle: wdata.wd == '0,
          held: (wdata.unstaged != '0) || (wdata.inflight != '0) || (wdata.wd != '0)
      };

  sht_spill_qhit #(
      .DATA_W($bits(flags_t))
  ) u_flag_hit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s1_valid_r),
      .i_qid  (s1_qid_r),
      .i_data (flags),
      .o_hit  (flag_hit),
      .o_data (flag_copy)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_big <= '0;
      o_data <= '0;
      o_popped <= '0;
      o_refill_idle <= '0;
      o_held <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (flag_hit[q]) begin
          o_big[q] <= flag_copy[q/GROUP_BITS].big;
          o_data[q] <= flag_copy[q/GROUP_BITS].data;
          o_popped[q] <= flag_copy[q/GROUP_BITS].popped;
          o_refill_idle[q] <= flag_copy[q/GROUP_BITS].refill_idle;
          o_held[q] <= flag_copy[q/GROUP_BITS].held;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_no_event_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_busy_r |-> !i_evt_valid)
  else $error("sht_spill_state: migration event during init");
  a_mark_qid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_abandon_mark_valid |-> (o_abandon_mark_qid == s0_qid));
  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> !done_full)
  else $error("sht_spill_state: block done queue overflow");
  a_inflight_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && (s1_kind_r == OP_WRITTEN)) |-> (cur.inflight != '0))
  else $error("sht_spill_state: block written with none in flight");
  a_store_t_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && (s1_kind_r == OP_STORE))
      |-> (cur.t_cells + s1_acc_cells_r >= s1_store_r.t_popped))
  else $error("sht_spill_state: more cells popped than held in T");
`endif

endmodule
