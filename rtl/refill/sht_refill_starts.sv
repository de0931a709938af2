module sht_refill_starts
  import sht_pkg::*;
  import sht_refill_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // spill engine
    input  logic                        i_seg_start_valid,
    input  seg_start_t                  i_seg_start,
    // abandons queued and ended
    input  logic       [NUM_QUEUES-1:0] i_abandon_pend,
    input  logic                        i_abandon_end,
    input  qid_t                        i_abandon_qid,
    // next start for the issue state
    output logic                        o_head_valid,
    output seg_start_t                  o_head,
    input  logic                        i_head_take,
    output logic                        o_empty,
    // the lock and the block written events reach only the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        i_lock,
    input  logic                        i_written_take,
    input  qid_t                        i_written_qid
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned PEND_GROUP = 8;
  localparam int unsigned PEND_GROUP_W = $clog2(PEND_GROUP);
  localparam int unsigned SEG_SLOTS = 6;
  localparam int unsigned SLOT_W = $clog2(SEG_SLOTS);

  // landing register
  logic [NUM_QUEUES/PEND_GROUP-1:0][PEND_GROUP-1:0] pend_groups;
  logic land_valid_r;
  logic [PEND_GROUP-1:0] land_group_r;
  seg_start_t land_r;
  logic end_r;
  qid_t end_qid_r;
  logic land_wait;
  logic [SEG_SLOTS-1:0] land_match;
  logic free_any;
  logic [SLOT_W-1:0] free_slot;
  logic [SEG_SLOTS-1:0] land_write;

  // slots
  logic [SEG_SLOTS-1:0] valid_r;
  logic [SEG_SLOTS-1:0] wait_r;
  seg_start_t slot_r[SEG_SLOTS];
  logic [SEG_SLOTS-1:0] slot_end;
  logic [SEG_SLOTS-1:0] ready;
  logic ready_any;
  logic [SLOT_W-1:0] ready_slot;
  logic [SEG_SLOTS-1:0] take;
  seg_start_t ready_start;

  // head register
  logic head_valid_r;
  seg_start_t head_r;
  logic head_load;

  // The group of eight pending bits is taken with the start, because the select of its own bit
  // does not fit behind the port's input delay. The bit is picked a cycle later.
  assign pend_groups = i_abandon_pend;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_valid_r <= 1'b0;
      end_r <= 1'b0;
    end else begin
      land_valid_r <= i_seg_start_valid;
      end_r <= i_abandon_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_seg_start_valid) begin
      land_group_r <= pend_groups[i_seg_start.qid[QID_W-1:PEND_GROUP_W]];
      land_r <= i_seg_start;
    end
    end_qid_r <= i_abandon_qid;
  end

  // own bit less the abandons of the queue that ended since the group was taken
  assign land_wait = land_group_r[land_r.qid[PEND_GROUP_W-1:0]]
      && !(end_r && (end_qid_r == land_r.qid)) && !(i_abandon_end && (i_abandon_qid == land_r.qid));

  // a later start of a queue replaces the one waiting for its abandon, else the lowest free slot
  always_comb begin
    free_any  = !(&valid_r);
    free_slot = '0;
    for (int s = SEG_SLOTS - 1; s >= 0; s--) begin
      land_match[s] = valid_r[s] && (slot_r[s].qid == land_r.qid);
      slot_end[s]   = i_abandon_end && (slot_r[s].qid == i_abandon_qid);
      if (!valid_r[s]) begin
        free_slot = SLOT_W'(s);
      end
    end
    land_write = '0;
    if (land_valid_r) begin
      if (land_match != '0) begin
        land_write = land_match;
      end else if (free_any) begin
        land_write[free_slot] = 1'b1;
      end
    end
  end

  // lowest ready slot into the head register
  always_comb begin
    ready = valid_r & ~wait_r;
    ready_any = (ready != '0);
    ready_slot = '0;
    for (int s = SEG_SLOTS - 1; s >= 0; s--) begin
      if (ready[s]) begin
        ready_slot = SLOT_W'(s);
      end
    end
    ready_start = slot_r[0];
    for (int s = 1; s < SEG_SLOTS; s++) begin
      if (ready_slot == SLOT_W'(s)) begin
        ready_start = slot_r[s];
      end
    end
    head_load = !head_valid_r || i_head_take;
    take = '0;
    if (head_load && ready_any) begin
      take[ready_slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      wait_r  <= '0;
    end else begin
      for (int s = 0; s < SEG_SLOTS; s++) begin
        if (land_write[s]) begin
          valid_r[s] <= 1'b1;
          wait_r[s]  <= land_wait;
        end else begin
          if (take[s]) begin
            valid_r[s] <= 1'b0;
          end
          if (slot_end[s]) begin
            wait_r[s] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SEG_SLOTS; s++) begin
      if (land_write[s]) begin
        slot_r[s] <= land_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (head_load) begin
      head_valid_r <= ready_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_load) begin
      head_r <= ready_start;
    end
  end

  assign o_head_valid = head_valid_r;
  assign o_head = head_r;
  assign o_empty = !land_valid_r && (valid_r == '0) && !head_valid_r;

`ifndef SYNTHESIS
  a_slot_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land_valid_r |-> (land_match != '0) || free_any)
  else $error("sht_refill_starts: segment start of queue %0d lost", land_r.qid);
  a_replace_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      land_valid_r |-> (land_match & ~wait_r) == '0)
  else $error("sht_refill_starts: start of queue %0d behind one that does not wait", land_r.qid);
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_take |-> head_valid_r)
  else $error("sht_refill_starts: start taken from an empty head");
  a_no_wait_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_lock |-> (valid_r & wait_r) == '0)
  else $error("sht_refill_starts: start waits with no abandon queued");
  a_head_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r |-> !i_abandon_pend[head_r.qid])
  else $error("sht_refill_starts: start of queue %0d applied before its abandon", head_r.qid);

  for (genvar s = 0; s < SEG_SLOTS; s++) begin : g_slot_check
    a_wait_is_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[s] |-> (wait_r[s] == i_abandon_pend[slot_r[s].qid]))
    else $error("sht_refill_starts: wait bit of queue %0d differs from its abandon", slot_r[s].qid);
    a_head_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[s] && head_valid_r |-> slot_r[s].qid != head_r.qid)
    else $error("sht_refill_starts: two starts of queue %0d", head_r.qid);
    a_written_after_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_written_take && valid_r[s] |-> slot_r[s].qid != i_written_qid)
    else $error("sht_refill_starts: block of queue %0d written before its start", i_written_qid);
    for (genvar t = s + 1; t < SEG_SLOTS; t++) begin : g_pair
      a_one_per_queue :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          valid_r[s] && valid_r[t] |-> slot_r[s].qid != slot_r[t].qid)
      else $error("sht_refill_starts: two slots hold queue %0d", slot_r[s].qid);
    end
  end

  a_written_after_landing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_written_take |-> !(land_valid_r && land_r.qid == i_written_qid)
      && !(head_valid_r && head_r.qid == i_written_qid))
  else $error("sht_refill_starts: block of queue %0d written before its start", i_written_qid);
`endif

endmodule
