module crs_chien_compact
  import crs_pkg::*;
#(
    parameter  int unsigned GF_M      = 10,
    parameter  int unsigned BEAT_SYMS = 48,
    parameter  int unsigned META_W    = 1,
    localparam int unsigned SplitW    = $clog2(BEAT_SYMS + 1),
    localparam int unsigned LaneW     = $clog2(BEAT_SYMS),
    // a row holds the roots of at most two codewords
    localparam int unsigned RecMax    = (BEAT_SYMS < 2 * T_MAX) ? BEAT_SYMS : 2 * T_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic                           in_live,
    input logic [BEAT_SYMS-1:0]           in_close_mask,
    input logic [BEAT_SYMS-1:0]           in_open_mask,
    input logic [BEAT_SYMS-1:0][GF_M-1:0] in_even,
    input logic [BEAT_SYMS-1:0][GF_M-1:0] in_odd,
    input logic [BEAT_SYMS-1:0][GF_M-1:0] in_omega,
    input logic [   SplitW-1:0]           in_split,
    input logic [   META_W-1:0]           in_meta,

    output logic                         out_live_q,
    output logic [SplitW-1:0]            out_count_q,
    output logic [SplitW-1:0]            out_close_count_q,
    output logic [SplitW-1:0]            out_open_count_q,
    output logic [RecMax-1:0][ GF_M-1:0] out_omega_q,
    output logic [RecMax-1:0][ GF_M-1:0] out_odd_q,
    output logic [RecMax-1:0][LaneW-1:0] out_lane_q,
    output logic [SplitW-1:0]            out_split_q,
    output logic [META_W-1:0]            out_meta_q
);

  localparam int unsigned W = BEAT_SYMS;
  localparam int unsigned Levels = $clog2(W);
  localparam int unsigned LevelsFirst = Levels / 2;
  localparam int unsigned CountW = SplitW;

  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    logic             valid;
    count_t           skip;
    logic [GF_M-1:0]  omega;
    logic [GF_M-1:0]  odd;
    logic [LaneW-1:0] lane;
  } element_t;

  // roots, where the even and odd halves of Lambda(X^-1) agree
  logic [W-1:0] root;

  always_comb begin
    for (int unsigned lane = 0; lane < W; lane++) begin
      root[lane] = in_live && (in_close_mask[lane] || in_open_mask[lane]) &&
          (in_even[lane] == in_odd[lane]);
    end
  end

  logic                        live_s2;
  logic [     W-1:0]           root_s2;
  logic [     W-1:0][GF_M-1:0] omega_s2;
  logic [     W-1:0][GF_M-1:0] odd_s2;
  logic [SplitW-1:0]           split_s2;
  logic [META_W-1:0]           meta_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s2 <= 1'b0;
      root_s2 <= '0;
    end else begin
      live_s2 <= in_live;
      root_s2 <= root;
    end
  end

  always_ff @(posedge clk) begin
    if (in_live) begin
      omega_s2 <= in_omega;
      odd_s2   <= in_odd;
      split_s2 <= in_split;
      meta_s2  <= in_meta;
    end
  end

  // lanes without a root up to each lane, a prefix sum over two stages
  count_t [W-1:0] skip_low;

  always_comb begin
    count_t [W-1:0] level_sum;
    for (int unsigned lane = 0; lane < W; lane++) begin
      level_sum[lane] = count_t'(!root_s2[lane]);
    end
    for (int unsigned level = 0; level < LevelsFirst; level++) begin
      for (int unsigned lane = W - 1; lane >= (1 << level); lane--) begin
        level_sum[lane] = level_sum[lane] + level_sum[lane-(1<<level)];
      end
    end
    skip_low = level_sum;
  end

  logic                          live_s3;
  logic   [     W-1:0]           root_s3;
  count_t [     W-1:0]           skip_s3;
  logic   [     W-1:0][GF_M-1:0] omega_s3;
  logic   [     W-1:0][GF_M-1:0] odd_s3;
  logic   [SplitW-1:0]           split_s3;
  logic   [META_W-1:0]           meta_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s3 <= 1'b0;
      root_s3 <= '0;
    end else begin
      live_s3 <= live_s2;
      root_s3 <= root_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (live_s2) begin
      skip_s3  <= skip_low;
      omega_s3 <= omega_s2;
      odd_s3   <= odd_s2;
      split_s3 <= split_s2;
      meta_s3  <= meta_s2;
    end
  end

  count_t [W-1:0] skip_full;

  always_comb begin
    count_t [W-1:0] level_sum;
    level_sum = skip_s3;
    for (int unsigned level = LevelsFirst; level < Levels; level++) begin
      for (int unsigned lane = W - 1; lane >= (1 << level); lane--) begin
        level_sum[lane] = level_sum[lane] + level_sum[lane-(1<<level)];
      end
    end
    skip_full = level_sum;
  end

  logic                          live_s4;
  logic   [     W-1:0]           root_s4;
  count_t [     W-1:0]           skip_s4;
  logic   [     W-1:0][GF_M-1:0] omega_s4;
  logic   [     W-1:0][GF_M-1:0] odd_s4;
  logic   [SplitW-1:0]           split_s4;
  logic   [META_W-1:0]           meta_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s4 <= 1'b0;
      root_s4 <= '0;
    end else begin
      live_s4 <= live_s3;
      root_s4 <= root_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (live_s3) begin
      skip_s4  <= skip_full;
      omega_s4 <= omega_s3;
      odd_s4   <= odd_s3;
      split_s4 <= split_s3;
      meta_s4  <= meta_s3;
    end
  end

  // root counts of the row and of the lanes below the split
  count_t count;
  count_t close_count;

  assign count = count_t'(W) - skip_s4[W-1];

  always_comb begin
    close_count = '0;
    if (split_s4 != '0) begin
      close_count = count_t'(split_s4) - skip_s4[split_s4-1];
    end
  end

  // each root moves down by the number of lanes without a root below it, one bit of
  // that distance per level and low bit first, so moves never collide and keep lane order
  element_t [W-1:0] packed_element;

  always_comb begin
    element_t [W-1:0] level_element;
    element_t [W-1:0] next_element;
    for (int unsigned lane = 0; lane < W; lane++) begin
      level_element[lane] = '{
          valid: root_s4[lane],
          skip: skip_s4[lane],
          omega: omega_s4[lane],
          odd: odd_s4[lane],
          lane: LaneW'(lane)
      };
    end
    for (int unsigned level = 0; level < Levels; level++) begin
      for (int unsigned lane = 0; lane < W; lane++) begin
        element_t above;
        above = (lane + (1 << level) < W) ? level_element[lane+(1<<level)] : '0;
        next_element[lane] = '0;
        if (level_element[lane].valid && !level_element[lane].skip[level]) begin
          next_element[lane] = level_element[lane];
        end
        if (above.valid && above.skip[level]) begin
          next_element[lane] = above;
        end
      end
      level_element = next_element;
    end
    packed_element = level_element;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_live_q <= 1'b0;
    end else begin
      out_live_q <= live_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (live_s4) begin
      out_count_q       <= count;
      out_close_count_q <= close_count;
      out_open_count_q  <= count - close_count;
      out_split_q       <= split_s4;
      out_meta_q        <= meta_s4;
      for (int unsigned index = 0; index < RecMax; index++) begin
        out_omega_q[index] <= packed_element[index].omega;
        out_odd_q[index]   <= packed_element[index].odd;
        out_lane_q[index]  <= packed_element[index].lane;
      end
    end
  end

endmodule
