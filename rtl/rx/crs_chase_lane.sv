module crs_chase_lane
  import crs_pkg::*;
  import crs_gf_pkg::*;
#(
    parameter  int unsigned GF_M      = 10,
    parameter  int unsigned GF_POLY   = 32'h409,
    parameter  int unsigned BEAT_SYMS = 48,
    parameter  int unsigned ETA_MAX   = 5,
    parameter  int unsigned SCORE_W   = 8,
    parameter  int unsigned T_LIMIT   = T_MAX,
    localparam int unsigned FlipW     = CONF_W + $clog2(ETA_MAX + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                           in_load,
    input logic [    T_LIMIT:0][GF_M-1:0] in_lambda,
    input logic [      T_W-1:0]           in_len,
    input logic [      T_W-1:0]           in_t,
    input logic [ERS_CNT_W-1:0]           in_rho,
    input logic                           in_active,
    input logic [    FlipW-1:0]           in_flip_score,
    input logic [  ETA_MAX-1:0]           in_pattern,

    input logic                                in_row_valid,
    input logic                                in_row_first,
    input logic                                in_row_last,
    input logic [BEAT_SYMS-1:0]                in_row_mask,
    input logic [  ETA_MAX-1:0][BEAT_SYMS-1:0] in_row_flip,
    input logic [BEAT_SYMS-1:0]                in_row_ers,
    input logic [BEAT_SYMS-1:0][   CONF_W-1:0] in_conf_s1,

    output logic               out_valid_q,
    output logic               out_ok_q,
    output logic               out_erased_q,
    output logic [SCORE_W-1:0] out_score_q
);

  localparam int unsigned W = BEAT_SYMS;
  localparam int unsigned GroupSize = 8;
  localparam int unsigned Groups = (W + GroupSize - 1) / GroupSize;
  localparam int unsigned PartCountW = $clog2(GroupSize + 1);
  localparam int unsigned PartConfW = $clog2(GroupSize * 3 + 1);
  localparam int unsigned RowCountW = $clog2(W + 1);
  localparam int unsigned RowConfW = $clog2(W * 3 + 1);
  localparam int unsigned CountW = 6;
  localparam int unsigned SumW = SCORE_W - 1;
  localparam int unsigned RoomW = T_W + 2;

  typedef logic [GF_M-1:0] sym_t;
  typedef sym_t [T_LIMIT:0] poly_t;
  typedef sym_t [GF_M-1:0] cols_t;

  typedef struct packed {
    logic [T_W-1:0]       deg;
    logic                 zero;
    logic [T_W-1:0]       len;
    logic [T_W-1:0]       t;
    logic [ERS_CNT_W-1:0] rho;
    logic                 active;
    logic [FlipW-1:0]     flip_score;
  } attr_t;

  function automatic cols_t alpha_cols(input longint exponent);
    cols_t cols;
    gf_t   column;
    column = gf_alpha_pow(exponent, GF_M, GF_POLY);
    for (int unsigned bit_idx = 0; bit_idx < GF_M; bit_idx++) begin
      cols[bit_idx] = GF_M'(column);
      column = gf_xtime(column, GF_M, GF_POLY);
    end
    return cols;
  endfunction

  function automatic sym_t mul_cols(input sym_t x, input cols_t cols);
    sym_t acc;
    acc = '0;
    for (int unsigned bit_idx = 0; bit_idx < GF_M; bit_idx++) begin
      if (x[bit_idx]) acc = acc ^ cols[bit_idx];
    end
    return acc;
  endfunction

  function automatic cols_t [T_LIMIT:0] build_step();
    cols_t [T_LIMIT:0] cols;
    for (int unsigned term = 0; term <= T_LIMIT; term++) begin
      cols[term] = alpha_cols(longint'(term) * longint'(W));
    end
    return cols;
  endfunction

  // one row further on, term k advances by alpha^(k W)
  localparam cols_t [T_LIMIT:0] RowStep = build_step();

  // locator and pass attributes
  poly_t locator_q;
  attr_t attr_q;
  attr_t attr_end_q;
  attr_t load_attr;
  logic [ETA_MAX-1:0] pattern_q;

  always_comb begin
    load_attr = '{
        deg: '0,
        zero: 1'b1,
        len: in_len,
        t: in_t,
        rho: in_rho,
        active: in_active,
        flip_score: in_flip_score
    };
    for (int unsigned term = 0; term <= T_LIMIT; term++) begin
      if (in_lambda[term] != '0) begin
        load_attr.deg  = T_W'(term);
        load_attr.zero = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_load) begin
      locator_q <= in_lambda;
    end else if (in_row_valid) begin
      for (int unsigned term = 0; term <= T_LIMIT; term++) begin
        locator_q[term] <= mul_cols(locator_q[term], RowStep[term]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attr_q     <= '0;
      attr_end_q <= '0;
      pattern_q  <= '0;
    end else begin
      if (in_load) begin
        attr_q    <= load_attr;
        pattern_q <= in_pattern;
      end
      if (in_row_valid && in_row_last) begin
        attr_end_q <= attr_q;
      end
    end
  end

  // stage 0: roots at the positions of the row
  logic [W-1:0] root;
  logic [W-1:0] flip;

  crs_chase_eval #(
      .GF_M     (GF_M),
      .GF_POLY  (GF_POLY),
      .BEAT_SYMS(W),
      .T_LIMIT  (T_LIMIT)
  ) u_eval (
      .in_coef (locator_q),
      .out_root(root)
  );

  always_comb begin
    flip = '0;
    for (int unsigned lrs = 0; lrs < ETA_MAX; lrs++) begin
      if (pattern_q[lrs]) begin
        flip = flip | in_row_flip[lrs];
      end
    end
  end

  logic         valid_s1;
  logic         first_s1;
  logic         last_s1;
  logic [W-1:0] hit_s1;
  logic [W-1:0] keep_s1;
  logic         erased_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      last_s1  <= 1'b0;
    end else begin
      valid_s1 <= in_row_valid;
      first_s1 <= in_row_first;
      last_s1  <= in_row_last;
    end
  end

  always_ff @(posedge clk) begin
    if (in_row_valid) begin
      hit_s1    <= root & in_row_mask;
      keep_s1   <= root & in_row_mask & ~flip;
      erased_s1 <= |(root & in_row_mask & in_row_ers);
    end
  end

  // stage 2: root counts and confidence sums of each group of eight
  logic [Groups-1:0][PartCountW-1:0] part_count;
  logic [Groups-1:0][ PartConfW-1:0] part_conf;

  always_comb begin
    part_count = '0;
    part_conf  = '0;
    for (int unsigned lane = 0; lane < W; lane++) begin
      part_count[lane/GroupSize] = part_count[lane/GroupSize] + PartCountW'(hit_s1[lane]);
      if (keep_s1[lane]) begin
        part_conf[lane/GroupSize] = part_conf[lane/GroupSize] + PartConfW'(in_conf_s1[lane]);
      end
    end
  end

  logic                              valid_s2;
  logic                              first_s2;
  logic                              last_s2;
  logic [Groups-1:0][PartCountW-1:0] part_count_s2;
  logic [Groups-1:0][ PartConfW-1:0] part_conf_s2;
  logic                              erased_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      first_s2 <= 1'b0;
      last_s2  <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      first_s2 <= first_s1;
      last_s2  <= last_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      part_count_s2 <= part_count;
      part_conf_s2  <= part_conf;
      erased_s2     <= erased_s1;
    end
  end

  // stage 3: row totals
  logic [RowCountW-1:0] row_count;
  logic [ RowConfW-1:0] row_conf;

  always_comb begin
    row_count = '0;
    row_conf  = '0;
    for (int unsigned group = 0; group < Groups; group++) begin
      row_count = row_count + RowCountW'(part_count_s2[group]);
      row_conf  = row_conf + RowConfW'(part_conf_s2[group]);
    end
  end

  logic                 valid_s3;
  logic                 first_s3;
  logic                 last_s3;
  logic [RowCountW-1:0] row_count_s3;
  logic [ RowConfW-1:0] row_conf_s3;
  logic                 erased_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      first_s3 <= 1'b0;
      last_s3  <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      first_s3 <= first_s2;
      last_s3  <= last_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      row_count_s3 <= row_count;
      row_conf_s3  <= row_conf;
      erased_s3    <= erased_s2;
    end
  end

  // stage 4: saturating sums over the pass
  // Only a locator of degree t or less can be valid, so a count past 63 or a
  // sum past the score range can saturate without changing any decision.
  logic [CountW-1:0] count_q;
  logic [  SumW-1:0] sum_q;
  logic              erased_q;
  logic [CountW-1:0] count_next;
  logic [  SumW-1:0] sum_next;
  logic              erased_next;

  always_comb begin
    logic [CountW:0] count_add;
    logic [  SumW:0] sum_add;
    count_add = (CountW + 1)'(first_s3 ? '0 : count_q) + (CountW + 1)'(row_count_s3);
    sum_add = (SumW + 1)'(first_s3 ? '0 : sum_q) + (SumW + 1)'(row_conf_s3);
    count_next = count_add[CountW] ? '1 : count_add[CountW-1:0];
    sum_next = sum_add[SumW] ? '1 : sum_add[SumW-1:0];
    erased_next = (!first_s3 && erased_q) || erased_s3;
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      count_q  <= count_next;
      sum_q    <= sum_next;
      erased_q <= erased_next;
    end
  end

  // candidate check with the rules of the hard decoder with erasures
  logic ok;
  logic fits;

  assign fits = (RoomW'({attr_end_q.deg, 1'b0}) + RoomW'(attr_end_q.rho)) <=
      RoomW'({attr_end_q.t, 1'b0});
  assign ok = attr_end_q.active && !attr_end_q.zero && fits &&
      (attr_end_q.deg == attr_end_q.len) && (count_next == CountW'(attr_end_q.deg)) &&
      !erased_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= valid_s3 && last_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3 && last_s3) begin
      out_ok_q     <= ok;
      out_erased_q <= attr_end_q.active && erased_next;
      out_score_q  <= SCORE_W'(sum_next) + SCORE_W'(attr_end_q.flip_score);
    end
  end

endmodule
