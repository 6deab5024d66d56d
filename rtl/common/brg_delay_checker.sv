// =============================================================================
// brg_delay_checker.sv : input delay line for pipeline checkers
// =============================================================================

module brg_delay_checker #(
    parameter int LATENCY = 2,
    parameter int WIDTH   = 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic [  WIDTH-1:0] in_data,
    output logic [LATENCY-1:0] sent,
    output logic [  WIDTH-1:0] sent_last
);

  logic [WIDTH-1:0] sent_data[LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
    end else begin
      sent <= LATENCY'({sent, in_valid});
    end
    sent_data[0] <= in_data;
    for (int s = 1; s < LATENCY; s++) begin
      sent_data[s] <= sent_data[s-1];
    end
  end

  assign sent_last = sent_data[LATENCY-1];

endmodule
