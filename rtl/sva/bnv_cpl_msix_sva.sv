// Bound checker for the MSI-X engine of the completion unit
module bnv_cpl_msix_sva
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64
) (
    input logic clk,
    input logic rst_n,
    input logic req_push_valid,
    input logic req_push_ready,
    input logic out_push_valid,
    input logic out_push_ready,
    input logic msix_tx_valid,
    input logic msix_tx_ready,
    input logic [FUNC_W-1:0] msix_tx_func,
    input logic [ADDR_W-1:0] msix_tx_addr,
    input logic [31:0] msix_tx_data,
    input logic rd_check,
    input logic rd_valid,
    input logic rd_valid_ref,
    input logic mask_check,
    input logic mask,
    input logic mask_ref,
    input logic scan_armed,
    input logic scan_armed_ref
);

  logic reset_seen;

  bnv_sva_reset u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen)
  );

  // Handshake to the transmit mux
  assert property (@(posedge clk) disable iff (!rst_n)
    msix_tx_valid && !msix_tx_ready |=>
      msix_tx_valid && $stable({msix_tx_func, msix_tx_addr, msix_tx_data}))
  else $error("MSI-X message changed before it was taken");

  // Room is promised before the CQE leaves, so neither queue is ever pushed while full
  assert property (@(posedge clk) disable iff (!rst_n) req_push_valid |-> req_push_ready)
  else $error("MSI-X request pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) out_push_valid |-> out_push_ready)
  else $error("MSI-X message pushed into a full queue");

  // Lookups taken a cycle early match the flops they stand for
  assert property (@(posedge clk) disable iff (!rst_n) rd_check |-> rd_valid == rd_valid_ref)
  else $error("MSI-X entry valid bit taken with the read is stale");

  assert property (@(posedge clk) disable iff (!rst_n) mask_check |-> mask == mask_ref)
  else $error("MSI-X vector mask taken with the read is stale");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) scan_armed == scan_armed_ref)
  else $error("coalescing scan saw a stale armed bit");

endmodule

bind bnv_cpl_msix bnv_cpl_msix_sva #(
    .NUM_FUNC(NUM_FUNC)
) u_bnv_cpl_msix_sva (
    .clk(clk),
    .rst_n(rst_n),
    .req_push_valid(cqe_valid_q && !coal_req),
    .req_push_ready(req_push_ready),
    .out_push_valid(msg_send_r1),
    .out_push_ready(out_push_ready),
    .msix_tx_valid(msix_tx_valid),
    .msix_tx_ready(msix_tx_ready),
    .msix_tx_func(msix_tx_func),
    .msix_tx_addr(msix_tx_addr),
    .msix_tx_data(msix_tx_data),
    .rd_check((host_valid_m1 && host_is_table_m1) || msg_valid_r1),
    .rd_valid(rd_valid_q),
    .rd_valid_ref(entry_valid_q[fwd_rd_addr_q]),
    .mask_check(msg_valid_r1),
    .mask(msg_vec_mask_r1),
    .mask_ref(vec_mask_q[msg_req_r1.func][msg_req_r1.vector]),
    .scan_armed(c1_armed_q),
    .scan_armed_ref(armed_q[c1_index_q>>VEC_W][VEC_W'(c1_index_q)])
);
