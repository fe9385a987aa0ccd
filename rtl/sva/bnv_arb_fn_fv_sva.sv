// Share bound of the function scheduler over every window with a fixed backlogged set
module bnv_arb_fn_fv_sva
  import bnv_pkg::*;
  import bnv_arb_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC
) (
    input logic clk,
    input logic rst_n,
    input logic pop_req,
    input logic pop_take,
    input logic [FUNC_W-1:0] pop_func,
    input logic [BUDGET_W-1:0] pop_budget,
    input logic [CLASS_W-1:0] pop_class,
    input logic pop_express,
    input logic res_valid,
    input logic [CLASS_W-1:0] res_class,
    input logic [FUNC_W-1:0] res_func,
    input logic [BUDGET_W-1:0] res_refund,
    input logic [NUM_FUNC-1:0] fn_class_ready,
    input logic [NUM_FUNC-1:0] fn_run,
    input logic [NUM_FUNC-1:0] fn_ok,
    input logic [NUM_FUNC-1:0] fn_block,
    input logic [NUM_FUNC-1:0] fn_capped,
    input logic [NUM_FUNC-1:0] fn_debt,
    input fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg,
    input logic [7:0] quantum_scale
);

  // A pop reserves at most MAX_GRANT commands, which is the slack of each deficit
  localparam longint SLACK = longint'(MAX_GRANT);

  typedef struct packed {
    logic [FUNC_W-1:0]   func;
    logic [BUDGET_W-1:0] budget;
  } pop_t;

  // Pops resolve in order
  pop_t pop_q[$];
  logic pop_fire;
  logic [BUDGET_W-1:0] granted;

  assign pop_fire = pop_req && pop_take;
  assign granted  = (pop_q.size() != 0) ? pop_q[0].budget - res_refund : '0;

  // The backlogged set and the quanta; a change of either starts a new window
  logic [NUM_FUNC-1:0] backlog;
  logic [NUM_FUNC-1:0] backlog_q;
  longint quantum[NUM_FUNC];
  longint quantum_q[NUM_FUNC];
  logic quantum_moved;
  logic restart;
  logic restart_q;

  always_comb begin
    // A capped function, or one in debt past a grant from express grants, is held back
    backlog = fn_class_ready & fn_run & fn_ok & ~fn_block & ~fn_capped & ~fn_debt;
    quantum_moved = pop_fire && pop_express && (pop_class != CLASS_ADMIN);
    for (int f = 0; f < NUM_FUNC; f++) begin
      quantum[f] = longint'((fw_fn_cfg[f].weight == '0) ? 4'd1 : fw_fn_cfg[f].weight) *
          longint'((quantum_scale == '0) ? 8'd1 : quantum_scale);
      if (quantum[f] != quantum_q[f]) quantum_moved = 1'b1;
    end
    restart = (backlog != backlog_q) || quantum_moved;
  end

  // Commands granted per function since the window began
  longint served_q[NUM_FUNC];
  longint served_all;
  longint quantum_all;
  int members;
  logic [NUM_FUNC-1:0] share_ok;

  always_comb begin
    served_all = 0;
    quantum_all = 0;
    members = 0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (backlog_q[f]) begin
        served_all += served_q[f];
        quantum_all += quantum_q[f];
        members++;
      end
    end
    // |S_f * Q_all - Q_f * S_all| summed from the pairwise bound 2 * (Q_f Q_j + 8 (Q_f + Q_j))
    for (int f = 0; f < NUM_FUNC; f++) begin
      longint lhs;
      longint bound;
      lhs = served_q[f] * quantum_all - quantum_q[f] * served_all;
      if (lhs < 0) lhs = -lhs;
      bound = 2 * quantum_q[f] * (quantum_all - quantum_q[f]) +
          2 * SLACK * quantum_q[f] * longint'(members - 1) +
          2 * SLACK * (quantum_all - quantum_q[f]);
      share_ok[f] = !backlog_q[f] || restart_q || (lhs <= bound);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q.delete();
      backlog_q <= '0;
      restart_q <= 1'b1;
      for (int f = 0; f < NUM_FUNC; f++) begin
        served_q[f]  <= 0;
        quantum_q[f] <= 1;
      end
    end else begin
      if (res_valid && (pop_q.size() != 0)) void'(pop_q.pop_front());
      if (pop_fire) pop_q.push_back('{func: pop_func, budget: pop_budget});
      backlog_q <= backlog;
      restart_q <= restart;
      for (int f = 0; f < NUM_FUNC; f++) begin
        quantum_q[f] <= quantum[f];
        if (restart || restart_q) served_q[f] <= 0;
        else if (res_valid && (res_class != CLASS_ADMIN) && (32'(res_func) == f))
          served_q[f] <= served_q[f] + longint'(granted);
      end
    end
  end

  // Every resolve answers the oldest pop, for the same function, share_ok its budget
  a_resolve_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_valid |-> (pop_q.size() != 0) && (pop_q[0].func == res_func) &&
                   (res_refund <= pop_q[0].budget))
  else $error("grant resolved out of order or with a refund above its budget");

  a_pop_func :
  assert property (@(posedge clk) disable iff (!rst_n) pop_req |-> (32'(pop_func) < NUM_FUNC))
  else $error("pop names a function out of range");

  // Share bound over the window
  a_share_bound :
  assert property (@(posedge clk) disable iff (!rst_n) &share_ok)
  else $error("a backlogged function drifted past its weighted share");

endmodule

bind bnv_arb_fn bnv_arb_fn_fv_sva #(
    .NUM_FUNC(NUM_FUNC)
) u_bnv_arb_fn_fv_sva (
    .clk(clk),
    .rst_n(rst_n),
    .pop_req(pop_req),
    .pop_take(pop_take),
    .pop_func(pop_func),
    .pop_budget(pop_budget),
    .pop_class(pop_class),
    .pop_express(pop_express),
    .res_valid(res_valid),
    .res_class(res_class),
    .res_func(res_func),
    .res_refund(res_refund),
    .fn_class_ready(fn_class_ready),
    .fn_run(fn_run),
    .fn_ok(fn_ok),
    .fn_block(fn_block),
    .fn_capped(capped_q),
    .fn_debt(fn_debt),
    .fw_fn_cfg(fw_fn_cfg),
    .quantum_scale(quantum_scale)
);
