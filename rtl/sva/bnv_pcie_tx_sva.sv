// Checker for the TLP transmit arbiter
module bnv_pcie_tx_sva
  import bnv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [5:0] client_valid,
    input logic [5:0] client_ready,
    input tx_hdr_t [5:0] client_hdr,
    input logic [5:0][TLP_W-1:0] client_data,
    input logic [5:0] client_last,
    input logic pcie_tx_valid,
    input logic pcie_tx_ready,
    input logic [TLP_W-1:0] pcie_tx_data,
    input logic pcie_tx_sop,
    input logic pcie_tx_eop,
    input logic [TLP_DW-1:0] pcie_tx_dw_en,
    input logic tx_atc_rel_valid,
    input logic [10:0] remain_q,
    input logic out_cut_eop_q,
    input logic out_load,
    input logic hold_emit_hdr,
    input logic cut_beat,
    input logic hold_request,
    input logic hold_null_q,
    input logic [FUNC_W-1:0] hold_func,
    input logic [63:0] fn_bme,
    input logic tx_rd_drop_valid,
    input logic prp_hdr_load,
    input logic tx_prp_hdr_valid
);

  logic reset_seen;

  bnv_sva_reset u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen)
  );

  logic in_tlp_q;
  logic [5:0] client_open_q;
  logic port_fire;

  assign port_fire = pcie_tx_valid && pcie_tx_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tlp_q <= 1'b0;
      client_open_q <= '0;
    end else begin
      if (port_fire) begin
        in_tlp_q <= !pcie_tx_eop;
      end
      for (int i = 0; i < 6; i++) begin
        if (client_valid[i] && client_ready[i]) begin
          client_open_q[i] <= !client_last[i];
        end
      end
    end
  end

  // Port handshake
  a_port_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pcie_tx_valid && !pcie_tx_ready |=>
                   pcie_tx_valid && $stable(
      pcie_tx_data
  ) && $stable(
      pcie_tx_sop
  ) && $stable(
      pcie_tx_eop
  ) && $stable(
      pcie_tx_dw_en
  ));

  // Framing, sop only at a TLP start and eop closes it
  a_sop_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) port_fire |-> (pcie_tx_sop == !in_tlp_q));

  a_header_dw_en :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pcie_tx_valid && pcie_tx_sop |->
                   (pcie_tx_dw_en == 16'h0007) || (pcie_tx_dw_en == 16'h000f));

  a_payload_dw_en :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pcie_tx_valid && !pcie_tx_sop |->
                   (pcie_tx_dw_en != '0) && ((pcie_tx_dw_en & (pcie_tx_dw_en + 1'b1)) == '0));

  // The client's last transfer matches the header length
  a_eop_at_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pcie_tx_valid && !pcie_tx_sop |-> (pcie_tx_eop == (remain_q == '0)));

  a_release_at_eop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_atc_rel_valid |-> (port_fire && pcie_tx_eop) || out_cut_eop_q);

  // Bus master cutoff: count the cycles each function has had bus mastering low, and no request
  // header enters the output register two cycles or more after the fall
  int bme_low_cycles[64];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (bme_low_cycles[f]) bme_low_cycles[f] <= 0;
    end else begin
      foreach (bme_low_cycles[f]) begin
        bme_low_cycles[f] <= fn_bme[f] ? 0 : ((bme_low_cycles[f] < 100) ? bme_low_cycles[f] + 1 : 100);
      end
    end
  end

  a_cutoff :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_load && hold_emit_hdr && hold_request && !cut_beat |->
                   bme_low_cycles[hold_func] < 2)
  else $error("request of function %0d started after bus mastering fell", hold_func);

  a_null_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_load && hold_emit_hdr && hold_null_q |-> cut_beat);

  // At most one client moves per cycle, and a started TLP keeps the port
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(client_ready));

  for (genvar i = 0; i < 6; i++) begin : g_client
    a_client_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     client_valid[i] && !client_ready[i] |=>
                     client_valid[i] && $stable(
        client_data[i]
    ) && $stable(
        client_last[i]
    ) && (client_open_q[i] || $stable(
        client_hdr[i]
    )));

    a_locked_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
                     client_open_q[i] |-> ((client_ready & ~(6'd1 << i)) == '0));
  end

  // PRP list reads: each one taken from the client is reported exactly once, in the cycle its
  // header leaves on the port or in the cycle after it is cut
  localparam int unsigned CLIENT_PRP = 3;
  logic prp_out_q;
  logic prp_cut_q;
  logic port_prp_hdr;
  logic [2:0] prp_inside_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prp_out_q <= 1'b0;
      prp_cut_q <= 1'b0;
      prp_inside_q <= '0;
    end else begin
      if (out_load) begin
        prp_out_q <= prp_hdr_load;
      end
      prp_cut_q <= prp_hdr_load && cut_beat;
      prp_inside_q <= prp_inside_q + 3'(client_valid[CLIENT_PRP] && client_ready[CLIENT_PRP]) -
          3'(tx_prp_hdr_valid);
    end
  end

  assign port_prp_hdr = port_fire && pcie_tx_sop && prp_out_q;

  a_prp_sent_reported :
  assert property (@(posedge clk) disable iff (!rst_n) port_prp_hdr |-> tx_prp_hdr_valid);

  a_prp_cut_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_cut_q |-> tx_prp_hdr_valid && !pcie_tx_valid);

  a_prp_report_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_prp_hdr_valid |-> port_prp_hdr || prp_cut_q);

  a_prp_cut_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) prp_hdr_load && cut_beat |-> tx_rd_drop_valid);

  a_prp_inside_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (prp_inside_q <= 3'd2) && (!tx_prp_hdr_valid || (prp_inside_q != '0)));

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |->
                   (client_ready == '0) && !pcie_tx_valid);

endmodule

bind bnv_pcie_tx bnv_pcie_tx_sva u_bnv_pcie_tx_sva (
    .clk(clk),
    .rst_n(rst_n),
    .client_valid(client_valid),
    .client_ready(client_ready),
    .client_hdr(client_hdr),
    .client_data(client_data),
    .client_last(client_last),
    .pcie_tx_valid(pcie_tx_valid),
    .pcie_tx_ready(pcie_tx_ready),
    .pcie_tx_data(pcie_tx_data),
    .pcie_tx_sop(pcie_tx_sop),
    .pcie_tx_eop(pcie_tx_eop),
    .pcie_tx_dw_en(pcie_tx_dw_en),
    .tx_atc_rel_valid(tx_atc_rel_valid),
    .remain_q(remain_q),
    .out_cut_eop_q(out_cut_eop_q),
    .out_load(out_load),
    .hold_emit_hdr(hold_emit_hdr),
    .cut_beat(cut_beat),
    .hold_request(hold_request),
    .hold_null_q(hold_null_q),
    .hold_func(hold_hdr_q.func),
    .fn_bme(64'(fn_bme)),
    .tx_rd_drop_valid(tx_rd_drop_valid),
    .prp_hdr_load(out_load && hold_emit_hdr && (owner_q == CLIENT_PRP)),
    .tx_prp_hdr_valid(tx_prp_hdr_valid)
);
