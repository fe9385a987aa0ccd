// Share bound of the function scheduler behind the admission window, with the per-function cap
module fv_arb_share
  import bnv_pkg::*;
  import bnv_arb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [2:0][3:0] in_weight,
    input logic pop_take,
    input logic [BUDGET_W-1:0] short_by,
    input logic free_valid,
    input logic [1:0] free_func,
    input logic guest_entries
);

  // Three functions. With FV_TWO_FUNC, functions 0 and 1 are backlogged and function 2 is a guest
  // whose entries and commands come and go, so it takes express grants. Otherwise all three are
  // backlogged.
  localparam int unsigned NUM_FUNC = 3;
`ifdef FV_TWO_FUNC
  localparam int unsigned NUM_BACKLOG = 2;
`else
  localparam int unsigned NUM_BACKLOG = 3;
`endif
  localparam int unsigned NUM_TAG = 256;
  localparam int MAX_BUDGET = 8;
  localparam logic [ADMIT_W-1:0] WINDOW = ADMIT_W'(10);

  // Reset in the first cycle only, weights 1 to 8 fixed at reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  logic [2:0][3:0] weight_q;
  always_ff @(posedge clk) begin
    if (!rst_n) weight_q <= in_weight;
  end

  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
    for (int f = 0; f < 3; f++) begin
      assume ((weight_q[f] >= 4'd1) && (weight_q[f] <= 4'd8));
    end
`ifdef FV_WEIGHTS
    // One weight set per task keeps the products constant for the solver
    assume (weight_q == 12'(`FV_WEIGHTS));
`endif
  end

  logic pop_req;
  logic [FUNC_W-1:0] pop_func;
  logic [CLASS_W-1:0] pop_class;
  logic [BUDGET_W-1:0] pop_budget;
  logic pop_express;
  logic [NUM_FUNC-1:0] fn_reset;
  logic fire;
  logic [NUM_FUNC-1:0][NUM_CLASS-1:0] fn_nonempty;
  fn_state_e [NUM_FUNC-1:0] life_fn_state;
  logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen;
  logic [NUM_FUNC-1:0][31:0] regs_fn_cc;
  fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg;
  logic [NUM_FUNC-1:0][2:0] fn_mrrs;

  // Backlogged functions always have entries in one class, no buckets
  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      fn_nonempty[f] = ((f < NUM_BACKLOG) || guest_entries) ? 5'b00010 : 5'b00000;
      life_fn_state[f] = FN_RUN;
      life_fn_gen[f] = '0;
      regs_fn_cc[f] = '0;
      fn_mrrs[f] = 3'd2;
      fw_fn_cfg[f] = '0;
      fw_fn_cfg[f].arb_burst = 3'd7;
      fw_fn_cfg[f].shared_cap = 12'd16;
      fw_fn_cfg[f].weight = weight_q[f];
    end
  end

  // Grant pipeline: a pop resolves two cycles later with at least one command granted
  logic [1:0] res_valid_q;
  logic [1:0][FUNC_W-1:0] res_func_q;
  logic [1:0][BUDGET_W-1:0] res_budget_q;
  logic [1:0][BUDGET_W-1:0] res_short_q;
  logic [BUDGET_W-1:0] refund;
  logic [BUDGET_W-1:0] granted;

  assign fire = pop_req && pop_take;
  assign refund = (res_short_q[1] < res_budget_q[1]) ? res_short_q[1] : res_budget_q[1] - 1'b1;
  assign granted = res_budget_q[1] - refund;

  // Commands granted and not yet freed. The back end frees one command at a time in any order,
  // and never the last one of a backlogged function, so only the guest runs dry.
  logic [NUM_FUNC-1:0][7:0] held_q;
  logic [NUM_FUNC-1:0] granted_once_q;
  logic free_fire;
  credit_rel_t credit;

  assign free_fire = free_valid && (32'(free_func) < NUM_FUNC) &&
      (held_q[free_func] > ((32'(free_func) < NUM_BACKLOG) ? 8'd1 : 8'd0));
  assign credit.func = FUNC_W'(free_func);
  assign credit.admin = 1'b0;
  assign credit.count = GRANT_W'(1);

  bnv_arb_fn #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAG (NUM_TAG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fn_nonempty(fn_nonempty),
      .fn_block('0),
      .fn_pending('0),
      .pop_req(pop_req),
      .pop_take(pop_take),
      .pop_func(pop_func),
      .pop_class(pop_class),
      .pop_budget(pop_budget),
      .pop_express(pop_express),
      .res_valid(res_valid_q[1]),
      .res_func(res_func_q[1]),
      .res_class(CLASS_URGENT),
      .res_refund(refund),
      .fetch_arb_credit_valid(1'b0),
      .fetch_arb_credit('0),
      .track_arb_credit_valid(free_fire),
      .track_arb_credit(credit),
      .dma_arb_bytes_valid(1'b0),
      .dma_arb_bytes_func('0),
      .dma_arb_bytes_count('0),
      .del_valid(1'b0),
      .del_func('0),
      .fn_reset(fn_reset),
      .life_fn_state(life_fn_state),
      .life_fn_gen(life_fn_gen),
      .regs_fn_cc(regs_fn_cc),
      .fw_fn_cfg(fw_fn_cfg),
      .quantum_scale(8'd1),
      .admit_window(WINDOW),
      .fn_mrrs(fn_mrrs)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q  <= '0;
      res_func_q   <= '0;
      res_budget_q <= '0;
      res_short_q  <= '0;
      held_q <= '0;
      granted_once_q <= '0;
    end else begin
      res_valid_q  <= {res_valid_q[0], fire};
      res_func_q   <= {res_func_q[0], pop_func};
      res_budget_q <= {res_budget_q[0], pop_budget};
      res_short_q  <= {res_short_q[0], short_by};
      for (int f = 0; f < NUM_FUNC; f++) begin
        held_q[f] <= held_q[f] +
            ((res_valid_q[1] && (res_func_q[1] == FUNC_W'(f))) ? 8'(granted) : 8'd0) -
            ((free_fire && (32'(free_func) == f)) ? 8'd1 : 8'd0);
        if (res_valid_q[1] && (res_func_q[1] == FUNC_W'(f))) granted_once_q[f] <= 1'b1;
      end
    end
  end

  // The share bound holds for functions that the cap never holds back. Traces in which the back
  // end keeps a backlogged function's commands until it is capped are left out.
  always_comb begin
    if (rst_n) begin
      for (int f = 0; f < NUM_BACKLOG; f++) assume (!dut.capped_q[f]);
    end
  end

  // Pairwise weighted difference of granted commands since reset, S_i * w_j - S_j * w_i, for
  // pairs (0,1), (0,2) and (1,2). It stays at or below w_i * w_j + 7 * w_i + 8 * w_j and at or
  // above -(w_i * w_j + 8 * w_i + 7 * w_j).
  logic [2:0][15:0] diff_q;
  logic [2:0][15:0] bound;
  logic [2:0][15:0] bound_low;
  logic [2:0][ 1:0] pair_i;
  logic [2:0][ 1:0] pair_j;

  assign pair_i = {2'd1, 2'd0, 2'd0};
  assign pair_j = {2'd2, 2'd2, 2'd1};

  always_comb begin
    for (int p = 0; p < 3; p++) begin
      bound[p] = 16'(weight_q[pair_i[p]]) * 16'(weight_q[pair_j[p]]) +
          16'(MAX_BUDGET - 1) * 16'(weight_q[pair_i[p]]) +
          16'(MAX_BUDGET) * 16'(weight_q[pair_j[p]]);
      bound_low[p] = 16'(weight_q[pair_i[p]]) * 16'(weight_q[pair_j[p]]) +
          16'(MAX_BUDGET) * 16'(weight_q[pair_i[p]]) +
          16'(MAX_BUDGET - 1) * 16'(weight_q[pair_j[p]]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_q <= '0;
    end else if (res_valid_q[1]) begin
      for (int p = 0; p < 3; p++) begin
        if (res_func_q[1] == FUNC_W'(pair_i[p])) begin
          diff_q[p] <= diff_q[p] + 16'(weight_q[pair_j[p]]) * 16'(granted);
        end else if (res_func_q[1] == FUNC_W'(pair_j[p])) begin
          diff_q[p] <= diff_q[p] - 16'(weight_q[pair_i[p]]) * 16'(granted);
        end
      end
    end
  end

  // Window count, occupancy of the guest and express grants
  logic [15:0] window_sum;
  logic [15:0] holders;
  always_comb begin
    window_sum = '0;
    holders = '0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      window_sum = window_sum + 16'(dut.win_used[f]);
      holders = holders + 16'(dut.win_used[f] != '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < 3; p++) begin
        if (32'(pair_j[p]) < NUM_BACKLOG)
          assert (($signed(diff_q[p]) <= $signed(bound[p])) &&
                  ($signed(diff_q[p]) >= -$signed(bound_low[p])));
      end
      assert (!pop_req || (pop_budget != '0));
      assert (!pop_req || (32'(pop_func) < NUM_FUNC));
      // An express grant is one command for a function with nothing in flight, and any other
      // grant starts below the window, so the count stays within W + 7 and one per function
      assert (!pop_req || !pop_express || (pop_budget == 4'd1));
      if (fire && pop_express) assert (held_q[pop_func] == '0);
      if (fire && !pop_express) assert (dut.win_total_q < 14'(WINDOW));
      assert (16'(dut.win_total_q) <= 16'(WINDOW) + 16'd7 + holders);
    end
  end

  // Induction lemmas. Each backlogged function's credit x is its deficit plus the budget still
  // reserved in the grant pipeline. A pop moves budget from deficit to reserve, a resolve takes the
  // granted commands out, and a refill adds every quantum at once, so the pairwise difference
  // equals x_j * w_i - x_i * w_j at every cycle. The first grant of each function is an express
  // grant, which takes x to -1, and a refill pop with no deficit left still grants one command.
  // A refill comes only when no backlogged function has a positive deficit apart from a refund
  // that landed after the refill was picked, so x never passes w + 7.
  logic [1:0] age_q;
  logic warm;
  logic [2:0][15:0] xcredit;
  logic [2:0][15:0] fn_deficit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age_q <= '0;
    else if (age_q != 2'd3) age_q <= age_q + 1'b1;
  end

  assign warm = (age_q >= 2'd2);

  for (genvar f = 0; f < 3; f++) begin : g_lemma
    logic [15:0] reserved;
    logic [15:0] in_return;
    logic [1:0] pending;
    logic signed [15:0] deficit;

    assign deficit = dut.g_fn[f].deficit_q;
    assign reserved = ((res_valid_q[0] && (res_func_q[0] == FUNC_W'(f))) ?
                       16'(res_budget_q[0]) : 16'd0) +
        ((res_valid_q[1] && (res_func_q[1] == FUNC_W'(f))) ? 16'(res_budget_q[1]) : 16'd0);
    assign pending = 2'(res_valid_q[0] && (res_func_q[0] == FUNC_W'(f))) +
        2'(res_valid_q[1] && (res_func_q[1] == FUNC_W'(f)));
    assign in_return = (dut.track_credit_valid_q && (dut.track_credit_q.func == FUNC_W'(f))) ?
        16'(dut.track_credit_q.count) : 16'd0;
    assign xcredit[f] = deficit + reserved;
    assign fn_deficit[f] = deficit;

    always_comb begin
      if (rst_n && (age_q == '0)) assert (deficit == 0);
    end

    always_comb begin
      if (rst_n) begin
        assert (dut.g_fn[f].inflight_q == pending);
        assert (dut.g_fn[f].gen_q == '0);
        assert (!dut.g_fn[f].win_ret_q && !dut.g_fn[f].fatal_q);
        assert (dut.g_fn[f].orphan_q == '0);
        assert ((dut.g_fn[f].adm_used_q == '0) && (dut.g_fn[f].adm_ret_q == '0));
        assert (16'(dut.g_fn[f].rsv_used_q) + 16'(dut.g_fn[f].shr_used_q) ==
                16'(dut.g_fn[f].win_used_q));
        assert (16'(dut.g_fn[f].win_used_q) ==
                reserved + 16'(held_q[f]) + 16'(dut.g_fn[f].ret_acc_q) + in_return);
        assert (dut.g_fn[f].ret_acc_q <= 16);
        assert ((dut.g_fn[f].shr_used_q == '0) && (dut.g_fn[f].rsv_used_q <= 6'd20));
        assert (dut.g_fn[f].lim_q <= 4'd8);
        assert (held_q[f] <= 8'd24);
        if (warm) begin
          assert (dut.g_fn[f].ok_q);
          assert (dut.g_fn[f].quantum_q == 16'(weight_q[f]));
          assert (dut.g_fn[f].lim_q != '0);
        end
        assert ($signed(deficit) <= 16'sd16);
        if (f < NUM_BACKLOG) begin
          // A backlogged function keeps a command once it has one, so it takes no express grant
          if (granted_once_q[f]) assert (held_q[f] != '0);
          else assert ((held_q[f] == '0) && (pending <= 2'd1) && ($signed(xcredit[f]) >= 0));
          assert (($signed(xcredit[f]) >= -16'sd8) &&
                  ($signed(xcredit[f]) <= $signed(16'(weight_q[f])) + 16'sd7));
          if (warm) assert (dut.g_fn[f].active_q && dut.blockable_q[f]);
        end
      end
    end
  end

  // The registered pick, popped in the next cycle, and the pipeline behind it
  always_comb begin
    if (rst_n) begin
      if (age_q == '0) assert (!pop_req && (res_valid_q == '0) && (diff_q == '0));
      assert (!(res_valid_q[0] && res_valid_q[1]));
      assert (dut.last_valid_q == res_valid_q[0]);
      if (res_valid_q[0]) assert (!dut.pick_valid_q);
      assert (dut.win_total_q == 14'(window_sum));
      assert (dut.shr_total_q == '0);
      if (dut.pick_valid_q) begin
        assert (32'(dut.pick_func_q) < NUM_FUNC);
        assert ((dut.pick_mode_q == 3'd1) || (dut.pick_mode_q == 3'd2) ||
                (dut.pick_mode_q == 3'd3));
        assert ((dut.pick_budget_q != '0) && (dut.pick_budget_q <= 4'd8));
        if (dut.pick_mode_q == 3'd1) assert (dut.pick_budget_q == 4'd1);
        if (dut.pick_mode_q == 3'd2)
          assert ($signed(16'(dut.pick_budget_q)) <= $signed(fn_deficit[dut.pick_func_q]));
        if ((dut.pick_mode_q == 3'd3) && (($signed(fn_deficit[dut.pick_func_q]) +
            $signed(16'(weight_q[dut.pick_func_q]))) > 0))
          assert ($signed(16'(dut.pick_budget_q)) <=
                  $signed(fn_deficit[dut.pick_func_q]) + $signed(16'(weight_q[dut.pick_func_q])));
        if (dut.pick_mode_q == 3'd3) begin
          for (int f = 0; f < NUM_BACKLOG; f++) assert ($signed(fn_deficit[f]) <= 16'sd7);
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (res_valid_q[k]) begin
          assert ((res_budget_q[k] != '0) && (res_budget_q[k] <= 4'd8));
          assert (32'(res_func_q[k]) < NUM_FUNC);
        end
      end
      for (int p = 0; p < 3; p++) begin
        if (32'(pair_j[p]) < NUM_BACKLOG)
          assert (diff_q[p] == 16'(xcredit[pair_j[p]] * 16'(weight_q[pair_i[p]])) -
                                16'(xcredit[pair_i[p]] * 16'(weight_q[pair_j[p]])));
      end
    end
  end

  // Every backlogged function served, the window full, an express grant taken by the guest, and
  // the difference at the far end of what the scheduler allows for the task's weights
  logic [2:0] served_q;
  logic window_full_seen_q;
  logic express_seen_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_q <= '0;
      window_full_seen_q <= 1'b0;
      express_seen_q <= 1'b0;
    end else begin
      if (res_valid_q[1]) served_q[res_func_q[1][1:0]] <= 1'b1;
      if (dut.win_total_q >= 14'(WINDOW)) window_full_seen_q <= 1'b1;
      if (fire && pop_express && (32'(pop_func) >= NUM_BACKLOG) && window_full_seen_q)
        express_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (served_q[NUM_BACKLOG-1:0] == NUM_BACKLOG'((1 << NUM_BACKLOG) - 1));
      cover (window_full_seen_q);
`ifdef FV_TWO_FUNC
      cover (express_seen_q);
`endif
`ifdef FV_REACH
      cover (diff_q[0] == 16'(`FV_REACH));
`endif
    end
  end

endmodule
