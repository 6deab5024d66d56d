// =============================================================================
// brg_pe_fetch.sv : sample reorder, carry-over and MAC operand issue
// =============================================================================

module brg_pe_fetch
  import brg_pkg::*;
  import brg_pe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // step issued to the store in the previous clock
    input logic                          step_valid,
    input step_desc_t                    step,
    input logic       [STORE_WORD_W-1:0] even_data,
    input logic       [STORE_WORD_W-1:0] odd_data,

    // one operation per clock to the MAC lanes
    output mac_op_t issue,
    output logic    busy
);

  // ---------------------------------------------------------------------------
  // Step in flight
  // ---------------------------------------------------------------------------
  logic       r_valid;
  step_desc_t r_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
    end else begin
      r_valid <= step_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid) begin
      r_step <= step;
    end
  end

  // ---------------------------------------------------------------------------
  // Words of this step, the step before and the carried sample
  // ---------------------------------------------------------------------------
  logic [STORE_WORD_W-1:0] cur0;
  logic [STORE_WORD_W-1:0] cur1;
  logic [STORE_WORD_W-1:0] prev0;
  logic [STORE_WORD_W-1:0] prev1;
  logic [STORE_WORD_W-1:0] carry;

  assign cur0 = r_step.port0_odd ? odd_data : even_data;
  assign cur1 = r_step.port0_odd ? even_data : odd_data;

  always_ff @(posedge clk) begin
    if (r_valid) begin
      prev0 <= cur0;
      prev1 <= cur1;
      case (r_step.capture)
        CAPTURE_PORT0: carry <= cur0;
        CAPTURE_PORT1: carry <= cur1;
        CAPTURE_PREV1: carry <= prev1;
        default:       carry <= carry;
      endcase
    end
  end

  function automatic logic [STORE_WORD_W-1:0] pick(
      input operand_src_e source, input logic [STORE_WORD_W-1:0] word0,
      input logic [STORE_WORD_W-1:0] word1, input logic [STORE_WORD_W-1:0] older0,
      input logic [STORE_WORD_W-1:0] carried);
    case (source)
      SRC_CUR0:  return word0;
      SRC_CUR1:  return word1;
      SRC_PREV0: return older0;
      SRC_CARRY: return carried;
      default:   return '0;
    endcase
  endfunction

  function automatic mac_op_t resolve(
      input op_desc_t op, input logic negate, input logic [SLOT_W-1:0] kernel,
      input logic [STORE_WORD_W-1:0] word0, input logic [STORE_WORD_W-1:0] word1,
      input logic [STORE_WORD_W-1:0] older0, input logic [STORE_WORD_W-1:0] carried);
    mac_op_t result;
    result.valid     = op.valid;
    result.a_word    = pick(operand_src_e'({1'b0, op.a_src}), word0, word1, older0, carried);
    result.b_word    = pick(op.b_src, word0, word1, older0, carried);
    result.negate    = negate;
    result.kernel    = kernel;
    result.tap       = op.tap;
    result.first     = op.first;
    result.last      = op.last;
    result.final_out = op.final_out;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Issue order
  // ---------------------------------------------------------------------------
  // An odd-length pair group completes two operations in one step. The second
  // waits in the deferred register and leaves in the next step, which never
  // completes an operation of its own, or in any idle clock.
  mac_op_t op0;
  mac_op_t op1;
  mac_op_t deferred;
  mac_op_t deferred_next;

  assign op0 = resolve(r_step.op0, r_step.negate, r_step.kernel, cur0, cur1, prev0, carry);

  assign op1.valid = r_step.op1.valid;
  assign op1.a_word = prev1;
  assign op1.b_word = cur1;
  assign op1.negate = r_step.negate;
  assign op1.kernel = r_step.kernel;
  assign op1.tap = r_step.op1.tap;
  assign op1.first = 1'b0;
  assign op1.last = 1'b0;
  assign op1.final_out = 1'b0;

  always_comb begin
    issue         = '0;
    deferred_next = '0;
    if (deferred.valid) begin
      issue = deferred;
      if (r_valid && op0.valid) begin
        deferred_next = op0;
      end
    end else if (r_valid && op0.valid) begin
      issue = op0;
      if (op1.valid) begin
        deferred_next = op1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deferred.valid <= 1'b0;
    end else begin
      deferred.valid <= deferred_next.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (deferred_next.valid) begin
      deferred.a_word    <= deferred_next.a_word;
      deferred.b_word    <= deferred_next.b_word;
      deferred.negate    <= deferred_next.negate;
      deferred.kernel    <= deferred_next.kernel;
      deferred.tap       <= deferred_next.tap;
      deferred.first     <= deferred_next.first;
      deferred.last      <= deferred_next.last;
      deferred.final_out <= deferred_next.final_out;
    end
  end

  assign busy = r_valid || deferred.valid;

endmodule
