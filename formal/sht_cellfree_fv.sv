module sht_cellfree_fv
  import sht_pkg::bank_t, sht_pkg::row_t, sht_pkg::cell_id_t;
  import sht_pkg::refcnt_t, sht_pkg::cell_cnt_t;
  import sht_cellbuf_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned BANK_ROWS = 4,
    localparam int unsigned RW = $clog2(BANK_ROWS),
    localparam int unsigned BW = $clog2(NUM_BANKS),
    localparam int unsigned CW = BW + RW,
    localparam int unsigned NUM_CELLS = NUM_BANKS * BANK_ROWS
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [63:0] i_stim
);

  // stimulus fields
  logic [NUM_BANKS-1:0] pop_req;
  logic [NUM_BANKS-1:0] two_req;
  logic [NUM_BANKS-1:0] set_req;
  logic [RW-1:0] set_pick[NUM_BANKS];
  refcnt_t set_count[NUM_BANKS];
  logic [NUM_RD_PORTS-1:0] rd_req;
  logic [CW-1:0] rd_pick[NUM_RD_PORTS];
  logic rel_req;
  logic [CW-1:0] rel_pick;

  always_comb begin
    int unsigned at;
    at = 0;
    pop_req = i_stim[at+:NUM_BANKS];
    at += NUM_BANKS;
    two_req = i_stim[at+:NUM_BANKS];
    at += NUM_BANKS;
    set_req = i_stim[at+:NUM_BANKS];
    at += NUM_BANKS;
    for (int b = 0; b < NUM_BANKS; b++) begin
      set_pick[b] = i_stim[at+:RW];
      at += RW;
      set_count[b] = i_stim[at+:3];
      at += 3;
    end
    rd_req = i_stim[at+:NUM_RD_PORTS];
    at += NUM_RD_PORTS;
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      rd_pick[p] = i_stim[at+:CW];
      at += CW;
    end
    rel_req  = i_stim[at] && i_stim[63] && i_stim[62];
    rel_pick = i_stim[at+1+:CW];
  end

  // unit under proof
  logic [NUM_BANKS-1:0] pop;
  logic [NUM_BANKS-1:0] pop_two;
  logic [1:0] alloc_cells;
  logic [NUM_BANKS-1:0] has_rows;
  logic [NUM_BANKS-1:0] head_valid;
  logic [NUM_BANKS-1:0] second_valid;
  row_t head_row[NUM_BANKS];
  row_t second_row[NUM_BANKS];
  logic [NUM_BANKS-1:0] set;
  row_t set_row[NUM_BANKS];
  cell_state_t set_state[NUM_BANKS];
  logic [NUM_RD_PORTS-1:0] rd_valid;
  cell_id_t rd_cell[NUM_RD_PORTS];
  cell_state_t rd_state[NUM_RD_PORTS];
  logic rel_valid;
  cell_id_t rel_cell;
  logic [NUM_BANKS-1:0] push_busy;
  logic [NUM_BANKS-1:0] wb_next;
  cell_cnt_t free_cells;

  sht_cellfree #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_ROWS(BANK_ROWS)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_pop         (pop),
      .i_pop_two     (pop_two),
      .i_alloc_cells (alloc_cells),
      .o_has_rows    (has_rows),
      .o_head_valid  (head_valid),
      .o_second_valid(second_valid),
      .o_head_row    (head_row),
      .o_second_row  (second_row),
      .i_set         (set),
      .i_set_row     (set_row),
      .i_set_state   (set_state),
      .i_rd_valid    (rd_valid),
      .i_rd_cell     (rd_cell),
      .o_rd_state    (rd_state),
      .i_rel_valid   (rel_valid),
      .i_rel_cell    (rel_cell),
      .o_push_busy   (push_busy),
      .o_wb_next     (wb_next),
      .o_free_cells  (free_cells)
  );

  // shadow of every cell: allocated, count written, owners left to read
  logic [NUM_CELLS-1:0] alloc_r;
  logic [NUM_CELLS-1:0] counted_r;
  refcnt_t owners_r[NUM_CELLS];
  logic [NUM_BANKS-1:0] wb_next_r;
  logic [1:0] alloc_cells_r;
  cell_cnt_t free_total_r;
  logic [NUM_BANKS-1:0] expect_push;
  logic [RW-1:0] expect_row[NUM_BANKS];

  // reads in flight, with the owners seen at issue
  logic [NUM_RD_PORTS-1:0] rd1_valid_r;
  logic [CW-1:0] rd1_cell_r[NUM_RD_PORTS];
  refcnt_t rd1_owners_r[NUM_RD_PORTS];
  logic [NUM_RD_PORTS-1:0] rd2_valid_r;
  logic [CW-1:0] rd2_cell_r[NUM_RD_PORTS];
  refcnt_t rd2_owners_r[NUM_RD_PORTS];
  logic [NUM_RD_PORTS-1:0] rd3_valid_r;
  logic [CW-1:0] rd3_cell_r[NUM_RD_PORTS];
  refcnt_t rd3_owners_r[NUM_RD_PORTS];

  function automatic logic [CW-1:0] cell_of(input int unsigned bank, input int unsigned row);
    return CW'(bank * BANK_ROWS + row);
  endfunction

  // legal requests
  logic [NUM_BANKS-1:0] read_bank;
  logic [NUM_CELLS-1:0] in_flight;
  logic [CW-1:0] rd_index[NUM_RD_PORTS];
  logic [CW-1:0] set_index[NUM_BANKS];
  logic [NUM_BANKS-1:0] land;

  always_comb begin
    int unsigned cells;
    cells = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      pop[b] = 1'b0;
      pop_two[b] = 1'b0;
      if (pop_req[b] && head_valid[b] && (cells < 3)) begin
        pop[b] = 1'b1;
        cells++;
        if (two_req[b] && second_valid[b] && (cells < 3)) begin
          pop_two[b] = 1'b1;
          cells++;
        end
      end
    end
    alloc_cells = 2'(cells);

    for (int b = 0; b < NUM_BANKS; b++) begin
      set_index[b] = cell_of(b, set_pick[b]);
      land[b] = pop[b] && (set_pick[b] == head_row[b][RW-1:0]);
      set[b] = set_req[b] && !wb_next_r[b] &&
          ((alloc_r[set_index[b]] && !counted_r[set_index[b]]) || land[b]);
      set_row[b] = row_t'(set_pick[b]);
      set_state[b] = '0;
      set_state[b].refcnt = (set_count[b] == '0) ? refcnt_t'(1) : set_count[b];
    end

    read_bank = '0;
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      rd_index[p] = rd_pick[p];
      rd_valid[p] = rd_req[p] && alloc_r[rd_index[p]] && counted_r[rd_index[p]] &&
          (owners_r[rd_index[p]] != '0) && !read_bank[rd_pick[p][CW-1:RW]];
      if (rd_valid[p]) begin
        read_bank[rd_pick[p][CW-1:RW]] = 1'b1;
      end
      rd_cell[p].bank = bank_t'(rd_pick[p][CW-1:RW]);
      rd_cell[p].row  = row_t'(rd_pick[p][RW-1:0]);
    end

    in_flight = '0;
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      if (rd_valid[p]) in_flight[rd_index[p]] = 1'b1;
      if (rd1_valid_r[p]) in_flight[rd1_cell_r[p]] = 1'b1;
      if (rd2_valid_r[p]) in_flight[rd2_cell_r[p]] = 1'b1;
    end
    rel_valid = rel_req && alloc_r[rel_pick] && !in_flight[rel_pick] &&
        !push_busy[rel_pick[CW-1:RW]] &&
        !(set[rel_pick[CW-1:RW]] && (set_index[rel_pick[CW-1:RW]] == rel_pick));
    rel_cell.bank = bank_t'(rel_pick[CW-1:RW]);
    rel_cell.row = row_t'(rel_pick[RW-1:0]);
  end

  // shadow update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r <= '0;
      counted_r <= '0;
      wb_next_r <= '0;
      alloc_cells_r <= '0;
      free_total_r <= cell_cnt_t'(NUM_CELLS);
      rd1_valid_r <= '0;
      rd2_valid_r <= '0;
      rd3_valid_r <= '0;
    end else begin
      wb_next_r <= wb_next;
      alloc_cells_r <= alloc_cells;
      free_total_r <= free_total_r + cell_cnt_t'($countones(
          expect_push
      )) - cell_cnt_t'(alloc_cells);
      rd1_valid_r <= rd_valid;
      rd2_valid_r <= rd1_valid_r;
      rd3_valid_r <= rd2_valid_r;

      for (int b = 0; b < NUM_BANKS; b++) begin
        if (pop[b]) begin
          alloc_r[cell_of(b, head_row[b][RW-1:0])]   <= 1'b1;
          counted_r[cell_of(b, head_row[b][RW-1:0])] <= 1'b0;
        end
        if (pop_two[b]) begin
          alloc_r[cell_of(b, second_row[b][RW-1:0])]   <= 1'b1;
          counted_r[cell_of(b, second_row[b][RW-1:0])] <= 1'b0;
        end
        if (set[b]) begin
          counted_r[set_index[b]] <= 1'b1;
        end
      end

      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        if (rd2_valid_r[p] && (rd2_owners_r[p] == refcnt_t'(1))) begin
          alloc_r[rd2_cell_r[p]]   <= 1'b0;
          counted_r[rd2_cell_r[p]] <= 1'b0;
        end
      end
      if (rel_valid) begin
        alloc_r[rel_pick]   <= 1'b0;
        counted_r[rel_pick] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (set[b]) begin
        owners_r[set_index[b]] <= set_state[b].refcnt;
      end
    end
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      if (rd_valid[p]) begin
        owners_r[rd_index[p]] <= owners_r[rd_index[p]] - refcnt_t'(1);
      end
      rd1_cell_r[p]   <= rd_index[p];
      rd1_owners_r[p] <= owners_r[rd_index[p]];
      rd2_cell_r[p]   <= rd1_cell_r[p];
      rd2_owners_r[p] <= rd1_owners_r[p];
      rd3_cell_r[p]   <= rd2_cell_r[p];
      rd3_owners_r[p] <= rd2_owners_r[p];
    end
  end

  // count words and read registers of the banks
  logic lists_sane;
  cell_state_t count_word[NUM_CELLS];
  cell_state_t count_data[NUM_BANKS];
  logic [RW:0] fifo_stored[NUM_BANKS];
  logic [RW-1:0] fifo_rd_ptr[NUM_BANKS];
  logic [RW-1:0] fifo_wr_ptr[NUM_BANKS];
  logic [1:0] fifo_held[NUM_BANKS];
  logic fifo_inflight[NUM_BANKS];
  logic [RW:0] fifo_fresh[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_peek
    for (genvar r = 0; r < BANK_ROWS; r++) begin : g_row
      assign count_word[b*BANK_ROWS+r] = u_dut.g_bank[b].u_count_ram.g_flop.mem[r];
    end
    assign count_data[b] = u_dut.g_bank[b].u_count_ram.g_flop.rdata_r;
    assign fifo_stored[b] = u_dut.g_bank[b].u_fifo.stored_r;
    assign fifo_rd_ptr[b] = u_dut.g_bank[b].u_fifo.rd_ptr_r;
    assign fifo_wr_ptr[b] = u_dut.g_bank[b].u_fifo.wr_ptr_r;
    assign fifo_held[b] = u_dut.g_bank[b].u_fifo.held_r;
    assign fifo_inflight[b] = u_dut.g_bank[b].u_fifo.inflight_r;
    assign fifo_fresh[b] = u_dut.g_bank[b].u_fifo.fresh_r;
  end

  function automatic cell_state_t read_word(input int unsigned bank, input int unsigned row);
    return count_word[bank*BANK_ROWS+row];
  endfunction

  function automatic cell_state_t read_data(input logic [BW-1:0] bank);
    return count_data[bank];
  endfunction

  always_comb begin
    lists_sane = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (fifo_wr_ptr[b] != fifo_rd_ptr[b] + RW'(fifo_stored[b])) lists_sane = 1'b0;
      if (fifo_stored[b] > (RW + 1)'(BANK_ROWS)) lists_sane = 1'b0;
      if (3'(fifo_held[b]) + 3'(fifo_inflight[b]) > 3'd2) lists_sane = 1'b0;
      if ((fifo_fresh[b] < (RW + 1)'(2)) || (fifo_fresh[b] > (RW + 1)'(BANK_ROWS)))
        lists_sane = 1'b0;
    end
  end

  // rows the bank free lists hold: head slots, a stored row on its way to
  // the slots, stored rows and rows never handed out
  logic [NUM_CELLS-1:0] listed_none;
  logic [NUM_CELLS-1:0] listed_once;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_list
    logic [BANK_ROWS-1:0] none;
    logic [BANK_ROWS-1:0] once;

    assign listed_none[b*BANK_ROWS+:BANK_ROWS] = none;
    assign listed_once[b*BANK_ROWS+:BANK_ROWS] = once;

    always_comb begin
      logic [RW+1:0] copies[BANK_ROWS];
      for (int r = 0; r < BANK_ROWS; r++) copies[r] = '0;
      if (u_dut.g_bank[b].u_fifo.held_r != 2'd0) begin
        copies[u_dut.g_bank[b].u_fifo.slot_r[0]] += 1'b1;
      end
      if (u_dut.g_bank[b].u_fifo.held_r == 2'd2) begin
        copies[u_dut.g_bank[b].u_fifo.slot_r[1]] += 1'b1;
      end
      if (u_dut.g_bank[b].u_fifo.inflight_r) begin
        copies[u_dut.g_bank[b].u_fifo.ram_rdata] += 1'b1;
      end
      for (int k = 0; k < BANK_ROWS; k++) begin
        if (RW'(k) < u_dut.g_bank[b].u_fifo.stored_r) begin
          copies[u_dut.g_bank[b].u_fifo.u_ram.g_flop.mem[RW'(u_dut.g_bank[b].u_fifo.rd_ptr_r+RW'(k))]] += 1'b1;
        end
      end
      for (int r = 0; r < BANK_ROWS; r++) begin
        if ((RW + 1)'(r) >= u_dut.g_bank[b].u_fifo.fresh_r) copies[r] += 1'b1;
        none[r] = (copies[r] == '0);
        once[r] = (copies[r] == (RW + 2)'(1));
      end
    end
  end

  // pushes the shadow expects: the last owner's read two cycles back, or a release
  always_comb begin
    expect_push = '0;
    for (int b = 0; b < NUM_BANKS; b++) expect_row[b] = '0;
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      if (rd2_valid_r[p] && (rd2_owners_r[p] == refcnt_t'(1))) begin
        expect_push[rd2_cell_r[p][CW-1:RW]] = 1'b1;
        expect_row[rd2_cell_r[p][CW-1:RW]]  = rd2_cell_r[p][RW-1:0];
      end
    end
    if (rel_valid) begin
      expect_push[rel_pick[CW-1:RW]] = 1'b1;
      expect_row[rel_pick[CW-1:RW]]  = rel_pick[RW-1:0];
    end
  end

  // invariants that make the properties inductive: the unit's read pipeline
  // and count words against the shadow, and the free list pointers
  logic pipe_match;
  logic words_match;

  function automatic logic between(input logic [CW-1:0] id);
    logic hit;
    hit = 1'b0;
    for (int q = 0; q < NUM_RD_PORTS; q++) begin
      if (rd2_valid_r[q] && (rd2_cell_r[q] == id)) hit = 1'b1;
    end
    return hit;
  endfunction

  always_comb begin
    logic [NUM_BANKS-1:0] wb_banks;
    pipe_match = (u_dut.s1_valid_r == rd1_valid_r) && (u_dut.s2_valid_r == rd2_valid_r) &&
        (u_dut.s3_valid_r == rd3_valid_r) && (u_dut.alloc_cells_r == alloc_cells_r);
    wb_banks = '0;
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      if (rd1_valid_r[p] && (u_dut.s1_cell_r[p] != cell_id_t'({BW'(rd1_cell_r[p] >> RW),
          row_t'(rd1_cell_r[p][RW-1:0])}))) begin
        pipe_match = 1'b0;
      end
      if (rd2_valid_r[p] && ((u_dut.s2_cell_r[p] != cell_id_t'({BW'(rd2_cell_r[p] >> RW),
          row_t'(rd2_cell_r[p][RW-1:0])})) ||
          (u_dut.s2_state_r[p].refcnt != rd2_owners_r[p] - refcnt_t'(1)))) begin
        pipe_match = 1'b0;
      end
      if (rd3_valid_r[p] && ((u_dut.s3_cell_r[p] != cell_id_t'({BW'(rd3_cell_r[p] >> RW),
          row_t'(rd3_cell_r[p][RW-1:0])})) ||
          (u_dut.s3_state_r[p].refcnt != rd3_owners_r[p] - refcnt_t'(1)))) begin
        pipe_match = 1'b0;
      end
      if (rd1_valid_r[p] && !(alloc_r[rd1_cell_r[p]] && counted_r[rd1_cell_r[p]] &&
          (rd1_owners_r[p] != '0))) begin
        pipe_match = 1'b0;
      end
      if (rd2_valid_r[p] && !(alloc_r[rd2_cell_r[p]] && counted_r[rd2_cell_r[p]] &&
          (rd2_owners_r[p] != '0))) begin
        pipe_match = 1'b0;
      end
      if (rd2_valid_r[p]) wb_banks[rd2_cell_r[p][CW-1:RW]] = 1'b1;
      for (int q = 0; q < NUM_RD_PORTS; q++) begin
        if ((q > p) && rd1_valid_r[p] && rd1_valid_r[q] &&
            (rd1_cell_r[p][CW-1:RW] == rd1_cell_r[q][CW-1:RW])) begin
          pipe_match = 1'b0;
        end
        if ((q > p) && rd2_valid_r[p] && rd2_valid_r[q] &&
            (rd2_cell_r[p][CW-1:RW] == rd2_cell_r[q][CW-1:RW])) begin
          pipe_match = 1'b0;
        end
        if (rd1_valid_r[p] && rd2_valid_r[q] && (rd1_cell_r[p] == rd2_cell_r[q]) &&
            (rd1_owners_r[p] != rd2_owners_r[q] - refcnt_t'(1))) begin
          pipe_match = 1'b0;
        end
        if (rd1_valid_r[p] && rd3_valid_r[q] && (rd1_cell_r[p] == rd3_cell_r[q]) && !between(
                rd1_cell_r[p]
            ) && (rd1_owners_r[p] != rd3_owners_r[q] - refcnt_t'(1))) begin
          pipe_match = 1'b0;
        end
        if (rd2_valid_r[p] && rd3_valid_r[q] && (rd2_cell_r[p] == rd3_cell_r[q]) &&
            (rd2_owners_r[p] != rd3_owners_r[q] - refcnt_t'(1))) begin
          pipe_match = 1'b0;
        end
      end
    end
    if (wb_next_r != wb_banks) pipe_match = 1'b0;

    // count word of a counted cell: owners plus the reads not yet written back
    words_match = 1'b1;
    for (int c = 0; c < NUM_CELLS; c++) begin
      refcnt_t word;
      refcnt_t pending;
      refcnt_t latest;
      word = refcnt_t'(read_word(c / BANK_ROWS, c % BANK_ROWS));
      pending = '0;
      latest = owners_r[c];
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        if (rd3_valid_r[p] && (rd3_cell_r[p] == CW'(c))) latest = rd3_owners_r[p] - refcnt_t'(1);
      end
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        if (rd2_valid_r[p] && (rd2_cell_r[p] == CW'(c))) begin
          pending += refcnt_t'(1);
          latest = rd2_owners_r[p] - refcnt_t'(1);
        end
      end
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        if (rd1_valid_r[p] && (rd1_cell_r[p] == CW'(c))) begin
          pending += refcnt_t'(1);
          latest = rd1_owners_r[p] - refcnt_t'(1);
        end
      end
      if (alloc_r[c] && counted_r[c] && (word != owners_r[c] + pending)) words_match = 1'b0;
      if (alloc_r[c] && counted_r[c] && (latest != owners_r[c])) begin
        words_match = 1'b0;
      end
      if (counted_r[c] && !alloc_r[c]) words_match = 1'b0;
    end

    // the word each read took from its bank, before the two write-backs ahead of it
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      refcnt_t ahead;
      ahead = '0;
      for (int q = 0; q < NUM_RD_PORTS; q++) begin
        if (rd2_valid_r[q] && (rd2_cell_r[q] == rd1_cell_r[p])) ahead += refcnt_t'(1);
        if (rd3_valid_r[q] && (rd3_cell_r[q] == rd1_cell_r[p])) ahead += refcnt_t'(1);
      end
      if (rd1_valid_r[p] && (refcnt_t'(read_data(
              rd1_cell_r[p][CW-1:RW]
          )) != rd1_owners_r[p] + ahead)) begin
        words_match = 1'b0;
      end
    end
  end

  // properties
  logic own_exact;
  logic pop_free;
  logic push_match;
  logic count_match;
  logic free_count_match;

  always_comb begin
    own_exact  = (listed_once == ~alloc_r) && (listed_none == alloc_r);
    pop_free   = 1'b1;
    push_match = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (pop[b] && alloc_r[cell_of(b, head_row[b][RW-1:0])]) pop_free = 1'b0;
      if (pop_two[b] && (alloc_r[cell_of(
              b, second_row[b][RW-1:0]
          )] || (second_row[b] == head_row[b]))) begin
        pop_free = 1'b0;
      end
      if (u_dut.push[b] != expect_push[b]) push_match = 1'b0;
      if (expect_push[b] && (u_dut.push_row[b] != row_t'(expect_row[b]))) push_match = 1'b0;
    end
    count_match = 1'b1;
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      if (rd1_valid_r[p] && (rd_state[p].refcnt != rd1_owners_r[p])) count_match = 1'b0;
    end
    free_count_match = (free_cells == free_total_r + cell_cnt_t'(alloc_cells_r));
  end

`ifdef FORMAL
  logic first_r = 1'b1;
  always_ff @(posedge i_clk) first_r <= 1'b0;
  always_comb begin
    assume (i_rst_n == !first_r);
  end

  // checked in every step, so that induction assumes each one in its earlier steps
  always_comb begin
    if (!first_r) begin
      a_own_exact : assert (own_exact);
      a_pop_free : assert (pop_free);
      a_push_match : assert (push_match);
      a_count_match : assert (count_match);
      a_free_count : assert (free_count_match);
      a_pipe_match : assert (pipe_match);
      a_words_match : assert (words_match);
      a_lists_sane : assert (lists_sane);
    end
  end
`else
  a_pipe_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pipe_match)
  else $error("sht_cellfree_fv: read pipeline differs from the shadow");
  a_words_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) words_match)
  else $error("sht_cellfree_fv: count word differs from owners and reads in flight");
  a_lists_sane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lists_sane)
  else $error("sht_cellfree_fv: free list pointers out of step");

  logic [NUM_BANKS-1:0] last_read;
  logic [RW-1:0] last_row[NUM_BANKS];
  logic [NUM_BANKS-1:0] rel_here;

  always_comb begin
    last_read = '0;
    rel_here  = '0;
    for (int b = 0; b < NUM_BANKS; b++) last_row[b] = '0;
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      if (rd_valid[p] && (owners_r[rd_index[p]] == refcnt_t'(1))) begin
        last_read[rd_index[p][CW-1:RW]] = 1'b1;
        last_row[rd_index[p][CW-1:RW]]  = rd_index[p][RW-1:0];
      end
    end
    if (rel_valid) rel_here[rel_pick[CW-1:RW]] = 1'b1;
  end

  a_own_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own_exact)
  else $error("sht_cellfree_fv: a cell is both free and allocated, or listed twice");

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    a_pop_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pop[b] |-> !alloc_r[cell_of(
        b, head_row[b][RW-1:0]
    )])
    else $error("sht_cellfree_fv: bank %0d hands out allocated row %0d", b, head_row[b]);
    a_pop_two_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_two[b] |-> !alloc_r[cell_of(
        b, second_row[b][RW-1:0]
    )] && (second_row[b] != head_row[b]))
    else $error("sht_cellfree_fv: bank %0d hands out allocated row %0d", b, second_row[b]);
    a_last_read_frees :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && last_read[b] |-> ##2 u_dut.push[b] && (u_dut.push_row[b] == row_t'($past(
        last_row[b], 2
    ))))
    else $error("sht_cellfree_fv: bank %0d kept a row after its last read", b);
    a_push_only_freed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $past(
        i_rst_n
    ) && $past(
        i_rst_n, 2
    ) && u_dut.push[b] |-> (rel_here[b] && (u_dut.push_row[b] == row_t'(rel_pick[RW-1:0]))) ||
        ($past(
        last_read[b], 2
    ) && (u_dut.push_row[b] == row_t'($past(
        last_row[b], 2
    )))))
    else $error("sht_cellfree_fv: bank %0d freed row %0d with owners left", b, u_dut.push_row[b]);
  end

  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_port_check
    a_count_owners :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && rd_valid[p] |=> (rd_state[p].refcnt == $past(
        owners_r[rd_index[p]]
    )))
    else $error("sht_cellfree_fv: port %0d count %0d against owners", p, rd_state[p].refcnt);
  end

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $past(
      i_rst_n
  ) |-> (free_cells == free_total_r + cell_cnt_t'($past(
      alloc_cells
  ))))
  else $error("sht_cellfree_fv: free count %0d against %0d", free_cells, free_total_r);
`endif

endmodule
