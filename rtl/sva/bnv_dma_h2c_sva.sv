// Bound checks for the host-to-controller mover's read tag table, free list and express reserve
module bnv_dma_h2c_sva
  import bnv_pkg::*;
#(
    parameter  int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    localparam int unsigned NUM_RTAG = bnv_pkg::DATA_TAG_NUM,
    localparam int unsigned RTAG_W   = $clog2(NUM_RTAG),
    localparam int unsigned CTX_W    = bnv_pkg::XCTX_W
) (
    input logic clk,
    input logic rst_n,
    input logic take,
    input logic [RTAG_W-1:0] take_tag,
    input logic [FUNC_W-1:0] take_func,
    input logic [CTX_W-1:0] take_ctx,
    input logic [12:0] take_len,
    input logic take_express,
    input logic [6:0] take_lines,
    input logic [4:0] take_blocks,
    input logic [7:0] free_blocks,
    input logic give_busy,
    input logic give_push,
    input logic plan_valid,
    input logic plan_space,
    input logic plan_tag_found,
    input logic arm,
    input logic beside,
    input logic paused,
    input logic signed [11:0] bulk_credit,
    input logic [NUM_RTAG-1:0] alloc,
    input logic [NUM_RTAG-1:0] express,
    input logic [NUM_RTAG-1:0] hold,
    input logic [NUM_RTAG-1:0][2:0] state,
    input logic cpl_first,
    input logic [RTAG_W-1:0] cpl_tag,
    input logic [FUNC_W-1:0] cpl_func,
    input logic [CTX_W-1:0] cpl_ctx,
    input logic [12:0] cpl_len,
    input logic wr_busy,
    input logic [RTAG_W-1:0] wr_tag,
    input logic [FUNC_W-1:0] wr_func,
    input logic [CTX_W-1:0] wr_ctx,
    input logic [12:0] wr_len,
    input logic sweep_valid,
    input logic [RTAG_W-1:0] sweep_tag,
    input logic [FUNC_W-1:0] sweep_func,
    input logic [CTX_W-1:0] sweep_ctx,
    input logic [NUM_FUNC-1:0] h2c_fn_busy
);

  localparam int unsigned FUNC_IDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam logic [2:0] TAG_READ = 3'd0;
  localparam logic [2:0] TAG_FULL = 3'd1;
  localparam logic [2:0] TAG_WRITE = 3'd2;
  localparam int unsigned NUM_BLOCK = 128;
  localparam int unsigned EXPRESS_BLOCKS = 16;
  localparam int unsigned EXPRESS_TAGS = 8;
  localparam int unsigned BULK_TAGS = NUM_RTAG - EXPRESS_TAGS;

  // Shadow of the fields each read was issued with, kept in flops
  logic [NUM_RTAG-1:0][FUNC_W-1:0] func_q;
  logic [NUM_RTAG-1:0][CTX_W-1:0] ctx_q;
  logic [NUM_RTAG-1:0][12:0] len_q;

  always_ff @(posedge clk) begin
    if (take) begin
      func_q[take_tag] <= take_func;
      ctx_q[take_tag]  <= take_ctx;
      len_q[take_tag]  <= take_len;
    end
  end

  // Every RAM copy returns the fields of the read that holds the tag
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_first && alloc[cpl_tag] |->
      (cpl_func == func_q[cpl_tag]) && (cpl_ctx == ctx_q[cpl_tag]) && (cpl_len == len_q[cpl_tag]));
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_busy |-> (wr_func == func_q[wr_tag]) && (wr_ctx == ctx_q[wr_tag]) &&
      (wr_len == len_q[wr_tag]));
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_valid && alloc[sweep_tag] |->
      (sweep_func == func_q[sweep_tag]) && (sweep_ctx == ctx_q[sweep_tag]));

  // Bulk reads stay out of the express reserve
  assert property (@(posedge clk) disable iff (!rst_n)
    take && !take_express |->
      (take_tag < RTAG_W'(BULK_TAGS)) &&
      ((8'(take_blocks) + 8'(EXPRESS_BLOCKS)) <= free_blocks));

  // A read gets the blocks that cover its lines, and no more blocks than exist come back
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> (take_lines <= 7'd64) && (7'(take_blocks) == ((take_lines + 7'd3) >> 2)) &&
      (8'(take_blocks) <= free_blocks));
  assert property (@(posedge clk) disable iff (!rst_n) free_blocks <= 8'(NUM_BLOCK));
  assert property (@(posedge clk) disable iff (!rst_n) give_push |-> (free_blocks < 8'(NUM_BLOCK)));

  // Beside express reads, bulk reads wait out the pause and are paced by their credit
  assert property (@(posedge clk) disable iff (!rst_n) arm |=> beside);
  assert property (@(posedge clk) disable iff (!rst_n) take && !take_express |-> !paused);
  assert property (@(posedge clk) disable iff (!rst_n)
    take && !take_express && beside |-> (bulk_credit >= 0));
  for (genvar t = BULK_TAGS; t < NUM_RTAG; t++) begin : g_reserved
    assert property (@(posedge clk) disable iff (!rst_n) alloc[t] |-> express[t]);
  end

  // With no express read holding blocks or tags, an express read of up to 4 KiB finds both
  assert property (@(posedge clk) disable iff (!rst_n)
    plan_valid && take_express && ((hold & express) == '0) && !give_busy |-> plan_space);
  assert property (@(posedge clk) disable iff (!rst_n) plan_valid && take_express && $past(
      rst_n && ((alloc & express) == '0) && !take
  ) |-> plan_tag_found);

  // Functions with a read waiting for data or for its buffer write, from the tag states
  logic [NUM_FUNC-1:0] held_fn;
  logic [NUM_FUNC-1:0] held_fn_q;
  logic [NUM_FUNC-1:0] held_fn_qq;

  always_comb begin
    held_fn = '0;
    for (int unsigned t = 0; t < NUM_RTAG; t++) begin
      if (alloc[t] &&
          ((state[t] == TAG_READ) || (state[t] == TAG_FULL) || (state[t] == TAG_WRITE))) begin
        held_fn[func_q[t][FUNC_IDX_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    held_fn_q  <= held_fn;
    held_fn_qq <= held_fn_q;
  end

  // The per-function counts never miss a held read, and fall within two cycles of its end
  assert property (@(posedge clk) disable iff (!rst_n) (held_fn & ~h2c_fn_busy) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 2
  ) |-> (h2c_fn_busy & ~(held_fn | held_fn_q | held_fn_qq)) == '0);

endmodule

bind bnv_dma_h2c bnv_dma_h2c_sva #(
    .NUM_FUNC(NUM_FUNC)
) u_bnv_dma_h2c_sva (
    .clk(clk),
    .rst_n(rst_n),
    .take(p2_take),
    .take_tag(tag_free),
    .take_func(p2_func_q),
    .take_ctx(p2_ctx_q),
    .take_len(p2_len_q),
    .take_express(p2_express_q),
    .take_lines(p2_lines_q),
    .take_blocks(p2_blocks_q),
    .free_blocks(free_count_q),
    .give_busy(give_pend_q || (give_left_q != '0)),
    .give_push(give_push),
    .plan_valid(p2_valid_q),
    .plan_space(p2_space),
    .plan_tag_found(tag_found),
    .arm(arm_q),
    .beside(beside_q),
    .paused(paused_q),
    .bulk_credit(bulk_credit_q),
    .alloc(alloc_q),
    .express(express_q),
    .hold(hold_q),
    .state(state_q),
    .cpl_first(cin_valid_q && c0_first),
    .cpl_tag(c0_tag),
    .cpl_func(c0_rec.func),
    .cpl_ctx(c0_rec.ctx),
    .cpl_len(c0_rec.len),
    .wr_busy(wr_busy_q),
    .wr_tag(wr_tag_q),
    .wr_func(wr_rec_q.func),
    .wr_ctx(wr_rec_q.ctx),
    .wr_len(wr_rec_q.len),
    .sweep_valid(!sd_stale_q),
    .sweep_tag(sd_tag_q),
    .sweep_func(sd_func_q),
    .sweep_ctx(sd_ctx_q),
    .h2c_fn_busy(h2c_fn_busy)
);
