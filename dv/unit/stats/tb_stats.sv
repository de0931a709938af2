module tb_stats;
  import sht_pkg::*;

  // the model steps its own variables in order within one clock edge
  /* verilator lint_off BLKSEQ */

  localparam int unsigned NUM_KINDS = 4;
  localparam int unsigned K_PKTS = 0;
  localparam int unsigned K_BYTES = 1;
  localparam int unsigned K_DROPS = 2;
  localparam int unsigned K_MARKS = 3;
  // drops of admission and of abandoned segments, kept apart because the second may wait
  localparam int unsigned K_DROPS_ADM = 4;
  localparam int unsigned K_DROPS_SEG = 5;
  localparam int unsigned NUM_HIST = 6;
  localparam int unsigned WORD_WMARK = 6;
  localparam int unsigned INIT_LIMIT = 1100;
  localparam int unsigned ANSWER_LIMIT = 16;
  // a counter read may return any value the counter held from this many cycles before its accept
  localparam int unsigned READ_BEFORE = 8;
  localparam int unsigned SEG_BEFORE = 32;
  localparam int unsigned WRAP_WINDOW = 12;

  typedef struct {
    int cycle;
    longint unsigned value;
  } hist_t;

  typedef struct {
    int accept;
    int q;
    int word;
    bit exact;
    bit [31:0] expected;
  } read_t;

  typedef struct {
    bit valid;
    int q;
    bit [31:0] lo;
    longint unsigned choices[$];
  } capture_t;

  logic clk;
  logic rst_n;
  logic init_done;
  logic pkt_valid;
  qid_t pkt_qid;
  pkt_bytes_t pkt_bytes;
  logic drop_valid;
  qid_t drop_qid;
  logic mark_valid;
  qid_t mark_qid;
  logic occ_valid;
  qid_t occ_qid;
  cell_cnt_t occ_cells;
  logic rsv_valid;
  qid_t rsv_qid;
  cell_cnt_t rsv_cells;
  logic seg_valid;
  qid_t seg_qid;
  cell_cnt_t seg_pkts;
  cell_cnt_t pool_used[NUM_POOLS];
  logic [NUM_POOLS-1:0][CELL_CNT_W-1:0] pool_size;
  logic rd_valid;
  logic rd_ready;
  qid_t rd_qid;
  logic [2:0] rd_word;
  cell_cnt_t rd_restart;
  logic rd_resp_valid;
  logic [31:0] rd_data;
  logic watermark;
  logic counter_wrap;

  sht_stats dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .o_init_done     (init_done),
      .i_pkt_valid     (pkt_valid),
      .i_pkt_qid       (pkt_qid),
      .i_pkt_bytes     (pkt_bytes),
      .i_drop_valid    (drop_valid),
      .i_drop_qid      (drop_qid),
      .i_mark_valid    (mark_valid),
      .i_mark_qid      (mark_qid),
      .i_occ_valid     (occ_valid),
      .i_occ_qid       (occ_qid),
      .i_occ_cells     (occ_cells),
      .i_rsv_valid     (rsv_valid),
      .i_rsv_qid       (rsv_qid),
      .i_rsv_cells     (rsv_cells),
      .i_seg_drop_valid(seg_valid),
      .i_seg_drop_qid  (seg_qid),
      .i_seg_drop_pkts (seg_pkts),
      .i_pool_used     (pool_used),
      .i_pool_size     (pool_size),
      .i_rd_valid      (rd_valid),
      .o_rd_ready      (rd_ready),
      .i_rd_qid        (rd_qid),
      .i_rd_word       (rd_word),
      .i_rd_restart    (rd_restart),
      .o_rd_resp_valid (rd_resp_valid),
      .o_rd_data       (rd_data),
      .o_watermark     (watermark),
      .o_counter_wrap  (counter_wrap)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  string test_name;
  int seed;
  int cycle;
  int errors;
  int checks;

  // model
  longint unsigned m_count[NUM_HIST][NUM_QUEUES];
  hist_t m_hist[NUM_HIST][NUM_QUEUES][$];
  int m_wmark[NUM_QUEUES];
  capture_t m_capture[2];
  read_t m_reads[$];
  int m_wraps[$];
  bit m_pool_full[NUM_POOLS];
  int reset_cycle;
  bit init_seen;

  // traffic knobs
  int span;
  int rate_pkt;
  int rate_dec;
  int rate_occ;
  int rate_rsv;
  int rate_seg;
  int rate_read;
  bit traffic_on;
  bit reads_on;
  int read_gap;
  int last_q;

  // coverage of the cases that matter
  int cov_same_cycle_read;
  int cov_back_to_back[NUM_KINDS];
  int cov_capture;
  int cov_live_hi;
  int cov_wraps;
  int cov_watermarks;
  int cov_wmark_meet;
  int reads_done;

  function automatic void fail(string msg);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "FAIL test %s stopped after %0d errors", test_name, errors);
  endfunction

  function automatic longint unsigned kind_mask(int k);
    return (k == K_DROPS || k == K_MARKS) ? 64'hFFFF_FFFF : 64'hFFFF_FFFF_FFFF_FFFF;
  endfunction

  // counter changes with their cycle, kept long enough for the read window
  function automatic void model_add(int k, int q, longint unsigned step);
    longint unsigned old_value;
    longint unsigned new_value;
    old_value = m_count[k][q];
    new_value = (old_value + step) & kind_mask(k);
    if (new_value < old_value && k < NUM_KINDS) m_wraps.push_back(cycle);
    m_count[k][q] = new_value;
    if (m_hist[k][q].size() != 0 && m_hist[k][q][$].cycle == cycle) begin
      cov_back_to_back[k]++;
      m_hist[k][q][$].value = new_value;
    end else begin
      if (m_hist[k][q].size() != 0 && m_hist[k][q][$].cycle == cycle - 1) cov_back_to_back[k]++;
      m_hist[k][q].push_back('{cycle, new_value});
    end
    while (m_hist[k][q].size() > 1 && m_hist[k][q][1].cycle < cycle - 128) begin
      void'(m_hist[k][q].pop_front());
    end
  endfunction

  // every value the counter held from the first cycle on
  function automatic void values_since(int k, int q, int first, ref longint unsigned values[$]);
    longint unsigned start;
    int n;
    start = 0;
    n = m_hist[k][q].size();
    values.delete();
    for (int i = 0; i < n; i++) begin
      if (m_hist[k][q][i].cycle <= first) start = m_hist[k][q][i].value;
    end
    values.push_back(start);
    for (int i = 0; i < n; i++) begin
      if (m_hist[k][q][i].cycle > first) values.push_back(m_hist[k][q][i].value);
    end
  endfunction

  function automatic void model_reset();
    for (int k = 0; k < NUM_HIST; k++) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        m_count[k][q] = 0;
        m_hist[k][q].delete();
      end
    end
    foreach (m_wmark[q]) m_wmark[q] = 0;
    m_capture[0].valid = 0;
    m_capture[1].valid = 0;
    m_reads.delete();
    m_wraps.delete();
    foreach (m_pool_full[p]) m_pool_full[p] = 0;
  endfunction

  // backdoor for the wrap test, both copies of a counter
  function automatic void preload(int k, int q, longint unsigned value);
    case (k)
      K_PKTS: begin
        dut.u_pkts.u_count.g_flop.mem[q] = value;
        dut.u_pkts.u_read_copy.g_flop.mem[q] = value;
      end
      K_BYTES: begin
        dut.u_bytes.u_count.g_flop.mem[q] = value;
        dut.u_bytes.u_read_copy.g_flop.mem[q] = value;
      end
      K_DROPS: begin
        dut.u_drops.u_count.g_flop.mem[q] = 32'(value);
        dut.u_drops.u_read_copy.g_flop.mem[q] = 32'(value);
      end
      default: begin
        dut.u_marks.u_count.g_flop.mem[q] = 32'(value);
        dut.u_marks.u_read_copy.g_flop.mem[q] = 32'(value);
      end
    endcase
    m_count[k][q] = value;
    m_hist[k][q].delete();
    m_hist[k][q].push_back('{cycle, value});
    if (k == K_DROPS) begin
      m_count[K_DROPS_ADM][q] = value;
      m_hist[K_DROPS_ADM][q].delete();
      m_hist[K_DROPS_ADM][q].push_back('{cycle, value});
      m_count[K_DROPS_SEG][q] = 0;
      m_hist[K_DROPS_SEG][q].delete();
    end
  endfunction

  // one read answered, oldest first
  function automatic void check_answer();
    read_t r;
    longint unsigned values[$];
    int k;
    bit hi;
    bit ok;
    if (m_reads.size() == 0) begin
      fail("answer with no read outstanding");
      return;
    end
    r = m_reads.pop_front();
    reads_done++;
    checks++;
    if (cycle - r.accept > ANSWER_LIMIT)
      fail($sformatf("read answered after %0d cycles", cycle - r.accept));
    if (r.exact) begin
      if (rd_data !== r.expected) begin
        fail($sformatf("STATS_WMARK[%0d] read %0d expected %0d", r.q, rd_data, r.expected));
      end
      return;
    end
    k  = (r.word < 4) ? r.word / 2 : r.word - 2;
    hi = (r.word < 4) && r.word[0];
    if (k == K_DROPS) begin
      longint unsigned adm[$];
      longint unsigned seg[$];
      values_since(K_DROPS_ADM, r.q, r.accept - READ_BEFORE, adm);
      values_since(K_DROPS_SEG, r.q, r.accept - SEG_BEFORE, seg);
      values.delete();
      foreach (adm[a]) foreach (seg[b]) values.push_back((adm[a] + seg[b]) & 64'hFFFF_FFFF);
    end else begin
      values_since(k, r.q, r.accept - READ_BEFORE, values);
    end
    ok = 0;
    if (r.word < 4 && !hi) begin
      capture_t c;
      c.valid = 1;
      c.q = r.q;
      c.lo = rd_data;
      foreach (values[i]) begin
        if (values[i][31:0] == rd_data) begin
          ok = 1;
          c.choices.push_back(values[i]);
        end
      end
      m_capture[k] = c;
    end else if (hi && m_capture[k].valid && m_capture[k].q == r.q) begin
      foreach (m_capture[k].choices[i]) ok |= m_capture[k].choices[i][63:32] == rd_data;
      m_capture[k].valid = 0;
      cov_capture++;
    end else if (hi) begin
      foreach (values[i]) ok |= values[i][63:32] == rd_data;
      cov_live_hi++;
    end else begin
      foreach (values[i]) ok |= values[i][31:0] == rd_data;
    end
    if (!ok) begin
      string seen;
      seen = "";
      foreach (values[i]) seen = {seen, $sformatf(" %0d", values[i])};
      fail($sformatf("queue %0d word %0d read 0x%08h, held%s", r.q, r.word, rd_data, seen));
    end
  endfunction

  // inputs as sampled by the edge, applied to the model half a cycle later
  bit e_pkt;
  int e_pkt_q;
  int e_pkt_bytes;
  bit e_drop;
  int e_drop_q;
  bit e_mark;
  int e_mark_q;
  bit e_occ;
  int e_occ_q;
  int e_occ_cells;
  bit e_rsv;
  int e_rsv_q;
  int e_rsv_cells;
  bit e_seg;
  int e_seg_q;
  int e_seg_pkts;
  bit e_accept;
  int e_rd_q;
  int e_rd_word;
  int e_restart;
  int e_pool_used [NUM_POOLS];
  int e_pool_size [NUM_POOLS];
  bit e_rst;

  always @(posedge clk) begin
    e_rst = rst_n !== 1'b1;
    e_pkt = pkt_valid === 1'b1;
    e_pkt_q = int'(pkt_qid);
    e_pkt_bytes = int'(pkt_bytes);
    e_drop = drop_valid === 1'b1;
    e_drop_q = int'(drop_qid);
    e_mark = mark_valid === 1'b1;
    e_mark_q = int'(mark_qid);
    e_occ = occ_valid === 1'b1;
    e_occ_q = int'(occ_qid);
    e_occ_cells = int'(occ_cells);
    e_rsv = rsv_valid === 1'b1;
    e_rsv_q = int'(rsv_qid);
    e_rsv_cells = int'(rsv_cells);
    e_seg = seg_valid === 1'b1;
    e_seg_q = int'(seg_qid);
    e_seg_pkts = int'(seg_pkts);
    e_accept = rd_valid === 1'b1 && rd_ready === 1'b1;
    e_rd_q = int'(rd_qid);
    e_rd_word = int'(rd_word);
    e_restart = int'(rd_restart);
    for (int p = 0; p < NUM_POOLS; p++) begin
      e_pool_used[p] = int'(pool_used[p]);
      e_pool_size[p] = int'(pool_size[p]);
    end
  end

  function automatic void model_edge();
    bit rise;
    if (e_rst) begin
      model_reset();
      reset_cycle = cycle;
      init_seen   = 0;
      if (watermark !== 1'b0 || counter_wrap !== 1'b0) fail("interrupt cause in reset");
      return;
    end

    // a clear-on-read sees the occupancy of earlier cycles only
    if (e_accept) begin
      read_t r;
      r.accept = cycle;
      r.q = e_rd_q;
      r.word = e_rd_word;
      r.exact = e_rd_word == WORD_WMARK;
      r.expected = 32'(m_wmark[e_rd_q]);
      if (r.exact) begin
        m_wmark[e_rd_q] = e_restart;
        if (e_occ && e_occ_q == e_rd_q || e_rsv && e_rsv_q == e_rd_q) cov_wmark_meet++;
        if (e_occ || e_rsv) cov_same_cycle_read++;
      end
      m_reads.push_back(r);
    end

    if (e_pkt) begin
      model_add(K_PKTS, e_pkt_q, 1);
      model_add(K_BYTES, e_pkt_q, longint'(e_pkt_bytes));
    end
    if (e_drop) begin
      model_add(K_DROPS, e_drop_q, 1);
      model_add(K_DROPS_ADM, e_drop_q, 1);
    end
    if (e_seg && e_seg_pkts != 0) begin
      model_add(K_DROPS, e_seg_q, longint'(e_seg_pkts));
      model_add(K_DROPS_SEG, e_seg_q, longint'(e_seg_pkts));
    end
    if (e_mark) model_add(K_MARKS, e_mark_q, 1);
    if (e_occ && e_occ_cells > m_wmark[e_occ_q]) m_wmark[e_occ_q] = e_occ_cells;
    if (e_rsv && e_rsv_cells > m_wmark[e_rsv_q]) m_wmark[e_rsv_q] = e_rsv_cells;

    // pool cause, one cycle after the inputs
    rise = 0;
    for (int p = 0; p < NUM_POOLS; p++) begin
      bit full;
      full = e_pool_used[p] >= e_pool_size[p];
      rise |= full && !m_pool_full[p];
      m_pool_full[p] = full;
    end
    if (watermark !== rise) fail($sformatf("WATERMARK cause %b expected %b", watermark, rise));
    if (rise) cov_watermarks++;
  endfunction

  function automatic void check_outputs();
    if (!init_seen && init_done === 1'b1) begin
      init_seen = 1;
      if (cycle - reset_cycle > INIT_LIMIT)
        fail($sformatf("init took %0d cycles", cycle - reset_cycle));
    end
    if (init_done !== 1'b1 && rd_ready !== 1'b0) fail("read accepted before init");
    if (rd_resp_valid === 1'b1) check_answer();
    // one pulse per wrap; wraps one cycle apart may share a pulse
    if (counter_wrap === 1'b1) begin
      int first;
      cov_wraps++;
      if (m_wraps.size() == 0 || m_wraps[0] >= cycle) begin
        fail("COUNTER_WRAP with no counter wrapped");
      end else begin
        first = m_wraps.pop_front();
        while (m_wraps.size() != 0 && m_wraps[0] <= first + 1) void'(m_wraps.pop_front());
      end
    end
    if (m_wraps.size() != 0 && m_wraps[0] < cycle - WRAP_WINDOW) begin
      fail($sformatf("counter wrapped in cycle %0d with no COUNTER_WRAP", m_wraps[0]));
      void'(m_wraps.pop_front());
    end
    foreach (m_reads[i]) begin
      if (cycle - m_reads[i].accept > ANSWER_LIMIT) begin
        fail($sformatf("read of queue %0d word %0d never answered", m_reads[i].q, m_reads[i].word));
        m_reads.delete(i);
        break;
      end
    end
  endfunction

  function automatic int pick_queue();
    if (span <= 4 || $urandom_range(0, 3) == 0) begin
      if ($urandom_range(0, 2) == 0) return last_q;
      return $urandom_range(0, span - 1);
    end
    return $urandom_range(0, NUM_QUEUES - 1);
  endfunction

  // drive the inputs for the next edge
  int pool_level[NUM_POOLS];
  int pool_limit[NUM_POOLS];
  bit held;
  int next_word;
  int next_q;

  function automatic void drive();
    bit on;
    int q;
    on = traffic_on && init_done === 1'b1;
    pkt_valid <= on && $urandom_range(0, 99) < rate_pkt;
    pkt_qid <= qid_t'(pick_queue());
    pkt_bytes <= pkt_bytes_t'($urandom_range(
        0, 3
    ) == 0 ? $urandom_range(
        64, 9216
    ) : $urandom_range(
        64, 200
    ));
    drop_valid <= 1'b0;
    mark_valid <= 1'b0;
    if (on && $urandom_range(0, 99) < rate_dec) begin
      q = pick_queue();
      if ($urandom_range(0, 1) == 0) begin
        drop_valid <= 1'b1;
        drop_qid   <= qid_t'(q);
      end else begin
        mark_valid <= 1'b1;
        mark_qid   <= qid_t'(q);
      end
    end
    occ_valid <= on && $urandom_range(0, 99) < rate_occ;
    occ_qid <= qid_t'(pick_queue());
    occ_cells <= cell_cnt_t'($urandom_range(
        0, 7
    ) == 0 ? $urandom_range(
        0, NUM_CELLS
    ) : $urandom_range(
        0, 600
    ));
    rsv_valid <= on && $urandom_range(0, 99) < rate_rsv;
    rsv_qid <= qid_t'(pick_queue());
    rsv_cells <= cell_cnt_t'($urandom_range(0, 700));
    seg_valid <= on && $urandom_range(0, 999) < rate_seg;
    seg_qid <= qid_t'(pick_queue());
    seg_pkts <= cell_cnt_t'($urandom_range(0, 9) == 0 ? 0 : $urandom_range(1, 300));
    last_q = pick_queue();

    // pools ramp around their sizes
    for (int p = 0; p < NUM_POOLS; p++) begin
      if ($urandom_range(0, 299) == 0) pool_limit[p] = $urandom_range(0, 40);
      if ($urandom_range(0, 1) == 0) begin
        pool_level[p] += $urandom_range(0, 2) - 1;
        if (pool_level[p] < 0) pool_level[p] = 0;
        if (pool_level[p] > 60) pool_level[p] = 60;
      end
      pool_used[p] <= cell_cnt_t'(pool_level[p]);
      pool_size[p] <= CELL_CNT_W'(pool_limit[p]);
    end
  endfunction

  // a read request is held until taken, like the register block holds it
  function automatic void drive_read();
    if (held && e_accept) begin
      held = 0;
      read_gap = $urandom_range(0, 4);
    end
    if (held) return;
    rd_valid <= 1'b0;
    if (read_gap > 0) begin
      read_gap--;
      return;
    end
    if (!reads_on || $urandom_range(0, 99) >= rate_read) return;
    if ((next_word == 0 || next_word == 2) && $urandom_range(0, 3) != 0) begin
      next_word = next_word + 1;
    end else begin
      next_word = $urandom_range(0, 6);
      next_q = pick_queue();
    end
    held = 1;
    rd_valid <= 1'b1;
    rd_qid <= qid_t'(next_q);
    rd_word <= 3'(next_word);
    rd_restart <= cell_cnt_t'($urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, 700));
  endfunction

  // one clock: check what the last edge produced, then drive the next
  task automatic step();
    @(negedge clk);
    cycle++;
    model_edge();
    if (!e_rst) check_outputs();
    drive();
    drive_read();
  endtask

  // a read already held keeps its accept decision from drive_read
  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic quiesce();
    traffic_on = 0;
    reads_on   = 0;
    run(40);
  endtask

  task automatic do_reset(int cycles);
    rst_n = 1'b0;
    held  = 0;
    rd_valid <= 1'b0;
    run(cycles);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    int n;
    n = 0;
    while (init_done !== 1'b1) begin
      step();
      n++;
      if (n > INIT_LIMIT + 10) begin
        fail("init never finished");
        return;
      end
    end
    step();
  endtask

  // one directed read, returned once it is taken
  task automatic issue_read(int q, int word, int restart_value);
    while (held) step();
    held = 1;
    rd_valid <= 1'b1;
    rd_qid <= qid_t'(q);
    rd_word <= 3'(word);
    rd_restart <= cell_cnt_t'(restart_value);
    do step(); while (held);
  endtask

  // every word of a queue, traffic stopped
  task automatic read_all(int q);
    bit reads_were_on;
    reads_were_on = reads_on;
    reads_on = 0;
    run(8);
    for (int w = 0; w < 7; w++) issue_read(q, w, 0);
    run(8);
    reads_on = reads_were_on;
  endtask

  task automatic final_checks();
    quiesce();
    for (int q = 0; q < span; q++) read_all(q);
    for (int i = 0; i < 16; i++) read_all($urandom_range(0, NUM_QUEUES - 1));
    run(20);
    if (m_reads.size() != 0) fail($sformatf("%0d reads unanswered", m_reads.size()));
  endtask

  task automatic test_basic();
    span = 4;
    // every entry reads 0 after the clear
    for (int q = 0; q < NUM_QUEUES; q++) read_all(q);
    rate_pkt   = 10;
    rate_dec   = 10;
    rate_occ   = 10;
    rate_seg   = 20;
    traffic_on = 1;
    run(400);
    traffic_on = 0;
    for (int q = 0; q < span; q++) read_all(q);
    // a high read without its low read returns the live word
    for (int q = 0; q < span; q++) begin
      issue_read(q, 1, 0);
      issue_read(q, 3, 0);
      issue_read(q, 0, 0);
      issue_read(q + 1, 2, 0);
      issue_read(q + 1, 1, 0);
      issue_read(q, 1, 0);
      issue_read(q + 1, 3, 0);
    end
  endtask

  task automatic test_traffic(int cycles);
    traffic_on = 1;
    reads_on   = 1;
    run(cycles);
  endtask

  task automatic test_wrap();
    span = 4;
    for (int q = 0; q < span; q++) begin
      preload(K_DROPS, q, 64'hFFFF_FFFF - longint'($urandom_range(0, 8)));
      preload(K_MARKS, q, 64'hFFFF_FFFF - longint'($urandom_range(0, 8)));
      preload(K_PKTS, q, 64'hFFFF_FFFF - longint'($urandom_range(0, 30)));
      preload(K_BYTES, q, 64'hFFFF_FFFF - longint'($urandom_range(0, 20000)));
    end
    preload(K_PKTS, 2, 64'hFFFF_FFFF_FFFF_FFFF);
    preload(K_BYTES, 3, 64'hFFFF_FFFF_FFFF_FF00);
    run(4);

    // single events spaced apart so every wrap has its own cause pulse
    for (int i = 0; i < 240; i++) begin
      traffic_on = 1;
      rate_pkt   = 30;
      rate_dec   = 60;
      rate_occ   = 20;
      rate_seg   = 0;
      run(1);
      traffic_on = 0;
      run(WRAP_WINDOW + 2);
      if (i % 40 == 0) read_all($urandom_range(0, span - 1));
    end

    // back-to-back updates across the wrap
    preload(K_DROPS, 7, 64'hFFFF_FFFE);
    preload(K_MARKS, 8, 64'hFFFF_FFFD);
    run(4);
    for (int i = 0; i < 12; i++) begin
      drop_valid <= i < 6;
      drop_qid   <= 10'd7;
      mark_valid <= i >= 6;
      mark_qid   <= 10'd8;
      @(negedge clk);
      cycle++;
      model_edge();
      check_outputs();
    end
    drop_valid <= 1'b0;
    mark_valid <= 1'b0;

    // a carry between a low read and its high read leaves the captured word
    for (int i = 0; i < 4; i++) begin
      preload(K_PKTS, 10, 64'hFFFF_FFFF);
      preload(K_BYTES, 10, 64'hFFFF_FFF0);
      run(4);
      issue_read(10, 2 * (i % 2), 0);
      pkt_valid <= 1'b1;
      pkt_qid   <= 10'd10;
      pkt_bytes <= 14'd64;
      @(negedge clk);
      cycle++;
      model_edge();
      check_outputs();
      pkt_valid <= 1'b0;
      run(12);
      if (i >= 2) issue_read(10, 1 - (i % 2), 0);
      issue_read(10, 2 * (i % 2) + 1, 0);
      run(4);
    end

    // one packet carries into the high words and the next follows one to four cycles later;
    // a third packet would read the first from the ram and hide a stale high word
    for (int gap = 0; gap < 4; gap++) begin
      preload(K_PKTS, 11, 64'hFFFF_FFFF);
      preload(K_BYTES, 11, 64'hFFFF_FFC0);
      run(4);
      for (int i = 0; i < 2; i++) begin
        pkt_valid <= 1'b1;
        pkt_qid   <= 10'd11;
        pkt_bytes <= 14'd64;
        @(negedge clk);
        cycle++;
        model_edge();
        check_outputs();
        pkt_valid <= 1'b0;
        run(gap);
      end
      run(2 * WRAP_WINDOW);
      read_all(11);
    end

    // back-to-back packets across the carry into the high words, and across the 64-bit wrap
    for (int round = 0; round < 2; round++) begin
      preload(K_PKTS, 9, round == 0 ? 64'hFFFF_FFFD : 64'hFFFF_FFFF_FFFF_FFFD);
      preload(K_BYTES, 9, round == 0 ? 64'hFFFF_FE80 : 64'h0000_0007_FFFF_FF80);
      run(4);
      for (int i = 0; i < 8; i++) begin
        pkt_valid <= 1'b1;
        pkt_qid   <= 10'd9;
        pkt_bytes <= pkt_bytes_t'($urandom_range(64, 200));
        @(negedge clk);
        cycle++;
        model_edge();
        check_outputs();
      end
      pkt_valid <= 1'b0;
      run(2 * WRAP_WINDOW);
      read_all(9);
    end
    run(2 * WRAP_WINDOW);
    read_all(7);
    read_all(8);
    if (cov_wraps < 6) fail($sformatf("only %0d wraps seen", cov_wraps));
  endtask

  task automatic test_reset_mid();
    span = 6;
    rate_pkt = 50;
    rate_dec = 60;
    rate_occ = 60;
    rate_seg = 20;
    rate_read = 40;
    for (int round = 0; round < 3; round++) begin
      test_traffic(1500 + $urandom_range(0, 500));
      reads_on = 0;
      do_reset($urandom_range(1, 4));
      // a read in the first cycle after reset waits for the clear and reads 0
      issue_read(round, $urandom_range(0, 6), round);
      run(10);
      if (!init_seen) fail("init not done after reset");
      for (int q = 0; q < span; q++) read_all(q);
    end
    test_traffic(1500);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    span = 4;
    rate_pkt = 40;
    rate_dec = 50;
    rate_occ = 50;
    rate_rsv = 10;
    rate_seg = 10;
    rate_read = 30;
    traffic_on = 0;
    reads_on = 0;
    read_gap = 0;
    last_q = 0;
    held = 0;
    next_word = 0;
    next_q = 0;
    foreach (pool_level[p]) begin
      pool_level[p] = 0;
      pool_limit[p] = 20;
    end
    rst_n = 1'b0;
    rd_valid = 1'b0;
    pkt_valid = 1'b0;
    drop_valid = 1'b0;
    mark_valid = 1'b0;
    occ_valid = 1'b0;
    rsv_valid = 1'b0;
    seg_valid = 1'b0;
    model_reset();
    do_reset(3);
    wait_init();

    case (test_name)
      "basic": test_basic();
      "hazards": begin
        span = 3;
        rate_pkt = 90;
        rate_dec = 95;
        rate_occ = 90;
        rate_rsv = 40;
        rate_seg = 40;
        rate_read = 60;
        test_traffic(20000);
      end
      "random": begin
        span = 64;
        rate_pkt = 50;
        rate_dec = 60;
        rate_occ = 60;
        rate_seg = 15;
        rate_read = 40;
        test_traffic(30000);
      end
      "wrap": test_wrap();
      "reset_mid": test_reset_mid();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    final_checks();

    $display("%s seed %0d: %0d reads checked, %0d high reads from a capture, %0d live", test_name,
             seed, reads_done, cov_capture, cov_live_hi);
    $display("  back-to-back same-queue updates pkts %0d bytes %0d drops %0d marks %0d",
             cov_back_to_back[K_PKTS], cov_back_to_back[K_BYTES], cov_back_to_back[K_DROPS],
             cov_back_to_back[K_MARKS]);
    $display("  wraps %0d, pool causes %0d, watermark reads meeting occupancy %0d (same queue %0d)",
             cov_wraps, cov_watermarks, cov_same_cycle_read, cov_wmark_meet);
    if (test_name == "hazards" && (cov_wmark_meet == 0 || cov_back_to_back[K_DROPS] == 0)) begin
      fail("no same-queue meeting exercised");
    end
    if (test_name != "wrap" && cov_wraps != 0) fail("COUNTER_WRAP with no wrap possible");
    if (reads_done == 0) fail("no read answered");
    if (errors != 0) $fatal(1, "FAIL test %s with %0d errors", test_name, errors);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
