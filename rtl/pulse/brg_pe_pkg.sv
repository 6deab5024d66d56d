// =============================================================================
// brg_pe_pkg.sv : pulse engine internal types
// =============================================================================

package brg_pe_pkg;
  import brg_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int STORE_IDX_W = 9;
  localparam int QUEUE_PTR_W = 4;
  localparam int QUEUE_COUNT_W = 5;
  localparam int MIN_STEPS = 5;
  localparam int STEP_CNT_W = 3;
  localparam int STEPS_W = 8;
  localparam int OUT_CNT_W = 3;
  localparam int FILL_W = 10;
  localparam int PROD_W = PRE_W + COEF_W;
  localparam int LANE_SUM_W = ACC_W + 2;
  localparam int CORR_W = BASELINE_W + SUMH_W;
  localparam int DIFF_W = ACC_W + BASE_FRAC_W + 1;
  localparam int SUMH_LO_W = 11;
  localparam int SUMH_HI_W = SUMH_W - SUMH_LO_W;
  localparam int RETIRE_DEPTH = 8;
  localparam int INFLIGHT_MAX = 4;
  localparam int INFLIGHT_W = 3;

  // ---------------------------------------------------------------------------
  // Address generator steps
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    SRC_ZERO  = 3'd0,
    SRC_CUR0  = 3'd1,
    SRC_CUR1  = 3'd2,
    SRC_PREV0 = 3'd3,
    SRC_CARRY = 3'd4
  } operand_src_e;

  // The first operand of a step's first operation is never the carried
  // sample, so it is held in two bits. The codes equal those of operand_src_e,
  // because the operand stage widens it with a zero.
  typedef enum logic [1:0] {
    A_ZERO  = 2'd0,
    A_CUR0  = 2'd1,
    A_CUR1  = 2'd2,
    A_PREV0 = 2'd3
  } a_source_e;

  typedef enum logic [1:0] {
    CAPTURE_NONE  = 2'd0,
    CAPTURE_PORT0 = 2'd1,
    CAPTURE_PORT1 = 2'd2,
    CAPTURE_PREV1 = 2'd3
  } capture_e;

  // first MAC operation of a step as the address generator describes it
  typedef struct packed {
    logic             valid;
    a_source_e        a_src;
    operand_src_e     b_src;
    logic [TAP_W-1:0] tap;
    logic             first;
    logic             last;
    logic             final_out;
  } op_desc_t;

  // Second operation of an odd-length pair step. It is always the older port 1
  // word times the current port 1 word, and never starts or ends an output.
  typedef struct packed {
    logic             valid;
    logic [TAP_W-1:0] tap;
  } pair_op_desc_t;

  // one read step, up to one even and one odd word
  typedef struct packed {
    logic [SLOT_W-1:0] kernel;
    logic              negate;
    logic              port0_odd;
    capture_e          capture;
    op_desc_t          op0;
    pair_op_desc_t     op1;
  } step_desc_t;

  // one MAC operation with its samples resolved
  typedef struct packed {
    logic                    valid;
    logic [STORE_WORD_W-1:0] a_word;
    logic [STORE_WORD_W-1:0] b_word;
    logic                    negate;
    logic [SLOT_W-1:0]       kernel;
    logic [TAP_W-1:0]        tap;
    logic                    first;
    logic                    last;
    logic                    final_out;
  } mac_op_t;

  // trigger handed from the start check to the address generator
  typedef struct packed {
    logic [BLOCK_W-1:0]     block;
    logic [SLOT_W-1:0]      kernel;
    kernel_type_e           ktype;
    logic [TAP_W-1:0]       len_m1;
    logic [OUT_CNT_W-1:0]   outputs;
    logic [STORE_IDX_W-1:0] newest;
    logic [STORE_IDX_W-1:0] oldest;
  } pe_start_t;

  // per-trigger values needed by the correction
  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    baselines_t         baseline;
  } pe_context_t;

  // corrected lanes of one trigger and the sum of their fraction bits
  typedef struct packed {
    lane_energy_t          lane;
    logic [FRAC_SUM_W-1:0] frac_sum;
  } pe_result_t;

  // record in queue order, waiting to leave
  typedef struct packed {
    ev_status_e         status;
    logic [BLOCK_W-1:0] block;
    coarse_t            coarse;
  } pe_retire_t;

  // ---------------------------------------------------------------------------
  // Descriptor decode
  // ---------------------------------------------------------------------------
  // NOUT code 3 is taken as four outputs.
  function automatic logic [OUT_CNT_W-1:0] output_count(input nout_e nout);
    case (nout)
      NOUT_1:  return OUT_CNT_W'(1);
      NOUT_2:  return OUT_CNT_W'(2);
      default: return OUT_CNT_W'(4);
    endcase
  endfunction

  // TYPE code 3 is taken as a general kernel.
  function automatic logic is_folded(input kernel_type_e ktype);
    return (ktype == KERNEL_SYMMETRIC) || (ktype == KERNEL_ANTISYMMETRIC);
  endfunction

endpackage
