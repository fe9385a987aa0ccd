// Reset synchronizer, asserts asynchronously and releases on clk
module bnv_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_async_n,
    output logic rst_sync_n
);

  // The chain shifts on clk and its last stage is every unit's asynchronous reset, which Verilator
  // reports as one net used both ways. That is the synchronizer itself, so the warning is waived.
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] sync_chain_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      sync_chain_q <= '0;
    end else begin
      sync_chain_q <= {sync_chain_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = sync_chain_q[STAGES-1];

endmodule
