// Linked lists of tags, with head, tail and valid in flops and the links in one lane RAM
// indexed by tag. An append writes the old tail's link. The owner reads the links through the
// read port and hands the head's next tag back with its pop. A pop of a list's last tag and an
// append to the same list in one cycle leave the appended tag alone on the list.
module bnv_link_list #(
    parameter  int unsigned NUM_LIST = 64,
    parameter  int unsigned NUM_TAG  = 4096,
    localparam int unsigned LIST_W   = (NUM_LIST > 1) ? $clog2(NUM_LIST) : 1,
    localparam int unsigned LINK_W   = $clog2(NUM_TAG)
) (
    input logic clk,
    input logic rst_n,

    // Append at the tail
    input logic append_valid,
    input logic [LIST_W-1:0] append_list,
    input logic [LINK_W-1:0] append_tag,

    // Pop of the head, with the head's next tag read from the links
    input logic pop_valid,
    input logic [LIST_W-1:0] pop_list,
    input logic [LINK_W-1:0] pop_next,

    // Link read port, data one cycle after the address
    input  logic              link_rd_en,
    input  logic [LINK_W-1:0] link_rd_addr,
    output logic [LINK_W-1:0] link_rd_data,

    // Link write of this cycle, for owners that forward it
    output logic link_wr_en,
    output logic [LINK_W-1:0] link_wr_addr,

    output logic [NUM_LIST-1:0] list_valid,
    output logic [NUM_LIST-1:0][LINK_W-1:0] list_head
);

  logic [NUM_LIST-1:0] valid_q;
  logic [NUM_LIST-1:0][LINK_W-1:0] head_q;
  logic [NUM_LIST-1:0][LINK_W-1:0] tail_q;
  logic pop_last;
  logic append_alone;

  assign link_wr_en   = append_valid && valid_q[append_list];
  assign link_wr_addr = tail_q[append_list];

  bnv_ram_1r1w_lane #(
      .DEPTH(NUM_TAG),
      .WIDTH(LINK_W),
      .LANES(16)
  ) u_link_ram (
      .clk(clk),
      .rd_en(link_rd_en),
      .rd_addr(link_rd_addr),
      .rd_data(link_rd_data),
      .wr_en(link_wr_en),
      .wr_addr(link_wr_addr),
      .wr_data(append_tag)
  );

  assign pop_last = pop_valid && (head_q[pop_list] == tail_q[pop_list]);
  assign append_alone = !valid_q[append_list] || (pop_last && (pop_list == append_list));

  // Valid flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      if (pop_last) begin
        valid_q[pop_list] <= 1'b0;
      end
      if (append_valid) begin
        valid_q[append_list] <= 1'b1;
      end
    end
  end

  // Heads and tails
  always_ff @(posedge clk) begin
    if (pop_valid) begin
      head_q[pop_list] <= pop_next;
    end
    if (append_valid) begin
      tail_q[append_list] <= append_tag;
      if (append_alone) begin
        head_q[append_list] <= append_tag;
      end
    end
  end

  assign list_valid = valid_q;
  assign list_head  = head_q;

endmodule
