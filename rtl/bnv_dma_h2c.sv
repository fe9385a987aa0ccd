// Host-to-controller mover: MRd to the host, completion buffer, AXI writes to the data buffer.
// A read is issued only with a free data tag and its lines of the 32 KiB completion buffer
// reserved, so completions are always taken at line rate. Completion beats are rotated into 16
// dword banks at the transfer's own 64-byte alignment, and each finished read becomes one AXI
// burst with byte strobes. Timed-out tags stay quarantined until their completion or a second timer.
module bnv_dma_h2c
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    localparam int unsigned NUM_CTX = bnv_pkg::NUM_XCTX,
    localparam int unsigned CTX_W = bnv_pkg::XCTX_W
) (
    input logic clk,
    input logic rst_n,

    // Segments offered by the contexts
    input logic [NUM_CTX-1:0] offer,
    input logic [NUM_CTX-1:0][FUNC_W-1:0] ctx_func,
    input logic [NUM_CTX-1:0][AXI_ADDR_W-1:0] ctx_buf,
    input logic [NUM_CTX-1:0][XFER_LEN_W-1:0] ctx_pos,
    input logic [NUM_CTX-1:0][ADDR_W-1:0] ctx_addr,
    input logic [NUM_CTX-1:0][12:0] ctx_rem,
    input logic [NUM_CTX-1:0] ctx_at,
    output logic take_valid,
    output logic [CTX_W-1:0] take_ctx,
    output logic [12:0] take_len,
    output logic done_valid,
    output logic [CTX_W-1:0] done_ctx,
    output logic done_err,
    output logic drop_valid,
    output logic [CTX_W-1:0] drop_ctx,
    output logic err_valid,
    output logic [CTX_W-1:0] err_ctx,
    output logic bytes_valid,
    input logic bytes_ready,
    output logic [FUNC_W-1:0] bytes_func,
    output logic [12:0] bytes_count,

    output logic dma_tx_rd_valid,
    input logic dma_tx_rd_ready,
    output tx_hdr_t dma_tx_rd_hdr,
    output logic [TLP_W-1:0] dma_tx_rd_data,
    output logic dma_tx_rd_last,
    input logic rx_dma_cpl_valid,
    // Beat position comes from the byte count, so the lower address is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input rx_cpl_t rx_cpl_beat,
    input logic tx_rd_drop_valid,
    input logic [RD_TAG_W-1:0] tx_rd_drop_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [AXI_ID_W-1:0] axi_awid,
    output logic [AXI_ADDR_W-1:0] axi_awaddr,
    output logic [7:0] axi_awlen,
    output logic [2:0] axi_awsize,
    output logic [1:0] axi_awburst,
    output logic axi_awvalid,
    input logic axi_awready,
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_DATA_W/8-1:0] axi_wstrb,
    output logic axi_wlast,
    output logic axi_wvalid,
    input logic axi_wready,
    // IDs are context numbers, so the top ID bit is always zero
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [AXI_ID_W-1:0] axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] axi_bresp,
    input logic axi_bvalid,
    output logic axi_bready,
    output logic [NUM_FUNC-1:0] h2c_fn_busy,
    input logic [NUM_FUNC-1:0][2:0] fn_mrrs,
    input logic [NUM_FUNC-1:0][15:0] fn_rid,
    // Only the two read timers are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t fw_glb_cfg
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic run_q;
  localparam int unsigned NUM_RTAG = DATA_TAG_NUM;
  localparam int unsigned RTAG_W = $clog2(NUM_RTAG);
  localparam int unsigned CBUF_LINES = 512;
  localparam int unsigned CLINE_W = 9;
  localparam int unsigned STAMP_W = 25;
  localparam int unsigned FUNC_IDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned GROUP_N = 16;
  localparam int unsigned NUM_GROUP = (NUM_RTAG + GROUP_N - 1) / GROUP_N;

  typedef enum logic [2:0] {
    TAG_READ  = 3'd0,
    TAG_FULL  = 3'd1,
    TAG_WRITE = 3'd2,
    TAG_QUAR  = 3'd3,
    TAG_END   = 3'd4
  } tag_state_e;

  // Tag table
  logic [NUM_RTAG-1:0] alloc_q;
  logic [NUM_RTAG-1:0] queued_q;
  logic [NUM_RTAG-1:0] lines_free_q;
  tag_state_e [NUM_RTAG-1:0] state_q;
  logic [NUM_RTAG-1:0] cut_q;
  logic cut_hit;
  logic [RTAG_W-1:0] cut_tag;
  logic [NUM_RTAG-1:0][CTX_W-1:0] tctx_q;
  logic [NUM_RTAG-1:0][FUNC_W-1:0] tfunc_q;
  logic [NUM_RTAG-1:0][CLINE_W-1:0] tbase_q;
  logic [NUM_RTAG-1:0][6:0] tlines_q;
  logic [NUM_RTAG-1:0][5:0] toff_q;
  logic [NUM_RTAG-1:0][12:0] tlen_q;
  logic [NUM_RTAG-1:0][12:0] trecv_q;
  logic [NUM_RTAG-1:0][10:0] tdw_q;
  logic [NUM_RTAG-1:0][12:0] tdst_q;
  logic [NUM_RTAG-1:0][STAMP_W-1:0] tstamp_q;
  logic [NUM_RTAG-1:0][AXI_ADDR_W-1:0] taxi_q;
  logic [STAMP_W-1:0] now_q;
  logic [NUM_RTAG-1:0] tag_held;

  // Planner
  logic [CTX_W-1:0] plan_rr_q;
  logic plan_found;
  logic [CTX_W-1:0] plan_ctx;
  logic p1_valid_q;
  logic [CTX_W-1:0] p1_ctx_q;
  logic [2:0] plan_mrrs;
  logic [2:0] p1_mrrs_q;
  logic [12:0] p1_addr_q;
  logic [12:0] p1_rem_q;
  logic [11:0] p1_buf_offset_q;
  logic [5:0] p1_pos_q;
  logic [12:0] p1_len;
  logic [6:0] p1_lines;
  logic p1_take;
  logic tag_found;
  logic [RTAG_W-1:0] tag_free;
  logic tag_next_found;
  logic [RTAG_W-1:0] tag_next;
  logic [CLINE_W-1:0] alloc_ptr_q;
  logic [CLINE_W:0] used_q;
  logic mrd_valid_q;
  tx_hdr_t mrd_hdr_q;

  // Allocation order of completion buffer space
  logic [RTAG_W-1:0] order_head;
  logic order_valid;
  logic order_pop;
  logic order_push_ready;
  // Queue occupancy is not needed, push_ready is enough
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(NUM_RTAG+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Completion pipeline
  logic cin_valid_q;
  logic [RTAG_W-1:0] cin_tag_q;
  // The tag travels separately and the lower address is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  rx_cpl_t cin_beat_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic c0_hit;
  logic [RTAG_W-1:0] c0_tag;
  logic c0_bad;
  logic c0_final;
  logic c0_tlp_final;
  logic [12:0] c0_dst;
  logic [12:0] c0_byte_count;
  logic [10:0] c0_len_dw;
  logic [10:0] c0_dw;
  logic [4:0] c0_beat_dw;
  logic c0_write;
  logic c1_write_q;
  logic [RTAG_W-1:0] c1_tag_q;
  // Beats start on dword boundaries
  /* verilator lint_off UNUSEDSIGNAL */
  logic [12:0] c1_dst_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [4:0] c1_beat_dw_q;
  logic [TLP_W-1:0] c1_data_q;
  logic [15:0] bank_wr_en;
  logic [15:0][CLINE_W-1:0] bank_wr_row;
  logic [15:0][31:0] bank_wr_data;
  logic [15:0][31:0] bank_rd_data;
  logic c0_err_event;

  // Timeout sweep
  logic [RTAG_W-1:0] sweep_q;
  logic sweep_timeout;
  logic sweep_release;

  // Writer
  logic wr_busy_q;
  logic [RTAG_W-1:0] wr_tag_q;
  logic wr_aw_done_q;
  logic [6:0] wr_beat_q;
  logic wr_pick_found;
  logic [RTAG_W-1:0] wr_pick;
  logic [RTAG_W-1:0] wr_rr_q;
  logic w0_fire;
  logic w0_last;
  logic w1_valid_q;
  logic w1_last_q;
  logic [63:0] w1_strb_q;
  logic w_all_sent_q;
  logic wr_finish;
  logic wr_start;

  function automatic logic [CTX_W-1:0] rr_pick(input logic [NUM_CTX-1:0] req,
                                               input logic [CTX_W-1:0] start, output logic found);
    found   = 1'b0;
    rr_pick = '0;
    for (int unsigned i = 0; i < NUM_CTX; i++) begin
      logic [CTX_W-1:0] idx;
      idx = start + CTX_W'(i);
      if (!found && req[idx]) begin
        found   = 1'b1;
        rr_pick = idx;
      end
    end
  endfunction

  // Lowest set bit, in groups of 16 so the search stays shallow
  function automatic logic [RTAG_W-1:0] first_tag(input logic [NUM_RTAG-1:0] bits,
                                                  output logic found);
    logic [NUM_GROUP*GROUP_N-1:0] padded;
    logic [NUM_GROUP-1:0] group_any;
    logic [NUM_GROUP-1:0][3:0] group_low;
    padded = (NUM_GROUP * GROUP_N)'(bits);
    for (int g = 0; g < NUM_GROUP; g++) begin
      group_any[g] = |padded[g*GROUP_N+:GROUP_N];
      group_low[g] = '0;
      for (int i = GROUP_N - 1; i >= 0; i--) begin
        if (padded[g*GROUP_N+i]) begin
          group_low[g] = 4'(i);
        end
      end
    end
    first_tag = '0;
    for (int g = NUM_GROUP - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        first_tag = RTAG_W'(g * GROUP_N) + RTAG_W'(group_low[g]);
      end
    end
    found = |group_any;
  endfunction

  // Planner stage 0
  always_comb begin
    logic [NUM_CTX-1:0] req;
    req = offer;
    if (p1_valid_q) begin
      req[p1_ctx_q] = 1'b0;
    end
    plan_ctx  = rr_pick(req, plan_rr_q, plan_found);
    plan_mrrs = fn_mrrs[ctx_func[plan_ctx][FUNC_IDX_W-1:0]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_rr_q <= '0;
      p1_valid_q <= 1'b0;
      p1_ctx_q <= '0;
      p1_mrrs_q <= '0;
      p1_addr_q <= '0;
      p1_rem_q <= '0;
      p1_buf_offset_q <= '0;
      p1_pos_q <= '0;
    end else begin
      p1_valid_q <= plan_found;
      if (plan_found) begin
        p1_ctx_q <= plan_ctx;
        p1_mrrs_q <= (plan_mrrs > 3'd5) ? 3'd5 : plan_mrrs;
        p1_addr_q <= ctx_addr[plan_ctx][12:0];
        p1_rem_q <= ctx_rem[plan_ctx];
        p1_buf_offset_q <= ctx_buf[plan_ctx][11:0] + ctx_pos[plan_ctx][11:0];
        p1_pos_q <= ctx_pos[plan_ctx][5:0];
        plan_rr_q <= plan_ctx + 1'b1;
      end
    end
  end

  // Planner stage 1: read length at MRRS, granule and buffer 4 KiB, then tag and space. Stage 0
  // copies the context's segment, which cannot move before stage 1 because stage 0 never picks the
  // context that stage 1 holds, so only offer and the ready inputs reach take_valid.
  always_comb begin
    logic [12:0] mrrs_bytes;
    logic [12:0] to_mrrs;
    logic [12:0] to_buf_4k;
    mrrs_bytes = 13'd128 << p1_mrrs_q;
    to_mrrs = mrrs_bytes - (p1_addr_q & (mrrs_bytes - 13'd1));
    to_buf_4k = 13'd4096 - 13'(p1_buf_offset_q);
    p1_len = p1_rem_q;
    if (to_mrrs < p1_len) begin
      p1_len = to_mrrs;
    end
    if (to_buf_4k < p1_len) begin
      p1_len = to_buf_4k;
    end
    p1_lines = 7'((14'(p1_pos_q) + 14'(p1_len) + 14'd63) >> 6);

    p1_take = p1_valid_q && offer[p1_ctx_q] && tag_found && order_push_ready &&
        ((CLINE_W + 1)'(p1_lines) <= ((CLINE_W + 1)'(CBUF_LINES) - used_q)) &&
        (!mrd_valid_q || dma_tx_rd_ready) && bytes_ready;
  end

  // Free tag search, a cycle ahead and off the planner's path. The tag taken now is left out, and a
  // tag freed now is found a cycle later.
  always_comb begin
    logic [NUM_RTAG-1:0] free;
    for (int unsigned t = 0; t < NUM_RTAG; t++) begin
      free[t] = !alloc_q[t] && !(p1_take && (tag_free == RTAG_W'(t)));
    end
    tag_next = first_tag(free, tag_next_found);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_found <= 1'b0;
      tag_free  <= '0;
    end else begin
      tag_found <= tag_next_found;
      tag_free  <= tag_next;
    end
  end

  assign take_valid = p1_take;
  assign take_ctx = p1_ctx_q;
  assign take_len = p1_len;
  assign bytes_valid = p1_take;
  assign bytes_func = ctx_func[p1_ctx_q];
  assign bytes_count = (p1_len + 13'd63) >> 6;

  // Read request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrd_valid_q <= 1'b0;
    end else if (p1_take) begin
      mrd_valid_q <= 1'b1;
    end else if (dma_tx_rd_ready) begin
      mrd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_take) begin
      mrd_hdr_q <= '0;
      mrd_hdr_q.kind <= TX_MRD;
      mrd_hdr_q.func <= ctx_func[p1_ctx_q];
      mrd_hdr_q.addr <= ctx_addr[p1_ctx_q];
      mrd_hdr_q.at <= ctx_at[p1_ctx_q];
      mrd_hdr_q.len_dw <= 10'(p1_len[12:2]);
      mrd_hdr_q.first_be <= 4'hf;
      mrd_hdr_q.last_be <= (p1_len == 13'd4) ? 4'h0 : 4'hf;
      mrd_hdr_q.tag <= 8'(DATA_TAG_BASE) + tag_free;
      mrd_hdr_q.req_id <= fn_rid[ctx_func[p1_ctx_q]];
    end
  end

  assign dma_tx_rd_valid = mrd_valid_q;
  assign dma_tx_rd_hdr   = mrd_hdr_q;
  assign dma_tx_rd_data  = '0;
  assign dma_tx_rd_last  = 1'b1;

  bnv_fifo #(
      .DEPTH(NUM_RTAG),
      .WIDTH(RTAG_W)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(p1_take),
      .push_ready(order_push_ready),
      .push_data(tag_free),
      .pop_valid(order_valid),
      .pop_ready(order_pop),
      .pop_data(order_head),
      .count(order_count)
  );

  // Space returns in allocation order, as soon as the oldest read no longer needs its lines
  assign order_pop = order_valid && lines_free_q[order_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= '0;
      used_q <= '0;
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (p1_take) begin
        alloc_ptr_q <= alloc_ptr_q + CLINE_W'(p1_lines);
      end
      used_q <= used_q + (p1_take ? (CLINE_W + 1)'(p1_lines) : '0) -
          (order_pop ? (CLINE_W + 1)'(tlines_q[order_head]) : '0);
    end
  end

  // Completion input register, so the tag table lookups start from a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cin_valid_q <= 1'b0;
      cin_tag_q   <= '0;
    end else begin
      cin_valid_q <= rx_dma_cpl_valid && (rx_cpl_beat.tag >= 8'(DATA_TAG_BASE));
      if (rx_dma_cpl_valid) begin
        cin_tag_q <= RTAG_W'(rx_cpl_beat.tag - 8'(DATA_TAG_BASE));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rx_dma_cpl_valid) begin
      cin_beat_q <= rx_cpl_beat;
    end
  end

  // Completion stage 0: check and place the beat
  always_comb begin
    logic [12:0] offset;
    c0_tag = cin_tag_q;
    c0_hit = cin_valid_q && alloc_q[c0_tag];
    // Raw completion fields: a byte count of 0 is 4,096 and a length of 0 is 1,024 dwords
    c0_byte_count = (cin_beat_q.byte_count == '0) ? 13'd4096 : 13'(cin_beat_q.byte_count);
    c0_len_dw = (cin_beat_q.len_dw == '0) ? 11'd1024 : 11'(cin_beat_q.len_dw);
    c0_dw = cin_beat_q.first ? c0_len_dw : tdw_q[c0_tag];
    c0_beat_dw = (c0_dw >= 11'd16) ? 5'd16 : 5'(c0_dw);
    if (!cin_beat_q.has_data) begin
      c0_beat_dw = '0;
    end
    offset = tlen_q[c0_tag] - c0_byte_count;
    c0_dst = cin_beat_q.first ? 13'(toff_q[c0_tag]) + offset : tdst_q[c0_tag];
    c0_bad = cin_beat_q.first && ((cin_beat_q.status != CPL_SC) || !cin_beat_q.has_data ||
                                   (cin_beat_q.req_id != fn_rid[tfunc_q[c0_tag]]) ||
                                   (c0_byte_count != (tlen_q[c0_tag] - trecv_q[c0_tag])) ||
                                   ({c0_len_dw, 2'b00} > c0_byte_count));
    c0_final = cin_beat_q.last && ((trecv_q[c0_tag] + 13'({c0_beat_dw, 2'b00})) == tlen_q[c0_tag]);
    c0_tlp_final = cin_beat_q.last &&
        ((cin_beat_q.status != CPL_SC) || !cin_beat_q.has_data ||
         (c0_byte_count <= {c0_len_dw, 2'b00}));
    c0_write = c0_hit && (state_q[c0_tag] == TAG_READ) && !c0_bad;
    c0_err_event = c0_hit && (state_q[c0_tag] == TAG_READ) && c0_bad;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_write_q <= 1'b0;
      c1_tag_q <= '0;
      c1_dst_q <= '0;
      c1_beat_dw_q <= '0;
    end else begin
      c1_write_q <= c0_write;
      if (c0_write) begin
        c1_tag_q <= c0_tag;
        c1_dst_q <= c0_dst;
        c1_beat_dw_q <= c0_beat_dw;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (c0_write) begin
      c1_data_q <= cin_beat_q.data;
    end
  end

  // Completion stage 1: dword d of the beat lands in bank (dst + d) mod 16
  always_comb begin
    for (int unsigned b = 0; b < 16; b++) begin
      logic [3:0] lane;
      lane = 4'(b) - c1_dst_q[5:2];
      bank_wr_en[b] = c1_write_q && (5'(lane) < c1_beat_dw_q);
      bank_wr_row[b] = tbase_q[c1_tag_q] + CLINE_W'(c1_dst_q[12:6]) +
          ((4'(b) < c1_dst_q[5:2]) ? CLINE_W'(1) : '0);
      bank_wr_data[b] = c1_data_q[{lane, 5'd0}+:32];
    end
  end

  // Writer: one finished read at a time, address and data together. The round-robin pick looks
  // at or after the pointer first and then from tag 0, which keeps both searches shallow.
  always_comb begin
    logic [NUM_RTAG-1:0] full;
    logic [NUM_RTAG-1:0] upper;
    logic upper_found;
    logic [RTAG_W-1:0] upper_pick;
    logic [RTAG_W-1:0] any_pick;
    for (int unsigned t = 0; t < NUM_RTAG; t++) begin
      full[t]  = alloc_q[t] && (state_q[t] == TAG_FULL);
      upper[t] = full[t] && (RTAG_W'(t) >= wr_rr_q);
    end
    upper_pick = first_tag(upper, upper_found);
    any_pick = first_tag(full, wr_pick_found);
    wr_pick = upper_found ? upper_pick : any_pick;
  end

  assign axi_awvalid = wr_busy_q && !wr_aw_done_q;
  assign axi_awid = AXI_ID_W'(tctx_q[wr_tag_q]);
  assign axi_awaddr = taxi_q[wr_tag_q];
  assign axi_awlen = 8'(tlines_q[wr_tag_q] - 1'b1);
  assign axi_awsize = 3'd6;
  assign axi_awburst = 2'b01;

  assign w0_last = (wr_beat_q + 1'b1) == tlines_q[wr_tag_q];
  assign w0_fire = wr_busy_q && !w_all_sent_q && (!w1_valid_q || axi_wready);

  // A read is done once its last line has been read out and its address taken, so the next one
  // follows without a gap
  assign wr_finish = wr_busy_q && (w_all_sent_q || (w0_fire && w0_last)) &&
      (wr_aw_done_q || (axi_awvalid && axi_awready));
  assign wr_start = (!wr_busy_q || wr_finish) && wr_pick_found;

  for (genvar b = 0; b < 16; b++) begin : g_bank
    bnv_ram_1r1w #(
        .DEPTH(CBUF_LINES),
        .WIDTH(32)
    ) u_cbuf (
        .clk(clk),
        .rd_en(w0_fire),
        .rd_addr(tbase_q[wr_tag_q] + CLINE_W'(wr_beat_q)),
        .rd_data(bank_rd_data[b]),
        .wr_en(bank_wr_en[b]),
        .wr_addr(bank_wr_row[b]),
        .wr_data(bank_wr_data[b])
    );
  end

  always_comb begin
    for (int unsigned b = 0; b < 16; b++) begin
      axi_wdata[32*b+:32] = bank_rd_data[b];
    end
  end

  assign axi_wvalid = w1_valid_q;
  assign axi_wlast  = w1_last_q;
  assign axi_wstrb  = w1_strb_q;

  // Ready only once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign axi_bready = run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_busy_q <= 1'b0;
      wr_tag_q <= '0;
      wr_aw_done_q <= 1'b0;
      wr_beat_q <= '0;
      wr_rr_q <= '0;
      w1_valid_q <= 1'b0;
      w1_last_q <= 1'b0;
      w1_strb_q <= '0;
      w_all_sent_q <= 1'b0;
    end else begin
      if (axi_awvalid && axi_awready) begin
        wr_aw_done_q <= 1'b1;
      end
      if (w0_fire) begin
        logic [6:0] lo;
        logic [6:0] hi;
        lo = (wr_beat_q == '0) ? 7'(toff_q[wr_tag_q]) : 7'd0;
        hi = w0_last ? 7'((13'(toff_q[wr_tag_q]) + tlen_q[wr_tag_q] - 13'd1) & 13'h3f) + 7'd1 :
            7'd64;
        wr_beat_q <= wr_beat_q + 1'b1;
        w_all_sent_q <= w0_last;
        w1_valid_q <= 1'b1;
        w1_last_q <= w0_last;
        w1_strb_q <= ((hi == 7'd64) ? 64'hffff_ffff_ffff_ffff : ((64'd1 << hi) - 64'd1)) &
            ~((64'd1 << lo) - 64'd1);
      end else if (axi_wvalid && axi_wready) begin
        w1_valid_q <= 1'b0;
      end
      if (wr_finish) begin
        wr_busy_q <= 1'b0;
      end
      if (wr_start) begin
        wr_busy_q <= 1'b1;
        wr_tag_q <= wr_pick;
        wr_aw_done_q <= 1'b0;
        wr_beat_q <= '0;
        w_all_sent_q <= 1'b0;
        wr_rr_q <= (wr_pick == RTAG_W'(NUM_RTAG - 1)) ? '0 : wr_pick + 1'b1;
      end
    end
  end

  // A read cut at TX by bus master off never gets a completion. The sweep ends it like a timeout
  // when it next visits the tag, but frees the tag without quarantine.
  assign cut_hit = tx_rd_drop_valid && (tx_rd_drop_tag >= RD_TAG_W'(DATA_TAG_BASE));
  assign cut_tag = RTAG_W'(tx_rd_drop_tag - RD_TAG_W'(DATA_TAG_BASE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_RTAG; t++) begin
        if (!alloc_q[t] || (state_q[t] != TAG_READ)) begin
          cut_q[t] <= 1'b0;
        end else if (cut_hit && (cut_tag == RTAG_W'(t))) begin
          cut_q[t] <= 1'b1;
        end
      end
    end
  end

  // Timeout sweep, one tag per cycle; it stands aside when the completion path acts
  always_comb begin
    logic [STAMP_W-1:0] age;
    age = now_q - tstamp_q[sweep_q];
    sweep_timeout = alloc_q[sweep_q] && (state_q[sweep_q] == TAG_READ) &&
        ((age > STAMP_W'(fw_glb_cfg.read_timeout)) || cut_q[sweep_q]) && !c0_err_event &&
        !(c0_hit && (c0_tag == sweep_q)) && !(c1_write_q && (c1_tag_q == sweep_q));
    sweep_release = alloc_q[sweep_q] && (state_q[sweep_q] == TAG_QUAR) &&
        (age > STAMP_W'(fw_glb_cfg.quarantine_timeout)) && !(c0_hit && (c0_tag == sweep_q));
  end

  assign err_valid = c0_err_event || sweep_timeout;
  assign err_ctx = c0_err_event ? tctx_q[c0_tag] : tctx_q[sweep_q];
  assign drop_valid = c0_err_event || sweep_timeout;
  assign drop_ctx = c0_err_event ? tctx_q[c0_tag] : tctx_q[sweep_q];
  assign done_valid = axi_bvalid;
  assign done_ctx = CTX_W'(axi_bid);
  assign done_err = (axi_bresp != 2'b00);

  // Tag table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= '0;
      alloc_q <= '0;
      queued_q <= '0;
      lines_free_q <= '0;
      for (int unsigned t = 0; t < NUM_RTAG; t++) begin
        state_q[t] <= TAG_END;
        tctx_q[t] <= '0;
        tfunc_q[t] <= '0;
        tbase_q[t] <= '0;
        tlines_q[t] <= '0;
        toff_q[t] <= '0;
        tlen_q[t] <= '0;
        trecv_q[t] <= '0;
        tdw_q[t] <= '0;
        tdst_q[t] <= '0;
        tstamp_q[t] <= '0;
        taxi_q[t] <= '0;
      end
    end else begin
      sweep_q <= (sweep_q == RTAG_W'(NUM_RTAG - 1)) ? '0 : sweep_q + 1'b1;

      // Issue
      if (p1_take) begin
        alloc_q[tag_free] <= 1'b1;
        queued_q[tag_free] <= 1'b1;
        lines_free_q[tag_free] <= 1'b0;
        state_q[tag_free] <= TAG_READ;
        tctx_q[tag_free] <= p1_ctx_q;
        tfunc_q[tag_free] <= ctx_func[p1_ctx_q];
        tbase_q[tag_free] <= alloc_ptr_q;
        tlines_q[tag_free] <= p1_lines;
        toff_q[tag_free] <= p1_pos_q;
        tlen_q[tag_free] <= p1_len;
        trecv_q[tag_free] <= '0;
        tstamp_q[tag_free] <= now_q;
        taxi_q[tag_free] <= ctx_buf[p1_ctx_q] +
            AXI_ADDR_W'({ctx_pos[p1_ctx_q][XFER_LEN_W-1:6], 6'd0});
      end

      // Completions
      if (c0_write) begin
        trecv_q[c0_tag] <= trecv_q[c0_tag] + 13'({c0_beat_dw, 2'b00});
        tdw_q[c0_tag]   <= c0_dw - 11'(c0_beat_dw);
        tdst_q[c0_tag]  <= c0_dst + 13'({c0_beat_dw, 2'b00});
        if (c0_final) begin
          state_q[c0_tag] <= TAG_FULL;
        end
      end
      if (c0_err_event) begin
        lines_free_q[c0_tag] <= 1'b1;
        state_q[c0_tag] <= c0_tlp_final ? TAG_END : TAG_QUAR;
        tstamp_q[c0_tag] <= now_q;
      end
      if (c0_hit && (state_q[c0_tag] == TAG_QUAR) && c0_tlp_final) begin
        state_q[c0_tag] <= TAG_END;
      end

      // Timeouts
      if (sweep_timeout) begin
        lines_free_q[sweep_q] <= 1'b1;
        state_q[sweep_q] <= cut_q[sweep_q] ? TAG_END : TAG_QUAR;
        tstamp_q[sweep_q] <= now_q;
      end
      if (sweep_release) begin
        state_q[sweep_q] <= TAG_END;
      end

      // Writer
      if (wr_finish) begin
        state_q[wr_tag_q] <= TAG_END;
        lines_free_q[wr_tag_q] <= 1'b1;
      end
      if (wr_start) begin
        state_q[wr_pick] <= TAG_WRITE;
      end

      // Space and tag return
      if (order_pop) begin
        queued_q[order_head] <= 1'b0;
      end
      for (int unsigned t = 0; t < NUM_RTAG; t++) begin
        if (alloc_q[t] && (state_q[t] == TAG_END) && !queued_q[t] &&
            !(p1_take && (tag_free == RTAG_W'(t)))) begin
          alloc_q[t] <= 1'b0;
        end
      end
    end
  end

  // Busy while a read tag of the function is held. A quarantined tag has given back its lines and
  // drops its late completion, so it does not hold the function's reset, which would otherwise
  // wait up to QUARANTINE_TIMEOUT cycles.
  always_comb begin
    for (int unsigned t = 0; t < NUM_RTAG; t++) begin
      tag_held[t] = alloc_q[t] && (state_q[t] != TAG_QUAR);
    end
  end

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_busy
    logic [NUM_RTAG-1:0] mine;
    always_comb begin
      for (int unsigned t = 0; t < NUM_RTAG; t++) begin
        mine[t] = tag_held[t] && (tfunc_q[t][FUNC_IDX_W-1:0] == FUNC_IDX_W'(f));
      end
    end
    assign h2c_fn_busy[f] = |mine;
  end

endmodule
