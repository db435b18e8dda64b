module miter
  import crs_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input crs_marks_t        in_marks,
    input logic       [15:0] in_ers
);

  // emit_s0 is the only reader of the changed flop, so the rest of each copy is left unconnected
  logic gold_emit;
  logic gate_emit;

  runs_gold gold (
      .clk(clk),
      .rst_n(rst_n),
      .in_marks(in_marks),
      .in_ers(in_ers),
      .out_valid_q(),
      .out_ilv_q(),
      .out_cw_q(),
      .emit_s0(gold_emit)
  );

  runs_gate gate (
      .clk(clk),
      .rst_n(rst_n),
      .in_marks(in_marks),
      .in_ers(in_ers),
      .out_valid_q(),
      .out_ilv_q(),
      .out_cw_q(),
      .emit_s0(gate_emit)
  );

  // payload blocks as the front end gives them, none open after a reset
  logic start;
  logic close;
  logic abort;
  logic block_open;

  assign start = in_marks.valid && in_marks.sop && (in_marks.sop_kind == KIND_PAYLOAD);
  assign close = in_marks.valid && in_marks.eop && (in_marks.eop_kind == KIND_PAYLOAD);
  assign abort = in_marks.abort && (in_marks.abort_kind == KIND_PAYLOAD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) block_open <= 1'b0;
    else if (start || close || abort) block_open <= start;
  end

  // both copies start in reset, later resets are free
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    if (init) assume (!rst_n);
    if (close) assume (block_open);
    if (!init) assert (gold_emit == gate_emit);
  end

endmodule
