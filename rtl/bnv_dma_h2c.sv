// Host-to-controller mover: MRd to the host, completion buffer, AXI writes to the data buffer.
// A read is issued only with a free data tag and enough 512-byte blocks of the 32 KiB completion
// buffer, so completions are always taken at line rate. Blocks come from a free list and go back
// one by one as soon as their own read is written out or fails, whatever other reads are doing.
// Completion beats are rotated into 16 dword banks at the transfer's own 64-byte alignment, and
// each finished read becomes one AXI burst with byte strobes. The fields of each read sit in RAM,
// one copy per reader, and only the tag states are flops. Timed-out tags stay quarantined until
// their completion or a second timer.
// Reads in the first 4 KiB of an express transfer are planned and written ahead of bulk reads, and
// bulk reads leave them 4 KiB of the buffer and eight tags, so they issue at once.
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
    input logic [NUM_CTX-1:0] ctx_express,
    input logic [NUM_CTX-1:0] ctx_small,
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
    input logic [NUM_FUNC-1:0] fn_bme,
    input logic [NUM_FUNC-1:0][2:0] fn_mrrs,
    input logic [NUM_FUNC-1:0][15:0] fn_rid,
    // Only the two read timers are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t fw_glb_cfg
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NUM_RTAG = DATA_TAG_NUM;
  localparam int unsigned RTAG_W = $clog2(NUM_RTAG);
  localparam int unsigned CLINE_W = 9;
  localparam int unsigned BLOCK_LINES = 4;
  localparam int unsigned LINE_IN_W = $clog2(BLOCK_LINES);
  localparam int unsigned NUM_BLOCK = 128;
  localparam int unsigned BLOCK_W = $clog2(NUM_BLOCK);
  localparam int unsigned READ_BLOCKS = 16;
  localparam int unsigned BINDEX_W = $clog2(READ_BLOCKS);
  localparam int unsigned BCOUNT_W = $clog2(READ_BLOCKS + 1);
  localparam int unsigned FREE_W = $clog2(NUM_BLOCK + 1);
  localparam int unsigned STAMP_W = 25;
  localparam int unsigned FUNC_IDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned GROUP_N = 16;
  localparam int unsigned NUM_GROUP = (NUM_RTAG + GROUP_N - 1) / GROUP_N;
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - 6;
  localparam int unsigned HELD_W = $clog2(NUM_RTAG + 1);
  localparam int unsigned EXPRESS_BLOCKS = 16;
  localparam int unsigned EXPRESS_TAGS = 8;
  localparam int unsigned BULK_TAGS = NUM_RTAG - EXPRESS_TAGS;
  localparam int unsigned EXPRESS_RUN = 4;
  localparam int unsigned EXPRESS_HOLD = 2048;
  localparam int unsigned HOLD_W = $clog2(EXPRESS_HOLD + 1);
  localparam int unsigned BULK_RATE_SIXTEENTHS = 5;
  localparam int unsigned BULK_BURST_LINES = 16;
  localparam int unsigned CREDIT_W = 12;
  localparam int unsigned EXPRESS_PAUSE = 192;
  localparam int unsigned PAUSE_GAP = 512;
  localparam int unsigned GAP_W = $clog2(PAUSE_GAP + 1);

  typedef enum logic [2:0] {
    TAG_READ  = 3'd0,
    TAG_FULL  = 3'd1,
    TAG_WRITE = 3'd2,
    TAG_QUAR  = 3'd3,
    TAG_END   = 3'd4
  } tag_state_e;

  // Buffer blocks of a read, in line order
  typedef logic [READ_BLOCKS-1:0][BLOCK_W-1:0] blocks_t;

  // Read fields, one RAM copy per reader: completions, the AXI writer, the timeout sweep and
  // the block return
  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [CTX_W-1:0] ctx;
    blocks_t blocks;
    logic [5:0] off;
    logic [12:0] len;
  } cpl_rec_t;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [CTX_W-1:0] ctx;
    logic [LINE_ADDR_W-1:0] axi_line;
    blocks_t blocks;
    logic [5:0] off;
    logic [12:0] len;
  } wr_rec_t;

  typedef struct packed {
    logic [FUNC_W-1:0]  func;
    logic [CTX_W-1:0]   ctx;
    logic [STAMP_W-1:0] stamp;
  } time_rec_t;

  typedef struct packed {
    logic [BCOUNT_W-1:0] count;
    blocks_t blocks;
  } give_rec_t;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [6:0] count;
  } bytes_t;

  logic run_q;

  // Tag states
  logic [NUM_RTAG-1:0] alloc_q;
  logic [NUM_RTAG-1:0] express_q;
  logic [NUM_RTAG-1:0] hold_q;
  logic [NUM_RTAG-1:0] lines_free_q;
  logic [NUM_RTAG-1:0] got_q;
  tag_state_e [NUM_RTAG-1:0] state_q;
  logic [NUM_RTAG-1:0] cut_q;
  logic cut_hit;
  logic [RTAG_W-1:0] cut_tag;
  logic p2_bme;
  logic self_cut_q;
  logic [RTAG_W-1:0] self_cut_tag_q;
  logic [STAMP_W-1:0] now_q;
  logic [NUM_FUNC-1:0][HELD_W-1:0] held_q;

  // Planner
  logic [NUM_CTX-1:0] ctx_fast_q;
  logic [NUM_CTX-1:0] ctx_small_q;
  logic arm_q;
  logic bulk_take_q;
  logic [6:0] bulk_take_lines_q;
  logic [CTX_W-1:0] plan_rr_q;
  logic [2:0] express_run_q;
  logic plan_found;
  logic plan_bulk_found;
  logic plan_express;
  logic [CTX_W-1:0] plan_ctx;
  logic [FUNC_W-1:0] plan_func;
  logic [2:0] plan_mrrs;
  logic p1_valid_q;
  logic p1_express_q;
  logic [CTX_W-1:0] p1_ctx_q;
  logic [FUNC_W-1:0] p1_func_q;
  logic [2:0] p1_mrrs_q;
  logic [12:0] p1_addr_q;
  logic [12:0] p1_rem_q;
  logic [11:0] p1_buf_offset_q;
  logic [LINE_ADDR_W-1:0] p1_buf_line_q;
  logic [XFER_LEN_W-1:0] p1_pos_q;
  logic [12:0] p1_len;
  logic [6:0] p1_lines;
  logic p2_valid_q;
  logic p2_express_q;
  logic [CTX_W-1:0] p2_ctx_q;
  logic [FUNC_W-1:0] p2_func_q;
  logic [12:0] p2_len_q;
  logic [6:0] p2_lines_q;
  logic [BCOUNT_W-1:0] p2_blocks_q;
  logic [6:0] p2_count_q;
  logic [5:0] p2_off_q;
  logic [LINE_ADDR_W-1:0] p2_axi_line_q;
  logic [HOLD_W-1:0] express_hold_q;
  logic beside_q;
  logic signed [CREDIT_W-1:0] bulk_credit_q;
  logic [GAP_W-1:0] pause_gap_q;
  logic paused_q;
  logic bulk_go;
  logic p2_space;
  logic p2_ready;
  logic p2_take;
  logic tag_found;
  logic tag_use_express;
  logic [RTAG_W-1:0] tag_free;
  logic tag_bulk_found_q;
  logic [RTAG_W-1:0] tag_bulk_q;
  logic tag_express_found_q;
  logic [RTAG_W-1:0] tag_express_q;
  logic tag_bulk_next_found;
  logic [RTAG_W-1:0] tag_bulk_next;
  logic tag_express_next_found;
  logic [RTAG_W-1:0] tag_express_next;
  blocks_t free_next;
  logic mrd_valid_q;
  tx_hdr_t mrd_hdr_q;
  logic bytes_push_ready;
  bytes_t bytes_head;
  // Queue occupancies are not needed, push_ready is enough
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] bytes_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Free block list
  logic [NUM_BLOCK-1:0][BLOCK_W-1:0] free_block_q;
  logic [BLOCK_W-1:0] free_head_q;
  logic [FREE_W-1:0] free_count_q;

  // Block return: pick a read, fetch its block list, push one block per cycle
  logic give_found;
  logic [RTAG_W-1:0] give_pick;
  logic give_go;
  logic give_pend_q;
  give_rec_t give_rec;
  logic [BCOUNT_W-1:0] give_left_q;
  logic [BINDEX_W-1:0] give_index_q;
  blocks_t give_blocks_q;
  logic give_push;
  logic [BLOCK_W-1:0] give_block;

  // Completion pipeline
  logic cin_rd_en;
  logic [RTAG_W-1:0] cin_rd_tag;
  logic cin_valid_q;
  logic [RTAG_W-1:0] cin_tag_q;
  // The tag travels separately and the lower address is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  rx_cpl_t cin_beat_q;
  /* verilator lint_on UNUSEDSIGNAL */
  cpl_rec_t c0_rec;
  logic [12:0] recv_rd_data;
  logic c0_hit;
  logic [RTAG_W-1:0] c0_tag;
  logic c0_first;
  logic c0_bad;
  logic c0_final;
  logic c0_tlp_final;
  logic c0_open;
  logic [12:0] c0_len;
  blocks_t c0_blocks;
  logic [12:0] c0_recv;
  logic [12:0] c0_recv_next;
  logic [12:0] c0_dst;
  logic [12:0] c0_byte_count;
  logic [10:0] c0_len_dw;
  logic [10:0] c0_dw;
  logic [4:0] c0_beat_dw;
  logic c0_write;
  logic c0_err_event;
  logic cur_ok_q;
  logic [10:0] cur_dw_q;
  logic [12:0] cur_dst_q;
  logic [12:0] cur_recv_q;
  logic [12:0] cur_len_q;
  blocks_t cur_blocks_q;
  logic c1_write_q;
  logic [RTAG_W-1:0] c1_tag_q;
  blocks_t c1_blocks_q;
  logic [5:0] c1_line;
  logic [5:0] c1_line_next;
  logic [CLINE_W-1:0] c1_row;
  logic [CLINE_W-1:0] c1_row_next;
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

  // Timeout sweep: read, age, decide
  logic [RTAG_W-1:0] sweep_q;
  time_rec_t sweep_rec;
  logic [RTAG_W-1:0] sa_tag_q;
  logic sa_stale_q;
  logic [RTAG_W-1:0] sd_tag_q;
  logic sd_stale_q;
  logic [FUNC_W-1:0] sd_func_q;
  logic [CTX_W-1:0] sd_ctx_q;
  logic [STAMP_W-1:0] sd_age_q;
  logic sd_cut;
  logic sweep_timeout;
  logic sweep_release;
  logic time_wr_en;
  logic [RTAG_W-1:0] time_wr_addr;
  time_rec_t time_wr_data;

  // Registered error report
  logic err_next;
  logic err_valid_q;
  logic [RTAG_W-1:0] err_tag_q;
  logic [FUNC_W-1:0] err_func_q;
  logic [CTX_W-1:0] err_ctx_q;
  logic err_quar_q;
  logic quar_write;

  // Writer: pick, record read, next, current
  logic wr_pick_found;
  logic [RTAG_W-1:0] wr_pick;
  logic wr_pick_fast;
  logic [RTAG_W-1:0] wr_rr_q;
  logic wr_pick_go;
  logic pend_q;
  logic [RTAG_W-1:0] pend_tag_q;
  wr_rec_t pend_rec;
  logic [6:0] pend_lines;
  logic next_valid_q;
  logic next_kept;
  logic [RTAG_W-1:0] next_tag_q;
  wr_rec_t next_rec_q;
  logic [6:0] next_lines_q;
  logic cur_free;
  logic cur_from_next;
  logic cur_from_pend;
  logic wr_busy_q;
  logic [RTAG_W-1:0] wr_tag_q;
  wr_rec_t wr_rec_q;
  logic [6:0] wr_lines_q;
  logic wr_aw_done_q;
  logic [6:0] wr_beat_q;
  logic w0_fire;
  logic w0_last;
  logic w1_valid_q;
  logic w1_last_q;
  logic [63:0] w1_strb_q;
  logic w_all_sent_q;
  logic wr_finish;
  logic wr_start;
  logic fin_valid_q;
  logic [FUNC_W-1:0] fin_func_q;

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

  // Ready only once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Contexts whose next read starts in the first 4 KiB of an express transfer. The flag is a cycle
  // late after a take, which at worst plans one read out of turn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_fast_q  <= '0;
      ctx_small_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        ctx_fast_q[c] <= ctx_express[c] && (ctx_pos[c][XFER_LEN_W-1:12] == '0);
      end
      ctx_small_q <= ctx_small;
    end
  end

  // Planner stage 0: pick a context that neither later stage holds and copy its segment. The
  // segment moves only when this mover takes from it, so the copy stays good until stage 2.
  // Express contexts go first, except that a waiting bulk context gets one pick after every
  // EXPRESS_RUN express picks.
  always_comb begin
    logic [NUM_CTX-1:0] req;
    logic [NUM_CTX-1:0] fast;
    logic [NUM_CTX-1:0] bulk;
    logic fast_found;
    logic [CTX_W-1:0] fast_ctx;
    logic [CTX_W-1:0] bulk_ctx;
    req = offer;
    if (p1_valid_q) begin
      req[p1_ctx_q] = 1'b0;
    end
    if (p2_valid_q) begin
      req[p2_ctx_q] = 1'b0;
    end
    fast = req & ctx_fast_q;
    bulk = req & ~ctx_fast_q;
    fast_ctx = rr_pick(fast, plan_rr_q, fast_found);
    bulk_ctx = rr_pick(bulk, plan_rr_q, plan_bulk_found);
    plan_express = fast_found && !(plan_bulk_found && (express_run_q == 3'(EXPRESS_RUN)));
    plan_found = fast_found || plan_bulk_found;
    plan_ctx = plan_express ? fast_ctx : bulk_ctx;
    plan_func = ctx_func[plan_ctx];
    plan_mrrs = fn_mrrs[plan_func[FUNC_IDX_W-1:0]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_rr_q <= '0;
      express_run_q <= '0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= plan_found;
      p2_valid_q <= p1_valid_q;
      if (plan_found) begin
        plan_rr_q <= plan_ctx + 1'b1;
        express_run_q <= (plan_express && plan_bulk_found) ? express_run_q + 1'b1 : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (plan_found) begin
      p1_express_q <= plan_express;
      p1_ctx_q <= plan_ctx;
      p1_func_q <= plan_func;
      p1_mrrs_q <= (plan_mrrs > 3'd5) ? 3'd5 : plan_mrrs;
      p1_addr_q <= ctx_addr[plan_ctx][12:0];
      p1_rem_q <= ctx_rem[plan_ctx];
      p1_buf_offset_q <= ctx_buf[plan_ctx][11:0] + ctx_pos[plan_ctx][11:0];
      p1_buf_line_q <= ctx_buf[plan_ctx][AXI_ADDR_W-1:6];
      p1_pos_q <= ctx_pos[plan_ctx];
    end
  end

  // Planner stage 1: read length at MRRS and at the buffer's 4 KiB, its lines and buffer address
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
    p1_lines = 7'((14'(p1_pos_q[5:0]) + 14'(p1_len) + 14'd63) >> 6);
  end

  always_ff @(posedge clk) begin
    if (p1_valid_q) begin
      p2_express_q <= p1_express_q;
      p2_ctx_q <= p1_ctx_q;
      p2_func_q <= p1_func_q;
      p2_len_q <= p1_len;
      p2_lines_q <= p1_lines;
      p2_blocks_q <= BCOUNT_W'((p1_lines + 7'(BLOCK_LINES - 1)) >> LINE_IN_W);
      p2_count_q <= 7'((p1_len + 13'd63) >> 6);
      p2_off_q <= p1_pos_q[5:0];
      p2_axi_line_q <= p1_buf_line_q + LINE_ADDR_W'(p1_pos_q[XFER_LEN_W-1:6]);
    end
  end

  // Planner stage 2: take with a tag, buffer blocks, an empty read request register and room
  // for the byte report, all from flops. A quarantine stamp write owns the sweep copy's port.
  // Bulk reads leave EXPRESS_BLOCKS of the buffer and the top EXPRESS_TAGS tags free.
  // An express read takes one of those tags first and may use every free block.
  assign bulk_go = !paused_q && (!beside_q || (bulk_credit_q >= 0));
  assign p2_space = p2_express_q ? (free_count_q >= FREE_W'(p2_blocks_q)) :
      (bulk_go && (free_count_q >= FREE_W'(p2_blocks_q) + FREE_W'(EXPRESS_BLOCKS)));

  // The host may answer the reads it holds in any order, so every bulk read that falls due with
  // an express read can delay it. For EXPRESS_HOLD cycles after an express read of a transfer of
  // at most 4 KiB, bulk reads are paced to BULK_RATE_SIXTEENTHS/16 lines per cycle with bursts of
  // BULK_BURST_LINES, below the rate at which the host answers, so no queue of them builds up at
  // the host. Such a read also stops bulk reads for EXPRESS_PAUSE cycles, because those would
  // fall due while its completions arrive. At most one pause starts in PAUSE_GAP cycles, so
  // bulk reads keep most of the time beside any number of express transfers. A longer lone
  // transfer does not arm either, or it would pace the rest of its own data. The take is
  // registered first to keep these counters off the offer path, which is safe because takes are
  // at least two cycles apart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q <= 1'b0;
      bulk_take_q <= 1'b0;
      bulk_take_lines_q <= '0;
    end else begin
      arm_q <= p2_take && p2_express_q && ctx_small_q[p2_ctx_q];
      bulk_take_q <= p2_take && !p2_express_q && beside_q;
      bulk_take_lines_q <= p2_lines_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      express_hold_q <= '0;
      beside_q <= 1'b0;
      bulk_credit_q <= CREDIT_W'(BULK_BURST_LINES * 16);
      pause_gap_q <= '0;
      paused_q <= 1'b0;
    end else begin
      if (arm_q) begin
        express_hold_q <= HOLD_W'(EXPRESS_HOLD);
        beside_q <= 1'b1;
      end else if (express_hold_q != '0) begin
        express_hold_q <= express_hold_q - 1'b1;
        beside_q <= (express_hold_q != HOLD_W'(1));
      end

      if (bulk_take_q) begin
        bulk_credit_q <= bulk_credit_q + CREDIT_W'(BULK_RATE_SIXTEENTHS) -
            CREDIT_W'({bulk_take_lines_q, 4'd0});
      end else if (bulk_credit_q < $signed(CREDIT_W'(BULK_BURST_LINES * 16))) begin
        bulk_credit_q <= bulk_credit_q + CREDIT_W'(BULK_RATE_SIXTEENTHS);
      end

      if (arm_q && (pause_gap_q == '0)) begin
        pause_gap_q <= GAP_W'(PAUSE_GAP);
        paused_q <= 1'b1;
      end else if (pause_gap_q != '0) begin
        pause_gap_q <= pause_gap_q - 1'b1;
        paused_q <= paused_q && (pause_gap_q != GAP_W'(PAUSE_GAP - EXPRESS_PAUSE + 1));
      end
    end
  end

  assign tag_use_express = p2_express_q && tag_express_found_q;
  assign tag_found = tag_use_express || tag_bulk_found_q;
  assign tag_free = tag_use_express ? tag_express_q : tag_bulk_q;
  assign p2_ready = p2_valid_q && tag_found && p2_space && !mrd_valid_q && bytes_push_ready &&
      !quar_write;
  assign p2_take = p2_ready && offer[p2_ctx_q];

  assign take_valid = p2_take;
  assign take_ctx = p2_ctx_q;
  assign take_len = p2_len_q;

  // Free tag search in each range, a cycle ahead. The tag that stage 2 may take now is left out,
  // so the search stays off the offer path, and a tag freed now is found a cycle later.
  always_comb begin
    logic [NUM_RTAG-1:0] free;
    for (int unsigned t = 0; t < BULK_TAGS; t++) begin
      free[t] = !alloc_q[t] && !(p2_ready && !tag_use_express && (tag_bulk_q == RTAG_W'(t)));
    end
    for (int unsigned t = BULK_TAGS; t < NUM_RTAG; t++) begin
      free[t] = 1'b0;
    end
    tag_bulk_next = first_tag(free, tag_bulk_next_found);
    tag_express_next_found = 1'b0;
    tag_express_next = RTAG_W'(BULK_TAGS);
    for (int t = NUM_RTAG - 1; t >= int'(BULK_TAGS); t--) begin
      if (!alloc_q[t] && !(p2_ready && tag_use_express && (tag_express_q == RTAG_W'(t)))) begin
        tag_express_next_found = 1'b1;
        tag_express_next = RTAG_W'(t);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_bulk_found_q <= 1'b0;
      tag_bulk_q <= '0;
      tag_express_found_q <= 1'b0;
      tag_express_q <= RTAG_W'(BULK_TAGS);
    end else begin
      tag_bulk_found_q <= tag_bulk_next_found;
      tag_bulk_q <= tag_bulk_next;
      tag_express_found_q <= tag_express_next_found;
      tag_express_q <= tag_express_next;
    end
  end

  // Read request register. The offer sees bus mastering a cycle late, so a read taken in the
  // cycle it falls is cut here and never offered. Its tag is then ended like a cut at TX.
  assign p2_bme = fn_bme[p2_func_q[FUNC_IDX_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrd_valid_q <= 1'b0;
    end else if (p2_take) begin
      mrd_valid_q <= p2_bme;
    end else if (dma_tx_rd_ready) begin
      mrd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      self_cut_q <= 1'b0;
      self_cut_tag_q <= '0;
    end else begin
      self_cut_q <= p2_take && !p2_bme;
      if (p2_ready) begin
        self_cut_tag_q <= tag_free;
      end
    end
  end

  // The header register and the fields of the free tag are written whenever stage 2 is ready and
  // only the valid bits wait for the offer, which keeps the offer path's fanout small. A tag
  // written without a take is still free, and no reader looks at a free tag.
  always_ff @(posedge clk) begin
    if (p2_ready) begin
      mrd_hdr_q <= '0;
      mrd_hdr_q.kind <= TX_MRD;
      mrd_hdr_q.func <= p2_func_q;
      mrd_hdr_q.addr <= ctx_addr[p2_ctx_q];
      mrd_hdr_q.at <= ctx_at[p2_ctx_q];
      mrd_hdr_q.len_dw <= 10'(p2_len_q[12:2]);
      mrd_hdr_q.first_be <= 4'hf;
      mrd_hdr_q.last_be <= (p2_len_q == 13'd4) ? 4'h0 : 4'hf;
      mrd_hdr_q.tag <= 8'(DATA_TAG_BASE) + tag_free;
      mrd_hdr_q.req_id <= fn_rid[p2_func_q[FUNC_IDX_W-1:0]];
    end
  end

  assign dma_tx_rd_valid = mrd_valid_q;
  assign dma_tx_rd_hdr   = mrd_hdr_q;
  assign dma_tx_rd_data  = '0;
  assign dma_tx_rd_last  = 1'b1;

  // Byte report, two deep, so a take never waits on the writes' report of the same cycle
  bnv_fifo #(
      .DEPTH(2),
      .WIDTH($bits(bytes_t))
  ) u_bytes (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(p2_take),
      .push_ready(bytes_push_ready),
      .push_data({p2_func_q, p2_count_q}),
      .pop_valid(bytes_valid),
      .pop_ready(bytes_ready),
      .pop_data(bytes_head),
      .count(bytes_fifo_count)
  );

  assign bytes_func  = bytes_head.func;
  assign bytes_count = 13'(bytes_head.count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Free list in flops, as a ring from free_head_q. A take pops all of its blocks at once from the
  // head and the return pushes one block per cycle at the tail.
  always_comb begin
    for (int unsigned k = 0; k < READ_BLOCKS; k++) begin
      free_next[k] = free_block_q[free_head_q+BLOCK_W'(k)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NUM_BLOCK; b++) begin
        free_block_q[b] <= BLOCK_W'(b);
      end
      free_head_q  <= '0;
      free_count_q <= FREE_W'(NUM_BLOCK);
    end else begin
      if (give_push) begin
        free_block_q[free_head_q+BLOCK_W'(free_count_q)] <= give_block;
      end
      if (p2_take) begin
        free_head_q <= free_head_q + BLOCK_W'(p2_blocks_q);
      end
      free_count_q <= free_count_q + FREE_W'(give_push) - (p2_take ? FREE_W'(p2_blocks_q) : '0);
    end
  end

  // Block return. A read whose lines are free is picked once the return will be idle next cycle,
  // and its hold clears at the pick, so the tag may be reused while its blocks are still pushed.
  always_comb begin
    logic [NUM_RTAG-1:0] give_req;
    give_req  = hold_q & lines_free_q;
    give_pick = first_tag(give_req, give_found);
  end

  assign give_go = give_found && !give_pend_q && (give_left_q <= BCOUNT_W'(1));
  assign give_push = (give_left_q != '0);
  assign give_block = give_blocks_q[give_index_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      give_pend_q  <= 1'b0;
      give_left_q  <= '0;
      give_index_q <= '0;
    end else begin
      give_pend_q <= give_go;
      if (give_pend_q) begin
        give_left_q  <= give_rec.count;
        give_index_q <= '0;
      end else if (give_push) begin
        give_left_q  <= give_left_q - 1'b1;
        give_index_q <= give_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (give_pend_q) begin
      give_blocks_q <= give_rec.blocks;
    end
  end

  // Tag table copies, written at issue
  // Tag table copies, written at issue
  bnv_dma_tag_ram #(
      .DEPTH(NUM_RTAG),
      .WIDTH($bits(cpl_rec_t))
  ) u_cpl_rec (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(cin_rd_en),
      .rd_addr(cin_rd_tag),
      .rd_data(c0_rec),
      .wr_en(p2_ready),
      .wr_addr(tag_free),
      .wr_data({p2_func_q, p2_ctx_q, free_next, p2_off_q, p2_len_q})
  );

  bnv_dma_tag_ram #(
      .DEPTH(NUM_RTAG),
      .WIDTH($bits(wr_rec_t))
  ) u_wr_rec (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(wr_pick_go),
      .rd_addr(wr_pick),
      .rd_data(pend_rec),
      .wr_en(p2_ready),
      .wr_addr(tag_free),
      .wr_data({p2_func_q, p2_ctx_q, p2_axi_line_q, free_next, p2_off_q, p2_len_q})
  );

  bnv_dma_tag_ram #(
      .DEPTH(NUM_RTAG),
      .WIDTH($bits(give_rec_t))
  ) u_give_rec (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(give_go),
      .rd_addr(give_pick),
      .rd_data(give_rec),
      .wr_en(p2_ready),
      .wr_addr(tag_free),
      .wr_data({p2_blocks_q, free_next})
  );

  // The sweep copy also takes the stamp of a tag entering quarantine, and a take waits for it
  assign time_wr_en   = p2_ready || quar_write;
  assign time_wr_addr = quar_write ? err_tag_q : tag_free;
  assign time_wr_data = quar_write ? {err_func_q, err_ctx_q, now_q} : {p2_func_q, p2_ctx_q, now_q};

  bnv_dma_tag_ram #(
      .DEPTH(NUM_RTAG),
      .WIDTH($bits(time_rec_t))
  ) u_time_rec (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(1'b1),
      .rd_addr(sweep_q),
      .rd_data(sweep_rec),
      .wr_en(time_wr_en),
      .wr_addr(time_wr_addr),
      .wr_data(time_wr_data)
  );

  // Completion input register, with the table reads of a first beat issued alongside
  assign cin_rd_en = rx_dma_cpl_valid && (rx_cpl_beat.tag >= 8'(DATA_TAG_BASE)) &&
      rx_cpl_beat.first;
  assign cin_rd_tag = RTAG_W'(rx_cpl_beat.tag - 8'(DATA_TAG_BASE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cin_valid_q <= 1'b0;
      cin_tag_q   <= '0;
    end else begin
      cin_valid_q <= rx_dma_cpl_valid && (rx_cpl_beat.tag >= 8'(DATA_TAG_BASE));
      if (rx_dma_cpl_valid) begin
        cin_tag_q <= cin_rd_tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rx_dma_cpl_valid) begin
      cin_beat_q <= rx_cpl_beat;
    end
  end

  // Bytes received per tag, read with the first beat of each completion
  bnv_dma_tag_ram #(
      .DEPTH(NUM_RTAG),
      .WIDTH(13)
  ) u_recv (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(cin_rd_en),
      .rd_addr(cin_rd_tag),
      .rd_data(recv_rd_data),
      .wr_en(c0_write),
      .wr_addr(c0_tag),
      .wr_data(c0_recv_next)
  );

  // Completion stage 0: check and place the beat. A completion's beats arrive together, so the
  // later beats continue from registers that the first beat set up.
  always_comb begin
    c0_tag = cin_tag_q;
    c0_first = cin_beat_q.first;
    c0_hit = cin_valid_q && alloc_q[c0_tag];
    // Raw completion fields: a byte count of 0 is 4,096 and a length of 0 is 1,024 dwords
    c0_byte_count = (cin_beat_q.byte_count == '0) ? 13'd4096 : 13'(cin_beat_q.byte_count);
    c0_len_dw = (cin_beat_q.len_dw == '0) ? 11'd1024 : 11'(cin_beat_q.len_dw);
    c0_len = c0_first ? c0_rec.len : cur_len_q;
    c0_blocks = c0_first ? c0_rec.blocks : cur_blocks_q;
    c0_recv = c0_first ? (got_q[c0_tag] ? recv_rd_data : '0) : cur_recv_q;
    c0_dw = c0_first ? c0_len_dw : cur_dw_q;
    c0_beat_dw = (c0_dw >= 11'd16) ? 5'd16 : 5'(c0_dw);
    if (!cin_beat_q.has_data) begin
      c0_beat_dw = '0;
    end
    c0_dst = c0_first ? 13'(c0_rec.off) + (c0_rec.len - c0_byte_count) : cur_dst_q;
    c0_bad = c0_first && ((cin_beat_q.status != CPL_SC) || !cin_beat_q.has_data ||
                          (cin_beat_q.req_id != fn_rid[c0_rec.func[FUNC_IDX_W-1:0]]) ||
                          (c0_byte_count != (c0_rec.len - c0_recv)) ||
                          ({c0_len_dw, 2'b00} > c0_byte_count));
    c0_recv_next = c0_recv + 13'({c0_beat_dw, 2'b00});
    c0_final = cin_beat_q.last && (c0_recv_next == c0_len);
    c0_tlp_final = cin_beat_q.last &&
        ((cin_beat_q.status != CPL_SC) || !cin_beat_q.has_data ||
         (c0_byte_count <= {c0_len_dw, 2'b00}));
    // A later beat counts only when the first beat of its completion was taken
    c0_open = c0_hit && (state_q[c0_tag] == TAG_READ) && (c0_first || cur_ok_q);
    c0_write = c0_open && !c0_bad;
    c0_err_event = c0_open && c0_bad;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_ok_q   <= 1'b0;
      c1_write_q <= 1'b0;
      c1_tag_q   <= '0;
    end else begin
      c1_write_q <= c0_write;
      if (cin_valid_q) begin
        cur_ok_q <= c0_write;
        c1_tag_q <= c0_tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cin_valid_q) begin
      cur_dw_q <= c0_dw - 11'(c0_beat_dw);
      cur_dst_q <= c0_dst + 13'({c0_beat_dw, 2'b00});
      cur_recv_q <= c0_recv_next;
      cur_len_q <= c0_len;
      cur_blocks_q <= c0_blocks;
    end
    // Loaded with every beat, so the checks of stage 0 do not drive the wide data register
    if (cin_valid_q) begin
      c1_blocks_q <= c0_blocks;
      c1_dst_q <= c0_dst;
      c1_beat_dw_q <= c0_beat_dw;
      c1_data_q <= cin_beat_q.data;
    end
  end

  // Completion stage 1: dword d of the beat lands in bank (dst + d) mod 16, in the beat's line or
  // the next. A read ends within its 4 KiB, so the next line never wraps into block 0 when written.
  assign c1_line = c1_dst_q[11:6];
  assign c1_line_next = c1_line + 1'b1;
  assign c1_row = {c1_blocks_q[c1_line[5:LINE_IN_W]], c1_line[LINE_IN_W-1:0]};
  assign c1_row_next = {c1_blocks_q[c1_line_next[5:LINE_IN_W]], c1_line_next[LINE_IN_W-1:0]};

  always_comb begin
    for (int unsigned b = 0; b < 16; b++) begin
      logic [3:0] lane;
      lane = 4'(b) - c1_dst_q[5:2];
      bank_wr_en[b] = c1_write_q && (5'(lane) < c1_beat_dw_q);
      bank_wr_row[b] = (4'(b) < c1_dst_q[5:2]) ? c1_row_next : c1_row;
      bank_wr_data[b] = c1_data_q[{lane, 5'd0}+:32];
    end
  end

  for (genvar b = 0; b < 16; b++) begin : g_bank
    bnv_ram_1r1w #(
        .DEPTH(NUM_BLOCK * BLOCK_LINES),
        .WIDTH(32)
    ) u_cbuf (
        .clk(clk),
        .rd_en(w0_fire),
        .rd_addr({wr_rec_q.blocks[wr_beat_q[5:LINE_IN_W]], wr_beat_q[LINE_IN_W-1:0]}),
        .rd_data(bank_rd_data[b]),
        .wr_en(bank_wr_en[b]),
        .wr_addr(bank_wr_row[b]),
        .wr_data(bank_wr_data[b])
    );
  end

  // Writer pick: finished express reads first, then round robin over the others, at or after the
  // pointer first and then from tag 0
  always_comb begin
    logic [NUM_RTAG-1:0] full;
    logic [NUM_RTAG-1:0] upper;
    logic [NUM_RTAG-1:0] fast;
    logic upper_found;
    logic [RTAG_W-1:0] upper_pick;
    logic [RTAG_W-1:0] any_pick;
    logic [RTAG_W-1:0] fast_pick;
    for (int unsigned t = 0; t < NUM_RTAG; t++) begin
      full[t]  = alloc_q[t] && (state_q[t] == TAG_FULL);
      upper[t] = full[t] && (RTAG_W'(t) >= wr_rr_q);
      fast[t]  = full[t] && express_q[t];
    end
    upper_pick = first_tag(upper, upper_found);
    any_pick = first_tag(full, wr_pick_found);
    fast_pick = first_tag(fast, wr_pick_fast);
    wr_pick = wr_pick_fast ? fast_pick : upper_found ? upper_pick : any_pick;
  end

  // A picked read's record arrives a cycle later and goes to the current slot when that is free,
  // else to the next slot. A pick is made only when the next slot will be empty, so the current
  // read is followed without a gap.
  assign cur_free = !wr_busy_q || wr_finish;
  assign cur_from_next = cur_free && next_valid_q;
  assign cur_from_pend = cur_free && !next_valid_q && pend_q;
  assign next_kept = next_valid_q ? (!cur_free || pend_q) : (pend_q && !cur_free);
  assign wr_pick_go = wr_pick_found && !next_kept;
  assign wr_start = cur_from_next || cur_from_pend;
  assign pend_lines = 7'((14'(pend_rec.off) + 14'(pend_rec.len) + 14'd63) >> 6);

  assign axi_awvalid = wr_busy_q && !wr_aw_done_q;
  assign axi_awid = AXI_ID_W'(wr_rec_q.ctx);
  assign axi_awaddr = {wr_rec_q.axi_line, 6'd0};
  assign axi_awlen = 8'(wr_lines_q - 1'b1);
  assign axi_awsize = 3'd6;
  assign axi_awburst = 2'b01;

  assign w0_last = (wr_beat_q + 1'b1) == wr_lines_q;
  assign w0_fire = wr_busy_q && !w_all_sent_q && (!w1_valid_q || axi_wready);

  // A read is done once its last line has been read out and its address taken
  assign wr_finish = wr_busy_q && (w_all_sent_q || (w0_fire && w0_last)) &&
      (wr_aw_done_q || (axi_awvalid && axi_awready));

  always_comb begin
    for (int unsigned b = 0; b < 16; b++) begin
      axi_wdata[32*b+:32] = bank_rd_data[b];
    end
  end

  assign axi_wvalid = w1_valid_q;
  assign axi_wlast  = w1_last_q;
  assign axi_wstrb  = w1_strb_q;
  assign axi_bready = run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
      pend_tag_q <= '0;
      next_valid_q <= 1'b0;
      next_tag_q <= '0;
      wr_busy_q <= 1'b0;
      wr_tag_q <= '0;
      wr_aw_done_q <= 1'b0;
      wr_beat_q <= '0;
      wr_rr_q <= '0;
      w1_valid_q <= 1'b0;
      w1_last_q <= 1'b0;
      w1_strb_q <= '0;
      w_all_sent_q <= 1'b0;
      fin_valid_q <= 1'b0;
      fin_func_q <= '0;
    end else begin
      pend_q <= wr_pick_go;
      if (wr_pick_go) begin
        pend_tag_q <= wr_pick;
      end
      if (wr_pick_go && !wr_pick_fast) begin
        wr_rr_q <= (wr_pick == RTAG_W'(NUM_RTAG - 1)) ? '0 : wr_pick + 1'b1;
      end
      if (pend_q && !cur_from_pend) begin
        next_valid_q <= 1'b1;
        next_tag_q   <= pend_tag_q;
      end else if (cur_from_next) begin
        next_valid_q <= 1'b0;
      end
      if (axi_awvalid && axi_awready) begin
        wr_aw_done_q <= 1'b1;
      end
      if (w0_fire) begin
        logic [6:0] lo;
        logic [6:0] hi;
        lo = (wr_beat_q == '0) ? 7'(wr_rec_q.off) : 7'd0;
        hi = w0_last ? 7'((13'(wr_rec_q.off) + wr_rec_q.len - 13'd1) & 13'h3f) + 7'd1 : 7'd64;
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
        wr_tag_q <= cur_from_next ? next_tag_q : pend_tag_q;
        wr_aw_done_q <= 1'b0;
        wr_beat_q <= '0;
        w_all_sent_q <= 1'b0;
      end
      fin_valid_q <= wr_finish;
      if (wr_finish) begin
        fin_func_q <= wr_rec_q.func;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pend_q && !cur_from_pend) begin
      next_rec_q   <= pend_rec;
      next_lines_q <= pend_lines;
    end
    if (wr_start) begin
      wr_rec_q   <= cur_from_next ? next_rec_q : pend_rec;
      wr_lines_q <= cur_from_next ? next_lines_q : pend_lines;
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
        end else if ((cut_hit && (cut_tag == RTAG_W'(t))) ||
                     (self_cut_q && (self_cut_tag_q == RTAG_W'(t)))) begin
          cut_q[t] <= 1'b1;
        end
      end
    end
  end

  // Timeout sweep, one tag per cycle in three steps: the sweep copy is read, the tag's age is
  // registered, and the tag is decided on. A visit is void when the tag's state or stamp changed
  // after its read, because the age would then belong to the old state.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= '0;
      sa_tag_q <= '0;
      sa_stale_q <= 1'b1;
      sd_tag_q <= '0;
      sd_stale_q <= 1'b1;
      sd_func_q <= '0;
      sd_ctx_q <= '0;
      sd_age_q <= '0;
    end else begin
      sweep_q <= (sweep_q == RTAG_W'(NUM_RTAG - 1)) ? '0 : sweep_q + 1'b1;
      sa_tag_q <= sweep_q;
      sa_stale_q <= c0_err_event && (c0_tag == sweep_q);
      sd_tag_q <= sa_tag_q;
      sd_stale_q <= sa_stale_q || (c0_err_event && (c0_tag == sa_tag_q)) ||
          (time_wr_en && (time_wr_addr == sa_tag_q));
      sd_func_q <= sweep_rec.func;
      sd_ctx_q <= sweep_rec.ctx;
      sd_age_q <= now_q - sweep_rec.stamp;
    end
  end

  // The decision stands aside when the completion path acts on the tag
  always_comb begin
    sd_cut = cut_q[sd_tag_q] || (cut_hit && (cut_tag == sd_tag_q)) ||
        (self_cut_q && (self_cut_tag_q == sd_tag_q));
    sweep_timeout = !sd_stale_q && alloc_q[sd_tag_q] && (state_q[sd_tag_q] == TAG_READ) &&
        ((sd_age_q > STAMP_W'(fw_glb_cfg.read_timeout)) || sd_cut) && !c0_err_event &&
        !(c0_hit && (c0_tag == sd_tag_q)) && !(c1_write_q && (c1_tag_q == sd_tag_q));
    sweep_release = !sd_stale_q && alloc_q[sd_tag_q] && (state_q[sd_tag_q] == TAG_QUAR) &&
        (sd_age_q > STAMP_W'(fw_glb_cfg.quarantine_timeout)) && !(c0_hit && (c0_tag == sd_tag_q));
  end

  // Error report, registered. A tag that enters quarantine gets its new stamp from it.
  assign err_next   = c0_err_event || sweep_timeout;
  assign quar_write = err_valid_q && err_quar_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_tag_q   <= '0;
      err_func_q  <= '0;
      err_ctx_q   <= '0;
      err_quar_q  <= 1'b0;
    end else begin
      err_valid_q <= err_next;
      if (c0_err_event) begin
        err_tag_q  <= c0_tag;
        err_func_q <= c0_rec.func;
        err_ctx_q  <= c0_rec.ctx;
        err_quar_q <= !c0_tlp_final;
      end else if (sweep_timeout) begin
        err_tag_q  <= sd_tag_q;
        err_func_q <= sd_func_q;
        err_ctx_q  <= sd_ctx_q;
        err_quar_q <= !sd_cut;
      end
    end
  end

  assign err_valid = err_valid_q;
  assign err_ctx = err_ctx_q;
  assign drop_valid = err_valid_q;
  assign drop_ctx = err_ctx_q;
  assign done_valid = axi_bvalid;
  assign done_ctx = CTX_W'(axi_bid);
  assign done_err = (axi_bresp != 2'b00);

  // Tag states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= '0;
      express_q <= '0;
      hold_q <= '0;
      lines_free_q <= '0;
      got_q <= '0;
      for (int unsigned t = 0; t < NUM_RTAG; t++) begin
        state_q[t] <= TAG_END;
      end
    end else begin
      // Issue
      if (p2_ready) begin
        express_q[tag_free] <= p2_express_q;
        lines_free_q[tag_free] <= 1'b0;
        got_q[tag_free] <= 1'b0;
        state_q[tag_free] <= TAG_READ;
      end
      if (p2_take) begin
        alloc_q[tag_free] <= 1'b1;
        hold_q[tag_free]  <= 1'b1;
      end

      // Completions
      if (c0_write) begin
        got_q[c0_tag] <= 1'b1;
        if (c0_final) begin
          state_q[c0_tag] <= TAG_FULL;
        end
      end
      if (c0_err_event) begin
        lines_free_q[c0_tag] <= 1'b1;
        state_q[c0_tag] <= c0_tlp_final ? TAG_END : TAG_QUAR;
      end
      if (c0_hit && (state_q[c0_tag] == TAG_QUAR) && c0_tlp_final) begin
        state_q[c0_tag] <= TAG_END;
      end

      // Timeouts
      if (sweep_timeout) begin
        lines_free_q[sd_tag_q] <= 1'b1;
        state_q[sd_tag_q] <= sd_cut ? TAG_END : TAG_QUAR;
      end
      if (sweep_release) begin
        state_q[sd_tag_q] <= TAG_END;
      end

      // Writer
      if (wr_finish) begin
        state_q[wr_tag_q] <= TAG_END;
        lines_free_q[wr_tag_q] <= 1'b1;
      end
      if (wr_pick_go) begin
        state_q[wr_pick] <= TAG_WRITE;
      end

      // Block and tag return
      if (give_go) begin
        hold_q[give_pick] <= 1'b0;
      end
      for (int unsigned t = 0; t < NUM_RTAG; t++) begin
        if (alloc_q[t] && (state_q[t] == TAG_END) && !hold_q[t] &&
            !(p2_ready && (tag_free == RTAG_W'(t)))) begin
          alloc_q[t] <= 1'b0;
        end
      end
    end
  end

  // Read tags held per function, from issue until the read's data is written, it fails or it
  // enters quarantine. A quarantined tag has given back its lines and drops its late completion,
  // so it does not hold the function's reset, which would otherwise wait up to
  // QUARANTINE_TIMEOUT cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FUNC; f++) begin
        logic inc;
        logic err_dec;
        logic fin_dec;
        inc = p2_take && (p2_func_q[FUNC_IDX_W-1:0] == FUNC_IDX_W'(f));
        err_dec = err_valid_q && (err_func_q[FUNC_IDX_W-1:0] == FUNC_IDX_W'(f));
        fin_dec = fin_valid_q && (fin_func_q[FUNC_IDX_W-1:0] == FUNC_IDX_W'(f));
        if (inc || err_dec || fin_dec) begin
          held_q[f] <= held_q[f] + HELD_W'(inc) - HELD_W'(err_dec) - HELD_W'(fin_dec);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      h2c_fn_busy[f] = (held_q[f] != '0);
    end
  end

endmodule
