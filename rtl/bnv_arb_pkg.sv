// Arbiter internal types
package bnv_arb_pkg;
  import bnv_pkg::*;

  // Ready list classes per function
  localparam int unsigned NUM_CLASS = 5;
  localparam int unsigned CLASS_W = 3;
  localparam logic [CLASS_W-1:0] CLASS_ADMIN = 3'd0;
  localparam logic [CLASS_W-1:0] CLASS_URGENT = 3'd1;
  localparam logic [CLASS_W-1:0] CLASS_HIGH = 3'd2;

  // Room for the limit plus one whole grant
  localparam int unsigned FCOUNT_W = 6;
  localparam int unsigned BUDGET_W = 4;

  // Cycles from a fetch done taken to its relist check leaving bnv_arb_sq
  localparam int unsigned RELIST_AHEAD = 3;
  localparam logic [2:0] AMS_WRR = 3'b001;

  // One element of a linked list, with the CQ of that SQ carried along
  typedef struct packed {
    logic [QID_W-1:0] sqid;
    logic [QID_W-1:0] cqid;
  } list_node_t;

  typedef enum logic [3:0] {
    OP_GRANT = 4'd0,
    OP_RELIST = 4'd1,
    OP_DONE = 4'd2,  // relist check after a fetch done at the fetch limit
    OP_DB_SQ = 4'd3,
    OP_DB_CQ = 4'd4,
    OP_SLOT_RET = 4'd5,
    OP_SLOT_REQ = 4'd6,
    OP_AER_RETRY = 4'd7,
    OP_SQ_CREATE = 4'd8,
    OP_SQ_DELETE = 4'd9,
    OP_CQ_CREATE = 4'd10,
    OP_CQ_DELETE = 4'd11,
    OP_SPLICE = 4'd12,
    OP_FLUSH = 4'd13
  } op_kind_e;

  // Operation through the read-modify-write pipeline
  typedef struct packed {
    op_kind_e kind;
    logic [QID_W-1:0] sqid;
    logic [QID_W-1:0] cqid;
    logic [FUNC_W-1:0] func;
    logic [CLASS_W-1:0] list_class;
    logic [BUDGET_W-1:0] budget;
    logic express;
    logic [QPTR_W-1:0] value;
    logic [HQID_W-1:0] host_qid;
    prio_e prio;
    logic [TAG_W-1:0] tag;
  } arb_op_t;

  // Pointers of one SQ, its list flag and its granted SQE count. SQEs in fetch are the granted
  // count less the fetched count, which the fetch-done path keeps in RAMs of its own.
  typedef struct packed {
    logic linked;
    logic [FCOUNT_W-1:0] granted;
    logic [QPTR_W-1:0] tail;
    logic [QPTR_W-1:0] head;
  } sq_ptr_t;

  typedef struct packed {
    logic [HQID_W-1:0] host_qid;
    logic [QID_W-1:0] cqid;
    logic [QPTR_W-1:0] size;
    prio_e prio;
    logic [FUNC_W-1:0] func;
    logic [GEN_W-1:0] gen;
  } sq_cfg_t;

  typedef struct packed {
    logic [QPTR_W-1:0] used;
    logic [QPTR_W-1:0] head;
    logic [QPTR_W-1:0] size;
    logic [HQID_W-1:0] host_qid;
    logic park_nonempty;
    logic [QID_W-1:0] park_head;
    logic [QID_W-1:0] park_tail;
  } cq_rec_t;

  // Entries from one ring index forward to another, ring of size + 1 entries
  function automatic logic [QPTR_W:0] ring_dist(input logic [QPTR_W-1:0] to_ptr,
                                                input logic [QPTR_W-1:0] from_ptr,
                                                input logic [QPTR_W-1:0] size);
    logic [QPTR_W:0] diff;
    logic [QPTR_W:0] wrapped;
    diff = {1'b0, to_ptr} - {1'b0, from_ptr};
    wrapped = diff + {1'b0, size} + 1'b1;
    return (to_ptr >= from_ptr) ? diff : wrapped;
  endfunction

  function automatic logic [BUDGET_W-1:0] sat_grant(input logic [QPTR_W:0] value);
    return (value > (QPTR_W + 1)'(MAX_GRANT)) ? BUDGET_W'(MAX_GRANT) : value[BUDGET_W-1:0];
  endfunction

  function automatic logic [BUDGET_W-1:0] min_grant(input logic [BUDGET_W-1:0] a,
                                                    input logic [BUDGET_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // First set bit at or after start, wrapping; vectors padded to 64 functions
  function automatic logic [FUNC_W-1:0] rr_first(input logic [63:0] vec,
                                                 input logic [FUNC_W-1:0] start);
    logic [63:0] upper;
    logic [FUNC_W-1:0] pick;
    upper = vec & ~((64'd1 << start) - 64'd1);
    pick  = '0;
    if (upper != '0) begin
      for (int i = 63; i >= 0; i--) begin
        if (upper[i]) pick = FUNC_W'(unsigned'(i));
      end
    end else begin
      for (int i = 63; i >= 0; i--) begin
        if (vec[i]) pick = FUNC_W'(unsigned'(i));
      end
    end
    return pick;
  endfunction

endpackage
