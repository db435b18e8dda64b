module crs_chien_compact
  import crs_pkg::*;
#(
    parameter  int unsigned BEAT_SYMS = 48,
    parameter  int unsigned META_W    = 1,
    localparam int unsigned SplitW    = $clog2(BEAT_SYMS + 1),
    localparam int unsigned LaneW     = $clog2(BEAT_SYMS)
) (
    input logic clk,
    input logic rst_n,

    input logic                 in_live,
    input logic [BEAT_SYMS-1:0] in_root,
    input logic [   SplitW-1:0] in_split,
    input logic [    ILV_W-1:0] in_close_ilv,
    input logic [    ILV_W-1:0] in_open_ilv,
    input logic [   META_W-1:0] in_meta,

    output logic                             out_live_q,
    output logic [   SplitW-1:0]             out_count_q,
    output logic [  ILV_MAX-1:0][SplitW-1:0] out_close_count_q,
    output logic [  ILV_MAX-1:0][SplitW-1:0] out_open_count_q,
    output logic [BEAT_SYMS-1:0][ LaneW-1:0] out_lane_q,
    output logic [   SplitW-1:0]             out_split_q,
    output logic [   META_W-1:0]             out_meta_q
);

  localparam int unsigned W = BEAT_SYMS;
  localparam int unsigned Levels = $clog2(W);
  localparam int unsigned LevelsFirst = Levels / 2;
  localparam int unsigned CountW = SplitW;
  localparam int unsigned Classes = 2 * ILV_MAX;
  localparam int unsigned GroupW = 8;
  localparam int unsigned Groups = (W + GroupW - 1) / GroupW;
  localparam int unsigned GroupCountW = $clog2(GroupW + 1);

  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    logic             valid;
    count_t           skip;
    logic [LaneW-1:0] lane;
  } element_t;

  // roots of a row that carries a block
  logic [W-1:0] root;

  assign root = in_live ? in_root : '0;

  // lane classes, closing block phases first, then opening block phases
  logic [Classes-1:0][W-1:0] lane_class;

  always_comb begin
    logic [SLOT_W-1:0] phase;
    for (int unsigned lane = 0; lane < W; lane++) begin
      for (int unsigned index = 0; index < Classes; index++) begin
        lane_class[index][lane] = 1'b0;
      end
      if (SplitW'(lane) < in_split) begin
        phase = SLOT_W'(lane) & SLOT_W'(ilv_depth(in_close_ilv) - 1'b1);
        lane_class[phase][lane] = 1'b1;
      end else begin
        phase = SLOT_W'(lane) & SLOT_W'(ilv_depth(in_open_ilv) - 1'b1);
        lane_class[ILV_MAX+32'(phase)][lane] = 1'b1;
      end
    end
  end

  logic                      live_s2;
  logic [      W-1:0]        root_s2;
  logic [ SplitW-1:0]        split_s2;
  logic [ META_W-1:0]        meta_s2;
  logic [Classes-1:0][W-1:0] class_s2;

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
      split_s2 <= in_split;
      meta_s2  <= in_meta;
      class_s2 <= lane_class;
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

  logic live_s3;

  // roots of each class, by groups of lanes and then over the groups
  logic [Classes-1:0][Groups-1:0][GroupCountW-1:0] group_count;

  always_comb begin
    for (int unsigned index = 0; index < Classes; index++) begin
      for (int unsigned group = 0; group < Groups; group++) begin
        group_count[index][group] = '0;
        for (
            int unsigned lane = group * GroupW; lane < (group + 1) * GroupW && lane < W; lane++
        ) begin
          group_count[index][group] = group_count[index][group] +
              GroupCountW'(root_s2[lane] && class_s2[index][lane]);
        end
      end
    end
  end

  logic [Classes-1:0][Groups-1:0][GroupCountW-1:0] group_count_s3;
  logic [Classes-1:0][CountW-1:0] class_count;
  logic [Classes-1:0][CountW-1:0] class_count_s4;

  always_ff @(posedge clk) begin
    if (live_s2) begin
      group_count_s3 <= group_count;
    end
    if (live_s3) begin
      class_count_s4 <= class_count;
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < Classes; index++) begin
      class_count[index] = '0;
      for (int unsigned group = 0; group < Groups; group++) begin
        class_count[index] = class_count[index] + CountW'(group_count_s3[index][group]);
      end
    end
  end

  logic   [     W-1:0] root_s3;
  count_t [     W-1:0] skip_s3;
  logic   [SplitW-1:0] split_s3;
  logic   [META_W-1:0] meta_s3;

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

  logic                live_s4;
  logic   [     W-1:0] root_s4;
  count_t [     W-1:0] skip_s4;
  logic   [SplitW-1:0] split_s4;
  logic   [META_W-1:0] meta_s4;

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
      split_s4 <= split_s3;
      meta_s4  <= meta_s3;
    end
  end

  // root count of the row
  count_t count;

  assign count = count_t'(W) - skip_s4[W-1];

  // each root moves down by the number of lanes without a root below it, one bit of
  // that distance per level and low bit first, so moves never collide and keep lane order
  element_t [W-1:0] packed_element;

  always_comb begin
    element_t [W-1:0] level_element;
    element_t [W-1:0] next_element;
    for (int unsigned lane = 0; lane < W; lane++) begin
      level_element[lane] = '{valid: root_s4[lane], skip: skip_s4[lane], lane: LaneW'(lane)};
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
      out_count_q <= count;
      out_split_q <= split_s4;
      out_meta_q  <= meta_s4;
      for (int unsigned phase = 0; phase < ILV_MAX; phase++) begin
        out_close_count_q[phase] <= class_count_s4[phase];
        out_open_count_q[phase]  <= class_count_s4[ILV_MAX+phase];
      end
      for (int unsigned index = 0; index < W; index++) begin
        out_lane_q[index] <= packed_element[index].lane;
      end
    end
  end

endmodule
