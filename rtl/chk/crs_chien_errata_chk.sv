module crs_chien_errata_chk
  import crs_pkg::*;
#(
    parameter int unsigned PAR        = 32,
    parameter int unsigned POINTS     = 3,
    parameter int unsigned ROOTS      = 2,
    parameter int unsigned SLOTS      = 4,
    parameter int unsigned ROOT_DEPTH = 32,
    parameter int unsigned LATENCY    = 33,
    parameter int unsigned GF_M       = 10
) (
    input logic                                              clk,
    // disable iff samples the asynchronous reset by design
    /* verilator lint_off SYNCASYNCNET */
    input logic                                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                              in_cw_valid,
    input crs_ers_in_t                                       in_cw_ers,
    input logic             [           ROOTS-1:0]           in_root_valid,
    input logic                                              in_root_end,
    input logic                                              prep_valid_q,
    input logic             [     $clog2(SLOTS):0]           cw_wr_q,
    input logic             [     $clog2(SLOTS):0]           cw_issue_q,
    input logic             [     $clog2(SLOTS):0]           cw_load_q,
    input logic             [     $clog2(SLOTS):0]           count_wr_q,
    input logic             [     $clog2(SLOTS):0]           count_rd_q,
    input logic             [$clog2(ROOT_DEPTH):0]           root_wr_q,
    input logic             [$clog2(ROOT_DEPTH):0]           root_rd_q,
    input logic                                              load,
    input logic                                              issue,
    input logic                                              finish,
    input logic                                              live_s0,
    input logic                                              last_s0,
    input logic             [          POINTS-1:0]           valid_s0,
    input logic             [          POINTS-1:0]           out_valid_q,
    input logic             [          POINTS-1:0]           out_erased_q,
    input logic             [          POINTS-1:0][GF_M-1:0] out_value_q,
    input logic                                              out_cw_valid_q,
    input crs_errata_fail_t                                  out_cw_fail_q
);

  // The first evaluation in Verilator can show a clock edge at time zero on the random initial
  // values, before the testbench drives any pin, so checks start after a reset seen later.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_n && ($realtime > 0)) reset_seen <= 1'b1;
  end

  localparam int unsigned SlotW = $clog2(SLOTS);
  localparam int unsigned RootW = $clog2(ROOT_DEPTH);
  localparam int unsigned Order = (1 << GF_M) - 1;

  // issue register delayed by the latency
  logic [LATENCY-1:0]             cw_line;
  logic [LATENCY-1:0][POINTS-1:0] valid_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_line    <= '0;
      valid_line <= '0;
    end else begin
      cw_line    <= {cw_line[LATENCY-2:0], live_s0 && last_s0};
      valid_line <= {valid_line[LATENCY-2:0], live_s0 ? valid_s0 : '0};
    end
  end

  // positions given for the codeword now leaving
  int unsigned positions_q;
  int unsigned positions;

  assign positions = positions_q + int'($countones(out_valid_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      positions_q <= 0;
    end else if (out_cw_valid_q) begin
      positions_q <= 0;
    end else begin
      positions_q <= positions;
    end
  end

  // runs inside the codeword and apart from each other, so the erased symbols are distinct
  int unsigned run_sum;
  logic        runs_inside;
  logic        runs_apart;

  always_comb begin
    run_sum = 0;
    runs_inside = 1'b1;
    runs_apart = 1'b1;
    for (int unsigned run = 0; run < ERS_RUNS; run++) begin
      run_sum += int'(in_cw_ers.ers.runs[run].len);
      if (in_cw_ers.ers.runs[run].len != '0
          && int'(in_cw_ers.ers.runs[run].start) + int'(in_cw_ers.ers.runs[run].len)
          > int'(in_cw_ers.n)) begin
        runs_inside = 1'b0;
      end
      for (int unsigned other = run + 1; other < ERS_RUNS; other++) begin
        if (in_cw_ers.ers.runs[run].len != '0 && in_cw_ers.ers.runs[other].len != '0
            && int'(in_cw_ers.ers.runs[run].start) < int'(in_cw_ers.ers.runs[other].start)
            + int'(in_cw_ers.ers.runs[other].len)
            && int'(in_cw_ers.ers.runs[other].start) < int'(in_cw_ers.ers.runs[run].start)
            + int'(in_cw_ers.ers.runs[run].len)) begin
          runs_apart = 1'b0;
        end
      end
    end
  end

  // inputs
  a_t_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_cw_valid |-> (in_cw_ers.t >= T_W'(1)) && (in_cw_ers.t <= T_W'(PAR / 2)));

  a_n_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_cw_valid |-> (Order >= (1 << N_W) - 1 || int'(in_cw_ers.n) <= Order)
        && int'(in_cw_ers.n) > 2 * int'(in_cw_ers.t));

  a_rho_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_cw_valid && in_cw_ers.used |-> int'(in_cw_ers.ers.rho) <= 2 * int'(in_cw_ers.t));

  a_rho_runs :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_cw_valid && in_cw_ers.used |-> int'(in_cw_ers.ers.rho) == run_sum);

  a_runs_inside :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_cw_valid && in_cw_ers.used |-> runs_inside);

  a_runs_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_cw_valid && in_cw_ers.used |-> runs_apart);

  a_roots_packed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (in_root_valid & (in_root_valid + ROOTS'(1))) == '0);

  // queues
  // an entry is held until its codeword has been issued and its rows loaded, and the load
  // of a codeword still issuing runs one ahead of the issue
  logic           load_ahead;
  logic [SlotW:0] held;

  assign load_ahead = cw_load_q == cw_issue_q + (SlotW + 1)'(1);
  assign held = load_ahead ? cw_wr_q - cw_issue_q : cw_wr_q - cw_load_q;

  a_cw_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    prep_valid_q |-> held != (SlotW + 1)'(SLOTS));

  a_count_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_root_end |-> (count_wr_q - count_rd_q) != (SlotW + 1)'(SLOTS));

  logic [RootW:0] root_level;

  assign root_level = root_wr_q - root_rd_q;

  a_root_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    int'(root_level) + int'($countones(
      in_root_valid
  )) <= int'(ROOT_DEPTH));

  a_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (load_ahead || (cw_issue_q - cw_load_q) <= (cw_wr_q - cw_load_q))
    && (!load || cw_load_q != cw_wr_q));

  a_finish_issues :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) finish |-> issue);

  // results
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_valid_q == valid_line[LATENCY-1]);

  a_cw_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_cw_valid_q == cw_line[LATENCY-1]);

  a_cw_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_cw_valid_q |=> !out_cw_valid_q);

  a_positions :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_cw_valid_q |-> positions <= PAR);

  // cover points
  logic [POINTS-1:0] zero_erasure;

  always_comb begin
    for (int unsigned point = 0; point < POINTS; point++) begin
      zero_erasure[point] = out_valid_q[point] && out_erased_q[point] && (out_value_q[point] == '0);
    end
  end

  cp_full_errata :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_cw_valid_q && positions == PAR);

  cp_zero_erasure_value :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) zero_erasure != '0);

  cp_slope_zero :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_cw_valid_q && out_cw_fail_q.slope_zero);

  cp_root_zero :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_cw_valid_q && out_cw_fail_q.root_zero);

  cp_root_erased :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_cw_valid_q && out_cw_fail_q.root_erased);

  cp_excess :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    out_cw_valid_q && out_cw_fail_q.excess);

