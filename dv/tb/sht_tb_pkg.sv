// Class members are set and read through object handles, which the linter does
// not follow, and the testbench widens sideband fields to int and cycle counts
// to longint on purpose. Each file holds several classes of one package.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off VARHIDDEN */

package sht_tb_pkg;

  import sht_pkg::*;

  // reference model
  import "DPI-C" function void sht_model_reset();
  import "DPI-C" function void sht_model_apb_write(
    int addr,
    int data,
    int strb
  );
  import "DPI-C" function void sht_model_commit(longint cycle);
  import "DPI-C" function void sht_model_ingress(
    int id,
    longint first,
    longint last,
    int port,
    int prio,
    int qid,
    int mcast,
    int group,
    int length,
    int ecn,
    int beats
  );
  import "DPI-C" function void sht_model_egress_start(
    int id,
    longint first,
    int port,
    int qid,
    int mark,
    int err
  );
  import "DPI-C" function void sht_model_egress_end(
    int id,
    int qid,
    longint last,
    int bytes
  );
  import "DPI-C" function void sht_model_egress_stall(longint cycle);
  import "DPI-C" function void sht_model_qstat_read(longint cycle);
  import "DPI-C" function void sht_model_credit(
    int port,
    longint cycle
  );
  import "DPI-C" function void sht_model_xoff_edge(
    int iclass,
    longint cycle,
    int value
  );
  import "DPI-C" function void sht_model_spill(
    int id,
    int qid,
    longint bound,
    longint floor
  );
  import "DPI-C" function void sht_model_spill_read(
    int id,
    int qid,
    int cells,
    longint bound
  );
  import "DPI-C" function int sht_model_copy_queue(
    int id,
    int copy,
    output int held
  );
  import "DPI-C" function int sht_model_admitted_between(
    int qid,
    int first_id,
    int second_id
  );
  import "DPI-C" function void sht_model_spill_unsure(int id);
  import "DPI-C" function void sht_model_refill(
    int id,
    int qid,
    int cells,
    longint cycle
  );
  import "DPI-C" function void sht_model_dram_error(
    int id,
    int qid
  );
  import "DPI-C" function void sht_model_abandon(
    int qid,
    longint cycle
  );
  import "DPI-C" function void sht_model_advance(longint now);
  import "DPI-C" function void sht_model_settle(longint now);
  import "DPI-C" function void sht_model_quiescent(longint now);
  import "DPI-C" function void sht_model_drained(longint now);
  import "DPI-C" function int sht_model_counter(
    int kind,
    int index
  );
  import "DPI-C" function int sht_model_stat(int kind);
  import "DPI-C" function longint sht_model_tally(int kind);
  import "DPI-C" function int sht_model_errors();
  import "DPI-C" function int sht_model_egress_port(int qid);
  import "DPI-C" function int sht_model_budget_configs();
  import "DPI-C" function longint sht_model_budget_total(int index);
  import "DPI-C" function longint sht_model_budget_start(int index);
  import "DPI-C" function int sht_model_at_drain();
  import "DPI-C" function int sht_model_wmark_bound(
    int kind,
    int index,
    longint cycle,
    int upper
  );
  import "DPI-C" function void sht_model_wmark_read(
    int kind,
    int index,
    longint cycle
  );
  localparam int BYTES_QUEUE = 0;

  import "DPI-C" function longint sht_model_bytes(
    int kind,
    int index,
    longint from,
    longint to
  );

  localparam int CNT_ONCHIP = 0;
  localparam int CNT_MIN = 1;
  localparam int CNT_POOL = 2;
  localparam int CNT_ICLASS_SHARED = 3;
  localparam int CNT_ICLASS_HDRM = 4;
  localparam int CNT_DESC = 5;
  localparam int CNT_XOFF = 6;
  localparam int CNT_LEN_ERR = 7;
  localparam int CNT_MCAST_DISCARD = 8;
  localparam int CNT_LOSSLESS_DROP = 9;
  localparam int CNT_ICLASS_SUM = 10;
  localparam int CNT_QID_ERR = 11;
  localparam int CNT_STATS_DROPS = 12;
  localparam int CNT_STATS_MARKS = 13;
  localparam int CNT_DRAM = 14;
  localparam int CNT_REFILL = 15;
  localparam int CNT_DRAM_CLASS = 16;
  localparam int CNT_FREE_CELLS = 17;
  localparam int CNT_STATS_PKTS = 18;
  localparam int CNT_REQUESTS = 19;

  localparam int WMARK_QUEUE = 0;
  localparam int WMARK_POOL = 1;

  localparam int STAT_REQUESTS = 0;
  localparam int STAT_EXACT = 1;
  localparam int STAT_EITHER = 2;
  localparam int STAT_ADMITS = 3;
  localparam int STAT_DROPS = 4;
  localparam int STAT_MARKS = 5;
  localparam int STAT_PENDING = 6;
  localparam int STAT_EGRESS = 7;
  localparam int STAT_XOFF_CHECKS = 9;
  localparam int STAT_SPILLED = 10;
  localparam int STAT_REFILLED = 11;
  localparam int STAT_LOST = 12;
  localparam int STAT_LOST_UNSTAGED = 13;
  localparam int STAT_IN_WINDOW = 14;
  localparam int STAT_COPIES = 15;
  localparam int STAT_DROP_REASON = 16;

  localparam int TALLY_ADMITTED = 0;
  localparam int TALLY_DROPPED = 1;
  localparam int TALLY_LEFT = 2;
  localparam int TALLY_LOST = 3;
  localparam int TALLY_HELD = 4;
  localparam int TALLY_UNDECIDED = 5;
  localparam int TALLY_ADMITTED_CELLS = 6;
  localparam int TALLY_LEFT_CELLS = 7;
  localparam int TALLY_LOST_CELLS = 8;
  localparam int TALLY_HELD_CELLS = 9;

  localparam int UNKNOWN = -1;

  // register map
  localparam bit [19:0] REG_ID = 20'h000;
  localparam bit [19:0] REG_STATUS = 20'h004;
  localparam bit [19:0] REG_COMMIT = 20'h008;
  localparam bit [19:0] REG_IRQ_STATUS = 20'h00C;
  localparam bit [19:0] REG_IRQ_ENABLE = 20'h010;
  localparam bit [19:0] REG_GLOBAL_CFG = 20'h014;
  localparam bit [19:0] REG_DESC_RESERVE = 20'h018;
  localparam bit [19:0] REG_PRIO_POOL = 20'h01C;
  localparam bit [19:0] REG_DRAM_BASE_LO = 20'h020;
  localparam bit [19:0] REG_DRAM_BASE_HI = 20'h024;
  localparam bit [19:0] REG_DRAM_BLOCKS = 20'h028;
  localparam bit [19:0] REG_BRESP_ERR_CNT = 20'h050;
  localparam bit [19:0] REG_RRESP_ERR_CNT = 20'h054;
  localparam bit [19:0] REG_DRAM_LOST_BLOCKS = 20'h058;
  localparam bit [19:0] REG_REFILL_POOL_USED = 20'h0B4;
  localparam bit [19:0] REG_LEN_ERR_CNT = 20'h040;
  localparam bit [19:0] REG_QID_ERR_CNT = 20'h044;
  localparam bit [19:0] REG_MCAST_DISCARD_CNT = 20'h048;
  localparam bit [19:0] REG_QID_ERR = 20'h044;
  localparam bit [19:0] REG_LOSSLESS_DROP_CNT = 20'h04C;
  localparam bit [19:0] REG_FREE_CELLS = 20'h05C;
  localparam bit [19:0] REG_DESC_USED = 20'h060;
  localparam bit [19:0] REG_DRAM_FREE_BLOCKS = 20'h064;
  localparam bit [19:0] REG_BUF_STALL_CNT = 20'h068;
  localparam bit [19:0] REG_POOL_SIZE = 20'h080;
  localparam bit [19:0] REG_POOL_USED = 20'h090;
  localparam bit [19:0] REG_POOL_WMARK = 20'h0A0;
  localparam bit [19:0] REG_REFILL_POOL_SIZE = 20'h0B0;
  localparam bit [19:0] REG_CLASS_MODE = 20'h100;
  localparam bit [19:0] REG_PORT_CREDIT_INIT = 20'h140;
  localparam bit [19:0] REG_ICLASS = 20'h200;
  localparam bit [19:0] REG_ECLASS = 20'h600;
  localparam bit [19:0] REG_WRED = 20'hC00;
  localparam bit [19:0] REG_QCFG = 20'h1_0000;
  localparam bit [19:0] REG_QSTAT = 20'h2_0000;
  localparam bit [19:0] REG_MCAST = 20'h3_0000;
  localparam bit [19:0] REG_STATS = 20'h4_0000;

  localparam int IRQ_LEN_ERR = 1;
  localparam int IRQ_BRESP_ERR = 4;
  localparam int IRQ_RRESP_ERR = 5;
  localparam int IRQ_DRAM_POOL_EMPTY = 6;
  localparam int IRQ_DRAM_LOST = 7;
  localparam int IRQ_COMMIT_DONE = 10;
  localparam int IRQ_LOSSLESS_DROP = 0;

  localparam real CLOCK_HZ = 575.0e6;
  localparam int WIRE_OVERHEAD = 20;
  localparam int DRAIN_IDLE_CYCLES = 400;

  localparam int CREDIT_INIT_RESET = 128;
  localparam int INIT_DONE_MAX = 1100;
  localparam int BUFFER_CELLS = 65536;
  // cells of the egress window held back from the buffer budget,
  // 2 x (EG_WINDOW_BEATS + 71)
  localparam int EGRESS_WINDOW_CELLS = 2 * (16 + 71);
  localparam int BUDGET_CELLS = BUFFER_CELLS - EGRESS_WINDOW_CELLS;
  localparam int RAM_WINDOW_WAIT_MAX = 16;

  longint cycle;
  // reset cycles in which the ports were checked
  int tb_reset_cycles_checked;
  // the reset check also takes the first cycle, with the flops at their power-up state
  bit tb_reset_check_power_up;
  // cycles in which an ingress beat was offered and refused, since the last reset
  longint tb_in_wait_cycles;
  int unsigned error_count;
  int unsigned check_count;

  function automatic void tb_error(string text);
    error_count++;
    if (error_count <= 60) $display("TB-ERROR cycle %0d: %s", cycle, text);
  endfunction

  // a test that cannot go on names the reason, and the run ends at once
  string tb_stop_reason;

  function automatic void tb_stop(string text);
    if (tb_stop_reason == "") tb_stop_reason = text;
  endfunction

  function automatic void tb_check(bit ok, string text);
    check_count++;
    if (!ok) tb_error(text);
  endfunction

  function automatic real port_rate_gbps(int port);
    if (port == 4) return 100.0;
    if (port == 5) return 10.0;
    return 25.0;
  endfunction

  // payload: word 0 tag and queue, word 1 id, word 2 sequence, word 3 checksum
  function automatic logic [31:0] payload_word(int unsigned id, int unsigned word);
    logic [31:0] x;
    x = (id * 32'h9E37_79B1) ^ (word * 32'h85EB_CA6B) ^ 32'h5BD1_E995;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    return x;
  endfunction

  function automatic logic [31:0] word_mask(int bytes_valid);
    if (bytes_valid >= 4) return 32'hFFFF_FFFF;
    if (bytes_valid <= 0) return 32'h0;
    return (32'h1 << (8 * bytes_valid)) - 32'h1;
  endfunction

  function automatic logic [31:0] payload_checksum(int unsigned id, int length);
    logic [31:0] sum = 32'h0;
    int words = (length + 3) / 4;
    for (int w = 4; w < words; w++) sum = sum ^ (payload_word(id, w) & word_mask(length - 4 * w));
    return sum;
  endfunction

  class sht_packet;
    rand bit [2:0] port;
    rand bit [2:0] prio;
    rand bit [9:0] qid;
    rand bit ecn;
    bit mcast;
    bit [7:0] group;
    bit no_sequence;
    int length;
    int beats;
    int unsigned id;
    int unsigned seq;
    longint not_before;
    longint first_cycle;
    longint last_cycle;
    logic [31:0] checksum;

    int queue_choices[$];
    int size_choices[$];
    int min_length = 64;
    int max_length = 9216;
    int ecn_percent = 0;

    constraint c_queue {
      queue_choices.size() > 0 ->
      qid inside {queue_choices};
    }
    constraint c_port {port < 6;}

    function void post_randomize();
      if (size_choices.size() > 0) length = size_choices[$urandom_range(size_choices.size()-1)];
      else length = $urandom_range(max_length, min_length);
      ecn   = ($urandom_range(99) < ecn_percent);
      beats = (length + 127) / 128;
    endfunction

    function void set_length(int bytes);
      length = bytes;
      beats  = (length + 127) / 128;
    endfunction

    function int declared_beats();
      if (length <= 0) return 1;
      return (length + 127) / 128;
    endfunction

    function logic [39:0] sideband();
      in_user_t u;
      u.port = port;
      u.prio = prio;
      u.qid = qid;
      u.mcast = mcast;
      u.group = group;
      u.length = pkt_bytes_t'(length);
      u.ecn_capable = ecn;
      return 40'(u);
    endfunction

    function logic [1023:0] beat_data(int beat);
      logic [1023:0] data;
      for (int i = 0; i < 32; i++) begin
        int w = beat * 32 + i;
        logic [31:0] value;
        if (w == 0) value = {16'hC0DE, 6'd0, qid};
        else if (w == 1) value = id;
        else if (w == 2) value = seq;
        else if (w == 3) value = checksum;
        else value = payload_word(id, w);
        data[32*i+:32] = value;
      end
      return data;
    endfunction

    function logic [127:0] beat_keep(int beat);
      int bytes = length - 128 * beat;
      if (bytes >= 128 || bytes <= 0) return '1;
      return (128'h1 << bytes) - 128'h1;
    endfunction

    function string describe();
      return $sformatf("id %0d queue %0d port %0d prio %0d length %0d seq %0d", id, qid, port, prio,
                       length, seq);
    endfunction
  endclass

  // packets sent, by id, and per-queue sequence numbers
  class sht_ledger;
    sht_packet sent[int unsigned];
    bit received[int unsigned];
    int copies_received[int unsigned];
    int unsigned next_id;
    int unsigned next_seq[1024];
    int unsigned last_seq_seen[1024];
    bit seen_any[1024];
    longint ingress_bytes[6];
    longint ingress_wire_bytes[6];

    function void clear();
      sent.delete();
      copies_received.delete();
      foreach (next_seq[q]) begin
        next_seq[q] = 0;
        seen_any[q] = 0;
        last_seq_seen[q] = 0;
      end
    endfunction

    function void stamp(sht_packet p);
      p.id = next_id++;
      if (p.length >= 16) p.checksum = payload_checksum(p.id, p.length);
      else p.checksum = 0;
      sent[p.id] = p;
    endfunction

    // numbered when offered to ingress, because generators may hold a made packet
    function void number(sht_packet p);
      p.seq = next_seq[p.qid]++;
    endfunction
  endclass

  covergroup sht_ingress_cg with function sample (
      int sent_length,
      int sent_beats,
      int declared,
      int sideband_port,
      int sideband_prio,
      bit back_to_back
  );
    option.per_instance = 1;
    cp_length: coverpoint sent_length {
      bins below_min = {[0 : 63]};
      bins one_cell = {64};
      bins two_cells = {65, 66};
      bins one_beat = {[67 : 128]};
      bins two_beats = {129};
      bins mid = {[130 : 1500]};
      bins long_packet = {[1501 : 9215]};
      bins jumbo = {9216};
      bins above_max = {[9217 : 16383]};
    }
    cp_tlast: coverpoint (sent_beats < declared ? 0 : (sent_beats == declared ? 1 : 2)) {
      bins early = {0}; bins exact = {1}; bins late = {2};
    }
    cp_port: coverpoint sideband_port {bins valid[] = {[0 : 5]}; bins invalid = {6, 7};}
    cp_prio: coverpoint sideband_prio {bins prio[] = {[0 : 7]};}
    cp_back_to_back: coverpoint back_to_back;
    x_length_tlast: cross cp_length, cp_tlast{
      // a packet declared with one beat cannot end before that beat
      ignore_bins below_min_early = binsof (cp_length.below_min) && binsof (cp_tlast.early);
      ignore_bins one_cell_early = binsof (cp_length.one_cell) && binsof (cp_tlast.early);
      ignore_bins two_cells_early = binsof (cp_length.two_cells) && binsof (cp_tlast.early);
      ignore_bins one_beat_early = binsof (cp_length.one_beat) && binsof (cp_tlast.early);
    }
  endgroup

  class sht_ingress_driver;
    virtual sht_in_if vif;
    sht_ingress_cg coverage;
    sht_ledger ledger;
    std::mailbox #(sht_packet) queue;
    int gap_percent;
    bit garbage_sideband;
    bit busy;
    bit enabled;
    bit manual;
    longint first_accept;
    longint previous_last;
    int unsigned packets_sent;
    longint beats_sent;
    longint last_activity;

    function new(virtual sht_in_if bus, sht_ledger packets);
      vif = bus;
      ledger = packets;
      queue = new();
      enabled = 1;
      coverage = new();
    endfunction

    function void idle();
      vif.tvalid = 1'b0;
      vif.tlast  = 1'b0;
      vif.tdata  = '0;
      vif.tkeep  = '0;
      vif.tuser  = '0;
    endfunction

    function int pending();
      return queue.num() + (busy ? 1 : 0);
    endfunction

    function void flush();
      sht_packet p;
      while (queue.try_get(
          p
      )) begin
      end
      busy = 0;
      idle();
    endfunction

    task automatic run();
      sht_packet p;
      int beat;
      int to_send;
      idle();
      forever begin
        @(negedge vif.clk);
        if (manual) continue;
        if (!busy && enabled && queue.num() > 0) begin
          void'(queue.try_peek(p));
          if (p.not_before <= cycle) begin
            void'(queue.try_get(p));
            busy = 1;
            beat = 0;
            to_send = p.beats;
          end
        end
        if (busy && (beat > 0 || gap_percent == 0 || $urandom_range(99) >= gap_percent)) begin
          vif.tvalid = 1'b1;
          vif.tdata  = p.beat_data(beat);
          vif.tkeep  = p.beat_keep(beat);
          vif.tlast  = (beat == to_send - 1);
          vif.tuser  = (beat == 0 || !garbage_sideband) ? p.sideband() : 40'($urandom());
        end else begin
          vif.tvalid = 1'b0;
          vif.tlast  = 1'b0;
        end
        @(posedge vif.clk);
        if (vif.tvalid && vif.tready) begin
          last_activity = cycle;
          if (first_accept < 0) first_accept = cycle;
          beats_sent++;
          if (beat == 0) p.first_cycle = cycle;
          beat++;
          if (beat == to_send) begin
            p.last_cycle = cycle;
            busy = 0;
            packets_sent++;
            if (p.port < 6) begin
              ledger.ingress_bytes[p.port] += p.length;
            end
            sht_model_ingress(p.id, p.first_cycle, p.last_cycle, p.port, p.prio, p.qid, p.mcast,
                              p.group, p.length, p.ecn, to_send);
            coverage.sample(p.length, to_send, p.declared_beats(), p.port, p.prio,
                            p.first_cycle == previous_last + 1);
            previous_last = p.last_cycle;
          end
        end
      end
    endtask
  endclass

  class sht_apb_driver;
    // wait states of a flop-register read that is not refused, and the
    // fewest of a table access
    localparam int FLOP_READ_WAITS = 2;
    localparam int TABLE_WAITS_MIN = 3;

    virtual sht_apb_if vif;
    int timeout_cycles = 20000;
    bit mirror = 1;
    bit tables_ready;
    int last_wait;
    // cycle of the last transfer's first access cycle, in which a flop
    // register read takes its value
    longint last_taken;
    // the next transfer's setup phase follows the last completing cycle
    // with no idle cycle between
    bit chain;
    longint last_commit_cycle;
    longint lost_blocks_read;

    function new(virtual sht_apb_if bus);
      vif = bus;
    endfunction

    function void idle();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    // Wait states by register class. A refused transfer and a flop write
    // complete in the first access cycle and a flop read in the third. A table
    // access completes three cycles after the first cycle from s + 1 in which
    // the tables are free, exactly for QCFG and MCAST and up to 16 for QSTAT
    // and STATS, so it waits at least three cycles even when that is unknown.
    function void check_waits(bit write, bit [19:0] addr, bit err, int waited);
      string kind = write ? "write" : "read";
      bit exact_table = addr < REG_QSTAT || (addr >= REG_MCAST && addr < REG_STATS);
      if (err || (addr < APB_QCFG_BASE && write)) begin
        if (waited != 0)
          tb_error($sformatf("%s of 0x%05h answered%s after %0d wait cycles, none expected", kind,
                             addr, err ? " PSLVERR" : "", waited));
      end else if (addr < APB_QCFG_BASE) begin
        if (waited != FLOP_READ_WAITS)
          tb_error($sformatf("read of flop register 0x%05h answered after %0d wait cycles, %0d expected",
                             addr, waited, FLOP_READ_WAITS));
      end else if (waited < TABLE_WAITS_MIN) begin
        tb_error($sformatf("table %s of 0x%05h answered after %0d wait cycles, at least %0d expected",
                           kind, addr, waited, TABLE_WAITS_MIN));
      end else if (tables_ready && exact_table && waited != TABLE_WAITS_MIN) begin
        tb_error($sformatf("table %s of 0x%05h with the tables free answered after %0d wait cycles, %0d expected",
                           kind, addr, waited, TABLE_WAITS_MIN));
      end else if (tables_ready && waited > RAM_WINDOW_WAIT_MAX) begin
        tb_error($sformatf("table %s of 0x%05h with the tables free answered after %0d wait cycles, at most %0d expected",
                           kind, addr, waited, RAM_WINDOW_WAIT_MAX));
      end
    endfunction

    task automatic access (input bit write, input bit [19:0] addr, input bit [31:0] wdata,
                           input bit [3:0] strb, output bit [31:0] rdata, output bit err);
      int waited = 0;
      string kind = write ? "write" : "read";
      if (!chain) @(negedge vif.clk);
      chain = 0;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : 32'h0;
      vif.pstrb = write ? strb : 4'h0;
      vif.pprot = 3'b000;
      @(posedge vif.clk);
      if (vif.pready !== 1'b0)
        tb_error($sformatf("PREADY %b in the setup phase of a %s of 0x%05h", vif.pready, kind, addr
                 ));
      @(negedge vif.clk);
      vif.penable = 1'b1;
      forever begin
        @(posedge vif.clk);
        if (waited == 0) last_taken = cycle;
        if (vif.pready === 1'b1) break;
        waited++;
        if (waited > timeout_cycles) begin
          tb_error($sformatf(
                   "apb access to 0x%05h never completed (PREADY low %0d cycles)", addr, waited));
          break;
        end
      end
      rdata = vif.prdata;
      err = vif.pslverr;
      last_wait = waited;
      check_waits(write, addr, err, waited);
      if (err && !write && rdata != 0)
        tb_error($sformatf("read of 0x%05h answered PSLVERR with data 0x%08h", addr, rdata));
      @(negedge vif.clk);
      idle();
      if (!write && addr >= REG_QSTAT && addr < REG_MCAST) sht_model_qstat_read(cycle - 1);
      if (!write && !err && addr == REG_DRAM_LOST_BLOCKS) lost_blocks_read += rdata;
      if (write && !err && mirror) note_write(addr, wdata, strb, cycle);
    endtask

    // a write that completed in the cycle before first_active, told to the model
    function void note_write(bit [19:0] addr, bit [31:0] wdata, bit [3:0] strb,
                             longint first_active);
      sht_model_apb_write(int'(addr), int'(wdata), int'(strb));
      if (addr == REG_COMMIT && wdata[0] && strb[0]) begin
        sht_model_commit(first_active);
        last_commit_cycle = first_active;
        tables_ready = 0;
      end
    endfunction

    task automatic write(bit [19:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit [31:0] unused;
      bit err;
      access (1'b1, addr, data, strb, unused, err);
      if (err) tb_error($sformatf("apb write 0x%08h to 0x%05h answered PSLVERR", data, addr));
    endtask

    task automatic read(bit [19:0] addr, output bit [31:0] data);
      bit err;
      access (1'b0, addr, 32'h0, 4'h0, data, err);
      if (err) tb_error($sformatf("apb read of 0x%05h answered PSLVERR", addr));
    endtask
  endclass

  class sht_firmware;
    sht_apb_driver apb;
    int credit_init[6];
    bit [7:0] lossless[6];
    bit [15:0] xoff[48];
    bit [15:0] xon[48];
    int queue_port[1024];
    longint last_commit;
    bit spill_global;
    bit spill_queue[1024];
    bit spill_ever[1024];
    bit [47:0] lossless_active[$];
    longint lossless_from[$];
    bit [31:0] group_shadow[256][7];
    bit [31:0] group_active[256][7];
    bit [31:0] region_shadow[3];
    bit [31:0] region_active[3];

    function new(sht_apb_driver driver);
      apb = driver;
      reset_view();
    endfunction

    function void reset_view();
      foreach (credit_init[p]) credit_init[p] = CREDIT_INIT_RESET;
      foreach (lossless[p]) lossless[p] = 0;
      foreach (xoff[k]) begin
        xoff[k] = 16'hFFFF;
        xon[k]  = 16'hFFFF;
      end
      foreach (queue_port[q]) queue_port[q] = -1;
      spill_global = 0;
      foreach (spill_queue[q]) begin
        spill_queue[q] = 0;
        spill_ever[q]  = 0;
      end
      lossless_active = '{48'h0};
      lossless_from   = '{0};
      foreach (group_shadow[g, i]) begin
        group_shadow[g][i] = 0;
        group_active[g][i] = 0;
      end
      foreach (region_shadow[i]) begin
        region_shadow[i] = 0;
        region_active[i] = 0;
      end
      apb.lost_blocks_read = 0;
    endfunction

    function int data_blocks();
      int blocks = int'(region_active[2][20:0]);
      return blocks - (blocks + 511) / 512;
    endfunction

    // member queues of a group in the active configuration, in entry order
    function void group_members(int group, ref int members[$]);
      members.delete();
      for (int i = 0; i < 7; i++)
      if (group_active[group][i][31]) members.push_back(int'(group_active[group][i][9:0]));
    endfunction

    // queue of the copy of a multicast packet found in DRAM: the block's own
    // queue when known, else the first member with spill enabled
    function int spilled_member(int group, int block_queue);
      int members[$];
      group_members(group, members);
      foreach (members[i]) if (members[i] == block_queue) return block_queue;
      foreach (members[i]) if (spill_queue[members[i]]) return members[i];
      return members.size() > 0 ? members[0] : -1;
    endfunction

    function bit [47:0] lossless_mask();
      bit [47:0] mask;
      for (int p = 0; p < 6; p++) mask[8*p+:8] = lossless[p];
      return mask;
    endfunction

    // class k lossless in every active configuration from cycle from to cycle to
    function bit lossless_throughout(int k, longint from, longint to);
      int first = 0;
      foreach (lossless_from[i]) if (lossless_from[i] <= from) first = i;
      for (int i = first; i < lossless_from.size(); i++) begin
        if (i > first && lossless_from[i] > to) break;
        if (!lossless_active[i][k]) return 0;
      end
      return 1;
    endfunction

    // INIT_DONE must rise within INIT_DONE_MAX cycles of the end of reset
    task automatic wait_init(longint released, int limit = 20000);
      bit [31:0] value;
      int polls = 0;
      longint low_at = released;
      do begin
        apb.read(REG_STATUS, value);
        if (!value[0]) low_at = cycle;
        polls++;
      end while (!value[0] && polls < limit);
      tb_check(value[0], "INIT_DONE never rose");
      tb_check(low_at - released < INIT_DONE_MAX, $sformatf(
               "INIT_DONE still low %0d cycles after reset", low_at - released));
      apb.tables_ready = 1;
    endtask

    task automatic set_queue(int q, int min_cells, int limit, int alpha = 0, int wred_profile = 0,
                             bit wred_en = 0, int quantum = 0);
      apb.write(REG_QCFG + 20'(16 * q), {16'(limit), 16'(min_cells)});
      apb.write(REG_QCFG + 20'(16 * q + 4), {
                16'(quantum), 8'h0, spill_queue[q], wred_en, 2'(wred_profile), 4'(alpha)});
    endtask

    task automatic set_eclass(int port, int class_index, int base, int count);
      apb.write(REG_ECLASS + 20'(32 * (port * 8 + class_index)), {5'h0, 11'(count), 6'h0, 10'(base)
                });
      for (int q = base; q < base + count && q < 1024; q++) queue_port[q] = port;
    endtask

    // queues < 0 leave an entry invalid
    task automatic set_group(int group, int queues[$]);
      for (int i = 0; i < 7; i++) begin
        bit [31:0] entry = 0;
        if (i < queues.size() && queues[i] >= 0) entry = {1'b1, 21'h0, 10'(queues[i])};
        apb.write(REG_MCAST + 20'(32 * group + 4 * i), entry);
        group_shadow[group][i] = entry;
      end
    endtask

    task automatic set_pool(int pool, int cells);
      apb.write(REG_POOL_SIZE + 20'(4 * pool), 32'(cells));
    endtask

    task automatic set_iclass(int k, int xoff_cells, int xon_cells, int headroom);
      apb.write(REG_ICLASS + 20'(16 * k), 32'(xoff_cells));
      apb.write(REG_ICLASS + 20'(16 * k + 4), 32'(xon_cells));
      apb.write(REG_ICLASS + 20'(16 * k + 8), 32'(headroom));
      xoff[k] = 16'(xoff_cells);
      xon[k]  = 16'(xon_cells);
    endtask

    task automatic set_class_mode(int port, bit [7:0] mode);
      apb.write(REG_CLASS_MODE + 20'(4 * port), {24'h0, mode});
      lossless[port] = mode;
    endtask

    task automatic set_credit_init(int port, int beats);
      apb.write(REG_PORT_CREDIT_INIT + 20'(4 * port), 32'(beats));
      credit_init[port] = beats;
    endtask

    task automatic set_prio_pool(int prio, int pool);
      bit [31:0] value;
      apb.read(REG_PRIO_POOL, value);
      value[2*prio+:2] = 2'(pool);
      apb.write(REG_PRIO_POOL, value);
    endtask

    task automatic set_global(bit dyn_thresh, bit ecn_mode);
      apb.write(REG_GLOBAL_CFG, {29'h0, spill_global, ecn_mode, dyn_thresh});
    endtask

    // spill keeps the other fields of GLOBAL_CFG and QCFG_MODE
    task automatic set_spill_global(bit enable);
      bit [31:0] value;
      apb.read(REG_GLOBAL_CFG, value);
      spill_global = enable;
      value[2] = enable;
      apb.write(REG_GLOBAL_CFG, value);
    endtask

    task automatic set_spill(int q, bit enable, int spill_th, int spill_exit, int refill_target,
                             int weight = 1);
      bit [31:0] value;
      apb.read(REG_QCFG + 20'(16 * q + 4), value);
      spill_queue[q] = enable;
      if (enable) spill_ever[q] = 1;
      value[7] = enable;
      apb.write(REG_QCFG + 20'(16 * q + 4), value);
      apb.write(REG_QCFG + 20'(16 * q + 8), {16'(spill_exit), 16'(spill_th)});
      apb.write(REG_QCFG + 20'(16 * q + 12), {8'h0, 8'(weight), 16'(refill_target)});
    endtask

    task automatic set_dram(longint base, int blocks);
      apb.write(REG_DRAM_BASE_LO, 32'(base) & 32'hFFFF_F800);
      apb.write(REG_DRAM_BASE_HI, 32'(base >> 32) & 32'hFF);
      apb.write(REG_DRAM_BLOCKS, 32'(blocks));
      region_shadow = '{32'(base) & 32'hFFFF_F800, 32'(base >> 32) & 32'hFF, 32'(blocks)};
    endtask

    task automatic set_refill_pool(int cells);
      apb.write(REG_REFILL_POOL_SIZE, 32'(cells));
    endtask

    task automatic set_wred(int w, int min_th, int max_th, int slope);
      apb.write(REG_WRED + 20'(16 * w), 32'(min_th));
      apb.write(REG_WRED + 20'(16 * w + 4), 32'(max_th));
      apb.write(REG_WRED + 20'(16 * w + 8), 32'(slope));
    endtask

    task automatic commit(int limit = 50000);
      bit [31:0] value;
      bit restart = region_shadow != region_active;
      // blocks lost before a restart of the block manager belong to the old region
      if (restart) apb.read(REG_DRAM_LOST_BLOCKS, value);
      apb.write(REG_COMMIT, 32'h1);
      if (restart) apb.lost_blocks_read = 0;
      note_commit();
      wait_commit_done(limit);
    endtask

    // the shadows written so far are active from the last commit on
    function void note_commit();
      region_active = region_shadow;
      last_commit  = cycle;
      group_active = group_shadow;
      lossless_active.push_back(lossless_mask());
      lossless_from.push_back(apb.last_commit_cycle);
    endfunction

    task automatic wait_commit_done(int limit = 50000);
      bit [31:0] value;
      int polls = 0;
      do begin
        apb.read(REG_STATUS, value);
        polls++;
      end while ((!value[1] || value[3]) && polls < limit);
      tb_check(value[1] && !value[3], "COMMIT_DONE never rose after COMMIT");
      apb.tables_ready = 1;
    endtask

    // pools, 8 queues per egress class and one static limit for all
    task automatic standard_setup(int limit = 4000, int queues_per_class = 8);
      set_pool(0, 40000);
      set_pool(1, 4000);
      set_pool(2, 4000);
      set_pool(3, 4000);
      for (int p = 0; p < 6; p++)
        for (int c = 0; c < 8; c++) set_eclass(p, c, p * 64 + c * 8, queues_per_class);
      for (int p = 0; p < 6; p++)
        for (int c = 0; c < 8; c++)
          for (int i = 0; i < queues_per_class; i++) set_queue(p * 64 + c * 8 + i, 0, limit);

      // sink queues hold the packets that use up a port's credits
      for (int p = 0; p < 6; p++) set_queue(p * 64 + 63, 0, 4000);
    endtask
  endclass

  // per-port MAC: drains at line rate and returns one credit per beat
  class sht_mac_model;
    int port;
    real bytes_per_cycle;
    real budget;
    int fifo_bytes[$];
    bit fifo_last[$];
    bit auto_credit = 1;
    int grants;
    int owed;
    longint drained_wire_bytes;
    longint drained_beats;
    longint received_beats;
    longint credits_returned;
    longint idle_cycles;
    int max_depth;

    function new(int index);
      port = index;
      bytes_per_cycle = port_rate_gbps(port) * 1.0e9 / 8.0 / CLOCK_HZ;
    endfunction

    function void reset();
      fifo_bytes.delete();
      fifo_last.delete();
      budget = 0.0;
      grants = 0;
      owed = 0;
      auto_credit = 1;
      drained_wire_bytes = 0;
      drained_beats = 0;
      received_beats = 0;
      credits_returned = 0;
      idle_cycles = 0;
      max_depth = 0;
    endfunction

    function void receive(int bytes, bit last);
      fifo_bytes.push_back(bytes);
      fifo_last.push_back(last);
      received_beats++;
      if (fifo_bytes.size() > max_depth) max_depth = fifo_bytes.size();
    endfunction

    function void hold();
      auto_credit = 0;
    endfunction

    // return credits withheld for beats already drained, as a MAC does
    function void release_credits(int count);
      int n = count < owed ? count : owed;
      if (n < count)
        tb_error($sformatf("port %0d: %0d credits asked, %0d withheld", port, count, owed));
      owed -= n;
      grants += n;
    endfunction

    function void resume();
      grants += owed;
      owed = 0;
      auto_credit = 1;
    endfunction

    // one cycle of draining; returns 1 when a credit pulse goes out this cycle
    function bit tick();
      budget += bytes_per_cycle;
      if (fifo_bytes.size() == 0) begin
        idle_cycles++;
        if (budget > bytes_per_cycle) budget = bytes_per_cycle;
      end else begin
        int need = fifo_bytes[0] + (fifo_last[0] ? WIRE_OVERHEAD : 0);
        if (budget >= need) begin
          budget -= need;
          drained_wire_bytes += need;
          drained_beats++;
          void'(fifo_bytes.pop_front());
          void'(fifo_last.pop_front());
          if (auto_credit) grants++;
          else owed++;
        end
      end
      if (grants > 0) begin
        grants--;
        credits_returned++;
        return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  covergroup sht_egress_cg with function sample (
      int egress_port, bit marked, bit errored, bit interleaved, bit stalled, int packet_beats
  );
    option.per_instance = 1;
    cp_port: coverpoint egress_port {bins port[] = {[0 : 5]};}
    cp_mark: coverpoint marked;
    cp_err: coverpoint errored;
    cp_interleaved: coverpoint interleaved;
    cp_stalled: coverpoint stalled;
    cp_beats: coverpoint packet_beats {
      bins one = {1}; bins two = {2}; bins many = {[3 : 71]}; bins max = {72};
    }
    x_port_interleaved: cross cp_port, cp_interleaved;
  endgroup

  typedef class sht_dram_model;
  // the DRAM slave of the environment, told of every copy that leaves
  sht_dram_model dram_decoder;

  import "DPI-C" function int sht_sched_credit_check(
    int port,
    int beats,
    longint first
  );

  // egress reassembly per port, payload checks, TREADY and credit pulses
  class sht_egress_env;
    sht_egress_cg coverage;
    int previous_port = -1;
    bit open_interleaved[6];
    bit open_stalled[6];
    virtual sht_eg_if vif;
    virtual sht_ctl_if ctl;
    sht_ledger ledger;
    sht_firmware firmware;
    sht_mac_model mac[6];
    int unregistered_outputs;
    int tready_low_percent;
    bit [47:0] pause_vector;
    bit in_reset;

    bit open[6];
    int unsigned open_id[6];
    longint open_first[6];
    int open_beats[6];
    int open_bytes[6];
    logic [11:0] open_user[6];
    bit open_known[6];

    longint packets_received;
    longint errored_packets;
    longint copies_seen;
    longint last_activity;
    longint port_beats[6];
    longint port_credit_base[6];
    longint port_packets[6];
    longint port_bytes[6];
    longint queue_packets[1024];
    longint queue_bytes[1024];
    event packet_started;
    int unsigned last_started_id;
    int last_started_queue;
    longint last_started_cycle;

    function new(virtual sht_eg_if bus, sht_ledger packets, sht_firmware registers);
      vif = bus;
      ledger = packets;
      firmware = registers;
      for (int p = 0; p < 6; p++) mac[p] = new(p);
      coverage = new();
    endfunction

    function void reset();
      for (int p = 0; p < 6; p++) begin
        mac[p].reset();
        open[p] = 0;
        port_beats[p] = 0;
        port_credit_base[p] = 0;
        port_packets[p] = 0;
        port_bytes[p] = 0;
      end
      copies_seen = 0;
      errored_packets = 0;
      vif.credit_return = '0;
      vif.tready = 1'b0;
      vif.pfc_pause = '0;
    endfunction

    bit stalled_before;

    function void beat(longint now);
      int port = vif.tdest;
      int keep_ones = $countones(vif.tkeep);
      logic [1023:0] data = vif.tdata;
      sht_packet p;
      last_activity = now;
      if (port > 5) begin
        tb_error($sformatf("egress TDEST %0d out of range", port));
        return;
      end
      port_beats[port]++;
      if (port_beats[port] > firmware.credit_init[port] + port_credit_base[port] +
          mac[port].credits_returned)
        tb_error($sformatf(
                 "port %0d sent beat %0d with only %0d credits given",
                 port,
                 port_beats[port],
                 firmware.credit_init[port] + port_credit_base[port] + mac[port].credits_returned
                 ));
      if (!vif.tlast && vif.tkeep != '1)
        tb_error($sformatf("port %0d: TKEEP 0x%032h on a beat that is not the last", port, vif.tkeep
                 ));
      if (vif.tlast && (keep_ones == 0 || vif.tkeep != ((keep_ones == 128) ? '1 :
                                                         ((128'h1 << keep_ones) - 128'h1))))
        tb_error($sformatf("port %0d: TKEEP 0x%032h not a contiguous low mask", port, vif.tkeep));
      mac[port].receive(keep_ones, vif.tlast);

      if (!open[port]) begin
        int unsigned id = data[63:32];
        int in_progress = 1;
        foreach (open[other]) if (open[other]) in_progress++;
        if (in_progress > 2)
          tb_error($sformatf("port %0d starts a packet while %0d packets are in progress on other ports",
                             port, in_progress - 1));
        open[port] = 1;
        open_id[port] = id;
        open_first[port] = now;
        open_beats[port] = 0;
        open_bytes[port] = 0;
        open_user[port] = vif.tuser;
        open_interleaved[port] = 0;
        open_stalled[port] = 0;
        open_known[port] = ledger.sent.exists(id) && data[31:16] == 16'hC0DE;
        if (!open_known[port])
          tb_error($sformatf(
                   "port %0d: packet with unknown header 0x%08h id %0d", port, data[31:0], id));
        else begin
          p = ledger.sent[id];
          // the model checks the queue and the order of every multicast copy
          if (data[9:0] != p.qid || (!p.mcast && vif.tuser[9:0] != p.qid))
            tb_error($sformatf(
                     "port %0d: queue in header %0d / TUSER %0d, sent on %0d",
                     port,
                     data[9:0],
                     vif.tuser[9:0],
                     p.qid
                     ));
          if (!p.mcast && !p.no_sequence && ledger.seen_any[p.qid] &&
              p.seq <= ledger.last_seq_seen[p.qid])
            tb_error($sformatf(
                     "queue %0d: sequence %0d after %0d", p.qid, p.seq, ledger.last_seq_seen[p.qid]
                     ));
          if (!p.mcast && !p.no_sequence) begin
            ledger.seen_any[p.qid] = 1;
            ledger.last_seq_seen[p.qid] = p.seq;
          end
          ledger.received[id] = 1;
          ledger.copies_received[id]++;
          copies_seen++;
          if (dram_decoder != null) dram_decoder.copy_leaves(int'(id), int'(vif.tuser[9:0]));
          sht_model_egress_start(int'(id), now, port, int'(vif.tuser[9:0]), int'(vif.tuser[10]),
                                 int'(vif.tuser[11]));
          last_started_id = id;
          last_started_queue = int'(vif.tuser[9:0]);
          last_started_cycle = now;
          ->packet_started;
        end
      end else if (vif.tuser != open_user[port]) begin
        tb_error($sformatf(
                 "port %0d: TUSER changed within a packet (0x%03h then 0x%03h)",
                 port,
                 open_user[port],
                 vif.tuser
                 ));
      end

      if (open_known[port]) begin
        p = ledger.sent[open_id[port]];
        for (int i = 0; i < 32; i++) begin
          int w = open_beats[port] * 32 + i;
          int valid = keep_ones - 4 * i;
          logic [31:0] expected;
          logic [31:0] mask = word_mask(valid);
          if (w == 0) expected = {16'hC0DE, 6'd0, p.qid};
          else if (w == 1) expected = p.id;
          else if (w == 2) expected = p.seq;
          else if (w == 3) expected = p.checksum;
          else expected = payload_word(p.id, w);
          if (((data[32*i+:32] ^ expected) & mask) != 0) begin
            tb_error($sformatf(
                     "port %0d packet %0d: word %0d is 0x%08h, expected 0x%08h",
                     port,
                     p.id,
                     w,
                     data[32*i+:32],
                     expected
                     ));
            break;
          end
        end
      end
      open_beats[port]++;
      open_bytes[port] += keep_ones;
      for (int other = 0; other < 6; other++)
      if (other != port && open[other]) open_interleaved[port] = 1;
      if (stalled_before) open_stalled[port] = 1;

      if (vif.tlast) begin
        open[port] = 0;
        if (sht_sched_credit_check(port, open_beats[port], open_first[port]) != 0)
          tb_error($sformatf(
                   "port %0d: packet with its first beat at cycle %0d launched before the credits returned could cover it",
                   port, open_first[port]));
        packets_received++;
        if (open_user[port][11]) errored_packets++;
        port_packets[port]++;
        port_bytes[port] += open_bytes[port];
        queue_packets[open_user[port][9:0]]++;
        queue_bytes[open_user[port][9:0]] += open_bytes[port];
        coverage.sample(port, open_user[port][10], open_user[port][11], open_interleaved[port],
                        open_stalled[port], open_beats[port]);
        if (open_known[port]) begin
          p = ledger.sent[open_id[port]];
          if (!open_user[port][11] && open_bytes[port] != p.length)
            tb_error($sformatf(
                     "packet %0d: %0d bytes at egress, %0d sent", p.id, open_bytes[port], p.length
                     ));
          sht_model_egress_end(int'(open_id[port]), int'(open_user[port][9:0]), now,
                               open_bytes[port]);
        end
      end
    endfunction

    function void abandon_open();
      foreach (open[p]) open[p] = 0;
    endfunction

    // Inputs change at the falling edge only, so an output driven from a
    // register holds from there to the rising edge. Reset edges are left
    // out, because o_eg_tvalid follows i_rst_n directly.
    function void check_registered(logic [1168:0] held, bit held_in_reset);
      logic [1168:0] now = {vif.tvalid, vif.tlast, vif.tdest, vif.tuser, vif.tkeep, vif.tdata};
      if (ctl == null || held_in_reset || ctl.rst_n !== 1'b1 || now === held) return;
      unregistered_outputs++;
      if (unregistered_outputs <= 10)
        tb_error($sformatf(
                 "egress outputs changed between the falling and the rising edge (TVALID %b to %b, TDEST %0d to %0d), so they are not driven from registers",
                 held[1168], now[1168], held[1166:1164], now[1166:1164]));
    endfunction

    task automatic run();
      bit [5:0] pulses;
      bit accept;
      logic [1168:0] held;
      bit held_in_reset;
      forever begin
        @(negedge vif.clk);
        held = {vif.tvalid, vif.tlast, vif.tdest, vif.tuser, vif.tkeep, vif.tdata};
        held_in_reset = ctl == null || ctl.rst_n !== 1'b1;
        vif.tready = (tready_low_percent == 0) || ($urandom_range(99) >= tready_low_percent);
        if (!vif.tready) sht_model_egress_stall(cycle);
        vif.pfc_pause = pause_vector;
        pulses = '0;
        for (int p = 0; p < 6; p++) pulses[p] = mac[p].tick();
        vif.credit_return = pulses;
        @(posedge vif.clk);
        check_registered(held, held_in_reset);
        for (int p = 0; p < 6; p++) if (pulses[p]) sht_model_credit(p, cycle);
        accept = vif.tvalid === 1'b1 && vif.tready === 1'b1;
        if (accept && !in_reset) beat(cycle);
        stalled_before = vif.tvalid === 1'b1 && vif.tready !== 1'b1;
      end
    endtask

    function longint wire_bytes_drained();
      longint sum = 0;
      for (int p = 0; p < 6; p++) sum += mac[p].drained_wire_bytes;
      return sum;
    endfunction

    function int macs_busy();
      int n = 0;
      for (int p = 0; p < 6; p++) n += mac[p].fifo_bytes.size();
      return n;
    endfunction
  endclass

  // DRAM behind the AXI4 master
  class sht_dram_model;
    // an abandon is known to the slave at most this long after its response
    localparam longint RECENT_READ_CYCLES = 20_000;
    // of the spill bursts first presented after a segment's failing write
    // response, a first burst of that segment comes no later than this place
    localparam int LATE_FIRST_BURST_PLACES = 4;
    // cycles after a failing spill write response in which no refill read of
    // any queue is presented for the first time
    localparam int REFILL_HOLD_CYCLES = 4;

    virtual sht_axi_if vif;
    virtual sht_ctl_if ctl;
    sht_ledger ledger;
    sht_firmware firmware;

    int latency = 288;
    int latency_jitter = 0;
    // write responses after their own latency from the last data beat, or
    // after the read latency while write_latency is negative
    int write_latency = -1;
    int write_latency_jitter = 0;
    real bytes_per_cycle = 44.5;
    real budget;
    int ready_percent = 75;
    bit interleave = 1;
    bit expect_idle = 1;
    bit keep_on_write_error;
    bit errors_expected;
    bit init_done;

    // active region
    longint base;
    int blocks;
    int data_blocks;

    // error injection: by burst number, by burst address (remaining count),
    // the next n bursts, the header beat of the next refilled block n times,
    // one data beat of the next n refill bursts
    int error_write_bursts[$];
    int error_read_bursts[$];
    int error_write_addr[longint];
    int error_read_addr[longint];
    int fail_next_writes;
    int fail_next_reads;
    int fail_header;
    int fail_header_block = -1;
    // when not negative, fail_header starts only on a first read of a header
    // of this queue
    int fail_header_queue = -1;
    // with hold_reread, the next read once more of a failed header keeps its
    // data until release_reread gives it a time
    bit hold_reread;
    int held_reread_id = -1;
    longint held_reread_at = -1;
    longint held_reread_done = -1;
    // a failed header also fails beat 1 of its burst, and the read once more
    // fails beat 2 but not its header
    int fail_header_data;
    int fail_reread_data;
    int fail_data_beats;
    int fail_ring_writes;
    int fail_ring_reads;

    // failing write responses aimed at the blocks of one queue, and the
    // refill reads of that queue in flight and waiting at each
    int fail_queue = -1;
    int fail_queue_writes;
    // queues whose next aimable write response fails in turn once
    // fail_queue_writes is used up
    int fail_queue_next[$];
    bit fail_on_waiting_read;
    int waiting_hold;
    bit fail_on_held_write;
    int held_write_cycles;
    int write_hold;
    int window_in_flight[$];
    int window_waiting[$];

    // Scripted write responses and AW stalls. While hold_responses is set no
    // response is offered, except that from cycle fail_at - okay_before one
    // response per cycle is offered, oldest burst first: OKAY until fail_at,
    // then a failure of the oldest outstanding spill burst of fail_queue, then
    // OKAY until none is left. While aw_held is set AWREADY is low, until cycle
    // aw_release_at. AWREADY and WREADY are high from either release for
    // fast_after cycles, and while the responses run.
    bit hold_responses;
    longint fail_at = -1;
    int okay_before;
    bit script_run;
    bit aw_held;
    longint aw_release_at = -1;
    // ARREADY held low until cycle ar_release_at
    bit ar_held;
    longint ar_release_at = -1;
    // with hold_first_bursts, AWREADY is held (aw_held) from the first cycle
    // in which a spill burst at the start of a block is presented
    bit hold_first_bursts;
    int fast_after = 16;
    longint fast_until = -1;
    int window_block[$];
    longint window_cycle[$];
    int refill_reads_of[1024];

    logic [511:0] memory[longint];

    typedef struct {
      longint ready_at;
      longint issued;
      bit [6:0] id;
      longint addr;
      int beats;
      int done;
      bit [1:0] resp;
      int error_beat;
      bit [7:0] error_beats;
      bit [7:0] beat_failed;
      int block;
      int part;
      bit reread;
    } burst_t;

    typedef enum {
      LATE_NONE,
      LATE_OLD,
      LATE_NEW,
      LATE_UNDECIDED
    } late_e;

    typedef struct {
      int qid;
      int count;
      bit ahead_valid;
      int ahead;
      logic [511:0] data[32];
      longint slot_cycle[32];
      int slot_id[32];
      int slot_cell[32];
      int slot_class[32];
      int parts_written;
      int parts_answered;
      int next_write;
      int next_issue;
      int parts_read;
      bit failed;
      longint failed_at;
      bit decoded;
      bit header_failed;
      bit header_reread;
      int header_tag;
      int header_failures;
      bit abandoned;
      longint started;
      longint pop_floor;
      bit guessed;
      bit [3:0] landed_parts;
      longint landed_at[4];
      bit [7:0] beats_failed[4];
      longint first_read;
      bit lost;
      late_e late;
      bit read_undecided;
      longint newest;
      longint accepted;
      int place;
      bit by_bound;
    } block_t;

    typedef struct {
      int block;
      int qid;
      longint started;
      longint presented;
    } read_seen_t;

    burst_t aw_queue[$];
    burst_t b_queue[$];
    burst_t r_queue[$];
    read_seen_t recent_reads[$];
    longint spill_write_failed[$];
    // cycles from each failing spill write response to the next first
    // presentation of a refill read, -1 until there is one
    int read_gap_after[$];
    block_t block_of[int];
    bit discarded[int];
    int ring_write_indices[$];
    int partial_id[1024];
    int partial_cell[1024];
    bit partial_abandoned[1024];
    longint abandoned_at[1024];
    int class_cells[48];
    longint class_written_at[48];
    bit write_busy[128];
    int read_busy[128];
    int spill_writes_out;
    int ring_writes_out;
    int refill_reads_out;
    int ring_reads_out;
    int w_beat;
    int b_current;
    int r_current;
    int r_locked;
    int r_previous;
    longint aw_presented;
    longint ar_presented;
    bit reset_seen;
    longint staged_last;
    int chain_queue[int];
    longint spill_last[1024];
    int ambiguous_blocks;
    // blocks whose queue is not yet known, with their candidate queues
    bit [1023:0] undecided[int];
    int chain_namer[int];
    int link_up[int];
    int link_down[int];
    bit last_guess;
    int undecided_blocks;
    int decided_later;

    // blocks of a queue whose first burst came after the failing response of
    // its segment, and the last packet of each queue's latest decoded block
    bit late_open[1024];
    bit abandon_by_write[1024];
    int late_waiting[1024][$];
    int last_started[1024];
    bit last_unfinished[1024];
    int late_blocks;
    int late_old_blocks;
    int late_new_blocks;

    // first-presentation cycles of the spill bursts, in order, for the place
    // of a late first burst after its segment's failing response
    longint spill_aw_first[$];
    int bound_checked;
    int bound_max_place;
    int bound_placed_new;
    int bound_unconfirmed;
    int lost_certain;
    int ring_lost;
    bit trace = $test$plusargs("DRAM_TRACE");

    // statistics
    longint requests;
    longint last_activity;
    longint w_beats;
    longint r_beats;
    int write_bursts;
    int read_bursts;
    int ring_writes;
    int ring_reads;
    int blocks_written;
    int blocks_read;
    int blocks_in_use;
    int max_blocks_in_use;
    int packets_spilled;
    int mcast_packets_spilled;
    int mcast_spilled_on[int];
    int cells_spilled;
    int write_errors;
    int read_error_bursts;
    // failing bursts that completed after their block's segment was abandoned
    int read_error_bursts_abandoned;
    int header_errors;
    int ring_write_errors;
    int ring_read_errors;
    int abandoned_segments;
    int out_of_order_reads;
    int interleaved_beats;
    int max_spill_writes_out;
    int max_refill_reads_out;
    real budget_unused;
    longint queue_blocks_read[1024];
    longint queue_cells_read[1024];

    // +DRAM_GBPS=N sets the peak in Gb/s, for runs that ask how much
    // bandwidth a case needs
    function new(virtual sht_axi_if bus);
      int gbps;
      vif = bus;
      dram_decoder = this;
      if ($value$plusargs("DRAM_GBPS=%d", gbps) && gbps > 0) begin
        bytes_per_cycle = real'(gbps) * 1.0e9 / 8.0 / CLOCK_HZ;
        $display("DRAM peak %0d Gb/s, %.2f bytes per cycle", gbps, bytes_per_cycle);
      end
    endfunction

    function void clear_tracking();
      aw_queue.delete();
      b_queue.delete();
      r_queue.delete();
      recent_reads.delete();
      spill_write_failed.delete();
      read_gap_after.delete();
      block_of.delete();
      foreach (partial_id[q]) begin
        partial_id[q] = -1;
        partial_abandoned[q] = 0;
        abandoned_at[q] = -1;
        refill_reads_of[q] = 0;
        late_open[q] = 0;
        abandon_by_write[q] = 0;
        late_waiting[q].delete();
        last_started[q] = -1;
        last_unfinished[q] = 0;
      end
      lost_certain = 0;
      ring_lost = 0;
      late_blocks = 0;
      late_old_blocks = 0;
      late_new_blocks = 0;
      spill_aw_first.delete();
      bound_checked = 0;
      bound_max_place = 0;
      bound_placed_new = 0;
      bound_unconfirmed = 0;
      foreach (class_cells[k]) begin
        class_cells[k] = 0;
        class_written_at[k] = -1;
      end
      foreach (write_busy[i]) begin
        write_busy[i] = 0;
        read_busy[i]  = 0;
      end
      spill_writes_out = 0;
      ring_writes_out  = 0;
      refill_reads_out = 0;
      ring_reads_out   = 0;
      ring_write_indices.delete();
      discarded.delete();
      blocks_in_use = 0;
      w_beat = 0;
      b_current = -1;
      r_current = -1;
      r_locked = -1;
      r_previous = -1;
      aw_presented = -1;
      ar_presented = -1;
      staged_last = -1;
      chain_queue.delete();
      undecided.delete();
      chain_namer.delete();
      link_up.delete();
      link_down.delete();
      foreach (spill_last[q]) spill_last[q] = -1;
      fail_header_block = -1;
      held_reread_id = -1;
      held_reread_at = -1;
      held_reread_done = -1;
    endfunction

    function void reset();
      clear_tracking();
      memory.delete();
      budget = 0.0;
      vif.awready = 1'b0;
      vif.wready = 1'b0;
      vif.bvalid = 1'b0;
      vif.bid = '0;
      vif.bresp = '0;
      vif.arready = 1'b0;
      vif.rvalid = 1'b0;
      vif.rid = '0;
      vif.rdata = '0;
      vif.rresp = '0;
      vif.rlast = 1'b0;
    endfunction

    function void set_region(longint region_base, int region_blocks);
      base = region_base;
      blocks = region_blocks;
      data_blocks = region_blocks - (region_blocks + 511) / 512;
      lost_certain = 0;
      ring_lost = 0;
    endfunction

    function int outstanding();
      return spill_writes_out + ring_writes_out + refill_reads_out + ring_reads_out +
          aw_queue.size();
    endfunction

    function bit [1:0] listed(ref int list[$], input int index);
      foreach (list[i]) if (list[i] == index) return 2'b10;
      return 2'b00;
    endfunction

    function bit [1:0] by_address(ref int table_of[longint], input longint addr);
      if (!table_of.exists(addr) || table_of[addr] <= 0) return 2'b00;
      table_of[addr]--;
      return 2'b10;
    endfunction

    function int oldest_response(bit failing);
      int oldest = -1;
      foreach (b_queue[i])
      if (!failing || (b_queue[i].id < 32 && b_queue[i].block >= 0 &&
                       block_of.exists(b_queue[i].block) && !block_of[b_queue[i].block].abandoned &&
                       (fail_queue < 0 || writer_of(b_queue[i].block) == fail_queue)))
        if (oldest < 0 || b_queue[i].issued < b_queue[oldest].issued) oldest = i;
      return oldest;
    endfunction

    function int script_pick();
      int next;
      if (fail_at >= 0 && cycle >= fail_at) begin
        next = oldest_response(1'b1);
        if (next >= 0) begin
          b_queue[next].resp = 2'b10;
          fail_at = -1;
          $display("dram cycle %0d: scripted failure of write ID %0d, block %0d burst %0d", cycle,
                   b_queue[next].id, b_queue[next].block, b_queue[next].part);
          return next;
        end
      end
      if (fail_at >= 0 && cycle < fail_at - okay_before) return -1;
      next = oldest_response(1'b0);
      if (next < 0 && fail_at < 0) begin
        script_run = 0;
        fast_until = cycle + fast_after;
      end
      return next;
    endfunction

    // a random ready burst that is the oldest of its ID, or -1
    function int pick(ref burst_t list[$]);
      int ready[$];
      foreach (list[i]) begin
        bit oldest = 1;
        for (int j = 0; j < i; j++) if (list[j].id == list[i].id) oldest = 0;
        if (oldest && list[i].ready_at <= cycle) ready.push_back(i);
      end
      if (ready.size() == 0) return -1;
      return ready[$urandom_range(ready.size()-1)];
    endfunction

    // the queue writing block b: its own decode, else the header four blocks back
    function int writer_of(int b);
      if (b < 0 || !block_of.exists(b)) return -1;
      if (block_of[b].decoded) return block_of[b].qid;
      return chain_queue.exists(b) ? chain_queue[b] : -1;
    endfunction

    function int reads_in_flight(int q);
      int count = 0;
      foreach (r_queue[i])
      if (r_queue[i].id < 64 && r_queue[i].block >= 0 && block_of.exists(r_queue[i].block) &&
          block_of[r_queue[i].block].qid == q)
        count++;
      return count;
    endfunction

    function bit aimable(burst_t w);
      if (w.id >= 32 || w.resp != 2'b00 || w.block < 0) return 0;
      return writer_of(w.block) == fail_queue && !block_of[w.block].failed &&
          !block_of[w.block].abandoned;
    endfunction

    function void aim_write_error();
      if (fail_queue_writes <= 0 || fail_on_waiting_read || !aimable(b_queue[b_current])) return;
      b_queue[b_current].resp = 2'b10;
      fail_queue_writes--;
      if (fail_queue_writes == 0 && fail_queue_next.size() > 0) begin
        fail_queue = fail_queue_next.pop_front();
        fail_queue_writes = 1;
      end
    endfunction

    // With fail_on_waiting_read, ARREADY is held low while a refill read of
    // the queue is presented, for up to 64 cycles, and a ready response of
    // the queue's spill writes is failed in one of those cycles.
    function bit hold_read_for_error();
      int b = block_index(vif.araddr);
      if (!fail_on_waiting_read || fail_queue_writes <= 0 || vif.arvalid !== 1'b1 ||
          vif.arid >= 64 || b < 0 || !block_of.exists(b) || block_of[b].qid != fail_queue) begin
        waiting_hold = 0;
        return 0;
      end
      waiting_hold++;
      if (waiting_hold > 64) return 0;
      if (b_current >= 0) return 1;
      foreach (b_queue[i]) begin
        bit oldest = 1;
        for (int j = 0; j < i; j++) if (b_queue[j].id == b_queue[i].id) oldest = 0;
        if (oldest && b_queue[i].ready_at <= cycle && aimable(b_queue[i])) begin
          b_current = i;
          b_queue[i].resp = 2'b10;
          fail_queue_writes--;
          break;
        end
      end
      return 1;
    endfunction

    // With fail_on_held_write, AWREADY is held low while the last burst of a
    // block of the queue is presented, and after held_write_cycles a ready
    // write response of the queue's spill bursts is failed. The queue's next
    // first burst may then wait behind the held one and reach the port after
    // the failing response.
    function bit hold_write_for_error();
      int b = block_index(vif.awaddr);
      if (!fail_on_held_write || fail_queue_writes <= 0 || vif.awvalid !== 1'b1 ||
          vif.awid >= 32 || b < 0 || (vif.awaddr - base) % 2048 != 1536 ||
          writer_of(b) != fail_queue) begin
        write_hold = 0;
        return 0;
      end
      write_hold++;
      if (write_hold > held_write_cycles + 64) return 0;
      if (write_hold < held_write_cycles || b_current >= 0) return 1;
      foreach (b_queue[i]) begin
        bit oldest = 1;
        for (int j = 0; j < i; j++) if (b_queue[j].id == b_queue[i].id) oldest = 0;
        if (oldest && b_queue[i].ready_at <= cycle && aimable(b_queue[i])) begin
          b_current = i;
          b_queue[i].resp = 2'b10;
          fail_queue_writes--;
          break;
        end
      end
      return 1;
    endfunction

    function void note_window(burst_t w);
      int q = writer_of(w.block);
      int waiting = 0;
      int b = block_index(vif.araddr);
      if (q < 0) return;
      if (vif.arvalid === 1'b1 && vif.arid < 64 && b >= 0 && block_of.exists(b) &&
          block_of[b].qid == q)
        waiting = 1;
      window_in_flight.push_back(reads_in_flight(q));
      window_waiting.push_back(waiting);
      window_block.push_back(w.block);
      window_cycle.push_back(cycle);
      $display(
          "dram cycle %0d: spill write of block %0d (burst %0d) of queue %0d failed with %0d refill reads of the queue in flight and %0d waiting",
          cycle, w.block, w.part, q, window_in_flight[$], waiting);
    endfunction

    function int random_latency();
      return latency + (latency_jitter > 0 ? $urandom_range(latency_jitter) : 0);
    endfunction

    function int random_write_latency();
      if (write_latency < 0) return random_latency();
      return write_latency + (write_latency_jitter > 0 ? $urandom_range(write_latency_jitter) : 0);
    endfunction

    // the held read once more returns from cycle at on
    function void release_reread(longint at);
      foreach (r_queue[i])
      if (r_queue[i].id == held_reread_id && r_queue[i].reread && r_queue[i].ready_at > at)
        r_queue[i].ready_at = at;
    endfunction

    // block index and burst within it, or -1 outside the data blocks
    function int block_index(longint addr);
      if (addr < base || addr >= base + 64'(data_blocks) * 2048) return -1;
      return int'((addr - base) / 2048);
    endfunction

    function bit in_ring(longint addr);
      longint ring = base + 64'(data_blocks) * 2048;
      return addr >= ring && addr < base + 64'(blocks) * 2048 && (addr - ring) % 512 == 0;
    endfunction

    function logic [511:0] expected_cell(sht_packet p, int cell_number);
      logic [511:0] data = p.beat_data(cell_number / 2) >> (512 * (cell_number % 2));
      return data;
    endfunction

    function bit cell_matches(sht_packet p, int cell_number, logic [511:0] data);
      int valid = p.length - 64 * cell_number;
      logic [511:0] mask;
      if (cell_number < 0 || valid <= 0) return 0;
      mask = valid >= 64 ? '1 : ((512'h1 << (8 * valid)) - 512'h1);
      return ((data ^ expected_cell(p, cell_number)) & mask) == '0;
    endfunction

    function int packet_cells(sht_packet p);
      int bytes = p.length < 128 * p.beats ? p.length : 128 * p.beats;
      return (bytes + 63) / 64;
    endfunction

    // the abandon takes effect at the failing response, which may come before
    // the block is decoded and its queue known
    function void abandon(int b, string why, longint when);
      int q = block_of[b].qid;
      if (block_of[b].abandoned) return;
      block_of[b].abandoned = 1;
      abandoned_segments++;
      if (!errors_expected) tb_error($sformatf("block %0d: %s, no error was injected", b, why));
      if (q < 0) return;
      foreach (block_of[i])
      if (block_of[i].qid == q) begin
        block_of[i].abandoned = 1;
        count_lost(i, when);
      end
      partial_abandoned[q] = 1;
      abandoned_at[q] = when;
      sht_model_abandon(q, when);

      // blocks of the queue whose first burst comes later are judged by
      // judge_late, and earlier ones still undecided stay so
      late_open[q] = 1;
      abandon_by_write[q] = why == "write response error";
      late_waiting[q].delete();

      // reads taken before the abandon was known here, when the failing
      // response came before the block's last write beat
      foreach (recent_reads[i])
      if (recent_reads[i].qid == q && recent_reads[i].started <= when &&
          recent_reads[i].presented > when)
        tb_error($sformatf(
                 "refill read of block %0d presented at cycle %0d, after its segment was abandoned at cycle %0d",
                 recent_reads[i].block,
                 recent_reads[i].presented,
                 when
                 ));
      $display("dram cycle %0d: segment of queue %0d abandoned (%s)", when, q, why);
    endfunction

    // A block of an abandoned segment is counted in DRAM_LOST_BLOCKS unless it
    // was committed. Its first read presented after the abandon never counts,
    // so with none by then the block is certainly lost.
    function void count_lost(int b, longint when);
      if (block_of[b].lost || block_of[b].guessed) return;
      if (block_of[b].first_read >= 0 && block_of[b].first_read <= when) return;
      block_of[b].lost = 1;
      lost_certain++;
    endfunction

    // place of block b's first burst among the spill bursts first presented
    // after cycle failed
    function int first_burst_place(int b, longint failed);
      int place = 0;
      for (int i = spill_aw_first.size() - 1; i >= 0 && spill_aw_first[i] > failed; i--)
      if (spill_aw_first[i] <= block_of[b].started) place++;
      return place;
    endfunction

    function void late_note(int b, int q, string what);
      $display("dram cycle %0d: block %0d of queue %0d, first burst presented at cycle %0d after the failing response at cycle %0d (spill burst %0d after it), %s",
               cycle, b, q, block_of[b].started, abandoned_at[q], block_of[b].place, what);
    endfunction

    // A late block of the abandoned segment: its first burst counted as issued
    // before the abandon, so it is lost and never read. The spill engine
    // learns of a failing write response two cycles after it, so a packet
    // that came in after the response cannot be staged in such a block.
    function void late_old(int b, int q, string why);
      block_of[b].late = LATE_OLD;
      block_of[b].abandoned = 1;
      count_lost(b, abandoned_at[q]);
      late_old_blocks++;
      late_note(b, q, {"belongs to the abandoned segment: ", why});
      if (abandon_by_write[q]) begin
        bound_checked++;
        if (block_of[b].place > bound_max_place) bound_max_place = block_of[b].place;
        tb_check(block_of[b].place <= LATE_FIRST_BURST_PLACES, $sformatf(
                 "block %0d of the segment of queue %0d abandoned at cycle %0d: its first burst is spill burst %0d presented after the failing response, later than place %0d",
                 b,
                 q,
                 abandoned_at[q],
                 block_of[b].place,
                 LATE_FIRST_BURST_PLACES
                 ));
      end
      if (block_of[b].first_read >= 0)
        tb_error($sformatf(
                 "refill read of block %0d of queue %0d presented at cycle %0d, the block belongs to the segment abandoned at cycle %0d",
                 b, q, block_of[b].first_read, abandoned_at[q]));
      if (abandon_by_write[q] && block_of[b].newest > abandoned_at[q])
        tb_error($sformatf(
                 "block %0d of the segment of queue %0d abandoned at cycle %0d holds a packet whose last beat came in at cycle %0d, so its first burst was issued after the spill engine learnt of the failing response",
                 b, q, abandoned_at[q], block_of[b].newest));
    endfunction

    // A late block past the bound that its contents do not place starts the
    // next segment. It must then be read back, which check_blocks_at_end
    // confirms unless that segment was abandoned too.
    function void late_new_by_bound(int b, int q);
      block_of[b].by_bound = 1;
      bound_placed_new++;
      late_new(b, q, $sformatf("its first burst is spill burst %0d presented after the failing response, past place %0d",
                               block_of[b].place, LATE_FIRST_BURST_PLACES));
    endfunction

    function void late_new(int b, int q, string why);
      block_of[b].late = LATE_NEW;
      late_new_blocks++;
      late_open[q] = 0;
      late_note(b, q, {"starts the next segment: ", why});
      for (int i = 0; i < late_waiting[q].size(); i++)
      late_note(late_waiting[q][i], q, "left undecided");
      late_waiting[q].delete();
    endfunction

    // Block b of queue q has its first burst after the failing response of
    // q's segment. The spill engine may have issued that burst in the two
    // cycles after the response, and the arbiter may have held it since, so
    // only the contents place the block. The segment's packets follow each
    // other on the queue, and a new segment starts with a new packet queued
    // after the abandon. A block that neither settles stays undecided until
    // a later block of q settles it, and otherwise to the end.
    function void judge_late(int b, int q, bit continued, int first, int previous,
                             bit unfinished);
      bit waiting = late_waiting[q].size() > 0;
      bit gap = !unfinished && first >= 0 && previous >= 0 &&
          sht_model_admitted_between(q, previous, first) > 0;
      bit unread = 1;
      bit past_bound;
      late_blocks++;
      block_of[b].place = abandon_by_write[q] ? first_burst_place(b, abandoned_at[q]) : 0;
      past_bound = abandon_by_write[q] && block_of[b].place > LATE_FIRST_BURST_PLACES;

      // a block whose queue was guessed is placed no way, which the bound
      // cannot accept past its last place
      if (block_of[b].guessed) begin
        block_of[b].late = LATE_UNDECIDED;
        partial_abandoned[q] = 1;
        late_note(b, q, "undecided, its queue is a guess");
        if (past_bound)
          tb_error($sformatf(
                   "block %0d: first burst at place %0d after the failing response of queue %0d, past the bound, but its queue is a guess, so its segment cannot be decided",
                   b, block_of[b].place, q));
        return;
      end
      for (int i = 0; i < late_waiting[q].size(); i++)
      if (block_of[late_waiting[q][i]].first_read >= 0) unread = 0;

      // a later block of q breaks the order of the undecided ones, which
      // therefore ended with their segment
      if (waiting && !continued && (unfinished || (gap && unread))) begin
        string why = unfinished ?
            $sformatf("block %0d of the queue starts a packet while its last packet is unfinished", b) :
            $sformatf("block %0d of the queue starts after copies queued since its last packet, and none of them was read", b);
        for (int i = 0; i < late_waiting[q].size(); i++) late_old(late_waiting[q][i], q, why);
        late_waiting[q].delete();
        waiting = 0;
      end

      if (continued && !waiting) begin
        late_old(b, q, "its first slot continues the segment's unfinished packet");
        partial_abandoned[q] = 1;
      end
      else if (continued && past_bound) late_new_by_bound(b, q);
      else if (continued) begin
        block_of[b].late = LATE_UNDECIDED;
        partial_abandoned[q] = 1;
        late_waiting[q].push_back(b);
        late_note(b, q, "undecided, it continues an undecided block");
      end else if (unfinished && !waiting) late_new(b, q, "it starts a packet while the segment's last packet is unfinished");
      else if (gap) late_new(b, q, "copies were queued between the last packet before it and its first");
      else if (abandon_by_write[q] && first >= 0 &&
               ledger.sent[first].last_cycle > abandoned_at[q])
        late_new(b, q, $sformatf("its first packet came in at cycle %0d, after the failing response",
                                 ledger.sent[first].last_cycle));
      else if (past_bound) late_new_by_bound(b, q);
      else begin
        block_of[b].late = LATE_UNDECIDED;
        partial_abandoned[q] = 1;
        late_waiting[q].push_back(b);
        late_note(b, q, "undecided, its contents fit both segments");
      end
    endfunction

    // at the end every late block of the next segment was read back, unless
    // its segment was abandoned too, and every block started was written whole
    function void check_blocks_at_end(longint lost_counted);
      int undecided_left = 0;
      foreach (block_of[b]) begin
        if (block_of[b].next_write < 4)
          tb_error($sformatf("block %0d: %0d of its four write bursts issued", b,
                             block_of[b].next_write));
        if (block_of[b].late == LATE_NEW && !block_of[b].abandoned &&
            block_of[b].landed_parts != 4'hF)
          tb_error($sformatf(
                   "block %0d, which starts the next segment of queue %0d, was never read back%s",
                   b, block_of[b].qid, block_of[b].by_bound ?
                   " (placed there by the bound on late first bursts, so the design issued a first burst of the abandoned segment past it)" : ""));
        if (block_of[b].by_bound && block_of[b].abandoned && block_of[b].landed_parts != 4'hF) begin
          bound_unconfirmed++;
          $display("dram: block %0d of queue %0d, placed in the next segment by the bound, was not read back because that segment was abandoned too, so the bound is not confirmed for it",
                   b, block_of[b].qid);
        end
        if (block_of[b].late == LATE_UNDECIDED) begin
          undecided_left++;
          $display("dram: late block %0d of queue %0d left undecided%s", b, block_of[b].qid,
                   block_of[b].read_undecided ? ", it was read back" : ", never read");
        end
      end
      $display("dram: %0d blocks with a first burst after their queue's failing response, %0d of the abandoned segment, %0d of the next, %0d undecided",
               late_blocks, late_old_blocks, late_new_blocks, undecided_left);
      $display("dram: late first bursts of abandoned segments: %0d checked against place %0d, latest at place %0d; %0d blocks placed in the next segment by the bound, %0d of them unconfirmed; %0d undecided blocks within the bound, where either segment is allowed",
               bound_checked, LATE_FIRST_BURST_PLACES, bound_max_place, bound_placed_new,
               bound_unconfirmed, undecided_left);
      $display("dram: DRAM_LOST_BLOCKS counted %0d, at least %0d expected (%0d unread blocks of abandoned segments, %0d ring indices)",
               lost_counted, lost_certain + ring_lost, lost_certain, ring_lost);
      tb_check(lost_counted >= lost_certain + ring_lost, $sformatf(
               "DRAM_LOST_BLOCKS counted %0d, but %0d blocks of abandoned segments were never read and %0d indices of failed ring bursts were discarded",
               lost_counted, lost_certain, ring_lost));
    endfunction

    // decode a block once its four bursts are written: header, slot entries,
    // cell_number bytes, queue order and the lossless rule
    // a whole first cell of a packet on record, so a short last cell never passes for it
    function bit starts_packet(logic [511:0] data);
      int unsigned candidate = data[63:32];
      return data[31:16] == 16'hC0DE && ledger.sent.exists(candidate)
          && cell_matches(ledger.sent[candidate], 0, data);
    endfunction

    // queue k could have written a block whose first slot continues a packet
    // (continued) or starts one, and whose new packets are starts
    function bit could_own(int k, bit continued, logic [511:0] first_cell, int starts[$]);
      if (continued) begin
        if (partial_id[k] < 0 || !cell_matches(ledger.sent[partial_id[k]], partial_cell[k], first_cell))
          return 0;
      end else if (partial_id[k] >= 0 && !partial_abandoned[k]) return 0;
      if (firmware != null && !firmware.spill_ever[k]) return 0;
      foreach (starts[i]) begin
        sht_packet p = ledger.sent[starts[i]];
        bit found = 0;
        if (p.last_cycle < spill_last[k]) return 0;
        // packets that follow each other in a block follow each other on the queue
        if (i > 0 && sht_model_admitted_between(k, starts[i-1], starts[i]) > 0) return 0;
        if (!p.mcast) begin
          if (p.qid != k) return 0;
          continue;
        end
        for (int c = 0; c < 7 && !found; c++) begin
          int held;
          int copy_queue = sht_model_copy_queue(starts[i], c, held);
          if (copy_queue < 0) break;
          found = copy_queue == k && held != 0;
        end
        if (!found) return 0;
      end
      return 1;
    endfunction

    // The queue of a block. Every header names the block four places later in
    // its segment, so the chain settles a block past the first four. A
    // unicast packet names its queue, and otherwise the queues that hold a
    // copy of every packet starting in the block, in order, are candidates.
    // A named block whose content no candidate explains was freed by an
    // earlier segment and reallocated.
    function int owner_of(int b, int count, int sure_name);
      int starts[$];
      int candidates[$];
      bit continued = !starts_packet(block_of[b].data[1]);
      int named = chain_queue.exists(b) ? chain_queue[b] : -1;
      last_guess = 0;
      if (named >= 0) chain_queue.delete(b);
      for (int s = 1; s <= count && s < 32; s++)
      if (starts_packet(block_of[b].data[s])) starts.push_back(int'(block_of[b].data[s][63:32]));
      if (continued) begin
        foreach (partial_id[k]) if (could_own(k, 1, block_of[b].data[1], starts)) candidates.push_back(k);
      end else if (starts.size() > 0) begin
        sht_packet first = ledger.sent[starts[0]];
        if (!first.mcast) return first.qid;
        for (int c = 0; c < 7; c++) begin
          int held;
          int k = sht_model_copy_queue(starts[0], c, held);
          if (k < 0) break;
          if (!(k inside {candidates}) && could_own(k, 0, block_of[b].data[1], starts))
            candidates.push_back(k);
        end
      end
      if (sure_name >= 0 && sure_name inside {candidates}) return sure_name;
      // A block of whole packets that no header names waits for evidence of
      // its queue, with the model told of its spill only when it is known.
      // Other choices between candidates are not trusted: their copies of
      // the block's packets are marked unsure for the watermarks.
      if (candidates.size() > 1 && !continued && named < 0 && !errors_expected &&
          block_of[b].data[0][15*count+17]) begin
        bit [1023:0] set = '0;
        foreach (candidates[i]) set[candidates[i]] = 1'b1;
        undecided[b] = set;
        undecided_blocks++;
        $display("dram cycle %0d: block %0d could belong to %0d queues, left undecided", cycle, b,
                 candidates.size());
        return -2;
      end
      if (candidates.size() > 1) begin
        int pick = named >= 0 && named inside {candidates} ? named : candidates[0];
        ambiguous_blocks++;
        last_guess = 1;
        foreach (starts[i]) sht_model_spill_unsure(starts[i]);
        if (continued) sht_model_spill_unsure(partial_id[pick]);
        $display("dram cycle %0d: block %0d could belong to %0d queues, taken as queue %0d", cycle,
                 b, candidates.size(), pick);
        return pick;
      end
      return candidates.size() > 0 ? candidates[0] : -1;
    endfunction

    // A header names the block four places later in its segment. Until the
    // naming block has been read back its segment cannot have drained, so
    // the named block is still its own and both share a queue.
    function int block_owner(int b, int count);
      int namer = chain_namer.exists(b) ? chain_namer[b] : -1;
      int sure_name = -1;
      int owner;
      bit live;
      chain_namer.delete(b);
      live = namer >= 0 && namer != b && block_of.exists(namer) && block_of[namer].decoded &&
          block_of[namer].ahead_valid && block_of[namer].ahead == b &&
          block_of[namer].landed_parts != 4'hF && !block_of[namer].abandoned;
      if (live && !undecided.exists(namer) && block_of[namer].qid >= 0 && !block_of[namer].guessed)
        sure_name = block_of[namer].qid;
      owner = owner_of(b, count, sure_name);
      if (live && undecided.exists(namer)) begin
        if (owner >= 0 && !last_guess && undecided[namer][owner])
          decide(namer, owner, 1'b1, $sformatf("the block %0d that it names belongs to it", b));
        else if (owner == -2) begin
          link_up[b] = namer;
          link_down[namer] = b;
        end
      end
      return owner;
    endfunction

    // the model's spill of the packet starting in slot s, on queue q
    function void spill_on(int b, int s, int q);
      sht_packet p = ledger.sent[block_of[b].slot_id[s]];
      sht_model_spill(int'(p.id), q, block_of[b].slot_cycle[s], block_of[b].pop_floor);
      if (p.last_cycle > spill_last[q]) spill_last[q] = p.last_cycle;
      if (p.mcast) mcast_spilled_on[q] = mcast_spilled_on.exists(q) ? mcast_spilled_on[q] + 1 : 1;
      if (p.mcast && !block_of[b].guessed && undecided.size() > 0) strike_spilled(b, int'(p.id), q);
    endfunction

    // the spill read event of block b: the cells of each copy in it, seen by
    // decisions from the AW handshake of the block's first burst
    function void read_on(int b, int q);
      int cells_of[int];
      for (int s = 1; s <= block_of[b].count && s < 32; s++)
      if (block_of[b].slot_id[s] >= 0)
        cells_of[block_of[b].slot_id[s]] = cells_of.exists(block_of[b].slot_id[s]) ?
            cells_of[block_of[b].slot_id[s]] + 1 : 1;
      foreach (cells_of[id]) sht_model_spill_read(id, q, cells_of[id], block_of[b].accepted);
    endfunction

    // the model's landing of one refill burst of block b on queue q
    function void land_cells(int b, int part, int q);
      int first = part == 0 ? 1 : 8 * part;
      int cells_of[int];
      for (int s = first; s < 8 * part + 8; s++) begin
        int id = block_of[b].slot_id[s];
        if (s > block_of[b].count || id < 0) continue;
        cells_of[id] = cells_of.exists(id) ? cells_of[id] + 1 : 1;
        if (block_of[b].beats_failed[part][s%8]) sht_model_dram_error(id, q);
      end
      foreach (cells_of[id]) sht_model_refill(id, q, cells_of[id], block_of[b].landed_at[part]);
    endfunction

    // An undecided block takes its queue here. Its spills and the landings so
    // far reach the model at their own cycles. A guess is marked unsure.
    function void decide(int b, int q, bit sure, string why);
      undecided.delete(b);
      block_of[b].qid = q;
      block_of[b].guessed = !sure;
      if (sure) decided_later++;
      else ambiguous_blocks++;
      for (int s = 1; s <= block_of[b].count && s < 32; s++) begin
        if (block_of[b].slot_id[s] < 0 || block_of[b].slot_cell[s] != 0) continue;
        if (!sure) sht_model_spill_unsure(block_of[b].slot_id[s]);
        spill_on(b, s, q);
      end
      read_on(b, q);
      if (block_of[b].ahead_valid && !chain_queue.exists(block_of[b].ahead) &&
          !(block_of.exists(block_of[b].ahead) && block_of[block_of[b].ahead].decoded &&
            block_of[block_of[b].ahead].started > block_of[b].started))
        chain_queue[block_of[b].ahead] = q;
      for (int part = 0; part < 4; part++) if (block_of[b].landed_parts[part]) land_cells(b, part, q);
      $display("dram cycle %0d: block %0d %s queue %0d, %s", cycle, b,
               sure ? "belongs to" : "taken as", q, why);

      // a block linked by its header shares the queue
      if (link_up.exists(b)) begin
        int other = link_up[b];
        link_up.delete(b);
        link_down.delete(other);
        if (undecided.exists(other) && undecided[other][q])
          decide(other, q, sure, $sformatf("as the block %0d that it names", b));
      end
      if (link_down.exists(b)) begin
        int other = link_down[b];
        link_down.delete(b);
        link_up.delete(other);
        if (undecided.exists(other) && undecided[other][q])
          decide(other, q, sure, $sformatf("as the block %0d that names it", b));
      end
    endfunction

    // The copy of packet id on queue q starts on egress. It cannot come from
    // a block whose cells of the packet are not all back, so q is struck
    // from such a block. A copy that could have come from the block when
    // another candidate remains decides it by guess.
    function void copy_leaves(int id, int q);
      int blocks_of[$];
      foreach (undecided[b]) if (undecided[b][q]) blocks_of.push_back(b);
      foreach (blocks_of[i]) begin
        int b = blocks_of[i];
        bit held = 0;
        bit back = 1;
        for (int s = 1; s <= block_of[b].count && s < 32; s++) begin
          if (block_of[b].slot_id[s] != id) continue;
          held = 1;
          if (!block_of[b].landed_parts[s/8]) back = 0;
        end
        if (!held) continue;
        if (back) begin
          decide(b, q, 1'b0, $sformatf("the copy of packet %0d on it left after the block was read",
                                       id));
          continue;
        end
        strike(b, q, $sformatf("the copy of packet %0d on queue %0d left before the block was read",
                               id, q));
      end
    endfunction

    // A queue has one segment at a time, writes its blocks in segment order
    // and reads them in that order. When the first read of block b is issued,
    // a queue that has an earlier written block not yet read cannot own b,
    // and b, when its queue is known, cannot follow an undecided block
    // written before it and not yet read.
    function void read_order(int b);
      int blocks_of[$];
      if (undecided.exists(b)) begin
        foreach (block_of[x])
        if (x != b && block_of[x].decoded && !undecided.exists(x) && !block_of[x].guessed &&
            block_of[x].qid >= 0 && undecided[b][block_of[x].qid] && block_of[x].next_issue == 0 &&
            !block_of[x].abandoned && block_of[x].started < block_of[b].started)
          blocks_of.push_back(x);
        foreach (blocks_of[i]) begin
          int x = blocks_of[i];
          if (!undecided.exists(b)) break;
          if (undecided[b][block_of[x].qid])
            strike(b, block_of[x].qid, $sformatf(
                   "its first read came before that of block %0d of queue %0d, written earlier", x,
                   block_of[x].qid));
        end
      end else if (block_of[b].qid >= 0 && !block_of[b].guessed) begin
        int q = block_of[b].qid;
        foreach (undecided[u])
        if (u != b && undecided[u][q] && block_of[u].next_issue == 0 &&
            block_of[u].started < block_of[b].started)
          blocks_of.push_back(u);
        foreach (blocks_of[i])
        if (undecided.exists(blocks_of[i]) && undecided[blocks_of[i]][q])
          strike(blocks_of[i], q, $sformatf(
                 "block %0d of queue %0d, written later, was read first", b, q));
      end
    endfunction

    // queue q cannot own undecided block b
    function void strike(int b, int q, string why);
      undecided[b][q] = 1'b0;
      if (undecided[b] == '0) begin
        tb_error($sformatf("block %0d fits no queue: %s", b, why));
        undecided.delete(b);
      end else if ($countones(undecided[b]) == 1) decide(b, first_candidate(b), 1'b1, why);
    endfunction

    // A copy is written to DRAM once, so the queue of a spilled copy is
    // struck from every other undecided block that starts the same packet.
    function void strike_spilled(int b, int id, int q);
      int blocks_of[$];
      foreach (undecided[u]) if (u != b && undecided[u][q]) blocks_of.push_back(u);
      foreach (blocks_of[i]) begin
        int u = blocks_of[i];
        if (!undecided.exists(u) || !undecided[u][q]) continue;
        for (int s = 1; s <= block_of[u].count && s < 32; s++)
        if (block_of[u].slot_id[s] == id && block_of[u].slot_cell[s] == 0) begin
          strike(u, q, $sformatf("the copy of packet %0d on queue %0d is in block %0d", id, q, b));
          break;
        end
      end
    endfunction

    function int first_candidate(int b);
      for (int k = 0; k < 1024; k++) if (undecided[b][k]) return k;
      return -1;
    endfunction

    // at a quiescent point every block still undecided is guessed
    // cells of packets split across blocks whose rest is not yet written, which
    // stay on chip while their queue spills (Spill); multicast copies may share them

    function void settle_undecided();
      int blocks_of[$];
      foreach (undecided[b]) blocks_of.push_back(b);
      foreach (blocks_of[i])
      decide(blocks_of[i], first_candidate(blocks_of[i]), 1'b0, "no evidence by the quiescent point");
    endfunction

    function void decode(int b);
      logic [511:0] header = block_of[b].data[0];
      int count = header[4:0];
      int id = -1;
      int cell_number = 0;
      int q = -1;
      int block_queue = -1;
      bit continued = 0;
      int first_start = -1;
      int last_start = -1;
      longint newest = -1;
      sht_packet p;
      block_of[b].decoded = 1;
      block_of[b].count = count;
      block_of[b].ahead_valid = header[5];
      block_of[b].ahead = header[25:6];
      block_of[b].qid = -1;
      blocks_written++;
      blocks_in_use++;
      if (blocks_in_use > max_blocks_in_use) max_blocks_in_use = blocks_in_use;
      tb_check(count >= 1 && count <= 31, $sformatf("block %0d: COUNT %0d", b, count));
      tb_check(header[31:26] == 0 && header[511:497] == 0, $sformatf(
               "block %0d: reserved header bits set", b));
      if (header[5])
        tb_check(
            header[25:6] < data_blocks, $sformatf(
            "block %0d: AHEAD_BLOCK %0d outside the %0d data blocks", b, header[25:6], data_blocks
            ));
      if (count >= 1 && count <= 31) block_queue = block_owner(b, count);
      block_of[b].guessed = last_guess;
      if (header[5]) chain_namer[int'(header[25:6])] = b;
      if (block_queue == -2) block_queue = first_candidate(b);

      for (int s = 1; s < 32; s++) begin
        logic [14:0] entry = header[15*s+17+:15];
        block_of[b].slot_id[s] = -1;
        if (s > count) begin
          tb_check(entry == 0 && block_of[b].data[s] == '0, $sformatf(
                   "block %0d: slot %0d past COUNT %0d not zero", b, s, count));
          continue;
        end

        // continuation of a packet staged in an earlier block, or a new packet
        if (id < 0 && s == 1 && !starts_packet(block_of[b].data[s])) begin
          for (int k = 0; k < 1024; k++) begin
            if (partial_id[k] < 0) continue;
            if (block_queue >= 0 && k != block_queue) continue;
            if (cell_matches(
                    ledger.sent[partial_id[k]], partial_cell[k], block_of[b].data[s]
                )) begin
              id = partial_id[k];
              cell_number = partial_cell[k];
              q = k;
              partial_id[k] = -1;
              continued = 1;
            end
          end
        end
        if (id < 0) begin
          logic [511:0] d = block_of[b].data[s];
          int unsigned candidate = d[63:32];
          if (d[31:16] == 16'hC0DE && ledger.sent.exists(
                  candidate
              ) && cell_matches(
                  ledger.sent[candidate], 0, d
              )) begin
            int copy_queue;
            id = int'(candidate);
            cell_number = 0;
            p = ledger.sent[candidate];
            copy_queue = p.mcast ? (block_queue >= 0 ? block_queue : firmware.spilled_member(
                p.group, q)) : p.qid;
            if (copy_queue < 0) begin
              tb_error($sformatf(
                       "block %0d: packet %0d of group %0d has no member queue", b, id, p.group));
              return;
            end
            if (q >= 0 && q != copy_queue)
              tb_error($sformatf("block %0d holds packets of queues %0d and %0d", b, q, copy_queue
                       ));
            q = copy_queue;
            if (partial_id[q] >= 0 && !partial_abandoned[q])
              tb_error($sformatf(
                       "block %0d: packet %0d of queue %0d starts while packet %0d is unfinished",
                       b,
                       id,
                       q,
                       partial_id[q]
                       ));
            partial_id[q] = -1;
          end else begin
            tb_error($sformatf("block %0d slot %0d holds a cell of no packet in flight", b, s));
            return;
          end
        end else if (!cell_matches(ledger.sent[id], cell_number, block_of[b].data[s])) begin
          tb_error($sformatf(
                   "block %0d slot %0d: cell %0d of packet %0d corrupted", b, s, cell_number, id));
        end

        // slot entry against the packet
        p = ledger.sent[id];
        begin
          int cells = packet_cells(p);
          bit eop = cell_number == cells - 1;
          int last_bytes = eop ? p.length % 64 : 0;
          bit err = p.beats != p.declared_beats();
          tb_check(
              entry[0] == eop && entry[6:1] == last_bytes && entry[8] == err &&
                       entry[14:9] == p.port * 8 + p.prio,
              $sformatf(
              "block %0d slot %0d: entry 0x%04h for cell %0d of %0d of %s",
              b,
              s,
              entry,
              cell_number,
              cells,
              p.describe()
              ));
          block_of[b].slot_id[s] = id;
          block_of[b].slot_cell[s] = cell_number;
          block_of[b].slot_class[s] = p.port * 8 + p.prio;
          class_cells[p.port*8+p.prio]++;
          class_written_at[p.port*8+p.prio] = block_of[b].slot_cycle[s];
          cells_spilled++;
          if (p.last_cycle > newest) newest = p.last_cycle;
          if (cell_number == 0) begin
            if (first_start < 0) first_start = id;
            last_start = id;
            check_lossy(p, block_of[b].slot_cycle[s]);
            if (p.last_cycle > staged_last) staged_last = p.last_cycle;
            packets_spilled++;
            if (p.mcast) mcast_packets_spilled++;
            if (!undecided.exists(b)) spill_on(b, s, q);
          end
          if (eop) id = -1;
          else cell_number++;
        end
      end
      if (undecided.exists(b)) begin
        tb_check(id < 0, $sformatf("block %0d: undecided block ends inside packet %0d", b, id));
        return;
      end
      block_of[b].qid = q;
      if (q >= 0) read_on(b, q);
      if (q >= 0 && header[5]) chain_queue[int'(header[25:6])] = q;
      if (trace)
        $display("dram cycle %0d: block %0d of queue %0d, %0d cells, ahead %0d valid %0b", cycle, b, q,
                 count, header[25:6], header[5]);

      // a block whose first burst was presented by the failing response belongs
      // to the abandoned segment even when its writes finish after it
      if (q >= 0) begin
        int previous = last_started[q];
        bit unfinished = last_unfinished[q];
        partial_id[q] = id;
        partial_cell[q] = cell_number;
        partial_abandoned[q] = 0;
        last_started[q] = last_start >= 0 ? last_start : previous;
        last_unfinished[q] = id >= 0;
        block_of[b].newest = newest;
        if (block_of[b].started <= abandoned_at[q]) begin
          partial_abandoned[q] = 1;
          block_of[b].abandoned = 1;
          count_lost(b, abandoned_at[q]);
        end else if (late_open[q] && !block_of[b].failed)
          judge_late(b, q, continued, first_start, previous, unfinished);
      end
      if (block_of[b].failed) abandon(b, "write response error", block_of[b].failed_at);
    endfunction

    // a lossless packet, or one of a class lossless since before its pop, never reaches DRAM
    function void check_lossy(sht_packet p, longint written);
      int k = p.port * 8 + p.prio;
      if (firmware == null) return;
      tb_check(!firmware.lossless_throughout(
               k, p.first_cycle, p.first_cycle + 8 + (MAX_COPIES - 1) + ADM_LAT + 4), $sformatf(
               "lossless packet written to DRAM: %s", p.describe()));
      tb_check(!firmware.lossless_throughout(k, p.last_cycle + 1, written), $sformatf(
               "packet of class %0d written to DRAM at %0d, the class was lossless from before its pop: %s",
               k,
               written,
               p.describe()
               ));
    endfunction

    // Refill burst complete: its cells land, or a failed header asks for a
    // retry. The data beats of burst 0 are those of its first read, so a read
    // once more gives its header only and its other failed beats set no err.
    function void land(burst_t r);
      int b = r.block;
      int first = r.part == 0 ? 1 : 8 * r.part;
      if (!block_of.exists(b)) return;
      if (r.part == 0 && r.beat_failed[0]) begin
        header_errors++;
        block_of[b].header_failures++;
        if (!r.reread) block_of[b].beats_failed[0] = r.beat_failed & 8'hFE;
        return;
      end
      for (int s = first; s < 8 * r.part + 8; s++)
      if (s <= block_of[b].count && block_of[b].slot_id[s] >= 0)
        class_cells[block_of[b].slot_class[s]]--;
      block_of[b].landed_parts[r.part] = 1'b1;
      block_of[b].landed_at[r.part] = cycle;
      if (!r.reread) block_of[b].beats_failed[r.part] = r.beat_failed;
      if (!undecided.exists(b)) land_cells(b, r.part, block_of[b].qid);
      block_of[b].parts_read++;
      if (block_of[b].parts_read == 4) begin
        blocks_read++;
        blocks_in_use--;
        if (block_of[b].qid >= 0) begin
          queue_blocks_read[block_of[b].qid]++;
          queue_cells_read[block_of[b].qid] += block_of[b].count;
        end
      end
    endfunction

    function void accept_aw();
      burst_t w;
      longint addr = vif.awaddr;
      int id = vif.awid;
      requests++;
      last_activity = cycle;
      if (expect_idle) tb_error("DRAM write request while spill is disabled");
      tb_check(vif.awlen == 7 && vif.awsize == 6 && vif.awburst == 2'b01, $sformatf(
               "AW len %0d size %0d burst %0d", vif.awlen, vif.awsize, vif.awburst));
      tb_check(addr % 512 == 0 && addr % 4096 + 512 <= 4096, $sformatf(
               "AW address 0x%010h not 512-byte aligned", addr));
      w.id = 7'(id);
      w.addr = addr;
      w.beats = int'(vif.awlen) + 1;
      w.done = 0;
      w.issued = cycle;
      w.ready_at = 0;
      w.block = -1;
      w.part = -1;
      w.error_beat = -1;
      w.resp = listed(error_write_bursts, write_bursts) | by_address(error_write_addr, addr);
      if (fail_next_writes > 0 && id < 32) begin
        fail_next_writes--;
        w.resp = 2'b10;
      end
      write_bursts++;
      if (id < 32) begin
        spill_aw_first.push_back(aw_presented);
        if ($test$plusargs("AW_TRACE"))
          $display("aw trace %0d: presented %0d id %0d block %0d part %0d", cycle, aw_presented, id,
                   block_index(addr), int'((addr - base) % 2048 / 512));
        tb_check(!write_busy[id], $sformatf("write ID %0d reused while outstanding", id));
        write_busy[id] = 1;
        spill_writes_out++;
        if (spill_writes_out > max_spill_writes_out) max_spill_writes_out = spill_writes_out;
        tb_check(spill_writes_out <= 32, $sformatf(
                 "%0d spill write bursts outstanding", spill_writes_out));
        w.block = block_index(addr);
        w.part  = int'((addr - base) % 2048 / 512);
        if (w.block < 0)
          tb_error($sformatf("spill write to 0x%010h outside the data blocks", addr));
        else if (w.part == 0) begin
          block_t fresh;
          if (undecided.exists(w.block))
            decide(w.block, first_candidate(w.block), 1'b0, "written again while undecided");
          if (discarded.exists(w.block))
            tb_error($sformatf(
                     "block %0d handed out after a failed ring burst discarded its index", w.block
                     ));
          if (block_of.exists(
                  w.block
              ) && block_of[w.block].decoded && block_of[w.block].parts_read < 4 &&
                  !block_of[w.block].abandoned)
            tb_error($sformatf("block %0d written again before refill read it", w.block));
          if (block_of.exists(
                  w.block
              ) && block_of[w.block].decoded && block_of[w.block].parts_read < 4)
            blocks_in_use--;
          fresh.qid = -1;
          fresh.place = -1;
          fresh.accepted = cycle;
          fresh.first_read = -1;
          fresh.next_write = 1;
          fresh.started = aw_presented;
          fresh.pop_floor = staged_last;
          block_of[w.block] = fresh;
        end else if (!block_of.exists(w.block) || block_of[w.block].next_write != w.part) begin
          tb_error($sformatf("block %0d: burst at offset %0d out of order", w.block, 512 * w.part));
          w.block = -1;
        end else block_of[w.block].next_write++;
      end else if (id == 64) begin
        ring_writes++;
        ring_writes_out++;
        ring_write_indices.delete();
        if (fail_ring_writes > 0) begin
          fail_ring_writes--;
          w.resp = 2'b10;
        end
        tb_check(ring_writes_out <= 1, "two free-list ring writes outstanding");
        tb_check(in_ring(addr), $sformatf("ring write to 0x%010h outside the ring", addr));
      end else begin
        tb_error($sformatf("write ID %0d outside the ID plan", id));
      end
      aw_queue.push_back(w);
    endfunction

    function void accept_w();
      burst_t w;
      w_beats++;
      last_activity = cycle;
      budget -= 64.0;
      if (aw_queue.size() == 0) begin
        tb_error("W beat presented before its AW");
        return;
      end
      w = aw_queue[0];
      tb_check(vif.wstrb == '1, "WSTRB not all ones");
      if (w.resp == 2'b00 || !keep_on_write_error) memory[(w.addr>>6)+w_beat] = vif.wdata;
      if (w.id == 64)
        for (int i = 0; i < 16; i++) ring_write_indices.push_back(int'(vif.wdata[32*i+:32]));
      if (w.id == 64)
        for (int i = 0; i < 16; i++)
        tb_check(vif.wdata[32*i+:32] < data_blocks, $sformatf(
                 "ring write carries block index %0d of %0d data blocks",
                 vif.wdata[32*i+:32],
                 data_blocks
                 ));
      if (w.block >= 0 && block_of.exists(w.block)) begin
        int s = 8 * w.part + w_beat;
        block_of[w.block].data[s] = vif.wdata;
        block_of[w.block].slot_cycle[s] = cycle;
      end
      w_beat++;
      if (vif.wlast !== (w_beat == w.beats)) tb_error("DRAM write burst with WLAST misplaced");
      if (w_beat == w.beats) begin
        w.ready_at = cycle + random_write_latency();
        b_queue.push_back(w);
        void'(aw_queue.pop_front());
        w_beat = 0;
        if (w.block >= 0 && block_of.exists(w.block)) begin
          block_of[w.block].parts_written++;
          if (w.part == 3) decode(w.block);
        end
      end
    endfunction

    function void accept_b();
      burst_t w = b_queue[b_current];
      b_queue.delete(b_current);
      b_current = -1;
      last_activity = cycle;
      if (w.resp != 2'b00) write_errors++;
      if (w.id < 32) begin
        write_busy[w.id] = 0;
        spill_writes_out--;
        if (w.resp != 2'b00) begin
          spill_write_failed.push_back(cycle);
          read_gap_after.push_back(-1);
        end
        if (w.resp != 2'b00 && fail_queue >= 0) note_window(w);
        if (w.block >= 0 && block_of.exists(w.block)) begin
          block_of[w.block].parts_answered++;
          if (w.resp != 2'b00 && !block_of[w.block].failed) begin
            block_of[w.block].failed = 1;
            block_of[w.block].failed_at = cycle;
            if (block_of[w.block].decoded) abandon(w.block, "write response error", cycle);
          end
        end
      end else begin
        ring_writes_out--;
        if (w.resp != 2'b00) begin
          ring_write_errors++;
          ring_lost += 128;
          foreach (ring_write_indices[i]) discarded[ring_write_indices[i]] = 1;
        end
      end
    endfunction

    function void accept_ar();
      burst_t r;
      longint addr = vif.araddr;
      int id = vif.arid;
      requests++;
      last_activity = cycle;
      if (expect_idle) tb_error("DRAM read request while spill is disabled");
      tb_check(vif.arlen == 7 && vif.arsize == 6 && vif.arburst == 2'b01, $sformatf(
               "AR len %0d size %0d burst %0d", vif.arlen, vif.arsize, vif.arburst));
      tb_check(addr % 512 == 0, $sformatf("AR address 0x%010h not 512-byte aligned", addr));
      r.id = 7'(id);
      r.addr = addr;
      r.beats = int'(vif.arlen) + 1;
      r.done = 0;
      r.issued = cycle;
      r.ready_at = cycle + random_latency();
      r.block = -1;
      r.part = -1;
      r.beat_failed = '0;
      r.error_beat = -1;
      r.error_beats = '0;
      r.reread = 0;
      r.resp = listed(error_read_bursts, read_bursts) | by_address(error_read_addr, addr);
      read_bursts++;
      if (id < 64) begin
        // a failed header may be read again under its tag before the rest of its burst is back
        if (read_busy[id] > 0)
          foreach (r_queue[i])
          if (r_queue[i].id == id && !(r_queue[i].addr == addr && r_queue[i].part == 0 &&
                                       r_queue[i].beat_failed[0]))
            tb_error($sformatf(
                     "read tag %0d reused with its burst at 0x%010h outstanding, %0d beats back",
                     id,
                     r_queue[i].addr,
                     r_queue[i].done
                     ));
        check_count++;
        read_busy[id]++;
        refill_reads_out++;
        if (refill_reads_out > max_refill_reads_out) max_refill_reads_out = refill_reads_out;
        tb_check(refill_reads_out <= 64, $sformatf(
                 "%0d refill read bursts outstanding", refill_reads_out));
        r.block = block_index(addr);
        r.part  = int'((addr - base) % 2048 / 512);
        if (r.block < 0)
          tb_error($sformatf("refill read of 0x%010h outside the data blocks", addr));
        else if (!block_of.exists(r.block) || !block_of[r.block].decoded) begin
          tb_error($sformatf("refill read of block %0d, which was never written", r.block));
          r.block = -1;
        end else begin
          block_t k = block_of[r.block];
          if (k.failed)
            tb_error($sformatf("refill read of block %0d, whose write failed", r.block));
          else if (k.parts_answered < 4)
            tb_error($sformatf(
                     "refill read of block %0d with %0d of its write responses back",
                     r.block,
                     k.parts_answered
                     ));
          foreach (spill_write_failed[i])
          if (ar_presented > spill_write_failed[i] && read_gap_after[i] < 0)
            read_gap_after[i] = int'(ar_presented - spill_write_failed[i]);
          foreach (spill_write_failed[i])
          if (ar_presented > spill_write_failed[i] &&
              ar_presented <= spill_write_failed[i] + REFILL_HOLD_CYCLES)
            tb_error($sformatf(
                     "refill read of block %0d presented at cycle %0d, %0d cycles after a failing spill write response",
                     r.block,
                     ar_presented,
                     ar_presented - spill_write_failed[i]
                     ));
          while (recent_reads.size() > 0 && recent_reads[0].presented < cycle - RECENT_READ_CYCLES)
            void'(recent_reads.pop_front());
          recent_reads.push_back('{r.block, k.qid, k.started, ar_presented});
          if (k.qid >= 0) refill_reads_of[k.qid]++;
          if (k.abandoned && k.qid >= 0 && ar_presented > abandoned_at[k.qid])
            tb_error($sformatf(
                     "refill read of block %0d presented at cycle %0d, after its segment was abandoned at cycle %0d",
                     r.block,
                     ar_presented,
                     abandoned_at[k.qid]
                     ));

          // a failed header is read once more under its tag, and the bursts
          // after it already issued are not read again
          r.reread = r.part == 0 && k.header_failed && !k.header_reread;
          if (k.parts_read == 4)
            tb_error($sformatf("refill read of block %0d after it was read out", r.block));
          else if (r.reread) begin
            block_of[r.block].header_reread = 1;
            tb_check(id == k.header_tag, $sformatf(
                     "block %0d: header read again under tag %0d, first read under tag %0d",
                     r.block,
                     id,
                     k.header_tag
                     ));
          end else if (r.part != k.next_issue)
            tb_error($sformatf(
                     "refill read of block %0d burst %0d, expected burst %0d",
                     r.block,
                     r.part,
                     k.next_issue
                     ));
          if (!r.reread && r.part == 0 && undecided.size() > 0) read_order(r.block);
          if (!r.reread) block_of[r.block].next_issue = r.part + 1;
          if (!r.reread && r.part == 0 && k.first_read < 0) begin
            block_of[r.block].first_read = ar_presented;
            if (k.late == LATE_UNDECIDED) begin
              block_of[r.block].read_undecided = 1;
              late_note(r.block, k.qid, "read while undecided");
            end
          end
          if (r.part == 0 && !r.reread) block_of[r.block].header_tag = id;
          if (r.reread && hold_reread) begin
            hold_reread = 0;
            held_reread_id = id;
            held_reread_at = cycle;
            held_reread_done = -1;
            r.ready_at = 64'h7FFF_FFFF_FFFF_FFFF;
          end
          if (fail_header > 0 && r.part == 0 && (fail_header_block < 0 ||
                                                 fail_header_block == r.block) &&
              (fail_header_queue < 0 || (k.qid == fail_header_queue &&
                                          (fail_header_block >= 0 || !r.reread)))) begin
            fail_header--;
            fail_header_block = r.block;
            r.error_beat = 0;
            if (fail_header_data > 0) begin
              fail_header_data--;
              r.error_beats[1] = 1'b1;
            end
          end else if (fail_reread_data > 0 && r.reread) begin
            fail_reread_data--;
            r.error_beats[2] = 1'b1;
          end else if (fail_data_beats > 0 && r.part > 0) begin
            fail_data_beats--;
            r.error_beat = $urandom_range(7);
          end
          if (fail_next_reads > 0) begin
            fail_next_reads--;
            r.resp = 2'b10;
          end
        end
      end else if (id == 64) begin
        ring_reads++;
        ring_reads_out++;
        if (fail_ring_reads > 0) begin
          fail_ring_reads--;
          r.resp = 2'b10;
        end
        tb_check(ring_reads_out <= 1, "two free-list ring reads outstanding");
        tb_check(in_ring(addr), $sformatf("ring read of 0x%010h outside the ring", addr));
      end else begin
        tb_error($sformatf("read ID %0d outside the ID plan", id));
      end
      r_queue.push_back(r);
    endfunction

    function void accept_r();
      burst_t r = r_queue[r_current];
      r_beats++;
      last_activity = cycle;
      budget -= 64.0;
      if (r_previous >= 0 && r_previous != r_current) interleaved_beats++;
      if (vif.rresp != 2'b00) r_queue[r_current].beat_failed[r.done] = 1'b1;
      if (vif.rresp != 2'b00 && r.id == 64)
        for (int i = 0; i < 16; i++) discarded[int'(vif.rdata[32*i+:32])] = 1;
      if (vif.rresp != 2'b00 && r.done == 0 && r.part == 0 && r.block >= 0 && block_of.exists(
              r.block
          )) begin
        block_of[r.block].header_failed = 1;
        if (r.reread) abandon(r.block, "header read failed twice", cycle);
      end
      r_queue[r_current].done++;
      r_locked   = r_current;
      r_previous = r_current;
      if (r_queue[r_current].done == r.beats) begin
        r = r_queue[r_current];
        foreach (r_queue[i])
        if (i != r_current && r_queue[i].issued < r.issued && r_queue[i].id != r.id)
          out_of_order_reads++;
        if (r.beat_failed != 0) read_error_bursts++;
        if (r.beat_failed != 0 && r.id < 64 && r.block >= 0 && block_of.exists(r.block) &&
            block_of[r.block].abandoned)
          read_error_bursts_abandoned++;
        r_queue.delete(r_current);
        r_locked   = -1;
        r_previous = -1;
        if (r.id < 64) begin
          if (r.reread && r.id == held_reread_id && held_reread_at >= 0 && held_reread_done < 0)
            held_reread_done = cycle;
          read_busy[r.id]--;
          refill_reads_out--;
          if (r.block >= 0) land(r);
        end else begin
          ring_reads_out--;
          if (r.beat_failed != 0) begin
            ring_read_errors++;
            ring_lost += 128;
          end
        end
      end
      r_current = -1;
    endfunction

    task automatic run();
      burst_t b;
      bit was_out_of_reset;
      forever begin
        @(negedge vif.clk);
        budget += bytes_per_cycle;
        if (budget > 4 * 64.0) begin
          budget_unused += budget - 4 * 64.0;
          budget = 4 * 64.0;
        end
        vif.awready = ($urandom_range(99) < ready_percent);
        vif.arready = ($urandom_range(99) < ready_percent);
        vif.wready  = budget >= 64.0;

        if (hold_read_for_error()) vif.arready = 1'b0;
        if (ar_held && ar_release_at >= 0 && cycle >= ar_release_at) ar_held = 0;
        if (ar_held) vif.arready = 1'b0;
        if (hold_write_for_error()) vif.awready = 1'b0;
        if (hold_first_bursts && vif.awvalid === 1'b1 && vif.awid < 32 &&
            (vif.awaddr - base) % 2048 == 0) begin
          aw_held = 1;
          aw_release_at = -1;
        end
        if (aw_held && aw_release_at >= 0 && cycle >= aw_release_at) begin
          aw_held = 0;
          fast_until = cycle + fast_after;
        end
        if ((script_run && (fail_at < 0 || cycle >= fail_at - okay_before)) || cycle <= fast_until)
        begin
          vif.awready = 1'b1;
          vif.wready  = 1'b1;
        end
        if (aw_held) vif.awready = 1'b0;

        // a response stays offered until it is taken
        if (b_current < 0 && script_run) b_current = script_pick();
        else if (b_current < 0 && !hold_responses) begin
          b_current = pick(b_queue);
          if (b_current >= 0) aim_write_error();
        end
        vif.bvalid = b_current >= 0;
        if (b_current >= 0) begin
          vif.bid   = b_queue[b_current].id;
          vif.bresp = b_queue[b_current].resp;
        end
        if (r_current < 0 && budget >= 64.0)
          r_current = (!interleave && r_locked >= 0) ? r_locked : pick(r_queue);
        vif.rvalid = r_current >= 0;
        vif.rlast  = 1'b0;
        if (r_current >= 0) begin
          b = r_queue[r_current];
          vif.rid = b.id;
          vif.rresp = (b.error_beat == b.done || b.error_beats[b.done]) ? 2'b10 : b.resp;
          vif.rlast = (b.done == b.beats - 1);
          vif.rdata = memory.exists((b.addr >> 6) + b.done) ? memory[(b.addr>>6)+b.done] : '0;
        end

        @(posedge vif.clk);
        if (ctl != null && ctl.rst_n !== 1'b1) begin
          // the controller is reset with the block, so nothing survives a reset
          if (reset_seen == 0 || was_out_of_reset) clear_tracking();
          reset_seen = 1;
          was_out_of_reset = 0;
          init_done = 0;
          vif.bvalid = 1'b0;
          vif.rvalid = 1'b0;
          continue;
        end
        if (init_done && vif.bready !== 1'b1) tb_error("BREADY low after INIT_DONE");
        was_out_of_reset = 1;
        if (expect_idle && (vif.awvalid === 1'b1 || vif.wvalid === 1'b1 || vif.arvalid === 1'b1))
          tb_error("AXI valid high while no queue can spill");
        // responses first, so an ID freed by the last beat may be issued again in its cycle
        if (vif.bvalid && vif.bready === 1'b1) accept_b();
        if (vif.awvalid !== 1'b1) aw_presented = -1;
        else if (aw_presented < 0) aw_presented = cycle;
        if (vif.awvalid === 1'b1 && vif.awready) begin
          accept_aw();
          aw_presented = -1;
        end
        if (vif.wvalid === 1'b1 && aw_queue.size() == 0) tb_error("W beat presented before its AW");
        else if (vif.wvalid === 1'b1 && vif.wready) accept_w();
        if (vif.rvalid && vif.rready === 1'b1) accept_r();
        if (vif.arvalid !== 1'b1) ar_presented = -1;
        else if (ar_presented < 0) ar_presented = cycle;
        if (vif.arvalid === 1'b1 && vif.arready) begin
          accept_ar();
          ar_presented = -1;
        end
      end
    endtask
  endclass

  // counter comparison at quiescent points
  class sht_counter_checker;
    sht_apb_driver apb;
    sht_firmware firmware;
    virtual sht_eg_if eg;
    longint len_err_read;
    longint lossless_drop_read;
    longint mcast_read;
    longint qid_err_read;
    int compared;
    int skipped;
    int points;
    bit migration;

    function new(sht_apb_driver driver, sht_firmware registers, virtual sht_eg_if bus);
      apb = driver;
      firmware = registers;
      eg = bus;
    endfunction

    function void reset();
      len_err_read = 0;
      lossless_drop_read = 0;
      mcast_read = 0;
      qid_err_read = 0;
    endfunction

    task automatic compare(string name, int expected, bit [31:0] seen);
      if (expected == UNKNOWN) begin
        skipped++;
        return;
      end
      compared++;
      tb_check(seen == 32'(expected), $sformatf("%s is %0d, model expects %0d", name, seen, expected
               ));
    endtask

    task automatic compare_wide(string name, longint expected, bit [63:0] seen);
      compared++;
      tb_check(seen == 64'(expected), $sformatf("%s is %0d, model expects %0d", name, seen, expected
               ));
    endtask

    // the range covers the releases whose timing the ports do not show
    task automatic compare_wmark(string name, int kind, int index, longint when, bit [31:0] seen);
      int low = sht_model_wmark_bound(kind, index, when, 0);
      int high = sht_model_wmark_bound(kind, index, when, 1);
      compared++;
      tb_check(seen >= 32'(low) && seen <= 32'(high), $sformatf(
               "%s is %0d, model expects %0d to %0d", name, seen, low, high));
      sht_model_wmark_read(kind, index, when);
    endtask

    // statistics of every queue with a decision, and the pool watermarks
    task automatic check_statistics(string where);
      bit [31:0] low;
      bit [31:0] high;
      longint sent;
      int queues = 0;
      int before_compared = compared;
      for (int q = 0; q < 1024; q++) begin
        if (sht_model_counter(CNT_REQUESTS, q) <= 0) continue;
        queues++;
        apb.read(REG_STATS + 20'(32 * q), low);
        apb.read(REG_STATS + 20'(32 * q + 4), high);
        sent = sht_model_counter(CNT_STATS_PKTS, q);
        compare_wide($sformatf("STATS_PKTS[%0d]", q), sent, {high, low});
        apb.read(REG_STATS + 20'(32 * q + 8), low);
        apb.read(REG_STATS + 20'(32 * q + 12), high);
        sent = sht_model_bytes(BYTES_QUEUE, q, 0, cycle + 1);
        compare_wide($sformatf("STATS_BYTES[%0d]", q), sent, {high, low});
        apb.read(REG_STATS + 20'(32 * q + 16), low);
        compare($sformatf("STATS_DROPS[%0d]", q), sht_model_counter(CNT_STATS_DROPS, q), low);
        apb.read(REG_STATS + 20'(32 * q + 20), low);
        compare($sformatf("STATS_MARKS[%0d]", q), sht_model_counter(CNT_STATS_MARKS, q), low);
        apb.read(REG_STATS + 20'(32 * q + 24), low);
        compare_wmark($sformatf("STATS_WMARK[%0d]", q), WMARK_QUEUE, q, cycle - 1, low);
      end
      for (int p = 0; p < 4; p++) begin
        apb.read(REG_POOL_WMARK + 20'(4 * p), low);
        compare_wmark($sformatf("POOL_WMARK[%0d]", p), WMARK_POOL, p, apb.last_taken, low);
      end
      $display("statistics cycle %0d: %s: %0d queues, %0d compared", cycle, where, queues,
               compared - before_compared);
    endtask

    task automatic check(string where, int queues[$]);
      bit [31:0] value;
      longint free_expected = 65536;
      int before_compared = compared;
      int before_skipped = skipped;
      int onchip[$];
      int min_used[$];
      int in_dram[$];
      int refill;
      int pool[4];
      int shared[48];
      int hdrm[48];
      int sum[48];
      int xoff[48];
      int desc;
      int len_err;
      int mcast;
      int qid_err;
      int lossless_drop;
      if (dram_decoder != null) dram_decoder.settle_undecided();
      sht_model_quiescent(cycle);
      points++;
      if (sht_model_stat(STAT_PENDING) != 0) begin
        $display("note cycle %0d: %s: %0d decisions wait for an outcome, counters not compared",
                 cycle, where, sht_model_stat(STAT_PENDING));
        skipped++;
        return;
      end

      // expected values, taken before any read
      free_expected = sht_model_counter(CNT_FREE_CELLS, 0);
      foreach (queues[i]) begin
        onchip.push_back(sht_model_counter(CNT_ONCHIP, queues[i]));
        min_used.push_back(sht_model_counter(CNT_MIN, queues[i]));
        in_dram.push_back(sht_model_counter(CNT_DRAM, queues[i]));
      end
      refill = sht_model_counter(CNT_REFILL, 0);
      for (int p = 0; p < 4; p++) pool[p] = sht_model_counter(CNT_POOL, p);
      for (int k = 0; k < 48; k++) begin
        shared[k] = sht_model_counter(CNT_ICLASS_SHARED, k);
        hdrm[k] = sht_model_counter(CNT_ICLASS_HDRM, k);
        sum[k] = sht_model_counter(CNT_ICLASS_SUM, k);
        xoff[k] = sht_model_counter(CNT_XOFF, k);
      end
      desc = sht_model_counter(CNT_DESC, 0);
      len_err = sht_model_counter(CNT_LEN_ERR, 0);
      mcast = sht_model_counter(CNT_MCAST_DISCARD, 0);
      qid_err = sht_model_counter(CNT_QID_ERR, 0);
      lossless_drop = sht_model_counter(CNT_LOSSLESS_DROP, 0);

      foreach (queues[i]) begin
        int q = queues[i];
        apb.read(REG_QSTAT + 20'(16 * q), value);
        compare($sformatf("QSTAT_ONCHIP[%0d]", q), onchip[i], value);
        apb.read(REG_QSTAT + 20'(16 * q + 4), value);
        compare($sformatf("QSTAT_MIN[%0d]", q), min_used[i], value);
        if (migration) begin
          apb.read(REG_QSTAT + 20'(16 * q + 8), value);
          compare($sformatf("QSTAT_DRAM[%0d]", q), in_dram[i], value);
        end
      end
      if (migration) begin
        apb.read(REG_REFILL_POOL_USED, value);
        compare("REFILL_POOL_USED", refill, value);
      end
      for (int p = 0; p < 4; p++) begin
        apb.read(REG_POOL_USED + 20'(4 * p), value);
        compare($sformatf("POOL_USED[%0d]", p), pool[p], value);
      end
      for (int k = 0; k < 48; k++) begin
        apb.read(REG_ICLASS + 20'(16 * k + 12), value);
        if (shared[k] == UNKNOWN)
          compare($sformatf("ICLASS[%0d] shared+headroom", k), sum[k],
                  32'(value[15:0]) + 32'(value[31:16]));
        else begin
          compare($sformatf("ICLASS[%0d] shared", k), shared[k], 32'(value[15:0]));
          compare($sformatf("ICLASS[%0d] headroom", k), hdrm[k], 32'(value[31:16]));
          compare($sformatf("XOFF[%0d]", k), xoff[k], 32'(eg.pfc_xoff[k]));
        end
      end
      apb.read(REG_DESC_USED, value);
      compare("DESC_USED", desc, value);
      // every cell in use is counted on chip by some copy, the rest of a
      // packet split across spill blocks included, and a shared cell once
      apb.read(REG_FREE_CELLS, value);
      compare("FREE_CELLS", int'(free_expected), value);
      apb.read(REG_LEN_ERR_CNT, value);
      compare("LEN_ERR_CNT", len_err - int'(len_err_read), value);
      len_err_read += value;
      apb.read(REG_MCAST_DISCARD_CNT, value);
      compare("MCAST_DISCARD_CNT", mcast - int'(mcast_read), value);
      mcast_read += value;
      apb.read(REG_QID_ERR, value);
      compare("QID_ERR_CNT", qid_err - int'(qid_err_read), value);
      qid_err_read += value;
      apb.read(REG_LOSSLESS_DROP_CNT, value);
      if (lossless_drop != UNKNOWN)
        compare("LOSSLESS_DROP_CNT", lossless_drop - int'(lossless_drop_read), value);
      lossless_drop_read += value;
      if (sht_model_at_drain() != 0) check_statistics(where);
      sht_model_quiescent(cycle);
      if (sht_model_stat(STAT_PENDING) != 0 || sht_model_counter(CNT_DESC, 0) != desc)
        tb_error($sformatf("%s: traffic moved while the counters were read", where));
      $display("counters cycle %0d: %s: %0d compared, %0d not settled", cycle, where,
               compared - before_compared, skipped - before_skipped);
    endtask
  endclass

endpackage
