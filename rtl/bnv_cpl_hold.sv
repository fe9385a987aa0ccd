// Held completions of functions with bus mastering off.
// Each function keeps a linked list of the tracker tags whose CQE may not be written, with the
// links in a RAM indexed by tag, so a held function never takes space from another. All tags of
// one list share the generation they were held under. Once the function's generation moves on,
// the list is drained one tag every two cycles and each tag is returned to the tracker.
module bnv_cpl_hold
  import bnv_pkg::*;
#(
    parameter  int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter  int unsigned NUM_TAG  = bnv_pkg::FULL_NUM_TAG,
    localparam int unsigned LINK_W   = $clog2(NUM_TAG),
    localparam int unsigned LIST_W   = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1
) (
    input logic clk,
    input logic rst_n,

    // Push
    input logic hold_push_valid,
    input logic [FUNC_W-1:0] hold_push_func,
    input logic [GEN_W-1:0] hold_push_gen,
    input logic [TAG_W-1:0] hold_push_tag,
    output logic [NUM_FUNC-1:0] hold_fn_accept,

    // Drain
    input logic hold_free_grant,
    output logic hold_free_valid,
    output logic [TAG_W-1:0] hold_free_tag,
    output logic [FUNC_W-1:0] hold_free_func,

    output logic [NUM_FUNC-1:0] hold_fn_busy,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen
);

  logic [NUM_FUNC-1:0] list_valid;
  logic [NUM_FUNC-1:0][LINK_W-1:0] list_head;
  logic [NUM_FUNC-1:0][GEN_W-1:0] list_gen_q;

  logic [NUM_FUNC-1:0] drain_ready;
  logic drain_pick_valid;
  logic [FUNC_W-1:0] drain_pick_func;
  logic drain_fire;
  logic link_wait_q;
  logic [FUNC_W-1:0] link_func_q;
  logic [LINK_W-1:0] link_rd_data;

  // The links are written by the list itself, so its write outputs are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic link_wr_en;
  logic [LINK_W-1:0] link_wr_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // A drained tag leaves its list in the next cycle, when its link has been read
  bnv_link_list #(
      .NUM_LIST(NUM_FUNC),
      .NUM_TAG (NUM_TAG)
  ) u_lists (
      .clk(clk),
      .rst_n(rst_n),
      .append_valid(hold_push_valid),
      .append_list(LIST_W'(hold_push_func)),
      .append_tag(LINK_W'(hold_push_tag)),
      .pop_valid(link_wait_q),
      .pop_list(LIST_W'(link_func_q)),
      .pop_next(link_rd_data),
      .link_rd_en(drain_fire),
      .link_rd_addr(list_head[drain_pick_func]),
      .link_rd_data(link_rd_data),
      .link_wr_en(link_wr_en),
      .link_wr_addr(link_wr_addr),
      .list_valid(list_valid),
      .list_head(list_head)
  );

  // Push side
  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      hold_fn_accept[f] = !list_valid[f] || (list_gen_q[f] == life_fn_gen[f]);
    end
  end

  always_ff @(posedge clk) begin
    if (hold_push_valid && !list_valid[hold_push_func]) begin
      list_gen_q[hold_push_func] <= hold_push_gen;
    end
  end

  // Drain pick, one list at a time
  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      drain_ready[f] = list_valid[f] && (list_gen_q[f] != life_fn_gen[f]);
    end
    drain_pick_valid = 1'b0;
    drain_pick_func  = '0;
    for (int f = NUM_FUNC - 1; f >= 0; f--) begin
      if (drain_ready[f]) begin
        drain_pick_valid = 1'b1;
        drain_pick_func  = FUNC_W'(f);
      end
    end
  end

  assign drain_fire = drain_pick_valid && !link_wait_q && hold_free_grant;
  assign hold_free_valid = drain_fire;
  assign hold_free_tag = TAG_W'(list_head[drain_pick_func]);
  assign hold_free_func = drain_pick_func;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_wait_q <= 1'b0;
      link_func_q <= '0;
    end else begin
      link_wait_q <= drain_fire;
      if (drain_fire) begin
        link_func_q <= drain_pick_func;
      end
    end
  end

  // A list in the middle of a drain also counts as busy
  assign hold_fn_busy = list_valid;

endmodule
