// Bound checker for the address translation cache
module bnv_atc_sva
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned NUM_CLIENT = 4,
    parameter int unsigned CLIENT_W = 2,
    parameter int unsigned ID_W = 6,
    parameter int unsigned MSHR_FN_CAP = 8,
    parameter int unsigned RSP_CNT_W = 7,
    localparam int unsigned NUM_WAITER = NUM_CLIENT << ID_W
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CLIENT-1:0] client_valid,
    input logic [NUM_CLIENT-1:0] client_ready,
    input atc_req_t [NUM_CLIENT-1:0] client_req,
    input logic ats_req_valid,
    input logic ats_req_ready,
    input ats_req_t ats_req,
    input logic ats_in_valid,
    input logic ats_in_ready,
    // Only the invalidation fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input ats_in_t ats_in,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ats_cpl_valid,
    input logic ats_cpl_ready,
    input ats_cpl_t ats_cpl,
    input logic rsp_valid,
    input logic [MSHR_W-1:0] rsp_idx,
    input logic [NUM_MSHR-1:0][1:0] mshr_state_q,
    input logic [NUM_MSHR-1:0][FUNC_W-1:0] mshr_func,
    input logic [$clog2(NUM_MSHR+1)-1:0] mshr_free_q,
    input logic [NUM_FUNC-1:0][$clog2(MSHR_FN_CAP+1)-1:0] fn_mshr_q,
    input logic [NUM_FUNC-1:0][CLIENT_W+ID_W:0] fn_park_q,
    input logic [NUM_WAITER-1:0][2:0] waiter_state_q,
    input logic p1_deliver,
    input logic [CLIENT_W-1:0] p1_client,
    input logic p1_add_waiter,
    input logic wait_deliver_valid,
    input logic [CLIENT_W-1:0] wait_deliver_client,
    input logic inval_overflow,
    input logic p1_active,
    input logic p1_lookup,
    input logic [ATC_WAYS-1:0] p1_tag_match,
    input logic [NUM_MSHR-1:0] mshr_match,
    input logic [ATC_WAYS-1:0] way_wr_en,
    input logic [$clog2(ATC_SETS)-1:0] fill_set,
    input logic [$clog2(ATC_SETS)-1:0] p1_set,
    input logic p1_hit,
    input logic [$clog2(ATC_WAYS)-1:0] p1_hit_index,
    input logic [3:0] p1_cgen,
    input logic [3:0] p1_cgen_ref,
    input logic [NUM_INV-1:0][2:0] inval_state_q,
    input logic [NUM_INV-1:0] inval_rsp_clear,
    input logic [RSP_CNT_W-1:0] rsp_in_count,
    input logic [RSP_CNT_W-1:0] rsp_out_count
);

  logic reset_seen;

  bnv_sva_reset u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen)
  );

  // Handshakes
  for (genvar c = 0; c < NUM_CLIENT; c++) begin : g_client
    assert property (@(posedge clk) disable iff (!rst_n)
      client_valid[c] && !client_ready[c] |=> client_valid[c] && $stable(
        client_req[c]
    ))
    else $error("translation request %0d changed before it was taken", c);

    // Each request id owns a waiter entry, which must be free when the request is taken
    assert property (@(posedge clk) disable iff (!rst_n)
      client_valid[c] && client_ready[c] |->
        (client_req[c].id < (1 << ID_W)) &&
        (waiter_state_q[(c << ID_W) + int'(client_req[c].id[ID_W-1:0])] == 3'd0))
    else $error("translation request %0d reused a busy or out-of-range id", c);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    ats_req_valid && !ats_req_ready |=> ats_req_valid && $stable(
      ats_req
  ))
  else $error("ATS request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
    ats_cpl_valid && !ats_cpl_ready |=> ats_cpl_valid && $stable(
      ats_cpl
  ))
  else $error("invalidation completion changed before it was taken");

  // The ATS stream is never stalled from the second cycle out of reset
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) out_of_reset_q |-> ats_in_ready)
  else $error("ATS stream not ready outside reset");

  assert property (@(posedge clk) !rst_n && reset_seen |-> !ats_in_ready)
  else $error("ATS stream ready in reset");

  assert property (@(posedge clk) disable iff (!rst_n) !inval_overflow)
  else $error("more than 32 invalidations outstanding");

  // Only the response register lies between the two counts, so with the counts equal every
  // waiting invalidation is past the responses that arrived before it
  for (genvar i = 0; i < NUM_INV; i++) begin : g_inval
    assert property (@(posedge clk) disable iff (!rst_n)
      (rsp_in_count == rsp_out_count) && (inval_state_q[i] == 3'd1) |-> inval_rsp_clear[i])
    else $error("invalidation %0d waits for responses that have passed", i);
  end

  // Completions of one function leave in arrival order
  int inval_seq[NUM_INV];
  int fn_inval_in[NUM_FUNC];
  int fn_inval_out[NUM_FUNC];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        fn_inval_in[f]  <= 0;
        fn_inval_out[f] <= 0;
      end
    end else begin
      if (ats_in_valid && ats_in_ready && ats_in.inval) begin
        inval_seq[ats_in.id] <= fn_inval_in[ats_in.func];
        fn_inval_in[ats_in.func] <= fn_inval_in[ats_in.func] + 1;
      end
      if (ats_cpl_valid && ats_cpl_ready) begin
        assert (inval_seq[ats_cpl.id] == fn_inval_out[ats_cpl.func])
        else
          $error(
              "invalidation %0d of function %0d completed ahead of an older one",
              ats_cpl.id,
              ats_cpl.func
          );
        fn_inval_out[ats_cpl.func] <= fn_inval_out[ats_cpl.func] + 1;
      end
    end
  end

  // Responses only for requests that were sent
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> mshr_state_q[rsp_idx] == 2'd2)
  else $error("translation response for an MSHR that is not waiting");

  // The generation registered in p0 matches the flops in p1
  assert property (@(posedge clk) disable iff (!rst_n) p1_active |-> (p1_cgen == p1_cgen_ref))
  else $error("p1 compared against a stale generation");

  // A hit is only ever on a way written since reset, because the way RAMs power up random
  logic [ATC_SETS-1:0][ATC_WAYS-1:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      for (int w = 0; w < ATC_WAYS; w++) begin
        if (way_wr_en[w]) written_q[fill_set][w] <= 1'b1;
      end
    end
  end

  // Fills choose their way without reading the tags, so a set never holds one page twice
  assert property (@(posedge clk) disable iff (!rst_n) p1_lookup |-> $onehot0(p1_tag_match))
  else $error("page cached in two ways of set %0d", p1_set);

  // At most one open MSHR per page, so the MSHR answer can be taken one-hot
  assert property (@(posedge clk) disable iff (!rst_n) p1_lookup |-> $onehot0(mshr_match))
  else $error("page open in two MSHRs");

  // A fill writes exactly one way
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(way_wr_en))
  else $error("fill wrote more than one way");

  assert property (@(posedge clk) disable iff (!rst_n) p1_hit |-> written_q[p1_set][p1_hit_index])
  else $error("hit on a way never written since reset");

  // A lookup is delivered at once or waits, never both
  assert property (@(posedge clk) disable iff (!rst_n) !(p1_deliver && p1_add_waiter))
  else $error("lookup both delivered and queued");

  // One delivery per client port and cycle
  assert property (@(posedge clk) disable iff (!rst_n)
    !(p1_deliver && wait_deliver_valid && (p1_client == wait_deliver_client)))
  else $error("waiter and lookup delivered to one client in one cycle");

  // Counters match the entries, and no function holds more than its MSHR share
  always_comb begin
    int free_mshrs;
    int parked;
    int parked_count;
    int held[NUM_FUNC];
    free_mshrs = 0;
    parked = 0;
    parked_count = 0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      held[f] = 0;
      parked_count += int'(fn_park_q[f]);
    end
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (mshr_state_q[m] == 2'd0) free_mshrs++;
      else held[mshr_func[m]]++;
    end
    for (int i = 0; i < NUM_WAITER; i++) begin
      if ((waiter_state_q[i] == 3'd1) || (waiter_state_q[i] == 3'd2)) parked++;
    end
    if (rst_n && reset_seen) begin
      assert (free_mshrs == int'(mshr_free_q))
      else $error("free MSHR count out of step");
      assert (parked == parked_count)
      else $error("parked miss count out of step");
      for (int f = 0; f < NUM_FUNC; f++) begin
        assert ((held[f] == int'(fn_mshr_q[f])) && (held[f] <= MSHR_FN_CAP))
        else $error("function %0d holds %0d MSHRs, counted %0d", f, held[f], fn_mshr_q[f]);
      end
    end
  end

endmodule

bind bnv_atc bnv_atc_sva #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_CLIENT(NUM_CLIENT),
    .CLIENT_W(CLIENT_W),
    .ID_W(ID_W),
    .MSHR_FN_CAP(MSHR_FN_CAP),
    .RSP_CNT_W(RSP_CNT_W)
) u_bnv_atc_sva (
    .clk(clk),
    .rst_n(rst_n),
    .client_valid(client_valid),
    .client_ready(client_ready),
    .client_req(client_req),
    .ats_req_valid(ats_req_valid),
    .ats_req_ready(ats_req_ready),
    .ats_req(ats_req),
    .ats_in_valid(ats_in_valid),
    .ats_in_ready(ats_in_ready),
    .ats_in(ats_in),
    .ats_cpl_valid(ats_cpl_valid),
    .ats_cpl_ready(ats_cpl_ready),
    .ats_cpl(ats_cpl),
    .rsp_valid(u_miss.rsp_valid),
    .rsp_idx(u_miss.rsp_idx),
    .mshr_state_q(u_miss.mshr_state_q),
    .mshr_func(u_miss.mshr_func),
    .mshr_free_q(u_miss.mshr_free_q),
    .fn_mshr_q(u_miss.fn_mshr_q),
    .fn_park_q(u_miss.fn_park_q),
    .waiter_state_q(u_miss.waiter_state_q),
    .p1_deliver(p1_deliver),
    .p1_client(p1_client_q),
    .p1_add_waiter(u_miss.attach || u_miss.park),
    .wait_deliver_valid(wait_deliver_valid),
    .wait_deliver_client(wait_deliver_client),
    .inval_overflow(inval_overflow),
    .p1_active(p1_op_q != OP_NONE),
    .p1_lookup(p1_lookup),
    .p1_tag_match(p1_tag_match),
    .mshr_match(u_miss.mshr_match),
    .way_wr_en(way_wr_en),
    .fill_set(fill_set),
    .p1_set(p1_set_q),
    .p1_hit(p1_hit),
    .p1_hit_index(p1_hit_index),
    .p1_cgen(p1_cgen_q),
    .p1_cgen_ref(cgen_q[p1_req_q.func]),
    .inval_state_q(u_inval.state_q),
    .inval_rsp_clear(u_inval.rsp_clear),
    .rsp_in_count(rsp_in_count),
    .rsp_out_count(rsp_out_count)
);
