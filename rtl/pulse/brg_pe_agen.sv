// =============================================================================
// brg_pe_agen.sv : two-ended sample window address generator
// =============================================================================

module brg_pe_agen
  import brg_pkg::*;
  import brg_pe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // trigger from the start check
    input  logic      start,
    input  pe_start_t start_info,
    output logic      free,
    output logic      busy,

    // store write in this clock, for the bank stall
    input logic store_we,
    input logic store_odd,

    // sample reads
    output logic [    BLOCK_W-1:0] read_block,
    output logic                   even_read,
    output logic [BANK_ADDR_W-1:0] even_addr,
    output logic                   odd_read,
    output logic [BANK_ADDR_W-1:0] odd_addr,

    // step to the operand stage
    output logic       step_valid,
    output step_desc_t step
);

  typedef enum logic [2:0] {
    ST_GENERAL = 3'd0,
    ST_EVEN    = 3'd1,
    ST_ODD_A   = 3'd2,
    ST_ODD_B   = 3'd3,
    ST_TAIL_C  = 3'd4,
    ST_TAIL_X  = 3'd5,
    ST_TAIL_Y  = 3'd6,
    ST_IDLE    = 3'd7
  } step_state_e;

  // ---------------------------------------------------------------------------
  // Trigger state
  // ---------------------------------------------------------------------------
  logic                          active;
  step_state_e                   state;
  logic        [    BLOCK_W-1:0] block;
  logic        [     SLOT_W-1:0] kernel;
  logic                          folded;
  logic                          negate;
  logic        [      TAP_W-1:0] len_m1;
  logic        [      TAP_W-1:0] half;
  logic        [  OUT_CNT_W-1:0] outputs;
  logic        [  OUT_CNT_W-1:0] out_idx;
  logic        [      TAP_W-1:0] tap;
  logic        [STORE_IDX_W-1:0] upper;
  logic        [STORE_IDX_W-1:0] lower;
  logic        [STORE_IDX_W-1:0] newest;
  logic        [STORE_IDX_W-1:0] oldest;
  logic        [ STEP_CNT_W-1:0] steps;
  logic                          carry_use;

  function automatic step_state_e first_state(input logic folded_kernel,
                                              input logic [TAP_W-1:0] length_m1);
    logic [TAP_W-1:0] pairs;
    pairs = TAP_W'(((TAP_W + 1)'(length_m1) + 1'b1) >> 1);
    if (!folded_kernel) begin
      return ST_GENERAL;
    end else if (length_m1[0]) begin
      return ST_EVEN;
    end else if (pairs >= TAP_W'(2)) begin
      return ST_ODD_A;
    end else if (pairs == TAP_W'(1)) begin
      return ST_TAIL_X;
    end else begin
      return ST_TAIL_C;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Step decode
  // ---------------------------------------------------------------------------
  logic          [STORE_IDX_W-1:0] port0;
  logic          [STORE_IDX_W-1:0] port1;
  logic                            port0_read;
  logic                            port1_read;
  op_desc_t                        op0;
  pair_op_desc_t                   op1;
  capture_e                        capture;
  logic                            output_end;
  logic                            final_output;
  logic                            carry_now;

  assign final_output = (out_idx == outputs - 1'b1);
  assign carry_now    = carry_use && (tap == '0);

  always_comb begin
    port0      = upper;
    port1      = lower;
    port0_read = 1'b0;
    port1_read = 1'b0;
    op0        = '0;
    op1        = '0;
    capture    = CAPTURE_NONE;
    output_end = 1'b0;

    case (state)
      ST_GENERAL: begin
        port0_read    = 1'b1;
        output_end    = (tap == len_m1);
        op0.valid     = 1'b1;
        op0.a_src     = A_CUR0;
        op0.b_src     = SRC_ZERO;
        op0.tap       = tap;
        op0.first     = (tap == '0);
        op0.last      = output_end;
        op0.final_out = output_end && final_output;
      end

      ST_EVEN: begin
        port0_read    = 1'b1;
        port1_read    = !carry_now;
        output_end    = (tap == half - 1'b1);
        op0.valid     = 1'b1;
        op0.a_src     = A_CUR0;
        op0.b_src     = carry_now ? SRC_CARRY : SRC_CUR1;
        op0.tap       = tap;
        op0.first     = (tap == '0);
        op0.last      = output_end;
        op0.final_out = output_end && final_output;
        if ((half == TAP_W'(1)) && (tap == '0)) begin
          capture = CAPTURE_PORT0;
        end else if (tap == TAP_W'(1)) begin
          capture = CAPTURE_PORT1;
        end
      end

      ST_ODD_A: begin
        port1      = upper - 1'b1;
        port0_read = 1'b1;
        port1_read = 1'b1;
      end

      ST_ODD_B: begin
        port0      = lower;
        port1      = lower + 1'b1;
        port0_read = !carry_now;
        port1_read = 1'b1;
        op0.valid  = 1'b1;
        op0.a_src  = A_PREV0;
        op0.b_src  = carry_now ? SRC_CARRY : SRC_CUR0;
        op0.tap    = tap;
        op0.first  = (tap == '0);
        op1.valid  = 1'b1;
        op1.tap    = tap + 1'b1;
        if (tap == '0) begin
          capture = CAPTURE_PORT1;
        end
      end

      // centre alone, nothing to read for an antisymmetric kernel
      ST_TAIL_C: begin
        port0_read    = !negate;
        output_end    = 1'b1;
        op0.valid     = 1'b1;
        op0.a_src     = negate ? A_ZERO : A_CUR0;
        op0.b_src     = SRC_ZERO;
        op0.tap       = half;
        op0.first     = (half == '0);
        op0.last      = 1'b1;
        op0.final_out = final_output;
      end

      // last pair's upper sample beside the centre
      ST_TAIL_X: begin
        port1      = upper - 1'b1;
        port0_read = 1'b1;
        port1_read = !negate || (half == TAP_W'(1));
        op0.valid  = 1'b1;
        op0.a_src  = negate ? A_ZERO : A_CUR1;
        op0.b_src  = SRC_ZERO;
        op0.tap    = half;
        op0.first  = (half == TAP_W'(1));
      end

      // For m = 3 the carried sample is this output's centre, read by the step
      // before. It is taken from there only now, after this step has used the
      // previous output's carry.
      ST_TAIL_Y: begin
        if (half == TAP_W'(1)) begin
          capture = CAPTURE_PREV1;
        end
        port0         = lower;
        port0_read    = !(carry_use && (half == TAP_W'(1)));
        output_end    = 1'b1;
        op0.valid     = 1'b1;
        op0.a_src     = A_PREV0;
        op0.b_src     = (carry_use && (half == TAP_W'(1))) ? SRC_CARRY : SRC_CUR0;
        op0.tap       = half - 1'b1;
        op0.last      = 1'b1;
        op0.final_out = final_output;
      end

      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Bank requests and stall
  // ---------------------------------------------------------------------------
  logic even_request;
  logic odd_request;
  logic stall;
  logic step_go;
  logic steps_met;
  logic trigger_end;

  logic pad;

  // A short trigger idles before its last step so that its final output
  // follows the previous trigger's by at least four clocks, the time the
  // shared correction multiplier takes for four lanes.
  assign steps_met = (steps >= STEP_CNT_W'(MIN_STEPS - 1));
  assign pad = output_end && final_output && !steps_met;
  assign even_request = active && !pad && ((port0_read && !port0[0]) || (port1_read && !port1[0]));
  assign odd_request = active && !pad && ((port0_read && port0[0]) || (port1_read && port1[0]));
  assign stall = store_we && (store_odd ? odd_request : even_request);
  assign step_go = active && !stall;
  assign trigger_end = output_end && final_output && steps_met;

  assign read_block = block;
  assign even_read = step_go && even_request;
  assign odd_read = step_go && odd_request;
  assign even_addr = port0[0] ? port1[STORE_IDX_W-1:1] : port0[STORE_IDX_W-1:1];
  assign odd_addr = port0[0] ? port0[STORE_IDX_W-1:1] : port1[STORE_IDX_W-1:1];

  assign step_valid = step_go && !pad;
  assign step.kernel = kernel;
  assign step.negate = negate;
  assign step.port0_odd = port0[0];
  assign step.capture = capture;
  assign step.op0 = op0;
  assign step.op1 = op1;

  assign free = !active || (step_go && trigger_end);
  assign busy = active;

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active    <= 1'b0;
      state     <= ST_IDLE;
      steps     <= '0;
      carry_use <= 1'b0;
      out_idx   <= '0;
      tap       <= '0;
    end else if (start && free) begin
      active    <= 1'b1;
      state     <= first_state(is_folded(start_info.ktype), start_info.len_m1);
      steps     <= '0;
      carry_use <= 1'b0;
      out_idx   <= '0;
      tap       <= '0;
    end else if (step_go) begin
      if (!steps_met) begin
        steps <= steps + 1'b1;
      end

      if (trigger_end) begin
        active <= 1'b0;
      end else if (pad) begin
        state <= state;
      end else if (output_end) begin
        state     <= first_state(folded, len_m1);
        carry_use <= folded && (len_m1 != '0);
        out_idx   <= out_idx + 1'b1;
        tap       <= '0;
      end else begin
        case (state)
          ST_GENERAL, ST_EVEN: tap <= tap + 1'b1;
          ST_ODD_A: state <= ST_ODD_B;
          ST_ODD_B: begin
            tap <= tap + TAP_W'(2);
            if ((tap + TAP_W'(4)) <= half) begin
              state <= ST_ODD_A;
            end else if (!half[0]) begin
              state <= ST_TAIL_C;
            end else begin
              state <= ST_TAIL_X;
            end
          end
          ST_TAIL_X: state <= ST_TAIL_Y;
          default: state <= state;
        endcase
      end
    end
  end

  // trigger fields and pointers
  always_ff @(posedge clk) begin
    if (start && free) begin
      block   <= start_info.block;
      kernel  <= start_info.kernel;
      folded  <= is_folded(start_info.ktype);
      negate  <= (start_info.ktype == KERNEL_ANTISYMMETRIC);
      len_m1  <= start_info.len_m1;
      half    <= TAP_W'(((TAP_W + 1)'(start_info.len_m1) + 1'b1) >> 1);
      outputs <= start_info.outputs;
      newest  <= start_info.newest;
      oldest  <= start_info.oldest;
      upper   <= start_info.newest;
      lower   <= start_info.oldest;
    end else if (step_go && !pad) begin
      if (output_end) begin
        newest <= newest + 1'b1;
        oldest <= oldest + 1'b1;
        upper  <= newest + 1'b1;
        lower  <= oldest + 1'b1;
      end else begin
        case (state)
          ST_GENERAL: begin
            upper <= upper - 1'b1;
          end
          ST_EVEN: begin
            upper <= upper - 1'b1;
            lower <= lower + 1'b1;
          end
          ST_ODD_B: begin
            upper <= upper - STORE_IDX_W'(2);
            lower <= lower + STORE_IDX_W'(2);
          end
          default: begin
          end
        endcase
      end
    end
  end

endmodule
