// Function-level scheduler of the arbiter
// I/O SQs are shared by deficit round robin behind a global admission window, and admin SQs by
// round robin in a lane of their own that only the per-function admin slots gate. The pick is
// made from registered per-function state and held in a register for one cycle, and the pop
// happens in the next cycle, so a function popped in one cycle is left out of the next pick
// while its own flops catch up. Budgets are reserved at the pop and the unused part is refunded
// when the pipeline resolves the grant.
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
    output logic pop_express,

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

    // Deletion of an SQ of this function taken by the pipeline
    input logic del_valid,
    input logic [FUNC_W-1:0] del_func,

    // Function reset seen as a generation change
    output logic [NUM_FUNC-1:0] fn_reset,

    input fn_state_e [NUM_FUNC-1:0] life_fn_state,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    input logic [NUM_FUNC-1:0][31:0] regs_fn_cc,
    input fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg,
    input logic [7:0] quantum_scale,
    input logic [ADMIT_W-1:0] admit_window,
    input logic [NUM_FUNC-1:0][2:0] fn_mrrs
);

  localparam int unsigned DEF_W = 16;
  localparam int unsigned BKT_W = 28;
  localparam int unsigned BKT_FRAC = 8;
  localparam int unsigned CRD_W = TAG_W + 2;
  localparam int unsigned RSV_W = 6;
  localparam int unsigned ADM_W = $clog2(TAG_ADMIN_PER_FUNC + 1);
  localparam int unsigned WRR_W = 9;
  localparam int unsigned DRAIN_W = 4;
  localparam int unsigned WSUM_W = $clog2(NUM_FUNC * 15 + 1);
  localparam int unsigned KEY_W = 8 + WSUM_W + 1;
  localparam int unsigned PROD_W = CRD_W + WSUM_W;
  localparam int unsigned SHARED_TAGS = NUM_TAG - (TAG_RSV_PER_FUNC + TAG_ADMIN_PER_FUNC) * NUM_FUNC;
  localparam logic signed [BKT_W-1:0] BKT_MIN = -(BKT_W'(1) <<< (BKT_W - 2));
  localparam logic signed [DEF_W-1:0] DEF_MIN = -(DEF_W'(1) <<< (DEF_W - 2));

  typedef enum logic [2:0] {
    MODE_NONE = 3'd0,
    MODE_EXPRESS = 3'd1,
    MODE_NORMAL = 3'd2,
    MODE_REFILL = 3'd3,
    MODE_ADMIN = 3'd4
  } pick_mode_e;

  // Per-function state seen by the pick
  logic [NUM_FUNC-1:0] fn_run;
  logic [NUM_FUNC-1:0] fn_def_pos;
  logic [NUM_FUNC-1:0] fn_idle_io;
  logic [NUM_FUNC-1:0] fn_drained;
  logic [NUM_FUNC-1:0] io_cand_q;
  logic [NUM_FUNC-1:0] adm_cand_q;
  logic [NUM_FUNC-1:0] blockable_q;
  logic [NUM_FUNC-1:0] capped_q;
  logic [NUM_FUNC-1:0][CLASS_W-1:0] class_q;
  logic [NUM_FUNC-1:0] newround_q;
  logic [NUM_FUNC-1:0][BUDGET_W-1:0] bud_norm;
  logic [NUM_FUNC-1:0][BUDGET_W-1:0] bud_ref;
  logic [NUM_FUNC-1:0] fn_active;
  logic [NUM_FUNC-1:0][3:0] fn_weight;
  // Credit counts and eligibility gathered for the bound checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_FUNC-1:0] fn_ok;
  logic [NUM_FUNC-1:0] fn_class_ready;
  logic [NUM_FUNC-1:0] fn_debt;
  logic [NUM_FUNC-1:0][RSV_W-1:0] rsv_used;
  logic [NUM_FUNC-1:0][CRD_W-1:0] shr_used;
  logic [NUM_FUNC-1:0][CRD_W-1:0] win_used;
  logic [NUM_FUNC-1:0][ADM_W-1:0] adm_used;
  logic [NUM_FUNC-1:0][CRD_W-1:0] orphan;
  /* verilator lint_on UNUSEDSIGNAL */

  // Global state
  logic [CRD_W-1:0] shr_total_q;
  logic [CRD_W-1:0] win_total_q;
  logic [WSUM_W-1:0] wsum_q;
  logic [KEY_W-1:0] cap_key_q;
  logic [FUNC_W-1:0] io_ptr_q;
  logic [FUNC_W-1:0] adm_ptr_q;
  logic [FUNC_W-1:0] bucket_ptr_q;
  logic [FUNC_W-1:0] ret_ptr_q;
  logic lane_q;

  // Registered pick, popped in the next cycle
  logic pick_valid_q;
  pick_mode_e pick_mode_q;
  logic [FUNC_W-1:0] pick_func_q;
  logic [CLASS_W-1:0] pick_class_q;
  logic [BUDGET_W-1:0] pick_budget_q;
  logic pick_newround_q;
  logic last_valid_q;
  logic [FUNC_W-1:0] last_func_q;

  // Registered release and debit inputs
  logic fetch_credit_valid_q;
  credit_rel_t fetch_credit_q;
  logic track_credit_valid_q;
  credit_rel_t track_credit_q;
  logic dma_bytes_valid_q;
  logic [FUNC_W-1:0] dma_bytes_func_q;
  logic [12:0] dma_lines_q;
  logic del_valid_q;
  logic [FUNC_W-1:0] del_func_q;

  // Pick
  logic window_open;
  logic [NUM_FUNC-1:0] not_last;
  logic [63:0] express_vec;
  logic [63:0] normal_vec;
  logic [63:0] refill_vec;
  logic [63:0] admin_vec;
  logic io_any;
  logic admin_any;
  logic take_admin;
  pick_mode_e io_mode;
  logic [FUNC_W-1:0] express_pick;
  logic [FUNC_W-1:0] normal_pick;
  logic [FUNC_W-1:0] refill_pick;
  logic [FUNC_W-1:0] admin_pick;
  logic [FUNC_W-1:0] io_pick;
  pick_mode_e pick_mode_d;
  logic [FUNC_W-1:0] pick_func_d;
  logic [CLASS_W-1:0] pick_class_d;
  logic [BUDGET_W-1:0] pick_budget_d;
  logic pick_newround_d;
  logic pick_load;

  // Pop
  logic pop_fire;
  logic pop_io;
  logic pop_admin;
  logic refill;

  // Returns, one function per cycle
  logic [63:0] ret_vec;
  logic ret_any;
  logic [FUNC_W-1:0] ret_pick;
  logic [NUM_FUNC-1:0][CRD_W-1:0] fn_give_pool;
  logic [NUM_FUNC-1:0][CRD_W-1:0] fn_win_dec;
  logic [NUM_FUNC-1:0][CRD_W-1:0] fn_take_pool;
  logic [NUM_FUNC-1:0] fn_ret_pend;
  logic [CRD_W-1:0] pool_pending;

  assign window_open = (admit_window == '0) || (win_total_q < CRD_W'(admit_window));

  // Pick: admin lane by round robin, I/O lane by express, deficit and refill in that order
  always_comb begin
    logic [NUM_FUNC-1:0] cand;
    logic [NUM_FUNC-1:0] room;
    logic blocking;
    express_vec = '0;
    normal_vec  = '0;
    refill_vec  = '0;
    admin_vec   = '0;
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      not_last[f] = !(last_valid_q && (last_func_q == FUNC_W'(f)));
    end
    cand = io_cand_q & not_last;
    room = ~capped_q & {NUM_FUNC{window_open}};
    blocking = ((fn_def_pos & blockable_q) != '0);
    // An idle function takes the express lane even with deficit and room, because a normal
    // grant would queue its COMMAND behind the whole window at a slow back end.
    express_vec[NUM_FUNC-1:0] = cand & fn_idle_io & fn_drained;
    normal_vec[NUM_FUNC-1:0] = cand & fn_def_pos & room;
    refill_vec[NUM_FUNC-1:0] = blocking ? '0 : (cand & room);
    admin_vec[NUM_FUNC-1:0] = adm_cand_q & not_last;
  end

  assign express_pick = rr_first(express_vec, io_ptr_q);
  assign normal_pick = rr_first(normal_vec, io_ptr_q);
  assign refill_pick = rr_first(refill_vec, io_ptr_q);
  assign admin_pick = rr_first(admin_vec, adm_ptr_q);
  assign admin_any = (admin_vec != '0);

  always_comb begin
    io_any  = 1'b1;
    io_mode = MODE_EXPRESS;
    io_pick = express_pick;
    if (express_vec == '0) begin
      io_mode = MODE_NORMAL;
      io_pick = normal_pick;
      if (normal_vec == '0) begin
        io_mode = MODE_REFILL;
        io_pick = refill_pick;
        if (refill_vec == '0) begin
          io_any  = 1'b0;
          io_mode = MODE_NONE;
        end
      end
    end
  end

  // The lanes take turns when both have work
  assign take_admin = admin_any && (!io_any || lane_q);

  always_comb begin
    pick_func_d = take_admin ? admin_pick : io_pick;
    pick_mode_d = take_admin ? MODE_ADMIN : io_mode;
    pick_class_d = take_admin ? CLASS_ADMIN : class_q[pick_func_d];
    pick_newround_d = !take_admin && newround_q[pick_func_d];
    case (pick_mode_d)
      MODE_NORMAL: pick_budget_d = bud_norm[pick_func_d];
      MODE_REFILL: pick_budget_d = bud_ref[pick_func_d];
      default: pick_budget_d = BUDGET_W'(1);
    endcase
  end

  // A pick is made in every cycle without a pop, so pops come at most every other cycle. A pick
  // that is not taken is made again from the state of the next cycle instead of waiting, because
  // a flush or a reset may have emptied its list meanwhile.
  assign pick_load = !pop_fire;

  assign pop_req = pick_valid_q;
  assign pop_fire = pick_valid_q && pop_take;
  assign pop_io = pop_fire && (pick_mode_q != MODE_ADMIN);
  assign pop_admin = pop_fire && (pick_mode_q == MODE_ADMIN);
  assign refill = pop_fire && (pick_mode_q == MODE_REFILL);
  assign pop_func = pick_func_q;
  assign pop_class = pick_class_q;
  assign pop_budget = pick_budget_q;
  assign pop_express = (pick_mode_q == MODE_EXPRESS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_mode_q <= MODE_NONE;
      pick_func_q <= '0;
      pick_class_q <= '0;
      pick_budget_q <= '0;
      pick_newround_q <= 1'b0;
      last_valid_q <= 1'b0;
      last_func_q <= '0;
      lane_q <= 1'b0;
      io_ptr_q <= '0;
      adm_ptr_q <= '0;
    end else begin
      pick_valid_q <= pick_load && (pick_mode_d != MODE_NONE);
      if (pick_load) begin
        pick_mode_q <= pick_mode_d;
        pick_func_q <= pick_func_d;
        pick_class_q <= pick_class_d;
        pick_budget_q <= pick_budget_d;
        pick_newround_q <= pick_newround_d;
      end
      last_valid_q <= pop_fire;
      if (pop_fire) begin
        last_func_q <= pick_func_q;
        lane_q <= !pop_admin;
      end
      if (pop_io) begin
        io_ptr_q <= (pick_func_q == FUNC_W'(NUM_FUNC - 1)) ? '0 : pick_func_q + 1'b1;
      end
      if (pop_admin) begin
        adm_ptr_q <= (pick_func_q == FUNC_W'(NUM_FUNC - 1)) ? '0 : pick_func_q + 1'b1;
      end
    end
  end

  // Returns: releases, unused budget and reset returns are applied one function per cycle
  always_comb begin
    ret_vec = '0;
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      ret_vec[f] = fn_ret_pend[f];
    end
    ret_any  = (ret_vec != '0);
    ret_pick = rr_first(ret_vec, ret_ptr_q);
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
      del_valid_q <= 1'b0;
      del_func_q <= '0;
    end else begin
      fetch_credit_valid_q <= fetch_arb_credit_valid;
      track_credit_valid_q <= track_arb_credit_valid;
      dma_bytes_valid_q <= dma_arb_bytes_valid;
      del_valid_q <= del_valid;
      if (fetch_arb_credit_valid) begin
        fetch_credit_q <= fetch_arb_credit;
      end
      if (track_arb_credit_valid) begin
        track_credit_q <= track_arb_credit;
      end
      if (dma_arb_bytes_valid) begin
        dma_bytes_func_q <= dma_arb_bytes_func;
        dma_lines_q <= dma_arb_bytes_count;
      end
      if (del_valid) begin
        del_func_q <= del_func;
      end
    end
  end

  // Window, pool and cap terms
  assign pool_pending = pop_io ? CRD_W'(pick_budget_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_ptr_q <= '0;
      ret_ptr_q <= '0;
      shr_total_q <= '0;
      win_total_q <= '0;
      wsum_q <= '0;
      cap_key_q <= '0;
    end else begin
      logic [WSUM_W-1:0] wsum;
      logic [7:0] scale;
      bucket_ptr_q <= (bucket_ptr_q == FUNC_W'(NUM_FUNC - 1)) ? '0 : bucket_ptr_q + 1'b1;
      if (ret_any) begin
        ret_ptr_q <= (ret_pick == FUNC_W'(NUM_FUNC - 1)) ? '0 : ret_pick + 1'b1;
      end
      shr_total_q <= shr_total_q + (pop_io ? fn_take_pool[pick_func_q] : '0) -
          (ret_any ? fn_give_pool[ret_pick] : '0);
      win_total_q <= win_total_q + (pop_io ? CRD_W'(pick_budget_q) : '0) -
          (ret_any ? fn_win_dec[ret_pick] : '0);
      wsum = '0;
      for (int unsigned f = 0; f < NUM_FUNC; f++) begin
        if (fn_active[f]) wsum = wsum + WSUM_W'(fn_weight[f]);
      end
      wsum_q <= wsum;
      scale = (quantum_scale == '0) ? 8'd1 : quantum_scale;
      cap_key_q <= KEY_W'(admit_window) + KEY_W'((8 + WSUM_W)'(scale) * (8 + WSUM_W)'(wsum_q));
    end
  end

  // Per-function state
  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_fn
    logic signed [DEF_W-1:0] deficit_q;
    logic signed [BKT_W-1:0] iops_bucket_q;
    logic signed [BKT_W-1:0] bw_bucket_q;
    logic [RSV_W-1:0] rsv_used_q;
    logic [CRD_W-1:0] shr_used_q;
    logic [CRD_W-1:0] win_used_q;
    logic [CRD_W-1:0] orphan_q;
    logic [ADM_W-1:0] adm_used_q;
    logic [CRD_W-1:0] ret_acc_q;
    logic [CRD_W-1:0] adm_ret_q;
    logic win_ret_q;
    logic fatal_q;
    logic [1:0] inflight_q;
    logic [2:0][WRR_W:0] wrr_count_q;
    logic [2:0][WRR_W:0] wrr_count_d;
    logic [DEF_W-1:0] quantum_q;
    logic active_q;
    logic ok_q;
    logic [BUDGET_W-1:0] lim_q;
    logic [GEN_W-1:0] gen_q;
    logic [DRAIN_W-1:0] empty_count_q;
    logic drained_q;

    logic popped_io;
    logic popped_admin;
    logic resolved;
    logic returned;
    logic win_ret_set;
    logic signed [DEF_W-1:0] deficit_d;
    logic signed [BKT_W-1:0] iops_d;
    logic signed [BKT_W-1:0] bw_d;
    logic [CRD_W-1:0] ret_in;
    logic [CRD_W-1:0] adm_in;
    logic [BUDGET_W-1:0] lim_d;
    logic buckets_ok;
    logic res_io;
    logic [RSV_W-1:0] take_rsv;
    logic [CRD_W-1:0] take_shr;
    logic [RSV_W-1:0] give_rsv;
    logic [CRD_W-1:0] give_shr;
    logic [CRD_W-1:0] pay_orphan;
    logic [CRD_W-1:0] give_all;
    logic [ADM_W-1:0] give_adm;
    logic [CLASS_W-1:0] class_d;
    logic class_ready_d;
    logic newround_d;
    logic [2:0][WRR_W:0] wrr_reload;
    logic io_listed;
    logic io_empty;
    logic capped_d;
    logic [3:0] weight;
    logic [7:0] scale;

    assign popped_io = pop_io && (pick_func_q == FUNC_W'(unsigned'(f)));
    assign popped_admin = pop_admin && (pick_func_q == FUNC_W'(unsigned'(f)));
    assign resolved = res_valid && (res_func == FUNC_W'(unsigned'(f)));
    assign res_io = resolved && (res_class != CLASS_ADMIN);
    assign returned = ret_any && (ret_pick == FUNC_W'(unsigned'(f)));
    assign weight = (fw_fn_cfg[f].weight == '0) ? 4'd1 : fw_fn_cfg[f].weight;
    assign scale = (quantum_scale == '0) ? 8'd1 : quantum_scale;
    assign fn_weight[f] = weight;

    assign fn_reset[f] = (gen_q != life_fn_gen[f]);
    assign fn_run[f] = (life_fn_state[f] == FN_RUN) && !fn_reset[f];
    assign fn_ok[f] = ok_q;
    assign fn_def_pos[f] = (deficit_q > 0);
    assign fn_debt[f] = (deficit_q < -signed'(DEF_W'(MAX_GRANT)));
    assign fn_idle_io[f] = (rsv_used_q == '0) && (shr_used_q == '0) && (inflight_q == '0);
    assign io_listed = |fn_nonempty[f][NUM_CLASS-1:1];
    assign io_empty = !io_listed && !(|fn_pending[f][NUM_CLASS-1:1]) && (inflight_q == '0);
    assign fn_drained[f] = drained_q;
    assign fn_active[f] = active_q;
    assign fn_ret_pend[f] = (ret_acc_q != '0) || (adm_ret_q != '0) || win_ret_q;

    // Budgets of a normal and a refill pick, from the deficit now in the flops
    always_comb begin
      logic signed [DEF_W-1:0] def_ref;
      def_ref = deficit_q + signed'(quantum_q);
      bud_norm[f] = (deficit_q >= signed'(DEF_W'(lim_q))) ? lim_q :
          ((deficit_q > 0) ? BUDGET_W'(deficit_q) : BUDGET_W'(1));
      bud_ref[f] = (def_ref >= signed'(DEF_W'(lim_q))) ? lim_q :
          ((def_ref > 0) ? BUDGET_W'(def_ref) : BUDGET_W'(1));
    end

    // Slots taken by an I/O pop, reserved entries first
    always_comb begin
      logic [RSV_W-1:0] rsv_room;
      rsv_room = RSV_W'(TAG_RSV_PER_FUNC) - rsv_used_q;
      take_rsv = (RSV_W'(pick_budget_q) < rsv_room) ? RSV_W'(pick_budget_q) : rsv_room;
      take_shr = CRD_W'(pick_budget_q) - CRD_W'(take_rsv);
      fn_take_pool[f] = take_shr;
    end

    // Slots and places given back when this function is the return pick. Shared slots go back
    // first. Places of commands already returned by a reset are paid off before the window.
    always_comb begin
      give_shr = (ret_acc_q < shr_used_q) ? ret_acc_q : shr_used_q;
      give_rsv = RSV_W'(ret_acc_q - give_shr);
      if (give_rsv > rsv_used_q) begin
        give_rsv = rsv_used_q;
      end
      give_all = give_shr + CRD_W'(give_rsv);
      pay_orphan = (give_all < orphan_q) ? give_all : orphan_q;
      fn_give_pool[f] = give_shr;
      fn_win_dec[f] = win_ret_q ? win_used_q : (give_all - pay_orphan);
      give_adm = (adm_ret_q < CRD_W'(adm_used_q)) ? ADM_W'(adm_ret_q) : adm_used_q;
    end

    // I/O class to serve next. A class whose SQ is still in the pipeline counts as occupied, so
    // a lower class does not slip in while that SQ is on its way back to its list. The WRR
    // counts are in commands: a pop charges its whole budget, the resolve refunds what was not
    // granted, and an overdraft is carried into the next round.
    always_comb begin
      logic [NUM_CLASS-1:0] ne;
      logic [NUM_CLASS-1:0] occ;
      logic [2:0] wrr_have;
      logic [1:0] idx;
      ne = fn_nonempty[f];
      occ = fn_nonempty[f] | fn_pending[f];
      wrr_reload[0] = (WRR_W + 1)'(fw_fn_cfg[f].wrr_high) + 1'b1;
      wrr_reload[1] = (WRR_W + 1)'(fw_fn_cfg[f].wrr_medium) + 1'b1;
      wrr_reload[2] = (WRR_W + 1)'(fw_fn_cfg[f].wrr_low) + 1'b1;
      for (int i = 0; i < 3; i++) begin
        if ($signed(wrr_count_q[i]) < 0) wrr_reload[i] = wrr_reload[i] + wrr_count_q[i];
        wrr_have[i] = occ[2+i] && ($signed(wrr_count_q[i]) > 0);
      end
      newround_d = 1'b0;
      class_d = CLASS_URGENT;
      idx = '0;
      if (regs_fn_cc[f][13:11] == AMS_WRR) begin
        if (!occ[1]) begin
          if (wrr_have != '0) begin
            idx = wrr_have[0] ? 2'd0 : (wrr_have[1] ? 2'd1 : 2'd2);
          end else begin
            idx = occ[2] ? 2'd0 : (occ[3] ? 2'd1 : 2'd2);
            newround_d = 1'b1;
          end
          class_d = CLASS_HIGH + CLASS_W'(idx);
        end
      end else begin
        for (int i = NUM_CLASS - 1; i >= 1; i--) begin
          if (ne[i]) class_d = CLASS_W'(i);
        end
      end
      class_ready_d = ne[class_d];
    end
    assign fn_class_ready[f] = class_ready_d;

    // WRR counts after this cycle's pop and refund
    always_comb begin
      logic [1:0] pop_idx;
      logic [1:0] res_idx;
      wrr_count_d = wrr_count_q;
      pop_idx = 2'(pick_class_q - CLASS_HIGH);
      if (popped_io && (pick_class_q >= CLASS_HIGH)) begin
        if (pick_newround_q) wrr_count_d = wrr_reload;
        wrr_count_d[pop_idx] = wrr_count_d[pop_idx] - (WRR_W + 1)'(pick_budget_q);
      end
      res_idx = 2'(res_class - CLASS_HIGH);
      if (res_io && (res_class >= CLASS_HIGH)) begin
        wrr_count_d[res_idx] = wrr_count_d[res_idx] + (WRR_W + 1)'(res_refund);
      end
    end

    assign rsv_used[f] = rsv_used_q;
    assign shr_used[f] = shr_used_q;
    assign win_used[f] = win_used_q;
    assign adm_used[f] = adm_used_q;
    assign orphan[f]   = orphan_q;

    // Deficit: refill, charge at the pop, refund at resolve. At a refill a function with work
    // keeps its debt and is capped at two quanta, and an idle one ends between -Q and 0. A
    // function that could be granted is capped at Q + 8 if that is more, because its deficit is
    // positive at a refill only when a refund of up to 7 landed after the refill was picked, and
    // capping that would lose commands.
    always_comb begin
      logic signed [DEF_W-1:0] def_sum;
      logic signed [DEF_W-1:0] def_room;
      logic signed [DEF_W-1:0] def_top;
      def_sum = deficit_q + signed'(quantum_q);
      def_room = (blockable_q[f] && (quantum_q < DEF_W'(MAX_GRANT))) ?
          signed'(DEF_W'(MAX_GRANT)) : signed'(quantum_q);
      def_top = active_q ? (signed'(quantum_q) + def_room) : '0;
      deficit_d = deficit_q;
      if (refill) begin
        deficit_d = (def_sum > def_top) ? def_top : def_sum;
        if (!active_q && (deficit_d < -signed'(quantum_q))) deficit_d = -signed'(quantum_q);
      end
      if (popped_io) deficit_d = deficit_d - signed'(DEF_W'(pick_budget_q));
      if (res_io) deficit_d = deficit_d + signed'(DEF_W'(res_refund));
      if (deficit_d < DEF_MIN) deficit_d = DEF_MIN;
    end

    // Token buckets in 1/256 units, refilled when the rotating pointer visits
    always_comb begin
      logic signed [BKT_W-1:0] iops_cap;
      logic signed [BKT_W-1:0] bw_cap;
      iops_cap = signed'(BKT_W'(fw_fn_cfg[f].iops_burst) << BKT_FRAC);
      bw_cap   = signed'(BKT_W'(fw_fn_cfg[f].bw_burst) << BKT_FRAC);
      iops_d   = iops_bucket_q;
      if (popped_io) iops_d = iops_d - signed'(BKT_W'(pick_budget_q) << BKT_FRAC);
      if (res_io) iops_d = iops_d + signed'(BKT_W'(res_refund) << BKT_FRAC);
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

    // Slots released to this function, applied later one function per cycle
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

    // Places return when a reset, a deletion or CFS begins
    assign win_ret_set = fn_reset[f] || ((life_fn_state[f] == FN_FATAL) && !fatal_q) ||
        (del_valid_q && (del_func_q == FUNC_W'(unsigned'(f))));

    // Budget limit for the next pop, from the state now in the flops. A pop in this cycle is not
    // in the pool total yet, so its whole budget is taken off the pool room.
    always_comb begin
      logic signed [CRD_W+1:0] avail;
      logic signed [CRD_W+1:0] shr_room;
      logic signed [CRD_W+1:0] pool_room;
      logic [BUDGET_W-1:0] burst_lim;
      logic [BUDGET_W-1:0] mrrs_lim;
      shr_room = signed'((CRD_W + 2)'(fw_fn_cfg[f].shared_cap)) - signed'((CRD_W + 2)'(shr_used_q));
      pool_room = signed'((CRD_W + 2)'(SHARED_TAGS)) - signed'((CRD_W + 2)'(shr_total_q)) -
          signed'((CRD_W + 2)'(pool_pending));
      if (pool_room < shr_room) shr_room = pool_room;
      if (shr_room < 0) shr_room = '0;
      avail = signed'((CRD_W + 2)'(TAG_RSV_PER_FUNC)) - signed'((CRD_W + 2)'(rsv_used_q)) + shr_room;
      burst_lim = (fw_fn_cfg[f].arb_burst >= 3'd3) ? BUDGET_W'(MAX_GRANT) :
          BUDGET_W'(4'd1 << fw_fn_cfg[f].arb_burst);
      mrrs_lim = (fn_mrrs[f] == 3'd0) ? 4'd2 : ((fn_mrrs[f] == 3'd1) ? 4'd4 : 4'd8);
      lim_d = (avail > signed'((CRD_W + 2)'(MAX_GRANT))) ? BUDGET_W'(MAX_GRANT) : BUDGET_W'(avail);
      lim_d = min_grant(lim_d, burst_lim);
      lim_d = min_grant(lim_d, mrrs_lim);
    end

    assign buckets_ok = ((fw_fn_cfg[f].iops_rate == '0) || (iops_bucket_q >= 0)) &&
        ((fw_fn_cfg[f].bw_rate == '0) || (bw_bucket_q >= 0));

    // Cap: occupancy x S <= W x weight + Q x S, with W + scale x S kept in cap_key_q
    always_comb begin
      logic [PROD_W-1:0] lhs;
      logic [PROD_W+3:0] rhs;
      lhs = PROD_W'(win_used_q) * PROD_W'(wsum_q);
      rhs = (PROD_W + 4)'(weight) * (PROD_W + 4)'(cap_key_q);
      capped_d = (admit_window != '0) && ((PROD_W + 4)'(lhs) > rhs);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deficit_q <= '0;
        iops_bucket_q <= '0;
        bw_bucket_q <= '0;
        rsv_used_q <= '0;
        shr_used_q <= '0;
        win_used_q <= '0;
        orphan_q <= '0;
        adm_used_q <= '0;
        ret_acc_q <= '0;
        adm_ret_q <= '0;
        win_ret_q <= 1'b0;
        fatal_q <= 1'b0;
        inflight_q <= '0;
        wrr_count_q <= '0;
        quantum_q <= DEF_W'(1);
        active_q <= 1'b0;
        ok_q <= 1'b0;
        lim_q <= '0;
        gen_q <= '0;
        empty_count_q <= '0;
        drained_q <= 1'b0;
        io_cand_q[f] <= 1'b0;
        adm_cand_q[f] <= 1'b0;
        blockable_q[f] <= 1'b0;
        capped_q[f] <= 1'b0;
        class_q[f] <= CLASS_URGENT;
        newround_q[f] <= 1'b0;
      end else begin
        quantum_q <= DEF_W'(weight) * DEF_W'(scale);
        iops_bucket_q <= iops_d;
        bw_bucket_q <= bw_d;
        rsv_used_q <= rsv_used_q + (popped_io ? take_rsv : '0) - (returned ? give_rsv : '0);
        shr_used_q <= shr_used_q + (popped_io ? take_shr : '0) - (returned ? give_shr : '0);
        adm_used_q <= adm_used_q + ADM_W'(popped_admin) - (returned ? give_adm : '0);
        ret_acc_q <= (returned ? '0 : ret_acc_q) + ret_in;
        adm_ret_q <= (returned ? '0 : adm_ret_q) + adm_in;
        inflight_q <= inflight_q + (popped_io ? 2'd1 : 2'd0) - (res_io ? 2'd1 : 2'd0);
        fatal_q <= (life_fn_state[f] == FN_FATAL);
        gen_q <= life_fn_gen[f];

        // Express eligibility: no I/O SQ of the function has waited for a grant since its last
        // I/O grant. An SQ is off its list for a few cycles while its grant resolves and it is
        // listed again, so we wait for the quiet to last before counting the function as drained.
        if (!io_empty) begin
          empty_count_q <= '0;
        end else if (empty_count_q != '1) begin
          empty_count_q <= empty_count_q + 1'b1;
        end
        if (popped_io) begin
          drained_q <= 1'b0;
        end else if (io_empty && (empty_count_q == '1)) begin
          drained_q <= 1'b1;
        end

        // Window places of this function, and those handed back early by a reset
        if (returned && win_ret_q) begin
          win_used_q <= popped_io ? CRD_W'(pick_budget_q) : '0;
          orphan_q   <= orphan_q + win_used_q - give_all;
        end else begin
          win_used_q <= win_used_q + (popped_io ? CRD_W'(pick_budget_q) : '0) -
              (returned ? fn_win_dec[f] : '0);
          orphan_q <= orphan_q - (returned ? pay_orphan : '0);
        end
        if (win_ret_set) begin
          win_ret_q <= 1'b1;
        end else if (returned) begin
          win_ret_q <= 1'b0;
        end

        active_q <= io_listed || (rsv_used_q != '0) || (shr_used_q != '0) || (inflight_q != '0);
        lim_q <= lim_d;
        ok_q <= (lim_d != '0) && buckets_ok;
        class_q[f] <= class_d;
        newround_q[f] <= newround_d;
        io_cand_q[f] <= class_ready_d && fn_run[f] && (lim_d != '0) && buckets_ok && !fn_block[f];
        blockable_q[f] <= (io_listed || (inflight_q != '0)) && fn_run[f] && (lim_d != '0) && buckets_ok && !capped_d;
        adm_cand_q[f] <= fn_nonempty[f][CLASS_ADMIN] && !fn_pending[f][CLASS_ADMIN] &&
            fn_run[f] && !fn_block[f] && (adm_used_q < ADM_W'(TAG_ADMIN_PER_FUNC));
        capped_q[f] <= capped_d;

        // Function reset clears scheduling state, slots return as entries drain
        if (fn_reset[f]) begin
          deficit_q   <= '0;
          wrr_count_q <= '0;
        end else begin
          deficit_q   <= deficit_d;
          wrr_count_q <= wrr_count_d;
        end
      end
    end
  end

endmodule
