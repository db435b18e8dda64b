module miter (
    input        clk,
    input        rst_n,
    input        in_valid,
    input [11:0] in_syn,
    input [ 4:0] in_t,
    input [ 5:0] in_rho,
    input        in_ctx
);

  wire        gold_valid, gate_valid;
  wire [50:0] gold_lambda, gate_lambda;
  wire [47:0] gold_omega, gate_omega;
  wire [ 4:0] gold_len, gate_len;
  wire        gold_ctx, gate_ctx;

  bm_gold gold (
      .clk(clk), .rst_n(rst_n), .in_valid(in_valid), .in_syn(in_syn), .in_t(in_t),
      .in_rho(in_rho), .in_ctx(in_ctx), .out_valid_q(gold_valid), .out_lambda_q(gold_lambda),
      .out_omega_q(gold_omega), .out_len_q(gold_len), .out_ctx_q(gold_ctx)
  );

  bm_gate gate (
      .clk(clk), .rst_n(rst_n), .in_valid(in_valid), .in_syn(in_syn), .in_t(in_t),
      .in_rho(in_rho), .in_ctx(in_ctx), .out_valid_q(gate_valid), .out_lambda_q(gate_lambda),
      .out_omega_q(gate_omega), .out_len_q(gate_len), .out_ctx_q(gate_ctx)
  );

  // both copies start in reset, later resets are free
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;

  always @* begin
    if (init) assume (!rst_n);
    if (!init) begin
      assert (gold_valid == gate_valid);
      if (gold_valid) begin
        assert (gold_lambda == gate_lambda);
        assert (gold_omega == gate_omega);
        assert (gold_len == gate_len);
        assert (gold_ctx == gate_ctx);
      end
    end
  end

endmodule
