// Tracker free list. A FIFO of free tags in RAM, filled by a counter sweep
// after reset, with a small prefetch FIFO in front so one tag can be taken
// every cycle despite the registered RAM read.
module bnv_track_free
  import bnv_pkg::*;
#(
    parameter  int unsigned NUM_TAG = bnv_pkg::FULL_NUM_TAG,
    localparam int unsigned TADDR_W = $clog2(NUM_TAG)
) (
    input logic clk,
    input logic rst_n,
    output logic free_init_done,
    output logic free_head_valid,
    output logic [TAG_W-1:0] free_head_tag,
    input logic free_pop,
    input logic free_push,
    input logic [TAG_W-1:0] free_push_tag
);

  localparam int unsigned PREFETCH_DEPTH = 3;
  localparam int unsigned PREFETCH_CNT_W = $clog2(PREFETCH_DEPTH + 1);

  logic init_active_q;
  logic [TADDR_W-1:0] init_index_q;
  logic [TADDR_W-1:0] wr_ptr_q;
  logic [TADDR_W-1:0] rd_ptr_q;
  logic [TADDR_W:0] count_q;
  logic rd_en;
  logic rd_pending_q;
  logic [TADDR_W-1:0] rd_data;
  logic ram_wr_en;
  logic [TADDR_W-1:0] ram_wr_addr;
  logic [TADDR_W-1:0] ram_wr_data;
  logic [PREFETCH_CNT_W-1:0] prefetch_count;
  logic [TADDR_W-1:0] prefetch_tag;

  // The prefetch FIFO never overflows because reads are issued against its count
  /* verilator lint_off UNUSEDSIGNAL */
  logic prefetch_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Counter sweep after reset writes every tag once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_index_q  <= '0;
    end else if (init_active_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == TADDR_W'(NUM_TAG - 1)) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign free_init_done = !init_active_q;

  assign ram_wr_en = init_active_q || free_push;
  assign ram_wr_addr = init_active_q ? init_index_q : wr_ptr_q;
  assign ram_wr_data = init_active_q ? init_index_q : free_push_tag[TADDR_W-1:0];

  assign rd_en = !init_active_q && (count_q != '0) &&
      ((32'(prefetch_count) + 32'(rd_pending_q)) < PREFETCH_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      rd_pending_q <= 1'b0;
    end else begin
      rd_pending_q <= rd_en;
      if (ram_wr_en) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (rd_en) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (ram_wr_en != rd_en) begin
        count_q <= ram_wr_en ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  bnv_ram_1r1w_lane #(
      .DEPTH(NUM_TAG),
      .WIDTH(TADDR_W),
      .LANES(16)
  ) u_ram (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_ptr_q),
      .rd_data(rd_data),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  bnv_fifo #(
      .DEPTH(PREFETCH_DEPTH),
      .WIDTH(TADDR_W)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(rd_pending_q),
      .push_ready(prefetch_push_ready),
      .push_data(rd_data),
      .pop_valid(free_head_valid),
      .pop_ready(free_pop),
      .pop_data(prefetch_tag),
      .count(prefetch_count)
  );

  assign free_head_tag = TAG_W'(prefetch_tag);

endmodule
