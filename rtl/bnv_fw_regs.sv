// Firmware register file on APB, with the firmware event queue.
// Reads are decoded in the APB setup phase into a data flop, so the access phase completes
// without wait states. The event queue is a 128-entry ring in which every function owns one
// entry and the rest is shared; invalid doorbells are recorded per function and raise one
// event until firmware clears the sticky flag.
module bnv_fw_regs
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL,
    parameter int unsigned NUM_TAG  = bnv_pkg::FULL_NUM_TAG
) (
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    output logic fw_irq,
    input logic regs_fw_baddb_valid,
    input baddb_t regs_fw_baddb,
    input logic arb_fw_baddb_valid,
    input baddb_t arb_fw_baddb,
    input logic track_fw_event_valid,
    output logic track_fw_event_ready,
    input fw_event_t track_fw_event,
    input logic life_fw_event_valid,
    output logic life_fw_event_ready,
    input fw_event_t life_fw_event,
    input logic rx_fw_drop_valid,
    output logic fw_life_shn_ack_valid,
    output logic [FUNC_W-1:0] fw_life_shn_ack_func,
    input fn_state_e [NUM_FUNC-1:0] life_fn_state,
    output fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg,
    output glb_cfg_t fw_glb_cfg,
    output logic [ADMIT_W-1:0] fw_arb_admit_window
);

  localparam int unsigned FIDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned EVQ_DEPTH = 128;
  localparam int unsigned EVQ_PTR_W = $clog2(EVQ_DEPTH);
  localparam int unsigned EVQ_CNT_W = $clog2(EVQ_DEPTH + 1);
  localparam int unsigned EVQ_SHARED = EVQ_DEPTH - NUM_FUNC;
  localparam int unsigned EVENT_W = $bits(fw_event_t);
  localparam int unsigned POOL_PER_FUNC = NUM_POOL / NUM_FUNC;
  localparam int unsigned SHARED_PER_FUNC = (NUM_TAG - TAG_RSV_PER_FUNC * NUM_FUNC) / NUM_FUNC;

  // Global register offsets
  localparam logic [11:0] FW_ID = 12'h000;
  localparam logic [11:0] FW_QSCALE = 12'h004;
  localparam logic [11:0] FW_CAP_MQES = 12'h008;
  localparam logic [11:0] FW_CAP_MISC = 12'h00c;
  localparam logic [11:0] FW_READ_TIMEOUT = 12'h010;
  localparam logic [11:0] FW_QUARANTINE_TIMEOUT = 12'h014;
  localparam logic [11:0] FW_TIMEOUT_UNIT = 12'h018;
  localparam logic [11:0] FW_EVQ_STATUS = 12'h020;
  localparam logic [11:0] FW_EVQ_POP = 12'h024;
  localparam logic [11:0] FW_EVQ_INFO = 12'h028;
  localparam logic [11:0] FW_IRQ_EN = 12'h02c;
  localparam logic [11:0] FW_RX_DROP_COUNT = 12'h030;
  localparam logic [11:0] FW_SHN_ACK = 12'h034;
  localparam logic [11:0] FW_ADMIT_WINDOW = 12'h038;
  localparam logic [31:0] FW_ID_VALUE = 32'h424e_5600;

  // Per-function register index (offset / 4)
  localparam logic [3:0] FN_POOL = 4'h0;
  localparam logic [3:0] FN_ARB = 4'h1;
  localparam logic [3:0] FN_WRR = 4'h2;
  localparam logic [3:0] FN_SHARED_CAP = 4'h3;
  localparam logic [3:0] FN_IOPS = 4'h4;
  localparam logic [3:0] FN_BW = 4'h5;
  localparam logic [3:0] FN_CACHE = 4'h6;
  localparam logic [3:0] FN_XCTX_LIMIT = 4'h7;
  localparam logic [3:0] FN_CMD_TIMEOUT = 4'h8;
  localparam logic [3:0] FN_COAL = 4'h9;
  localparam logic [3:0] FN_BADDB_VALUE = 4'ha;
  localparam logic [3:0] FN_BADDB_STATUS = 4'hb;
  localparam logic [3:0] FN_COAL_DISABLE = 4'hc;

  typedef enum logic [1:0] {
    SRC_LIFE  = 2'd0,
    SRC_TRACK = 2'd1,
    SRC_BADDB = 2'd2
  } evq_src_e;

  // Invalid doorbell record
  typedef struct packed {
    logic sticky;
    logic is_cq;
    baddb_reason_e reason;
    logic [HQID_W-1:0] host_qid;
    logic [QPTR_W-1:0] value;
  } baddb_rec_t;

  // APB decode
  logic apb_setup;
  logic apb_access;
  logic apb_write_fire;
  logic apb_read_fire;
  logic apb_ready_q;
  logic addr_is_glb;
  logic addr_is_fn;
  logic [11:0] glb_offset;
  logic [FIDX_W-1:0] addr_func;
  logic [3:0] addr_fn_reg;
  logic addr_mapped;
  logic [31:0] read_word;
  logic [31:0] read_data_q;
  logic read_pop_q;
  logic read_evq_valid_q;
  logic decode_err_q;

  // Configuration
  fn_cfg_t [NUM_FUNC-1:0] fn_cfg_q;
  glb_cfg_t glb_cfg_q;
  logic [ADMIT_W-1:0] admit_window_q;
  logic irq_en_q;
  logic [31:0] rx_drop_count_q;
  logic shn_ack_valid_q;
  logic [FUNC_W-1:0] shn_ack_func_q;

  // Event queue
  logic [EVQ_PTR_W-1:0] evq_head_q;
  logic [EVQ_PTR_W-1:0] evq_tail_q;
  logic [EVQ_CNT_W-1:0] evq_count_q;
  logic [EVQ_CNT_W-1:0] evq_shared_used_q;
  logic [NUM_FUNC-1:0][EVQ_CNT_W-1:0] evq_fn_count_q;
  logic [NUM_FUNC-1:0] evq_overflow_q;
  logic [31:0] evq_info_q;
  logic evq_rd_en;
  logic [EVENT_W-1:0] evq_rd_data;
  fw_event_t evq_head_event;
  logic evq_pop;
  logic [FIDX_W-1:0] evq_pop_func;
  logic evq_push_try;
  logic evq_push_ok;
  fw_event_t evq_push_event;
  logic [FIDX_W-1:0] evq_push_func;
  logic evq_share_free;
  logic evq_push_shared;
  logic evq_pop_shared;
  evq_src_e evq_src;
  evq_src_e evq_last_src_q;
  logic src_life_req;
  logic src_track_req;
  logic src_baddb_req;

  // Invalid doorbells
  baddb_rec_t [NUM_FUNC-1:0] baddb_rec_q;
  logic [NUM_FUNC-1:0] baddb_pend_q;
  logic baddb_pick_valid;
  logic [FIDX_W-1:0] baddb_pick_func;
  logic baddb_take;

  // APB phases
  assign apb_setup = apb_psel && !apb_penable;
  assign apb_access = apb_psel && apb_penable && apb_pready;
  assign apb_write_fire = apb_access && apb_pwrite;
  assign apb_read_fire = apb_access && !apb_pwrite;

  assign addr_is_glb = (apb_paddr[15:12] == 4'h0);
  assign addr_is_fn = (apb_paddr[15:12] == 4'h1) && (32'(apb_paddr[11:6]) < NUM_FUNC);
  assign glb_offset = apb_paddr[11:0];
  assign addr_func = FIDX_W'(apb_paddr[11:6]);
  assign addr_fn_reg = apb_paddr[5:2];

  always_comb begin
    addr_mapped = 1'b0;
    if (apb_paddr[1:0] == 2'b00) begin
      if (addr_is_glb) begin
        case (glb_offset)
          FW_ID, FW_QSCALE, FW_CAP_MQES, FW_CAP_MISC, FW_READ_TIMEOUT, FW_QUARANTINE_TIMEOUT,
          FW_TIMEOUT_UNIT, FW_EVQ_STATUS, FW_EVQ_POP, FW_EVQ_INFO, FW_IRQ_EN, FW_RX_DROP_COUNT,
          FW_SHN_ACK, FW_ADMIT_WINDOW:
          addr_mapped = 1'b1;
          default: addr_mapped = 1'b0;
        endcase
      end else if (addr_is_fn) begin
        addr_mapped = (addr_fn_reg <= FN_COAL_DISABLE);
      end
    end
  end

  // Read word
  always_comb begin
    fn_cfg_t cfg;
    baddb_rec_t rec;
    cfg = fn_cfg_q[addr_func];
    rec = baddb_rec_q[addr_func];
    read_word = '0;
    if (addr_mapped && addr_is_glb) begin
      case (glb_offset)
        FW_ID: read_word = FW_ID_VALUE;
        FW_QSCALE: read_word[7:0] = glb_cfg_q.quantum_scale;
        FW_CAP_MQES: read_word[15:0] = glb_cfg_q.cap_mqes;
        FW_CAP_MISC: read_word[11:0] = {glb_cfg_q.cap_mpsmax, glb_cfg_q.cap_to};
        FW_READ_TIMEOUT: read_word[23:0] = glb_cfg_q.read_timeout;
        FW_QUARANTINE_TIMEOUT: read_word[23:0] = glb_cfg_q.quarantine_timeout;
        FW_TIMEOUT_UNIT: read_word[9:0] = glb_cfg_q.timeout_unit;
        FW_EVQ_STATUS: read_word[15:0] = 16'(evq_count_q);
        FW_EVQ_INFO: read_word = evq_info_q;
        FW_IRQ_EN: read_word[0] = irq_en_q;
        FW_RX_DROP_COUNT: read_word = rx_drop_count_q;
        FW_ADMIT_WINDOW: read_word[ADMIT_W-1:0] = admit_window_q;
        default: read_word = '0;
      endcase
    end else if (addr_mapped && addr_is_fn) begin
      case (addr_fn_reg)
        FN_POOL: begin
          read_word[26:16] = cfg.pool_count;
          read_word[9:0]   = cfg.pool_base;
        end
        FN_ARB: begin
          read_word[18:16] = cfg.arb_burst;
          read_word[3:0]   = cfg.weight;
        end
        FN_WRR: read_word[23:0] = {cfg.wrr_low, cfg.wrr_medium, cfg.wrr_high};
        FN_SHARED_CAP: read_word[11:0] = cfg.shared_cap;
        FN_IOPS: read_word = {cfg.iops_burst, cfg.iops_rate};
        FN_BW: read_word = {cfg.bw_burst, cfg.bw_rate};
        FN_CACHE: begin
          read_word[10:8] = cfg.cache_set_log2;
          read_word[6:0]  = cfg.cache_set_base;
        end
        FN_XCTX_LIMIT: read_word[XCTX_W:0] = cfg.xctx_limit;
        FN_CMD_TIMEOUT: read_word[15:0] = cfg.cmd_timeout;
        FN_COAL: begin
          read_word[31:16] = cfg.coal_time;
          read_word[7:0]   = cfg.coal_count;
        end
        FN_BADDB_VALUE: read_word = {rec.host_qid, rec.value};
        FN_COAL_DISABLE: read_word = cfg.coal_disable;
        FN_BADDB_STATUS: begin
          read_word[8]   = evq_overflow_q[addr_func];
          read_word[3:2] = rec.reason;
          read_word[1]   = rec.is_cq;
          read_word[0]   = rec.sticky;
        end
        default: read_word = '0;
      endcase
    end
  end

  // Setup-phase capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
      read_data_q <= '0;
      read_pop_q <= 1'b0;
      read_evq_valid_q <= 1'b0;
      decode_err_q <= 1'b0;
    end else begin
      apb_ready_q <= 1'b1;
      if (apb_setup) begin
        read_data_q <= apb_pwrite ? '0 : read_word;
        read_pop_q <= !apb_pwrite && addr_mapped && addr_is_glb && (glb_offset == FW_EVQ_POP);
        read_evq_valid_q <= (evq_count_q != '0);
        decode_err_q <= !addr_mapped;
      end
    end
  end

  assign apb_pready  = apb_ready_q;
  assign apb_pslverr = apb_access && decode_err_q;

  always_comb begin
    apb_prdata = '0;
    if (apb_read_fire && !decode_err_q) begin
      if (read_pop_q) begin
        apb_prdata[31] = read_evq_valid_q;
        if (read_evq_valid_q) begin
          apb_prdata[21:16] = evq_head_event.func;
          apb_prdata[3:0]   = evq_head_event.code;
        end
      end else begin
        apb_prdata = read_data_q;
      end
    end
  end

  // Configuration writes
  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_fn_cfg
    logic fn_write;
    assign fn_write = apb_write_fire && !decode_err_q && addr_is_fn && (addr_func == FIDX_W'(f));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fn_cfg_q[f] <= '0;
        fn_cfg_q[f].pool_base <= 10'(f * POOL_PER_FUNC);
        fn_cfg_q[f].pool_count <= 11'(POOL_PER_FUNC);
        fn_cfg_q[f].arb_burst <= 3'd7;
        fn_cfg_q[f].weight <= 4'd1;
        fn_cfg_q[f].shared_cap <= 12'(SHARED_PER_FUNC);
        fn_cfg_q[f].cache_set_log2 <= 3'd1;
        fn_cfg_q[f].cache_set_base <= 7'(2 * f);
        fn_cfg_q[f].xctx_limit <= (XCTX_W + 1)'(4);
      end else if (fn_write) begin
        case (addr_fn_reg)
          FN_POOL: begin
            // Pool ranges move only while no queue of the function can exist
            if (life_fn_state[f] == FN_OFF) begin
              fn_cfg_q[f].pool_count <= apb_pwdata[26:16];
              fn_cfg_q[f].pool_base  <= apb_pwdata[9:0];
            end
          end
          FN_ARB: begin
            fn_cfg_q[f].arb_burst <= apb_pwdata[18:16];
            fn_cfg_q[f].weight <= apb_pwdata[3:0];
          end
          FN_WRR: begin
            fn_cfg_q[f].wrr_low <= apb_pwdata[23:16];
            fn_cfg_q[f].wrr_medium <= apb_pwdata[15:8];
            fn_cfg_q[f].wrr_high <= apb_pwdata[7:0];
          end
          FN_SHARED_CAP: fn_cfg_q[f].shared_cap <= apb_pwdata[11:0];
          FN_IOPS: begin
            fn_cfg_q[f].iops_burst <= apb_pwdata[31:16];
            fn_cfg_q[f].iops_rate  <= apb_pwdata[15:0];
          end
          FN_BW: begin
            fn_cfg_q[f].bw_burst <= apb_pwdata[31:16];
            fn_cfg_q[f].bw_rate  <= apb_pwdata[15:0];
          end
          FN_CACHE: begin
            fn_cfg_q[f].cache_set_log2 <= apb_pwdata[10:8];
            fn_cfg_q[f].cache_set_base <= apb_pwdata[6:0];
          end
          FN_XCTX_LIMIT: fn_cfg_q[f].xctx_limit <= apb_pwdata[XCTX_W:0];
          FN_CMD_TIMEOUT: fn_cfg_q[f].cmd_timeout <= apb_pwdata[15:0];
          FN_COAL: begin
            fn_cfg_q[f].coal_time  <= apb_pwdata[31:16];
            fn_cfg_q[f].coal_count <= apb_pwdata[7:0];
          end
          FN_COAL_DISABLE: fn_cfg_q[f].coal_disable <= apb_pwdata;
          default: ;
        endcase
      end
    end
  end

  assign fw_fn_cfg = fn_cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glb_cfg_q.quantum_scale <= 8'd1;
      glb_cfg_q.cap_mpsmax <= 4'd4;
      glb_cfg_q.cap_to <= 8'h28;
      glb_cfg_q.cap_mqes <= 16'hffff;
      glb_cfg_q.read_timeout <= 24'd100000;
      glb_cfg_q.quarantine_timeout <= 24'd1000000;
      glb_cfg_q.timeout_unit <= 10'd1000;
      admit_window_q <= ADMIT_W'(ADMIT_RESET);
      irq_en_q <= 1'b0;
    end else if (apb_write_fire && !decode_err_q && addr_is_glb) begin
      case (glb_offset)
        FW_QSCALE: glb_cfg_q.quantum_scale <= apb_pwdata[7:0];
        FW_CAP_MQES: glb_cfg_q.cap_mqes <= apb_pwdata[15:0];
        FW_CAP_MISC: begin
          glb_cfg_q.cap_mpsmax <= apb_pwdata[11:8];
          glb_cfg_q.cap_to <= apb_pwdata[7:0];
        end
        FW_READ_TIMEOUT: glb_cfg_q.read_timeout <= apb_pwdata[23:0];
        FW_QUARANTINE_TIMEOUT: glb_cfg_q.quarantine_timeout <= apb_pwdata[23:0];
        FW_TIMEOUT_UNIT: glb_cfg_q.timeout_unit <= apb_pwdata[9:0];
        FW_ADMIT_WINDOW: admit_window_q <= apb_pwdata[ADMIT_W-1:0];
        FW_IRQ_EN: irq_en_q <= apb_pwdata[0];
        default: ;
      endcase
    end
  end

  assign fw_glb_cfg = glb_cfg_q;
  assign fw_arb_admit_window = admit_window_q;

  // Shutdown acknowledge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shn_ack_valid_q <= 1'b0;
      shn_ack_func_q  <= '0;
    end else begin
      shn_ack_valid_q <= apb_write_fire && !decode_err_q && addr_is_glb &&
          (glb_offset == FW_SHN_ACK) && (32'(apb_pwdata[FUNC_W-1:0]) < NUM_FUNC);
      if (apb_write_fire) begin
        shn_ack_func_q <= apb_pwdata[FUNC_W-1:0];
      end
    end
  end

  assign fw_life_shn_ack_valid = shn_ack_valid_q;
  assign fw_life_shn_ack_func  = shn_ack_func_q;

  // Dropped RX TLPs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_drop_count_q <= '0;
    end else if (rx_fw_drop_valid && (rx_drop_count_q != '1)) begin
      rx_drop_count_q <= rx_drop_count_q + 1'b1;
    end
  end

  // Invalid doorbell records
  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_baddb
    logic regs_hit;
    logic arb_hit;
    logic sticky_clear;
    logic overflow_clear;
    logic sticky_left;
    baddb_rec_t first_bad;

    assign regs_hit = regs_fw_baddb_valid && (regs_fw_baddb.func == FUNC_W'(f));
    assign arb_hit = arb_fw_baddb_valid && (arb_fw_baddb.func == FUNC_W'(f));
    assign sticky_clear = apb_write_fire && !decode_err_q && addr_is_fn &&
        (addr_func == FIDX_W'(f)) && (addr_fn_reg == FN_BADDB_STATUS) && apb_pwdata[0];
    assign overflow_clear = apb_write_fire && !decode_err_q && addr_is_fn &&
        (addr_func == FIDX_W'(f)) && (addr_fn_reg == FN_BADDB_STATUS) && apb_pwdata[8];
    assign sticky_left = baddb_rec_q[f].sticky && !sticky_clear;
    always_comb begin
      first_bad.sticky = 1'b1;
      first_bad.is_cq = regs_hit ? regs_fw_baddb.is_cq : arb_fw_baddb.is_cq;
      first_bad.reason = regs_hit ? regs_fw_baddb.reason : arb_fw_baddb.reason;
      first_bad.host_qid = regs_hit ? regs_fw_baddb.host_qid : arb_fw_baddb.host_qid;
      first_bad.value = regs_hit ? regs_fw_baddb.value : arb_fw_baddb.value;
    end

    // A bad doorbell in the clearing cycle starts a new record, so none is lost
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        baddb_rec_q[f]  <= '0;
        baddb_pend_q[f] <= 1'b0;
      end else begin
        if (!sticky_left && (regs_hit || arb_hit)) begin
          baddb_rec_q[f] <= first_bad;
        end else if (sticky_clear) begin
          baddb_rec_q[f].sticky <= 1'b0;
        end
        if (!sticky_left && (regs_hit || arb_hit)) begin
          baddb_pend_q[f] <= 1'b1;
        end else if (baddb_take && (baddb_pick_func == FIDX_W'(f))) begin
          baddb_pend_q[f] <= 1'b0;
        end
      end
    end

    // Overflow flag
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        evq_overflow_q[f] <= 1'b0;
      end else if (evq_push_try && !evq_push_ok && (evq_push_func == FIDX_W'(f))) begin
        evq_overflow_q[f] <= 1'b1;
      end else if (overflow_clear) begin
        evq_overflow_q[f] <= 1'b0;
      end
    end
  end

  bnv_rr_pick #(
      .N(NUM_FUNC)
  ) u_baddb_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(baddb_pend_q),
      .take(baddb_take),
      .pick_valid(baddb_pick_valid),
      .pick_index(baddb_pick_func)
  );

  // Event source choice, rotating after each push
  assign src_life_req  = life_fw_event_valid;
  assign src_track_req = track_fw_event_valid;
  assign src_baddb_req = baddb_pick_valid;

  always_comb begin
    evq_src = SRC_LIFE;
    evq_push_try = apb_ready_q;
    case (evq_last_src_q)
      SRC_LIFE: begin
        if (src_track_req) evq_src = SRC_TRACK;
        else if (src_baddb_req) evq_src = SRC_BADDB;
        else if (src_life_req) evq_src = SRC_LIFE;
        else evq_push_try = 1'b0;
      end
      SRC_TRACK: begin
        if (src_baddb_req) evq_src = SRC_BADDB;
        else if (src_life_req) evq_src = SRC_LIFE;
        else if (src_track_req) evq_src = SRC_TRACK;
        else evq_push_try = 1'b0;
      end
      default: begin
        if (src_life_req) evq_src = SRC_LIFE;
        else if (src_track_req) evq_src = SRC_TRACK;
        else if (src_baddb_req) evq_src = SRC_BADDB;
        else evq_push_try = 1'b0;
      end
    endcase
  end

  always_comb begin
    evq_push_event = '0;
    case (evq_src)
      SRC_TRACK: evq_push_event = track_fw_event;
      SRC_BADDB: begin
        evq_push_event.code = EV_BAD_DOORBELL;
        evq_push_event.func = FUNC_W'(baddb_pick_func);
        evq_push_event.info = 32'(baddb_rec_q[baddb_pick_func].reason);
      end
      default:   evq_push_event = life_fw_event;
    endcase
  end

  // Sources are taken even when the event is dropped, so a full share never stalls them
  assign life_fw_event_ready = evq_push_try && (evq_src == SRC_LIFE);
  assign track_fw_event_ready = evq_push_try && (evq_src == SRC_TRACK);
  assign baddb_take = evq_push_try && (evq_src == SRC_BADDB);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evq_last_src_q <= SRC_BADDB;
    end else if (evq_push_try) begin
      evq_last_src_q <= evq_src;
    end
  end

  // Admission: the function's own entry, else a shared one
  assign evq_push_func = FIDX_W'(evq_push_event.func);
  assign evq_share_free = (evq_shared_used_q < EVQ_CNT_W'(EVQ_SHARED));
  assign evq_push_ok = evq_push_try && (32'(evq_push_event.func) < NUM_FUNC) &&
      ((evq_fn_count_q[evq_push_func] == '0) || evq_share_free);

  // Pop on the access phase of an EVQ_POP read that saw an entry in setup
  assign evq_rd_en = apb_setup && !apb_pwrite && addr_is_glb && (glb_offset == FW_EVQ_POP);
  assign evq_head_event = fw_event_t'(evq_rd_data);
  assign evq_pop = apb_read_fire && read_pop_q && read_evq_valid_q && !decode_err_q;
  assign evq_pop_func = FIDX_W'(evq_head_event.func);

  // Same-function push and pop leave the function's count and the shared use unchanged
  assign evq_push_shared = evq_push_ok && (evq_fn_count_q[evq_push_func] != '0) &&
      !(evq_pop && (evq_pop_func == evq_push_func));
  assign evq_pop_shared = evq_pop && (evq_fn_count_q[evq_pop_func] > EVQ_CNT_W'(1)) &&
      !(evq_push_ok && (evq_pop_func == evq_push_func));

  bnv_ram_1r1w #(
      .DEPTH(EVQ_DEPTH),
      .WIDTH(EVENT_W)
  ) u_evq_ram (
      .clk(clk),
      .rd_en(evq_rd_en),
      .rd_addr(evq_head_q),
      .rd_data(evq_rd_data),
      .wr_en(evq_push_ok),
      .wr_addr(evq_tail_q),
      .wr_data(evq_push_event)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evq_head_q <= '0;
      evq_tail_q <= '0;
      evq_count_q <= '0;
      evq_shared_used_q <= '0;
      evq_info_q <= '0;
    end else begin
      if (evq_push_ok) begin
        evq_tail_q <= evq_tail_q + 1'b1;
      end
      if (evq_pop) begin
        evq_head_q <= evq_head_q + 1'b1;
        evq_info_q <= evq_head_event.info;
      end
      if (evq_push_ok != evq_pop) begin
        evq_count_q <= evq_push_ok ? evq_count_q + 1'b1 : evq_count_q - 1'b1;
      end
      if (evq_push_shared != evq_pop_shared) begin
        evq_shared_used_q <= evq_push_shared ? evq_shared_used_q + 1'b1 : evq_shared_used_q - 1'b1;
      end
    end
  end

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_evq_count
    logic push_hit;
    logic pop_hit;
    assign push_hit = evq_push_ok && (evq_push_func == FIDX_W'(f));
    assign pop_hit  = evq_pop && (evq_pop_func == FIDX_W'(f));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        evq_fn_count_q[f] <= '0;
      end else if (push_hit != pop_hit) begin
        evq_fn_count_q[f] <= push_hit ? evq_fn_count_q[f] + 1'b1 : evq_fn_count_q[f] - 1'b1;
      end
    end
  end

  assign fw_irq = irq_en_q && (evq_count_q != '0);

endmodule
