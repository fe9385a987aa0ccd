// Controller lifecycle for every function: enable, shutdown, fatal status and function resets.
// Each function keeps its own small sequencer state in flops, and a few shared engines serve
// the steps that need a shared port (abort issue, the queue context store, the finish pulses
// and firmware events), each picking the next function round robin. Any number of functions
// can therefore be in a reset at once, and they only queue for the one-at-a-time qctx request.
module bnv_life
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC
) (
    input logic clk,
    input logic rst_n,
    input logic regs_life_cc_valid,
    input cc_event_t regs_life_cc,
    input logic [NUM_FUNC-1:0] fn_flr_req,
    output logic [NUM_FUNC-1:0] fn_flr_done,
    input logic [NUM_FUNC-1:0] fn_vf_en,
    input logic [NUM_FUNC-1:0] fn_bme,
    output csts_t [NUM_FUNC-1:0] life_fn_csts,
    output fn_state_e [NUM_FUNC-1:0] life_fn_state,
    output logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    output logic [NUM_FUNC-1:0] life_fn_flr,
    output logic life_regs_clear_valid,
    output logic [FUNC_W-1:0] life_regs_clear_func,
    output logic life_qctx_req_valid,
    input logic life_qctx_req_ready,
    output life_q_req_t life_qctx_req,
    output logic life_qctx_req_pend,
    input logic qctx_life_done_valid,
    input logic qctx_life_done_ok,
    output logic life_track_abort_valid,
    output logic [FUNC_W-1:0] life_track_abort_func,
    input logic track_life_abort_done_valid,
    input logic [FUNC_W-1:0] track_life_abort_done_func,
    output logic life_atc_flush_valid,
    output logic [FUNC_W-1:0] life_atc_flush_func,
    output logic life_cpl_clear_valid,
    output logic [FUNC_W-1:0] life_cpl_clear_func,
    output logic life_cpl_clear_msix,
    output logic life_fw_event_valid,
    input logic life_fw_event_ready,
    output fw_event_t life_fw_event,
    input logic fw_life_shn_ack_valid,
    input logic [FUNC_W-1:0] fw_life_shn_ack_func,
    input logic [NUM_FUNC-1:0] arb_fn_busy,
    input logic [NUM_FUNC-1:0] fetch_fn_busy,
    input logic [NUM_FUNC-1:0] track_fn_busy,
    input logic [NUM_FUNC-1:0] prp_fn_busy,
    input logic [NUM_FUNC-1:0] dma_fn_busy,
    input logic [NUM_FUNC-1:0] atc_fn_busy,
    input logic [NUM_FUNC-1:0] cpl_fn_busy,
    input logic fetch_life_fatal_valid,
    input logic [FUNC_W-1:0] fetch_life_fatal_func,
    input logic cpl_life_fatal_valid,
    input logic [FUNC_W-1:0] cpl_life_fatal_func,
    // Only CAP.MPSMAX is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t fw_glb_cfg
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned FIDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned STOP_W = $clog2(ARB_STOP_CYCLES + 1);

  // Cause bits, reported as the info of EV_RESET_DONE and EV_FATAL
  localparam int unsigned CAUSE_W = 9;
  localparam int unsigned CAUSE_CC_EN = 0;
  localparam int unsigned CAUSE_FLR = 1;
  localparam int unsigned CAUSE_VF_DISABLE = 2;
  localparam int unsigned CAUSE_ABRUPT = 3;
  localparam int unsigned CAUSE_ENABLE_CHECK = 4;
  localparam int unsigned CAUSE_BME = 5;
  localparam int unsigned CAUSE_FETCH = 6;
  localparam int unsigned CAUSE_CPL = 7;
  localparam int unsigned CAUSE_ADMIN_SETUP = 8;

  // Pending firmware events per function
  localparam int unsigned EVP_FATAL = 0;
  localparam int unsigned EVP_SHUTDOWN = 1;
  localparam int unsigned EVP_RESET_DONE = 2;

  // CC fields
  localparam int unsigned CC_EN = 0;
  localparam int unsigned CC_CSS_LSB = 4;
  localparam int unsigned CC_MPS_LSB = 7;
  localparam int unsigned CC_SHN_LSB = 14;
  localparam logic [1:0] SHN_NONE = 2'b00;
  localparam logic [1:0] SHN_NORMAL = 2'b01;
  localparam logic [1:0] SHN_ABRUPT = 2'b10;
  localparam logic [1:0] SHN_RESERVED = 2'b11;

  typedef enum logic [3:0] {
    STEP_IDLE = 4'd0,
    STEP_EN_QCTX = 4'd1,
    STEP_EN_WAIT = 4'd2,
    STEP_RST_ABORT = 4'd3,
    STEP_RST_DRAIN = 4'd4,
    STEP_RST_QCTX = 4'd5,
    STEP_RST_WAIT = 4'd6,
    STEP_RST_FINISH = 4'd7,
    STEP_SHN_DRAIN = 4'd8,
    STEP_SHN_ACK = 4'd9
  } step_e;

  typedef struct packed {
    fn_state_e state;
    csts_t csts;
    logic [GEN_W-1:0] gen;
    step_e step;
    logic [CAUSE_W-1:0] cause;
    logic [CAUSE_W-1:0] pend_cause;
    logic en_held;
    logic en_held_ok;
    logic en_bme_lost;
    logic abort_done;
    logic [2:0] ev_pend;
    logic [CAUSE_W-1:0] fatal_info;
    logic [CAUSE_W-1:0] done_info;
    logic [STOP_W-1:0] stop_age;
  } fn_ctx_t;

  // Admin queue parameters saved at the CC.EN write
  typedef struct packed {
    logic [11:0] asqs;
    logic [11:0] acqs;
    logic [ADDR_W-1:0] asq;
    logic [ADDR_W-1:0] acq;
  } admin_param_t;

  typedef enum logic [1:0] {
    QE_IDLE = 2'd0,
    QE_LOAD = 2'd1,
    QE_REQ  = 2'd2,
    QE_WAIT = 2'd3
  } qctx_engine_e;

  fn_ctx_t [NUM_FUNC-1:0] ctx_q;
  logic [NUM_FUNC-1:0] vf_en_q;
  logic [NUM_FUNC-1:0] bme_q;

  // CC event decode
  logic [FIDX_W-1:0] cc_func;
  logic cc_func_ok;
  logic cc_en_old;
  logic cc_en_new;
  logic [1:0] cc_shn_old;
  logic [1:0] cc_shn_new;
  logic cc_en_rise;
  logic cc_en_fall;
  logic cc_shn_abrupt;
  logic cc_shn_normal;
  logic cc_check_ok;
  admin_param_t cc_param;

  // Shared engines
  logic [NUM_FUNC-1:0] abort_want;
  logic [NUM_FUNC-1:0] qctx_want;
  logic [NUM_FUNC-1:0] finish_want;
  logic [NUM_FUNC-1:0] event_want;
  logic abort_pick_valid;
  logic [FIDX_W-1:0] abort_pick;
  logic qctx_pick_valid;
  logic [FIDX_W-1:0] qctx_pick;
  logic finish_pick_valid;
  logic [FIDX_W-1:0] finish_pick;
  logic event_pick_valid;
  logic [FIDX_W-1:0] event_pick;
  logic abort_take;
  logic qctx_take;
  logic finish_take;
  logic event_take;
  logic [2:0] event_kind;

  qctx_engine_e qe_state_q;
  logic [FIDX_W-1:0] qe_owner_q;
  logic qe_clear_q;
  life_q_req_t qe_req_q;
  logic [$bits(admin_param_t)-1:0] param_rd_data;
  admin_param_t param_rd;

  logic abort_valid_q;
  logic [FUNC_W-1:0] abort_func_q;
  logic clear_valid_q;
  logic [FUNC_W-1:0] clear_func_q;
  logic clear_msix_q;
  logic regs_clear_valid_q;
  logic [NUM_FUNC-1:0] flr_done_q;
  logic event_valid_q;
  fw_event_t event_q;

  // CC event decode
  assign cc_func = FIDX_W'(regs_life_cc.func);
  assign cc_func_ok = regs_life_cc_valid && (32'(regs_life_cc.func) < NUM_FUNC);
  assign cc_en_old = regs_life_cc.cc_old[CC_EN];
  assign cc_en_new = regs_life_cc.cc_new[CC_EN];
  assign cc_shn_old = regs_life_cc.cc_old[CC_SHN_LSB+:2];
  assign cc_shn_new = regs_life_cc.cc_new[CC_SHN_LSB+:2];
  assign cc_en_rise = !cc_en_old && cc_en_new;
  assign cc_en_fall = cc_en_old && !cc_en_new;
  assign cc_shn_abrupt = cc_en_old && cc_en_new && (cc_shn_new == SHN_ABRUPT) &&
      (cc_shn_old != SHN_ABRUPT);
  assign cc_shn_normal = cc_en_old && cc_en_new && (cc_shn_old == SHN_NONE) &&
      ((cc_shn_new == SHN_NORMAL) || (cc_shn_new == SHN_RESERVED));
  assign cc_check_ok = (regs_life_cc.aqa[11:0] != '0) && (regs_life_cc.aqa[27:16] != '0) &&
      (regs_life_cc.cc_new[CC_MPS_LSB+:4] <= fw_glb_cfg.cap_mpsmax) &&
      (regs_life_cc.cc_new[CC_CSS_LSB+:3] == 3'b000);
  assign cc_param.asqs = regs_life_cc.aqa[11:0];
  assign cc_param.acqs = regs_life_cc.aqa[27:16];
  assign cc_param.asq = regs_life_cc.asq;
  assign cc_param.acq = regs_life_cc.acq;

  bnv_ram_1r1w #(
      .DEPTH(NUM_FUNC),
      .WIDTH($bits(admin_param_t))
  ) u_param_ram (
      .clk(clk),
      .rd_en(qctx_take),
      .rd_addr(qctx_pick),
      .rd_data(param_rd_data),
      .wr_en(cc_func_ok && cc_en_rise),
      .wr_addr(cc_func),
      .wr_data(cc_param)
  );

  assign param_rd = admin_param_t'(param_rd_data);

  // Sideband edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vf_en_q <= '0;
      bme_q   <= '0;
    end else begin
      vf_en_q <= fn_vf_en;
      bme_q   <= fn_bme;
    end
  end

  // Per-function sequencers
  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_fn
    logic cc_hit;
    logic flr_hit;
    logic vf_fall;
    logic bme_fall;
    logic fetch_fatal_hit;
    logic cpl_fatal_hit;
    logic abort_done_hit;
    logic shn_ack_hit;
    logic any_busy;
    logic cmd_idle;
    logic grant_stopped;
    logic abort_grant;
    logic qctx_grant;
    logic qctx_done_hit;
    logic finish_grant;
    logic event_grant;
    logic [CAUSE_W-1:0] reset_req;
    logic [CAUSE_W-1:0] fatal_req;
    logic [CAUSE_W-1:0] start_reset;
    logic finish_full;
    logic flr_running;
    fn_ctx_t ctx_d;

    assign cc_hit = cc_func_ok && (cc_func == FIDX_W'(f));
    assign flr_hit = fn_flr_req[f];
    assign vf_fall = (f != 0) && vf_en_q[f] && !fn_vf_en[f];
    assign bme_fall = bme_q[f] && !fn_bme[f];
    assign fetch_fatal_hit = fetch_life_fatal_valid && (fetch_life_fatal_func == FUNC_W'(f));
    assign cpl_fatal_hit = cpl_life_fatal_valid && (cpl_life_fatal_func == FUNC_W'(f));
    assign abort_done_hit = track_life_abort_done_valid &&
        (track_life_abort_done_func == FUNC_W'(f));
    assign shn_ack_hit = fw_life_shn_ack_valid && (fw_life_shn_ack_func == FUNC_W'(f));
    assign any_busy = arb_fn_busy[f] || fetch_fn_busy[f] || track_fn_busy[f] || prp_fn_busy[f] ||
        dma_fn_busy[f] || atc_fn_busy[f] || cpl_fn_busy[f];
    assign cmd_idle = !arb_fn_busy[f] && !fetch_fn_busy[f] && !track_fn_busy[f];
    // A grant popped on our last running cycles reaches the arbiter's busy flag only after the
    // stop does, so both drains wait for the stop to age before they trust the flags.
    assign grant_stopped = (ctx_q[f].stop_age == STOP_W'(ARB_STOP_CYCLES));
    assign abort_grant = abort_take && (abort_pick == FIDX_W'(f));
    assign qctx_grant = qctx_take && (qctx_pick == FIDX_W'(f));
    assign qctx_done_hit = (qe_state_q == QE_WAIT) && qctx_life_done_valid &&
        (qe_owner_q == FIDX_W'(f));
    assign finish_grant = finish_take && (finish_pick == FIDX_W'(f));
    assign event_grant = event_take && (event_pick == FIDX_W'(f));
    assign finish_full = ctx_q[f].cause[CAUSE_FLR] || ctx_q[f].cause[CAUSE_VF_DISABLE] ||
        ctx_q[f].cause[CAUSE_CC_EN];
    assign flr_running = ctx_q[f].cause[CAUSE_FLR] || ctx_q[f].cause[CAUSE_VF_DISABLE];

    always_comb begin
      reset_req = '0;
      reset_req[CAUSE_FLR] = flr_hit;
      reset_req[CAUSE_VF_DISABLE] = vf_fall;
      fatal_req = '0;
      fatal_req[CAUSE_BME] = bme_fall;
      fatal_req[CAUSE_FETCH] = fetch_fatal_hit;
      fatal_req[CAUSE_CPL] = cpl_fatal_hit;
    end

    always_comb begin
      ctx_d = ctx_q[f];
      start_reset = '0;

      // Event taken by the shared event engine
      if (event_grant) begin
        ctx_d.ev_pend = ctx_q[f].ev_pend & ~event_kind;
      end
      if (abort_done_hit) begin
        ctx_d.abort_done = 1'b1;
      end

      // Bus master cleared while enabling, taken as fatal once the admin queues are up
      if (bme_fall && ((ctx_q[f].step == STEP_EN_QCTX) || (ctx_q[f].step == STEP_EN_WAIT))) begin
        ctx_d.en_bme_lost = 1'b1;
      end

      // Step progress
      case (ctx_q[f].step)
        STEP_EN_QCTX: begin
          if (qctx_grant) ctx_d.step = STEP_EN_WAIT;
        end
        STEP_EN_WAIT: begin
          if (qctx_done_hit) begin
            ctx_d.step = STEP_IDLE;
            if (ctx_q[f].pend_cause != '0) begin
              start_reset = ctx_q[f].pend_cause;
            end else if (qctx_life_done_ok && ctx_q[f].en_bme_lost) begin
              ctx_d.state = FN_FATAL;
              ctx_d.csts.rdy = 1'b1;
              ctx_d.csts.cfs = 1'b1;
              ctx_d.ev_pend[EVP_FATAL] = 1'b1;
              ctx_d.fatal_info = CAUSE_W'(1 << CAUSE_BME);
            end else if (qctx_life_done_ok) begin
              ctx_d.state = FN_RUN;
              ctx_d.csts.rdy = 1'b1;
            end else begin
              ctx_d.state = FN_FATAL;
              ctx_d.csts.cfs = 1'b1;
              ctx_d.ev_pend[EVP_FATAL] = 1'b1;
              ctx_d.fatal_info = CAUSE_W'(1 << CAUSE_ADMIN_SETUP);
            end
          end
        end
        STEP_RST_ABORT: begin
          if (abort_grant) begin
            ctx_d.step = STEP_RST_DRAIN;
            ctx_d.abort_done = 1'b0;
          end
        end
        STEP_RST_DRAIN: begin
          if (ctx_q[f].abort_done && grant_stopped && !any_busy) ctx_d.step = STEP_RST_QCTX;
        end
        STEP_RST_QCTX: begin
          if (qctx_grant) ctx_d.step = STEP_RST_WAIT;
        end
        STEP_RST_WAIT: begin
          if (qctx_done_hit) ctx_d.step = STEP_RST_FINISH;
        end
        STEP_RST_FINISH: begin
          if (finish_grant) begin
            ctx_d.step = STEP_IDLE;
            ctx_d.cause = '0;
            ctx_d.ev_pend[EVP_RESET_DONE] = 1'b1;
            ctx_d.done_info = ctx_q[f].cause;
            if (finish_full) begin
              ctx_d.state = FN_OFF;
              ctx_d.csts  = '0;
            end else begin
              // Abrupt shutdown alone leaves the controller shut down with CC.EN still set
              ctx_d.state = FN_DRAIN;
              ctx_d.csts.shst_busy = 1'b0;
              ctx_d.csts.shst_done = 1'b1;
            end
            if (ctx_q[f].en_held) begin
              ctx_d.en_held = 1'b0;
              ctx_d.state = FN_OFF;
              ctx_d.csts = '0;
              if (ctx_q[f].en_held_ok) begin
                ctx_d.step = STEP_EN_QCTX;
                ctx_d.en_bme_lost = 1'b0;
              end else begin
                ctx_d.state = FN_FATAL;
                ctx_d.csts.cfs = 1'b1;
                ctx_d.ev_pend[EVP_FATAL] = 1'b1;
                ctx_d.fatal_info = CAUSE_W'(1 << CAUSE_ENABLE_CHECK);
              end
            end
          end
        end
        STEP_SHN_DRAIN: begin
          if (grant_stopped && cmd_idle) begin
            ctx_d.step = STEP_SHN_ACK;
            ctx_d.ev_pend[EVP_SHUTDOWN] = 1'b1;
          end
        end
        STEP_SHN_ACK: begin
          if (shn_ack_hit && !ctx_q[f].ev_pend[EVP_SHUTDOWN]) begin
            ctx_d.step = STEP_IDLE;
            ctx_d.csts.shst_busy = 1'b0;
            ctx_d.csts.shst_done = 1'b1;
          end
        end
        default: ;
      endcase

      // Fatal errors while enabled
      if ((fatal_req != '0) && ((ctx_d.state == FN_RUN) || (ctx_d.state == FN_DRAIN)) &&
          (start_reset == '0)) begin
        ctx_d.state = FN_FATAL;
        ctx_d.csts.cfs = 1'b1;
        ctx_d.step = STEP_IDLE;
        ctx_d.ev_pend[EVP_FATAL] = 1'b1;
        ctx_d.fatal_info = fatal_req;
      end

      // CC.EN cleared
      if (cc_hit && cc_en_fall) begin
        if (ctx_d.state == FN_RESET) begin
          ctx_d.cause[CAUSE_CC_EN] = 1'b1;
          ctx_d.en_held = 1'b0;
        end else if (ctx_d.step == STEP_EN_WAIT) begin
          ctx_d.pend_cause[CAUSE_CC_EN] = 1'b1;
        end else if ((ctx_d.state != FN_OFF) || (ctx_d.step == STEP_EN_QCTX)) begin
          start_reset[CAUSE_CC_EN] = 1'b1;
        end
      end

      // Shutdown notification
      if (cc_hit && (ctx_d.step != STEP_EN_QCTX) && (ctx_d.step != STEP_EN_WAIT)) begin
        if (cc_shn_abrupt && (ctx_d.state != FN_OFF) && (ctx_d.state != FN_RESET)) begin
          start_reset[CAUSE_ABRUPT] = 1'b1;
          ctx_d.csts.shst_busy = 1'b1;
          ctx_d.csts.shst_done = 1'b0;
        end else if (cc_shn_normal && (ctx_d.state == FN_RUN) && (ctx_d.step == STEP_IDLE)) begin
          ctx_d.state = FN_DRAIN;
          ctx_d.step = STEP_SHN_DRAIN;
          ctx_d.csts.shst_busy = 1'b1;
          ctx_d.csts.shst_done = 1'b0;
        end else if (cc_shn_normal && (ctx_d.state == FN_FATAL)) begin
          // Commands of a fatal function cannot complete, so its shutdown is a reset
          start_reset[CAUSE_ABRUPT] = 1'b1;
          ctx_d.csts.shst_busy = 1'b1;
          ctx_d.csts.shst_done = 1'b0;
        end
      end

      // A shutdown written just before an FLR or VF disable can land here after that reset
      // began. It joins the reset as it would have, had it come first.
      if (cc_hit && (ctx_d.state == FN_RESET) && flr_running &&
          (ctx_d.csts.rdy || ctx_d.csts.cfs) &&
          (cc_shn_abrupt || (cc_shn_normal && ctx_d.csts.cfs))) begin
        ctx_d.cause[CAUSE_ABRUPT] = 1'b1;
      end

      // FLR and VF disable
      if (reset_req != '0) begin
        if (ctx_d.state == FN_RESET) begin
          ctx_d.cause   = ctx_d.cause | reset_req;
          ctx_d.en_held = 1'b0;
        end else if (ctx_d.step == STEP_EN_WAIT) begin
          ctx_d.pend_cause = ctx_d.pend_cause | reset_req;
        end else begin
          ctx_d.step  = STEP_IDLE;
          start_reset = start_reset | reset_req;
        end
      end

      // CC.EN set
      if (cc_hit && cc_en_rise && (reset_req == '0)) begin
        if (ctx_d.state == FN_RESET) begin
          // A write whose last beat RX took just ahead of an FLR lands here after the FLR
          // began. The FLR clears CC, so such an enable is dropped rather than held.
          if (!ctx_d.cause[CAUSE_FLR] && !ctx_d.cause[CAUSE_VF_DISABLE]) begin
            ctx_d.en_held = 1'b1;
            ctx_d.en_held_ok = cc_check_ok;
          end
        end else if ((ctx_d.state == FN_OFF) && (ctx_d.step == STEP_IDLE) &&
                     (start_reset == '0)) begin
          ctx_d.csts = '0;
          if (cc_check_ok) begin
            // The write reaches us a few cycles after RX took it, so a fall in between is seen
            // as bus mastering on at the write and off now
            ctx_d.step = STEP_EN_QCTX;
            ctx_d.en_bme_lost = regs_life_cc.bme && !fn_bme[f];
          end else begin
            ctx_d.state = FN_FATAL;
            ctx_d.csts.cfs = 1'b1;
            ctx_d.ev_pend[EVP_FATAL] = 1'b1;
            ctx_d.fatal_info = CAUSE_W'(1 << CAUSE_ENABLE_CHECK);
          end
        end
      end

      // Reset start
      if ((start_reset != '0) && (ctx_d.state != FN_RESET)) begin
        ctx_d.state = FN_RESET;
        ctx_d.gen = ctx_q[f].gen + 1'b1;
        ctx_d.cause = start_reset;
        ctx_d.pend_cause = '0;
        ctx_d.en_held = 1'b0;
        ctx_d.step = STEP_RST_ABORT;
      end

      // Age of the stop as the arbiter sees it
      if (ctx_q[f].state == FN_RUN) begin
        ctx_d.stop_age = '0;
      end else if (!grant_stopped) begin
        ctx_d.stop_age = ctx_q[f].stop_age + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_q[f] <= '0;
      end else begin
        ctx_q[f] <= ctx_d;
      end
    end

    assign abort_want[f] = (ctx_q[f].step == STEP_RST_ABORT);
    assign qctx_want[f] = (ctx_q[f].step == STEP_EN_QCTX) || (ctx_q[f].step == STEP_RST_QCTX);
    assign finish_want[f] = (ctx_q[f].step == STEP_RST_FINISH);
    assign event_want[f] = (ctx_q[f].ev_pend != '0);
    assign life_fn_state[f] = ctx_q[f].state;
    assign life_fn_csts[f] = ctx_q[f].csts;
    assign life_fn_gen[f] = ctx_q[f].gen;
    assign life_fn_flr[f] = (ctx_q[f].state == FN_RESET) &&
        (ctx_q[f].cause[CAUSE_FLR] || ctx_q[f].cause[CAUSE_VF_DISABLE]);
  end

  // Abort issue
  bnv_rr_pick #(
      .N(NUM_FUNC)
  ) u_abort_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(abort_want),
      .take(abort_take),
      .pick_valid(abort_pick_valid),
      .pick_index(abort_pick)
  );

  assign abort_take = abort_pick_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid_q <= 1'b0;
      abort_func_q  <= '0;
    end else begin
      abort_valid_q <= abort_take;
      if (abort_take) begin
        abort_func_q <= FUNC_W'(abort_pick);
      end
    end
  end

  assign life_track_abort_valid = abort_valid_q;
  assign life_track_abort_func = abort_func_q;
  assign life_atc_flush_valid = abort_valid_q;
  assign life_atc_flush_func = abort_func_q;

  // Queue context requests, one at a time
  bnv_rr_pick #(
      .N(NUM_FUNC)
  ) u_qctx_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(qctx_want),
      .take(qctx_take),
      .pick_valid(qctx_pick_valid),
      .pick_index(qctx_pick)
  );

  assign qctx_take = (qe_state_q == QE_IDLE) && qctx_pick_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qe_state_q <= QE_IDLE;
      qe_owner_q <= '0;
      qe_clear_q <= 1'b0;
      qe_req_q   <= '0;
    end else begin
      case (qe_state_q)
        QE_IDLE: begin
          if (qctx_take) begin
            qe_state_q <= QE_LOAD;
            qe_owner_q <= qctx_pick;
            qe_clear_q <= (ctx_q[qctx_pick].step == STEP_RST_QCTX);
          end
        end
        QE_LOAD: begin
          qe_state_q <= QE_REQ;
          qe_req_q.clear <= qe_clear_q;
          qe_req_q.func <= FUNC_W'(qe_owner_q);
          qe_req_q.asqs <= param_rd.asqs;
          qe_req_q.acqs <= param_rd.acqs;
          qe_req_q.asq <= param_rd.asq;
          qe_req_q.acq <= param_rd.acq;
        end
        QE_REQ: begin
          if (life_qctx_req_ready) qe_state_q <= QE_WAIT;
        end
        default: begin
          if (qctx_life_done_valid) qe_state_q <= QE_IDLE;
        end
      endcase
    end
  end

  assign life_qctx_req_valid = (qe_state_q == QE_REQ);
  assign life_qctx_req = qe_req_q;

  // More requests are coming. The queue context store holds off hardware admin commands while
  // this is set, because a Delete I/O SQ keeps it busy for a whole abort, and a function reset
  // that queued behind one per turn took several tracker sweep laps longer.
  assign life_qctx_req_pend = (qctx_want != '0) || (qe_state_q == QE_LOAD);

  // Reset finish
  bnv_rr_pick #(
      .N(NUM_FUNC)
  ) u_finish_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(finish_want),
      .take(finish_take),
      .pick_valid(finish_pick_valid),
      .pick_index(finish_pick)
  );

  assign finish_take = finish_pick_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_valid_q <= 1'b0;
      clear_func_q <= '0;
      clear_msix_q <= 1'b0;
      regs_clear_valid_q <= 1'b0;
      flr_done_q <= '0;
    end else begin
      clear_valid_q <= finish_take;
      regs_clear_valid_q <= finish_take && (ctx_q[finish_pick].cause[CAUSE_FLR] ||
          ctx_q[finish_pick].cause[CAUSE_VF_DISABLE]);
      for (int f = 0; f < NUM_FUNC; f++) begin
        flr_done_q[f] <= finish_take && (finish_pick == FIDX_W'(f)) &&
            (ctx_q[f].cause[CAUSE_FLR] || ctx_q[f].cause[CAUSE_VF_DISABLE]);
      end
      if (finish_take) begin
        clear_func_q <= FUNC_W'(finish_pick);
        clear_msix_q <= ctx_q[finish_pick].cause[CAUSE_FLR] ||
            ctx_q[finish_pick].cause[CAUSE_VF_DISABLE];
      end
    end
  end

  assign life_cpl_clear_valid = clear_valid_q;
  assign life_cpl_clear_func = clear_func_q;
  assign life_cpl_clear_msix = clear_msix_q;
  assign life_regs_clear_valid = regs_clear_valid_q;
  assign life_regs_clear_func = clear_func_q;
  assign fn_flr_done = flr_done_q;

  // Firmware events
  bnv_rr_pick #(
      .N(NUM_FUNC)
  ) u_event_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(event_want),
      .take(event_take),
      .pick_valid(event_pick_valid),
      .pick_index(event_pick)
  );

  assign event_take = event_pick_valid && (!event_valid_q || life_fw_event_ready);

  always_comb begin
    logic [2:0] pend;
    pend = ctx_q[event_pick].ev_pend;
    event_kind = '0;
    if (pend[EVP_FATAL]) event_kind[EVP_FATAL] = 1'b1;
    else if (pend[EVP_SHUTDOWN]) event_kind[EVP_SHUTDOWN] = 1'b1;
    else if (pend[EVP_RESET_DONE]) event_kind[EVP_RESET_DONE] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
      event_q <= '0;
    end else begin
      if (event_take) begin
        event_valid_q <= 1'b1;
        event_q.func  <= FUNC_W'(event_pick);
        if (event_kind[EVP_FATAL]) begin
          event_q.code <= EV_FATAL;
          event_q.info <= 32'(ctx_q[event_pick].fatal_info);
        end else if (event_kind[EVP_SHUTDOWN]) begin
          event_q.code <= EV_SHUTDOWN;
          event_q.info <= '0;
        end else begin
          event_q.code <= EV_RESET_DONE;
          event_q.info <= 32'(ctx_q[event_pick].done_info);
        end
      end else if (life_fw_event_ready) begin
        event_valid_q <= 1'b0;
      end
    end
  end

  assign life_fw_event_valid = event_valid_q;
  assign life_fw_event = event_q;

endmodule
