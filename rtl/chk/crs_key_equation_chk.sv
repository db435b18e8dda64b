module crs_key_equation_chk
  import crs_pkg::*;
#(
    parameter int unsigned GF_M        = 10,
    parameter int unsigned PAR         = 32,
    parameter int unsigned FOLD_CYCLES = CW_MIN_CYCLES,
    parameter int unsigned LATENCY     = 12
) (
    input logic                     clk,
    // disable iff samples the asynchronous reset by design
    /* verilator lint_off SYNCASYNCNET */
    input logic                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                     in_valid,
    input logic [T_W-1:0]           in_t,
    input logic                     out_valid_q,
    input logic [PAR-1:0][GF_M-1:0] out_omega_q,
    input logic [T_MAX:0][GF_M-1:0] out_lambda_q
);

  // The first evaluation in Verilator can show a clock edge at time zero on the random initial
  // values, before the testbench drives any pin, so checks start after a reset seen later.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_n && ($realtime > 0)) reset_seen <= 1'b1;
  end

  localparam int unsigned GapW = $clog2(FOLD_CYCLES + 1);
  localparam int unsigned DegW = $clog2(T_MAX + 1);

  // cycles since the last input, saturating
  logic [GapW-1:0] gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap <= GapW'(FOLD_CYCLES);
    end else if (in_valid) begin
      gap <= '0;
    end else if (gap != GapW'(FOLD_CYCLES)) begin
      gap <= gap + GapW'(1);
    end
  end

  // inputs delayed by the latency
  logic [LATENCY-1:0]          valid_line;
  logic [LATENCY-1:0][T_W-1:0] t_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    t_line <= {t_line[LATENCY-2:0], in_t};
  end

  // result checks
  logic [ PAR-1:0] omega_high;
  logic [DegW-1:0] lambda_degree;

  always_comb begin
    for (int unsigned coef = 0; coef < PAR; coef++) begin
      omega_high[coef] = ((T_W + 1)'(coef) >= {t_line[LATENCY-1], 1'b0})
          && (out_omega_q[coef] != '0);
    end
    lambda_degree = '0;
    for (int unsigned coef = 0; coef <= T_MAX; coef++) begin
      if (out_lambda_q[coef] != '0) lambda_degree = DegW'(coef);
    end
  end

  // inputs
  a_t_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_valid |-> (in_t >= T_W'(1)) && (in_t <= T_W'(PAR / 2)));

  a_input_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_valid |-> gap >= GapW'(FOLD_CYCLES - 1));

  // results
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid_q == valid_line[LATENCY-1]);

  a_omega_above_2t :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid_q |-> omega_high == '0);

  // cover points
  cp_t16_degree8 :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid_q && t_line[LATENCY-1] == T_W'(16) && lambda_degree == DegW'(8));

endmodule

bind crs_key_equation crs_key_equation_chk #(
    .GF_M       (GF_M),
    .PAR        (PAR),
    .FOLD_CYCLES(FOLD_CYCLES),
    .LATENCY    (Latency)
) u_crs_key_equation_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_t        (in_t),
    .out_valid_q (out_valid_q),
    .out_omega_q (out_omega_q),
    .out_lambda_q(out_lambda_q)
);
