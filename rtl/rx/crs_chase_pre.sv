module crs_chase_pre
  import crs_pkg::*;
  import crs_gf_pkg::*;
#(
    parameter  int unsigned GF_M    = 10,
    parameter  int unsigned GF_POLY = 32'h409,
    parameter  int unsigned FCR     = 1,
    parameter  int unsigned ETA_MAX = 5,
    parameter  int unsigned PAR     = PAR_MAX,
    localparam int unsigned ColW    = $clog2(PAR)
) (
    input logic clk,
    input logic rst_n,

    input logic                         in_start,
    input logic [    N_W-1:0]           in_n,
    input logic [ETA_MAX-1:0][ N_W-1:0] in_offset,
    input logic [ETA_MAX-1:0][GF_M-1:0] in_delta,
    input logic [    PAR-1:0][GF_M-1:0] in_syn,

    output logic                         out_col_valid_q,
    output logic [   ColW-1:0]           out_col_q,
    output logic [   GF_M-1:0]           out_syn_q,
    output logic [ETA_MAX-1:0][GF_M-1:0] out_contrib_q,
    output logic                         out_done_q
);

  localparam int unsigned ExpW = N_W + 1;
  localparam int unsigned Sources = ETA_MAX + 1;
  localparam longint FcrScale = -longint'(FCR);

  typedef logic [GF_M-1:0] sym_t;

  function automatic sym_t mul(input sym_t a, input sym_t b);
    return GF_M'(gf_mul(a, b, GF_M, GF_POLY));
  endfunction

  // source 0 is the received word, at exponent n - 1; source e + 1 is LRS e
  logic [Sources-1:0][ExpW-1:0] exponent;

  always_comb begin
    exponent[0] = ExpW'(in_n) - ExpW'(1);
    for (int unsigned lrs = 0; lrs < ETA_MAX; lrs++) begin
      exponent[lrs+1] = ExpW'(in_offset[lrs]);
    end
  end

  // step alpha^-x and first factor alpha^(-FCR x) of every source
  // verilator lint_off UNUSEDSIGNAL
  // every power shares the valid of source 0
  logic [Sources-1:0] step_valid;
  // verilator lint_on UNUSEDSIGNAL
  sym_t [Sources-1:0] step_pow;
  sym_t [Sources-1:0] first_pow;

  for (genvar source = 0; source < Sources; source++) begin : g_source
    crs_chase_pow #(
        .GF_M   (GF_M),
        .GF_POLY(GF_POLY),
        .SCALE  (-longint'(1))
    ) u_step (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (in_start),
        .in_exp     (exponent[source]),
        .out_valid_q(step_valid[source]),
        .out_pow_q  (step_pow[source])
    );

    // verilator lint_off PINCONNECTEMPTY
    // every power shares the valid of source 0
    crs_chase_pow #(
        .GF_M   (GF_M),
        .GF_POLY(GF_POLY),
        .SCALE  (FcrScale)
    ) u_first (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (in_start),
        .in_exp     (exponent[source]),
        .out_valid_q(),
        .out_pow_q  (first_pow[source])
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  // power chains, one column a cycle
  logic               run_q;
  logic [   ColW-1:0] col_q;
  sym_t [Sources-1:0] chain_q;
  sym_t [Sources-1:0] step_q;
  logic               load;
  logic               last_col;

  assign load = step_valid[0];
  assign last_col = run_q && (col_q == ColW'(PAR - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      col_q <= '0;
    end else if (load) begin
      run_q <= 1'b1;
      col_q <= '0;
    end else if (run_q) begin
      run_q <= !last_col;
      col_q <= col_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      step_q     <= step_pow;
      chain_q[0] <= first_pow[0];
      for (int unsigned lrs = 0; lrs < ETA_MAX; lrs++) begin
        chain_q[lrs+1] <= mul(in_delta[lrs], first_pow[lrs+1]);
      end
    end else if (run_q) begin
      for (int unsigned source = 0; source < Sources; source++) begin
        chain_q[source] <= mul(chain_q[source], step_q[source]);
      end
    end
  end

  // scaled syndrome S_i alpha^(-(FCR + i)(n - 1)) and contributions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_col_valid_q <= 1'b0;
      out_done_q      <= 1'b0;
    end else begin
      out_col_valid_q <= run_q;
      out_done_q      <= last_col;
    end
  end

  always_ff @(posedge clk) begin
    if (run_q) begin
      out_col_q <= col_q;
      out_syn_q <= mul(in_syn[col_q], chain_q[0]);
      for (int unsigned lrs = 0; lrs < ETA_MAX; lrs++) begin
        out_contrib_q[lrs] <= chain_q[lrs+1];
      end
    end
  end

endmodule
