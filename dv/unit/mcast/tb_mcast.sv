module tb_mcast;
  import sht_pkg::*;

  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned COPY_DEPTH = 64;
  localparam int unsigned QID_COPIES = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic pkt_req_valid;
  pkt_req_t pkt_req;
  logic pkt_req_ready;
  logic pkt_dec_valid;
  pkt_dec_t pkt_dec;
  logic end_valid;
  pkt_end_t end_pkt;
  logic end_ready;
  logic mcast_rd_valid;
  logic [GROUP_W-1:0] mcast_rd_group;
  logic [MAX_COPIES-1:0] mcast_copy_valid;
  qid_t mcast_copy_qid[MAX_COPIES];
  logic adm_req_valid;
  adm_req_t adm_req;
  qid_t [QID_COPIES-1:0] adm_req_qid_copy;
  logic adm_req_ready;
  logic adm_dec_valid;
  adm_dec_t adm_dec;
  logic rel_valid;
  adm_rel_t rel;
  logic rel_ready;
  logic cnt_set_valid;
  cell_id_t cnt_set_cell;
  refcnt_t cnt_set_copies;
  logic cnt_set_ready;
  logic enq_valid;
  qm_enq_t enq;
  logic enq_ready;
  logic mcast_discard;

  sht_mcast #(
      .COPY_DEPTH(COPY_DEPTH),
      .QID_COPIES(QID_COPIES)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_pkt_req_valid   (pkt_req_valid),
      .i_pkt_req         (pkt_req),
      .o_pkt_req_ready   (pkt_req_ready),
      .o_pkt_dec_valid   (pkt_dec_valid),
      .o_pkt_dec         (pkt_dec),
      .i_end_valid       (end_valid),
      .i_end             (end_pkt),
      .o_end_ready       (end_ready),
      .o_mcast_rd_valid  (mcast_rd_valid),
      .o_mcast_rd_group  (mcast_rd_group),
      .i_mcast_copy_valid(mcast_copy_valid),
      .i_mcast_copy_qid  (mcast_copy_qid),
      .o_adm_req_valid   (adm_req_valid),
      .o_adm_req         (adm_req),
      .o_adm_req_qid_copy(adm_req_qid_copy),
      .i_adm_req_ready   (adm_req_ready),
      .i_adm_dec_valid   (adm_dec_valid),
      .i_adm_dec         (adm_dec),
      .o_rel_valid       (rel_valid),
      .o_rel             (rel),
      .i_rel_ready       (rel_ready),
      .o_cnt_set_valid   (cnt_set_valid),
      .o_cnt_set_cell    (cnt_set_cell),
      .o_cnt_set_copies  (cnt_set_copies),
      .i_cnt_set_ready   (cnt_set_ready),
      .o_enq_valid       (enq_valid),
      .o_enq             (enq),
      .i_enq_ready       (enq_ready),
      .o_mcast_discard   (mcast_discard)
  );

  // one packet as the reference sees it
  class Packet;
    int id;
    pkt_req_t req;
    qid_t entries[$];
    int taken;
    qid_t copy_qid[$];
    adm_dec_t copy_dec[$];
    pkt_end_t info;
    int end_cycle;
    int accept_cycle;
    bit fresh;
    int rel_count;
    bit set_done;
    int taken_out;
    bit end_seen;
    bit end_seen_before;
  endclass

  // expected enqueue, in order
  class Enq;
    Packet pkt;
    int k;
  endclass

  // one request taken by the admission stand-in
  class Take;
    int due;
    adm_dec_t dec;
  endclass

  // packet answer the unit owes to ingress; due is -1 when its cycle is free
  class Answer;
    int due;
    logic admit;
    int copies;
    Packet pkt;
  endclass

  // test knobs
  string test_name;
  int packets_to_send = 300;
  int mcast_percent = 50;
  int empty_percent = 0;
  int drop_percent = 20;
  int short_percent = 0;
  int adm_ready_percent = 100;
  int enq_ready_percent = 100;
  int rel_ready_percent = 100;
  int set_ready_percent = 100;
  int gap_percent = 10;
  int end_delay_max = 3;
  int table_change_percent = 0;
  bit strict_accept = 1'b1;
  int resets_left = 0;

  // group table as the registers hold it
  logic [MAX_COPIES-1:0] table_valid[NUM_MCAST_GROUPS];
  qid_t table_qid[NUM_MCAST_GROUPS][MAX_COPIES];
  int empty_groups[$];
  int member_groups[$];

  // reference state
  Packet presented;
  Packet waiting[$];
  int last_slot;
  Take takes[$];
  Enq enq_expect[$];
  int admitted_count;
  int enq_count;
  Answer answers[$];
  Packet ends[$];
  int gap_left;
  bit first_after_reset;

  // previous cycle, for the hold checks
  logic prev_adm_stall;
  adm_req_t prev_adm_req;
  logic prev_enq_stall;
  qm_enq_t prev_enq;
  logic prev_rel_stall;
  adm_rel_t prev_rel;
  logic prev_set_stall;
  cell_id_t prev_set_cell;
  refcnt_t prev_set_copies;

  // results
  int errors = 0;
  int cycle = 0;
  int next_id = 0;
  int sent = 0;
  int accepted = 0;
  int copies_requested = 0;
  int enqueues = 0;
  int corrections = 0;
  int sets = 0;
  int discards = 0;
  int answers_seen = 0;
  int resets_done = 0;
  int late_accepts = 0;
  int copies_seen[MAX_COPIES+1];

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("FAIL cycle %0d: %s", cycle, what);
  endfunction

  function automatic int cells_of_bytes(int bytes);
    return (bytes + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  function automatic void fill_group(int g, int members);
    int slots[$];
    table_valid[g] = '0;
    for (int i = 0; i < MAX_COPIES; i++) begin
      table_qid[g][i] = qid_t'($urandom_range(NUM_QUEUES - 1));
      slots.push_back(i);
    end
    slots.shuffle();
    for (int i = 0; i < members; i++) table_valid[g][slots[i]] = 1'b1;
    // two entries may name one queue
    if (members >= 2 && $urandom_range(3) == 0) begin
      int a = slots[0];
      int b = slots[1];
      table_qid[g][b] = table_qid[g][a];
    end
  endfunction

  function automatic void rebuild_lists();
    empty_groups.delete();
    member_groups.delete();
    for (int g = 0; g < NUM_MCAST_GROUPS; g++) begin
      if (table_valid[g] == '0) empty_groups.push_back(g);
      else member_groups.push_back(g);
    end
  endfunction

  function automatic Packet new_packet();
    Packet p;
    int bytes;
    p = new();
    p.id = next_id++;
    bytes = ($urandom_range(2) == 0) ? $urandom_range(MIN_PKT_BYTES, 256) :
        $urandom_range(MIN_PKT_BYTES, MAX_PKT_BYTES);
    p.req = '0;
    p.req.qid = qid_t'($urandom_range(NUM_QUEUES - 1));
    p.req.iclass = iclass_t'($urandom_range(NUM_ICLASS - 1));
    p.req.bytes = pkt_bytes_t'(bytes);
    p.req.cells = pkt_cells_t'(cells_of_bytes(bytes));
    p.req.ecn_capable = 1'($urandom_range(1));
    if ($urandom_range(99) < mcast_percent) begin
      p.req.mcast = 1'b1;
      if (empty_groups.size() > 0 && ($urandom_range(
              99
          ) < empty_percent || member_groups.size() == 0))
        p.req.group = 8'(empty_groups[$urandom_range(empty_groups.size()-1)]);
      else p.req.group = 8'(member_groups[$urandom_range(member_groups.size()-1)]);
    end else begin
      p.req.group = 8'($urandom());
    end
    return p;
  endfunction

  function automatic adm_dec_t new_decision();
    adm_dec_t d;
    d = '0;
    if ($urandom_range(99) < drop_percent) begin
      d.decision = DEC_DROP;
      d.reason   = drop_reason_e'($urandom_range(1, 5));
    end else begin
      d.decision = ($urandom_range(3) == 0) ? DEC_MARK : DEC_ADMIT;
      d.charge = charge_e'($urandom_range(2));
      d.pool = pool_t'($urandom_range(NUM_POOLS - 1));
      d.lossless = 1'($urandom_range(1));
      d.spill = !d.lossless && $urandom_range(1) == 1;
    end
    return d;
  endfunction

  // what ingress reports when the last beat of an admitted packet is written
  function automatic pkt_end_t new_end(Packet p);
    pkt_end_t e;
    int bytes;
    int beats;
    bytes = p.req.bytes;
    beats = (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
    e = '0;
    e.head.two = 1'($urandom_range(1));
    e.head.c0 = cell_id_t'($urandom());
    e.head.c1 = cell_id_t'($urandom());
    if (beats > 1 && $urandom_range(99) < short_percent) begin
      bytes = BEAT_BYTES * $urandom_range(1, beats - 1);
      e.err = 1'b1;
    end else begin
      e.err = ($urandom_range(19) == 0);
    end
    e.bytes = pkt_bytes_t'(bytes);
    e.cells = pkt_cells_t'(cells_of_bytes(bytes));
    e.unused_cells = pkt_cells_t'(cells_of_bytes(p.req.bytes) - cells_of_bytes(bytes));
    e.iclass = p.req.iclass;
    e.copies = refcnt_t'(p.copy_qid.size());
    return e;
  endfunction

  function automatic void take_copy(Packet p, qid_t qid, bit last);
    Take t;
    adm_dec_t d;
    d = new_decision();
    t = new();
    t.due = cycle + ADM_LAT;
    t.dec = d;
    takes.push_back(t);
    copies_requested++;
    if (d.decision != DEC_DROP) begin
      p.copy_qid.push_back(qid);
      p.copy_dec.push_back(d);
    end
    if (last) begin
      Answer a;
      a = new();
      a.due = cycle + ADM_LAT;
      a.copies = p.copy_qid.size();
      a.admit = (a.copies != 0);
      a.pkt = p;
      answers.push_back(a);
    end
  endfunction

  function automatic void check_request(adm_req_t got, Packet p, qid_t qid, bit first, bit last);
    if (got.qid != qid || got.iclass != p.req.iclass || got.cells != p.req.cells ||
        got.bytes != p.req.bytes || got.ecn_capable != p.req.ecn_capable ||
        got.first_copy != first || got.last_copy != last)
      fail($sformatf(
           "packet %0d copy request qid %0d first %0b last %0b, expected qid %0d first %0b last %0b",
           p.id,
           got.qid,
           got.first_copy,
           got.last_copy,
           qid,
           first,
           last
           ));
  endfunction

  function automatic qm_enq_t expected_enq(Packet p, int k);
    qm_enq_t  e;
    adm_dec_t d;
    d = p.copy_dec[k];
    e = '0;
    e.qid = p.copy_qid[k];
    e.spill = d.spill;
    e.desc.head = p.info.head;
    e.desc.bytes = p.info.bytes;
    e.desc.cells = p.info.cells;
    e.desc.iclass = p.info.iclass;
    e.desc.pool = d.pool;
    e.desc.charge = d.charge;
    e.desc.lossless = d.lossless;
    e.desc.mark = (d.decision == DEC_MARK);
    e.desc.err = p.info.err;
    e.desc.mcast = (p.copy_qid.size() >= 2);
    e.desc.class_last = (p.copy_qid.size() < 2);
    return e;
  endfunction

  function automatic adm_rel_t expected_rel(Packet p, int k);
    adm_rel_t r;
    adm_dec_t d;
    d = p.copy_dec[k];
    r = '0;
    r.qid = p.copy_qid[k];
    r.iclass = p.info.iclass;
    r.pool = d.pool;
    r.charge = d.charge;
    r.cells = p.info.unused_cells;
    r.lossless = d.lossless;
    r.class_release = (k == 0);
    return r;
  endfunction

  // a request still presented is kept, so one is offered in the first cycle after reset
  function automatic void clear_model();
    waiting.delete();
    last_slot = -1000;
    enq_expect.delete();
    admitted_count = 0;
    enq_count = 0;
    gap_left = 0;
    takes.delete();
    answers.delete();
    ends.delete();
    prev_adm_stall = 1'b0;
    prev_enq_stall = 1'b0;
    prev_rel_stall = 1'b0;
    prev_set_stall = 1'b0;
  endfunction

  // checks of one cycle, then the stand-ins drive the next
  always @(posedge clk) begin
    bit adm_take;
    bit adm_explained;
    bit slot_taken;
    int claim;
    if (!rst_n) begin
      clear_model();
      first_after_reset = 1'b1;
    end else begin
      adm_take = adm_req_valid && adm_req_ready;
      adm_explained = 1'b0;

      // handshakes hold
      if (prev_adm_stall && !(adm_req_valid && adm_req == prev_adm_req))
        fail("admission request dropped or changed while not ready");
      if (prev_enq_stall && !(enq_valid && enq == prev_enq))
        fail("enqueue dropped or changed while not ready");
      if (prev_rel_stall && !(rel_valid && rel == prev_rel))
        fail("correction dropped or changed while not ready");
      if (prev_set_stall && !(cnt_set_valid && cnt_set_cell == prev_set_cell &&
                              cnt_set_copies == prev_set_copies))
        fail("copies-left set dropped or changed while not ready");

      // copies held by the unit as it claims them in its copy FIFO
      claim = admitted_count - enq_count - int'(enq_valid) + takes.size() + int'(adm_dec_valid);
      foreach (waiting[i])
      claim += waiting[i].fresh ? MAX_COPIES : waiting[i].entries.size() - waiting[i].taken;
      foreach (waiting[i]) waiting[i].fresh = 1'b0;

      // decision slots: the oldest waiting packet asks from its first slot on
      slot_taken = 1'b0;
      if (waiting.size() > 0) begin
        Packet h;
        int due;
        int offset;
        h = waiting[0];
        offset = h.req.mcast ? MCAST_DEC_OFFSET : UCAST_DEC_OFFSET;
        due = (h.taken == 0) ? ((h.accept_cycle + offset > last_slot + 1) ?
            h.accept_cycle + offset : last_slot + 1) : last_slot + 1;
        if (cycle < due) begin
          if (adm_req_valid) fail($sformatf("request of packet %0d before its slot", h.id));
        end else if (h.entries.size() == 0) begin
          if (adm_req_valid) fail("request for a group with no member");
          if (adm_req_ready) begin
            Answer a;
            a = new();
            a.due = cycle + ADM_LAT;
            a.admit = 1'b0;
            a.copies = 0;
            a.pkt = h;
            answers.push_back(a);
            slot_taken = 1'b1;
            last_slot  = cycle;
            void'(waiting.pop_front());
            if (!mcast_discard) fail($sformatf("no discard pulse in the slot of packet %0d", h.id));
          end
        end else if (!adm_req_valid) begin
          fail($sformatf("packet %0d copy %0d not requested in its slot", h.id, h.taken));
        end else begin
          check_request(adm_req, h, h.entries[h.taken], h.taken == 0,
                        h.taken == h.entries.size() - 1);
          if (adm_req_qid_copy != {QID_COPIES{adm_req.qid}})
            fail("queue copies differ from the request");
          if (adm_take) begin
            adm_explained = 1'b1;
            take_copy(h, h.entries[h.taken], h.taken == h.entries.size() - 1);
            h.taken++;
            last_slot = cycle;
            if (h.taken == h.entries.size()) void'(waiting.pop_front());
          end
        end
      end else if (adm_req_valid) begin
        fail("admission request with no packet waiting");
      end
      if (mcast_discard && !slot_taken) fail("discard pulse outside an empty group's slot");

      // packet requests: taken once the packet two ahead has made its last decision
      if (first_after_reset && pkt_req_valid && !pkt_req_ready)
        fail("request in the first cycle after reset not taken");
      if (pkt_req_valid && pkt_req_ready && waiting.size() > 1)
        fail("packet request taken with two packets still to decide");
      if (strict_accept && pkt_req_valid && !pkt_req_ready && waiting.size() <= 1 &&
          claim + MAX_COPIES <= COPY_DEPTH) begin
        late_accepts++;
        fail("packet not accepted at its earliest cycle");
      end
      if (pkt_req_valid && pkt_req_ready) begin
        Packet p;
        p = presented;
        presented = null;
        accepted++;
        if (mcast_rd_valid != p.req.mcast || (p.req.mcast && mcast_rd_group != p.req.group))
          fail($sformatf("table read of packet %0d", p.id));
        p.accept_cycle = cycle;
        p.fresh = p.req.mcast;
        if (!p.req.mcast) begin
          p.entries.push_back(p.req.qid);
        end else begin
          for (int i = 0; i < MAX_COPIES; i++) begin
            if (table_valid[p.req.group][i]) p.entries.push_back(table_qid[p.req.group][i]);
          end
        end
        waiting.push_back(p);
      end else if (mcast_rd_valid) begin
        fail("table read without a packet");
      end
      if (adm_take && !adm_explained) fail("admission request with no copy owed");
      first_after_reset = 1'b0;

      if (mcast_discard) discards++;

      // answers to ingress, in packet order
      if (pkt_dec_valid) begin
        if (answers.size() == 0) fail("packet answer with none owed");
        else begin
          Answer a;
          a = answers.pop_front();
          answers_seen++;
          if (a.due >= 0 && a.due != cycle)
            fail($sformatf("answer of packet %0d in cycle %0d, expected %0d", a.pkt.id, cycle, a.due
                 ));
          if (pkt_dec.admit != a.admit || pkt_dec.copies != refcnt_t'(a.copies))
            fail($sformatf(
                 "answer of packet %0d admit %0b copies %0d, expected %0b %0d",
                 a.pkt.id,
                 pkt_dec.admit,
                 pkt_dec.copies,
                 a.admit,
                 a.copies
                 ));
          if (a.admit) begin
            a.pkt.info = new_end(a.pkt);
            a.pkt.end_cycle = cycle + 2 + $urandom_range(end_delay_max);
            ends.push_back(a.pkt);
            for (int k = 0; k < a.copies; k++) begin
              Enq e;
              e = new();
              e.pkt = a.pkt;
              e.k = k;
              enq_expect.push_back(e);
            end
          end
          copies_seen[a.copies]++;
        end
      end else if (answers.size() > 0 && answers[0].due == cycle) begin
        fail($sformatf("answer of packet %0d missing", answers[0].pkt.id));
      end

      // expansion of the packet end at the head
      if (end_valid) begin
        Packet p;
        int copies;
        bit short_pkt;
        p = ends[0];
        copies = p.copy_qid.size();
        short_pkt = (p.info.unused_cells != '0);
        if (cnt_set_valid && cnt_set_ready) begin
          sets++;
          if (copies < 2 || p.set_done || p.taken_out != 0)
            fail($sformatf("copies-left set for packet %0d of %0d copies", p.id, copies));
          if (cnt_set_cell != p.info.head.c0 || cnt_set_copies != refcnt_t'(copies))
            fail("copies-left set fields");
          p.set_done = 1'b1;
        end
        if (rel_valid && rel_ready) begin
          corrections++;
          if (!short_pkt || p.rel_count >= copies)
            fail($sformatf("correction %0d for packet %0d", p.rel_count, p.id));
          else if (rel != expected_rel(p, p.rel_count))
            fail($sformatf("correction %0d of packet %0d: %p", p.rel_count, p.id, rel));
          p.rel_count++;
        end
        if (end_ready) begin
          if ((short_pkt && p.rel_count != copies) || (copies >= 2 && !p.set_done))
            fail($sformatf("packet end %0d taken after %0d corrections", p.id, p.rel_count));
          void'(ends.pop_front());
        end
        if (copies == 1 && !short_pkt && !end_ready && (!enq_valid || enq_ready))
          fail($sformatf("unicast packet end %0d waits a cycle", p.id));
        p.end_seen = 1'b1;
      end else if (cnt_set_valid || rel_valid) begin
        fail("correction or set with no packet end");
      end

      // enqueues, one cycle after their packet end at the earliest
      if (enq_valid && enq_ready) begin
        enqueues++;
        if (enq_expect.size() == 0) fail("enqueue with none owed");
        else begin
          Enq e;
          Packet p;
          e = enq_expect.pop_front();
          p = e.pkt;
          if (enq != expected_enq(p, e.k))
            fail($sformatf(
                 "enqueue %0d of packet %0d: %p, expected %p", e.k, p.id, enq, expected_enq(p, e.k)
                 ));
          if (!p.end_seen_before) fail($sformatf("packet %0d queued before its end", p.id));
          if (p.copy_qid.size() >= 2 && !p.set_done)
            fail("first copy queued before the copies-left set");
          if (p.info.unused_cells != '0 && p.rel_count < p.copy_qid.size())
            fail("copy queued before every correction of its packet");
          p.taken_out++;
        end
      end
      foreach (ends[i]) ends[i].end_seen_before = ends[i].end_seen;
      foreach (enq_expect[i]) enq_expect[i].pkt.end_seen_before = enq_expect[i].pkt.end_seen;
      if (adm_dec_valid && adm_dec.decision != DEC_DROP) admitted_count++;
      if (enq_valid && enq_ready) enq_count++;

      prev_adm_stall = adm_req_valid && !adm_req_ready;
      prev_adm_req = adm_req;
      prev_enq_stall = enq_valid && !enq_ready;
      prev_enq = enq;
      prev_rel_stall = rel_valid && !rel_ready;
      prev_rel = rel;
      prev_set_stall = cnt_set_valid && !cnt_set_ready;
      prev_set_cell = cnt_set_cell;
      prev_set_copies = cnt_set_copies;
    end

    // group table: one-cycle read, stale data otherwise
    if (mcast_rd_valid) begin
      mcast_copy_valid <= table_valid[mcast_rd_group];
      for (int i = 0; i < MAX_COPIES; i++) mcast_copy_qid[i] <= table_qid[mcast_rd_group][i];
    end else begin
      mcast_copy_valid <= MAX_COPIES'($urandom());
      for (int i = 0; i < MAX_COPIES; i++) mcast_copy_qid[i] <= qid_t'($urandom());
    end
    if (waiting.size() == 0 && $urandom_range(999) < table_change_percent * 10) begin
      fill_group($urandom_range(NUM_MCAST_GROUPS - 1), $urandom_range(MAX_COPIES));
      rebuild_lists();
    end

    // admission stand-in: exact latency, ready low in single cycles as a QSTAT read makes it
    adm_dec_valid <= 1'b0;
    adm_dec <= adm_dec_t'($urandom());
    if (takes.size() > 0 && takes[0].due == cycle + 1) begin
      Take t;
      t = takes.pop_front();
      adm_dec_valid <= 1'b1;
      adm_dec <= t.dec;
    end
    adm_req_ready <= ($urandom_range(99) < adm_ready_percent) || !rst_n;
    enq_ready <= ($urandom_range(99) < enq_ready_percent);
    rel_ready <= ($urandom_range(99) < rel_ready_percent);
    cnt_set_ready <= ($urandom_range(99) < set_ready_percent);

    // ingress stand-in: requests held until taken, packet ends in order
    if (presented == null) begin
      if (gap_left > 0) gap_left--;
      else if (sent < packets_to_send) begin
        presented = new_packet();
        sent++;
        if ($urandom_range(99) < gap_percent) gap_left = $urandom_range(1, 6);
      end
    end
    pkt_req_valid <= (presented != null);
    if (presented != null) pkt_req <= presented.req;
    else pkt_req <= pkt_req_t'($urandom());
    if (ends.size() > 0 && ends[0].end_cycle <= cycle + 1) begin
      end_valid <= 1'b1;
      end_pkt   <= ends[0].info;
    end else begin
      end_valid <= 1'b0;
      end_pkt   <= pkt_end_t'($urandom());
    end

    cycle <= cycle + 1;
  end

  function automatic bit quiet();
    return presented == null && waiting.size() == 0 && takes.size() == 0 && answers.size() == 0 &&
        ends.size() == 0 && enq_expect.size() == 0;
  endfunction

  initial begin
    int groups_for_copies[MAX_COPIES+1];
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    pkt_req_valid = 1'b0;
    pkt_req = '0;
    end_valid = 1'b0;
    end_pkt = '0;
    adm_req_ready = 1'b0;
    adm_dec_valid = 1'b0;
    adm_dec = '0;
    enq_ready = 1'b0;
    rel_ready = 1'b0;
    cnt_set_ready = 1'b0;
    mcast_copy_valid = '0;
    for (int i = 0; i < MAX_COPIES; i++) mcast_copy_qid[i] = '0;
    presented = null;
    first_after_reset = 1'b0;
    clear_model();
    foreach (copies_seen[i]) copies_seen[i] = 0;

    // groups: random members, a few empty
    for (int g = 0; g < NUM_MCAST_GROUPS; g++) begin
      fill_group(g, ($urandom_range(7) == 0) ? 0 : $urandom_range(1, MAX_COPIES));
    end

    case (test_name)
      "basic": begin
        // group g has g members for g up to seven
        for (int g = 0; g <= MAX_COPIES; g++) fill_group(g, g);
        for (int g = MAX_COPIES + 1; g < NUM_MCAST_GROUPS; g++) fill_group(g, 0);
        packets_to_send = 400;
      end
      "random": begin
        packets_to_send = 2000;
        drop_percent = 30;
        short_percent = 15;
        adm_ready_percent = 90;
        enq_ready_percent = 60;
        rel_ready_percent = 50;
        set_ready_percent = 50;
        end_delay_max = 30;
        table_change_percent = 2;
        empty_percent = 5;
        strict_accept = 1'b0;
      end
      "no_members": begin
        for (int g = 0; g < 64; g++) fill_group(g, 0);
        packets_to_send = 600;
        mcast_percent   = 70;
        empty_percent   = 50;
      end
      "early_tlast": begin
        packets_to_send = 1000;
        short_percent = 70;
        drop_percent = 25;
        enq_ready_percent = 70;
        rel_ready_percent = 40;
        set_ready_percent = 70;
        end_delay_max = 10;
        strict_accept = 1'b0;
      end
      "reset_mid": begin
        packets_to_send = 100000;
        drop_percent = 30;
        short_percent = 20;
        adm_ready_percent = 90;
        enq_ready_percent = 60;
        rel_ready_percent = 60;
        set_ready_percent = 60;
        end_delay_max = 20;
        strict_accept = 1'b0;
        resets_left = 4;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    rebuild_lists();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    if (test_name == "reset_mid") begin
      while (resets_left > 0) begin
        // reset when copies are being requested and decided
        repeat ($urandom_range(200, 800)) @(posedge clk);
        while (!(waiting.size() > 0 && takes.size() > 0)) @(posedge clk);
        rst_n <= 1'b0;
        repeat ($urandom_range(1, 4)) @(posedge clk);
        rst_n <= 1'b1;
        resets_left--;
        resets_done++;
      end
      repeat (500) @(posedge clk);
      packets_to_send = sent;
    end

    while (sent < packets_to_send) @(posedge clk);
    repeat (20) @(posedge clk);
    while (!quiet()) @(posedge clk);
    repeat (20) @(posedge clk);

    if (accepted == 0 || enqueues == 0) fail("no traffic");
    if (test_name == "basic") begin
      for (int c = 2; c <= MAX_COPIES; c++)
      if (copies_seen[c] == 0) fail($sformatf("no packet admitted with %0d copies", c));
    end
    if (test_name == "no_members" && discards < 50) fail("too few empty groups");
    if ((test_name == "early_tlast" || test_name == "random") && corrections == 0)
      fail("no correction made");
    if (sets == 0) fail("no copies-left set");
    if (test_name == "reset_mid" && resets_done == 0) fail("no reset under traffic");

    if (errors == 0)
      $display(
          "PASS %s: %0d packets, %0d copy requests, %0d enqueues, %0d corrections, %0d sets, %0d discards, %0d resets, %0d cycles",
          test_name,
          accepted,
          copies_requested,
          enqueues,
          corrections,
          sets,
          discards,
          resets_done,
          cycle
      );
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("FAIL watchdog after %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
