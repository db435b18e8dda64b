module crs_chien_errata_horner
  import crs_gf_pkg::*;
#(
    parameter int unsigned GF_M    = 10,
    parameter int unsigned GF_POLY = 32'h409,
    parameter int unsigned POINTS  = 3,
    parameter int unsigned STEPS   = 16,
    parameter int unsigned ROWS    = 16
) (
    input logic clk,

    input logic                      in_live,
    input logic                      in_first,
    input logic [ROWS-1:0][GF_M-1:0] in_rows,

    input logic [STEPS-1:0]                       stage_live,
    input logic [STEPS-2:0]                       stage_first,
    // a short chain starts late and never reads the first stages
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [STEPS-1:0][POINTS-1:0][GF_M-1:0] stage_y,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [POINTS-1:0][GF_M-1:0] out_acc_q
);

  // Row k is the coefficient of y^k. Stage h adds row STEPS - h, so a chain of ROWS rows
  // starts at stage STEPS + 1 - ROWS, and stage h keeps only the rows that later stages add.
  localparam int unsigned Start = STEPS + 1 - ROWS;

  if (ROWS < 1 || ROWS > STEPS + 1 || STEPS < 2) begin : g_param_check
    $error("crs_chien_errata_horner: ROWS must lie between 1 and STEPS + 1");
  end

  typedef logic [POINTS-1:0][GF_M-1:0] acc_t;

  for (genvar stage = 0; stage <= STEPS; stage++) begin : g_stage
    localparam int unsigned Keep = (STEPS - stage < ROWS) ? STEPS - stage : ROWS;

    // verilator lint_off UNUSEDSIGNAL
    acc_t acc;
    // verilator lint_on UNUSEDSIGNAL

    // rows of the codeword now in this stage
    if (Keep > 0) begin : g_rows
      logic [Keep-1:0][GF_M-1:0] rows;

      if (stage == 0) begin : g_load
        always_ff @(posedge clk) begin
          if (in_live && in_first) begin
            rows <= in_rows[Keep-1:0];
          end
        end
      end else begin : g_pass
        always_ff @(posedge clk) begin
          if (stage_live[stage-1] && stage_first[stage-1]) begin
            rows <= g_stage[stage-1].g_rows.rows[Keep-1:0];
          end
        end
      end
    end

    if (stage == Start) begin : g_top
      if (stage == 0) begin : g_load
        // the top row is taken from the queue with the first point only, and kept for the rest
        logic [GF_M-1:0] top;
        logic [GF_M-1:0] top_row;

        assign top_row = in_first ? in_rows[ROWS-1] : top;

        always_ff @(posedge clk) begin
          if (in_live && in_first) begin
            top <= in_rows[ROWS-1];
          end
        end

        always_ff @(posedge clk) begin
          if (in_live) begin
            acc <= {POINTS{top_row}};
          end
        end
      end else begin : g_pass
        always_ff @(posedge clk) begin
          if (stage_live[stage-1]) begin
            acc <= {POINTS{g_stage[stage-1].g_rows.rows[ROWS-1]}};
          end
        end
      end
    end else if (stage > Start) begin : g_step
      acc_t step;

      always_comb begin
        for (int unsigned point = 0; point < POINTS; point++) begin
          step[point] = GF_M'(gf_mul(gf_t'(g_stage[stage-1].acc[point]),
                                     gf_t'(stage_y[stage-1][point]), GF_M, GF_POLY)) ^
              g_stage[stage-1].g_rows.rows[STEPS-stage];
        end
      end

      always_ff @(posedge clk) begin
        if (stage_live[stage-1]) begin
          acc <= step;
        end
      end
    end else begin : g_idle
      assign acc = '0;
    end
  end

  assign out_acc_q = g_stage[STEPS].acc;

endmodule
