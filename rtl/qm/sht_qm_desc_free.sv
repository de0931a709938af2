module sht_qm_desc_free
  import sht_pkg::*;
#(
    parameter int unsigned DESC_COUNT = sht_pkg::NUM_DESC
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    output logic                o_alloc_valid,
    output desc_id_t            o_alloc_id,
    input  logic                i_alloc,
    input  logic                i_free,
    input  desc_id_t            i_free_id,
    output logic     [DESC_W:0] o_free_count
);

  localparam int unsigned COUNT_W = DESC_W + 1;
  localparam int unsigned DESC_AW = $clog2(DESC_COUNT);
  localparam int unsigned BUF_DEPTH = 2;
  localparam logic [COUNT_W-1:0] ALL_FREE = COUNT_W'(DESC_COUNT);

  // never used since reset
  logic [COUNT_W-1:0] fresh_ptr_r;
  logic [COUNT_W-1:0] fresh_ptr_nxt;
  logic fresh_valid;

  // ring of freed descriptors
  desc_id_t ring_wr_ptr_r;
  desc_id_t ring_wr_ptr_nxt;
  desc_id_t ring_rd_ptr_r;
  desc_id_t ring_rd_ptr_nxt;
  logic [COUNT_W-1:0] ring_count_r;
  logic [COUNT_W-1:0] ring_count_nxt;
  logic ring_we;
  logic ring_re;
  desc_id_t ring_rdata;
  logic read_pending_r;

  // allocation buffer
  desc_id_t buf_id_r[BUF_DEPTH];
  desc_id_t buf_id_nxt[BUF_DEPTH];
  logic [1:0] buf_count_r;
  logic [1:0] buf_count_nxt;
  logic [1:0] buf_after_pop;
  logic take_fresh;
  logic take_buf;
  logic direct_free;
  logic buf_push;
  desc_id_t buf_push_id;

  logic [COUNT_W-1:0] free_count_r;
  logic [COUNT_W-1:0] free_count_nxt;

  logic [COUNT_W-1:0] fresh_ptr_plus_one;
  desc_id_t ring_rd_ptr_plus_one;
  logic [COUNT_W-1:0] ring_count_plus_one;
  logic [COUNT_W-1:0] ring_count_minus_one;
  logic [COUNT_W-1:0] free_count_plus_one;
  logic [COUNT_W-1:0] free_count_minus_one;

  assign fresh_valid = !fresh_ptr_r[DESC_AW];
  assign take_fresh = i_alloc && fresh_valid;
  assign take_buf = i_alloc && !fresh_valid;
  assign buf_after_pop = buf_count_r - {1'b0, take_buf};

  // a free goes straight to the buffer when nothing older waits in the ring
  assign direct_free = i_free && (ring_count_r == '0) && !read_pending_r &&
      (buf_after_pop < 2'(BUF_DEPTH));
  assign ring_we = i_free && !direct_free;
  assign ring_re = (ring_count_r != '0) &&
      ((buf_after_pop + {1'b0, read_pending_r}) < 2'(BUF_DEPTH));

  assign buf_push = read_pending_r || direct_free;
  assign buf_push_id = read_pending_r ? ring_rdata : i_free_id;

  // the increments are formed from the registers and picked late, because the
  // allocation arrives with the enqueue valid
  assign fresh_ptr_plus_one = fresh_ptr_r + COUNT_W'(1);
  assign ring_rd_ptr_plus_one = ring_rd_ptr_r + DESC_W'(1);
  assign ring_count_plus_one = ring_count_r + COUNT_W'(1);
  assign ring_count_minus_one = ring_count_r - COUNT_W'(1);
  assign free_count_plus_one = free_count_r + COUNT_W'(1);
  assign free_count_minus_one = free_count_r - COUNT_W'(1);

  always_comb begin
    fresh_ptr_nxt   = take_fresh ? fresh_ptr_plus_one : fresh_ptr_r;
    ring_wr_ptr_nxt = ring_we ? ring_wr_ptr_r + DESC_W'(1) : ring_wr_ptr_r;
    ring_rd_ptr_nxt = ring_re ? ring_rd_ptr_plus_one : ring_rd_ptr_r;

    case ({
      ring_we, ring_re
    })
      2'b10:   ring_count_nxt = ring_count_plus_one;
      2'b01:   ring_count_nxt = ring_count_minus_one;
      default: ring_count_nxt = ring_count_r;
    endcase

    case ({
      i_free, i_alloc
    })
      2'b10:   free_count_nxt = free_count_plus_one;
      2'b01:   free_count_nxt = free_count_minus_one;
      default: free_count_nxt = free_count_r;
    endcase

    buf_id_nxt = buf_id_r;
    buf_count_nxt = buf_after_pop + {1'b0, buf_push};
    if (take_buf) begin
      buf_id_nxt[0] = buf_id_r[1];
    end
    if (buf_push) begin
      buf_id_nxt[buf_after_pop[0]] = buf_push_id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_ptr_r <= '0;
      ring_wr_ptr_r <= '0;
      ring_rd_ptr_r <= '0;
      ring_count_r <= '0;
      read_pending_r <= 1'b0;
      buf_count_r <= '0;
      free_count_r <= ALL_FREE;
    end else begin
      fresh_ptr_r <= fresh_ptr_nxt;
      ring_wr_ptr_r <= ring_wr_ptr_nxt;
      ring_rd_ptr_r <= ring_rd_ptr_nxt;
      ring_count_r <= ring_count_nxt;
      read_pending_r <= ring_re;
      buf_count_r <= buf_count_nxt;
      free_count_r <= free_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    buf_id_r <= buf_id_nxt;
  end

  sht_ram_1r1w #(
      .DEPTH(DESC_COUNT),
      .WIDTH(DESC_W)
  ) u_ring (
      .i_clk  (i_clk),
      .i_re   (ring_re),
      .i_raddr(ring_rd_ptr_r),
      .o_rdata(ring_rdata),
      .i_we   (ring_we),
      .i_waddr(ring_wr_ptr_r),
      .i_wdata(i_free_id)
  );

  assign o_alloc_valid = fresh_valid || (buf_count_r != '0);
  assign o_alloc_id = fresh_valid ? desc_id_t'(fresh_ptr_r[DESC_AW-1:0]) : buf_id_r[0];
  assign o_free_count = free_count_r;

`ifndef SYNTHESIS
  // descriptor ownership
  logic owned_r[DESC_COUNT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < int'(DESC_COUNT); i++) begin
        owned_r[i] <= 1'b0;
      end
    end else begin
      if (i_alloc && o_alloc_valid) begin
        owned_r[o_alloc_id] <= 1'b1;
      end
      if (i_free) begin
        owned_r[i_free_id] <= 1'b0;
      end
    end
  end

  a_alloc_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_alloc_valid)
  else $error("sht_qm_desc_free: allocation with no free descriptor");
  a_alloc_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !owned_r[o_alloc_id])
  else $error("sht_qm_desc_free: descriptor %0d allocated twice", o_alloc_id);
  a_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> owned_r[i_free_id])
  else $error("sht_qm_desc_free: descriptor %0d freed twice or never allocated", i_free_id);
  a_ring_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_we |-> (ring_count_r != ALL_FREE));
  a_buf_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_count_r <= 2'(BUF_DEPTH));
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_count_r == (ALL_FREE - fresh_ptr_r) + ring_count_r + COUNT_W'(buf_count_r) +
      COUNT_W'(read_pending_r));
`endif

endmodule
