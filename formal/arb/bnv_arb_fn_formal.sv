// Share bound of the function scheduler with two backlogged functions
module bnv_arb_fn_formal
  import bnv_pkg::*;
  import bnv_arb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pop_take,
    input logic [BUDGET_W-1:0] short_by
);

  localparam int unsigned NUM_FUNC = 2;
  localparam int unsigned NUM_TAG = 96;
  localparam int WEIGHT0 = 1;
  localparam int WEIGHT1 = 3;
  localparam int BOUND = 48;

  logic pop_req;
  logic [FUNC_W-1:0] pop_func;
  logic [CLASS_W-1:0] pop_class;
  logic [BUDGET_W-1:0] pop_budget;
  logic [NUM_FUNC-1:0] fn_reset;
  logic fire;

  // Grant pipeline model: a pop resolves two cycles later, granting at least one command
  logic [1:0] res_valid_q;
  logic [1:0][FUNC_W-1:0] res_func_q;
  logic [1:0][BUDGET_W-1:0] res_budget_q;
  logic [1:0][BUDGET_W-1:0] res_short_q;
  logic [BUDGET_W-1:0] refund;
  logic [BUDGET_W-1:0] granted;
  credit_rel_t credit;

  logic [NUM_FUNC-1:0][NUM_CLASS-1:0] fn_nonempty;
  fn_state_e [NUM_FUNC-1:0] life_fn_state;
  logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen;
  logic [NUM_FUNC-1:0][31:0] regs_fn_cc;
  fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg;
  logic [NUM_FUNC-1:0][2:0] fn_mrrs;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      fn_nonempty[f] = 5'b00001;
      life_fn_state[f] = FN_RUN;
      life_fn_gen[f] = '0;
      regs_fn_cc[f] = '0;
      fn_mrrs[f] = 3'd2;
      fw_fn_cfg[f] = '0;
      fw_fn_cfg[f].arb_burst = 3'd7;
      fw_fn_cfg[f].shared_cap = 12'd16;
    end
    fw_fn_cfg[0].weight = 4'(WEIGHT0);
    fw_fn_cfg[1].weight = 4'(WEIGHT1);
  end

  assign fire = pop_req && pop_take;
  assign refund = (res_short_q[1] < res_budget_q[1]) ? res_short_q[1] : res_budget_q[1] - 1'b1;
  assign granted = res_budget_q[1] - refund;
  assign credit.func = res_func_q[1];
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
      res_valid_q <= '0;
      res_func_q <= '0;
      res_budget_q <= '0;
      res_short_q <= '0;
    end else begin
      res_valid_q <= {res_valid_q[0], fire};
      res_func_q <= {res_func_q[0], pop_func};
      res_budget_q <= {res_budget_q[0], pop_budget};
      res_short_q <= {res_short_q[0], short_by};
    end
  end

  // Weighted difference of commands granted: cmds0 * WEIGHT1 - cmds1 * WEIGHT0
  logic signed [15:0] diff_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_q <= '0;
    end else if (res_valid_q[1]) begin
      if (res_func_q[1] == '0) diff_q <= diff_q + 16'(WEIGHT1) * 16'(granted);
      else diff_q <= diff_q - 16'(WEIGHT0) * 16'(granted);
    end
  end

  // Reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  always_comb begin
    if (rst_n) begin
      assert ((diff_q <= 16'(BOUND)) && (diff_q >= -16'(BOUND)));
      assert (!pop_req || (pop_budget != '0));
    end
  end

  // Both functions are served and the difference moves both ways
  logic [1:0] served_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) served_q <= '0;
    else if (res_valid_q[1]) served_q[res_func_q[1][0]] <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      cover (served_q == 2'b11);
      cover (diff_q >= 16'sd12);
      cover (diff_q <= -16'sd4);
    end
  end

endmodule