endmodule

bind crs_chien_errata crs_chien_errata_chk #(
    .PAR       (PAR),
    .POINTS    (POINTS),
    .ROOTS     (ROOTS),
    .SLOTS     (SLOTS),
    .ROOT_DEPTH(ROOT_DEPTH),
    .LATENCY   (Latency),
    .GF_M      (GF_M)
) u_crs_chien_errata_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_cw_valid   (in_cw_valid),
    .in_cw_ers     (in_cw_ers),
    .in_root_valid (in_root_valid),
    .in_root_end   (in_root_end),
    .prep_valid_q  (prep_valid_q),
    .cw_wr_q       (cw_wr_q),
    .cw_issue_q    (cw_issue_q),
    .cw_load_q     (cw_load_q),
    .count_wr_q    (count_wr_q),
    .count_rd_q    (count_rd_q),
    .root_wr_q     (root_wr_q),
    .root_rd_q     (root_rd_q),
    .load          (load),
    .issue         (issue),
    .finish        (finish),
    .live_s0       (live_s0),
    .last_s0       (last_s0),
    .valid_s0      (valid_s0),
    .out_valid_q   (out_valid_q),
    .out_erased_q  (out_erased_q),
    .out_value_q   (out_value_q),
    .out_cw_valid_q(out_cw_valid_q),
    .out_cw_fail_q (out_cw_fail_q)
);
