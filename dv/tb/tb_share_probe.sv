// Share trace of the arbiter and the DMA transfer queue, printed per weight class (+share_trace=N)
module tb_share_probe
  import bnv_pkg::*;
  import bnv_arb_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64
) (
    input logic clk
);

  int period = 0;
  longint unsigned ticks = 0;
  longint unsigned window_full = 0;
  longint unsigned rounds = 0;

  // Per-function sums over one period
  longint unsigned granted[NUM_FUNC];
  longint unsigned refunded[NUM_FUNC];
  longint unsigned express[NUM_FUNC];
  longint unsigned capped[NUM_FUNC];
  longint unsigned capped_owed[NUM_FUNC];
  longint unsigned occupancy[NUM_FUNC];
  longint signed deficit[NUM_FUNC];
  longint unsigned dma_pops[NUM_FUNC];
  longint unsigned dma_queued[NUM_FUNC];
  longint unsigned dma_contexts[NUM_FUNC];
  longint unsigned dma_at_limit[NUM_FUNC];

  logic signed [15:0] fn_deficit[NUM_FUNC];
  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_tap
    assign fn_deficit[f] = tb_top.dut.u_arb.u_fn.g_fn[f].deficit_q;
  end

  function automatic void clear();
    window_full = 0;
    rounds = 0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      granted[f] = 0;
      refunded[f] = 0;
      express[f] = 0;
      capped[f] = 0;
      capped_owed[f] = 0;
      occupancy[f] = 0;
      deficit[f] = 0;
      dma_pops[f] = 0;
      dma_queued[f] = 0;
      dma_contexts[f] = 0;
      dma_at_limit[f] = 0;
    end
  endfunction

  // One line per weight class, each figure the mean over the class's functions
  function automatic void report();
    $display("[%0d] share trace: %0d cycles, window full %0.1f%%, %0d rounds", tb_pkg::cyc, period,
             100.0 * real'(window_full) / real'(period), rounds);
    $display(
        "  weight  granted  express  capped%%  owed%%  occupancy  deficit  dma_pops  dma_queued  contexts  at_limit%%");
    for (int w = 1; w <= 8; w++) begin
      real n = 0.0;
      real g = 0.0;
      real x = 0.0;
      real c = 0.0;
      real o = 0.0;
      real occ = 0.0;
      real d = 0.0;
      real p = 0.0;
      real q = 0.0;
      real k = 0.0;
      real l = 0.0;
      for (int f = 0; f < NUM_FUNC; f++) begin
        if ((f % 8) + 1 != w) continue;
        n += 1.0;
        g += real'(granted[f]) - real'(refunded[f]);
        x += real'(express[f]);
        c += real'(capped[f]);
        o += real'(capped_owed[f]);
        occ += real'(occupancy[f]);
        d += real'(deficit[f]);
        p += real'(dma_pops[f]);
        q += real'(dma_queued[f]);
        k += real'(dma_contexts[f]);
        l += real'(dma_at_limit[f]);
      end
      $display("  %6d  %7.1f  %7.1f  %7.1f  %5.1f  %9.2f  %7.2f  %8.1f  %10.2f  %8.2f  %9.1f", w,
               g / n, x / n, 100.0 * c / (n * period), 100.0 * o / (n * period),
               occ / (n * period), d / (n * period), p / n, q / (n * period), k / (n * period),
               100.0 * l / (n * period));
    end
  endfunction

  initial begin
    void'($value$plusargs("share_trace=%d", period));
    clear();
  end

  always @(posedge clk) begin
    if (period > 0) begin
      if (tb_top.dut.u_arb.u_fn.pop_io) begin
        granted[tb_top.dut.u_arb.u_fn.pick_func_q] += tb_top.dut.u_arb.u_fn.pick_budget_q;
        if (tb_top.dut.u_arb.u_fn.pop_express) express[tb_top.dut.u_arb.u_fn.pick_func_q]++;
      end
      if (tb_top.dut.u_arb.u_fn.res_valid && (tb_top.dut.u_arb.u_fn.res_class != CLASS_ADMIN))
        refunded[tb_top.dut.u_arb.u_fn.res_func] += tb_top.dut.u_arb.u_fn.res_refund;
      if (tb_top.dut.u_arb.u_fn.refill) rounds++;
      if (!tb_top.dut.u_arb.u_fn.window_open) window_full++;
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (tb_top.dut.u_arb.u_fn.capped_q[f]) begin
          capped[f]++;
          if (fn_deficit[f] > 0) capped_owed[f]++;
        end
        occupancy[f] += tb_top.dut.u_arb.u_fn.win_used[f];
        deficit[f] += fn_deficit[f];
        dma_queued[f] += tb_top.dut.u_dma.u_queue.count_q[f];
        dma_contexts[f] += tb_top.dut.u_dma.fn_ctx_q[f];
        if (!tb_top.dut.u_dma.fn_can_start[f] && (tb_top.dut.u_dma.u_queue.count_q[f] != 0))
          dma_at_limit[f]++;
      end
      if (tb_top.dut.u_dma.u_queue.pick_found && !tb_top.dut.u_dma.u_queue.flush_go)
        dma_pops[tb_top.dut.u_dma.u_queue.pick_func]++;
      ticks++;
      if (ticks % longint'(period) == 0) begin
        report();
        clear();
      end
    end
  end

endmodule
