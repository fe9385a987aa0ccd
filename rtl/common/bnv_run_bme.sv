// Run flag, high from the first cycle after reset, and the bus master enables sampled with it
module bnv_run_bme #(
    parameter int unsigned NUM_FUNC = 64
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [NUM_FUNC-1:0] fn_bme,
    output logic                run_q,
    output logic [NUM_FUNC-1:0] bme_q
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      bme_q <= '0;
    end else begin
      run_q <= 1'b1;
      bme_q <= fn_bme;
    end
  end

endmodule
