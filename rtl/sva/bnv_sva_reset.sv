// Reset as a checker may trust it: rst_n has fallen, or a clock edge has passed while it is low
module bnv_sva_reset (
    input  logic clk,
    input  logic rst_n,
    output logic reset_seen
);

  // A synchronized reset that starts low from random state has no falling edge, so the flops
  // behind it keep their random values until the first clock edge. Checks of behaviour in reset
  // and immediate checks of state wait for either event.
  logic rst_fell = 1'b0;
  logic rst_clocked = 1'b0;

  always @(negedge rst_n) rst_fell <= 1'b1;

  always @(posedge clk) begin
    if (!rst_n) rst_clocked <= 1'b1;
  end

  assign reset_seen = rst_fell || rst_clocked;

endmodule
