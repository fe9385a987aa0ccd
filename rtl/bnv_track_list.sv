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
    localparam int unsigned TADDR_W  = $clog2(NUM_TAG)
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

  logic [NUM_FUNC-1:0] cqe_valid_q;
  logic [NUM_FUNC-1:0][TADDR_W-1:0] cqe_head_q;
  logic [NUM_FUNC-1:0][TADDR_W-1:0] cqe_tail_q;
  logic [NUM_FUNC-1:0] aer_valid_q;
  logic [NUM_FUNC-1:0][TADDR_W-1:0] aer_head_q;
  logic [NUM_FUNC-1:0][TADDR_W-1:0] aer_tail_q;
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
      cqe_cand[f] = cqe_valid_q[f] && (cqe_room[f] || flush_q[f]) &&
          !(stage_valid_q && !stage_aer_q && (stage_func_q == FUNC_W'(f))) &&
          !(pick_valid_q && !pick_aer_q && (pick_func_q == FUNC_W'(f)));
      aer_cand[f] = aer_valid_q[f] && (aer_room[f] || flush_q[f]) &&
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
  assign pick_head = pick_aer ? aer_head_q[aer_pick_func] : cqe_head_q[cqe_pick_func];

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
        pick_aer_q <= pick_aer;
        pick_tag_q <= pick_head;
        pick_func_q <= pick_aer ? aer_pick_func : cqe_pick_func;
        prefer_aer_q <= !pick_aer;
      end else if (list_ready) begin
        pick_valid_q <= 1'b0;
      end
    end
  end

  assign list_valid = pick_valid_q;
  assign list_aer   = pick_aer_q;
  assign list_tag   = TAG_W'(pick_tag_q);

  // Links. An append writes the old tail's link, which can be the picked head itself, so the
  // next pointer of the pick follows every write to its tag until the pop.
  assign link_wr_en   = list_append && (list_append_aer ? aer_valid_q[list_append_func] :
      cqe_valid_q[list_append_func]);
  assign link_wr_addr = list_append_aer ? aer_tail_q[list_append_func] :
      cqe_tail_q[list_append_func];

  bnv_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH(TADDR_W)
  ) u_link_ram (
      .clk(clk),
      .rd_en(pick_any),
      .rd_addr(pick_head),
      .rd_data(link_rd),
      .wr_en(link_wr_en),
      .wr_addr(link_wr_addr),
      .wr_data(append_tag)
  );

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

  // Heads and tails
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqe_valid_q <= '0;
      aer_valid_q <= '0;
      flush_q <= '0;
    end else begin
      if (list_pop) begin
        if (stage_aer_q) begin
          if (aer_head_q[stage_func_q] == aer_tail_q[stage_func_q]) begin
            aer_valid_q[stage_func_q] <= 1'b0;
          end
        end else if (cqe_head_q[stage_func_q] == cqe_tail_q[stage_func_q]) begin
          cqe_valid_q[stage_func_q] <= 1'b0;
        end
      end
      if (list_append) begin
        if (list_append_aer) begin
          aer_valid_q[list_append_func] <= 1'b1;
        end else begin
          cqe_valid_q[list_append_func] <= 1'b1;
        end
      end

      for (int f = 0; f < NUM_FUNC; f++) begin
        if (!cqe_valid_q[f] && !aer_valid_q[f]) begin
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

  always_ff @(posedge clk) begin
    if (list_pop) begin
      if (stage_aer_q) begin
        aer_head_q[stage_func_q] <= pop_next_q;
      end else begin
        cqe_head_q[stage_func_q] <= pop_next_q;
      end
    end
    if (list_append) begin
      if (list_append_aer) begin
        aer_tail_q[list_append_func] <= append_tag;
        if (!aer_valid_q[list_append_func]) begin
          aer_head_q[list_append_func] <= append_tag;
        end
      end else begin
        cqe_tail_q[list_append_func] <= append_tag;
        if (!cqe_valid_q[list_append_func]) begin
          cqe_head_q[list_append_func] <= append_tag;
        end
      end
    end
  end

  assign cqe_waiting = cqe_valid_q;
  assign aer_waiting = aer_valid_q;

endmodule
