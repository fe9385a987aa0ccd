// Two-port RAM of narrow entries placed LANES to a word, one read and one write port
// A write changes only its own entry through the word's write mask, so both ports stay as free as
// in bnv_ram_1r1w. Reads return data one cycle after the address, and a read of the entry being
// written in the same cycle returns the old entry.
module bnv_ram_1r1w_lane #(
    parameter  int unsigned DEPTH  = 4096,
    parameter  int unsigned WIDTH  = 12,
    parameter  int unsigned LANES  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  // A table too small to fill two words keeps one entry per word
  if (DEPTH < 2 * LANES) begin : g_plain
    bnv_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_entries (
        .clk(clk),
        .rd_en(rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en(wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
  end else begin : g_lanes
    localparam int unsigned LANE_W = $clog2(LANES);
    localparam int unsigned WORDS = DEPTH / LANES;
    localparam int unsigned WORD_W = LANES * WIDTH;

    logic [LANE_W-1:0] rd_lane;
    logic [LANE_W-1:0] rd_lane_s1;
    logic [LANE_W-1:0] wr_lane;
    logic [WORD_W-1:0] word_rd_data;
    logic [WORD_W-1:0] word_wr_mask;

    assign rd_lane = rd_addr[LANE_W-1:0];
    assign wr_lane = wr_addr[LANE_W-1:0];

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        word_wr_mask[lane*WIDTH+:WIDTH] = {WIDTH{wr_lane == LANE_W'(lane)}};
      end
    end

    bnv_ram_1r1w_mask #(
        .DEPTH(WORDS),
        .WIDTH(WORD_W)
    ) u_words (
        .clk(clk),
        .rd_en(rd_en),
        .rd_addr(rd_addr[ADDR_W-1:LANE_W]),
        .rd_data(word_rd_data),
        .wr_en(wr_en),
        .wr_addr(wr_addr[ADDR_W-1:LANE_W]),
        .wr_mask(word_wr_mask),
        .wr_data({LANES{wr_data}})
    );

    // Lane select, aligned with the registered word
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_lane_s1 <= rd_lane;
      end
    end

    assign rd_data = word_rd_data[rd_lane_s1*WIDTH+:WIDTH];
  end

endmodule
