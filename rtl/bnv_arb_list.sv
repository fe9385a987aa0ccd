// Arbiter ready, wake and parked lists sharing one link RAM
// Every SQ sits on at most one list. Ready lists (one per function and class) and the wake list keep
// head and tail in flops, parked lists keep theirs in the CQ record, and all of them chain through
// one next-pointer RAM. A pop reads the link of the head and installs the new head one cycle later,
// so a list popped in cycle t is not popped again in cycle t+1.
module bnv_arb_list
  import bnv_pkg::*;
  import bnv_arb_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL,
    localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL,
    localparam int unsigned NUM_LIST = NUM_FUNC * NUM_CLASS + 1,
    localparam int unsigned LIST_W = $clog2(NUM_LIST),
    localparam int unsigned QADDR_W = $clog2(NUM_QUEUE)
) (
    input logic clk,
    input logic rst_n,

    // Pop of one list head
    input logic pop_valid,
    input logic [LIST_W-1:0] pop_list,
    output list_node_t pop_node,

    // List state
    output logic [NUM_LIST-1:0] list_nonempty,
    output logic pend_valid,
    output logic [LIST_W-1:0] pend_list,

    // Append of a chain first..last to a list
    input logic app_valid,
    input logic [LIST_W-1:0] app_list,
    input list_node_t app_first,
    input logic [QID_W-1:0] app_last,

    // Move a whole ready list to the wake list
    input logic flush_valid,
    input logic [LIST_W-1:0] flush_list,

    // Raw link write for parked lists
    input logic link_wr_valid,
    input logic [QID_W-1:0] link_wr_addr,
    input list_node_t link_wr_data
);

  localparam logic [LIST_W-1:0] WAKE_LIST = LIST_W'(NUM_FUNC * NUM_CLASS);

  // Packed, so synthesis keeps them in flops: the pop reads a head in the cycle it is picked
  list_node_t [NUM_LIST-1:0] head_q;
  logic [NUM_LIST-1:0][QID_W-1:0] tail_q;
  logic [NUM_LIST-1:0] nonempty_q;
  logic pend_valid_q;
  logic [LIST_W-1:0] pend_list_q;

  list_node_t link_rd_data;
  logic pop_single;

  logic chain_valid;
  logic [LIST_W-1:0] chain_list;
  list_node_t chain_first;
  logic [QID_W-1:0] chain_last;
  logic chain_link;

  logic ram_wr_en;
  logic [QADDR_W-1:0] ram_wr_addr;
  list_node_t ram_wr_data;

  assign pop_node = head_q[pop_list];
  assign pop_single = (head_q[pop_list].sqid == tail_q[pop_list]);
  assign list_nonempty = nonempty_q;
  assign pend_valid = pend_valid_q;
  assign pend_list = pend_list_q;

  // Chain append, either from the pipeline or a flush onto the wake list
  always_comb begin
    chain_valid = 1'b0;
    chain_list  = app_list;
    chain_first = app_first;
    chain_last  = app_last;
    if (app_valid) begin
      chain_valid = 1'b1;
    end else if (flush_valid && nonempty_q[flush_list]) begin
      chain_valid = 1'b1;
      chain_list  = WAKE_LIST;
      chain_first = head_q[flush_list];
      chain_last  = tail_q[flush_list];
    end
  end

  // An append onto a list whose single element leaves in the same cycle starts a new list
  assign chain_link = nonempty_q[chain_list] &&
      !(pop_valid && (pop_list == chain_list) && pop_single);

  always_comb begin
    ram_wr_en   = 1'b0;
    ram_wr_addr = QADDR_W'(link_wr_addr);
    ram_wr_data = link_wr_data;
    if (chain_valid && chain_link) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = QADDR_W'(tail_q[chain_list]);
      ram_wr_data = chain_first;
    end else if (link_wr_valid) begin
      ram_wr_en = 1'b1;
    end
  end

  bnv_ram_1r1w #(
      .DEPTH(NUM_QUEUE),
      .WIDTH($bits(list_node_t))
  ) u_link_ram (
      .clk(clk),
      .rd_en(pop_valid),
      .rd_addr(QADDR_W'(pop_node.sqid)),
      .rd_data(link_rd_data),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // Pending head update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      pend_list_q  <= '0;
    end else begin
      pend_valid_q <= pop_valid && !pop_single;
      if (pop_valid) begin
        pend_list_q <= pop_list;
      end
    end
  end

  // List state, one list updated per cause per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LIST; l++) begin
        if (chain_valid && (chain_list == LIST_W'(l))) begin
          nonempty_q[l] <= 1'b1;
        end else if (pop_valid && pop_single && (pop_list == LIST_W'(l))) begin
          nonempty_q[l] <= 1'b0;
        end else if (flush_valid && !app_valid && (flush_list == LIST_W'(l))) begin
          nonempty_q[l] <= 1'b0;
        end
      end
    end
  end

  // Head and tail words are guarded by the nonempty flags
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < NUM_LIST; l++) begin
      if (chain_valid && (chain_list == LIST_W'(l)) && !chain_link) begin
        head_q[l] <= chain_first;
      end else if (pend_valid_q && (pend_list_q == LIST_W'(l))) begin
        head_q[l] <= link_rd_data;
      end
      if (chain_valid && (chain_list == LIST_W'(l))) begin
        tail_q[l] <= chain_last;
      end
    end
  end

endmodule
