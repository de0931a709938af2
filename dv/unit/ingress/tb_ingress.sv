module tb_ingress;
  import sht_pkg::*;

  localparam int unsigned WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic init_done;
  logic in_tvalid;
  logic in_tready;
  logic [BEAT_DATA_W-1:0] in_tdata;
  logic in_tlast;
  in_user_t in_tuser;
  logic pkt_req_valid;
  pkt_req_t pkt_req;
  logic pkt_req_ready;
  logic pkt_dec_valid;
  pkt_dec_t pkt_dec;
  logic cbw_valid;
  logic cbw_ready;
  logic [BEAT_DATA_W-1:0] cbw_data;
  logic cbw_two;
  logic cbw_sop;
  logic cbw_eop;
  refcnt_t cbw_refcnt;
  logic [LAST_BYTES_W-1:0] cbw_last_bytes;
  logic cbw_pair_valid;
  pair_t cbw_pair;
  logic end_valid;
  pkt_end_t end_pkt;
  logic end_ready;
  logic len_err;
  logic qid_err;

  sht_ingress dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_init_done     (init_done),
      .i_in_tvalid     (in_tvalid),
      .o_in_tready     (in_tready),
      .i_in_tdata      (in_tdata),
      .i_in_tkeep      ('1),
      .i_in_tlast      (in_tlast),
      .i_in_tuser      (in_tuser),
      .o_pkt_req_valid (pkt_req_valid),
      .o_pkt_req       (pkt_req),
      .i_pkt_req_ready (pkt_req_ready),
      .i_pkt_dec_valid (pkt_dec_valid),
      .i_pkt_dec       (pkt_dec),
      .o_cbw_valid     (cbw_valid),
      .i_cbw_ready     (cbw_ready),
      .o_cbw_data      (cbw_data),
      .o_cbw_two       (cbw_two),
      .o_cbw_sop       (cbw_sop),
      .o_cbw_eop       (cbw_eop),
      .o_cbw_refcnt    (cbw_refcnt),
      .o_cbw_last_bytes(cbw_last_bytes),
      .i_cbw_pair_valid(cbw_pair_valid),
      .i_cbw_pair      (cbw_pair),
      .o_end_valid     (end_valid),
      .o_end           (end_pkt),
      .i_end_ready     (end_ready),
      .o_len_err       (len_err),
      .o_qid_err       (qid_err)
  );

  // expected per packet, built from the sideband alone
  typedef struct {
    int length;
    int beats_sent;
    bit mcast;
    int group;
    int qid;
    int iclass;
    bit ecn;
    bit valid_len;
    bit err;
    int eff_bytes;
  } pkt_t;

  typedef struct {
    bit admit;
    int copies;
  } verdict_t;

  pkt_t sent[$];
  pkt_t requested[$];
  pkt_dec_t pending_dec[$];
  int dec_delay[$];
  verdict_t verdicts[$];
  logic [BEAT_DATA_W-1:0] beat_data[$];
  pair_t write_pairs[$];
  int errors = 0;
  int writes_seen = 0;
  int descs_seen = 0;
  int shorts_seen = 0;
  int len_errs_seen = 0;
  int qid_errs_seen = 0;
  int expected_qid_errs = 0;
  int cycle = 0;
  int pair_counter = 0;
  string test_name;
  int drop_percent = 20;
  int ready_percent = 90;
  int short_percent = 0;
  int adm_ready_percent = 95;
  int enq_ready_percent = 90;
  int copies_forced = 0;
  int busy_cycles = 0;
  int send_start = 0;
  int send_cycles = 0;

  task automatic fail(string what);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // replication stand-in: a unicast answer after ADM_LAT, a multicast one after its last copy
  always @(posedge clk) begin
    pkt_dec_valid <= 1'b0;
    if (rst_n && pkt_req_valid && pkt_req_ready) begin
      pkt_dec_t verdict;
      pkt_t expect_pkt;
      int copies;
      copies = 1;
      if (pkt_req.mcast)
        copies = (copies_forced > 0) ? copies_forced : $urandom_range(1, MAX_COPIES);
      verdict = '0;
      if ($urandom_range(99) >= drop_percent) begin
        verdict.admit  = 1'b1;
        verdict.copies = refcnt_t'(pkt_req.mcast ? $urandom_range(1, copies) : 1);
      end
      if (requested.size() == 0) fail("request without a packet");
      else begin
        expect_pkt = requested.pop_front();
        if (pkt_req.qid != qid_t'(expect_pkt.qid) || pkt_req.bytes != pkt_bytes_t'(expect_pkt.length)
            || pkt_req.cells != pkt_cells_t'((expect_pkt.length + 63) / 64)
            || pkt_req.iclass != iclass_t'(expect_pkt.iclass) || pkt_req.ecn_capable != expect_pkt.ecn
            || pkt_req.mcast != expect_pkt.mcast
            || (expect_pkt.mcast && pkt_req.group != 8'(expect_pkt.group)))
          fail($sformatf(
               "request fields qid %0d bytes %0d cells %0d",
               pkt_req.qid,
               pkt_req.bytes,
               pkt_req.cells
               ));
      end
      pending_dec.push_back(verdict);
      dec_delay.push_back(pkt_req.mcast ? ADM_LAT + MCAST_DEC_OFFSET + copies - 2 : ADM_LAT - 1);
      verdicts.push_back('{verdict.admit, int'(verdict.copies)});
      if (pkt_req.mcast) busy_cycles = MCAST_DEC_OFFSET + copies - 1;
    end else if (busy_cycles > 0) busy_cycles--;
    pkt_req_ready <= ($urandom_range(99) < adm_ready_percent) && busy_cycles == 0;
    foreach (dec_delay[i]) dec_delay[i]--;
    if (dec_delay.size() > 0 && dec_delay[0] < 0) begin
      void'(dec_delay.pop_front());
      pkt_dec <= pending_dec.pop_front();
      pkt_dec_valid <= 1'b1;
    end
  end

  // cell buffer stand-in
  always @(posedge clk) begin
    cbw_ready <= ($urandom_range(99) < ready_percent);
    end_ready <= ($urandom_range(99) < enq_ready_percent);
    cbw_pair_valid <= 1'b0;
    if (rst_n && cbw_valid && cbw_ready) begin
      pair_t pair;
      pair.two = cbw_two;
      pair.c0  = cell_id_t'(pair_counter);
      pair.c1  = cell_id_t'(pair_counter + 1);
      pair_counter += 2;
      cbw_pair <= pair;
      cbw_pair_valid <= 1'b1;
      write_pairs.push_back(pair);
      writes_seen++;
    end
    if (rst_n && len_err) len_errs_seen++;
    if (rst_n && qid_err) qid_errs_seen++;
  end

  // scoreboard of writes and descriptors
  int packet_index = 0;
  int beat_index = 0;
  pkt_t cur;
  verdict_t cur_verdict;
  pkt_t admitted_pkts[$];
  verdict_t admitted_verdicts[$];

  function automatic int beats_of_pkt(pkt_t p);
    return p.err && p.beats_sent < (p.length + 127) / 128 ? p.beats_sent : (p.length + 127) / 128;
  endfunction

  always @(posedge clk) begin
    if (rst_n && cbw_valid && cbw_ready) begin
      if (beat_index == 0) begin
        if (admitted_pkts.size() == 0) fail("write with no admitted packet");
        else begin
          cur = admitted_pkts[0];
          cur_verdict = admitted_verdicts[0];
        end
      end
      begin
        int total;
        int rem;
        total = beats_of_pkt(cur);
        rem   = cur.eff_bytes - 128 * beat_index;
        if (cbw_sop != (beat_index == 0)) fail("sop flag");
        if (cbw_eop != (beat_index == total - 1))
          fail($sformatf("eop flag beat %0d of %0d", beat_index, total));
        if (cbw_two != (rem > 64)) fail($sformatf("two flag, %0d bytes left", rem));
        if (cbw_refcnt != refcnt_t'(cur_verdict.copies))
          fail($sformatf("refcnt %0d, expected %0d", cbw_refcnt, cur_verdict.copies));
        if (cbw_eop && cbw_last_bytes != LAST_BYTES_W'(cur.eff_bytes % 64)) fail("last bytes");
        if (cbw_data[31:0] != 32'(cur.qid * 65536 + beat_index))
          fail($sformatf(
               "beat data %h, expected queue %0d beat %0d", cbw_data[31:0], cur.qid, beat_index));
        beat_index++;
        if (beat_index == total) begin
          beat_index = 0;
          void'(admitted_pkts.pop_front());
          void'(admitted_verdicts.pop_front());
        end
      end
    end
  end

  pkt_t desc_expect[$];
  verdict_t desc_verdict[$];
  int write_count_at_head[$];

  always @(posedge clk) begin
    if (rst_n && end_valid && end_ready) begin
      descs_seen++;
      if (desc_expect.size() == 0) fail("packet end without an admitted packet");
      else begin
        pkt_t p;
        verdict_t v;
        int first_write;
        int unused;
        p = desc_expect.pop_front();
        v = desc_verdict.pop_front();
        first_write = write_count_at_head.pop_front();
        unused = (p.length + 63) / 64 - (p.eff_bytes + 63) / 64;
        if (end_pkt.bytes != pkt_bytes_t'(p.eff_bytes))
          fail($sformatf("packet end bytes %0d, expected %0d", end_pkt.bytes, p.eff_bytes));
        if (end_pkt.cells != pkt_cells_t'((p.eff_bytes + 63) / 64)) fail("packet end cells");
        if (end_pkt.unused_cells != pkt_cells_t'(unused))
          fail($sformatf("unused cells %0d, expected %0d", end_pkt.unused_cells, unused));
        if (unused != 0) shorts_seen++;
        if (end_pkt.err != p.err) fail("packet end error flag");
        if (end_pkt.iclass != iclass_t'(p.iclass)) fail("packet end class");
        if (end_pkt.copies != refcnt_t'(v.copies)) fail("packet end copies");
        if (end_pkt.head != write_pairs[first_write]) fail("packet end head pair");
      end
    end
  end

  // keeps the expected lists in decision order
  int writes_planned = 0;
  always @(posedge clk) begin
    if (rst_n && pkt_dec_valid) begin
      pkt_t p;
      verdict_t v;
      p = decided_q.pop_front();
      v = verdicts.pop_front();
      if (v.admit) begin
        admitted_pkts.push_back(p);
        admitted_verdicts.push_back(v);
        desc_expect.push_back(p);
        desc_verdict.push_back(v);
        write_count_at_head.push_back(writes_planned);
        writes_planned += beats_of_pkt(p);
      end
    end
  end

  pkt_t decided_q[$];

  task automatic send_packet(int length, int beats_sent, bit mcast, int port = -1);
    pkt_t p;
    int   declared;
    p.length = length;
    p.beats_sent = beats_sent;
    p.mcast = mcast;
    p.group = $urandom_range(255);
    p.qid = $urandom_range(1023);
    p.iclass = (port < 0 ? $urandom_range(5) : port) * 8 + $urandom_range(7);
    p.ecn = 1'($urandom_range(1));
    p.valid_len = (length >= 64 && length <= 9216) && (p.iclass < 48);
    declared = (length + 127) / 128;
    p.err = p.valid_len && (beats_sent != declared);
    p.eff_bytes = (p.valid_len && beats_sent < declared) ? 128 * beats_sent : length;
    if (p.valid_len) begin
      requested.push_back(p);
      decided_q.push_back(p);
    end
    sent.push_back(p);
    // drive and sample in mid-cycle so the handshake never races the clock edge
    for (int beat = 0; beat < beats_sent; beat++) begin
      @(negedge clk);
      in_tvalid = 1'b1;
      in_tdata = {$urandom(), $urandom(), 32'(p.qid * 65536 + beat)};
      in_tlast = (beat == beats_sent - 1);
      in_tuser = '{
          ecn_capable: p.ecn,
          length: pkt_bytes_t'(length),
          group: 8'(p.group),
          mcast: mcast,
          qid: qid_t'(p.qid),
          prio: prio_t'(p.iclass % 8),
          port: port_t'(p.iclass / 8)
      };
      while (!in_tready) @(negedge clk);
    end
  endtask

  int expected_len_errs = 0;

  task automatic random_traffic(int count);
    for (int i = 0; i < count; i++) begin
      int kind;
      int length;
      int declared;
      int beats;
      bit mcast;
      int port;
      kind   = $urandom_range(99);
      length = (kind < 40) ? 64 + $urandom_range(64) : $urandom_range(64, 9216);
      if (kind >= 96) length = (kind == 99) ? 9217 + $urandom_range(100) : $urandom_range(1, 63);
      declared = (length + 127) / 128;
      beats = declared;
      mcast = ($urandom_range(99) < 20);
      if ($urandom_range(99) < short_percent && declared > 1)
        beats = $urandom_range(1, declared - 1);
      else if ($urandom_range(99) < short_percent) beats = declared + $urandom_range(1, 3);
      port = ($urandom_range(99) < 3) ? $urandom_range(6, 7) : $urandom_range(5);
      if (length < 64 || length > 9216) expected_len_errs++;
      else if (port > 5) expected_qid_errs++;
      else if (beats != declared) expected_len_errs++;
      send_packet(length, beats, mcast, port);
      if ($urandom_range(99) < 10) begin
        @(negedge clk);
        in_tvalid = 1'b0;
        repeat ($urandom_range(0, 4)) @(negedge clk);
      end
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    in_tvalid = 1'b0;
    in_tlast = 1'b0;
    in_tdata = '0;
    in_tuser = '0;
    init_done = 1'b0;
    pkt_dec_valid = 1'b0;
    pkt_dec = '0;
    cbw_ready = 1'b0;
    end_ready = 1'b0;
    pkt_req_ready = 1'b1;
    cbw_pair_valid = 1'b0;
    cbw_pair = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (in_tready) fail("TREADY before init done");
    init_done <= 1'b1;
    case (test_name)
      "random": random_traffic(400);
      "back_to_back": begin
        drop_percent = 10;
        ready_percent = 100;
        enq_ready_percent = 100;
        adm_ready_percent = 100;
        repeat (2) @(posedge clk);
        send_start = cycle;
        for (int i = 0; i < 300; i++) send_packet(64, 1, 1'b0);
        @(negedge clk);
        in_tvalid   = 1'b0;
        send_cycles = cycle - send_start;
      end
      "mcast_body": begin
        drop_percent = 0;
        ready_percent = 100;
        enq_ready_percent = 100;
        adm_ready_percent = 100;
        copies_forced = MAX_COPIES;
        repeat (2) @(posedge clk);
        send_start = cycle;
        for (int i = 0; i < 100; i++) send_packet(9 * 128, 9, 1'b1);
        @(negedge clk);
        in_tvalid   = 1'b0;
        send_cycles = cycle - send_start;
      end
      "enq_backpressure": begin
        enq_ready_percent = 5;
        drop_percent = 5;
        short_percent = 20;
        random_traffic(200);
      end
      "length_errors": begin
        short_percent = 40;
        random_traffic(300);
      end
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    @(negedge clk);
    in_tvalid = 1'b0;
    repeat (400) @(posedge clk);
    if (desc_expect.size() != 0) fail($sformatf("%0d packet ends never came", desc_expect.size()));
    if (len_errs_seen != expected_len_errs)
      fail($sformatf("length errors %0d, expected %0d", len_errs_seen, expected_len_errs));
    if (qid_errs_seen != expected_qid_errs)
      fail($sformatf("port errors %0d, expected %0d", qid_errs_seen, expected_qid_errs));
    if (short_percent > 0 && shorts_seen == 0) fail("no packet end carried unused cells");
    if (test_name == "back_to_back" && send_cycles > 300 + 2)
      fail($sformatf("300 one-beat packets took %0d cycles", send_cycles));
    if (test_name == "mcast_body" && send_cycles > 100 * (MAX_COPIES + MCAST_DEC_OFFSET) + 2)
      fail($sformatf("100 nine-beat packets of seven copies took %0d cycles", send_cycles));
    if (errors == 0)
      $display(
          "PASS %s: %0d writes, %0d packet ends, %0d short, %0d cycles sending",
          test_name,
          writes_seen,
          descs_seen,
          shorts_seen,
          send_cycles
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
