module crs_delay_buffer_fv
  import crs_pkg::*;
#(
    parameter int unsigned LATENCY = 6
) (
    input logic             clk,
    input logic             in_valid,
    input logic             in_sop,
    input logic             in_eop,
    input logic             in_mark_err,
    input logic [IDX_W-1:0] in_idx,
    input logic [      1:0] in_hard,
    input logic [      1:0] in_conf,
    input logic             track
);

  logic                   rst_n;
  logic                   init_q = 1'b1;
  logic       [ROW_W-1:0] row_q;
  crs_marks_t             marks;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // row number counts cycles from any start
  logic [ROW_W-1:0] row_base;

  always_ff @(posedge clk) row_base <= row_base;

  always_ff @(posedge clk) begin
    if (init_q) row_q <= row_base + 1'b1;
    else row_q <= row_q + 1'b1;
  end

  always_comb begin
    marks          = '0;
    marks.mark_err = in_mark_err;
    marks.row      = init_q ? row_base : row_q;
    marks.valid    = in_valid;
    marks.sop      = in_sop;
    marks.eop      = in_eop;
    marks.sop_idx  = in_idx;
  end

  crs_row_side_t in_side;

  always_comb begin
    in_side          = '0;
    in_side.mark_err = in_mark_err;
    in_side.valid    = in_valid;
    in_side.sop      = in_sop;
    in_side.sop_idx  = in_idx;
    in_side.eop      = in_eop;
  end

  logic                      out_valid;
  logic          [ROW_W-1:0] out_row;
  crs_row_side_t             out_side;
  logic          [      1:0] out_hard;

  crs_delay_buffer #(
      .GF_M     (2),
      .BEAT_SYMS(1),
      .LATENCY  (LATENCY)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .front_delay_marks_q   (marks),
      .front_delay_hard_q    (in_hard),
      .front_delay_conf_q    (in_conf),
      .delay_out_valid_q     (out_valid),
      .delay_out_row_q       (out_row),
      .delay_out_side_q      (out_side),
      .delay_out_hard_q      (out_hard),
      .chase_delay_rd_valid  (1'b0),
      .chase_delay_rd_row    ('0),
      .delay_chase_rd_ready_q(),
      .delay_chase_rd_valid_q(),
      .delay_chase_rd_conf_q (),
      .delay_chase_rd_side_q ()
  );

  // one tagged row
  logic                      tag_armed_q;
  logic                      tag_done_q;
  logic          [      3:0] tag_age_q;
  logic          [ROW_W-1:0] tag_row_q;
  logic          [      1:0] tag_hard_q;
  crs_row_side_t             tag_side_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      tag_armed_q <= 1'b0;
      tag_done_q  <= 1'b0;
      tag_age_q   <= '0;
    end else if (track && !tag_armed_q && !tag_done_q) begin
      tag_armed_q <= 1'b1;
      tag_age_q   <= 4'd1;
      tag_row_q   <= marks.row;
      tag_hard_q  <= in_hard;
      tag_side_q  <= in_side;
    end else if (tag_armed_q) begin
      tag_age_q <= tag_age_q + 1'b1;
      if (tag_age_q == 4'(LATENCY)) begin
        tag_armed_q <= 1'b0;
        tag_done_q  <= 1'b1;
      end
    end
  end

  always_comb begin
    if (tag_armed_q) assume (tag_age_q <= 4'(LATENCY));
  end

  // cycles since reset, saturating
  logic [3:0] since_q;

  always_ff @(posedge clk) begin
    if (init_q) since_q <= '0;
    else if (since_q != 4'(LATENCY)) since_q <= since_q + 1'b1;
  end

  logic [ROW_W-1:0] out_row_prev_q;
  logic             out_valid_prev_q;

  always_ff @(posedge clk) begin
    out_row_prev_q   <= out_row;
    out_valid_prev_q <= out_valid && rst_n;
  end

  always_comb begin
    if (rst_n) begin
      assert (out_valid == (since_q == 4'(LATENCY)));
      if (out_valid && out_valid_prev_q) assert (out_row == out_row_prev_q + 1'b1);
      if (tag_armed_q && tag_age_q == 4'(LATENCY)) begin
        assert (out_valid);
        assert (out_row == tag_row_q);
        assert (out_side == tag_side_q);
        assert (out_hard == tag_hard_q);
      end
    end
  end

endmodule
