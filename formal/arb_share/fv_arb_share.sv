// Share bound of the function scheduler with two or three backlogged functions of any weights
module fv_arb_share
  import bnv_pkg::*;
  import bnv_arb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [2:0][3:0] in_weight,
    input logic pop_take,
    input logic [BUDGET_W-1:0] short_by
);

`ifdef FV_TWO_FUNC
  localparam int unsigned NUM_FUNC = 2;
`else
  localparam int unsigned NUM_FUNC = 3;
`endif
  localparam int unsigned NUM_TAG = 128;
  localparam int MAX_BUDGET = 8;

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
  logic [NUM_FUNC-1:0] fn_reset;
  logic fire;
  logic [NUM_FUNC-1:0][NUM_CLASS-1:0] fn_nonempty;
  fn_state_e [NUM_FUNC-1:0] life_fn_state;
  logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen;
  logic [NUM_FUNC-1:0][31:0] regs_fn_cc;
  fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg;
  logic [NUM_FUNC-1:0][2:0] fn_mrrs;

  // Every function backlogged in one class, no buckets, commands finish at once
  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      fn_nonempty[f] = 5'b00010;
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
  credit_rel_t credit;

  assign fire = pop_req && pop_take;
  assign refund = (res_short_q[1] < res_budget_q[1]) ? res_short_q[1] : res_budget_q[1] - 1'b1;
  assign granted = res_budget_q[1] - refund;
  assign credit.func = res_func_q[1];
  assign credit.admin = 1'b0;
  assign credit.count = GRANT_W'(granted);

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
      .pop_fn_class(),
      .res_valid(res_valid_q[1]),
      .res_func(res_func_q[1]),
      .res_class(CLASS_URGENT),
      .res_refund(refund),
      .fetch_arb_credit_valid(1'b0),
      .fetch_arb_credit('0),
      .track_arb_credit_valid(res_valid_q[1]),
      .track_arb_credit(credit),
      .dma_arb_bytes_valid(1'b0),
      .dma_arb_bytes_func('0),
      .dma_arb_bytes_count('0),
      .fn_reset(fn_reset),
      .life_fn_state(life_fn_state),
      .life_fn_gen(life_fn_gen),
      .regs_fn_cc(regs_fn_cc),
      .fw_fn_cfg(fw_fn_cfg),
      .quantum_scale(8'd1),
      .fn_mrrs(fn_mrrs)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q  <= '0;
      res_func_q   <= '0;
      res_budget_q <= '0;
      res_short_q  <= '0;
    end else begin
      res_valid_q  <= {res_valid_q[0], fire};
      res_func_q   <= {res_func_q[0], pop_func};
      res_budget_q <= {res_budget_q[0], pop_budget};
      res_short_q  <= {res_short_q[0], short_by};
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

  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < 3; p++) begin
        if (32'(pair_j[p]) < NUM_FUNC)
          assert (($signed(diff_q[p]) <= $signed(bound[p])) &&
                  ($signed(diff_q[p]) >= -$signed(bound_low[p])));
      end
      assert (!pop_req || (pop_budget != '0));
      assert (!pop_req || (32'(pop_func) < NUM_FUNC));
    end
  end

  // Induction lemmas. Each function's credit x is its deficit plus the budget still reserved in
  // the grant pipeline. A pop moves budget from deficit to reserve, a resolve takes the granted
  // commands out, and a refill adds every quantum at once, so the pairwise difference equals
  // x_j * w_i - x_i * w_j at every cycle. The express grant at wake-up takes x down to -8 at
  // worst, and a refill pop with no deficit left still grants one command, so x can stay there.
  // A refill comes only when no deficit is positive, and a full reserve of 8 still in flight
  // resolves in the same cycle, so x never passes w + 7. The bound is the extreme of
  // x_j * w_i - x_i * w_j over those ranges.
  logic [1:0] age_q;
  logic warm;
  logic [2:0][15:0] xcredit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age_q <= '0;
    else if (age_q != 2'd3) age_q <= age_q + 1'b1;
  end

  assign warm = (age_q >= 2'd2);

  for (genvar f = 0; f < 3; f++) begin : g_lemma
    if (f < NUM_FUNC) begin : g_on
      logic [15:0] reserved;
      logic [15:0] held;
      logic [1:0] pending;
      logic signed [15:0] deficit;

      assign deficit = dut.g_fn[f].deficit_q;
      assign reserved = ((res_valid_q[0] && (res_func_q[0] == FUNC_W'(f))) ?
                         16'(res_budget_q[0]) : 16'd0) +
          ((res_valid_q[1] && (res_func_q[1] == FUNC_W'(f))) ? 16'(res_budget_q[1]) : 16'd0);
      assign pending = 2'(res_valid_q[0] && (res_func_q[0] == FUNC_W'(f))) +
          2'(res_valid_q[1] && (res_func_q[1] == FUNC_W'(f)));
      assign held = (dut.track_credit_valid_q && (dut.track_credit_q.func == FUNC_W'(f))) ?
          16'(dut.track_credit_q.count) : 16'd0;
      assign xcredit[f] = deficit + reserved;

      always_comb begin
        if (rst_n && (age_q == '0)) assert ((deficit == 0) && !dut.g_fn[f].armed_q);
      end

      always_comb begin
        if (rst_n) begin
          assert (($signed(xcredit[f]) >= -16'sd8) &&
                  ($signed(xcredit[f]) <= $signed(16'(weight_q[f])) + 16'sd7));
          assert (dut.g_fn[f].inflight_q == pending);
          assert (dut.g_fn[f].gen_q == '0);
          assert (16'(dut.g_fn[f].rsv_used_q) + 16'(dut.g_fn[f].shr_used_q) ==
                  reserved + 16'(dut.g_fn[f].ret_acc_q) + held);
          assert (dut.g_fn[f].ret_acc_q <= 16);
          assert ((dut.g_fn[f].lim_stat_q <= 4'd8) && (dut.g_fn[f].lim_def_q <= 4'd8) &&
                  (dut.g_fn[f].lim_ref_q <= 4'd8));
          if (dut.g_fn[f].armed_q) assert ($signed(xcredit[f]) >= 0 && (deficit >= 0));
          if (warm) begin
            assert (dut.g_fn[f].ok_q && dut.g_fn[f].active_q);
            assert (dut.g_fn[f].quantum_q == 16'(weight_q[f]));
            assert (dut.g_fn[f].lim_def_q != '0);
            // Limits are a cycle old, and the cycle after a pop has no pop
            if (!dut.cool_q && (deficit > 0)) assert (16'(dut.g_fn[f].lim_def_q) <= deficit);
            if (!dut.cool_q && ((deficit + $signed(16'(weight_q[f]))) > 0))
              assert ($signed(16'(dut.g_fn[f].lim_ref_q)) <= deficit + $signed(16'(weight_q[f])));
          end
        end
      end
    end else begin : g_off
      assign xcredit[f] = '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (age_q == '0) assert (!pop_req && (res_valid_q == '0) && (diff_q == '0));
      assert (!(res_valid_q[0] && res_valid_q[1]));
      assert (dut.cool_q == res_valid_q[0]);
      for (int k = 0; k < 2; k++) begin
        if (res_valid_q[k]) begin
          assert ((res_budget_q[k] != '0) && (res_budget_q[k] <= 4'd8));
          assert (32'(res_func_q[k]) < NUM_FUNC);
        end
      end
      for (int p = 0; p < 3; p++) begin
        if (32'(pair_j[p]) < NUM_FUNC)
          assert (diff_q[p] == 16'(xcredit[pair_j[p]] * 16'(weight_q[pair_i[p]])) -
                                16'(xcredit[pair_i[p]] * 16'(weight_q[pair_j[p]])));
      end
    end
  end

  // Every function served, and the difference reaches the far end of what the scheduler allows
  // for the task's weights. An express grant is at most one quantum, so a function's credit never
  // falls below minus its weight. With weights 1 and 3 the first function leads every round, and
  // the difference peaks at 13 (credits -1 and 10). With the weights swapped it reaches -10
  // (credits 10 and 0). The proved bound is wider on both sides.
  logic [2:0] served_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) served_q <= '0;
    else if (res_valid_q[1]) served_q[res_func_q[1][1:0]] <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      cover (served_q == 3'((1 << NUM_FUNC) - 1));
`ifdef FV_REACH
      cover (diff_q[0] == 16'(`FV_REACH));
`endif
    end
  end

endmodule
