module sht_dram_arb_dwrr
  import sht_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_init_done,
    input  logic                   i_commit,
    output logic                   o_qcfg_rd_valid,
    output qid_t                   o_qcfg_rd_qid,
    input  qcfg_t                  i_qcfg,
    input  logic  [NUM_QUEUES-1:0] i_rf_work,
    input  logic  [NUM_QUEUES-1:0] i_sp_work,
    input  logic  [NUM_QUEUES-1:0] i_rf_pend,
    input  logic  [NUM_QUEUES-1:0] i_sp_pend,
    output logic                   o_rf_grant_valid,
    output qid_t                   o_rf_grant_qid,
    input  logic                   i_rf_result_valid,
    input  logic                   i_rf_result_used,
    output logic                   o_sp_grant_valid,
    output qid_t                   o_sp_grant_qid,
    input  logic                   i_sp_result_valid,
    input  logic                   i_sp_result_used
);

  localparam int unsigned DEFICIT_W = 10;
  localparam int unsigned EPOCH_W = 3;
  localparam logic [DEFICIT_W-1:0] REFILL_COST = DEFICIT_W'(1);
  localparam logic [DEFICIT_W-1:0] SPILL_COST = DEFICIT_W'(4);

  typedef logic [DEFICIT_W-1:0] deficit_t;

  // weight 0 counts as 1, four bursts per unit
  function automatic deficit_t quantum_of(logic [7:0] weight);
    return (weight == '0) ? DEFICIT_W'(4) : {weight, 2'b00};
  endfunction

  // current queue
  logic cur_valid_r;
  logic cur_valid_nxt;
  qid_t cur_q_r;
  qid_t cur_q_nxt;
  deficit_t cur_def_r;
  deficit_t cur_def_nxt;
  deficit_t cur_quantum_r;
  deficit_t cur_quantum_nxt;
  deficit_t quantum;
  logic reload_r;
  logic cur_rf_r;
  logic cur_sp_r;
  logic cur_pend_r;
  logic rf_block_r;
  logic rf_block_nxt;
  logic sp_block_r;
  logic sp_block_nxt;
  logic [EPOCH_W-1:0] epoch_r;
  logic epoch_step;

  // grant outstanding
  logic wait_r;
  logic wait_sp_r;
  logic rf_grant_r;
  logic sp_grant_r;
  qid_t grant_qid_r;

  // decision
  logic result_now;
  logic result_used;
  deficit_t def_eff;
  logic rf_blocked;
  logic sp_blocked;
  logic rf_ok;
  logic sp_ok;
  logic deciding;
  logic grant_rf;
  logic grant_sp;
  logic leave;
  deficit_t def_leave;

  // look-ahead: next queue with work after the current one
  logic [NUM_QUEUES-1:0] any_work;
  logic [NUM_QUEUES-1:0] any_pend;
  logic look_valid;
  logic [EPOCH_W-1:0] look_tag;
  logic look_found;
  qid_t look_qid;
  logic nxt_valid_r;
  logic [EPOCH_W-1:0] nxt_tag_r;
  qid_t nxt_q_r;
  deficit_t nxt_def;
  deficit_t nxt_quantum;
  logic nxt_fresh;
  deficit_t ram_rdata;

  // deficits: RAM words, valid only while the queue keeps DRAM work
  logic [NUM_QUEUES-1:0] def_kept_r;
  logic ram_we;
  logic write_r;
  qid_t write_q_r;
  deficit_t write_def_r;
  logic take_nxt;
  logic rf_at_cur;
  logic sp_at_cur;
  logic rf_at_nxt;
  logic sp_at_nxt;

  // only the DRAM weight is read
  /* verilator lint_off UNUSEDSIGNAL */
  qcfg_t qcfg_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign qcfg_unused = i_qcfg;

  // Work bits drop while an engine is busy, so deficits follow the pending bits instead,
  // which only drop when the queue has no DRAM work at all.
  assign any_work = i_rf_work | i_sp_work;
  assign any_pend = i_rf_pend | i_sp_pend;

  sht_dram_arb_ffs #(
      .TAG_W(EPOCH_W)
  ) u_ffs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b1),
      .i_tag  (epoch_r),
      .i_last (cur_q_r),
      .i_bits (any_work),
      .o_valid(look_valid),
      .o_tag  (look_tag),
      .o_found(look_found),
      .o_qid  (look_qid)
  );

  // The first cycle of a new configuration reads the current queue's weight instead, and
  // the look-ahead reads of the old bank are dropped through the epoch.
  assign o_qcfg_rd_valid = i_commit || (look_valid && look_found);
  assign o_qcfg_rd_qid   = i_commit ? cur_q_r : look_qid;

  sht_ram_1r1w #(
      .DEPTH(NUM_QUEUES),
      .WIDTH(DEFICIT_W)
  ) u_deficit_ram (
      .i_clk  (i_clk),
      .i_re   (look_valid && look_found),
      .i_raddr(look_qid),
      .o_rdata(ram_rdata),
      .i_we   (write_r),
      .i_waddr(write_q_r),
      .i_wdata(write_def_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nxt_valid_r <= 1'b0;
    end else begin
      nxt_valid_r <= look_valid && look_found;
    end
  end

  always_ff @(posedge i_clk) begin
    nxt_tag_r <= look_tag;
    nxt_q_r   <= look_qid;
  end

  // a look-ahead started before the last change of the current queue or configuration is stale
  assign nxt_fresh = nxt_valid_r && (nxt_tag_r == epoch_r) && !i_commit;
  assign nxt_def = def_kept_r[nxt_q_r] ? ram_rdata : '0;
  assign nxt_quantum = quantum_of(i_qcfg.dram_weight);

  // quantum of the current queue, reloaded after a commit
  assign quantum = reload_r ? quantum_of(i_qcfg.dram_weight) : cur_quantum_r;

  // decision on the current queue, also in the cycle its result arrives
  assign result_now = wait_r && (wait_sp_r ? i_sp_result_valid : i_rf_result_valid);
  assign result_used = wait_sp_r ? i_sp_result_used : i_rf_result_used;
  assign def_eff = cur_def_r - ((result_now && result_used) ?
      (wait_sp_r ? SPILL_COST : REFILL_COST) : '0);
  assign rf_blocked = rf_block_r || (result_now && !result_used && !wait_sp_r);
  assign sp_blocked = sp_block_r || (result_now && !result_used && wait_sp_r);
  assign rf_ok = cur_rf_r && !rf_blocked;
  assign sp_ok = cur_sp_r && !sp_blocked;
  assign deciding = i_init_done && cur_valid_r && (!wait_r || result_now);
  assign grant_rf = deciding && rf_ok && (def_eff >= REFILL_COST);
  assign grant_sp = deciding && !grant_rf && sp_ok && (def_eff >= SPILL_COST);
  assign leave = deciding && !grant_rf && !grant_sp;

  // a queue the engines refused this visit keeps its deficit and is left
  always_comb begin
    if (!cur_pend_r) begin
      def_leave = '0;
    end else if (rf_ok || sp_ok) begin
      def_leave = def_eff + quantum;
    end else begin
      def_leave = def_eff;
    end
  end

  always_comb begin
    cur_valid_nxt = cur_valid_r;
    cur_q_nxt = cur_q_r;
    cur_def_nxt = def_eff;
    cur_quantum_nxt = quantum;
    rf_block_nxt = rf_blocked;
    sp_block_nxt = sp_blocked;
    epoch_step = i_commit;
    ram_we = 1'b0;
    take_nxt = 1'b0;
    if (leave) begin
      ram_we = (nxt_q_r != cur_q_r) || !nxt_fresh;
      epoch_step = 1'b1;
      rf_block_nxt = 1'b0;
      sp_block_nxt = 1'b0;
      take_nxt = nxt_fresh;
      if (nxt_fresh && nxt_q_r == cur_q_r) begin
        cur_def_nxt = def_leave;
      end else if (nxt_fresh) begin
        cur_q_nxt   = nxt_q_r;
        cur_def_nxt = nxt_def;
      end else begin
        cur_valid_nxt = 1'b0;
      end
    end else if (!cur_valid_r && i_init_done && nxt_fresh) begin
      take_nxt = 1'b1;
      epoch_step = 1'b1;
      cur_valid_nxt = 1'b1;
      cur_q_nxt = nxt_q_r;
      cur_def_nxt = nxt_def;
      rf_block_nxt = 1'b0;
      sp_block_nxt = 1'b0;
    end

    // every take, of the same queue too, loads the weight read for it
    if (take_nxt) begin
      cur_quantum_nxt = nxt_quantum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      cur_q_r <= '0;
      cur_def_r <= '0;
      cur_quantum_r <= quantum_of('0);
      reload_r <= 1'b0;
      rf_block_r <= 1'b0;
      sp_block_r <= 1'b0;
      epoch_r <= '0;
      wait_r <= 1'b0;
      wait_sp_r <= 1'b0;
      rf_grant_r <= 1'b0;
      sp_grant_r <= 1'b0;
      cur_rf_r <= 1'b0;
      cur_sp_r <= 1'b0;
      cur_pend_r <= 1'b0;
    end else begin
      cur_valid_r <= cur_valid_nxt;
      cur_q_r <= cur_q_nxt;
      cur_def_r <= cur_def_nxt;
      cur_quantum_r <= cur_quantum_nxt;
      reload_r <= i_commit;
      rf_block_r <= rf_block_nxt;
      sp_block_r <= sp_block_nxt;
      epoch_r <= epoch_r + EPOCH_W'(epoch_step);
      rf_grant_r <= grant_rf;
      sp_grant_r <= grant_sp;
      if (grant_rf || grant_sp) begin
        wait_r <= 1'b1;
        wait_sp_r <= grant_sp;
      end else if (result_now) begin
        wait_r <= 1'b0;
      end
      cur_rf_r   <= take_nxt ? rf_at_nxt : rf_at_cur;
      cur_sp_r   <= take_nxt ? sp_at_nxt : sp_at_cur;
      cur_pend_r <= take_nxt ? any_pend[nxt_q_r] : any_pend[cur_q_r];
    end
  end

  // work bits of both candidates come from registered queue numbers
  assign rf_at_cur = i_rf_work[cur_q_r];
  assign sp_at_cur = i_sp_work[cur_q_r];
  assign rf_at_nxt = i_rf_work[nxt_q_r];
  assign sp_at_nxt = i_sp_work[nxt_q_r];

  always_ff @(posedge i_clk) begin
    if (grant_rf || grant_sp) begin
      grant_qid_r <= cur_q_r;
    end
  end

  // the deficit is written back a cycle after the queue is left; a look-ahead that
  // could read it starts after the leave and reads three cycles later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
    end else begin
      write_r <= ram_we;
    end
  end

  always_ff @(posedge i_clk) begin
    write_q_r   <= cur_q_r;
    write_def_r <= def_leave;
  end

  // a queue with no DRAM work loses its deficit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      def_kept_r <= '0;
    end else begin
      for (int q = 0; q < int'(NUM_QUEUES); q++) begin
        if (write_r && write_q_r == QID_W'(q)) begin
          def_kept_r[q] <= any_pend[q];
        end else begin
          def_kept_r[q] <= def_kept_r[q] && any_pend[q];
        end
      end
    end
  end

  assign o_rf_grant_valid = rf_grant_r;
  assign o_rf_grant_qid   = grant_qid_r;
  assign o_sp_grant_valid = sp_grant_r;
  assign o_sp_grant_qid   = grant_qid_r;

`ifndef SYNTHESIS
  a_rf_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rf_result_valid |-> wait_r && !wait_sp_r)
  else $error("sht_dram_arb_dwrr: refill result with no refill grant outstanding");
  a_sp_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sp_result_valid |-> wait_r && wait_sp_r)
  else $error("sht_dram_arb_dwrr: spill result with no spill grant outstanding");
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (grant_rf || grant_sp) |-> (!wait_r || result_now) && !(grant_rf && grant_sp));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) def_eff <= cur_def_r);
  a_quantum_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      leave |-> def_leave >= def_eff || def_leave == '0);
  a_quantum_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_quantum_r != '0 && quantum != '0);
  a_no_take_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> !take_nxt);
  a_no_grant_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_init_done |-> !o_rf_grant_valid && !o_sp_grant_valid);
`endif

endmodule
