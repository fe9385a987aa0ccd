// Function-level scheduler of the arbiter
// Functions share grants by deficit round robin counted in commands. A function is picked from a
// rotating pointer among those with ready lists, run state, non-negative buckets, tracker credits and
// a positive deficit, and when none has deficit left every function gets its quantum at once. A
// function that wakes from idle may take one express grant per round, charged to its deficit. Budgets
// are reserved at the pop and the unused part is refunded when the pipeline resolves the grant.
// The admin SQ has TAG_ADMIN_PER_FUNC credits of its own, drawn from the shared pool but outside
// the function's reserved and SHARED_CAP credits, so the I/O SQs keep their full share.
module bnv_arb_fn
  import bnv_pkg::*;
  import bnv_arb_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_TAG  = bnv_pkg::FULL_NUM_TAG
) (
    input logic clk,
    input logic rst_n,

    // List state and pop
    input logic [NUM_FUNC-1:0][NUM_CLASS-1:0] fn_nonempty,
    input logic [NUM_FUNC-1:0] fn_block,
    input logic [NUM_FUNC-1:0][NUM_CLASS-1:0] fn_pending,
    output logic pop_req,
    input logic pop_take,
    output logic [FUNC_W-1:0] pop_func,
    output logic [CLASS_W-1:0] pop_class,
    output logic [BUDGET_W-1:0] pop_budget,
    output logic [NUM_FUNC-1:0][CLASS_W-1:0] pop_fn_class,

    // Grant resolved by the pipeline, unused budget refunded
    input logic res_valid,
    input logic [FUNC_W-1:0] res_func,
    input logic [CLASS_W-1:0] res_class,
    input logic [BUDGET_W-1:0] res_refund,

    // Credit releases and bandwidth debits
    input logic fetch_arb_credit_valid,
    input credit_rel_t fetch_arb_credit,
    input logic track_arb_credit_valid,
    input credit_rel_t track_arb_credit,
    // The DMA engine reports each data TLP already rounded up to 64-byte lines
    input logic dma_arb_bytes_valid,
    input logic [FUNC_W-1:0] dma_arb_bytes_func,
    input logic [12:0] dma_arb_bytes_count,

    // Function reset seen as a generation change
    output logic [NUM_FUNC-1:0] fn_reset,

    input fn_state_e [NUM_FUNC-1:0] life_fn_state,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    input logic [NUM_FUNC-1:0][31:0] regs_fn_cc,
    input fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg,
    input logic [7:0] quantum_scale,
    input logic [NUM_FUNC-1:0][2:0] fn_mrrs
);

  localparam int unsigned DEF_W = 16;
  localparam int unsigned BKT_W = 28;
  localparam int unsigned BKT_FRAC = 8;
  localparam int unsigned CRD_W = TAG_W + 2;
  localparam int unsigned RSV_W = 6;
  localparam int unsigned ADM_W = $clog2(TAG_ADMIN_PER_FUNC + 1);
  localparam int unsigned WRR_W = 9;
  localparam int unsigned SHARED_TAGS = NUM_TAG - TAG_RSV_PER_FUNC * NUM_FUNC;
  localparam logic signed [BKT_W-1:0] BKT_MIN = -(BKT_W'(1) <<< (BKT_W - 2));

  typedef enum logic [1:0] {
    MODE_NONE = 2'd0,
    MODE_EXPRESS = 2'd1,
    MODE_NORMAL = 2'd2,
    MODE_REFILL = 2'd3
  } pick_mode_e;

  // Per-function state seen by the selection
  logic [NUM_FUNC-1:0] fn_any;
  logic [NUM_FUNC-1:0] fn_run;
  logic [NUM_FUNC-1:0] fn_active;
  logic [NUM_FUNC-1:0] fn_def_pos;
  logic [NUM_FUNC-1:0] fn_def_free;
  logic [NUM_FUNC-1:0] fn_ok;
  logic [NUM_FUNC-1:0] fn_armed;
  logic [NUM_FUNC-1:0][BUDGET_W-1:0] lim_stat;
  logic [NUM_FUNC-1:0][BUDGET_W-1:0] lim_def;
  logic [NUM_FUNC-1:0][BUDGET_W-1:0] lim_ref;
  logic [NUM_FUNC-1:0][CLASS_W-1:0] fn_class;
  logic [NUM_FUNC-1:0] fn_class_ready;
  logic [NUM_FUNC-1:0][2:0][WRR_W:0] fn_wrr_next;
  logic [NUM_FUNC-1:0] fn_wrr_we;
  // Credit counts gathered for the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_FUNC-1:0][RSV_W-1:0] rsv_used;
  logic [NUM_FUNC-1:0][CRD_W-1:0] shr_used;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_FUNC-1:0][CRD_W-1:0] ret_acc;
  logic [NUM_FUNC-1:0][CRD_W-1:0] adm_ret_acc;

  // Global state
  logic [CRD_W-1:0] shr_total_q;
  logic [FUNC_W-1:0] rr_ptr_q;
  logic [FUNC_W-1:0] bucket_ptr_q;
  logic [FUNC_W-1:0] ret_ptr_q;
  logic cool_q;

  // Registered release and debit inputs
  logic fetch_credit_valid_q;
  credit_rel_t fetch_credit_q;
  logic track_credit_valid_q;
  credit_rel_t track_credit_q;
  logic dma_bytes_valid_q;
  logic [FUNC_W-1:0] dma_bytes_func_q;
  logic [12:0] dma_lines_q;

  // Selection
  logic [NUM_FUNC-1:0] cand;
  logic [NUM_FUNC-1:0] blocking;
  logic [63:0] sel_vec;
  pick_mode_e mode;
  logic [FUNC_W-1:0] pick;
  logic [CLASS_W-1:0] pick_class;
  logic [BUDGET_W-1:0] pick_budget;
  logic pop_fire;
  logic refill;

  // Credit moves. Each function works out its own amounts from its own flops, and the pick only
  // selects which function applies them, so no arithmetic waits behind the 64-way pick.
  logic [NUM_FUNC-1:0][CRD_W-1:0] fn_take_pool;
  logic [NUM_FUNC-1:0][CRD_W-1:0] fn_give_pool;
  logic [CRD_W-1:0] take_pool;
  logic [63:0] ret_vec;
  logic ret_any;
  logic [FUNC_W-1:0] ret_pick;
  logic [CRD_W-1:0] give_pool;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      cand[f] = fn_class_ready[f] && fn_run[f] && fn_ok[f] && !fn_block[f] && !cool_q;
      blocking[f] = fn_def_pos[f] && fn_active[f] && fn_run[f] && fn_ok[f];
    end
  end

  // Express first, then functions with deficit left, then a new round
  always_comb begin
    sel_vec = '0;
    mode = MODE_NONE;
    if ((cand & fn_armed & fn_def_free) != '0) begin
      mode = MODE_EXPRESS;
      sel_vec[NUM_FUNC-1:0] = cand & fn_armed & fn_def_free;
    end else if ((cand & fn_def_pos) != '0) begin
      mode = MODE_NORMAL;
      sel_vec[NUM_FUNC-1:0] = cand & fn_def_pos;
    end else if ((cand != '0) && (blocking == '0)) begin
      mode = MODE_REFILL;
      sel_vec[NUM_FUNC-1:0] = cand;
    end
    pick = rr_first(sel_vec, rr_ptr_q);
  end

  assign pick_class = fn_class[pick];

  always_comb begin
    case (mode)
      MODE_EXPRESS: pick_budget = lim_stat[pick];
      MODE_REFILL: pick_budget = lim_ref[pick];
      default: pick_budget = lim_def[pick];
    endcase
  end

  assign pop_req = (mode != MODE_NONE);
  assign pop_fire = pop_req && pop_take;
  assign refill = pop_fire && (mode == MODE_REFILL);
  assign pop_func = pick;
  assign pop_class = pick_class;
  assign pop_budget = pick_budget;
  assign pop_fn_class = fn_class;

  // Pool credits taken by the pick and given back by the return pick
  assign take_pool = fn_take_pool[pick];

  always_comb begin
    ret_vec = '0;
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      ret_vec[f] = (ret_acc[f] != '0) || (adm_ret_acc[f] != '0);
    end
    ret_any   = (ret_vec != '0);
    ret_pick  = rr_first(ret_vec, ret_ptr_q);
    give_pool = fn_give_pool[ret_pick];
  end

  // Input registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_credit_valid_q <= 1'b0;
      fetch_credit_q <= '0;
      track_credit_valid_q <= 1'b0;
      track_credit_q <= '0;
      dma_bytes_valid_q <= 1'b0;
      dma_bytes_func_q <= '0;
      dma_lines_q <= '0;
    end else begin
      fetch_credit_valid_q <= fetch_arb_credit_valid;
      track_credit_valid_q <= track_arb_credit_valid;
      dma_bytes_valid_q <= dma_arb_bytes_valid;
      if (fetch_arb_credit_valid) begin
        fetch_credit_q <= fetch_arb_credit;
      end
      if (track_arb_credit_valid) begin
        track_credit_q <= track_arb_credit;
      end
      if (dma_arb_bytes_valid) begin
        dma_bytes_func_q  <= dma_arb_bytes_func;
        dma_lines_q <= dma_arb_bytes_count;
      end
    end
  end

  // Global pointers and shared pool
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_ptr_q <= '0;
      bucket_ptr_q <= '0;
      ret_ptr_q <= '0;
      cool_q <= 1'b0;
      shr_total_q <= '0;
    end else begin
      cool_q <= pop_fire;
      if (pop_fire) begin
        rr_ptr_q <= (pick == FUNC_W'(NUM_FUNC - 1)) ? '0 : pick + 1'b1;
      end
      bucket_ptr_q <= (bucket_ptr_q == FUNC_W'(NUM_FUNC - 1)) ? '0 : bucket_ptr_q + 1'b1;
      if (ret_any) begin
        ret_ptr_q <= (ret_pick == FUNC_W'(NUM_FUNC - 1)) ? '0 : ret_pick + 1'b1;
      end
      shr_total_q <= shr_total_q + (pop_fire ? take_pool : '0) - (ret_any ? give_pool : '0);
    end
  end

  // Per-function state
  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_fn
    logic signed [DEF_W-1:0] deficit_q;
    logic signed [BKT_W-1:0] iops_bucket_q;
    logic signed [BKT_W-1:0] bw_bucket_q;
    logic [RSV_W-1:0] rsv_used_q;
    logic [CRD_W-1:0] shr_used_q;
    logic [CRD_W-1:0] ret_acc_q;
    logic [ADM_W-1:0] adm_own_q;
    logic [CRD_W-1:0] adm_reg_q;
    logic [CRD_W-1:0] adm_ret_q;
    logic [1:0] inflight_q;
    logic [2:0][WRR_W:0] wrr_count_q;
    logic [2:0][WRR_W:0] wrr_count_d;
    logic [1:0] wrr_idx;
    logic [DEF_W-1:0] quantum_q;
    logic armed_q;
    logic express_used_q;
    logic active_q;
    logic ok_q;
    logic adm_ok_q;
    logic adm_own_ok_q;
    logic [BUDGET_W-1:0] lim_stat_q;
    logic [BUDGET_W-1:0] lim_def_q;
    logic [BUDGET_W-1:0] lim_ref_q;
    logic [GEN_W-1:0] gen_q;

    logic popped;
    logic resolved;
    logic returned;
    logic signed [DEF_W-1:0] deficit_d;
    logic signed [BKT_W-1:0] iops_d;
    logic signed [BKT_W-1:0] bw_d;
    logic [CRD_W-1:0] ret_in;
    logic [CRD_W-1:0] adm_in;
    logic [BUDGET_W-1:0] lim_d;
    logic avail_pos;
    logic pool_free;
    logic buckets_ok;
    logic adm_class;
    logic [BUDGET_W-1:0] budget;
    logic [RSV_W-1:0] take_rsv;
    logic [CRD_W-1:0] take_shr;
    logic take_own;
    logic [RSV_W-1:0] give_rsv;
    logic [CRD_W-1:0] give_shr;
    logic [CRD_W-1:0] adm_give_reg;
    logic [ADM_W-1:0] adm_give_own;
    logic [3:0] weight;
    logic [7:0] scale;

    assign popped = pop_fire && (pick == FUNC_W'(unsigned'(f)));
    assign resolved = res_valid && (res_func == FUNC_W'(unsigned'(f)));
    assign returned = ret_any && (ret_pick == FUNC_W'(unsigned'(f)));
    assign weight = (fw_fn_cfg[f].weight == '0) ? 4'd1 : fw_fn_cfg[f].weight;
    assign scale = (quantum_scale == '0) ? 8'd1 : quantum_scale;

    assign fn_reset[f] = (gen_q != life_fn_gen[f]);
    assign fn_any[f] = |fn_nonempty[f];
    assign fn_run[f] = (life_fn_state[f] == FN_RUN) && !fn_reset[f];
    assign fn_active[f] = fn_any[f] || (inflight_q != '0);
    assign fn_def_pos[f] = (deficit_q > 0);
    assign fn_def_free[f] = (deficit_q >= 0);
    assign adm_class = (fn_class[f] == CLASS_ADMIN) && fn_class_ready[f];
    assign fn_ok[f] = adm_class ? adm_ok_q : ok_q;
    assign fn_armed[f] = armed_q;
    assign lim_stat[f] = adm_class ? BUDGET_W'(1) : lim_stat_q;
    assign lim_def[f] = adm_class ? BUDGET_W'(1) : lim_def_q;
    assign lim_ref[f] = adm_class ? BUDGET_W'(1) : lim_ref_q;

    // Budget if this function is the pick. An admin grant carries one command and takes an admin
    // credit while one is free, else a regular one. Regular credits come from the reserved
    // entries first.
    always_comb begin
      logic [RSV_W-1:0] rsv_room;
      case (mode)
        MODE_EXPRESS: budget = lim_stat_q;
        MODE_REFILL: budget = lim_ref_q;
        default: budget = lim_def_q;
      endcase
      if (adm_class) budget = BUDGET_W'(1);
      take_own = adm_class && adm_own_ok_q;
      rsv_room = RSV_W'(TAG_RSV_PER_FUNC) - rsv_used_q;
      take_rsv = (RSV_W'(budget) < rsv_room) ? RSV_W'(budget) : rsv_room;
      if (take_own) take_rsv = '0;
      take_shr = take_own ? '0 : (CRD_W'(budget) - CRD_W'(take_rsv));
      fn_take_pool[f] = take_own ? CRD_W'(1) : take_shr;
    end

    // Credits given back if this function is the return pick. Admin credits go back to the
    // regular count first, so the I/O SQs get their full share again as early as possible.
    // Regular credits go back to the shared entries first.
    always_comb begin
      logic [CRD_W-1:0] reg_back;
      adm_give_reg = (adm_ret_q < adm_reg_q) ? adm_ret_q : adm_reg_q;
      adm_give_own = ADM_W'(adm_ret_q - adm_give_reg);
      reg_back = ret_acc_q + adm_give_reg;
      give_shr = (reg_back < shr_used_q) ? reg_back : shr_used_q;
      give_rsv = RSV_W'(reg_back - give_shr);
      if (give_rsv > rsv_used_q) begin
        give_rsv = rsv_used_q;
      end
      fn_give_pool[f] = give_shr + CRD_W'(adm_give_own);
    end

    // Class to serve next. A class whose SQ is still in the pipeline counts as occupied, so a
    // lower class does not slip in while that SQ is on its way back to its list. The WRR counts are
    // in commands: a pop charges its whole budget and the resolve refunds what was not granted, and
    // an overdraft is carried into the next round.
    always_comb begin
      logic [NUM_CLASS-1:0] ne;
      logic [NUM_CLASS-1:0] occ;
      logic [2:0] wrr_have;
      logic [2:0][WRR_W:0] wrr_weight;
      logic [1:0] idx;
      ne = fn_nonempty[f];
      occ = fn_nonempty[f] | fn_pending[f];
      wrr_weight[0] = (WRR_W + 1)'(fw_fn_cfg[f].wrr_high) + 1'b1;
      wrr_weight[1] = (WRR_W + 1)'(fw_fn_cfg[f].wrr_medium) + 1'b1;
      wrr_weight[2] = (WRR_W + 1)'(fw_fn_cfg[f].wrr_low) + 1'b1;
      for (int i = 0; i < 3; i++) begin
        wrr_have[i] = occ[2+i] && ($signed(wrr_count_q[i]) > 0);
      end
      fn_wrr_next[f] = wrr_count_q;
      fn_wrr_we[f] = 1'b0;
      fn_class[f] = CLASS_ADMIN;
      idx = '0;
      if (regs_fn_cc[f][13:11] == AMS_WRR) begin
        if (occ[0] && adm_ok_q) begin
          fn_class[f] = CLASS_ADMIN;
        end else if (occ[1]) begin
          fn_class[f] = CLASS_URGENT;
        end else begin
          fn_wrr_we[f] = 1'b1;
          if (wrr_have != '0) begin
            idx = wrr_have[0] ? 2'd0 : (wrr_have[1] ? 2'd1 : 2'd2);
          end else begin
            // New WRR round: every class gets its weight again, less any overdraft
            idx = occ[2] ? 2'd0 : (occ[3] ? 2'd1 : 2'd2);
            for (int i = 0; i < 3; i++) begin
              fn_wrr_next[f][i] = wrr_weight[i] + (($signed(wrr_count_q[i]) < 0) ? wrr_count_q[i] : '0);
            end
          end
          fn_class[f] = CLASS_HIGH + CLASS_W'(idx);
        end
      end else begin
        // The admin SQ has a list of its own and goes first while it has a credit
        for (int i = NUM_CLASS - 1; i >= 0; i--) begin
          if (ne[i] && ((i != 0) || adm_ok_q)) fn_class[f] = CLASS_W'(i);
        end
      end
      fn_class_ready[f] = ne[fn_class[f]];
      wrr_idx = idx;
    end
    // WRR counts after this cycle's pop and refund
    always_comb begin
      logic [1:0] res_idx;
      wrr_count_d = wrr_count_q;
      if (popped && fn_wrr_we[f]) begin
        wrr_count_d = fn_wrr_next[f];
        wrr_count_d[wrr_idx] = wrr_count_d[wrr_idx] - (WRR_W + 1)'(budget);
      end
      res_idx = 2'(res_class - CLASS_HIGH);
      if (resolved && (res_class >= CLASS_HIGH) && (res_idx != 2'd3)) begin
        wrr_count_d[res_idx] = wrr_count_d[res_idx] + (WRR_W + 1)'(res_refund);
      end
    end

    assign rsv_used[f] = rsv_used_q;
    assign shr_used[f] = shr_used_q;
    assign ret_acc[f]  = ret_acc_q;
    assign adm_ret_acc[f] = adm_ret_q;

    // Deficit: refill, charge at the pop, refund at resolve
    always_comb begin
      logic signed [DEF_W-1:0] def_cap;
      logic signed [DEF_W-1:0] def_sum;
      def_cap   = fn_active[f] ? signed'(quantum_q << 1) : '0;
      def_sum   = deficit_q + signed'(quantum_q);
      deficit_d = deficit_q;
      if (refill) begin
        deficit_d = (def_sum > def_cap) ? def_cap : def_sum;
      end
      if (popped) deficit_d = deficit_d - signed'(DEF_W'(budget));
      if (resolved) deficit_d = deficit_d + signed'(DEF_W'(res_refund));
    end

    // Token buckets in 1/256 units, refilled when the rotating pointer visits
    always_comb begin
      logic signed [BKT_W-1:0] iops_cap;
      logic signed [BKT_W-1:0] bw_cap;
      iops_cap = signed'(BKT_W'(fw_fn_cfg[f].iops_burst) << BKT_FRAC);
      bw_cap = signed'(BKT_W'(fw_fn_cfg[f].bw_burst) << BKT_FRAC);
      iops_d = iops_bucket_q;
      if (popped) iops_d = iops_d - signed'(BKT_W'(budget) << BKT_FRAC);
      if (resolved) iops_d = iops_d + signed'(BKT_W'(res_refund) << BKT_FRAC);
      bw_d = bw_bucket_q;
      if (dma_bytes_valid_q && (dma_bytes_func_q == FUNC_W'(unsigned'(f)))) begin
        bw_d = bw_d - signed'(BKT_W'(dma_lines_q) << BKT_FRAC);
      end
      if (bucket_ptr_q == FUNC_W'(unsigned'(f))) begin
        if (fw_fn_cfg[f].iops_rate == '0) begin
          iops_d = iops_cap;
        end else begin
          iops_d = iops_d + signed'(BKT_W'(fw_fn_cfg[f].iops_rate));
          if (iops_d > iops_cap) iops_d = iops_cap;
        end
        if (fw_fn_cfg[f].bw_rate == '0) begin
          bw_d = bw_cap;
        end else begin
          bw_d = bw_d + signed'(BKT_W'(fw_fn_cfg[f].bw_rate));
          if (bw_d > bw_cap) bw_d = bw_cap;
        end
      end
      if (iops_d < BKT_MIN) iops_d = BKT_MIN;
      if (bw_d < BKT_MIN) bw_d = BKT_MIN;
    end

    // Credits released to this function, applied later one function per cycle
    always_comb begin
      ret_in = '0;
      adm_in = '0;
      if (fetch_credit_valid_q && (fetch_credit_q.func == FUNC_W'(unsigned'(f)))) begin
        if (fetch_credit_q.admin) adm_in = adm_in + CRD_W'(fetch_credit_q.count);
        else ret_in = ret_in + CRD_W'(fetch_credit_q.count);
      end
      if (track_credit_valid_q && (track_credit_q.func == FUNC_W'(unsigned'(f)))) begin
        if (track_credit_q.admin) adm_in = adm_in + CRD_W'(track_credit_q.count);
        else ret_in = ret_in + CRD_W'(track_credit_q.count);
      end
      if (resolved) begin
        if (res_class == CLASS_ADMIN) adm_in = adm_in + CRD_W'(res_refund);
        else ret_in = ret_in + CRD_W'(res_refund);
      end
    end

    // Budget limit for the next pop, from the state now in the flops
    always_comb begin
      logic signed [CRD_W+1:0] avail;
      logic signed [CRD_W+1:0] shr_room;
      logic signed [CRD_W+1:0] pool_room;
      logic [BUDGET_W-1:0] burst_lim;
      logic [BUDGET_W-1:0] mrrs_lim;
      shr_room = signed'((CRD_W + 2)'(fw_fn_cfg[f].shared_cap)) - signed'((CRD_W + 2)'(shr_used_q));
      pool_room = signed'((CRD_W + 2)'(SHARED_TAGS)) - signed'((CRD_W + 2)'(shr_total_q));
      if (pool_room < shr_room) shr_room = pool_room;
      if (shr_room < 0) shr_room = '0;
      avail = signed'((CRD_W + 2)'(TAG_RSV_PER_FUNC)) - signed'((CRD_W + 2)'(rsv_used_q)) + shr_room;
      burst_lim = (fw_fn_cfg[f].arb_burst >= 3'd3) ? BUDGET_W'(MAX_GRANT) :
          BUDGET_W'(4'd1 << fw_fn_cfg[f].arb_burst);
      mrrs_lim = (fn_mrrs[f] == 3'd0) ? 4'd2 : ((fn_mrrs[f] == 3'd1) ? 4'd4 : 4'd8);
      lim_d = (avail > signed'((CRD_W + 2)'(MAX_GRANT))) ? BUDGET_W'(MAX_GRANT) : BUDGET_W'(avail);
      lim_d = min_grant(lim_d, burst_lim);
      lim_d = min_grant(lim_d, mrrs_lim);
      avail_pos = (avail > 0);
      pool_free = (pool_room > 0);
    end

    assign buckets_ok = ((fw_fn_cfg[f].iops_rate == '0) || (iops_bucket_q >= 0)) &&
        ((fw_fn_cfg[f].bw_rate == '0) || (bw_bucket_q >= 0));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deficit_q <= '0;
        iops_bucket_q <= '0;
        bw_bucket_q <= '0;
        rsv_used_q <= '0;
        shr_used_q <= '0;
        ret_acc_q <= '0;
        adm_own_q <= '0;
        adm_reg_q <= '0;
        adm_ret_q <= '0;
        inflight_q <= '0;
        wrr_count_q <= '0;
        quantum_q <= DEF_W'(1);
        armed_q <= 1'b0;
        express_used_q <= 1'b0;
        active_q <= 1'b0;
        ok_q <= 1'b0;
        adm_ok_q <= 1'b0;
        adm_own_ok_q <= 1'b0;
        lim_stat_q <= '0;
        lim_def_q <= '0;
        lim_ref_q <= '0;
        gen_q <= '0;
      end else begin
        quantum_q <= DEF_W'(weight) * DEF_W'(scale);
        iops_bucket_q <= iops_d;
        bw_bucket_q <= bw_d;
        rsv_used_q <= rsv_used_q + (popped ? take_rsv : '0) - (returned ? give_rsv : '0);
        shr_used_q <= shr_used_q + (popped ? take_shr : '0) - (returned ? give_shr : '0);
        ret_acc_q <= (returned ? '0 : ret_acc_q) + ret_in;
        adm_own_q <= adm_own_q + ADM_W'(popped && take_own) - (returned ? adm_give_own : '0);
        adm_reg_q <= adm_reg_q + CRD_W'(popped && adm_class && !take_own) -
            (returned ? adm_give_reg : '0);
        adm_ret_q <= (returned ? '0 : adm_ret_q) + adm_in;
        inflight_q <= inflight_q + (popped ? 2'd1 : 2'd0) - (resolved ? 2'd1 : 2'd0);
        active_q <= fn_active[f];
        gen_q <= life_fn_gen[f];
        // An express grant takes at most one quantum. A full-size grant let a weight-1 function
        // take eight rounds of commands at once and then sit out the next seven.
        lim_stat_q <= (quantum_q < DEF_W'(lim_d)) ? BUDGET_W'(quantum_q) : lim_d;
        lim_def_q <= (deficit_q >= signed'(DEF_W'(lim_d))) ? lim_d :
            ((deficit_q > 0) ? BUDGET_W'(deficit_q) : 4'd1);
        lim_ref_q <= ((deficit_q + signed'(quantum_q)) >= signed'(DEF_W'(lim_d))) ? lim_d :
            (((deficit_q + signed'(quantum_q)) > 0) ? BUDGET_W'(deficit_q + signed'(quantum_q)) :
             4'd1);
        ok_q <= (lim_d != '0) && buckets_ok;
        adm_own_ok_q <= (adm_own_q < ADM_W'(TAG_ADMIN_PER_FUNC)) && pool_free;
        adm_ok_q <= buckets_ok && (((adm_own_q < ADM_W'(TAG_ADMIN_PER_FUNC)) && pool_free) || avail_pos);

        // Function reset clears scheduling state, credits return as entries drain
        if (fn_reset[f]) begin
          deficit_q <= '0;
          armed_q <= 1'b0;
          express_used_q <= 1'b0;
          wrr_count_q <= '0;
        end else begin
          deficit_q <= deficit_d;
          armed_q <= !popped && ((fn_active[f] && !active_q && !express_used_q) ||
                                 (armed_q && fn_active[f]));
          express_used_q <= !refill && (express_used_q || (popped && (mode == MODE_EXPRESS)));
          wrr_count_q <= wrr_count_d;
        end
      end
    end
  end

endmodule
