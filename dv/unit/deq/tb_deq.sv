module tb_deq #(
    parameter int unsigned LAUNCH_LAT = 4,
    parameter int unsigned RES_DEPTH  = 8
);
  import sht_pkg::*;

  localparam int unsigned TAG_W = 4;
  localparam int unsigned PAIR_W = $bits(pair_t);
  localparam int unsigned SLOTS = 2;

  // 64-byte frames at 100 Gb/s take 84 bytes of line time, 148.8 Mpps against a 575 MHz clock
  localparam int unsigned PORT_100G_PKTS_MILLI = 259;

  // 200 Gb/s of 64-byte and of 129-byte frames, with 20 bytes of line overhead each
  localparam int unsigned LINE_64_PKTS_MILLI = 518;
  localparam int unsigned LINE_129_PKTS_MILLI = 292;
  localparam int unsigned LINE_257_PKTS_MILLI = 157;

  logic clk = 1'b0;
  logic rst_n;
  logic sched_launch_valid;
  port_t sched_launch_port;
  logic ready;
  logic ready_prev;
  logic beat_sent;
  bit beat_sent_due;
  logic launch_valid;
  launch_t launch;
  logic dqr_valid;
  logic dqr_ready;
  pair_t dqr_pair;
  logic [TAG_W-1:0] dqr_tag;
  logic dqd_valid;
  logic [BEAT_DATA_W-1:0] dqd_data;
  logic [TAG_W-1:0] dqd_tag;
  logic dql_valid;
  pair_t dql_next;
  logic eg_tvalid;
  logic eg_tready;
  logic [BEAT_DATA_W-1:0] eg_tdata;
  logic [BEAT_KEEP_W-1:0] eg_tkeep;
  logic eg_tlast;
  port_t eg_tdest;
  eg_user_t eg_tuser;
  logic pkt_valid;
  qid_t pkt_qid;
  pkt_bytes_t pkt_bytes;

  always #5 clk = !clk;

  sht_deq #(
      .LAUNCH_LAT(LAUNCH_LAT),
      .RES_DEPTH (RES_DEPTH)
  ) u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_sched_launch_valid(sched_launch_valid),
      .i_sched_launch_port (sched_launch_port),
      .o_ready             (ready),
      .o_beat_sent         (beat_sent),
      .i_launch_valid      (launch_valid),
      .i_launch            (launch),
      .o_dqr_valid         (dqr_valid),
      .i_dqr_ready         (dqr_ready),
      .o_dqr_pair          (dqr_pair),
      .o_dqr_tag           (dqr_tag),
      .i_dqd_valid         (dqd_valid),
      .i_dqd_data          (dqd_data),
      .i_dqd_tag           (dqd_tag),
      .i_dql_valid         (dql_valid),
      .i_dql_next          (dql_next),
      .o_eg_tvalid         (eg_tvalid),
      .i_eg_tready         (eg_tready),
      .o_eg_tdata          (eg_tdata),
      .o_eg_tkeep          (eg_tkeep),
      .o_eg_tlast          (eg_tlast),
      .o_eg_tdest          (eg_tdest),
      .o_eg_tuser          (eg_tuser),
      .o_pkt_valid         (pkt_valid),
      .o_pkt_qid           (pkt_qid),
      .o_pkt_bytes         (pkt_bytes)
  );

  typedef struct {
    logic [BEAT_DATA_W-1:0] data;
    logic [BEAT_KEEP_W-1:0] keep;
    logic last;
    eg_user_t user;
  } beat_t;

  typedef struct {
    int unsigned packet;
    int unsigned index;
    logic [BEAT_DATA_W-1:0] data;
    pair_t next;
  } cell_pair_t;

  typedef struct {
    qid_t qid;
    pkt_bytes_t bytes;
  } pkt_t;

  // knobs
  string test_name;
  int unsigned packets_wanted;
  int unsigned launch_pct;
  int unsigned ready_pct;
  int unsigned one_bank_pct;
  int unsigned small_pct;
  int unsigned port_mask;
  int unsigned max_bytes;
  int unsigned fixed_bytes;
  int unsigned min_beats_milli;
  int unsigned min_pkts_milli;
  int unsigned reset_cycle;
  int unsigned reset_lost;
  int unsigned dqr_low_pct;
  int unsigned launch_gap;
  bit port_round_robin;
  bit expect_shared;
  bit one_queue;
  qid_t queue_qid;

  // cell buffer stand-in
  cell_pair_t pairs[logic [PAIR_W-1:0]];
  bit cell_used[NUM_CELLS];
  bit ret_valid[$];
  beat_t ret_unused[$];
  logic [BEAT_DATA_W-1:0] ret_data[$];
  logic [TAG_W-1:0] ret_tag[$];
  bit link_valid_q[$];
  pair_t link_next_q[$];
  bit second_read;
  bit dqr_low_prev;

  // queue manager stand-in
  launch_t desc_due[$];
  longint desc_cycle[$];

  // scoreboard
  beat_t expect_beats[NUM_PORTS][$];
  pkt_t expect_pkts[NUM_PORTS][$];
  pkt_t sent_pkts[$];
  int unsigned packet_next_index[int unsigned];
  int unsigned packet_beats_left[int unsigned];
  int packet_port[int unsigned];
  int unsigned port_order[NUM_PORTS][$];
  int unsigned launch_order[$];
  int unsigned egress_order[NUM_PORTS][$];
  bit egress_open[NUM_PORTS];
  int unsigned unstarted;
  int unsigned port_packets[NUM_PORTS];
  int unsigned shared_launches;
  longint last_launch;
  int unsigned next_port;

  longint cycle;
  int unsigned errors;
  int unsigned launched;
  int unsigned beats_out;
  int unsigned pkts_out;
  int unsigned window_beats;
  int unsigned window_pkts;
  longint window_start;
  bit hold_check;
  logic [BEAT_DATA_W-1:0] held_data;
  logic [BEAT_KEEP_W-1:0] held_keep;
  logic held_last;
  port_t held_dest;
  eg_user_t held_user;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic logic [BEAT_DATA_W-1:0] random_beat();
    logic [BEAT_DATA_W-1:0] value;
    for (int i = 0; i < BEAT_DATA_W / 32; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic cell_id_t free_cell(int bank);
    cell_id_t id;
    do begin
      id.bank = (bank >= 0) ? bank_t'(bank) : bank_t'($urandom_range(NUM_BANKS - 1));
      id.row  = row_t'($urandom_range(BANK_ROWS - 1));
    end while (cell_used[id]);
    cell_used[id] = 1'b1;
    return id;
  endfunction

  function automatic logic [BEAT_KEEP_W-1:0] keep_model(int unsigned bytes, bit last);
    int unsigned valid_bytes;
    logic [BEAT_KEEP_W-1:0] keep;
    valid_bytes = bytes - (bytes - 1) / BEAT_BYTES * BEAT_BYTES;
    keep = '1;
    if (last) begin
      keep = '0;
      for (int i = 0; i < valid_bytes; i++) begin
        keep[i] = 1'b1;
      end
    end
    return keep;
  endfunction

  // one packet: its chain in the stand-in and its beats in the scoreboard
  function automatic launch_t build_packet(port_t port, int unsigned packet);
    launch_t entry;
    int unsigned bytes;
    int unsigned beats;
    int unsigned cells;
    pair_t chain[$];
    eg_user_t user;
    if (fixed_bytes != 0) begin
      bytes = fixed_bytes;
    end else if ($urandom_range(99) < small_pct) begin
      bytes =
          $urandom_range((max_bytes < 2 * BEAT_BYTES) ? max_bytes : 2 * BEAT_BYTES, MIN_PKT_BYTES);
    end else begin
      bytes = $urandom_range(max_bytes, MIN_PKT_BYTES);
    end
    beats = (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
    cells = (bytes + CELL_BYTES - 1) / CELL_BYTES;
    for (int b = 0; b < beats; b++) begin
      pair_t pair;
      pair = '0;
      pair.c0 = free_cell(-1);
      pair.two = (2 * b + 1) < cells;
      if (pair.two) begin
        pair.c1 = free_cell(($urandom_range(99) < one_bank_pct) ? int'(pair.c0.bank) : -1);
      end
      chain.push_back(pair);
    end
    user.qid  = one_queue ? queue_qid : qid_t'($urandom_range(NUM_QUEUES - 1));
    user.mark = $urandom_range(3) == 0;
    user.err  = $urandom_range(7) == 0;
    for (int b = 0; b < beats; b++) begin
      cell_pair_t entry_pair;
      beat_t beat;
      entry_pair.packet = packet;
      entry_pair.index = b;
      entry_pair.data = random_beat();
      entry_pair.next = (b + 1 < beats) ? chain[b+1] : pair_t'({$urandom, $urandom});
      pairs[chain[b]] = entry_pair;
      beat.data = entry_pair.data;
      beat.last = b == beats - 1;
      beat.keep = keep_model(bytes, beat.last);
      beat.user = user;
      expect_beats[port].push_back(beat);
    end
    expect_pkts[port].push_back('{qid: user.qid, bytes: pkt_bytes_t'(bytes)});
    packet_next_index[packet] = 0;
    packet_beats_left[packet] = beats;
    packet_port[packet] = int'(port);
    port_order[port].push_back(packet);
    launch_order.push_back(packet);
    egress_order[port].push_back(packet);
    entry = '0;
    entry.qid = user.qid;
    entry.port = port;
    entry.desc.head = chain[0];
    entry.desc.bytes = pkt_bytes_t'(bytes);
    entry.desc.cells = pkt_cells_t'(cells);
    entry.desc.mark = user.mark;
    entry.desc.err = user.err;
    return entry;
  endfunction

  task automatic configure();
    packets_wanted = 3000;
    launch_pct = 50;
    ready_pct = 70;
    one_bank_pct = 10;
    small_pct = 50;
    port_mask = (1 << NUM_PORTS) - 1;
    max_bytes = 3000;
    fixed_bytes = 0;
    min_beats_milli = 0;
    min_pkts_milli = 0;
    reset_cycle = 0;
    dqr_low_pct = 0;
    launch_gap = 0;
    port_round_robin = 1'b0;
    expect_shared = 1'b1;
    one_queue = 1'b0;
    queue_qid = qid_t'($urandom_range(NUM_QUEUES - 1));
    case (test_name)
      "random": begin
      end
      "jumbo": begin
        packets_wanted = 300;
        small_pct = 10;
        max_bytes = MAX_PKT_BYTES;
      end
      "backpressure": begin
        ready_pct  = 15;
        launch_pct = 90;
      end
      // the cell buffer also holds reads off in every other cycle when one bank has free rows
      "onebank": begin
        one_bank_pct = 60;
        dqr_low_pct  = 30;
      end
      "stream": begin
        launch_pct = 100;
        ready_pct = 100;
        one_bank_pct = 0;
        small_pct = 0;
        max_bytes = MAX_PKT_BYTES;
        packets_wanted = 400;
        // ports in turn after the last launch, as the scheduler picks them
        port_round_robin = 1'b1;
        expect_shared = 1'b0;
        min_beats_milli = 900;
      end
      // long packets with TREADY high in half the cycles, which the stream must fill
      "toggle": begin
        launch_pct = 100;
        ready_pct = 50;
        one_bank_pct = 0;
        small_pct = 0;
        max_bytes = MAX_PKT_BYTES;
        packets_wanted = 300;
        port_round_robin = 1'b1;
        expect_shared = 1'b0;
        min_beats_milli = 470;
      end
      "reset": begin
        reset_cycle = 3000;
        launch_pct  = 90;
      end
      // one queue feeding the 100GbE port, relaunched as often as the queue manager allows
      "single": begin
        launch_pct = 100;
        ready_pct = 100;
        one_bank_pct = 0;
        small_pct = 100;
        max_bytes = MIN_PKT_BYTES;
        port_mask = 1 << 4;
        launch_gap = RELAUNCH_GAP;
        expect_shared = LAUNCH_LAT >= RELAUNCH_GAP;
        one_queue = 1'b1;
        min_pkts_milli = PORT_100G_PKTS_MILLI;
      end
      // many queues of the 100GbE port, launched whenever a slot is free
      "burst64": begin
        launch_pct = 100;
        ready_pct = 100;
        one_bank_pct = 0;
        small_pct = 100;
        max_bytes = MIN_PKT_BYTES;
        port_mask = 1 << 4;
        min_pkts_milli = PORT_100G_PKTS_MILLI;
      end
      // both slots held by one port most of the time
      "oneport": begin
        packets_wanted = 1000;
        launch_pct = 80;
        ready_pct = 60;
        small_pct = 40;
        max_bytes = MAX_PKT_BYTES;
        port_mask = 1 << 2;
      end
      // minimum-size packets over every port in turn, launched whenever there is room
      "agg64": begin
        launch_pct = 100;
        ready_pct = 100;
        one_bank_pct = 0;
        fixed_bytes = MIN_PKT_BYTES;
        port_round_robin = 1'b1;
        expect_shared = 1'b0;
        min_pkts_milli = LINE_64_PKTS_MILLI;
      end
      // two beats per packet, the second carrying one byte
      "agg129": begin
        launch_pct = 100;
        ready_pct = 100;
        one_bank_pct = 0;
        fixed_bytes = BEAT_BYTES + 1;
        port_round_robin = 1'b1;
        expect_shared = 1'b0;
        min_pkts_milli = LINE_129_PKTS_MILLI;
      end
      // every packet waits behind the one before it, so reads follow one chain walk
      "hol129": begin
        launch_pct = 100;
        ready_pct = 100;
        one_bank_pct = 0;
        fixed_bytes = BEAT_BYTES + 1;
        port_mask = 1 << 4;
        min_pkts_milli = LINE_129_PKTS_MILLI;
      end
      // three beats per packet on one port, so every read after the first follows a link
      "hol257": begin
        launch_pct = 100;
        ready_pct = 100;
        one_bank_pct = 0;
        fixed_bytes = 2 * BEAT_BYTES + 1;
        port_mask = 1 << 4;
        min_pkts_milli = LINE_257_PKTS_MILLI;
      end
      // one-beat packets of two cells, many in one bank, so a slot often takes its packet in
      // the cycle of a second read
      "onebank65": begin
        launch_pct = 100;
        ready_pct = 100;
        one_bank_pct = 50;
        fixed_bytes = MIN_PKT_BYTES + 1;
        port_round_robin = 1'b1;
        expect_shared = 1'b0;
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
    $display("tb_deq: test %s, launch latency %0d, %0d reservations", test_name, LAUNCH_LAT,
             RES_DEPTH);
  endtask

  task automatic step();
    bit launching;
    bit gap_ok;
    bit want;
    port_t port;
    logic eg_valid_before;
    logic [BEAT_DATA_W-1:0] eg_data_before;
    logic [BEAT_KEEP_W-1:0] eg_keep_before;
    logic eg_last_before;
    port_t eg_dest_before;
    eg_user_t eg_user_before;

    // the egress outputs come from registers, so no input of this cycle may move them
    eg_valid_before = eg_tvalid;
    eg_data_before = eg_tdata;
    eg_keep_before = eg_tkeep;
    eg_last_before = eg_tlast;
    eg_dest_before = eg_tdest;
    eg_user_before = eg_tuser;

    // cell buffer returns, the link a cycle ahead of the data
    dqd_valid = 1'b0;
    dqd_data = 'x;
    dqd_tag = 'x;
    dql_valid = 1'b0;
    dql_next = 'x;
    if (ret_valid.size() != 0) begin
      bit valid;
      valid = ret_valid.pop_front();
      if (valid) begin
        dqd_valid = 1'b1;
        dqd_data  = ret_data.pop_front();
        dqd_tag   = ret_tag.pop_front();
      end
    end
    if (link_valid_q.size() != 0) begin
      bit valid;
      pair_t next;
      valid = link_valid_q.pop_front();
      next  = link_next_q.pop_front();
      if (valid) begin
        dql_valid = 1'b1;
        dql_next  = next;
      end
    end
    dqr_ready = !second_read && !(dqr_low_prev == 1'b0 && $urandom_range(99) < dqr_low_pct);
    dqr_low_prev = !second_read && !dqr_ready;

    // descriptor due
    launch_valid = 1'b0;
    launch = 'x;
    if (desc_cycle.size() != 0 && desc_cycle[0] == cycle) begin
      void'(desc_cycle.pop_front());
      launch_valid = 1'b1;
      launch = desc_due.pop_front();
    end

    // Ready follows the descriptor queue only. An entry is freed when a slot takes its packet, at
    // or before the first read, and each of the two slots holds at most one packet that has not
    // read yet; ready keeps one entry for the launch that may follow the previous ready cycle.
    begin
      bit room;
      bit full;
      room = unstarted < RES_DEPTH - 1;
      full = unstarted >= RES_DEPTH - 1 + SLOTS;
      if ((room && ready !== 1'b1) || (full && ready !== 1'b0)) begin
        fail($sformatf("ready %b with %0d packets not started", ready, unstarted));
      end
    end

    // one pulse per beat sent, in the cycle after it
    if (beat_sent !== beat_sent_due) begin
      fail($sformatf("beat sent pulse %b, expected %b", beat_sent, beat_sent_due));
    end

    // scheduler stand-in
    launching = 1'b0;
    port = '0;
    gap_ok = launch_gap == 0 || cycle - last_launch >= longint'(launch_gap);
    // any port of the mask while the queue has room, which any ready shows
    want = $urandom_range(99) < launch_pct;
    if (launched < packets_wanted && gap_ok && want && ready_prev) begin
      int unsigned start;
      start = port_round_robin ? next_port : $urandom_range(NUM_PORTS - 1);
      for (int i = 0; i < NUM_PORTS && !launching; i++) begin
        int unsigned p;
        p = (start + i) % NUM_PORTS;
        if (port_mask[p]) begin
          launching = 1'b1;
          port = port_t'(p);
        end
      end
    end
    sched_launch_valid = launching;
    sched_launch_port  = launching ? port : port_t'($urandom_range(NUM_PORTS - 1));
    if (launching) begin
      desc_due.push_back(build_packet(port, launched));
      desc_cycle.push_back(cycle + longint'(LAUNCH_LAT));
      unstarted++;
      if (port_packets[port] != 0) begin
        shared_launches++;
      end
      port_packets[port]++;
      last_launch = cycle;
      next_port   = (int'(port) + 1) % NUM_PORTS;
      launched++;
    end

    eg_tready  = $urandom_range(99) < ready_pct;
    ready_prev = ready;

    #1;

    if (eg_tvalid !== eg_valid_before || eg_tdata !== eg_data_before || eg_tkeep !== eg_keep_before
        || eg_tlast !== eg_last_before || eg_tdest !== eg_dest_before
        || eg_tuser !== eg_user_before) begin
      fail("an egress output moved with an input in mid-cycle");
    end

    // read requests
    second_read = 1'b0;
    if (dqr_valid && dqr_ready) begin
      if (!pairs.exists(dqr_pair)) begin
        fail($sformatf("read of pair %h that is not stored or was read before", dqr_pair));
        ret_valid.push_back(1'b0);
      end else begin
        cell_pair_t entry_pair;
        entry_pair = pairs[dqr_pair];
        pairs.delete(dqr_pair);
        cell_used[dqr_pair.c0] = 1'b0;
        if (dqr_pair.two) begin
          cell_used[dqr_pair.c1] = 1'b0;
          second_read = dqr_pair.c0.bank == dqr_pair.c1.bank;
        end
        if (entry_pair.index != packet_next_index[entry_pair.packet]) begin
          fail($sformatf(
               "packet %0d beat %0d read out of order", entry_pair.packet, entry_pair.index));
        end

        // a packet of a port reads only after every earlier packet of that port is read out
        begin
          int port_index;
          port_index = packet_port[entry_pair.packet];
          if (port_order[port_index][0] != entry_pair.packet) begin
            fail($sformatf(
                 "port %0d packet %0d read while packet %0d ahead of it has reads left",
                 port_index,
                 entry_pair.packet,
                 port_order[port_index][0]
                 ));
          end
          if (entry_pair.index == 0) begin
            unstarted--;
          end
          packet_next_index[entry_pair.packet]++;
          packet_beats_left[entry_pair.packet]--;
          if (packet_beats_left[entry_pair.packet] == 0) begin
            port_packets[port_index]--;
            port_order[port_index].delete(0);
          end
        end
        // the stand-in returns the link CB_LINK_LAT and the data CB_RD_LAT cycles after the accept
        while (ret_valid.size() < CB_RD_LAT - 1) begin
          ret_valid.push_back(1'b0);
        end
        ret_valid.push_back(1'b1);
        ret_data.push_back(entry_pair.data);
        ret_tag.push_back(dqr_tag);
        while (link_valid_q.size() < CB_LINK_LAT - 1) begin
          link_valid_q.push_back(1'b0);
          link_next_q.push_back('x);
        end
        link_valid_q.push_back(1'b1);
        link_next_q.push_back(entry_pair.next);
      end
    end else begin
      while (ret_valid.size() < CB_RD_LAT - 1) begin
        ret_valid.push_back(1'b0);
      end
      ret_valid.push_back(1'b0);
      while (link_valid_q.size() < CB_LINK_LAT - 1) begin
        link_valid_q.push_back(1'b0);
        link_next_q.push_back('x);
      end
      link_valid_q.push_back(1'b0);
      link_next_q.push_back('x);
    end

    // egress stream rules
    if (hold_check) begin
      if (!eg_tvalid) begin
        fail("TVALID dropped before TREADY");
      end else if (eg_tdata !== held_data || eg_tkeep !== held_keep || eg_tlast !== held_last
                   || eg_tdest !== held_dest || eg_tuser !== held_user) begin
        fail("egress payload changed before TREADY");
      end
    end
    hold_check = eg_tvalid && !eg_tready;
    held_data = eg_tdata;
    held_keep = eg_tkeep;
    held_last = eg_tlast;
    held_dest = eg_tdest;
    held_user = eg_tuser;

    beat_sent_due = eg_tvalid && eg_tready;
    if (eg_tvalid && eg_tready) begin
      beats_out++;
      window_beats++;

      // packets start in launch order across ports
      if (int'(eg_tdest) < NUM_PORTS && !egress_open[eg_tdest]
          && egress_order[eg_tdest].size() != 0) begin
        int unsigned packet;
        packet = egress_order[eg_tdest].pop_front();
        if (launch_order.size() == 0) begin
          fail($sformatf("port %0d packet %0d started with no launch outstanding", eg_tdest, packet
               ));
        end else if (launch_order[0] != packet) begin
          fail($sformatf(
               "port %0d packet %0d started ahead of packet %0d launched before it",
               eg_tdest,
               packet,
               launch_order[0]
               ));
          foreach (launch_order[i]) begin
            if (launch_order[i] == packet) begin
              launch_order.delete(i);
              break;
            end
          end
        end else begin
          void'(launch_order.pop_front());
        end
      end
      if (int'(eg_tdest) < NUM_PORTS) begin
        egress_open[eg_tdest] = !eg_tlast;
      end

      if (int'(eg_tdest) >= NUM_PORTS || expect_beats[eg_tdest].size() == 0) begin
        fail($sformatf("unexpected beat on port %0d", eg_tdest));
      end else begin
        beat_t want;
        want = expect_beats[eg_tdest].pop_front();
        if (eg_tdata !== want.data) begin
          fail($sformatf("port %0d beat data differs", eg_tdest));
        end
        if (eg_tkeep !== want.keep) begin
          fail($sformatf("port %0d tkeep %h, expected %h", eg_tdest, eg_tkeep, want.keep));
        end
        if (eg_tlast !== want.last) begin
          fail($sformatf("port %0d tlast %b, expected %b", eg_tdest, eg_tlast, want.last));
        end
        if (eg_tuser !== want.user) begin
          fail($sformatf("port %0d tuser %h, expected %h", eg_tdest, eg_tuser, want.user));
        end
        if (want.last) begin
          sent_pkts.push_back(expect_pkts[eg_tdest].pop_front());
          pkts_out++;
          window_pkts++;
        end
      end
    end

    // packet statistics, one cycle after the last beat
    if (pkt_valid) begin
      if (sent_pkts.size() == 0) begin
        fail("packet pulse without a packet");
      end else begin
        pkt_t want;
        want = sent_pkts.pop_front();
        if (pkt_qid !== want.qid || pkt_bytes !== want.bytes) begin
          fail($sformatf(
               "packet pulse qid %0d bytes %0d, expected %0d %0d",
               pkt_qid,
               pkt_bytes,
               want.qid,
               want.bytes
               ));
        end
      end
    end
  endtask

  // reset in mid-traffic: packets in flight are lost and the stand-ins start over
  task automatic mid_reset();
    rst_n = 1'b0;
    sched_launch_valid = 1'b0;
    ready_prev = 1'b0;
    beat_sent_due = 1'b0;
    launch_valid = 1'b0;
    dqd_valid = 1'b0;
    dql_valid = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    reset_lost = launched - pkts_out;
    ret_valid.delete();
    ret_data.delete();
    ret_tag.delete();
    link_valid_q.delete();
    link_next_q.delete();
    desc_due.delete();
    desc_cycle.delete();
    sent_pkts.delete();
    foreach (pairs[key]) begin
      pair_t pair;
      pair = key;
      cell_used[pair.c0] = 1'b0;
      if (pair.two) begin
        cell_used[pair.c1] = 1'b0;
      end
    end
    pairs.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      expect_beats[p].delete();
      expect_pkts[p].delete();
      port_order[p].delete();
      egress_order[p].delete();
      egress_open[p]  = 1'b0;
      port_packets[p] = 0;
    end
    launch_order.delete();
    unstarted = 0;
    second_read = 1'b0;
    hold_check = 1'b0;
    rst_n = 1'b1;
    $display("tb_deq: reset at cycle %0d, %0d packets lost, traffic continues in the next cycle",
             cycle, reset_lost);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end
    configure();
    errors = 0;
    launched = 0;
    beats_out = 0;
    pkts_out = 0;
    reset_lost = 0;
    unstarted = 0;
    shared_launches = 0;
    last_launch = 0;
    next_port = 0;
    second_read = 1'b0;
    dqr_low_prev = 1'b0;
    hold_check = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_packets[p] = 0;
      egress_open[p]  = 1'b0;
    end
    rst_n = 1'b0;
    sched_launch_valid = 1'b0;
    sched_launch_port = '0;
    ready_prev = 1'b0;
    beat_sent_due = 1'b0;
    launch_valid = 1'b0;
    launch = '0;
    dqr_ready = 1'b1;
    dqd_valid = 1'b0;
    dqd_data = '0;
    dqd_tag = '0;
    dql_valid = 1'b0;
    dql_next = '0;
    eg_tready = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle = 0;
    window_start = 0;
    window_beats = 0;
    window_pkts = 0;

    while ((launched < packets_wanted || pkts_out + reset_lost < launched) && cycle < 400000) begin
      @(posedge clk);
      #1;
      if (reset_cycle != 0 && cycle == longint'(reset_cycle)) begin
        mid_reset();
      end
      if (cycle == 200) begin
        window_start = cycle;
        window_beats = 0;
        window_pkts  = 0;
      end
      step();
      cycle++;
    end
    repeat (4) begin
      @(posedge clk);
      #1;
      step();
      cycle++;
    end

    if (pkts_out + reset_lost != launched) begin
      fail($sformatf(
           "%0d packets launched, %0d sent, %0d lost to reset", launched, pkts_out, reset_lost));
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (expect_beats[p].size() != 0) begin
        fail($sformatf("port %0d still expects %0d beats", p, expect_beats[p].size()));
      end
    end
    if (sent_pkts.size() != 0) begin
      fail($sformatf("%0d packet pulses missing", sent_pkts.size()));
    end
    if (pairs.size() != 0) begin
      fail($sformatf("%0d pairs never read", pairs.size()));
    end
    $display("tb_deq: %0d launches found a packet of their port in flight", shared_launches);
    if (expect_shared && shared_launches == 0) begin
      fail("no port ever held both slots");
    end

    begin
      int unsigned beat_milli;
      int unsigned pkt_milli;
      beat_milli = window_beats * 1000 / int'(cycle - window_start);
      pkt_milli  = window_pkts * 1000 / int'(cycle - window_start);
      $display("tb_deq: %0d packets, %0d beats; %0d.%03d beats and %0d.%03d packets per cycle",
               pkts_out, beats_out, beat_milli / 1000, beat_milli % 1000, pkt_milli / 1000,
               pkt_milli % 1000);
      if (beat_milli < min_beats_milli) begin
        fail($sformatf("beat rate 0.%03d below 0.%03d", beat_milli, min_beats_milli));
      end
      if (pkt_milli < min_pkts_milli) begin
        fail($sformatf("packet rate 0.%03d below 0.%03d", pkt_milli, min_pkts_milli));
      end
    end

    if (errors == 0) begin
      $display("PASS tb_deq %s", test_name);
    end else begin
      $display("FAIL tb_deq %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
