// Read tag table RAM of the host-to-controller mover, one read and one write port
// Read data comes one cycle after the address, as from bnv_ram_1r1w, but a read of the word
// written in the same cycle returns the new word, so the owner needs no forwarding of its own.
module bnv_dma_tag_ram #(
    parameter  int unsigned DEPTH  = 160,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  logic [WIDTH-1:0] ram_rd_data;
  logic fwd_hit;
  logic fwd_q;
  logic [WIDTH-1:0] fwd_data_q;

  bnv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(ram_rd_data),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // Write-first bypass
  assign fwd_hit = rd_en && wr_en && (rd_addr == wr_addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_q <= 1'b0;
    end else if (rd_en) begin
      fwd_q <= fwd_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (fwd_hit) begin
      fwd_data_q <= wr_data;
    end
  end

  assign rd_data = fwd_q ? fwd_data_q : ram_rd_data;

endmodule
