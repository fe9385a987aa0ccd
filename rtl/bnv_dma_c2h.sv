// Controller-to-host mover: buffer reads over AXI and MWr TLPs to the host.
// A planner cuts the offered segments into MWr at the function's MPS and reserves their buffer
// lines in one of two 128-line staging rings, so read data always has a place. Each ring sends in
// plan order, and the express ring, which takes the first 4 KiB of a lone transfer of a function,
// goes ahead of the bulk ring four MWr to one, so a light function never waits behind another
// function's whole plan. A lone transfer of a function with more commands waiting is planned into
// the express ring only while it holds few lines, and a light one is planned ahead of it. An MWr
// leaves only with all its lines in, and one with a line read in error, or of a function without
// bus mastering, is dropped whole.
module bnv_dma_c2h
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
    input logic [NUM_CTX-1:0] ctx_light,
    input logic [NUM_CTX-1:0][FUNC_W-1:0] ctx_func,
    input logic [NUM_CTX-1:0][AXI_ADDR_W-1:0] ctx_buf,
    input logic [NUM_CTX-1:0][XFER_LEN_W-1:0] ctx_pos,
    input logic [NUM_CTX-1:0][ADDR_W-1:0] ctx_addr,
    input logic [NUM_CTX-1:0][12:0] ctx_rem,
    input logic [NUM_CTX-1:0] ctx_at,
    input logic [NUM_CTX-1:0][EPOCH_W-1:0] ctx_epoch,
    output logic take_valid,
    output logic [CTX_W-1:0] take_ctx,
    output logic [12:0] take_len,
    output logic tlp_done_valid,
    output logic [CTX_W-1:0] tlp_done_ctx,
    output logic sop_valid,
    output logic [CTX_W-1:0] sop_ctx,
    output logic err_valid,
    output logic [CTX_W-1:0] err_ctx,
    output logic drop_valid,
    output logic [CTX_W-1:0] drop_ctx,
    output logic drop_rel_valid,
    output epoch_rel_t drop_rel,
    output logic bytes_valid,
    output logic [FUNC_W-1:0] bytes_func,
    output logic [12:0] bytes_count,

    output logic dma_tx_wr_valid,
    input logic dma_tx_wr_ready,
    output tx_hdr_t dma_tx_wr_hdr,
    output logic [TLP_W-1:0] dma_tx_wr_data,
    output logic dma_tx_wr_last,
    output logic [AXI_ID_W-1:0] axi_arid,
    output logic [AXI_ADDR_W-1:0] axi_araddr,
    output logic [7:0] axi_arlen,
    output logic [2:0] axi_arsize,
    output logic [1:0] axi_arburst,
    output logic axi_arvalid,
    input logic axi_arready,
    // IDs are context numbers, so the top ID bit is always zero
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [AXI_ID_W-1:0] axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [AXI_DATA_W-1:0] axi_rdata,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,
    input logic axi_rvalid,
    output logic axi_rready,
    input logic [NUM_FUNC-1:0] fn_bme,
    input logic [NUM_FUNC-1:0][2:0] fn_mps
);

  logic run_q;
  localparam int unsigned NUM_RING = 2;
  localparam logic RING_BULK = 1'b0;
  localparam logic RING_EXPRESS = 1'b1;
  localparam int unsigned RING_LINES = 128;
  localparam int unsigned LINE_W = 7;
  localparam int unsigned EXPRESS_RUN = 4;
  localparam int unsigned AR_DEPTH = 8;
  localparam int unsigned BULK_READ_LINES = 32;
  localparam int unsigned BULK_READ_LINES_BESIDE = 8;
  localparam int unsigned BULK_READY_LINES = 16;
  // A function that is not light plans into the express ring only below this many lines in use,
  // so a queue-depth-1 function's MWr wait behind at most about 1 KiB of its MWr
  localparam int unsigned HEAVY_EXPRESS_LINES = 16;
  // Enough planned 128-byte MWr to cover a ring, because a TLP leaves only with all its lines in
  localparam int unsigned TX_DEPTH = 48;
  localparam int unsigned RQ_DEPTH = 16;
  localparam int unsigned FUNC_IDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [FUNC_W-1:0] func;
    logic [ADDR_W-1:0] addr;
    logic at;
    logic [EPOCH_W-1:0] epoch;
    logic rel;
    logic [12:0] len;
    logic ring;
    logic [LINE_W-1:0] base;
    logic [LINE_W:0] lines;
    logic [LINE_W-1:0] ar_base;
    logic [LINE_W:0] ar_lines;
    logic [3:0] shift;
    logic [AXI_ADDR_W-1:0] axi_addr;
  } desc_t;

  typedef struct packed {
    logic ring;
    logic [LINE_W-1:0] base;
    logic [LINE_W-1:0] beats;
  } rtrack_t;

  // Planner
  logic [CTX_W-1:0] plan_rr_q;
  logic plan_found;
  logic [CTX_W-1:0] plan_ctx;
  logic [NUM_CTX-1:0] seg_open_q;
  logic [NUM_CTX-1:0] seg_ring_q;
  logic [NUM_CTX-1:0] fresh_ring;
  logic [NUM_CTX-1:0] ctx_ring;
  logic [NUM_CTX-1:0] ctx_ring_q;
  logic p1_valid_q;
  logic [CTX_W-1:0] p1_ctx_q;
  logic p1_ring_q;
  logic [2:0] plan_mps;
  logic [2:0] p1_mps_q;
  logic [12:0] p1_addr_q;
  logic [12:0] p1_rem_q;
  logic [XFER_LEN_W-1:0] p1_pos_q;
  logic [12:0] p1_mps_bytes;
  logic [12:0] p1_to_mps;
  logic [12:0] p1_len;
  logic [LINE_W:0] p1_lines;
  logic p1_fit;
  logic p1_heavy;
  logic p1_take;
  logic p1_share;
  logic [LINE_W:0] p1_new_lines;
  logic blocked_q;
  logic blocked_ring_q;
  logic stick_q;
  logic stick_light_q;
  logic [CTX_W-1:0] stick_ctx_q;
  logic [NUM_RING-1:0][CTX_W-1:0] last_ctx_q;
  logic [NUM_RING-1:0][XFER_LEN_W-1:0] last_end_q;
  desc_t p1_desc;
  logic [NUM_RING-1:0][LINE_W-1:0] alloc_q;
  logic [NUM_RING-1:0][LINE_W:0] used_q;
  logic [NUM_RING-1:0][LINE_W:0] free_lines;

  // Descriptor queues
  logic [NUM_RING-1:0] arq_push_ready;
  logic [NUM_RING-1:0] arq_valid;
  logic [NUM_RING-1:0] arq_pop;
  // Queue occupancies are not needed, push_ready is enough
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_RING-1:0][$clog2(AR_DEPTH+1)-1:0] arq_count;
  wire [NUM_RING-1:0][$clog2(TX_DEPTH+1)-1:0] txq_count;
  wire [NUM_CTX-1:0][$clog2(RQ_DEPTH+1)-1:0] rq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // The address queue carries the whole descriptor, and the read side uses part of it
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t [NUM_RING-1:0] arq_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_RING-1:0] txq_push_ready;
  logic [NUM_RING-1:0] txq_valid;
  logic [NUM_RING-1:0] txq_pop;
  desc_t [NUM_RING-1:0] txq_head;

  // Read address issue
  logic ar_ring;
  logic ar_hold_q;
  logic ar_hold_ring_q;
  logic [NUM_RING-1:0][LINE_W:0] ar_done_q;
  logic [NUM_RING-1:0][LINE_W:0] reading_q;
  logic bulk_read_room;
  logic [LINE_W:0] bulk_ready_q;
  // The read side uses part of the descriptor
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t ar_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LINE_W:0] ar_done;
  logic [LINE_W:0] ar_left;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic [LINE_W:0] ar_beats;
  logic [NUM_RING-1:0][LINE_W:0] ring_left;
  logic [NUM_RING-1:0][AXI_ADDR_W-1:0] ring_addr;
  logic [NUM_RING-1:0][LINE_W:0] ring_beats;
  logic [NUM_CTX-1:0] rq_push_ready;
  // Read data never arrives for an ID without an open burst; the bound checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CTX-1:0] rq_pop_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  rtrack_t [NUM_CTX-1:0] rq_head;
  logic ar_fire;

  // Read data
  logic [NUM_CTX-1:0][LINE_W-1:0] r_count_q;
  logic [CTX_W-1:0] r_ctx;
  logic r_ring;
  logic [LINE_W-1:0] r_line;
  logic [NUM_RING-1:0][RING_LINES-1:0] line_valid_q;
  logic [NUM_RING-1:0][RING_LINES-1:0] line_err_q;
  logic [NUM_RING-1:0][RING_LINES-1:0] head_span;
  logic [NUM_RING-1:0] head_all_in;
  logic [NUM_RING-1:0] head_ready;
  logic t0_all_in;
  logic t0_bad;
  logic drop_cur_q;
  logic t0_drop;
  logic t1_drop_q;
  logic [NUM_RING-1:0][RING_LINES-1:0] line_set;
  logic [NUM_RING-1:0][RING_LINES-1:0] line_clr;

  // Both rings share two RAM banks by line parity, the express ring in the upper rows
  logic [1:0] bank_wr_en;
  logic [1:0][LINE_W-1:0] bank_wr_row;
  logic [1:0] bank_rd_en;
  logic [1:0][LINE_W-1:0] bank_rd_row;
  logic [1:0][AXI_DATA_W-1:0] bank_rd_data;

  // Stream
  logic [LINE_W:0] beat_q;
  logic cur_ring_q;
  logic [2:0] express_run_q;
  logic pick_ring;
  logic t0_ring;
  desc_t t0_head;
  logic [LINE_W:0] tlp_beats;
  logic [LINE_W-1:0] t0_line;
  logic [LINE_W-2:0] t0_row_next;
  // Later beats need only the line fields of the head
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t cur_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LINE_W-1:0] cur_line;
  logic [LINE_W-1:0] cur_line_next;
  logic cur_need_next;
  logic t0_ok;
  logic t0_fire;
  logic t0_last;
  logic t1_valid_q;
  logic t1_first_q;
  logic t1_last_q;
  logic t1_bank_q;
  logic [3:0] t1_shift_q;
  // Stage 1 needs only the header fields of the descriptor
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t t1_desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2*TLP_W-1:0] t1_pair;
  logic t1_fire;

  // Line release
  logic done_ring;
  logic [LINE_W-1:0] free_to;
  logic [LINE_W-1:0] freed;
  logic keep_last;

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

  // Ring of each context. A segment stays in the ring of its first MWr, because the MWr that ends
  // it carries the translation release and must leave after the others. A segment left open by a
  // stopped transfer is forgotten when the context starts its next transfer at position 0.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      fresh_ring[c] = ctx_express[c] && (ctx_pos[c][XFER_LEN_W-1:12] == '0);
      ctx_ring[c]   = (seg_open_q[c] && (ctx_pos[c] != '0)) ? seg_ring_q[c] : fresh_ring[c];
    end
  end

  // The ring is registered to keep the position compare off the planner's pick. A take writes the
  // ring it used, so the next MWr of its segment sees it at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_ring_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (p1_take && (p1_ctx_q == CTX_W'(c))) begin
          ctx_ring_q[c] <= p1_desc.rel ? fresh_ring[c] : p1_ring_q;
        end else begin
          ctx_ring_q[c] <= ctx_ring[c];
        end
      end
    end
  end

  // Planner stage 0. A context stays picked until its segment is planned, so its MWr share the
  // buffer line between them and each buffer line is read once. While stage 1 waits for room in
  // one ring, a context bound for the other ring is picked ahead of the one that sticks. A light
  // context bound for the express ring is picked ahead of any other, unless a light one sticks,
  // and the MWr it plans in between cost the other context only a shared first line. Stage 0
  // copies the picked context's segment for stage 1, and when it picks the context that stage 1
  // takes in the same cycle, it copies the segment as that take leaves it.
  always_comb begin
    logic [NUM_CTX-1:0] req;
    logic [NUM_CTX-1:0] other;
    logic other_found;
    logic [CTX_W-1:0] other_ctx;
    req = offer;
    if (p1_valid_q) begin
      req[p1_ctx_q] = 1'b0;
    end
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      other[c] = req[c] && ((blocked_q && (ctx_ring_q[c] != blocked_ring_q)) ||
          ((ctx_ring_q[c] == RING_EXPRESS) && ctx_light[c] && !(stick_q && stick_light_q)));
    end
    other_ctx = rr_pick(other, plan_rr_q, other_found);
    plan_ctx  = rr_pick(req, plan_rr_q, plan_found);
    if (other_found) begin
      plan_ctx = other_ctx;
    end else if (stick_q && offer[stick_ctx_q]) begin
      plan_ctx   = stick_ctx_q;
      plan_found = 1'b1;
    end
    plan_mps = fn_mps[ctx_func[plan_ctx][FUNC_IDX_W-1:0]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_rr_q <= '0;
      p1_valid_q <= 1'b0;
      p1_ctx_q <= '0;
      p1_ring_q <= RING_BULK;
      p1_mps_q <= '0;
      p1_addr_q <= '0;
      p1_rem_q <= '0;
      p1_pos_q <= '0;
      stick_q <= 1'b0;
      stick_ctx_q <= '0;
      blocked_q <= 1'b0;
      blocked_ring_q <= RING_BULK;
      stick_light_q <= 1'b0;
      seg_open_q <= '0;
      seg_ring_q <= '0;
      last_ctx_q <= '0;
      last_end_q <= '0;
    end else begin
      p1_valid_q <= plan_found;
      blocked_q <= p1_valid_q && offer[p1_ctx_q] && !p1_fit;
      blocked_ring_q <= p1_ring_q;
      if (p1_take) begin
        stick_q <= !p1_desc.rel;
        stick_ctx_q <= p1_ctx_q;
        stick_light_q <= (p1_ring_q == RING_EXPRESS) && !p1_heavy;
        seg_open_q[p1_ctx_q] <= !p1_desc.rel;
        seg_ring_q[p1_ctx_q] <= p1_ring_q;
        last_ctx_q[p1_ring_q] <= p1_ctx_q;
        last_end_q[p1_ring_q] <= p1_pos_q + XFER_LEN_W'(p1_len);
      end else if (stick_q && !offer[stick_ctx_q] && !(p1_valid_q && (p1_ctx_q == stick_ctx_q))) begin
        stick_q <= 1'b0;
      end
      if (plan_found) begin
        p1_ctx_q  <= plan_ctx;
        p1_mps_q  <= (plan_mps > 3'd5) ? 3'd5 : plan_mps;
        plan_rr_q <= plan_ctx + 1'b1;
        if (p1_take && (plan_ctx == p1_ctx_q)) begin
          p1_addr_q <= p1_addr_q + p1_len;
          p1_rem_q  <= p1_rem_q - p1_len;
          p1_pos_q  <= p1_pos_q + XFER_LEN_W'(p1_len);
        end else begin
          p1_ring_q <= ctx_ring_q[plan_ctx];
          p1_addr_q <= ctx_addr[plan_ctx][12:0];
          p1_rem_q  <= ctx_rem[plan_ctx];
          p1_pos_q  <= ctx_pos[plan_ctx];
        end
      end
    end
  end

  // Planner stage 1: TLP length and staging lines, from the copy made in stage 0
  always_comb begin
    p1_mps_bytes = 13'd128 << p1_mps_q;
    p1_to_mps = p1_mps_bytes - (p1_addr_q & (p1_mps_bytes - 13'd1));
    p1_len = (p1_rem_q < p1_to_mps) ? p1_rem_q : p1_to_mps;
    p1_lines = (LINE_W + 1)'((14'(p1_pos_q[5:0]) + 14'(p1_len) + 14'd63) >> 6);
    // The first line is shared when the context's previous MWr, the last one planned in its ring,
    // ends in it
    p1_share = (used_q[p1_ring_q] != '0) && (last_ctx_q[p1_ring_q] == p1_ctx_q) &&
        (last_end_q[p1_ring_q] == p1_pos_q) && (p1_pos_q[5:0] != 6'd0);
    p1_new_lines = p1_lines - (p1_share ? (LINE_W + 1)'(1) : '0);
    p1_heavy = (p1_ring_q == RING_EXPRESS) && !ctx_light[p1_ctx_q];
    p1_fit = (p1_new_lines <= free_lines[p1_ring_q]) &&
        ((p1_new_lines == '0) || arq_push_ready[p1_ring_q]) && txq_push_ready[p1_ring_q] &&
        !(p1_heavy && (used_q[RING_EXPRESS] >= (LINE_W + 1)'(HEAVY_EXPRESS_LINES)));
    p1_take = p1_valid_q && offer[p1_ctx_q] && p1_fit;

    p1_desc.ctx = p1_ctx_q;
    p1_desc.func = ctx_func[p1_ctx_q];
    p1_desc.addr = ctx_addr[p1_ctx_q];
    p1_desc.at = ctx_at[p1_ctx_q];
    p1_desc.epoch = ctx_epoch[p1_ctx_q];
    p1_desc.rel = (p1_len == p1_rem_q);
    p1_desc.len = p1_len;
    p1_desc.ring = p1_ring_q;
    p1_desc.base = alloc_q[p1_ring_q] - (p1_share ? LINE_W'(1) : '0);
    p1_desc.lines = p1_lines;
    p1_desc.ar_base = alloc_q[p1_ring_q];
    p1_desc.ar_lines = p1_new_lines;
    p1_desc.shift = p1_pos_q[5:2];
    p1_desc.axi_addr = ctx_buf[p1_ctx_q] +
        AXI_ADDR_W'({p1_pos_q[XFER_LEN_W-1:6] + (p1_share ? 18'd1 : 18'd0), 6'd0});
  end

  assign take_valid = p1_take;
  assign take_ctx   = p1_ctx_q;
  assign take_len   = p1_len;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RING; r++) begin
      free_lines[r] = (LINE_W + 1)'(RING_LINES) - used_q[r];
    end
  end

  // A ring frees lines up to its head TLP, so a planned TLP must be at the head of an empty
  // queue in the next cycle. The RAM-backed queue bypasses its RAM to keep that timing.
  for (genvar r = 0; r < NUM_RING; r++) begin : g_queue
    bnv_fifo #(
        .DEPTH(AR_DEPTH),
        .WIDTH($bits(desc_t))
    ) u_ar_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(p1_take && (p1_ring_q == 1'(r)) && (p1_new_lines != '0)),
        .push_ready(arq_push_ready[r]),
        .push_data(p1_desc),
        .pop_valid(arq_valid[r]),
        .pop_ready(arq_pop[r]),
        .pop_data(arq_head[r]),
        .count(arq_count[r])
    );

    bnv_fifo_ram #(
        .DEPTH(TX_DEPTH),
        .WIDTH($bits(desc_t))
    ) u_tx_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(p1_take && (p1_ring_q == 1'(r))),
        .push_ready(txq_push_ready[r]),
        .push_data(p1_desc),
        .pop_valid(txq_valid[r]),
        .pop_ready(txq_pop[r]),
        .pop_data(txq_head[r]),
        .count(txq_count[r])
    );
  end

  // Read address issue: at most two bursts per TLP, split at a 4 KiB buffer boundary. Express
  // reads go first, and bulk reads are held to BULK_READ_LINES in flight (plus one burst), so an
  // express read waits behind few of them in a buffer that answers in order. While express reads
  // are in flight and the bulk ring has BULK_READY_LINES of data waiting for TX, bulk reads are
  // held to BULK_READ_LINES_BESIDE, so the tighter limit only holds back a ring with data to send.

  // An offered burst keeps its ring and its valid until taken, whatever arrives meanwhile
  assign ar_ring = ar_hold_q ? ar_hold_ring_q :
      (arq_valid[RING_EXPRESS] ? RING_EXPRESS : RING_BULK);
  assign ar_head = arq_head[ar_ring];
  assign ar_done = ar_done_q[ar_ring];

  // Each ring's next burst is worked out before the ring pick, to keep the pick off the adder
  always_comb begin
    for (int unsigned r = 0; r < NUM_RING; r++) begin
      logic [6:0] to_4k;
      ring_left[r] = arq_head[r].ar_lines - ar_done_q[r];
      ring_addr[r] = arq_head[r].axi_addr + AXI_ADDR_W'({ar_done_q[r], 6'd0});
      to_4k = 7'd64 - 7'(ring_addr[r][11:6]);
      ring_beats[r] = (ring_left[r] > (LINE_W + 1)'(to_4k)) ? (LINE_W + 1)'(to_4k) : ring_left[r];
    end
  end

  assign ar_left = ring_left[ar_ring];
  assign ar_addr = ring_addr[ar_ring];
  assign ar_beats = ring_beats[ar_ring];

  assign bulk_read_room = reading_q[RING_BULK] <
      (((reading_q[RING_EXPRESS] != '0) && (bulk_ready_q >= (LINE_W + 1)'(BULK_READY_LINES))) ?
       (LINE_W + 1)'(BULK_READ_LINES_BESIDE) : (LINE_W + 1)'(BULK_READ_LINES));
  assign axi_arvalid = arq_valid[ar_ring] && rq_push_ready[ar_head.ctx] &&
      (ar_hold_q || (ar_ring == RING_EXPRESS) || bulk_read_room);
  assign axi_arid = AXI_ID_W'(ar_head.ctx);
  assign axi_araddr = ar_addr;
  assign axi_arlen = ar_beats - 1'b1;
  assign axi_arsize = 3'd6;
  assign axi_arburst = 2'b01;
  assign ar_fire = axi_arvalid && axi_arready;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RING; r++) begin
      arq_pop[r] = ar_fire && (ar_ring == 1'(r)) && (ar_beats == ar_left);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_done_q <= '0;
      reading_q <= '0;
      ar_hold_q <= 1'b0;
      ar_hold_ring_q <= RING_BULK;
    end else begin
      ar_hold_q <= axi_arvalid && !axi_arready;
      ar_hold_ring_q <= ar_ring;
      if (ar_fire) begin
        ar_done_q[ar_ring] <= (ar_beats == ar_left) ? '0 : ar_done + ar_beats;
      end
      for (int unsigned r = 0; r < NUM_RING; r++) begin
        reading_q[r] <= reading_q[r] + ((ar_fire && (ar_ring == 1'(r))) ? ar_beats : '0) -
            (LINE_W + 1)'(axi_rvalid && (r_ring == 1'(r)));
      end
    end
  end

  // Outstanding bursts per ID, in issue order
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_rq
    localparam logic [CTX_W-1:0] CTX_INDEX = CTX_W'(c);
    bnv_fifo #(
        .DEPTH(RQ_DEPTH),
        .WIDTH($bits(rtrack_t))
    ) u_rq (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(ar_fire && (ar_head.ctx == CTX_INDEX)),
        .push_ready(rq_push_ready[c]),
        .push_data({ar_ring, ar_head.ar_base + LINE_W'(ar_done), LINE_W'(ar_beats)}),
        .pop_valid(rq_pop_valid[c]),
        .pop_ready(axi_rvalid && axi_rlast && (r_ctx == CTX_INDEX)),
        .pop_data(rq_head[c]),
        .count(rq_count[c])
    );
  end

  // Ready only once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Read data into the rings; space was reserved, so R is always taken
  assign axi_rready = run_q;
  assign r_ctx = CTX_W'(axi_rid);
  assign r_ring = rq_head[r_ctx].ring;
  assign r_line = rq_head[r_ctx].base + r_count_q[r_ctx];
  assign err_valid = axi_rvalid && (axi_rresp != 2'b00);
  assign err_ctx = r_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_count_q <= '0;
    end else if (axi_rvalid) begin
      r_count_q[r_ctx] <= axi_rlast ? '0 : r_count_q[r_ctx] + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      bank_wr_en[b]  = axi_rvalid && (r_line[0] == 1'(b));
      bank_wr_row[b] = {r_ring, r_line[LINE_W-1:1]};
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    bnv_ram_1r1w #(
        .DEPTH(RING_LINES),
        .WIDTH(AXI_DATA_W)
    ) u_ring (
        .clk(clk),
        .rd_en(bank_rd_en[b]),
        .rd_addr(bank_rd_row[b]),
        .rd_data(bank_rd_data[b]),
        .wr_en(bank_wr_en[b]),
        .wr_addr(bank_wr_row[b]),
        .wr_data(axi_rdata)
    );
  end

  // Lines of each ring's head TLP, as a mask over the ring
  always_comb begin
    for (int unsigned r = 0; r < NUM_RING; r++) begin
      logic [  RING_LINES-1:0] run;
      logic [2*RING_LINES-1:0] shifted;
      run = (txq_head[r].lines >= (LINE_W + 1)'(RING_LINES)) ? '1 :
          ((RING_LINES'(1) << txq_head[r].lines) - RING_LINES'(1));
      shifted = {{RING_LINES{1'b0}}, run} << txq_head[r].base;
      head_span[r] = shifted[RING_LINES-1:0] | shifted[2*RING_LINES-1:RING_LINES];
      head_all_in[r] = ((line_valid_q[r] & head_span[r]) == head_span[r]);
      head_ready[r] = txq_valid[r] && head_all_in[r];
    end
  end

  // Ring turn at a TLP start: the express ring goes first, except that the bulk ring sends one
  // MWr after every EXPRESS_RUN express MWr that it waited behind, so it is never starved.
  assign pick_ring = (head_ready[RING_EXPRESS] &&
                      !(head_ready[RING_BULK] && (express_run_q == 3'(EXPRESS_RUN)))) ?
      RING_EXPRESS : RING_BULK;
  assign t0_ring = (beat_q == '0) ? pick_ring : cur_ring_q;
  assign t0_head = txq_head[t0_ring];

  // Stream stage 0: the first beat waits for every line of the TLP, later beats find theirs
  assign t0_all_in = head_all_in[t0_ring];
  assign t0_bad = ((line_err_q[t0_ring] & head_span[t0_ring]) != '0) ||
      !fn_bme[t0_head.func[FUNC_IDX_W-1:0]];
  assign tlp_beats = (LINE_W + 1)'((t0_head.len + 13'd63) >> 6);
  assign t0_line = (beat_q == '0) ? t0_head.base : cur_line;
  assign t0_row_next = t0_line[LINE_W-1:1] + (LINE_W - 1)'(t0_line[0]);

  // Later beats of a TLP look up their lines in the ring that the TLP started in, so the turn
  // stays off that path
  assign cur_head = txq_head[cur_ring_q];
  assign cur_line = cur_head.base + LINE_W'(beat_q);
  assign cur_line_next = cur_line + 1'b1;
  assign cur_need_next = (cur_head.shift != '0) && ((beat_q + 1'b1) < cur_head.lines);
  assign t0_ok = (beat_q == '0) ? (txq_valid[t0_ring] && t0_all_in) :
      (txq_valid[cur_ring_q] && line_valid_q[cur_ring_q][cur_line] &&
       (!cur_need_next || line_valid_q[cur_ring_q][cur_line_next]));
  assign t0_drop = (beat_q == '0) ? t0_bad : drop_cur_q;
  assign t0_fire = t0_ok && (!t1_valid_q || t1_drop_q || dma_tx_wr_ready);
  assign t0_last = (beat_q + 1'b1) == tlp_beats;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RING; r++) begin
      txq_pop[r] = t0_fire && t0_last && (t0_ring == 1'(r));
    end
    for (int unsigned b = 0; b < 2; b++) begin
      bank_rd_en[b]  = t0_fire;
      bank_rd_row[b] = {t0_ring, (t0_line[0] == 1'(b)) ? t0_line[LINE_W-1:1] : t0_row_next};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      cur_ring_q <= RING_BULK;
      express_run_q <= '0;
      t1_valid_q <= 1'b0;
      t1_first_q <= 1'b0;
      t1_last_q <= 1'b0;
      t1_bank_q <= 1'b0;
      t1_shift_q <= '0;
      drop_cur_q <= 1'b0;
      t1_drop_q <= 1'b0;
    end else begin
      if (t0_fire) begin
        beat_q <= t0_last ? '0 : beat_q + 1'b1;
        cur_ring_q <= t0_ring;
        drop_cur_q <= t0_drop;
        t1_drop_q <= t0_drop;
        t1_valid_q <= 1'b1;
        t1_first_q <= (beat_q == '0);
        t1_last_q <= t0_last;
        t1_bank_q <= t0_line[0];
        t1_shift_q <= t0_head.shift;
      end else if (t1_fire) begin
        t1_valid_q <= 1'b0;
      end
      if (t0_fire && (beat_q == '0)) begin
        if ((t0_ring == RING_EXPRESS) && head_ready[RING_BULK]) begin
          express_run_q <= express_run_q + 1'b1;
        end else begin
          express_run_q <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (t0_fire) begin
      t1_desc_q <= t0_head;
    end
  end

  // Stream stage 1: rotate down by the transfer's dword offset
  assign t1_pair = t1_bank_q ? {bank_rd_data[0], bank_rd_data[1]} :
      {bank_rd_data[1], bank_rd_data[0]};
  // A dropped TLP runs through the stage without being offered, so its lines are freed in order
  assign t1_fire = t1_valid_q && (t1_drop_q || dma_tx_wr_ready);
  assign dma_tx_wr_valid = t1_valid_q && !t1_drop_q;
  assign dma_tx_wr_last = t1_last_q;
  assign dma_tx_wr_data = TLP_W'(t1_pair >> {t1_shift_q, 5'd0});

  always_comb begin
    dma_tx_wr_hdr = '0;
    dma_tx_wr_hdr.kind = TX_MWR;
    dma_tx_wr_hdr.func = t1_desc_q.func;
    dma_tx_wr_hdr.addr = t1_desc_q.addr;
    dma_tx_wr_hdr.at = t1_desc_q.at;
    dma_tx_wr_hdr.len_dw = 10'(t1_desc_q.len[12:2]);
    dma_tx_wr_hdr.first_be = 4'hf;
    dma_tx_wr_hdr.last_be = (t1_desc_q.len == 13'd4) ? 4'h0 : 4'hf;
    dma_tx_wr_hdr.epoch_release = t1_desc_q.rel;
    dma_tx_wr_hdr.epoch = t1_desc_q.epoch;
  end

  assign tlp_done_valid = t1_fire && t1_last_q;
  assign tlp_done_ctx = t1_desc_q.ctx;
  assign sop_valid = t1_fire && t1_first_q && !t1_drop_q;
  assign sop_ctx = t1_desc_q.ctx;
  assign drop_valid = tlp_done_valid && t1_drop_q;
  assign drop_ctx = t1_desc_q.ctx;
  assign drop_rel_valid = drop_valid && t1_desc_q.rel;
  assign drop_rel.func = t1_desc_q.func;
  assign drop_rel.epoch = t1_desc_q.epoch;
  assign bytes_valid = tlp_done_valid && !t1_drop_q;
  assign bytes_func = t1_desc_q.func;
  assign bytes_count = (t1_desc_q.len + 13'd63) >> 6;

  // A finished MWr frees its lines up to the first line of the next one in its ring, which may
  // share its last. When that ring's queue is empty and the MWr planned in this cycle shares that
  // line, the line is kept, so the plan never waits on the stream's ready.
  assign done_ring = t1_desc_q.ring;
  assign free_to = txq_valid[done_ring] ? txq_head[done_ring].base :
      t1_desc_q.base + LINE_W'(t1_desc_q.lines);
  assign freed = free_to - t1_desc_q.base;
  assign keep_last = !txq_valid[done_ring] && p1_take && p1_share && (p1_ring_q == done_ring);

  // Line ownership: set on read data, cleared when the TLP that reserved them has left
  always_comb begin
    line_set = '0;
    line_clr = '0;
    if (axi_rvalid) begin
      line_set[r_ring][r_line] = 1'b1;
    end
    for (int unsigned l = 0; l < RING_LINES; l++) begin
      logic [LINE_W-1:0] distance;
      distance = LINE_W'(l) - t1_desc_q.base;
      if (tlp_done_valid && (distance < freed) &&
          !(keep_last && (LINE_W'(l) == alloc_q[done_ring] - LINE_W'(1)))) begin
        line_clr[done_ring][l] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
      line_err_q <= '0;
      alloc_q <= '0;
      used_q <= '0;
      bulk_ready_q <= '0;
    end else begin
      line_valid_q <= (line_valid_q & ~line_clr) | line_set;
      line_err_q   <= (line_err_q & ~line_clr) | (err_valid ? line_set : '0);
      for (int unsigned r = 0; r < NUM_RING; r++) begin
        logic [LINE_W:0] taken;
        logic [LINE_W:0] released;
        taken = (p1_take && (p1_ring_q == 1'(r))) ? p1_new_lines : '0;
        released = (tlp_done_valid && (done_ring == 1'(r))) ?
            (LINE_W + 1)'(freed) - (LINE_W + 1)'(keep_last) : '0;
        if (taken != '0) begin
          alloc_q[r] <= alloc_q[r] + LINE_W'(taken);
        end
        used_q[r] <= used_q[r] + taken - released;
        // Every line that leaves was read, so lines in minus lines freed are the ones waiting
        if (1'(r) == RING_BULK) begin
          bulk_ready_q <= bulk_ready_q + (LINE_W + 1)'(axi_rvalid && (r_ring == RING_BULK)) -
              released;
        end
      end
    end
  end

endmodule
