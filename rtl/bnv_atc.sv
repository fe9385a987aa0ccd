// Address translation cache.
// Four clients share one lookup per cycle. Stage p0 picks an operation (invalidation, scrub, a
// replayed miss or a client lookup) and reads its set from the eight way RAMs, and stage p1
// compares the ways against the valid flops, binds hits and pass-through pages to the current
// epoch, sends misses to the MSHRs and clears ways. ATS responses fill through a port of their
// own that chooses the way from the valid and pseudo-LRU flops and owns the RAM write ports, so a
// fill never takes a lookup slot. Every request id has its own waiter entry, so a miss never holds
// up a lookup of another function, and a hit is counted in its epoch a cycle after p1.
module bnv_atc
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC
) (
    input logic clk,
    input logic rst_n,
    input logic fetch_atc_req_valid,
    output logic fetch_atc_req_ready,
    input atc_req_t fetch_atc_req,
    output logic atc_fetch_rsp_valid,
    output atc_rsp_t atc_fetch_rsp,
    input logic prp_atc_req_valid,
    output logic prp_atc_req_ready,
    input atc_req_t prp_atc_req,
    output logic atc_prp_rsp_valid,
    output atc_rsp_t atc_prp_rsp,
    input logic dma_atc_req_valid,
    output logic dma_atc_req_ready,
    input atc_req_t dma_atc_req,
    output logic atc_dma_rsp_valid,
    output atc_rsp_t atc_dma_rsp,
    input logic cpl_atc_req_valid,
    output logic cpl_atc_req_ready,
    input atc_req_t cpl_atc_req,
    output logic atc_cpl_rsp_valid,
    output atc_rsp_t atc_cpl_rsp,
    input logic fetch_atc_rel_valid,
    input epoch_rel_t fetch_atc_rel,
    input logic prp_atc_rel_valid,
    input epoch_rel_t prp_atc_rel,
    input logic dma_atc_rel_valid,
    input epoch_rel_t dma_atc_rel,
    input logic tx_atc_rel_valid,
    input epoch_rel_t tx_atc_rel,
    input logic cpl_atc_rel_valid,
    input epoch_rel_t cpl_atc_rel,
    output logic ats_req_valid,
    input logic ats_req_ready,
    output ats_req_t ats_req,
    input logic ats_in_valid,
    output logic ats_in_ready,
    input ats_in_t ats_in,
    output logic ats_cpl_valid,
    input logic ats_cpl_ready,
    output ats_cpl_t ats_cpl,
    input logic life_atc_flush_valid,
    input logic [FUNC_W-1:0] life_atc_flush_func,
    output logic [NUM_FUNC-1:0] atc_fn_busy,
    input logic [NUM_FUNC-1:0] fn_ats_en,
    input logic [NUM_FUNC-1:0] fn_bme,
    input fn_state_e [NUM_FUNC-1:0] life_fn_state,
    // Clients check their own generations
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    /* verilator lint_on UNUSEDSIGNAL */
    input fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg
);

  localparam int unsigned NUM_CLIENT = 4;
  localparam int unsigned CLIENT_W = 2;
  localparam int unsigned SET_W = $clog2(ATC_SETS);
  localparam int unsigned WAY_W = $clog2(ATC_WAYS);
  localparam int unsigned CGEN_W = 4;
  localparam int unsigned ID_W = 6;
  localparam int unsigned WCOUNT_W = CLIENT_W + ID_W + 1;
  localparam int unsigned RSP_CNT_W = 7;
  localparam int unsigned MSHR_FN_CAP = 8;
  localparam int unsigned NUM_REL = 5;

  typedef enum logic [2:0] {
    OP_NONE = 3'd0,
    OP_LOOKUP = 3'd1,
    OP_INV_PAGE = 3'd2,
    OP_INV_RANGE = 3'd3,
    OP_SCRUB = 3'd4
  } op_e;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [CGEN_W-1:0] cgen;
    logic [PAGE_W-1:0] page;
    logic read_ok;
    logic write_ok;
    logic [PAGE_W-1:0] xpage;
  } way_t;

  // Client arbitration
  logic [NUM_CLIENT-1:0] client_valid;
  atc_req_t [NUM_CLIENT-1:0] client_req;
  logic [NUM_CLIENT-1:0] client_ready;
  logic [NUM_CLIENT-1:0] client_open;
  logic [CLIENT_W-1:0] client_rr_q;
  logic client_pick_valid;
  logic [CLIENT_W-1:0] client_pick;
  atc_req_t pick_req;
  logic [NUM_CLIENT-1:0][SET_W-1:0] client_set;
  logic [SET_W-1:0] replay_set;
  logic [SET_W-1:0] inval_set;

  // Stage p0
  op_e p0_op;
  logic p0_replay;
  atc_req_t p0_req;
  logic [CLIENT_W-1:0] p0_client;
  logic [FUNC_W-1:0] p0_func;
  logic [PAGE_W-1:0] p0_page;
  logic [SET_W-1:0] p0_set;
  logic [SET_W-1:0] lookup_set;
  logic scrub_urgent;
  logic [SET_W-1:0] scrub_set_q;

  // Stage p1
  op_e p1_op_q;
  logic p1_replay_q;
  // The generation travels along for the clients, which check it themselves
  /* verilator lint_off UNUSEDSIGNAL */
  atc_req_t p1_req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CLIENT_W-1:0] p1_client_q;
  logic [SET_W-1:0] p1_set_q;
  way_t [ATC_WAYS-1:0] way_ram_rd;
  logic [CGEN_W-1:0] cgen_next;
  logic [CGEN_W-1:0] p1_cgen_q;
  logic p1_ats_en_q;
  logic bind_valid_q;
  logic [FUNC_W-1:0] bind_func_q;
  way_t [ATC_WAYS-1:0] way_rd;
  logic [ATC_WAYS-1:0] p1_valid;
  logic [ATC_WAYS-1:0] p1_tag_match;
  logic [ATC_WAYS-1:0] p1_hit_way;
  logic [ATC_WAYS-1:0] p1_clear_way;
  logic p1_hit;
  logic [PAGE_W-1:0] p1_hit_xpage;
  logic [WAY_W-1:0] p1_hit_index;
  logic p1_pass;
  logic p1_miss_answer;
  logic [PAGE_W-1:0] p1_miss_xpage;
  logic p1_miss_ok;
  logic p1_lookup;
  logic p1_deliver;
  atc_rsp_t p1_rsp;
  logic p1_inval;
  logic p1_bump;

  // Set state in flops: valid bits and pseudo-LRU trees
  logic [ATC_SETS-1:0][ATC_WAYS-1:0] valid_q;
  logic [ATC_SETS-1:0][ATC_WAYS-2:0] plru_q;
  logic [ATC_WAYS-2:0] hit_touch_mask;
  logic [ATC_WAYS-2:0] hit_touch_value;

  // Fill port, and its copy for the next cycle's forward
  logic [ATC_WAYS-1:0] fill_set_valid;
  logic [ATC_WAYS-2:0] fill_tree;
  logic [WAY_W-1:0] fill_way;
  logic [ATC_WAYS-2:0] fill_touch_mask;
  logic [ATC_WAYS-2:0] fill_touch_value;
  logic [ATC_WAYS-1:0] way_wr_en;
  way_t way_wr_data;
  logic wb_valid_q;
  logic [SET_W-1:0] wb_set_q;
  logic [ATC_WAYS-1:0] wb_way_q;
  way_t wb_data_q;

  // Per-function generations
  logic [NUM_FUNC-1:0][CGEN_W-1:0] cgen_q;
  logic [NUM_FUNC-1:0][CGEN_W-1:0] cgen_floor_q;
  logic [NUM_FUNC-1:0][CGEN_W-1:0] cgen_lap_q;
  logic [NUM_FUNC-1:0] gen_room;
  logic [NUM_FUNC-1:0] gen_room_range;
  logic [NUM_FUNC-1:0] flush_pend_q;
  logic [NUM_FUNC-1:0] flush_now;
  logic [NUM_FUNC-1:0] flush_start;
  logic [NUM_FUNC-1:0] ats_en_q;
  logic [NUM_FUNC-1:0] fn_blocked_q;
  logic run_q;

  // Misses
  logic replay_valid;
  logic replay_urgent;
  logic [CLIENT_W-1:0] replay_client;
  atc_req_t replay_req;
  logic replay_take;
  logic [NUM_CLIENT-1:0] wait_ready_client;
  logic [NUM_CLIENT-1:0] wait_block_q;
  logic wait_deliver_valid;
  logic [CLIENT_W-1:0] wait_deliver_client;
  atc_rsp_t wait_deliver_rsp;
  logic fill_valid;
  logic [SET_W-1:0] fill_set;
  logic [FUNC_W-1:0] fill_func;
  logic [PAGE_W-1:0] fill_page;
  logic fill_read_ok;
  logic fill_write_ok;
  logic [PAGE_W-1:0] fill_xpage;
  logic bind_fill_valid;
  logic [FUNC_W-1:0] bind_fill_func;
  logic [WCOUNT_W-1:0] bind_fill_count;
  logic [RSP_CNT_W-1:0] rsp_in_count;
  logic [RSP_CNT_W-1:0] rsp_out_count;
  logic [NUM_FUNC-1:0] miss_fn_busy;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic inval_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  // Invalidations
  logic inval_apply_valid;
  logic [FUNC_W-1:0] inval_apply_func;
  logic [PAGE_W-1:0] inval_apply_page;
  logic inval_apply_range;
  logic [NUM_FUNC-1:0] inval_fn_range_wait;

  // Epochs
  logic [NUM_REL-1:0] rel_valid_q;
  epoch_rel_t [NUM_REL-1:0] rel_q;
  logic [NUM_FUNC-1:0][EPOCH_W-1:0] epoch_cur;
  logic [NUM_FUNC-1:0][EPOCH_W-1:0] epoch_oldest;
  logic [NUM_FUNC-1:0] epoch_room;
  logic [NUM_FUNC-1:0] epoch_busy;

  // Delivery, one register per client
  logic [NUM_CLIENT-1:0] dlv_valid_q;
  atc_rsp_t [NUM_CLIENT-1:0] dlv_rsp_q;

  // Client arbitration, round robin
  assign client_valid = {
    cpl_atc_req_valid, dma_atc_req_valid, prp_atc_req_valid, fetch_atc_req_valid
  };
  assign client_req = {cpl_atc_req, dma_atc_req, prp_atc_req, fetch_atc_req};

  // A client whose ready waiter lost its port to p1 last cycle sits out one lookup. No client
  // is picked before the run flag is set, which keeps every request ready low until then.
  assign client_open = client_valid & ~wait_block_q & {NUM_CLIENT{run_q}};

  always_comb begin
    client_pick_valid = 1'b0;
    client_pick = '0;
    for (int k = NUM_CLIENT; k >= 1; k--) begin
      if (client_open[CLIENT_W'(client_rr_q+CLIENT_W'(k))]) begin
        client_pick_valid = 1'b1;
        client_pick = CLIENT_W'(client_rr_q + CLIENT_W'(k));
      end
    end
  end

  assign pick_req = client_req[client_pick];

  // Set index: the function's base plus the page bits that select within its range
  function automatic logic [SET_W-1:0] set_of(
      input logic [SET_W-1:0] base, input logic [2:0] span_log2, input logic [SET_W-1:0] page_low);
    logic [SET_W-1:0] span_mask;
    span_mask = SET_W'((8'd1 << span_log2) - 8'd1);
    return base + (page_low & span_mask);
  endfunction

  // Every candidate's set is formed beside the pick, which then only selects one
  always_comb begin
    for (int c = 0; c < NUM_CLIENT; c++) begin
      client_set[c] = set_of(
          fw_fn_cfg[client_req[c].func].cache_set_base,
          fw_fn_cfg[client_req[c].func].cache_set_log2,
          client_req[c].page[SET_W-1:0]
      );
    end
    replay_set = set_of(
        fw_fn_cfg[replay_req.func].cache_set_base,
        fw_fn_cfg[replay_req.func].cache_set_log2,
        replay_req.page[SET_W-1:0]
    );
    inval_set = set_of(
        fw_fn_cfg[inval_apply_func].cache_set_base,
        fw_fn_cfg[inval_apply_func].cache_set_log2,
        inval_apply_page[SET_W-1:0]
    );
  end

  // Stage p0: invalidations first, then an urgent scrub, then a replay that has waited, then
  // client lookups and idle replays
  assign scrub_urgent = |((~gen_room & flush_pend_q) | (~gen_room_range & inval_fn_range_wait));
  assign p0_replay = replay_valid && !wait_block_q[replay_client] &&
      (replay_urgent || !client_pick_valid);
  assign p0_req = p0_replay ? replay_req : pick_req;
  assign p0_client = p0_replay ? replay_client : client_pick;
  assign lookup_set = p0_replay ? replay_set : client_set[client_pick];

  always_comb begin
    p0_op = OP_NONE;
    p0_func = p0_req.func;
    p0_page = p0_req.page;
    p0_set = lookup_set;
    if (inval_apply_valid) begin
      p0_op = inval_apply_range ? OP_INV_RANGE : OP_INV_PAGE;
      p0_func = inval_apply_func;
      p0_page = inval_apply_page;
      p0_set = inval_set;
    end else if (scrub_urgent || !(client_pick_valid || p0_replay)) begin
      p0_op  = OP_SCRUB;
      p0_set = scrub_set_q;
    end else begin
      p0_op = OP_LOOKUP;
    end
  end

  assign replay_take = (p0_op == OP_LOOKUP) && p0_replay;
  assign fetch_atc_req_ready = (p0_op == OP_LOOKUP) && !p0_replay && (client_pick == 2'd0);
  assign prp_atc_req_ready = (p0_op == OP_LOOKUP) && !p0_replay && (client_pick == 2'd1);
  assign dma_atc_req_ready = (p0_op == OP_LOOKUP) && !p0_replay && (client_pick == 2'd2);
  assign cpl_atc_req_ready = (p0_op == OP_LOOKUP) && !p0_replay && (client_pick == 2'd3);
  assign client_ready = {
    cpl_atc_req_ready, dma_atc_req_ready, prp_atc_req_ready, fetch_atc_req_ready
  };

  // Run flag, low in reset and set on the first edge after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_rr_q <= '0;
      scrub_set_q <= '0;
      p1_op_q <= OP_NONE;
      p1_replay_q <= 1'b0;
    end else begin
      if (|client_ready) begin
        client_rr_q <= client_pick;
      end
      if (p0_op == OP_SCRUB) begin
        scrub_set_q <= scrub_set_q + 1'b1;
      end
      p1_op_q <= p0_op;
      p1_replay_q <= replay_take;
    end
  end

  // The function's generation as p1 will see it, with this cycle's bump applied
  always_comb begin
    cgen_next = cgen_q[p0_func];
    if ((p1_bump && (p1_req_q.func == p0_func)) || flush_now[p0_func]) begin
      cgen_next = cgen_q[p0_func] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (p0_op != OP_NONE) begin
      p1_cgen_q <= cgen_next;
      p1_ats_en_q <= fn_ats_en[p0_func];
      p1_req_q <= '{
          func: p0_func,
          gen: p0_req.gen,
          page: p0_page,
          write: p0_req.write,
          id: p0_req.id
      };
      p1_client_q <= p0_client;
      p1_set_q <= p0_set;
    end
  end

  // Way RAMs, one word per set. The fill port is their only writer.
  for (genvar w = 0; w < ATC_WAYS; w++) begin : g_way
    bnv_ram_1r1w #(
        .DEPTH(ATC_SETS),
        .WIDTH($bits(way_t))
    ) u_way_ram (
        .clk(clk),
        .rd_en(p0_op != OP_NONE),
        .rd_addr(p0_set),
        .rd_data(way_ram_rd[w]),
        .wr_en(way_wr_en[w]),
        .wr_addr(fill_set),
        .wr_data(way_wr_data)
    );
  end

  // A fill in the cycle p0 read the set is not in the read data, so forward it. The valid bits
  // are read from their flops in p1 and already hold that fill.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= fill_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      wb_set_q  <= fill_set;
      wb_way_q  <= way_wr_en;
      wb_data_q <= way_wr_data;
    end
  end

  always_comb begin
    p1_valid = valid_q[p1_set_q];
    for (int w = 0; w < ATC_WAYS; w++) begin
      way_rd[w] = way_ram_rd[w];
      if (wb_valid_q && wb_way_q[w] && (wb_set_q == p1_set_q)) begin
        way_rd[w] = wb_data_q;
      end
    end
  end

  // Pseudo-LRU points away from the way just used. A touch writes only the nodes on the way's
  // path, so it needs no read of the tree.
  function automatic logic [ATC_WAYS-2:0] plru_path(input logic [WAY_W-1:0] way);
    logic [ATC_WAYS-2:0] mask;
    int node;
    mask = '0;
    node = 0;
    for (int level = 0; level < WAY_W; level++) begin
      mask[node] = 1'b1;
      node = 2 * node + 1 + int'(way[WAY_W-1-level]);
    end
    return mask;
  endfunction

  function automatic logic [ATC_WAYS-2:0] plru_away(input logic [WAY_W-1:0] way);
    logic [ATC_WAYS-2:0] value;
    int node;
    value = '0;
    node = 0;
    for (int level = 0; level < WAY_W; level++) begin
      value[node] = !way[WAY_W-1-level];
      node = 2 * node + 1 + int'(way[WAY_W-1-level]);
    end
    return value;
  endfunction

  // Stage p1: compare
  always_comb begin
    for (int w = 0; w < ATC_WAYS; w++) begin
      p1_tag_match[w] = p1_valid[w] && (way_rd[w].func == p1_req_q.func) &&
          (way_rd[w].page == p1_req_q.page);
      p1_hit_way[w] = p1_tag_match[w] && (way_rd[w].cgen == p1_cgen_q) &&
          (p1_req_q.write ? way_rd[w].write_ok : way_rd[w].read_ok);
    end
  end

  always_comb begin
    p1_hit_xpage = way_rd[0].xpage;
    p1_hit_index = '0;
    for (int w = ATC_WAYS - 1; w >= 0; w--) begin
      if (p1_hit_way[w]) begin
        p1_hit_xpage = way_rd[w].xpage;
        p1_hit_index = WAY_W'(w);
      end
    end
  end

  assign p1_lookup = (p1_op_q == OP_LOOKUP);
  assign p1_pass = p1_lookup && !p1_ats_en_q;
  assign p1_hit = p1_lookup && !p1_pass && (|p1_hit_way);

  // A way that matches but lacks the permission is dropped, so the refill cannot duplicate it
  always_comb begin
    for (int w = 0; w < ATC_WAYS; w++) begin
      case (p1_op_q)
        OP_LOOKUP: p1_clear_way[w] = !p1_pass && !p1_hit && p1_tag_match[w];
        OP_INV_PAGE: p1_clear_way[w] = p1_tag_match[w];
        OP_SCRUB:
        p1_clear_way[w] = p1_valid[w] && (way_rd[w].cgen != cgen_q[way_rd[w].func]);
        default: p1_clear_way[w] = 1'b0;
      endcase
    end
  end

  assign p1_deliver = p1_pass || p1_hit || p1_miss_answer;
  assign p1_inval = (p1_op_q == OP_INV_PAGE) || (p1_op_q == OP_INV_RANGE);
  assign p1_bump = (p1_op_q == OP_INV_RANGE);

  // Fill port: the first free way of the set, else the pseudo-LRU victim. No valid way holds the
  // page, because the miss that opened the MSHR cleared every way that matched it and the page
  // has no other open MSHR.
  assign fill_set_valid = valid_q[fill_set];
  assign fill_tree = plru_q[fill_set];

  always_comb begin
    int node;
    fill_way = '0;
    node = 0;
    for (int level = 0; level < WAY_W; level++) begin
      fill_way = {fill_way[WAY_W-2:0], fill_tree[node]};
      node = 2 * node + 1 + int'(fill_tree[node]);
    end
    for (int w = ATC_WAYS - 1; w >= 0; w--) begin
      if (!fill_set_valid[w]) begin
        fill_way = WAY_W'(w);
      end
    end
  end

  // A fill takes the generation before any bump of this cycle, because the bump may come from a
  // flush or range invalidation that its translation predates
  always_comb begin
    for (int w = 0; w < ATC_WAYS; w++) begin
      way_wr_en[w] = fill_valid && (fill_way == WAY_W'(w));
    end
    way_wr_data = '{
        func: fill_func,
        cgen: cgen_q[fill_func],
        page: fill_page,
        read_ok: fill_read_ok,
        write_ok: fill_write_ok,
        xpage: fill_xpage
    };
  end

  assign fill_touch_mask = plru_path(fill_way);
  assign fill_touch_value = plru_away(fill_way);
  assign hit_touch_mask = plru_path(p1_hit_index);
  assign hit_touch_value = plru_away(p1_hit_index);

  // Set state. A fill and a clear of one way in one cycle leave the fill, because the clear
  // was decided on the old word. Where a fill and a hit touch the same node, the fill wins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else begin
      for (int w = 0; w < ATC_WAYS; w++) begin
        if (p1_clear_way[w]) begin
          valid_q[p1_set_q][w] <= 1'b0;
        end
      end
      if (fill_valid) begin
        valid_q[fill_set][fill_way] <= 1'b1;
      end
      for (int n = 0; n < ATC_WAYS - 1; n++) begin
        if (p1_hit && hit_touch_mask[n]) begin
          plru_q[p1_set_q][n] <= hit_touch_value[n];
        end
        if (fill_valid && fill_touch_mask[n]) begin
          plru_q[fill_set][n] <= fill_touch_value[n];
        end
      end
    end
  end

  always_comb begin
    p1_rsp = '{
        id: p1_req_q.id,
        page: p1_req_q.page,
        at: 1'b0,
        ok: 1'b1,
        epoch: epoch_cur[p1_req_q.func]
    };
    if (p1_hit) begin
      p1_rsp.page = p1_hit_xpage;
      p1_rsp.at   = 1'b1;
    end else if (p1_miss_answer) begin
      p1_rsp.page = p1_miss_xpage;
      p1_rsp.at   = 1'b1;
      p1_rsp.ok   = p1_miss_ok;
    end
  end

  // Misses
  assign ats_in_ready = run_q;

  // Functions in reset or with bus mastering off send no translation request. The sample is
  // one flop deep, so a request starts at most one cycle after fn_bme falls.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_blocked_q <= '1;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        fn_blocked_q[f] <= !fn_bme[f] || (life_fn_state[f] == FN_RESET);
      end
    end
  end

  bnv_atc_miss #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_CLIENT(NUM_CLIENT),
      .CLIENT_W(CLIENT_W),
      .ID_W(ID_W),
      .SET_W(SET_W),
      .MSHR_FN_CAP(MSHR_FN_CAP),
      .RSP_CNT_W(RSP_CNT_W)
  ) u_miss (
      .clk(clk),
      .rst_n(rst_n),
      .look_valid(p1_lookup),
      .look_replay(p1_replay_q),
      .look_hit(p1_pass || p1_hit),
      .look_func(p1_req_q.func),
      .look_page(p1_req_q.page),
      .look_write(p1_req_q.write),
      .look_id(p1_req_q.id[ID_W-1:0]),
      .look_client(p1_client_q),
      .look_set(p1_set_q),
      .miss_answer(p1_miss_answer),
      .miss_answer_xpage(p1_miss_xpage),
      .miss_answer_ok(p1_miss_ok),
      .replay_valid(replay_valid),
      .replay_urgent(replay_urgent),
      .replay_client(replay_client),
      .replay_req(replay_req),
      .replay_take(replay_take),
      .inval_arrive(ats_in_valid && ats_in_ready && ats_in.inval),
      .flush_fn(flush_start),
      .fn_blocked(fn_blocked_q),
      .epoch_cur(epoch_cur),
      .fill_valid(fill_valid),
      .fill_func(fill_func),
      .fill_page(fill_page),
      .fill_set(fill_set),
      .fill_read_ok(fill_read_ok),
      .fill_write_ok(fill_write_ok),
      .fill_xpage(fill_xpage),
      .bind_valid(bind_fill_valid),
      .bind_func(bind_fill_func),
      .bind_count(bind_fill_count),
      .deliver_busy(p1_lookup),
      .deliver_client(p1_client_q),
      .wait_deliver_valid(wait_deliver_valid),
      .wait_deliver_client(wait_deliver_client),
      .wait_deliver_rsp(wait_deliver_rsp),
      .wait_ready_client(wait_ready_client),
      .ats_req_valid(ats_req_valid),
      .ats_req_ready(ats_req_ready),
      .ats_req(ats_req),
      .rsp_push(ats_in_valid && ats_in_ready && !ats_in.inval),
      .ats_in(ats_in),
      .rsp_in_count(rsp_in_count),
      .rsp_out_count(rsp_out_count),
      .miss_fn_busy(miss_fn_busy)
  );


  // Generations
  // A function reset flushes, and so does clearing ATS enable, because the translations cached
  // under the old enable may no longer be used
  always_comb begin
    flush_start = ats_en_q & ~fn_ats_en;
    if (life_atc_flush_valid) begin
      flush_start[life_atc_flush_func] = 1'b1;
    end
  end

  // A range invalidation checks its room two steps ahead, because a flush may still bump the
  // function in the cycle its pick is registered. Flushes then hold off while the range is in
  // p0 or p1.
  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      gen_room[f] = (CGEN_W'(cgen_q[f] + 1'b1) != cgen_floor_q[f]);
      gen_room_range[f] = gen_room[f] && (CGEN_W'(cgen_q[f] + 2'd2) != cgen_floor_q[f]);
      flush_now[f] = flush_pend_q[f] && gen_room[f] &&
          !(p1_bump && (p1_req_q.func == FUNC_W'(f))) &&
          !(inval_apply_valid && inval_apply_range && (inval_apply_func == FUNC_W'(f)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cgen_q <= '0;
      cgen_floor_q <= '0;
      cgen_lap_q <= '0;
      flush_pend_q <= '0;
      ats_en_q <= '0;
    end else begin
      // Generation bumps from range invalidations and function flushes; a bump in the cycle a
      // flush starts already covers that flush
      flush_pend_q <= flush_pend_q | flush_start;
      ats_en_q <= fn_ats_en;
      for (int f = 0; f < NUM_FUNC; f++) begin
        if ((p1_bump && (p1_req_q.func == FUNC_W'(f))) || flush_now[f]) begin
          cgen_q[f] <= cgen_q[f] + 1'b1;
          flush_pend_q[f] <= 1'b0;
        end
      end

      // A full scrub lap clears every generation older than the one at its start
      if ((p1_op_q == OP_SCRUB) && (p1_set_q == SET_W'(ATC_SETS - 1))) begin
        cgen_floor_q <= cgen_lap_q;
        cgen_lap_q   <= cgen_q;
      end
    end
  end

  // Delivery registers. A waiter never goes to the client whose lookup is in p1, and that client
  // then sits out one lookup if it has a waiter ready.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlv_valid_q  <= '0;
      wait_block_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLIENT; c++) begin
        dlv_valid_q[c] <= (p1_deliver && (p1_client_q == CLIENT_W'(c))) ||
            (wait_deliver_valid && (wait_deliver_client == CLIENT_W'(c)));
        wait_block_q[c] <= wait_ready_client[c] && p1_lookup && (p1_client_q == CLIENT_W'(c));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLIENT; c++) begin
      if (p1_deliver && (p1_client_q == CLIENT_W'(c))) begin
        dlv_rsp_q[c] <= p1_rsp;
      end else if (wait_deliver_valid && (wait_deliver_client == CLIENT_W'(c))) begin
        dlv_rsp_q[c] <= wait_deliver_rsp;
      end
    end
  end

  assign atc_fetch_rsp_valid = dlv_valid_q[0];
  assign atc_prp_rsp_valid = dlv_valid_q[1];
  assign atc_dma_rsp_valid = dlv_valid_q[2];
  assign atc_cpl_rsp_valid = dlv_valid_q[3];
  assign atc_fetch_rsp = dlv_rsp_q[0];
  assign atc_prp_rsp = dlv_rsp_q[1];
  assign atc_dma_rsp = dlv_rsp_q[2];
  assign atc_cpl_rsp = dlv_rsp_q[3];

  // Hits and pass-throughs are counted a cycle after p1. The count still comes before any release,
  // because the client sees the translation only from its delivery register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_valid_q <= 1'b0;
    end else begin
      bind_valid_q <= p1_deliver && p1_rsp.ok;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_deliver && p1_rsp.ok) begin
      bind_func_q <= p1_req_q.func;
    end
  end

  // Releases are registered before they reach the counters. A late release only holds an
  // epoch open a cycle longer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_q <= '0;
    end else begin
      rel_valid_q <= {
        cpl_atc_rel_valid, tx_atc_rel_valid, dma_atc_rel_valid, prp_atc_rel_valid, fetch_atc_rel_valid
      };
    end
  end

  always_ff @(posedge clk) begin
    rel_q <= {cpl_atc_rel, tx_atc_rel, dma_atc_rel, prp_atc_rel, fetch_atc_rel};
  end

  // Epoch counters
  bnv_atc_epoch #(
      .NUM_FUNC(NUM_FUNC),
      .BIND_W  (WCOUNT_W)
  ) u_epoch (
      .clk(clk),
      .rst_n(rst_n),
      .bind_lookup_valid(bind_valid_q),
      .bind_lookup_func(bind_func_q),
      .bind_fill_valid(bind_fill_valid),
      .bind_fill_func(bind_fill_func),
      .bind_fill_count(bind_fill_count),
      .epoch_switch_valid(p1_inval),
      .epoch_switch_func(p1_req_q.func),
      .rel_valid(rel_valid_q),
      .rel(rel_q),
      .epoch_cur(epoch_cur),
      .epoch_oldest(epoch_oldest),
      .epoch_room(epoch_room),
      .epoch_busy(epoch_busy)
  );

  // Invalidation table
  bnv_atc_inval #(
      .NUM_FUNC (NUM_FUNC),
      .RSP_CNT_W(RSP_CNT_W)
  ) u_inval (
      .clk(clk),
      .rst_n(rst_n),
      .inval_push_valid(ats_in_valid && ats_in_ready && ats_in.inval),
      .inval_push(ats_in),
      .rsp_in_count(rsp_in_count),
      .rsp_out_count(rsp_out_count),
      .apply_valid(inval_apply_valid),
      .apply_func(inval_apply_func),
      .apply_page(inval_apply_page),
      .apply_range(inval_apply_range),
      .epoch_cur(epoch_cur),
      .epoch_oldest(epoch_oldest),
      .epoch_room(epoch_room),
      .gen_room(gen_room_range),
      .inval_fn_range_wait(inval_fn_range_wait),
      .ats_cpl_valid(ats_cpl_valid),
      .ats_cpl_ready(ats_cpl_ready),
      .ats_cpl(ats_cpl),
      .inval_overflow(inval_overflow)
  );

  // Busy per function
  always_comb begin
    atc_fn_busy = epoch_busy | miss_fn_busy | flush_pend_q;
    if (p1_op_q == OP_LOOKUP) begin
      atc_fn_busy[p1_req_q.func] = 1'b1;
    end
    if (bind_valid_q) begin
      atc_fn_busy[bind_func_q] = 1'b1;
    end
  end

endmodule
