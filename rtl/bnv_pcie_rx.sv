// TLP receive split.
// We register each RX beat, decode the header on the sop beat and remember the route of the TLP
// until its eop. BAR0 reads and writes leave as one qword MMIO request per TLP, completion beats
// go to the owner of their read tag with the header repeated on every beat, and everything else
// is dropped with one pulse per TLP. Ready rises one cycle after reset and never drops again.
module bnv_pcie_rx
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC
) (
    input logic clk,
    input logic rst_n,
    input logic pcie_rx_valid,
    output logic pcie_rx_ready,
    input logic [TLP_W-1:0] pcie_rx_data,
    input logic pcie_rx_sop,
    input logic pcie_rx_eop,
    input logic [TLP_DW-1:0] pcie_rx_dw_en,
    input logic [FUNC_W-1:0] pcie_rx_func,
    input logic [2:0] pcie_rx_bar,
    input logic [NUM_FUNC-1:0] fn_bme,
    output logic rx_regs_mmio_valid,
    output mmio_req_t rx_regs_mmio,
    output logic rx_fetch_cpl_valid,
    output logic rx_prp_cpl_valid,
    output logic rx_dma_cpl_valid,
    output rx_cpl_t rx_cpl_beat,
    output logic rx_fw_drop_valid
);

  localparam int unsigned DROP_OWED_W = 2;
  localparam logic [2:0] CPL_CA = 3'b100;

  typedef enum logic [1:0] {
    ROUTE_DROP = 2'd0,
    ROUTE_MWR  = 2'd1,
    ROUTE_CPL  = 2'd2
  } route_e;

  typedef enum logic [1:0] {
    OWNER_FETCH = 2'd0,
    OWNER_PRP   = 2'd1,
    OWNER_DMA   = 2'd2
  } owner_e;

  // Completion header kept for the payload beats
  typedef struct packed {
    owner_e owner;
    logic [RD_TAG_W-1:0] tag;
    logic [15:0] req_id;
    logic [2:0] status;
    logic [11:0] byte_count;
    logic [6:0] lower_addr;
    logic [9:0] len_dw;
  } cpl_hdr_t;

  logic run_q;

  // Input beat register
  logic beat_valid_s0;
  logic [TLP_W-1:0] beat_data_s0;
  logic beat_sop_s0;
  logic beat_eop_s0;
  logic [TLP_DW-1:0] beat_dw_en_s0;
  logic [FUNC_W-1:0] beat_func_s0;
  // Bus master enable as the beat was taken, so the lifecycle can order a CC write against it
  logic [(1<<FUNC_W)-1:0] fn_bme_wide;
  logic beat_bme_s0;
  logic [2:0] beat_bar_s0;
  logic beat_take;

  // TLP state
  logic in_tlp_q;
  route_e route_q;
  logic cpl_first_q;
  cpl_hdr_t cpl_hdr_q;
  mmio_req_t mwr_req_q;
  logic mwr_two_dw_q;
  logic in_tlp_d;
  route_e route_d;
  logic cpl_first_d;
  logic tlp_state_en;
  logic cpl_hdr_en;
  logic mwr_req_en;

  // Header fields of the sop beat
  logic [31:0] hdr_dw0;
  logic [31:0] hdr_dw1;
  logic [31:0] hdr_dw2;
  logic [31:0] hdr_addr_lo;
  logic [7:0] hdr_fmt_type;
  logic hdr_four_dw;
  logic hdr_poisoned;
  logic hdr_poison_drop;
  logic [12:0] hdr_cpl_bytes;
  logic [12:0] hdr_cpl_payload;
  logic hdr_cpl_ends_read;
  logic [9:0] hdr_len;
  logic [3:0] hdr_first_be;
  logic [3:0] hdr_last_be;
  logic hdr_is_mrd;
  logic hdr_is_mwr;
  logic hdr_is_cpld;
  logic hdr_is_cpl;
  logic hdr_bar0;
  logic hdr_len_ok;
  logic [7:0] hdr_byte_en;
  mmio_req_t hdr_mmio;
  cpl_hdr_t hdr_cpl;

  // Decisions of this beat
  logic mmio_emit;
  mmio_req_t mmio_out;
  logic cpl_emit;
  rx_cpl_t cpl_out;
  owner_e cpl_owner;
  logic drop_now;
  logic drop_prev;
  logic [63:0] mwr_payload;
  logic mwr_payload_ok;
  logic [DROP_OWED_W-1:0] drop_owed_q;
  logic [DROP_OWED_W-1:0] drop_owed_d;
  logic [DROP_OWED_W:0] drop_total;

  assign pcie_rx_ready = run_q;
  assign beat_take = pcie_rx_valid && pcie_rx_ready;

  // Input capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      beat_valid_s0 <= 1'b0;
    end else begin
      run_q <= 1'b1;
      beat_valid_s0 <= beat_take;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      beat_data_s0  <= pcie_rx_data;
      beat_sop_s0   <= pcie_rx_sop;
      beat_eop_s0   <= pcie_rx_eop;
      beat_dw_en_s0 <= pcie_rx_dw_en;
      beat_func_s0  <= pcie_rx_func;
      beat_bar_s0   <= pcie_rx_bar;
      beat_bme_s0   <= fn_bme_wide[pcie_rx_func];
    end
  end

  assign fn_bme_wide = (1 << FUNC_W)'(fn_bme);

  // Header decode
  assign hdr_dw0 = beat_data_s0[31:0];
  assign hdr_dw1 = beat_data_s0[63:32];
  assign hdr_dw2 = beat_data_s0[95:64];
  assign hdr_fmt_type = hdr_dw0[31:24];
  assign hdr_four_dw = hdr_dw0[29];
  assign hdr_poisoned = hdr_dw0[14];
  assign hdr_len = hdr_dw0[9:0];
  assign hdr_first_be = hdr_dw1[3:0];
  assign hdr_last_be = hdr_dw1[7:4];
  assign hdr_addr_lo = hdr_four_dw ? beat_data_s0[127:96] : hdr_dw2;
  assign hdr_is_mrd = (hdr_fmt_type == TLP_MRD32) || (hdr_fmt_type == TLP_MRD64);
  assign hdr_is_mwr = (hdr_fmt_type == TLP_MWR32) || (hdr_fmt_type == TLP_MWR64);
  assign hdr_is_cpld = (hdr_fmt_type == TLP_CPLD);
  assign hdr_is_cpl = (hdr_fmt_type == TLP_CPL);
  assign hdr_bar0 = (beat_bar_s0 == 3'd0) && (32'(beat_func_s0) < NUM_FUNC);

  // One dword with Last BE zero, or two dwords in one qword with both BEs set
  assign hdr_len_ok = ((hdr_len == 10'd1) && (hdr_last_be == 4'd0)) ||
      ((hdr_len == 10'd2) && !hdr_addr_lo[2] && (hdr_first_be != 4'd0) &&
       (hdr_last_be != 4'd0));

  always_comb begin
    hdr_byte_en = 8'd0;
    if (hdr_len == 10'd2) begin
      hdr_byte_en = {hdr_last_be, hdr_first_be};
    end else if (hdr_addr_lo[2]) begin
      hdr_byte_en = {hdr_first_be, 4'd0};
    end else begin
      hdr_byte_en = {4'd0, hdr_first_be};
    end
  end

  always_comb begin
    hdr_mmio = '0;
    hdr_mmio.func = beat_func_s0;
    hdr_mmio.bme = beat_bme_s0;
    hdr_mmio.write = hdr_is_mwr;
    hdr_mmio.addr = {hdr_addr_lo[BAR_ADDR_W-1:2], 2'b00};
    hdr_mmio.byte_en = hdr_len_ok ? hdr_byte_en : 8'd0;
    hdr_mmio.req_id = hdr_dw1[31:16];
    hdr_mmio.tag = hdr_dw1[15:8];
    hdr_mmio.tc = hdr_dw0[22:20];
    hdr_mmio.attr = hdr_dw0[13:12];
    hdr_mmio.bad = !hdr_len_ok;
  end

  // Poisoned completion that carries the last bytes of its read. It goes on as Completer Abort,
  // so the read fails at once instead of waiting for its timeout. An earlier poisoned piece of a
  // split read is dropped, and the next piece then fails the owner's byte count check.
  assign hdr_cpl_bytes = (hdr_dw1[11:0] == '0) ? 13'd4096 : 13'(hdr_dw1[11:0]);
  assign hdr_cpl_payload = (hdr_len == '0) ? 13'd4096 : {1'b0, hdr_len, 2'b00};
  assign hdr_cpl_ends_read = hdr_is_cpl || (hdr_is_cpld && (hdr_cpl_bytes <= hdr_cpl_payload));
  assign hdr_poison_drop = hdr_poisoned && !hdr_cpl_ends_read;

  always_comb begin
    hdr_cpl.tag = hdr_dw2[15:8];
    hdr_cpl.req_id = hdr_dw2[31:16];
    hdr_cpl.status = hdr_poisoned ? CPL_CA : hdr_dw1[15:13];
    hdr_cpl.byte_count = hdr_dw1[11:0];
    hdr_cpl.lower_addr = hdr_dw2[6:0];
    hdr_cpl.len_dw = hdr_len;
    if (hdr_cpl.tag < RD_TAG_W'(PRP_TAG_BASE)) begin
      hdr_cpl.owner = OWNER_FETCH;
    end else if (hdr_cpl.tag < RD_TAG_W'(DATA_TAG_BASE)) begin
      hdr_cpl.owner = OWNER_PRP;
    end else begin
      hdr_cpl.owner = OWNER_DMA;
    end
  end

  // Write payload placed at its byte lanes
  always_comb begin
    mwr_payload = '0;
    if (mwr_two_dw_q) begin
      mwr_payload = beat_data_s0[63:0];
    end else if (mwr_req_q.addr[2]) begin
      mwr_payload[63:32] = beat_data_s0[31:0];
    end else begin
      mwr_payload[31:0] = beat_data_s0[31:0];
    end
  end

  assign mwr_payload_ok = beat_eop_s0 && beat_dw_en_s0[0] && (!mwr_two_dw_q || beat_dw_en_s0[1]);

  // Route decision
  always_comb begin
    in_tlp_d = in_tlp_q;
    route_d = route_q;
    cpl_first_d = cpl_first_q;
    tlp_state_en = 1'b0;
    cpl_hdr_en = 1'b0;
    mwr_req_en = 1'b0;
    mmio_emit = 1'b0;
    mmio_out = hdr_mmio;
    cpl_emit = 1'b0;
    cpl_owner = hdr_cpl.owner;
    cpl_out = '0;
    drop_now = 1'b0;
    drop_prev = 1'b0;

    if (beat_valid_s0 && beat_sop_s0) begin
      tlp_state_en = 1'b1;
      in_tlp_d = !beat_eop_s0;
      route_d = ROUTE_DROP;

      // A sop inside a TLP ends the earlier one, which is lost
      drop_prev = in_tlp_q && (route_q != ROUTE_DROP);

      if (hdr_poison_drop) begin
        drop_now = 1'b1;
      end else if (hdr_is_mrd && hdr_bar0 && beat_eop_s0) begin
        mmio_emit = 1'b1;
      end else if (hdr_is_mwr && hdr_bar0 && hdr_len_ok && !beat_eop_s0) begin
        route_d = ROUTE_MWR;
        mwr_req_en = 1'b1;
      end else if (hdr_is_cpl && beat_eop_s0) begin
        cpl_emit = 1'b1;
        cpl_out.tag = hdr_cpl.tag;
        cpl_out.req_id = hdr_cpl.req_id;
        cpl_out.status = hdr_cpl.status;
        cpl_out.byte_count = hdr_cpl.byte_count;
        cpl_out.lower_addr = hdr_cpl.lower_addr;
        cpl_out.len_dw = hdr_cpl.len_dw;
        cpl_out.has_data = 1'b0;
        cpl_out.first = 1'b1;
        cpl_out.last = 1'b1;
      end else if (hdr_is_cpld && !beat_eop_s0) begin
        route_d = ROUTE_CPL;
        cpl_first_d = 1'b1;
        cpl_hdr_en = 1'b1;
      end else begin
        drop_now = 1'b1;
      end
    end else if (beat_valid_s0) begin
      tlp_state_en = 1'b1;
      in_tlp_d = !beat_eop_s0;
      if (!in_tlp_q) begin
        // Orphan beats until the next eop count as one dropped TLP
        drop_now = 1'b1;
        route_d  = ROUTE_DROP;
      end else begin
        case (route_q)
          ROUTE_MWR: begin
            route_d = ROUTE_DROP;
            if (mwr_payload_ok) begin
              mmio_emit = 1'b1;
              mmio_out = mwr_req_q;
              mmio_out.data = mwr_payload;
            end else begin
              drop_now = 1'b1;
            end
          end
          ROUTE_CPL: begin
            cpl_emit = 1'b1;
            cpl_owner = cpl_hdr_q.owner;
            cpl_first_d = 1'b0;
            cpl_out.tag = cpl_hdr_q.tag;
            cpl_out.req_id = cpl_hdr_q.req_id;
            cpl_out.status = cpl_hdr_q.status;
            cpl_out.byte_count = cpl_hdr_q.byte_count;
            cpl_out.lower_addr = cpl_hdr_q.lower_addr;
            cpl_out.len_dw = cpl_hdr_q.len_dw;
            cpl_out.has_data = 1'b1;
            cpl_out.first = cpl_first_q;
            cpl_out.last = beat_eop_s0;
            cpl_out.data = beat_data_s0;
          end
          ROUTE_DROP: begin
          end
          default: begin
          end
        endcase
      end
    end
  end

  // TLP state flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tlp_q <= 1'b0;
      route_q <= ROUTE_DROP;
      cpl_first_q <= 1'b0;
    end else if (tlp_state_en) begin
      in_tlp_q <= in_tlp_d;
      route_q <= route_d;
      cpl_first_q <= cpl_first_d;
    end
  end

  // Header fields are used only while route_q selects them
  always_ff @(posedge clk) begin
    if (cpl_hdr_en) begin
      cpl_hdr_q <= hdr_cpl;
    end
    if (mwr_req_en) begin
      mwr_req_q <= hdr_mmio;
      mwr_two_dw_q <= (hdr_len == 10'd2);
    end
  end

  // Drop pulses, two in one cycle only when a sop cuts a TLP short
  assign drop_total = (DROP_OWED_W + 1)'(drop_owed_q) + (DROP_OWED_W + 1)'(drop_now) +
      (DROP_OWED_W + 1)'(drop_prev);

  always_comb begin
    if (drop_total == '0) begin
      drop_owed_d = '0;
    end else if (drop_total > (DROP_OWED_W + 1)'({DROP_OWED_W{1'b1}})) begin
      drop_owed_d = {DROP_OWED_W{1'b1}};
    end else begin
      drop_owed_d = DROP_OWED_W'(drop_total - 1'b1);
    end
  end

  // Output stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_regs_mmio_valid <= 1'b0;
      rx_fetch_cpl_valid <= 1'b0;
      rx_prp_cpl_valid <= 1'b0;
      rx_dma_cpl_valid <= 1'b0;
      rx_fw_drop_valid <= 1'b0;
      drop_owed_q <= '0;
    end else begin
      rx_regs_mmio_valid <= mmio_emit;
      rx_fetch_cpl_valid <= cpl_emit && (cpl_owner == OWNER_FETCH);
      rx_prp_cpl_valid <= cpl_emit && (cpl_owner == OWNER_PRP);
      rx_dma_cpl_valid <= cpl_emit && (cpl_owner == OWNER_DMA);
      rx_fw_drop_valid <= (drop_total != '0);
      drop_owed_q <= drop_owed_d;
    end
  end

  always_ff @(posedge clk) begin
    if (mmio_emit) begin
      rx_regs_mmio <= mmio_out;
    end
    if (cpl_emit) begin
      rx_cpl_beat <= cpl_out;
    end
  end

  // Header bits we never act on and payload lanes past the second dword
  wire unused_rx;
  assign unused_rx = ^{
    hdr_dw0[23], hdr_dw0[19:15], hdr_dw0[11:10], hdr_addr_lo[31:BAR_ADDR_W], hdr_addr_lo[1:0],
    beat_dw_en_s0[TLP_DW-1:2]
  };

endmodule
