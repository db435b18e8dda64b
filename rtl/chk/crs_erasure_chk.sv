module crs_erasure_chk
  import crs_pkg::*;
#(
    parameter int unsigned GF_M           = 10,
    parameter int unsigned PAR            = 32,
    parameter int unsigned ITER_PER_STAGE = 11,
    parameter int unsigned LATENCY        = 36
) (
    input logic        clk,
    // disable iff samples the asynchronous reset by design
    /* verilator lint_off SYNCASYNCNET */
    input logic        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic        in_valid,
    input crs_ers_in_t in_ers,
    input logic        out_valid_q,
    input crs_ers_t    out_ers_q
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
  localparam int unsigned Order = (1 << GF_M) - 1;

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

  // erasures as the unit passes them on
  crs_ers_t in_used;

  assign in_used = in_ers.used ? in_ers.ers : '0;

  logic     [LATENCY-1:0] valid_line;
  crs_ers_t               ers_line   [LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    ers_line[0] <= in_used;
    for (int unsigned index = 1; index < LATENCY; index++) begin
      ers_line[index] <= ers_line[index-1];
    end
  end

  // run sums, and runs inside the codeword and apart from each other
  int unsigned run_sum;
  logic        runs_inside;
  logic        runs_apart;

  always_comb begin
    run_sum = 0;
    runs_inside = 1'b1;
    runs_apart = 1'b1;
    for (int unsigned run = 0; run < ERS_RUNS; run++) begin
      run_sum += int'(in_ers.ers.runs[run].len);
      if (in_ers.ers.runs[run].len != '0
          && int'(in_ers.ers.runs[run].start) + int'(in_ers.ers.runs[run].len)
          > int'(in_ers.n)) begin
        runs_inside = 1'b0;
      end
      for (int unsigned other = run + 1; other < ERS_RUNS; other++) begin
        if (in_ers.ers.runs[run].len != '0 && in_ers.ers.runs[other].len != '0
            && int'(in_ers.ers.runs[run].start) < int'(in_ers.ers.runs[other].start)
            + int'(in_ers.ers.runs[other].len)
            && int'(in_ers.ers.runs[other].start) < int'(in_ers.ers.runs[run].start)
            + int'(in_ers.ers.runs[run].len)) begin
          runs_apart = 1'b0;
        end
      end
    end
  end

  // inputs
  a_input_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_valid |-> gap >= GapW'(ITER_PER_STAGE - 1));

  a_t_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_valid |-> (in_ers.t >= T_W'(1)) && (in_ers.t <= T_W'(PAR / 2)));

  // n within the order, which only a field narrower than the offsets can exceed
  if (Order < (1 << N_W) - 1) begin : g_n_range
    a_n_range :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      in_valid |-> int'(in_ers.n) <= Order);
  end

  a_rho_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_valid && in_ers.used |-> int'(in_ers.ers.rho) <= 2 * int'(in_ers.t));

  a_rho_runs :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_valid && in_ers.used |-> int'(in_ers.ers.rho) == run_sum);

  // distinct locators
  a_runs_inside :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      in_valid && in_ers.used |-> runs_inside);

  a_runs_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      in_valid && in_ers.used |-> runs_apart);

  // results
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid_q == valid_line[LATENCY-1]);

  a_result_ers :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid_q |-> out_ers_q == ers_line[LATENCY-1]);

  // cover points
  cp_ers_full :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      in_valid && in_ers.used && int'(in_ers.ers.rho) == 2 * int'(in_ers.t));

endmodule

bind crs_erasure crs_erasure_chk #(
    .GF_M          (GF_M),
    .PAR           (PAR),
    .ITER_PER_STAGE(ITER_PER_STAGE),
    .LATENCY       (ErsLatency)
) u_crs_erasure_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ers     (in_ers),
    .out_valid_q(out_valid_q),
    .out_ers_q  (out_ers_q)
);
