// Bound checks for the DMA engine's translation ids and park store
module bnv_dma_park_sva
  import bnv_pkg::*;
#(
    parameter  int unsigned NUM_ID = 64,
    localparam int unsigned ID_W   = $clog2(NUM_ID)
) (
    input logic clk,
    input logic rst_n,
    input logic id_take,
    input logic [ID_W-1:0] id_take_id,
    input logic atc_dma_rsp_valid,
    input logic [ATC_REQ_ID_W-1:0] rsp_id,
    input logic rsp_parked,
    input logic park_valid,
    input logic [ID_W-1:0] park_id,
    input logic park_room,
    input logic s0_go,
    input logic [ID_W-1:0] s0_id,
    input logic s1_q,
    input logic resume_valid,
    input logic end_valid,
    input logic rel_valid,
    input logic [NUM_ID-1:0] id_used,
    input logic [NUM_ID-1:0] parked,
    input logic [NUM_ID-1:0] answered,
    input logic [NUM_ID-1:0] ok,
    input logic [ID_W:0] park_count,
    input logic wait_underflow
);

  localparam int unsigned PARK_LIMIT = NUM_ID - NUM_XCTX;

  // An id is taken only while free, and an answer comes only for an id in use
  assert property (@(posedge clk) disable iff (!rst_n) id_take |-> !id_used[id_take_id]);
  assert property (@(posedge clk) disable iff (!rst_n)
    atc_dma_rsp_valid |-> (rsp_id < ATC_REQ_ID_W'(NUM_ID)) && id_used[rsp_id[ID_W-1:0]]);

  // A parked entry is answered at most once, and only an id in use is parked, once
  assert property (@(posedge clk) disable iff (!rst_n) rsp_parked |-> !answered[rsp_id[ID_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n)
    park_valid |-> park_room && id_used[park_id] && !parked[park_id]);
  assert property (@(posedge clk) disable iff (!rst_n) answered == (answered & parked));
  assert property (@(posedge clk) disable iff (!rst_n) ok == (ok & answered));
  assert property (@(posedge clk) disable iff (!rst_n) parked == (parked & id_used));

  // The store never holds more than its share of the ids, so a context always finds a free one
  logic [ID_W:0] parked_count;
  assign parked_count = (ID_W + 1)'($countones(parked));
  assert property (@(posedge clk) disable iff (!rst_n)
    (park_count <= (ID_W + 1)'(PARK_LIMIT)) && (park_count == parked_count));

  // Only an answered entry leaves, one at a time, and its end waits for the last to be taken
  assert property (@(posedge clk) disable iff (!rst_n) s0_go |-> parked[s0_id] && answered[s0_id]);
  assert property (@(posedge clk) disable iff (!rst_n) s0_go |-> !s1_q && !end_valid && !rel_valid);
  assert property (@(posedge clk) disable iff (!rst_n) resume_valid |-> s1_q);

  // The count of unanswered parked transfers per function never wraps
  assert property (@(posedge clk) disable iff (!rst_n) !wait_underflow);

endmodule

bind bnv_dma_park bnv_dma_park_sva #(
    .NUM_ID(NUM_ID)
) u_bnv_dma_park_sva (
    .clk(clk),
    .rst_n(rst_n),
    .id_take(id_take),
    .id_take_id(id_take_id),
    .atc_dma_rsp_valid(atc_dma_rsp_valid),
    .rsp_id(atc_dma_rsp.id),
    .rsp_parked(rsp_parked),
    .park_valid(park_valid),
    .park_id(park_id),
    .park_room(park_room),
    .s0_go(s0_go),
    .s0_id(s0_id),
    .s1_q(s1_q),
    .resume_valid(resume_valid),
    .end_valid(end_valid_q),
    .rel_valid(rel_valid_q),
    .id_used(id_used_q),
    .parked(parked_q),
    .answered(answered_q),
    .ok(ok_q),
    .park_count(park_count_q),
    .wait_underflow(rsp_parked && (fn_wait_q[func_q[rsp_id][FUNC_IDX_W-1:0]] == '0))
);
