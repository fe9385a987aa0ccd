// Per-function wait lists of the tracker. A CQE that finds no room in the completion engine, and
// an event request completion that cannot ask for its CQ slot yet, is appended to its function's
// list of that kind. Lists are linked through one RAM by tag, with head and tail in flops, and a
// registered pick offers the head of a list whose function has room again to the entry pipeline.
// A head taken by the pipeline reaches its second stage in the next cycle, where it is popped or
// left in place, and we keep its list here so the pick never waits for the entry RAM.
module bnv_track_list
  import bnv_pkg::*;
#(
    parameter  int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter  int unsigned NUM_TAG  = bnv_pkg::FULL_NUM_TAG,
    localparam int unsigned TADDR_W  = $clog2(NUM_TAG),
    localparam int unsigned LIST_W   = $clog2(2 * NUM_FUNC)
) (
    input logic clk,
    input logic rst_n,

    // Appends, and the pop or stop of the head in the second pipeline stage
    input logic list_append,
    input logic list_append_aer,
    input logic [FUNC_W-1:0] list_append_func,
    input logic [TAG_W-1:0] list_append_tag,
    input logic list_pop,

    // Room per function, and function resets that drain both lists regardless of room
    input logic [NUM_FUNC-1:0] cqe_room,
    input logic [NUM_FUNC-1:0] aer_room,
    input logic flush_valid,
    input logic [FUNC_W-1:0] flush_func,
    input logic flush_stop,

    // Head offered to the entry pipeline
    output logic list_valid,
    input logic list_ready,
    output logic list_aer,
    output logic [TAG_W-1:0] list_tag,

    output logic [NUM_FUNC-1:0] cqe_waiting,
    output logic [NUM_FUNC-1:0] aer_waiting
);

  // CQE lists come first, then the event request lists
  logic [2*NUM_FUNC-1:0] lists_valid;
  logic [2*NUM_FUNC-1:0][TADDR_W-1:0] lists_head;
  logic [NUM_FUNC-1:0] cqe_listed;
  logic [NUM_FUNC-1:0][TADDR_W-1:0] cqe_head;
  logic [NUM_FUNC-1:0] aer_listed;
  logic [NUM_FUNC-1:0][TADDR_W-1:0] aer_head;
  logic [LIST_W-1:0] append_list;
  logic [LIST_W-1:0] pop_list;
  logic [NUM_FUNC-1:0] flush_q;

  logic [NUM_FUNC-1:0] cqe_cand;
  logic [NUM_FUNC-1:0] aer_cand;
  logic cqe_pick_valid;
  logic [FUNC_W-1:0] cqe_pick_func;
  logic aer_pick_valid;
  logic [FUNC_W-1:0] aer_pick_func;
  logic prefer_aer_q;
  logic pick_aer;
  logic pick_any;
  logic pick_load;
  logic [TADDR_W-1:0] pick_head;

  logic pick_valid_q;
  logic pick_aer_q;
  logic [FUNC_W-1:0] pick_func_q;
  logic pick_taken;
  logic [TADDR_W-1:0] pick_tag_q;
  logic stage_valid_q;
  logic stage_aer_q;
  logic [FUNC_W-1:0] stage_func_q;
  logic next_pending_q;
  logic next_fwd_q;
  logic [TADDR_W-1:0] next_fwd_data_q;
  logic [TADDR_W-1:0] next_q;
  logic [TADDR_W-1:0] pick_next;
  logic [TADDR_W-1:0] pick_next_now;
  logic [TADDR_W-1:0] pop_next_q;
  logic [TADDR_W-1:0] link_rd;
  logic [TADDR_W-1:0] append_tag;
  logic [TADDR_W-1:0] link_wr_addr;
  logic link_wr_en;

  assign append_tag = list_append_tag[TADDR_W-1:0];

  // Candidates. The head being offered and the head being popped are still in the flops, so
  // their lists sit out this pick. A pick loads only when the offered head is taken, so leaving
  // the offered list out whether or not it is taken picks the same, and it keeps the entry
  // pipeline's source pick (list_ready) off the function pick and the link read address.
  assign pick_taken = pick_valid_q && list_ready;

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      cqe_cand[f] = cqe_listed[f] && (cqe_room[f] || flush_q[f]) &&
          !(stage_valid_q && !stage_aer_q && (stage_func_q == FUNC_W'(f))) &&
          !(pick_valid_q && !pick_aer_q && (pick_func_q == FUNC_W'(f)));
      aer_cand[f] = aer_listed[f] && (aer_room[f] || flush_q[f]) &&
          !(stage_valid_q && stage_aer_q && (stage_func_q == FUNC_W'(f))) &&
          !(pick_valid_q && pick_aer_q && (pick_func_q == FUNC_W'(f)));
    end
  end

  bnv_rr_pick #(
      .N(NUM_FUNC)
  ) u_cqe_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(cqe_cand),
      .take(pick_load && !pick_aer),
      .pick_valid(cqe_pick_valid),
      .pick_index(cqe_pick_func)
  );

  bnv_rr_pick #(
      .N(NUM_FUNC)
  ) u_aer_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(aer_cand),
      .take(pick_load && pick_aer),
      .pick_valid(aer_pick_valid),
      .pick_index(aer_pick_func)
  );

  // The two kinds take turns when both have a candidate
  assign pick_aer  = aer_pick_valid && (prefer_aer_q || !cqe_pick_valid);
  assign pick_any  = cqe_pick_valid || aer_pick_valid;
  assign pick_load = pick_any && (!pick_valid_q || list_ready);
  assign pick_head = pick_aer ? aer_head[aer_pick_func] : cqe_head[cqe_pick_func];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_aer_q <= 1'b0;
      pick_tag_q <= '0;
      pick_func_q <= '0;
      prefer_aer_q <= 1'b0;
      stage_valid_q <= 1'b0;
      stage_aer_q <= 1'b0;
      stage_func_q <= '0;
    end else begin
      stage_valid_q <= pick_taken;
      if (pick_taken) begin
        stage_aer_q  <= pick_aer_q;
        stage_func_q <= pick_func_q;
      end
      if (pick_load) begin
        pick_valid_q <= 1'b1;
        pick_aer_q   <= pick_aer;
        pick_tag_q   <= pick_head;
        pick_func_q  <= pick_aer ? aer_pick_func : cqe_pick_func;
        prefer_aer_q <= !pick_aer;
      end else if (list_ready) begin
        pick_valid_q <= 1'b0;
      end
    end
  end

  assign list_valid = pick_valid_q;
  assign list_aer = pick_aer_q;
  assign list_tag = TAG_W'(pick_tag_q);

  // Lists. An append writes the old tail's link, which can be the picked head itself, so the
  // next pointer of the pick follows every write to its tag until the pop.
  assign append_list = (list_append_aer ? LIST_W'(NUM_FUNC) : '0) + LIST_W'(list_append_func);
  assign pop_list = (stage_aer_q ? LIST_W'(NUM_FUNC) : '0) + LIST_W'(stage_func_q);

  bnv_link_list #(
      .NUM_LIST(2 * NUM_FUNC),
      .NUM_TAG (NUM_TAG)
  ) u_lists (
      .clk(clk),
      .rst_n(rst_n),
      .append_valid(list_append),
      .append_list(append_list),
      .append_tag(append_tag),
      .pop_valid(list_pop),
      .pop_list(pop_list),
      .pop_next(pop_next_q),
      .link_rd_en(pick_any),
      .link_rd_addr(pick_head),
      .link_rd_data(link_rd),
      .link_wr_en(link_wr_en),
      .link_wr_addr(link_wr_addr),
      .list_valid(lists_valid),
      .list_head(lists_head)
  );

  assign cqe_listed = lists_valid[NUM_FUNC-1:0];
  assign aer_listed = lists_valid[2*NUM_FUNC-1:NUM_FUNC];
  assign cqe_head = lists_head[NUM_FUNC-1:0];
  assign aer_head = lists_head[2*NUM_FUNC-1:NUM_FUNC];

  // Next pointer of the pick as of this cycle, and then its own write of this cycle
  assign pick_next = next_pending_q ? (next_fwd_q ? next_fwd_data_q : link_rd) : next_q;
  assign pick_next_now = (link_wr_en && (link_wr_addr == pick_tag_q)) ? append_tag : pick_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_pending_q <= 1'b0;
      next_fwd_q <= 1'b0;
    end else begin
      next_pending_q <= pick_load;
      next_fwd_q <= pick_load && link_wr_en && (link_wr_addr == pick_head);
    end
  end

  // The pop in the second stage sees no append, so the next pointer taken with the pick holds
  always_ff @(posedge clk) begin
    next_fwd_data_q <= append_tag;
    if (pick_valid_q) begin
      next_q <= pick_next_now;
    end
    if (pick_taken) begin
      pop_next_q <= pick_next_now;
    end
  end

  // Flushes of reset functions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (!cqe_listed[f] && !aer_listed[f]) begin
          flush_q[f] <= 1'b0;
        end
      end
      if (flush_stop) begin
        flush_q[stage_func_q] <= 1'b0;
      end
      if (flush_valid) begin
        flush_q[flush_func] <= 1'b1;
      end
    end
  end

  assign cqe_waiting = cqe_listed;
  assign aer_waiting = aer_listed;

endmodule
