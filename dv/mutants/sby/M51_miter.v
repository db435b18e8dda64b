module miter (
    input        clk,
    input        rst_n,
    input        in_valid,
    input  [7:0] in_syn,
    input [85:0] in_ers,
    input        in_ctx
);

  wire        gold_valid, gate_valid;
  wire [ 7:0] gold_forney, gate_forney;
  wire [11:0] gold_gamma, gate_gamma;
  wire [69:0] gold_ers, gate_ers;
  wire        gold_ctx, gate_ctx;

  erasure_gold gold (
      .clk(clk), .rst_n(rst_n), .in_valid(in_valid), .in_syn(in_syn), .in_ers(in_ers),
      .in_ctx(in_ctx), .out_valid_q(gold_valid), .out_forney_q(gold_forney),
      .out_gamma_q(gold_gamma), .out_ers_q(gold_ers), .out_ctx_q(gold_ctx)
  );

  erasure_gate gate (
      .clk(clk), .rst_n(rst_n), .in_valid(in_valid), .in_syn(in_syn), .in_ers(in_ers),
      .in_ctx(in_ctx), .out_valid_q(gate_valid), .out_forney_q(gate_forney),
      .out_gamma_q(gate_gamma), .out_ers_q(gate_ers), .out_ctx_q(gate_ctx)
  );

  // both copies start in reset, later resets are free
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;

  always @* begin
    if (init) assume (!rst_n);
    if (!init) begin
      assert (gold_valid == gate_valid);
      if (gold_valid) begin
        assert (gold_forney == gate_forney);
        assert (gold_gamma == gate_gamma);
        assert (gold_ers == gate_ers);
        assert (gold_ctx == gate_ctx);
      end
    end
  end

endmodule
