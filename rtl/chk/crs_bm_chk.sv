module crs_bm_chk
  import crs_pkg::*;
#(
    parameter int unsigned GF_M           = 10,
    parameter int unsigned PAR            = 32,
    parameter int unsigned ITER_PER_STAGE = 11,
    parameter int unsigned LATENCY        = 42
) (
    input logic                           clk,
    // disable iff samples the asynchronous reset by design
    /* verilator lint_off SYNCASYNCNET */
    input logic                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                           in_valid,
    input logic [      T_W-1:0]           in_t,
    input logic [ERS_CNT_W-1:0]           in_rho,
    input logic                           out_valid_q,
    // only the constant term is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [      T_MAX:0][GF_M-1:0] out_lambda_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [      T_W-1:0]           out_len_q
);

  // The first evaluation in Verilator can show a clock edge at time zero on the random initial
  // values, before the testbench drives any pin, so checks start after a reset seen later.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_n && ($realtime > 0)) reset_seen <= 1'b1;
  end

  localparam int unsigned GapW = $clog2(ITER_PER_STAGE + 1);

  // cycles since the last input, saturating
  logic [GapW-1:0] gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap <= GapW'(ITER_PER_STAGE);
    end else if (in_valid) begin
      gap <= '0;
    end else if (gap != GapW'(ITER_PER_STAGE)) begin
      gap <= gap + GapW'(1);
    end
  end

  // inputs delayed by the latency
  logic [LATENCY-1:0]                valid_line;
  logic [LATENCY-1:0][      T_W-1:0] t_line;
  logic [LATENCY-1:0][ERS_CNT_W-1:0] rho_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    t_line   <= {t_line[LATENCY-2:0], in_t};
    rho_line <= {rho_line[LATENCY-2:0], in_rho};
  end

  // inputs
  a_t_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_valid |-> (in_t >= T_W'(1)) && (in_t <= T_W'(PAR / 2)));

  a_rho_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_valid |-> 32'(in_rho) <= 32'({in_t, 1'b0}));

  a_input_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_valid |-> gap >= GapW'(ITER_PER_STAGE - 1));

  // results
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid_q == valid_line[LATENCY-1]);

  a_len_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_valid_q |-> 32'(out_len_q) + 32'(rho_line[LATENCY-1]) <= 32'({t_line[LATENCY-1], 1'b0}));

  a_lambda_scale :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid_q |-> out_lambda_q[0] != '0);

endmodule

bind crs_bm crs_bm_chk #(
    .GF_M          (GF_M),
    .PAR           (PAR),
    .ITER_PER_STAGE(ITER_PER_STAGE),
    .LATENCY       (BmLatency)
) u_crs_bm_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_t        (in_t),
    .in_rho      (in_rho),
    .out_valid_q (out_valid_q),
    .out_lambda_q(out_lambda_q),
    .out_len_q   (out_len_q)
);
