// Assertions for the tracker's back-end dispatch queue
module bnv_track_dispatch_sva
  import bnv_pkg::*;
#(
    parameter int unsigned DEPTH         = 4,
    parameter int unsigned EXPRESS_DEPTH = 2,
    parameter int unsigned CNT_W         = $clog2(DEPTH + 1),
    parameter int unsigned EXPRESS_CNT_W = $clog2(EXPRESS_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic push_express,
    input logic push_ready,
    input be_cmd_t push_data,
    input logic [CNT_W-1:0] queue_count,
    input logic [EXPRESS_CNT_W-1:0] express_count,
    input logic be_cmd_valid,
    input logic be_cmd_ready,
    input be_cmd_t be_cmd,
    input logic take_express
);

  // Counts stay within the two queues
  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= CNT_W'(DEPTH));
  a_express_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    express_count <= EXPRESS_CNT_W'(EXPRESS_DEPTH));

  // Only COMMANDs use the express lane
  a_express_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_valid && push_express |-> push_data.kind == BE_COMMAND);

  // A push always finds room, because the tracker checks it at entry
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready);

  // An express COMMAND never leaves ahead of a queued message of its own tag, such as the
  // XFER_DONE of the tag's previous command. ABORT messages carry no tag.
  logic [(1<<TAG_W)-1:0][CNT_W-1:0] tag_queued_q;
  logic queue_push_seen;
  logic queue_pop_seen;

  assign queue_push_seen = push_valid && push_ready && !push_express && (push_data.kind != BE_ABORT);
  assign queue_pop_seen = be_cmd_valid && be_cmd_ready && !take_express &&
      (be_cmd.kind != BE_ABORT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_queued_q <= '0;
    end else begin
      if (queue_push_seen) begin
        tag_queued_q[push_data.tag] <= tag_queued_q[push_data.tag] + 1'b1 -
            CNT_W'(queue_pop_seen && (be_cmd.tag == push_data.tag));
      end
      if (queue_pop_seen && !(queue_push_seen && (be_cmd.tag == push_data.tag))) begin
        tag_queued_q[be_cmd.tag] <= tag_queued_q[be_cmd.tag] - 1'b1;
      end
    end
  end

  a_express_after_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_cmd_valid && be_cmd_ready && take_express |-> tag_queued_q[be_cmd.tag] == '0);

  // A message offered to the back end stays until taken
  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_cmd_valid && !be_cmd_ready |=> be_cmd_valid && $stable(
      be_cmd
  ) && $stable(
      take_express
  ));

  // Nothing is offered with both queues empty
  a_offer_has_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_cmd_valid |-> (queue_count != '0) || (express_count != '0));

endmodule

bind bnv_track_dispatch bnv_track_dispatch_sva #(
    .DEPTH(DEPTH),
    .EXPRESS_DEPTH(EXPRESS_DEPTH)
) u_bnv_track_dispatch_sva (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(push_valid),
    .push_express(push_express),
    .push_ready(push_ready),
    .push_data(push_data),
    .queue_count(queue_count),
    .express_count(express_count),
    .be_cmd_valid(be_cmd_valid),
    .be_cmd_ready(be_cmd_ready),
    .be_cmd(be_cmd),
    .take_express(take_express)
);
