module crs_syndrome
  import crs_pkg::*;
  import crs_gf_pkg::*;
#(
    parameter  int unsigned GF_M      = 10,
    parameter  int unsigned BEAT_SYMS = 48,
    parameter  int unsigned PAR       = 32,
    parameter  int unsigned GF_POLY   = 32'h409,
    parameter  int unsigned FCR       = 1,
    parameter  int unsigned CTX_W     = 1,
    localparam int unsigned SymsW     = BEAT_SYMS * GF_M
) (
    input logic clk,
    input logic rst_n,

    input logic             in_valid,
    input logic [SymsW-1:0] in_sym,
    input logic             in_sop,
    input logic [IDX_W-1:0] in_sop_idx,
    input logic             in_eop,
    input logic [IDX_W-1:0] in_eop_idx,
    input logic             in_abort,
    input logic [CTX_W-1:0] in_ctx,

    output logic                       out_valid_q,
    output logic [  PAR-1:0][GF_M-1:0] out_syn_q,
    output logic [CTX_W-1:0]           out_ctx_q
);

  // closing sums are aligned in three stages, one radix-4 digit of the shift each
  localparam int unsigned DigitW = 2;
  localparam int unsigned Digits = 3;
  localparam int unsigned DigitValues = 1 << DigitW;
  localparam int unsigned ShiftW = DigitW * Digits;

  typedef logic [GF_M-1:0] sym_t;
  typedef logic [GF_M-1:0][GF_M-1:0] cmat_t;
  typedef cmat_t [DigitValues-1:0] cmat_set_t;
  typedef logic [BEAT_SYMS-1:0] lanes_t;
  typedef lanes_t planes_t[GF_M];
  typedef lanes_t [GF_M-1:0][GF_M-1:0] plane_map_t;
  typedef logic [ShiftW-1:0] shift_t;

  if (BEAT_SYMS > (1 << ShiftW) || BEAT_SYMS > (1 << IDX_W)) begin : g_beat_check
    $error("crs_syndrome: BEAT_SYMS too large for the alignment stages");
  end

  // row r of a constant multiplier holds the input bits that feed output bit r
  function automatic cmat_t const_matrix(input gf_t factor);
    gf_t   column;
    cmat_t matrix;
    column = factor;
    for (int unsigned col = 0; col < GF_M; col++) begin
      for (int unsigned row = 0; row < GF_M; row++) begin
        matrix[row][col] = column[row];
      end
      column = gf_xtime(column, GF_M, GF_POLY);
    end
    return matrix;
  endfunction

  // multipliers by root^(-value * 4^digit) for every digit value
  function automatic cmat_set_t align_matrices(input longint root, input int unsigned digit);
    cmat_set_t matrices;
    for (int unsigned value = 0; value < DigitValues; value++) begin
      matrices[value] = const_matrix(
          gf_alpha_pow(-root * longint'(value) * (longint'(1) << (DigitW * digit)), GF_M, GF_POLY));
    end
    return matrices;
  endfunction

  // lane products as bit planes: bit `row` of all lane products is the sum
  // over input planes `col` gated by map[row][col]
  function automatic plane_map_t lane_map(input longint root);
    gf_t        step;
    gf_t        factor;
    gf_t        column;
    plane_map_t map;
    step   = gf_alpha_pow(root, GF_M, GF_POLY);
    factor = gf_t'(1);
    for (int lane = BEAT_SYMS - 1; lane >= 0; lane--) begin
      column = factor;
      for (int unsigned col = 0; col < GF_M; col++) begin
        for (int unsigned row = 0; row < GF_M; row++) begin
          map[row][col][lane] = column[row];
        end
        column = gf_xtime(column, GF_M, GF_POLY);
      end
      factor = gf_mul(factor, step, GF_M, GF_POLY);
    end
    return map;
  endfunction

  function automatic sym_t cmul(input sym_t value, input cmat_t matrix);
    sym_t product;
    for (int unsigned row = 0; row < GF_M; row++) begin
      product[row] = ^(value & matrix[row]);
    end
    return product;
  endfunction

  function automatic sym_t align_step(input sym_t value, input logic [DigitW-1:0] digit,
                                      input cmat_set_t matrices);
    sym_t products[DigitValues];
    for (int unsigned choice = 0; choice < DigitValues; choice++) begin
      products[choice] = cmul(value, matrices[choice]);
    end
    return products[digit];
  endfunction

  function automatic planes_t lane_products(input planes_t sym_planes, input plane_map_t map);
    planes_t products;
    for (int unsigned row = 0; row < GF_M; row++) begin
      products[row] = '0;
      for (int unsigned col = 0; col < GF_M; col++) begin
        products[row] = products[row] ^ (sym_planes[col] & map[row][col]);
      end
    end
    return products;
  endfunction

  function automatic sym_t masked_sum(input planes_t products, input lanes_t mask);
    sym_t sum;
    for (int unsigned row = 0; row < GF_M; row++) begin
      sum[row] = ^(products[row] & mask);
    end
    return sum;
  endfunction

  // beat decode
  logic               cw_open_s1;
  logic               short_cw_s0;
  logic               close_old_s0;
  logic               start_s0;
  logic               emit_s0;
  logic   [IDX_W-1:0] close_hi_s0;
  logic   [IDX_W-1:0] close_lo_s0;
  lanes_t             close_mask_s0;
  lanes_t             open_mask_s0;
  shift_t             shift_s0;

  assign short_cw_s0 = in_sop && in_eop && (in_eop_idx >= in_sop_idx);
  assign close_old_s0 = in_eop && !short_cw_s0;
  assign start_s0 = in_valid && in_sop && !short_cw_s0;
  // an end with no open codeword gives no result
  assign emit_s0 = in_valid && (short_cw_s0 || (close_old_s0 && cw_open_s1));
  assign close_hi_s0 = in_eop ? in_eop_idx : IDX_W'(BEAT_SYMS - 1);
  assign close_lo_s0 = short_cw_s0 ? in_sop_idx : '0;
  assign shift_s0 = shift_t'(IDX_W'(BEAT_SYMS - 1) - in_eop_idx);

  always_comb begin
    for (int unsigned lane = 0; lane < BEAT_SYMS; lane++) begin
      close_mask_s0[lane] = (IDX_W'(lane) <= close_hi_s0) && (IDX_W'(lane) >= close_lo_s0);
      open_mask_s0[lane]  = IDX_W'(lane) >= in_sop_idx;
    end
  end

  // stage 1: input registers, symbols stored as bit planes
  logic                valid_s1;
  logic                start_s1;
  logic                short_cw_s1;
  logic                emit_s1;
  planes_t             sym_s1;
  lanes_t              close_mask_s1;
  lanes_t              open_mask_s1;
  shift_t              shift_s1;
  logic    [CTX_W-1:0] ctx_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_open_s1  <= 1'b0;
      valid_s1    <= 1'b0;
      start_s1    <= 1'b0;
      short_cw_s1 <= 1'b0;
      emit_s1     <= 1'b0;
    end else begin
      if (start_s0 || in_abort || (in_valid && close_old_s0)) begin
        cw_open_s1 <= start_s0;
      end
      valid_s1    <= in_valid;
      start_s1    <= start_s0;
      short_cw_s1 <= in_valid && short_cw_s0;
      emit_s1     <= emit_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int unsigned lane = 0; lane < BEAT_SYMS; lane++) begin
        for (int unsigned bit_idx = 0; bit_idx < GF_M; bit_idx++) begin
          sym_s1[bit_idx][lane] <= in_sym[lane*GF_M+bit_idx];
        end
      end
      close_mask_s1 <= close_mask_s0;
      open_mask_s1  <= open_mask_s0;
    end
    if (emit_s0) begin
      shift_s1 <= shift_s0;
      ctx_s1   <= in_ctx;
    end
  end

  // per-root datapath
  sym_t                       close_part_s1[PAR];
  sym_t                       open_part_s1 [PAR];
  sym_t                       close_sum_s2 [PAR];
  sym_t                       align_s3     [PAR];
  sym_t                       align_s4     [PAR];
  sym_t                       align_s5     [PAR];

  logic                       valid_s2;
  logic                       start_s2;
  logic                       short_cw_s2;
  logic                       emit_s2;
  sym_t                       close_part_s2[PAR];
  sym_t                       open_part_s2 [PAR];
  shift_t                     shift_s2;
  logic   [        CTX_W-1:0] ctx_s2;

  logic                       emit_s3;
  sym_t                       acc_s3       [PAR];
  sym_t                       close_s3     [PAR];
  shift_t                     shift_s3;
  logic   [        CTX_W-1:0] ctx_s3;

  logic                       emit_s4;
  sym_t                       syn_s4       [PAR];
  logic   [  ShiftW-1:DigitW] shift_s4;
  logic   [        CTX_W-1:0] ctx_s4;

  logic                       emit_s5;
  sym_t                       syn_s5       [PAR];
  logic   [ShiftW-1:2*DigitW] shift_s5;
  logic   [        CTX_W-1:0] ctx_s5;

  for (genvar root = 0; root < PAR; root++) begin : g_root
    localparam longint Exponent = longint'(FCR) + longint'(root);
    localparam plane_map_t LaneMap = lane_map(Exponent);
    localparam cmat_t StepMatrix = const_matrix(
        gf_alpha_pow(Exponent * longint'(BEAT_SYMS), GF_M, GF_POLY)
    );
    localparam cmat_set_t Align0 = align_matrices(Exponent, 0);
    localparam cmat_set_t Align1 = align_matrices(Exponent, 1);
    localparam cmat_set_t Align2 = align_matrices(Exponent, 2);

    planes_t lane_prod_s1;

    // beat sums
    assign lane_prod_s1 = lane_products(sym_s1, LaneMap);
    assign close_part_s1[root] = masked_sum(lane_prod_s1, close_mask_s1);
    assign open_part_s1[root] = masked_sum(lane_prod_s1, open_mask_s1);

    // running sum, empty for a codeword that opens in the closing beat
    assign close_sum_s2[root] = (short_cw_s2 ? '0 : cmul(
        acc_s3[root], StepMatrix
    )) ^ close_part_s2[root];

    // alignment to the last symbol
    assign align_s3[root] = align_step(close_s3[root], shift_s3[DigitW-1:0], Align0);
    assign align_s4[root] = align_step(syn_s4[root], shift_s4[2*DigitW-1:DigitW], Align1);
    assign align_s5[root] = align_step(syn_s5[root], shift_s5[3*DigitW-1:2*DigitW], Align2);
  end

  // stage 2: beat sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2    <= 1'b0;
      start_s2    <= 1'b0;
      short_cw_s2 <= 1'b0;
      emit_s2     <= 1'b0;
    end else begin
      valid_s2    <= valid_s1;
      start_s2    <= start_s1;
      short_cw_s2 <= short_cw_s1;
      emit_s2     <= emit_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      close_part_s2 <= close_part_s1;
      open_part_s2  <= open_part_s1;
    end
    if (emit_s1) begin
      shift_s2 <= shift_s1;
      ctx_s2   <= ctx_s1;
    end
  end

  // stage 3: running sums, a start reloads the accumulator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_s3 <= 1'b0;
    end else begin
      emit_s3 <= emit_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      acc_s3 <= start_s2 ? open_part_s2 : close_sum_s2;
    end
    if (emit_s2) begin
      close_s3 <= close_sum_s2;
      shift_s3 <= shift_s2;
      ctx_s3   <= ctx_s2;
    end
  end

  // stages 4 to 6: alignment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_s4     <= 1'b0;
      emit_s5     <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      emit_s4     <= emit_s3;
      emit_s5     <= emit_s4;
      out_valid_q <= emit_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_s3) begin
      syn_s4   <= align_s3;
      shift_s4 <= shift_s3[ShiftW-1:DigitW];
      ctx_s4   <= ctx_s3;
    end
    if (emit_s4) begin
      syn_s5   <= align_s4;
      shift_s5 <= shift_s4[ShiftW-1:2*DigitW];
      ctx_s5   <= ctx_s4;
    end
    if (emit_s5) begin
      for (int unsigned root = 0; root < PAR; root++) begin
        out_syn_q[root] <= align_s5[root];
      end
      out_ctx_q <= ctx_s5;
    end
  end

endmodule
