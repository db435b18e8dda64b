module crs_key_equation
  import crs_pkg::*;
#(
    parameter int unsigned GF_M        = 10,
    parameter int unsigned GF_POLY     = 32'h409,
    parameter int unsigned PAR         = 32,
    parameter int unsigned FOLD_CYCLES = CW_MIN_CYCLES,
    parameter int unsigned CTX_W       = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                       in_valid,
    input logic [  T_MAX:0][GF_M-1:0] in_lambda,
    input logic [  T_W-1:0]           in_len,
    input logic [  PAR-1:0][GF_M-1:0] in_forney,
    input logic [  T_W-1:0]           in_t,
    input logic [CTX_W-1:0]           in_ctx,

    output logic                       out_valid_q,
    output logic [  PAR-1:0][GF_M-1:0] out_omega_q,
    output logic [  T_MAX:0][GF_M-1:0] out_lambda_q,
    output logic [  T_W-1:0]           out_len_q,
    output logic [CTX_W-1:0]           out_ctx_q
);

  localparam int unsigned TCap = PAR / 2;
  localparam int unsigned Ring = TCap + 1;
  localparam int unsigned IdxW = (PAR > 1) ? $clog2(PAR) : 1;
  localparam int unsigned CellW = $clog2(FOLD_CYCLES + 1);
  localparam int unsigned CountW = (FOLD_CYCLES > 1) ? $clog2(FOLD_CYCLES) : 1;
  localparam int unsigned PairCells = (FOLD_CYCLES < PAR) ? FOLD_CYCLES : PAR;
  // read by the bound checker
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned Latency = FOLD_CYCLES + 1;
  /* verilator lint_on UNUSEDPARAM */

  if (PAR < 2 || PAR % 2 != 0 || TCap > T_MAX || FOLD_CYCLES < 1 || FOLD_CYCLES > CW_MIN_CYCLES)
  begin : g_param_check
    $error("crs_key_equation: unsupported PAR or FOLD_CYCLES");
  end

  typedef logic [GF_M-1:0] sym_t;

  // Products are grouped into runs, run r holding Lambda_i * T_(r-i) for i from 0 to r with i
  // taken modulo Ring. The Lambda ring rotates down and T shifts up, so a multiplier at fixed
  // taps walks along a run, and a run wraps from Omega_r to Omega_(r-Ring) as i passes TCap.
  typedef struct packed {
    logic                  pair;
    logic [1:0][IdxW-1:0]  run;
    logic [1:0][IdxW-1:0]  start;
    logic [1:0][CellW-1:0] cells;
  } mult_t;

  function automatic int unsigned window_count();
    int unsigned count;
    count = 0;
    for (int unsigned run = TCap - 1; run < PAR; run++) begin
      count += (run + FOLD_CYCLES) / FOLD_CYCLES;
    end
    return count;
  endfunction

  localparam int unsigned Windows = window_count();

  typedef mult_t [Windows-1:0] plan_t;

  // runs cut into windows of FOLD_CYCLES products, the short ends paired largest with smallest
  function automatic plan_t make_plan();
    plan_t                                plan;
    logic        [Windows-1:0][ IdxW-1:0] part_run;
    logic        [Windows-1:0][ IdxW-1:0] part_start;
    logic        [Windows-1:0][CellW-1:0] part_cells;
    logic        [   IdxW-1:0]            swap_run;
    logic        [   IdxW-1:0]            swap_start;
    logic        [  CellW-1:0]            swap_cells;
    int unsigned                          cells;
    int unsigned                          parts;
    int unsigned                          used;
    int                                   low;
    int                                   high;
    for (int unsigned index = 0; index < Windows; index++) begin
      plan[index] = '0;
    end
    part_run   = '0;
    part_start = '0;
    part_cells = '0;
    parts      = 0;
    used       = 0;
    for (int unsigned run = TCap - 1; run < PAR; run++) begin
      for (int unsigned start = 0; start <= run; start += FOLD_CYCLES) begin
        cells = (run + 1 - start < FOLD_CYCLES) ? run + 1 - start : FOLD_CYCLES;
        if (cells == FOLD_CYCLES) begin
          plan[used].run[0]   = IdxW'(run);
          plan[used].start[0] = IdxW'(start);
          plan[used].cells[0] = CellW'(cells);
          used++;
        end else begin
          part_run[parts]   = IdxW'(run);
          part_start[parts] = IdxW'(start);
          part_cells[parts] = CellW'(cells);
          parts++;
        end
      end
    end

    for (int unsigned pass = 0; pass + 1 < parts; pass++) begin
      for (int unsigned index = 0; index + 1 + pass < parts; index++) begin
        if (part_cells[index] < part_cells[index+1]) begin
          swap_run            = part_run[index];
          swap_start          = part_start[index];
          swap_cells          = part_cells[index];
          part_run[index]     = part_run[index+1];
          part_start[index]   = part_start[index+1];
          part_cells[index]   = part_cells[index+1];
          part_run[index+1]   = swap_run;
          part_start[index+1] = swap_start;
          part_cells[index+1] = swap_cells;
        end
      end
    end

    low  = 0;
    high = int'(parts) - 1;
    while (low <= high) begin
      plan[used].run[0]   = part_run[low];
      plan[used].start[0] = part_start[low];
      plan[used].cells[0] = part_cells[low];
      if (low < high && int'(part_cells[low]) + int'(part_cells[high]) <= int'(PairCells)) begin
        plan[used].pair     = 1'b1;
        plan[used].run[1]   = part_run[high];
        plan[used].start[1] = part_start[high];
        plan[used].cells[1] = part_cells[high];
        high--;
      end
      low++;
      used++;
    end
    return plan;
  endfunction

  function automatic int unsigned plan_size(input plan_t plan);
    int unsigned size;
    size = 0;
    for (int unsigned index = 0; index < Windows; index++) begin
      if (plan[index].cells[0] != '0) size++;
    end
    return size;
  endfunction

  localparam plan_t Plan = make_plan();
  localparam int unsigned Mults = plan_size(Plan);

  // taps of a segment, the second one starting when the first ends
  function automatic int unsigned lambda_tap(input int unsigned start, input int unsigned first);
    return (start % Ring + Ring - first % Ring) % Ring;
  endfunction

  function automatic int unsigned forney_tap(input int unsigned run, input int unsigned start,
                                             input int unsigned first);
    return run - start + first;
  endfunction

  function automatic logic [FOLD_CYCLES-1:0] second_cycles(input int unsigned first);
    logic [FOLD_CYCLES-1:0] mask;
    mask = '0;
    for (int unsigned cycle = 0; cycle < FOLD_CYCLES; cycle++) begin
      if (cycle >= first) mask[cycle] = 1'b1;
    end
    return mask;
  endfunction

  // cycles in which the product goes to each Omega coefficient
  function automatic logic [PAR-1:0][FOLD_CYCLES-1:0] hit_cycles(input mult_t entry);
    logic        [PAR-1:0][FOLD_CYCLES-1:0] hits;
    int unsigned                            first;
    int unsigned                            position;
    int unsigned                            target;
    hits = '0;
    for (int unsigned segment = 0; segment < 2; segment++) begin
      if (segment == 0 || entry.pair) begin
        first = (segment == 0) ? 0 : int'(entry.cells[0]);
        for (int unsigned step = 0; step < int'(entry.cells[segment]); step++) begin
          position = int'(entry.start[segment]) + step;
          target = int'(entry.run[segment]) - ((position >= Ring) ? Ring : 0);
          hits[target][first+step] = 1'b1;
        end
      end
    end
    return hits;
  endfunction

  // control
  logic              busy;
  logic [CountW-1:0] count;
  logic              done;

  assign done = busy && (count == CountW'(FOLD_CYCLES - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      count <= '0;
    end else begin
      if (in_valid) begin
        busy  <= 1'b1;
        count <= '0;
      end else if (busy) begin
        busy  <= !done;
        count <= count + CountW'(1);
      end
    end
  end

  // operands and accumulators
  logic [ Ring-1:0][GF_M-1:0] lambda_ring;
  logic [  PAR-1:0][GF_M-1:0] forney_line;
  logic [  PAR-1:0][GF_M-1:0] omega_acc;
  logic [  PAR-1:0][GF_M-1:0] omega_next;
  logic [  T_W-1:0]           hold_t;
  logic [  T_W-1:0]           hold_len;
  logic [CTX_W-1:0]           hold_ctx;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int unsigned coef = 0; coef < Ring; coef++) begin
        lambda_ring[coef] <= in_lambda[coef];
      end
      forney_line <= in_forney;
      omega_acc   <= '0;
      hold_t      <= in_t;
      hold_len    <= in_len;
      hold_ctx    <= in_ctx;
    end else if (busy) begin
      for (int unsigned coef = 0; coef < Ring; coef++) begin
        lambda_ring[coef] <= lambda_ring[(coef+1)%Ring];
      end
      forney_line <= {forney_line[PAR-2:0], sym_t'(0)};
      omega_acc   <= omega_next;
    end
  end

  // multipliers
  sym_t [Mults-1:0]          mult_product;
  logic [Mults-1:0][PAR-1:0] mult_hit;

  for (genvar mult = 0; mult < Mults; mult++) begin : g_mult
    localparam mult_t Entry = Plan[mult];
    localparam int unsigned Split = int'(Entry.cells[0]);
    localparam int unsigned LambdaTap0 = lambda_tap(int'(Entry.start[0]), 0);
    localparam int unsigned ForneyTap0 = forney_tap(int'(Entry.run[0]), int'(Entry.start[0]), 0);
    localparam logic [PAR-1:0][FOLD_CYCLES-1:0] Hits = hit_cycles(Entry);

    sym_t lambda_operand;
    sym_t forney_operand;

    if (Entry.pair) begin : g_pair
      localparam int unsigned LambdaTap1 = lambda_tap(int'(Entry.start[1]), Split);
      localparam int unsigned ForneyTap1 = forney_tap(
          int'(Entry.run[1]), int'(Entry.start[1]), Split
      );
      localparam logic [FOLD_CYCLES-1:0] Second = second_cycles(Split);

      assign lambda_operand = Second[count] ? lambda_ring[LambdaTap1] : lambda_ring[LambdaTap0];
      assign forney_operand = Second[count] ? forney_line[ForneyTap1] : forney_line[ForneyTap0];
    end else begin : g_single
      assign lambda_operand = lambda_ring[LambdaTap0];
      assign forney_operand = forney_line[ForneyTap0];
    end

    crs_gf_mul #(
        .GF_M   (GF_M),
        .GF_POLY(GF_POLY)
    ) u_mul (
        .in_a       (lambda_operand),
        .in_b       (forney_operand),
        .out_product(mult_product[mult])
    );

    for (genvar coef = 0; coef < PAR; coef++) begin : g_hit
      assign mult_hit[mult][coef] = Hits[coef][count];
    end
  end

  always_comb begin
    omega_next = omega_acc;
    for (int unsigned coef = 0; coef < PAR; coef++) begin
      for (int unsigned mult = 0; mult < Mults; mult++) begin
        if (mult_hit[mult][coef]) omega_next[coef] = omega_next[coef] ^ mult_product[mult];
      end
    end
  end

  // results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= done;
    end
  end

  // the ring has turned FOLD_CYCLES - 1 places when the last products are taken
  always_ff @(posedge clk) begin
    if (done) begin
      for (int unsigned coef = 0; coef < PAR; coef++) begin
        out_omega_q[coef] <= ((T_W + 1)'(coef) < {hold_t, 1'b0}) ? omega_next[coef] : '0;
      end
      out_lambda_q <= '0;
      for (int unsigned coef = 0; coef < Ring; coef++) begin
        out_lambda_q[coef] <= lambda_ring[(coef+Ring-(FOLD_CYCLES-1)%Ring)%Ring];
      end
      out_len_q <= hold_len;
      out_ctx_q <= hold_ctx;
    end
  end

endmodule
