// =============================================================================
// brg_pe_mac.sv : pre-adders and four MAC lanes
// =============================================================================

module brg_pe_mac
  import brg_pkg::*;
  import brg_pe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                           issue_valid,
    input logic        [STORE_WORD_W-1:0] issue_a_word,
    input logic        [STORE_WORD_W-1:0] issue_b_word,
    input logic                           issue_negate,
    input logic                           issue_first,
    input logic                           issue_last,
    input logic                           issue_final,
    input logic signed [      COEF_W-1:0] coef,

    // one accumulated output per lane
    output logic                                      out_valid,
    output logic                                      out_final,
    output logic signed [NUM_CHANNELS-1:0][ACC_W-1:0] acc,
    output logic                                      busy
);

  // ---------------------------------------------------------------------------
  // Pre-add stage
  // ---------------------------------------------------------------------------
  logic                    p_valid;
  logic [STORE_WORD_W-1:0] p_a_word;
  logic [STORE_WORD_W-1:0] p_b_word;
  logic                    p_negate;
  logic                    p_first;
  logic                    p_last;
  logic                    p_final;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_valid <= 1'b0;
    end else begin
      p_valid <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      p_a_word <= issue_a_word;
      p_b_word <= issue_b_word;
      p_negate <= issue_negate;
      p_first  <= issue_first;
      p_last   <= issue_last;
      p_final  <= issue_final;
    end
  end

  logic signed [NUM_CHANNELS-1:0][PRE_W-1:0] pre_sum;

  always_comb begin
    for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
      logic signed [PRE_W-1:0] sample_a;
      logic signed [PRE_W-1:0] sample_b;
      sample_a = PRE_W'($signed(p_a_word[lane*SAMPLE_W+:SAMPLE_W]));
      sample_b = PRE_W'($signed(p_b_word[lane*SAMPLE_W+:SAMPLE_W]));
      pre_sum[lane] = p_negate ? (sample_a - sample_b) : (sample_a + sample_b);
    end
  end

  // ---------------------------------------------------------------------------
  // Multiply stage
  // ---------------------------------------------------------------------------
  logic                                      m_valid;
  logic signed [NUM_CHANNELS-1:0][PRE_W-1:0] m_pre;
  logic signed [      COEF_W-1:0]            m_coef;
  logic                                      m_first;
  logic                                      m_last;
  logic                                      m_final;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= p_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p_valid) begin
      m_pre   <= pre_sum;
      m_coef  <= coef;
      m_first <= p_first;
      m_last  <= p_last;
      m_final <= p_final;
    end
  end

  logic signed [NUM_CHANNELS-1:0][PROD_W-1:0] product;

  always_comb begin
    for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
      product[lane] = PROD_W'($signed(m_pre[lane]) * $signed(m_coef));
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulate stage
  // ---------------------------------------------------------------------------
  logic                                       c_valid;
  logic signed [NUM_CHANNELS-1:0][PROD_W-1:0] c_product;
  logic                                       c_first;
  logic                                       c_last;
  logic                                       c_final;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= m_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (m_valid) begin
      c_product <= product;
      c_first   <= m_first;
      c_last    <= m_last;
      c_final   <= m_final;
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid) begin
      for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
        if (c_first) begin
          acc[lane] <= ACC_W'($signed(c_product[lane]));
        end else begin
          acc[lane] <= acc[lane] + ACC_W'($signed(c_product[lane]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_final <= 1'b0;
    end else begin
      out_valid <= c_valid && c_last;
      out_final <= c_valid && c_last && c_final;
    end
  end

  assign busy = p_valid || m_valid || c_valid || out_valid;

endmodule
