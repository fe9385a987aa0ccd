// TLP transmit arbiter and header builder.
// A client transfer is taken into a one-entry hold register, which sends the header beat of a new
// TLP and then its payload beats into the output register. Register completions win, then CQE and
// MSI-X writes, then fetch, PRP, DMA read and DMA write in turn, and a started TLP keeps the port
// until its last transfer, so back-to-back TLPs leave without a bubble when everyone is ready.
// A request whose function has lost bus mastering, or an empty TLP from the completion engine, is
// cut as its header would enter the output register: its beats pass as bubbles and its
// translation is released in order. A PRP list read is reported to its client as its header
// leaves the port or one cycle after it is cut, so the PRP engine knows when the read has gone.
module bnv_pcie_tx
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC
) (
    input logic clk,
    input logic rst_n,
    input logic regs_tx_valid,
    output logic regs_tx_ready,
    input tx_hdr_t regs_tx_hdr,
    input logic [TLP_W-1:0] regs_tx_data,
    input logic regs_tx_last,
    input logic cpl_tx_valid,
    output logic cpl_tx_ready,
    input tx_hdr_t cpl_tx_hdr,
    input logic [TLP_W-1:0] cpl_tx_data,
    input logic cpl_tx_last,
    input logic cpl_tx_null,
    input logic fetch_tx_valid,
    output logic fetch_tx_ready,
    input tx_hdr_t fetch_tx_hdr,
    input logic [TLP_W-1:0] fetch_tx_data,
    input logic fetch_tx_last,
    input logic prp_tx_valid,
    output logic prp_tx_ready,
    input tx_hdr_t prp_tx_hdr,
    input logic [TLP_W-1:0] prp_tx_data,
    input logic prp_tx_last,
    input logic dma_tx_rd_valid,
    output logic dma_tx_rd_ready,
    input tx_hdr_t dma_tx_rd_hdr,
    input logic [TLP_W-1:0] dma_tx_rd_data,
    input logic dma_tx_rd_last,
    input logic dma_tx_wr_valid,
    output logic dma_tx_wr_ready,
    input tx_hdr_t dma_tx_wr_hdr,
    input logic [TLP_W-1:0] dma_tx_wr_data,
    input logic dma_tx_wr_last,
    output logic pcie_tx_valid,
    input logic pcie_tx_ready,
    output logic [TLP_W-1:0] pcie_tx_data,
    output logic pcie_tx_sop,
    output logic pcie_tx_eop,
    output logic [TLP_DW-1:0] pcie_tx_dw_en,
    output logic tx_atc_rel_valid,
    output epoch_rel_t tx_atc_rel,
    output logic tx_rd_drop_valid,
    output logic [7:0] tx_rd_drop_tag,
    output logic tx_dma_wr_hdr_valid,
    output logic tx_dma_wr_hdr_cut,
    output logic tx_prp_hdr_valid,
    input logic [NUM_FUNC-1:0] fn_bme,
    input logic [NUM_FUNC-1:0][15:0] fn_rid
);

  localparam int unsigned NUM_CLIENT = 6;
  localparam int unsigned CLIENT_W = 3;
  localparam int unsigned NUM_RR = 4;
  localparam int unsigned RR_W = 2;
  localparam int unsigned LEN_W = 11;

  // Client numbering, priority clients first
  localparam logic [CLIENT_W-1:0] CLIENT_REGS = 3'd0;
  localparam logic [CLIENT_W-1:0] CLIENT_CPL = 3'd1;
  localparam logic [CLIENT_W-1:0] CLIENT_RR_BASE = 3'd2;
  localparam logic [CLIENT_W-1:0] CLIENT_PRP = 3'd3;
  localparam logic [CLIENT_W-1:0] CLIENT_DMA_WR = 3'd5;

  localparam logic [2:0] FMT_3DW = 3'b000;
  localparam logic [2:0] FMT_4DW = 3'b001;
  localparam logic [2:0] FMT_3DW_DATA = 3'b010;
  localparam logic [2:0] FMT_4DW_DATA = 3'b011;
  localparam logic [4:0] TYPE_MEM = 5'b00000;
  localparam logic [4:0] TYPE_CPL = 5'b01010;
  localparam logic [1:0] AT_TRANSLATED = 2'b10;
  localparam logic [TLP_DW-1:0] DW_EN_3DW = 16'h0007;
  localparam logic [TLP_DW-1:0] DW_EN_4DW = 16'h000f;

  // Client inputs as arrays
  logic [NUM_CLIENT-1:0] client_valid;
  tx_hdr_t [NUM_CLIENT-1:0] client_hdr;
  logic [NUM_CLIENT-1:0][TLP_W-1:0] client_data;
  logic [NUM_CLIENT-1:0] client_last;
  logic [NUM_CLIENT-1:0] client_ready;

  logic run_q;
  logic [NUM_FUNC-1:0] bme_q;

  // Arbitration
  logic lock_q;
  logic [CLIENT_W-1:0] owner_q;
  logic [RR_W-1:0] rr_next_q;
  logic [NUM_RR-1:0] rr_valid;
  logic rr_found;
  logic [RR_W-1:0] rr_pick;
  logic pick_found;
  logic [CLIENT_W-1:0] pick;
  logic [CLIENT_W-1:0] grant;
  logic grant_valid;
  logic grant_take;
  logic grant_start;

  // Hold register, one client transfer
  logic hold_valid_q;
  logic hold_start_q;
  logic hold_hdr_sent_q;
  tx_hdr_t hold_hdr_q;
  logic [TLP_W-1:0] hold_data_q;
  logic hold_last_q;
  logic hold_null_q;
  logic hold_request;
  logic cut_start;
  logic cut_beat;
  logic cut_tlp_q;
  logic hold_free;
  logic hold_load;
  logic hold_has_payload;
  logic hold_emit_hdr;

  // Output register
  logic out_load;
  logic out_sop_d;
  logic out_eop_d;
  logic [TLP_W-1:0] out_data_d;
  logic [TLP_DW-1:0] out_dw_en_d;
  logic out_rel_d;
  logic out_rel_q;
  logic out_cut_eop_q;
  logic out_prp_hdr_q;
  epoch_rel_t out_rel_info_d;
  epoch_rel_t out_rel_info_q;

  // Payload dwords still to send in the TLP on the port
  logic [LEN_W-1:0] remain_q;
  logic [LEN_W-1:0] remain_d;
  logic remain_en;
  logic [LEN_W-1:0] hdr_len_total;

  // Header build
  logic [15:0] hdr_rid;
  logic hdr_four_dw;
  logic [2:0] hdr_fmt;
  logic [4:0] hdr_type;
  logic [31:0] hdr_dw0;
  logic [31:0] hdr_dw1;
  logic [31:0] hdr_dw2;
  logic [31:0] hdr_dw3;
  logic [TLP_W-1:0] hdr_beat;
  logic [TLP_DW-1:0] hdr_dw_en;

  assign client_valid = {
    dma_tx_wr_valid, dma_tx_rd_valid, prp_tx_valid, fetch_tx_valid, cpl_tx_valid, regs_tx_valid
  };
  assign client_hdr = {
    dma_tx_wr_hdr, dma_tx_rd_hdr, prp_tx_hdr, fetch_tx_hdr, cpl_tx_hdr, regs_tx_hdr
  };
  assign client_data = {
    dma_tx_wr_data, dma_tx_rd_data, prp_tx_data, fetch_tx_data, cpl_tx_data, regs_tx_data
  };
  assign client_last = {
    dma_tx_wr_last, dma_tx_rd_last, prp_tx_last, fetch_tx_last, cpl_tx_last, regs_tx_last
  };
  assign regs_tx_ready = client_ready[0];
  assign cpl_tx_ready = client_ready[1];
  assign fetch_tx_ready = client_ready[2];
  assign prp_tx_ready = client_ready[3];
  assign dma_tx_rd_ready = client_ready[4];
  assign dma_tx_wr_ready = client_ready[5];

  // Round robin among the four bulk clients
  assign rr_valid = client_valid[NUM_CLIENT-1:2];

  always_comb begin
    logic [RR_W-1:0] index;
    rr_found = 1'b0;
    rr_pick  = '0;
    for (int unsigned step = 0; step < NUM_RR; step++) begin
      index = rr_next_q + RR_W'(step);
      if (!rr_found && rr_valid[index]) begin
        rr_found = 1'b1;
        rr_pick  = index;
      end
    end
  end

  always_comb begin
    pick_found = 1'b1;
    if (client_valid[CLIENT_REGS]) begin
      pick = CLIENT_REGS;
    end else if (client_valid[CLIENT_CPL]) begin
      pick = CLIENT_CPL;
    end else begin
      pick = CLIENT_RR_BASE + CLIENT_W'(rr_pick);
      pick_found = rr_found;
    end
  end

  assign grant = lock_q ? owner_q : pick;
  assign grant_valid = lock_q ? client_valid[owner_q] : pick_found;

  // Hold register moves on when the output register takes its last beat
  assign hold_has_payload = (hold_hdr_q.kind == TX_MWR) || (hold_hdr_q.kind == TX_CPLD);
  assign hold_emit_hdr = hold_start_q && !hold_hdr_sent_q;
  assign out_load = hold_valid_q && (!pcie_tx_valid || pcie_tx_ready);
  assign hold_free = !hold_valid_q || (out_load && !(hold_emit_hdr && hold_has_payload));
  assign grant_take = run_q && grant_valid && hold_free;
  assign grant_start = grant_take && !lock_q;
  assign hold_load = grant_take;

  always_comb begin
    client_ready = '0;
    client_ready[grant] = grant_take;
  end

  // Run flag and sampled bus master enables
  bnv_run_bme #(
      .NUM_FUNC(NUM_FUNC)
  ) u_run_bme (
      .clk(clk),
      .rst_n(rst_n),
      .fn_bme(fn_bme),
      .run_q(run_q),
      .bme_q(bme_q)
  );

  // Arbitration state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
      owner_q <= '0;
      rr_next_q <= '0;
    end else begin
      if (grant_take) begin
        lock_q  <= !client_last[grant];
        owner_q <= grant;
      end
      if (grant_start && (grant >= CLIENT_RR_BASE)) begin
        rr_next_q <= RR_W'(grant - CLIENT_RR_BASE) + 1'b1;
      end
    end
  end

  // Hold register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_start_q <= 1'b0;
      hold_hdr_sent_q <= 1'b0;
    end else begin
      if (hold_load) begin
        hold_valid_q <= 1'b1;
        hold_start_q <= !lock_q;
        hold_hdr_sent_q <= 1'b0;
      end else if (hold_free) begin
        hold_valid_q <= 1'b0;
      end else if (out_load && hold_emit_hdr) begin
        hold_hdr_sent_q <= 1'b1;
      end
    end
  end

  // The header rides with the first transfer only, so later transfers keep it
  always_ff @(posedge clk) begin
    if (grant_start) begin
      hold_hdr_q <= client_hdr[grant];
      hold_null_q <= (grant == CLIENT_CPL) && cpl_tx_null;
    end
    if (hold_load) begin
      hold_data_q <= client_data[grant];
      hold_last_q <= client_last[grant];
    end
  end

  // Header fields
  assign hdr_rid = fn_rid[hold_hdr_q.func];
  assign hdr_four_dw = (hold_hdr_q.addr[63:32] != 32'd0) &&
      ((hold_hdr_q.kind == TX_MRD) || (hold_hdr_q.kind == TX_MWR));

  always_comb begin
    hdr_type = TYPE_CPL;
    hdr_fmt  = FMT_3DW;
    case (hold_hdr_q.kind)
      TX_MRD: begin
        hdr_fmt  = hdr_four_dw ? FMT_4DW : FMT_3DW;
        hdr_type = TYPE_MEM;
      end
      TX_MWR: begin
        hdr_fmt  = hdr_four_dw ? FMT_4DW_DATA : FMT_3DW_DATA;
        hdr_type = TYPE_MEM;
      end
      TX_CPLD: hdr_fmt = FMT_3DW_DATA;
      TX_CPL:  hdr_fmt = FMT_3DW;
      default: begin
      end
    endcase
  end

  always_comb begin
    hdr_dw0 = '0;
    hdr_dw0[31:29] = hdr_fmt;
    hdr_dw0[28:24] = hdr_type;
    if (hold_hdr_q.kind != TX_CPL) begin
      hdr_dw0[9:0] = hold_hdr_q.len_dw;
    end
    if (hold_hdr_q.at && (hdr_type == TYPE_MEM)) begin
      hdr_dw0[11:10] = AT_TRANSLATED;
    end

    if (hdr_type == TYPE_MEM) begin
      hdr_dw1 = {hdr_rid, hold_hdr_q.tag, hold_hdr_q.last_be, hold_hdr_q.first_be};
    end else begin
      hdr_dw1 = {hdr_rid, hold_hdr_q.cpl_status, 1'b0, hold_hdr_q.byte_count};
    end

    if (hdr_type == TYPE_CPL) begin
      hdr_dw2 = {hold_hdr_q.req_id, hold_hdr_q.tag, 1'b0, hold_hdr_q.lower_addr};
      hdr_dw3 = '0;
    end else if (hdr_four_dw) begin
      hdr_dw2 = hold_hdr_q.addr[63:32];
      hdr_dw3 = {hold_hdr_q.addr[31:2], 2'b00};
    end else begin
      hdr_dw2 = {hold_hdr_q.addr[31:2], 2'b00};
      hdr_dw3 = '0;
    end
  end

  assign hdr_beat = {{(TLP_W - 128) {1'b0}}, hdr_dw3, hdr_dw2, hdr_dw1, hdr_dw0};
  assign hdr_dw_en = hdr_four_dw ? DW_EN_4DW : DW_EN_3DW;

  // Length 0 encodes 1024 dwords
  assign hdr_len_total = (hold_hdr_q.len_dw == 10'd0) ? LEN_W'(1024) : LEN_W'(hold_hdr_q.len_dw);

  // Bus master cutoff, decided when the header beat would enter the output register
  assign hold_request = (hold_hdr_q.kind == TX_MRD) || (hold_hdr_q.kind == TX_MWR);
  assign cut_start = hold_null_q || (hold_request && !bme_q[hold_hdr_q.func]);
  assign cut_beat = hold_emit_hdr ? cut_start : cut_tlp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_tlp_q <= 1'b0;
    end else if (out_load) begin
      cut_tlp_q <= cut_beat && !out_eop_d;
    end
  end

  // A cut MRd is reported by tag, so its owner ends the read at once instead of timing out
  assign tx_rd_drop_valid = out_load && hold_emit_hdr && cut_start && !hold_null_q &&
      (hold_hdr_q.kind == TX_MRD);
  assign tx_rd_drop_tag = hold_hdr_q.tag;

  // Every DMA MWr reports whether its header was sent or cut, so the DMA engine ends its transfer
  // only once the cutoff has been decided
  assign tx_dma_wr_hdr_valid = out_load && hold_emit_hdr && (owner_q == CLIENT_DMA_WR);
  assign tx_dma_wr_hdr_cut = cut_start;

  // A PRP header, sent or cut, in the output register. A cut one leaves a bubble there, so its
  // report in the next cycle never meets a header on the port.
  assign tx_prp_hdr_valid = out_prp_hdr_q && (!pcie_tx_valid || pcie_tx_ready);

  // Next beat for the output register
  always_comb begin
    out_sop_d = 1'b0;
    out_eop_d = hold_last_q;
    out_data_d = hold_data_q;
    out_dw_en_d = '0;
    remain_en = 1'b0;
    remain_d = remain_q;
    if (hold_emit_hdr) begin
      out_sop_d = 1'b1;
      out_eop_d = !hold_has_payload;
      out_data_d = hdr_beat;
      out_dw_en_d = hdr_dw_en;
      remain_en = 1'b1;
      remain_d = hdr_len_total;
    end else begin
      remain_en = 1'b1;
      if (remain_q >= LEN_W'(TLP_DW)) begin
        out_dw_en_d = '1;
        remain_d = remain_q - LEN_W'(TLP_DW);
      end else begin
        out_dw_en_d = TLP_DW'((17'd1 << remain_q) - 17'd1);
        remain_d = '0;
      end
    end
    out_rel_d = out_eop_d && hold_hdr_q.epoch_release;
    out_rel_info_d.func = hold_hdr_q.func;
    out_rel_info_d.epoch = hold_hdr_q.epoch;
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pcie_tx_valid <= 1'b0;
      pcie_tx_sop <= 1'b0;
      pcie_tx_eop <= 1'b0;
      out_rel_q <= 1'b0;
      out_cut_eop_q <= 1'b0;
      out_prp_hdr_q <= 1'b0;
      remain_q <= '0;
    end else begin
      out_cut_eop_q <= out_load && cut_beat && out_eop_d;
      if (out_load) begin
        pcie_tx_valid <= !cut_beat;
        pcie_tx_sop <= out_sop_d && !cut_beat;
        pcie_tx_eop <= out_eop_d && !cut_beat;
        out_rel_q <= out_rel_d;
      end else if (pcie_tx_ready) begin
        pcie_tx_valid <= 1'b0;
      end
      if (out_load) begin
        out_prp_hdr_q <= hold_emit_hdr && (owner_q == CLIENT_PRP);
      end else if (tx_prp_hdr_valid) begin
        out_prp_hdr_q <= 1'b0;
      end
      if (out_load && remain_en) begin
        remain_q <= remain_d;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      pcie_tx_data   <= out_data_d;
      pcie_tx_dw_en  <= out_dw_en_d;
      out_rel_info_q <= out_rel_info_d;
    end
  end

  // Epoch release as the closing beat leaves, or one cycle after a cut TLP's last beat
  assign tx_atc_rel_valid = ((pcie_tx_valid && pcie_tx_ready && pcie_tx_eop) || out_cut_eop_q) &&
      out_rel_q;
  assign tx_atc_rel = out_rel_info_q;

endmodule
