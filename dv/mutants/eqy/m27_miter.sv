// M27 miter: the sweep and its mutated copy from one state, reset in the first cycle. Functions
// are at full count so that no function index in the entry copy is out of range, and the 32 tags
// fill two words of the lane RAM, the fewest it takes.
module m27_miter
  import bnv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sweep_wr_en,
    input logic [TAG_W-1:0] sweep_wr_tag,
    input logic [FUNC_W-1:0] sweep_wr_func,
    input logic [QID_W-1:0] sweep_wr_sqid,
    input logic [16:0] sweep_wr_stamp,
    input logic sweep_run,
    input logic [63:0] abort_fn_active,
    input logic abort_sq_active,
    input logic [QID_W-1:0] abort_sq_sqid,
    input logic [63:0][15:0] fn_cmd_timeout,
    input logic [16:0] unit_now,
    input logic sweep_ready,
    input logic sweep_mark_arm
);

  localparam int unsigned NUM_FUNC = 64;
  localparam int unsigned NUM_TAG = 4;

  logic gold_valid;
  logic [TAG_W-1:0] gold_tag;
  logic gold_lap_end;
  logic gold_mark;
  logic gate_valid;
  logic [TAG_W-1:0] gate_tag;
  logic gate_lap_end;
  logic gate_mark;

  bnv_track_sweep #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAG (NUM_TAG)
  ) gold (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_wr_en(sweep_wr_en),
      .sweep_wr_tag(sweep_wr_tag),
      .sweep_wr_func(sweep_wr_func),
      .sweep_wr_sqid(sweep_wr_sqid),
      .sweep_wr_stamp(sweep_wr_stamp),
      .sweep_run(sweep_run),
      .abort_fn_active(abort_fn_active),
      .abort_sq_active(abort_sq_active),
      .abort_sq_sqid(abort_sq_sqid),
      .fn_cmd_timeout(fn_cmd_timeout),
      .unit_now(unit_now),
      .sweep_valid(gold_valid),
      .sweep_ready(sweep_ready),
      .sweep_tag(gold_tag),
      .sweep_lap_end(gold_lap_end),
      .sweep_mark_arm(sweep_mark_arm),
      .sweep_mark(gold_mark)
  );

  bnv_track_sweep_gate #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAG (NUM_TAG)
  ) gate (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_wr_en(sweep_wr_en),
      .sweep_wr_tag(sweep_wr_tag),
      .sweep_wr_func(sweep_wr_func),
      .sweep_wr_sqid(sweep_wr_sqid),
      .sweep_wr_stamp(sweep_wr_stamp),
      .sweep_run(sweep_run),
      .abort_fn_active(abort_fn_active),
      .abort_sq_active(abort_sq_active),
      .abort_sq_sqid(abort_sq_sqid),
      .fn_cmd_timeout(fn_cmd_timeout),
      .unit_now(unit_now),
      .sweep_valid(gate_valid),
      .sweep_ready(sweep_ready),
      .sweep_tag(gate_tag),
      .sweep_lap_end(gate_lap_end),
      .sweep_mark_arm(sweep_mark_arm),
      .sweep_mark(gate_mark)
  );

  // Both copies start from one state. The reset clears the flops it reaches in the first cycle,
  // so only the rest must match. From then on the copies differ at most in the forward flag, and
  // only while stage 1 is empty.
  logic started = 1'b0;
  logic same_data;
  logic same_ctrl;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    same_data = (gold.s1_fwd_data_q == gate.s1_fwd_data_q) &&
        (gold.u_ram.g_plain.u_entries.rd_data == gate.u_ram.g_plain.u_entries.rd_data);
    for (int i = 0; i < NUM_TAG; i++) begin
      same_data = same_data && (gold.u_ram.g_plain.u_entries.g_flops.mem_array[i] ==
                                gate.u_ram.g_plain.u_entries.g_flops.mem_array[i]);
    end
    same_ctrl = (gold.ptr_q == gate.ptr_q) && (gold.s1_valid_q == gate.s1_valid_q) &&
        (gold.s1_tag_q == gate.s1_tag_q) && (gold.s2_valid_q == gate.s2_valid_q) &&
        (gold.s2_tag_q == gate.s2_tag_q) && (gold.s2_lap_end_q == gate.s2_lap_end_q) &&
        (gold.s2_mark_q == gate.s2_mark_q) && (gold.mark_armed_q == gate.mark_armed_q) &&
        (gold.mark_moved_q == gate.mark_moved_q) && (gold.mark_tag_q == gate.mark_tag_q);
    if (!started) begin
      assume (!rst_n);
      assume (same_data);
    end else begin
      assert (same_data && same_ctrl);
      if (gold.s1_valid_q) assert (gold.s1_fwd_q == gate.s1_fwd_q);
    end
    assert ((gold_valid == gate_valid) && (gold_tag == gate_tag) && (gold_lap_end == gate_lap_end) &&
            (gold_mark == gate_mark));
  end

endmodule
